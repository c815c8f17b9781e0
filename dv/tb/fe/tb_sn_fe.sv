// =============================================================================
// tb_sn_fe.sv : band ingress, cadence, histograms and closed gain loop
// =============================================================================
`timescale 1ns / 1ps

module tb_sn_fe;

  import sn_pkg::*;
  import sn_build_pkg::*;
  import sn_tb_pkg::*;

  localparam int unsigned WATCHDOG_LIMIT = 2_000_000;
  localparam real FULL_SCALE = 4294967296.0;

  // ---------------------------------------------------------------------------
  // Run settings
  // ---------------------------------------------------------------------------
  int unsigned                                cycles;
  int unsigned                                resets;
  int unsigned                                fault_per_mille;
  int unsigned                                command_per_mille;
  bit                                         agc_mode;
  bit                                         agc_limits;
  int unsigned                                agc_target;
  int unsigned                                agc_shift;
  int unsigned                                window_log2_setting;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic                                       clk;
  logic                                       rst_n;
  logic           [NUM_BANDS-1:0]             band_valid;
  sn_raw_sample_t [NUM_BANDS-1:0]             band_sample;
  logic           [NUM_BANDS-1:0][GAIN_W-1:0] gain;
  sn_fe_cfg_t     [NUM_BANDS-1:0]             cfg;
  sn_fe_cmd_t     [NUM_BANDS-1:0]             cmd;
  logic           [NUM_BANDS-1:0]             band_owner;
  sn_fe_status_t  [NUM_BANDS-1:0]             status;
  sn_events_t     [          1:0]             events;
  sn_fe_stream_t  [NUM_BANDS-1:0]             stream;
  logic           [   TICK_W-1:0]             tick;
  logic           [NUM_BANDS-1:0][TICK_W-1:0] last_tick;
  logic           [NUM_BANDS-1:0][SIDX_W-1:0] last_index;

  sn_fe u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .band_valid_i (band_valid),
      .band_sample_i(band_sample),
      .gain_o       (gain),
      .cfg_i        (cfg),
      .cmd_i        (cmd),
      .band_owner_i (band_owner),
      .status_o     (status),
      .events_o     (events),
      .stream_o     (stream),
      .tick_o       (tick),
      .last_tick_o  (last_tick),
      .last_index_o (last_index)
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
  // Reference model, one state per band, values expected in the next cycle
  // ---------------------------------------------------------------------------
  typedef struct {
    longint unsigned count;
    bit              started;
    bit              armed;
    longint unsigned last_sample_tick;
    bit              error;
    bit              error_event;
    bit              stream_valid;
    longint unsigned stream_index;
    byte             stream_i;
    byte             stream_q;
    int unsigned     acc_i[16];
    int unsigned     acc_q[16];
    int unsigned     pub_i[16];
    int unsigned     pub_q[16];
    int unsigned     pub_seq;
    int unsigned     gain;
    bit              pending_valid;
    int unsigned     pending;
    longint unsigned next_strobe;
    real             sigma;
    int unsigned     windows;
    longint unsigned outer_late;
    longint unsigned total_late;
  } band_model_t;

  band_model_t                                 model               [NUM_BANDS];
  longint unsigned                             model_tick;
  bit              [          1:0]             event_expected;
  int unsigned                                 checks;
  int unsigned                                 errors;
  int unsigned                                 cadence_errors_seen;
  int unsigned                                 publications_seen;
  int unsigned                                 gain_steps_seen;
  int unsigned                                 clamps_low;
  int unsigned                                 clamps_high;
  logic            [NUM_BANDS-1:0][GAIN_W-1:0] gain_before;

  function automatic int clamp_log2(int value);
    if (value < 4) return 4;
    if (value > 23) return 23;
    return value;
  endfunction

  function automatic longint unsigned scaled_fraction(longint unsigned count, int log2);
    if (log2 <= 15) return count << (15 - log2);
    return count >> (log2 - 15);
  endfunction

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $error("[%0t] mismatch: %s", $time, what);
    end
  endtask

  function automatic void model_reset();
    for (int b = 0; b < NUM_BANDS; b++) begin
      model[b].count         = 0;
      model[b].started       = 0;
      model[b].armed         = 0;
      model[b].error         = 0;
      model[b].error_event   = 0;
      model[b].stream_valid  = 0;
      model[b].pub_seq       = 0;
      model[b].gain          = 128;
      model[b].pending_valid = 0;
      for (int k = 0; k < 16; k++) begin
        model[b].acc_i[k] = 0;
        model[b].acc_q[k] = 0;
        model[b].pub_i[k] = 0;
        model[b].pub_q[k] = 0;
      end
    end
    model_tick     = 0;
    event_expected = '0;
  endfunction

  // Histogram count of the sample on the stream this cycle
  function automatic void model_count(int b, bit restart);
    int              log2;
    int              bin_i;
    int              bin_q;
    longint unsigned window;
    longint unsigned outer;
    longint          error;
    longint          step;
    longint          stepped;
    if (restart) begin
      for (int k = 0; k < 16; k++) begin
        model[b].acc_i[k] = 0;
        model[b].acc_q[k] = 0;
      end
      return;
    end
    if (!model[b].stream_valid) return;
    log2   = clamp_log2(window_log2_setting);
    window = 64'd1 << log2;
    bin_i  = model[b].stream_i + 8;
    bin_q  = model[b].stream_q + 8;
    model[b].acc_i[bin_i]++;
    model[b].acc_q[bin_q]++;
    if (model[b].stream_index % window != window - 1) return;

    // Window end: publish and run the gain loop
    model[b].pub_i   = model[b].acc_i;
    model[b].pub_q   = model[b].acc_q;
    model[b].pub_seq = (model[b].pub_seq + 1) % 65536;
    for (int k = 0; k < 16; k++) begin
      model[b].acc_i[k] = 0;
      model[b].acc_q[k] = 0;
    end
    outer = 0;
    foreach (model[b].pub_i[k]) begin
      if (k <= 1 || k >= 14) outer += model[b].pub_i[k] + model[b].pub_q[k];
    end
    model[b].windows++;
    if (model[b].windows > 100) begin
      model[b].outer_late += outer;
      model[b].total_late += 2 * window;
    end
    if (cfg[b].agc_enable) begin
      error   = longint'(scaled_fraction(outer, log2)) - longint'(cfg[b].agc_target);
      step    = error >>> cfg[b].agc_shift;
      stepped = longint'(model[b].gain) - step;
      if (stepped < 0) begin
        stepped = 0;
        clamps_low++;
      end
      if (stepped > 255) begin
        stepped = 255;
        clamps_high++;
      end
      model[b].pending       = int'(stepped);
      model[b].pending_valid = 1;
    end
  endfunction

  // Model step for the inputs of one cycle
  function automatic void model_cycle();
    for (int b = 0; b < NUM_BANDS; b++) begin
      int unsigned rate;
      bit          detect;
      bit          error_next;
      int          log2;
      rate = BAND_RATE_DIV[b];
      log2 = clamp_log2(window_log2_setting);

      // Histogram of the sample captured last cycle
      model_count(b, cmd[b].hist_restart);

      // Gain word for the next cycle
      if (!cfg[b].agc_enable) begin
        model[b].pending_valid = 0;
        model[b].gain          = cfg[b].agc_gain_manual;
      end else if (band_valid[b] && model[b].pending_valid &&
                   (model[b].count % (64'd1 << log2)) == 3) begin
        model[b].gain          = model[b].pending;
        model[b].pending_valid = 0;
      end

      // Cadence
      detect = 0;
      if (model[b].armed) begin
        if (band_valid[b] && model_tick - model[b].last_sample_tick < rate) detect = 1;
        if (!band_valid[b] && model_tick - model[b].last_sample_tick == rate) detect = 1;
      end
      error_next = model[b].error || detect;
      if (cmd[b].cadence_clear) begin
        error_next     = 0;
        model[b].armed = band_valid[b];
      end else if (band_valid[b]) begin
        model[b].armed = 1;
      end
      model[b].error_event = error_next && !model[b].error;
      model[b].error = error_next;

      // Capture
      model[b].stream_valid = band_valid[b];
      if (band_valid[b]) begin
        model[b].stream_index = model[b].count;
        model[b].stream_i     = byte'($signed(band_sample[b].i));
        model[b].stream_q     = byte'($signed(band_sample[b].q));
        model[b].count++;
        model[b].started          = 1;
        model[b].last_sample_tick = model_tick;
      end
    end
    model_tick++;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks of the outputs in the present cycle
  // ---------------------------------------------------------------------------
  task automatic check_outputs();
    check(tick == model_tick, $sformatf("tick %0d, model %0d", tick, model_tick));
    event_expected = '0;
    for (int b = 0; b < NUM_BANDS; b++) begin
      if (model[b].error_event) event_expected[band_owner[b]] = 1'b1;
    end
    for (int p = 0; p < 2; p++) begin
      check(events[p].cadence_error == event_expected[p], $sformatf(
            "cadence event of partition %0d", p));
      check(events[p].time_mark == 1'b0 && events[p].access_error == 1'b0, "undriven events zero");
    end
    for (int b = 0; b < NUM_BANDS; b++) begin
      check(stream[b].valid == model[b].stream_valid, $sformatf("band %0d stream valid", b));
      if (model[b].stream_valid) begin
        check(stream[b].index == model[b].stream_index && $signed(stream[b].sample.i
              ) == model[b].stream_i && $signed(stream[b].sample.q) == model[b].stream_q, $sformatf(
              "band %0d stream sample %0d", b, model[b].stream_index));
      end
      check(status[b].sample_index == model[b].count, $sformatf("band %0d sample index", b));
      check(status[b].started == model[b].started, $sformatf("band %0d started", b));
      if (model[b].started) begin
        check(last_index[b] == model[b].count - 1 && last_tick[b] == model[b].last_sample_tick,
              $sformatf("band %0d most recent sample", b));
      end
      check(status[b].cadence_error == model[b].error, $sformatf("band %0d cadence error", b));
      check(status[b].gain == model[b].gain && gain[b] == model[b].gain, $sformatf(
            "band %0d gain %0d, model %0d", b, gain[b], model[b].gain));
      check(status[b].hist_seq == model[b].pub_seq, $sformatf("band %0d hist seq", b));
      for (int k = 0; k < 16; k++) begin
        check(status[b].hist_i[k] == model[b].pub_i[k] && status[b].hist_q[k] == model[b].pub_q[k],
              $sformatf("band %0d hist bin %0d", b, k));
      end
      if (model[b].error_event) cadence_errors_seen++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Front end
  // ---------------------------------------------------------------------------
  function automatic real gaussian();
    real u1;
    real u2;
    u1 = (real'($urandom) + 1.0) / (FULL_SCALE + 1.0);
    u2 = real'($urandom) / FULL_SCALE;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  // Gain applied as 2**((G - 128) / 32), code clamp(floor(a), -8, 7)
  function automatic logic signed [3:0] quantize(real x, int unsigned gain_word);
    real a;
    int  code;
    a    = x * (2.0 ** ((real'(gain_word) - 128.0) / 32.0));
    code = int'($floor(a));
    if (code < -8) code = -8;
    if (code > 7) code = 7;
    return 4'(code);
  endfunction

  function automatic longint unsigned next_gap(int b);
    int unsigned rate;
    rate = BAND_RATE_DIV[b];
    if ($urandom_range(999) < fault_per_mille) return longint'($urandom_range(3 * rate, 1));
    return rate;
  endfunction

  task automatic drive_inputs(bit in_reset);
    for (int b = 0; b < NUM_BANDS; b++) begin
      band_valid[b]  = 1'b0;
      band_sample[b] = sn_raw_sample_t'($urandom);
      cmd[b]         = '0;
      if (!in_reset && $urandom_range(999) < command_per_mille) begin
        cmd[b].cadence_clear = $urandom_range(1);
        cmd[b].hist_restart  = $urandom_range(3) == 0;
      end
      if (model_tick >= model[b].next_strobe || in_reset) begin
        if (model_tick >= model[b].next_strobe) begin
          band_valid[b]        = 1'b1;
          model[b].next_strobe = model_tick + next_gap(b);
        end
        if (agc_mode) begin
          band_sample[b].i = quantize(model[b].sigma * gaussian(), gain_before[b]);
          band_sample[b].q = quantize(model[b].sigma * gaussian(), gain_before[b]);
        end
      end
      if (!agc_mode && $urandom_range(999) < 2) begin
        cfg[b].agc_gain_manual = GAIN_W'($urandom);
      end
    end
    if ($urandom_range(9999) == 0) band_owner = NUM_BANDS'($urandom);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    string       mode;
    longint      reset_at[$];

    seed = seed_from_plusargs("fe_cadence");
    void'($urandom(seed));
    if (!$value$plusargs("mode=%s", mode)) mode = "cadence";
    // The limits mode drives even bands to gain 0 and odd bands to 255. Its
    // signals are strong enough to reach the outer bins at gain 128.
    agc_limits          = (mode == "agc_limits");
    agc_mode            = (mode == "agc") || agc_limits;
    cycles              = agc_limits ? 40_000 : agc_mode ? 160_000 : 60_000;
    resets              = agc_mode ? 0 : 3;
    fault_per_mille     = agc_mode ? 0 : 20;
    command_per_mille   = agc_mode ? 0 : 3;
    agc_target          = 4096;
    agc_shift           = agc_limits ? 2 : 9;
    window_log2_setting = agc_mode ? 7 : $urandom_range(6);
    $display("mode %s, window log2 setting %0d", mode, window_log2_setting);

    checks              = 0;
    errors              = 0;
    cadence_errors_seen = 0;
    clamps_low          = 0;
    clamps_high         = 0;
    band_owner          = NUM_BANDS'($urandom);
    for (int b = 0; b < NUM_BANDS; b++) begin
      cfg[b]                  = '0;
      cfg[b].hist_window_log2 = 5'(window_log2_setting);
      cfg[b].agc_enable       = agc_mode;
      cfg[b].agc_target       = agc_limits ? ((b % 2 == 0) ? 16'h0000 : 16'hFFFF) : 16'(agc_target);
      cfg[b].agc_shift        = 4'(agc_shift);
      cfg[b].agc_gain_manual  = 8'd128;
      model[b].sigma          = (agc_limits ? 3.0 : 1.0) + 0.5 * real'(b);
      model[b].next_strobe    = $urandom_range(BAND_RATE_DIV[b] - 1);
      model[b].windows        = 0;
      model[b].outer_late     = 0;
      model[b].total_late     = 0;
      gain_before[b]          = 8'd128;
    end
    for (int r = 0; r < resets; r++) reset_at.push_back($urandom_range(cycles - 2000, 1000));

    // Reset, with samples on the ports that must be dropped
    rst_n = 1'b0;
    model_reset();
    band_valid  = '0;
    band_sample = '0;
    cmd         = '0;
    repeat (3) begin
      @(negedge clk);
      drive_inputs(1'b1);
      band_valid = '1;
    end

    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);
      if (reset_at.size() > 0 && c == reset_at[0]) begin
        void'(reset_at.pop_front());
        rst_n = 1'b0;
        #1;
        for (int b = 0; b < NUM_BANDS; b++) begin
          check(gain[b] == 8'd128 && stream[b].valid == 1'b0 && status[b].sample_index == '0,
                "reset values");
        end
        repeat ($urandom_range(
            5, 1
        )) begin
          drive_inputs(1'b1);
          band_valid = '1;
          @(negedge clk);
        end

        // A sample in the first cycle after reset is accepted as index 0
        model_reset();
        for (int b = 0; b < NUM_BANDS; b++) model[b].next_strobe = 0;
        rst_n = 1'b1;
      end else begin
        if (c == 0) rst_n = 1'b1;
        check_outputs();
      end
      drive_inputs(1'b0);
      for (int b = 0; b < NUM_BANDS; b++) gain_before[b] = gain[b];
      model_cycle();
    end

    // Both limits of the gain word reached
    if (agc_limits) begin
      $display("gain steps clamped at 0: %0d, at 255: %0d", clamps_low, clamps_high);
      check(clamps_low > 0 && clamps_high > 0, "gain steps clamped at both limits");
      for (int b = 0; b < NUM_BANDS; b++) begin
        check(gain[b] == ((b % 2 == 0) ? 8'd0 : 8'd255), $sformatf(
              "band %0d final gain %0d at the limit of its target", b, gain[b]));
      end
    end

    // Closed-loop settling of the gain loop
    if (agc_mode && !agc_limits) begin
      for (int b = 0; b < NUM_BANDS; b++) begin
        real occupancy;
        occupancy = real'(model[b].outer_late) / real'(model[b].total_late);
        $display("band %0d: sigma %0.2f, final gain %0d, outer occupancy %0.4f (target %0.4f)", b,
                 model[b].sigma, gain[b], occupancy, real'(agc_target) / 65536.0);
        check(
            occupancy > 0.5 * real'(agc_target) / 65536.0 &&
              occupancy < 2.0 * real'(agc_target) / 65536.0,
            $sformatf("band %0d gain loop settles near its target", b));
      end
    end

    $display("checks %0d errors %0d cadence errors raised %0d", checks, errors,
             cadence_errors_seen);
    if (!agc_mode) check(cadence_errors_seen > 0, "faults raised cadence errors");
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
