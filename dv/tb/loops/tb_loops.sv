// =============================================================================
// tb_loops.sv : tracking loops closed through the lane model
// =============================================================================
`timescale 1ns / 1ps

module tb_loops;

  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_sched_pkg::*;
  import sn_ctx_pkg::*;
  import sn_trk_pkg::*;

  // ---------------------------------------------------------------------------
  // Bench settings
  // ---------------------------------------------------------------------------
  localparam int unsigned CHAN = 5;
  localparam int unsigned LANE = 0;
  localparam sn_part_e PART = PART_A;
  localparam int unsigned STALL_LIMIT = 20000;
  localparam longint NO_DEADLINE = 64'h7FFF_FFFF_FFFF_FFFF;

  localparam int unsigned W_CFG = 'h00;
  localparam int unsigned W_ALLOC = 'h80;
  localparam int unsigned W_START_LO = 'h81;
  localparam int unsigned W_START = 'h82;
  localparam int unsigned W_RESULT = 'h89;
  localparam int unsigned W_CMD_FLAGS = 'h40;
  localparam int unsigned W_CMD_COMMIT = 'h7F;
  localparam int unsigned FLAG_SET_MODE = 3;
  localparam int unsigned FLAG_MODE = 8;
  localparam int unsigned WORD_DUMP_PERIODS = 6;
  localparam int unsigned WORD_GAINS = 10;
  localparam int unsigned GAIN_WORDS = 4;

  // Code, carrier and C/N0 limits of the loop accuracy requirement
  localparam real CODE_RMS_LIMIT = 0.002;
  localparam real CARRIER_RMS_LIMIT = 2.0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [TICK_W-1:0] tick;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tick <= '0;
    else tick <= tick + 1;
  end

  // ---------------------------------------------------------------------------
  // Model imports
  // ---------------------------------------------------------------------------
  import "DPI-C" function longint sn_loop_open(input string path, input int code_words);
  import "DPI-C" function void sn_loop_code(input int pilot, input int addr, input longint data);
  import "DPI-C" function void sn_loop_cfg(input int word, input int value);
  import "DPI-C" function void sn_loop_rates(output int carr_rate, output int code_rate);
  import "DPI-C" function void sn_loop_start(input int lane);
  import "DPI-C" function int sn_loop_job(
    input int chan, input int gen, input int part, input int band, input longint start,
    input int epoch_start, input int epoch, input int cmd_valid, input int cmd_flags,
    input int cmd_carr_rate, input int cmd_code_rate, input int cmd_carr_phase,
    input int cmd_jump, input int cmd_slew, input int update_valid, input int update_null,
    input int update_gen, input int update_carr_rate, input int update_code_rate,
    input int update_jump, input int update_sec_set, input int update_sec_index);
  import "DPI-C" function void sn_loop_wb(
    output longint next_start, output int next_epoch_start, output int next_epoch,
    output int overrun, output int stopped);
  import "DPI-C" function void sn_loop_dump(
    output int epoch, output int mode, output int saturated, output int overrun,
    output int sec_on, output int sample_count, output longint end_sample);
  import "DPI-C" function void sn_loop_dump_acc(input int tap, output int acc_i, output int acc_q);
  import "DPI-C" function int sn_loop_compare(
    input string path, input int first, input int count, output real code_rms,
    output real carr_rms, output real code_max, output real carr_max);
  import "DPI-C" function void sn_loop_record(input int index, output bit [RECORD_W-1:0] words);
  import "DPI-C" function int sn_loop_record_count();
  import "DPI-C" function int sn_loop_model_run(input int epochs, input int closed,
                                                input longint start, input int band);
  import "DPI-C" function int sn_loop_update(
    input int index, output int epoch, output int gen, output int is_null, output int carr_rate,
    output int code_rate, output int jump, output int sec_set, output int sec_index);

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  int checks = 0;
  int errors = 0;

  function automatic void check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 20) $display("MISMATCH tb_loops @%0t: %s", $time, what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  sn_lock_cfg_t                                lock;
  sn_chan_req_t                                chan_req;
  sn_chan_rsp_t                                chan_rsp;
  sn_job_t            [NUM_LANES-1:0]          job;
  logic               [NUM_LANES-1:0]          job_ready;
  sn_ctx_beat_t       [NUM_LANES-1:0]          restore;
  logic               [NUM_LANES-1:0]          restore_ready;
  sn_wb_t             [NUM_LANES-1:0]          wb;
  logic               [NUM_LANES-1:0]          wb_ready;
  sn_ctx_beat_t       [NUM_LANES-1:0]          wb_beat;
  logic               [NUM_LANES-1:0]          wb_beat_ready;
  sn_ctx_update_req_t                          ctx_update;
  logic                                        ctx_update_ready;
  sn_ctx_loop_req_t                            loop_req;
  sn_trk_loop_req_t                            trk_loop;
  logic                                        loop_ready;
  sn_ctx_loop_rsp_t                            loop_rsp;
  logic               [NUM_CHANNELS-1:0]       busy;
  logic               [NUM_CHANNELS-1:0]       trk_busy;
  sn_sched_ctl_t                               sched_ctl;
  sn_sched_update_t                            sched_update;
  sn_sched_wb_t                                sched_wb;
  logic               [1:0]                    part_stop;
  logic               [NUM_CHANNELS-1:0][GEN_W-1:0] chan_gen;
  logic               [NUM_CHANNELS-1:0]       chan_run;
  logic               [NUM_CHANNELS-1:0]       chan_live;
  sn_events_t         [1:0]                    events;
  logic               [1:0]                    soft_reset_idle;

  sn_dump_t           [NUM_LANES-1:0]          dump;
  logic               [NUM_LANES-1:0]          dump_ready;
  sn_update_t                                  trk_update;
  logic               [CHAN_W-1:0]             trk_update_chan;
  sn_record_t         [1:0]                    record;
  logic               [1:0]                    stale_drop;
  logic               [1:0][15:0]              stale_count;
  logic                                        trk_idle_n;

  sn_ctx u_ctx (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .soft_reset_i     (2'b00),
      .soft_reset_idle_o(soft_reset_idle),
      .lock_cfg_i       (lock),
      .tick_i           (tick),
      .ring_widx_i      ('0),
      .chan_req_i       (chan_req),
      .chan_rsp_o       (chan_rsp),
      .job_i            (job),
      .job_ready_o      (job_ready),
      .restore_o        (restore),
      .restore_ready_i  (restore_ready),
      .wb_i             (wb),
      .wb_ready_o       (wb_ready),
      .wb_beat_i        (wb_beat),
      .wb_beat_ready_o  (wb_beat_ready),
      .update_i         (ctx_update),
      .update_ready_o   (ctx_update_ready),
      .loop_req_i       (loop_req),
      .loop_ready_o     (loop_ready),
      .loop_rsp_o       (loop_rsp),
      .busy_i           (busy),
      .trk_busy_i       (trk_busy),
      .dma_busy_i       ('0),
      .miss_i           ('0),
      .sched_ctl_o      (sched_ctl),
      .sched_update_o   (sched_update),
      .sched_wb_o       (sched_wb),
      .part_stop_o      (part_stop),
      .chan_gen_o       (chan_gen),
      .chan_run_o       (chan_run),
      .chan_live_o      (chan_live),
      .events_o         (events)
  );

  sn_trk u_trk (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .dump_i        (dump),
      .dump_ready_o  (dump_ready),
      .gen_i         (chan_gen),
      .lock_i        (lock),
      .job_i         (job),
      .restore_i     (restore),
      .restore_ready_i(restore_ready),
      .loop_o        (trk_loop),
      .loop_ready_i  (loop_ready),
      .loop_rdata_i  (loop_rsp.rdata),
      .update_o      (trk_update),
      .update_chan_o (trk_update_chan),
      .update_ready_i(ctx_update_ready),
      .record_o      (record),
      .record_ready_i(2'b11),
      .stale_drop_o  (stale_drop),
      .stale_count_o (stale_count),
      .chan_busy_o   (trk_busy),
      .busy_o        (trk_idle_n)
  );

  // The store takes the entry and the loop bank access with the partition that owns the channel
  always_comb begin
    loop_req       = '0;
    loop_req.valid = trk_loop.valid;
    loop_req.write = trk_loop.write;
    loop_req.part  = sn_part_e'(lock.chan_owner[trk_loop.chan]);
    loop_req.chan  = trk_loop.chan;
    loop_req.gen   = trk_loop.gen;
    loop_req.word  = trk_loop.word;
    loop_req.wdata = trk_loop.wdata;
  end

  always_comb begin
    ctx_update        = '0;
    ctx_update.valid  = trk_update.valid;
    ctx_update.part   = sn_part_e'(lock.chan_owner[trk_update_chan]);
    ctx_update.chan   = trk_update_chan;
    ctx_update.update = trk_update;
  end

  // ---------------------------------------------------------------------------
  // Channel plan from the generator
  // ---------------------------------------------------------------------------
  string       out_dir;
  string       seed_name;
  logic [31:0] plan_cfg[CHAN_CFG_WORDS];
  longint      plan_start;
  int          plan_band;
  int          epochs_wanted;
  int          compare_first;
  int          compare_count;
  int          jumps_wanted;
  int          sync_by;
  bit          closed_loop;
  bit          plan_closed;
  bit          mode_change[int];
  bit          keep_seeds;
  bit          check_accuracy;
  longint      samples;

  // Switch to longer dumps, issued by the host two epochs after the first record with sec_on
  int          lengthen_periods = 0;
  logic [31:0] lengthen_gains[GAIN_WORDS];
  int          lengthen_epoch = -1;
  int          long_epochs;
  bit          lose_first_switch;
  int          lost_switch_epoch = -1;

  task automatic read_plan();
    int     fd;
    int     code_count = 0;
    string  kind;
    int     a;
    int     b;
    longint data;
    fd = $fopen({out_dir, "/plan.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_loops: no plan.txt in %s", out_dir);
    while ($fscanf(fd, "%s", kind) == 1) begin
      case (kind)
        "cfg": begin
          void'($fscanf(fd, "%d %h", a, data));
          plan_cfg[a] = data[31:0];
          sn_loop_cfg(a, int'(data[31:0]));
        end
        "code": begin
          void'($fscanf(fd, "%d %d %h", a, b, data));
          sn_loop_code(a, b, data);
          code_count++;
        end
        "start": void'($fscanf(fd, "%d", plan_start));
        "band": void'($fscanf(fd, "%d", plan_band));
        "closed": begin
          void'($fscanf(fd, "%d", a));
          plan_closed = a[0];
        end
        "keep_seeds": begin
          void'($fscanf(fd, "%d", a));
          keep_seeds = a[0];
        end
        "mode": begin
          void'($fscanf(fd, "%d %d", a, b));
          mode_change[a] = b[0];
        end
        "lengthen": begin
          void'($fscanf(fd, "%d", lengthen_periods));
          for (int w = 0; w < GAIN_WORDS; w++) begin
            void'($fscanf(fd, "%h", data));
            lengthen_gains[w] = data[31:0];
          end
        end
        "lose_first_switch": begin
          void'($fscanf(fd, "%d", a));
          lose_first_switch = a[0];
        end
        default: $fatal(1, "tb_loops: unparsed plan line starting '%s'", kind);
      endcase
    end
    $fclose(fd);
    $display("plan: band %0d, start %0d, %0d code words", plan_band, plan_start, code_count);
  endtask

  // ---------------------------------------------------------------------------
  // Host requests to the channel block
  // ---------------------------------------------------------------------------
  task automatic access(input int addr, input bit write, input logic [31:0] data,
                        output bit error, output logic [31:0] rdata);
    int unsigned waited = 0;
    chan_req       <= '0;
    chan_req.valid <= 1'b1;
    chan_req.write <= write;
    chan_req.part  <= PART;
    chan_req.chan  <= CHAN_W'(CHAN);
    chan_req.addr  <= CHAN_REG_W'(addr);
    chan_req.wdata <= data;
    do begin
      @(posedge clk);
      waited++;
      if (waited > STALL_LIMIT) $fatal(1, "watchdog: channel request not taken");
    end while (!chan_rsp.ready);
    chan_req.valid <= 1'b0;
    do @(posedge clk); while (!chan_rsp.valid);
    error = chan_rsp.error;
    rdata = chan_rsp.rdata;
  endtask

  task automatic write_ok(input int addr, input logic [31:0] data);
    bit          error;
    logic [31:0] rdata;
    access(addr, 1'b1, data, error, rdata);
    if (error) begin
      access(W_RESULT, 1'b0, '0, error, rdata);
      check(1'b0, $sformatf("write of word 0x%02x refused, RESULT 0x%08x", addr, rdata));
    end
  endtask

  // Loop mode change committed for epoch e. Before closing the loops the host
  // writes its current NCO rates as the seeds.
  task automatic change_mode(input int epoch, input bit closed);
    int carr_rate;
    int code_rate;
    if (closed && !keep_seeds) begin
      sn_loop_rates(carr_rate, code_rate);
      plan_cfg[1] = carr_rate;
      plan_cfg[3] = code_rate;
      write_ok(W_CFG + 1, plan_cfg[1]);
      write_ok(W_CFG + 3, plan_cfg[3]);
      sn_loop_cfg(1, carr_rate);
      sn_loop_cfg(3, code_rate);
    end
    write_ok(W_CMD_FLAGS, (32'(closed) << FLAG_MODE) | (32'd1 << FLAG_SET_MODE));
    write_ok(W_CMD_COMMIT, 32'(epoch));
    $display("epoch %0d: %0s loop", epoch, closed ? "closed" : "open");
  endtask

  // Longer dumps from epoch e with their loop gains, staged and made visible by one command
  task automatic lengthen(input int epoch);
    plan_cfg[WORD_DUMP_PERIODS] = 32'(lengthen_periods);
    write_ok(W_CFG + WORD_DUMP_PERIODS, plan_cfg[WORD_DUMP_PERIODS]);
    for (int w = 0; w < GAIN_WORDS; w++) begin
      plan_cfg[WORD_GAINS+w] = lengthen_gains[w];
      write_ok(W_CFG + WORD_GAINS + w, lengthen_gains[w]);
    end
    write_ok(W_CMD_FLAGS, 32'd0);
    write_ok(W_CMD_COMMIT, 32'(epoch));
    sn_loop_cfg(WORD_DUMP_PERIODS, int'(plan_cfg[WORD_DUMP_PERIODS]));
    for (int w = 0; w < GAIN_WORDS; w++) sn_loop_cfg(WORD_GAINS + w, int'(lengthen_gains[w]));
    lengthen_epoch = epoch;
    $display("epoch %0d: %0d periods per dump", epoch, lengthen_periods);
  endtask

  // ---------------------------------------------------------------------------
  // Update entries present, as the scheduler would see them
  // ---------------------------------------------------------------------------
  bit present[2];
  int entries_written = 0;

  always @(posedge clk) begin
    if (rst_n && sched_update.valid && (sched_update.chan == CHAN_W'(CHAN))) begin
      present[sched_update.parity] = 1'b1;
      entries_written++;
    end
  end

  // ---------------------------------------------------------------------------
  // Loop results seen in the design's records
  // ---------------------------------------------------------------------------
  real cn0_set;
  int  cn0_first;
  int  cn0_count;
  real cn0_sum = 0.0;
  int  cn0_used = 0;
  int  loss_epoch;
  int  first_unlocked = -1;
  int  unlocked_before_loss = 0;
  int  jumps = 0;
  int  first_sync = -1;
  int  reinit_epoch = -1;
  int  resync_epoch = -1;
  int  resync_by;
  int  lock_by;
  int  sec_offset;
  int  last_unlocked_phase = -1;

  // Loop mode, sec_on and integrated samples of every epoch in the double-precision model
  int  float_sec_on[$];
  int  float_samples[$];

  task automatic read_float_epochs();
    int fd;
    int k;
    int mode;
    int sec_on;
    int count;
    fd = $fopen({out_dir, "/epochs.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_loops: no epochs.txt in %s", out_dir);
    while ($fscanf(fd, "%d %d %d %d", k, mode, sec_on, count) == 4) begin
      if (k != float_sec_on.size()) $fatal(1, "tb_loops: epochs.txt out of order at %0d", k);
      float_sec_on.push_back(sec_on);
      float_samples.push_back(count);
    end
    $fclose(fd);
  endtask

  // Nominal samples of one period of the epoch generator at the configured code rate
  function automatic real period_samples();
    int unsigned epoch_gen;
    int unsigned length;
    epoch_gen = plan_cfg[0][13:12];
    length    = plan_cfg[16+12*epoch_gen+1][19:0];
    return real'(length) * 4294967296.0 / real'(plan_cfg[3][30:0]);
  endfunction

  int  first_on = -1;
  int  records_on = 0;
  int  switch_by;

  function automatic real band_rate(int band);
    return 98.208e6 / real'(BAND_RATE_DIV[band]);
  endfunction

  function automatic void observe_record(input logic [RECORD_W-1:0] data);
    int          epoch;
    bit          closed;
    logic [63:0] loop_word;
    int          count;
    epoch     = int'(data[63:32]);
    closed    = data[26];
    loop_word = data[64*13+:64];
    count     = int'(data[64*2+:24]);

    // Switch flag and dump length of every record, against the double-precision model and
    // the host's own dump interval
    if (data[31]) begin
      records_on++;
      if (first_on < 0) first_on = epoch;
    end
    if (float_sec_on.size() > 0) begin
      if (epoch < float_sec_on.size()) begin
        int periods;
        real nominal;
        check(int'(data[31]) == float_sec_on[epoch],
              $sformatf("epoch %0d sec_on %0d, double-precision model %0d", epoch, data[31],
                        float_sec_on[epoch]));
        check(count >= float_samples[epoch] - 2 && count <= float_samples[epoch] + 2,
              $sformatf("epoch %0d of %0d samples, double-precision model %0d", epoch, count,
                        float_samples[epoch]));
        periods = (lengthen_epoch >= 0 && epoch >= lengthen_epoch) ? lengthen_periods : 1;
        nominal = real'(periods) * period_samples();
        if (epoch > 0) begin
          check(real'(count) > nominal * 0.9999 - 32.0 && real'(count) < nominal * 1.0001 + 32.0,
                $sformatf("epoch %0d of %0d samples, %0d periods are %.0f", epoch, count,
                          periods, nominal));
        end
      end else begin
        check(1'b0, $sformatf("epoch %0d beyond the double-precision model", epoch));
      end
    end
    if (!closed) return;

    // C/N0 = snr / 2^16 / T, averaged over the window as a linear ratio
    if (epoch >= cn0_first && epoch < cn0_first + cn0_count && count > 0) begin
      cn0_sum += real'(loop_word[31:0]) / 65536.0 * band_rate(plan_band) / real'(count);
      cn0_used++;
    end

    if (!loop_word[49]) begin
      if (first_unlocked < 0) first_unlocked = epoch;
      if (epoch < loss_epoch) unlocked_before_loss++;
    end
    if (first_unlocked >= 0) begin
      check(data[30] && !loop_word[49], $sformatf("epoch %0d after the loss of code lock: entry %0s, lock %0d",
                                                  epoch, data[30] ? "null" : "not null", loop_word[49]));
    end
    if (loop_word[40:32] != 0) jumps++;
    if (loop_word[52] && first_sync < 0) first_sync = epoch;

    // A state initialized with the codes already wiped must find sync and polarity again,
    // and then run the pure PLL
    if (closed && data[31] && loop_word[53]) begin
      reinit_epoch = epoch;
      resync_epoch = -1;
    end
    if (reinit_epoch >= 0 && epoch > reinit_epoch && resync_epoch < 0 && loop_word[52]) begin
      resync_epoch = epoch;
      check(loop_word[50], $sformatf("epoch %0d synchronized again without the pure PLL", epoch));
    end

    // The signal's secondary chip of epoch k is (k + offset) mod M while each dump is one period.
    // Once the lane wipes the code the index stays where it was.
    if (loop_word[52] && sec_offset >= 0 && !data[31]) begin
      int length;
      length = int'(plan_cfg[8][14:8]);
      check(int'(loop_word[61:55]) == (epoch + sec_offset) % length,
            $sformatf("epoch %0d secondary index %0d, signal at %0d", epoch, loop_word[61:55],
                      (epoch + sec_offset) % length));
    end
    if (!loop_word[48]) last_unlocked_phase = epoch;
  endfunction

  // ---------------------------------------------------------------------------
  // Records, checked against the record model
  // ---------------------------------------------------------------------------
  int records_seen = 0;
  int records_checked = 0;

  always @(posedge clk) begin
    if (rst_n && record[PART].valid) begin
      bit [RECORD_W-1:0] want;
      if (sn_loop_record_count() > records_seen) begin
        sn_loop_record(records_seen, want);
        for (int w = 0; w < RECORD_BEATS; w++) begin
          check(record[PART].data[64*w+:64] == want[64*w+:64],
                $sformatf("record %0d word %0d = 0x%016x, model 0x%016x", records_seen, w,
                          record[PART].data[64*w+:64], want[64*w+:64]));
        end
        records_checked++;
        observe_record(record[PART].data);
      end else begin
        check(1'b0, $sformatf("record %0d arrived before its dump was predicted", records_seen));
      end
      records_seen++;
    end
    if (rst_n) begin
      check(!record[1-PART].valid, "record offered to the other partition");
      check(stale_drop == 2'b00, "tracking processor dropped a dump as stale");
    end
  end

  // ---------------------------------------------------------------------------
  // Update entries, checked against the loop model
  // ---------------------------------------------------------------------------
  int updates_seen = 0;
  int updates_closed = 0;
  int switch_entries = 0;

  always @(posedge clk) begin
    if (rst_n && trk_update.valid && ctx_update_ready) begin
      int epoch;
      int gen;
      int is_null;
      int carr_rate;
      int code_rate;
      int jump;
      int sec_set;
      int sec_index;
      if (sn_loop_update(updates_seen, epoch, gen, is_null, carr_rate, code_rate, jump, sec_set,
                         sec_index) == 0) begin
        check(1'b0, $sformatf("update entry %0d arrived before its dump was predicted",
                              updates_seen));
      end else begin
        check(trk_update_chan == CHAN_W'(CHAN), $sformatf("update entry for channel %0d",
                                                          trk_update_chan));
        check(trk_update.epoch == EPOCH_W'(epoch) && trk_update.gen == GEN_W'(gen) &&
              trk_update.is_null == is_null[0],
              $sformatf("update entry %0d: epoch %0d gen %0d null %0d, model %0d %0d %0d",
                        updates_seen, trk_update.epoch, trk_update.gen, trk_update.is_null,
                        epoch, gen, is_null));
        check(trk_update.carr_rate == carr_rate && trk_update.code_rate == code_rate &&
              int'(trk_update.jump_sixteenths) == jump,
              $sformatf("update entry %0d: rates 0x%08x 0x%08x jump %0d, model 0x%08x 0x%08x %0d",
                        updates_seen, trk_update.carr_rate, trk_update.code_rate,
                        int'(trk_update.jump_sixteenths), carr_rate, code_rate, jump));
        check(trk_update.sec_set == sec_set[0] && int'(trk_update.sec_index) == sec_index,
              $sformatf("update entry %0d: sec_set %0d index %0d, model %0d %0d", updates_seen,
                        trk_update.sec_set, trk_update.sec_index, sec_set, sec_index));
        if (sec_set != 0) switch_entries++;
        if (!is_null) updates_closed++;
      end
      updates_seen++;
    end
  end

  // ---------------------------------------------------------------------------
  // Lane stand-in
  // ---------------------------------------------------------------------------
  // The lane's context stays in the model. The beats written back carry a
  // pattern of the job, and the next restore must return it.
  function automatic logic [CTX_BEAT_W-1:0] pattern_beat(longint start, int k);
    return {8{32'(start) ^ 32'(k * 32'h9E37_79B9)}};
  endfunction

  task automatic wait_ready(ref logic [NUM_LANES-1:0] ready, input string what);
    int unsigned waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > STALL_LIMIT) $fatal(1, "watchdog: %s", what);
    end while (!ready[LANE]);
  endtask

  longint prev_start = -1;

  task automatic run_job(input longint start, input bit epoch_start, input int epoch,
                         output longint next_start, output bit next_epoch_start,
                         output int next_epoch, output bit stopped);
    sn_ctx_beat_t     beats[$];
    sn_ctx_cmd_beat_t cmd_beat;
    sn_dump_t         next_dump;
    int               gen;
    int               has_dump;
    int               overrun;
    int               stop_flag;
    int unsigned      waited;
    longint           wb_start;
    int               wb_epoch_start;
    int               wb_epoch;

    // Issue
    gen = int'(chan_gen[CHAN]);
    job[LANE]             <= '0;
    job[LANE].valid       <= 1'b1;
    job[LANE].chan        <= CHAN_W'(CHAN);
    job[LANE].gen         <= GEN_W'(gen);
    job[LANE].part        <= PART;
    job[LANE].band        <= BAND_W'(plan_band);
    job[LANE].start       <= SIDX_W'(start);
    job[LANE].deadline    <= TICK_W'(NO_DEADLINE);
    job[LANE].epoch_start <= epoch_start;
    job[LANE].epoch       <= EPOCH_W'(epoch);
    busy[CHAN]            <= 1'b1;
    if (epoch_start) present[epoch % 2] = 1'b0;
    @(posedge clk);
    job[LANE].valid <= 1'b0;

    // Restore
    waited = 0;
    restore_ready[LANE] <= 1'b1;
    do begin
      @(posedge clk);
      if (restore[LANE].valid) beats.push_back(restore[LANE]);
      waited++;
      if (waited > STALL_LIMIT) $fatal(1, "watchdog: restore of epoch %0d", epoch);
    end while (!(restore[LANE].valid && restore[LANE].last));
    restore_ready[LANE] <= 1'b0;

    check(beats.size() == CHAN_CFG_BEATS + LANE_CTX_BEATS + 1,
          $sformatf("restore of %0d beats", beats.size()));
    for (int k = 0; k < CHAN_CFG_BEATS; k++) begin
      for (int w = 0; w < 8; w++) begin
        check(beats[k].data[32*w+:32] == plan_cfg[8*k+w],
              $sformatf("restored configuration word %0d", 8 * k + w));
      end
    end
    for (int k = 0; k < LANE_CTX_BEATS; k++) begin
      logic [CTX_BEAT_W-1:0] want;
      want = (prev_start < 0) ? '0 : pattern_beat(prev_start, k);
      check(beats[CHAN_CFG_BEATS+k].data == want,
            $sformatf("restored lane beat %0d differs from the one written back", k));
    end
    cmd_beat = sn_ctx_cmd_beat_t'(beats[CHAN_CFG_BEATS+LANE_CTX_BEATS].data);

    has_dump = sn_loop_job(
        CHAN, gen, PART, plan_band, start, epoch_start, epoch, cmd_beat.cmd.valid,
        {23'd0, cmd_beat.cmd.mode, 1'b0, cmd_beat.cmd.stop, cmd_beat.cmd.slew,
         cmd_beat.cmd.jump, cmd_beat.cmd.set_mode, cmd_beat.cmd.set_carr_phase,
         cmd_beat.cmd.set_code_rate, cmd_beat.cmd.set_carr_rate},
        int'(cmd_beat.cmd.carr_rate), int'(cmd_beat.cmd.code_rate),
        int'(cmd_beat.cmd.carr_phase), int'(cmd_beat.cmd.jump_sixteenths),
        int'(cmd_beat.cmd.slew_samples), cmd_beat.update.valid, cmd_beat.update.is_null,
        int'(cmd_beat.update.gen), int'(cmd_beat.update.carr_rate),
        int'(cmd_beat.update.code_rate), int'(cmd_beat.update.jump_sixteenths),
        int'(cmd_beat.update.sec_set), int'(cmd_beat.update.sec_index));
    check(has_dump >= 0, "lane model not started");
    sn_loop_wb(wb_start, wb_epoch_start, wb_epoch, overrun, stop_flag);

    // Dump to the tracking processor
    if (has_dump == 1) begin
      int     d_epoch;
      int     d_mode;
      int     d_saturated;
      int     d_overrun;
      int     d_sec_on;
      int     d_count;
      longint d_end;
      sn_loop_dump(d_epoch, d_mode, d_saturated, d_overrun, d_sec_on, d_count, d_end);
      next_dump               = '0;
      next_dump.valid         = 1'b1;
      next_dump.chan          = CHAN_W'(CHAN);
      next_dump.gen           = GEN_W'(gen);
      next_dump.part          = PART;
      next_dump.lane          = LANE_W'(LANE);
      next_dump.epoch         = EPOCH_W'(d_epoch);
      next_dump.mode          = sn_loop_mode_e'(d_mode);
      next_dump.saturated     = d_saturated[0];
      next_dump.overrun       = d_overrun[0];
      next_dump.sec_on        = d_sec_on[0];
      next_dump.sample_count  = SCOUNT_W'(d_count);
      next_dump.end_sample    = SIDX_W'(d_end);
      for (int t = 0; t < NUM_TAPS; t++) begin
        int acc_i;
        int acc_q;
        sn_loop_dump_acc(t, acc_i, acc_q);
        next_dump.acc[t] = {ACC_W'(acc_i), ACC_W'(acc_q)};
      end
      dump[LANE] <= next_dump;
      wait_ready(dump_ready, "dump not taken");
      dump[LANE].valid <= 1'b0;
    end

    // Write-back
    wb[LANE]                  <= '0;
    wb[LANE].valid            <= 1'b1;
    wb[LANE].chan             <= CHAN_W'(CHAN);
    wb[LANE].gen              <= GEN_W'(gen);
    wb[LANE].lane             <= LANE_W'(LANE);
    wb[LANE].next_start       <= SIDX_W'(wb_start);
    wb[LANE].next_epoch_start <= wb_epoch_start[0];
    wb[LANE].next_epoch       <= EPOCH_W'(wb_epoch);
    wb[LANE].overrun          <= overrun[0];
    wb[LANE].stopped          <= stop_flag[0];
    wait_ready(wb_ready, "write-back header");
    wb[LANE].valid <= 1'b0;
    for (int k = 0; k < LANE_CTX_BEATS; k++) begin
      wb_beat[LANE]       <= '0;
      wb_beat[LANE].valid <= 1'b1;
      wb_beat[LANE].last  <= (k == LANE_CTX_BEATS - 1);
      wb_beat[LANE].kind  <= BEAT_LANE;
      wb_beat[LANE].index <= 4'(k);
      wb_beat[LANE].data  <= pattern_beat(start, k);
      wait_ready(wb_beat_ready, "write-back beat");
    end
    wb_beat[LANE].valid <= 1'b0;
    prev_start = start;

    // The store passes the write-back on, which ends the job
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > STALL_LIMIT) $fatal(1, "watchdog: write-back of epoch %0d not passed on", epoch);
    end while (!(sched_wb.valid && sched_wb.chan == CHAN_W'(CHAN)));
    busy[CHAN]       <= 1'b0;
    check(!sched_wb.dropped, "write-back dropped");
    next_start       = longint'(sched_wb.next_start);
    next_epoch_start = sched_wb.next_epoch_start;
    next_epoch       = int'(sched_wb.next_epoch);
    stopped          = sched_wb.stopped;
  endtask

  // ---------------------------------------------------------------------------
  // Host actions that follow the records
  // ---------------------------------------------------------------------------
  task automatic wait_records(input int count);
    int unsigned waited = 0;
    while (records_seen < count) begin
      @(posedge clk);
      waited++;
      if (waited > STALL_LIMIT) $fatal(1, "watchdog: record %0d not seen", count - 1);
    end
  endtask

  task automatic host_actions(input int epoch);
    // Open loop for the epoch that the first switch entry would start, closed again after it
    if (lose_first_switch && lost_switch_epoch < 0 && epoch >= 2) begin
      int entry_epoch;
      int gen;
      int is_null;
      int carr_rate;
      int code_rate;
      int jump;
      int sec_set;
      int sec_index;
      if (sn_loop_update(epoch - 2, entry_epoch, gen, is_null, carr_rate, code_rate, jump, sec_set,
                         sec_index) != 0 && sec_set != 0) begin
        lost_switch_epoch      = epoch;
        mode_change[epoch]     = 1'b0;
        mode_change[epoch + 1] = 1'b1;
      end
    end

    // Longer dumps two epochs after the first record with sec_on. The previous epoch's record
    // is awaited too, because a dump processed after this restore would take the new gains.
    if (lengthen_periods > 0 && lengthen_epoch < 0 && epoch >= 2) begin
      wait_records(epoch - 1);
      if (first_on == epoch - 2) begin
        wait_records(epoch);
        lengthen(epoch);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Channel run through the store and the tracking processor
  // ---------------------------------------------------------------------------
  task automatic run_design(output int epochs_done);
    longint      start;
    bit          epoch_start;
    int          epoch;
    bit          stopped;
    int unsigned waited;
    epochs_done = 0;

    // Allocate, configure and start
    write_ok(W_ALLOC, 32'(LANE) | (32'(plan_band) << 4));
    for (int w = 0; w < CHAN_CFG_WORDS; w++) write_ok(W_CFG + w, plan_cfg[w]);
    write_ok(W_START_LO, 32'(plan_start));
    write_ok(W_START, 32'(plan_start >> 32) | (32'(closed_loop) << 16));
    sn_loop_start(LANE);

    // Jobs until the wanted epochs have dumped
    start       = plan_start;
    epoch_start = 1'b1;
    epoch       = 0;
    present     = '{1'b1, 1'b1};
    // With longer dumps the run ends a fixed number of epochs after the command
    while (epochs_done < epochs_wanted &&
           !(lengthen_epoch >= 0 && long_epochs > 0 && epochs_done >= lengthen_epoch + long_epochs)) begin
      longint next_start;
      bit     next_epoch_start;
      int     next_epoch;
      if (start + 2 * JOB_MAX_SAMPLES > samples) begin
        check(1'b0, $sformatf("samples end at epoch %0d", epoch));
        break;
      end
      if (epoch_start) host_actions(epoch);
      if (epoch_start && mode_change.exists(epoch)) begin
        change_mode(epoch, mode_change[epoch]);
        mode_change.delete(epoch);
      end
      if (epoch_start) begin
        waited = 0;
        while (!present[epoch % 2]) begin
          @(posedge clk);
          waited++;
          if (waited > STALL_LIMIT) $fatal(1, "watchdog: no update entry for epoch %0d", epoch);
        end
      end
      waited = 0;
      while (!job_ready[LANE]) begin
        @(posedge clk);
        waited++;
        if (waited > STALL_LIMIT) $fatal(1, "watchdog: store not ready for a job");
      end
      run_job(start, epoch_start, epoch, next_start, next_epoch_start, next_epoch, stopped);
      if (next_epoch != epoch) epochs_done++;
      check(!stopped, $sformatf("channel stopped in epoch %0d", epoch));
      if (stopped) break;
      start       = next_start;
      epoch_start = next_epoch_start;
      epoch       = next_epoch;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  initial begin
    int     epochs_done = 0;
    int     used;
    real    code_rms;
    real    carr_rms;
    real    code_max;
    real    carr_max;
    int unsigned waited;

    if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "none";
    if (!$value$plusargs("epochs=%d", epochs_wanted)) epochs_wanted = 100;
    if (!$value$plusargs("compare_first=%d", compare_first)) compare_first = 0;
    if (!$value$plusargs("compare_count=%d", compare_count)) compare_count = -1;
    if (!$value$plusargs("cn0_set=%f", cn0_set)) cn0_set = 0.0;
    if (!$value$plusargs("cn0_first=%d", cn0_first)) cn0_first = 20;
    if (!$value$plusargs("cn0_count=%d", cn0_count)) cn0_count = 100;
    if (!$value$plusargs("loss_epoch=%d", loss_epoch)) loss_epoch = -1;
    if (!$value$plusargs("jumps=%d", jumps_wanted)) jumps_wanted = -1;
    if (!$value$plusargs("sync_by=%d", sync_by)) sync_by = -1;
    if (!$value$plusargs("lock_by=%d", lock_by)) lock_by = -1;
    if (!$value$plusargs("sec_offset=%d", sec_offset)) sec_offset = -1;
    if (!$value$plusargs("switch_by=%d", switch_by)) switch_by = -1;
    if (!$value$plusargs("resync_by=%d", resync_by)) resync_by = -1;
    if (!$value$plusargs("long_epochs=%d", long_epochs)) long_epochs = 0;
    check_accuracy = !$test$plusargs("no_accuracy");

    samples = sn_loop_open({out_dir, "/samples.q2"}, CODE_WORDS);
    if (samples <= 0) $fatal(1, "tb_loops: no samples");
    read_plan();
    if ($test$plusargs("check_epochs")) read_float_epochs();
    closed_loop = plan_closed;
    $display("seed %s, %0d epochs, %0s loop", seed_name, epochs_wanted,
             closed_loop ? "closed" : "open");

    chan_req      = '0;
    job           = '0;
    restore_ready = '0;
    wb            = '0;
    wb_beat       = '0;
    dump          = '0;
    busy          = '0;
    lock                      = '0;
    lock.locked               = 1'b1;
    lock.chan_assigned[CHAN]  = 1'b1;
    lock.chan_owner[CHAN]     = PART;
    for (int l = 0; l < NUM_LANES; l++) lock.lane_owner[l] = LANE_OWNER_A;
    lock.code_split_data      = CODE_ADDR_W'(CODE_WORDS);
    lock.code_split_pilot     = CODE_ADDR_W'(CODE_WORDS);
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    // The fixed-point model closes its own loops, with no design in the loop
    if ($test$plusargs("model_only")) begin
      sn_loop_start(LANE);
      used = sn_loop_model_run(epochs_wanted, closed_loop, plan_start, plan_band);
      check(used > 0, $sformatf("fixed-point model run ended with code %0d", used));
      epochs_done = epochs_wanted;
      records_seen = epochs_done;
    end else begin
      run_design(epochs_done);
    end

    // Drain the tracking processor
    waited = 0;
    while ((records_seen < epochs_done) && (waited < STALL_LIMIT)) begin
      @(posedge clk);
      waited++;
    end
    check(records_seen == epochs_done,
          $sformatf("%0d records for %0d dumps", records_seen, epochs_done));

    // Estimates against the double-precision model
    if (check_accuracy) begin
      if (compare_count < 0) compare_count = epochs_done;
      used = sn_loop_compare({out_dir, "/trajectory.txt"}, compare_first, compare_count,
                             code_rms, carr_rms, code_max, carr_max);
      check(used >= compare_count - 2, $sformatf("%0d epochs compared", used));
      $display("accuracy: %0d epochs, code %.5f chip rms (max %.5f), carrier %.3f deg rms (max %.3f)",
               used, code_rms, code_max, carr_rms, carr_max);
      check(code_rms <= CODE_RMS_LIMIT, $sformatf("code %.5f chip rms", code_rms));
      check(carr_rms <= CARRIER_RMS_LIMIT, $sformatf("carrier %.3f deg rms", carr_rms));

      // The same limits over the epochs of the longer dumps alone
      if (lengthen_periods > 0 && lengthen_epoch >= 0) begin
        used = sn_loop_compare({out_dir, "/trajectory.txt"}, lengthen_epoch,
                               epochs_done - lengthen_epoch, code_rms, carr_rms, code_max, carr_max);
        check(used >= long_epochs, $sformatf("%0d epochs of %0d periods compared, %0d wanted",
                                             used, lengthen_periods, long_epochs));
        $display("accuracy from epoch %0d, %0d periods per dump: %0d epochs, code %.5f chip rms (max %.5f), carrier %.3f deg rms (max %.3f)",
                 lengthen_epoch, lengthen_periods, used, code_rms, code_max, carr_rms, carr_max);
        check(code_rms <= CODE_RMS_LIMIT, $sformatf("code %.5f chip rms after the command",
                                                    code_rms));
        check(carr_rms <= CARRIER_RMS_LIMIT, $sformatf("carrier %.3f deg rms after the command",
                                                       carr_rms));
      end
    end

    // Loop results of the design's records
    if (cn0_set > 0.0) begin
      real cn0;
      check(cn0_used == cn0_count, $sformatf("%0d records in the C/N0 window", cn0_used));
      cn0 = 10.0 * $log10(cn0_sum / real'((cn0_used > 0) ? cn0_used : 1));
      $display("C/N0: %.2f dB-Hz over %0d dumps from epoch %0d, set %.2f dB-Hz", cn0, cn0_used,
               cn0_first, cn0_set);
      check(cn0 >= cn0_set - 1.0 && cn0 <= cn0_set + 1.0,
            $sformatf("C/N0 %.2f dB-Hz against %.2f set", cn0, cn0_set));
    end
    if (loss_epoch >= 0) begin
      $display("code lock lost at epoch %0d, signal lost at epoch %0d", first_unlocked, loss_epoch);
      check(unlocked_before_loss == 0,
            $sformatf("%0d records without code lock before the loss", unlocked_before_loss));
      check(first_unlocked >= loss_epoch, "code lock never dropped after the signal loss");
    end
    if (jumps_wanted >= 0) begin
      $display("%0d BOC jumps", jumps);
      check(jumps == jumps_wanted, $sformatf("%0d BOC jumps, %0d wanted", jumps, jumps_wanted));
    end
    if (lock_by >= 0) begin
      $display("phase lock held from epoch %0d", last_unlocked_phase + 1);
      check(last_unlocked_phase + 1 <= lock_by,
            $sformatf("phase lock held from epoch %0d, wanted by %0d", last_unlocked_phase + 1,
                      lock_by));
    end
    if (sync_by >= 0) begin
      $display("secondary sync at epoch %0d", first_sync);
      check(first_sync >= 0 && first_sync <= sync_by,
            $sformatf("secondary sync at epoch %0d, wanted by %0d", first_sync, sync_by));
    end
    if (switch_by >= 0) begin
      $display("secondary codes on from epoch %0d, %0d records with sec_on, %0d switch entries",
               first_on, records_on, switch_entries);
      check(first_on >= 0 && first_on <= switch_by,
            $sformatf("secondary codes on from epoch %0d, wanted by %0d", first_on, switch_by));
    end
    if (resync_by >= 0) begin
      $display("state initialized with the codes on at epoch %0d, synchronized again at epoch %0d",
               reinit_epoch, resync_epoch);
      check(reinit_epoch >= 0 && resync_epoch >= 0 && resync_epoch <= resync_by,
            $sformatf("synchronized again at epoch %0d after the state of epoch %0d, wanted by %0d",
                      resync_epoch, reinit_epoch, resync_by));
    end
    if (lose_first_switch) begin
      $display("open loop at epoch %0d for the first switch entry", lost_switch_epoch);
      check(lost_switch_epoch >= 0 && first_on == lost_switch_epoch + 1,
            $sformatf("first switch entry lost at epoch %0d, codes on from epoch %0d",
                      lost_switch_epoch, first_on));
    end
    if (lengthen_periods > 0) begin
      check(lengthen_epoch >= 0 && epochs_done - lengthen_epoch >= long_epochs,
            $sformatf("%0d epochs after the command at epoch %0d, %0d wanted",
                      epochs_done - lengthen_epoch, lengthen_epoch, long_epochs));
    end

    $display("%0d epochs, %0d records checked, %0d update entries checked (%0d not null), %0d checks",
             epochs_done, records_checked, updates_seen, updates_closed, checks);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED %0d errors", errors);
    $finish;
  end

endmodule
