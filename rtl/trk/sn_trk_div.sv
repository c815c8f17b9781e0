// =============================================================================
// sn_trk_div.sv : shift-subtract divider, signed Q16 quotient
// =============================================================================
`include "sn_assert.svh"

module sn_trk_div
  import sn_trk_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     start_i,
    input  logic signed [WORD_W-1:0] dividend_i,
    input  logic signed [WORD_W-1:0] divisor_i,
    output logic                     done_o,
    output logic signed [WORD_W-1:0] quotient_o
);

  localparam int unsigned STEP_W = $clog2(WORD_W);
  localparam int unsigned REM_W = WORD_W + 1;
  localparam int unsigned NUMER_W = WORD_W + DIV_FRAC_W;
  localparam logic [WORD_W-1:0] SATURATED = {1'b0, {(WORD_W - 1) {1'b1}}};

  logic [  REM_W-1:0] remainder_d;
  logic [  REM_W-1:0] remainder_q;
  logic [ WORD_W-1:0] low_bits_d;
  logic [ WORD_W-1:0] low_bits_q;
  logic [ WORD_W-1:0] divisor_d;
  logic [ WORD_W-1:0] divisor_q;
  logic [ WORD_W-1:0] quotient_d;
  logic [ WORD_W-1:0] quotient_q;
  logic               negative_q;
  logic               special_d;
  logic               special_q;
  logic [ STEP_W-1:0] step_d;
  logic [ STEP_W-1:0] step_q;
  logic               busy_d;
  logic               busy_q;
  logic               done_d;
  logic               done_q;

  // ---------------------------------------------------------------------------
  // Operand preparation
  // ---------------------------------------------------------------------------
  // The operands are registered, then their magnitudes, and only then is the
  // overflow compared, so none of the three steps shares a clock with the
  // operand select of the datapath.
  logic signed [ WORD_W-1:0] dividend_q;
  logic signed [ WORD_W-1:0] divisor_in_q;
  logic        [ WORD_W-1:0] dividend_abs_q;
  logic        [ WORD_W-1:0] divisor_abs_q;
  logic                      operands_q;
  logic                      magnitudes_q;
  logic        [NUMER_W-1:0] numerator;
  logic                      overflow;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      dividend_q   <= dividend_i;
      divisor_in_q <= divisor_i;
    end
    if (operands_q) begin
      dividend_abs_q <= dividend_q[WORD_W-1] ? $unsigned(-dividend_q) : $unsigned(dividend_q);
      divisor_abs_q  <= divisor_in_q[WORD_W-1] ? $unsigned(-divisor_in_q) : $unsigned(divisor_in_q);
      negative_q     <= dividend_q[WORD_W-1] ^ divisor_in_q[WORD_W-1];
    end
  end

  assign numerator = {dividend_abs_q, {DIV_FRAC_W{1'b0}}};
  assign overflow  = (numerator >> (WORD_W - 1)) >= NUMER_W'(divisor_abs_q);

  // ---------------------------------------------------------------------------
  // One quotient bit per clock
  // ---------------------------------------------------------------------------
  logic [REM_W-1:0] trial;
  logic [REM_W-1:0] difference;
  logic             fits;

  assign trial      = {remainder_q[WORD_W-1:0], low_bits_q[WORD_W-1]};
  assign difference = trial - REM_W'(divisor_q);
  assign fits       = trial >= REM_W'(divisor_q);

  always_comb begin
    remainder_d = remainder_q;
    low_bits_d  = low_bits_q;
    divisor_d   = divisor_q;
    quotient_d  = quotient_q;
    special_d   = special_q;
    step_d      = step_q;
    busy_d      = busy_q;
    done_d      = 1'b0;

    if (magnitudes_q) begin
      busy_d      = 1'b1;
      step_d      = '0;
      special_d   = (divisor_abs_q == '0) || overflow;
      quotient_d  = (divisor_abs_q == '0) ? '0 : SATURATED;
      remainder_d = REM_W'(numerator >> WORD_W);
      low_bits_d  = numerator[WORD_W-1:0];
      divisor_d   = divisor_abs_q;
    end else if (busy_q) begin
      remainder_d = fits ? difference : trial;
      low_bits_d  = low_bits_q << 1;
      if (!special_q) begin
        quotient_d = {quotient_q[WORD_W-2:0], fits};
      end
      step_d = step_q + 1'b1;
      if (step_q == STEP_W'(WORD_W - 1)) begin
        busy_d = 1'b0;
        done_d = 1'b1;
      end
    end
  end

  // Datapath registers
  always_ff @(posedge clk_i) begin
    remainder_q <= remainder_d;
    low_bits_q  <= low_bits_d;
    divisor_q   <= divisor_d;
    quotient_q  <= quotient_d;
    special_q   <= special_d;
  end

  // Control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q       <= '0;
      busy_q       <= 1'b0;
      done_q       <= 1'b0;
      operands_q   <= 1'b0;
      magnitudes_q <= 1'b0;
    end else begin
      step_q       <= step_d;
      busy_q       <= busy_d;
      done_q       <= done_d;
      operands_q   <= start_i;
      magnitudes_q <= operands_q;
    end
  end

  assign done_o     = done_q;
  assign quotient_o = negative_q ? -$signed(quotient_q) : $signed(quotient_q);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT(StartWhenIdle, start_i |-> !busy_q && !operands_q && !magnitudes_q)
  `SN_ASSERT(QuotientInRange, done_q |-> !quotient_q[WORD_W-1])
  `SN_ASSERT_KNOWN(DoneKnown, done_o)

endmodule
