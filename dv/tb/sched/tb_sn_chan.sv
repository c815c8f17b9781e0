// =============================================================================
// tb_sn_chan.sv : channel store and scheduler bench with lane models
// =============================================================================
`include "sn_assert.svh"

module tb_sn_chan;

  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_sched_pkg::*;
  import sn_ctx_pkg::*;
  import sn_chan_model_pkg::*;
  import sn_tb_pkg::*;

  localparam int N = NUM_LANES;
  localparam int C = NUM_CHANNELS;
  localparam int NB = NUM_BANDS;

  // ---------------------------------------------------------------------------
  // Clock, reset and time base
  // ---------------------------------------------------------------------------
  logic            clk;
  logic            rst_n;
  longint unsigned tick;
  longint unsigned watchdog;
  string           test_name;
  int              checks;
  int              failures;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick <= 0;
    end else begin
      tick <= tick + 1;
    end
  end

  always @(posedge clk) begin
    if (tick > watchdog) begin
      $fatal(1, "watchdog: %s still running at tick %0d", test_name, tick);
    end
  end

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      failures++;
      $display("[%0d] CHECK FAILED: %s", tick, what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Rings: the write index of band b steps by 128 in ticks phase(b) + 128 R k
  // ---------------------------------------------------------------------------
  logic [NB-1:0][SIDX_W-1:0] widx;

  function automatic longint unsigned phase(int b);
    return 37 * (b + 1);
  endfunction

  function automatic longint unsigned widx_at(int b, longint unsigned t);
    longint unsigned period;
    period = 128 * rate_div(b);
    if (t < phase(b) + period) return 0;
    return ((t - phase(b)) / period) * 128;
  endfunction

  always_comb begin
    for (int b = 0; b < NB; b++) begin
      widx[b] = SIDX_W'(widx_at(b, tick));
    end
  end

  function automatic longint unsigned job_deadline(int b, longint unsigned s);
    return deadline(phase(b), b, s);
  endfunction

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic             [1:0]           soft_reset;
  logic             [1:0]           soft_reset_idle;
  sn_lock_cfg_t                     lock;
  sn_chan_req_t                     chan_req;
  sn_chan_rsp_t                     chan_rsp;
  sn_job_t          [N-1:0]         job;
  logic             [N-1:0]         job_ready;
  sn_ctx_beat_t     [N-1:0]         restore;
  logic             [N-1:0]         restore_ready;
  sn_wb_t           [N-1:0]         wb;
  logic             [N-1:0]         wb_ready;
  sn_ctx_beat_t     [N-1:0]         wb_beat;
  logic             [N-1:0]         wb_beat_ready;
  sn_ctx_update_req_t               update;
  logic                             update_ready;
  sn_ctx_loop_req_t                 loop_req;
  logic                             loop_ready;
  sn_ctx_loop_rsp_t                 loop_rsp;
  logic             [C-1:0]         busy;
  logic             [C-1:0]         trk_busy;
  logic             [C-1:0]         dma_busy;
  sn_sched_miss_t   [N-1:0]         miss;
  sn_sched_claim_t  [N-1:0]         claim;
  sn_sched_ctl_t                    sched_ctl;
  sn_sched_update_t                 sched_update;
  sn_sched_wb_t                     sched_wb;
  logic             [1:0]           part_stop;
  logic             [C-1:0][GEN_W-1:0] chan_gen;
  logic             [C-1:0]         chan_run;
  logic             [C-1:0]         chan_live;
  sn_events_t       [1:0]           events;
  logic             [N-1:0]         lane_ready;
  logic             [C-1:0]         trk_busy_q;
  logic             [C-1:0]         dma_busy_q;

  sn_ctx u_ctx (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .soft_reset_i     (soft_reset),
      .soft_reset_idle_o(soft_reset_idle),
      .lock_cfg_i       (lock),
      .tick_i           (tick),
      .ring_widx_i      (widx),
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
      .update_i         (update),
      .update_ready_o   (update_ready),
      .loop_req_i       (loop_req),
      .loop_ready_o     (loop_ready),
      .loop_rsp_o       (loop_rsp),
      .busy_i           (busy),
      .trk_busy_i       (trk_busy),
      .dma_busy_i       (dma_busy),
      .miss_i           (miss),
      .sched_ctl_o      (sched_ctl),
      .sched_update_o   (sched_update),
      .sched_wb_o       (sched_wb),
      .part_stop_o      (part_stop),
      .chan_gen_o       (chan_gen),
      .chan_run_o       (chan_run),
      .chan_live_o      (chan_live),
      .events_o         (events)
  );

  for (genvar l = 0; l < N; l++) begin : g_sched
    sn_sched #(
        .LANE(l)
    ) u_sched (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .tick_i      (tick),
        .ring_widx_i (widx),
        .ctl_i       (sched_ctl),
        .update_i    (sched_update),
        .wb_i        (sched_wb),
        .part_stop_i (part_stop),
        .busy_i      (busy),
        .chan_gen_i  (chan_gen),
        .chan_run_i  (chan_run),
        .lane_ready_i(lane_ready[l]),
        .ctx_ready_i (job_ready[l]),
        .job_o       (job[l]),
        .claim_o     (claim[l]),
        .miss_o      (miss[l])
    );
  end

  sn_sched_busy u_busy (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .claim_i     (claim),
      .done_valid_i(sched_wb.valid),
      .done_chan_i (sched_wb.chan),
      .busy_o      (busy)
  );

  // ---------------------------------------------------------------------------
  // Reference bookkeeping
  // ---------------------------------------------------------------------------
  chan_model       m;
  int              inflight_lane[C];
  logic [4:0][CTX_BEAT_W-1:0] expected_ctx[C];
  longint unsigned update_tick[longint unsigned];
  longint unsigned take_tick[longint unsigned];
  int              issue_order[$];
  int              issue_lane[$];
  longint unsigned start_tick[C];
  longint unsigned start_sample[C];
  int              expected_miss[2];
  int              expected_stale[2];
  longint unsigned miss_watch_from;
  int              misses_seen[2];
  longint unsigned last_miss_tick[2];
  bit              closed_loop[C];
  int              interval_of[C];
  longint unsigned rate_of[C];
  int              periods_of[C];
  int              length_of[C];
  sn_ctx_cmd_beat_t last_cmd[C];
  longint unsigned last_cmd_tick[C];
  int              last_cmd_epoch[C];
  bit              last_cmd_epoch_start[C];

  function automatic longint unsigned key(int c, int unsigned e);
    return (longint'(c) << 32) | longint'(e);
  endfunction

  function automatic logic [CTX_BEAT_W-1:0] pattern_beat(int c, int unsigned jobs, int k);
    logic [CTX_BEAT_W-1:0] beat;
    for (int w = 0; w < 8; w++) begin
      beat[32*w+:32] = {8'(c), 16'(jobs + w), 8'(k)};
    end
    return beat;
  endfunction

  // ---------------------------------------------------------------------------
  // Lane models
  // ---------------------------------------------------------------------------
  typedef struct {
    sn_wb_t                     header;
    logic [4:0][CTX_BEAT_W-1:0] beats;
    sn_job_t                    job;
  } wb_item_t;

  int               credits   [N];
  bit               freeze    [N];
  int               backpressure;
  bit               pre_valid [N];
  sn_job_t          pre_job   [N];
  int               pre_count [N];
  bit               pre_done  [N];
  logic [4:0][CTX_BEAT_W-1:0] pre_ctx[N];
  int               pre_interval[N];
  sn_ctx_cmd_beat_t pre_cmd   [N];
  bit               act_valid [N];
  longint unsigned  act_end   [N];
  wb_item_t         act_item  [N];
  bit               act_dump  [N];
  int unsigned      act_epoch [N];
  wb_item_t         wbq       [N][$];
  int               wb_phase  [N];
  int               jobs_run  [C];
  // One entry per lane model, packed onto the ports below
  logic             restore_ready_q[N];
  logic             lane_ready_q   [N];
  sn_wb_t           wb_q           [N];
  sn_ctx_beat_t     wb_beat_q      [N];

  always_comb begin
    for (int l = 0; l < N; l++) begin
      restore_ready[l] = restore_ready_q[l];
      lane_ready[l]    = lane_ready_q[l];
      wb[l]            = wb_q[l];
      wb_beat[l]       = wb_beat_q[l];
    end
  end

  // Dumps handed to the tracking model
  typedef struct {
    int              chan;
    int unsigned     gen;
    int              part;
    int unsigned     epoch;
    longint unsigned due;
  } dump_item_t;

  dump_item_t trk_q[2][$];

  task automatic lane_take(int l, sn_job_t j);
    int c;
    c = int'(j.chan);
    check(inflight_lane[c] == 0, $sformatf("lane %0d job for channel %0d already in flight on lane %0d",
                                          l, c, inflight_lane[c] - 1));
    check(j.deadline == job_deadline(int'(j.band), j.start),
          $sformatf("channel %0d deadline %0d, model %0d", c, j.deadline,
                    job_deadline(int'(j.band), j.start)));
    inflight_lane[c] = l + 1;
    take_tick[key(c, j.epoch)] = tick;
    if (j.epoch_start && (j.epoch >= 2) && closed_loop[c]) begin
      check(update_tick.exists(key(c, j.epoch - 2)) &&
            (update_tick[key(c, j.epoch - 2)] > start_tick[c]) &&
            (update_tick[key(c, j.epoch - 2)] < tick),
            $sformatf("channel %0d epoch %0d started before entry %0d", c, j.epoch, j.epoch - 2));
    end
    issue_order.push_back(c);
    issue_lane.push_back(l);
    pre_valid[l] = 1'b1;
    pre_job[l]   = j;
    pre_count[l] = 0;
    pre_done[l]  = 1'b0;
    if (credits[l] > 0) credits[l]--;
  endtask

  task automatic lane_beat(int l, sn_ctx_beat_t b);
    int c;
    c = int'(pre_job[l].chan);
    if (pre_count[l] < CHAN_CFG_BEATS) begin
      check((b.kind == BEAT_CFG) && (int'(b.index) == pre_count[l]) && !b.last,
            $sformatf("lane %0d restore beat %0d kind %0d index %0d", l, pre_count[l], b.kind, b.index));
      if (pre_count[l] == BENCH_INTERVAL_WORD / 8) begin
        pre_interval[l] = int'(b.data[32*(BENCH_INTERVAL_WORD%8)+:24]);
      end
    end else if (pre_count[l] < CHAN_CFG_BEATS + LANE_CTX_BEATS) begin
      check((b.kind == BEAT_LANE) && (int'(b.index) == pre_count[l] - CHAN_CFG_BEATS) && !b.last,
            $sformatf("lane %0d restore beat %0d kind %0d index %0d", l, pre_count[l], b.kind, b.index));
      pre_ctx[l][pre_count[l]-CHAN_CFG_BEATS] = b.data;
    end else begin
      check((b.kind == BEAT_CMD) && b.last, $sformatf("lane %0d command beat", l));
      pre_cmd[l]  = sn_ctx_cmd_beat_t'(b.data);
      pre_done[l] = 1'b1;
      check(pre_ctx[l] == expected_ctx[c],
            $sformatf("channel %0d restored lane context differs from its last write-back: %h, expected %h",
                      c, pre_ctx[l][0][135:0], expected_ctx[c][0][135:0]));
      last_cmd[c]             = pre_cmd[l];
      last_cmd_tick[c]        = take_tick[key(c, pre_job[l].epoch)];
      last_cmd_epoch[c]       = int'(pre_job[l].epoch);
      last_cmd_epoch_start[c] = pre_job[l].epoch_start;
      if (pre_job[l].epoch_start && (pre_job[l].epoch == 0) && closed_loop[c]) begin
        check(pre_cmd[l].cmd.valid && pre_cmd[l].cmd.set_mode &&
              (pre_cmd[l].cmd.mode == MODE_CLOSED),
              $sformatf("channel %0d closed start without closed mode at epoch 0", c));
      end
      if (pre_job[l].epoch_start) begin
        check(pre_cmd[l].update.valid, $sformatf("channel %0d epoch-start update missing", c));
        if (pre_job[l].epoch < 2) begin
          check(pre_cmd[l].update.is_null,
                $sformatf("channel %0d epoch %0d update not null", c, pre_job[l].epoch));
        end else if (closed_loop[c]) begin
          check(!pre_cmd[l].update.is_null &&
                (pre_cmd[l].update.carr_rate == 32'(key(c, pre_job[l].epoch - 2))),
                $sformatf("channel %0d epoch %0d carries the wrong entry", c, pre_job[l].epoch));
        end
      end else begin
        check(!pre_cmd[l].update.valid && !pre_cmd[l].cmd.valid,
              $sformatf("channel %0d mid-epoch job carries a command or update", c));
      end
    end
    pre_count[l]++;
  endtask

  // Job semantics of the lane model, kept in its own context beat 0
  task automatic lane_activate(int l);
    sn_job_t         j;
    int              c;
    bit              fresh;
    int unsigned     epoch;
    longint unsigned epoch_end;
    longint unsigned job_end;
    wb_item_t        item;
    j         = pre_job[l];
    c         = int'(j.chan);
    fresh     = pre_ctx[l][0][15:0] != 16'hC0DE;
    epoch     = fresh ? 0 : int'(pre_ctx[l][0][55:24]);
    epoch_end = fresh ? j.start + longint'(pre_interval[l]) : longint'(pre_ctx[l][0][103:56]);
    check(j.epoch == epoch, $sformatf("channel %0d job epoch %0d, lane %0d", c, j.epoch, epoch));
    check(j.epoch_start == (j.start + longint'(pre_interval[l]) == epoch_end),
          $sformatf("channel %0d epoch start flag %0d at %0d", c, j.epoch_start, j.start));
    item.job                     = j;
    item.header                  = '0;
    item.header.valid            = 1'b1;
    item.header.chan             = j.chan;
    item.header.gen              = j.gen;
    item.header.lane             = LANE_W'(l);
    jobs_run[c]++;
    if (pre_cmd[l].cmd.valid && pre_cmd[l].cmd.stop) begin
      item.header.stopped          = 1'b1;
      item.header.next_start       = j.start;
      item.header.next_epoch_start = j.epoch_start;
      item.header.next_epoch       = j.epoch;
      act_end[l]                   = tick + 4;
      act_dump[l]                  = 1'b0;
    end else begin
      job_end = (j.start + JOB_MAX_SAMPLES < epoch_end) ? j.start + JOB_MAX_SAMPLES : epoch_end;
      act_dump[l]  = job_end == epoch_end;
      act_epoch[l] = epoch;
      act_end[l]   = tick + (job_end - j.start + 15) / 16 + 16;
      item.header.next_start       = job_end;
      item.header.next_epoch_start = act_dump[l];
      item.header.next_epoch       = act_dump[l] ? epoch + 1 : epoch;
      if (act_dump[l]) begin
        epoch     = epoch + 1;
        epoch_end = epoch_end + longint'(pre_interval[l]);
      end
    end
    item.beats[0]          = '0;
    item.beats[0][15:0]    = 16'hC0DE;
    item.beats[0][23:16]   = 8'(c);
    item.beats[0][55:24]   = epoch;
    item.beats[0][103:56]  = epoch_end;
    item.beats[0][135:104] = jobs_run[c];
    for (int k = 1; k < LANE_CTX_BEATS; k++) begin
      item.beats[k] = pattern_beat(c, jobs_run[c], k);
    end
    act_item[l]  = item;
    act_valid[l] = 1'b1;
    pre_valid[l] = 1'b0;
  endtask

  task automatic lane_retire(int l);
    wb_item_t item;
    item = act_item[l];
    if (act_dump[l]) begin
      dump_item_t d;
      d.chan  = int'(item.job.chan);
      d.gen   = int'(item.job.gen);
      d.part  = int'(item.job.part);
      d.epoch = act_epoch[l];
      d.due   = tick + trk_latency;
      trk_q[d.part].push_back(d);
      trk_count[d.chan]++;
    end
    wbq[l].push_back(item);
    act_valid[l] = 1'b0;
  endtask

  // Header taken by the store: stale when the generation moved since the decision. A header
  // taken while a host write that moves the generation is open is settled by its effect cycle.
  int              gen_op_chan;
  wb_item_t        deferred_item[$];
  longint unsigned deferred_tick[$];
  int              deferred_update_part[$];
  int unsigned     deferred_update_gen[$];
  longint unsigned deferred_update_tick[$];

  task automatic lane_header_taken(int l, wb_item_t item);
    int c;
    c = int'(item.job.chan);
    if (c == gen_op_chan) begin
      deferred_item.push_back(item);
      deferred_tick.push_back(tick);
    end else begin
      header_settled(item, item.job.gen == m.gen[c]);
    end
  endtask

  task automatic header_settled(wb_item_t item, bit current);
    int c;
    c = int'(item.job.chan);
    if (current) begin
      expected_ctx[c] = item.beats;
      if (tick > item.job.deadline) begin
        expected_miss[int'(item.job.part)]++;
      end
    end else if (!soft_reset[int'(item.job.part)]) begin
      expected_stale[int'(item.job.part)]++;
    end
  endtask

  for (genvar l = 0; l < N; l++) begin : g_lane
    always @(posedge clk) begin
      if (rst_n) begin
        if (job[l].valid) begin
          check(lane_ready[l], $sformatf("lane %0d job while not ready", l));
          lane_take(l, job[l]);
        end
        if (restore[l].valid && restore_ready_q[l]) begin
          lane_beat(l, restore[l]);
        end
        if (act_valid[l] && !freeze[l] && (tick >= act_end[l])) begin
          lane_retire(l);
        end
        if (!act_valid[l] && pre_valid[l] && pre_done[l]) begin
          lane_activate(l);
        end

        // Write-back header and beats
        if (wb_q[l].valid && wb_ready[l]) begin
          lane_header_taken(l, wbq[l][0]);
          wb_phase[l] = 1;
        end else if (wb_beat_q[l].valid && wb_beat_ready[l]) begin
          wb_phase[l]++;
          if (wb_phase[l] > LANE_CTX_BEATS) begin
            void'(wbq[l].pop_front());
            wb_phase[l] = 0;
          end
        end
        wb_q[l]      <= '0;
        wb_beat_q[l] <= '0;
        if (wbq[l].size() != 0) begin
          if (wb_phase[l] == 0) begin
            wb_q[l] <= wbq[l][0].header;
          end else begin
            wb_beat_q[l].valid <= 1'b1;
            wb_beat_q[l].kind  <= BEAT_LANE;
            wb_beat_q[l].index <= 4'(wb_phase[l] - 1);
            wb_beat_q[l].last  <= wb_phase[l] == LANE_CTX_BEATS;
            wb_beat_q[l].data  <= wbq[l][0].beats[wb_phase[l]-1];
          end
        end
        restore_ready_q[l] <= ($urandom_range(99) >= backpressure);
        lane_ready_q[l]    <= (credits[l] != 0) && !pre_valid[l];
      end else begin
        wb_q[l]            <= '0;
        wb_beat_q[l]       <= '0;
        restore_ready_q[l] <= 1'b0;
        lane_ready_q[l]    <= 1'b0;
      end
    end
  end

  // Write-backs done: the channel is no longer in flight
  always @(posedge clk) begin
    if (rst_n && sched_wb.valid) begin
      check(inflight_lane[int'(sched_wb.chan)] != 0,
            $sformatf("write-back done for channel %0d with nothing in flight", sched_wb.chan));
      inflight_lane[int'(sched_wb.chan)] = 0;
    end
    if (rst_n && (tick >= miss_watch_from)) begin
      for (int p = 0; p < 2; p++) begin
        if (events[p].deadline_miss) begin
          misses_seen[p]++;
          last_miss_tick[p] = tick;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tracking and DMA models
  // ---------------------------------------------------------------------------
  longint unsigned trk_latency;
  longint unsigned dma_latency;
  longint unsigned trk_hold_until[2];
  int              trk_count[C];
  int              dma_count[C];
  longint unsigned dma_due[$];
  int              dma_chan[$];
  int              trk_turn;
  sn_ctx_update_req_t update_q;
  int              update_part;

  assign update = update_q;

  assign trk_busy = trk_busy_q;
  assign dma_busy = dma_busy_q;

  always @(posedge clk) begin
    logic [C-1:0] trk_now;
    logic [C-1:0] dma_now;
    for (int c = 0; c < C; c++) begin
      trk_now[c] = trk_count[c] != 0;
      dma_now[c] = dma_count[c] != 0;
    end
    trk_busy_q <= trk_now;
    dma_busy_q <= dma_now;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      update_q <= '0;
    end else begin
      if (update_q.valid && update_ready) begin
        dump_item_t d;
        d = trk_q[update_part].pop_front();
        update_tick[key(d.chan, d.epoch)] = tick;
        if (d.chan == gen_op_chan) begin
          deferred_update_part.push_back(d.part);
          deferred_update_gen.push_back(d.gen);
          deferred_update_tick.push_back(tick);
        end else if ((d.gen != int'(m.gen[d.chan])) && !soft_reset[d.part]) begin
          expected_stale[d.part]++;
        end
        trk_count[d.chan]--;
        dma_count[d.chan]++;
        dma_due.push_back(tick + dma_latency);
        dma_chan.push_back(d.chan);
        update_q <= '0;
      end else if (!update_q.valid) begin
        for (int k = 0; k < 2; k++) begin
          int p;
          p = (trk_turn + k) % 2;
          if (!update_q.valid && (trk_q[p].size() != 0) && (trk_q[p][0].due <= tick) &&
              (trk_hold_until[p] <= tick)) begin
            dump_item_t d;
            sn_ctx_update_req_t u;
            d                    = trk_q[p][0];
            u                    = '0;
            u.valid              = 1'b1;
            u.part               = sn_part_e'(p);
            u.chan               = CHAN_W'(d.chan);
            u.update.valid       = 1'b1;
            u.update.is_null     = !closed_loop[d.chan];
            u.update.epoch       = d.epoch;
            u.update.gen         = GEN_W'(d.gen);
            u.update.carr_rate   = 32'(key(d.chan, d.epoch));
            u.update.code_rate   = 32'(d.epoch);
            update_q            <= u;
            update_part          = p;
            trk_turn             = (p + 1) % 2;
            break;
          end
        end
      end
      while ((dma_due.size() != 0) && (dma_due[0] <= tick)) begin
        void'(dma_due.pop_front());
        dma_count[dma_chan.pop_front()]--;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Host bus functional model
  // ---------------------------------------------------------------------------
  longint unsigned last_accept;
  longint unsigned last_effect;

  task automatic access(input int p, input int c, input int addr, input bit write,
                        input logic [31:0] data, output bit error, output logic [31:0] rdata);
    chan_req       <= '0;
    chan_req.valid <= 1'b1;
    chan_req.write <= write;
    chan_req.part  <= sn_part_e'(p);
    chan_req.chan  <= CHAN_W'(c);
    chan_req.addr  <= CHAN_REG_W'(addr);
    chan_req.wdata <= data;
    do @(posedge clk); while (!chan_rsp.ready);
    last_accept = tick;
    chan_req.valid <= 1'b0;
    do @(posedge clk); while (!chan_rsp.valid);
    last_effect = tick - 1;
    error = chan_rsp.error;
    rdata = chan_rsp.rdata;
  endtask

  function automatic logic [31:0] result_word(result_e r, int addr);
    return {13'd0, 3'd0, 8'(addr), 4'd0, 4'(r)};
  endfunction

  task automatic read(input int p, input int c, input int addr, output logic [31:0] rdata);
    bit error;
    access(p, c, addr, 1'b0, '0, error, rdata);
    check(!error, $sformatf("read of word 0x%02x of channel %0d answered an error", addr, c));
  endtask

  // Write and compare the response and RESULT with the model's result
  task automatic write_expect(input int p, input int c, input int addr, input logic [31:0] data,
                              input result_e expected, input string what);
    bit          error;
    logic [31:0] rdata;
    int unsigned gen_before;
    gen_before = ((expected == R_OK) && ((addr == W_ALLOC) || (addr == W_FREE))) ?
        (m.gen[c] + 255) % 256 : m.gen[c];
    if ((addr == W_ALLOC) || (addr == W_FREE)) gen_op_chan = c;
    access(p, c, addr, 1'b1, data, error, rdata);
    gen_op_chan = -1;

    // Items taken before the effect cycle saw the generation from before the write
    while (deferred_item.size() != 0) begin
      wb_item_t item;
      longint unsigned t;
      item = deferred_item.pop_front();
      t    = deferred_tick.pop_front();
      header_settled(item, int'(item.job.gen) == int'((t <= last_effect) ? gen_before : m.gen[c]));
    end
    while (deferred_update_gen.size() != 0) begin
      int unsigned g;
      int          dp;
      longint unsigned t;
      g  = deferred_update_gen.pop_front();
      dp = deferred_update_part.pop_front();
      t  = deferred_update_tick.pop_front();
      if (g != ((t <= last_effect) ? gen_before : m.gen[c])) expected_stale[dp]++;
    end
    check(error == (expected != R_OK),
          $sformatf("%s: channel %0d word 0x%02x response %0d, model result %s", what, c, addr,
                    error, expected.name()));
    if (expected != R_OWNER) begin
      read(p, c, W_RESULT, rdata);
      check(rdata[15:0] == result_word(expected, addr)[15:0],
            $sformatf("%s: channel %0d RESULT 0x%08x, model %s", what, c, rdata, expected.name()));
    end
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_until(longint unsigned t);
    while (tick < t) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Channel helpers
  // ---------------------------------------------------------------------------
  function automatic int default_part(int c);
    return (c < C / 2) ? 0 : 1;
  endfunction

  function automatic int part_of(int c);
    return int'(m.owner[c]);
  endfunction

  // Lock page changes are made at the falling edge, away from the sampling edge
  task automatic set_lock_default();
    for (int c = 0; c < C; c++) begin
      lock.chan_assigned[c] = 1'b1;
      lock.chan_owner[c]    = 1'(default_part(c));
      m.reassign(c, 1'b1, 1'(default_part(c)));
    end
  endtask

  task automatic set_lane(int l, int owner, int share_a, int share_b);
    @(negedge clk);
    lock.lane_owner[l]   = 2'(owner);
    lock.lane_share_a[l] = LOAD_W'(share_a);
    lock.lane_share_b[l] = LOAD_W'(share_b);
    m.lane_owner[l]      = owner;
    m.share[l][0]        = share_a;
    m.share[l][1]        = share_b;
  endtask

  task automatic alloc(int c, int l, int b, input string what = "alloc");
    result_e r;
    r = m.alloc(part_of(c), c, l, b);
    write_expect(part_of(c), c, W_ALLOC, 32'(l) | (32'(b) << 4), r, what);
  endtask

  // One 1023-chip LFSR period per dump, lasting the requested number of samples
  task automatic configure(int c, int b, int interval = -1);
    result_e r;
    interval_of[c] = (interval < 0) ? samples_per_ms(b) : interval;
    length_of[c]   = 1023;
    periods_of[c]  = 1;
    rate_of[c]     = (longint'(length_of[c]) << 32) / longint'(interval_of[c]);
    r = (m.state[c] == S_STOPPED) ? R_OK : R_STATE;
    write_expect(part_of(c), c, W_CFG + BENCH_INTERVAL_WORD, 32'(interval_of[c]), r, "configure");
    write_expect(part_of(c), c, W_CFG + LW_CODE_RATE, 32'(rate_of[c]), r, "configure");
    write_expect(part_of(c), c, W_CFG + LW_DUMP, 32'(periods_of[c]), r, "configure");
    write_expect(part_of(c), c, W_CFG + 16, 32'h1, r, "configure");
    write_expect(part_of(c), c, W_CFG + 17, 32'(length_of[c]), r, "configure");
  endtask

  // START at sample s, checked against the write index of its effect cycle
  task automatic start(int c, longint unsigned s, bit closed, output result_e r);
    bit          error;
    logic [31:0] rdata;
    int          p;
    p = part_of(c);
    closed_loop[c] = closed;
    write_expect(p, c, W_START_LO, 32'(s), R_OK, "start low word");
    access(p, c, W_START, 1'b1, 32'(s >> 32) | (32'(closed) << 16), error, rdata);
    r = m.start(p, c, s, widx_at(m.band[c], last_effect),
                busy[c] || trk_busy[c] || dma_busy[c] || (inflight_lane[c] != 0),
                interval_ok(periods_of[c], length_of[c], rate_of[c], m.band[c]), 1'b1, 1'b1);
    check(error == (r != R_OK), $sformatf("start of channel %0d at %0d: response %0d, model %s",
                                          c, s, error, r.name()));
    if (r == R_OK) begin
      expected_ctx[c] = '0;
      start_tick[c]   = tick;
      start_sample[c] = s;
    end
  endtask

  task automatic start_soon(int c, bit closed, longint unsigned ahead = 256);
    result_e r;
    start(c, widx_at(m.band[c], tick) + ahead, closed, r);
    check(r == R_OK, $sformatf("start of channel %0d refused with %s", c, r.name()));
  endtask

  task automatic status(int c, output logic [31:0] s);
    read(part_of(c), c, W_STATUS, s);
  endtask

  task automatic wait_drained(int c, longint unsigned limit);
    logic [31:0] s;
    longint unsigned limit_tick;
    limit_tick = tick + limit;
    do begin
      idle(64);
      status(c, s);
    end while (s[2] && (tick < limit_tick));
    check(!s[2], $sformatf("channel %0d still busy after %0d ticks", c, limit));
  endtask

  task automatic counters(int p, int c, output int stale, output int late, output int misses);
    logic [31:0] v;
    read(p, c, W_STALE, v);
    stale = int'(v);
    read(p, c, W_LATE, v);
    late = int'(v);
    read(p, c, W_MISS, v);
    misses = int'(v);
  endtask

  // ---------------------------------------------------------------------------
  // Power-up value of the schedulers' input registers
  // ---------------------------------------------------------------------------
  // The power_up test forces an ALLOC into each scheduler's control register
  // in the middle of reset and releases it while reset is still asserted, so
  // only the register's own reset can clear it before the first cycle.
  logic [N-1:0] power_up_clean;
  logic [N-1:0] power_up_checked;

  for (genvar l = 0; l < N; l++) begin : g_power_up
    initial begin
      sn_sched_ctl_t forced;
      power_up_clean[l]   = 1'b0;
      power_up_checked[l] = 1'b0;
      @(posedge clk);
      if (test_name == "power_up") begin
        forced       = '0;
        forced.valid = 1'b1;
        forced.op    = SCHED_OP_ALLOC;
        forced.lane  = LANE_W'(l);
        forced.slot  = '0;
        forced.chan  = CHAN_W'(l);
        forced.band  = '0;
        #1 force g_sched[l].u_sched.ctl_q = forced;
        @(posedge clk);
        #1 release g_sched[l].u_sched.ctl_q;
      end
      wait (rst_n === 1'b1);
      repeat (8) @(posedge clk);
      power_up_clean[l]   = g_sched[l].u_sched.valid_q == '0;
      power_up_checked[l] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  `include "tb_sn_chan_tests.svh"

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    seed = seed_from_plusargs("chan_default");
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "none";
    watchdog        = 64'd2_000_000;
    m               = new();
    checks          = 0;
    failures        = 0;
    backpressure    = 0;
    trk_latency     = 20000;
    dma_latency     = 2000;
    miss_watch_from = '1;
    for (int l = 0; l < N; l++) begin
      credits[l]   = -1;
      freeze[l]    = 1'b0;
      pre_valid[l] = 1'b0;
      act_valid[l] = 1'b0;
      wb_phase[l]  = 0;
    end
    for (int c = 0; c < C; c++) begin
      inflight_lane[c] = 0;
      expected_ctx[c]  = '0;
      trk_count[c]     = 0;
      dma_count[c]     = 0;
      jobs_run[c]      = 0;
      closed_loop[c]   = 1'b0;
      interval_of[c]   = 0;
    end
    trk_hold_until = '{0, 0};
    expected_miss  = '{0, 0};
    expected_stale = '{0, 0};
    misses_seen    = '{0, 0};
    trk_turn       = 0;
    gen_op_chan    = -1;
    soft_reset     = '0;
    lock           = '0;
    chan_req       = '0;
    loop_req       = '0;
    for (int l = 0; l < N; l++) set_lane(l, 3, 0, 0);
    set_lock_default();

    rst_n = 1'b0;
    idle(4);
    #1 rst_n = 1'b1;
    idle(4);

    // Every band's tick base is set once its write index has moved
    wait_until(phase(NB - 1) + 128 * 4 + 8);
    run_test(test_name);

    if ((failures == 0) && (checks > 0)) begin
      $display("TEST PASSED %s: %0d checks", test_name, checks);
      $finish;
    end else begin
      $fatal(1, "TEST FAILED %s: %0d of %0d checks failed", test_name, failures, checks);
    end
  end

endmodule
