// =============================================================================
// sn_lane_mul.sv : sequential unsigned by signed multiplier
// =============================================================================
`include "sn_assert.svh"

module sn_lane_mul #(
    parameter int unsigned A_W = 32,
    parameter int unsigned B_W = 32,
    parameter int unsigned P_W = 64
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  start_i,
    input  logic        [A_W-1:0] a_i,
    input  logic signed [B_W-1:0] b_i,
    output logic                  busy_o,
    output logic        [P_W-1:0] product_o
);

  localparam int unsigned COUNT_W = $clog2(A_W + 1);

  logic [    A_W-1:0] multiplier_q;
  logic [    P_W-1:0] multiplicand_q;
  logic [    P_W-1:0] product_q;
  logic [COUNT_W-1:0] count_q;

  // ---------------------------------------------------------------------------
  // One multiplier bit per clock
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      multiplier_q   <= '0;
      multiplicand_q <= '0;
      product_q      <= '0;
      count_q        <= '0;
    end else if (start_i) begin
      multiplier_q   <= a_i;
      multiplicand_q <= P_W'(b_i);
      product_q      <= '0;
      count_q        <= COUNT_W'(A_W);
    end else if (count_q != '0) begin
      if (multiplier_q[0]) begin
        product_q <= product_q + multiplicand_q;
      end
      multiplier_q   <= multiplier_q >> 1;
      multiplicand_q <= multiplicand_q << 1;
      count_q        <= count_q - COUNT_W'(1);
    end
  end

  assign busy_o    = (count_q != '0);
  assign product_o = product_q;

  `SN_ASSERT(a_no_restart_while_busy, !(start_i && busy_o))
  `SN_ASSERT_KNOWN(a_busy_known, busy_o)

endmodule
