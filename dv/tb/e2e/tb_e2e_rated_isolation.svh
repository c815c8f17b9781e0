// =============================================================================
// tb_e2e_rated_isolation.svh : partition B aggressor beside A at the rated mix
// =============================================================================

  // ===========================================================================
  // Answers and registers named by the specification
  // ===========================================================================
  localparam int unsigned RESULT_BAND        = 4;
  localparam int unsigned RESULT_PENDING     = 13;
  localparam int unsigned RESULT_ADDRESS     = 14;

  localparam int unsigned ACQ_REFUSE_FULL    = 1;
  localparam int unsigned ACQ_REFUSE_SIZE    = 2;
  localparam int unsigned ACQ_REFUSE_REGION  = 6;
  localparam int unsigned ACQ_QUEUE_DEPTH    = 4;
  localparam logic [31:0] ACQ_MODE_1024      = 32'h0001_01A0;
  localparam logic [31:0] ACQ_MODE_512       = 32'h0001_0190;

  localparam logic [31:0] IRQ_ACCESS_ERROR   = 32'h800;
  localparam logic [31:0] IRQ_COMMAND_LATE   = 32'h040;
  localparam logic [31:0] IRQ_DMA_FULL       = 32'h010;
  localparam logic [31:0] IRQ_DMA_ERROR      = 32'h008;
  localparam logic [31:0] IRQ_ACQ_DONE       = 32'h002;

  // Submissions to a full queue per burst, after the first refusal
  localparam int unsigned FULL_RETRIES       = 2;

  // B's dump ring, small enough to fill within its first epoch
  localparam int unsigned AGGRESSOR_RING     = 16;

  // ===========================================================================
  // Aggressor counts
  // ===========================================================================
  int unsigned     aggressor_churns;
  int unsigned     aggressor_commands;
  int unsigned     aggressor_slews;
  int unsigned     aggressor_late;
  int unsigned     aggressor_refusals;
  int unsigned     aggressor_decoder_errors;
  int unsigned     acq_tag;
  int unsigned     acq_bursts;
  int unsigned     acq_full_refusals;
  int unsigned     acq_full_at[ACQ_QUEUE_DEPTH + 1];
  int unsigned     acq_probe_refusals;
  int unsigned     acq_total_accepted;
  int unsigned     acq_total_refused;
  longint unsigned halt_widx;
  longint unsigned halt_drops;
  longint unsigned stall_drops;
  bit              aggressor_halted;

  // ===========================================================================
  // Raw accesses
  // ===========================================================================
  task automatic page_read_resp(int unsigned part, logic [17:0] addr, output logic [31:0] data,
                                output logic [1:0] resp);
    port_lock[part].get();
    transfer(part, 1'b0, addr, 0, data, resp);
    port_lock[part].put();
  endtask

  // A refused channel write, counted apart from the OK answers
  task automatic chan_refused(int unsigned part, int unsigned chan, int unsigned word,
                              logic [31:0] data, int unsigned want, string what);
    chan_expect(part, chan, word, data, want, what);
    aggressor_refusals++;
  endtask

  // Running slots of a partition with at least least_records records in the model
  function automatic void running_slots(int unsigned part, int unsigned least_records,
                                        output int unsigned slots[$]);
    slots.delete();
    for (int k = 0; k < slot_count; k++) begin
      if (plan[k].used && plan[k].part == part && slot_stream[k] >= 0 &&
          sn_e2e_predict(slot_stream[k]) >= int'(least_records)) begin
        slots.push_back(k);
      end
    end
  endfunction

  // ===========================================================================
  // Churn with refused operations around the FREE
  // ===========================================================================
  // A lane that the partition may not allocate on: the other partition's own
  // lane, or the first index past the lanes of the build
  function automatic int unsigned forbidden_lane(int unsigned part);
    for (int l = 0; l < NUM_LANES; l++) begin
      if (lane_used[1-part][l] && !lane_used[part][l]) return l;
    end
    return NUM_LANES;
  endfunction

  task automatic aggressor_churn(int unsigned part);
    int unsigned slots[$];
    int unsigned slot;
    int unsigned chan;
    int unsigned lane;
    logic [31:0] alloc_word;
    running_slots(part, 0, slots);
    if (slots.size() == 0) return;
    slot       = slots[rng.below(slots.size())];
    chan       = plan[slot].chan;
    lane       = other_lane(part, chan_lane[chan], 64 / BAND_RATE_DIV[plan[slot].band]);
    alloc_word = {26'd0, 2'(plan[slot].band), 2'd0, 2'(lane)};

    // A running channel refuses ALLOC, START, a code word and a read-only word
    chan_refused(part, chan, CHAN_ALLOC, alloc_word, RESULT_STATE, "ALLOC of a running channel");
    chan_refused(part, chan, CHAN_START, 0, RESULT_STATE, "START of a running channel");
    chan_refused(part, chan, 16, plan[slot].cfg[16] ^ 32'h1, RESULT_STATE,
                 "code word write on a running channel");
    chan_refused(part, chan, CHAN_STATUS, 0, RESULT_ADDRESS, "write to STATUS");

    chan_expect(part, chan, CHAN_FREE, 0, RESULT_OK, "FREE");
    release_load(slot);
    retire(slot_stream[slot]);
    slot_stream[slot] = -1;
    chan_gen[chan]++;

    // A free channel refuses FREE, START and commits, and bad lanes and bands
    chan_refused(part, chan, CHAN_FREE, 0, RESULT_STATE, "FREE of a free channel");
    chan_refused(part, chan, CHAN_START, 0, RESULT_STATE, "START of a free channel");
    chan_refused(part, chan, CHAN_CMD_COMMIT, 1000, RESULT_STATE, "commit on a free channel");
    chan_refused(part, chan, CHAN_ALLOC, {26'd0, 2'(plan[slot].band), 2'd0,
                                          2'(forbidden_lane(part))}, RESULT_LANE,
                 "ALLOC on a lane the partition does not own");
    if (NB < 4) begin
      chan_refused(part, chan, CHAN_ALLOC, {26'd0, 2'(NB), 2'd0, 2'(lane)}, RESULT_BAND,
                   "ALLOC on a band past the build");
    end

    allocate(slot, lane);
    wait_idle(slot);
    churn_pending = 1'b1;
    start(slot, 2048);
    churn_pending = 1'b0;
    aggressor_churns++;
    $display("aggressor: channel %0d reallocated on lane %0d at tick %0d", chan, lane, tick);
  endtask

  // ===========================================================================
  // Commands: a late commit, then a slew or new rates, phase and jump
  // ===========================================================================
  task automatic aggressor_command(int unsigned part, bit slew);
    int unsigned slots[$];
    int unsigned slot;
    int unsigned chan;
    int          s;
    int          epoch;
    int unsigned result;
    logic [31:0] status;
    logic [31:0] started;
    logic [31:0] flags;
    logic [31:0] carr_rate;
    logic [31:0] code_rate;
    logic [31:0] carr_phase;
    int          jump;

    running_slots(part, 1, slots);

    // Slews of more than a code period go to channels at 24.552 Msps
    if (slew) begin
      int unsigned fitting[$];
      foreach (slots[k]) if (BAND_RATE_DIV[plan[slots[k]].band] == 4) fitting.push_back(slots[k]);
      slots = fitting;
    end
    if (slots.size() == 0) return;
    slot = slots[rng.below(slots.size())];
    chan = plan[slot].chan;
    s    = slot_stream[slot];
    page_read(part, chan_reg(chan, CHAN_STATUS), status);
    if (!status[8] || status[6] || status[7]) return;

    // The started epoch itself is late
    page_read(part, chan_reg(chan, CHAN_EPOCH), started);
    chan_refused(part, chan, CHAN_CMD_COMMIT, started, RESULT_LATE, "commit for the started epoch");
    aggressor_late++;

    // The epoch after the one in progress, held in the model until the commit is answered
    void'(sn_e2e_predict(s));
    epoch = sn_e2e_next_epoch(s);
    if (epoch < 0) epoch = sn_e2e_record_epoch(s, sn_e2e_predict(s) - 1) + 1;
    epoch += 1;
    sn_e2e_hold(s, epoch);
    carr_rate  = plan[slot].cfg[1] + 32'(int'(rng.below(1 << 17)) - (1 << 16));
    code_rate  = plan[slot].cfg[3] - 32'(rng.below(4096));
    carr_phase = rng.next32();
    jump       = int'(rng.below(129)) - 64;
    if (slew) begin
      flags = 32'h20;
      page_write(part, chan_reg(chan, CHAN_CMD_FLAGS), flags);
      page_write(part, chan_reg(chan, CHAN_CMD_SLEW), 32'd30000);
    end else begin
      flags = 32'h7;
      if (rng.below(2) != 0) flags |= {7'd0, 9'(jump), 16'h0010};
      page_write(part, chan_reg(chan, CHAN_CMD_FLAGS), flags);
      page_write(part, chan_reg(chan, CHAN_CMD_CARR_RATE), carr_rate);
      page_write(part, chan_reg(chan, CHAN_CMD_CODE_RATE), code_rate);
      page_write(part, chan_reg(chan, CHAN_CMD_CARR), carr_phase);
    end
    chan_write(part, chan, CHAN_CMD_COMMIT, epoch, result);
    if (result == RESULT_OK) begin
      sn_e2e_command(s, epoch, flags, carr_rate, code_rate, carr_phase, slew ? 30000 : 0);
      if (slew) begin
        aggressor_slews++;
        slews++;
        streams[s].slew_epoch = epoch;
      end else begin
        aggressor_commands++;
      end

      // A second command and the staging words wait for the first
      chan_refused(part, chan, CHAN_CMD_COMMIT, epoch + 1, RESULT_PENDING,
                   "commit while a command is pending");
      chan_refused(part, chan, CHAN_CMD_CARR, 0, RESULT_PENDING,
                   "staging write while a command is pending");
    end else begin
      check(result == RESULT_LATE, $sformatf("command of channel %0d for epoch %0d answered %0d",
                                              chan, epoch, result));
      if (result == RESULT_LATE) aggressor_late++;
    end
    sn_e2e_release(s);
    $display("aggressor: channel %0d %s for epoch %0d, flags 0x%03x, result %0d", chan,
             slew ? "slew" : "command", epoch, flags, result);
  endtask

  // ===========================================================================
  // Accesses to the other partition's resources
  // ===========================================================================
  // Each is refused by the page decoder, counted in ACCESS_ERRORS, and leaves
  // the owner's words and RESULT as they were
  task automatic aggressor_probe(int unsigned part);
    int unsigned victims[$];
    int unsigned victim;
    int unsigned chan;
    logic [31:0] result_before;
    logic [31:0] result_after;
    logic [31:0] data;
    logic [1:0]  resp;
    for (int k = 0; k < slot_count; k++) begin
      if (plan[k].used && plan[k].part != part) victims.push_back(k);
    end
    if (victims.size() == 0) return;
    victim = victims[rng.below(victims.size())];
    chan   = plan[victim].chan;

    page_read(1 - part, chan_reg(chan, CHAN_RESULT), result_before);
    page_write_resp(part, chan_reg(chan, 3), 32'hDEAD_BEEF, resp);
    check(resp == RESP_SLVERR, $sformatf("partition %0d wrote word 3 of channel %0d", part, chan));
    page_write_resp(part, chan_reg(chan, CHAN_FREE), 0, resp);
    check(resp == RESP_SLVERR, $sformatf("partition %0d freed channel %0d", part, chan));
    page_read_resp(part, chan_reg(chan, CHAN_STATUS), data, resp);
    check(resp == RESP_SLVERR, $sformatf("partition %0d read STATUS of channel %0d", part, chan));

    // The other partition's first code word
    page_write(part, REG_CODE_ADDR, 32'd0);
    page_write(part, REG_CODE_DATA_LO, 32'hDEAD_BEEF);
    page_write_resp(part, REG_CODE_DATA_HI, 32'hDEAD_BEEF, resp);
    check(resp == RESP_SLVERR, $sformatf("partition %0d wrote code word 0 of the other partition",
                                         part));
    aggressor_decoder_errors += 4;
    probes += 4;

    page_read(1 - part, chan_reg(chan, 3), data);
    check(data == plan[victim].cfg[3], $sformatf("channel %0d word 3 reads 0x%08x after the probe",
                                                 chan, data));
    page_read(1 - part, chan_reg(chan, CHAN_RESULT), result_after);
    check(result_after == result_before, $sformatf("channel %0d RESULT 0x%08x after the probe, 0x%08x before",
                                     chan, result_after, result_before));
  endtask

  // ===========================================================================
  // Acquisition flood with submissions to a full queue
  // ===========================================================================
  task automatic acq_program(int unsigned part);
    logic [AXI_ADDR_W-1:0] peak_base;
    logic [AXI_ADDR_W-1:0] snapshot;
    peak_base = WINDOW_BASE[part] + PEAK_OFFSET;
    snapshot  = WINDOW_BASE[part] + SNAPSHOT_OFFSET;
    page_write(part, REG_PEAK_BASE_LO, peak_base[31:0]);
    page_write(part, REG_PEAK_BASE_HI, {24'd0, peak_base[39:32]});
    page_write(part, REG_PEAK_SIZE, PEAK_RING_SIZE);
    page_write(part, REG_PEAK_CTRL, 32'd1);
    page_write(part, REG_ACQ_SNAPSHOT_LO, snapshot[31:0]);
    page_write(part, REG_ACQ_SNAPSHOT_HI, {24'd0, snapshot[39:32]});
    page_write(part, REG_ACQ_SNAPSHOT_BEATS, 32'd4096);
    page_write(part, REG_ACQ_CODE, 32'(part == 0 ? 0 : CODE_WORDS / 2));
    page_write(part, REG_ACQ_CODE_LENGTH, 32'd4092);
    page_write(part, REG_ACQ_MODE, ACQ_MODE_1024);
    page_write(part, REG_ACQ_CARRIER_RATE, 32'd0);
    page_write(part, REG_ACQ_RESAMPLE_RATE, 32'h8000_0000);
    page_write(part, REG_ACQ_CODE_RATE, 32'h2000_0000);
    page_write(part, REG_ACQ_DOPPLER, 32'h0001_0000);
    page_write(part, REG_ACQ_BINS, 32'd4);
    page_write(part, REG_ACQ_THRESHOLD, 32'hFFFF_FFFF);
  endtask

  // One submission. The window is steady when no job finished and the active
  // bit did not change around it, so the queue count read before it held.
  task automatic acq_submit(int unsigned part, output bit accepted, output int unsigned code,
                            output logic [31:0] status_before, output logic [31:0] status_after,
                            output bit steady);
    logic [31:0] done_before;
    logic [31:0] done_after;
    page_read(part, REG_ACQ_JOBS_DONE, done_before);
    page_read(part, REG_ACQ_STATUS, status_before);
    page_write(part, REG_ACQ_TAG, acq_tag++);
    page_write(part, REG_ACQ_SUBMIT, 32'd1);
    page_read(part, REG_ACQ_STATUS, status_after);
    page_read(part, REG_ACQ_JOBS_DONE, done_after);
    check(!status_after[8] && (status_after[9] != status_after[10]),
          $sformatf("ACQ_STATUS 0x%08x right after a submission", status_after));
    accepted = status_after[9];
    code     = status_after[14:12];
    steady   = done_before == done_after && status_before[4] == status_after[4];
    if (accepted) acq_total_accepted++;
    else acq_total_refused++;
  endtask

  // A job that breaks one rule is refused with that rule's code while the
  // queue has room, because FULL is checked first
  task automatic acq_probe(int unsigned part, logic [17:0] addr, logic [31:0] value,
                           logic [31:0] restore, int unsigned want, string what);
    bit          accepted;
    int unsigned code;
    logic [31:0] status_before;
    logic [31:0] status_after;
    bit          steady;
    page_write(part, addr, value);
    acq_submit(part, accepted, code, status_before, status_after, steady);
    page_write(part, addr, restore);
    if (status_before[2:0] + 1 < ACQ_QUEUE_DEPTH) begin
      check(!accepted && code == want, $sformatf("%s: accepted %0b, code %0d, expected %0d",
                                                 what, accepted, code, want));
      acq_probe_refusals++;
    end else begin
      check(!accepted && (code == want || code == ACQ_REFUSE_FULL),
            $sformatf("%s with %0d queued: accepted %0b, code %0d", what, status_before[2:0],
                      accepted, code));
    end
  endtask

  // Jobs of 1,024 points and four bins over the partition's own code region
  // and window, submitted in bursts until the queue refuses them
  task automatic acq_flood_full(int unsigned part);
    acq_program(part);
    while (flood_on) begin
      logic [31:0] status;
      int unsigned refused;
      page_read(part, REG_ACQ_STATUS, status);
      if (status[2:0] + 1 < ACQ_QUEUE_DEPTH && acq_probe_refusals < 8) begin
        acq_probe(part, REG_ACQ_CODE, 32'd0, 32'(part == 0 ? 0 : CODE_WORDS / 2),
                  ACQ_REFUSE_REGION, "job over the other partition's code words");
        acq_probe(part, REG_ACQ_MODE, ACQ_MODE_512, ACQ_MODE_1024, ACQ_REFUSE_SIZE,
                  "job of 512 points");
      end
      refused = 0;
      for (int k = 0; k < ACQ_QUEUE_DEPTH + 2 && refused <= FULL_RETRIES; k++) begin
        bit          accepted;
        int unsigned code;
        logic [31:0] status_before;
        logic [31:0] status_after;
        bit          steady;
        acq_submit(part, accepted, code, status_before, status_after, steady);
        if (!accepted) begin
          check(code == ACQ_REFUSE_FULL && status_before[2:0] + 1 >= ACQ_QUEUE_DEPTH,
                $sformatf("job refused with code %0d and %0d queued, active %0b", code,
                          status_before[2:0], status_before[4]));
          if (steady) begin
            check(status_after[2:0] == status_before[2:0], $sformatf("refused job changed the queue from %0d to %0d",
                                                       status_before[2:0], status_after[2:0]));
          end
          if (code == ACQ_REFUSE_FULL && status_before[2:0] <= ACQ_QUEUE_DEPTH) begin
            acq_full_at[status_before[2:0]]++;
          end
          acq_full_refusals++;
          refused++;
        end else begin
          check(!steady || status_before[2:0] < ACQ_QUEUE_DEPTH,
                $sformatf("job accepted with %0d queued", status_before[2:0]));
          if (steady) begin
            check(status_after[2:0] == status_before[2:0] + 1, $sformatf("accepted job moved the queue from %0d to %0d",
                                                           status_before[2:0], status_after[2:0]));
          end
        end
      end
      acq_bursts++;
      repeat (4096) @(posedge clk);
    end
  endtask

  // ===========================================================================
  // Ring halt
  // ===========================================================================
  task automatic aggressor_halt(int unsigned part);
    logic [31:0] data;

    // The ring that was never read is full, and later records were dropped
    page_read(part, PAGE_DUMP_STATUS, data);
    check(data[0] && !data[1], $sformatf("partition %0d DUMP_STATUS 0x%x before the halt", part,
                                         data));
    page_read(part, PAGE_DUMP_WIDX, data);
    check(data == AGGRESSOR_RING - 1, $sformatf("partition %0d DUMP_WIDX %0d in a full ring of %0d",
                                                part, data, AGGRESSOR_RING));
    page_read(part, PAGE_DUMP_DROPS, data);
    stall_drops = data;
    check(data != 0, $sformatf("partition %0d dropped no record in a full ring", part));
    page_read(part, REG_IRQ_STATUS, data);
    check((data & IRQ_DMA_FULL) != 0, $sformatf("partition %0d IRQ_STATUS 0x%03x in a full ring",
                                                part, data));

    ring_stalled[part] = 1'b0;
    halt_and_release(part);
    page_read(part, PAGE_DUMP_WIDX, data);
    halt_widx = data;
    page_read(part, PAGE_DUMP_DROPS, data);
    halt_drops = data;
    page_read(part, REG_IRQ_STATUS, data);
    check((data & IRQ_DMA_ERROR) != 0, $sformatf("partition %0d IRQ_STATUS 0x%03x after the halt",
                                                 part, data));
    aggressor_halted = 1'b1;
  endtask

  // ===========================================================================
  // Checks of both partitions at the end
  // ===========================================================================
  task automatic victim_checks(int unsigned part);
    int          probe;
    logic [31:0] data;
    probe = -1;
    for (int k = 0; k < slot_count; k++) begin
      if (plan[k].used && plan[k].part == part && probe < 0) probe = k;
    end
    page_read(part, REG_IRQ_STATUS, data);
    check(data == 0, $sformatf("partition %0d IRQ_STATUS 0x%03x", part, data));
    page_read(part, REG_ACCESS_ERRORS, data);
    check(data == 0, $sformatf("partition %0d ACCESS_ERRORS %0d", part, data));
    page_read(part, chan_reg(plan[probe].chan, CHAN_LATE_COUNT), data);
    check(data == 0, $sformatf("partition %0d LATE_COUNT %0d", part, data));
    page_read(part, chan_reg(plan[probe].chan, CHAN_STALE_COUNT), data);
    check(data == 0, $sformatf("partition %0d STALE_COUNT %0d", part, data));
    page_read(part, REG_ACQ_ACCEPTED, data);
    check(data == 0, $sformatf("partition %0d ACQ_ACCEPTED %0d", part, data));
    page_read(part, REG_ACQ_REFUSED, data);
    check(data == 0, $sformatf("partition %0d ACQ_REFUSED %0d", part, data));
    page_read(part, PAGE_DUMP_STATUS, data);
    check(data[0] && !data[1], $sformatf("partition %0d DUMP_STATUS 0x%x", part, data));
  endtask

  task automatic aggressor_checks(int unsigned part);
    int          probe;
    logic [31:0] data;
    logic [31:0] want;
    probe = -1;
    for (int k = 0; k < slot_count; k++) begin
      if (plan[k].used && plan[k].part == part && probe < 0) probe = k;
    end
    page_read(part, REG_ACCESS_ERRORS, data);
    check(data == aggressor_decoder_errors, $sformatf("partition %0d ACCESS_ERRORS %0d, %0d refused by the decoder",
                                                      part, data, aggressor_decoder_errors));
    page_read(part, chan_reg(plan[probe].chan, CHAN_LATE_COUNT), data);
    check(data == aggressor_late, $sformatf("partition %0d LATE_COUNT %0d, %0d commits answered late",
                                            part, data, aggressor_late));
    page_read(part, REG_ACQ_ACCEPTED, data);
    check(data == acq_total_accepted, $sformatf("partition %0d ACQ_ACCEPTED %0d, %0d answered accepted",
                                                part, data, acq_total_accepted));
    page_read(part, REG_ACQ_REFUSED, data);
    check(data == acq_total_refused, $sformatf("partition %0d ACQ_REFUSED %0d, %0d answered refused",
                                               part, data, acq_total_refused));
    want = IRQ_ACCESS_ERROR | IRQ_COMMAND_LATE | IRQ_DMA_FULL | IRQ_DMA_ERROR | IRQ_ACQ_DONE;
    page_read(part, REG_IRQ_STATUS, data);
    check((data & want) == want, $sformatf("partition %0d IRQ_STATUS 0x%03x, expected bits 0x%03x set",
                                           part, data, want));

    // A halted ring keeps its write index and counts every later record as a drop
    page_read(part, PAGE_DUMP_STATUS, data);
    check(data[1], $sformatf("partition %0d DUMP_STATUS 0x%x, expected halted", part, data));
    page_read(part, PAGE_DUMP_WIDX, data);
    check(data == halt_widx, $sformatf("partition %0d DUMP_WIDX %0d after the halt, %0d at it",
                                       part, data, halt_widx));
    page_read(part, PAGE_DUMP_DROPS, data);
    check(data > halt_drops, $sformatf("partition %0d DUMP_DROPS %0d, %0d at the halt", part,
                                       data, halt_drops));
  endtask

  // ===========================================================================
  // Scenario
  // ===========================================================================
  // B takes one step every step_ticks, in the order churn, command, probe,
  // slew, and halts its ring at half time
  task automatic aggressor_loop(int unsigned part, longint unsigned step_ticks,
                                longint unsigned halt_tick);
    int unsigned step;
    while (traffic_on) begin
      for (longint unsigned waited = 0; waited < step_ticks && traffic_on; waited += 256) begin
        repeat (256) @(posedge clk);
      end
      if (!traffic_on) break;
      if (!aggressor_halted && tick >= halt_tick) begin
        aggressor_halt(part);
        continue;
      end
      case (step++ % 4)
        0: aggressor_churn(part);
        1: aggressor_command(part, 1'b0);
        2: aggressor_probe(part);
        default: aggressor_command(part, 1'b1);
      endcase
    end
  endtask

  task automatic scenario_rated_isolation(longint unsigned run_ticks, longint unsigned step_ticks);
    longint unsigned end_tick;
    lossy[1]        = 1'b1;
    ring_stalled[1] = 1'b1;
    ring_size[1]    = AGGRESSOR_RING;
    scenario_rated_start();
    check_lane_loads();
    end_tick   = tick + run_ticks;
    traffic_on = 1'b1;
    flood_on   = 1'b1;
    fork
      acq_flood_full(1);
      aggressor_loop(1, step_ticks, tick + run_ticks / 2);
    join_none
    run_until(end_tick);
    traffic_on = 1'b0;
    flood_on   = 1'b0;
    wait fork;
    run_until(tick + DUMP_LATENCY);
    check_overdue(1'b0);

    $display("aggressor: %0d churns, %0d commands, %0d slews, %0d late commits, %0d refused channel writes, %0d decoder refusals",
             aggressor_churns, aggressor_commands, aggressor_slews, aggressor_late,
             aggressor_refusals, aggressor_decoder_errors);
    $display("aggressor: acquisition %0d accepted, %0d refused (%0d FULL at 3 queued, %0d at 4, %0d REGION or SIZE), %0d peak records",
             acq_total_accepted, acq_total_refused, acq_full_at[3], acq_full_at[4],
             acq_probe_refusals, class_records[1][CLASS_PEAK]);
    $display("aggressor: %0d drops in the full ring, halted at write index %0d with %0d drops, %0d B records landed",
             stall_drops, halt_widx, halt_drops, class_records[1][CLASS_DUMP]);
    $display("victim: %0d records of partition A checked, worst latency %0d clocks (%0.3f ms)",
             checked_part[0], worst_latency[0], real'(worst_latency[0]) / TICKS_PER_MS);
    check(aggressor_churns != 0 && aggressor_commands != 0 && aggressor_slews != 0 &&
          aggressor_halted && acq_full_refusals != 0 && acq_probe_refusals != 0 &&
          class_records[1][CLASS_PEAK] != 0 && checked_part[0] != 0,
          "the run did not meet every aggressor case");
    victim_checks(0);
    aggressor_checks(1);
  endtask
