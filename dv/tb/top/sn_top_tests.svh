// =============================================================================
// sn_top_tests.svh : sample path, time, reset and isolation tests
// =============================================================================

  // ---------------------------------------------------------------------------
  // Shared setup
  // ---------------------------------------------------------------------------
  // Bands alternate between the partitions: odd bands belong to B
  function automatic int band_owner(int band);
    return band % 2;
  endfunction

  task automatic assign_bands();
    logic [31:0] owners;
    owners = '0;
    for (int b = 0; b < NB; b++) owners[b] = band_owner(b);
    page_write(2, LOCK_BAND_OWNER, owners);
  endtask

  function automatic sn_band_settings_t ring_settings(int band);
    sn_band_settings_t value;
    value                  = default_settings;
    value.hist_window_log2 = 10;
    value.agc_gain_manual  = 150 + 10 * band;
    value.rq_threshold     = 1 + band % 3;
    if (band == 1) begin
      value.rq_adaptive    = 1'b1;
      value.rq_target      = 22938;
      value.rq_window_log2 = 8;
      value.rq_threshold   = 2;
    end
    return value;
  endfunction

  // Sample index and ring write index lie between the model's values at the
  // start and the end of the read
  task automatic check_band_status(int part, int band);
    longint unsigned start_count;
    longint unsigned widx_before;
    longint unsigned value;
    logic [31:0]     status;

    start_count      = band_model[band].samples();
    widx_before = band_model[band].write_index_at(tick);
    page_read64(part, band_reg(band, BAND_SAMPLE_LO), value);
    value = value & 64'h0000_ffff_ffff_ffff;
    check(value >= start_count && value <= band_model[band].samples(),
          $sformatf("band %0d sample index %0d outside model range %0d..%0d", band, value, start_count,
                    band_model[band].samples()));
    page_read64(part, band_reg(band, BAND_RING_WIDX_LO), value);
    value = value & 64'h0000_ffff_ffff_ffff;
    check(value >= widx_before && value <= band_model[band].write_index_at(tick),
          $sformatf("band %0d ring write index %0d outside model range %0d..%0d", band, value,
                    widx_before, band_model[band].write_index_at(tick)));
    page_read(part, band_reg(band, BAND_FE_STATUS), status);
    check(status[0] == (band_model[band].samples() != 0) && status[1] == band_model[band].cadence_error,
          $sformatf("band %0d FE_STATUS 0x%08x: started/cadence differ from the model", band, status));
  endtask

  // ---------------------------------------------------------------------------
  // Ring contents through the peek window
  // ---------------------------------------------------------------------------
  task automatic test_ring();
    assign_bands();
    for (int b = 0; b < NB; b++) band_setup(band_owner(b), b, ring_settings(b));
    start_bands(1'b1);

    for (int b = 0; b < NB; b++) wait_samples(b, 48 * RING_WORD_SAMPLES);
    for (int round = 0; round < 6; round++) begin
      for (int b = 0; b < NB; b++) begin
        longint unsigned written;
        written = band_model[b].words_complete;
        peek_check(rng.below(2), b, written - 2 - rng.below(40));
      end
    end

    // The adaptive band must have moved its threshold for the check to mean much
    begin
      bit used[8];
      int unsigned kinds;
      kinds = 0;
      foreach (band_model[1].threshold_used[n]) used[band_model[1].threshold_used[n]] = 1'b1;
      foreach (used[t]) kinds += used[t];
      check(kinds >= 2, $sformatf("adaptive band 1 used %0d threshold value(s)", kinds));
    end

    // Oldest words, the first word and a word ahead of the writer
    for (int b = 0; b < NB; b++) begin
      peek_check(band_owner(b), b, 0);
      peek_check(1 - band_owner(b), b, band_model[b].words_complete + 4);
      check_band_status(rng.below(2), b);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Overrun and unwritten words are flagged, never returned silently
  // ---------------------------------------------------------------------------
  task automatic test_ring_overrun();
    longint unsigned depth;
    longint unsigned written;
    logic [31:0]     status;

    // Band 0 alone runs, which keeps the half-million clocks short
    assign_bands();
    band_setup(band_owner(0), 0, ring_settings(0));
    start_bands(1'b1, 1);

    depth = band_model[0].ring_words;
    while (band_model[0].words_complete < depth + 12) wait_ticks(1000);

    written = band_model[0].words_complete;
    peek_check(0, 0, written - depth - 6);
    peek_check(1, 0, written + 3);
    peek_check(0, 0, written - 3);

    // A stopped strobe freezes the write index at a word boundary
    g_stop(0);
    wait_ticks(200);
    written = band_model[0].words_complete;
    peek_check(0, 0, written - 1);
    peek_check(1, 0, written);
    peek_check(0, 0, written - depth + 1);
    peek_check(1, 0, written - depth);
    check(skips == 0, "a frozen write index left a peek undecided");

    // The missing strobe is the band's cadence error
    page_read(0, band_reg(0, BAND_FE_STATUS), status);
    check(status[1] == 1'b1, "band 0 stopped without a cadence error");
    page_read(0, REG_IRQ_STATUS, status);
    check(status[IRQ_CADENCE_ERROR], "partition A did not see band 0's cadence error");
    check_band_status(1, 0);
  endtask

  // ---------------------------------------------------------------------------
  // Histograms and the gain loop against the front-end models
  // ---------------------------------------------------------------------------
  task automatic check_histogram(int part, int band);
    logic [31:0] first;
    logic [31:0] last;
    logic [31:0] value;
    int unsigned hist_i[HIST_BINS];
    int unsigned hist_q[HIST_BINS];
    bit          found;

    page_read(part, band_reg(band, BAND_FE_STATUS), first);
    for (int k = 0; k < HIST_BINS; k++) begin
      page_read(part, band_reg(band, BAND_HIST_I + sn_offset_t'(4 * k)), value);
      hist_i[k] = value;
    end
    for (int k = 0; k < HIST_BINS; k++) begin
      page_read(part, band_reg(band, BAND_HIST_Q + sn_offset_t'(4 * k)), value);
      hist_q[k] = value;
    end
    page_read(part, band_reg(band, BAND_FE_STATUS), last);
    if (first[31:16] != last[31:16]) begin
      skips++;
      return;
    end

    found = 1'b0;
    foreach (band_model[band].published[n]) begin
      if (band_model[band].published[n].seq == first[31:16]) begin
        found = 1'b1;
        check(hist_i == band_model[band].published[n].hist_i &&
              hist_q == band_model[band].published[n].hist_q,
              $sformatf("band %0d histogram %0d differs from the model", band, first[31:16]));
      end
    end
    check(found, $sformatf("band %0d histogram sequence %0d unknown to the model", band,
                           first[31:16]));
  endtask

  task automatic test_hist_agc();
    sn_band_settings_t value;
    int unsigned       windows;

    assign_bands();
    for (int b = 0; b < NB; b++) begin
      value                  = ring_settings(b);
      value.hist_window_log2 = 9;
      value.agc_gain_manual  = (b % 2 == 0) ? 96 : 230;
      band_setup(band_owner(b), b, value);
      value.agc_enable = 1'b1;
      value.agc_target = 3277;
      value.agc_shift  = 9;
      band_setup(band_owner(b), b, value);
    end
    start_bands(1'b1);

    windows = 48;
    for (int round = 0; round < 4; round++) begin
      wait_samples(0, (round + 1) * (windows / 4) * 512);
      for (int b = 0; b < NB; b++) check_histogram(rng.below(2), b);
    end
    for (int b = 0; b < NB; b++) wait_samples(b, windows * 512);

    // Loop settled: the last windows' occupancy brackets the target
    for (int b = 0; b < NB; b++) begin
      longint unsigned outer;
      int unsigned     count;
      int unsigned     gain_low;
      int unsigned     gain_high;
      logic [31:0]     status;
      outer     = 0;
      count     = band_model[b].published.size();
      gain_low  = 255;
      gain_high = 0;
      for (int n = count - 8; n < count; n++) begin
        outer += band_model[b].counts_i_sum(band_model[b].published[n]);
      end
      foreach (band_model[b].gain_steps[n]) begin
        if (n + 8 >= band_model[b].gain_steps.size()) begin
          gain_low  = (band_model[b].gain_steps[n].value < gain_low) ?
                      int'(band_model[b].gain_steps[n].value) : gain_low;
          gain_high = (band_model[b].gain_steps[n].value > gain_high) ?
                      int'(band_model[b].gain_steps[n].value) : gain_high;
        end
      end
      // 8 windows of 512 samples hold 8192 components
      check(outer * 65536 / 8192 > 3277 / 3 && outer * 65536 / 8192 < 3277 * 3,
            $sformatf("band %0d outer occupancy %0d of 8192 far from the target", b, outer));
      check(gain_high - gain_low <= 8,
            $sformatf("band %0d gain still moving: %0d..%0d", b, gain_low, gain_high));
      page_read(b % 2, band_reg(b, BAND_FE_STATUS), status);
      check(status[15:8] == band_gain[b], $sformatf("band %0d FE_STATUS gain %0d, port %0d", b,
                                                   status[15:8], band_gain[b]));
      $display("band %0d: gain settled at %0d..%0d, outer occupancy %0d of 8192", b, gain_low,
               gain_high, outer);
    end
    check(gain_errors == 0, "gain_o left the model");
  endtask

  // ---------------------------------------------------------------------------
  // Strobe cadence errors reach the band's owner only
  // ---------------------------------------------------------------------------
  longint unsigned irq_rise[2];

  always @(posedge irq[0]) irq_rise[0] = tick;
  always @(posedge irq[1]) irq_rise[1] = tick;

  task automatic cadence_case(int band, bit extra);
    int          owner;
    int          other;
    logic [31:0] status;
    longint unsigned error_tick;

    owner = band_owner(band);
    other = 1 - owner;
    check(band_model[band].cadence_ticks.size() == 0, "cadence error start_count the fault");
    if (extra) g_extra(band);
    else g_drop(band);
    wait_ticks(60);

    check(band_model[band].cadence_ticks.size() == 1,
          $sformatf("model saw %0d cadence errors on band %0d", band_model[band].cadence_ticks.size(),
                    band));
    error_tick = band_model[band].cadence_ticks[0];
    page_read(other, band_reg(band, BAND_FE_STATUS), status);
    check(status[1], $sformatf("band %0d cadence error not sticky", band));
    page_read(other, REG_IRQ_STATUS, status);
    check(!status[IRQ_CADENCE_ERROR], $sformatf("band %0d cadence event reached the other page",
                                                band));
    page_read(owner, REG_IRQ_STATUS, status);
    check(status[IRQ_CADENCE_ERROR], $sformatf("band %0d owner missed the cadence event", band));
    check(irq[owner] && !irq[other], $sformatf("irq_o %b after band %0d cadence error (IRQ_STATUS of owner 0x%03x)",
                                                 irq, band, status));
    check(irq_rise[owner] > error_tick && irq_rise[owner] <= error_tick + 8,
          $sformatf("irq_o rose at tick %0d for a cadence error at %0d", irq_rise[owner],
                    error_tick));
    for (int b = 0; b < NB; b++) begin
      if (b != band) begin
        page_read(owner, band_reg(b, BAND_FE_STATUS), status);
        check(!status[1], $sformatf("band %0d shows a cadence error", b));
      end
    end

    // Only the owner clears it, then the check rearms
    page_write(other, band_reg(band, BAND_FE_CMD), 32'h2, RESP_SLVERR);
    page_read(owner, band_reg(band, BAND_FE_STATUS), status);
    check(status[1], "a refused clear cleared the cadence error");
    page_write(owner, band_reg(band, BAND_FE_CMD), 32'h2);
    band_model[band].cadence_error = 1'b0;
    band_model[band].armed         = 1'b0;
    band_model[band].cadence_ticks.delete();
    page_read(owner, band_reg(band, BAND_FE_STATUS), status);
    check(!status[1], "cadence_clear left the error set");
    page_write(owner, REG_IRQ_STATUS, 32'h0000_0fff);
    page_write(other, REG_IRQ_STATUS, 32'h0000_0fff);
    wait_ticks(4);
    check(irq == 2'b00, $sformatf("irq_o %b after clearing", irq));
  endtask

  task automatic test_cadence();
    assign_bands();
    for (int b = 0; b < NB; b++) band_setup(band_owner(b), b, ring_settings(b));
    page_write(0, REG_IRQ_ENABLE, 32'(1) << IRQ_CADENCE_ERROR);
    page_write(1, REG_IRQ_ENABLE, 32'(1) << IRQ_CADENCE_ERROR);
    start_bands(1'b1);
    wait_samples(0, 400);
    for (int b = 0; b < NB; b++) check_band_status(b % 2, b);
    check(irq == 2'b00, $sformatf("irq_o %b with a regular cadence", irq));

    cadence_case(0, 1'b0);
    cadence_case(1, 1'b1);
    cadence_case(0, 1'b1);
    cadence_case(NB - 1, 1'b0);
    if (NB > 2) begin
      cadence_case(2, 1'b1);
      cadence_case(2, 1'b0);
    end
    wait_ticks(200);
    for (int b = 0; b < NB; b++) check_band_status(b % 2, b);
  endtask

  // ---------------------------------------------------------------------------
  // PPS and time marks, to one clock and one sample
  // ---------------------------------------------------------------------------
  task automatic toggle_mark();
    // Mid-cycle, clear of the sampling edge
    @(posedge clk);
    #(CLK_PERIOD_NS * (0.2 + 0.6 * real'(rng.below(1000)) / 1000.0));
    time_mark = !time_mark;
  endtask

  task automatic check_mark(int part);
    sn_mark_t        mark;
    logic [31:0]     status;
    longint unsigned value;

    mark = time_model.marks[time_model.marks.size() - 1];
    page_read(part, REG_TM_STATUS, status);
    check(status[31] && status[16] == mark.rising && status[15:0] == mark.seq[15:0],
          $sformatf("TM_STATUS 0x%08x, model seq %0d rising %0d", status, mark.seq, mark.rising));
    page_read64(part, REG_TM_TICK_LO, value);
    check(value == mark.tick, $sformatf("time mark tick %0d, model %0d", value, mark.tick));
    for (int b = 0; b < NB; b++) begin
      longint unsigned want;
      want = band_model[b].sample_at_tick(mark.tick);
      page_read64(part, REG_TM_SAMPLE_LO + sn_offset_t'(8 * b), value);
      value = value & 64'h0000_ffff_ffff_ffff;
      check(value == want, $sformatf("time mark band %0d sample %0d, model %0d (tick %0d)", b,
                                     value, want, mark.tick));
    end
  endtask

  task automatic test_time();
    longint unsigned now;
    longint unsigned first;
    logic [31:0]     status;

    assign_bands();
    for (int b = 0; b < NB; b++) band_setup(band_owner(b), b, ring_settings(b));
    page_write(2, LOCK_PPS_OWNER, 32'h1);
    page_write(2, LOCK_MEAS_OWNER, 32'h0);
    page_write(0, REG_IRQ_ENABLE, 32'h0000_0fff);
    page_write(1, REG_IRQ_ENABLE, 32'h0000_0fff);
    page_write(0, REG_TM_CTRL, 32'h1);
    start_bands(1'b1);

    // PPS owned by B: A is refused, B schedules it
    page_write(0, REG_PPS_PERIOD, 32'd20000, RESP_SLVERR);
    page_write(1, REG_PPS_PERIOD, 32'd20000);
    page_write(1, REG_PPS_WIDTH, 32'd1500);
    page_read64(1, REG_TICK_LO, now);
    first = now + 4000;
    page_write(1, REG_PPS_TICK_LO, first[31:0]);
    page_write(1, REG_PPS_TICK_HI, first[63:32]);
    page_write(1, REG_PPS_CTRL, 32'h1);
    time_model.pps_start(first, 20000, 1500);
    pps_check = 1'b1;
    page_check(0, REG_PPS_PERIOD, 32'd20000);

    // Single edges at random times
    wait_samples(0, 200);
    for (int k = 0; k < 6; k++) begin
      wait_ticks(300 + rng.below(2000));
      toggle_mark();
      wait_ticks(20);
      check(time_model.marks.size() == k + 1, "model missed a time-mark edge");
      check_mark(0);
      check_mark(1);
    end

    // Edges one clock apart each make a mark
    toggle_mark();
    @(posedge clk);
    #(CLK_PERIOD_NS * 0.1);
    time_mark = !time_mark;
    wait_ticks(20);
    check(time_model.marks.size() == 8, "two edges one clock apart were not both seen");
    check_mark(0);

    page_read(0, REG_IRQ_STATUS, status);
    check(status[IRQ_TIME_MARK], "partition A missed its time-mark event");
    page_read(1, REG_IRQ_STATUS, status);
    check(!status[IRQ_TIME_MARK], "partition B got a time-mark event without TM_CTRL");

    // Three PPS periods checked clock by clock
    while (tick < first + 3 * 20000 + 2000) wait_ticks(1000);
    page_write(1, REG_PPS_CTRL, 32'h0);
    pps_check = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Core reset in mid-traffic and an access on every port right after it
  // ---------------------------------------------------------------------------
  // Reads only, so a transfer held across the reset changes nothing
  task automatic background_reads(ref bit stop);
    sn_host_request requests[2];
    while (!stop) begin
      requests[0] = post(1, 1'b0, REG_TICK_LO, '0);
      requests[1] = post(2, 1'b0, LOCK_BAND_OWNER, '0);
      for (int p = 0; p < 2; p++) finish(requests[p]);
    end
  endtask

  task automatic test_reset();
    bit              stop;
    logic [31:0]     value;
    logic [1:0]      resp_a;
    logic [1:0]      resp_b;
    logic [1:0]      resp_lock;
    logic [31:0]     id_b;

    assign_bands();
    for (int b = 0; b < NB; b++) band_setup(band_owner(b), b, ring_settings(b));
    page_write(0, REG_IRQ_ENABLE, 32'h0000_0fff);
    start_bands(1'b1);
    wait_samples(0, 3 * RING_WORD_SAMPLES);

    // Reset lands while reads are in flight on B and the lock page and a write
    // response waits on A's page
    stop                     = 1'b0;
    u_host_a.min_ready_delay = 40;
    u_host_a.max_ready_delay = 60;
    fork
      background_reads(stop);
      begin
        sn_host_request pending;
        wait_ticks(50 + rng.below(200));
        pending = post(0, 1'b1, REG_IRQ_ENABLE, 32'h0000_0400);
        wait (host_a_rsp.bvalid);
        wait_ticks(2);
        check(host_a_rsp.bvalid, "write response gone before the reset");
        core_reset(6);
        stop = 1'b1;
        finish(pending);
      end
    join
    u_host_a.min_ready_delay = 0;
    u_host_a.max_ready_delay = 4;
    wait (active);
    wait_ticks(40);

    // Every port presents a transfer from inside reset on, and the gain words
    // are checked from tick 0
    u_host_a.no_delay = 1'b1;
    u_host_b.no_delay = 1'b1;
    u_lock.no_delay   = 1'b1;
    fork
      core_reset(5);
      begin
        sn_host_request requests[3];
        wait (!rst_n);
        @(negedge clk);
        for (int b = 0; b < NB; b++) gain_check[b] = 1'b1;
        requests[0] = post(0, 1'b1, REG_IRQ_ENABLE, 32'h0000_0800);
        requests[1] = post(1, 1'b0, REG_ID, '0);
        requests[2] = post(2, 1'b1, LOCK_BAND_OWNER, 32'h0000_0002);
        for (int p = 0; p < 3; p++) finish(requests[p]);
        resp_a    = requests[0].resp;
        resp_b    = requests[1].resp;
        id_b      = requests[1].data;
        resp_lock = requests[2].resp;
      end
    join
    u_host_a.no_delay = 1'b0;
    u_host_b.no_delay = 1'b0;
    u_lock.no_delay   = 1'b0;

    check(resp_a == RESP_OKAY && resp_b == RESP_OKAY && resp_lock == RESP_OKAY,
          $sformatf("first accesses answered %0d %0d %0d", resp_a, resp_b, resp_lock));
    check(aw_tick[0] == 1 && ar_tick[1] == 1 && aw_tick[2] == 1,
          $sformatf("first accesses taken at ticks %0d %0d %0d, expected 1", aw_tick[0], ar_tick[1],
                    aw_tick[2]));
    check(id_b == ID_VALUE, $sformatf("ID read 0x%08x right after reset", id_b));
    page_check(0, REG_IRQ_ENABLE, 32'h0000_0800);
    page_check(2, LOCK_BAND_OWNER, 32'h0000_0002, 32'h0000_000f);

    // Reset values and a restarted time base
    page_read(1, REG_TICK_LO, value);
    check(value == ar_tick[1] + 1, $sformatf("TICK_LO %0d read in tick %0d", value, ar_tick[1]));
    for (int p = 0; p < 2; p++) begin
      page_check(p, REG_IRQ_STATUS, 32'h0);
      page_check(p, REG_ACCESS_ERRORS, 32'h0);
      page_check(p, REG_BUILD, BUILD_VALUE);
      page_check(p, REG_PARTITION, p);
    end
    page_check(1, REG_IRQ_ENABLE, 32'h0);
    page_check(2, LOCK_ACQ_WEIGHT, 32'h0000_0101);
    for (int b = 0; b < NB; b++) begin
      page_check(0, band_reg(b, BAND_FE_CTRL), 32'h0);
      check_band_status(1, b);
    end

    // Rings restart empty, then fill from sample 0 again
    peek_check(0, 0, 0);
    wait_samples(0, 4 * RING_WORD_SAMPLES);
    peek_check(1, 0, 1);
    peek_check(0, NB - 1, 0);
    check(gain_errors == 0, "gain_o left the model across the reset");
  endtask

  // ---------------------------------------------------------------------------
  // Soft reset of partition A in mid-traffic
  // ---------------------------------------------------------------------------
  task automatic test_soft_reset();
    sn_host_request  first_read;
    sn_host_request  other_read;
    longint unsigned start_tick;
    logic [31:0]     value;

    assign_bands();
    for (int b = 0; b < NB; b++) band_setup(band_owner(b), b, ring_settings(b));
    page_write(0, REG_IRQ_ENABLE, (32'(1) << IRQ_ACCESS_ERROR) | 32'h4);
    page_write(0, REG_TM_CTRL, 32'h1);
    page_write(0, REG_DUMP_BASE_LO, 32'h0000_1000);
    page_write(0, REG_DUMP_SIZE, 32'd64);
    page_write(0, band_reg(1, BAND_FE_CTRL), 32'h0, RESP_SLVERR);
    page_write(1, band_reg(0, BAND_FE_CTRL), 32'h0, RESP_SLVERR);
    page_check(0, REG_ACCESS_ERRORS, 32'd1);
    start_bands(1'b1);
    wait_samples(0, 8 * RING_WORD_SAMPLES);

    // A read is held at A's page from the clock after the start write
    page_write(0, REG_SOFT_RESET, 32'h1);
    start_tick = aw_tick[0];
    first_read = post(0, 1'b0, REG_SOFT_RESET, '0);
    other_read = post(1, 1'b0, REG_ACCESS_ERRORS, '0);
    finish(other_read);
    finish(first_read);
    check(ar_tick[0] >= start_tick + 3,
          $sformatf("A's page took a read at tick %0d, soft reset started by the write at %0d",
                    ar_tick[0], start_tick));
    check(first_read.resp == RESP_OKAY && first_read.data[1],
          $sformatf("first read after the soft reset: resp %0d SOFT_RESET 0x%08x", first_read.resp,
                    first_read.data));
    check(other_read.resp == RESP_OKAY && other_read.data == 32'd1,
          $sformatf("B's page during A's soft reset: resp %0d ACCESS_ERRORS %0d", other_read.resp,
                    other_read.data));

    // Held registers back at reset, kept ones unchanged, the other page untouched
    page_read(0, REG_IRQ_STATUS, value);
    check(value[2] && !value[IRQ_ACCESS_ERROR],
          $sformatf("IRQ_STATUS 0x%03x after the soft reset", value));
    check(value == 32'h4, $sformatf("IRQ_STATUS 0x%03x after the soft reset, expected 0x004",
                                    value));
    page_check(0, REG_ACCESS_ERRORS, 32'd0);
    page_check(0, REG_TM_CTRL, 32'd0);
    page_check(0, REG_DUMP_BASE_LO, 32'd0);
    page_check(0, REG_DUMP_SIZE, 32'd0);
    page_check(0, REG_IRQ_ENABLE, (32'(1) << IRQ_ACCESS_ERROR) | 32'h4);
    page_check(0, band_reg(0, BAND_FE_CTRL), fe_ctrl(10, 1'b0, 0, 150));
    page_check(1, REG_ACCESS_ERRORS, 32'd1);
    check(irq[0] && !irq[1], $sformatf("irq_o %b after A's soft reset", irq));

    // The sample path kept running
    wait_samples(0, 12 * RING_WORD_SAMPLES);
    for (int b = 0; b < NB; b++) begin
      peek_check(0, b, band_model[b].words_complete - 2);
      check_band_status(1, b);
    end
    check(gain_errors == 0, "gain_o left the model across the soft reset");
  endtask

  // ---------------------------------------------------------------------------
  // Partition isolation basics
  // ---------------------------------------------------------------------------
  task automatic test_isolation();
    logic [31:0] value;
    logic [31:0] settings_a;

    assign_bands();
    page_write(2, LOCK_MEAS_OWNER, 32'h0);
    page_write(2, LOCK_PPS_OWNER, 32'h0);
    settings_a = fe_ctrl(9, 1'b0, 0, 140);
    page_write(0, band_reg(0, BAND_FE_CTRL), settings_a);

    // B writes A's band settings
    page_write(1, band_reg(0, BAND_FE_CTRL), fe_ctrl(3, 1'b0, 0, 7), RESP_SLVERR);
    page_write(1, band_reg(0, BAND_IM_CTRL), 32'h7, RESP_SLVERR);
    page_check(0, band_reg(0, BAND_FE_CTRL), settings_a);
    page_check(1, band_reg(0, BAND_FE_CTRL), settings_a);
    page_check(0, band_reg(0, BAND_IM_CTRL), 32'h0);
    page_check(1, REG_ACCESS_ERRORS, 32'd2);
    page_check(0, REG_ACCESS_ERRORS, 32'd0);
    page_read(1, REG_IRQ_STATUS, value);
    check(value[IRQ_ACCESS_ERROR], "B's refused write raised no access error");
    page_read(0, REG_IRQ_STATUS, value);
    check(!value[IRQ_ACCESS_ERROR], "B's refused write raised A's access error");

    // A writes B's band, and both write the shared time settings
    page_write(0, band_reg(1, BAND_FE_CTRL), 32'h5, RESP_SLVERR);
    page_check(1, band_reg(1, BAND_FE_CTRL), 32'h0);
    page_write(1, REG_MEAS_INTERVAL, 32'd50000, RESP_SLVERR);
    page_write(1, REG_PPS_WIDTH, 32'd10, RESP_SLVERR);
    page_write(0, REG_MEAS_INTERVAL, 32'd50000);
    page_check(1, REG_MEAS_INTERVAL, 32'd50000);
    page_check(1, REG_ACCESS_ERRORS, 32'd4);
    page_check(0, REG_ACCESS_ERRORS, 32'd1);

    // Unmapped offsets, a band beyond the build and a peek of no band
    page_read(0, 18'h00800, value, RESP_SLVERR);
    page_read(1, band_reg(NB, BAND_FE_STATUS), value, RESP_SLVERR);
    // Every 2-bit band number exists in the large build
    if (NB < 4) begin
      page_write(0, REG_PEEK_CTRL, NB, RESP_SLVERR);
      page_read(0, REG_PEEK_STATUS, value);
      check(value[0] == 1'b0, "a refused peek started a read");
    end

    // Ownership shown to each page
    page_read(0, REG_OWNERSHIP, value);
    check(value[1] && value[2] && value[8] && !value[9],
          $sformatf("A's OWNERSHIP 0x%08x", value));
    page_read(1, REG_OWNERSHIP, value);
    check(!value[1] && !value[2] && !value[8] && (NB < 2 || value[9]),
          $sformatf("B's OWNERSHIP 0x%08x", value));

    // A locked page refuses every write and counts it
    page_write(2, LOCK_CTRL, 32'h1);
    page_write(2, LOCK_BAND_OWNER, 32'h0, RESP_SLVERR);
    page_write(2, LOCK_CTRL, 32'h0, RESP_SLVERR);
    page_check(2, LOCK_BAND_OWNER, 32'h0000_000a, 32'h0000_000f >> (4 - NB));
    page_check(2, LOCK_ERRORS, 32'd2);
    page_read(0, REG_OWNERSHIP, value);
    check(value[0], "OWNERSHIP does not show the lock");
  endtask
