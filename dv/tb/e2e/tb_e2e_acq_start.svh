// =============================================================================
// tb_e2e_acq_start.svh : snapshot, peak, search and tracking START
// =============================================================================

  localparam logic [AXI_ADDR_W-1:0] SNAP_RING_OFFSET = 40'h00_0002_0000;
  localparam int unsigned           SNAP_RING_SIZE   = 4;
  localparam int unsigned           START_RING_SIZE  = 64;
  localparam int unsigned           SEARCH_SLOTS     = 5;
  localparam int unsigned           PEAK_TYPE        = 3;

  // Start error bounds of an E1 channel, in Hz and chips
  localparam real DOPPLER_BOUND_HZ = 25.0;
  localparam real CODE_BOUND_CHIPS = 0.125;

  longint unsigned acq_job[string];

  function automatic void read_acq_job(string path);
    int              fd;
    string           key;
    longint unsigned value;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(fd, "%s %h", key, value) == 2) acq_job[key] = value;
    $fclose(fd);
  endfunction

  function automatic longint unsigned job_field(string key);
    if (!acq_job.exists(key)) $fatal(1, "acq_job.txt has no %s", key);
    return acq_job[key];
  endfunction

  // Host steps between the bench's reads, written by the plan step into host.sh
  task automatic host_step(string step, longint unsigned widx);
    if ($system($sformatf("sh host.sh %s %0d", step, widx)) != 0) begin
      $fatal(1, "host step %s failed", step);
    end
  endtask

  // Settings file of a host step: a first sample, configuration words, and
  // the start errors against the signal parameters
  task automatic apply_settings(string path, output longint unsigned first,
                                output real estimate_hz, output real truth_hz,
                                output real chip_error);
    int              fd;
    string           key;
    int              slot;
    int              word;
    logic [31:0]     value;
    first       = 0;
    estimate_hz = 0.0;
    truth_hz    = 0.0;
    chip_error  = 0.0;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(fd, "%s", key) == 1) begin
      if (key == "first") begin
        if ($fscanf(fd, "%d", first) != 1) $fatal(1, "%s: first line", path);
      end else if (key == "cfg") begin
        if ($fscanf(fd, "%d %d %h", slot, word, value) != 3) $fatal(1, "%s: cfg line", path);
        plan[slot].cfg[word] = value;
        page_write(plan[slot].part, chan_reg(plan[slot].chan, word), value);
      end else if (key == "estimate") begin
        if ($fscanf(fd, "%f %f %f", estimate_hz, truth_hz, chip_error) != 3) begin
          $fatal(1, "%s: estimate line", path);
        end
      end else begin
        $fatal(1, "%s: unknown line '%s'", path, key);
      end
    end
    $fclose(fd);
    if (first == 0) $fatal(1, "%s: no first sample", path);
  endtask

  // ===========================================================================
  // Capture and acquisition
  // ===========================================================================
  task automatic acq_rings();
    logic [AXI_ADDR_W-1:0] peak_base;
    logic [AXI_ADDR_W-1:0] snap_base;
    peak_base = WINDOW_BASE[0] + PEAK_OFFSET;
    snap_base = WINDOW_BASE[0] + SNAP_RING_OFFSET;
    page_write(0, REG_SNAP_BASE_LO, snap_base[31:0]);
    page_write(0, REG_SNAP_BASE_HI, {24'd0, snap_base[39:32]});
    page_write(0, REG_SNAP_SIZE, SNAP_RING_SIZE);
    page_write(0, REG_SNAP_CTRL, 32'd1);
    page_write(0, REG_PEAK_BASE_LO, peak_base[31:0]);
    page_write(0, REG_PEAK_BASE_HI, {24'd0, peak_base[39:32]});
    page_write(0, REG_PEAK_SIZE, PEAK_RING_SIZE);
    page_write(0, REG_PEAK_CTRL, 32'd1);
  endtask

  task automatic snapshot_capture(output longint unsigned first);
    logic [AXI_ADDR_W-1:0] buffer;
    longint unsigned       length;
    longint unsigned       widx;
    logic [31:0]           status;
    buffer = WINDOW_BASE[0] + SNAPSHOT_OFFSET;
    length = job_field("length_words");
    first  = job_field("start_word") * 128;
    forever begin
      read_widx(0, 0, widx);
      if (widx >= first + length * 128) break;
      repeat (4096) @(posedge clk);
    end

    page_write(0, REG_CAPTURE_START_LO, first[31:0]);
    page_write(0, REG_CAPTURE_START_HI, 32'(first[47:32]));
    page_write(0, REG_CAPTURE_LENGTH, 32'(length));
    page_write(0, REG_CAPTURE_BUFFER_LO, buffer[31:0]);
    page_write(0, REG_CAPTURE_BUFFER_HI, {24'd0, buffer[39:32]});
    page_write(0, REG_CAPTURE_CTRL, 32'd1);
    for (int poll = 0; poll < 2000; poll++) begin
      page_read(0, REG_CAPTURE_STATUS, status);
      if (status[1]) break;
      repeat (256) @(posedge clk);
    end
    check(status[3:0] == 4'b0010, $sformatf("CAPTURE_STATUS 0x%08x, expected done only", status));
    page_read(0, REG_CAPTURE_COUNT, status);
    check(status == 32'(length), $sformatf("CAPTURE_COUNT %0d, expected %0d", status, length));
    $display("[tick %0d] capture: %0d words from sample %0d", tick, length, first);
  endtask

  // The strongest peak is word 3 of the record, checked against the signal
  // parameters to half a point and one bin
  task automatic acquisition(longint unsigned first, output int unsigned delay, output int bin);
    logic [AXI_ADDR_W-1:0] buffer;
    logic [31:0]           status;
    logic [63:0]           record[REC_WORDS];
    int                    fd;
    real                   truth_delay;
    real                   truth_bins;
    real                   distance;
    buffer = WINDOW_BASE[0] + SNAPSHOT_OFFSET;
    page_write(0, REG_ACQ_TAG, 32'h0E11);
    page_write(0, REG_ACQ_SNAPSHOT_LO, buffer[31:0]);
    page_write(0, REG_ACQ_SNAPSHOT_HI, {24'd0, buffer[39:32]});
    page_write(0, REG_ACQ_SNAPSHOT_BEATS, 32'(job_field("snapshot_beats")));
    page_write(0, REG_ACQ_CODE, {1'b1, 18'd0, 13'(job_field("code_addr"))});
    page_write(0, REG_ACQ_CODE_LENGTH, 32'(job_field("code_length")));
    page_write(0, REG_ACQ_MODE, 32'(job_field("mode")));
    page_write(0, REG_ACQ_CARRIER_RATE, 32'd0);
    page_write(0, REG_ACQ_RESAMPLE_RATE, 32'(job_field("resample_rate")));
    page_write(0, REG_ACQ_CODE_RATE, 32'(job_field("code_rate")));
    page_write(0, REG_ACQ_DOPPLER, 32'(job_field("doppler")));
    page_write(0, REG_ACQ_BINS, 32'(job_field("bins")));
    page_write(0, REG_ACQ_THRESHOLD, 32'd0);
    page_write(0, REG_ACQ_SUBMIT, 32'd1);
    page_read(0, REG_ACQ_STATUS, status);
    check(status[10:8] == 3'b010, $sformatf("ACQ_STATUS 0x%08x after submission", status));

    forever begin
      page_read(0, REG_PEAK_WIDX, status);
      if (status != 0) break;
      repeat (1024) @(posedge clk);
    end
    check(status == 32'd1, $sformatf("PEAK_WIDX %0d, expected one record", status));
    for (int w = 0; w < REC_WORDS; w++) begin
      record[w] = u_mem.peek(WINDOW_BASE[0] + PEAK_OFFSET + AXI_ADDR_W'(8 * w));
    end
    check(record[0][3:0] == PEAK_TYPE && record[0][34:32] == 3'd0 && record[0][38:36] != 0,
          $sformatf("peak record header 0x%016x", record[0]));

    fd = $fopen("truth.txt", "r");
    if (fd == 0) $fatal(1, "cannot open truth.txt");
    if ($fscanf(fd, "%f %f", truth_delay, truth_bins) != 2) $fatal(1, "truth.txt: no truth");
    $fclose(fd);
    delay    = record[3][45:32];
    bin      = int'($signed(record[3][63:48]));
    distance = real'(delay) - truth_delay;
    while (distance > 8192.0) distance -= 16384.0;
    while (distance < -8192.0) distance += 16384.0;
    check(distance <= 0.5 && distance >= -0.5,
          $sformatf("peak delay %0d points, signal %.3f", delay, truth_delay));
    check(real'(bin) - truth_bins <= 1.0 && truth_bins - real'(bin) <= 1.0,
          $sformatf("peak Doppler bin %0d, signal %.3f", bin, truth_bins));
    $display("[tick %0d] peak: value %0d, delay %0d (signal %.3f), bin %0d (signal %.3f), noise %0d",
             tick, record[3][31:0], delay, truth_delay, bin, truth_bins, record[1]);

    fd = $fopen("peak.txt", "w");
    $fwrite(fd, "%0d %0d %0d\n", delay, bin, first);
    $fclose(fd);
  endtask

  // ===========================================================================
  // Search and tracking start
  // ===========================================================================
  // The first record of each search channel, read from the dump ring once
  // the model check has passed it
  task automatic search_records();
    int fd;
    fd = $fopen("records.txt", "w");
    for (int unsigned slot = 0; slot < SEARCH_SLOTS; slot++) begin
      bit found;
      found = 1'b0;
      for (int k = 0; k < START_RING_SIZE && !found; k++) begin
        logic [AXI_ADDR_W-1:0] addr;
        logic [63:0]           header;
        addr   = ring_base(0) + AXI_ADDR_W'(REC_BYTES * k);
        header = u_mem.peek(addr);
        if (header[3:0] == REC_DUMP && header[14:8] == plan[slot].chan[6:0] &&
            header[23:16] == chan_gen[plan[slot].chan][7:0] && header[63:32] == 0) begin
          found = 1'b1;
          $fwrite(fd, "%0d", slot);
          for (int w = 0; w < REC_WORDS; w++) $fwrite(fd, " %0d", u_mem.peek(addr + 8 * w));
          $fwrite(fd, "\n");
        end
      end
      check(found, $sformatf("search channel %0d has no epoch 0 record in the ring",
                             plan[slot].chan));
    end
    $fclose(fd);
  endtask

  task automatic await_checked(int s, int unsigned count, string what);
    while (streams[s].checked < count) begin
      repeat (1024) @(posedge clk);
      if (cycles + 4096 >= max_cycles) begin
        check(1'b0, $sformatf("%s: %0d of %0d records checked", what, streams[s].checked,
                              count));
        return;
      end
    end
  endtask

  task automatic scenario_acq_start(int unsigned want_records);
    longint unsigned capture_first;
    longint unsigned widx;
    longint unsigned first;
    int unsigned     delay;
    int              bin;
    int unsigned     result;
    real             estimate_hz;
    real             truth_hz;
    real             chip_error;
    int              track;

    read_acq_job("acq_job.txt");
    ring_size[0] = START_RING_SIZE;
    bring_up();
    configure_all();
    acq_rings();

    // Snapshot and peak
    snapshot_capture(capture_first);
    acquisition(capture_first, delay, bin);

    // Wide search at the peak's code phase
    read_widx(0, 0, widx);
    host_step("start", widx);
    apply_settings("search.txt", first, estimate_hz, truth_hz, chip_error);
    for (int unsigned slot = 0; slot < SEARCH_SLOTS; slot++) begin
      start_at(slot, first, result);
      check(result == RESULT_OK, $sformatf("START of search channel %0d answered %0d",
                                           plan[slot].chan, result));
    end
    $display("[tick %0d] search: %0d channels from sample %0d (write index %0d)", tick,
             SEARCH_SLOTS, first, widx);
    for (int unsigned slot = 0; slot < SEARCH_SLOTS; slot++) begin
      await_checked(slot_stream[slot], 1, "search");
    end
    search_records();
    for (int unsigned slot = 0; slot < SEARCH_SLOTS; slot++) begin
      chan_expect(0, plan[slot].chan, CHAN_STOP, 0, RESULT_OK, "STOP");
      retire(slot_stream[slot]);
    end

    // Fit and tracking start
    read_widx(0, 0, widx);
    host_step("fit", widx);
    apply_settings("track.txt", first, estimate_hz, truth_hz, chip_error);
    check(estimate_hz - truth_hz <= DOPPLER_BOUND_HZ && truth_hz - estimate_hz <= DOPPLER_BOUND_HZ,
          $sformatf("search estimate %.2f Hz, signal %.2f Hz", estimate_hz, truth_hz));
    check(chip_error <= CODE_BOUND_CHIPS && chip_error >= -CODE_BOUND_CHIPS,
          $sformatf("tracking start code error %.4f chip", chip_error));
    start_at(SEARCH_SLOTS, first, result);
    check(result == RESULT_OK, $sformatf("START of tracking channel %0d answered %0d",
                                         plan[SEARCH_SLOTS].chan, result));
    $display("[tick %0d] tracking: channel %0d closed loop from sample %0d, %.2f Hz (signal %.2f Hz), code error %.4f chip",
             tick, plan[SEARCH_SLOTS].chan, first, estimate_hz, truth_hz, chip_error);

    track = slot_stream[SEARCH_SLOTS];
    await_checked(track, want_records, "tracking");
    for (int r = 0; r < int'(streams[track].checked); r++) begin
      logic [63:0] header;
      header = 64'(sn_e2e_record_word(track, r, 0));
      check(header[26], $sformatf("tracking record %0d not in closed loop", r));
    end
    $display("[tick %0d] tracking: %0d records checked", tick, streams[track].checked);
  endtask
