// =============================================================================
// tb_sn_sample_chain.sv : band ports through to rings and epochs
// =============================================================================
`timescale 1ns / 1ps

module tb_sn_sample_chain;

  import sn_pkg::*;
  import sn_build_pkg::*;
  import sn_tb_pkg::*;

  localparam int unsigned WATCHDOG_LIMIT = 1_000_000;
  localparam int unsigned CYCLES = 400_000;
  localparam int unsigned MAX_SAMPLES = CYCLES / 2 + 1024;
  localparam int unsigned HOST_SLOT = 6;
  localparam int unsigned WRITE_SLOT = 4;
  localparam int unsigned EPOCH_LEAD = 16;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic                                           clk;
  logic                                           rst_n;
  logic            [NUM_BANDS-1:0]                band_valid;
  sn_raw_sample_t  [NUM_BANDS-1:0]                band_sample;
  logic            [NUM_BANDS-1:0][   GAIN_W-1:0] gain;
  sn_fe_cfg_t      [NUM_BANDS-1:0]                fe_cfg;
  sn_fe_cmd_t      [NUM_BANDS-1:0]                fe_cmd;
  sn_fe_status_t   [NUM_BANDS-1:0]                fe_status;
  sn_events_t      [          1:0]                fe_events;
  sn_fe_stream_t   [NUM_BANDS-1:0]                fe_stream;
  logic            [   TICK_W-1:0]                tick;
  logic            [NUM_BANDS-1:0][   TICK_W-1:0] last_tick;
  logic            [NUM_BANDS-1:0][   SIDX_W-1:0] last_index;
  sn_im_cfg_t      [NUM_BANDS-1:0]                im_cfg;
  sn_im_status_t   [NUM_BANDS-1:0]                im_status;
  sn_im_stream_t   [NUM_BANDS-1:0]                im_stream;
  logic            [NUM_BANDS-1:0][   SIDX_W-1:0] write_index;
  sn_ring_rd_req_t [NUM_BANDS-1:0][NUM_LANES-1:0] lane_req;
  sn_ring_rd_rsp_t [NUM_BANDS-1:0][NUM_LANES-1:0] lane_rsp;
  sn_ring_rd_req_t [NUM_BANDS-1:0]                snap_req;
  sn_ring_rd_rsp_t [NUM_BANDS-1:0]                snap_rsp;
  sn_ring_rd_req_t [NUM_BANDS-1:0]                host_req;
  sn_ring_rd_rsp_t [NUM_BANDS-1:0]                host_rsp;
  sn_meas_cfg_t                                   meas_cfg;
  logic                                           time_mark;
  sn_meas_epoch_t                                 epoch;
  logic                                           pps;
  sn_time_mark_t                                  stamp;
  sn_events_t      [          1:0]                meas_events;

  sn_fe u_fe (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .band_valid_i (band_valid),
      .band_sample_i(band_sample),
      .gain_o       (gain),
      .cfg_i        (fe_cfg),
      .cmd_i        (fe_cmd),
      .band_owner_i ('0),
      .status_o     (fe_status),
      .events_o     (fe_events),
      .stream_o     (fe_stream),
      .tick_o       (tick),
      .last_tick_o  (last_tick),
      .last_index_o (last_index)
  );

  for (genvar b = 0; b < NUM_BANDS; b++) begin : g_band
    sn_im u_im (
        .clk_i             (clk),
        .rst_ni            (rst_n),
        .stream_i          (fe_stream[b]),
        .cfg_i             (im_cfg[b]),
        .ring_write_index_i(write_index[b]),
        .status_o          (im_status[b]),
        .stream_o          (im_stream[b])
    );

    sn_ring #(
        .BAND(b)
    ) u_ring (
        .clk_i        (clk),
        .rst_ni       (rst_n),
        .stream_i     (im_stream[b]),
        .lane_req_i   (lane_req[b]),
        .lane_rsp_o   (lane_rsp[b]),
        .snap_req_i   (snap_req[b]),
        .snap_rsp_o   (snap_rsp[b]),
        .host_req_i   (host_req[b]),
        .host_rsp_o   (host_rsp[b]),
        .write_index_o(write_index[b])
    );
  end

  sn_meas u_meas (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .tick_i        (tick),
      .band_started_i(band_started),
      .band_tick_i   (last_tick),
      .band_index_i  (last_index),
      .cfg_i         (meas_cfg),
      .mark_enable_i (2'b01),
      .time_mark_i   (time_mark),
      .epoch_o       (epoch),
      .pps_o         (pps),
      .stamp_o       (stamp),
      .events_o      (meas_events)
  );

  logic [NUM_BANDS-1:0] band_started;

  always_comb begin
    for (int b = 0; b < NUM_BANDS; b++) band_started[b] = fe_status[b].started;
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_LIMIT) @(posedge clk);
    $fatal(1, "watchdog: no result after %0d clocks", WATCHDOG_LIMIT);
  end

  // ---------------------------------------------------------------------------
  // Reference model from the port samples
  // ---------------------------------------------------------------------------
  logic        [7:0] port_sample      [NUM_BANDS] [MAX_SAMPLES];
  longint            first_tick       [NUM_BANDS];
  longint            samples          [NUM_BANDS];
  longint            words            [NUM_BANDS];
  longint            word_due_tick    [NUM_BANDS] [          $];
  longint            word_due_count   [NUM_BANDS] [          $];
  int unsigned       threshold        [NUM_BANDS];
  longint            model_tick;
  bit                host_busy        [NUM_BANDS];
  bit                host_done        [NUM_BANDS];
  bit                host_expect_error[NUM_BANDS];
  longint            host_word        [NUM_BANDS];
  longint            host_due         [NUM_BANDS];
  longint            epoch_tick;
  int unsigned       epoch_seq;
  int unsigned       checks;
  int unsigned       errors;
  int unsigned       words_checked;
  int unsigned       epochs_checked;
  longint            latency_min;
  longint            latency_max;

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $error("[%0t] mismatch: %s", $time, what);
    end
  endtask

  // Two-bit code of a 4-bit component at threshold t
  function automatic logic [1:0] requantize(logic [3:0] v, int unsigned t);
    int value;
    int magnitude;
    value     = int'($signed(v));
    magnitude = (value >= 0) ? value : -1 - value;
    return {value < 0, magnitude >= int'(t)};
  endfunction

  function automatic logic [RING_WORD_W-1:0] expected_word(int b, longint w);
    logic [RING_WORD_W-1:0] data;
    for (int k = 0; k < RING_WORD_SAMPLES; k++) begin
      logic [7:0] s;
      s = port_sample[b][w*128+k];
      data[4*k+:4] = {requantize(s[7:4], threshold[b]), requantize(s[3:0], threshold[b])};
    end
    return data;
  endfunction

  function automatic longint first_at_or_after(int b, longint t);
    longint rate;
    rate = BAND_RATE_DIV[b];
    if (t <= first_tick[b]) return 0;
    return (t - first_tick[b] + rate - 1) / rate;
  endfunction

  function automatic void model_reset();
    model_tick = 0;
    epoch_seq  = 0;
    for (int b = 0; b < NUM_BANDS; b++) begin
      samples[b]        = 0;
      words[b]          = 0;
      host_busy[b]      = 0;
      host_done[b]      = 0;
      first_tick[b]     = $urandom_range(300);
      word_due_tick[b]  = {};
      word_due_count[b] = {};
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Per-cycle checks and stimulus
  // ---------------------------------------------------------------------------
  task automatic check_outputs();
    for (int b = 0; b < NUM_BANDS; b++) begin
      // Write index from the port timing rule
      while (word_due_tick[b].size() > 0 && word_due_tick[b][0] <= model_tick) begin
        void'(word_due_tick[b].pop_front());
        words[b] = word_due_count[b].pop_front();
      end
      check(write_index[b] == SIDX_W'(words[b] * 128), $sformatf(
            "band %0d write index %0d, model %0d", b, write_index[b], words[b] * 128));
      check(im_status[b].ring_write_index == write_index[b], "write index in status");

      // Host window read of one word, flags from the write index in its slot
      if (host_busy[b] && host_due[b] == model_tick + 2) begin
        host_expect_error[b] = host_word[b] >= words[b];
      end
      if (host_busy[b] && host_due[b] == model_tick) begin
        check(
            host_rsp[b].valid && host_rsp[b].word == RING_WIDX_W'(host_word[b]) &&
              host_rsp[b].error == host_expect_error[b] && !host_rsp[b].overrun,
            $sformatf("band %0d host read of word %0d", b, host_word[b]));
        if (!host_expect_error[b]) begin
          check(host_rsp[b].data == expected_word(b, host_word[b]) && host_rsp[b].blank == '0,
                $sformatf("band %0d word %0d end to end", b, host_word[b]));
          words_checked++;
        end
        host_done[b] = 1;
      end else begin
        check(!host_rsp[b].valid, "no unexpected host response");
      end
    end

    // Epoch indexes from the port schedule
    if (epoch.valid && epoch.seq == 16'(epoch_seq) && epoch.tick == TICK_W'(epoch_tick)) begin
      bit same;
      check(model_tick == epoch_tick - EPOCH_LEAD, "epoch published 16 ticks ahead");
      same = 1;
      for (int b = 0; b < NUM_BANDS; b++) begin
        same &= epoch.sample[b] == SIDX_W'(first_at_or_after(b, epoch_tick));
      end
      check(same, $sformatf("epoch %0d sample indexes", epoch_seq));
      epochs_checked++;
      epoch_seq++;
      epoch_tick += 40_000;
    end
  endtask

  task automatic drive_inputs();
    for (int b = 0; b < NUM_BANDS; b++) begin
      longint rate;
      rate           = BAND_RATE_DIV[b];
      band_valid[b]  = 1'b0;
      band_sample[b] = sn_raw_sample_t'($urandom);
      if (model_tick >= first_tick[b] && (model_tick - first_tick[b]) % rate == 0) begin
        band_valid[b] = 1'b1;
        port_sample[b][samples[b]] = band_sample[b];

        // Write index rule: a word is complete when the seventh sample after its
        // last one is on the port in cycle c. It is written in the first writer
        // slot at or after c + 11 and is visible one cycle later.
        if (samples[b] >= 7 && (samples[b] - 7) % 128 == 127) begin
          longint x;
          x = model_tick + 11;
          while (x % 8 != WRITE_SLOT) x++;
          word_due_tick[b].push_back(x + 1);
          word_due_count[b].push_back((samples[b] - 7) / 128 + 1);
          if (x + 1 - model_tick < latency_min) latency_min = x + 1 - model_tick;
          if (x + 1 - model_tick > latency_max) latency_max = x + 1 - model_tick;
        end
        samples[b]++;
      end

      // Host reads of the newest word, and now and then of the word still being written
      if (host_done[b] && model_tick > host_due[b]) begin
        host_busy[b] = 0;
        host_done[b] = 0;
      end
      if (!host_busy[b] && model_tick % 8 == HOST_SLOT - 1 && $urandom_range(3) == 0) begin
        host_busy[b] = 1;
        host_word[b] = ($urandom_range(4) == 0) ? words[b] : (words[b] > 0 ? words[b] - 1 : 0);
        host_due[b]  = model_tick + 3;
      end
      host_req[b].valid = host_busy[b];
      host_req[b].word  = RING_WIDX_W'(host_word[b]);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    int unsigned reset_at;

    seed = seed_from_plusargs("ring_chain");
    void'($urandom(seed));
    checks         = 0;
    errors         = 0;
    words_checked  = 0;
    epochs_checked = 0;
    latency_min    = 1000;
    latency_max    = 0;
    reset_at       = $urandom_range(150_000, 100_000);
    for (int b = 0; b < NUM_BANDS; b++) begin
      fe_cfg[b]                  = '0;
      fe_cfg[b].agc_gain_manual  = 8'd128;
      fe_cfg[b].hist_window_log2 = 5'd10;
      threshold[b]               = $urandom_range(7);
      im_cfg[b]                  = '0;
      im_cfg[b].rq_threshold     = 3'(threshold[b]);
    end
    fe_cmd    = '0;
    lane_req  = '0;
    snap_req  = '0;
    host_req  = '0;
    time_mark = 1'b0;
    meas_cfg  = '0;

    for (int phase = 0; phase < 2; phase++) begin
      rst_n = 1'b0;
      meas_cfg.meas_enable = 1'b0;
      model_reset();
      epoch_tick             = $urandom_range(5_000, 400);
      meas_cfg.meas_tick     = TICK_W'(epoch_tick);
      meas_cfg.meas_interval = 32'd40_000;
      repeat (4) @(negedge clk);
      rst_n = 1'b1;
      for (int c = 0; c < (phase == 0 ? reset_at : CYCLES - reset_at); c++) begin
        check_outputs();
        if (c == 2) meas_cfg.meas_enable = 1'b1;
        drive_inputs();
        model_tick++;
        @(negedge clk);
      end
    end

    $display("port to write index: %0d to %0d cycles", latency_min, latency_max);
    $display("checks %0d errors %0d, words %0d, epochs %0d", checks, errors, words_checked,
             epochs_checked);
    check(words_checked > 1000 && epochs_checked >= 8, "enough words and epochs");
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
