// =============================================================================
// tb_e2e_switch.svh : loop mode and secondary-code switches by the host
// =============================================================================

  import "DPI-C" function void sn_e2e_stage(int stream, int word, int value);

  localparam logic [31:0] FLAG_SET_RATES     = 32'h0000_0003;
  localparam logic [31:0] FLAG_SET_MODE      = 32'h0000_0008;
  localparam logic [31:0] FLAG_CLOSED        = 32'h0000_0100;

  // ===========================================================================
  // Staged words
  // ===========================================================================
  typedef struct {
    int unsigned word;
    logic [31:0] value;
  } sn_staged_word_t;

  logic [31:0]     switch_carr_rate[SLOTS];
  logic [31:0]     switch_code_rate[SLOTS];
  sn_staged_word_t loop_stage[SLOTS][$];
  sn_staged_word_t lengthen_stage[SLOTS][$];

  function automatic void read_switch_plan(string path);
    int          fd;
    string       key;
    int          slot;
    int          word;
    logic [31:0] a;
    logic [31:0] b;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(fd, "%s %d", key, slot) == 2) begin
      if (slot < 0 || slot >= SLOTS) $fatal(1, "%s: slot %0d", path, slot);
      if (key == "rates") begin
        if ($fscanf(fd, "%h %h", a, b) != 2) $fatal(1, "%s: rates line", path);
        switch_carr_rate[slot] = a;
        switch_code_rate[slot] = b;
      end else if (key == "loop" || key == "lengthen") begin
        if ($fscanf(fd, "%d %h", word, a) != 2) $fatal(1, "%s: %s line", path, key);
        if (key == "loop") loop_stage[slot].push_back('{word: word, value: a});
        else lengthen_stage[slot].push_back('{word: word, value: a});
      end else begin
        $fatal(1, "%s: unknown line '%s'", path, key);
      end
    end
    $fclose(fd);
  endfunction

  // A loop word written on the running channel, staged in the model once it is accepted
  task automatic stage_word(int unsigned slot, int unsigned word, logic [31:0] value);
    int unsigned result;
    chan_write(plan[slot].part, plan[slot].chan, word, value, result);
    check(result == RESULT_OK, $sformatf("channel %0d word %0d staged with result %0d",
                                         plan[slot].chan, word, result));
    if (result == RESULT_OK) sn_e2e_stage(slot_stream[slot], word, value);
  endtask

  // ===========================================================================
  // Commands
  // ===========================================================================
  // Epochs that the model has started, -1 before epoch 0
  function automatic int model_started(int s);
    int count;
    void'(sn_e2e_predict(s));
    if (sn_e2e_next_epoch(s) >= 0) return sn_e2e_next_epoch(s) - 1;
    count = sn_e2e_predict(s);
    return count == 0 ? 0 : sn_e2e_record_epoch(s, count - 1) + 1;
  endfunction

  // Commit for the first epoch from `earliest` on that neither the design nor
  // the model has started. The model holds before that epoch until the commit
  // is answered, and a LATE answer moves the command on by one epoch.
  task automatic commit_at(int unsigned slot, int earliest, logic [31:0] flags,
                           logic [31:0] carr_rate, logic [31:0] code_rate, output int target);
    int unsigned part;
    int unsigned chan;
    int          s;
    int unsigned result;
    logic [31:0] status;
    logic [31:0] started;
    part = plan[slot].part;
    chan = plan[slot].chan;
    s    = slot_stream[slot];
    page_read(part, chan_reg(chan, CHAN_STATUS), status);
    page_read(part, chan_reg(chan, CHAN_EPOCH), started);
    target = earliest;
    if (status[8] && int'(started) + 1 > target) target = int'(started) + 1;
    if (model_started(s) + 1 > target) target = model_started(s) + 1;
    sn_e2e_hold(s, target);

    page_write(part, chan_reg(chan, CHAN_CMD_FLAGS), flags);
    page_write(part, chan_reg(chan, CHAN_CMD_CARR_RATE), carr_rate);
    page_write(part, chan_reg(chan, CHAN_CMD_CODE_RATE), code_rate);
    for (int attempt = 0; attempt < 4; attempt++) begin
      chan_write(part, chan, CHAN_CMD_COMMIT, target, result);
      if (result != RESULT_LATE) break;
      target++;
      sn_e2e_hold(s, target);
    end
    check(result == RESULT_OK, $sformatf("commit of channel %0d for epoch %0d answered %0d", chan,
                                         target, result));
    if (result == RESULT_OK) begin
      sn_e2e_command(s, target, int'(flags), int'(carr_rate), int'(code_rate), 0, 0);
    end
    sn_e2e_release(s);
    $display("[tick %0d] channel %0d command 0x%03x committed for epoch %0d", tick, chan,
             flags, target);
  endtask

  // The restore of the target epoch has claimed and read the command
  task automatic wait_claimed(int unsigned slot, int target);
    logic [31:0] status;
    logic [31:0] started;
    int unsigned polls;
    forever begin
      repeat (1024) @(posedge clk);
      page_read(plan[slot].part, chan_reg(plan[slot].chan, CHAN_STATUS), status);
      page_read(plan[slot].part, chan_reg(plan[slot].chan, CHAN_EPOCH), started);
      if (status[8] && int'(started) >= target && status[7:6] == 2'b00) break;
      check(++polls < 2000, $sformatf("command of channel %0d for epoch %0d not claimed",
                                      plan[slot].chan, target));
      if (polls >= 2000) break;
    end
  endtask

  // Every record of the stream up to the given epoch has been checked
  task automatic wait_checked(int s, int epoch);
    int unsigned polls;
    forever begin
      repeat (1024) @(posedge clk);
      if (streams[s].checked > 0 &&
          sn_e2e_record_epoch(s, int'(streams[s].checked) - 1) >= epoch) break;
      check(++polls < 20000, $sformatf("channel %0d records to epoch %0d not checked",
                                       streams[s].chan, epoch));
      if (polls >= 20000) break;
    end
  endtask

  // Other channels of both partitions run on until their first records are checked
  task automatic wait_traffic();
    for (int k = 0; k < slot_count; k++) begin
      if (plan[k].used && slot_stream[k] >= 0) wait_checked(slot_stream[k], 1);
    end
  endtask

  task automatic start_switch_plan(int unsigned switch_slot, longint unsigned first,
                                   int unsigned margin);
    int unsigned result;
    bring_up();
    configure_all();
    start_at(switch_slot, first, result);
    check(result == RESULT_OK, $sformatf("START of channel %0d at sample %0d answered %0d",
                                         plan[switch_slot].chan, first, result));
    for (int k = 0; k < slot_count; k++) begin
      if (plan[k].used && k != switch_slot) start(k, margin);
    end
  endtask

  // ===========================================================================
  // Open to closed loop and back
  // ===========================================================================
  // The channel starts in open loop with a carrier error. The host corrects its
  // NCO rates by command, writes the same rates as the seeds with the loop
  // settings and closes the loops, then opens them again on its own rates.
  task automatic scenario_loop_switch(int unsigned slot, longint unsigned first,
                                      int unsigned margin, int closed_at, int open_at,
                                      int unsigned last_epoch);
    int s;
    int rates_epoch;
    int closed_epoch;
    int open_epoch;
    int unsigned closed_records;
    int unsigned open_records;
    closed_records = 0;
    open_records   = 0;
    start_switch_plan(slot, first, margin);
    s = slot_stream[slot];

    commit_at(slot, 1, FLAG_SET_RATES, switch_carr_rate[slot], switch_code_rate[slot],
              rates_epoch);
    wait_claimed(slot, rates_epoch);

    stage_word(slot, 1, switch_carr_rate[slot]);
    stage_word(slot, 3, switch_code_rate[slot]);
    foreach (loop_stage[slot][k]) stage_word(slot, loop_stage[slot][k].word, loop_stage[slot][k].value);
    commit_at(slot, closed_at, FLAG_SET_MODE | FLAG_CLOSED, 0, 0, closed_epoch);
    wait_claimed(slot, closed_epoch);

    commit_at(slot, open_at, FLAG_SET_MODE | FLAG_SET_RATES, switch_carr_rate[slot],
              switch_code_rate[slot], open_epoch);
    wait_checked(s, int'(last_epoch));
    wait_traffic();

    // Mode of every record against the host's own commands
    for (int r = 0; r < int'(streams[s].checked); r++) begin
      int   epoch;
      logic want;
      logic [63:0] header;
      epoch  = sn_e2e_record_epoch(s, r);
      header = 64'(sn_e2e_record_word(s, r, 0));
      want   = epoch >= closed_epoch && epoch < open_epoch;
      check(header[26] == want, $sformatf("channel %0d epoch %0d mode %0d, expected %0d",
                                          plan[slot].chan, epoch, header[26], want));
      if (want) closed_records++;
      else if (epoch >= open_epoch) open_records++;
    end
    check(closed_records >= 2 && open_records >= 1,
          $sformatf("%0d closed-loop and %0d reopened records checked", closed_records,
                    open_records));
    $display("loop switch: rates at epoch %0d, closed at %0d, open at %0d, %0d closed and %0d reopened records, %0d channels",
             rates_epoch, closed_epoch, open_epoch, closed_records, open_records, slot_count);
  endtask

  // ===========================================================================
  // Secondary-code switch and longer dumps
  // ===========================================================================
  // The channel starts in closed loop with sec_wait set. Once a record reports
  // sec_on, the host stages the dump interval and its gains by one command.
  task automatic scenario_sec_switch(int unsigned slot, longint unsigned first, int on_by,
                                     int unsigned long_epochs);
    int              s;
    int              first_on;
    int              long_epoch;
    int unsigned     seen;
    int unsigned     periods;
    int unsigned     off_records;
    real             period_samples;
    seen        = 0;
    periods     = 1;
    off_records = 0;
    start_switch_plan(slot, first, 2048);
    s        = slot_stream[slot];
    first_on = -1;

    // First record with sec_on, from the records checked against the model
    while (first_on < 0) begin
      repeat (1024) @(posedge clk);
      for (; seen < streams[s].checked; seen++) begin
        logic [63:0] header;
        header = 64'(sn_e2e_record_word(s, int'(seen), 0));
        if (header[31] && first_on < 0) first_on = sn_e2e_record_epoch(s, int'(seen));
        if (!header[31]) off_records++;
      end
      if (streams[s].checked > 0 && sn_e2e_record_epoch(s, int'(streams[s].checked) - 1) > on_by) begin
        break;
      end
    end
    check(first_on >= 0 && first_on <= on_by,
          $sformatf("secondary codes on from epoch %0d, wanted by %0d", first_on, on_by));
    check(off_records >= 2, $sformatf("%0d records with the codes held", off_records));
    if (first_on < 0) return;

    foreach (lengthen_stage[slot][k]) begin
      stage_word(slot, lengthen_stage[slot][k].word, lengthen_stage[slot][k].value);
      if (lengthen_stage[slot][k].word == 6) periods = lengthen_stage[slot][k].value[11:0];
    end
    commit_at(slot, 0, 32'd0, 0, 0, long_epoch);
    wait_checked(s, long_epoch + int'(long_epochs) - 1);

    // Dump lengths and the flag across the switch
    period_samples = 4092.0 * 4294967296.0 / real'(plan[slot].cfg[3]);
    for (int r = 0; r < int'(streams[s].checked); r++) begin
      int          epoch;
      logic [63:0] header;
      int          count;
      real         nominal;
      epoch   = sn_e2e_record_epoch(s, r);
      header  = 64'(sn_e2e_record_word(s, r, 0));
      count   = int'(sn_e2e_record_word(s, r, 2) & 64'hFF_FFFF);
      nominal = period_samples * (epoch >= long_epoch ? real'(periods) : 1.0);
      check(header[31] == (epoch >= first_on),
            $sformatf("epoch %0d sec_on %0d, codes on from epoch %0d", epoch, header[31],
                      first_on));
      if (epoch > 0) begin
        check(real'(count) > nominal - 64.0 && real'(count) < nominal + 64.0,
              $sformatf("epoch %0d of %0d samples, %0.0f expected", epoch, count, nominal));
      end
    end
    $display("secondary switch: codes on from epoch %0d, %0d periods per dump from epoch %0d, %0d records",
             first_on, periods, long_epoch, streams[s].checked);
  endtask

  // ===========================================================================
  // Settings from plusargs
  // ===========================================================================
  task automatic scenario_switch(string which);
    int unsigned     slot;
    longint unsigned first;
    int unsigned     margin;
    int              closed_at;
    int              open_at;
    int unsigned     last_epoch;
    int              on_by;
    int unsigned     long_epochs;
    if (!$value$plusargs("switch_slot=%d", slot)) slot = 0;
    if (!$value$plusargs("switch_start=%d", first)) $fatal(1, "+switch_start is needed");
    if (!$value$plusargs("start_margin=%d", margin)) margin = 2048;
    if (!$value$plusargs("closed_at=%d", closed_at)) closed_at = 2;
    if (!$value$plusargs("open_at=%d", open_at)) open_at = 6;
    if (!$value$plusargs("last_epoch=%d", last_epoch)) last_epoch = 7;
    if (!$value$plusargs("on_by=%d", on_by)) on_by = 30;
    if (!$value$plusargs("long_epochs=%d", long_epochs)) long_epochs = 2;
    check(plan[slot].used, $sformatf("switch slot %0d is not in the plan", slot));
    read_switch_plan("switch.txt");
    if (which == "loop") scenario_loop_switch(slot, first, margin, closed_at, open_at, last_epoch);
    else scenario_sec_switch(slot, first, on_by, long_epochs);
  endtask
