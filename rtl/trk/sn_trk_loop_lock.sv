// =============================================================================
// sn_trk_loop_lock.sv : phase lock compare and divider operands
// =============================================================================
`include "sn_assert.svh"

module sn_trk_loop_lock
  import sn_trk_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic signed [WIDE_W-1:0] pd_i,
    input  logic        [WIDE_W-1:0] limit_i,
    input  logic signed [WIDE_W-1:0] pp_i,
    input  logic signed [WIDE_W-1:0] pn_i,
    output logic                     phase_lock_o,
    output logic signed [WORD_W-1:0] div_a_o,
    output logic signed [WORD_W-1:0] div_b_o
);

  localparam int unsigned HALF_W = WIDE_W / 2;
  localparam logic [WORD_W-1:0] WORD_MAX = 32'h7fff_ffff;

  // Limit X >> 16 of a non-negative X to a signed 32-bit operand
  function automatic logic [WORD_W-1:0] high_part(logic [WIDE_W-1:16] value);
    if (value[WIDE_W-1:WORD_W+15] != '0) begin
      return WORD_MAX;
    end
    return value[WORD_W+15:16];
  endfunction

  // ---------------------------------------------------------------------------
  // Phase lock compare
  // ---------------------------------------------------------------------------
  // The 48-bit compare of the phase term with the scaled power is split at
  // bit 40, and the halves are joined in the first clock of the SNR step.
  localparam int unsigned SPLIT = 40;

  logic [WIDE_W-1:SPLIT] pd_high;
  logic [WIDE_W-1:SPLIT] limit_high;
  logic                  high_greater_q;
  logic                  high_equal_q;
  logic                  low_greater_q;

  assign pd_high    = pd_i[WIDE_W-1:SPLIT];
  assign limit_high = limit_i[WIDE_W-1:SPLIT];

  always_ff @(posedge clk_i) begin
    high_greater_q <= $signed(pd_high) > $signed(limit_high);
    high_equal_q   <= pd_high == limit_high;
    low_greater_q  <= pd_i[SPLIT-1:16] > limit_i[SPLIT-1:16];
  end

  assign phase_lock_o = high_greater_q || (high_equal_q && low_greater_q);

  // ---------------------------------------------------------------------------
  // Divider operands
  // ---------------------------------------------------------------------------
  // The signal power is formed in three registered steps while the phase
  // product is computed, from powers that stay fixed after the averages.
  logic [HALF_W-1:0] power_low_q;
  logic              power_carry_q;
  logic              power_low_zero_q;
  logic [  HALF_W:0] power_high;
  logic [  WIDE_W:0] power_diff_q;
  logic              power_low_zero_diff_q;
  logic [WIDE_W-1:0] signal_power;

  assign power_high = {pp_i[WIDE_W-1], pp_i[WIDE_W-1:HALF_W]} +
      {~pn_i[WIDE_W-1], ~pn_i[WIDE_W-1:HALF_W]} + (HALF_W + 1)'(power_carry_q);

  always_ff @(posedge clk_i) begin
    {power_carry_q, power_low_q} <= {1'b0, pp_i[HALF_W-1:0]} + {1'b0, ~pn_i[HALF_W-1:0]} +
        (HALF_W + 1)'(1);
    power_low_zero_q <= (pp_i[HALF_W-1:0] == pn_i[HALF_W-1:0]);
    power_diff_q <= {power_high, power_low_q};
    power_low_zero_diff_q <= power_low_zero_q;
    div_a_o <= high_part(signal_power[WIDE_W-1:16]);
    div_b_o <= high_part(pn_i[WIDE_W-1:16]);
  end

  // Power difference positive, so the prompt power exceeds the noise power
  assign signal_power = (!power_diff_q[WIDE_W] &&
                         (power_diff_q[WIDE_W-1:HALF_W] != '0 || !power_low_zero_diff_q)) ?
      power_diff_q[WIDE_W-1:0] : '0;

  // Bits below the shift of both terms
  logic unused_bits;

  assign unused_bits = ^{pd_i[15:0], limit_i[15:0], signal_power[15:0]};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT(LowZeroMatchesDifference, power_low_zero_q == (power_low_q == '0))

endmodule
