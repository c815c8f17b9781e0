// =============================================================================
// sn_im_notch.sv : adaptive complex notch with sign-LMS frequency
// =============================================================================
`include "sn_assert.svh"

module sn_im_notch
  import sn_pkg::*;
  import sn_im_pkg::*;
  import sn_im_sine_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  sn_im_raw_t                          stream_i,
    input  sn_im_notch_cfg_t                    cfg_i,
    output logic             [NOTCH_FREQ_W-1:0] freq_o,
    output logic                                converged_o,
    output sn_im_raw_t                          stream_o
);

  localparam int unsigned PRODUCT_W = STATE_W + COEFF_W;
  localparam int unsigned W_W       = PRODUCT_W + 1 - COEFF_FRAC;
  localparam int unsigned ERROR_W   = VALUE_W + W_W;
  localparam int unsigned SUM_W     = CONVERGE_LOG2 + 2;
  localparam int unsigned SLOTS     = GRADIENT_LAG + 1;
  localparam int unsigned SLOT_W    = $clog2(SLOTS);

  typedef logic signed [COEFF_W-1:0] coeff_t;
  typedef logic signed [STATE_W-1:0] state_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [W_W-1:0] rotated_t;
  typedef logic signed [ERROR_W-1:0] error_t;

  typedef struct packed {
    logic [SIDX_W-1:0] index;
    sn_im_complex_t    value;
    logic              blank;
  } stage_t;

  // ---------------------------------------------------------------------------
  // Coefficient table
  // ---------------------------------------------------------------------------
  function automatic coeff_t sine(logic [PHASE_W-1:0] angle);
    logic [7:0] position;
    coeff_t     value;
    position = angle[PHASE_W-2] ? 8'd128 - 8'(angle[PHASE_W-3:0]) : 8'(angle[PHASE_W-3:0]);
    value    = coeff_t'(quarter_sine(position));
    return angle[PHASE_W-1] ? -value : value;
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 0: coefficient and frequency step
  // ---------------------------------------------------------------------------
  logic           [NOTCH_FREQ_W-1:0] freq_q;
  logic           [       PHASE_W-1:0] phase;
  logic signed    [               1:0] slot_q     [SLOTS];
  logic signed    [               1:0] gradient;
  logic           [NOTCH_FREQ_W-1:0] freq_step;

  // The table angle is the frequency word rounded to its top bits.
  assign phase     = freq_q[NOTCH_FREQ_W-1-:PHASE_W] + PHASE_W'(freq_q[NOTCH_FREQ_W-1-PHASE_W]);
  assign gradient  = slot_q[SLOT_W'(stream_i.index) + SLOT_W'(1)];

  // The step size is registered, so a step setting takes effect one clock
  // later, and the port only selects between register values.
  logic [NOTCH_FREQ_W-1:0] step_unit_q;

  always_comb begin
    freq_step = '0;
    if (gradient > 0) begin
      freq_step = step_unit_q;
    end else if (gradient < 0) begin
      freq_step = -step_unit_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_unit_q <= NOTCH_FREQ_W'(1);
    end else begin
      step_unit_q <= NOTCH_FREQ_W'(1) << cfg_i.step;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freq_q <= '0;
    end else if (!cfg_i.enable) begin
      freq_q <= cfg_i.start;
    end else if (stream_i.valid && !cfg_i.freeze) begin
      freq_q <= freq_q - freq_step;
    end
  end

  logic                          s0_valid_q;
  stage_t                        s0_q;
  logic                          s0_enable_q;
  logic       [             2:0] s0_radius_q;
  coeff_t                        cos_q;
  coeff_t                        sin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q  <= 1'b0;
      s0_enable_q <= 1'b0;
    end else begin
      s0_valid_q <= stream_i.valid;
      if (stream_i.valid) begin
        s0_enable_q <= cfg_i.enable;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stream_i.valid) begin
      s0_q.index  <= stream_i.index;
      s0_q.value  <= stream_i.value;
      s0_q.blank  <= stream_i.blank;
      s0_radius_q <= cfg_i.radius;
      cos_q       <= sine(phase + PHASE_W'(1 << (PHASE_W - 2)));
      sin_q       <= sine(phase);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: rotate the pole state
  // ---------------------------------------------------------------------------
  state_t                    state_i_q;
  state_t                    state_q_q;
  logic                      s1_valid_q;
  stage_t                    s1_q;
  logic                      s1_enable_q;
  logic         [       2:0] s1_radius_q;
  product_t                  cos_i_q;
  product_t                  sin_q_q;
  product_t                  cos_q_q;
  product_t                  sin_i_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q  <= 1'b0;
      s1_enable_q <= 1'b0;
    end else begin
      s1_valid_q <= s0_valid_q;
      if (s0_valid_q) begin
        s1_enable_q <= s0_enable_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s0_valid_q) begin
      s1_q.index  <= s0_q.index;
      s1_q.value  <= s0_q.value;
      s1_q.blank  <= s0_q.blank;
      s1_radius_q <= s0_radius_q;
      cos_i_q     <= product_t'(cos_q) * product_t'(state_i_q);
      sin_q_q     <= product_t'(sin_q) * product_t'(state_q_q);
      cos_q_q     <= product_t'(cos_q) * product_t'(state_q_q);
      sin_i_q     <= product_t'(sin_q) * product_t'(state_i_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: zero and pole
  // ---------------------------------------------------------------------------
  // The pole state is written here and read by stage 1 of the next sample, so
  // the recursion closes in two clocks and samples may come every two clocks.
  rotated_t rotated_i;
  rotated_t rotated_q;
  rotated_t scaled_i;
  rotated_t scaled_q;
  int unsigned radius_shift;

  function automatic sn_im_value_t clamp_value(logic signed [W_W+1:0] value);
    if (value < -(1 <<< (VALUE_W - 1))) begin
      return sn_im_value_t'(-(1 <<< (VALUE_W - 1)));
    end
    if (value > (1 <<< (VALUE_W - 1)) - 1) begin
      return sn_im_value_t'((1 <<< (VALUE_W - 1)) - 1);
    end
    return sn_im_value_t'(value);
  endfunction

  function automatic state_t clamp_state(logic signed [W_W+1:0] value);
    if (value < -(1 <<< (STATE_W - 1))) begin
      return state_t'(-(1 <<< (STATE_W - 1)));
    end
    if (value > (1 <<< (STATE_W - 1)) - 1) begin
      return state_t'((1 <<< (STATE_W - 1)) - 1);
    end
    return state_t'(value);
  endfunction

  assign rotated_i    = rotated_t'(((PRODUCT_W + 1)'(cos_i_q) - (PRODUCT_W + 1)'(sin_q_q))
                                   >>> COEFF_FRAC);
  assign rotated_q    = rotated_t'(((PRODUCT_W + 1)'(cos_q_q) + (PRODUCT_W + 1)'(sin_i_q))
                                   >>> COEFF_FRAC);
  assign radius_shift = int'(s1_radius_q) + RADIUS_BASE;
  assign scaled_i     = rotated_i >>> radius_shift;
  assign scaled_q     = rotated_q >>> radius_shift;

  logic       s2_valid_q;
  stage_t     s2_q;
  logic       s2_enable_q;
  rotated_t   rotated_i_q;
  rotated_t   rotated_q_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q  <= 1'b0;
      s2_enable_q <= 1'b0;
      state_i_q   <= '0;
      state_q_q   <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_enable_q <= s1_enable_q;
        if (s1_enable_q) begin
          state_i_q <= clamp_state((W_W+2)'(s1_q.value.i) + (W_W+2)'(rotated_i) - (W_W+2)'(scaled_i));
          state_q_q <= clamp_state((W_W+2)'(s1_q.value.q) + (W_W+2)'(rotated_q) - (W_W+2)'(scaled_q));
        end else begin
          state_i_q <= '0;
          state_q_q <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_q.index  <= s1_q.index;
      s2_q.blank  <= s1_q.blank;
      rotated_i_q <= rotated_i;
      rotated_q_q <= rotated_q;
      if (s1_enable_q) begin
        s2_q.value.i <= clamp_value((W_W+2)'(s1_q.value.i) - (W_W+2)'(scaled_i));
        s2_q.value.q <= clamp_value((W_W+2)'(s1_q.value.q) - (W_W+2)'(scaled_q));
      end else begin
        s2_q.value <= s1_q.value;
      end
    end
  end

  always_comb begin
    stream_o.valid = s2_valid_q;
    stream_o.index = s2_q.index;
    stream_o.value = s2_q.value;
    stream_o.blank = s2_q.blank;
  end

  // ---------------------------------------------------------------------------
  // Stages 3 and 4: gradient sign
  // ---------------------------------------------------------------------------
  logic                      s3_valid_q;
  logic                      s3_enable_q;
  logic                      s3_use_q;
  logic  [CONVERGE_LOG2-1:0] s3_index_q;
  error_t                    product_a_q;
  error_t                    product_b_q;
  logic signed  [ERROR_W:0]  difference;
  logic signed  [       1:0] sign;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q  <= 1'b0;
      s3_enable_q <= 1'b0;
      s3_use_q    <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
      if (s2_valid_q) begin
        s3_enable_q <= s2_enable_q;
        s3_use_q    <= s2_enable_q && !s2_q.blank;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_index_q <= s2_q.index[CONVERGE_LOG2-1:0];
      product_a_q  <= error_t'(s2_q.value.i) * error_t'(rotated_q_q);
      product_b_q  <= error_t'(s2_q.value.q) * error_t'(rotated_i_q);
    end
  end

  assign difference = (ERROR_W + 1)'(product_a_q) - (ERROR_W + 1)'(product_b_q);

  always_comb begin
    sign = 2'sd0;
    if (s3_use_q && difference > 0) begin
      sign = 2'sd1;
    end else if (s3_use_q && difference < 0) begin
      sign = -2'sd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < SLOTS; k++) begin
        slot_q[k] <= 2'sd0;
      end
    end else if (s3_valid_q) begin
      slot_q[SLOT_W'(s3_index_q)] <= sign;
    end
  end

  // ---------------------------------------------------------------------------
  // Convergence
  // ---------------------------------------------------------------------------
  localparam logic signed [SUM_W-1:0] BAND_HIGH = SUM_W'(CONVERGE_BAND);
  localparam logic signed [SUM_W-1:0] BAND_LOW = -SUM_W'(CONVERGE_BAND);

  logic signed [SUM_W-1:0] sum_q;
  logic signed [SUM_W-1:0] sum_next;
  logic                    window_end;
  logic                    converged_q;
  logic                    whole_q;

  assign sum_next   = sum_q + SUM_W'(sign);
  assign window_end = s3_index_q == '1;

  // The window end comes first, so a window that ends with the notch off
  // still opens a whole next window. The first window after reset is whole
  // because the first sample has index 0.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q       <= '0;
      converged_q <= 1'b0;
      whole_q     <= 1'b1;
    end else if (s3_valid_q) begin
      if (window_end) begin
        sum_q       <= '0;
        whole_q     <= 1'b1;
        converged_q <= s3_enable_q && whole_q && sum_next <= BAND_HIGH && sum_next >= BAND_LOW;
      end else if (!s3_enable_q) begin
        sum_q       <= '0;
        converged_q <= 1'b0;
        whole_q     <= 1'b0;
      end else begin
        sum_q <= sum_next;
      end
    end
  end

  assign freq_o      = freq_q;
  assign converged_o = converged_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT_KNOWN(ValidKnown, stream_i.valid)
  `SN_ASSERT(FixedLatency, $past(rst_ni, 1) && $past(rst_ni, 2) && $past(rst_ni, 3)
                           |-> stream_o.valid == $past(stream_i.valid, NOTCH_LATENCY))
  `SN_ASSERT(IndexKept, stream_o.valid |-> stream_o.index == $past(stream_i.index, NOTCH_LATENCY))
  `SN_COVER(StepUp, stream_i.valid && cfg_i.enable && !cfg_i.freeze && gradient < 0)
  `SN_COVER(StepDown, stream_i.valid && cfg_i.enable && !cfg_i.freeze && gradient > 0)
  `SN_COVER(Converged, converged_q)

endmodule
