// =============================================================================
// fv_dma_dump_order.sv : dump records from the DMA input to the ring writes
// =============================================================================
// Each partition's dump records are written to its ring in the order in which
// they were taken, each at most once, and none that was not taken. A record
// dropped at the queue head is skipped. Records are told apart by word 0,
// which holds the channel, generation and epoch, and time-mark records, which
// the engine forms itself, are left out. Simulation only.
module fv_dma_dump_order
  import sn_pkg::*;
  import sn_build_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input sn_record_t  [1:0]            record_i,
    input logic        [1:0]            record_ready_i,
    input logic        [1:0]            soft_reset_i,
    input sn_axi_req_t                  mem_req_i,
    input sn_axi_rsp_t                  mem_rsp_i
);

  // ---------------------------------------------------------------------------
  // Taken records per partition
  // ---------------------------------------------------------------------------
  logic [63:0] taken_q[2][$];

  // ---------------------------------------------------------------------------
  // W beats against the accepted AW transfers
  // ---------------------------------------------------------------------------
  logic [AXI_ID_W-1:0] order_q[$];
  logic [3:0]          beat_q;
  logic                chk_match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q[0].delete();
      taken_q[1].delete();
      order_q.delete();
      beat_q    <= '0;
      chk_match <= 1'b1;
    end else begin
      logic [AXI_ID_W-1:0] id;
      chk_match <= 1'b1;
      id = (order_q.size() != 0) ? order_q[0] : mem_req_i.awid;

      // The beat of word 0 of a dump record must be the oldest taken record
      // of the partition that has not been written or dropped
      if (mem_req_i.wvalid && mem_rsp_i.wready && beat_q == '0 && id[2:1] == CLASS_DUMP
          && mem_req_i.wdata[3:0] == REC_DUMP && !soft_reset_i[id[0]]) begin
        logic found;
        found = 1'b0;
        while (taken_q[id[0]].size() != 0 && !found) begin
          found = taken_q[id[0]].pop_front() == mem_req_i.wdata;
        end
        chk_match <= found;
      end

      if (mem_req_i.awvalid && mem_rsp_i.awready) begin
        order_q.push_back(mem_req_i.awid);
      end
      if (mem_req_i.wvalid && mem_rsp_i.wready) begin
        beat_q <= mem_req_i.wlast ? '0 : beat_q + 1'b1;
        if (mem_req_i.wlast && order_q.size() != 0) begin
          void'(order_q.pop_front());
        end
      end

      for (int p = 0; p < 2; p++) begin
        if (soft_reset_i[p]) begin
          taken_q[p].delete();
        end else if (record_i[p].valid && record_ready_i[p]) begin
          taken_q[p].push_back(record_i[p].data[63:0]);
        end
      end
    end
  end

  ChkMatch: assert property (@(posedge clk_i) disable iff (!rst_ni) chk_match);

endmodule

bind sn_dma fv_dma_dump_order u_dump_order_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .record_i      (record_i),
    .record_ready_i(record_ready_o),
    .soft_reset_i  (soft_reset_i),
    .mem_req_i     (mem_req_o),
    .mem_rsp_i     (mem_rsp_i)
);
