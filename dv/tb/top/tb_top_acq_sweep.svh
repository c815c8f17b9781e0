// =============================================================================
// tb_top_acq_sweep.svh : soft reset placed across a job's snapshot reads
// =============================================================================

  // ===========================================================================
  // Bus events and memory figures
  // ===========================================================================
  longint unsigned sweep_ar[2][$];
  longint unsigned sweep_write_take[2];
  longint unsigned sweep_read_take[2];
  int unsigned     sweep_read_count[2];
  int unsigned     sweep_peak_aw[2];

  // Worst figures of the fence bound seen so far. W and G are at least one
  // clock, the shortest time between two beats.
  longint unsigned fence_aw_wait;
  longint unsigned fence_a;
  longint unsigned fence_w_gap;
  longint unsigned fence_w = 1;
  longint unsigned fence_l;
  longint unsigned fence_r;
  longint unsigned fence_g = 1;
  longint unsigned fence_open_ar[$];
  bit              fence_r_started;
  longint unsigned fence_last_r;

  always @(posedge clk) begin
    if (active) begin
      for (int p = 0; p < 2; p++) begin
        if (host_req[p].awvalid && host_rsp[p].awready) sweep_write_take[p] = tick;
        if (host_req[p].arvalid && host_rsp[p].arready) begin
          sweep_read_take[p] = tick;
          sweep_read_count[p]++;
        end
      end

      if (mem_req.awvalid && !mem_rsp.awready) begin
        fence_aw_wait++;
        if (fence_aw_wait > fence_a) fence_a = fence_aw_wait;
      end else begin
        fence_aw_wait = 0;
      end
      if (mem_req.wvalid && !mem_rsp.wready) begin
        fence_w_gap++;
        if (fence_w_gap + 1 > fence_w) fence_w = fence_w_gap + 1;
      end else begin
        fence_w_gap = 0;
      end
      if (mem_req.awvalid && mem_rsp.awready && mem_req.awid[2:1] == CLASS_PEAK &&
          !mem_req.awid[3]) begin
        sweep_peak_aw[mem_req.awid[0]]++;
      end

      if (mem_req.arvalid && mem_rsp.arready) begin
        if (mem_req.arid[2:1] == CLASS_READ) sweep_ar[mem_req.arid[0]].push_back(tick);
        fence_open_ar.push_back(tick);
      end
      if (mem_rsp.rvalid && mem_req.rready) begin
        if (!fence_r_started && fence_open_ar.size() != 0) begin
          if (tick - fence_open_ar[0] > fence_r) fence_r = tick - fence_open_ar[0];
        end else if (fence_r_started && tick - fence_last_r > fence_g) begin
          fence_g = tick - fence_last_r;
        end
        fence_r_started = !mem_rsp.rlast;
        fence_last_r    = tick;
        if (mem_rsp.rlast && fence_open_ar.size() != 0) void'(fence_open_ar.pop_front());
      end
    end
  end

  // L, from the last W beat of a burst to its B response, in the model's clocks
  initial begin
    wait (selected);
    forever begin
      sn_axi_burst burst;
      u_mem.completed.get(burst);
      if (burst.b_cycle - burst.last_w_cycle > fence_l) fence_l = burst.b_cycle - burst.last_w_cycle;
    end
  end

  function automatic longint unsigned fence_bound();
    return 8 * (fence_a + 16 * fence_w) + fence_l + 4 * (fence_r + 256 * fence_g) + 64;
  endfunction

  // ===========================================================================
  // Limits taken from the specification
  // ===========================================================================
  // Drain bound D of the engine for the victim's job in service. The whole soft
  // reset lasts at most the fence bound plus D.
  function automatic longint unsigned sweep_drain();
    longint unsigned points;
    points = longint'(1) << field("log2_points");
    return field("noncoherent") * points + 2 * points + 64;
  endfunction

  // Job from submission to record. The code term is kept to its fraction
  // before the whole sum is rounded down, so a count of clocks compares with
  // it as with the exact limit.
  function automatic longint unsigned job_limit(int unsigned bin_count);
    longint unsigned points;
    longint unsigned samples;
    points  = longint'(1) << field("log2_points");
    samples = (field("coherent") * field("noncoherent") * points * (longint'(1) << 32)
               + field("resample_rate") - 1) / field("resample_rate");
    return points + ((8 * points * field("code_rate")) >> 38) + 16 + samples + 64
           + bin_count * (field("noncoherent") * points + 4) + 2 * (points + 64) + 32;
  endfunction

  // ===========================================================================
  // One placement
  // ===========================================================================
  typedef enum int {
    PLACE_AFTER_READS,
    PLACE_FROM_BURST
  } sweep_place_e;

  int unsigned     sweep_failures;
  int unsigned     sweep_placements;
  longint unsigned sweep_lead;
  longint unsigned sweep_cal[$];
  longint unsigned sweep_worst;
  bit              sweep_fresh = 1'b1;
  int unsigned     sweep_slot[2];
  bit              sweep_reached[longint];

  longint unsigned sweep_earliest;

  // Job fields of a submission, all but the submitting write
  task automatic sweep_fields(submission_t item);
    page_write(item.part, REG_ACQ_TAG, 32'(item.tag));
    page_write(item.part, REG_ACQ_CODE, 32'(item.code_addr));
    page_write(item.part, REG_ACQ_DOPPLER, 32'(item.first) | (32'(field("doppler_step")) << 16));
    page_write(item.part, REG_ACQ_BINS, item.bin_count);
  endtask

  function automatic void sweep_check(bit ok, string text);
    checks++;
    if (!ok) begin
      errors++;
      sweep_failures++;
      $display("CHECK FAILED tick %0d: %s", tick, text);
    end
  endfunction

  task automatic sweep_core_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (8) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    wait (!port_blocked);
    fence_open_ar.delete();
    fence_r_started = 1'b0;
    sweep_fresh     = 1'b1;
  endtask

  // Offset of a clock from the submission, named by the last burst at or before it
  function automatic string sweep_where(longint offset);
    int k;
    k = -1;
    foreach (sweep_cal[j]) if (longint'(sweep_cal[j]) <= offset) k = j;
    if (k < 0) return $sformatf("%0d clocks before burst 0", longint'(sweep_cal[0]) - offset);
    return $sformatf("burst %0d + %0d", k, offset - longint'(sweep_cal[k]));
  endfunction

  task automatic sweep_place(int unsigned victim, sweep_place_e how, longint offset,
                             int unsigned burst);
    int unsigned     other;
    longint unsigned submitted;
    longint unsigned call;
    longint unsigned start;
    longint unsigned limit;
    longint unsigned length;
    longint unsigned bound;
    longint          placed;
    int unsigned     reads;
    int unsigned     peaks;
    logic [31:0]     value;
    bit              read_done;
    bit              other_done;
    string           where;
    submission_t     item;

    other = 1 - victim;
    if (sweep_fresh) begin
      setup_pair(1, 1);
      sweep_slot  = '{0, 0};
      sweep_fresh = 1'b0;
    end
    sweep_ar[0].delete();
    sweep_ar[1].delete();

    // Two jobs of the victim and one of the other partition. The other's job is
    // submitted on its own page just after the victim's first, and a placement
    // at the first two bursts, 12 clocks after the submission, goes without the
    // victim's second job, whose submission would still be under way.
    sweep_fields(submissions[0]);
    sweep_fields(submissions[2]);
    page_write(victim, REG_ACQ_SUBMIT, 32'd1);
    submitted  = sweep_write_take[victim];
    other_done = 1'b0;
    fork
      begin
        page_write(other, REG_ACQ_SUBMIT, 32'd1);
        page_read(other, REG_ACQ_STATUS, value);
        sweep_check(value[10:8] == 3'b010, $sformatf("%s ACQ_STATUS 0x%08x after its submission",
                                                     other ? "B" : "A", value));
        other_done = 1'b1;
      end
    join_none
    @(posedge clk);
    if (how == PLACE_AFTER_READS && sweep_placements == 0) begin
      sweep_earliest = tick + 1 - submitted;
    end
    if (how != PLACE_FROM_BURST || burst >= 2) begin
      page_read(victim, REG_ACQ_STATUS, value);
      sweep_check(value[10:8] == 3'b010, $sformatf("%s ACQ_STATUS 0x%08x after its submission",
                                                   victim ? "B" : "A", value));
      submit(submissions[1]);
    end
    peaks = sweep_peak_aw[victim];

    // The start of the soft reset, sweep_lead clocks after the call of the write.
    // A start before burst k, or within a clock of the earliest one after it, is
    // timed from burst k - 1 (or the submission) and the calibration run's gap,
    // because burst k may then never come, and it is seen a clock late.
    @(posedge clk);
    case (how)
      PLACE_AFTER_READS: begin
        longint unsigned quiet;
        while (sweep_ar[victim].size() == 0) @(posedge clk);
        quiet = tick;
        while (tick < quiet + 3000) begin
          @(posedge clk);
          if (sweep_ar[victim][$] > quiet) quiet = sweep_ar[victim][$];
        end
      end
      default: begin
        longint unsigned since;
        longint unsigned due;
        int unsigned     ahead;
        since  = tick;
        ahead = (offset <= longint'(sweep_lead) + 1 && burst < sweep_cal.size()) ? 1 : 0;
        while (sweep_ar[victim].size() + ahead <= burst && tick < since + 4000) @(posedge clk);
        if (sweep_ar[victim].size() + ahead <= burst) begin
          due = tick;
        end else if (ahead == 0) begin
          due = sweep_ar[victim][burst] + offset - sweep_lead;
        end else if (burst == 0) begin
          due = submitted + sweep_cal[0] + offset - sweep_lead;
        end else begin
          due = sweep_ar[victim][burst-1] + sweep_cal[burst] - sweep_cal[burst-1] + offset -
                sweep_lead;
        end
        while (tick < due) @(posedge clk);
      end
    endcase
    call = tick;
    page_write(victim, REG_SOFT_RESET, 32'd1);
    start = sweep_write_take[victim] + 2;
    if (how == PLACE_AFTER_READS && sweep_placements == 0) begin
      sweep_lead     = start - call;
      sweep_earliest = sweep_earliest + sweep_lead;
      for (int k = 0; k < sweep_ar[victim].size(); k++) begin
        sweep_cal.push_back(sweep_ar[victim][k] - submitted);
      end
    end
    placed = longint'(start - submitted);
    sweep_placements++;

    // Offset from burst k as it came, or as the calibration run predicts it
    if (how == PLACE_FROM_BURST) begin
      longint relative;
      if (sweep_ar[victim].size() > burst) begin
        relative = longint'(start) - longint'(sweep_ar[victim][burst]);
      end else if (burst == 0) begin
        relative = placed - longint'(sweep_cal[0]);
      end else if (sweep_ar[victim].size() == burst) begin
        relative = longint'(start) - longint'(sweep_ar[victim][burst-1])
                 - longint'(sweep_cal[burst] - sweep_cal[burst-1]);
      end else begin
        relative = placed - longint'(sweep_cal[burst]);
      end
      sweep_reached[longint'(burst) * 100_000 + relative] = 1'b1;
      where = $sformatf("burst %0d %s %0d", burst, (relative < 0) ? "-" : "+",
                        (relative < 0) ? -relative : relative);
    end else begin
      where = sweep_where(placed);
    end

    // A read held at the page is taken in the first clock after the reset
    reads     = sweep_read_count[victim];
    read_done = 1'b0;
    fork
      begin
        page_read(victim, REG_SOFT_RESET, value);
        read_done = 1'b1;
      end
    join_none
    limit = start + fence_bound() + sweep_drain() + 1000;
    while (sweep_read_count[victim] == reads && tick < limit) @(posedge clk);
    wait (other_done);
    if (sweep_read_count[victim] == reads) begin
      sweep_check(1'b0, $sformatf("%s soft reset at %s (%0d after the submission) has not ended after %0d clocks",
                                  victim ? "B" : "A", where, placed, tick - start));
      sweep_check(1'b0, $sformatf("%s's queued job lost to the core reset that ends the hang",
                                  other ? "B" : "A"));
      sweep_core_reset();
      wait (read_done);
      return;
    end
    wait (read_done);
    length = sweep_read_take[victim] - start;
    bound  = fence_bound() + sweep_drain();
    if (length > sweep_worst) sweep_worst = length;
    sweep_check(length <= bound, $sformatf("%s soft reset at %s took %0d clocks, bound %0d (fence %0d, A %0d W %0d L %0d R %0d G %0d, drain %0d)",
                                           victim ? "B" : "A", where, length, bound,
                                           fence_bound(), fence_a, fence_w, fence_l, fence_r,
                                           fence_g, sweep_drain()));
    sweep_check(value[1:0] == 2'b10, $sformatf("SOFT_RESET 0x%08x in the first read after the reset at %s",
                                               value, where));
    page_read(victim, REG_IRQ_STATUS, value);
    sweep_check(value[2], $sformatf("IRQ_STATUS 0x%03x after the reset at %s, soft_reset_done clear",
                                    value, where));

    // The other partition's record, against the model
    item  = submissions[2];
    limit = tick + 4 * job_limit(item.bin_count);
    do begin
      repeat (256) @(posedge clk);
      page_read(other, REG_PEAK_WIDX, value);
    end while (value == sweep_slot[other] && tick < limit);
    if (value == sweep_slot[other]) begin
      sweep_check(1'b0, $sformatf("no record of %s within %0d clocks of the reset at %s",
                                  other ? "B" : "A", 4 * job_limit(item.bin_count), where));
      sweep_core_reset();
      return;
    end
    sweep_check(value == (sweep_slot[other] + 1) % PEAK_SLOTS,
                $sformatf("%s PEAK_WIDX %0d, expected %0d", other ? "B" : "A", value,
                          (sweep_slot[other] + 1) % PEAK_SLOTS));
    for (int w = 0; w < REC_WORDS; w++) begin
      logic [63:0] word;
      logic [63:0] expected;
      word = u_mem.peek(window_of(other) + 40'h1_0000 +
                        AXI_ADDR_W'(REC_BYTES * sweep_slot[other] + 8 * w));
      expected = (w < PEAK_WORDS) ? item.record[w] : '0;
      sweep_check(word === expected, $sformatf("%s record word %0d = 0x%016x, model 0x%016x (reset at %s)",
                                               other ? "B" : "A", w, word, expected, where));
    end
    sweep_slot[other] = value;
    page_write(other, REG_PEAK_RIDX, value);
    sweep_check(sweep_peak_aw[victim] == peaks,
                $sformatf("%s wrote a peak record of its abandoned job (reset at %s)",
                          victim ? "B" : "A", where));
    $display("placement %0d (%s): reset of %s took %0d clocks (bound %0d), record of %s exact",
             placed, where, victim ? "B" : "A", length, bound, other ? "B" : "A");

    // The victim's page was cleared by its reset
    program_page(victim);
  endtask

  // ===========================================================================
  // Sweep
  // ===========================================================================
  // Without backpressure every AR gets its first R beat 4 clocks later and then
  // a beat per clock, and the start is placed on every clock of the listed
  // ranges of offsets from the AR of a burst of the victim's first job. The calibration run resets 3,000 clocks after
  // the last burst, because the reads pause for the replica transform after
  // the first two bursts. With backpressure the start is placed at a random
  // delay after a random burst.
  task automatic run_sweep();
    string       name;
    int unsigned victim;
    int unsigned count;
    bit          random;
    int unsigned range_burst[$];
    longint      range_low[$];
    longint      range_high[$];
    sn_rng       draw;

    if (!$value$plusargs("victim=%s", name) || (name != "a" && name != "b")) begin
      $fatal(1, "+victim= must be a or b");
    end
    victim = (name == "b");
    random = $test$plusargs("backpressure");
    if (!$value$plusargs("placements=%d", count)) count = 16;
    if (submissions.size() != 3 || submissions[0].part != victim ||
        submissions[1].part != victim || submissions[2].part == victim) begin
      $fatal(1, "jobs.txt must hold two jobs of the victim and one of the other partition");
    end
    draw = new({seed_name("top_acq_sweep"), "/placements"});
    u_host_a.no_delay = 1'b1;
    u_host_b.no_delay = 1'b1;
    u_lock.no_delay   = 1'b1;
    u_host_a.timeout  = 100_000;
    u_host_b.timeout  = 100_000;
    if (!random) begin
      u_mem.aw_ready_pct  = 100;
      u_mem.w_ready_pct   = 100;
      u_mem.ar_ready_pct  = 100;
      u_mem.r_latency_min = 3;
      u_mem.r_latency_max = 3;
      u_mem.r_beat_pct    = 100;
      u_mem.b_latency_min = 4;
      u_mem.b_latency_max = 4;
    end

    phase = "calibration";
    sweep_place(victim, PLACE_AFTER_READS, 0, 0);
    if (sweep_cal.size() < 4) $fatal(1, "calibration run saw %0d bursts", sweep_cal.size());
    $display("calibration: %0d bursts of %s at %0d, %0d, %0d and %0d to %0d clocks after the submission, earliest start %0d, lead %0d, R %0d",
             sweep_cal.size(), victim ? "B" : "A", sweep_cal[0], sweep_cal[1], sweep_cal[2],
             sweep_cal[sweep_cal.size() / 2], sweep_cal[sweep_cal.size() / 2 + 1],
             sweep_earliest, sweep_lead, fence_r);

    phase = "placements";
    if (random) begin
      for (int j = 0; j < count; j++) begin
        int unsigned burst;
        int unsigned delay;
        burst = draw.below(sweep_cal.size());
        delay = draw.range(sweep_lead, sweep_lead + 160);
        sweep_place(victim, PLACE_FROM_BURST, delay, burst);
      end
    end else begin
      int unsigned middle;
      int unsigned last;
      middle = sweep_cal.size() / 2;
      last   = sweep_cal.size() - 1;
      range_burst.push_back(2);
      range_low.push_back(-4);
      range_high.push_back(12);
      range_burst.push_back(middle);
      range_low.push_back(0);
      range_high.push_back(longint'(sweep_cal[middle + 1] - sweep_cal[middle]));
      range_burst.push_back(last);
      range_low.push_back(-4);
      range_high.push_back(20);

      // The first two bursts go last, because a reset in the replica transform
      // can stop the run on an assertion of the code unit
      range_burst.push_back(0);
      range_low.push_back((longint'(sweep_earliest) - longint'(sweep_cal[0]) > -8) ?
                          longint'(sweep_earliest) - longint'(sweep_cal[0]) : -8);
      range_high.push_back(longint'(sweep_cal[1] - sweep_cal[0]) + 16);

      // A start that misses its clock by the bursts' jitter is tried once more
      for (int pass = 0; pass < 2; pass++) begin
        for (int r = 0; r < range_low.size(); r++) begin
          for (longint x = range_low[r]; x <= range_high[r]; x++) begin
            if (!sweep_reached.exists(longint'(range_burst[r]) * 100_000 + x)) begin
              sweep_place(victim, PLACE_FROM_BURST, x, range_burst[r]);
            end
          end
        end
      end
      for (int r = 0; r < range_low.size(); r++) begin
        int unsigned missed;
        missed = 0;
        for (longint x = range_low[r]; x <= range_high[r]; x++) begin
          missed += !sweep_reached.exists(longint'(range_burst[r]) * 100_000 + x);
        end
        sweep_check(missed == 0, $sformatf("%0d clocks of burst %0d %0d to %0d not reached",
                                           missed, range_burst[r], range_low[r],
                                           range_high[r]));
        $display("burst %0d: start placed on %0d of the clocks %0d to %0d from its AR",
                 range_burst[r], range_high[r] - range_low[r] + 1 - missed, range_low[r],
                 range_high[r]);
      end
    end

    // The victim's engine and page serve a whole job again
    phase = "victim's job";
    if (sweep_fresh) begin
      setup_pair(1, 1);
      sweep_fresh = 1'b0;
    end
    begin
      logic [31:0] value;
      longint unsigned limit;
      submit(submissions[0]);
      limit = tick + 4 * job_limit(submissions[0].bin_count);
      do begin
        repeat (256) @(posedge clk);
        page_read(victim, REG_PEAK_WIDX, value);
      end while (value == 0 && tick < limit);
      sweep_check(value == 1, $sformatf("%s PEAK_WIDX %0d after its job, expected 1",
                                        victim ? "B" : "A", value));
      for (int w = 0; w < REC_WORDS; w++) begin
        logic [63:0] word;
        logic [63:0] expected;
        word = u_mem.peek(window_of(victim) + 40'h1_0000 + AXI_ADDR_W'(8 * w));
        expected = (w < PEAK_WORDS) ? submissions[0].record[w] : '0;
        sweep_check(word === expected, $sformatf("%s record word %0d after the sweep = 0x%016x, model 0x%016x",
                                                 victim ? "B" : "A", w, word, expected));
      end
    end
    $display("sweep: %0d placements, %0d failed checks, longest soft reset %0d clocks, fence bound %0d, drain %0d",
             sweep_placements, sweep_failures, sweep_worst, fence_bound(), sweep_drain());
  endtask
