// =============================================================================
// sn_acq_fft.sv : radix-2^2 delay feedback FFT, 1,024 to 16,384 points
// =============================================================================
`include "sn_assert.svh"

module sn_acq_fft
  import sn_acq_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  sn_acq_log2_t           size_i,
    input  logic                   valid_i,
    input  sn_acq_cplx_t           data_i,
    input  sn_acq_frame_t          frame_i,
    input  logic                   flush_i,
    output logic                   valid_o,
    output sn_acq_cplx_t           data_o,
    output logic [FFT_INDEX_W-1:0] index_o,
    output logic                   last_o,
    output sn_acq_frame_t          frame_o,
    output logic [3:0]             exponent_o,
    output logic                   idle_o
);

  localparam int unsigned ROTATORS = FFT_PAIRS - 1;

  // ---------------------------------------------------------------------------
  // Stage geometry for a transform of 2^n points
  // ---------------------------------------------------------------------------
  // Stage h (1 to 14) has a delay line of 2^(14 - h). A size of 2^n leaves the
  // first 14 - n stages idle. For odd n the first used stage is the upper half
  // of a pair and works as a radix-2 stage with half its delay line, and the
  // lower half of that pair is passed through.
  function automatic int unsigned stage_delay(int unsigned h, int unsigned n);
    if (n % 2 == 1 && h == 14 - n) return 1 << (n - 1);
    if (n % 2 == 1 && h == 15 - n) return 0;
    if (h + n >= 15) return 1 << (14 - h);
    return 0;
  endfunction

  function automatic int unsigned stage_index(int unsigned h, int unsigned n);
    if (n % 2 == 1 && h == 14 - n) return 1;
    return h + n - 14;
  endfunction

  function automatic int unsigned delay_before(int unsigned h, int unsigned n);
    int unsigned total;
    total = 0;
    for (int unsigned g = 1; g < 15; g++) begin
      if (g < h) total += stage_delay(g, n);
    end
    return total;
  endfunction

  // Clocks from the input port to the input of stage h or of the rotator after pair j
  function automatic int unsigned stage_latency(int unsigned h, int unsigned n);
    return FFT_INPUT_LAT + (h - 1) * FFT_BF_LAT + ((h - 1) / 2) * FFT_ROTATE_LAT +
           delay_before(h, n);
  endfunction

  function automatic int unsigned rotate_latency(int unsigned j, int unsigned n);
    return FFT_INPUT_LAT + 2 * j * FFT_BF_LAT + (j - 1) * FFT_ROTATE_LAT +
           delay_before(2 * j + 1, n);
  endfunction

  function automatic int unsigned output_latency(int unsigned n);
    return FFT_INPUT_LAT + FFT_STAGES * FFT_BF_LAT + ROTATORS * FFT_ROTATE_LAT + (1 << n) - 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Size and counter start values
  // ---------------------------------------------------------------------------
  sn_acq_log2_t                                size_q;
  logic         [FFT_STAGES-1:0][FFT_LAT_W-1:0] stage_start;
  logic         [ ROTATORS-1:0][FFT_LAT_W-1:0] rotate_start;
  logic                         [FFT_LAT_W-1:0] output_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      size_q <= sn_acq_log2_t'(FFT_LOG2_MAX);
    end else if (idle_o) begin
      size_q <= size_i;
    end
  end

  // Start values and stage roles depend on the size alone, so they are
  // registered once and never sit on a datapath.
  logic [FFT_LOG2_MAX:FFT_LOG2_MIN] size_hot_q;
  logic [FFT_STAGES-1:0]            active_q;
  logic [FFT_STAGES-1:0]            shortened_q;
  logic [FFT_STAGES-1:0][3:0]       index_q;
  logic [ROTATORS-1:0]              skipped_q;
  logic [ROTATORS-1:0]              radix2_q;
  logic [FFT_STAGES-1:0][FFT_LAT_W-1:0] stage_start_q;
  logic [ ROTATORS-1:0][FFT_LAT_W-1:0] rotate_start_q;
  logic                [FFT_LAT_W-1:0] output_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      size_hot_q     <= '0;
      active_q       <= '0;
      shortened_q    <= '0;
      index_q        <= '0;
      skipped_q      <= '0;
      radix2_q       <= '0;
      stage_start_q  <= '0;
      rotate_start_q <= '0;
      output_start_q <= '0;
    end else begin
      stage_start_q  <= stage_start;
      rotate_start_q <= rotate_start;
      output_start_q <= output_start;
      for (int unsigned n = FFT_LOG2_MIN; n <= FFT_LOG2_MAX; n++) begin
        size_hot_q[n] <= (32'(size_q) == n);
        if (32'(size_q) == n) begin
          for (int unsigned h = 1; h <= FFT_STAGES; h++) begin
            active_q[h-1]    <= stage_delay(h, n) != 0;
            shortened_q[h-1] <= (n % 2 == 1) && (h == 14 - n);
            index_q[h-1]     <= (stage_delay(h, n) != 0) ? 4'(stage_index(h, n)) : 4'd0;
          end
          for (int unsigned j = 1; j < FFT_PAIRS; j++) begin
            skipped_q[j-1] <= (2 * j + n < 15) || (n % 2 == 0 && 2 * j + n < 16);
            radix2_q[j-1]  <= (n % 2 == 1) && (2 * j + n == 15);
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < FFT_STAGES; s++) begin
      stage_start[s] = '0;
    end
    for (int unsigned r = 0; r < ROTATORS; r++) begin
      rotate_start[r] = '0;
    end
    output_start = '0;
    for (int unsigned n = FFT_LOG2_MIN; n <= FFT_LOG2_MAX; n++) begin
      if (32'(size_q) == n) begin
        for (int unsigned s = 0; s < FFT_STAGES; s++) begin
          stage_start[s] = FFT_LAT_W'(1) - FFT_LAT_W'(stage_latency(s + 1, n));
        end
        for (int unsigned r = 0; r < ROTATORS; r++) begin
          rotate_start[r] = FFT_LAT_W'(1) - FFT_LAT_W'(rotate_latency(r + 1, n));
        end
        output_start = -FFT_LAT_W'(output_latency(n));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Frames in flight
  // ---------------------------------------------------------------------------
  function automatic logic [1:0] frame_slot(input logic [FFT_LAT_W-1:0] position);
    logic [1:0] slot;
    slot = '0;
    for (int unsigned n = FFT_LOG2_MIN; n <= FFT_LOG2_MAX; n++) begin
      if (size_hot_q[n]) slot = position[n+:2];
    end
    return slot;
  endfunction

  logic                          step;
  logic [         FFT_COUNT_W-1:0] input_position_q;
  logic [                    2:0] input_frames_q;
  logic [                    2:0] output_frames_q;
  logic                          input_first;
  logic                          output_valid;
  logic                          output_last;
  logic                          drained;
  sn_acq_frame_t [3:0]           frames_q;
  logic [FFT_LAT_W-1:0]          output_position_q;
  logic                          output_started_q;
  logic [FFT_INDEX_W-1:0]        size_mask;

  assign size_mask    = FFT_INDEX_W'((1 << size_q) - 1);
  assign idle_o       = (input_frames_q == output_frames_q);
  assign step         = valid_i || (flush_i && !idle_o);
  assign input_first  = valid_i && ((FFT_INDEX_W'(input_position_q) & size_mask) == '0);
  assign output_valid = step && output_started_q && !idle_o;
  assign output_last  = output_valid &&
                        ((FFT_INDEX_W'(output_position_q) & size_mask) == size_mask);
  assign drained      = output_last && !input_first &&
                        (output_frames_q + 3'd1 == input_frames_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      input_frames_q  <= '0;
      output_frames_q <= '0;
    end else begin
      if (input_first) begin
        input_frames_q <= input_frames_q + 3'd1;
      end
      if (output_last) begin
        output_frames_q <= output_frames_q + 3'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (input_first) begin
      frames_q[frame_slot(FFT_LAT_W'(input_position_q))] <= frame_i;
    end
  end


  // ---------------------------------------------------------------------------
  // Position counters
  // ---------------------------------------------------------------------------
  // Every stage counts the position of the sample at its own input, starting
  // from minus its latency, so no tag travels through the delay lines. The
  // stage and rotator counters run one step ahead, and the controls derived
  // from them are registered on each step. The counters, and the delay line
  // counters, restart whenever the pipeline holds no frame.
  logic [FFT_STAGES-1:0][FFT_LAT_W-1:0] stage_position_q;
  logic [  ROTATORS-1:0][FFT_LAT_W-1:0] rotate_position_q;
  logic                                 restart;

  assign restart = (idle_o && !valid_i) || drained;

  // The output counter wraps during long runs, so its sign cannot tell
  // whether the first output has arrived.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      output_started_q <= 1'b0;
    end else if (restart) begin
      output_started_q <= 1'b0;
    end else if (step && (output_position_q == '1)) begin
      output_started_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      input_position_q  <= '0;
      stage_position_q  <= '0;
      rotate_position_q <= '0;
      output_position_q <= '0;
    end else if (restart) begin
      input_position_q  <= '0;
      stage_position_q  <= stage_start_q;
      rotate_position_q <= rotate_start_q;
      output_position_q <= output_start_q;
    end else if (step) begin
      input_position_q  <= input_position_q + FFT_COUNT_W'(1);
      output_position_q <= output_position_q + FFT_LAT_W'(1);
      for (int unsigned s = 0; s < FFT_STAGES; s++) begin
        stage_position_q[s] <= stage_position_q[s] + FFT_LAT_W'(1);
      end
      for (int unsigned r = 0; r < ROTATORS; r++) begin
        rotate_position_q[r] <= rotate_position_q[r] + FFT_LAT_W'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  sn_acq_cplx_t input_q;

  always_ff @(posedge clk_i) begin
    if (step) begin
      input_q <= valid_i ? data_i : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage pairs
  // ---------------------------------------------------------------------------
  sn_acq_cplx_t [FFT_STAGES:0] stage_data;
  sn_acq_cplx_t [  ROTATORS:0] pair_data;

  assign pair_data[0] = input_q;

  for (genvar j = 1; j <= FFT_PAIRS; j++) begin : g_pair
    localparam int unsigned Upper = 2 * j - 1;

    for (genvar half = 0; half < 2; half++) begin : g_stage
      localparam int unsigned H     = Upper + half;
      localparam int unsigned Depth = 1 << (14 - H);

      logic                 combine_d;
      logic                 combine_q;
      logic                 rotate_q;
      logic                 shift_q;
      logic                 inverse_q;
      sn_acq_frame_t        frame;
      logic [FFT_LAT_W-1:0] position;
      sn_acq_cplx_t         stage_in;
      sn_acq_cplx_t         stage_out;

      assign position  = stage_position_q[H-1];
      assign frame     = frames_q[frame_slot(position)];
      assign combine_d = shortened_q[H-1] ? position[(H<14)?13-H:0] : position[14-H];

      always_ff @(posedge clk_i) begin
        if (step) begin
          combine_q <= combine_d;
          rotate_q  <= (half == 1) && combine_d && position[(H>1)?15-H:0];
          shift_q   <= active_q[H-1] && (5'(index_q[H-1]) + 5'(frame.scale) > 5'(FFT_INPUT_MAX));
          inverse_q <= frame.inverse;
        end
      end

      if (half == 0) begin : g_from_pair
        assign stage_in = pair_data[j-1];
      end else begin : g_from_upper
        assign stage_in = g_stage[0].stage_out;
      end

      sn_acq_fft_stage #(
          .DEPTH   (Depth),
          .VARIABLE(H <= 3)
      ) u_stage (
          .clk_i    (clk_i),
          .rst_ni   (rst_ni),
          .clear_i  (restart),
          .step_i   (step),
          .active_i (active_q[H-1]),
          .half_i   (shortened_q[H-1]),
          .combine_i(combine_q),
          .shift_i  (shift_q),
          .rotate_i (rotate_q),
          .inverse_i(inverse_q),
          .data_i   (stage_in),
          .data_o   (stage_out)
      );

      assign stage_data[H] = stage_out;
    end

    if (j < FFT_PAIRS) begin : g_rotate
      logic [FFT_LAT_W-1:0]   position;
      logic [FFT_INDEX_W-1:0] angle;
      logic [FFT_INDEX_W-1:0] angle_q;
      logic                   inverse_q;
      logic                   frame_inverse;

      assign position      = rotate_position_q[j-1];
      assign frame_inverse = frames_q[frame_slot(position)].inverse;

      always_ff @(posedge clk_i) begin
        if (step) begin
          angle_q   <= angle;
          inverse_q <= frame_inverse;
        end
      end

      // Twiddle exponent in units of 2 pi / 16384
      always_comb begin
        logic [1:0]             select;
        logic [FFT_INDEX_W-1:0] inner;
        logic [FFT_INDEX_W-1:0] product;
        select  = position[15-2*j-:2];
        inner   = FFT_INDEX_W'(position) & FFT_INDEX_W'((1 << (14 - 2 * j)) - 1);
        case (select)
          2'd0:    product = '0;
          2'd1:    product = inner << 1;
          2'd2:    product = inner;
          default: product = (inner << 1) + inner;
        endcase
        angle = product << (2 * j - 2);
        if (skipped_q[j-1]) begin
          angle = '0;
        end
        for (int unsigned n = FFT_LOG2_MIN; n <= FFT_LOG2_MAX; n++) begin
          if (radix2_q[j-1] && size_hot_q[n] && n % 2 == 1) begin
            angle = position[n-1] ?
                (FFT_INDEX_W'(position) & FFT_INDEX_W'((1 << (n - 1)) - 1)) << (14 - n) :
                '0;
          end
        end
      end

      sn_acq_fft_rotate u_rotate (
          .clk_i    (clk_i),
          .step_i   (step),
          .angle_i  (angle_q),
          .inverse_i(inverse_q),
          .data_i   (g_stage[1].stage_out),
          .data_o   (pair_data[j])
      );
    end
  end

  assign stage_data[0] = input_q;

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  sn_acq_frame_t output_frame;

  assign output_frame = frames_q[frame_slot(output_position_q)];

  always_comb begin
    int unsigned unscaled;
    unscaled   = FFT_INPUT_MAX - 32'(output_frame.scale);
    exponent_o = '0;
    for (int unsigned n = FFT_LOG2_MIN; n <= FFT_LOG2_MAX; n++) begin
      if (size_hot_q[n]) begin
        exponent_o = (unscaled >= n) ? 4'd0 : 4'(n - unscaled);
      end
    end
  end

  assign valid_o = output_valid;
  assign data_o  = stage_data[FFT_STAGES];
  assign index_o = FFT_INDEX_W'(output_position_q) & size_mask;
  assign last_o  = output_last;
  assign frame_o = output_frame;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT(SizeInRange, !idle_o |-> (32'(size_q) >= FFT_LOG2_MIN) && (32'(size_q) <= FFT_LOG2_MAX))
  `SN_ASSERT(SizeStableInUse, !idle_o |-> (size_i == size_q))
  `SN_ASSERT(SizeSettled, valid_i && idle_o |-> (size_i == $past(size_i)) &&
                          (size_i == $past(size_i, 2)) && (size_i == $past(size_i, 3)))
  `SN_ASSERT(ScaleInRange, input_first |-> (32'(frame_i.scale) <= FFT_INPUT_MAX))
  `SN_ASSERT(NoInputWhileFlushing, valid_i |-> !flush_i)
  `SN_ASSERT(FramesInFlight, (input_frames_q - output_frames_q) <= 3'd3)
  `SN_ASSERT_KNOWN(ControlKnown, {input_frames_q, output_frames_q, valid_o, idle_o})

endmodule
