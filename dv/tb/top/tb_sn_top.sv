// =============================================================================
// tb_sn_top.sv : top-level testbench of the measurement engine
// =============================================================================
`timescale 1ns / 1ps

module tb_sn_top
  import sn_pkg::*;
  import sn_build_pkg::*;
  import sn_top_tb_pkg::*;
  import sn_sample_model_pkg::*;
  import sn_reg_map_pkg::*;
(
  input  logic                                       clk,
  output logic                                       rst_n,
  output logic           [NUM_BANDS-1:0]             band_valid,
  output sn_raw_sample_t [NUM_BANDS-1:0]             band_sample,
  input  logic           [NUM_BANDS-1:0][GAIN_W-1:0] band_gain,
  output sn_axil_req_t                               host_a_req,
  input  sn_axil_rsp_t                               host_a_rsp,
  output sn_axil_req_t                               host_b_req,
  input  sn_axil_rsp_t                               host_b_rsp,
  output sn_axil_req_t                               lock_req,
  input  sn_axil_rsp_t                               lock_rsp,
  input  sn_axi_req_t                                mem_req,
  output sn_axi_rsp_t                                mem_rsp,
  input  logic           [1:0]                       irq,
  input  logic                                       pps,
  output logic                                       time_mark
);

  localparam int unsigned NB = NUM_BANDS;

  // ===========================================================================
  // Reset and watchdog
  // ===========================================================================
  bit              selected = bench_selected("top");
  longint unsigned max_cycles;
  longint unsigned cycle;

  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) begin
      max_cycles = 2_000_000;
    end
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > max_cycles) begin
        $fatal(1, "watchdog: test not done after %0d clocks", max_cycles);
      end
    end
  end

  // ===========================================================================
  // Outside devices
  // ===========================================================================
  logic port_blocked;

  // Front-end controls pass through a queue, because a generate block can be
  // named only with a constant index
  typedef enum int {
    FE_START,
    FE_STOP,
    FE_DROP,
    FE_EXTRA
  } sn_fe_request_e;

  typedef struct {
    sn_fe_request_e kind;
    int unsigned    delay;
  } sn_fe_request_t;

  sn_fe_request_t fe_requests[NB][$];

  for (genvar b = 0; b < NB; b++) begin : g_fe
    sn_fe_model #(
      .BAND    (b),
      .RATE_DIV(BAND_RATE_DIV[b])
    ) u_fe (
      .clk_i   (clk),
      .gain_i  (band_gain[b]),
      .valid_o (band_valid[b]),
      .sample_o(band_sample[b])
    );

    initial if (selected) u_fe.load($sformatf("band%0d.txt", b));

    always @(negedge clk) begin
      while (fe_requests[b].size() != 0) begin
        sn_fe_request_t request;
        request = fe_requests[b].pop_front();
        case (request.kind)
          FE_START: u_fe.start(request.delay);
          FE_STOP:  u_fe.stop();
          FE_DROP:  u_fe.drop_strobe();
          default:  u_fe.extra_strobe();
        endcase
      end
    end
  end

  sn_axi_mem_model u_mem (
    .clk_i (clk),
    .rst_ni(rst_n),
    .req_i (mem_req),
    .rsp_o (mem_rsp)
  );

  sn_axi_checker u_axi_checker (
    .clk_i (clk),
    .rst_ni(rst_n),
    .req_i (mem_req),
    .rsp_i (mem_rsp)
  );

  sn_axil_host #(
    .NAME("host_a")
  ) u_host_a (
    .clk_i    (clk),
    .blocked_i(port_blocked),
    .req_o    (host_a_req),
    .rsp_i    (host_a_rsp)
  );

  sn_axil_host #(
    .NAME("host_b")
  ) u_host_b (
    .clk_i    (clk),
    .blocked_i(port_blocked),
    .req_o    (host_b_req),
    .rsp_i    (host_b_rsp)
  );

  sn_axil_host #(
    .NAME("lock")
  ) u_lock (
    .clk_i    (clk),
    .blocked_i(port_blocked),
    .req_o    (lock_req),
    .rsp_i    (lock_rsp)
  );

  // ===========================================================================
  // Reference model and checks
  // ===========================================================================
  sn_band_model      band_model[NB];
  sn_time_model      time_model;
  sn_band_settings_t default_settings;
  sn_rng             rng;
  string             test_name;

  int unsigned       checks;
  int unsigned       errors;
  int unsigned       skips;

  initial begin
    rng              = new({seed_name("top"), "/bench"});
    time_model       = new();
    default_settings = '{hist_window_log2: 0, agc_enable: 0, agc_target: 0, agc_shift: 0,
                         agc_gain_manual: 0, rq_adaptive: 0, rq_threshold: 0, rq_target: 0,
                         rq_window_log2: 0};
    for (int b = 0; b < NB; b++) begin
      band_model[b] = new(b, BAND_RATE_DIV[b], RING_WORDS_LOG2[b]);
    end
  end

  function automatic void check(bit ok, string text);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", text);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Time base as the specification defines it
  // ---------------------------------------------------------------------------
  // The block leaves reset on the second rising edge after rst_ni rises, and the
  // clock that follows has tick 0. Ports take nothing before tick 1.
  logic            reset_sync;
  logic            active;
  longint unsigned tick;
  bit              gain_check[NB];
  bit              pps_check;
  longint unsigned aw_tick[3];
  longint unsigned ar_tick[3];
  int unsigned     gain_errors;

  assign port_blocked = !active || tick == 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_sync <= 1'b0;
      active     <= 1'b0;
      tick       <= 0;
    end else begin
      if (active) begin
        monitor_cycle(tick);
      end else begin
        time_model.level = time_mark;
      end
      reset_sync <= 1'b1;
      active     <= reset_sync;
      tick       <= active ? tick + 1 : 0;
    end
  end

  // Completed write bursts go to the dump scoreboard once a test creates one.
  // Without it no record may reach memory, because no ring is enabled. A burst
  // is dated with the tick at which its B handshake is reported, within a clock.
  sn_dump_board dump_board;

  initial begin
    forever begin
      sn_axi_burst burst;
      u_mem.completed.get(burst);
      burst.b_cycle = tick;
      if (dump_board != null) begin
        dump_board.observe(burst);
      end else begin
        check(1'b0, $sformatf("write burst to 0x%010x with no dump ring enabled", burst.addr));
      end
    end
  end

  // Model state follows the core reset
  always @(negedge rst_n) begin
    for (int b = 0; b < NB; b++) begin
      band_model[b].reset();
      band_model[b].configure(default_settings, 1);
      gain_check[b] = 1'b0;
    end
    time_model.reset(time_mark);
    pps_check = 1'b0;
  end

  function automatic void monitor_cycle(longint unsigned now);
    for (int b = 0; b < NB; b++) begin
      int unsigned want;
      want = band_model[b].gain_at(now);
      if (gain_check[b] && band_gain[b] != GAIN_W'(want)) begin
        gain_errors++;
        check(1'b0, $sformatf("band %0d tick %0d: gain_o %0d, model %0d", b, now, band_gain[b],
                              want));
      end
      band_model[b].cycle(now, band_valid[b], band_sample[b]);
    end

    if (pps_check) begin
      if (pps !== time_model.pps_at(now)) begin
        check(1'b0, $sformatf("tick %0d: pps_o %0d, model %0d", now, pps, time_model.pps_at(now)));
      end
    end
    time_model.sample_mark(now, time_mark);

    if (host_a_req.awvalid && host_a_rsp.awready) aw_tick[0] = now;
    if (host_b_req.awvalid && host_b_rsp.awready) aw_tick[1] = now;
    if (lock_req.awvalid && lock_rsp.awready) aw_tick[2] = now;
    if (host_a_req.arvalid && host_a_rsp.arready) ar_tick[0] = now;
    if (host_b_req.arvalid && host_b_rsp.arready) ar_tick[1] = now;
    if (lock_req.arvalid && lock_rsp.arready) ar_tick[2] = now;
  endfunction

  // ===========================================================================
  // Register access helpers
  // ===========================================================================
  // Every access goes through one server per port, so each host task has a
  // single call site. Tests wait on the request's done flag.
  class sn_host_request;
    bit          write;
    sn_offset_t  addr;
    logic [31:0] data;
    logic [1:0]  resp;
    bit          done;
  endclass

  sn_host_request host_queue[3][$];

  initial begin
    forever begin
      sn_host_request request;
      while (host_queue[0].size() == 0) @(posedge clk);
      request = host_queue[0].pop_front();
      if (request.write) u_host_a.write(request.addr, request.data, request.resp);
      else u_host_a.read(request.addr, request.data, request.resp);
      request.done = 1'b1;
    end
  end

  initial begin
    forever begin
      sn_host_request request;
      while (host_queue[1].size() == 0) @(posedge clk);
      request = host_queue[1].pop_front();
      if (request.write) u_host_b.write(request.addr, request.data, request.resp);
      else u_host_b.read(request.addr, request.data, request.resp);
      request.done = 1'b1;
    end
  end

  initial begin
    forever begin
      sn_host_request request;
      while (host_queue[2].size() == 0) @(posedge clk);
      request = host_queue[2].pop_front();
      if (request.write) u_lock.write(request.addr, request.data, request.resp);
      else u_lock.read(request.addr, request.data, request.resp);
      request.done = 1'b1;
    end
  end

  function automatic sn_host_request post(int part, bit write, sn_offset_t addr,
                                          logic [31:0] data);
    sn_host_request request;
    request       = new();
    request.write = write;
    request.addr  = addr;
    request.data  = data;
    host_queue[part].push_back(request);
    return request;
  endfunction

  task automatic finish(sn_host_request request);
    while (!request.done) @(posedge clk);
  endtask

  function automatic string page_name(int part);
    return (part == 0) ? "A" : (part == 1) ? "B" : "lock";
  endfunction

  task automatic page_write(int part, sn_offset_t addr, logic [31:0] data,
                            logic [1:0] want = RESP_OKAY);
    sn_host_request request;
    request = post(part, 1'b1, addr, data);
    finish(request);
    check(request.resp === want, $sformatf("page %s write 0x%05x = 0x%08x answered %0d, expected %0d",
                                           page_name(part), addr, data, request.resp, want));
  endtask

  task automatic page_read(int part, sn_offset_t addr, output logic [31:0] data,
                           input logic [1:0] want = RESP_OKAY);
    sn_host_request request;
    request = post(part, 1'b0, addr, '0);
    finish(request);
    data = request.data;
    check(request.resp === want, $sformatf("page %s read 0x%05x answered %0d, expected %0d",
                                           page_name(part), addr, request.resp, want));
    if (want != RESP_OKAY) begin
      check(data === '0, $sformatf("page %s read 0x%05x with SLVERR returned 0x%08x",
                                   page_name(part), addr, data));
    end
  endtask

  task automatic page_check(int part, sn_offset_t addr, logic [31:0] want,
                            logic [31:0] mask = '1);
    logic [31:0] data;
    page_read(part, addr, data);
    check((data & mask) === (want & mask),
          $sformatf("page %s read 0x%05x = 0x%08x, expected 0x%08x (mask 0x%08x)", page_name(part),
                    addr, data, want, mask));
  endtask

  // Latching pair: low word first
  task automatic page_read64(int part, sn_offset_t addr, output longint unsigned value);
    logic [31:0] low;
    logic [31:0] high;
    page_read(part, addr, low);
    page_read(part, addr + 4, high);
    value = {high, low};
  endtask

  task automatic wait_ticks(longint unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_samples(int band, longint unsigned count);
    while (band_model[band].samples() < count) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Band settings: written before the band's strobes start
  // ---------------------------------------------------------------------------
  // An adaptive threshold starts from the one in use, so the fixed value is
  // written first
  task automatic band_setup(int part, int band, sn_band_settings_t value);
    if (value.rq_adaptive) begin
      sn_band_settings_t fixed;
      fixed             = band_model[band].settings;
      fixed.rq_adaptive = 1'b0;
      fixed.rq_threshold = value.rq_threshold;
      page_write(part, band_reg(band, BAND_IM_CTRL), im_ctrl(fixed.rq_threshold, 1'b0, 0));
      band_model[band].configure(fixed, tick);
    end
    page_write(part, band_reg(band, BAND_FE_AGC_TARGET), value.agc_target);
    page_write(part, band_reg(band, BAND_IM_TARGET), value.rq_target);
    page_write(part, band_reg(band, BAND_IM_CTRL),
               im_ctrl(value.rq_threshold, value.rq_adaptive, value.rq_window_log2));
    page_write(part, band_reg(band, BAND_FE_CTRL),
               fe_ctrl(value.hist_window_log2, value.agc_enable, value.agc_shift,
                       value.agc_gain_manual));
    band_model[band].configure(value, tick);
  endtask

  // The gain word follows a manual setting a few clocks after the write that
  // the model dates at its response, so the port check starts later
  task automatic start_bands(bit check_gain, logic [NB-1:0] bands = '1);
    for (int b = 0; b < NB; b++) begin
      if (bands[b]) g_start(b, rng.below(BAND_RATE_DIV[b] * 4));
    end
    wait_ticks(8);
    for (int b = 0; b < NB; b++) begin
      gain_check[b] = check_gain;
    end
  endtask

  function automatic void g_start(int band, int unsigned delay);
    fe_requests[band].push_back('{kind: FE_START, delay: delay});
  endfunction

  function automatic void g_stop(int band);
    fe_requests[band].push_back('{kind: FE_STOP, delay: 0});
  endfunction

  function automatic void g_drop(int band);
    fe_requests[band].push_back('{kind: FE_DROP, delay: 0});
  endfunction

  function automatic void g_extra(int band);
    fe_requests[band].push_back('{kind: FE_EXTRA, delay: 0});
  endfunction

  // ---------------------------------------------------------------------------
  // Ring peek
  // ---------------------------------------------------------------------------
  // The read is taken somewhere between the PEEK_CTRL write and the status
  // read, so the flags are checked only when the write index cannot cross a
  // decision point in between.
  task automatic peek_check(int part, int band, longint unsigned word);
    logic [31:0]            status;
    logic [31:0]            value;
    logic [RING_WORD_W-1:0] data;
    longint unsigned        first_tick;
    longint unsigned        last_tick;
    bit                     overrun_first;
    bit                     error_first;
    bit                     overrun_last;
    bit                     error_last;
    int unsigned            polls;

    page_write(part, REG_PEEK_WORD_LO, word[31:0]);
    page_write(part, REG_PEEK_WORD_HI, {23'd0, word[40:32]});
    first_tick = tick;
    page_write(part, REG_PEEK_CTRL, band);
    polls = 0;
    do begin
      page_read(part, REG_PEEK_STATUS, status);
      polls++;
      check(polls < 100, $sformatf("peek of band %0d word %0d busy after 100 polls", band, word));
    end while (status[0] && polls < 100);
    last_tick = tick;

    band_model[band].read_flags(word, band_model[band].write_index_at(first_tick), overrun_first,
                                error_first);
    band_model[band].read_flags(word, band_model[band].write_index_at(last_tick), overrun_last,
                                error_last);
    if (overrun_first != overrun_last || error_first != error_last) begin
      skips++;
      return;
    end

    check(status[2] == overrun_first && status[3] == error_first,
          $sformatf("peek band %0d word %0d: status 0x%0x, model overrun %0d error %0d", band,
                    word, status, overrun_first, error_first));
    if (!overrun_first && !error_first) begin
      check(status[1], $sformatf("peek band %0d word %0d: valid bit clear", band, word));
    end

    for (int k = 0; k < RING_WORD_W / 32; k++) begin
      page_read(part, REG_PEEK_DATA + sn_offset_t'(4 * k), value);
      data[32*k+:32] = value;
    end
    page_read(part, REG_PEEK_BLANK, value);
    check(value == 0, $sformatf("peek band %0d word %0d: blank flags 0x%08x", band, word, value));
    if (overrun_first || error_first) begin
      check(data == '0, $sformatf("peek band %0d word %0d: data not zero with a flag", band, word));
    end else begin
      logic [RING_WORD_W-1:0] want;
      want = band_model[band].ring_word(word);
      for (int k = 0; k < RING_WORD_SAMPLES; k++) begin
        if (data[4*k+:4] != want[4*k+:4]) begin
          check(1'b0, $sformatf("band %0d sample %0d: ring 0x%0x, model 0x%0x (raw 0x%02x, T %0d)",
                                band, word * RING_WORD_SAMPLES + k, data[4*k+:4], want[4*k+:4],
                                band_model[band].raw[word*RING_WORD_SAMPLES+k],
                                band_model[band].threshold_used[word*RING_WORD_SAMPLES+k]));
          break;
        end
      end
      check(data == want, $sformatf("peek band %0d word %0d differs from the model", band, word));
    end
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
`include "sn_top_tests.svh"
`include "sn_top_ring_tests.svh"

  // ===========================================================================
  // Sequence
  // ===========================================================================
  // Outputs settle as soon as the reset falls, before any clock edge
  function automatic void check_reset_outputs();
    sn_axil_rsp_t pages[3];
    pages = '{host_a_rsp, host_b_rsp, lock_rsp};
    foreach (pages[p]) begin
      check(!pages[p].awready && !pages[p].wready && !pages[p].bvalid && !pages[p].arready &&
            !pages[p].rvalid, $sformatf("page %s response signals active in reset", page_name(p)));
    end
    check(!mem_req.awvalid && !mem_req.wvalid && !mem_req.arvalid, "memory requests in reset");
    for (int b = 0; b < NB; b++) begin
      check(band_gain[b] == 8'd128, $sformatf("band %0d gain_o %0d in reset", b, band_gain[b]));
    end
    check(!pps, "pps_o high in reset");
  endfunction

  task automatic core_reset(int unsigned cycles);
    #(CLK_PERIOD_NS * (0.2 + 0.6 * real'(rng.below(1000)) / 1000.0));
    rst_n = 1'b0;
    #0.1;
    check_reset_outputs();
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    wait (selected);
    if (!$value$plusargs("test=%s", test_name)) begin
      $fatal(1, "no +test= given");
    end
    // A falling edge at 1 ns reaches every asynchronous reset before the first clock
    rst_n     = 1'b1;
    time_mark = 1'b0;
    #1;
    rst_n = 1'b0;
    repeat (8) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    wait (active && tick > 2);

    case (test_name)
      "ring":         test_ring();
      "ring_overrun": test_ring_overrun();
      "hist_agc":     test_hist_agc();
      "cadence":      test_cadence();
      "time":         test_time();
      "reset":        test_reset();
      "soft_reset":   test_soft_reset();
      "isolation":    test_isolation();
      "ring_enable":  test_ring_enable();
      "ring_window":  test_ring_window();
      "peek_hold":    test_peek_hold();
      default:        $fatal(1, "unknown test %s", test_name);
    endcase

    if (dump_board != null) begin
      dump_board.check_overdue(tick + DUMP_LATENCY + 1);
      checks += dump_board.checks;
      errors += dump_board.errors;
    end
    for (int k = 0; k < AXI_RULES; k++) begin
      check(u_axi_checker.count[k] == 0, $sformatf("AXI rule %0d broken %0d times", k,
                                                   u_axi_checker.count[k]));
    end
    $display("%s: %0d checks, %0d errors, %0d peeks skipped near the write index, %0d write bursts",
             test_name, checks, errors, skips, u_mem.write_bursts);
    if (errors == 0 && checks > 20) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
