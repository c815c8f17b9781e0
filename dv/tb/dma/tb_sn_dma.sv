// =============================================================================
// tb_sn_dma.sv : dump rings under backpressure, errors and resets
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
  localparam int unsigned PB = 1;

  // Fence bound: bursts in flight, beats per burst and pipeline allowance
  localparam int unsigned FENCE_BURSTS = 8;
  localparam int unsigned FENCE_ALLOWANCE = 48;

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
  sn_record_t          [1:0] record = '0;
  logic                [1:0] record_ready;
  sn_time_mark_t             time_mark = '0;
  logic                [1:0] tm_enable = '0;
  sn_lock_cfg_t              lock_cfg = '0;
  sn_dma_ring_cfg_t    [1:0] ring_cfg = '0;
  sn_dma_ring_status_t [1:0] ring_status;
  logic                [1:0] soft_reset = '0;
  logic                [1:0] soft_reset_idle;
  sn_events_t          [1:0] events;
  sn_axi_req_t               mem_req;
  sn_axi_rsp_t               mem_rsp;

  sn_dma dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .record_i         (record),
      .record_ready_o   (record_ready),
      .time_mark_i      (time_mark),
      .tm_enable_i      (tm_enable),
      .lock_cfg_i       (lock_cfg),
      .ring_cfg_i       (ring_cfg),
      .ring_status_o    (ring_status),
      .soft_reset_i     (soft_reset),
      .soft_reset_idle_o(soft_reset_idle),
      .events_o         (events),
      .mem_req_o        (mem_req),
      .mem_rsp_i        (mem_rsp)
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

  for (genvar p = 0; p < 2; p++) begin : g_producer
    initial begin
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
          record[p].chan  <= CHAN_W'(seq_next[p] % 97);
          record[p].gen   <= GEN_W'(seq_next[p]);
          record[p].data  <= dump_data(p, seq_next[p]);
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
  bit          expected_halt[2];
  int unsigned full_events  [2];
  int unsigned error_events [2];
  int unsigned aw_count     [2];
  longint      aw_first     [2];
  longint      aw_last      [2];
  int unsigned aw_order     [$];

  initial begin
    expected_widx = '{0, 0};
    expected_halt = '{0, 0};
    full_events   = '{0, 0};
    error_events  = '{0, 0};
    aw_count      = '{0, 0};
    forever begin
      @(cb);
      if (rst_n) begin
        for (int p = 0; p < 2; p++) begin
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
        if (cb.mem_rsp.bvalid && cb.mem_req.bready) begin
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
    check(skipped[p] + marks_lost[p] == ring_status[p].drops, $sformatf(
          "%s: partition %0d skipped %0d records, lost %0d marks, drop count %0d",
          phase,
          p,
          skipped[p],
          marks_lost[p],
          ring_status[p].drops
          ));
    check(marks_expected[p].size() == 0, $sformatf(
          "%s: partition %0d has %0d time marks undelivered", phase, p, marks_expected[p].size()));
  endtask

  // Soft reset as the register unit runs it: settings held cleared until idle
  task automatic run_soft_reset(int p, output int unsigned clocks);
    sn_dma_ring_cfg_t saved;
    saved = ring_cfg[p];
    soft_reset[p] <= 1'b1;
    ring_cfg[p]   <= '0;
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
    soft_reset[p] <= 1'b0;
    @(posedge clk);
    ring_cfg[p] <= saved;
    ring_cfg[p].read_index <= '0;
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
    lock_cfg.regulator[CLASS_DUMP] = {16'h0100, 16'd2};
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
    lock_cfg.regulator[CLASS_DUMP] = 32'h1000_0008;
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
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned seed;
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
    lock_cfg.regulator[CLASS_DUMP] = 32'h1000_0008;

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

    phase_steady();
    phase_slow();
    phase_ring_full();
    phase_error();
    phase_soft_reset();
    phase_reset_storm();
    phase_time_marks();
    phase_regulator();
    phase_alternation();
    phase_core_reset();

    check(mem.protocol_errors == 0, $sformatf("memory saw %0d protocol errors", mem.protocol_errors
          ));
    $display("memory: %0d bursts, %0d beats, longest AW wait %0d, W gap %0d, B latency %0d",
             mem.bursts, mem.beats, mem.aw_wait_max, mem.w_gap_max, mem.b_latency_seen);
    $display("checks %0d, errors %0d", checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
