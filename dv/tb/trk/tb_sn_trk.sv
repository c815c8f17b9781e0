// =============================================================================
// tb_sn_trk.sv : tracking processor against the record model
// =============================================================================
module tb_sn_trk;

  import sn_pkg::*;
  import sn_build_pkg::*;
  import sn_tb_pkg::*;
  import sn_trk_pkg::sn_trk_loop_req_t;
  import sn_trk_model_pkg::*;

  localparam int unsigned WATCHDOG_LIMIT = 400000;
  localparam int unsigned BUDGET_CLOCKS = 400;
  // Tracking wait of 0.52 ms at 98.208 MHz
  localparam int unsigned WAIT_LIMIT_CLOCKS = 51_068;

  // ---------------------------------------------------------------------------
  // Clock, reset and device under test
  // ---------------------------------------------------------------------------
  logic                                       clk;
  logic                                       rst_n;
  sn_dump_t     [   NUM_LANES-1:0]            lane_dump;
  logic         [   NUM_LANES-1:0]            lane_ready;
  logic         [NUM_CHANNELS-1:0][GEN_W-1:0] gen;
  sn_lock_cfg_t                               lock;
  sn_update_t                                 update;
  logic         [      CHAN_W-1:0]            update_chan;
  logic                                       update_ready;
  sn_record_t   [             1:0]            record;
  logic         [             1:0]            record_ready;
  logic         [             1:0]            stale_drop;
  logic         [             1:0][     15:0] stale_count;
  logic                                       busy;
  sn_job_t      [   NUM_LANES-1:0]            job;
  sn_ctx_beat_t [   NUM_LANES-1:0]            restore;
  logic         [   NUM_LANES-1:0]            restore_ready;
  sn_trk_loop_req_t                           loop_req;
  logic                                       loop_ready;
  logic         [                 63:0]       loop_rdata;
  logic         [NUM_CHANNELS-1:0]            chan_busy;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  sn_trk u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .dump_i        (lane_dump),
      .dump_ready_o  (lane_ready),
      .gen_i         (gen),
      .lock_i        (lock),
      .job_i         (job),
      .restore_i     (restore),
      .restore_ready_i(restore_ready),
      .loop_o        (loop_req),
      .loop_ready_i  (loop_ready),
      .loop_rdata_i  (loop_rdata),
      .update_o      (update),
      .update_chan_o (update_chan),
      .update_ready_i(update_ready),
      .record_o      (record),
      .record_ready_i(record_ready),
      .stale_drop_o  (stale_drop),
      .stale_count_o (stale_count),
      .chan_busy_o   (chan_busy),
      .busy_o        (busy)
  );

  // ---------------------------------------------------------------------------
  // Loop bank model
  // ---------------------------------------------------------------------------
  // The store takes an access every clock it offers ready, answers a read in
  // the next clock and drops a write whose generation is stale.
  loop_words_t bank      [NUM_CHANNELS];
  loop_words_t model_bank[NUM_CHANNELS];
  int unsigned loop_stall_percent;
  int unsigned stale_loop_writes;
  int          force_mode;
  logic        loop_ready_draw;

  // Directed hold of one loop bank word of one channel at the store
  int          write_hold_chan;
  int unsigned write_hold_word;
  int unsigned write_hold_clocks;
  int unsigned write_hold_left;
  int unsigned write_holds;
  logic        write_held;

  assign write_held = (write_hold_chan >= 0) && (write_hold_left != 0) && loop_req.valid
                   && loop_req.write && (int'(loop_req.chan) == write_hold_chan)
                   && (loop_req.word == 4'(write_hold_word));
  assign loop_ready = loop_ready_draw && !write_held;

  always @(posedge clk) begin
    if (write_held) begin
      if (write_hold_left == write_hold_clocks) write_holds++;
      write_hold_left <= write_hold_left - 1;
    end else if (!(loop_req.valid && loop_req.write && int'(loop_req.chan) == write_hold_chan)) begin
      write_hold_left <= write_hold_clocks;
    end
  end

  always @(posedge clk) begin
    if (loop_req.valid && loop_ready) begin
      if (loop_req.write) begin
        if (loop_req.gen == gen[loop_req.chan]) begin
          bank[loop_req.chan][loop_req.word] = loop_req.wdata;
        end else begin
          stale_loop_writes++;
        end
      end else begin
        loop_rdata <= bank[loop_req.chan][loop_req.word];
      end
    end
    loop_ready_draw <= ($urandom_range(99) >= loop_stall_percent);
  end

  // Lane readiness changes between edges, so the restore driver sees what the DUT sampled
  always @(negedge clk) begin
    for (int l = 0; l < NUM_LANES; l++) restore_ready[l] <= ($urandom_range(3) != 0);
  end

  // Settings words 0 to 6 as the copy of a restore would leave them
  task automatic set_settings(int unsigned chan, longint unsigned words[7]);
    for (int w = 0; w < 7; w++) begin
      bank[chan][w]       = words[w];
      model_bank[chan][w] = words[w];
    end
  endtask

  function automatic longint unsigned random_long();
    return {$urandom, $urandom};
  endfunction

  // Random settings that still reach every loop step now and then
  task automatic random_settings(int unsigned chan);
    longint unsigned words[7];
    random_words(words);
    set_settings(chan, words);
  endtask

  task automatic random_words(output longint unsigned words[7]);
    longint unsigned ctl;
    ctl = 0;
    ctl[0] = $urandom_range(1);
    ctl[1] = $urandom_range(1);
    ctl[2] = $urandom_range(1);
    case ($urandom_range(3))
      0:       ctl[14:8] = 0;
      1:       ctl[14:8] = 7'($urandom_range(2, 5));
      2:       ctl[14:8] = 7'($urandom_range(2, 100));
      default: ctl[14:8] = 7'($urandom_range(2, 127));
    endcase
    ctl[19:16] = 4'($urandom);
    ctl[31:24] = 8'($urandom_range(3));
    words[0] = random_long();
    words[1] = {32'($urandom), ctl[31:0]};
    words[2] = random_long();
    words[3] = random_long();
    words[4] = {32'($urandom), 16'($urandom_range(16'h0180)), 16'($urandom_range(16'h0400))};
    words[5] = random_long();
    words[6] = random_long() & 64'hf_ffff_ffff;
  endtask

  task automatic clear_state();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int w = 7; w < 16; w++) begin
        bank[c][w]       = 0;
        model_bank[c][w] = 0;
      end
    end
  endtask

  // The loop state that the RTL left must be the state the model reached
  task automatic check_bank();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int w = 7; w < 16; w++) begin
        check(bank[c][w] == model_bank[c][w], $sformatf(
              "channel %0d loop word %0d\n  got    %h\n  expect %h", c, w, bank[c][w],
              model_bank[c][w]));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Expected results
  // ---------------------------------------------------------------------------
  typedef struct {
    record_bits_t data;
    sn_update_t   entry;
    sn_part_e     part;
    int unsigned  accepted;
  } expect_t;

  expect_t      expect_records      [NUM_CHANNELS] [$];
  record_bits_t seen_records        [NUM_CHANNELS] [$];
  sn_update_t   seen_updates        [NUM_CHANNELS] [$];
  sn_update_t  expect_updates       [NUM_CHANNELS] [$];
  sn_dump_t    lane_queue           [   NUM_LANES] [$];
  int unsigned checks;
  int unsigned errors;
  int unsigned cycle;
  int unsigned expect_drops         [           2];
  int unsigned stall_cycles;
  int unsigned lane_gap;
  int unsigned record_stall_percent [           2];
  int unsigned update_stall_percent;
  int unsigned records_seen         [           2];
  int unsigned last_record_cycle;
  int unsigned first_record_cycle;
  int unsigned records_total;
  int unsigned max_a_wait;
  int unsigned a_records_done;
  int unsigned b_records_since      [           $];
  int unsigned gap_count            [   NUM_LANES];

  task automatic check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s", message);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  function automatic logic [ACC_W-1:0] random_tap();
    case ($urandom_range(
        9
    ))
      0: return ACC_W'(32'h0080_0000);
      1: return ACC_W'(32'h007f_ffff);
      2: return '0;
      3: return ACC_W'($urandom_range(15));
      4: return ACC_W'(-int'($urandom_range(15)));
      default: return ACC_W'($urandom);
    endcase
  endfunction

  function automatic sn_dump_t make_dump(int unsigned chan, int unsigned epoch);
    sn_dump_t dump;
    dump               = '0;
    dump.valid         = 1'b1;
    dump.chan          = CHAN_W'(chan);
    dump.gen           = gen[chan];
    dump.part          = sn_part_e'(lock.chan_owner[chan]);
    dump.lane          = LANE_W'(chan % NUM_LANES);
    dump.epoch         = EPOCH_W'(epoch);
    dump.mode          = sn_loop_mode_e'((force_mode < 0) ? $urandom_range(1) : force_mode);
    dump.saturated     = ($urandom_range(15) == 0);
    dump.deadline_miss = ($urandom_range(15) == 0);
    dump.overrun       = ($urandom_range(15) == 0);
    dump.sample_count  = SCOUNT_W'($urandom);
    dump.sec_on        = $urandom_range(1);
    dump.end_sample    = {16'($urandom), 32'($urandom)};
    for (int t = 0; t < NUM_TAPS; t++) begin
      dump.acc[t] = {random_tap(), random_tap()};
    end
    dump.meas.valid       = $urandom_range(1);
    dump.meas.seq         = 16'($urandom);
    dump.meas.code_epoch  = $urandom;
    dump.meas.code_chip   = CODE_CHIP_W'($urandom);
    dump.meas.code_frac   = $urandom;
    dump.meas.carr_cycles = $urandom;
    dump.meas.carr_frac   = $urandom;
    return dump;
  endfunction

  // Queue a prepared current dump and record what it must produce
  task automatic send_dump(sn_dump_t dump);
    expect_t entry;
    entry.data     = sn_trk_model_pkg::record(dump, model_bank[dump.chan], entry.entry);
    entry.part     = dump.part;
    entry.accepted = 0;
    expect_records[dump.chan].push_back(entry);
    expect_updates[dump.chan].push_back(entry.entry);
    lane_queue[dump.chan%NUM_LANES].push_back(dump);
  endtask

  // Queue a dump on its channel's lane and record what it must produce
  task automatic send(int unsigned chan, int unsigned epoch, bit stale);
    sn_dump_t dump;
    expect_t  entry;
    dump = make_dump(chan, epoch);
    if (stale) begin
      if ($urandom_range(1) == 0) begin
        dump.gen = dump.gen + 8'd1;
      end else begin
        dump.part = sn_part_e'(!dump.part);
      end
      expect_drops[dump.part]++;
    end else begin
      entry.data     = sn_trk_model_pkg::record(dump, model_bank[chan], entry.entry);
      entry.part     = dump.part;
      entry.accepted = 0;
      expect_records[chan].push_back(entry);
      expect_updates[chan].push_back(entry.entry);
    end
    lane_queue[chan%NUM_LANES].push_back(dump);
  endtask

  // ---------------------------------------------------------------------------
  // Lane drivers
  // ---------------------------------------------------------------------------
  sn_dump_t lane_drive[NUM_LANES];

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane_driver
    assign lane_dump[l] = lane_drive[l];

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lane_drive[l] <= '0;
        gap_count[l]  <= 0;
      end else if (lane_drive[l].valid) begin
        if (lane_ready[l]) begin
          lane_drive[l].valid <= 1'b0;
          gap_count[l]        <= lane_gap;
        end else begin
          stall_cycles++;
        end
      end else if (gap_count[l] != 0) begin
        gap_count[l] <= gap_count[l] - 1;
      end else if (lane_queue[l].size() != 0) begin
        lane_drive[l] <= lane_queue[l].pop_front();
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Record and update monitors
  // ---------------------------------------------------------------------------
  sn_record_t [1:0] record_last;
  logic       [1:0] record_waiting;

  for (genvar p = 0; p < 2; p++) begin : g_record_monitor
    always @(posedge clk) begin
      if (rst_n) begin
        // Held until taken
        if (record_waiting[p]) begin
          check(record[p].valid && record[p] == record_last[p], $sformatf(
                "partition %0d record changed before ready", p));
        end
        record_waiting[p] <= record[p].valid && !record_ready[p];
        record_last[p]    <= record[p];

        if (record[p].valid && record_ready[p]) begin
          automatic int unsigned chan = record[p].chan;
          records_seen[p]++;
          records_total++;
          if (records_total == 1) first_record_cycle = cycle;
          last_record_cycle = cycle;
          // B records passed by each waiting A dump, against its place in A's queue
          if (p == PART_A && b_records_since.size() != 0) begin
            automatic int unsigned waited = b_records_since.pop_front();
            if (waited > max_a_wait) max_a_wait = waited;
            check(waited <= a_records_done + 2, $sformatf(
                  "A dump %0d waited behind %0d B records", a_records_done, waited));
            a_records_done++;
          end else if (p == PART_B) begin
            foreach (b_records_since[k]) b_records_since[k]++;
          end
          if (expect_records[chan].size() == 0) begin
            check(0, $sformatf("unexpected record for channel %0d", chan));
          end else begin
            automatic expect_t entry = expect_records[chan].pop_front();
            check(record[p].part == sn_part_e'(p) && entry.part == sn_part_e'(p), $sformatf(
                  "channel %0d record on partition %0d", chan, p));
            check(record[p].cls == CLASS_DUMP, "record class");
            check(record[p].gen == entry.entry.gen, $sformatf("channel %0d record gen", chan));
            seen_records[chan].push_back(record[p].data);
            check(record[p].data == entry.data, $sformatf(
                  "channel %0d record\n  got    %h\n  expect %h", chan, record[p].data, entry.data
                  ));
          end
        end
      end else begin
        record_waiting[p] <= 1'b0;
      end
    end
  end

  logic       update_waiting;
  sn_update_t update_last;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (update_waiting) begin
        check(update.valid && update == update_last, "update changed before ready");
      end
      update_waiting <= update.valid && !update_ready;
      update_last    <= update;
      if (update.valid && update_ready) begin
        if (expect_updates[update_chan].size() == 0) begin
          check(0, $sformatf("unexpected update for channel %0d", update_chan));
        end else begin
          seen_updates[update_chan].push_back(update);
          check(update == expect_updates[update_chan].pop_front(), $sformatf(
                "channel %0d update entry", update_chan));
        end
      end
      record_ready[0] <= ($urandom_range(99) >= record_stall_percent[0]);
      record_ready[1] <= ($urandom_range(99) >= record_stall_percent[1]);
      update_ready    <= ($urandom_range(99) >= update_stall_percent);
    end else begin
      update_waiting <= 1'b0;
      record_ready   <= '0;
      update_ready   <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Channel busy monitor
  // ---------------------------------------------------------------------------
  // A channel holds a dump from the lane handshake until its record, its update
  // entry and its last loop bank write have been taken. Handshakes of an edge
  // count after the check of that edge, because the busy bits come from flops.
  // The scenarios that check busy bits issue no restores, so every loop bank
  // write at the port is the datapath's.
  int unsigned busy_taken   [NUM_CHANNELS];
  int unsigned busy_recorded[NUM_CHANNELS];
  int unsigned busy_updated [NUM_CHANNELS];
  bit          busy_check_on;
  int unsigned busy_wrong;
  int unsigned busy_held_cycles;
  int unsigned busy_idle_cycles;

  always @(posedge clk) begin
    if (rst_n && busy_check_on) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        int unsigned done;
        bit          held;
        done = (busy_recorded[c] < busy_updated[c]) ? busy_recorded[c] : busy_updated[c];
        held = (busy_taken[c] != done)
            || (loop_req.valid && loop_req.write && loop_req.chan == CHAN_W'(c));
        if (held) busy_held_cycles++;
        else if (busy_taken[c] != 0) busy_idle_cycles++;
        if (chan_busy[c] != held) begin
          busy_wrong++;
          if (busy_wrong <= 10) begin
            $error("cycle %0d: channel %0d busy %0d with %0d dumps taken, %0d recorded, %0d updated",
                   cycle, c, chan_busy[c], busy_taken[c], busy_recorded[c], busy_updated[c]);
          end
        end
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        if (lane_dump[l].valid && lane_ready[l]) busy_taken[lane_dump[l].chan]++;
      end
      for (int p = 0; p < 2; p++) begin
        if (record[p].valid && record_ready[p]) busy_recorded[record[p].chan]++;
      end
      if (update.valid && update_ready) busy_updated[update_chan]++;
    end
  end

  // Loop bank writes of a channel taken by the store after its busy bit fell
  int          late_write_chan;
  int unsigned late_writes;

  always @(posedge clk) begin
    if (rst_n && late_write_chan >= 0 && loop_req.valid && loop_ready && loop_req.write
        && int'(loop_req.chan) == late_write_chan) begin
      late_writes++;
    end
  end

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  initial begin
    repeat (WATCHDOG_LIMIT) @(posedge clk);
    $fatal(1, "watchdog: scenario not finished after %0d clocks", WATCHDOG_LIMIT);
  end

  // ---------------------------------------------------------------------------
  // Scenario helpers
  // ---------------------------------------------------------------------------
  function automatic bit all_done();
    for (int l = 0; l < NUM_LANES; l++) begin
      if (lane_queue[l].size() != 0 || lane_drive[l].valid) return 0;
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (expect_records[c].size() != 0 || expect_updates[c].size() != 0) return 0;
    end
    return !busy && record[0].valid == 1'b0 && record[1].valid == 1'b0 && !update.valid;
  endfunction

  task automatic drain();
    while (!all_done()) @(posedge clk);
    repeat (20) @(posedge clk);
  endtask

  task automatic assign_channels(int unsigned b_percent);
    lock = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      lock.chan_assigned[c] = 1'b1;
      lock.chan_owner[c]    = ($urandom_range(99) < b_percent);
      gen[c]                = GEN_W'($urandom);
    end
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  task automatic check_drops();
    check(stale_count[PART_A] == 16'(expect_drops[PART_A]), $sformatf(
          "partition A drops %0d, expected %0d", stale_count[PART_A], expect_drops[PART_A]));
    check(stale_count[PART_B] == 16'(expect_drops[PART_B]), $sformatf(
          "partition B drops %0d, expected %0d", stale_count[PART_B], expect_drops[PART_B]));
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  // Random dumps with stale ones, record and update backpressure
  task automatic scenario_records();
    int unsigned epoch[NUM_CHANNELS];
    assign_channels(50);
    for (int c = 0; c < NUM_CHANNELS; c++) random_settings(c);
    loop_stall_percent = 20;
    reset_dut();
    record_stall_percent = '{30, 50};
    update_stall_percent = 20;
    lane_gap             = 4;
    foreach (epoch[c]) epoch[c] = $urandom_range(1000);
    for (int n = 0; n < 600; n++) begin
      automatic int unsigned chan = $urandom_range(NUM_CHANNELS - 1);
      send(chan, epoch[chan], $urandom_range(9) == 0);
      epoch[chan]++;
    end
    drain();
    check_drops();
    check_bank();
  endtask

  // A generation bump while dumps wait in the queue drops them at processing
  task automatic scenario_stale_queue();
    int unsigned chan_a[3];
    int unsigned found;
    assign_channels(0);
    for (int c = 0; c < NUM_CHANNELS; c++) random_settings(c);
    reset_dut();
    record_stall_percent = '{100, 0};
    update_stall_percent = 0;
    lane_gap             = 2;
    found                = 0;
    for (int c = 0; c < NUM_CHANNELS && found < 3; c++) begin
      chan_a[found++] = c;
    end
    send(chan_a[0], 10, 0);
    repeat (1000) @(posedge clk);
    send(chan_a[1], 20, 0);
    send(chan_a[2], 30, 0);
    send(chan_a[1], 21, 0);
    repeat (200) @(posedge clk);

    // A stale dump is dropped on arrival and leaves its mailbox entry free
    stall_cycles = 0;
    send(chan_a[2], 41, 1);
    send(chan_a[2], 41, 0);
    repeat (200) @(posedge clk);
    check(stall_cycles == 0, $sformatf("stale dump held its entry for %0d cycles", stall_cycles));
    for (int l = 0; l < NUM_LANES; l++) begin
      check(lane_queue[l].size() == 0 && !lane_drive[l].valid, "dumps not yet accepted");
    end

    // Both dumps of the middle channel are queued and not yet processed
    gen[chan_a[1]] = gen[chan_a[1]] + 8'd1;
    expect_drops[PART_A] += expect_records[chan_a[1]].size();
    expect_records[chan_a[1]].delete();
    expect_updates[chan_a[1]].delete();
    record_stall_percent = '{0, 0};
    drain();
    check_drops();
  endtask

  // Two aligned epochs on every channel: no lane stall, processing time
  task automatic scenario_burst();
    int unsigned clocks_per_dump;
    int unsigned dumps;
    longint unsigned words[7];
    assign_channels(50);

    // Every loop enabled, with lock kept so that no step is skipped
    words[0] = {32'h0010_0000, 32'h0123_4567};
    words[1] = {32'd2_788_999, 32'h01_0f_64_06};
    words[2] = {16'h9fff, 16'h8fff, 16'h7fff, 16'h6fff};
    words[3] = {16'hd999, 16'h4fff, 16'h3fff, 16'h2fff};
    words[4] = {32'h0, 16'hffff, 16'h0000};
    words[5] = 64'h0123_4567_89ab_cdef;
    words[6] = 64'h5_a5a5_a5a5;
    for (int c = 0; c < NUM_CHANNELS; c++) set_settings(c, words);
    force_mode = MODE_CLOSED;
    reset_dut();
    record_stall_percent = '{0, 0};
    update_stall_percent = 0;
    lane_gap             = 16;
    stall_cycles         = 0;
    for (int epoch = 100; epoch < 102; epoch++) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        send(c, epoch, 0);
      end
    end
    dumps = 2 * NUM_CHANNELS;
    drain();
    clocks_per_dump = (last_record_cycle - first_record_cycle) / (dumps - 1);
    $display("burst: %0d dumps, %0d lane stall cycles, %0d clocks per dump", dumps, stall_cycles,
             clocks_per_dump);
    check(stall_cycles == 0, $sformatf("lanes stalled for %0d cycles", stall_cycles));
    check(records_total == dumps, $sformatf("%0d records for %0d dumps", records_total, dumps));
    check(clocks_per_dump <= BUDGET_CLOCKS, $sformatf(
          "%0d clocks per dump over the budget of %0d", clocks_per_dump, BUDGET_CLOCKS));
    check_bank();
  endtask

  // Partition B floods; A is served alternately and survives a stalled B
  task automatic scenario_alternate();
    int unsigned a_chans[$];
    int unsigned b_chans[$];
    assign_channels(75);
    for (int c = 0; c < NUM_CHANNELS; c++) random_settings(c);
    reset_dut();
    record_stall_percent = '{0, 0};
    update_stall_percent = 0;
    lane_gap             = 1;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (lock.chan_owner[c]) b_chans.push_back(c);
      else a_chans.push_back(c);
    end

    // Flood from B, then A dumps arrive behind it
    foreach (b_chans[k]) send(b_chans[k], 200, 0);
    repeat (300) @(posedge clk);
    foreach (a_chans[k]) begin
      send(a_chans[k], 300, 0);
      b_records_since.push_back(0);
    end
    drain();
    $display("alternate: %0d B and %0d A channels, at most %0d B records ahead of an A record",
             b_chans.size(), a_chans.size(), max_a_wait);
    check(a_records_done == a_chans.size(), "every A dump measured");

    // B's records stalled: A's records still flow
    record_stall_percent = '{0, 100};
    foreach (b_chans[k]) send(b_chans[k], 201, 0);
    foreach (a_chans[k]) send(a_chans[k], 301, 0);
    begin
      automatic int unsigned waited = 0;
      while (waited < 100000) begin
        automatic bit a_done = 1;
        foreach (a_chans[k]) if (expect_records[a_chans[k]].size() != 0) a_done = 0;
        if (a_done) break;
        @(posedge clk);
        waited++;
      end
      check(waited < 100000, "A records blocked by a stalled partition B");
    end
    record_stall_percent = '{0, 0};
    drain();
    check_bank();
  endtask

  // Busy bits of every channel follow its held dumps exactly, with idle
  // spells between bursts and backpressure on records and updates
  task automatic scenario_busy();
    int unsigned epoch[NUM_CHANNELS];
    assign_channels(50);
    for (int c = 0; c < NUM_CHANNELS; c++) random_settings(c);
    loop_stall_percent = 20;
    reset_dut();
    record_stall_percent = '{30, 60};
    update_stall_percent = 30;
    lane_gap             = 3;
    busy_check_on        = 1'b1;
    foreach (epoch[c]) epoch[c] = $urandom_range(1000);
    for (int n = 0; n < 320; n++) begin
      automatic int unsigned chan = $urandom_range(NUM_CHANNELS - 1);
      send(chan, epoch[chan], 0);
      epoch[chan]++;
      if (n % 16 == 15) begin
        drain();
        repeat ($urandom_range(50)) @(posedge clk);
      end
    end
    drain();
    busy_check_on = 1'b0;
    $display("busy: %0d channel-cycles held, %0d idle after traffic, %0d wrong", busy_held_cycles,
             busy_idle_cycles, busy_wrong);
    check(busy_wrong == 0, $sformatf("%0d channel-cycles with a wrong busy bit", busy_wrong));
    check(busy_held_cycles != 0 && busy_idle_cycles != 0, "busy bits never exercised");
    check_bank();
  endtask

  // Channel 0 of B and the A channel on its lane, with B's record output held
  task automatic held_setup(output int unsigned a_chan, output int unsigned b_chan);
    assign_channels(50);
    for (int c = 0; c < NUM_CHANNELS; c++) random_settings(c);
    lock.chan_owner[0]         = PART_B;
    lock.chan_owner[NUM_LANES] = PART_A;
    b_chan = 0;
    a_chan = NUM_LANES;
    reset_dut();
    record_stall_percent = '{0, 100};
    update_stall_percent = 0;
    lane_gap             = 1;
  endtask

  // B's record output held while B's dumps fill both entries of a channel that
  // shares a lane with an A channel. A's dump must still come out within the
  // tracking wait of the specification (0.52 ms).
  task automatic scenario_held_partition();
    int unsigned a_chan;
    int unsigned b_chan;
    int unsigned waited;
    held_setup(a_chan, b_chan);

    for (int epoch = 200; epoch < 204; epoch++) send(b_chan, epoch, 0);
    send(a_chan, 300, 0);
    waited = 0;
    while (expect_records[a_chan].size() != 0 && waited < WAIT_LIMIT_CLOCKS) begin
      @(posedge clk);
      waited++;
    end
    $display("held_partition: %0d clocks waited for the A record, %0d lane stall cycles", waited,
             stall_cycles);
    check(expect_records[a_chan].size() == 0, $sformatf(
          "A dump behind a held partition B not done after %0d clocks", WAIT_LIMIT_CLOCKS));

    record_stall_percent = '{0, 0};
    drain();
    check_bank();
  endtask

  // As above, but B's lane keeps the store's hold: the dump of epoch k + 2 is
  // sent only after the update entry of epoch k has been taken. B's dumps
  // still fill both entries of their channel.
  task automatic scenario_held_with_hold();
    int unsigned a_chan;
    int unsigned b_chan;
    int unsigned waited;
    int unsigned updates_before;
    held_setup(a_chan, b_chan);

    updates_before = seen_updates[b_chan].size();
    send(b_chan, 200, 0);
    send(b_chan, 201, 0);
    while (seen_updates[b_chan].size() == updates_before) @(posedge clk);
    send(b_chan, 202, 0);
    send(a_chan, 300, 0);
    waited = 0;
    while (expect_records[a_chan].size() != 0 && waited < WAIT_LIMIT_CLOCKS) begin
      @(posedge clk);
      waited++;
    end
    $display("held_with_hold: %0d clocks waited for the A record, %0d lane stall cycles", waited,
             stall_cycles);
    check(expect_records[a_chan].size() == 0, $sformatf(
          "A dump behind a held partition B not done after %0d clocks", WAIT_LIMIT_CLOCKS));
    check(expect_records[b_chan].size() == 3 && lane_queue[0].size() == 0 && !lane_drive[0].valid,
          "B's record held and its two later dumps in the mailbox");

    record_stall_percent = '{0, 0};
    drain();
    check_bank();
  endtask

  // The store holds the last loop bank write of each closed-loop dump. The
  // channel must read busy until that write has been taken, because a STOP
  // and a START may follow as soon as the bit falls.
  task automatic scenario_loop_busy();
    int unsigned chan;
    int unsigned waited;
    assign_channels(50);
    for (int c = 0; c < NUM_CHANNELS; c++) random_settings(c);
    force_mode = MODE_CLOSED;
    reset_dut();
    record_stall_percent = '{0, 0};
    update_stall_percent = 0;
    lane_gap             = 1;
    chan                 = 5;
    write_hold_chan      = int'(chan);
    write_hold_word      = 15;
    write_hold_clocks    = 40;

    for (int n = 0; n < 8; n++) begin
      send(chan, 100 + n, 0);
      while (expect_records[chan].size() != 0 || expect_updates[chan].size() != 0) begin
        @(posedge clk);
      end
      waited = 0;
      while (chan_busy[chan] && waited < 1000) begin
        @(posedge clk);
        waited++;
      end
      check(!chan_busy[chan], "channel still busy 1,000 clocks after its dump left");

      // Busy has fallen: from here on the channel belongs to a new run
      late_write_chan = int'(chan);
      repeat (100) @(posedge clk);
      late_write_chan = -1;
    end
    $display("loop_busy: %0d held writes, %0d written after busy fell", write_holds, late_writes);
    check(write_holds == 8, $sformatf("%0d of 8 last writes held", write_holds));
    check(late_writes == 0, $sformatf("%0d loop bank writes after busy fell", late_writes));
    write_hold_chan = -1;
    drain();
    check_bank();
  endtask

  // Reset in mid-traffic, then dumps from the first clock after reset
  task automatic scenario_reset();
    assign_channels(50);
    for (int c = 0; c < NUM_CHANNELS; c++) random_settings(c);
    loop_stall_percent = 10;
    reset_dut();
    record_stall_percent = '{20, 20};
    update_stall_percent = 10;
    lane_gap             = 1;
    for (int n = 0; n < 100; n++) send($urandom_range(NUM_CHANNELS - 1), 500 + n, 0);
    repeat (3000) @(posedge clk);

    // Everything in flight is lost to the reset
    #1 rst_n = 1'b0;
    #1;
    check(lane_ready == '0, "lane ready during reset");
    for (int l = 0; l < NUM_LANES; l++) lane_queue[l].delete();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      expect_records[c].delete();
      expect_updates[c].delete();
    end
    repeat (3) @(posedge clk);
    check(lane_ready == '0 && !record[0].valid && !record[1].valid && !update.valid,
          "outputs idle in reset");
    expect_drops = '{0, 0};
    for (int n = 0; n < 40; n++) send($urandom_range(NUM_CHANNELS - 1), 900 + n, 0);
    #1 rst_n = 1'b1;
    drain();
    check_drops();
  endtask

  // ---------------------------------------------------------------------------
  // Directed loop cases
  // ---------------------------------------------------------------------------
  function automatic logic [2*ACC_W-1:0] phasor(real amplitude, real turns);
    int in_phase;
    int quadrature;
    in_phase   = int'(amplitude * $cos(2.0 * PI * turns));
    quadrature = int'(amplitude * $sin(2.0 * PI * turns));
    return {ACC_W'(in_phase), ACC_W'(quadrature)};
  endfunction

  typedef struct {
    real prompt;
    real phase;
    real early;
    real late;
    real very_early;
    real very_late;
    real noise;
    real noise_phase;
  } tap_plan_t;

  function automatic sn_dump_t planned_dump(int unsigned chan, int unsigned epoch,
                                            sn_loop_mode_e mode, tap_plan_t plan);
    sn_dump_t dump;
    dump              = '0;
    dump.valid        = 1'b1;
    dump.chan         = CHAN_W'(chan);
    dump.gen          = gen[chan];
    dump.part         = sn_part_e'(lock.chan_owner[chan]);
    dump.lane         = LANE_W'(chan % NUM_LANES);
    dump.epoch        = EPOCH_W'(epoch);
    dump.mode         = mode;
    dump.sample_count = SCOUNT_W'(24552);
    dump.acc[0]       = phasor(plan.very_early, plan.phase);
    dump.acc[1]       = phasor(plan.early, plan.phase);
    dump.acc[2]       = phasor(plan.prompt, plan.phase);
    dump.acc[3]       = phasor(plan.late, plan.phase);
    dump.acc[4]       = phasor(plan.very_late, plan.phase);
    dump.acc[5]       = phasor(plan.prompt, plan.phase);
    dump.acc[6]       = phasor(plan.noise, plan.noise_phase);
    return dump;
  endfunction

  function automatic longint unsigned record_word(record_bits_t data, int w);
    return data[64*w+:64];
  endfunction

  function automatic int field(longint unsigned word, int low, int width);
    return int'((word >> low) & ((64'd1 << width) - 1));
  endfunction

  function automatic int signed_field(longint unsigned word, int low, int width);
    int value;
    value = field(word, low, width);
    return (value >= (1 << (width - 1))) ? value - (1 << width) : value;
  endfunction

  // Pilot with a five-chip secondary code at offset 3, a slow phase ramp, a side-peak episode,
  // loss of signal and a reopened loop. Expected fields follow from the plan itself.
  task automatic scenario_loops();
    localparam int unsigned CHAN = 5;
    localparam int unsigned OFFSET = 3;
    localparam int unsigned CODE_LENGTH = 5;
    localparam logic [4:0] CODE = 5'b10110;
    localparam real AMPLITUDE = 1048576.0;
    localparam real STEP = 0.001;
    longint unsigned words[7];
    int              sync_dump;
    int              carr_seed;
    int              code_seed;
    tap_plan_t       plan;

    assign_channels(0);
    carr_seed = 32'h0123_4567;
    code_seed = 32'h0aaa_aaab;
    words[0]  = {32'(code_seed), 32'(carr_seed)};
    words[1]  = {32'd0, 32'h0200_0506};
    words[2]  = {16'h3c00, 16'h2d00, 16'h4e00, 16'h5700};
    words[3]  = {16'h8000, 16'h4a00, 16'h3e00, 16'h3400};
    words[4]  = {32'h0100_0100};
    words[5]  = 64'(CODE);
    words[6]  = 0;
    set_settings(CHAN, words);
    reset_dut();
    record_stall_percent = '{10, 10};
    update_stall_percent = 10;
    loop_stall_percent   = 10;
    lane_gap             = 3;

    for (int k = 0; k < 62; k++) begin
      automatic bit chip = CODE[(k+OFFSET)%CODE_LENGTH];
      plan.prompt      = chip ? AMPLITUDE : -AMPLITUDE;
      plan.phase       = 0.01 + STEP * k;
      plan.early       = 0.6 * plan.prompt;
      plan.late        = 0.4 * plan.prompt;
      plan.very_early  = (k == 30 || k == 31) ? 1.5 * plan.prompt : 0.2 * plan.prompt;
      plan.very_late   = 0.2 * plan.prompt;
      plan.noise       = 4096.0;
      plan.noise_phase = 0.37 * k;
      if (k >= 40) begin
        plan.prompt      = 4096.0;
        plan.phase       = plan.noise_phase;
        plan.early       = 4096.0;
        plan.late        = 4096.0;
        plan.very_early  = 0.0;
        plan.very_late   = 0.0;
      end
      if (k == 61) begin
        plan.prompt = AMPLITUDE;
        plan.phase  = 0.0;
      end
      send_dump(planned_dump(CHAN, k, (k == 60) ? MODE_OPEN : MODE_CLOSED, plan));
    end
    drain();
    check_bank();

    check(seen_records[CHAN].size() == 62 && seen_updates[CHAN].size() == 62,
          "an update entry and a record for every dump");
    if (seen_records[CHAN].size() != 62 || seen_updates[CHAN].size() != 62) return;

    // Secondary sync at the index the plan used
    sync_dump = -1;
    for (int k = 0; k < 40; k++) begin
      automatic longint unsigned state = record_word(seen_records[CHAN][k], 13);
      if (sync_dump < 0 && field(state, 52, 1) == 1) sync_dump = k;
    end
    $display("loops: secondary sync at dump %0d", sync_dump);
    check(sync_dump > 0 && sync_dump < CODE_LENGTH * (CODE_LENGTH + 1), "secondary sync reached");
    for (int k = (sync_dump < 0) ? 40 : sync_dump; k < 40; k++) begin
      automatic longint unsigned state = record_word(seen_records[CHAN][k], 13);
      check(field(state, 52, 1) == 1 && field(state, 55, 7) == (k + OFFSET) % CODE_LENGTH,
            $sformatf("dump %0d secondary index %0d", k, field(state, 55, 7)));
    end

    // Phase and frequency errors against the plan
    for (int k = 1; k < 40; k++) begin
      automatic longint unsigned state = record_word(seen_records[CHAN][k], 13);
      automatic longint unsigned dll = record_word(seen_records[CHAN][k], 15);
      automatic int expect_phase = int'((0.01 + STEP * k) * 65536.0);
      automatic int expect_step = int'(STEP * 65536.0);
      check(signed_field(dll, 32, 16) - expect_phase <= 2 &&
            expect_phase - signed_field(dll, 32, 16) <= 2, $sformatf(
            "dump %0d phase error %0d, plan %0d", k, signed_field(dll, 32, 16), expect_phase));
      check(signed_field(dll, 48, 16) - expect_step <= 2 &&
            expect_step - signed_field(dll, 48, 16) <= 2, $sformatf(
            "dump %0d frequency error %0d, plan %0d", k, signed_field(dll, 48, 16), expect_step));
      check(field(state, 48, 1) == 1 && field(state, 50, 1) == longint'(k >= sync_dump) &&
            field(state, 51, 1) == 0,
            $sformatf("dump %0d phase lock, pure PLL after sync, FLL off in phase lock", k));
    end
    check(field(record_word(seen_records[CHAN][0], 13), 53, 1) == 1, "first dump initializes");
    check(field(record_word(seen_records[CHAN][1], 13), 53, 1) == 0, "second dump continues");

    // A rising phase raises the carrier rate, and early ahead of late lowers the code rate
    check($signed(seen_updates[CHAN][39].carr_rate) > carr_seed, "carrier rate follows the phase");
    check(seen_updates[CHAN][39].code_rate < 32'(code_seed), "code rate follows early minus late");

    // Side peak in dumps 30 and 31: jump with the entry of 31, skip 32, restart at 33
    for (int k = 0; k < 40; k++) begin
      automatic longint unsigned state = record_word(seen_records[CHAN][k], 13);
      automatic int jump = signed_field(state, 32, 9);
      check(jump == ((k == 31) ? -8 : 0), $sformatf("dump %0d jump %0d", k, jump));
      check(int'(seen_updates[CHAN][k].jump_sixteenths) == ((k == 31) ? -8 : 0) ||
            (k == 31 && seen_updates[CHAN][k].jump_sixteenths == 9'h1f8), $sformatf(
            "dump %0d entry jump", k));
      check(field(state, 54, 1) == ((k == 32) ? 1 : 0), $sformatf("dump %0d BOC skip", k));
    end

    // Signal gone from dump 40: the 15th bad dump loses code lock and nulls the entries
    for (int k = 40; k < 60; k++) begin
      automatic longint unsigned state = record_word(seen_records[CHAN][k], 13);
      automatic bit locked = (k < 54);
      check(field(state, 49, 1) == locked && seen_updates[CHAN][k].is_null == !locked,
            $sformatf("dump %0d code lock %0d, null %0d", k, field(state, 49, 1),
                      seen_updates[CHAN][k].is_null));
      check(field(record_word(seen_records[CHAN][k], 0), 30, 1) == !locked, $sformatf(
            "dump %0d record null flag", k));
    end

    // One open-loop epoch reopens the loop
    check(seen_updates[CHAN][60].is_null, "open-loop entry is null");
    check(field(record_word(seen_records[CHAN][61], 13), 53, 1) == 1 &&
          field(record_word(seen_records[CHAN][61], 13), 49, 1) == 1, "reopened loop initializes");
  endtask

  // ---------------------------------------------------------------------------
  // Secondary-code switch entries
  // ---------------------------------------------------------------------------
  localparam int unsigned SEC_LENGTH = 5;
  localparam int unsigned SEC_OFFSET = 3;
  localparam logic [4:0] SEC_CODE = 5'b10110;

  function automatic bit sec_code_chip(int unsigned index);
    return SEC_CODE[index%SEC_LENGTH];
  endfunction

  // Dump at which secondary sync is declared, from the sync rule applied to the plan's signs
  function automatic int planned_sync();
    int unsigned j;
    int unsigned count;
    bit          sign;
    j     = 0;
    count = 0;
    sign  = 0;
    for (int k = 0; k < 200; k++) begin
      automatic bit b = !sec_code_chip(k + SEC_OFFSET);
      automatic int unsigned skip = 0;
      if (k > 0) begin
        if (j == 0 || ((b ^ sign) == (sec_code_chip(j) ^ sec_code_chip(j + SEC_LENGTH - 1)))) begin
          count++;
          if (count == SEC_LENGTH) return k;
        end else begin
          count = 0;
          skip  = 1;
        end
      end
      j    = (j + 1 + skip) % SEC_LENGTH;
      sign = b;
    end
    return -1;
  endfunction

  // Channel A switches at the epoch after the first entry. Channel B loses that entry to an
  // open-loop epoch, switches one epoch later with a new loop state, and then turns fast.
  task automatic scenario_sec();
    localparam int unsigned CHAN_A = 6;
    localparam int unsigned CHAN_B = 9;
    localparam int unsigned DUMPS = 40;
    localparam real AMPLITUDE = 1048576.0;
    localparam real STEP = 0.001;
    localparam real FAST_STEP = 0.3;
    longint unsigned words[7];
    tap_plan_t       plan;
    int              sync_dump;
    bit              sec_on;
    bit              open_loop;
    real             phase;

    assign_channels(50);
    words[0] = {32'h0aaa_aaab, 32'h0123_4567};
    words[1] = {32'd0, 24'(SEC_LENGTH) << 8 | 32'h2};
    words[2] = {16'h3c00, 16'h2d00, 16'h4e00, 16'h5700};
    words[3] = {16'h8000, 16'h4a00, 16'h3e00, 16'h3400};
    words[4] = {32'h0100_0100};
    words[5] = 64'(SEC_CODE);
    words[6] = 0;
    set_settings(CHAN_A, words);
    set_settings(CHAN_B, words);
    reset_dut();
    record_stall_percent = '{10, 10};
    update_stall_percent = 10;
    loop_stall_percent   = 10;
    lane_gap             = 3;

    sync_dump = planned_sync();
    $display("sec: planned sync at dump %0d", sync_dump);
    check(sync_dump > 0 && sync_dump + 6 < DUMPS, "plan reaches sync early enough");
    if (sync_dump <= 0 || sync_dump + 6 >= DUMPS) return;

    for (int k = 0; k < DUMPS; k++) begin
      for (int c = 0; c < 2; c++) begin
        automatic int unsigned chan = (c == 0) ? CHAN_A : CHAN_B;
        automatic bit chip = sec_code_chip(k + SEC_OFFSET);
        sec_on    = (c == 0) ? (k >= sync_dump + 2) : (k >= sync_dump + 3);
        open_loop = (c == 1) && (k == sync_dump + 2);
        phase     = 0.01 + STEP * k;
        if (c == 1 && k > sync_dump + 3) phase = 0.01 + STEP * k + FAST_STEP * (k - sync_dump - 3);
        // A wiped prompt keeps the sign that the polarity at sync names
        plan.prompt      = sec_on ? -AMPLITUDE : (chip ? AMPLITUDE : -AMPLITUDE);
        plan.phase       = phase;
        plan.early       = 0.5 * plan.prompt;
        plan.late        = 0.5 * plan.prompt;
        plan.very_early  = 0.2 * plan.prompt;
        plan.very_late   = 0.2 * plan.prompt;
        plan.noise       = 4096.0;
        plan.noise_phase = 0.37 * k;
        begin
          automatic sn_dump_t dump = planned_dump(chan, k, open_loop ? MODE_OPEN : MODE_CLOSED,
                                                  plan);
          dump.sec_on = sec_on;
          send_dump(dump);
        end
      end
    end
    drain();
    check_bank();

    check(seen_records[CHAN_A].size() == DUMPS && seen_updates[CHAN_A].size() == DUMPS &&
          seen_records[CHAN_B].size() == DUMPS && seen_updates[CHAN_B].size() == DUMPS,
          "an update entry and a record for every dump");
    if (seen_records[CHAN_A].size() != DUMPS || seen_updates[CHAN_A].size() != DUMPS) return;
    if (seen_records[CHAN_B].size() != DUMPS || seen_updates[CHAN_B].size() != DUMPS) return;

    // Entries ask for the switch from sync until the lane reports it
    for (int k = 0; k < DUMPS; k++) begin
      for (int c = 0; c < 2; c++) begin
        automatic int unsigned chan = (c == 0) ? CHAN_A : CHAN_B;
        automatic longint unsigned header = record_word(seen_records[chan][k], 0);
        automatic longint unsigned state = record_word(seen_records[chan][k], 13);
        automatic sn_update_t entry = seen_updates[chan][k];
        automatic bit planned_on = (c == 0) ? (k >= sync_dump + 2) : (k >= sync_dump + 3);
        automatic bit planned_set = (k >= sync_dump) && (k < sync_dump + 2);
        automatic int unsigned planned_index = (k + SEC_OFFSET + 2) % SEC_LENGTH;
        check(field(header, 31, 1) == planned_on, $sformatf(
              "channel %0d dump %0d record sec_on %0d", chan, k, field(header, 31, 1)));
        check(entry.sec_set == planned_set && field(state, 62, 1) == planned_set, $sformatf(
              "channel %0d dump %0d sec_set %0d, record %0d, plan %0d", chan, k, entry.sec_set,
              field(state, 62, 1), planned_set));
        check(entry.sec_index == SEC_INDEX_W'(planned_set ? planned_index : 0), $sformatf(
              "channel %0d dump %0d entry index %0d, plan %0d", chan, k, entry.sec_index,
              planned_set ? planned_index : 0));
      end
    end

    // Channel A: the index stops at that of the first wiped dump, and the polarity wipes it
    for (int k = sync_dump + 2; k < DUMPS; k++) begin
      automatic longint unsigned state = record_word(seen_records[CHAN_A][k], 13);
      automatic longint unsigned dll = record_word(seen_records[CHAN_A][k], 15);
      automatic int expect_phase = int'((0.01 + STEP * k) * 65536.0);
      automatic int expect_step = int'(STEP * 65536.0);
      check(field(state, 52, 1) == 1 && field(state, 50, 1) == 1 &&
            field(state, 55, 7) == (sync_dump + 2 + SEC_OFFSET) % SEC_LENGTH, $sformatf(
            "channel A dump %0d sync %0d, pure %0d, index %0d", k, field(state, 52, 1),
            field(state, 50, 1), field(state, 55, 7)));
      check(signed_field(dll, 32, 16) - expect_phase <= 2 &&
            expect_phase - signed_field(dll, 32, 16) <= 2, $sformatf(
            "channel A dump %0d phase error %0d, plan %0d", k, signed_field(dll, 32, 16),
            expect_phase));
      check(signed_field(dll, 48, 16) - expect_step <= 2 &&
            expect_step - signed_field(dll, 48, 16) <= 2, $sformatf(
            "channel A dump %0d frequency error %0d, plan %0d", k, signed_field(dll, 48, 16),
            expect_step));
    end

    // Channel B: open-loop entry is null, the new state has no sync, and the FLL keeps four
    // quadrants on the wiped dumps
    check(seen_updates[CHAN_B][sync_dump+2].is_null && !seen_updates[CHAN_B][sync_dump+2].sec_set,
          "channel B open-loop entry is null without sec_set");
    check(field(record_word(seen_records[CHAN_B][sync_dump+3], 13), 53, 1) == 1,
          "channel B state initialized after the open-loop epoch");
    for (int k = sync_dump + 3; k < DUMPS; k++) begin
      automatic longint unsigned state = record_word(seen_records[CHAN_B][k], 13);
      automatic longint unsigned dll = record_word(seen_records[CHAN_B][k], 15);
      automatic int expect_step = (k == sync_dump + 3) ? 0 : int'((STEP + FAST_STEP) * 65536.0);
      check(field(state, 52, 1) == 0 && field(state, 50, 1) == 0, $sformatf(
            "channel B dump %0d sync %0d, pure %0d", k, field(state, 52, 1), field(state, 50, 1)));
      check(signed_field(dll, 48, 16) - expect_step <= 2 &&
            expect_step - signed_field(dll, 48, 16) <= 2, $sformatf(
            "channel B dump %0d frequency error %0d, plan %0d", k, signed_field(dll, 48, 16),
            expect_step));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Settings copy from restore beats
  // ---------------------------------------------------------------------------
  typedef struct {
    bit           is_job;
    sn_job_t      job;
    sn_ctx_beat_t beat;
  } restore_item_t;

  restore_item_t restore_queue[NUM_LANES][$];

  // A job header takes one clock, and beats leave one per accepted transfer with random gaps
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_restore_driver
    always @(posedge clk) begin
      job[l].valid <= 1'b0;
      if (!restore[l].valid || restore_ready[l]) begin
        restore[l] <= '0;
        if (restore_queue[l].size() != 0 && $urandom_range(2) != 0) begin
          if (restore_queue[l][0].is_job) begin
            job[l] <= restore_queue[l].pop_front().job;
          end else begin
            restore[l] <= restore_queue[l].pop_front().beat;
          end
        end
      end
    end
  end

  task automatic restore_lane(int unsigned lane, int unsigned chan, logic [GEN_W-1:0] job_gen,
                              logic [63:0][31:0] config_words);
    restore_item_t item;
    item           = '{default: '0};
    item.is_job    = 1'b1;
    item.job.valid = 1'b1;
    item.job.chan  = CHAN_W'(chan);
    item.job.gen   = job_gen;
    restore_queue[lane].push_back(item);
    for (int b = 0; b < 14; b++) begin
      item            = '{default: '0};
      item.beat.valid = 1'b1;
      item.beat.last  = (b == 13);
      if (b < 8) begin
        item.beat.kind  = BEAT_CFG;
        item.beat.index = 4'(b);
        item.beat.data  = config_words[8*b+:8];
      end else begin
        item.beat.kind  = (b < 13) ? BEAT_LANE : BEAT_CMD;
        item.beat.index = (b < 13) ? 4'(b - 8) : 4'd0;
        item.beat.data  = {8{$urandom}};
      end
      restore_queue[lane].push_back(item);
    end
    @(posedge clk);
    while (restore_queue[lane].size() != 0 || restore[lane].valid) @(posedge clk);
  endtask

  // Bank words 0 to 6 as the settings copy rule places them
  function automatic void expected_copy(logic [63:0][31:0] config_words, output longint unsigned words[7]);
    int unsigned pilot;
    int unsigned first;
    pilot    = config_words[0][9:8];
    first    = 24 + 12 * pilot;
    words[0] = {config_words[3], config_words[1]};
    for (int w = 0; w < 4; w++) words[1+w] = {config_words[9+2*w], config_words[8+2*w]};
    words[5] = {config_words[first+1], config_words[first]};
    words[6] = {28'd0, config_words[first+3][3:0], config_words[first+2]};
  endfunction

  // Configuration words whose restore copies the given settings, with pilot generator 0
  function automatic logic [63:0][31:0] config_for(longint unsigned words[7]);
    logic [63:0][31:0] config_words;
    for (int w = 0; w < 64; w++) config_words[w] = $urandom;
    config_words[0][9:8] = 2'd0;
    config_words[1]      = words[0][31:0];
    config_words[3]      = words[0][63:32];
    for (int w = 0; w < 4; w++) begin
      config_words[8+2*w] = words[1+w][31:0];
      config_words[9+2*w] = words[1+w][63:32];
    end
    config_words[24]      = words[5][31:0];
    config_words[25]      = words[5][63:32];
    config_words[26]      = words[6][31:0];
    config_words[27][3:0] = words[6][35:32];
    return config_words;
  endfunction

  // New gains restored at the start of epoch 42 while dump 41 is queued
  // behind the given number of dumps. Dump 41 must take the settings of its
  // own epoch and dump 42 the new ones at every queue depth.
  task automatic settings_at_depth(int unsigned chan, int unsigned depth);
    longint unsigned   words[7];
    longint unsigned   expect_words[7];
    logic [63:0][31:0] config_words;
    int unsigned       lane;
    int unsigned       filler;
    bit                pending;
    lane   = chan % NUM_LANES;
    filler = 0;
    for (int c = 0; c < NUM_CHANNELS && filler < depth; c++) begin
      if (c % NUM_LANES != lane) begin
        send(c, 500, 0);
        filler++;
      end
    end
    send(chan, 41, 0);
    while (lane_queue[lane].size() != 0 || lane_drive[lane].valid) @(posedge clk);
    if (depth == 0) begin
      while (expect_records[chan].size() != 0) @(posedge clk);
    end

    // New gains and thresholds only, as a dump-interval command brings them
    random_words(words);
    for (int w = 0; w < 7; w++) begin
      if (w < 2 || w > 4) words[w] = model_bank[chan][w];
    end
    config_words = config_for(words);
    pending      = (expect_records[chan].size() != 0);
    restore_lane(lane, chan, gen[chan], config_words);
    while (expect_records[chan].size() != 0) @(posedge clk);
    restore_lane(lane, chan, gen[chan], config_words);
    repeat (4 * 7 * NUM_LANES + 10) @(posedge clk);

    expected_copy(config_words, expect_words);
    for (int w = 0; w < 7; w++) begin
      check(expect_words[w] == words[w], "settings of the test restore");
      check(bank[chan][w] == words[w], $sformatf(
            "depth %0d channel %0d settings word %0d not copied by the later restore", depth, chan,
            w));
      model_bank[chan][w] = words[w];
    end
    send(chan, 42, 0);
    drain();
    $display("settings_queue: depth %0d, dump 41 %0s at the first restore", depth,
             pending ? "waiting" : "done");
    if (depth != 0) check(pending, "dump 41 left before the restore of epoch 42");
  endtask

  task automatic scenario_settings_queue();
    assign_channels(0);
    for (int c = 0; c < NUM_CHANNELS; c++) random_settings(c);
    force_mode = MODE_CLOSED;
    reset_dut();
    record_stall_percent = '{0, 0};
    update_stall_percent = 0;
    lane_gap             = 1;
    settings_at_depth(1, 0);
    settings_at_depth(5, 96);
    check_bank();
  endtask

  task automatic scenario_copy();
    int unsigned     copies;
    assign_channels(50);
    for (int c = 0; c < NUM_CHANNELS; c++) random_settings(c);
    loop_stall_percent = 10;
    reset_dut();
    record_stall_percent = '{10, 10};
    update_stall_percent = 10;
    lane_gap             = 2;

    // Dump traffic on channels 0 to 63 while channels 64 and up get their settings copied
    for (int n = 0; n < 200; n++) send($urandom_range(63), 1000 + n, 0);
    copies = 0;
    for (int round = 0; round < 6; round++) begin
      logic [NUM_LANES-1:0][63:0][31:0] config_words;
      int unsigned                      target[NUM_LANES];
      bit                               stale[NUM_LANES];
      longint unsigned                  previous_words[NUM_LANES][7];
      for (int l = 0; l < NUM_LANES; l++) begin
        for (int w = 0; w < 64; w++) config_words[l][w] = $urandom;
        target[l] = 64 + 4 * round + l;
        if (target[l] >= NUM_CHANNELS) target[l] = NUM_CHANNELS - 1 - l;
        stale[l] = (round == 5 && l == 0);
        for (int w = 0; w < 7; w++) previous_words[l][w] = bank[target[l]][w];
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        automatic int unsigned lane = l;
        automatic logic [GEN_W-1:0] job_gen = stale[lane] ? gen[target[lane]] + 8'd1 : gen[target[lane]];
        fork
          restore_lane(lane, target[lane], job_gen, config_words[lane]);
        join_none
      end
      wait fork;
      repeat (4 * 7 * NUM_LANES + 10) @(posedge clk);
      for (int l = 0; l < NUM_LANES; l++) begin
        longint unsigned expect_words[7];
        expected_copy(config_words[l], expect_words);
        for (int w = 0; w < 7; w++) begin
          automatic longint unsigned want = stale[l] ? previous_words[l][w] : expect_words[w];
          check(bank[target[l]][w] == want, $sformatf(
                "lane %0d channel %0d settings word %0d\n  got    %h\n  expect %h", l, target[l], w,
                bank[target[l]][w], want));
        end
        copies++;
      end
    end
    $display("copy: %0d restores checked, %0d stale loop writes dropped", copies, stale_loop_writes);
    check(stale_loop_writes > 0, "a restore with a stale generation was tried");
    drain();
    check_drops();
    check_bank();
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    string scenario;
    void'($urandom(seed_from_plusargs("trk_records")));
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "records";
    checks         = 0;
    errors         = 0;
    cycle          = 0;
    records_total  = 0;
    max_a_wait     = 0;
    a_records_done = 0;
    expect_drops   = '{0, 0};
    rst_n          = 1'b0;
    gen            = '0;
    lock           = '0;
    job            = '0;
    restore        = '0;
    force_mode     = -1;
    loop_stall_percent = 0;
    stale_loop_writes  = 0;
    write_hold_chan    = -1;
    write_hold_clocks  = 0;
    write_holds        = 0;
    late_write_chan    = -1;
    late_writes        = 0;
    clear_state();

    case (scenario)
      "records":     scenario_records();
      "stale_queue": scenario_stale_queue();
      "burst":       scenario_burst();
      "alternate":   scenario_alternate();
      "reset":       scenario_reset();
      "held":        scenario_held_partition();
      "held_hold":   scenario_held_with_hold();
      "loops":       scenario_loops();
      "copy":        scenario_copy();
      "sec":         scenario_sec();
      "busy":        scenario_busy();
      "loop_busy":   scenario_loop_busy();
      "settings_queue": scenario_settings_queue();
      default:       $fatal(1, "unknown scenario %s", scenario);
    endcase

    $display("scenario %s: %0d records (A %0d, B %0d), %0d checks, %0d errors", scenario,
             records_total, records_seen[0], records_seen[1], checks, errors);
    if (errors == 0 && checks > 0 && records_total > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
