// =============================================================================
// sn_im_rq.sv : 2-bit requantizer with adaptive threshold
// =============================================================================
`include "sn_assert.svh"

module sn_im_rq
  import sn_pkg::*;
  import sn_fe_pkg::*;
  import sn_im_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  sn_im_code_t                        stream_i,
    input  logic                               adaptive_i,
    input  logic          [RQ_THRESHOLD_W-1:0] threshold_i,
    input  logic          [              15:0] target_i,
    input  logic          [ WINDOW_LOG2_W-1:0] window_log2_i,
    output logic          [RQ_THRESHOLD_W-1:0] threshold_o,
    output sn_im_stream_t                      stream_o
);

  localparam int unsigned COMPARE_W = FRACTION_W + 2;
  localparam int unsigned WEIGHT_W = COUNT_W + FRACTION_LOG2;
  localparam int unsigned SAMPLE_WEIGHT_W = FRACTION_LOG2 + 2;

  // ---------------------------------------------------------------------------
  // Sign and magnitude
  // ---------------------------------------------------------------------------
  logic          [RQ_THRESHOLD_W-1:0] threshold_q;
  logic          [               2:0] magnitude_i;
  logic          [               2:0] magnitude_q;
  sn_q2_sample_t                      quantized;
  sn_im_stream_t                      stream_q;

  assign magnitude_i = stream_i.sample.i[2:0] ^ {3{stream_i.sample.i[3]}};
  assign magnitude_q = stream_i.sample.q[2:0] ^ {3{stream_i.sample.q[3]}};

  assign quantized.i_sign = stream_i.sample.i[3];
  assign quantized.i_mag = magnitude_i >= threshold_q;
  assign quantized.q_sign = stream_i.sample.q[3];
  assign quantized.q_mag = magnitude_q >= threshold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_q <= '0;
    end else begin
      stream_q.valid <= stream_i.valid;
      if (stream_i.valid) begin
        stream_q.index  <= stream_i.index;
        stream_q.sample <= quantized;
        stream_q.blank  <= stream_i.blank;
      end
    end
  end

  assign stream_o = stream_q;

  // ---------------------------------------------------------------------------
  // Magnitude weight per window
  // ---------------------------------------------------------------------------
  // A magnitude bit weighs 2**16. A blanked sample weighs twice the target
  // instead, so a burst moves the threshold neither way.
  logic [SAMPLE_WEIGHT_W-1:0] weight;
  logic                       window_end;
  logic [SAMPLE_WEIGHT_W-1:0] weight_q;
  logic                       weight_valid_q;
  logic                       window_end_q;
  logic [       WEIGHT_W-1:0] count_q;
  logic [       WEIGHT_W-1:0] count_sum;
  logic [       WEIGHT_W-1:0] total_q;
  logic                       step_valid_q;
  logic [  WINDOW_LOG2_W-1:0] total_log2_q;

  always_comb begin
    if (stream_i.blank) begin
      weight = SAMPLE_WEIGHT_W'({target_i, 1'b0});
    end else begin
      weight = (SAMPLE_WEIGHT_W'(quantized.i_mag) + SAMPLE_WEIGHT_W'(quantized.q_mag))
          << FRACTION_LOG2;
    end
  end

  assign window_end = stream_i.valid && (window_offset(
      stream_i.index[WINDOW_LOG2_MAX-1:0], window_log2_i
  ) == window_last(
      window_log2_i
  ));

  // Entry stage
  // The weight and the window end are registered as the sample enters, so
  // that the settings inputs end in a flop. The sum takes them a clock later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weight_q       <= '0;
      weight_valid_q <= 1'b0;
      window_end_q   <= 1'b0;
      total_log2_q   <= WINDOW_LOG2_W'(WINDOW_LOG2_MIN);
    end else begin
      weight_valid_q <= stream_i.valid;
      window_end_q   <= window_end;
      if (stream_i.valid) begin
        weight_q <= weight;
      end
      if (window_end) begin
        total_log2_q <= window_log2_i;
      end
    end
  end

  // Window sum
  assign count_sum = count_q + WEIGHT_W'(weight_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q      <= '0;
      total_q      <= '0;
      step_valid_q <= 1'b0;
    end else begin
      step_valid_q <= window_end_q && adaptive_i;
      if (window_end_q) begin
        count_q <= '0;
        total_q <= count_sum;
      end else if (weight_valid_q) begin
        count_q <= count_sum;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Threshold step
  // ---------------------------------------------------------------------------
  // The step is taken two clocks after the window end sample enters. It uses
  // the target and the mode of the clock in between, so both are registered.
  logic [     COMPARE_W-1:0] fraction;
  logic [     COMPARE_W-1:0] target;
  logic [              15:0] step_target_q;
  logic                      step_up;
  logic                      step_down;
  logic [RQ_THRESHOLD_W-1:0] pending_q;
  logic                      pending_valid_q;
  logic                      apply;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_target_q <= '0;
    end else begin
      step_target_q <= target_i;
    end
  end

  assign fraction = COMPARE_W'(total_q >> (total_log2_q + WINDOW_LOG2_W'(1)));
  assign target = COMPARE_W'(step_target_q);
  assign step_up = fraction > target + COMPARE_W'(RQ_DEAD_BAND);
  assign step_down = fraction + COMPARE_W'(RQ_DEAD_BAND) < target;

  assign apply = stream_i.valid && pending_valid_q && (window_offset(
      stream_i.index[WINDOW_LOG2_MAX-1:0], window_log2_i
  ) == WINDOW_LOG2_MAX'(APPLY_OFFSET));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q       <= RQ_THRESHOLD_RESET;
      pending_valid_q <= 1'b0;
    end else if (!adaptive_i) begin
      pending_valid_q <= 1'b0;
    end else if (step_valid_q) begin
      pending_valid_q <= 1'b1;
      if (threshold_q < RQ_THRESHOLD_MIN) begin
        pending_q <= RQ_THRESHOLD_MIN;
      end else if (step_up && threshold_q != RQ_THRESHOLD_MAX) begin
        pending_q <= threshold_q + RQ_THRESHOLD_W'(1);
      end else if (step_down && threshold_q > RQ_THRESHOLD_MIN) begin
        pending_q <= threshold_q - RQ_THRESHOLD_W'(1);
      end else begin
        pending_q <= threshold_q;
      end
    end else if (apply) begin
      pending_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      threshold_q <= RQ_THRESHOLD_RESET;
    end else if (!adaptive_i) begin
      threshold_q <= threshold_i;
    end else if (apply) begin
      threshold_q <= pending_q;
    end
  end

  assign threshold_o = threshold_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT_KNOWN(ValidKnown, stream_i.valid)
  `SN_ASSERT(IndexSteps, stream_q.valid && stream_i.valid |-> stream_i.index == stream_q.index + 1)
  `SN_ASSERT(AdaptiveInRange, adaptive_i && $past(adaptive_i)
                              && pending_valid_q |-> pending_q >= RQ_THRESHOLD_MIN)
  `SN_ASSERT(WeightBounded, weight_valid_q |-> weight_q <= SAMPLE_WEIGHT_W'(2) << FRACTION_LOG2)
  // The step reads threshold_q two clocks after the window end, so no apply may
  // fall in between. The samples there have offsets 0 and 1 of the next window.
  `SN_ASSERT(NoApplyBeforeStep, window_end_q || step_valid_q |-> !apply)
  `SN_ASSERT(CountBounded, count_q <= WEIGHT_W'(2) << (32'(window_log2_i) + FRACTION_LOG2))
  `SN_COVER(ThresholdUp, apply && pending_q > threshold_q)
  `SN_COVER(ThresholdDown, apply && pending_q < threshold_q)

endmodule
