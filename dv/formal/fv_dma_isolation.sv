// =============================================================================
// fv_dma_isolation.sv : memory window and ring isolation checker
// =============================================================================
// Every AW and AR transfer of a partition lies inside that partition's memory
// window, every record under a partition's ID carries that partition in its
// part field, and a ring's write index and halt change only through
// responses under the ring's own ID. With FORMAL defined the checks are
// immediate assertions for SymbiYosys, otherwise concurrent assertions.
module fv_dma_isolation
  import sn_pkg::*;
  import sn_build_pkg::*;
  import sn_reg_pkg::*;
#(
    parameter int unsigned SETTLE     = 8,
    parameter bit          TAG_INPUTS = 1'b1
) (
    input logic                                                   clk_i,
    input logic                                                   rst_ni,
    input sn_lock_cfg_t                                           lock_cfg_i,
    input sn_dma_ring_cfg_t    [NUM_PARTS-1:0][NUM_CLASSES-1:0]   ring_cfg_i,
    input sn_dma_ring_status_t [NUM_PARTS-1:0][NUM_CLASSES-1:0]   ring_status_i,
    input logic                [NUM_PARTS-1:0]                    soft_reset_i,
    input sn_axi_req_t                                            mem_req_i,
    input sn_axi_rsp_t                                            mem_rsp_i
);

  localparam int unsigned ORDER_DEPTH = 16;
  localparam int unsigned ORDER_W     = $clog2(ORDER_DEPTH);
  localparam int unsigned SPAN_W      = AXI_ADDR_W + 1;

  // ---------------------------------------------------------------------------
  // Settling of windows and ring settings
  // ---------------------------------------------------------------------------
  // The window check is registered, so a window or ring setting that changed
  // in the last SETTLE clocks excuses a transfer outside the new one.
  sn_lock_cfg_t                                      lock_cfg_q;
  sn_dma_ring_cfg_t [NUM_PARTS-1:0][NUM_CLASSES-1:0] ring_cfg_q;
  logic             [NUM_PARTS-1:0]                  window_calm;
  logic             [NUM_PARTS-1:0][NUM_CLASSES-1:0] ring_moved;
  logic             [NUM_PARTS-1:0][NUM_CLASSES-1:0][SETTLE-1:0] ring_moved_q;
  logic             [NUM_PARTS-1:0][NUM_CLASSES-1:0] read_moved;
  logic             [NUM_PARTS-1:0][NUM_CLASSES-1:0][SETTLE-1:0] read_moved_q;
  logic             [NUM_PARTS-1:0]                  soft_reset_q;
  logic             [NUM_PARTS-1:0][SETTLE-1:0]      calm_q;

  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      window_calm[p] = (lock_cfg_i.window_base[p] == lock_cfg_q.window_base[p])
          && (lock_cfg_i.window_size[p] == lock_cfg_q.window_size[p]);
      for (int k = 0; k < NUM_CLASSES; k++) begin
        ring_moved[p][k] = (ring_cfg_i[p][k].enable != ring_cfg_q[p][k].enable)
            || (ring_cfg_i[p][k].base != ring_cfg_q[p][k].base)
            || (ring_cfg_i[p][k].size != ring_cfg_q[p][k].size)
            || !window_calm[p] || (soft_reset_i[p] != soft_reset_q[p]);
        read_moved[p][k] = ring_cfg_i[p][k].read_index != ring_cfg_q[p][k].read_index;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_cfg_q    <= '0;
      ring_cfg_q    <= '0;
      soft_reset_q  <= '0;
      calm_q        <= '0;
      ring_moved_q  <= '1;
      read_moved_q  <= '1;
    end else begin
      lock_cfg_q   <= lock_cfg_i;
      ring_cfg_q   <= ring_cfg_i;
      soft_reset_q <= soft_reset_i;
      for (int p = 0; p < NUM_PARTS; p++) begin
        calm_q[p] <= {calm_q[p][SETTLE-2:0], window_calm[p]};
        for (int k = 0; k < NUM_CLASSES; k++) begin
          ring_moved_q[p][k] <= {ring_moved_q[p][k][SETTLE-2:0], ring_moved[p][k]};
          read_moved_q[p][k] <= {read_moved_q[p][k][SETTLE-2:0], read_moved[p][k]};
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Address checks
  // ---------------------------------------------------------------------------
  // Checked in the first clock of each transfer, since a presented transfer
  // stays until it is accepted.
  logic             aw_shown_q;
  logic             ar_shown_q;
  logic             aw_part;
  logic             ar_part;
  logic [SPAN_W-1:0] aw_end;
  logic [SPAN_W-1:0] ar_end;
  logic [SPAN_W-1:0] aw_limit;
  logic [SPAN_W-1:0] ar_limit;
  logic             chk_aw_window;
  logic             chk_ar_window;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_shown_q <= 1'b0;
      ar_shown_q <= 1'b0;
    end else begin
      aw_shown_q <= mem_req_i.awvalid && !mem_rsp_i.awready;
      ar_shown_q <= mem_req_i.arvalid && !mem_rsp_i.arready;
    end
  end

  always_comb begin
    aw_part  = mem_req_i.awid[0];
    ar_part  = mem_req_i.arid[0];
    aw_end   = SPAN_W'(mem_req_i.awaddr) + SPAN_W'(RECORD_BEATS * AXI_DATA_W / 8);
    ar_end   = SPAN_W'(mem_req_i.araddr) + (SPAN_W'(mem_req_i.arlen) + 1'b1) * SPAN_W'(AXI_DATA_W / 8);
    aw_limit = SPAN_W'(lock_cfg_i.window_base[aw_part]) + SPAN_W'(lock_cfg_i.window_size[aw_part]);
    ar_limit = SPAN_W'(lock_cfg_i.window_base[ar_part]) + SPAN_W'(lock_cfg_i.window_size[ar_part]);

    chk_aw_window = 1'b1;
    if (mem_req_i.awvalid && !aw_shown_q && window_calm[aw_part] && (&calm_q[aw_part])
        && (32'(mem_req_i.awid[2:1]) < NUM_CLASSES)
        && (ring_moved_q[aw_part][mem_req_i.awid[2:1]] == '0)
        && !ring_moved[aw_part][mem_req_i.awid[2:1]]) begin
      chk_aw_window = (mem_req_i.awaddr >= lock_cfg_i.window_base[aw_part]) && (aw_end <= aw_limit);
    end

    chk_ar_window = 1'b1;
    if (mem_req_i.arvalid && !ar_shown_q && window_calm[ar_part] && (&calm_q[ar_part])) begin
      chk_ar_window = (mem_req_i.araddr >= lock_cfg_i.window_base[ar_part]) && (ar_end <= ar_limit)
          && (mem_req_i.arid[2:1] == CLASS_READ);
    end
  end

  // ---------------------------------------------------------------------------
  // Partition of every written record
  // ---------------------------------------------------------------------------
  // W beats follow the accepted AW transfers in order. The part field is bit
  // 15 of record word 0. A sample block (ID bit 3) carries no part field. Dump
  // and peak records are checked only with TAG_INPUTS set, because a unit
  // bench may offer records with a free payload.
  logic [ORDER_DEPTH-1:0][AXI_ID_W-1:0] order_q;
  logic [ORDER_W:0]                     order_count_q;
  logic [3:0]                           beat_q;
  logic                                 aw_take;
  logic                                 w_take;
  logic [AXI_ID_W-1:0]                  w_id;
  logic                                 chk_tag;
  logic                                 chk_order;

  assign aw_take  = mem_req_i.awvalid && mem_rsp_i.awready;
  assign w_take   = mem_req_i.wvalid && mem_rsp_i.wready;
  assign w_id     = order_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_q       <= '0;
      order_count_q <= '0;
      beat_q        <= '0;
    end else begin
      if (w_take && mem_req_i.wlast) begin
        for (int i = 0; i < ORDER_DEPTH - 1; i++) begin
          order_q[i] <= order_q[i+1];
        end
      end
      if (aw_take) begin
        order_q[order_count_q[ORDER_W-1:0] - ORDER_W'(w_take && mem_req_i.wlast)] <= mem_req_i.awid;
      end
      order_count_q <= order_count_q + (ORDER_W + 1)'(aw_take)
          - (ORDER_W + 1)'(w_take && mem_req_i.wlast);
      if (w_take) begin
        beat_q <= mem_req_i.wlast ? '0 : beat_q + 1'b1;
      end
    end
  end

  always_comb begin
    chk_order = !w_take || (order_count_q != '0);
    chk_tag   = !w_take || (order_count_q == '0) || (beat_q != '0) || w_id[AXI_ID_W-1]
        || (!TAG_INPUTS && w_id[2:1] != CLASS_SNAPSHOT) || (mem_req_i.wdata[15] == w_id[0]);
  end

  // ---------------------------------------------------------------------------
  // Ring state of the other partition
  // ---------------------------------------------------------------------------
  // A write index moves only after a response under the ring's own ID, or on
  // activation, which follows the ring's own settings (the read index is one
  // of them) or its partition's last response. A halt follows an error
  // response under the ring's ID.
  logic [NUM_PARTS-1:0][NUM_CLASSES-1:0][1:0] answered_q;
  logic [NUM_PARTS-1:0][NUM_CLASSES-1:0][1:0] failed_q;
  logic [NUM_PARTS-1:0][SETTLE-1:0]           part_answered_q;
  sn_dma_ring_status_t [NUM_PARTS-1:0][NUM_CLASSES-1:0] status_q;
  logic [NUM_PARTS-1:0][NUM_CLASSES-1:0]      chk_index;
  logic [NUM_PARTS-1:0][NUM_CLASSES-1:0]      chk_halt;
  logic [NUM_PARTS-1:0][NUM_CLASSES-1:0]      chk_active;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answered_q      <= '0;
      failed_q        <= '0;
      part_answered_q <= '0;
      status_q        <= '0;
    end else begin
      status_q <= ring_status_i;
      for (int p = 0; p < NUM_PARTS; p++) begin
        part_answered_q[p] <= {part_answered_q[p][SETTLE-2:0],
                               mem_rsp_i.bvalid && mem_req_i.bready && (mem_rsp_i.bid[0] == p)};
        for (int k = 0; k < NUM_CLASSES; k++) begin
          answered_q[p][k] <= {answered_q[p][k][0], mem_rsp_i.bvalid && mem_req_i.bready
                               && (mem_rsp_i.bid == {1'b0, 2'(k), 1'(p)})};
          failed_q[p][k] <= {failed_q[p][k][0], mem_rsp_i.bvalid && mem_req_i.bready
                             && (mem_rsp_i.bresp != RESP_OKAY)
                             && (mem_rsp_i.bid == {1'b0, 2'(k), 1'(p)})};
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      for (int k = 0; k < NUM_CLASSES; k++) begin
        logic excused;
        excused = ring_moved[p][k] || (ring_moved_q[p][k] != '0) || soft_reset_i[p]
            || read_moved[p][k] || (read_moved_q[p][k] != '0);
        chk_index[p][k] = excused || (|answered_q[p][k])
            || (ring_status_i[p][k].write_index == status_q[p][k].write_index)
            || (ring_status_i[p][k].active && !status_q[p][k].active);
        chk_halt[p][k] = excused || (|failed_q[p][k]) || !ring_status_i[p][k].halted
            || status_q[p][k].halted;
        chk_active[p][k] = excused || (|part_answered_q[p])
            || (ring_status_i[p][k].active == status_q[p][k].active);
      end
    end
  end

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (chk_aw_window);
      assert (chk_ar_window);
      assert (chk_order);
      assert (chk_tag);
      assert (&chk_index);
      assert (&chk_halt);
      assert (&chk_active);
    end
  end
`else
  ChkAwWindow: assert property (@(posedge clk_i) disable iff (!rst_ni) chk_aw_window);
  ChkArWindow: assert property (@(posedge clk_i) disable iff (!rst_ni) chk_ar_window);
  ChkOrder: assert property (@(posedge clk_i) disable iff (!rst_ni) chk_order);
  ChkTag: assert property (@(posedge clk_i) disable iff (!rst_ni) chk_tag);
  ChkIndex: assert property (@(posedge clk_i) disable iff (!rst_ni) &chk_index);
  ChkHalt: assert property (@(posedge clk_i) disable iff (!rst_ni) &chk_halt);
  ChkActive: assert property (@(posedge clk_i) disable iff (!rst_ni) &chk_active);
`endif

endmodule
