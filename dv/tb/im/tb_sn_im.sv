// =============================================================================
// tb_sn_im.sv : requantizer and threshold adaptation against a model
// =============================================================================
`timescale 1ns / 1ps

module tb_sn_im;

  import sn_pkg::*;
  import sn_tb_pkg::*;

  localparam int unsigned WATCHDOG_LIMIT = 1_000_000;
  localparam int unsigned CYCLES = 200_000;
  localparam int unsigned RESETS = 3;
  localparam real FULL_SCALE = 4294967296.0;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic                       clk;
  logic                       rst_n;
  sn_fe_stream_t              stream_in;
  sn_im_cfg_t                 cfg;
  logic          [SIDX_W-1:0] ring_write_index;
  sn_im_status_t              status;
  sn_im_stream_t              stream_out;

  sn_im u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .stream_i          (stream_in),
      .cfg_i             (cfg),
      .ring_write_index_i(ring_write_index),
      .status_o          (status),
      .stream_o          (stream_out)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_LIMIT) @(posedge clk);
    $fatal(1, "watchdog: no result after %0d clocks", WATCHDOG_LIMIT);
  end

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  int unsigned           threshold;
  bit                    pending_valid;
  int unsigned           pending;
  bit                    total_valid;
  longint unsigned       total;
  int                    total_log2;
  longint unsigned       count;
  bit                    out_valid;
  longint unsigned       out_index;
  logic            [3:0] out_sample;
  int unsigned           checks;
  int unsigned           errors;
  int unsigned           steps_up;
  int unsigned           steps_down;
  int unsigned           rate;
  longint unsigned       next_index;
  real                   sigma;

  function automatic int clamp_log2(int value);
    if (value < 4) return 4;
    if (value > 23) return 23;
    return value;
  endfunction

  // Sign and magnitude of one 4-bit component
  function automatic logic [1:0] requantize(logic signed [3:0] v, int unsigned t);
    int value;
    int magnitude;
    value     = int'(v);
    magnitude = (value >= 0) ? value : -1 - value;
    return {value < 0, magnitude >= int'(t)};
  endfunction

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $error("[%0t] mismatch: %s", $time, what);
    end
  endtask

  function automatic void model_reset();
    threshold     = 2;
    pending_valid = 0;
    pending       = 2;
    total_valid   = 0;
    count         = 0;
    out_valid     = 0;
  endfunction

  function automatic void model_cycle();
    int                log2;
    logic        [1:0] i_bits;
    logic        [1:0] q_bits;
    longint            fraction;
    longint            target;
    bit                apply;
    int unsigned       threshold_next;

    log2 = clamp_log2(cfg.rq_window_log2);

    // Decision on the window that ended last cycle
    apply = stream_in.valid && pending_valid && (stream_in.index % (64'd1 << log2)) == 3;
    threshold_next = threshold;
    if (!cfg.rq_adaptive) begin
      threshold_next = cfg.rq_threshold;
      pending_valid  = 0;
    end else begin
      if (apply) begin
        threshold_next = pending;
        if (pending > threshold) steps_up++;
        if (pending < threshold) steps_down++;
      end
      if (total_valid) begin
        fraction = (total_log2 <= 15) ? longint'(total << (15 - total_log2))
                                      : longint'(total >> (total_log2 - 15));
        target = longint'(cfg.rq_target);
        pending = threshold;
        if (fraction > target + 4096) pending = threshold + 1;
        else if (fraction + 4096 < target) pending = threshold - 1;
        if (threshold == 0) pending = 1;
        if (pending < 1) pending = 1;
        if (pending > 7) pending = 7;
        pending_valid = 1;
      end else if (apply) begin
        pending_valid = 0;
      end
    end

    // Requantize with the threshold of this cycle
    total_valid = 0;
    out_valid   = stream_in.valid;
    if (stream_in.valid) begin
      i_bits     = requantize(stream_in.sample.i, threshold);
      q_bits     = requantize(stream_in.sample.q, threshold);
      out_index  = stream_in.index;
      out_sample = {i_bits, q_bits};
      count += i_bits[0] + q_bits[0];
      if (stream_in.index % (64'd1 << log2) == (64'd1 << log2) - 1) begin
        total       = count;
        total_log2  = log2;
        total_valid = 1;
        count       = 0;
      end
    end
    threshold = threshold_next;
  endfunction

  task automatic check_outputs();
    check(status.rq_threshold == 3'(threshold), $sformatf(
          "threshold %0d, model %0d", status.rq_threshold, threshold));
    check(status.ring_write_index == ring_write_index, "write index passed to status");
    check(stream_out.valid == out_valid, "stream valid");
    if (out_valid) begin
      check(
          stream_out.index == out_index && stream_out.sample == out_sample &&
            stream_out.blank == 1'b0,
          $sformatf("sample %0d: %b, model %b", out_index, stream_out.sample, out_sample));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function automatic real gaussian();
    real u1;
    real u2;
    u1 = (real'($urandom) + 1.0) / (FULL_SCALE + 1.0);
    u2 = real'($urandom) / FULL_SCALE;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  function automatic logic signed [3:0] quantize(real x);
    int code;
    code = int'($floor(x));
    if (code < -8) code = -8;
    if (code > 7) code = 7;
    return 4'(code);
  endfunction

  longint unsigned phase;

  task automatic drive_inputs(int unsigned cycle);
    stream_in.valid  = 1'b0;
    stream_in.index  = SIDX_W'($urandom);
    stream_in.sample = sn_raw_sample_t'($urandom);
    if (phase % rate == 0) begin
      stream_in.valid    = 1'b1;
      stream_in.index    = next_index;
      stream_in.sample.i = quantize(sigma * gaussian());
      stream_in.sample.q = quantize(sigma * gaussian());
      next_index++;
    end
    phase++;
    ring_write_index = SIDX_W'({$urandom, $urandom});

    // Slow swings of the input level move the threshold both ways
    sigma = 2.5 + 2.0 * $sin(6.283185307179586 * real'(cycle) / 40000.0);
    if ($urandom_range(19999) == 0) cfg.rq_adaptive = ~cfg.rq_adaptive;
    if ($urandom_range(9999) == 0) cfg.rq_threshold = 3'($urandom);
    if ($urandom_range(9999) == 0) cfg.rq_target = 16'($urandom_range(30000, 8000));
    if ($urandom_range(49999) == 0) cfg.rq_window_log2 = 5'($urandom_range(7));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    longint      reset_at[$];

    seed = seed_from_plusargs("im_requantizer");
    void'($urandom(seed));
    if (!$value$plusargs("rate=%d", rate)) rate = 4;
    checks             = 0;
    errors             = 0;
    steps_up           = 0;
    steps_down         = 0;
    phase              = 0;
    next_index         = 0;
    sigma              = 2.5;
    cfg.rq_adaptive    = 1'b1;
    cfg.rq_threshold   = 3'd3;
    cfg.rq_target      = 16'd20000;
    cfg.rq_window_log2 = 5'($urandom_range(6));
    for (int r = 0; r < RESETS; r++) reset_at.push_back($urandom_range(CYCLES - 2000, 1000));

    rst_n            = 1'b0;
    stream_in        = '0;
    ring_write_index = '0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int c = 0; c < CYCLES; c++) begin
      @(negedge clk);
      if (reset_at.size() > 0 && c == reset_at[0]) begin
        void'(reset_at.pop_front());
        rst_n = 1'b0;
        #1;
        check(stream_out.valid == 1'b0 && status.rq_threshold == 3'd2, "reset values");
        repeat ($urandom_range(
            5, 1
        )) begin
          drive_inputs(c);
          @(negedge clk);
        end

        // The stream restarts at index 0 in the first cycle after reset
        model_reset();
        next_index = 0;
        phase      = 0;
        rst_n      = 1'b1;
      end else begin
        check_outputs();
      end
      drive_inputs(c);
      model_cycle();
    end

    $display("checks %0d errors %0d threshold steps up %0d down %0d", checks, errors, steps_up,
             steps_down);
    check(steps_up > 0 && steps_down > 0, "threshold adapted both ways");
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
