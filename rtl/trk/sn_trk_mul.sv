// =============================================================================
// sn_trk_mul.sv : pipelined signed 32 x 32 multiplier
// =============================================================================
`include "sn_assert.svh"

module sn_trk_mul
  import sn_trk_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     valid_i,
    input  logic signed [WORD_W-1:0] a_i,
    input  logic signed [WORD_W-1:0] b_i,
    output logic                     valid_o,
    output logic signed [WIDE_W-1:0] product_o
);

  localparam int unsigned HALF_W = WORD_W / 2;

  // ---------------------------------------------------------------------------
  // Stage 1: operands
  // ---------------------------------------------------------------------------
  logic signed [WORD_W-1:0] a_q;
  logic signed [WORD_W-1:0] b_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      a_q <= a_i;
      b_q <= b_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: partial products
  // ---------------------------------------------------------------------------
  // The high halves are signed and the low halves unsigned, so each partial
  // product takes a 17-bit signed form of its low half.
  logic signed [  HALF_W:0] a_low;
  logic signed [  HALF_W:0] b_low;
  logic signed [HALF_W-1:0] a_high;
  logic signed [HALF_W-1:0] b_high;
  logic signed [WORD_W+1:0] low_low_d;
  logic signed [WORD_W+1:0] low_high_d;
  logic signed [WORD_W+1:0] high_low_d;
  logic signed [WORD_W+1:0] high_high_d;
  logic signed [WORD_W+1:0] low_low_q;
  logic signed [WORD_W+1:0] low_high_q;
  logic signed [WORD_W+1:0] high_low_q;
  logic signed [WORD_W+1:0] high_high_q;

  assign a_low       = $signed({1'b0, a_q[HALF_W-1:0]});
  assign b_low       = $signed({1'b0, b_q[HALF_W-1:0]});
  assign a_high      = a_q[WORD_W-1:HALF_W];
  assign b_high      = b_q[WORD_W-1:HALF_W];
  assign low_low_d   = (WORD_W + 2)'(a_low * b_low);
  assign low_high_d  = (WORD_W + 2)'(a_low * b_high);
  assign high_low_d  = (WORD_W + 2)'(a_high * b_low);
  assign high_high_d = (WORD_W + 2)'(a_high * b_high);

  always_ff @(posedge clk_i) begin
    low_low_q   <= low_low_d;
    low_high_q  <= low_high_d;
    high_low_q  <= high_low_d;
    high_high_q <= high_high_d;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: sum
  // ---------------------------------------------------------------------------
  logic signed [WIDE_W-1:0] product_d;
  logic signed [WIDE_W-1:0] product_q;

  assign product_d = WIDE_W'(low_low_q)
                   + (WIDE_W'(low_high_q) <<< HALF_W)
                   + (WIDE_W'(high_low_q) <<< HALF_W)
                   + (WIDE_W'(high_high_q) <<< WORD_W);

  always_ff @(posedge clk_i) begin
    product_q <= product_d;
  end

  assign product_o = product_q;

  // ---------------------------------------------------------------------------
  // Valid pipeline
  // ---------------------------------------------------------------------------
  logic [MUL_LATENCY-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[MUL_LATENCY-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[MUL_LATENCY-1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_STATIC_ASSERT(LatencyMatchesStages, MUL_LATENCY == 3)

  `SN_ASSERT_KNOWN(ValidKnown, valid_o)
  `SN_ASSERT(OperandsKnown, valid_i |-> !$isunknown({a_i, b_i}))

endmodule
