// =============================================================================
// sn_meas_pps.sv : pulse-per-second generator on the tick counter
// =============================================================================
`include "sn_assert.svh"

module sn_meas_pps
  import sn_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [TICK_W-1:0] tick_i,
    input  logic              enable_i,
    input  logic [TICK_W-1:0] first_tick_i,
    input  logic [      31:0] period_i,
    input  logic [      31:0] width_i,
    output logic              pps_o
);

  // ---------------------------------------------------------------------------
  // Rising edges
  // ---------------------------------------------------------------------------
  // The rise is matched one tick early because the output is a flop. The
  // period and the first tick come from registers.
  logic [TICK_W-1:0] rise_tick_q;
  logic [      31:0] period;
  logic              rise;

  assign rise   = enable_i && (tick_i >= rise_tick_q);

  // The first tick is registered before its decrement, so the schedule is
  // loaded from the setting of the previous clock.
  logic [TICK_W-1:0] first_tick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_tick_q <= '0;
      period       <= 32'd1;
      rise_tick_q  <= '1;
    end else begin
      first_tick_q <= first_tick_i;
      period       <= (period_i == '0) ? 32'd1 : period_i;
      if (!enable_i) begin
        rise_tick_q <= first_tick_q - TICK_W'(1);
      end else if (rise) begin
        rise_tick_q <= rise_tick_q + TICK_W'(period);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pulse width
  // ---------------------------------------------------------------------------
  logic [31:0] remaining_q;
  logic [31:0] remaining_d;
  logic        pps_q;

  always_comb begin
    remaining_d = remaining_q;
    if (!enable_i) begin
      remaining_d = '0;
    end else if (rise) begin
      remaining_d = width_i;
    end else if (remaining_q != '0) begin
      remaining_d = remaining_q - 32'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remaining_q <= '0;
      pps_q       <= 1'b0;
    end else begin
      remaining_q <= remaining_d;
      pps_q       <= remaining_d != '0;
    end
  end

  assign pps_o = pps_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT(LowWhenDisabled, $past(!enable_i) |-> !pps_q)
  `SN_ASSERT(OutputMatchesCount, pps_q == (remaining_q != '0))
  `SN_COVER(PulseRises, pps_q && !$past(pps_q))

endmodule
