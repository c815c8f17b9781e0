// =============================================================================
// tb_sn_im.sv : blanker, notches and requantizer against the model
// =============================================================================
`timescale 1ns / 1ps

module tb_sn_im;

  import sn_pkg::*;
  import sn_tb_pkg::*;
  import sn_im_model_pkg::*;

  localparam int unsigned WATCHDOG_LIMIT = 2_000_000;
  localparam int unsigned RESETS = 2;
  localparam int unsigned BLANK_CYCLES = 2;
  localparam int unsigned NOTCH_CYCLES = 3;
  localparam real FULL_SCALE = 4294967296.0;
  localparam real TWO_PI = 6.283185307179586;

  // Convergence bound of the specification, in frequency word units
  localparam int unsigned SETTLE_SAMPLES = 8192;
  localparam int unsigned FREQ_BOUND = 8192;
  localparam int unsigned FREQ_RMS_BOUND = 2048;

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
  // Checks
  // ---------------------------------------------------------------------------
  int unsigned checks;
  int unsigned errors;

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $error("[%0t] mismatch: %s", $time, what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stage models and their timing
  // ---------------------------------------------------------------------------
  typedef struct {
    longint unsigned cycle;
    sn_im_sample_t   sample;
  } timed_t;

  typedef struct {
    longint unsigned cycle;
    longint unsigned value;
  } change_t;

  sn_blank_model   blanker;
  sn_notch_model   notch[NUM_NOTCHES];
  timed_t          stage_in[NUM_NOTCHES+1][$];
  change_t         freq_changes[NUM_NOTCHES][$];
  change_t         converged_changes[NUM_NOTCHES][$];
  change_t         count_changes[$];
  longint unsigned model_freq[NUM_NOTCHES];
  bit              model_converged[NUM_NOTCHES];
  longint unsigned model_count;
  longint unsigned cycle_now;
  int unsigned     step_before[NUM_NOTCHES];

  // ---------------------------------------------------------------------------
  // Requantizer model
  // ---------------------------------------------------------------------------
  sn_rq_model  requantizer;
  int unsigned steps_up;
  int unsigned steps_down;

  function automatic void model_reset();
    requantizer.reset();
    blanker.reset();
    for (int n = 0; n < NUM_NOTCHES; n++) begin
      notch[n].reset();
      freq_changes[n].delete();
      converged_changes[n].delete();
      model_freq[n]      = 0;
      model_converged[n] = 0;
    end
    for (int s = 0; s <= NUM_NOTCHES; s++) stage_in[s].delete();
    count_changes.delete();
    model_count = 0;
    for (int n = 0; n < NUM_NOTCHES; n++) step_before[n] = cfg.notch[n].step;
  endfunction

  // One requantizer input, or none, in the present cycle
  function automatic void requantizer_cycle(bit valid, sn_im_sample_t sample);
    requantizer.cycle(valid, sample, cfg.rq_adaptive, cfg.rq_threshold, cfg.rq_target,
                      cfg.rq_window_log2);
    if (requantizer.applied_step > 0) steps_up++;
    if (requantizer.applied_step < 0) steps_down++;
  endfunction

  // The chain in the present cycle, with the settings of this cycle
  function automatic void model_cycle();
    sn_im_sample_t leaving;
    sn_im_sample_t entering;
    bit            rq_valid;
    sn_im_sample_t rq_sample;

    if (stream_in.valid && blanker.push(
            stream_in.index,
            int'(stream_in.sample.i),
            int'(stream_in.sample.q),
            cfg.blank_enable,
            cfg.blank_threshold,
            cfg.blank_pre,
            cfg.blank_post,
            leaving
        )) begin
      stage_in[0].push_back('{cycle: cycle_now + BLANK_CYCLES, sample: leaving});
      if (leaving.blank) begin
        count_changes.push_back('{cycle: cycle_now + BLANK_CYCLES, value: blanker.count});
      end
    end

    for (int n = 0; n < NUM_NOTCHES; n++) begin
      if (!(stage_in[n].size() != 0 && stage_in[n][0].cycle == cycle_now) &&
          !cfg.notch[n].enable) begin
        notch[n].idle(cfg.notch[n].enable, cfg.notch[n].start);
        freq_changes[n].push_back('{cycle: cycle_now + 1, value: notch[n].freq});
      end
      if (stage_in[n].size() != 0 && stage_in[n][0].cycle == cycle_now) begin
        entering = stage_in[n].pop_front().sample;
        stage_in[n+1].push_back('{cycle: cycle_now + NOTCH_CYCLES, sample: notch[n].step(
                                  entering,
                                  cfg.notch[n].enable,
                                  cfg.notch[n].freeze,
                                  cfg.notch[n].radius,
                                  step_before[n],
                                  cfg.notch[n].start
                                  )});
        freq_changes[n].push_back('{cycle: cycle_now + 1, value: notch[n].freq});
        converged_changes[n].push_back('{cycle: cycle_now + 5, value: notch[n].converged});
      end
    end

    for (int n = 0; n < NUM_NOTCHES; n++) step_before[n] = cfg.notch[n].step;

    rq_valid = stage_in[NUM_NOTCHES].size() != 0 &&
        stage_in[NUM_NOTCHES][0].cycle == cycle_now;
    if (rq_valid) rq_sample = stage_in[NUM_NOTCHES].pop_front().sample;
    requantizer_cycle(rq_valid, rq_sample);
  endfunction

  // Status as seen in the present cycle
  function automatic void advance_status();
    for (int n = 0; n < NUM_NOTCHES; n++) begin
      while (freq_changes[n].size() != 0 && freq_changes[n][0].cycle <= cycle_now) begin
        model_freq[n] = freq_changes[n].pop_front().value;
      end
      while (converged_changes[n].size() != 0 && converged_changes[n][0].cycle <= cycle_now) begin
        model_converged[n] = converged_changes[n].pop_front().value != 0;
      end
    end
    while (count_changes.size() != 0 && count_changes[0].cycle <= cycle_now) begin
      model_count = count_changes.pop_front().value;
    end
  endfunction

  int unsigned blanked_seen;
  int unsigned converged_seen;

  task automatic check_outputs();
    advance_status();
    check(status.rq_threshold == 3'(requantizer.threshold), $sformatf(
          "threshold %0d, model %0d", status.rq_threshold, requantizer.threshold));
    check(status.ring_write_index == ring_write_index, "write index passed to status");
    check(status.blank_count == 32'(model_count), $sformatf(
          "blank count %0d, model %0d", status.blank_count, model_count));
    for (int n = 0; n < NUM_NOTCHES; n++) begin
      check(status.notch_freq[n] == NOTCH_FREQ_W'(model_freq[n]), $sformatf(
            "notch %0d frequency %05x, model %05x", n, status.notch_freq[n], model_freq[n]));
      check(status.notch_converged[n] == model_converged[n], $sformatf(
            "notch %0d converged %0b, model %0b", n, status.notch_converged[n],
            model_converged[n]));
      if (status.notch_converged[n]) converged_seen++;
    end
    check(stream_out.valid == requantizer.out_valid, "stream valid");
    if (requantizer.out_valid) begin
      check(stream_out.index == requantizer.out_index
              && stream_out.sample == requantizer.out_sample
              && stream_out.blank == requantizer.out_blank,
            $sformatf("sample %0d: %b blank %0b, model %b blank %0b", requantizer.out_index,
                      stream_out.sample, stream_out.blank, requantizer.out_sample,
                      requantizer.out_blank));
      if (requantizer.out_blank) blanked_seen++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus: noise, CW jammers and pulse pairs
  // ---------------------------------------------------------------------------
  int unsigned     rate;
  longint unsigned next_index;
  longint unsigned sample_count;
  longint unsigned phase;
  real             sigma;
  real             jammer_amplitude[NUM_NOTCHES];
  real             jammer_freq[NUM_NOTCHES];
  real             jammer_phase[NUM_NOTCHES];
  real             pulse_amplitude;
  real             pulse_width;
  real             pulse_spacing;
  real             pulse_freq;
  longint          pulse_start;
  int unsigned     pulse_pairs;

  // Burst train: bursts of burst_length samples every burst_period samples
  bit              train_on;
  longint          train_start;
  longint          train_end;
  int unsigned     burst_length;
  int unsigned     burst_period;
  real             burst_amplitude;

  function automatic real gaussian();
    real u1;
    real u2;
    u1 = (real'($urandom) + 1.0) / (FULL_SCALE + 1.0);
    u2 = real'($urandom) / FULL_SCALE;
    return $sqrt(-2.0 * $ln(u1)) * $cos(TWO_PI * u2);
  endfunction

  function automatic logic signed [3:0] quantize(real x);
    int code;
    code = int'($floor(x));
    if (code < -8) code = -8;
    if (code > 7) code = 7;
    return 4'(code);
  endfunction

  // Pulse pair envelope, two Gaussian pulses spaced pulse_spacing apart
  function automatic real envelope(longint k);
    real t0;
    real t1;
    real spread;
    spread = pulse_width / 2.3548;
    t0 = real'(k - pulse_start) / spread;
    t1 = real'(k - pulse_start) - pulse_spacing;
    t1 = t1 / spread;
    return pulse_amplitude * ($exp(-0.5 * t0 * t0) + $exp(-0.5 * t1 * t1));
  endfunction

  task automatic next_sample(output logic signed [3:0] code_i, output logic signed [3:0] code_q);
    real    re;
    real    im;
    real    angle;
    real    level;
    longint k;
    k  = longint'(sample_count);
    re = sigma * gaussian();
    im = sigma * gaussian();
    for (int j = 0; j < NUM_NOTCHES; j++) begin
      angle = jammer_phase[j] + TWO_PI * jammer_freq[j] * real'(k);
      re += jammer_amplitude[j] * $cos(angle);
      im += jammer_amplitude[j] * $sin(angle);
    end
    if (pulses_on && k >= pulse_start - 4 * longint'(pulse_width) &&
        k <= pulse_start + longint'(pulse_spacing + 4 * pulse_width)) begin
      level = envelope(k);
      angle = TWO_PI * pulse_freq * real'(k);
      re += level * $cos(angle);
      im += level * $sin(angle);
    end
    if (train_on && k >= train_start && k < train_end
        && (k - train_start) % longint'(burst_period) < longint'(burst_length)) begin
      angle = TWO_PI * pulse_freq * real'(k);
      re += burst_amplitude * $cos(angle);
      im += burst_amplitude * $sin(angle);
    end
    if (k > pulse_start + longint'(pulse_spacing + 4 * pulse_width)) begin
      pulse_start = k + $urandom_range(6000, 600);
      pulse_pairs++;
    end
    code_i = quantize(re);
    code_q = quantize(im);
    sample_count++;
  endtask

  task automatic drive_inputs();
    logic signed [3:0] code_i;
    logic signed [3:0] code_q;
    stream_in.valid  = 1'b0;
    stream_in.index  = SIDX_W'({$urandom, $urandom});
    stream_in.sample = sn_raw_sample_t'($urandom);
    if (phase % rate == 0) begin
      next_sample(code_i, code_q);
      stream_in.valid    = 1'b1;
      stream_in.index    = next_index;
      stream_in.sample.i = code_i;
      stream_in.sample.q = code_q;
      next_index++;
    end
    phase++;
    ring_write_index = SIDX_W'({$urandom, $urandom});
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  // Each segment sets the jammers and the notches. Single jammers at several
  // frequencies, a frequency step, and two jammers at once.
  typedef enum int {
    SEG_CLEAN,
    SEG_ONE_JAMMER,
    SEG_STEP,
    SEG_TWO_JAMMERS,
    SEG_FROZEN,
    SEG_RANDOM
  } segment_e;

  segment_e  segment;
  bit        judged;
  bit        pulses_on;
  logic [NUM_NOTCHES-1:0] enable_pending;
  longint    segment_start;
  int        freq_error_max[NUM_NOTCHES];
  int unsigned settled_checks;
  real         error_squares[NUM_NOTCHES];
  int unsigned error_count[NUM_NOTCHES];

  // Jammer frequency as a frequency word, and the wrapped difference to a word
  function automatic int unsigned freq_word(real cycles_per_sample);
    real turns;
    turns = cycles_per_sample - $floor(cycles_per_sample);
    return int'($floor(turns * 1048576.0 + 0.5)) % 1048576;
  endfunction


  function automatic int word_distance(int unsigned a, int unsigned b);
    int d;
    d = int'((a - b) & 20'hfffff);
    return (d >= 524288) ? d - 1048576 : d;
  endfunction

  function automatic real random_freq();
    return (real'($urandom_range(900)) - 450.0) / 1000.0;
  endfunction

  task automatic start_segment(segment_e kind);
    segment       = kind;
    segment_start = longint'(sample_count);
    if (kind != SEG_STEP) judged = 1;

    // Pulse skirts below the blanking threshold pull the notches, so the
    // segments that judge settling run without pulses.
    pulses_on = kind == SEG_CLEAN || kind == SEG_FROZEN || kind == SEG_RANDOM;
    for (int n = 0; n < NUM_NOTCHES; n++) begin
      cfg.notch[n].freeze = 1'b0;
      cfg.notch[n].radius = 3'($urandom_range(4, 0));
      cfg.notch[n].step   = 4'($urandom_range(7, 5));
    end
    case (kind)
      SEG_CLEAN: begin
        jammer_amplitude = '{0.0, 0.0};
        cfg.notch[0].enable = 1'b0;
        cfg.notch[1].enable = 1'b0;
      end
      SEG_ONE_JAMMER: begin
        jammer_amplitude    = '{3.0 + real'($urandom_range(20)) / 10.0, 0.0};
        jammer_freq[0]      = random_freq();
        cfg.notch[0].enable = 1'b0;
        cfg.notch[0].start  = freq_word(jammer_freq[0] + (real'($urandom_range(200)) - 100.0)
                                        / 1000.0);
        cfg.notch[1].enable = 1'b0;
        enable_pending      = 2'b01;
      end
      SEG_STEP: begin
        jammer_freq[0] = jammer_freq[0] + ((jammer_freq[0] > 0.0) ? -0.1 : 0.1);
      end
      SEG_TWO_JAMMERS: begin
        jammer_amplitude    = '{3.0, 2.5};
        jammer_freq[0]      = random_freq();
        jammer_freq[1]      = jammer_freq[0] + (($urandom_range(1) == 0) ? 0.2 : -0.2);
        cfg.notch[0].enable = 1'b0;
        cfg.notch[1].enable = 1'b0;
        enable_pending      = 2'b11;
        cfg.notch[0].start  = freq_word(jammer_freq[0] + 0.02);
        cfg.notch[1].start  = freq_word(jammer_freq[1] - 0.02);
      end
      SEG_FROZEN: begin
        cfg.notch[0].freeze = 1'b1;
        cfg.notch[1].freeze = 1'b1;
      end
      default: begin
      end
    endcase
    for (int j = 0; j < NUM_NOTCHES; j++) jammer_phase[j] = TWO_PI * real'($urandom) / FULL_SCALE;
  endtask

  // Every segment with a jammer and a running notch must settle near it
  task automatic check_settling();
    longint age;
    age = longint'(sample_count) - segment_start;
    if (age < SETTLE_SAMPLES || !judged) return;
    if (segment == SEG_ONE_JAMMER || segment == SEG_STEP || segment == SEG_TWO_JAMMERS) begin
      for (int n = 0; n < NUM_NOTCHES; n++) begin
        int error;
        if (!cfg.notch[n].enable || jammer_amplitude[n] == 0.0) continue;
        error = word_distance(status.notch_freq[n], freq_word(jammer_freq[n]));
        if (error < 0) error = -error;
        if (error > freq_error_max[n]) freq_error_max[n] = error;
        error_squares[n] += real'(error) * real'(error);
        error_count[n]++;
        settled_checks++;
        check(error <= int'(FREQ_BOUND), $sformatf(
              "notch %0d at %05x, jammer at %05x, %0d samples after the start of segment %s %s", n,
              status.notch_freq[n], freq_word(jammer_freq[n]), age, segment.name(),
              $sformatf("(amplitude %.1f radius %0d step %0d start %05x)", jammer_amplitude[n],
                        cfg.notch[n].radius, cfg.notch[n].step, cfg.notch[n].start)));
      end
    end
  endtask

  // Settings that change at random moments, on top of the segments
  task automatic random_settings();
    if ($urandom_range(29_999) == 0) cfg.blank_enable = ~cfg.blank_enable;
    if ($urandom_range(29_999) == 0) cfg.blank_threshold = 4'($urandom_range(14, 11));
    if ($urandom_range(19_999) == 0) cfg.blank_pre = 3'($urandom);
    if ($urandom_range(19_999) == 0) cfg.blank_post = 8'($urandom);
    if ($urandom_range(9_999) == 0) cfg.rq_adaptive = ~cfg.rq_adaptive;
    if ($urandom_range(9_999) == 0) cfg.rq_threshold = 3'($urandom);
    if ($urandom_range(9_999) == 0) cfg.rq_target = 16'($urandom_range(30000, 8000));
    // A notch loads its start word only while it is off, so it is switched on
    // some samples after the segment has set the word.
    if (enable_pending != '0 && longint'(sample_count) - segment_start >= 16) begin
      for (int n = 0; n < NUM_NOTCHES; n++) begin
        if (enable_pending[n]) cfg.notch[n].enable = 1'b1;
      end
      enable_pending = '0;
    end
    if (segment == SEG_RANDOM) begin
      for (int n = 0; n < NUM_NOTCHES; n++) begin
        if ($urandom_range(2_999) == 0) cfg.notch[n].enable = ~cfg.notch[n].enable;
        if ($urandom_range(2_999) == 0) cfg.notch[n].freeze = ~cfg.notch[n].freeze;
        if ($urandom_range(2_999) == 0) cfg.notch[n].radius = 3'($urandom);
        if ($urandom_range(2_999) == 0) cfg.notch[n].step = 4'($urandom);
        if ($urandom_range(2_999) == 0) cfg.notch[n].start = 20'($urandom);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Burst train
  // ---------------------------------------------------------------------------
  // Noise alone settles the threshold, then long blanked bursts cover most
  // samples for many windows. The threshold must stay in the range that it
  // took while settled, through the train and after it.
  localparam int unsigned TRAIN_WINDOW_LOG2 = 10;
  localparam int unsigned SETTLE_SAMPLES_TRAIN = 65536;
  localparam int unsigned TRAIN_SAMPLES = 122880;
  localparam int unsigned AFTER_SAMPLES = 8192;

  int unsigned settled_min;
  int unsigned settled_max;
  int unsigned train_min;
  int unsigned train_max;
  int unsigned train_checks;

  task automatic burst_train_setup();
    sigma               = 1.6;
    cfg                 = '0;
    cfg.blank_enable    = 1'b1;
    cfg.blank_threshold = 4'd12;
    cfg.blank_pre       = 3'd4;
    cfg.blank_post      = 8'd40;
    cfg.rq_adaptive     = 1'b1;
    cfg.rq_threshold    = 3'd2;
    cfg.rq_target       = 16'd12000;
    cfg.rq_window_log2  = 5'(TRAIN_WINDOW_LOG2);
    jammer_amplitude    = '{0.0, 0.0};
    pulses_on           = 1'b0;
    train_on            = 1'b1;
    train_start         = longint'(SETTLE_SAMPLES_TRAIN);
    train_end           = longint'(SETTLE_SAMPLES_TRAIN + TRAIN_SAMPLES);
    burst_length        = 3000;
    burst_period        = 4000;
    burst_amplitude     = 12.0;
    settled_min         = 7;
    settled_max         = 0;
    train_min           = 7;
    train_max           = 0;
    train_checks        = 0;
  endtask

  // The settled range is taken over the second half of the noise alone, and
  // the train is judged until the end of the run.
  task automatic burst_train_watch();
    int unsigned t;
    t = status.rq_threshold;
    if (sample_count >= SETTLE_SAMPLES_TRAIN / 2 && sample_count < SETTLE_SAMPLES_TRAIN) begin
      if (t < settled_min) settled_min = t;
      if (t > settled_max) settled_max = t;
    end
    if (sample_count >= SETTLE_SAMPLES_TRAIN) begin
      if (t < train_min) train_min = t;
      if (t > train_max) train_max = t;
      train_checks++;
    end
  endtask

  task automatic burst_train_run();
    int unsigned cycles;
    cycles = (SETTLE_SAMPLES_TRAIN + TRAIN_SAMPLES + AFTER_SAMPLES) * rate;
    burst_train_setup();
    rst_n            = 1'b0;
    stream_in        = '0;
    ring_write_index = '0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n     = 1'b1;
    cycle_now = 0;
    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);
      check_outputs();
      burst_train_watch();
      drive_inputs();
      model_cycle();
      cycle_now++;
    end
    $display("burst train: settled threshold %0d to %0d, during and after the train %0d to %0d",
             settled_min, settled_max, train_min, train_max);
    $display("checks %0d errors %0d, blanked samples %0d", checks, errors, blanked_seen);
    check(settled_min <= settled_max, "settled range seen");
    check(train_checks > 0 && train_min >= settled_min && train_max <= settled_max, $sformatf(
          "threshold %0d to %0d in the train, settled %0d to %0d", train_min, train_max,
          settled_min, settled_max));
    check(blanked_seen > TRAIN_SAMPLES / 2, "most of the train blanked");
  endtask

  // ---------------------------------------------------------------------------
  // Notch windows
  // ---------------------------------------------------------------------------
  // Both notches are on from before the first sample after reset, and each is
  // off for the samples OFF_FIRST to OFF_LAST as they enter it, so the window
  // that ends with sample 3071 ends with the notch off and the next one is on
  // throughout. Every window end is judged by the rule from the model's
  // gradient signs and compared with the model's flag, and the RTL flag is
  // compared with the model's in every cycle.
  localparam int unsigned     WINDOW_SAMPLES = 1024;
  localparam int unsigned     WINDOWS_RUN    = 6;
  localparam longint unsigned OFF_FIRST      = 2982;
  localparam longint unsigned OFF_LAST       = 3071;

  longint      last_entered[NUM_NOTCHES];
  int          rule_sum[NUM_NOTCHES];
  int unsigned rule_on[NUM_NOTCHES];
  bit          rule_flag[NUM_NOTCHES][$];

  task automatic notch_windows_switch(output longint entering[NUM_NOTCHES]);
    for (int n = 0; n < NUM_NOTCHES; n++) begin
      entering[n] = -1;
      if (stage_in[n].size() != 0 && stage_in[n][0].cycle == cycle_now) begin
        entering[n] = longint'(stage_in[n][0].sample.index);
        cfg.notch[n].enable = !(entering[n] >= longint'(OFF_FIRST) &&
                                entering[n] <= longint'(OFF_LAST));
      end else if (last_entered[n] == longint'(OFF_LAST)) begin
        cfg.notch[n].enable = 1'b1;
      end
    end
  endtask

  task automatic notch_windows_judge(longint entering[NUM_NOTCHES]);
    for (int n = 0; n < NUM_NOTCHES; n++) begin
      longint unsigned index;
      bit              expected;
      if (entering[n] < 0) continue;
      index           = longint'(entering[n]);
      last_entered[n] = entering[n];
      if (index % WINDOW_SAMPLES == 0) begin
        rule_sum[n] = 0;
        rule_on[n]  = 0;
      end
      rule_sum[n] += notch[n].gradient_of(index);
      rule_on[n]  += cfg.notch[n].enable;
      if (index % WINDOW_SAMPLES == WINDOW_SAMPLES - 1) begin
        expected = rule_on[n] == WINDOW_SAMPLES && rule_sum[n] >= -64 && rule_sum[n] <= 64;
        rule_flag[n].push_back(expected);
        $display("notch %0d window %0d: %0d samples on, sum of g %0d, flag %0b, model %0b", n,
                 index / WINDOW_SAMPLES, rule_on[n], rule_sum[n], expected, notch[n].converged);
        check(notch[n].converged == expected, $sformatf(
              "notch %0d window %0d: model flag %0b, rule %0b", n, index / WINDOW_SAMPLES,
              notch[n].converged, expected));
      end
    end
  endtask

  task automatic notch_windows_run();
    int unsigned cycles;
    longint      entering[NUM_NOTCHES];
    cycles = (WINDOWS_RUN * WINDOW_SAMPLES + 16) * rate;
    sigma            = 1.6;
    jammer_amplitude = '{0.0, 0.0};
    pulses_on        = 1'b0;
    cfg.blank_enable = 1'b0;
    for (int n = 0; n < NUM_NOTCHES; n++) begin
      cfg.notch[n].enable = 1'b1;
      cfg.notch[n].freeze = 1'b0;
      cfg.notch[n].radius = 3'd2;
      cfg.notch[n].step   = 4'd6;
      cfg.notch[n].start  = 20'(freq_word(0.1 + 0.2 * n));
      last_entered[n]     = -1;
      rule_sum[n]         = 0;
      rule_on[n]          = 0;
    end
    rst_n            = 1'b0;
    stream_in        = '0;
    ring_write_index = '0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n     = 1'b1;
    cycle_now = 0;
    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);
      check_outputs();
      notch_windows_switch(entering);
      drive_inputs();
      model_cycle();
      notch_windows_judge(entering);
      cycle_now++;
    end

    // Windows 0 and 3 are the two cases, window 2 ends with the notch off
    for (int n = 0; n < NUM_NOTCHES; n++) begin
      check(rule_flag[n].size() == WINDOWS_RUN, $sformatf(
            "notch %0d: %0d windows judged", n, rule_flag[n].size()));
      if (rule_flag[n].size() < 4) continue;
      check(rule_flag[n][0] && rule_flag[n][3], $sformatf(
            "notch %0d: the rule gives %0b for window 0 and %0b for window 3, the cases are not reached",
            n, rule_flag[n][0], rule_flag[n][3]));
      check(!rule_flag[n][2], $sformatf("notch %0d: window 2 judged with the notch off", n));
    end
    $display("notch windows: checks %0d errors %0d", checks, errors);
  endtask

  // ---------------------------------------------------------------------------
  // Requantizer settings in every cycle
  // ---------------------------------------------------------------------------
  // The target and the fixed threshold take a new value in every cycle and the
  // mode drops for single cycles. The blanked weight, the step and the apply
  // are then each checked on the cycle from which they take their setting.
  // Short bursts blank part of most windows.
  localparam int unsigned SETTINGS_SAMPLES = 40000;
  localparam int unsigned ADAPTIVE_OFF_ODDS = 24;

  int unsigned step_windows;
  int unsigned skipped_steps;
  int unsigned cleared_after_step;

  task automatic requantizer_settings_setup();
    sigma               = 1.6;
    cfg                 = '0;
    cfg.blank_enable    = 1'b1;
    cfg.blank_threshold = 4'd12;
    cfg.blank_pre       = 3'd2;
    cfg.blank_post      = 8'd4;
    cfg.rq_adaptive     = 1'b1;
    cfg.rq_threshold    = 3'd2;
    cfg.rq_target       = 16'd20000;
    cfg.rq_window_log2  = 5'($urandom_range(5, 0));
    jammer_amplitude    = '{0.0, 0.0};
    pulses_on           = 1'b0;
    train_on            = 1'b1;
    train_start         = 100;
    train_end           = longint'(SETTINGS_SAMPLES);
    burst_length        = 6;
    burst_period        = 40;
    burst_amplitude     = 12.0;
    step_windows        = 0;
    skipped_steps       = 0;
    cleared_after_step  = 0;
  endtask

  task automatic requantizer_settings_run();
    int unsigned cycles;
    bit          step_now;
    bit          step_previous;
    cycles = SETTINGS_SAMPLES * rate;
    requantizer_settings_setup();
    rst_n            = 1'b0;
    stream_in        = '0;
    ring_write_index = '0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n         = 1'b1;
    cycle_now     = 0;
    step_previous = 0;
    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);
      check_outputs();
      cfg.rq_target    = 16'($urandom);
      cfg.rq_threshold = 3'($urandom);
      cfg.rq_adaptive  = $urandom_range(ADAPTIVE_OFF_ODDS - 1) != 0;

      // The model steps in the cycle after a window end sample enters
      step_now = requantizer.total_valid;
      if (step_now) step_windows++;
      if (step_now && !cfg.rq_adaptive) skipped_steps++;
      if (step_previous && !cfg.rq_adaptive) cleared_after_step++;
      drive_inputs();
      model_cycle();
      step_previous = step_now && cfg.rq_adaptive;
      cycle_now++;
    end
    $display("requantizer settings: %0d window steps, %0d skipped, %0d with the mode off next",
             step_windows, skipped_steps, cleared_after_step);
    $display("checks %0d errors %0d, threshold steps up %0d down %0d, blanked samples %0d", checks,
             errors, steps_up, steps_down, blanked_seen);
    check(step_windows > 0 && skipped_steps > 0 && cleared_after_step > 0,
          "steps with the mode off in their own cycle and in the next one");
    check(steps_up > 0 && steps_down > 0 && blanked_seen > 0,
          "threshold adapted both ways with blanked samples");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    int unsigned segment_samples;
    int unsigned cycles;
    longint      reset_at[$];
    segment_e    plan[$];
    bit          reset_now;
    string       scenario;

    seed = seed_from_plusargs("im_chain");
    void'($urandom(seed));
    if (!$value$plusargs("rate=%d", rate)) rate = 4;
    if (!$value$plusargs("segment_samples=%d", segment_samples)) segment_samples = 16384;
    blanker     = new();
    requantizer = new();
    for (int n = 0; n < NUM_NOTCHES; n++) notch[n] = new();

    plan = '{SEG_CLEAN, SEG_ONE_JAMMER, SEG_STEP, SEG_ONE_JAMMER, SEG_TWO_JAMMERS, SEG_FROZEN,
             SEG_ONE_JAMMER, SEG_RANDOM, SEG_TWO_JAMMERS, SEG_RANDOM};
    cycles = plan.size() * segment_samples * rate;

    checks          = 0;
    errors          = 0;
    steps_up        = 0;
    steps_down      = 0;
    blanked_seen    = 0;
    converged_seen  = 0;
    settled_checks  = 0;
    freq_error_max  = '{0, 0};
    error_squares   = '{0.0, 0.0};
    error_count     = '{0, 0};
    phase           = 0;
    next_index      = 0;
    sample_count    = 0;
    sigma           = 1.6;
    pulse_amplitude = 12.0;
    pulse_width     = 3.5 * 98.208 / real'(rate);
    pulse_spacing   = 12.0 * 98.208 / real'(rate);
    pulse_freq      = 0.13;
    pulse_start     = 1000;
    pulse_pairs     = 0;
    cfg                 = '0;
    cfg.blank_enable    = 1'b1;
    cfg.blank_threshold = 4'd12;
    cfg.blank_pre       = 3'd4;
    cfg.blank_post      = 8'd40;
    cfg.rq_adaptive     = 1'b1;
    cfg.rq_threshold    = 3'd3;
    cfg.rq_target       = 16'd20000;
    cfg.rq_window_log2  = 5'($urandom_range(8, 4));
    enable_pending      = '0;
    train_on            = 1'b0;
    if ($value$plusargs("scenario=%s", scenario) && scenario == "notch_windows") begin
      notch_windows_run();
      if (errors == 0 && checks > 0) $display("TEST PASSED");
      else $display("TEST FAILED");
      $finish;
    end
    if (scenario == "burst_train") begin
      burst_train_run();
      if (errors == 0 && checks > 0) $display("TEST PASSED");
      else $display("TEST FAILED");
      $finish;
    end
    if (scenario == "requantizer_settings") begin
      requantizer_settings_run();
      if (errors == 0 && checks > 0) $display("TEST PASSED");
      else $display("TEST FAILED");
      $finish;
    end
    start_segment(plan.pop_front());
    for (int r = 0; r < RESETS; r++) reset_at.push_back($urandom_range(cycles - 4000, 2000));

    rst_n            = 1'b0;
    stream_in        = '0;
    ring_write_index = '0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n     = 1'b1;
    cycle_now = 0;

    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);
      reset_now = 0;
      foreach (reset_at[r]) if (reset_at[r] == c) reset_now = 1;
      if (reset_now) begin
        rst_n = 1'b0;
        #1;
        check(stream_out.valid == 1'b0 && status.rq_threshold == 3'd2 &&
                status.blank_count == '0 && status.notch_freq == '0 &&
                status.notch_converged == '0,
              "reset values");
        repeat ($urandom_range(5, 1)) begin
          drive_inputs();
          @(negedge clk);
        end

        // The stream restarts at index 0 in the first cycle after reset, and
        // the notches restart from frequency word 0, so settling is not judged
        // until a segment loads a start word again.
        model_reset();
        judged     = 0;
        next_index = 0;
        phase      = 0;
        cycle_now  = 0;
        rst_n      = 1'b1;
      end else begin
        check_outputs();
        check_settling();
      end
      if (sample_count - segment_start >= segment_samples && plan.size() != 0) begin
        start_segment(plan.pop_front());
      end
      random_settings();
      drive_inputs();
      model_cycle();
      cycle_now++;
    end

    $display("checks %0d errors %0d, threshold steps up %0d down %0d", checks, errors, steps_up,
             steps_down);
    $display("blanked samples %0d in %0d pulse pairs, converged cycles %0d", blanked_seen,
             pulse_pairs, converged_seen);
    $display("settling checks %0d, largest frequency error %0d and %0d words (bound %0d)",
             settled_checks, freq_error_max[0], freq_error_max[1], FREQ_BOUND);
    for (int n = 0; n < NUM_NOTCHES; n++) begin
      real rms;
      rms = (error_count[n] == 0) ? 0.0 : $sqrt(error_squares[n] / real'(error_count[n]));
      $display("notch %0d rms frequency error %.0f words over %0d samples (bound %0d)", n, rms,
               error_count[n], FREQ_RMS_BOUND);
      check(rms <= real'(FREQ_RMS_BOUND), $sformatf("notch %0d rms frequency error %.0f", n, rms));
    end
    check(steps_up > 0 && steps_down > 0, "threshold adapted both ways");
    check(blanked_seen > 0 && converged_seen > 0 && settled_checks > 0,
          "blanking, convergence and settling seen");
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
