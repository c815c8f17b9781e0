// =============================================================================
// tb_sn_top_env.sv : self-test of the top-level bench models
// =============================================================================
`timescale 1ns / 1ps

module tb_sn_top_env;

  import sn_pkg::*;
  import sn_top_tb_pkg::*;

  localparam int unsigned WATCHDOG_LIMIT = 400000;
  localparam int unsigned FE_BANDS       = 2;
  localparam int unsigned GAIN_STEPS     = 4;
  localparam int unsigned GAINS[GAIN_STEPS] = '{96, 128, 160, 200};

  logic            clk;
  logic            rst_n;
  longint unsigned cycle;
  int unsigned     checks;
  int unsigned     errors;
  sn_rng           rng;

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD_NS / 2.0) clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (WATCHDOG_LIMIT) @(posedge clk);
    $fatal(1, "watchdog: self-test not done after %0d clocks", WATCHDOG_LIMIT);
  end

  function automatic void check(bit ok, string text);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", text);
    end
  endfunction

  // ===========================================================================
  // Models under test
  // ===========================================================================
  sn_axi_req_t  axi_req;
  sn_axi_rsp_t  axi_rsp;
  sn_axil_req_t axil_req;
  sn_axil_rsp_t axil_rsp;
  logic         axil_blocked;

  sn_axi_mem_model u_mem (
    .clk_i (clk),
    .rst_ni(rst_n),
    .req_i (axi_req),
    .rsp_o (axi_rsp)
  );

  sn_axi_checker u_checker (
    .clk_i (clk),
    .rst_ni(rst_n),
    .req_i (axi_req),
    .rsp_i (axi_rsp)
  );

  sn_axil_host #(
    .NAME("host")
  ) u_host (
    .clk_i    (clk),
    .blocked_i(axil_blocked),
    .req_o    (axil_req),
    .rsp_i    (axil_rsp)
  );

  sn_axil_sub_model u_sub (
    .clk_i    (clk),
    .blocked_i(axil_blocked),
    .req_i    (axil_req),
    .rsp_o    (axil_rsp)
  );

  logic           [FE_BANDS-1:0][GAIN_W-1:0] fe_gain;
  logic           [FE_BANDS-1:0]             fe_valid;
  sn_raw_sample_t [FE_BANDS-1:0]             fe_sample;

  sn_fe_model #(
    .BAND    (0),
    .RATE_DIV(4)
  ) u_fe0 (
    .clk_i   (clk),
    .gain_i  (fe_gain[0]),
    .valid_o (fe_valid[0]),
    .sample_o(fe_sample[0])
  );

  sn_fe_model #(
    .BAND    (2),
    .RATE_DIV(2)
  ) u_fe2 (
    .clk_i   (clk),
    .gain_i  (fe_gain[1]),
    .valid_o (fe_valid[1]),
    .sample_o(fe_sample[1])
  );

  // ===========================================================================
  // AXI4 manager driving the memory model
  // ===========================================================================
  logic                  awvalid;
  logic [AXI_ID_W-1:0]   awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0]            awlen;
  logic [2:0]            awsize;
  logic                  wvalid;
  logic [AXI_DATA_W-1:0] wdata;
  logic [7:0]            wstrb;
  logic                  wlast;
  logic                  bready;
  logic                  arvalid;
  logic [AXI_ID_W-1:0]   arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [7:0]            arlen;
  logic                  rready;

  always_comb begin
    axi_req         = '0;
    axi_req.awvalid = awvalid;
    axi_req.awid    = awid;
    axi_req.awaddr  = awaddr;
    axi_req.awlen   = awlen;
    axi_req.awsize  = awsize;
    axi_req.awburst = 2'b01;
    axi_req.wvalid  = wvalid;
    axi_req.wdata   = wdata;
    axi_req.wstrb   = wstrb;
    axi_req.wlast   = wlast;
    axi_req.bready  = bready;
    axi_req.arvalid = arvalid;
    axi_req.arid    = arid;
    axi_req.araddr  = araddr;
    axi_req.arlen   = arlen;
    axi_req.arsize  = 3'd3;
    axi_req.arburst = 2'b01;
    axi_req.rready  = rready;
  end

  sn_axi_burst sent[$];
  sn_axi_burst data_queue[$];
  int unsigned responses;
  int unsigned slverr_seen;

  function automatic sn_axi_burst random_burst(int unsigned index);
    sn_axi_burst burst;
    int unsigned beats;
    burst       = new();
    beats       = rng.range(1, 16);
    burst.id    = AXI_ID_W'(rng.below(16));
    burst.beats = beats;
    // Bursts of at most 16 beats starting at 128-byte boundaries never cross 4 KB
    burst.addr  = AXI_ADDR_W'(40'h10_0000_0000 + 40'(index) * 128);
    for (int unsigned i = 0; i < beats; i++) begin
      burst.data.push_back({rng.next32(), rng.next32()});
    end
    burst.resp = RESP_OKAY;
    return burst;
  endfunction

  // Manager signals change on the falling edge; ready and response signals are
  // read a quarter period later, then the rising edge completes the handshake
  task automatic await(int kind);
    bit done;
    forever begin
      #(CLK_PERIOD_NS / 4.0);
      case (kind)
        0:       done = axi_rsp.awready;
        1:       done = axi_rsp.wready;
        2:       done = axi_rsp.bvalid;
        3:       done = axi_rsp.arready;
        default: done = axi_rsp.rvalid;
      endcase
      if (done) break;
      @(negedge clk);
    end
  endtask

  task automatic send_aw(sn_axi_burst burst);
    repeat (rng.below(4)) @(posedge clk);
    @(negedge clk);
    awvalid = 1'b1;
    awid    = burst.id;
    awaddr  = burst.addr;
    awlen   = 8'(burst.beats - 1);
    awsize  = 3'd3;
    await(0);
    @(negedge clk);
    awvalid = 1'b0;
  endtask

  // Writes with W ahead of, together with or behind AW
  task automatic write_phase(int unsigned count, int unsigned first);
    fork
      begin
        for (int unsigned k = 0; k < count; k++) begin
          sn_axi_burst burst;
          burst = random_burst(first + k);
          sent.push_back(burst);
          data_queue.push_back(burst);
          send_aw(burst);
        end
      end
      begin
        for (int unsigned k = 0; k < count; k++) begin
          sn_axi_burst burst;
          while (data_queue.size() == 0) @(posedge clk);
          burst = data_queue.pop_front();
          @(negedge clk);
          for (int unsigned i = 0; i < burst.beats; i++) begin
            int unsigned gap;
            gap = rng.below(3);
            if (gap != 0) begin
              wvalid = 1'b0;
              repeat (gap) @(negedge clk);
            end
            wvalid = 1'b1;
            wdata  = burst.data[i];
            wstrb  = 8'hff;
            wlast  = (i + 1 == burst.beats);
            await(1);
            @(negedge clk);
          end
          wvalid = 1'b0;
          wlast  = 1'b0;
        end
      end
      begin
        for (int unsigned k = 0; k < count; k++) begin
          logic [1:0] resp;
          repeat (rng.below(5)) @(posedge clk);
          @(negedge clk);
          bready = 1'b1;
          await(2);
          resp = axi_rsp.bresp;
          @(negedge clk);
          bready = 1'b0;
          responses++;
          if (resp == RESP_SLVERR) slverr_seen++;
        end
      end
    join
  endtask

  task automatic read_back(sn_axi_burst burst, logic [1:0] want_resp);
    repeat (rng.below(4)) @(posedge clk);
    @(negedge clk);
    arvalid = 1'b1;
    arid    = burst.id;
    araddr  = burst.addr;
    arlen   = 8'(burst.beats - 1);
    await(3);
    @(negedge clk);
    arvalid = 1'b0;
    for (int unsigned i = 0; i < burst.beats; i++) begin
      repeat (rng.below(3)) @(posedge clk);
      @(negedge clk);
      rready = 1'b1;
      await(4);
      check(axi_rsp.rid == burst.id && axi_rsp.rresp == want_resp &&
            axi_rsp.rlast == (i == burst.beats - 1) &&
            (want_resp != RESP_OKAY || axi_rsp.rdata == burst.data[i]),
            $sformatf("read 0x%010x beat %0d: id %0d resp %0d last %0d data 0x%016x", burst.addr,
                      i, axi_rsp.rid, axi_rsp.rresp, axi_rsp.rlast, axi_rsp.rdata));
      @(negedge clk);
      rready = 1'b0;
    end
  endtask

  // Every completed burst is recorded once, in AW order, as sent
  task automatic check_records(logic [AXI_ADDR_W-1:0] error_base, logic [AXI_ADDR_W-1:0] error_limit);
    sn_axi_burst seen;
    while (sent.size() != 0) begin
      sn_axi_burst want;
      bit          in_range;
      want = sent.pop_front();
      check(u_mem.completed.try_get(seen) != 0, $sformatf("burst 0x%010x not recorded", want.addr));
      if (seen == null) return;
      in_range = want.addr >= error_base && want.addr < error_limit;
      check(seen.addr == want.addr && seen.id == want.id && seen.beats == want.beats &&
            seen.data == want.data && seen.resp == (in_range ? RESP_SLVERR : RESP_OKAY) &&
            seen.aw_cycle <= seen.b_cycle && seen.last_w_cycle <= seen.b_cycle,
            $sformatf("record of 0x%010x differs: addr 0x%010x id %0d beats %0d resp %0d",
                      want.addr, seen.addr, seen.id, seen.beats, seen.resp));
      if (seen.resp == RESP_OKAY) begin
        foreach (want.data[i]) begin
          check(u_mem.peek(want.addr + 40'(8 * i)) == want.data[i],
                $sformatf("memory at 0x%010x not written", want.addr + 40'(8 * i)));
        end
      end
    end
    check(u_mem.completed.num() == 0, "memory model recorded bursts that were not sent");
  endtask

  // ===========================================================================
  // Memory model phases
  // ===========================================================================
  task automatic memory_tests();
    logic [AXI_ADDR_W-1:0] error_base;
    logic [AXI_ADDR_W-1:0] error_limit;
    longint unsigned       start;
    longint unsigned       beats;

    // Random traffic with backpressure and an error range
    error_base        = 40'h10_0000_0000 + 40'd10 * 128;
    error_limit       = 40'h10_0000_0000 + 40'd14 * 128;
    u_mem.error_base  = error_base;
    u_mem.error_limit = error_limit;
    write_phase(60, 0);
    check(responses == 60, $sformatf("%0d write responses for 60 bursts", responses));
    check(slverr_seen == 4, $sformatf("%0d SLVERR responses, expected 4", slverr_seen));
    for (int unsigned k = 0; k < 60; k += 7) begin
      bit in_range;
      in_range = sent[k].addr >= error_base && sent[k].addr < error_limit;
      if (!in_range) read_back(sent[k], RESP_OKAY);
    end
    check_records(error_base, error_limit);

    // Counted error injection on writes and reads
    u_mem.error_base   = '1;
    u_mem.error_limit  = '0;
    u_mem.write_errors = 2;
    slverr_seen        = 0;
    write_phase(5, 100);
    check(slverr_seen == 2, $sformatf("%0d SLVERR after write_errors = 2", slverr_seen));
    while (sent.size() != 0) void'(sent.pop_front());
    while (u_mem.completed.num() != 0) begin
      sn_axi_burst drop;
      void'(u_mem.completed.try_get(drop));
    end
    begin
      sn_axi_burst probe;
      probe = random_burst(104);
      probe.data.delete();
      for (int unsigned i = 0; i < probe.beats; i++) probe.data.push_back('0);
      u_mem.read_errors = 1;
      read_back(probe, RESP_SLVERR);
    end

    // Slow mode: one beat in four clocks on average under constant wvalid
    u_mem.slow_mode(1'b1);
    start = cycle;
    beats = u_mem.write_beats;
    write_phase(40, 200);
    beats = u_mem.write_beats - beats;
    check(real'(cycle - start) / real'(beats) > 3.3 && real'(cycle - start) / real'(beats) < 5.5,
          $sformatf("slow mode: %0d beats in %0d clocks", beats, cycle - start));
    u_mem.slow_mode(1'b0);
    while (sent.size() != 0) void'(sent.pop_front());
  endtask

  // Each rule is broken once on purpose and must be counted
  task automatic checker_tests();
    int unsigned baseline[AXI_RULES];

    u_checker.quiet    = 1'b1;
    u_mem.stall_writes = 1'b1;
    u_mem.stall_reads  = 1'b1;
    repeat (4) @(negedge clk);
    foreach (baseline[k]) baseline[k] = u_checker.count[k];

    awvalid = 1'b1;
    awaddr  = 40'h20_0000_0000;
    awlen   = 8'd3;
    @(negedge clk);
    awvalid = 1'b0;
    @(negedge clk);
    @(negedge clk);
    check(u_checker.count[AW_STABLE] > baseline[AW_STABLE],
          "AW dropped before ready not caught");

    wvalid = 1'b1;
    wstrb  = 8'hff;
    wdata  = 64'd1;
    @(negedge clk);
    wdata = 64'd2;
    @(negedge clk);
    wvalid = 1'b0;
    @(negedge clk);
    @(negedge clk);
    check(u_checker.count[W_STABLE] > baseline[W_STABLE],
          "W changed before ready not caught");

    awvalid = 1'b1;
    awaddr  = 40'h20_0000_0fc0;
    awlen   = 8'd15;
    awsize  = 3'd2;
    @(negedge clk);
    @(negedge clk);
    awvalid = 1'b0;
    awsize  = 3'd3;
    @(negedge clk);
    check(u_checker.count[AW_BOUNDARY] > baseline[AW_BOUNDARY],
          "4 KB crossing not caught");
    check(u_checker.count[AW_FORM] > baseline[AW_FORM],
          "narrow write burst not caught");

    wvalid = 1'b1;
    wstrb  = 8'h0f;
    @(negedge clk);
    @(negedge clk);
    wvalid = 1'b0;
    wstrb  = 8'hff;
    @(negedge clk);
    check(u_checker.count[W_STROBE] > baseline[W_STROBE],
          "partial strobes not caught");

    // A four-beat burst ended after two beats
    u_mem.stall_writes = 1'b0;
    u_mem.aw_ready_pct = 100;
    u_mem.w_ready_pct  = 100;
    repeat (2) @(negedge clk);
    awvalid = 1'b1;
    awaddr  = 40'h20_0000_1000;
    awlen   = 8'd3;
    await(0);
    @(negedge clk);
    awvalid = 1'b0;
    for (int i = 0; i < 2; i++) begin
      wvalid = 1'b1;
      wlast  = (i == 1);
      await(1);
      @(negedge clk);
    end
    wvalid = 1'b0;
    wlast  = 1'b0;
    repeat (2) @(negedge clk);
    check(u_checker.count[W_LAST] > baseline[W_LAST],
          "early WLAST not caught");

    foreach (baseline[k]) begin
      if (k != AW_STABLE && k != W_STABLE && k != AW_BOUNDARY &&
          k != AW_FORM && k != W_STROBE && k != W_LAST) begin
        check(u_checker.count[k] == baseline[k],
              $sformatf("rule %0d counted without a violation", k));
      end
    end
  endtask

  // ===========================================================================
  // AXI4-Lite host against the register file
  // ===========================================================================
  task automatic host_tests();
    logic [31:0] shadow[64];
    foreach (shadow[i]) shadow[i] = 32'h5eed_0000 + i;
    for (int unsigned k = 0; k < 200; k++) begin
      int unsigned word;
      word = rng.below(72);
      case (rng.below(3))
        0: begin
          logic [31:0] value;
          value = rng.next32();
          if (word < 64) begin
            u_host.write_ok(18'(4 * word), value);
            shadow[word] = value;
          end else begin
            u_host.write_expect(18'(4 * word), value, RESP_SLVERR);
          end
        end
        default: begin
          logic [31:0] value;
          if (word < 64) begin
            u_host.read_check(18'(4 * word), shadow[word]);
          end else begin
            u_host.read_expect(18'(4 * word), value, RESP_SLVERR);
          end
        end
      endcase
    end
    check(u_host.checks >= 200 && u_host.errors == 0,
          $sformatf("host: %0d checks, %0d errors", u_host.checks, u_host.errors));
  endtask

  // ===========================================================================
  // Front-end models against the NumPy quantizer
  // ===========================================================================
  int          expect_i[FE_BANDS][GAIN_STEPS][$];
  int          expect_q[FE_BANDS][GAIN_STEPS][$];
  int unsigned gain_step[FE_BANDS];
  int unsigned played[FE_BANDS];
  longint      last_strobe[FE_BANDS];
  int unsigned interval_count[FE_BANDS][8];
  bit          fe_checking;

  function automatic void load_expect(int unsigned band, int unsigned file_band);
    for (int unsigned g = 0; g < GAIN_STEPS; g++) begin
      int    fd;
      int    i_value;
      int    q_value;
      string path;
      path = $sformatf("band%0d_g%0d.txt", file_band, GAINS[g]);
      fd   = $fopen(path, "r");
      if (fd == 0) $fatal(1, "cannot open %s", path);
      while ($fscanf(fd, "%d %d\n", i_value, q_value) == 2) begin
        expect_i[band][g].push_back(i_value);
        expect_q[band][g].push_back(q_value);
      end
      $fclose(fd);
    end
  endfunction

  // The gain index in force in the clock before each strobe
  int unsigned gain_prev[FE_BANDS];

  always @(posedge clk) begin
    for (int b = 0; b < FE_BANDS; b++) begin
      if (fe_checking && fe_valid[b]) begin
        int unsigned index;
        index = played[b] % expect_i[b][gain_prev[b]].size();
        check(fe_sample[b].i == 4'(expect_i[b][gain_prev[b]][index]) &&
              fe_sample[b].q == 4'(expect_q[b][gain_prev[b]][index]),
              $sformatf("band %0d sample %0d at gain %0d: %0d %0d, NumPy %0d %0d", b,
                        played[b], GAINS[gain_prev[b]], fe_sample[b].i, fe_sample[b].q,
                        expect_i[b][gain_prev[b]][index], expect_q[b][gain_prev[b]][index]));
        if (played[b] != 0) begin
          interval_count[b][(cycle - last_strobe[b] > 7) ? 7 : cycle - last_strobe[b]]++;
        end
        last_strobe[b] = cycle;
        played[b]++;
      end
      gain_prev[b] = gain_step[b];
    end
  end

  task automatic fe_tests();
    load_expect(0, 0);
    load_expect(1, 2);
    u_fe0.load("band0.txt");
    u_fe2.load("band2.txt");
    for (int b = 0; b < FE_BANDS; b++) begin
      gain_step[b] = 1;
      fe_gain[b]   = GAIN_W'(GAINS[1]);
    end
    @(negedge clk);
    fe_checking = 1'b1;
    u_fe0.start(3);
    u_fe2.start(0);

    // Gain changes at random clocks, a missing and an extra strobe per band
    for (int unsigned k = 0; k < 320; k++) begin
      repeat (rng.range(1, 200)) @(posedge clk);
      @(negedge clk);
      for (int b = 0; b < FE_BANDS; b++) begin
        gain_step[b] = rng.below(GAIN_STEPS);
        fe_gain[b]   = GAIN_W'(GAINS[gain_step[b]]);
      end
      if (k == 100) begin
        u_fe0.drop_strobe();
        u_fe2.drop_strobe();
      end
      if (k == 200) begin
        u_fe0.extra_strobe();
        u_fe2.extra_strobe();
      end
    end
    u_fe0.stop();
    u_fe2.stop();
    repeat (8) @(posedge clk);
    fe_checking = 1'b0;

    // Band 0 at R = 4: intervals of 4, one of 8, and one 1 + 3 pair
    check(interval_count[0][8 - 1] == 1 && interval_count[0][1] == 1 &&
          interval_count[0][3] == 1 && interval_count[0][4] == played[0] - 4,
          $sformatf("band 0 intervals 1:%0d 3:%0d 4:%0d 7+:%0d of %0d", interval_count[0][1],
                    interval_count[0][3], interval_count[0][4], interval_count[0][7], played[0]));
    // Band 2 at R = 2: the extra strobe splits one interval into 1 + 1
    check(interval_count[1][4] == 1 && interval_count[1][1] == 2 &&
          interval_count[1][2] == played[1] - 4,
          $sformatf("band 2 intervals 1:%0d 2:%0d 4:%0d of %0d", interval_count[1][1],
                    interval_count[1][2], interval_count[1][4], played[1]));
    // Both files wrap around at least once
    check(played[0] > u_fe0.file_i.size() && played[1] > u_fe2.file_i.size(),
          $sformatf("only %0d and %0d samples played", played[0], played[1]));
  endtask

  // ===========================================================================
  // Dump scoreboard on synthetic bursts
  // ===========================================================================
  function automatic sn_axi_burst dump_burst(int unsigned index, sn_part_e part, int unsigned chan,
                                             int unsigned epoch, longint unsigned b_cycle);
    sn_axi_burst burst;
    burst         = new();
    burst.addr    = 40'h30_0000_0000 + 40'(part) * 40'h1_0000 + 40'(index) * 128;
    burst.beats   = RECORD_BEATS;
    burst.resp    = RESP_OKAY;
    burst.b_cycle = b_cycle;
    burst.data.push_back({32'(epoch), 16'd0, 1'(part), 7'(chan), 8'h01});
    for (int i = 1; i < RECORD_BEATS; i++) burst.data.push_back({32'(epoch), 32'(i)});
    return burst;
  endfunction

  function automatic sn_record dump_expect(sn_axi_burst burst, longint unsigned end_cycle);
    sn_record record;
    record           = new();
    record.part      = sn_part_e'(burst.data[0][15]);
    record.stream    = burst.data[0][14:8];
    record.order     = burst.data[0][63:32];
    record.end_cycle = end_cycle;
    foreach (burst.data[i]) record.data[64*i+:64] = burst.data[i];
    return record;
  endfunction

  // Each rule is broken once and must add exactly one error
  function automatic void board_tests();
    sn_dump_board board;
    sn_axi_burst  bursts[6];
    int unsigned  errors_before;

    board       = new();
    board.quiet = 1'b1;
    board.set_ring(PART_A, 40'h30_0000_0000, 64);
    board.set_ring(PART_B, 40'h30_0001_0000, 64);

    // Channel 5 of A epochs 10..13, channel 5 of B epoch 10
    bursts[0] = dump_burst(0, PART_A, 5, 10, 1000);
    bursts[1] = dump_burst(1, PART_A, 5, 11, 2000);
    bursts[2] = dump_burst(2, PART_A, 5, 12, 3000);
    bursts[3] = dump_burst(3, PART_A, 5, 13, 300000);
    bursts[4] = dump_burst(0, PART_B, 5, 10, 1500);
    bursts[5] = dump_burst(1, PART_A, 5, 14, 4000);
    for (int k = 0; k < 5; k++) board.expect_record(dump_expect(bursts[k], 500 * k));
    board.expect_record(dump_expect(bursts[5], 3500));

    board.observe(bursts[0]);
    board.observe(bursts[4]);
    check(board.errors == 0 && board.checks == 2, "dump board: clean records counted as errors");

    errors_before = board.errors;
    board.observe(bursts[0]);
    check(board.errors == errors_before + 1, "dump board: duplicate not caught");

    errors_before = board.errors;
    bursts[1].data[7] ^= 64'h1;
    board.observe(bursts[1]);
    check(board.errors == errors_before + 1, "dump board: data mismatch not caught");

    errors_before = board.errors;
    board.observe(bursts[3]);
    check(board.errors == errors_before + 2, "dump board: missing epoch 12 and late epoch 13 not caught");

    errors_before = board.errors;
    board.observe(bursts[2]);
    check(board.errors == errors_before + 1, "dump board: epoch after a later one not caught");

    errors_before = board.errors;
    bursts[5].addr += 40'd8;
    board.observe(bursts[5]);
    check(board.errors == errors_before + 1, "dump board: record off its ring slot not caught");

    // A's epoch 14 (its burst was refused) and B's epoch 11 never arrive
    errors_before = board.errors;
    board.expect_record(dump_expect(dump_burst(2, PART_B, 5, 11, 0), 10000));
    board.check_overdue(10000 + DUMP_LATENCY);
    check(board.errors == errors_before + 1, "dump board: record overdue before its deadline");
    board.check_overdue(10000 + DUMP_LATENCY + 1);
    check(board.errors == errors_before + 2, "dump board: record that never arrived not caught");
  endfunction

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    rng          = new({seed_name("top_env"), "/bench"});
    rst_n        = 1'b0;
    axil_blocked = 1'b1;
    awvalid      = 1'b0;
    wvalid       = 1'b0;
    bready       = 1'b0;
    arvalid      = 1'b0;
    rready       = 1'b0;
    awsize       = 3'd3;
    wstrb        = 8'hff;
    wlast        = 1'b0;
    fe_checking  = 1'b0;
    fe_gain      = '0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n        = 1'b1;
    axil_blocked = 1'b0;
    repeat (2) @(posedge clk);

    fork
      memory_tests();
      host_tests();
      fe_tests();
    join
    check(u_checker.count.sum() == 0, "protocol violations in clean traffic");
    checker_tests();
    board_tests();

    $display("self-test: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 100) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
