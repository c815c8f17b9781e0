// =============================================================================
// tb_sn_meas.sv : epochs, PPS and time marks against band schedules
// =============================================================================
`timescale 1ns / 1ps

module tb_sn_meas;

  import sn_pkg::*;
  import sn_build_pkg::*;
  import sn_tb_pkg::*;

  localparam int unsigned WATCHDOG_LIMIT = 2_000_000;
  localparam int unsigned CYCLES = 700_000;
  localparam int unsigned MARK_LATENCY = 5;
  localparam int unsigned MARK_QUEUE = 4;
  localparam int unsigned MARK_SPACING = 18;
  localparam int unsigned TRAIN_EDGES = 40;
  localparam int unsigned EPOCH_LEAD = 16;
  localparam int unsigned EPOCH_PIPE = 3;
  localparam longint NEVER = 64'h7fff_ffff_ffff_ffff;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic                                       clk;
  logic                                       rst_n;
  logic           [   TICK_W-1:0]             tick;
  logic           [NUM_BANDS-1:0]             band_started;
  logic           [NUM_BANDS-1:0][TICK_W-1:0] band_tick;
  logic           [NUM_BANDS-1:0][SIDX_W-1:0] band_index;
  sn_meas_cfg_t                               cfg;
  logic           [          1:0]             mark_enable;
  logic                                       time_mark;
  sn_meas_epoch_t                             epoch;
  logic                                       pps;
  sn_time_mark_t                              stamp;
  logic           [         15:0]             mark_lost;
  sn_events_t     [          1:0]             events;

  sn_meas u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .tick_i        (tick),
      .band_started_i(band_started),
      .band_tick_i   (band_tick),
      .band_index_i  (band_index),
      .cfg_i         (cfg),
      .mark_enable_i (mark_enable),
      .time_mark_i   (time_mark),
      .epoch_o       (epoch),
      .pps_o         (pps),
      .stamp_o       (stamp),
      .mark_lost_o   (mark_lost),
      .events_o      (events)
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
  // Band schedules: sample n of band b is on its port at tick first[b] + n * R
  // ---------------------------------------------------------------------------
  longint first_sample_tick[NUM_BANDS];
  longint model_tick;
  longint meas_set_at;
  longint pps_set_at;

  // First sample at or after tick t, from the schedule alone
  function automatic longint first_at_or_after(int b, longint t);
    longint rate;
    rate = BAND_RATE_DIV[b];
    if (t <= first_sample_tick[b]) return 0;
    return (t - first_sample_tick[b] + rate - 1) / rate;
  endfunction

  // Index reported for tick t by a computation that saw samples up to tick seen
  function automatic longint reported_index(int b, longint t, longint seen);
    if (first_sample_tick[b] > seen) return 0;
    return first_at_or_after(b, t) % (64'd1 << SIDX_W);
  endfunction

  // Anchor ports as the ingress drives them in cycle model_tick
  task automatic drive_bands();
    for (int b = 0; b < NUM_BANDS; b++) begin
      longint rate;
      longint last;
      rate = BAND_RATE_DIV[b];
      if (model_tick - 1 < first_sample_tick[b]) begin
        band_started[b] = 1'b0;
        band_tick[b]    = '0;
        band_index[b]   = '1;
      end else begin
        last            = (model_tick - 1 - first_sample_tick[b]) / rate;
        band_started[b] = 1'b1;
        band_tick[b]    = TICK_W'(first_sample_tick[b] + last * rate);
        band_index[b]   = SIDX_W'(last);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  typedef struct {
    longint                    publish_at;
    bit                        enable_check;
    int unsigned               seq;
    longint                    tick;
    longint sample[NUM_BANDS];
  } epoch_exp_t;

  typedef struct {
    longint                    due;
    bit                        rising;
    longint                    tick;
    int unsigned               seq;
    longint sample[NUM_BANDS];
  } mark_exp_t;

  epoch_exp_t  epoch_pipe      [$];
  bit          epoch_valid;
  epoch_exp_t  epoch_now;
  longint      epoch_next_tick;
  int unsigned epoch_seq;
  longint      pps_next_rise;
  longint      pps_remaining;
  bit          pps_expected;
  bit          pps_before;
  mark_exp_t   mark_pipe       [$];
  mark_exp_t   mark_queue      [$];
  longint      mark_last_out;
  int unsigned marks_lost;
  int unsigned marks_queued;
  int unsigned train_left;
  int unsigned burst_left;
  int unsigned train_lost_before;
  int unsigned trains;
  bit          level_prev;
  int unsigned mark_seq;
  int unsigned checks;
  int unsigned errors;
  int unsigned epochs_seen;
  int unsigned pps_rises;
  int unsigned marks_seen;

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $error("[%0t] mismatch: %s", $time, what);
    end
  endtask

  function automatic void model_reset();
    model_tick      = 0;
    epoch_valid     = 0;
    epoch_pipe      = {};
    epoch_seq       = 0;
    epoch_next_tick = NEVER;
    pps_next_rise   = NEVER;
    pps_remaining   = 0;
    pps_expected    = 0;
    mark_pipe       = {};
    mark_queue      = {};
    mark_last_out   = -longint'(MARK_SPACING);
    marks_lost      = 0;
    mark_seq        = 0;
    train_left      = 0;
    burst_left      = 0;
  endfunction

  // Model step for the inputs of one cycle
  function automatic void model_cycle(bit level_sampled);
    longint interval;
    longint period;

    // Epoch schedule
    if (!cfg.meas_enable) begin
      epoch_next_tick = longint'(cfg.meas_tick);
      epoch_seq       = 0;
    end else if (model_tick >= epoch_next_tick - (EPOCH_LEAD + EPOCH_PIPE)) begin
      epoch_exp_t e;
      e.publish_at = model_tick + EPOCH_PIPE;
      e.seq        = epoch_seq;
      e.tick       = epoch_next_tick;
      for (int b = 0; b < NUM_BANDS; b++) begin
        e.sample[b] = reported_index(b, epoch_next_tick, model_tick - 1);
      end
      epoch_pipe.push_back(e);
      interval        = (cfg.meas_interval < 32768) ? 32768 : longint'(cfg.meas_interval);
      epoch_next_tick = epoch_next_tick + interval;
      epoch_seq       = (epoch_seq + 1) % 65536;
    end
    if (epoch_pipe.size() > 0 && epoch_pipe[0].publish_at == model_tick + 1) begin
      epoch_exp_t e;
      e = epoch_pipe.pop_front();
      if (cfg.meas_enable) begin
        epoch_now   = e;
        epoch_valid = 1;
      end
    end
    if (!cfg.meas_enable) epoch_valid = 0;

    // PPS, rising tick compared one cycle ahead
    if (!cfg.pps_enable) begin
      pps_next_rise = longint'(cfg.pps_tick);
      pps_remaining = 0;
    end else if (model_tick + 1 >= pps_next_rise) begin
      period        = (cfg.pps_period == 0) ? 1 : longint'(cfg.pps_period);
      pps_remaining = cfg.pps_width;
      pps_next_rise = pps_next_rise + period;
    end else if (pps_remaining > 0) begin
      pps_remaining--;
    end
    pps_expected = cfg.pps_enable && pps_remaining != 0;

    // Time mark stamped with the cycle at whose end the pin was sampled
    if (model_tick >= 1 && level_sampled != level_prev) begin
      mark_exp_t m;
      m.due    = model_tick + MARK_LATENCY;
      m.rising = level_sampled;
      m.tick   = model_tick;
      m.seq    = mark_seq;
      for (int b = 0; b < NUM_BANDS; b++) begin
        m.sample[b] = reported_index(b, model_tick, model_tick + 1);
      end
      mark_pipe.push_back(m);
      mark_seq = (mark_seq + 1) % 65536;
    end
    level_prev = level_sampled;
    model_tick++;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks of the outputs in the present cycle
  // ---------------------------------------------------------------------------
  mark_exp_t expected_mark;

  task automatic check_outputs();
    bit due;
    check(pps == pps_expected, $sformatf("pps %0b, expected %0b", pps, pps_expected));
    if (pps && !pps_before) pps_rises++;
    pps_before = pps;
    check(epoch.valid == epoch_valid, "epoch valid");
    if (epoch_valid && epoch.valid) begin
      bit same;
      same = epoch.seq == 16'(epoch_now.seq) && epoch.tick == TICK_W'(epoch_now.tick);
      for (int b = 0; b < NUM_BANDS; b++) begin
        same &= epoch.sample[b] == SIDX_W'(epoch_now.sample[b]);
      end
      check(same, $sformatf("epoch %0d tick %0d", epoch_now.seq, epoch_now.tick));
      if (epoch_now.publish_at == model_tick) begin
        epochs_seen++;
        check(model_tick <= epoch_now.tick - EPOCH_LEAD, "epoch published ahead of its tick");
      end
    end
    // Stamp queue: the head leaves once MARK_SPACING clocks have passed since
    // the previous stamp, a new stamp passes straight through an empty queue,
    // and a stamp that finds the queue full is lost.
    due = 0;
    if (mark_pipe.size() > 0 && mark_pipe[0].due == model_tick) begin
      mark_exp_t arrived;
      arrived = mark_pipe.pop_front();
      if (model_tick - mark_last_out >= MARK_SPACING && mark_queue.size() == 0) begin
        expected_mark = arrived;
        due = 1;
      end else begin
        if (model_tick - mark_last_out >= MARK_SPACING) begin
          expected_mark = mark_queue.pop_front();
          due = 1;
        end
        if (mark_queue.size() < MARK_QUEUE) begin
          mark_queue.push_back(arrived);
          marks_queued++;
        end else begin
          marks_lost++;
        end
      end
    end else if (mark_queue.size() > 0 && model_tick - mark_last_out >= MARK_SPACING) begin
      expected_mark = mark_queue.pop_front();
      due = 1;
    end
    if (due) mark_last_out = model_tick;

    check(stamp.valid == due, "stamp valid");
    if (due && stamp.valid) begin
      bit same;
      same = stamp.rising == expected_mark.rising &&
             stamp.tick == TICK_W'(expected_mark.tick) &&
             stamp.seq == 16'(expected_mark.seq);
      for (int b = 0; b < NUM_BANDS; b++) begin
        same &= stamp.sample[b] == SIDX_W'(expected_mark.sample[b]);
      end
      check(same, $sformatf("mark %0d at tick %0d", expected_mark.seq, expected_mark.tick));
      marks_seen++;
    end
    check(mark_lost == 16'(marks_lost), $sformatf(
          "lost marks %0d, expected %0d", mark_lost, marks_lost));
    for (int p = 0; p < 2; p++) begin
      check(events[p].time_mark == (due && mark_enable[p]), $sformatf(
            "partition %0d time-mark event", p));
      check(events[p].cadence_error == 1'b0 && events[p].ring_overrun == 1'b0,
            "undriven events zero");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function automatic void pick_band_starts();
    for (int b = 0; b < NUM_BANDS; b++) begin
      first_sample_tick[b] = (b == NUM_BANDS - 1) ? $urandom_range(120_000, 40_000) :
          $urandom_range(64);
    end
  endfunction

  task automatic program_epochs();
    cfg.meas_enable = 1'b0;
    cfg.meas_tick = TICK_W'(model_tick + $urandom_range(20_000, 40));
    meas_set_at = model_tick;
    cfg.meas_interval = ($urandom_range(3) == 0) ? 32'($urandom_range(32767)) :
        32'($urandom_range(40_000, 32_768));
  endtask

  task automatic program_pps();
    cfg.pps_enable = 1'b0;
    cfg.pps_tick = TICK_W'(model_tick + $urandom_range(5_000, 40));
    pps_set_at = model_tick;
    cfg.pps_period = ($urandom_range(7) == 0) ? 32'($urandom_range(3)) :
        32'($urandom_range(30_000, 500));
    cfg.pps_width = 32'($urandom_range(cfg.pps_period + 2));
  endtask

  task automatic drive_inputs();
    // Reprogram with the enable low, and set it no earlier than two cycles
    // after the tick, as the schedules require
    if (cfg.meas_enable == 1'b0 && model_tick >= meas_set_at + 2 && $urandom_range(3) == 0) begin
      cfg.meas_enable = 1'b1;
    end else if ($urandom_range(199_999) == 0) begin
      program_epochs();
    end
    if (cfg.pps_enable == 1'b0 && model_tick >= pps_set_at + 2 && $urandom_range(3) == 0) begin
      cfg.pps_enable = 1'b1;
    end else if ($urandom_range(49_999) == 0) begin
      program_pps();
    end
    if ($urandom_range(9_999) == 0) cfg.pps_width = 32'($urandom_range(cfg.pps_period + 2));
    if ($urandom_range(20_000) == 0) mark_enable = 2'($urandom);

    // Trains of edges exactly MARK_SPACING clocks apart must lose nothing
    if (train_left == 0 && mark_queue.size() == 0 && mark_pipe.size() == 0 &&
        $urandom_range(29_999) == 0) begin
      train_left        = TRAIN_EDGES;
      train_lost_before = marks_lost;
    end
    if (train_left > 0) begin
      if (model_tick % MARK_SPACING == 0) begin
        time_mark = ~time_mark;
        train_left--;
        if (train_left == 0) begin
          trains++;
          check(mark_lost == 16'(train_lost_before), "mark lost in a train at the stated spacing");
        end
      end
      return;
    end

    // Bursts that overflow the stamp queue
    if (burst_left == 0 && $urandom_range(19_999) == 0) begin
      burst_left = $urandom_range(12, 6);
    end
    if (burst_left > 0) begin
      if ($urandom_range(1) == 0) begin
        time_mark = ~time_mark;
        burst_left--;
      end
      return;
    end

    // Isolated edges and bursts of edges one clock apart
    if ($urandom_range(999) == 0 || (model_tick % 16 < 3 && $urandom_range(2_999) < 3)) begin
      time_mark = ~time_mark;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    longint      reset_at[$];

    seed = seed_from_plusargs("meas_epochs");
    void'($urandom(seed));
    checks      = 0;
    errors      = 0;
    epochs_seen = 0;
    pps_rises   = 0;
    marks_seen  = 0;
    marks_queued = 0;
    trains      = 0;
    mark_enable = 2'b11;
    reset_at.push_back($urandom_range(300_000, 200_000));

    rst_n     = 1'b0;
    cfg       = '0;
    time_mark = $urandom_range(1);
    model_reset();
    pick_band_starts();
    program_epochs();
    program_pps();
    repeat (3) @(negedge clk);
    level_prev = time_mark;

    for (int c = 0; c < CYCLES; c++) begin
      @(negedge clk);
      if (reset_at.size() > 0 && c == reset_at[0]) begin
        void'(reset_at.pop_front());
        rst_n = 1'b0;
        #1;
        check(!pps && !epoch.valid && !stamp.valid, "reset values");
        cfg.meas_enable = 1'b0;
        cfg.pps_enable  = 1'b0;
        repeat ($urandom_range(
            5, 1
        )) begin
          time_mark = ~time_mark;
          @(negedge clk);
        end

        // The pin changes in the first cycle after reset, which is no edge
        model_reset();
        pick_band_starts();
        program_epochs();
        program_pps();
        time_mark = ~time_mark;
        rst_n     = 1'b1;
      end else begin
        if (c == 0) rst_n = 1'b1;
        check_outputs();
        drive_inputs();
      end

      // tick_i follows the model's count of cycles since reset
      tick = TICK_W'(model_tick);
      drive_bands();
      @(posedge clk);
      model_cycle(time_mark);
    end

    $display("checks %0d errors %0d, epochs %0d, pps pulses %0d, marks %0d", checks, errors,
             epochs_seen, pps_rises, marks_seen);
    $display("marks queued %0d, lost %0d (since the last reset), trains %0d", marks_queued,
             marks_lost, trains);
    check(epochs_seen >= 10 && pps_rises >= 10 && marks_seen >= 100, "enough epochs and marks");
    check(marks_queued > 0 && marks_lost > 0 && trains >= 3, "queue filled, marks lost, trains run");
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
