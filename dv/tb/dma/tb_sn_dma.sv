// =============================================================================
// tb_sn_dma.sv : record rings, reads and capture under stress
// =============================================================================
`timescale 1ns / 1ps

module tb_sn_dma;

  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_reg_pkg::*;
  import sn_tb_pkg::*;

  localparam int unsigned WATCHDOG_LIMIT = 600000;
  localparam int unsigned PHASE_LIMIT = 150000;
  localparam int unsigned PA = 0;
  localparam int unsigned HALF = NUM_CHANNELS / 2;
  localparam int unsigned PB = 1;

  // Fence bound: bursts in flight, beats per burst and pipeline allowance
  localparam int unsigned FENCE_BURSTS = 8;
  localparam int unsigned FENCE_ALLOWANCE = 64;

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_LIMIT) begin
      $fatal(1, "watchdog: no end after %0d clocks", WATCHDOG_LIMIT);
    end
  end

  // ---------------------------------------------------------------------------
  // Device under test and memory
  // ---------------------------------------------------------------------------
  sn_record_t             [1:0]                         record = '0;
  logic                   [1:0]                         record_ready;
  sn_record_t             [1:0]                         peak = '0;
  logic                   [1:0]                         peak_ready;
  sn_time_mark_t                                        time_mark = '0;
  logic                   [1:0]                         tm_enable = '0;
  sn_acq_rd_req_t                                       rd_req = '0;
  logic                                                 rd_ready;
  sn_acq_rd_rsp_t                                       rd_rsp;
  sn_dma_capture_req_t    [1:0]                         capture_req = '0;
  sn_dma_capture_status_t [1:0]                         capture_status;
  logic                   [NUM_BANDS-1:0][SIDX_W-1:0]    ring_widx;
  sn_ring_rd_req_t        [NUM_BANDS-1:0]               snap_req;
  sn_ring_rd_rsp_t        [NUM_BANDS-1:0]               snap_rsp;
  logic                   [NUM_CHANNELS-1:0][GEN_W-1:0] chan_gen = '0;
  logic                   [NUM_CHANNELS-1:0]            chan_busy;
  sn_lock_cfg_t                                         lock_cfg = '0;
  logic                   [1:0][2:0][31:0]              regulator_setting;
  sn_regulator_t          [1:0][2:0]                    regulator;
  sn_dma_ring_cfg_t       [1:0]                         ring_cfg = '0;
  sn_dma_ring_cfg_t       [1:0]                         peak_cfg = '0;
  sn_dma_ring_cfg_t       [1:0]                         snap_cfg = '0;
  sn_dma_ring_cfg_t       [1:0][2:0]                    ring_cfgs;
  sn_dma_ring_status_t    [1:0][2:0]                    ring_statuses;
  sn_dma_ring_status_t    [1:0]                         ring_status;
  logic                   [1:0][DROP_COUNT_W-1:0]       stale_drops;
  logic                   [1:0]                         soft_reset = '0;
  logic                   [1:0]                         soft_reset_idle;
  sn_events_t             [1:0]                         events;
  sn_axi_req_t                                          mem_req;
  sn_axi_rsp_t                                          mem_rsp;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      ring_cfgs[p][CLASS_DUMP]     = ring_cfg[p];
      ring_cfgs[p][CLASS_PEAK]     = peak_cfg[p];
      ring_cfgs[p][CLASS_SNAPSHOT] = snap_cfg[p];
      ring_status[p]               = ring_statuses[p][CLASS_DUMP];
      for (int k = 0; k < 3; k++) regulator[p][k] = regulator_setting[p][k];
    end
  end

  sn_dma dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .record_i         (record),
      .record_ready_o   (record_ready),
      .peak_i           (peak),
      .peak_ready_o     (peak_ready),
      .time_mark_i      (time_mark),
      .tm_enable_i      (tm_enable),
      .acq_rd_req_i     (rd_req),
      .acq_rd_ready_o   (rd_ready),
      .acq_rd_rsp_o     (rd_rsp),
      .capture_req_i    (capture_req),
      .capture_status_o (capture_status),
      .ring_widx_i      (ring_widx),
      .snap_req_o       (snap_req),
      .snap_rsp_i       (snap_rsp),
      .chan_gen_i       (chan_gen),
      .chan_busy_o      (chan_busy),
      .lock_cfg_i       (lock_cfg),
      .regulator_i      (regulator),
      .ring_cfg_i       (ring_cfgs),
      .ring_status_o    (ring_statuses),
      .stale_drops_o    (stale_drops),
      .soft_reset_i     (soft_reset),
      .soft_reset_idle_o(soft_reset_idle),
      .events_o         (events),
      .mem_req_o        (mem_req),
      .mem_rsp_i        (mem_rsp)
  );

  sn_dma_ring_model rings (
      .clk_i (clk),
      .rst_ni(rst_n),
      .widx_o(ring_widx),
      .req_i (snap_req),
      .rsp_o (snap_rsp)
  );

  sn_dma_mem mem (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (mem_req),
      .rsp_o (mem_rsp)
  );

  clocking cb @(posedge clk);
    default input #1step;
    input record_ready;
    input ring_status;
    input soft_reset;
    input soft_reset_idle;
    input events;
    input mem_req;
    input mem_rsp;
    input chan_busy;
    input rd_ready;
    input rd_rsp;
    input ring_statuses;
    input capture_status;
    input peak_ready;
  endclocking

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  int unsigned checks = 0;
  int unsigned errors = 0;

  function automatic void check(bit ok, string text);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", text);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Channel busy from the clock after a record is taken
  // ---------------------------------------------------------------------------
  // The tracking processor drops its own busy bit when the record is taken,
  // so the engine must show the channel in the next clock unless the
  // generation has moved meanwhile.
  logic [1:0]              taken_q;
  logic [1:0][CHAN_W-1:0]  taken_chan_q;
  logic [1:0][GEN_W-1:0]   taken_gen_q;
  int unsigned             taken_checked;
  int unsigned             taken_total;

  always @(posedge clk) begin
    if (!rst_n) begin
      taken_q <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        if (record[p].valid && record_ready[p]) taken_total++;
        if (taken_q[p] && chan_gen[taken_chan_q[p]] == taken_gen_q[p]) begin
          taken_checked++;
          check(chan_busy[taken_chan_q[p]], $sformatf(
                "cycle %0d: channel %0d not busy in the clock after its record was taken", cycle,
                taken_chan_q[p]));
        end
        taken_q[p]      <= record[p].valid && record_ready[p] && !soft_reset[p] &&
                           record[p].cls == CLASS_DUMP &&
                           record[p].gen == chan_gen[record[p].chan[$clog2(NUM_CHANNELS)-1:0]];
        taken_chan_q[p] <= record[p].chan;
        taken_gen_q[p]  <= record[p].gen;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Record contents
  // ---------------------------------------------------------------------------
  function automatic logic [63:0] mix(int unsigned p, int unsigned seq, int unsigned k);
    logic [63:0] x;
    x = {32'(p * 32'h9E37_79B9 + seq), 32'(seq * 32'h85EB_CA6B + k * 32'hC2B2_AE35)};
    x = x ^ (x >> 29);
    x = x * 64'hBF58_476D_1CE4_E5B9;
    return x ^ (x >> 32);
  endfunction

  function automatic logic [RECORD_W-1:0] dump_data(int unsigned p, int unsigned seq);
    logic [15:0][63:0] beats;
    beats[0] = {32'(seq), 16'hD0D0, 8'(seq % 97), 4'(p), REC_DUMP};
    for (int k = 1; k < 16; k++) beats[k] = mix(p, seq, k);
    return beats;
  endfunction

  // Layout of a time-mark record as the DMA section gives it
  function automatic logic [RECORD_W-1:0] mark_data(int unsigned p, sn_time_mark_t mark);
    logic [15:0][63:0] beats;
    beats    = '0;
    beats[0] = {16'h0, mark.seq, 15'h0, mark.rising, 1'(p), 11'h0, 4'h2};
    beats[1] = mark.tick;
    for (int b = 0; b < NUM_BANDS; b++) beats[2+b] = 64'(mark.sample[b]);
    return beats;
  endfunction

  // ---------------------------------------------------------------------------
  // Producers
  // ---------------------------------------------------------------------------
  int unsigned to_send     [2];
  int unsigned seq_next    [2];
  int unsigned accepted_seq[2] [$];
  int unsigned discarded   [2];
  int unsigned gap_max = 6;
  int          chan_pin    [2];
  int unsigned record_chan [2] [int unsigned];

  for (genvar p = 0; p < 2; p++) begin : g_producer
    initial begin
      int unsigned chan;
      chan_pin[p]  = -1;
      to_send[p]   = 0;
      seq_next[p]  = 1;
      discarded[p] = 0;
      forever begin
        @(cb);
        if (rst_n && to_send[p] > 0) begin
          repeat ($urandom_range(gap_max)) @(cb);
          record[p].valid <= 1'b1;
          record[p].part  <= sn_part_e'(p);
          record[p].cls   <= CLASS_DUMP;
          chan = (chan_pin[p] >= 0) ? chan_pin[p] : (p * HALF + seq_next[p] % (HALF - 4));
          record[p].chan  <= CHAN_W'(chan);
          record[p].gen   <= chan_gen[chan];
          record[p].data  <= dump_data(p, seq_next[p]);
          record_chan[p][seq_next[p]] = chan;
          do @(cb); while (!cb.record_ready[p] && rst_n);
          if (rst_n) begin
            if (cb.soft_reset[p]) begin
              discarded[p]++;
            end else begin
              accepted_seq[p].push_back(seq_next[p]);
            end
            seq_next[p]++;
            if (to_send[p] > 0) to_send[p]--;
          end
          record[p].valid <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Consumers
  // ---------------------------------------------------------------------------
  // Each consumer reads records up to the write index and frees them.
  bit            consumer_on   [2];
  int unsigned   read_index    [2];
  int unsigned   position      [2];
  int unsigned   skipped       [2];
  int unsigned   delivered     [2];
  int unsigned   marks_seen    [2];
  int unsigned   marks_lost    [2];
  sn_time_mark_t marks_expected[2] [$];

  task automatic consume(int p);
    int unsigned limit;
    limit = 0;
    while (read_index[p] != ring_status[p].write_index && limit < 64) begin
      logic [15:0][63:0] beats;
      logic [AXI_ADDR_W-1:0] addr;
      addr = ring_cfg[p].base + AXI_ADDR_W'(read_index[p] * 128);
      for (int k = 0; k < 16; k++) beats[k] = mem.read_beat(addr + AXI_ADDR_W'(8 * k));
      if (beats[0][3:0] == 4'h2) begin
        check(marks_expected[p].size() > 0, $sformatf("partition %0d: unexpected time mark", p));
        if (marks_expected[p].size() > 0) begin
          sn_time_mark_t mark;
          mark = marks_expected[p].pop_front();
          check(beats == mark_data(p, mark), $sformatf(
                "partition %0d: time-mark record %0d differs", p, mark.seq));
          marks_seen[p]++;
        end
      end else begin
        int unsigned seq;
        int          found;
        seq   = beats[0][63:32];
        found = -1;
        for (int i = position[p]; i < accepted_seq[p].size(); i++) begin
          if (accepted_seq[p][i] == seq) begin
            found = i;
            break;
          end
        end
        check(
            found >= 0, $sformatf(
            "partition %0d: record %0d at index %0d out of order or unknown", p, seq, read_index[p]
            ));
        if (found >= 0) begin
          skipped[p] += found - position[p];
          position[p] = found + 1;
          check(beats == dump_data(p, seq), $sformatf(
                "partition %0d: record %0d data differs", p, seq));
          delivered[p]++;
        end
      end
      read_index[p] = (read_index[p] + 1 == ring_cfg[p].size) ? 0 : read_index[p] + 1;
      ring_cfg[p].read_index <= RING_IDX_W'(read_index[p]);
      limit++;
    end
  endtask

  for (genvar p = 0; p < 2; p++) begin : g_consumer
    initial begin
      consumer_on[p] = 1'b1;
      forever begin
        repeat ($urandom_range(20, 120)) @(posedge clk);
        if (consumer_on[p] && rst_n && !soft_reset[p] && ring_status[p].active) begin
          consume(p);
        end
      end
    end
  end

  // Forget everything before a reset of partition p
  task automatic restart_accounting(int p);
    read_index[p] = 0;
    position[p]   = accepted_seq[p].size();
    skipped[p]    = 0;
    marks_lost[p] = 0;
    marks_expected[p].delete();
  endtask

  // ---------------------------------------------------------------------------
  // Write index monitor
  // ---------------------------------------------------------------------------
  // The write index must count exactly the OKAY responses of its ring, in order.
  int unsigned expected_widx[2];
  bit          widx_active  [2];
  bit          expected_halt[2];
  int unsigned full_events  [2];
  int unsigned error_events [2];
  int unsigned aw_count     [2];
  longint      aw_first     [2];
  longint      aw_last      [2];
  int unsigned aw_order     [$];
  logic [3:0]  aw_ids       [$];

  initial begin
    expected_widx = '{0, 0};
    widx_active   = '{0, 0};
    expected_halt = '{0, 0};
    full_events   = '{0, 0};
    error_events  = '{0, 0};
    aw_count      = '{0, 0};
    forever begin
      @(cb);
      if (rst_n) begin
        for (int p = 0; p < 2; p++) begin
          // A ring that starts writes from slot 0
          if (cb.ring_status[p].active && !widx_active[p]) expected_widx[p] = 0;
          widx_active[p] = cb.ring_status[p].active;
          if (cb.ring_status[p].active) begin
            check(cb.ring_status[p].write_index == RING_IDX_W'(expected_widx[p]), $sformatf(
                  "partition %0d: write index %0d, responses say %0d",
                  p,
                  cb.ring_status[p].write_index,
                  expected_widx[p]
                  ));
          end
          if (cb.soft_reset[p]) begin
            expected_widx[p] = 0;
            expected_halt[p] = 1'b0;
          end
          full_events[p] += cb.events[p].dma_ring_full;
          error_events[p] += cb.events[p].dma_error;
        end
        if (cb.mem_rsp.bvalid && cb.mem_req.bready && cb.mem_rsp.bid[2:1] == CLASS_DUMP) begin
          int p;
          p = cb.mem_rsp.bid[0];
          if (!cb.soft_reset[p]) begin
            if (cb.mem_rsp.bresp != RESP_OKAY) begin
              expected_halt[p] = 1'b1;
            end else if (!expected_halt[p]) begin
              expected_widx[p] = expected_widx[p] + 1;
              if (expected_widx[p] == ring_cfg[p].size) expected_widx[p] = 0;
            end
          end
        end
        if (cb.mem_req.awvalid && cb.mem_rsp.awready) begin
          aw_ids.push_back(cb.mem_req.awid);
        end
        if (cb.mem_req.awvalid && cb.mem_rsp.awready && cb.mem_req.awid[2:1] == CLASS_DUMP) begin
          int p;
          p = cb.mem_req.awid[0];
          if (aw_count[p] == 0) aw_first[p] = cycle;
          aw_last[p] = cycle;
          aw_count[p]++;
          aw_order.push_back(p);
        end
      end else begin
        expected_widx = '{0, 0};
        expected_halt = '{0, 0};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Register page: read index cleared when a ring starts
  // ---------------------------------------------------------------------------
  // The page clears *_RIDX in the first clock in which it sees the ring
  // active. ring_started holds that clock for every ring.
  bit     page_active [2][3];
  longint ring_started[2][3];
  int     ring_starts [2][3];

  initial begin
    page_active = '{default: 0};
    ring_starts = '{default: 0};
    forever begin
      @(cb);
      for (int p = 0; p < 2; p++) begin
        for (int k = 0; k < 3; k++) begin
          bit active;
          active = cb.ring_statuses[p][k].active;
          if (rst_n && active && !page_active[p][k]) begin
            ring_started[p][k] = cycle - 1;
            ring_starts[p][k]++;
            case (k)
              CLASS_DUMP: ring_cfg[p].read_index <= '0;
              CLASS_PEAK: peak_cfg[p].read_index <= '0;
              default:    snap_cfg[p].read_index <= '0;
            endcase
          end
          page_active[p][k] = rst_n && active;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fence monitor: no new address for a partition in its soft reset
  // ---------------------------------------------------------------------------
  bit          fence_started[2];
  bit          fence_pending[2];
  logic [39:0] fence_addr   [2];

  initial begin
    fence_started = '{0, 0};
    forever begin
      @(cb);
      for (int p = 0; p < 2; p++) begin
        if (!cb.soft_reset[p]) begin
          fence_started[p] = 1'b0;
        end else begin
          if (!fence_started[p]) begin
            fence_started[p] = 1'b1;
            fence_pending[p] = cb.mem_req.awvalid && cb.mem_req.awid[0] == p;
            fence_addr[p]    = cb.mem_req.awaddr;
          end
          if (cb.mem_req.awvalid && cb.mem_req.awid[0] == p) begin
            check(
                fence_pending[p] && cb.mem_req.awaddr == fence_addr[p], $sformatf(
                "partition %0d: new address 0x%010x issued in its soft reset", p, cb.mem_req.awaddr
                ));
            if (cb.mem_rsp.awready) fence_pending[p] = 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  task automatic configure(int p, logic [39:0] base, int unsigned size);
    ring_cfg[p].base       <= base;
    ring_cfg[p].size       <= RING_IDX_W'(size);
    ring_cfg[p].read_index <= '0;
    ring_cfg[p].enable     <= 1'b1;
    @(posedge clk);
  endtask

  task automatic wait_until(string what, ref bit condition);
    int unsigned waited;
    waited = 0;
    while (!condition) begin
      @(posedge clk);
      if (++waited > PHASE_LIMIT) $fatal(1, "phase time-out waiting for %s", what);
    end
  endtask

  function automatic bit caught_up(int p);
    return !consumer_on[p] || !ring_status[p].active || read_index[p] == ring_status[p].write_index;
  endfunction

  // All sent, drained from the DMA and read by the consumer
  task automatic settle(string what);
    int unsigned waited;
    waited = 0;
    forever begin
      @(posedge clk);
      if (to_send[PA] == 0 && to_send[PB] == 0 && soft_reset_idle == 2'b11 && caught_up(
              PA
          ) && caught_up(
              PB
          ) && !record[PA].valid && !record[PB].valid) begin
        repeat (200) @(posedge clk);
        if (soft_reset_idle == 2'b11) break;
      end
      if (++waited > PHASE_LIMIT) $fatal(1, "phase time-out settling %s", what);
    end
  endtask

  // Every accepted record is delivered or counted as a drop
  task automatic account(int p, string phase);
    consume(p);
    check(position[p] == accepted_seq[p].size(), $sformatf(
          "%s: partition %0d delivered up to %0d of %0d accepted records",
          phase,
          p,
          position[p],
          accepted_seq[p].size()
          ));
    check(skipped[p] + marks_lost[p] == ring_status[p].drops + stale_drops[p], $sformatf(
          "%s: partition %0d skipped %0d records, lost %0d marks, drop count %0d",
          phase,
          p,
          skipped[p],
          marks_lost[p],
          ring_status[p].drops + stale_drops[p]
          ));
    check(marks_expected[p].size() == 0, $sformatf(
          "%s: partition %0d has %0d time marks undelivered", phase, p, marks_expected[p].size()));
  endtask

  // Generation change of a range of channels, written as one vector
  task automatic bump_generations(int unsigned first, int unsigned count);
    logic [NUM_CHANNELS-1:0][GEN_W-1:0] next;
    next = chan_gen;
    for (int unsigned c = first; c < first + count; c++) next[c] = next[c] + 1'b1;
    chan_gen <= next;
  endtask

  // Soft reset as the register unit runs it: settings held cleared until idle
  task automatic run_soft_reset(int p, output int unsigned clocks);
    sn_dma_ring_cfg_t saved;
    sn_dma_ring_cfg_t saved_peak;
    sn_dma_ring_cfg_t saved_snap;
    saved      = ring_cfg[p];
    saved_peak = peak_cfg[p];
    saved_snap = snap_cfg[p];
    soft_reset[p] <= 1'b1;
    ring_cfg[p]   <= '0;
    peak_cfg[p]   <= '0;
    snap_cfg[p]   <= '0;

    // The channel store gives every channel of the partition a new generation
    bump_generations(HALF * p, HALF);
    tm_enable[p]  <= 1'b0;
    clocks = 0;
    repeat (2) begin
      @(posedge clk);
      clocks++;
    end
    while (!soft_reset_idle[p]) begin
      @(posedge clk);
      clocks++;
      if (clocks > PHASE_LIMIT) $fatal(1, "soft reset of partition %0d never ended", p);
    end
    check(mem.open_bursts[p] == 0, $sformatf(
          "partition %0d idle with %0d bursts unanswered", p, mem.open_bursts[p]));
    check(ring_status[p].write_index == 0 && ring_status[p].drops == 0 && !ring_status[p].halted,
          $sformatf("partition %0d ring state not cleared by soft reset", p));
    restart_accounting(p);
    restart_peaks(p);
    soft_reset[p] <= 1'b0;
    @(posedge clk);
    ring_cfg[p] <= saved;
    ring_cfg[p].read_index <= '0;
    peak_cfg[p] <= saved_peak;
    peak_cfg[p].read_index <= '0;
    snap_cfg[p] <= saved_snap;
    snap_cfg[p].read_index <= '0;
    @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  localparam logic [39:0] WINDOW_A = 40'h00_4000_0000;
  localparam logic [39:0] WINDOW_B = 40'h00_8000_0000;
  localparam logic [39:0] RING_A = WINDOW_A + 40'h0F00;
  localparam logic [39:0] RING_B = WINDOW_B;
  localparam int unsigned SIZE_A = 40;
  localparam int unsigned SIZE_B = 64;

  task automatic phase_steady();
    to_send[PA] = 150;
    to_send[PB] = 150;
    settle("steady");
    account(PA, "steady");
    account(PB, "steady");
    check(ring_status[PA].drops == 0 && ring_status[PB].drops == 0, "drops in steady traffic");
    check(mem.protocol_errors == 0, "memory saw protocol errors");
    $display("steady: A %0d, B %0d records delivered", delivered[PA], delivered[PB]);
  endtask

  task automatic phase_slow();
    mem.slow_mode(1'b1);
    mem.aw_ready_pct = 30;
    mem.b_latency_max = 80;
    to_send[PA] = 60;
    to_send[PB] = 60;
    settle("slow");
    account(PA, "slow");
    account(PB, "slow");
    mem.slow_mode(1'b0);
    mem.aw_ready_pct  = 60;
    mem.b_latency_max = 30;
    $display("slow memory: done");
  endtask

  task automatic phase_ring_full();
    int unsigned drops_before;
    int unsigned events_before;
    int unsigned widx_before;
    drops_before = ring_status[PA].drops;
    events_before = full_events[PA];
    widx_before = ring_status[PA].write_index;
    consumer_on[PA] = 1'b0;
    to_send[PA] = SIZE_A + 20;
    to_send[PB] = 80;
    settle("ring full");
    check(ring_status[PA].drops - drops_before == 21, $sformatf(
          "full ring dropped %0d records, expected 21", ring_status[PA].drops - drops_before));
    check(full_events[PA] - events_before == 21, $sformatf(
          "full ring raised %0d events, expected 21", full_events[PA] - events_before));
    check((ring_status[PA].write_index + SIZE_A - widx_before) % SIZE_A == SIZE_A - 1,
          "full ring did not fill to one slot short of its size");
    check(ring_status[PB].drops == 0 && full_events[PB] == 0, "partition B dropped records");
    consumer_on[PA] = 1'b1;
    to_send[PA] = 10;
    settle("after ring full");
    account(PA, "ring full");
    account(PB, "ring full");
    $display("ring full: done");
  endtask

  task automatic phase_error();
    int unsigned clocks;
    int unsigned widx_at_halt;
    mem.error_id     = 0;
    mem.error_bursts = 1;
    to_send[PA]      = 12;
    to_send[PB]      = 40;
    settle("error");
    check(ring_status[PA].halted, "error response did not halt ring A");
    check(error_events[PA] == 1 && error_events[PB] == 0, $sformatf(
          "error events A %0d, B %0d", error_events[PA], error_events[PB]));
    check(!ring_status[PB].halted, "ring B halted by an error of ring A");
    widx_at_halt = ring_status[PA].write_index;
    to_send[PA]  = 5;
    settle("records after halt");
    check(ring_status[PA].write_index == widx_at_halt, "halted ring write index moved");
    check(ring_status[PA].drops >= 5, "records for a halted ring not counted as drops");
    account(PB, "error");
    run_soft_reset(PA, clocks);
    check(!ring_status[PA].halted, "soft reset did not clear the halt");
    to_send[PA] = 20;
    settle("after error recovery");
    account(PA, "error recovery");
    error_events = '{0, 0};
    $display("error response: done");
  endtask

  task automatic phase_soft_reset();
    int unsigned clocks;
    int unsigned beat;
    int unsigned bound;
    bit          found;
    int unsigned burst_ids[$];
    mem.slow_mode(1'b1);
    mem.b_latency_max = 60;
    to_send[PA] = 120;
    to_send[PB] = 120;

    // Wait for a burst of B with some, but not all, of its beats sent
    found = 1'b0;
    beat = 0;
    for (int i = 0; i < PHASE_LIMIT && !found; i++) begin
      @(cb);
      if (cb.mem_req.awvalid && cb.mem_rsp.awready) burst_ids.push_back(cb.mem_req.awid);
      if (cb.mem_req.wvalid && cb.mem_rsp.wready) begin
        beat++;
        if (cb.mem_req.wlast) begin
          void'(burst_ids.pop_front());
          beat = 0;
        end
      end
      if (burst_ids.size() > 0 && burst_ids[0][0] == PB && beat >= 4 && beat <= 12
          && seq_next[PB] > 30) begin
        found = 1'b1;
      end
    end
    check(found, "no half-sent burst of partition B");
    run_soft_reset(PB, clocks);
    bound = FENCE_BURSTS * (mem.aw_wait_max + 16 * (mem.w_gap_max + 1)) + mem.b_latency_seen
          + FENCE_ALLOWANCE;
    check(clocks <= bound, $sformatf("soft reset took %0d clocks, bound %0d", clocks, bound));
    $display("soft reset of B with a burst at beat %0d: %0d clocks (bound %0d)", beat, clocks,
             bound);
    to_send[PB] += 40;
    settle("soft reset");
    account(PA, "soft reset");
    account(PB, "soft reset");
    check(ring_status[PA].drops == 0, "partition A lost records during the soft reset of B");
    check(discarded[PB] > 0, "no record of B arrived during its soft reset");
    mem.slow_mode(1'b0);
    mem.b_latency_max = 30;
  endtask

  // Repeated soft resets at random points of full traffic on both partitions
  task automatic phase_reset_storm();
    int unsigned clocks;
    int unsigned bound;
    int unsigned longest;
    gap_max     = 0;
    longest     = 0;
    to_send[PA] = 500;
    to_send[PB] = 500;
    for (int i = 0; i < 10; i++) begin
      int p;
      p = ($urandom_range(3) == 0) ? (i % 2) : PB;
      mem.slow_mode(i % 3 == 1);
      repeat ($urandom_range(60, 500)) @(posedge clk);
      run_soft_reset(p, clocks);
      bound = FENCE_BURSTS * (mem.aw_wait_max + 16 * (mem.w_gap_max + 1)) + mem.b_latency_seen
            + FENCE_ALLOWANCE;
      check(clocks <= bound, $sformatf("soft reset %0d took %0d clocks, bound %0d", i, clocks, bound
            ));
      longest = (clocks > longest) ? clocks : longest;
    end
    mem.slow_mode(1'b0);
    to_send[PA] = 0;
    to_send[PB] = 0;
    gap_max = 6;
    settle("reset storm");
    account(PA, "reset storm");
    account(PB, "reset storm");
    $display("reset storm: 10 soft resets, longest %0d clocks", longest);
  endtask

  task automatic phase_time_marks();
    sn_time_mark_t mark;
    int unsigned   drops_before;
    drops_before = ring_status[PA].drops;
    tm_enable[PA] <= 1'b1;
    to_send[PA] = 30;
    to_send[PB] = 30;
    for (int i = 0; i < 6; i++) begin
      repeat ($urandom_range(40, 90)) @(posedge clk);
      mark        = '0;
      mark.valid  = 1'b1;
      mark.seq    = 16'(16'h0100 + i);
      mark.rising = i[0];
      mark.tick   = {32'h0000_00AB, 32'(cycle)};
      for (int b = 0; b < NUM_BANDS; b++) mark.sample[b] = 48'(cycle * 4 + b);
      marks_expected[PA].push_back(mark);
      time_mark <= mark;
      @(posedge clk);
      time_mark <= '0;
      // The last stamp is followed at once by one that finds the first pending
      if (i == 5) begin
        mark.seq = 16'h01FF;
        time_mark <= mark;
        @(posedge clk);
        time_mark <= '0;
      end
    end
    settle("time marks");
    marks_lost[PA]++;
    account(PA, "time marks");
    account(PB, "time marks");
    check(marks_seen[PA] == 6 && marks_seen[PB] == 0, $sformatf(
          "time-mark records A %0d, B %0d", marks_seen[PA], marks_seen[PB]));
    tm_enable[PA] <= 1'b0;
    $display("time marks: done");
  endtask

  task automatic phase_regulator();
    longint span;
    int unsigned records;
    regulator_setting[PA][CLASS_DUMP] = {16'h0100, 16'd2};
    gap_max = 0;
    aw_count = '{0, 0};
    records = 24;
    to_send[PA] = records;
    settle("regulator");
    span = aw_last[PA] - aw_first[PA];
    check(aw_count[PA] == records, "regulated records not all issued");
    check(span >= longint'((records - 3) * 256), $sformatf(
          "%0d records issued in %0d clocks at 1/256 record per clock", records, span));
    check(span <= longint'((records + 2) * 256), $sformatf(
          "regulated issue too slow: %0d clocks", span));
    account(PA, "regulator");
    regulator_setting[PA][CLASS_DUMP] = REGULATOR_RESET;
    gap_max = 6;
    $display("regulator: %0d records in %0d clocks", records, span);
  endtask

  // Both partitions offered full load: issues alternate between them
  task automatic phase_alternation();
    int unsigned repeats;
    gap_max  = 0;
    aw_count = '{0, 0};
    aw_order.delete();
    to_send[PA] = 80;
    to_send[PB] = 80;
    settle("alternation");
    check(aw_count[PA] == 80 && aw_count[PB] == 80, "alternation: not all records issued");
    repeats = 0;
    for (int i = 1; i < aw_order.size(); i++) begin
      if (aw_order[i] == aw_order[i-1]) repeats++;
    end
    check(repeats <= 16, $sformatf(
          "alternation: %0d of %0d issues repeat a partition", repeats, aw_order.size()));
    account(PA, "alternation");
    account(PB, "alternation");
    gap_max = 6;
    $display("alternation: done");
  endtask

  task automatic phase_core_reset();
    bit seen_ready;
    to_send[PA] = 50;
    to_send[PB] = 50;
    repeat (400) @(posedge clk);
    rst_n <= 1'b0;
    seen_ready = 1'b0;
    repeat (6) begin
      @(posedge clk);
      seen_ready |= |record_ready;
    end
    check(!seen_ready, "a record port was ready in core reset");
    to_send[PA] = 0;
    to_send[PB] = 0;
    @(posedge clk);
    mem.clear();
    restart_accounting(PA);
    restart_accounting(PB);
    ring_cfg[PA].read_index <= '0;
    ring_cfg[PB].read_index <= '0;

    // Records offered from the first clock after the release
    gap_max     = 0;
    to_send[PA] = 20;
    to_send[PB] = 20;
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    gap_max = 6;
    settle("core reset");
    account(PA, "core reset");
    account(PB, "core reset");
    check(ring_status[PA].drops == 0 && ring_status[PB].drops == 0, "drops after core reset");
    $display("core reset: done");
  endtask

  // ---------------------------------------------------------------------------
  // Peak records
  // ---------------------------------------------------------------------------
  function automatic logic [RECORD_W-1:0] peak_data(int unsigned p, int unsigned seq);
    logic [15:0][63:0] beats;
    beats[0] = {32'(seq), 16'hBEEF, 8'h00, 4'(p), REC_PEAK};
    for (int k = 1; k < 16; k++) beats[k] = mix(p + 2, seq, k);
    return beats;
  endfunction

  int unsigned peaks_to_send [2];
  int unsigned peak_seq      [2];
  int unsigned peak_accepted [2] [$];
  int unsigned peak_read     [2];
  int unsigned peak_position [2];
  int unsigned peak_skipped  [2];
  int unsigned peaks_seen    [2];
  bit          peak_reader_on[2];

  for (genvar p = 0; p < 2; p++) begin : g_peak_producer
    initial begin
      peaks_to_send[p] = 0;
      peak_seq[p]      = 1;
      forever begin
        @(cb);
        if (rst_n && peaks_to_send[p] > 0) begin
          repeat ($urandom_range(gap_max)) @(cb);
          peak[p].valid <= 1'b1;
          peak[p].part  <= sn_part_e'(p);
          peak[p].cls   <= CLASS_PEAK;
          peak[p].data  <= peak_data(p, peak_seq[p]);
          do @(cb); while (!cb.peak_ready[p] && rst_n);
          if (rst_n) begin
            if (!cb.soft_reset[p]) peak_accepted[p].push_back(peak_seq[p]);
            peak_seq[p]++;
            peaks_to_send[p]--;
          end
          peak[p].valid <= 1'b0;
        end
      end
    end
  end

  task automatic restart_peaks(int p);
    peak_read[p]     = 0;
    peak_position[p] = peak_accepted[p].size();
    peak_skipped[p]  = 0;
  endtask

  task automatic consume_peaks(int p);
    sn_dma_ring_status_t status;
    status = ring_statuses[p][CLASS_PEAK];
    while (peak_read[p] != status.write_index) begin
      logic [15:0][63:0] beats;
      int unsigned seq;
      int found;
      for (int k = 0; k < 16; k++) begin
        beats[k] = mem.read_beat(peak_cfg[p].base + AXI_ADDR_W'(128 * peak_read[p] + 8 * k));
      end
      seq   = beats[0][63:32];
      found = -1;
      for (int i = peak_position[p]; i < peak_accepted[p].size(); i++) begin
        if (peak_accepted[p][i] == seq) begin
          found = i;
          break;
        end
      end
      check(found >= 0, $sformatf("partition %0d: peak %0d out of order or unknown", p, seq));
      if (found >= 0) begin
        peak_skipped[p] += found - peak_position[p];
        peak_position[p] = found + 1;
        check(beats == peak_data(p, seq), $sformatf("partition %0d: peak %0d differs", p, seq));
        peaks_seen[p]++;
      end
      peak_read[p] = (peak_read[p] + 1 == peak_cfg[p].size) ? 0 : peak_read[p] + 1;
      peak_cfg[p].read_index <= RING_IDX_W'(peak_read[p]);
    end
  endtask

  for (genvar p = 0; p < 2; p++) begin : g_peak_reader
    initial begin
      peak_reader_on[p] = 1'b1;
      forever begin
        repeat ($urandom_range(20, 120)) @(posedge clk);
        if (peak_reader_on[p] && rst_n && !soft_reset[p] && ring_statuses[p][CLASS_PEAK].active)
          consume_peaks(p);
      end
    end
  end

  task automatic account_peaks(int p, string phase);
    consume_peaks(p);
    check(peak_position[p] == peak_accepted[p].size(), $sformatf(
          "%s: partition %0d delivered peaks up to %0d of %0d", phase, p, peak_position[p],
          peak_accepted[p].size()));
    check(peak_skipped[p] == ring_statuses[p][CLASS_PEAK].drops, $sformatf(
          "%s: partition %0d skipped %0d peaks, drop count %0d", phase, p, peak_skipped[p],
          ring_statuses[p][CLASS_PEAK].drops));
  endtask

  task automatic configure_class(int p, int k, logic [39:0] base, int unsigned size);
    sn_dma_ring_cfg_t cfg;
    cfg.base       = base;
    cfg.size       = RING_IDX_W'(size);
    cfg.read_index = '0;
    cfg.enable     = 1'b1;
    if (k == CLASS_PEAK) peak_cfg[p] <= cfg;
    else snap_cfg[p] <= cfg;
    repeat (4) @(posedge clk);
    check(ring_statuses[p][k].active, $sformatf("partition %0d class %0d ring not active", p, k));
  endtask

  // No channel counts as occupied once everything has drained
  task automatic check_no_busy(string phase);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (chan_busy[c]) $display("%s: channel %0d busy, generation %0d", phase, c, chan_gen[c]);
    end
    check(chan_busy == '0, $sformatf("%s: channels busy after the drain: %0d", phase,
          $countones(chan_busy)));
  endtask

  // ---------------------------------------------------------------------------
  // Test: peak and snapshot classes, dumps first, buckets per class
  // ---------------------------------------------------------------------------
  task automatic test_classes();
    int unsigned first_peak;
    int unsigned last_dump;
    longint      span_slow;
    longint      start;

    // Peaks and dumps of both partitions side by side
    to_send       = '{120, 120};
    peaks_to_send = '{100, 100};
    settle("classes");
    wait_peaks("classes");
    account(PA, "classes");
    account(PB, "classes");
    account_peaks(PA, "classes");
    account_peaks(PB, "classes");
    check(peaks_seen[PA] == 100 && peaks_seen[PB] == 100, $sformatf(
          "peaks delivered A %0d, B %0d", peaks_seen[PA], peaks_seen[PB]));
    check_no_busy("classes");
    $display("classes: dumps A %0d B %0d, peaks A %0d B %0d", delivered[PA], delivered[PB],
             peaks_seen[PA], peaks_seen[PB]);

    // Dumps first: queue both classes behind a stalled address channel
    regulator_setting[PA][CLASS_DUMP] = {16'hFFFF, 16'd32};
    regulator_setting[PB][CLASS_DUMP] = {16'hFFFF, 16'd32};
    repeat (200) @(posedge clk);
    mem.aw_ready_pct = 0;
    gap_max = 0;
    repeat (20) @(posedge clk);
    aw_ids.delete();
    to_send       = '{20, 20};
    peaks_to_send = '{20, 20};
    repeat (1200) @(posedge clk);
    mem.aw_ready_pct = 60;
    settle("dumps first");
    wait_peaks("dumps first");
    first_peak = aw_ids.size();
    last_dump  = 0;
    for (int i = 1; i < aw_ids.size(); i++) begin
      if (aw_ids[i][2:1] == CLASS_PEAK && first_peak == aw_ids.size()) first_peak = i;
      if (aw_ids[i][2:1] == CLASS_DUMP) last_dump = i;
    end
    // The burst that waited in the address register through the stall is skipped
    check(last_dump < first_peak, $sformatf(
          "dumps first: last dump at issue %0d, first peak at %0d", last_dump, first_peak));
    check(aw_ids.size() >= 80, $sformatf("dumps first: %0d bursts", aw_ids.size()));
    account(PA, "dumps first");
    account(PB, "dumps first");
    account_peaks(PA, "dumps first");
    account_peaks(PB, "dumps first");
    regulator_setting = {6{REGULATOR_RESET}};
    $display("dumps first: last dump burst %0d, first peak burst %0d of %0d", last_dump,
             first_peak, aw_ids.size());

    // Bucket of one class and partition: B's peaks slowed, A's peaks and B's dumps not
    regulator_setting[PB][CLASS_PEAK] = {16'h0100, 16'd1};
    repeat (300) @(posedge clk);
    aw_ids.delete();
    start = cycle;
    to_send       = '{0, 24};
    peaks_to_send = '{24, 24};
    settle("bucket");
    wait_peaks("bucket");
    span_slow = 0;
    begin
      longint first_b;
      longint last_b;
      int unsigned issued_b;
      int unsigned issued_a;
      first_b  = -1;
      issued_a = 0;
      issued_b = 0;
      foreach (aw_times[i]) begin
        if (aw_times[i].id == axi_id_of(PB, CLASS_PEAK) && aw_times[i].at >= start) begin
          if (first_b < 0) first_b = aw_times[i].at;
          last_b = aw_times[i].at;
          issued_b++;
        end
        if (aw_times[i].id == axi_id_of(PA, CLASS_PEAK) && aw_times[i].at >= start) issued_a++;
      end
      span_slow = last_b - first_b;
      check(issued_b == 24 && issued_a == 24, $sformatf("bucket: peaks issued A %0d, B %0d",
            issued_a, issued_b));
      check(span_slow >= longint'(21 * 256) && span_slow <= longint'(26 * 256), $sformatf(
            "bucket: 24 peaks of B at 1/256 record per clock took %0d clocks", span_slow));
      check(last_peak_a - start <= 24 * 120, $sformatf(
            "bucket: peaks of A slowed by the bucket of B, %0d clocks", last_peak_a - start));
    end
    account(PB, "bucket");
    account_peaks(PA, "bucket");
    account_peaks(PB, "bucket");
    regulator_setting = {6{REGULATOR_RESET}};
    gap_max = 6;
    check_no_busy("bucket");
    $display("bucket: 24 peaks of B in %0d clocks, A's last peak after %0d clocks", span_slow,
             last_peak_a - start);
  endtask

  task automatic wait_peaks(string what);
    int unsigned waited;
    waited = 0;
    while (peaks_to_send[PA] > 0 || peaks_to_send[PB] > 0 || soft_reset_idle != 2'b11) begin
      @(posedge clk);
      if (++waited > PHASE_LIMIT) $fatal(1, "phase time-out waiting for peaks in %s", what);
    end
    repeat (50) @(posedge clk);
  endtask

  // Address channel times of every class
  typedef struct {
    logic [3:0] id;
    longint     at;
  } aw_time_t;

  aw_time_t    aw_times[$];
  longint      last_peak_a;

  function automatic logic [3:0] axi_id_of(int p, sn_class_e cls);
    return {1'b0, cls, 1'(p)};
  endfunction

  initial begin
    forever begin
      @(cb);
      if (rst_n && cb.mem_req.awvalid && cb.mem_rsp.awready) begin
        aw_time_t t;
        t.id = cb.mem_req.awid;
        t.at = cycle;
        aw_times.push_back(t);
        if (t.id == axi_id_of(PA, CLASS_PEAK)) last_peak_a = cycle;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test: rings that start again
  // ---------------------------------------------------------------------------
  localparam int unsigned RESTART_SIZE = 14;
  localparam int unsigned RESTART_SNAP_SIZE = 8;
  localparam logic [39:0] RESTART_OFFSET = 40'h4_0000;

  // Acceptance clock of every record and whether its ring read active then
  longint      accepted_at   [2][3][int unsigned];
  bit          accepted_live [2][3][int unsigned];

  initial begin
    forever begin
      @(cb);
      for (int p = 0; p < 2; p++) begin
        if (rst_n && record[p].valid && cb.record_ready[p]) begin
          accepted_at[p][CLASS_DUMP][record[p].data[63:32]]   = cycle - 1;
          accepted_live[p][CLASS_DUMP][record[p].data[63:32]] =
              cb.ring_statuses[p][CLASS_DUMP].active;
        end
        if (rst_n && peak[p].valid && cb.peak_ready[p]) begin
          accepted_at[p][CLASS_PEAK][peak[p].data[63:32]]   = cycle - 1;
          accepted_live[p][CLASS_PEAK][peak[p].data[63:32]] =
              cb.ring_statuses[p][CLASS_PEAK].active;
        end
      end
    end
  end

  function automatic sn_dma_ring_cfg_t class_cfg(int p, int k);
    return (k == CLASS_DUMP) ? ring_cfg[p] : (k == CLASS_PEAK) ? peak_cfg[p] : snap_cfg[p];
  endfunction

  task automatic set_class_cfg(int p, int k, sn_dma_ring_cfg_t cfg);
    case (k)
      CLASS_DUMP: ring_cfg[p] <= cfg;
      CLASS_PEAK: peak_cfg[p] <= cfg;
      default:    snap_cfg[p] <= cfg;
    endcase
    @(posedge clk);
  endtask

  task automatic set_read_index(int p, int k, int unsigned index);
    sn_dma_ring_cfg_t cfg;
    cfg = class_cfg(p, k);
    cfg.read_index = RING_IDX_W'(index);
    set_class_cfg(p, k, cfg);
  endtask

  task automatic set_enable(int p, int k, bit enable);
    sn_dma_ring_cfg_t cfg;
    cfg = class_cfg(p, k);
    cfg.enable = enable;
    set_class_cfg(p, k, cfg);
  endtask

  task automatic wait_active(int p, int k, bit active, string what);
    int unsigned waited;
    waited = 0;
    while (ring_statuses[p][k].active != active) begin
      @(posedge clk);
      if (++waited > 2000) $fatal(1, "partition %0d class %0d: %s not seen", p, k, what);
    end
    @(posedge clk);
  endtask

  // Records of one class, offered back to back; snapshot records come from
  // one-word captures
  int unsigned snap_seqs[2][$];

  task automatic send_class(int p, int k, int unsigned count, int unsigned gap = 6);
    gap_max = gap;
    case (k)
      CLASS_DUMP: to_send[p] += count;
      CLASS_PEAK: peaks_to_send[p] += count;
      default: begin
        for (int unsigned i = 0; i < count; i++) begin
          start_capture(p, 0, 1'b0, rings.written[0] - 4, 1);
          snap_seqs[p].push_back(capture_status[p].seq);
          wait_capture(p, "restart");
        end
      end
    endcase
  endtask

  task automatic drain_class(int p, string what);
    int unsigned waited;
    waited = 0;
    while (to_send[p] != 0 || peaks_to_send[p] != 0 || record[p].valid || peak[p].valid
           || !soft_reset_idle[p]) begin
      @(posedge clk);
      if (++waited > PHASE_LIMIT) $fatal(1, "phase time-out draining %s", what);
    end
    repeat (40) @(posedge clk);
    gap_max = 6;
  endtask

  // Sequence number of the record in a slot
  function automatic int unsigned slot_seq(int p, int k, int unsigned slot);
    logic [63:0] beat;
    beat = mem.read_beat(class_cfg(p, k).base + AXI_ADDR_W'(128 * slot));
    return (k == CLASS_SNAPSHOT) ? 32'(beat[63:48]) : 32'(beat[63:32]);
  endfunction

  function automatic int unsigned last_seq(int p, int k, int unsigned back);
    case (k)
      CLASS_DUMP: return accepted_seq[p][accepted_seq[p].size() - 1 - back];
      CLASS_PEAK: return peak_accepted[p][peak_accepted[p].size() - 1 - back];
      default:    return snap_seqs[p][snap_seqs[p].size() - 1 - back];
    endcase
  endfunction

  // A started ring takes size - 1 records into slots 0 onward and drops the next
  task automatic expect_fresh(int p, int k, int unsigned size, string what);
    int unsigned drops;
    check(ring_statuses[p][k].write_index == 0 && class_cfg(p, k).read_index == 0, $sformatf(
          "%s: partition %0d class %0d started with write index %0d, read index %0d", what, p, k,
          ring_statuses[p][k].write_index, class_cfg(p, k).read_index));
    drops = ring_statuses[p][k].drops;
    send_class(p, k, size - 1);
    drain_class(p, what);
    check(ring_statuses[p][k].write_index == RING_IDX_W'(size - 1)
            && ring_statuses[p][k].drops == drops, $sformatf(
          "%s: partition %0d class %0d took %0d of %0d records, %0d dropped", what, p, k,
          ring_statuses[p][k].write_index, size - 1, ring_statuses[p][k].drops - drops));
    for (int unsigned slot = 0; slot < size - 1; slot++) begin
      check(slot_seq(p, k, slot) == last_seq(p, k, size - 2 - slot), $sformatf(
            "%s: partition %0d class %0d slot %0d holds record %0d, expected %0d", what, p, k,
            slot, slot_seq(p, k, slot), last_seq(p, k, size - 2 - slot)));
    end
    send_class(p, k, 1);
    drain_class(p, what);
    check(ring_statuses[p][k].write_index == RING_IDX_W'(size - 1)
            && ring_statuses[p][k].drops == drops + 1, $sformatf(
          "%s: partition %0d class %0d record past size - 1 not dropped", what, p, k));
  endtask

  task automatic test_restart();
    int unsigned race_hits;
    consumer_on    = '{0, 0};
    peak_reader_on = '{0, 0};
    race_hits      = 0;
    for (int p = 0; p < 2; p++) begin
      for (int k = 0; k < 3; k++) begin
        sn_dma_ring_cfg_t cfg;
        int unsigned      size;
        int unsigned      starts;
        size = (k == CLASS_SNAPSHOT) ? RESTART_SNAP_SIZE : RESTART_SIZE;

        // A small ring of the class
        set_enable(p, k, 1'b0);
        wait_active(p, k, 1'b0, "disable before setup");
        cfg.base       = lock_cfg.window_base[p] + RESTART_OFFSET + 40'h1000 * k;
        cfg.size       = RING_IDX_W'(size);
        cfg.read_index = '0;
        cfg.enable     = 1'b1;
        set_class_cfg(p, k, cfg);
        wait_active(p, k, 1'b1, "first start");

        // Records read up to 9, then the enable cleared and set again
        send_class(p, k, size - 5);
        drain_class(p, "restart fill");
        set_read_index(p, k, size - 5);
        set_enable(p, k, 1'b0);
        wait_active(p, k, 1'b0, "disable");
        starts = ring_starts[p][k];
        set_enable(p, k, 1'b1);
        wait_active(p, k, 1'b1, "start by the enable");
        check(ring_starts[p][k] == starts + 1, "enable: no start seen by the page");
        expect_fresh(p, k, size, "enable");

        // Every record read, three more, then the window shrunk and restored
        set_read_index(p, k, size - 1);
        send_class(p, k, 3);
        drain_class(p, "restart wrap");
        check(ring_statuses[p][k].write_index == 2, $sformatf(
              "wrap: partition %0d class %0d write index %0d, expected 2", p, k,
              ring_statuses[p][k].write_index));
        set_read_index(p, k, 2);
        lock_cfg.window_size[p] = RESTART_OFFSET;
        wait_active(p, k, 1'b0, "window error");
        check(ring_statuses[p][k].window_error, "shrunk window: no window error");
        lock_cfg.window_size[p] = 40'h10_0000;
        wait_active(p, k, 1'b1, "start by the window");
        expect_fresh(p, k, size, "window");

        // A start that waits for the partition's last write to be answered
        mem.b_latency_min = 150;
        mem.b_latency_max = 200;
        set_read_index(p, k, size - 1);
        if (k == CLASS_SNAPSHOT) begin
          start_capture(p, 0, 1'b0, rings.written[0] - 4, 1);
          snap_seqs[p].push_back(capture_status[p].seq);
        end else begin
          send_class(p, k, 1, 0);
        end
        begin
          int unsigned waited;
          int unsigned held;
          waited = 0;
          while (!ring_statuses[p][k].busy || (k == CLASS_SNAPSHOT && !capture_status[p].done)
                 || (k != CLASS_SNAPSHOT && (to_send[p] != 0 || peaks_to_send[p] != 0))) begin
            @(posedge clk);
            if (++waited > 2000) $fatal(1, "partition %0d class %0d: no write outstanding", p, k);
          end
          set_read_index(p, k, 3);
          set_enable(p, k, 1'b0);
          wait_active(p, k, 1'b0, "disable while a write waits");
          set_enable(p, k, 1'b1);
          held = 0;
          while (!ring_statuses[p][k].active) begin
            held += ring_statuses[p][k].busy;
            @(posedge clk);
            if (++waited > 2000) $fatal(1, "partition %0d class %0d: no start after the writes", p, k);
          end
          check(held > 0 && !ring_statuses[p][k].busy, $sformatf(
                "writes: partition %0d class %0d started with %0d clocks held by writes, busy %0d",
                p, k, held, ring_statuses[p][k].busy));
          @(posedge clk);
        end
        mem.b_latency_min = 1;
        mem.b_latency_max = 30;
        expect_fresh(p, k, size, "writes");

        // Records accepted around the start with a read index of 1 left over
        if (k != CLASS_SNAPSHOT) begin
          for (int d = 0; d < 20; d++) begin
            int unsigned first;
            int unsigned offered;
            int unsigned live;
            int unsigned drops;
            set_enable(p, k, 1'b0);
            wait_active(p, k, 1'b0, "disable before the race");
            set_read_index(p, k, 1);
            drops   = ring_statuses[p][k].drops;
            first   = (k == CLASS_DUMP) ? seq_next[p] : peak_seq[p];
            offered = size - 1;
            send_class(p, k, offered, 0);
            repeat (d) @(posedge clk);
            set_enable(p, k, 1'b1);
            drain_class(p, "race");
            live = 0;
            for (int unsigned seq = first; seq < first + offered; seq++) begin
              if (accepted_live[p][k][seq]) begin
                live++;
                if (accepted_at[p][k][seq] == ring_started[p][k]) race_hits++;
              end
            end
            check(ring_statuses[p][k].write_index + ring_statuses[p][k].drops - drops == offered
                    && ring_statuses[p][k].write_index >= live, $sformatf(
                  "race %0d: partition %0d class %0d wrote %0d and dropped %0d of %0d records, %0d accepted while active",
                  d, p, k, ring_statuses[p][k].write_index, ring_statuses[p][k].drops - drops,
                  offered, live));
            for (int unsigned slot = 0; slot < ring_statuses[p][k].write_index; slot++) begin
              int unsigned want;
              want = first + offered - ring_statuses[p][k].write_index + slot;
              check(slot_seq(p, k, slot) == want, $sformatf(
                    "race %0d: partition %0d class %0d slot %0d holds %0d, expected %0d", d, p,
                    k, slot, slot_seq(p, k, slot), want));
            end
          end
        end
        set_enable(p, k, 1'b0);
        wait_active(p, k, 1'b0, "disable at the end");
      end
    end
    check(race_hits > 0, "race: no record accepted in the first clock of a started ring");
    $display("restart: every class of both partitions, %0d records accepted in the first active clock",
             race_hits);
  endtask

  // ---------------------------------------------------------------------------
  // Test: acquisition reads
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned          p;
    logic [39:0]          addr;
    int unsigned          len;
    bit                   refused;
  } read_job_t;

  read_job_t   read_expect[$];
  int unsigned read_beats_seen = 0;
  int unsigned read_bursts_seen = 0;
  int unsigned read_error_beats = 0;
  int unsigned read_beats_before = 0;
  longint      read_last_cycle = 0;
  bit          read_error_expected = 1'b0;

  // Returned beats are checked against memory, in request order
  initial begin
    int unsigned beat;
    beat = 0;
    forever begin
      @(cb);
      if (rst_n && cb.rd_rsp.valid) begin
        if (read_expect.size() == 0) begin
          check(0, "read beat with no request");
        end else begin
          read_job_t job;
          job = read_expect[0];
          read_beats_seen++;
          read_last_cycle = cycle;
          if (job.refused) begin
            check(cb.rd_rsp.error, $sformatf("refused read at 0x%010x: beat %0d without error",
                  job.addr, beat));
          end else if (read_error_expected) begin
            read_error_beats += cb.rd_rsp.error;
          end else begin
            check(!cb.rd_rsp.error && cb.rd_rsp.data == mem.read_beat(job.addr + 40'(8 * beat)),
                  $sformatf("read at 0x%010x beat %0d: data 0x%016x error %0d", job.addr, beat,
                  cb.rd_rsp.data, cb.rd_rsp.error));
          end
          check(cb.rd_rsp.last == (beat == job.len), $sformatf(
                "read at 0x%010x: last on beat %0d of %0d", job.addr, beat, job.len + 1));
          if (beat == job.len) begin
            void'(read_expect.pop_front());
            read_bursts_seen++;
            beat = 0;
          end else begin
            beat++;
          end
        end
      end
    end
  end

  task automatic read_request(int p, logic [39:0] addr, int unsigned len, bit refused);
    read_job_t job;
    job.p       = p;
    job.addr    = addr;
    job.len     = len;
    job.refused = refused;
    read_expect.push_back(job);
    @(cb);
    rd_req.valid <= 1'b1;
    rd_req.part  <= sn_part_e'(p);
    rd_req.addr  <= addr;
    rd_req.len   <= 8'(len);
    do @(cb); while (!cb.rd_ready);
    rd_req.valid <= 1'b0;
  endtask

  task automatic reads_done(string what);
    int unsigned waited;
    waited = 0;
    while (read_expect.size() > 0) begin
      @(posedge clk);
      if (++waited > PHASE_LIMIT) begin
        $fatal(1, "phase time-out waiting for reads in %s: %0d open, %0d AR, %0d beats sent, %0d seen",
               what, read_expect.size(), mem.reads, mem.read_beats, read_beats_seen);
      end
    end
  endtask

  localparam logic [39:0] READ_AREA = 40'h4_0000;

  task automatic test_reads();
    int unsigned reads_before;
    int unsigned clocks;

    // Memory contents for the reads
    for (int p = 0; p < 2; p++) begin
      for (int i = 0; i < 4096; i++) begin
        mem.write_beat(lock_cfg.window_base[p] + READ_AREA + 40'(8 * i), mix(p + 7, i, 3));
      end
    end

    // Reads inside the window from both partitions, with dumps alongside
    to_send = '{40, 40};
    for (int i = 0; i < 60; i++) begin
      int p;
      int unsigned len;
      logic [39:0] offset;
      p      = $urandom_range(1);
      len    = $urandom_range(15);
      offset = 40'(8 * $urandom_range(400)) & ~40'h0;
      offset = (offset & ~40'hFFF) | ((offset & 40'hFFF) % 40'(4096 - 8 * (len + 1)));
      read_request(p, lock_cfg.window_base[p] + READ_AREA + offset, len, 1'b0);
    end
    reads_done("reads in window");
    check(mem.reads == 60, $sformatf("reads in window: %0d AR transfers for 60 requests", mem.reads));

    // Refusals: below, above and across the end of the window, across 4 KB, misaligned
    reads_before = mem.reads;
    read_request(PA, lock_cfg.window_base[PA] - 40'h8, 3, 1'b1);
    read_request(PA, lock_cfg.window_base[PB] + READ_AREA, 3, 1'b1);
    read_request(PB, lock_cfg.window_base[PB] + lock_cfg.window_size[PB] - 40'h10, 3, 1'b1);
    read_request(PB, lock_cfg.window_base[PB] + READ_AREA + 40'hFF8, 1, 1'b1);
    read_request(PA, lock_cfg.window_base[PA] + READ_AREA + 40'h4, 0, 1'b1);
    read_request(PA, lock_cfg.window_base[PA] + READ_AREA + 40'h100, 7, 1'b0);
    read_request(PB, lock_cfg.window_base[PB] + lock_cfg.window_size[PB] - 40'h10, 1, 1'b0);
    reads_done("refused reads");
    check(mem.reads == reads_before + 2, $sformatf(
          "refused reads: %0d AR transfers, expected 2", mem.reads - reads_before));

    // An error response marks every beat of its burst
    read_error_expected = 1'b1;
    read_error_beats = 0;
    mem.read_error_bursts = 1;
    read_request(PB, lock_cfg.window_base[PB] + READ_AREA, 7, 1'b0);
    reads_done("read error");
    check(read_error_beats == 8, $sformatf("read error: %0d of 8 beats flagged", read_error_beats));
    read_error_expected = 1'b0;

    // Soft reset of B with four reads in flight, a fifth in the engine's
    // request register, a sixth held at the port and a seventh made during
    // the reset. The four bursts return their data, the other three are
    // refused, and every beat is shown before B is reported idle.
    mem.r_latency_min = 100;
    mem.r_latency_max = 300;
    mem.r_ready_pct   = 20;
    reads_before      = mem.reads;
    for (int i = 0; i < 4; i++) begin
      read_request(PB, lock_cfg.window_base[PB] + READ_AREA + 40'(128 * i), 15, 1'b0);
    end
    fork
      begin
        read_request(PB, lock_cfg.window_base[PB] + READ_AREA + 40'h400, 7, 1'b1);
        read_request(PB, lock_cfg.window_base[PB] + READ_AREA + 40'h440, 3, 1'b1);
        repeat (3) @(cb);
        check(soft_reset[PB], "read of B made during its soft reset came too late");
        read_request(PB, lock_cfg.window_base[PB] + READ_AREA + 40'h480, 0, 1'b1);
      end
    join_none
    while (mem.reads != reads_before + 4 || !rd_req.valid || cb.rd_ready) @(cb);
    check(mem.open_reads[PB] == 4, $sformatf("%0d reads of B open at its soft reset",
          mem.open_reads[PB]));
    begin
      bit          watching;
      longint      idle_cycle;
      int unsigned owed_beats;
      watching   = 1'b1;
      idle_cycle = -1;
      owed_beats = 4 * 16 + 8 + 4 + 1;
      fork
        while (watching) begin
          @(cb);
          if (cb.soft_reset[PB] && cb.soft_reset_idle[PB] && idle_cycle < 0) begin
            idle_cycle = cycle;
            check(mem.open_reads[PB] == 0, $sformatf(
                  "partition B idle with %0d reads unanswered", mem.open_reads[PB]));
          end
        end
      join_none
      read_beats_before = read_beats_seen;
      run_soft_reset(PB, clocks);
      watching = 1'b0;
      check(read_expect.size() == 0 && read_beats_seen - read_beats_before == owed_beats,
            $sformatf("soft reset of B ended with %0d of %0d owed beats shown", read_beats_seen -
            read_beats_before, owed_beats));
      check(idle_cycle >= 0 && read_last_cycle <= idle_cycle, $sformatf(
            "partition B idle in cycle %0d, before its last beat in cycle %0d", idle_cycle,
            read_last_cycle));
      $display("reads: soft reset of B with 4 reads open and 3 refused took %0d clocks", clocks);
    end
    mem.r_latency_min = 1;
    mem.r_latency_max = 20;
    mem.r_ready_pct   = 70;

    // A request in the first clock after the soft reset ends is served
    read_request(PB, lock_cfg.window_base[PB] + READ_AREA + 40'h200, 3, 1'b0);
    read_request(PA, lock_cfg.window_base[PA] + READ_AREA + 40'h200, 3, 1'b0);
    reads_done("after soft reset");
    settle("reads");
    account(PA, "reads");
    account(PB, "reads");
    check(mem.protocol_errors == 0, "memory saw protocol errors in the read test");
    $display("reads: %0d bursts, %0d beats returned", read_bursts_seen, read_beats_seen);
  endtask

  // ---------------------------------------------------------------------------
  // Test: channel release under a halted ring
  // ---------------------------------------------------------------------------
  localparam int unsigned RELEASE_BOUND = 2;

  // Clocks from a generation change of chan until its busy bit falls
  task automatic bump_and_time(int unsigned chan, output int unsigned clocks);
    bump_generations(chan, 1);
    @(posedge clk);
    clocks = 0;
    while (chan_busy[chan]) begin
      @(posedge clk);
      clocks++;
      if (clocks > 1000) break;
    end
  endtask

  task automatic test_release();
    int unsigned clocks;
    int unsigned chan;
    int unsigned stale_before;
    int unsigned seen_busy;
    bit          partition_busy;

    // Halt ring B with an error response, then keep B's traffic going
    chan = HALF + 5;
    mem.error_id     = axi_id_of(PB, CLASS_DUMP);
    mem.error_bursts = 1;
    to_send = '{20, 400};
    gap_max = 2;
    while (!ring_status[PB].halted) @(posedge clk);
    error_events = '{0, 0};

    // Free a channel of B while its records flow into the halted ring
    chan_pin[PB] = chan;
    seen_busy = 0;
    repeat (400) begin
      @(posedge clk);
      seen_busy += chan_busy[chan];
    end
    check(seen_busy > 0, "halted ring: channel never seen busy while its records flow");
    chan_pin[PB] = -1;
    partition_busy = !soft_reset_idle[PB];
    bump_and_time(chan, clocks);
    check(clocks <= RELEASE_BOUND, $sformatf(
          "halted ring: free released the channel after %0d clocks, bound %0d", clocks,
          RELEASE_BOUND));
    $display("release under a halted ring: %0d clocks, partition B idle at the free: %0d",
             clocks, !partition_busy);

    // Nothing of the old generation makes the channel busy again
    repeat (200) begin
      @(posedge clk);
      check(!chan_busy[chan], "freed channel busy again with only stale records");
    end
    settle("halted ring");
    account(PA, "halted ring");
    check(ring_status[PB].halted && ring_status[PB].write_index == 0 && ring_status[PB].drops > 300,
          $sformatf("halted ring: B halted %0d, write index %0d, drops %0d", ring_status[PB].halted,
          ring_status[PB].write_index, ring_status[PB].drops));
    check_no_busy("halted ring");

    // Records of the freed channel queued behind a stalled memory are dropped as stale
    run_soft_reset(PB, clocks);
    chan_pin[PB] = chan;
    mem.aw_ready_pct = 0;
    to_send = '{0, 12};
    while (to_send[PB] > 0) @(posedge clk);
    repeat (40) @(posedge clk);
    check(chan_busy[chan], "stalled memory: channel with queued records not busy");
    stale_before = stale_drops[PB];
    bump_and_time(chan, clocks);
    check(clocks <= RELEASE_BOUND, $sformatf(
          "stalled memory: free released the channel after %0d clocks", clocks));
    chan_pin[PB] = -1;

    // Reallocation of the channel to partition A while B's stale records wait
    chan_pin[PA] = chan;
    to_send = '{6, 0};
    while (to_send[PA] > 0) @(posedge clk);
    repeat (40) @(posedge clk);
    check(chan_busy[chan], "reallocated channel not busy with its new records queued");
    mem.aw_ready_pct = 60;
    settle("reallocation");
    chan_pin[PA] = -1;

    // Later records of B show that the stale ones left gaps, not losses
    to_send = '{0, 5};
    settle("after reallocation");
    check(stale_drops[PB] - stale_before >= 1 && stale_drops[PB] - stale_before <= 12,
          $sformatf("stalled memory: %0d stale drops", stale_drops[PB] - stale_before));
    account(PA, "reallocation");
    account(PB, "reallocation");
    check_no_busy("reallocation");
    $display("release with stalled memory: %0d clocks, %0d stale records dropped", clocks,
             stale_drops[PB] - stale_before);

    // A stop keeps the generation, so the channel stays busy until its records are written
    chan_pin[PA] = 7;
    mem.aw_ready_pct = 0;
    to_send = '{3, 0};
    while (to_send[PA] > 0) @(posedge clk);
    repeat (100) @(posedge clk);
    check(chan_busy[7], "stopped channel with queued records not busy");
    mem.aw_ready_pct = 60;
    chan_pin[PA] = -1;
    while (mem.responses[PA] == 0) @(posedge clk);
    settle("stop");
    account(PA, "stop");
    check_no_busy("stop");
    gap_max = 6;
  endtask

  // ---------------------------------------------------------------------------
  // Test: snapshot capture
  // ---------------------------------------------------------------------------
  // Sample blocks go to the buffer named by the request, and one capture record
  // per capture goes to the snapshot ring. Expected words come from the ring
  // model and the record layout of the specification.
  localparam logic [39:0] BUFFER_OFFSET = 40'h2_0000;
  localparam logic [63:0] SENTINEL = 64'h5E47_1E15_0B0C_CAFE;

  int unsigned snap_read [2];
  int unsigned done_events[2];
  int unsigned dma_errors[2];
  int unsigned block_issued[2];
  int unsigned block_answered[2];
  int unsigned early_records;

  initial begin
    done_events = '{0, 0};
    dma_errors  = '{0, 0};
    forever begin
      @(cb);
      for (int p = 0; p < 2; p++) begin
        done_events[p] += cb.events[p].snapshot_done;
        dma_errors[p]  += cb.events[p].dma_error;
      end
    end
  end

  // A capture record must not be answered before every block issued ahead of it
  initial begin
    block_issued   = '{0, 0};
    block_answered = '{0, 0};
    early_records  = 0;
    forever begin
      @(posedge clk);
      if (rst_n && mem_req.awvalid && mem_rsp.awready && mem_req.awid[3]) begin
        check(mem_req.awid[2:1] == 2'(CLASS_SNAPSHOT), $sformatf(
              "block ID 0x%0x outside the snapshot class", mem_req.awid));
        block_issued[mem_req.awid[0]]++;
      end
      if (rst_n && mem_rsp.bvalid && mem_req.bready && mem_rsp.bid[2:1] == 2'(CLASS_SNAPSHOT)) begin
        if (mem_rsp.bid[3]) begin
          block_answered[mem_rsp.bid[0]]++;
        end else if (block_answered[mem_rsp.bid[0]] != block_issued[mem_rsp.bid[0]]) begin
          early_records++;
        end
      end
    end
  end

  function automatic logic [39:0] buffer_of(int p);
    return lock_cfg.window_base[p] + BUFFER_OFFSET;
  endfunction

  // Sentinels over the blocks of a capture and one block past them
  function automatic void fill_buffer(int p, int unsigned length);
    for (int unsigned k = 0; k < 16 * ((length + 1) / 2 + 1); k++) begin
      mem.write_beat(buffer_of(p) + 40'(8 * k), SENTINEL ^ 64'(k));
    end
  endfunction

  task automatic start_capture(int p, int band, bit next, longint unsigned start_word,
                               int unsigned length, logic [39:0] buffer = buffer_of(p));
    capture_req[p].valid      <= 1'b1;
    capture_req[p].next       <= next;
    capture_req[p].band       <= BAND_W'(band);
    capture_req[p].start_word <= RING_WIDX_W'(start_word);
    capture_req[p].length     <= RING_IDX_W'(length);
    capture_req[p].buffer     <= buffer;
    @(posedge clk);
    capture_req[p] <= '0;
    // Status follows the request from its third clock
    repeat (3) @(posedge clk);
  endtask

  task automatic wait_capture(int p, string what);
    int unsigned waited;
    waited = 0;
    while (capture_status[p].busy) begin
      @(posedge clk);
      if (++waited > PHASE_LIMIT) $fatal(1, "phase time-out waiting for capture in %s", what);
    end
    while (!soft_reset_idle[p]) begin
      @(posedge clk);
      if (++waited > PHASE_LIMIT) $fatal(1, "phase time-out draining capture in %s", what);
    end
    repeat (20) @(posedge clk);
  endtask

  // The count words of a capture in its buffer, zeros after an odd count, the
  // sentinel past the last block, and its one capture record in the ring
  task automatic check_capture(int p, int band, longint unsigned first_word, int unsigned count,
                               bit truncated, int unsigned seq, string what,
                               bit recorded = 1'b1);
    int unsigned       blocks;
    int unsigned       blanked;
    logic [15:0][63:0] beats;
    logic [15:0][63:0] expected;
    blocks  = (count + 1) / 2;
    blanked = 0;
    for (int unsigned n = 0; n < 2 * blocks; n++) begin
      logic [RING_WORD_W-1:0] data;
      data = (n < count) ? rings.word_data(band, first_word + n) : '0;
      if (n < count) blanked += $countones(rings.word_blank(band, first_word + n));
      for (int k = 0; k < 8; k++) begin
        logic [63:0] beat;
        beat = mem.read_beat(buffer_of(p) + 40'(64 * n + 8 * k));
        check(beat == data[64*k+:64], $sformatf(
              "%s: buffer word %0d beat %0d of partition %0d is 0x%016x, expected 0x%016x", what,
              n, k, p, beat, data[64*k+:64]));
      end
    end
    for (int unsigned k = 16 * blocks; k < 16 * (blocks + 1); k++) begin
      check(mem.read_beat(buffer_of(p) + 40'(8 * k)) == (SENTINEL ^ 64'(k)), $sformatf(
            "%s: partition %0d wrote past its %0d blocks at beat %0d", what, p, blocks, k));
    end
    if (recorded) begin
      for (int k = 0; k < 16; k++) begin
        beats[k] = mem.read_beat(snap_cfg[p].base + AXI_ADDR_W'(128 * snap_read[p] + 8 * k));
      end
      expected    = '0;
      expected[0] = {16'(seq), 23'h0, truncated, 6'h0, 2'(band), 1'(p), 11'h0, 4'h4};
      expected[1] = 64'(first_word * 128);
      expected[2] = 64'(buffer_of(p));
      expected[3] = 64'(count);
      expected[4] = 64'(blanked);
      for (int k = 0; k < 16; k++) begin
        check(beats[k] == expected[k], $sformatf(
              "%s: capture record word %0d of partition %0d is 0x%016x, expected 0x%016x", what,
              k, p, beats[k], expected[k]));
      end
      snap_read[p] = (snap_read[p] + 1 == snap_cfg[p].size) ? 0 : snap_read[p] + 1;
      snap_cfg[p].read_index <= RING_IDX_W'(snap_read[p]);
    end
    check(ring_statuses[p][CLASS_SNAPSHOT].write_index == RING_IDX_W'(snap_read[p]), $sformatf(
          "%s: snapshot ring of partition %0d holds more records than the capture", what, p));
    check(capture_status[p].count == RING_IDX_W'(count), $sformatf(
          "%s: CAPTURE_COUNT %0d of partition %0d, expected %0d", what, capture_status[p].count,
          p, count));
  endtask

  task automatic test_capture();
    longint unsigned first;
    longint unsigned first_b;
    int unsigned     done_before;
    int unsigned     count;
    int unsigned     drops_before;
    logic [39:0]     window_end;
    int unsigned     cut_in_block;
    int unsigned     cut_count;
    int unsigned     trials;
    snap_read = '{0, 0};

    // History capture of band 0 by A
    first = rings.written[0] - 40;
    done_before = done_events[PA];
    fill_buffer(PA, 10);
    start_capture(PA, 0, 1'b0, first, 10);
    check(capture_status[PA].busy && !capture_status[PA].refused,
          "capture A not busy, or refused, after its start");
    wait_capture(PA, "history");
    check(capture_status[PA].done && !capture_status[PA].truncated,
          $sformatf("history: status done %0d truncated %0d", capture_status[PA].done,
          capture_status[PA].truncated));
    check(done_events[PA] == done_before + 1, "history: no single snapshot_done event");
    check_capture(PA, 0, first, 10, 1'b0, 1, "history");

    // Both partitions on one band, B from the next word, odd length
    first   = rings.written[NUM_BANDS-1] - 8;
    fill_buffer(PA, 12);
    fill_buffer(PB, 7);
    rings.paused = 1'b1;
    start_capture(PA, NUM_BANDS - 1, 1'b0, first, 12);
    first_b = rings.written[NUM_BANDS-1];
    start_capture(PB, NUM_BANDS - 1, 1'b1, 0, 7);
    rings.paused = 1'b0;
    wait_capture(PA, "shared band");
    wait_capture(PB, "shared band");
    check_capture(PA, NUM_BANDS - 1, first, 12, 1'b0, 2, "shared band A");
    check_capture(PB, NUM_BANDS - 1, first_b, 7, 1'b0, 1, "shared band B, next word");

    // Refusals: while busy, with length zero, and a buffer outside the window
    first = rings.written[0] - 2;
    fill_buffer(PB, 29);
    start_capture(PB, 0, 1'b0, first, 29);
    start_capture(PB, 0, 1'b0, first, 3);
    check(capture_status[PB].refused && capture_status[PB].busy, "start while busy not refused");
    wait_capture(PB, "refusal");
    check_capture(PB, 0, first, 29, 1'b0, 2, "capture that outlived a refused start");
    start_capture(PB, 0, 1'b0, first, 0);
    check(capture_status[PB].refused && !capture_status[PB].busy, "zero length not refused");
    if (NUM_BANDS < 4) begin
      start_capture(PB, 3, 1'b0, first, 4);
      check(capture_status[PB].refused && !capture_status[PB].busy, "missing band not refused");
    end
    window_end = lock_cfg.window_base[PB] + lock_cfg.window_size[PB];
    start_capture(PB, 0, 1'b0, first, 3, window_end - 40'd128);
    check(capture_status[PB].refused && !capture_status[PB].busy,
          "three words in the last block of the window not refused");
    start_capture(PB, 0, 1'b0, first, 2, lock_cfg.window_base[PB] - 40'd128);
    check(capture_status[PB].refused && !capture_status[PB].busy,
          "buffer below the window not refused");
    start_capture(PB, 0, 1'b0, first, 2, lock_cfg.window_base[PA] + BUFFER_OFFSET);
    check(capture_status[PB].refused && !capture_status[PB].busy,
          "buffer in the other partition's window not refused");
    check(capture_status[PB].seq == 16'd2, "a refused start counted as a capture");
    start_capture(PB, 0, 1'b0, first, 2, window_end - 40'd128);
    check(!capture_status[PB].refused, "two words in the last block of the window refused");
    wait_capture(PB, "window end");
    for (int k = 0; k < 16; k++) begin
      logic [RING_WORD_W-1:0] data;
      data = rings.word_data(0, first + k / 8);
      check(mem.read_beat(window_end - 40'd128 + 40'(8 * k)) == data[64*(k%8)+:64], $sformatf(
            "window end: block beat %0d", k));
    end
    snap_read[PB] = (snap_read[PB] + 1 == snap_cfg[PB].size) ? 0 : snap_read[PB] + 1;
    snap_cfg[PB].read_index <= RING_IDX_W'(snap_read[PB]);

    // Ring overrun under a DMA stall: the capture ends truncated
    mem.aw_ready_pct = 0;
    first = rings.written[1] - 2;
    done_before = done_events[PA];
    fill_buffer(PA, 400);
    start_capture(PA, 1, 1'b0, first, 400);
    while (capture_status[PA].busy) begin
      @(posedge clk);
      if (rings.written[1] - first > 2 * rings.depth + 200) break;
    end
    mem.aw_ready_pct = 60;
    wait_capture(PA, "overrun");
    count = capture_status[PA].count;
    check(capture_status[PA].done && capture_status[PA].truncated && count > 32 && count < 400,
          $sformatf("overrun: status done %0d truncated %0d count %0d", capture_status[PA].done,
          capture_status[PA].truncated, count));
    check(done_events[PA] == done_before + 1, "overrun: no single snapshot_done event");
    check_capture(PA, 1, first, count, 1'b1, 3, "overrun");
    $display("capture: overrun after %0d words", count);

    // An error response to a block halts the snapshot ring and drops the record
    first = rings.written[0] - 6;
    drops_before = ring_statuses[PA][CLASS_SNAPSHOT].drops;
    fill_buffer(PA, 6);
    mem.error_id     = 8 | (int'(CLASS_SNAPSHOT) << 1) | PA;
    mem.error_bursts = 1;
    start_capture(PA, 0, 1'b0, first, 6);
    wait_capture(PA, "block error");
    mem.error_id     = -1;
    mem.error_bursts = 0;
    check(ring_statuses[PA][CLASS_SNAPSHOT].halted && dma_errors[PA] == 1 && dma_errors[PB] == 0,
          $sformatf("block error: halted %0d, dma_error events A %0d B %0d",
          ring_statuses[PA][CLASS_SNAPSHOT].halted, dma_errors[PA], dma_errors[PB]));
    check(ring_statuses[PA][CLASS_SNAPSHOT].drops == drops_before + 1 && capture_status[PA].done,
          "block error: capture record not dropped and counted");
    check(ring_statuses[PA][CLASS_SNAPSHOT].write_index == RING_IDX_W'(snap_read[PA]),
          "block error: capture record exposed behind a failed block");
    begin
      int unsigned clocks;
      run_soft_reset(PA, clocks);
    end
    snap_read[PA] = 0;
    dma_errors    = '{0, 0};

    // Soft reset in mid-capture
    start_capture(PB, 1, 1'b1, 0, 100);
    repeat (300) @(posedge clk);
    begin
      int unsigned clocks;
      run_soft_reset(PB, clocks);
      check(!capture_status[PB].busy && capture_status[PB].count == 0,
            "soft reset left the capture running");
    end
    snap_read[PB] = 0;
    fill_buffer(PB, 3);
    rings.paused = 1'b1;
    first = rings.written[0];
    start_capture(PB, 0, 1'b1, 0, 3);
    rings.paused = 1'b0;
    wait_capture(PB, "after soft reset");
    check(capture_status[PB].done && capture_status[PB].count == 3, "capture after soft reset");
    check_capture(PB, 0, first, 3, 1'b0, 1, "after soft reset");

    // Overrun inside a block
    // A fast writer laps the capture. The word count is the ring model's first
    // flagged word, and the trials go on until that word is the second of a block.
    rings.word_clocks = 2;
    cut_in_block = 0;
    trials = 0;
    for (int trial = 0; trial < 16 && cut_in_block == 0; trial++) begin
      trials++;
      fill_buffer(PB, 40);
      rings.flag_seen[0] = 1'b0;
      first = rings.written[0] - 56;
      start_capture(PB, 0, 1'b0, first, 40);
      wait_capture(PB, "overrun in a block");
      check(rings.flag_seen[0], "overrun in a block: the ring model flagged no read");
      cut_count = int'(rings.flag_word[0] - first);
      check(capture_status[PB].done && capture_status[PB].truncated, $sformatf(
            "overrun in a block: status done %0d truncated %0d", capture_status[PB].done,
            capture_status[PB].truncated));
      check_capture(PB, 0, first, cut_count, 1'b1, 2 + trial, "overrun in a block");
      cut_in_block += cut_count % 2;
    end
    rings.word_clocks = 24;
    check(cut_in_block != 0, "overrun in a block: no trial was cut inside a block");
    $display("capture: overrun inside a block after %0d trials", trials);
    check(early_records == 0, $sformatf("%0d capture records answered before their blocks",
          early_records));
    // A: 10, 12, the overrun, then 6 words; B: 7, 29, 2, the reset capture, 3 words, then
    // the overrun trials
    check(block_issued[PA] == 5 + 6 + (count + 1) / 2 + 3 && block_issued[PB] >= 4 + 15 + 1 + 2,
          $sformatf("blocks issued: A %0d, B %0d", block_issued[PA], block_issued[PB]));
    check(mem.protocol_errors == 0, "memory saw protocol errors in the capture test");
    $display("capture: ring model served %0d reads, %0d and %0d blocks written", rings.reads,
             block_issued[PA], block_issued[PB]);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    string       test;
    seed = seed_from_plusargs("dma_rings");
    void'($urandom(seed));
    restart_accounting(PA);
    restart_accounting(PB);
    delivered                      = '{0, 0};
    marks_seen                     = '{0, 0};

    lock_cfg.window_base[PA]       = WINDOW_A;
    lock_cfg.window_size[PA]       = 40'h10_0000;
    lock_cfg.window_base[PB]       = WINDOW_B;
    lock_cfg.window_size[PB]       = 40'h10_0000;
    regulator_setting = {6{REGULATOR_RESET}};

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    configure(PA, RING_A, SIZE_A);
    configure(PB, RING_B, SIZE_B);

    // A ring outside its window never becomes active
    ring_cfg[PB].base <= WINDOW_A;
    repeat (4) @(posedge clk);
    check(ring_status[PB].window_error && !ring_status[PB].active, "window check missed");
    ring_cfg[PB].base <= RING_B;
    repeat (4) @(posedge clk);
    check(ring_status[PB].active && !ring_status[PB].window_error, "ring B not active");

    configure_class(PA, CLASS_PEAK, WINDOW_A + 40'h8000, 32);
    configure_class(PB, CLASS_PEAK, WINDOW_B + 40'h8000, 32);
    configure_class(PA, CLASS_SNAPSHOT, WINDOW_A + 40'h1_0000, 512);
    configure_class(PB, CLASS_SNAPSHOT, WINDOW_B + 40'h1_0000, 512);
    restart_peaks(PA);
    restart_peaks(PB);
    peaks_seen = '{0, 0};

    if (!$value$plusargs("test=%s", test)) test = "rings";
    $display("test %s", test);
    case (test)
      "rings": begin
        phase_steady();
        check_no_busy("before slow");
        phase_slow();
        check_no_busy("before ring_full");
        phase_ring_full();
        check_no_busy("before error");
        phase_error();
        check_no_busy("before soft_reset");
        phase_soft_reset();
        check_no_busy("before reset_storm");
        phase_reset_storm();
        check_no_busy("before time_marks");
        phase_time_marks();
        check_no_busy("before regulator");
        phase_regulator();
        check_no_busy("before alternation");
        phase_alternation();
        check_no_busy("rings");
        phase_core_reset();
      end
      "classes": test_classes();
      "reads":   test_reads();
      "release": test_release();
      "restart": test_restart();
      "capture": test_capture();
      default:   $fatal(1, "unknown test %s", test);
    endcase

    check(mem.protocol_errors == 0, $sformatf("memory saw %0d protocol errors", mem.protocol_errors
          ));
    $display("memory: %0d bursts, %0d beats, longest AW wait %0d, W gap %0d, B latency %0d",
             mem.bursts, mem.beats, mem.aw_wait_max, mem.w_gap_max, mem.b_latency_seen);
    $display("checks %0d, errors %0d, busy checks after a taken record %0d", checks, errors,
             taken_checked);
    check(taken_total == 0 || taken_checked != 0,
          "no record was taken with its channel's current generation");
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
