// =============================================================================
// sn_axi_checker.sv : AXI4 manager port protocol checks
// =============================================================================
`timescale 1ns / 1ps

module sn_axi_checker
  import sn_pkg::*;
  import sn_top_tb_pkg::*;
(
  input logic        clk_i,
  input logic        rst_ni,
  input sn_axi_req_t req_i,
  input sn_axi_rsp_t rsp_i
);

  // Set by a self-test that provokes violations on purpose
  bit          quiet;
  int unsigned count[AXI_RULES];

  function automatic void report(sn_axi_rule_e rule, string text);
    count[rule]++;
    if (!quiet) begin
      $error("[%0t] AXI %s: %s", $time, rule.name(), text);
    end
  endfunction

  function automatic bit crosses_4k(logic [AXI_ADDR_W-1:0] addr, logic [7:0] len);
    return ({20'd0, addr[11:0]} + ((32'(len) + 1) << 3)) > 32'd4096;
  endfunction

  // ---------------------------------------------------------------------------
  // Valid held with stable payload until ready
  // ---------------------------------------------------------------------------
  aw_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_i.awvalid && !rsp_i.awready |=> req_i.awvalid &&
      $stable({req_i.awid, req_i.awaddr, req_i.awlen, req_i.awsize, req_i.awburst}))
    else report(AW_STABLE, "AW dropped or changed before awready");

  w_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_i.wvalid && !rsp_i.wready |=> req_i.wvalid &&
      $stable({req_i.wdata, req_i.wstrb, req_i.wlast}))
    else report(W_STABLE, "W dropped or changed before wready");

  ar_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_i.arvalid && !rsp_i.arready |=> req_i.arvalid &&
      $stable({req_i.arid, req_i.araddr, req_i.arlen, req_i.arsize, req_i.arburst}))
    else report(AR_STABLE, "AR dropped or changed before arready");

  b_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_i.bvalid && !req_i.bready |=> rsp_i.bvalid && $stable({rsp_i.bid, rsp_i.bresp}))
    else report(B_STABLE, "B dropped or changed before bready");

  r_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_i.rvalid && !req_i.rready |=> rsp_i.rvalid &&
      $stable({rsp_i.rid, rsp_i.rdata, rsp_i.rresp, rsp_i.rlast}))
    else report(R_STABLE, "R dropped or changed before rready");

  // ---------------------------------------------------------------------------
  // Burst form
  // ---------------------------------------------------------------------------
  aw_boundary : assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_i.awvalid |-> !crosses_4k(req_i.awaddr, req_i.awlen))
    else report(AW_BOUNDARY, $sformatf("write burst 0x%010x len %0d crosses 4 KB",
                                       req_i.awaddr, req_i.awlen));

  ar_boundary : assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_i.arvalid |-> !crosses_4k(req_i.araddr, req_i.arlen))
    else report(AR_BOUNDARY, $sformatf("read burst 0x%010x len %0d crosses 4 KB",
                                       req_i.araddr, req_i.arlen));

  // INCR bursts of aligned 8-byte beats
  aw_form : assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_i.awvalid |-> req_i.awburst == 2'b01 && req_i.awsize == 3'd3 && req_i.awaddr[2:0] == 3'd0)
    else report(AW_FORM, "write burst not INCR of aligned 8-byte beats");

  ar_form : assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_i.arvalid |-> req_i.arburst == 2'b01 && req_i.arsize == 3'd3 && req_i.araddr[2:0] == 3'd0)
    else report(AR_FORM, "read burst not INCR of aligned 8-byte beats");

  w_strobe : assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_i.wvalid |-> &req_i.wstrb)
    else report(W_STROBE, "write beat without all byte strobes");

  known : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !$isunknown({req_i.awvalid, req_i.wvalid, req_i.bready, req_i.arvalid, req_i.rready}))
    else report(UNKNOWN, "unknown valid or ready");

  // ---------------------------------------------------------------------------
  // W beats follow AW order, WLAST on the last beat
  // ---------------------------------------------------------------------------
  int unsigned aw_beats[$];
  int unsigned w_bursts[$];
  int unsigned w_count;
  int unsigned w_burst_index;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_beats.delete();
      w_bursts.delete();
      w_count       = 0;
      w_burst_index = 0;
    end else begin
      if (req_i.awvalid && rsp_i.awready) begin
        aw_beats.push_back(int'(req_i.awlen) + 1);
      end

      if (req_i.wvalid && rsp_i.wready) begin
        w_count++;
        if (aw_beats.size() > w_bursts.size() && w_count > aw_beats[w_bursts.size()]) begin
          report(W_LAST, $sformatf("write burst %0d has more beats than its AW (%0d)",
                                   w_burst_index, aw_beats[w_bursts.size()]));
        end
        if (req_i.wlast) begin
          w_bursts.push_back(w_count);
          w_count = 0;
        end
      end

      while (aw_beats.size() != 0 && w_bursts.size() != 0) begin
        if (aw_beats[0] != w_bursts[0]) begin
          report(W_LAST, $sformatf("write burst %0d: WLAST after %0d beats, AW asked for %0d",
                                   w_burst_index, w_bursts[0], aw_beats[0]));
        end
        void'(aw_beats.pop_front());
        void'(w_bursts.pop_front());
        w_burst_index++;
      end
    end
  end

endmodule
