// =============================================================================
// tb_sn_lane.sv : lane correlation, masks, saturation and job switching
// =============================================================================
`timescale 1ns / 1ps

module tb_sn_lane;

  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_cs_pkg::*;
  import sn_ctx_pkg::sn_ctx_cmd_beat_t;
  import sn_tb_pkg::*;
  import sn_lane_model_pkg::*;

  localparam int unsigned LANE = 0;
  localparam int unsigned WATCHDOG_LIMIT = 3_000_000;
  localparam int unsigned MAX_CHANNELS = 8;
  localparam int unsigned CS_LATENCY = 3;
  localparam real PI = 3.14159265358979;

  // ---------------------------------------------------------------------------
  // Scenario
  // ---------------------------------------------------------------------------
  string              scenario;
  int unsigned        seed;
  int                 num_channels;
  longint             run_samples;
  int                 dump_stall_percent;
  int                 wb_stall_percent;
  int                 gap_percent;
  int                 late_chan;

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------
  logic               clk;
  logic               rst_n;
  logic        [63:0] tick;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tick <= '0;
    end else begin
      tick <= tick + 64'd1;
      if (tick > 64'(WATCHDOG_LIMIT)) begin
        $fatal(1, "watchdog: no completion after %0d clocks", WATCHDOG_LIMIT);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  sn_job_t                         job;
  logic                            job_ready;
  sn_ctx_beat_t                    beat;
  logic                            beat_ready;
  sn_wb_t                          wb;
  logic                            wb_ready;
  sn_ctx_beat_t                    wb_beat;
  logic                            wb_beat_ready;
  sn_dump_t                        dump;
  logic                            dump_ready;
  sn_ring_rd_req_t [NUM_BANDS-1:0] ring_req;
  sn_ring_rd_rsp_t [NUM_BANDS-1:0] ring_rsp;
  sn_meas_epoch_t                  meas_epoch;
  sn_cs_lane_req_t                 cs_req;
  sn_cs_lane_rsp_t                 cs_rsp;

  sn_lane #(
      .LANE(LANE)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .tick_i         (tick),
      .job_i          (job),
      .job_ready_o    (job_ready),
      .beat_i         (beat),
      .beat_ready_o   (beat_ready),
      .wb_o           (wb),
      .wb_ready_i     (wb_ready),
      .wb_beat_o      (wb_beat),
      .wb_beat_ready_i(wb_beat_ready),
      .dump_o         (dump),
      .dump_ready_i   (dump_ready),
      .ring_req_o     (ring_req),
      .ring_rsp_i     (ring_rsp),
      .meas_epoch_i   (meas_epoch),
      .cs_req_o       (cs_req),
      .cs_rsp_i       (cs_rsp)
  );

  // ---------------------------------------------------------------------------
  // Channels of the test
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned  words[64];
    logic [255:0] lane_beats[5];
    longint       next_start;
    bit           epoch_start;
    int           epoch;
    bit           busy;
    int           band;
    int           jobs;
    longint       end_limit;
    int           started_epoch;
    bit           stopped;
  } chan_t;

  chan_t              chans           [MAX_CHANNELS];
  code_stream         streams         [MAX_CHANNELS] [ 4];
  channel_model       models          [MAX_CHANNELS];
  model_cmd_t         commands        [MAX_CHANNELS] [int];

  bit           [3:0] samples         [   NUM_BANDS] [];
  bit                 blanks          [   NUM_BANDS] [];
  longint             band_length     [   NUM_BANDS];

  int                 checks;
  int                 errors;
  int                 dumps_seen;
  int                 wbs_seen;
  int                 saturated_dumps;
  int                 meas_dumps;
  int                 overrun_dumps;
  int                 chan_dumps      [MAX_CHANNELS];

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("check failed: %s", what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Ring model: lane slot LANE of an 8-clock frame, response two clocks later
  // ---------------------------------------------------------------------------
  sn_ring_rd_rsp_t [NUM_BANDS-1:0] ring_pipe    [2];
  logic            [NUM_BANDS-1:0] ring_taken;
  longint                          overrun_word;
  int                              overrun_band;

  always @(posedge clk) begin
    if (!rst_n) begin
      ring_pipe[0] <= '0;
      ring_pipe[1] <= '0;
      ring_taken   <= '0;
    end else begin
      ring_pipe[1] <= ring_pipe[0];
      for (int b = 0; b < NUM_BANDS; b++) begin
        sn_ring_rd_rsp_t rsp;
        rsp = '0;
        if (ring_req[b].valid && !ring_taken[b] && (tick[2:0] == 3'(LANE))) begin
          longint first;
          first     = longint'(ring_req[b].word) * 128;
          rsp.valid = 1'b1;
          rsp.word  = ring_req[b].word;
          if (first + 128 > band_length[b]) begin
            rsp.error = 1'b1;
          end else if (longint'(ring_req[b].word) == overrun_word && b == overrun_band) begin
            rsp.overrun = 1'b1;
          end else begin
            for (int k = 0; k < 128; k++) begin
              rsp.data[4*k+:4] = samples[b][first+k];
            end
            for (int j = 0; j < 32; j++) begin
              rsp.blank[j] = blanks[b][first/4+j];
            end
          end
          ring_taken[b] <= 1'b1;
        end
        if (ring_rsp[b].valid) begin
          ring_taken[b] <= 1'b0;
        end
        ring_pipe[0][b] <= rsp;
      end
    end
  end

  assign ring_rsp = ring_pipe[1];

`ifdef LANE_REAL_ENGINE
  // ---------------------------------------------------------------------------
  // The code unit's own engine, shift-register codes only
  // ---------------------------------------------------------------------------
  sn_cs_fetch_req_t [1:0] fetch_req;

  sn_cs_engine u_engine (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .lane_req_i (cs_req),
      .lane_rsp_o (cs_rsp),
      .fetch_req_o(fetch_req),
      .fetch_rsp_i('0)
  );

  always @(posedge clk) begin
    if (rst_n && (fetch_req[0].valid || fetch_req[1].valid)) begin
      check(1'b0, "no memory code fetch with shift-register codes");
    end
  end
`else
  // ---------------------------------------------------------------------------
  // Code engine stand-in: chip windows of the active channel with a 3-clock latency
  // ---------------------------------------------------------------------------
  int                  next_chan;
  longint              next_position;
  int                  active_chan;
  longint              position_q       [CS_LATENCY];
  int                  ready_count;
  logic                active_valid;
  logic                next_loaded;
  logic   [1:0][255:0] save_q;
  logic                save_valid_q;
  int                  restore_cfg_beat;

  always @(posedge clk) begin
    if (!rst_n) begin
      next_loaded  <= 1'b0;
      active_valid <= 1'b0;
      ready_count  <= 0;
      save_valid_q <= 1'b0;
      save_q       <= '0;
      for (int i = 0; i < CS_LATENCY; i++) position_q[i] <= 0;
    end else begin
      if (cs_req.restore.valid) begin
        if (cs_req.restore.kind == BEAT_CFG && cs_req.restore.index == 4'd1) begin
          next_chan <= int'(cs_req.restore.data[7:0]);
        end
        if (cs_req.restore.kind == BEAT_LANE && cs_req.restore.index == 4'd3) begin
          next_position <= longint'(cs_req.restore.data[63:0]);
        end
        if (cs_req.restore.kind == BEAT_CMD) begin
          next_loaded <= 1'b1;
        end
      end
      position_q[0] <= position_q[0] + longint'(cs_req.advance);
      for (int i = 1; i < CS_LATENCY; i++) position_q[i] <= position_q[i-1];
      if (ready_count > 0) ready_count <= ready_count - 1;
      if (cs_req.start) begin
        save_q[0]    <= {192'h0, 64'(position_q[0])};
        save_q[1]    <= '0;
        save_valid_q <= active_valid;
        active_chan  <= next_chan;
        active_valid <= next_loaded;
        next_loaded  <= 1'b0;
        ready_count  <= 3;
        for (int i = 0; i < CS_LATENCY; i++) position_q[i] <= next_position;
      end
    end
  end

  always_comb begin
    cs_rsp             = '0;
    cs_rsp.ready       = active_valid && (ready_count == 0);
    cs_rsp.next_loaded = next_loaded;
    cs_rsp.save_valid  = save_valid_q;
    cs_rsp.save        = save_q;
    if (active_valid) begin
      for (int g = 0; g < 4; g++) begin
        cs_rsp.enabled[g] = streams[active_chan][g] != null && streams[active_chan][g].enabled;
        for (int i = 0; i < 16; i++) begin
          longint index;
          index = position_q[CS_LATENCY-1] + i;
          if (cs_rsp.enabled[g]) begin
            cs_rsp.window[g].chip[i] = streams[active_chan][g].chip_bit(index);
            cs_rsp.window[g].primary_start[i] = (index % streams[active_chan][g].period) == 0;
          end
        end
      end
    end
  end

`endif

  // ---------------------------------------------------------------------------
  // Scheduler and context store stand-in
  // ---------------------------------------------------------------------------
  int issue_order[$];

  task automatic send_job(int ch);
    sn_job_t    header;
    model_cmd_t cmd;
    bit         has_cmd;
    longint     faulty;

    // Only the first start of an epoch is an epoch-start job
    if (chans[ch].epoch_start && chans[ch].epoch == chans[ch].started_epoch) begin
      chans[ch].epoch_start = 1'b0;
    end
    if (chans[ch].epoch_start) begin
      chans[ch].started_epoch = chans[ch].epoch;
    end
    has_cmd = chans[ch].epoch_start && commands[ch].exists(chans[ch].epoch);
    cmd     = '{default: 0};
    if (has_cmd) cmd = commands[ch][chans[ch].epoch];
    faulty             = (chans[ch].band == overrun_band) ? overrun_word : -1;

    header             = '0;
    header.valid       = 1'b1;
    header.chan        = CHAN_W'(ch);
    header.gen         = GEN_W'(ch + 1);
    header.part        = PART_A;
    header.band        = BAND_W'(chans[ch].band);
    header.start       = SIDX_W'(chans[ch].next_start);
    header.deadline    = (ch == late_chan) ? '0 : '1;
    header.epoch_start = chans[ch].epoch_start;
    header.epoch       = EPOCH_W'(chans[ch].epoch);

    // The model runs the same job as soon as it is issued
    void'(models[ch].run_job(
        chans[ch].next_start,
        chans[ch].epoch_start,
        cmd,
        faulty,
        samples[chans[ch].band],
        blanks[chans[ch].band]
    ));
    if (trace)
      $display(
          "model ch %0d job from %0d: psi after %0d.%h",
          ch,
          chans[ch].next_start,
          models[ch].psi / (longint'(1) << 32),
          models[ch].psi[31:0]
      );
    chans[ch].busy = 1'b1;
    chans[ch].jobs++;

    job <= header;
    @(posedge clk);
    while (!job_ready) @(posedge clk);
    job <= '0;

    for (int n = 0; n < 14; n++) begin
      sn_ctx_beat_t b;
      b       = '0;
      b.valid = 1'b1;
      if (n < 8) begin
        b.kind  = BEAT_CFG;
        b.index = 4'(n);
        for (int w = 0; w < 8; w++) b.data[32*w+:32] = chans[ch].words[8*n+w];
      end else if (n < 13) begin
        b.kind  = BEAT_LANE;
        b.index = 4'(n - 8);
        b.data  = chans[ch].lane_beats[n-8];
      end else begin
        sn_ctx_cmd_beat_t cmd_beat;
        // Null update entry as after a start, no command
        cmd_beat                = '0;
        cmd_beat.update.valid   = chans[ch].epoch_start;
        cmd_beat.update.is_null = chans[ch].epoch_start;
        if (has_cmd) begin
          cmd_beat.cmd.valid           = 1'b1;
          cmd_beat.cmd.set_carr_rate   = cmd.set_carr_rate;
          cmd_beat.cmd.set_code_rate   = cmd.set_code_rate;
          cmd_beat.cmd.set_carr_phase  = cmd.set_carr_phase;
          cmd_beat.cmd.jump            = cmd.jump;
          cmd_beat.cmd.slew            = cmd.slew;
          cmd_beat.cmd.stop            = cmd.stop;
          cmd_beat.cmd.carr_rate       = cmd.carr_rate;
          cmd_beat.cmd.code_rate       = cmd.code_rate;
          cmd_beat.cmd.carr_phase      = cmd.carr_phase;
          cmd_beat.cmd.jump_sixteenths = JUMP_W'(cmd.jump_sixteenths);
          cmd_beat.cmd.slew_samples    = cmd.slew_samples;
        end
        b.kind = BEAT_CMD;
        b.last = 1'b1;
        b.data = cmd_beat;
      end
      // Idle cycles between beats in part of the runs
      while ($urandom_range(
          99
      ) < gap_percent) begin
        beat <= '0;
        @(posedge clk);
      end
      beat <= b;
      @(posedge clk);
      while (!beat_ready) @(posedge clk);
    end
    beat <= '0;
  endtask

  function automatic bit all_done();
    for (int ch = 0; ch < num_channels; ch++) begin
      if (chans[ch].busy) return 1'b0;
      if (!chans[ch].stopped && chans[ch].next_start + 2048 <= chans[ch].end_limit) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Round robin over idle channels whose next job's samples are all in the ring
  task automatic scheduler();
    int last;
    last = num_channels - 1;
    forever begin
      int pick;
      pick = -1;
      for (int n = 1; n <= num_channels; n++) begin
        int ch;
        ch = (last + n) % num_channels;
        if (!chans[ch].busy && !chans[ch].stopped &&
            (chans[ch].next_start + 2048 <= chans[ch].end_limit)) begin
          pick = ch;
          break;
        end
      end
      if (pick < 0) begin
        if (all_done()) break;
        @(posedge clk);
      end else begin
        last = pick;
        send_job(pick);
      end
    end
  endtask

  // Write-back sink: header then five beats, checked against the model
  int wb_chan;
  int wb_beat_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      wb_beat_count <= 0;
    end else begin
      if (wb.valid && wb_ready) begin
        model_wb_t wanted;
        int ch;
        ch = int'(wb.chan);
        wb_chan <= ch;
        wbs_seen++;
        check(models[ch].wbs.size() > 0, $sformatf("write-back of channel %0d expected", ch));
        if (models[ch].wbs.size() > 0) begin
          wanted = models[ch].wbs.pop_front();
          check(longint'(wb.next_start) == wanted.next_start, $sformatf(
                "ch %0d next_start %0d, model %0d", ch, wb.next_start, wanted.next_start));
          check(wb.next_epoch_start == wanted.next_epoch_start, $sformatf(
                "ch %0d next_epoch_start", ch));
          check(int'(wb.next_epoch) == wanted.next_epoch, $sformatf("ch %0d next_epoch", ch));
          check(wb.stopped == wanted.stopped && wb.overrun == wanted.overrun, $sformatf(
                "ch %0d stop flags", ch));
          check(wb.gen == GEN_W'(ch + 1) && wb.lane == LANE_W'(LANE), $sformatf(
                "ch %0d header ids", ch));
        end
        chans[ch].next_start  = longint'(wb.next_start);
        chans[ch].epoch_start = wb.next_epoch_start;
        chans[ch].epoch       = int'(wb.next_epoch);
        chans[ch].stopped     = wb.stopped;
      end
      if (wb_beat.valid && wb_beat_ready) begin
        check(wb_beat.kind == BEAT_LANE && int'(wb_beat.index) == wb_beat_count,
              "write-back beat order");
        chans[wb_chan].lane_beats[wb_beat_count] = wb_beat.data;
        if (wb_beat.last) begin
          wb_beat_count <= 0;
          chans[wb_chan].busy = 1'b0;
        end else begin
          wb_beat_count <= wb_beat_count + 1;
        end
      end
    end
  end

  // Dump sink with random stalls, every field checked against the model
  always @(posedge clk) begin
    if (!rst_n) begin
      dump_ready <= 1'b0;
    end else begin
      dump_ready <= ($urandom_range(99) >= dump_stall_percent);
      if (dump.valid && dump_ready) begin
        model_dump_t wanted;
        int ch;
        ch = int'(dump.chan);
        dumps_seen++;
        check(models[ch].dumps.size() > 0, $sformatf("dump of channel %0d expected", ch));
        if (models[ch].dumps.size() > 0) begin
          wanted = models[ch].dumps.pop_front();
          check(int'(dump.epoch) == wanted.epoch, $sformatf(
                "ch %0d dump epoch %0d, model %0d", ch, dump.epoch, wanted.epoch));
          check(longint'(dump.end_sample) == wanted.end_sample, $sformatf(
                "ch %0d dump end %0d, model %0d", ch, dump.end_sample, wanted.end_sample));
          check(longint'(dump.sample_count) == wanted.sample_count, $sformatf(
                "ch %0d sample count %0d, model %0d", ch, dump.sample_count, wanted.sample_count));
          check(dump.saturated == wanted.saturated, $sformatf(
                "ch %0d saturated %0b, model %0b", ch, dump.saturated, wanted.saturated));
          check(dump.overrun == wanted.overrun && dump.deadline_miss == (ch == late_chan),
                $sformatf("ch %0d dump flags", ch));
          for (int t = 0; t < 7; t++) begin
            longint got_i;
            longint got_q;
            got_i = longint'(signed'(dump.acc[t][47:24]));
            got_q = longint'(signed'(dump.acc[t][23:0]));
            check(got_i == wanted.acc[t][0] && got_q == wanted.acc[t][1], $sformatf(
                  "ch %0d epoch %0d tap %0d acc (%0d,%0d), model (%0d,%0d)",
                  ch,
                  wanted.epoch,
                  t,
                  got_i,
                  got_q,
                  wanted.acc[t][0],
                  wanted.acc[t][1]
                  ));
          end
          check(dump.meas.valid == wanted.meas_valid, $sformatf("ch %0d meas valid", ch));
          if (dump.saturated) saturated_dumps++;
          if (dump.meas.valid) meas_dumps++;
          if (dump.overrun) overrun_dumps++;
          chan_dumps[ch]++;
          if (wanted.meas_valid) begin
            check(
                int'(dump.meas.seq) == wanted.meas_seq &&
                  longint'(dump.meas.code_epoch) == wanted.meas_code_epoch &&
                  longint'(dump.meas.code_chip) == wanted.meas_code_chip &&
                  longint'(dump.meas.code_frac) == wanted.meas_code_frac &&
                  {dump.meas.carr_cycles, dump.meas.carr_frac} == 64'(wanted.meas_carr),
                $sformatf(
                "ch %0d meas capture: epoch %0d chip %0d frac %h carr %h, model %0d %0d %h %h",
                ch,
                dump.meas.code_epoch,
                dump.meas.code_chip,
                dump.meas.code_frac,
                {
                  dump.meas.carr_cycles, dump.meas.carr_frac
                },
                wanted.meas_code_epoch,
                wanted.meas_code_chip,
                wanted.meas_code_frac,
                wanted.meas_carr
                ));
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    wb_ready      <= ($urandom_range(99) >= wb_stall_percent);
    wb_beat_ready <= ($urandom_range(99) >= wb_stall_percent);
  end

  // ---------------------------------------------------------------------------
  // Event trace, with +trace
  // ---------------------------------------------------------------------------
  bit trace;

  initial trace = $test$plusargs("trace");

  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (job.valid && job_ready)
        $display(
            "%0d job ch %0d start %0d es %0b ep %0d",
            tick,
            job.chan,
            job.start,
            job.epoch_start,
            job.epoch
        );
      if (cs_req.start) $display("%0d cs start (nco state %0d)", tick, u_dut.u_nco.state_q);
      if (u_dut.u_mask.end_valid_o)
        $display(
            "%0d end ch %0d dump %0b next %0d chip %0d frac %h periods %0d",
            tick,
            u_dut.u_nco.act_q.chan,
            u_dut.u_mask.end_d.dump,
            u_dut.u_mask.end_d.next_start,
            u_dut.u_mask.end_d.ctx.chip,
            u_dut.u_mask.end_d.ctx.code_frac,
            u_dut.u_mask.end_d.ctx.periods
        );
      if (wb.valid && wb_ready) $display("%0d wb ch %0d next %0d", tick, wb.chan, wb.next_start);
      if (dump.valid && dump_ready)
        $display("%0d dump ch %0d epoch %0d", tick, dump.chan, dump.epoch);
    end
  end

  // ---------------------------------------------------------------------------
  // Throughput probes
  // ---------------------------------------------------------------------------
  longint blocks_fired;
  longint first_block_tick;
  longint last_block_tick;
  longint job_samples;
  longint jobs_done;
  longint span_clocks;
  longint span_blocks;
  longint span_start;
  bit     in_span;

  always @(posedge clk) begin
    if (!rst_n) begin
      blocks_fired     <= 0;
      first_block_tick <= -1;
      last_block_tick  <= 0;
      span_clocks      <= 0;
      span_blocks      <= 0;
      in_span          <= 1'b0;
    end else if (u_dut.u_mask.fire && !u_dut.u_nco.blk_a_q.phantom) begin
      blocks_fired <= blocks_fired + 1;
      if (first_block_tick < 0) first_block_tick <= longint'(tick);
      last_block_tick <= longint'(tick);
      // Block rate within a job, from its first to its last block
      if (!in_span) begin
        span_start <= longint'(tick);
        in_span    <= 1'b1;
      end
      span_blocks <= span_blocks + 1;
      if (u_dut.u_mask.end_here) begin
        in_span     <= 1'b0;
        span_clocks <= span_clocks + longint'(tick) - (in_span ? span_start : longint'(tick)) + 1;
      end
    end
  end

  // Clocks of each job from its first block to the next job's first block, less its samples
  longint job_first_tick;
  longint job_length;
  bit     job_dumped;
  bit     job_open;
  real    over_limit_sum;
  real    over_dump_sum;
  real    over_limit_max;
  real    over_dump_max;
  int     over_limit_count;
  int     over_dump_count;
  longint data_clocks;
  longint data_blocks;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_open         <= 1'b0;
      over_limit_sum   <= 0.0;
      over_dump_sum    <= 0.0;
      over_limit_max   <= 0.0;
      over_dump_max    <= 0.0;
      over_limit_count <= 0;
      over_dump_count  <= 0;
      data_clocks      <= 0;
      data_blocks      <= 0;
    end else begin
      // Block rate while the active job has samples buffered and the code engine is ready,
      // leaving out the clock that ends the job
      if (u_dut.u_nco.word_own && u_dut.u_nco.state_q == 3'd3 && cs_rsp.ready &&
          !(u_dut.u_mask.fire && u_dut.u_mask.end_here)) begin
        data_clocks <= data_clocks + 1;
        if (u_dut.u_nco.issue) data_blocks <= data_blocks + 1;
      end
      if (u_dut.u_mask.fire && u_dut.u_nco.blk_a_q.first) begin
        if (job_open) begin
          real over;
          over = real'(longint'(tick) - job_first_tick) - real'(job_length) / 16.0;
          if (job_dumped) begin
            over_dump_sum   <= over_dump_sum + over;
            over_dump_count <= over_dump_count + 1;
            if (over > over_dump_max) over_dump_max <= over;
          end else begin
            over_limit_sum   <= over_limit_sum + over;
            over_limit_count <= over_limit_count + 1;
            if (over > over_limit_max) over_limit_max <= over;
          end
        end
        job_first_tick <= longint'(tick);
        job_open       <= 1'b1;
      end
      if (u_dut.u_mask.end_valid_o) begin
        job_length <= longint'(u_dut.u_mask.end_d.end_sample) - longint'(u_dut.u_nco.act_q.start);
        job_dumped <= u_dut.u_mask.end_d.dump;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && u_dut.u_mask.end_valid_o) begin
      job_samples <= job_samples + longint'(u_dut.u_mask.end_d.end_sample) -
          longint'(u_dut.u_nco.act_q.start);
      jobs_done <= jobs_done + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Signal generation: BPSK or CBOC channels in Gaussian noise, 2-bit samples
  // ---------------------------------------------------------------------------
  function automatic real gauss();
    real u1;
    real u2;
    u1 = (real'($urandom_range(32'hFFFF_FFFE)) + 1.0) / 4294967296.0;
    u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  // Sign of a sine-phased subcarrier with n half periods per chip
  function automatic real subcarrier(real chip_phase, int halves);
    real frac;
    frac = chip_phase - $floor(chip_phase);
    return ($rtoi($floor(frac * halves)) % 2) ? -1.0 : 1.0;
  endfunction

  function automatic int lead_of(int ch);
    int early;
    int very;
    early = int'(chans[ch].words[5][15:0]);
    very  = int'(chans[ch].words[5][31:16]);
    return (early > very) ? early : very;
  endfunction

  task automatic generate_band(int band, longint length, real noise_sigma, real amplitude,
                               real offset_hz);
    samples[band]     = new[length];
    blanks[band]      = new[length / 4 + 1];
    band_length[band] = length;
    for (longint s = 0; s < length; s++) begin
      real x_i;
      real x_q;
      x_i = noise_sigma * gauss();
      x_q = noise_sigma * gauss();
      for (int ch = 0; ch < num_channels; ch++) begin
        if (chans[ch].band == band) begin
          real chip_phase;
          real carrier;
          real value;
          real rate;
          longint chip;
          rate = real'(chans[ch].words[3]) / 4294967296.0;
          // The signal leads the replica's prompt by a tenth of a chip
          chip_phase = real'(chans[ch].words[4]) / 4294967296.0 + 0.1 +
              real'(lead_of(ch)) / 65536.0 + real'(s - (16 * ch + 5)) * rate;
          chip = longint'($floor(chip_phase));
          if (streams[ch][1] != null && (chans[ch].words[0][2:0] == 3'd3)) begin
            // E1: data in phase, pilot in antiphase, P and Q as in the CBOC composition
            real p;
            real q;
            p = $sqrt(10.0 / 11.0);
            q = $sqrt(1.0 / 11.0);
            value = (streams[ch][0].value(chip) * (p * subcarrier(chip_phase, 2) + q * subcarrier(
                                                   chip_phase, 12)) - streams[ch][1].value(chip) *
                     (p * subcarrier(chip_phase, 2) - q * subcarrier(chip_phase, 12))) / $sqrt(2.0);
          end else begin
            value = (streams[ch][0].value(chip) + streams[ch][1].value(chip)) / $sqrt(2.0);
          end
          carrier = 2.0 * PI * (real'(signed'(chans[ch].words[1])) / 4294967296.0 +
                    offset_hz / 24.552e6) * real'(s) + 0.3;
          x_i += amplitude * value * $cos(carrier);
          x_q += amplitude * value * $sin(carrier);
        end
      end
      samples[band][s] = {
        x_i < 0.0, (x_i > 1.0) || (x_i < -1.0), x_q < 0.0, (x_q > 1.0) || (x_q < -1.0)
      };
    end
  endtask

  // ---------------------------------------------------------------------------
  // Channel set-up
  // ---------------------------------------------------------------------------
  task automatic setup_channel(int ch, int band, int pilot_mod, int data_mod, int period,
                               int sec_length, int dump_periods, bit sec_align,
                               int unsigned code_rate, int unsigned code_phase,
                               int unsigned carr_rate, int early, int very);
    foreach (chans[ch].words[w]) chans[ch].words[w] = 0;
    chans[ch].busy = 1'b0;
    chans[ch].epoch = 0;
    chans[ch].jobs = 0;
    chans[ch].started_epoch = -1;
    chans[ch].stopped = 1'b0;
    chans[ch].band = band;
    chans[ch].epoch_start = 1'b1;
    chans[ch].next_start = 16 * ch + 5;
    chans[ch].words[0]   = 32'(pilot_mod) | (32'(data_mod) << 4) | (32'd1 << 8) |
        (32'd0 << 10) | (32'd1 << 12) | (32'(sec_align) << 16);
    chans[ch].words[1] = carr_rate;
    chans[ch].words[2] = 32'h4000_0000 + 32'(ch) * 32'h0123_4567;
    chans[ch].words[3] = code_rate;
    chans[ch].words[4] = code_phase;
    chans[ch].words[5] = 32'(early) | (32'(very) << 16);
    chans[ch].words[6] = 32'(dump_periods);
    chans[ch].words[7] = 32'h5A5A5 + 32'(ch);
    // Stand-in convention: word 8 names the channel, words 16.. give period and secondary length
    chans[ch].words[8] = 32'(ch);
    for (int g = 0; g < 2; g++) begin
      chans[ch].words[16+12*g] = 32'd2 | (32'(sec_length) << 8);
      chans[ch].words[16+12*g+1] = 32'(period);
      streams[ch][g] = new(period, sec_length, seed ^ (32'(ch) * 32'h9E37_79B9) ^ 32'(g));
    end
    for (int g = 2; g < 4; g++) begin
      streams[ch][g] = new(period, 0, 32'(g));
      streams[ch][g].enabled = 1'b0;
    end
    models[ch] = new(chans[ch].words, streams[ch], band);
    for (int b = 0; b < 5; b++) chans[ch].lane_beats[b] = 256'h0;
  endtask

  // Generator g of a channel as a shift-register pair, in the code unit's word layout
  task automatic lfsr_generator(int ch, int g, int period, int sec_chips, int unsigned taps_a,
                                int unsigned start_a, int unsigned taps_b, int unsigned start_b,
                                int restart_a);
    bit [127:0] sec_bits;
    int         base;
    base = 16 + 12 * g;
    for (int w = 0; w < 4; w++) sec_bits[32*w+:32] = $urandom;
    chans[ch].words[base]   = 32'd1 | (32'(sec_chips) << 8);
    chans[ch].words[base+1] = 32'(period);
    chans[ch].words[base+2] = taps_a;
    chans[ch].words[base+3] = start_a;
    chans[ch].words[base+4] = taps_b;
    chans[ch].words[base+5] = start_b;
    chans[ch].words[base+6] = 32'(restart_a);
    chans[ch].words[base+7] = 32'd0;
    for (int w = 0; w < 4; w++) chans[ch].words[base+8+w] = sec_bits[32*w+:32];
    streams[ch][g] = new(period, 0, 0);
    streams[ch][g].load_lfsr(taps_a, start_a, taps_b, start_b, restart_a, 0, sec_chips, sec_bits);
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned rate_l1;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "bpsk";
    seed = seed_from_plusargs({"lane_", scenario});
    void'($urandom(seed));
    checks          = 0;
    errors          = 0;
    dumps_seen      = 0;
    wbs_seen        = 0;
    saturated_dumps = 0;
    meas_dumps      = 0;
    overrun_dumps   = 0;
    foreach (chan_dumps[ch]) chan_dumps[ch] = 0;
    job_samples        = 0;
    jobs_done          = 0;
    overrun_word       = -1;
    overrun_band       = -1;
    dump_stall_percent = 20;
    wb_stall_percent   = 0;
    gap_percent        = 0;
    late_chan          = -1;
    job                = '0;
    beat               = '0;
    meas_epoch         = '0;
    rst_n              = 1'b0;

    // 1.023 Mchip/s at 24.552 Msps
    rate_l1            = 32'd178956971;

    case (scenario)
      "cboc": begin
        // E1 pilot and data, 4,092-chip codes, 25-chip secondary, dumps every code period
        num_channels = 2;
        run_samples  = 300_000;
        setup_channel(0, 0, 3, 2, 4092, 25, 1, 1'b0, rate_l1, 32'h2000_0000, 32'h0100_0000, 4096,
                      16384);
        setup_channel(1, 0, 3, 2, 4092, 25, 1, 1'b0, rate_l1 + 32'd500, 32'h0, 32'hFE00_0000, 8192,
                      12000);
        generate_band(0, run_samples, 2.0, 0.9, 0.0);
      end
      "masks": begin
        // Short codes: wrap, secondary edge and dump boundary all land on varied block samples
        num_channels     = 3;
        run_samples      = 120_000;
        wb_stall_percent = 30;
        gap_percent      = 20;
        setup_channel(0, 0, 0, 0, 64, 4, 3, 1'b1, 32'h7A3D_70A3, 32'h0, 32'h0200_0000, 8192, 16384);
        setup_channel(1, 0, 1, 1, 128, 5, 2, 1'b1, 32'h3C5A_1234, 32'h8000_0000, 32'h0, 2000,
                      30000);
        setup_channel(2, 1, 0, 1, 96, 3, 4, 1'b0, 32'h6543_2100, 32'h1111_0000, 32'hF000_0000, 0,
                      40000);
        generate_band(0, run_samples, 2.0, 1.0, 0.0);
        generate_band(1, run_samples, 2.0, 1.0, 0.0);
      end
      "commands": begin
        // Forward and backward jumps, rate and phase commands, slews and a stop
        num_channels = 2;
        run_samples  = 260_000;
        setup_channel(0, 0, 3, 2, 1023, 4, 1, 1'b0, rate_l1, 32'h3000_0000, 32'h0100_0000, 4096,
                      12288);
        setup_channel(1, 1, 1, 0, 1023, 0, 1, 1'b0, rate_l1 + 32'd3000, 32'hC000_0000,
                      32'hFF00_0000, 8192, 16384);
        commands[0][1] = '{valid: 1, jump: 1, jump_sixteenths: 40, default: 0};
        commands[0][2] = '{valid: 1, jump: 1, jump_sixteenths: -56, default: 0};
        commands[0][3] = '{
            valid: 1,
            set_carr_rate: 1,
            set_code_rate: 1,
            set_carr_phase: 1,
            carr_rate: 32'h0123_4567,
            code_rate: rate_l1 + 32'd7000,
            carr_phase: 32'h8765_4321,
            default: 0
        };
        commands[0][4] = '{
            valid: 1,
            slew: 1,
            slew_samples: 30000,
            jump: 1,
            jump_sixteenths: -128,
            default: 0
        };
        commands[0][6] = '{valid: 1, jump: 1, jump_sixteenths: 128, default: 0};
        commands[1][1] = '{valid: 1, jump: 1, jump_sixteenths: -128, default: 0};
        commands[1][2] = '{
            valid: 1,
            slew: 1,
            slew_samples: 20000,
            jump: 1,
            jump_sixteenths: 77,
            default: 0
        };
        commands[1][5] = '{valid: 1, stop: 1, default: 0};
        generate_band(0, run_samples, 2.0, 0.9, 0.0);
        generate_band(1, run_samples, 2.0, 0.9, 0.0);
        // A measurement that falls inside the slew of channel 0 and one held by a code hold
        meas_epoch.valid     = 1'b1;
        meas_epoch.seq       = 16'd21;
        meas_epoch.sample[0] = SIDX_W'(110_000);
        meas_epoch.sample[1] = SIDX_W'(24_600);
        for (int ch = 0; ch < num_channels; ch++) begin
          models[ch].meas_enable = 1'b1;
          models[ch].meas_sample = longint'(meas_epoch.sample[chans[ch].band]);
          models[ch].meas_seq    = 21;
        end
      end
      "altboc": begin
        // Eight-phase AltBOC on pilot and data taps over four generators, E5 rates
        num_channels = 2;
        run_samples  = 160_000;
        for (int ch = 0; ch < 2; ch++) begin
          setup_channel(ch, ch, 4, 4, 10230, 100, 1, 1'b0, 32'd894784853 + 32'(ch) * 32'd4000,
                        32'h5000_0000 * 32'(ch), 32'h5000_0000 + 32'(ch) * 32'h0010_0000, 2048,
                        6144);
          for (int g = 2; g < 4; g++) begin
            chans[ch].words[16+12*g] = 32'd1 | (32'((g == 2) ? 4 : 100) << 8);
            chans[ch].words[16+12*g+1] = 32'd10230;
            streams[ch][g] = new(10230, (g == 2) ? 4 : 100, seed ^ 32'(7 * ch + g));
          end
          chans[ch].words[0][13:12] = 2'd0;
          models[ch] = new(chans[ch].words, streams[ch], ch);
        end
        // The E5 samples carry plain noise, which is enough for a bit-exact comparison
        generate_band(0, run_samples, 2.0, 0.0, 0.0);
        generate_band(1, run_samples, 2.0, 0.0, 0.0);
      end
      "rate": begin
        // Six channels on two bands at L1 rates and 1 ms dumps, no dump backpressure
        num_channels       = 6;
        run_samples        = 200_000;
        dump_stall_percent = 0;
        for (int ch = 0; ch < 6; ch++) begin
          setup_channel(ch, ch % 2, 0, 0, 1023, 20, 1, 1'b0, rate_l1 + 32'(ch) * 32'd700,
                        32'h1357_9BDF * 32'(ch + 1), 32'h0040_0000 * 32'(ch + 1), 4096, 8192);
        end
        generate_band(0, run_samples, 2.0, 0.7, 0.0);
        generate_band(1, run_samples, 2.0, 0.7, 0.0);
      end
      "reset": begin
        // Two channels, reset in mid-traffic, then both run again from fresh contexts
        num_channels = 2;
        run_samples  = 80_000;
        for (int ch = 0; ch < 2; ch++) begin
          setup_channel(ch, ch, 0, 0, 1023, 0, 1, 1'b0, 32'd178956971, 32'h0, 32'h0, 8192, 16384);
        end
        generate_band(0, run_samples, 2.0, 0.9, 0.0);
        generate_band(1, run_samples, 2.0, 0.9, 0.0);
      end
      "engine": begin
        // The code unit's engine: C/A-like pairs, an L2C CM/CL pair and E5 AltBOC
        num_channels = 3;
        run_samples  = 240_000;
        setup_channel(0, 0, 0, 0, 1023, 0, 1, 1'b0, rate_l1, 32'h3000_0000, 32'h0050_0000, 8192,
                      16384);
        setup_channel(1, 1, 0, 0, 10230, 0, 1, 1'b0, rate_l1 + 32'd300, 32'h0, 32'hFFA0_0000, 8192,
                      16384);
        setup_channel(2, 0, 4, 4, 10230, 20, 1, 1'b0, 32'd894784853, 32'h8000_0000, 32'h0020_0000,
                      2048, 6144);
        lfsr_generator(0, 0, 1023, 0, 32'h204, 32'h3FF, 32'h3A6, 32'h03C, 0);
        lfsr_generator(0, 1, 1023, 0, 32'h204, 32'h3FF, 32'h3A6, 32'h0A5, 0);
        // CM on generator 0 and CL on generator 1, one 27-stage register each
        lfsr_generator(1, 0, 10230, 0, 32'h494_0009, 32'h12_3456, 32'h0, 32'h0, 0);
        lfsr_generator(1, 1, 767250, 0, 32'h494_0009, 32'h65_4321, 32'h0, 32'h0, 0);
        chans[1].words[16] |= 32'h8000_0000;
        chans[1].words[0][13:12]  = 2'd0;
        streams[1][0].slot        = 0;
        streams[1][1].slot        = 1;
        streams[1][0].lane_period = 2 * 10230;
        streams[1][1].lane_period = 2 * 767250;
        for (int g = 0; g < 4; g++) begin
          lfsr_generator(2, g, 10230, (g == 0) ? 20 : ((g == 2) ? 4 : 100), 32'h2A35 + 32'(g),
                         32'h1FFF - 32'(g), 32'h3111 + 32'(64 * g), 32'h0F0F + 32'(g), 0);
        end
        chans[2].words[0][13:12] = 2'd0;
        for (int ch = 0; ch < 3; ch++) models[ch] = new(chans[ch].words, streams[ch], ch % 2);
        // The L2C channel needs one 20 ms CM period before its first dump, and band 0 runs
        // longer so that the lane always has a second channel to switch to
        generate_band(0, 560_000, 2.0, 0.0, 0.0);
        generate_band(1, 520_000, 2.0, 0.0, 0.0);
      end
      "overrun": begin
        // A ring word answered with overrun stops its channel with a last dump
        num_channels = 2;
        run_samples  = 100_000;
        setup_channel(0, 0, 0, 0, 1023, 0, 1, 1'b0, rate_l1, 32'h0, 32'h0, 8192, 16384);
        setup_channel(1, 1, 0, 0, 1023, 0, 1, 1'b0, rate_l1, 32'h0, 32'h0, 8192, 16384);
        generate_band(0, run_samples, 2.0, 0.9, 0.0);
        generate_band(1, run_samples, 2.0, 0.9, 0.0);
        overrun_band = 0;
        overrun_word = 300;
      end
      "saturation": begin
        // A strong unmodulated input against an all-zero code saturates the accumulators
        // Carrier phases 2/16 and 6/16 drive I up and Q down to the limits
        num_channels = 2;
        run_samples  = 520_000;
        for (int ch = 0; ch < 2; ch++) begin
          setup_channel(ch, 0, 0, 0, 1023, 0, 20, 1'b0, rate_l1, 32'h0, 32'h0, 8192, 16384);
          foreach (streams[ch][g]) begin
            foreach (streams[ch][g].primary[i]) streams[ch][g].primary[i] = 1'b0;
          end
          chans[ch].words[2] = (ch == 0) ? 32'h2000_0000 : 32'h6000_0000;
          models[ch] = new(chans[ch].words, streams[ch], 0);
        end
        samples[0]     = new[run_samples];
        blanks[0]      = new[run_samples / 4 + 1];
        band_length[0] = run_samples;
        foreach (samples[0][s]) samples[0][s] = 4'b0101;
      end
      default: begin
        // GPS-like BPSK on two bands, four channels, measurement epoch and blanking
        num_channels = 4;
        run_samples  = 160_000;
        late_chan    = 3;
        setup_channel(0, 0, 0, 0, 1023, 0, 1, 1'b0, rate_l1, 32'h1000_0000, 32'h0080_0000, 8192,
                      16384);
        setup_channel(1, 0, 0, 0, 1023, 0, 2, 1'b0, rate_l1 - 32'd2000, 32'h9000_0000,
                      32'hFF80_0000, 4096, 8192);
        setup_channel(2, 1, 0, 0, 1023, 20, 1, 1'b0, rate_l1 + 32'd1000, 32'h0, 32'h0040_0000, 8192,
                      0);
        setup_channel(3, 1, 0, 0, 1023, 0, 1, 1'b0, rate_l1, 32'h4000_0000, 32'h0, 16384, 32768);
        generate_band(0, run_samples, 2.0, 0.8, 0.0);
        generate_band(1, run_samples, 2.0, 0.8, 0.0);
        for (int j = 1000; j < 1040; j++) blanks[0][j] = 1'b1;
        meas_epoch.valid     = 1'b1;
        meas_epoch.seq       = 16'd7;
        meas_epoch.sample[0] = SIDX_W'(61_234);
        meas_epoch.sample[1] = SIDX_W'(70_001);
        for (int ch = 0; ch < num_channels; ch++) begin
          models[ch].meas_enable = 1'b1;
          models[ch].meas_sample = longint'(meas_epoch.sample[chans[ch].band]);
          models[ch].meas_seq    = 7;
        end
      end
    endcase

    for (int ch = 0; ch < num_channels; ch++) begin
      chans[ch].end_limit = band_length[chans[ch].band];
    end
    for (int b = 0; b < NUM_BANDS; b++) begin
      if (samples[b].size() == 0) begin
        samples[b]     = new[128];
        blanks[b]      = new[33];
        band_length[b] = 0;
      end
    end

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    if (scenario == "reset") begin
      reset_in_traffic();
    end

    scheduler();
    repeat (200) @(posedge clk);

    // Every expected dump and write-back was seen
    for (int ch = 0; ch < num_channels; ch++) begin
      check(models[ch].dumps.size() == 0, $sformatf(
            "ch %0d: %0d expected dumps missing", ch, models[ch].dumps.size()));
      check(models[ch].wbs.size() == 0, $sformatf(
            "ch %0d: %0d expected write-backs missing", ch, models[ch].wbs.size()));
    end
    check(dumps_seen > 0, "at least one dump");
    scenario_coverage();

    // Rates across a reset mix two time bases, so that scenario reports none
    if (scenario != "reset") report_rates();

    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED: %0d checks, %0d dumps, %0d write-backs", checks, dumps_seen, wbs_seen);
    end else begin
      $fatal(1, "TEST FAILED: %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

  // Each scenario must have raised the conditions it exists for
  task automatic scenario_coverage();
    int wrap_positions;
    int dump_positions;
    int sec_positions;
    int triples;
    wrap_positions = 0;
    dump_positions = 0;
    sec_positions  = 0;
    triples        = 0;
    for (int p = 0; p < 16; p++) begin
      int wraps;
      int secs;
      int dumps_here;
      wraps      = 0;
      secs       = 0;
      dumps_here = 0;
      for (int ch = 0; ch < num_channels; ch++) begin
        wraps += models[ch].wrap_at[p];
        secs += models[ch].sec_at[p];
        dumps_here += models[ch].dump_at[p];
      end
      wrap_positions += (wraps > 0);
      sec_positions += (secs > 0);
      dump_positions += (dumps_here > 0);
    end
    for (int ch = 0; ch < num_channels; ch++) triples += models[ch].all_three;
    $display(
        "RESULT lane_%s: mask positions seen, wrap %0d, secondary %0d, dump %0d of 16; %0d blocks with all three",
        scenario, wrap_positions, sec_positions, dump_positions, triples);
    case (scenario)
      "masks": begin
        check(wrap_positions == 16 && sec_positions == 16 && dump_positions == 16,
              "wraps, secondary edges and dumps on every sample position of a block");
        check(triples > 0, "wrap, secondary edge and dump boundary in one block");
      end
      "saturation": check(saturated_dumps >= 2, "both channels saturated");
      "bpsk": check(meas_dumps >= num_channels, "every channel carried a measurement");
      "overrun":
      check(overrun_dumps == 1 && chans[0].stopped && !chans[1].stopped,
            "one overrun dump, its channel stopped and the other running");
      "engine": begin
        for (int ch = 0; ch < 3; ch++) begin
          check(chan_dumps[ch] > 0, $sformatf("dumps of channel %0d", ch));
        end
      end
      "commands": begin
        check(meas_dumps == 2, "a measurement in a slew and one in a code hold");
        check(chans[1].stopped && !chans[0].stopped, "channel 1 stopped by its command");
      end
      default: ;
    endcase
  endtask

  // Reset with jobs, restores, dumps and write-backs in flight, then start again from fresh
  // contexts with a job offered in the first cycle after reset
  task automatic reset_in_traffic();
    int cycles;
    cycles = 3000 + int'($urandom_range(2000));
    fork
      scheduler();
      repeat (cycles) @(posedge clk);
    join_any
    disable fork;
    $display("reset at tick %0d", tick);
    job   <= '0;
    beat  <= '0;
    rst_n <= 1'b0;
    repeat (4) begin
      @(posedge clk);
      check(
          !job_ready && !beat_ready && !dump.valid && !wb.valid && !wb_beat.valid &&
            !cs_req.start && (cs_req.advance == '0),
          "no transfer offered in reset");
      for (int b = 0; b < NUM_BANDS; b++) check(!ring_req[b].valid, "no ring read in reset");
    end
    for (int ch = 0; ch < num_channels; ch++) begin
      setup_channel(ch, ch % 2, 0, 0, 1023, 0, 1, 1'b0, 32'd178956971 + 32'(ch) * 32'd900,
                    32'h2222_0000 * 32'(ch + 1), 32'h0030_0000, 8192, 16384);
      chans[ch].end_limit = band_length[chans[ch].band];
    end
    rst_n <= 1'b1;
  endtask

  task automatic report_rates();
    real overhead;
    longint clocks;
    clocks   = last_block_tick - first_block_tick + 1;
    overhead = (real'(clocks) - real'(job_samples) / 16.0) / real'(jobs_done);
    $display("RESULT lane_%s: %0d jobs, %0d samples, %0d clocks, %0.3f blocks per clock", scenario,
             jobs_done, job_samples, clocks, real'(blocks_fired) / real'(clocks));
    $display("RESULT lane_%s: samples per clock while a block is buffered %0.2f (target 16)",
             scenario, 16.0 * real'(data_blocks) / real'(data_clocks));
    $display("RESULT lane_%s: samples per clock from first to last block of each job %0.2f",
             scenario, 16.0 * real'(span_blocks) / real'(span_clocks));
    $display("RESULT lane_%s: clocks per job beyond its samples, mean %0.2f (target at most 16)",
             scenario, overhead);
    if (over_limit_count > 0)
      $display(
          "RESULT lane_%s: %0d jobs ending at 2048 samples, mean %0.2f, largest %0.2f",
          scenario,
          over_limit_count,
          over_limit_sum / over_limit_count,
          over_limit_max
      );
    if (over_dump_count > 0)
      $display(
          "RESULT lane_%s: %0d jobs ending at a dump boundary, mean %0.2f, largest %0.2f",
          scenario,
          over_dump_count,
          over_dump_sum / over_dump_count,
          over_dump_max
      );
    if (scenario == "rate") begin
      check(data_clocks > 10000 && data_blocks == data_clocks,
            "one block per clock whenever a block is buffered");
      check(overhead <= 16.0, $sformatf(
            "clocks per job beyond its samples %0.2f, at most 16", overhead));
    end
  endtask

endmodule
