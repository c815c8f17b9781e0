// =============================================================================
// sn_axil_sub_model.sv : AXI4-Lite register file for host self-tests
// =============================================================================
`timescale 1ns / 1ps

module sn_axil_sub_model
  import sn_pkg::*;
  import sn_top_tb_pkg::*;
#(
  parameter int unsigned WORDS = 64
) (
  input  logic         clk_i,
  input  logic         blocked_i,
  input  sn_axil_req_t req_i,
  output sn_axil_rsp_t rsp_o
);

  int unsigned ready_pct = 50;
  logic [31:0] registers[WORDS];
  sn_rng       rng;

  initial begin
    rng   = new({seed_name("axil_sub"), "/", $sformatf("%m")});
    rsp_o = '0;
    foreach (registers[i]) begin
      registers[i] = 32'h5eed_0000 + i;
    end
  end

  function automatic bit mapped(logic [AXIL_ADDR_W-1:0] addr);
    return (addr >> 2) < WORDS;
  endfunction

  // One transfer at a time: write when AW and W are both valid, else read
  always @(posedge clk_i) begin
    sn_axil_rsp_t next;
    next         = rsp_o;
    next.awready = 1'b0;
    next.wready  = 1'b0;
    next.arready = 1'b0;

    if (blocked_i) begin
      next = '0;
    end else begin
      if (rsp_o.bvalid && req_i.bready) begin
        next.bvalid = 1'b0;
      end
      if (rsp_o.rvalid && req_i.rready) begin
        next.rvalid = 1'b0;
        next.rdata  = '0;
      end

      if (rsp_o.awready && req_i.awvalid && req_i.wvalid) begin
        next.bvalid = 1'b1;
        next.bresp  = mapped(req_i.awaddr) ? RESP_OKAY : RESP_SLVERR;
        if (mapped(req_i.awaddr)) begin
          registers[req_i.awaddr>>2] = req_i.wdata;
        end
      end else if (rsp_o.arready && req_i.arvalid) begin
        next.rvalid = 1'b1;
        next.rresp  = mapped(req_i.araddr) ? RESP_OKAY : RESP_SLVERR;
        next.rdata  = mapped(req_i.araddr) ? registers[req_i.araddr>>2] : '0;
      end

      // Offer the next transfer only when idle and no response is waiting
      if (!next.bvalid && !next.rvalid && !rsp_o.awready && !rsp_o.arready &&
          rng.percent(ready_pct)) begin
        if (req_i.awvalid && req_i.wvalid) begin
          next.awready = 1'b1;
          next.wready  = 1'b1;
        end else if (req_i.arvalid) begin
          next.arready = 1'b1;
        end
      end
    end
    rsp_o <= next;
  end

endmodule
