// =============================================================================
// sn_fe_agc.sv : gain loop on outer-bin occupancy
// =============================================================================
`include "sn_assert.svh"

module sn_fe_agc
  import sn_pkg::*;
  import sn_fe_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   enable_i,
    input  logic [               15:0]             target_i,
    input  logic [                3:0]             shift_i,
    input  logic [         GAIN_W-1:0]             gain_manual_i,
    input  logic                                   publish_i,
    input  logic [  WINDOW_LOG2_W-1:0]             publish_log2_i,
    input  logic [      HIST_BINS-1:0][HIST_W-1:0] hist_i_i,
    input  logic [      HIST_BINS-1:0][HIST_W-1:0] hist_q_i,
    input  logic                                   valid_i,
    input  logic [WINDOW_LOG2_MAX-1:0]             next_index_i,
    input  logic [  WINDOW_LOG2_W-1:0]             window_log2_i,
    output logic [         GAIN_W-1:0]             gain_o
);

  localparam int unsigned PAIR_W = HIST_W + 1;
  localparam int unsigned ERROR_W = FRACTION_W + 2;
  localparam int unsigned STEP_W = ERROR_W + 1;

  localparam logic [GAIN_W-1:0] GAIN_RESET = GAIN_W'(128);
  localparam logic [GAIN_W-1:0] GAIN_MAX = '1;

  // Outer bins hold codes -8, -7, 6 and 7
  localparam int unsigned OUTER_BINS = 4;
  localparam int unsigned OUTER_BIN_INDEX[OUTER_BINS] = '{0, 1, 14, 15};

  // ---------------------------------------------------------------------------
  // Outer-bin pairs
  // ---------------------------------------------------------------------------
  logic [   OUTER_BINS-1:0][PAIR_W-1:0] pair_q;
  logic                                 pair_valid_q;
  logic [WINDOW_LOG2_W-1:0]             pair_log2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_q       <= '0;
      pair_valid_q <= 1'b0;
      pair_log2_q  <= WINDOW_LOG2_W'(WINDOW_LOG2_MIN);
    end else begin
      pair_valid_q <= publish_i;
      if (publish_i) begin
        for (int k = 0; k < OUTER_BINS; k++) begin
          pair_q[k] <= PAIR_W'(hist_i_i[OUTER_BIN_INDEX[k]]) +
                       PAIR_W'(hist_q_i[OUTER_BIN_INDEX[k]]);
        end
        pair_log2_q <= publish_log2_i;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Occupancy error
  // ---------------------------------------------------------------------------
  logic        [COUNT_W-1:0] outer;
  logic signed [ERROR_W-1:0] error_q;
  logic                      error_valid_q;

  assign outer = COUNT_W'(pair_q[0]) + COUNT_W'(pair_q[1]) +
                 COUNT_W'(pair_q[2]) + COUNT_W'(pair_q[3]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q       <= '0;
      error_valid_q <= 1'b0;
    end else begin
      error_valid_q <= pair_valid_q;
      if (pair_valid_q) begin
        error_q <= $signed(ERROR_W'(count_fraction(outer, pair_log2_q))) -
            $signed(ERROR_W'(target_i));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Gain step
  // ---------------------------------------------------------------------------
  logic signed [STEP_W-1:0] step_q;
  logic                     step_valid_q;
  logic signed [STEP_W-1:0] stepped;
  logic        [GAIN_W-1:0] gain_q;
  logic        [GAIN_W-1:0] pending_q;
  logic                     pending_valid_q;
  logic                     apply;

  // The shift is registered on its own because shift_i comes from a port.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q       <= '0;
      step_valid_q <= 1'b0;
    end else begin
      step_valid_q <= error_valid_q;
      if (error_valid_q) begin
        step_q <= STEP_W'(error_q >>> shift_i);
      end
    end
  end

  assign stepped = $signed(STEP_W'(gain_q)) - step_q;

  assign apply = valid_i && pending_valid_q && (window_offset(
      next_index_i, window_log2_i
  ) == WINDOW_LOG2_MAX'(APPLY_OFFSET));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q       <= GAIN_RESET;
      pending_valid_q <= 1'b0;
    end else if (!enable_i) begin
      pending_valid_q <= 1'b0;
    end else if (step_valid_q) begin
      pending_valid_q <= 1'b1;
      if (stepped < 0) begin
        pending_q <= '0;
      end else if (stepped > $signed(STEP_W'(GAIN_MAX))) begin
        pending_q <= GAIN_MAX;
      end else begin
        pending_q <= GAIN_W'(stepped);
      end
    end else if (apply) begin
      pending_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_q <= GAIN_RESET;
    end else if (!enable_i) begin
      gain_q <= gain_manual_i;
    end else if (apply) begin
      gain_q <= pending_q;
    end
  end

  assign gain_o = gain_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT(PendingOnlyWhenEnabled, pending_valid_q |-> $past(enable_i))
  `SN_ASSERT(GainKnown, !$isunknown(gain_q))
  `SN_COVER(GainApplied, apply)
  `SN_COVER(GainFloor, apply && pending_q == '0)
  `SN_COVER(GainCeiling, apply && pending_q == GAIN_MAX)

endmodule
