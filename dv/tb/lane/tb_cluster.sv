// =============================================================================
// tb_cluster.sv : lane cluster bench, lanes and code unit
// =============================================================================
`timescale 1ns / 1ps

module tb_cluster;

  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_cs_pkg::*;

  `include "tb_cluster_dpi.svh"

  // ---------------------------------------------------------------------------
  // Bench settings
  // ---------------------------------------------------------------------------
  localparam int unsigned MAX_CHANNELS = 128;
  localparam int unsigned RING_LATENCY = 3;
  localparam int unsigned CFG_BEATS = CHAN_CFG_BEATS;
  localparam int unsigned RESTORE_BEATS = CHAN_CFG_BEATS + LANE_CTX_BEATS + 1;
  localparam int unsigned STALL_LIMIT = 200000;
  localparam int unsigned DRAIN_CYCLES = 2000;
  localparam longint NO_DEADLINE = 64'h7FFF_FFFF_FFFF_FFFF;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [TICK_W-1:0] tick;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tick <= '0;
    else tick <= tick + 1;
  end

  bit          started = 1'b0;
  int          split_data;
  int          split_pilot;

  // Options from plusargs
  string       out_dir;
  int unsigned max_cycles;
  int unsigned backpressure;  // percent of clocks with a ready or valid withheld
  int unsigned dump_backpressure;
  bit          measure;  // throughput figures checked against the targets
  bit          trace;
  bit          follow;  // keep a diverged channel running, for diagnosis only
  int          late_chan;  // first job of this channel that starts late_epoch misses its deadline
  int          late_epoch;
  bit          late_used;
  int unsigned seed;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  int          checks = 0;
  int          errors = 0;

  function automatic void check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $display("MISMATCH tb_cluster @%0t: %s", $time, what);
    end
  endfunction

  // Stimulus the model saw, counted so that a directed test can require it
  int stimulus_count[string];
  string stimulus_names[$] = '{
      "forward_jump",
      "backward_jump",
      "blanked",
      "slew",
      "saturated",
      "overrun",
      "deadline_miss",
      "meas",
      "closed_loop",
      "stop",
      "secondary_edge_dump",
      "meas_in_boundary_block",
      "sec_loaded",
      "sec_held_dump",
      "meas_no_phase"
  };

  // Block of the last model dump's end sample
  function automatic longint sample_block_of_dump();
    int     epoch;
    int     mode;
    int     saturated;
    int     deadline_miss;
    int     overrun;
    int     sample_count;
    longint end_sample;
    sn_model_dump(epoch, mode, saturated, deadline_miss, overrun, sample_count, end_sample);
    return end_sample / LANE_BLOCK;
  endfunction

  function automatic void count_stimulus(input string name);
    if (stimulus_count.exists(name)) stimulus_count[name]++;
    else stimulus_count[name] = 1;
  endfunction

  function automatic bit chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  sn_lock_cfg_t                                   lock;
  sn_cs_lane_req_t [NUM_LANES-1:0]                cs_req;
  sn_cs_lane_rsp_t [NUM_LANES-1:0]                cs_rsp;
  sn_cs_host_req_t                                host_req;
  sn_cs_host_rsp_t                                host_rsp;
  sn_cs_acq_req_t                                 acq_req;
  sn_cs_acq_rsp_t                                 acq_rsp;

  sn_job_t         [NUM_LANES-1:0]                job;
  logic            [NUM_LANES-1:0]                job_ready;
  sn_ctx_beat_t    [NUM_LANES-1:0]                beat;
  logic            [NUM_LANES-1:0]                beat_ready;
  sn_wb_t          [NUM_LANES-1:0]                wb;
  logic            [NUM_LANES-1:0]                wb_ready;
  sn_ctx_beat_t    [NUM_LANES-1:0]                wb_beat;
  logic            [NUM_LANES-1:0]                wb_beat_ready;
  sn_dump_t        [NUM_LANES-1:0]                dump;
  logic            [NUM_LANES-1:0]                dump_ready;
  sn_ring_rd_req_t [NUM_LANES-1:0][NUM_BANDS-1:0] ring_req;
  sn_ring_rd_rsp_t [NUM_LANES-1:0][NUM_BANDS-1:0] ring_rsp;
  sn_meas_epoch_t                                 meas_epoch;

  sn_cs u_cs (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .lock_i    (lock),
      .lane_req_i(cs_req),
      .lane_rsp_o(cs_rsp),
      .host_req_i(host_req),
      .host_rsp_o(host_rsp),
      .acq_req_i (acq_req),
      .acq_rsp_o (acq_rsp)
  );

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_dut
    sn_lane #(
        .LANE(l)
    ) u_lane (
        .clk_i          (clk),
        .rst_ni         (rst_n),
        .tick_i         (tick),
        .job_i          (job[l]),
        .job_ready_o    (job_ready[l]),
        .beat_i         (beat[l]),
        .beat_ready_o   (beat_ready[l]),
        .wb_o           (wb[l]),
        .wb_ready_i     (wb_ready[l]),
        .wb_beat_o      (wb_beat[l]),
        .wb_beat_ready_i(wb_beat_ready[l]),
        .dump_o         (dump[l]),
        .dump_ready_i   (dump_ready[l]),
        .ring_req_o     (ring_req[l]),
        .ring_rsp_i     (ring_rsp[l]),
        .meas_epoch_i   (meas_epoch),
        .cs_req_o       (cs_req[l]),
        .cs_rsp_i       (cs_rsp[l])
    );
  end

  // ---------------------------------------------------------------------------
  // Channel table
  // ---------------------------------------------------------------------------
  int                        channel_count;
  bit                        planned         [MAX_CHANNELS];
  int                        chan_lane       [MAX_CHANNELS];
  int                        chan_band       [MAX_CHANNELS];
  int                        chan_part       [MAX_CHANNELS];
  int                        dumps_wanted    [MAX_CHANNELS];
  int                        dumps_seen      [MAX_CHANNELS];
  bit                        deadline_zero   [MAX_CHANNELS];
  bit                        busy            [MAX_CHANNELS];
  bit                        done            [MAX_CHANNELS];
  bit                        diverged        [MAX_CHANNELS];
  longint                    next_start      [MAX_CHANNELS];
  bit                        next_epoch_start[MAX_CHANNELS];
  int                        next_epoch      [MAX_CHANNELS];
  logic     [CTX_BEAT_W-1:0] lane_ctx        [MAX_CHANNELS] [LANE_CTX_BEATS];
  logic     [     GEN_W-1:0] chan_gen        [MAX_CHANNELS];

  sn_wb_t                    expected_wb     [MAX_CHANNELS] [             $];
  sn_dump_t                  expected_dump   [MAX_CHANNELS] [             $];
  int                        lane_channels   [   NUM_LANES] [             $];

  // Throughput figures per lane
  longint                    lane_samples    [   NUM_LANES];
  longint                    lane_jobs       [   NUM_LANES];
  longint                    lane_first      [   NUM_LANES];
  longint                    lane_last       [   NUM_LANES];
  longint                    cycle;
  longint                    last_progress;
  int                        dumps_total;
  int                        wbs_total;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Measurement epochs
  // ---------------------------------------------------------------------------
  int     meas_count;
  int     meas_index;
  int     meas_seq_list   [$];
  longint meas_sample_list[$] [4];

  // A job may run past the next epoch's sample only once that epoch is published
  function automatic bit meas_allows(input int chan, input longint start);
    if (meas_index + 1 >= meas_count) return 1'b1;
    return start + JOB_MAX_SAMPLES <= meas_sample_list[meas_index+1][chan_band[chan]];
  endfunction

  task automatic publish_meas(input int index);
    sn_meas_epoch_t epoch;
    epoch       = '0;
    epoch.valid = 1'b1;
    epoch.seq   = 16'(meas_seq_list[index]);
    epoch.tick  = TICK_W'(meas_sample_list[index][0] * BAND_RATE_DIV[0]);
    for (int b = 0; b < NUM_BANDS; b++) epoch.sample[b] = SIDX_W'(meas_sample_list[index][b]);
    meas_epoch <= epoch;
    meas_index = index;
  endtask

  // The next epoch is published once every channel has passed the current one. A busy
  // channel's next_start is the start of its job in flight, so it has passed when that
  // start lies beyond the epoch's sample. A sample beyond the band's samples never holds.
  always @(posedge clk) begin
    if (rst_n && started && meas_index < 0 && meas_count > 0) begin
      publish_meas(0);
    end else if (rst_n && meas_index >= 0 && meas_index + 1 < meas_count) begin
      bit passed;
      passed = 1'b1;
      for (int c = 0; c < MAX_CHANNELS; c++) begin
        if (planned[c] && !done[c] &&
            meas_sample_list[meas_index][chan_band[c]] < sn_model_write_index(
                chan_band[c]
            ) && next_start[c] <= meas_sample_list[meas_index][chan_band[c]]) begin
          passed = 1'b0;
        end
      end
      if (passed) publish_meas(meas_index + 1);
    end
  end

  // ---------------------------------------------------------------------------
  // Ring stand-in: lane l owns slot l of an 8-clock frame, fixed latency
  // ---------------------------------------------------------------------------
  int unsigned ring_slot;
  int          ring_wait [NUM_LANES][NUM_BANDS];
  longint      ring_word [NUM_LANES][NUM_BANDS];

  always @(posedge clk) begin
    if (!rst_n) begin
      ring_slot <= 0;
      for (int l = 0; l < NUM_LANES; l++) begin
        for (int b = 0; b < NUM_BANDS; b++) begin
          ring_wait[l][b] = 0;
          ring_rsp[l][b] <= '0;
        end
      end
    end else begin
      ring_slot <= (ring_slot + 1) % RING_FRAME;
      for (int l = 0; l < NUM_LANES; l++) begin
        for (int b = 0; b < NUM_BANDS; b++) begin
          sn_ring_rd_rsp_t rsp;
          rsp = '0;
          if (ring_wait[l][b] > 0) begin
            ring_wait[l][b]--;
            if (ring_wait[l][b] == 0) begin
              bit [511:0] data;
              bit [ 31:0] blank;
              int         status;
              status      = sn_model_ring_word(b, ring_word[l][b], data, blank);
              rsp.valid   = 1'b1;
              rsp.word    = RING_WIDX_W'(ring_word[l][b]);
              rsp.overrun = status == 1;
              rsp.error   = status == 2;
              rsp.blank   = blank;
              rsp.data    = data;
            end
          end else if (ring_slot == l && ring_req[l][b].valid) begin
            ring_word[l][b] = longint'(ring_req[l][b].word);
            ring_wait[l][b] = RING_LATENCY;
          end
          ring_rsp[l][b] <= rsp;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Expected results of one job from the reference model
  // ---------------------------------------------------------------------------
  function automatic void predict(input int lane, input sn_job_t issued);
    int     chan;
    int     has_dump;
    longint wb_next_start;
    int     wb_next_epoch_start;
    int     wb_next_epoch;
    int     wb_overrun;
    int     wb_stopped;
    sn_wb_t exp_wb;
    int     meas_valid;
    int     meas_seq;
    longint meas_sample;
    chan = int'(issued.chan);
    meas_valid = meas_epoch.valid;
    meas_seq = int'(meas_epoch.seq);
    meas_sample = longint'(meas_epoch.sample[chan_band[chan]]);
    has_dump = sn_model_job(
        chan,
        int'(issued.gen),
        int'(issued.part),
        int'(issued.band),
        longint'(issued.start),
        int'(issued.epoch_start),
        int'(issued.epoch),
        int'(issued.deadline == '0),
        meas_valid,
        meas_seq,
        meas_sample
    );
    lane_samples[lane] += sn_model_job_samples();
    lane_jobs[lane]++;
    begin
      int jump;
      int held;
      int blanked;
      int slewed;
      int secondary_edge;
      sn_model_job_info(jump, held, blanked, slewed, secondary_edge);
      if (secondary_edge != 0) count_stimulus("secondary_edge_dump");
      if (has_dump && meas_valid && meas_sample / LANE_BLOCK == sample_block_of_dump()) begin
        count_stimulus("meas_in_boundary_block");
      end
      if (jump > 0) count_stimulus("forward_jump");
      if (held > 0) count_stimulus("backward_jump");
      if (blanked > 0) count_stimulus("blanked");
      if (slewed != 0) count_stimulus("slew");
      if (sn_model_job_sec_loaded() != 0) count_stimulus("sec_loaded");
    end

    sn_model_wb(wb_next_start, wb_next_epoch_start, wb_next_epoch, wb_overrun, wb_stopped);
    exp_wb                  = '0;
    exp_wb.valid            = 1'b1;
    exp_wb.chan             = issued.chan;
    exp_wb.gen              = issued.gen;
    exp_wb.lane             = LANE_W'(lane);
    exp_wb.next_start       = SIDX_W'(wb_next_start);
    exp_wb.next_epoch_start = wb_next_epoch_start[0];
    exp_wb.next_epoch       = EPOCH_W'(wb_next_epoch);
    exp_wb.overrun          = wb_overrun[0];
    exp_wb.stopped          = wb_stopped[0];
    expected_wb[chan].push_back(exp_wb);
    if (exp_wb.stopped && !exp_wb.overrun) count_stimulus("stop");

    if (has_dump) begin
      sn_dump_t exp_dump;
      int       epoch;
      int       mode;
      int       saturated;
      int       deadline_miss;
      int       overrun;
      int       sample_count;
      longint   end_sample;
      int       acc_i;
      int       acc_q;
      int       valid;
      int       seq;
      int       code_epoch;
      int       code_chip;
      int       code_frac;
      int       carr_cycles;
      int       carr_frac;
      sn_model_dump(epoch, mode, saturated, deadline_miss, overrun, sample_count, end_sample);
      exp_dump               = '0;
      exp_dump.valid         = 1'b1;
      exp_dump.chan          = issued.chan;
      exp_dump.gen           = issued.gen;
      exp_dump.part          = issued.part;
      exp_dump.lane          = LANE_W'(lane);
      exp_dump.epoch         = EPOCH_W'(epoch);
      exp_dump.mode          = sn_loop_mode_e'(mode[0]);
      exp_dump.saturated     = saturated[0];
      exp_dump.deadline_miss = deadline_miss[0];
      exp_dump.overrun       = overrun[0];
      exp_dump.sample_count  = SCOUNT_W'(sample_count);
      exp_dump.sec_on        = sn_model_dump_sec_on() != 0;
      exp_dump.end_sample    = SIDX_W'(end_sample);
      for (int t = 0; t < NUM_TAPS; t++) begin
        sn_model_dump_acc(t, acc_i, acc_q);
        exp_dump.acc[t] = {ACC_W'(acc_i), ACC_W'(acc_q)};
      end
      sn_model_dump_meas(valid, seq, code_epoch, code_chip, code_frac, carr_cycles, carr_frac);
      exp_dump.meas.valid       = valid[0];
      exp_dump.meas.seq         = 16'(seq);
      exp_dump.meas.code_epoch  = EPOCH_W'(code_epoch);
      exp_dump.meas.code_chip   = CODE_CHIP_W'(code_chip);
      exp_dump.meas.code_frac   = CODE_FRAC_W'(code_frac);
      exp_dump.meas.carr_cycles = 32'(carr_cycles);
      exp_dump.meas.carr_frac   = CARR_FRAC_W'(carr_frac);
      expected_dump[chan].push_back(exp_dump);
      if (exp_dump.saturated) count_stimulus("saturated");
      if (exp_dump.overrun) count_stimulus("overrun");
      if (exp_dump.deadline_miss) count_stimulus("deadline_miss");
      if (exp_dump.meas.valid) count_stimulus("meas");
      if (exp_dump.meas.valid && exp_dump.meas.code_chip == '1) count_stimulus("meas_no_phase");
      if (exp_dump.mode == MODE_CLOSED) count_stimulus("closed_loop");
      if (!exp_dump.sec_on) count_stimulus("sec_held_dump");
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Command beat for a job, without the epoch fields
  // ---------------------------------------------------------------------------
  function automatic logic [CTX_BEAT_W-1:0] command_beat(input sn_job_t issued);
    sn_ctx_pkg::sn_ctx_cmd_beat_t packed_beat;
    int                           flags;
    int                           carr_rate;
    int                           code_rate;
    int                           carr_phase;
    int                           jump;
    int                           slew;
    int                           is_null;
    int                           entry_epoch;
    int                           sec_index;
    packed_beat = '0;
    if (issued.epoch_start) begin
      if (sn_model_command(
              int'(issued.chan),
              int'(issued.epoch),
              flags,
              carr_rate,
              code_rate,
              carr_phase,
              jump,
              slew
          ) != 0) begin
        packed_beat.cmd.valid           = 1'b1;
        packed_beat.cmd.set_carr_rate   = flags[0];
        packed_beat.cmd.set_code_rate   = flags[1];
        packed_beat.cmd.set_carr_phase  = flags[2];
        packed_beat.cmd.set_mode        = flags[3];
        packed_beat.cmd.jump            = flags[4];
        packed_beat.cmd.slew            = flags[5];
        packed_beat.cmd.stop            = flags[6];
        packed_beat.cmd.mode            = sn_loop_mode_e'(flags[7]);
        packed_beat.cmd.carr_rate       = carr_rate;
        packed_beat.cmd.code_rate       = code_rate;
        packed_beat.cmd.carr_phase      = carr_phase;
        packed_beat.cmd.jump_sixteenths = JUMP_W'(jump);
        packed_beat.cmd.slew_samples    = slew;
      end
      packed_beat.update.valid = sn_model_update(
          int'(issued.chan),
          int'(issued.epoch),
          int'(issued.gen),
          is_null,
          entry_epoch,
          carr_rate,
          code_rate,
          jump
      ) != 0;
      packed_beat.update.is_null = is_null[0];
      packed_beat.update.gen = issued.gen;
      packed_beat.update.carr_rate = carr_rate;
      packed_beat.update.code_rate = code_rate;
      packed_beat.update.jump_sixteenths = JUMP_W'(jump);
      packed_beat.update.sec_set = sn_model_update_sec(
          int'(issued.chan), int'(issued.epoch), int'(issued.gen), sec_index
      ) != 0;
      packed_beat.update.sec_index = SEC_INDEX_W'(sec_index);
    end
    return CTX_BEAT_W'(packed_beat);
  endfunction

  // ---------------------------------------------------------------------------
  // Per-lane scheduler, context store and result checks
  // ---------------------------------------------------------------------------
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_agent
    sn_job_t restore_queue[$];
    int      rr_next;
    int      wb_chan;
    int      wb_beats;
    sn_wb_t  wb_header;
    bit      wb_open;

    // Scheduler stand-in: round robin over the lane's runnable channels
    always @(posedge clk) begin
      if (!rst_n || !started) begin
        job[l] <= '0;
        rr_next = 0;
      end else begin
        if (job[l].valid && job_ready[l]) begin
          predict(l, job[l]);
          if (trace) begin
            $display("tb_cluster: cycle %0d lane %0d job chan %0d start %0d epoch %0d%s", cycle, l,
                     job[l].chan, job[l].start, job[l].epoch,
                     job[l].epoch_start ? " (epoch start)" : "");
          end
          restore_queue.push_back(job[l]);
          if (lane_first[l] < 0) lane_first[l] = cycle;
          job[l] <= '0;
        end else if (!job[l].valid) begin
          int count;
          count = lane_channels[l].size();
          for (int k = 0; k < count; k++) begin
            int chan;
            chan = lane_channels[l][(rr_next+k)%count];
            if (!busy[chan] && !done[chan] && meas_allows(
                    chan, next_start[chan]
                ) && !chance(
                    backpressure
                )) begin
              sn_job_t issued;
              issued             = '0;
              issued.valid       = 1'b1;
              issued.chan        = CHAN_W'(chan);
              issued.gen         = chan_gen[chan];
              issued.part        = sn_part_e'(chan_part[chan]);
              issued.band        = BAND_W'(chan_band[chan]);
              issued.start       = SIDX_W'(next_start[chan]);
              issued.deadline    = deadline_zero[chan] ? '0 : TICK_W'(NO_DEADLINE);
              if (!late_used && (chan == late_chan) && next_epoch_start[chan] &&
                  (next_epoch[chan] == late_epoch)) begin
                issued.deadline = '0;
                late_used       = 1'b1;
              end
              issued.epoch_start = next_epoch_start[chan];
              issued.epoch       = EPOCH_W'(next_epoch[chan]);
              busy[chan]         = 1'b1;
              job[l] <= issued;
              rr_next = (rr_next + k + 1) % count;
              break;
            end
          end
        end
      end
    end

    // Restore stream: configuration, lane context, command and update
    int restore_beat;
    always @(posedge clk) begin
      if (!rst_n) begin
        beat[l] <= '0;
        restore_beat = 0;
      end else begin
        if (beat[l].valid && beat_ready[l]) begin
          restore_beat++;
          if (restore_beat == RESTORE_BEATS) begin
            if (trace) $display("tb_cluster: cycle %0d lane %0d restore done", cycle, l);
            restore_beat = 0;
            void'(restore_queue.pop_front());
          end
        end
        if (beat[l].valid && !beat_ready[l]) begin
          beat[l] <= beat[l];
        end else if (restore_queue.size() != 0 && !chance(backpressure)) begin
          sn_ctx_beat_t next;
          sn_job_t      head;
          int           chan;
          head       = restore_queue[0];
          chan       = int'(head.chan);
          next       = '0;
          next.valid = 1'b1;
          if (restore_beat < CFG_BEATS) begin
            next.kind  = BEAT_CFG;
            next.index = 4'(restore_beat);
            for (int w = 0; w < 8; w++) begin
              next.data[32*w+:32] = sn_model_cfg(chan, 8 * restore_beat + w);
            end
          end else if (restore_beat < CFG_BEATS + LANE_CTX_BEATS) begin
            next.kind  = BEAT_LANE;
            next.index = 4'(restore_beat - CFG_BEATS);
            next.data  = lane_ctx[chan][restore_beat-CFG_BEATS];
          end else begin
            next.kind  = BEAT_CMD;
            next.index = '0;
            next.last  = 1'b1;
            next.data  = command_beat(head);
          end
          beat[l] <= next;
        end else begin
          beat[l] <= '0;
        end
      end
    end

    // Write-back header and beats
    always @(posedge clk) begin
      if (!rst_n) begin
        wb_ready[l]      <= 1'b0;
        wb_beat_ready[l] <= 1'b0;
        wb_open  = 1'b0;
        wb_beats = 0;
      end else begin
        if (wb[l].valid && wb_ready[l]) begin
          sn_wb_t seen;
          sn_wb_t want;
          seen    = wb[l];
          wb_chan = int'(seen.chan);
          check(!wb_open, $sformatf("lane %0d: write-back header before the previous beats", l));
          if (diverged[wb_chan]) begin
            expected_wb[wb_chan].delete();
          end else if (expected_wb[wb_chan].size() == 0) begin
            check(1'b0, $sformatf("lane %0d: write-back for chan %0d without a job", l, wb_chan));
          end else begin
            want = expected_wb[wb_chan].pop_front();
            // The overrun write-back's epoch fields are not defined by the lane section
            if (want.overrun) begin
              want.next_epoch_start = seen.next_epoch_start;
              want.next_epoch       = seen.next_epoch;
            end
            check(seen == want, $sformatf(
                  {
                    "lane %0d chan %0d write-back: next_start %0d/%0d ",
                    "epoch_start %0d/%0d epoch %0d/%0d overrun %0d/%0d ",
                    "stopped %0d/%0d gen %0d/%0d lane %0d/%0d (seen/model)"
                  },
                  l,
                  wb_chan,
                  seen.next_start,
                  want.next_start,
                  seen.next_epoch_start,
                  want.next_epoch_start,
                  seen.next_epoch,
                  want.next_epoch,
                  seen.overrun,
                  want.overrun,
                  seen.stopped,
                  want.stopped,
                  seen.gen,
                  want.gen,
                  seen.lane,
                  want.lane
                  ));
            if (seen != want) begin
              if (follow) diverged[wb_chan] = 1'b1;
              else done[wb_chan] = 1'b1;
            end
          end
          if (trace) begin
            $display("tb_cluster: cycle %0d lane %0d write-back chan %0d next %0d epoch %0d%s%s",
                     cycle, l, seen.chan, seen.next_start, seen.next_epoch,
                     seen.next_epoch_start ? " (epoch start)" : "", seen.stopped ? " stopped" : "");
          end
          wb_header = seen;
          wb_open   = 1'b1;
          wb_beats  = 0;
          wbs_total++;
          last_progress = cycle;
        end
        if (wb_beat[l].valid && wb_beat_ready[l]) begin
          check(wb_open, $sformatf("lane %0d: write-back beat without header", l));
          check(
              wb_beat[l].kind == BEAT_LANE && int'(wb_beat[l].index) == wb_beats &&
                wb_beat[l].last == (wb_beats == LANE_CTX_BEATS - 1),
              $sformatf(
              "lane %0d: write-back beat %0d has kind %0d index %0d last %0d",
              l,
              wb_beats,
              wb_beat[l].kind,
              wb_beat[l].index,
              wb_beat[l].last
              ));
          if (wb_beats < LANE_CTX_BEATS) lane_ctx[wb_chan][wb_beats] = wb_beat[l].data;
          wb_beats++;
          if (wb_beats == LANE_CTX_BEATS) begin
            wb_open                   = 1'b0;
            next_start[wb_chan]       = longint'(wb_header.next_start);
            next_epoch_start[wb_chan] = wb_header.next_epoch_start;
            next_epoch[wb_chan]       = int'(wb_header.next_epoch);
            if (wb_header.stopped) done[wb_chan] = 1'b1;
            if (dumps_wanted[wb_chan] > 0 && dumps_seen[wb_chan] >= dumps_wanted[wb_chan]) begin
              done[wb_chan] = 1'b1;
            end
            busy[wb_chan] = 1'b0;
            lane_last[l]  = cycle;
          end
        end
        wb_ready[l]      <= !chance(backpressure);
        wb_beat_ready[l] <= !chance(backpressure);
      end
    end

    // Dumps
    always @(posedge clk) begin
      if (!rst_n) begin
        dump_ready[l] <= 1'b0;
      end else begin
        if (dump[l].valid && dump_ready[l]) begin
          sn_dump_t seen;
          sn_dump_t want;
          int       chan;
          seen = dump[l];
          chan = int'(seen.chan);
          if (diverged[chan]) begin
            $display(
                "tb_cluster: cycle %0d lane %0d diverged chan %0d dump epoch %0d end %0d samples %0d",
                cycle, l, chan, seen.epoch, seen.end_sample, seen.sample_count);
            expected_dump[chan].delete();
          end else if (expected_dump[chan].size() == 0) begin
            check(1'b0, $sformatf(
                  "lane %0d: unexpected dump of chan %0d epoch %0d", l, chan, seen.epoch));
          end else begin
            want = expected_dump[chan].pop_front();
            check(seen == want, describe_dump(l, seen, want));
          end
          if (trace) begin
            $display("tb_cluster: cycle %0d lane %0d dump chan %0d epoch %0d samples %0d", cycle,
                     l, chan, seen.epoch, seen.sample_count);
          end
          if (seen.meas.valid) account_capture(chan, seen);
          last_end[chan] = longint'(seen.end_sample);
          dumps_seen[chan]++;
          dumps_total++;
          last_progress = cycle;
        end
        dump_ready[l] <= !chance(dump_backpressure);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Captures per epoch, from the dumps as the lanes deliver them
  // ---------------------------------------------------------------------------
  // A capture without phases stands for the number of epochs in its code epoch
  // field, up to its own sequence number.
  int     captures[MAX_CHANNELS][int];
  longint first_start[MAX_CHANNELS];
  longint last_end[MAX_CHANNELS];

  function automatic void account_capture(input int chan, input sn_dump_t seen);
    int epochs;
    epochs = (seen.meas.code_chip == '1) ? int'(seen.meas.code_epoch) : 1;
    check(epochs >= 1, $sformatf("chan %0d: capture of seq %0d stands for no epoch", chan,
                                 seen.meas.seq));
    for (int k = 0; k < epochs; k++) begin
      int seq;
      seq = (int'(seen.meas.seq) - k) & 16'hFFFF;
      if (captures[chan].exists(seq)) captures[chan][seq]++;
      else captures[chan][seq] = 1;
    end
  endfunction

  // Every epoch whose sample lies in the channel's dumped span is captured once
  task automatic check_captures(input int chan);
    int covered;
    covered = 0;
    for (int i = 0; i < meas_count; i++) begin
      longint sample;
      int     seq;
      int     seen;
      sample = meas_sample_list[i][chan_band[chan]];
      seq    = meas_seq_list[i] & 16'hFFFF;
      if (sample < first_start[chan] || sample >= last_end[chan]) continue;
      seen = captures[chan].exists(seq) ? captures[chan][seq] : 0;
      check(seen == 1, $sformatf("chan %0d: epoch %0d at sample %0d captured %0d times", chan, seq,
                                 sample, seen));
      covered++;
    end
    foreach (captures[chan][seq]) begin
      check(captures[chan][seq] == 1, $sformatf("chan %0d: epoch %0d captured %0d times", chan, seq,
                                                captures[chan][seq]));
    end
    $display("tb_cluster: chan %0d: %0d epochs in its dumped span, each captured once", chan,
             covered);
    check(covered > 0, $sformatf("chan %0d: no epoch in its dumped span", chan));
  endtask

  function automatic string describe_dump(input int lane, input sn_dump_t seen,
                                          input sn_dump_t want);
    string text;
    text = $sformatf("lane %0d chan %0d epoch %0d/%0d dump differs:", lane, seen.chan, seen.epoch,
                     want.epoch);
    if (seen.gen != want.gen || seen.part != want.part || seen.lane != want.lane)
      text = {
        text,
        $sformatf(
            " gen/part/lane %0d/%0d/%0d vs %0d/%0d/%0d",
            seen.gen,
            seen.part,
            seen.lane,
            want.gen,
            want.part,
            want.lane
        )
      };
    if (seen.mode != want.mode) text = {text, $sformatf(" mode %0d vs %0d", seen.mode, want.mode)};
    if (seen.saturated != want.saturated)
      text = {text, $sformatf(" saturated %0d vs %0d", seen.saturated, want.saturated)};
    if (seen.deadline_miss != want.deadline_miss)
      text = {text, $sformatf(" deadline_miss %0d vs %0d", seen.deadline_miss, want.deadline_miss)};
    if (seen.overrun != want.overrun)
      text = {text, $sformatf(" overrun %0d vs %0d", seen.overrun, want.overrun)};
    if (seen.sample_count != want.sample_count)
      text = {text, $sformatf(" samples %0d vs %0d", seen.sample_count, want.sample_count)};
    if (seen.sec_on != want.sec_on)
      text = {text, $sformatf(" sec_on %0d vs %0d", seen.sec_on, want.sec_on)};
    if (seen.end_sample != want.end_sample)
      text = {text, $sformatf(" end %0d vs %0d", seen.end_sample, want.end_sample)};
    for (int t = 0; t < NUM_TAPS; t++) begin
      if (seen.acc[t] != want.acc[t]) begin
        text = {
          text,
          $sformatf(
              " tap%0d %0d,%0d vs %0d,%0d",
              t,
              $signed(
                  seen.acc[t][2*ACC_W-1:ACC_W]
              ),
              $signed(
                  seen.acc[t][ACC_W-1:0]
              ),
              $signed(
                  want.acc[t][2*ACC_W-1:ACC_W]
              ),
              $signed(
                  want.acc[t][ACC_W-1:0]
              )
          )
        };
      end
    end
    if (seen.meas != want.meas)
      text = {
        text,
        $sformatf(
            " meas %0d/%0d/%0d/%0d/%0d/%0d/%0d vs %0d/%0d/%0d/%0d/%0d/%0d/%0d",
            seen.meas.valid,
            seen.meas.seq,
            seen.meas.code_epoch,
            seen.meas.code_chip,
            seen.meas.code_frac,
            seen.meas.carr_cycles,
            seen.meas.carr_frac,
            want.meas.valid,
            want.meas.seq,
            want.meas.code_epoch,
            want.meas.code_chip,
            want.meas.code_frac,
            want.meas.carr_cycles,
            want.meas.carr_frac
        )
      };
    return text;
  endfunction

  // ---------------------------------------------------------------------------
  // Code SRAM load through the host port, owner partition by the split
  // ---------------------------------------------------------------------------

  task automatic load_codes();
    int     count;
    int     pilot;
    int     addr;
    longint data;
    count = sn_model_code_count();
    for (int k = 0; k < count; k++) begin
      sn_cs_host_req_t req;
      sn_model_code(k, pilot, addr, data);
      req       = '0;
      req.valid = 1'b1;
      req.pilot = pilot[0];
      req.part  = (addr < (pilot[0] ? split_pilot : split_data)) ? PART_A : PART_B;
      req.addr  = CODE_ADDR_W'(addr);
      req.data  = data;
      host_req <= req;
      do @(posedge clk); while (!host_rsp.ready);
      check(!host_rsp.error, $sformatf("code SRAM write %0d:%0d refused", pilot, addr));
      host_req <= '0;
      @(posedge clk);
    end
    $display("tb_cluster: %0d code SRAM words loaded", count);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    string seed_name;
    if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "tb_cluster";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
    if (!$value$plusargs("backpressure=%d", backpressure)) backpressure = 0;
    if (!$value$plusargs("dump_backpressure=%d", dump_backpressure)) begin
      dump_backpressure = backpressure;
    end
    measure = $test$plusargs("measure");
    trace = $test$plusargs("trace");
    if (!$value$plusargs("late_chan=%d", late_chan)) late_chan = -1;
    if (!$value$plusargs("late_epoch=%d", late_epoch)) late_epoch = -1;
    late_used = 1'b0;
    seed = 0;
    foreach (seed_name[k]) seed = seed * 31 + seed_name[k];
    void'($urandom(seed));

    channel_count = sn_model_open({out_dir, "/plan.txt"});
    if (channel_count <= 0) $fatal(1, "tb_cluster: no scenario in %s", out_dir);
    sn_model_split(split_data, split_pilot);

    lock                  = '0;
    lock.code_split_data  = CODE_ADDR_W'(split_data);
    lock.code_split_pilot = CODE_ADDR_W'(split_pilot);
    host_req              = '0;
    acq_req               = '0;
    meas_epoch            = '0;
    meas_index            = -1;
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_first[l] = -1;
      lane_last[l]  = -1;
    end

    for (int index = 0; index < channel_count; index++) begin
      int     chan;
      int     lane;
      int     band;
      int     part;
      longint start;
      int     dumps;
      int     zero;
      void'(sn_model_channel(index, chan, lane, band, part, start, dumps, zero));
      if (lane >= NUM_LANES || band >= NUM_BANDS) begin
        $fatal(1, "tb_cluster: chan %0d on lane %0d band %0d not in this build", chan, lane, band);
      end
      planned[chan]          = 1'b1;
      chan_lane[chan]        = lane;
      chan_band[chan]        = band;
      chan_part[chan]        = part;
      dumps_wanted[chan]     = dumps;
      deadline_zero[chan]    = zero != 0;
      next_start[chan]       = start;
      first_start[chan]      = start;
      last_end[chan]         = start;
      next_epoch_start[chan] = 1'b1;
      next_epoch[chan]       = 0;
      chan_gen[chan]         = GEN_W'(chan * 7 + 3);
      for (int b = 0; b < LANE_CTX_BEATS; b++) lane_ctx[chan][b] = '0;
      lane_channels[lane].push_back(chan);
    end

    meas_count = sn_model_meas_count();
    for (int k = 0; k < meas_count; k++) begin
      int     seq;
      longint s0;
      longint s1;
      longint s2;
      longint s3;
      sn_model_meas(k, seq, s0, s1, s2, s3);
      meas_seq_list.push_back(seq);
      meas_sample_list.push_back('{s0, s1, s2, s3});
    end

    // Reset, code load, then the channels
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    load_codes();
    started       = 1'b1;
    last_progress = cycle;

    forever begin
      bit finished;
      @(posedge clk);
      finished = 1'b1;
      for (int c = 0; c < MAX_CHANNELS; c++) begin
        if (planned[c] && dumps_wanted[c] > 0 && (!done[c] || busy[c])) finished = 1'b0;
      end
      if (finished) break;
      if (cycle - last_progress > STALL_LIMIT) begin
        for (int c = 0; c < MAX_CHANNELS; c++) begin
          if (planned[c] && !done[c]) begin
            $display("tb_cluster: chan %0d busy %0d next %0d epoch %0d dumps %0d/%0d", c, busy[c],
                     next_start[c], next_epoch[c], dumps_seen[c], dumps_wanted[c]);
          end
        end
        $fatal(1, "tb_cluster: no write-back or dump for %0d cycles", STALL_LIMIT);
      end
      if (cycle > max_cycles) $fatal(1, "tb_cluster: watchdog at %0d cycles", cycle);
    end
    repeat (DRAIN_CYCLES) @(posedge clk);

    report();
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Summary
  // ---------------------------------------------------------------------------
  task automatic report();
    // Background channels keep the lanes busy and may end with a job in flight
    for (int c = 0; c < MAX_CHANNELS; c++) begin
      if (!planned[c] || dumps_wanted[c] == 0) continue;
      check(expected_dump[c].size() == 0 && expected_wb[c].size() == 0, $sformatf(
            "chan %0d: %0d dumps and %0d write-backs never arrived",
            c,
            expected_dump[c].size(),
            expected_wb[c].size()
            ));
      check(dumps_seen[c] >= dumps_wanted[c] || done[c], $sformatf(
            "chan %0d: %0d of %0d dumps", c, dumps_seen[c], dumps_wanted[c]));
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      if (lane_jobs[l] == 0) continue;
      begin
        real span;
        real rate;
        real overhead;
        span     = real'(lane_last[l] - lane_first[l]);
        rate     = real'(lane_samples[l]) / span;
        overhead = (span - real'(lane_samples[l]) / LANE_BLOCK) / real'(lane_jobs[l]);
        $display(
            "tb_cluster: lane %0d: %0d jobs, %0d samples in %0d clocks, %.2f samples per clock, %.1f clocks per job above the samples",
            l, lane_jobs[l], lane_samples[l], lane_last[l] - lane_first[l], rate, overhead);
        if (measure) begin
          check(rate >= 16.0 * 2048.0 / (2048.0 + 16.0 * 16.0), $sformatf(
                "lane %0d sustains %.2f samples per clock", l, rate));
          check(overhead <= 16.0, $sformatf(
                "lane %0d context switch costs %.1f clocks per job, limit 16", l, overhead));
        end
      end
    end
    foreach (stimulus_names[k]) begin
      int seen;
      int wanted;
      seen = stimulus_count.exists(stimulus_names[k]) ? stimulus_count[stimulus_names[k]] : 0;
      $display("tb_cluster: %0d jobs or dumps with %s", seen, stimulus_names[k]);
      if ($value$plusargs({"min_", stimulus_names[k], "=%d"}, wanted)) begin
        check(seen >= wanted, $sformatf(
              "only %0d jobs or dumps with %s, %0d required", seen, stimulus_names[k], wanted));
      end
    end
    begin
      int exact_chan;
      if ($value$plusargs("meas_exact_chan=%d", exact_chan)) check_captures(exact_chan);
    end
    $display("tb_cluster: %0d dumps, %0d write-backs, %0d checks, %0d errors", dumps_total,
             wbs_total, checks, errors);
    if (errors != 0 || checks == 0 || dumps_total == 0) $fatal(1, "tb_cluster: failed");
    $display("TEST PASSED");
  endtask

endmodule
