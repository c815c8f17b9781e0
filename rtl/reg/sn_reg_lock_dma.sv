// =============================================================================
// sn_reg_lock_dma.sv : partition B regulator registers of the lock page
// =============================================================================
`include "sn_assert.svh"

module sn_reg_lock_dma
  import sn_pkg::*;
  import sn_reg_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  sn_reg_req_t                          bus_req_i,
    input  logic                                 locked_i,
    output sn_reg_block_rsp_t                    block_o,
    output sn_regulator_t     [NUM_CLASSES-1:0] regulator_o
);

  logic [NUM_CLASSES-1:0][31:0] regulator_q;
  logic [            1:0]       index;
  logic                         write;

  assign index          = bus_req_i.addr[3:2];
  assign block_o.hit    = (bus_req_i.addr[AXIL_ADDR_W-1:4] == LOCK_REGULATOR_B[AXIL_ADDR_W-1:4]);
  assign block_o.mapped = (32'(index) < NUM_CLASSES);
  assign block_o.rdata  = block_o.mapped ? regulator_q[index] : '0;

  // The lock page refuses every write once locked, so only unlocked writes land here.
  assign write = bus_req_i.valid && bus_req_i.write && bus_req_i.full_strobe && !locked_i
              && block_o.hit && block_o.mapped;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regulator_q <= {NUM_CLASSES{REGULATOR_RESET}};
    end else if (write) begin
      regulator_q[index] <= bus_req_i.wdata;
    end
  end

  for (genvar k = 0; k < NUM_CLASSES; k++) begin : g_out
    assign regulator_o[k] = regulator_q[k];
  end

  `SN_ASSERT(FrozenWhenLocked, locked_i |=> $stable(regulator_q))

endmodule
