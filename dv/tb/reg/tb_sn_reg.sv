// =============================================================================
// tb_sn_reg.sv : register pages against the documented map
// =============================================================================
`timescale 1ns / 1ps

module tb_sn_reg;

  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_reg_pkg::sn_dma_ring_cfg_t;
  import sn_reg_pkg::sn_dma_ring_status_t;
  import sn_reg_pkg::sn_dma_capture_req_t;
  import sn_reg_pkg::sn_dma_capture_status_t;
  import sn_reg_pkg::NUM_CLASSES;
  import sn_reg_pkg::RING_IDX_W;
  import sn_reg_pkg::DROP_COUNT_W;
  import sn_cs_pkg::sn_cs_host_req_t;
  import sn_cs_pkg::sn_cs_host_rsp_t;
  import sn_tb_pkg::*;

  localparam int unsigned WATCHDOG_LIMIT = 400000;
  localparam int unsigned PORT_A = 0;
  localparam int unsigned PORT_B = 1;
  localparam int unsigned PORT_LOCK = 2;
  localparam int unsigned SNAP_LATENCY = 20;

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
  // Device under test
  // ---------------------------------------------------------------------------
  sn_axil_req_t        [          1:0] page_req;
  sn_axil_rsp_t        [          1:0] page_rsp;
  sn_axil_req_t                        lock_req;
  sn_axil_rsp_t                        lock_rsp;
  logic                [          1:0] irq;
  sn_lock_cfg_t                        lock_cfg;
  sn_fe_cfg_t          [NUM_BANDS-1:0] fe_cfg;
  sn_fe_cmd_t          [NUM_BANDS-1:0] fe_cmd;
  sn_fe_status_t       [NUM_BANDS-1:0] fe_status = '0;
  sn_im_cfg_t          [NUM_BANDS-1:0] im_cfg;
  sn_im_status_t       [NUM_BANDS-1:0] im_status = '0;
  sn_meas_cfg_t                        meas_cfg;
  logic                [   TICK_W-1:0] tick = 64'h0000_0001_FFFF_FF00;
  sn_time_mark_t                       time_mark = '0;
  logic                [         15:0] mark_lost = '0;
  sn_ring_rd_req_t     [NUM_BANDS-1:0] snap_req;
  sn_ring_rd_rsp_t     [NUM_BANDS-1:0] snap_rsp = '0;
  sn_chan_req_t                        chan_req;
  sn_chan_rsp_t                        chan_rsp = '0;
  sn_cs_host_req_t                     code_req;
  sn_cs_host_rsp_t                     code_rsp;
  sn_events_t          [          1:0] events = '0;
  logic                [          1:0] soft_reset;
  logic                [          1:0] soft_reset_idle = 2'b11;
  sn_dma_ring_cfg_t    [          1:0] dma_cfg;
  sn_dma_ring_status_t [          1:0] dma_status = '0;
  logic                [          1:0] tm_enable;
  sn_dma_ring_cfg_t       [1:0][1:0]             class_cfg;
  sn_dma_ring_status_t    [1:0][1:0]             class_status = '0;
  sn_dma_capture_req_t    [1:0]                  capture_req;
  sn_dma_capture_status_t [1:0]                  capture_status = '0;
  logic                   [1:0][31:0]            stale_drops = '0;
  sn_regulator_t          [1:0][NUM_CLASSES-1:0] regulator;

  // Acquisition engine stand-in, answered by the engine model below
  logic                                  [1:0] acq_job_valid;
  sn_acq_pkg::sn_acq_job_t               [1:0] acq_job;
  logic                                  [1:0] acq_accept = '0;
  logic                                  [1:0] acq_refuse = '0;
  sn_acq_pkg::sn_acq_refuse_e            [1:0] acq_refuse_code = '{2{sn_acq_pkg::REFUSE_NONE}};
  sn_acq_pkg::sn_acq_part_status_t       [1:0] acq_status = '0;

  sn_reg dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .rst_code_ni      (rst_n),
      .page_req_i       (page_req),
      .page_rsp_o       (page_rsp),
      .lock_req_i       (lock_req),
      .lock_rsp_o       (lock_rsp),
      .irq_o            (irq),
      .lock_cfg_o       (lock_cfg),
      .fe_cfg_o         (fe_cfg),
      .fe_cmd_o         (fe_cmd),
      .fe_status_i      (fe_status),
      .im_cfg_o         (im_cfg),
      .im_status_i      (im_status),
      .meas_cfg_o       (meas_cfg),
      .tick_i           (tick),
      .time_mark_i      (time_mark),
      .mark_lost_i      (mark_lost),
      .snap_req_o       (snap_req),
      .snap_rsp_i       (snap_rsp),
      .chan_req_o       (chan_req),
      .chan_rsp_i       (chan_rsp),
      .code_req_o       (code_req),
      .code_rsp_i       (code_rsp),
      .events_i         (events),
      .soft_reset_o     (soft_reset),
      .soft_reset_idle_i(soft_reset_idle),
      .dma_cfg_o        (dma_cfg),
      .dma_status_i     (dma_status),
      .tm_enable_o      (tm_enable),
      .class_cfg_o      (class_cfg),
      .class_status_i   (class_status),
      .capture_req_o    (capture_req),
      .capture_status_i (capture_status),
      .stale_drops_i    (stale_drops),
      .regulator_o      (regulator),
      .acq_job_valid_o  (acq_job_valid),
      .acq_job_o        (acq_job),
      .acq_job_accept_i (acq_accept),
      .acq_job_refuse_i (acq_refuse),
      .acq_refuse_code_i(acq_refuse_code),
      .acq_status_i     (acq_status)
  );

  sn_reg_host #(
      .NAME("page A")
  ) host_a (
      .clk_i(clk),
      .req_o(page_req[0]),
      .rsp_i(page_rsp[0])
  );

  sn_reg_host #(
      .NAME("page B")
  ) host_b (
      .clk_i(clk),
      .req_o(page_req[1]),
      .rsp_i(page_rsp[1])
  );

  sn_reg_host #(
      .NAME("lock page")
  ) host_lock (
      .clk_i(clk),
      .req_o(lock_req),
      .rsp_i(lock_rsp)
  );

  always @(posedge clk) tick <= tick + 1;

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
  // Transfer helpers
  // ---------------------------------------------------------------------------
  task automatic write(int port, logic [17:0] addr, logic [31:0] data, output logic [1:0] resp);
    case (port)
      PORT_A:  host_a.write(addr, data, resp);
      PORT_B:  host_b.write(addr, data, resp);
      default: host_lock.write(addr, data, resp);
    endcase
  endtask

  task automatic read(int port, logic [17:0] addr, output logic [31:0] data,
                      output logic [1:0] resp);
    case (port)
      PORT_A:  host_a.read(addr, data, resp);
      PORT_B:  host_b.read(addr, data, resp);
      default: host_lock.read(addr, data, resp);
    endcase
  endtask

  task automatic write_expect(int port, logic [17:0] addr, logic [31:0] data, logic [1:0] want);
    logic [1:0] resp;
    write(port, addr, data, resp);
    check(resp === want, $sformatf(
          "port %0d write 0x%05x = 0x%08x: resp %0d, expected %0d", port, addr, data, resp, want));
  endtask

  task automatic read_expect(int port, logic [17:0] addr, logic [31:0] want,
                             logic [1:0] want_resp = RESP_OKAY);
    logic [31:0] data;
    logic [ 1:0] resp;
    read(port, addr, data, resp);
    check(resp === want_resp, $sformatf(
          "port %0d read 0x%05x: resp %0d, expected %0d", port, addr, resp, want_resp));
    if (want_resp == RESP_OKAY) begin
      check(data === want, $sformatf(
            "port %0d read 0x%05x: 0x%08x, expected 0x%08x", port, addr, data, want));
    end
  endtask

  task automatic read_value(int port, logic [17:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    read(port, addr, data, resp);
    check(resp === RESP_OKAY, $sformatf("port %0d read 0x%05x: resp %0d", port, addr, resp));
  endtask

  // ---------------------------------------------------------------------------
  // Channel state store model
  // ---------------------------------------------------------------------------
  // Accepts after a random delay, answers later; word 0xFF answers with an error.
  logic         [31:0] chan_words        [int];
  int unsigned         chan_requests = 0;
  sn_chan_req_t        chan_last;

  function automatic logic [31:0] chan_initial(int unsigned chan, int unsigned word);
    return 32'hC000_0000 ^ (chan << 12) ^ (word * 32'h0001_0003);
  endfunction

  initial begin
    forever begin
      @(posedge clk);
      if (rst_n && chan_req.valid) begin
        int key;
        repeat ($urandom_range(3)) @(posedge clk);
        chan_last = chan_req;
        chan_rsp.ready <= 1'b1;
        @(posedge clk);
        chan_rsp.ready <= 1'b0;
        chan_requests++;
        key = {chan_last.chan, chan_last.addr};
        if (!chan_words.exists(key)) begin
          chan_words[key] = chan_initial(chan_last.chan, chan_last.addr);
        end
        repeat ($urandom_range(4)) @(posedge clk);
        chan_rsp.valid <= 1'b1;
        chan_rsp.error <= (chan_last.addr == 8'hFF);
        chan_rsp.rdata <= chan_last.write ? 32'h0 : chan_words[key];
        if (chan_last.write && chan_last.addr != 8'hFF) begin
          chan_words[key] = chan_last.wdata;
        end
        @(posedge clk);
        chan_rsp <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Acquisition engine model
  // ---------------------------------------------------------------------------
  // Answers every offered job once, acq_delay clocks after the clock in which
  // the engine would answer, and keeps the code of the last refusal.
  bit                         [1:0] acq_refusing = '0;
  sn_acq_pkg::sn_acq_refuse_e [1:0] acq_answer_code = '{2{sn_acq_pkg::REFUSE_NONE}};
  int unsigned                      acq_delay      [2] = '{0, 0};
  int unsigned                      acq_offers     [2] = '{0, 0};
  sn_acq_pkg::sn_acq_job_t          acq_offered    [2];

  for (genvar p = 0; p < 2; p++) begin : g_acq_engine
    initial begin
      forever begin
        @(posedge clk);
        acq_accept[p] <= 1'b0;
        acq_refuse[p] <= 1'b0;
        if (rst_n && acq_job_valid[p]) begin
          acq_offers[p]++;
          acq_offered[p] = acq_job[p];
          repeat (acq_delay[p]) @(posedge clk);
          acq_accept[p] <= !acq_refusing[p];
          acq_refuse[p] <= acq_refusing[p];
          if (acq_refusing[p]) begin
            acq_refuse_code[p] <= acq_answer_code[p];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ring snapshot port model
  // ---------------------------------------------------------------------------
  function automatic logic [RING_WORD_W-1:0] ring_data(int unsigned band,
                                                       logic [RING_WIDX_W-1:0] word);
    logic [RING_WORD_W-1:0] data;
    for (int k = 0; k < RING_WORD_W / 32; k++) begin
      data[32*k+:32] = 32'(word) * 32'h9E37_79B9 + 32'(k * 32'h0101_0101) + 32'(band << 28);
    end
    return data;
  endfunction

  for (genvar b = 0; b < NUM_BANDS; b++) begin : g_ring
    initial begin
      forever begin
        @(posedge clk);
        if (rst_n && snap_req[b].valid) begin
          logic [RING_WIDX_W-1:0] word;
          word = snap_req[b].word;
          repeat (SNAP_LATENCY - 1) @(posedge clk);
          snap_rsp[b].valid   <= 1'b1;
          snap_rsp[b].word    <= word;
          snap_rsp[b].overrun <= word[0];
          snap_rsp[b].error   <= word[1];
          snap_rsp[b].blank   <= RING_BLANK_W'(32'(word) ^ 32'h5A5A_0000);
          snap_rsp[b].data    <= ring_data(b, word);
          @(posedge clk);
          snap_rsp[b] <= '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Record ring model
  // ---------------------------------------------------------------------------
  // The rings of the DMA section, driven by the settings at the port, with no
  // write outstanding and every record completed in the clock it is judged.
  // Ring r is the dump ring (0), the peak ring (1) or the snapshot ring (2).
  bit                            ring_model_on = 1'b0;
  int unsigned                   ring_offers  [2][3];
  longint                        ring_started [2][3];
  sn_dma_ring_cfg_t              model_cfg_q  [2][3];
  logic             [AXI_ADDR_W-1:0] model_base_q[2];
  logic             [AXI_ADDR_W-1:0] model_size_q[2];
  bit                            model_ok_q   [2][3];
  bit                            model_active [2][3];
  bit                            model_fresh  [2][3];
  int unsigned                   model_widx   [2][3];
  int unsigned                   model_drops  [2][3];

  function automatic sn_dma_ring_cfg_t port_cfg(int p, int r);
    return (r == 0) ? dma_cfg[p] : class_cfg[p][r-1];
  endfunction

  task automatic ring_model_clear();
    for (int p = 0; p < 2; p++) begin
      for (int r = 0; r < 3; r++) begin
        ring_offers[p][r]  = 0;
        ring_started[p][r] = -1;
        model_cfg_q[p][r]  = '0;
        model_ok_q[p][r]   = 1'b0;
        model_active[p][r] = 1'b0;
        model_fresh[p][r]  = 1'b0;
        model_widx[p][r]   = 0;
        model_drops[p][r]  = 0;
      end
    end
  endtask

  always @(posedge clk) begin
    if (ring_model_on) begin
      for (int p = 0; p < 2; p++) begin
        for (int r = 0; r < 3; r++) begin
          sn_dma_ring_cfg_t    cfg;
          sn_dma_ring_status_t status;
          bit                  activate;
          longint              ring_end;
          longint              window_end;
          cfg = model_cfg_q[p][r];

          // Records, judged against the sampled read index
          if (ring_offers[p][r] > 0) begin
            int unsigned next;
            next = (model_widx[p][r] + 1 == cfg.size) ? 0 : model_widx[p][r] + 1;
            if (model_active[p][r] && next != cfg.read_index) model_widx[p][r] = next;
            else model_drops[p][r]++;
            ring_offers[p][r]--;
          end

          // Activation
          activate = !model_active[p][r] && cfg.enable && model_ok_q[p][r];
          if (activate) begin
            model_active[p][r] = 1'b1;
            model_widx[p][r]   = 0;
            ring_started[p][r] = cycle + 1;
          end else if (!cfg.enable || !model_ok_q[p][r]) begin
            model_active[p][r] = 1'b0;
          end

          // Settings check on the sampled values, then the next sample. The read
          // index sampled before activation takes no part in either.
          ring_end   = longint'(cfg.base) + 128 * longint'(cfg.size);
          window_end = longint'(model_base_q[p]) + longint'(model_size_q[p]);
          model_ok_q[p][r] = (cfg.size != 0) && (cfg.read_index < cfg.size || activate)
                          && (cfg.base >= model_base_q[p]) && (ring_end <= window_end);
          model_cfg_q[p][r] = port_cfg(p, r);
          if (activate || model_fresh[p][r]) model_cfg_q[p][r].read_index = '0;
          model_fresh[p][r] = activate;

          status              = '0;
          status.active       = model_active[p][r];
          status.window_error = cfg.enable && !model_ok_q[p][r];
          status.write_index  = RING_IDX_W'(model_widx[p][r]);
          status.drops        = DROP_COUNT_W'(model_drops[p][r]);
          if (r == 0) dma_status[p] <= status;
          else class_status[p][r-1] <= status;
        end
        model_base_q[p] = lock_cfg.window_base[p];
        model_size_q[p] = lock_cfg.window_size[p];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Code unit host port model
  // ---------------------------------------------------------------------------
  // Raises ready after a random delay. It refuses a request when told to and
  // when the word lies outside the region of the requesting partition, which
  // the page should never let through.
  typedef struct {
    longint                 cycle;
    logic                   pilot;
    sn_part_e               part;
    logic [CODE_ADDR_W-1:0] addr;
    logic [63:0]            data;
    bit                     error;
  } code_write_t;

  code_write_t                       code_log                 [$];
  logic            [CODE_ADDR_W-1:0] code_split               [2];
  int unsigned                       code_max_delay = 6;
  int unsigned                       code_refuse = 0;
  bit                                code_stall = 1'b0;
  int unsigned                       code_turns = 0;
  bit                                code_busy = 1'b0;
  int unsigned                       code_wait;
  sn_cs_host_req_t                   code_held;
  bit                                code_expect_valid = 1'b0;
  sn_part_e                          code_expect_part;
  sn_part_e                          code_last_part = PART_B;
  bit                                code_grant_known = 1'b0;
  sn_part_e                          code_grant_part;
  int unsigned                       code_ties = 0;

  function automatic bit code_in_region(logic pilot, sn_part_e part, logic [CODE_ADDR_W-1:0] addr);
    if (32'(addr) >= CODE_WORDS) return 1'b0;
    if (part == PART_A) return addr < code_split[pilot];
    return addr >= code_split[pilot];
  endfunction

  function automatic void code_reset_splits();
    code_split[0] = CODE_ADDR_W'(CODE_WORDS / 2);
    code_split[1] = CODE_ADDR_W'(CODE_WORDS / 2);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_rsp <= '0;
      code_busy         = 1'b0;
      code_expect_valid = 1'b0;
      code_last_part    = PART_B;
      code_grant_known  = 1'b0;
    end else begin
      code_rsp <= '0;

      // The next grant of a free port: the waiting page, or the page not served last when both wait
      if (!code_req.valid && !code_busy && !code_grant_known) begin
        if (dut.page_code_req[PART_A].valid && dut.page_code_req[PART_B].valid) begin
          code_grant_known = 1'b1;
          code_grant_part  = sn_part_e'(!code_last_part);
          code_ties++;
        end else if (dut.page_code_req[PART_A].valid || dut.page_code_req[PART_B].valid) begin
          code_grant_known = 1'b1;
          code_grant_part  = dut.page_code_req[PART_B].valid ? PART_B : PART_A;
        end
      end

      if (code_busy) begin
        if (!code_req.valid || code_req != code_held) begin
          errors++;
          $error("code request dropped or changed before ready");
        end
        if (!code_stall && code_wait > 0) begin
          code_wait--;
        end else if (!code_stall) begin
          code_write_t entry;
          sn_part_e    other;
          entry.cycle = cycle;
          entry.pilot = code_held.pilot;
          entry.part = code_held.part;
          entry.addr = code_held.addr;
          entry.data = code_held.data;
          entry.error = (code_refuse > 0) ||
              !code_in_region(code_held.pilot, code_held.part, code_held.addr);
          if (!code_in_region(code_held.pilot, code_held.part, code_held.addr)) begin
            errors++;
            $error("code word %0d of %s SRAM from partition %0d is outside its region",
                   code_held.addr, code_held.pilot ? "pilot" : "data", code_held.part);
          end
          if (code_refuse > 0) begin
            code_refuse--;
          end
          code_log.push_back(entry);
          code_rsp.ready <= 1'b1;
          code_rsp.error <= entry.error;
          code_busy = 1'b0;

          // Served in turn: a page that waits during a service is served next
          if (code_expect_valid && code_held.part != code_expect_part) begin
            errors++;
            $error("code port served partition %0d twice while the other waited", code_held.part);
          end
          code_last_part    = code_held.part;
          other             = sn_part_e'(!code_held.part);
          code_expect_valid = dut.page_code_req[other].valid;
          code_expect_part  = other;
          if (code_expect_valid) begin
            code_turns++;
          end
        end
      end else if (code_req.valid && !code_rsp.ready) begin
        if (!code_grant_known || code_req.part != code_grant_part) begin
          errors++;
          $error("code port granted partition %0d, expected %0d", code_req.part, code_grant_part);
        end
        code_grant_known = 1'b0;
        code_busy        = 1'b1;
        code_held        = code_req;
        code_wait        = $urandom_range(code_max_delay);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Register table, written from the register map
  // ---------------------------------------------------------------------------
  typedef enum int {
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_RW_BAND,
    ACCESS_RW_MEAS,
    ACCESS_RW_PPS,
    ACCESS_WO_BAND,
    ACCESS_W1C,
    ACCESS_SPECIAL
  } access_e;

  typedef struct {
    string           name;
    bit              lock_page;
    logic [17:0]     offset;
    access_e access;
    logic [31:0]     reset;
    logic [31:0]     mask;
  } entry_t;

  entry_t table_entries[$];

  function automatic void add(string name, bit lock_page, logic [17:0] offset, access_e access,
                              logic [31:0] reset, logic [31:0] mask);
    entry_t e;
    e.name      = name;
    e.lock_page = lock_page;
    e.offset    = offset;
    e.access    = access;
    e.reset     = reset;
    e.mask      = mask;
    table_entries.push_back(e);
  endfunction

  function automatic void build_table();
    logic [31:0] build_word;
    build_word = (NUM_CHANNELS & 'hFF) | (NUM_LANES << 8) | (NUM_BANDS << 12)
               | (BUILD_SMALL ? 32'h1_0000 : 0);

    add("ID", 0, 'h000, ACCESS_RO, 32'h534E4753, 0);
    add("VERSION", 0, 'h004, ACCESS_RO, 32'h00010000, 0);
    add("BUILD", 0, 'h008, ACCESS_RO, build_word, 0);
    add("IRQ_STATUS", 0, 'h100, ACCESS_W1C, 0, 'hFFF);
    add("IRQ_ENABLE", 0, 'h104, ACCESS_RW, 0, 'hFFF);
    add("IRQ_PENDING", 0, 'h108, ACCESS_RO, 0, 0);
    add("SOFT_RESET", 0, 'h110, ACCESS_SPECIAL, 0, 0);
    add("ACCESS_ERRORS", 0, 'h114, ACCESS_RO, 0, 0);
    add("MEAS_CTRL", 0, 'h200, ACCESS_RW_MEAS, 0, 'h1);
    add("MEAS_INTERVAL", 0, 'h204, ACCESS_RW_MEAS, 0, '1);
    add("MEAS_TICK_LO", 0, 'h208, ACCESS_RW_MEAS, 0, '1);
    add("MEAS_TICK_HI", 0, 'h20C, ACCESS_RW_MEAS, 0, '1);
    add("PPS_CTRL", 0, 'h210, ACCESS_RW_PPS, 0, 'h1);
    add("PPS_PERIOD", 0, 'h214, ACCESS_RW_PPS, 0, '1);
    add("PPS_WIDTH", 0, 'h218, ACCESS_RW_PPS, 0, '1);
    add("PPS_TICK_LO", 0, 'h21C, ACCESS_RW_PPS, 0, '1);
    add("PPS_TICK_HI", 0, 'h220, ACCESS_RW_PPS, 0, '1);
    add("TM_CTRL", 0, 'h240, ACCESS_RW, 0, 'h1);
    add("TM_STATUS", 0, 'h244, ACCESS_RO, 0, 0);
    add("TM_LOST", 0, 'h230, ACCESS_RO, 0, 0);
    add("TM_TICK_LO", 0, 'h248, ACCESS_RO, 0, 0);
    add("TM_TICK_HI", 0, 'h24C, ACCESS_RO, 0, 0);
    for (int b = 0; b < NUM_BANDS; b++) begin
      add($sformatf("TM_SAMPLE_LO(%0d)", b), 0, 18'('h250 + 8 * b), ACCESS_RO, 0, 0);
      add($sformatf("TM_SAMPLE_HI(%0d)", b), 0, 18'('h254 + 8 * b), ACCESS_RO, 0, 0);
    end
    add("DUMP_BASE_LO", 0, 'h300, ACCESS_RW, 0, 'hFFFF_FF80);
    add("DUMP_BASE_HI", 0, 'h304, ACCESS_RW, 0, 'hFF);
    add("DUMP_SIZE", 0, 'h308, ACCESS_RW, 0, 'hF_FFFF);
    add("DUMP_CTRL", 0, 'h30C, ACCESS_RW, 0, 'h1);
    add("DUMP_WIDX", 0, 'h310, ACCESS_RO, 0, 0);
    add("DUMP_RIDX", 0, 'h314, ACCESS_RW, 0, 'hF_FFFF);
    add("DUMP_DROPS", 0, 'h318, ACCESS_RO, 0, 0);
    add("DUMP_STATUS", 0, 'h31C, ACCESS_RO, 0, 0);
    add("PEEK_WORD_LO", 0, 'h400, ACCESS_RW, 0, '1);
    add("PEEK_WORD_HI", 0, 'h404, ACCESS_RW, 0, 'h1FF);
    add("PEEK_CTRL", 0, 'h408, ACCESS_SPECIAL, 0, 0);
    add("PEEK_STATUS", 0, 'h40C, ACCESS_RO, 0, 0);
    add("PEEK_BLANK", 0, 'h410, ACCESS_RO, 0, 0);
    for (int k = 0; k < 16; k++) begin
      add($sformatf("PEEK_DATA(%0d)", k), 0, 18'('h440 + 4 * k), ACCESS_RO, 0, 0);
    end
    for (int r = 0; r < 2; r++) begin
      string       name;
      logic [17:0] base;
      name = (r == 0) ? "PEAK" : "SNAP";
      base = 18'('h600 + 'h20 * r);
      add({name, "_BASE_LO"}, 0, base + 'h00, ACCESS_RW, 0, 'hFFFF_FF80);
      add({name, "_BASE_HI"}, 0, base + 'h04, ACCESS_RW, 0, 'hFF);
      add({name, "_SIZE"}, 0, base + 'h08, ACCESS_RW, 0, 'hF_FFFF);
      add({name, "_CTRL"}, 0, base + 'h0C, ACCESS_RW, 0, 'h1);
      add({name, "_WIDX"}, 0, base + 'h10, ACCESS_RO, 0, 0);
      add({name, "_RIDX"}, 0, base + 'h14, ACCESS_RW, 0, 'hF_FFFF);
      add({name, "_DROPS"}, 0, base + 'h18, ACCESS_RO, 0, 0);
      add({name, "_STATUS"}, 0, base + 'h1C, ACCESS_RO, 0, 0);
    end
    add("CAPTURE_CTRL", 0, 'h640, ACCESS_RW, 0, 'h32);
    add("CAPTURE_START_LO", 0, 'h644, ACCESS_RW, 0, '1);
    add("CAPTURE_START_HI", 0, 'h648, ACCESS_RW, 0, 'hFFFF);
    add("CAPTURE_LENGTH", 0, 'h64C, ACCESS_RW, 0, 'hF_FFFF);
    add("CAPTURE_STATUS", 0, 'h650, ACCESS_RO, 0, 0);
    add("CAPTURE_COUNT", 0, 'h654, ACCESS_RO, 0, 0);
    add("CAPTURE_BUFFER_LO", 0, 'h658, ACCESS_RW, 0, 'hFFFF_FF80);
    add("CAPTURE_BUFFER_HI", 0, 'h65C, ACCESS_RW, 0, 'hFF);
    add("DMA_STALE", 0, 'h660, ACCESS_RO, 0, 0);
    add("ACQ_TAG", 0, 'h700, ACCESS_RW, 0, 'hFFFF);
    add("ACQ_SNAPSHOT_LO", 0, 'h704, ACCESS_RW, 0, 'hFFFF_FFF8);
    add("ACQ_SNAPSHOT_HI", 0, 'h708, ACCESS_RW, 0, 'hFF);
    add("ACQ_SNAPSHOT_BEATS", 0, 'h70C, ACCESS_RW, 0, 'hFF_FFFF);
    add("ACQ_CODE", 0, 'h710, ACCESS_RW, 0, 'h8000_1FFF);
    add("ACQ_CODE_LENGTH", 0, 'h714, ACCESS_RW, 0, 'h3FFF);
    add("ACQ_MODE", 0, 'h718, ACCESS_RW, 0, 'h001F_1FF3);
    add("ACQ_CARRIER_RATE", 0, 'h71C, ACCESS_RW, 0, '1);
    add("ACQ_RESAMPLE_RATE", 0, 'h720, ACCESS_RW, 0, '1);
    add("ACQ_CODE_RATE", 0, 'h724, ACCESS_RW, 0, '1);
    add("ACQ_DOPPLER", 0, 'h728, ACCESS_RW, 0, 'h00FF_3FFF);
    add("ACQ_BINS", 0, 'h72C, ACCESS_RW, 0, 'h3FF);
    add("ACQ_THRESHOLD", 0, 'h730, ACCESS_RW, 0, '1);
    add("ACQ_SUBMIT", 0, 'h740, ACCESS_SPECIAL, 0, 0);
    add("ACQ_STATUS", 0, 'h744, ACCESS_RO, 0, 0);
    add("ACQ_ACCEPTED", 0, 'h748, ACCESS_RO, 0, 0);
    add("ACQ_REFUSED", 0, 'h74C, ACCESS_RO, 0, 0);
    add("ACQ_BINS_SERVED", 0, 'h750, ACCESS_RO, 0, 0);
    add("ACQ_JOBS_DONE", 0, 'h754, ACCESS_RO, 0, 0);
    add("CODE_ADDR", 0, 'h500, ACCESS_RW, 0, 'h8000_1FFF);
    add("CODE_DATA_LO", 0, 'h504, ACCESS_RW, 0, '1);
    add("CODE_DATA_HI", 0, 'h508, ACCESS_SPECIAL, 0, 0);
    for (int b = 0; b < NUM_BANDS; b++) begin
      logic [17:0] base;
      base = 18'('h1000 + 'h100 * b);
      add($sformatf("FE_CTRL(%0d)", b), 0, base + 'h00, ACCESS_RW_BAND, 0, 'h00FF_F11F);
      add($sformatf("FE_AGC_TARGET(%0d)", b), 0, base + 'h04, ACCESS_RW_BAND, 0, 'hFFFF);
      add($sformatf("FE_CMD(%0d)", b), 0, base + 'h08, ACCESS_WO_BAND, 0, 0);
      add($sformatf("IM_CTRL(%0d)", b), 0, base + 'h0C, ACCESS_RW_BAND, 0, 'h1F17);
      add($sformatf("IM_TARGET(%0d)", b), 0, base + 'h10, ACCESS_RW_BAND, 0, 'hFFFF);
      add($sformatf("IM_BLANK(%0d)", b), 0, base + 'h14, ACCESS_RW_BAND, 0, 'h00FF_07F1);
      add($sformatf("IM_NOTCH(%0d,0)", b), 0, base + 'h18, ACCESS_RW_BAND, 0, 'hFFFF_FF73);
      add($sformatf("IM_NOTCH(%0d,1)", b), 0, base + 'h1C, ACCESS_RW_BAND, 0, 'hFFFF_FF73);
      add($sformatf("IM_BLANK_COUNT(%0d)", b), 0, base + 'h34, ACCESS_RO, 0, 0);
      add($sformatf("IM_NOTCH_STATUS(%0d,0)", b), 0, base + 'h38, ACCESS_RO, 0, 0);
      add($sformatf("IM_NOTCH_STATUS(%0d,1)", b), 0, base + 'h3C, ACCESS_RO, 0, 0);
      add($sformatf("FE_STATUS(%0d)", b), 0, base + 'h20, ACCESS_RO, 0, 0);
      add($sformatf("SAMPLE_INDEX_LO(%0d)", b), 0, base + 'h24, ACCESS_RO, 0, 0);
      add($sformatf("SAMPLE_INDEX_HI(%0d)", b), 0, base + 'h28, ACCESS_RO, 0, 0);
      add($sformatf("RING_WIDX_LO(%0d)", b), 0, base + 'h2C, ACCESS_RO, 0, 0);
      add($sformatf("RING_WIDX_HI(%0d)", b), 0, base + 'h30, ACCESS_RO, 0, 0);
      for (int k = 0; k < 16; k++) begin
        add($sformatf("HIST_I(%0d,%0d)", b, k), 0, base + 18'('h40 + 4 * k), ACCESS_RO, 0, 0);
        add($sformatf("HIST_Q(%0d,%0d)", b, k), 0, base + 18'('h80 + 4 * k), ACCESS_RO, 0, 0);
      end
    end

    add("LOCK_CTRL", 1, 'h000, ACCESS_SPECIAL, 0, 0);
    add("LOCK_ERRORS", 1, 'h004, ACCESS_RO, 0, 0);
    add("BAND_OWNER", 1, 'h010, ACCESS_RW, 0, (1 << NUM_BANDS) - 1);
    add("PPS_OWNER", 1, 'h014, ACCESS_RW, 0, 'h1);
    add("MEAS_OWNER", 1, 'h018, ACCESS_RW, 0, 'h1);
    add("CODE_SPLIT_DATA", 1, 'h020, ACCESS_RW, CODE_WORDS / 2, 'h1FFF);
    add("CODE_SPLIT_PILOT", 1, 'h024, ACCESS_RW, CODE_WORDS / 2, 'h1FFF);
    add("ACQ_WEIGHT", 1, 'h028, ACCESS_RW, 'h101, 'hF0F);
    for (int p = 0; p < 2; p++) begin
      logic [17:0] base;
      base = 18'('h030 + 'h10 * p);
      add($sformatf("WINDOW_%0d_BASE_LO", p), 1, base + 'h0, ACCESS_RW, 0, '1);
      add($sformatf("WINDOW_%0d_BASE_HI", p), 1, base + 'h4, ACCESS_RW, 0, 'hFF);
      add($sformatf("WINDOW_%0d_SIZE_LO", p), 1, base + 'h8, ACCESS_RW, 0, '1);
      add($sformatf("WINDOW_%0d_SIZE_HI", p), 1, base + 'hC, ACCESS_RW, 0, 'hFF);
    end
    add("REGULATOR_DUMP", 1, 'h050, ACCESS_RW, 'h1000_0008, '1);
    add("REGULATOR_PEAK", 1, 'h054, ACCESS_RW, 'h1000_0008, '1);
    add("REGULATOR_SNAPSHOT", 1, 'h058, ACCESS_RW, 'h1000_0008, '1);
    add("REGULATOR_B_DUMP", 1, 'h060, ACCESS_RW, 'h1000_0008, '1);
    add("REGULATOR_B_PEAK", 1, 'h064, ACCESS_RW, 'h1000_0008, '1);
    add("REGULATOR_B_SNAPSHOT", 1, 'h068, ACCESS_RW, 'h1000_0008, '1);
    for (int l = 0; l < NUM_LANES; l++) begin
      add($sformatf("LANE_OWNER(%0d)", l), 1, 18'('h100 + 4 * l), ACCESS_RW, 3, 'h3);
      add($sformatf("LANE_SHARE(%0d)", l), 1, 18'('h140 + 4 * l), ACCESS_RW, 0, 'h07FF_07FF);
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      add($sformatf("CHAN_ASSIGN(%0d)", c), 1, 18'('h400 + 4 * c), ACCESS_RW, 0, 'h3);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Test steps
  // ---------------------------------------------------------------------------
  task automatic reset_values();
    for (int i = 0; i < table_entries.size(); i++) begin
      entry_t e;
      e = table_entries[i];
      if (e.lock_page) begin
        read_expect(PORT_LOCK, e.offset, e.reset);
      end else begin
        read_expect(PORT_A, e.offset, e.reset);
        read_expect(PORT_B, e.offset, e.reset);
      end
    end
    read_expect(PORT_A, 'h00C, 0);
    read_expect(PORT_B, 'h00C, 1);
    read_expect(PORT_A, 'h020, 32'h6 | (((1 << NUM_BANDS) - 1) << 8));
    read_expect(PORT_B, 'h020, 0);
    $display("reset values: %0d registers read", table_entries.size());
  endtask

  task automatic access_types();
    logic [31:0] value;
    logic [31:0] errors_a;
    logic [31:0] errors_b;
    for (int i = 0; i < table_entries.size(); i++) begin
      entry_t e;
      e = table_entries[i];
      value = $urandom;
      if (e.lock_page) begin
        if (e.access == ACCESS_RW) begin
          write_expect(PORT_LOCK, e.offset, value, RESP_OKAY);
          read_expect(PORT_LOCK, e.offset, value & e.mask);
          write_expect(PORT_LOCK, e.offset, e.reset, RESP_OKAY);
        end else if (e.access == ACCESS_RO) begin
          write_expect(PORT_LOCK, e.offset, value, RESP_OKAY);
          read_expect(PORT_LOCK, e.offset, e.reset);
        end
        continue;
      end
      case (e.access)
        ACCESS_RW: begin
          for (int p = 0; p < 2; p++) begin
            write_expect(p, e.offset, value ^ p, RESP_OKAY);
          end
          for (int p = 0; p < 2; p++) begin
            read_expect(p, e.offset, (value ^ p) & e.mask);
            write_expect(p, e.offset, e.reset, RESP_OKAY);
          end
        end
        ACCESS_RO: begin
          write_expect(PORT_A, e.offset, value, RESP_OKAY);
          read_expect(PORT_A, e.offset, e.reset);
        end
        ACCESS_RW_BAND, ACCESS_RW_MEAS, ACCESS_RW_PPS: begin
          // Partition A owns every band, the measurement epoch and PPS at reset
          read_value(PORT_B, 'h114, errors_b);
          write_expect(PORT_B, e.offset, value, RESP_SLVERR);
          read_expect(PORT_A, e.offset, e.reset);
          read_expect(PORT_B, 'h114, errors_b + 1);
          write_expect(PORT_A, e.offset, value, RESP_OKAY);
          read_expect(PORT_A, e.offset, value & e.mask);
          read_expect(PORT_B, e.offset, value & e.mask);
          write_expect(PORT_A, e.offset, e.reset, RESP_OKAY);
        end
        ACCESS_WO_BAND: begin
          read_value(PORT_B, 'h114, errors_b);
          write_expect(PORT_B, e.offset, 0, RESP_SLVERR);
          read_expect(PORT_B, 'h114, errors_b + 1);
          write_expect(PORT_A, e.offset, 0, RESP_OKAY);
          read_expect(PORT_A, e.offset, 0);
        end
        default: ;
      endcase
    end
    read_value(PORT_A, 'h114, errors_a);
    check(errors_a == 0, $sformatf("page A counted %0d access errors, expected 0", errors_a));
    read_value(PORT_B, 'h100, value);
    check(value[11], "page B access_error status bit not set");
    write_expect(PORT_B, 'h100, '1, RESP_OKAY);
    read_expect(PORT_B, 'h100, 0);
    $display("access types: done");
  endtask

  // Offsets that no register occupies, and partial strobes
  task automatic unmapped_and_strobes();
    logic [31:0] count;
    int unsigned refused;
    read_value(PORT_A, 'h114, count);
    refused = 5;
    read_expect(PORT_A, 'h0FC, 0, RESP_SLVERR);
    write_expect(PORT_A, 'h0FC, 1, RESP_SLVERR);
    read_expect(PORT_A, 'h10C0, 0, RESP_SLVERR);
    read_expect(PORT_A, 18'('h1000 + 'h100 * 4), 0, RESP_SLVERR);
    if (NUM_BANDS < 4) begin
      read_expect(PORT_A, 18'('h1000 + 'h100 * NUM_BANDS), 0, RESP_SLVERR);
      read_expect(PORT_A, 18'('h250 + 8 * NUM_BANDS), 0, RESP_SLVERR);
      refused += 2;
    end
    if (NUM_CHANNELS < 128) begin
      read_expect(PORT_A, 18'('h20000 + 'h400 * NUM_CHANNELS), 0, RESP_SLVERR);
      read_expect(PORT_LOCK, 18'('h400 + 4 * NUM_CHANNELS), 0, RESP_SLVERR);
      refused += 1;
    end
    if (NUM_LANES < 4) begin
      read_expect(PORT_LOCK, 18'('h100 + 4 * NUM_LANES), 0, RESP_SLVERR);
    end
    host_a.strobe = 4'h3;
    write_expect(PORT_A, 'h104, 32'hFFF, RESP_SLVERR);
    host_a.strobe = 4'hF;
    read_expect(PORT_A, 'h104, 0);
    read_expect(PORT_A, 'h114, count + refused);
    read_expect(PORT_A, 'h114 + 2, count + refused);
    write_expect(PORT_A, 'h100, '1, RESP_OKAY);
    $display("unmapped offsets and strobes: done");
  endtask

  // Channel blocks go to the store only for owned channels
  task automatic channel_blocks();
    int unsigned requests;
    int unsigned chan;
    logic [17:0] addr;
    logic [31:0] count;
    chan = NUM_CHANNELS - 3;
    addr = 18'('h20000 + 'h400 * chan + 4 * 'h12);

    write_expect(PORT_LOCK, 18'('h400 + 4 * chan), 32'h1, RESP_OKAY);
    read_value(PORT_B, 'h114, count);
    requests = chan_requests;
    write_expect(PORT_B, addr, 32'h1234_5678, RESP_SLVERR);
    read_expect(PORT_B, addr, 0, RESP_SLVERR);
    check(chan_requests == requests, "unowned channel access reached the store");
    read_expect(PORT_B, 'h114, count + 2);

    write_expect(PORT_A, addr, 32'hCAFE_0001, RESP_OKAY);
    check(chan_requests == requests + 1, "owned channel write not forwarded");
    check(
        chan_last.write && chan_last.part == PART_A && chan_last.chan == CHAN_W'(chan)
          && chan_last.addr == 8'h12 && chan_last.wdata == 32'hCAFE_0001,
        "forwarded write fields differ from the access");
    read_expect(PORT_A, addr, 32'hCAFE_0001);
    read_expect(PORT_A, 18'('h20000 + 'h400 * chan + 4 * 'h40), chan_initial(chan, 'h40));
    write_expect(PORT_A, 18'('h20000 + 'h400 * chan + 4 * 'hFF), 0, RESP_SLVERR);

    // Reassign to partition B
    write_expect(PORT_LOCK, 18'('h400 + 4 * chan), 32'h3, RESP_OKAY);
    read_expect(PORT_A, addr, 0, RESP_SLVERR);
    read_expect(PORT_B, addr, 32'hCAFE_0001);
    check(chan_last.part == PART_B, "forwarded read carries the wrong partition");
    write_expect(PORT_LOCK, 18'('h400 + 4 * chan), 32'h0, RESP_OKAY);
    read_expect(PORT_B, addr, 0, RESP_SLVERR);
    write_expect(PORT_A, 'h100, '1, RESP_OKAY);
    write_expect(PORT_B, 'h100, '1, RESP_OKAY);
    $display("channel blocks: done");
  endtask

  // Both pages to the channel store at once are served one at a time
  task automatic channel_both_pages();
    int unsigned requests;
    requests = chan_requests;
    write_expect(PORT_LOCK, 'h400, 32'h1, RESP_OKAY);
    write_expect(PORT_LOCK, 'h404, 32'h3, RESP_OKAY);
    host_a.no_delay = 1'b1;
    host_b.no_delay = 1'b1;
    fork
      write_expect(PORT_A, 18'('h20000 + 4 * 5), 32'hAAAA_0005, RESP_OKAY);
      write_expect(PORT_B, 18'('h20400 + 4 * 5), 32'hBBBB_0005, RESP_OKAY);
    join
    host_a.no_delay = 1'b0;
    host_b.no_delay = 1'b0;
    check(chan_requests == requests + 2, "two simultaneous channel writes not both forwarded");
    read_expect(PORT_A, 18'('h20000 + 4 * 5), 32'hAAAA_0005);
    read_expect(PORT_B, 18'('h20400 + 4 * 5), 32'hBBBB_0005);
    $display("channel writes from both pages: done");
  endtask

  // A lock change in the clock that performs a page access: the access sees the old owner
  task automatic lock_meets_access();
    logic [1:0] resp_a;
    logic [1:0] resp_lock;
    int unsigned requests;
    write_expect(PORT_LOCK, 'h408, 32'h1, RESP_OKAY);
    requests = chan_requests;
    host_a.no_delay    = 1'b1;
    host_lock.no_delay = 1'b1;
    fork
      host_a.write(18'('h20800 + 4 * 7), 32'h0707_0707, resp_a);
      host_lock.write('h408, 32'h3, resp_lock);
    join
    host_a.no_delay    = 1'b0;
    host_lock.no_delay = 1'b0;
    check(host_a.taken_cycle == host_lock.taken_cycle,
          "lock and page writes were not taken in the same clock");
    check(resp_a == RESP_OKAY && resp_lock == RESP_OKAY, $sformatf(
          "same-clock lock change: page resp %0d, lock resp %0d", resp_a, resp_lock));
    check(chan_requests == requests + 1, "access under the old owner was not forwarded");
    read_expect(PORT_A, 18'('h20800 + 4 * 7), 0, RESP_SLVERR);
    write_expect(PORT_A, 'h100, '1, RESP_OKAY);
    $display("lock change meets page access: done");
  endtask

  // Writes from both pages to different shared registers in one clock both land
  task automatic shared_writes_same_clock();
    logic [1:0] resp_a;
    logic [1:0] resp_b;
    if (NUM_BANDS < 2) return;
    write_expect(PORT_LOCK, 'h010, 32'h2, RESP_OKAY);
    host_a.no_delay = 1'b1;
    host_b.no_delay = 1'b1;
    fork
      host_a.write('h1004, 32'h0000_1111, resp_a);
      host_b.write('h1104, 32'h0000_2222, resp_b);
    join
    host_a.no_delay = 1'b0;
    host_b.no_delay = 1'b0;
    check(host_a.taken_cycle == host_b.taken_cycle, "shared writes not taken in one clock");
    check(resp_a == RESP_OKAY && resp_b == RESP_OKAY, "shared writes in one clock refused");
    check(fe_cfg[0].agc_target == 16'h1111 && fe_cfg[1].agc_target == 16'h2222,
          "shared writes in one clock did not both land");
    write_expect(PORT_B, 'h1004, 32'h0000_3333, RESP_SLVERR);
    check(fe_cfg[0].agc_target == 16'h1111, "non-owner write changed band 0");
    write_expect(PORT_LOCK, 'h010, 32'h0, RESP_OKAY);
    write_expect(PORT_B, 'h100, '1, RESP_OKAY);
    $display("shared writes in one clock: done");
  endtask

  // Setting fields reach the ports at the documented positions
  task automatic band_fields();
    logic [31:0] v;
    for (int b = 0; b < NUM_BANDS; b++) begin
      logic [17:0] base;
      base = 18'('h1000 + 'h100 * b);
      v = $urandom;
      write_expect(PORT_A, base, v, RESP_OKAY);
      check(
          fe_cfg[b].hist_window_log2 == v[4:0] && fe_cfg[b].agc_enable == v[8]
            && fe_cfg[b].agc_shift == v[15:12] && fe_cfg[b].agc_gain_manual == v[23:16],
          $sformatf("FE_CTRL(%0d) fields", b));
      v = $urandom;
      write_expect(PORT_A, base + 'h0C, v, RESP_OKAY);
      check(
          im_cfg[b].rq_threshold == v[2:0] && im_cfg[b].rq_adaptive == v[4]
            && im_cfg[b].rq_window_log2 == v[12:8],
          $sformatf("IM_CTRL(%0d) fields", b));
      v = $urandom;
      write_expect(PORT_A, base + 'h10, v, RESP_OKAY);
      check(im_cfg[b].rq_target == v[15:0], $sformatf("IM_TARGET(%0d)", b));
      v = $urandom;
      write_expect(PORT_A, base + 'h14, v, RESP_OKAY);
      check(
          im_cfg[b].blank_enable == v[0] && im_cfg[b].blank_threshold == v[7:4]
            && im_cfg[b].blank_pre == v[10:8] && im_cfg[b].blank_post == v[23:16],
          $sformatf("IM_BLANK(%0d) fields", b));
      for (int n = 0; n < NUM_NOTCHES; n++) begin
        v = $urandom;
        write_expect(PORT_A, base + 18'('h18 + 4 * n), v, RESP_OKAY);
        check(
            im_cfg[b].notch[n].enable == v[0] && im_cfg[b].notch[n].freeze == v[1]
              && im_cfg[b].notch[n].radius == v[6:4] && im_cfg[b].notch[n].step == v[11:8]
              && im_cfg[b].notch[n].start == v[31:12],
            $sformatf("IM_NOTCH(%0d,%0d) fields", b, n));
      end

      // Status fields
      fe_status[b].started          = 1'b1;
      fe_status[b].cadence_error    = 1'b0;
      fe_status[b].gain             = 8'(8'h40 + b);
      fe_status[b].hist_seq         = 16'(16'hBEE0 + b);
      fe_status[b].sample_index     = 48'h1234_5678_9ABC + 48'(b);
      im_status[b].rq_threshold     = 3'(b + 2);
      im_status[b].ring_write_index = 48'hABCD_0000_0080 + 48'(b << 7);
      im_status[b].blank_count      = 32'h5100_0000 + 32'(b);
      im_status[b].notch_freq       = {20'(20'hA0000 + b), 20'(20'h30000 + b)};
      im_status[b].notch_converged  = 2'b10;
      for (int k = 0; k < HIST_BINS; k++) begin
        fe_status[b].hist_i[k] = 24'(24'h100000 + k + (b << 8));
        fe_status[b].hist_q[k] = 24'(24'h200000 + k + (b << 8));
      end
      @(posedge clk);
      read_expect(PORT_B, base + 'h20, {16'(16'hBEE0 + b), 8'(8'h40 + b), 1'b0, 3'(b + 2), 4'b0001
                  });
      read_expect(PORT_B, base + 'h24, 32'h5678_9ABC + b);
      read_expect(PORT_B, base + 'h34, 32'h5100_0000 + b);
      read_expect(PORT_B, base + 'h38, {12'h000, 20'(20'h30000 + b)});
      read_expect(PORT_B, base + 'h3C, {12'h800, 20'(20'hA0000 + b)});
      read_expect(PORT_B, base + 'h28, 32'h0000_1234);
      read_expect(PORT_A, base + 'h2C, 32'h0000_0080 + (b << 7));
      read_expect(PORT_A, base + 'h30, 32'h0000_ABCD);
      for (int k = 0; k < HIST_BINS; k += 5) begin
        read_expect(PORT_A, base + 18'('h40 + 4 * k), 32'h100000 + k + (b << 8));
        read_expect(PORT_B, base + 18'('h80 + 4 * k), 32'h200000 + k + (b << 8));
      end
      write_expect(PORT_A, base, 0, RESP_OKAY);
      write_expect(PORT_A, base + 'h0C, 0, RESP_OKAY);
      write_expect(PORT_A, base + 'h10, 0, RESP_OKAY);
    end
    $display("band fields: done");
  endtask

  // A command bit drives its command for exactly one clock
  task automatic band_commands();
    int unsigned restarts;
    int unsigned clears;
    restarts = 0;
    clears   = 0;
    fork
      begin
        write_expect(PORT_A, 'h1008, 32'h3, RESP_OKAY);
        repeat (3) @(posedge clk);
      end
      begin
        repeat (40) begin
          @(posedge clk);
          if (fe_cmd[0].hist_restart) restarts++;
          if (fe_cmd[0].cadence_clear) clears++;
        end
      end
    join
    check(restarts == 1 && clears == 1, $sformatf(
          "FE_CMD pulses: %0d restarts, %0d clears, expected one each", restarts, clears));
  endtask

  // Measurement settings follow MEAS_OWNER, PPS settings follow PPS_OWNER
  task automatic time_owners();
    write_expect(PORT_LOCK, 'h018, 32'h1, RESP_OKAY);
    write_expect(PORT_A, 'h204, 32'h0001_0000, RESP_SLVERR);
    write_expect(PORT_B, 'h204, 32'h0001_0000, RESP_OKAY);
    write_expect(PORT_B, 'h208, 32'h89AB_CDEF, RESP_OKAY);
    write_expect(PORT_B, 'h20C, 32'h0000_0012, RESP_OKAY);
    write_expect(PORT_B, 'h214, 32'h1, RESP_SLVERR);
    write_expect(PORT_A, 'h214, 32'h05DA_8A00, RESP_OKAY);
    write_expect(PORT_A, 'h210, 32'h1, RESP_OKAY);
    check(meas_cfg.meas_interval == 32'h0001_0000 && meas_cfg.meas_tick == 64'h12_89AB_CDEF,
          "measurement settings at the port");
    check(meas_cfg.pps_period == 32'h05DA_8A00 && meas_cfg.pps_enable, "PPS settings at port");
    read_expect(PORT_A, 'h020, 32'h2 | (((1 << NUM_BANDS) - 1) << 8));
    read_expect(PORT_B, 'h020, 32'h4);
    write_expect(PORT_LOCK, 'h018, 32'h0, RESP_OKAY);
    write_expect(PORT_A, 'h100, '1, RESP_OKAY);
    write_expect(PORT_B, 'h100, '1, RESP_OKAY);
    $display("time owners: done");
  endtask

  // The high half of a split counter comes from the low read
  task automatic tick_latch();
    logic [31:0] low;
    logic [31:0] high;
    longint unsigned earlier;
    longint unsigned later;
    longint unsigned value;
    for (int i = 0; i < 6; i++) begin
      // Half of the reads straddle a carry into the high word
      if (i % 2 == 1) begin
        tick = {32'(i), 32'hFFFF_FFF8};
      end
      earlier = tick;
      read_value(PORT_A, 'h010, low);
      repeat ($urandom_range(300)) @(posedge clk);
      read_value(PORT_A, 'h014, high);
      value = {high, low};
      later = tick;
      check(value >= earlier && value <= later, $sformatf(
            "tick read 0x%016x outside 0x%016x..0x%016x", value, earlier, later));
    end
    $display("tick latch: done");
  endtask

  // W1C against events, the interrupt output and a clear meeting an event
  task automatic interrupts();
    logic [1:0] resp;
    write_expect(PORT_A, 'h104, 32'h0000_0010, RESP_OKAY);
    pulse_event(PORT_A, 32'h10);
    repeat (3) @(posedge clk);
    check(irq[0] && !irq[1], "irq A not raised by an enabled event");
    read_expect(PORT_A, 'h108, 32'h10);
    write_expect(PORT_A, 'h100, 32'h10, RESP_OKAY);
    repeat (2) @(posedge clk);
    check(!irq[0], "irq A still high after W1C");

    // Clear performed in the same clock as a new event: the bit stays set
    pulse_event(PORT_A, 32'h40);
    fork
      host_a.write('h100, 32'h40, resp);
      begin
        wait (page_rsp[0].awready);
        @(posedge clk);
        events[0] <= sn_events_t'(12'h040);
        @(posedge clk);
        events[0] <= '0;
      end
    join
    read_expect(PORT_A, 'h100, 32'h40);
    write_expect(PORT_A, 'h100, 32'h40, RESP_OKAY);
    read_expect(PORT_A, 'h100, 32'h0);

    // The same clear one clock later than the event clears it
    fork
      host_a.write('h100, 32'h40, resp);
      begin
        wait (page_rsp[0].awready);
        events[0] <= sn_events_t'(12'h040);
        @(posedge clk);
        events[0] <= '0;
      end
    join
    read_expect(PORT_A, 'h100, 32'h0);
    check(irq == 2'b00, "irq high with nothing pending");
    write_expect(PORT_A, 'h104, 0, RESP_OKAY);
    $display("interrupts: done");
  endtask

  task automatic pulse_event(int port, logic [11:0] bits);
    @(posedge clk);
    events[port] <= sn_events_t'(bits);
    @(posedge clk);
    events[port] <= '0;
  endtask

  // Cadence errors go to the band's control owner
  task automatic cadence_routing();
    int unsigned band;
    band = NUM_BANDS - 1;
    write_expect(PORT_LOCK, 'h010, 32'(1 << band), RESP_OKAY);
    @(posedge clk);
    fe_status[band].cadence_error = 1'b1;
    repeat (3) @(posedge clk);
    read_expect(PORT_B, 'h100, 32'h400);
    read_expect(PORT_A, 'h100, 32'h0);
    fe_status[band].cadence_error = 1'b0;
    write_expect(PORT_B, 'h100, '1, RESP_OKAY);
    write_expect(PORT_LOCK, 'h010, 32'h0, RESP_OKAY);
    $display("cadence routing: done");
  endtask

  // Time marks are captured for both pages and raise the event where enabled
  task automatic time_marks();
    sn_time_mark_t mark;
    mark        = '0;
    mark.valid  = 1'b1;
    mark.seq    = 16'h00A5;
    mark.rising = 1'b1;
    mark.tick   = 64'h0000_0042_1234_5678;
    for (int b = 0; b < NUM_BANDS; b++) begin
      mark.sample[b] = 48'h9000_0000_0000 + 48'(b * 48'h1_0000_0001);
    end
    write_expect(PORT_B, 'h240, 32'h1, RESP_OKAY);
    check(tm_enable == 2'b10, "time-mark enable at the port");
    @(posedge clk);
    time_mark <= mark;
    @(posedge clk);
    time_mark <= '0;
    repeat (3) @(posedge clk);
    read_expect(PORT_A, 'h244, 32'h8001_00A5);
    mark_lost <= 16'h3C5A;
    @(posedge clk);
    read_expect(PORT_B, 'h230, 32'h0000_3C5A);
    read_expect(PORT_B, 'h248, 32'h1234_5678);
    read_expect(PORT_B, 'h24C, 32'h0000_0042);
    for (int b = 0; b < NUM_BANDS; b++) begin
      read_expect(PORT_A, 18'('h250 + 8 * b), 32'(b));
      read_expect(PORT_A, 18'('h254 + 8 * b), 32'h9000 + b);
    end
    read_expect(PORT_B, 'h100, 32'h200);
    read_expect(PORT_A, 'h100, 32'h0);
    write_expect(PORT_B, 'h100, '1, RESP_OKAY);
    write_expect(PORT_B, 'h240, 32'h0, RESP_OKAY);
    $display("time marks: done");
  endtask

  // Ring peek through the snapshot port
  task automatic ring_peek();
    logic [RING_WIDX_W-1:0] word;
    logic [RING_WORD_W-1:0] data;
    logic [           31:0] status;
    for (int b = 0; b < NUM_BANDS; b++) begin
      int port;
      port = b % 2;
      word = {9'(b + 1), 32'($urandom)};
      data = ring_data(b, word);
      write_expect(port, 'h400, word[31:0], RESP_OKAY);
      write_expect(port, 'h404, 32'(word[40:32]), RESP_OKAY);
      write_expect(port, 'h408, 32'(b), RESP_OKAY);
      write_expect(port, 'h408, 32'(b), RESP_SLVERR);
      do begin
        read_value(port, 'h40C, status);
      end while (status[0]);
      check(status[3:1] == {word[1], word[0], 1'b1}, $sformatf(
            "peek status 0x%08x for word 0x%011x", status, word));
      read_expect(port, 'h410, 32'(RING_BLANK_W'(32'(word) ^ 32'h5A5A_0000)));
      for (int k = 0; k < 16; k++) begin
        read_expect(port, 18'('h440 + 4 * k), data[32*k+:32]);
      end
      read_expect(port, 'h408, 32'(b));
      write_expect(port, 'h100, '1, RESP_OKAY);
    end
    if (NUM_BANDS < 4) begin
      write_expect(PORT_A, 'h408, 32'(NUM_BANDS), RESP_SLVERR);
    end
    write_expect(PORT_A, 'h100, '1, RESP_OKAY);
    $display("ring peek: done");
  endtask

  // Peeks of both pages at the same time are served one after the other
  task automatic ring_peek_both_pages();
    logic [RING_WIDX_W-1:0] word [2];
    for (int round = 0; round < 4; round++) begin
      for (int p = 0; p < 2; p++) begin
        word[p] = {9'(round + 2 * p + 1), 32'($urandom)};
        write_expect(p, 'h400, word[p][31:0], RESP_OKAY);
        write_expect(p, 'h404, 32'(word[p][40:32]), RESP_OKAY);
      end
      fork
        write_expect(PORT_A, 'h408, 32'(round % NUM_BANDS), RESP_OKAY);
        write_expect(PORT_B, 'h408, 32'((round + 1) % NUM_BANDS), RESP_OKAY);
      join
      for (int p = 0; p < 2; p++) begin
        logic [           31:0] status;
        logic [RING_WORD_W-1:0] data;
        data = ring_data((round + p) % NUM_BANDS, word[p]);
        do begin
          read_value(p, 'h40C, status);
        end while (status[0]);
        check(status[3:1] == {word[p][1], word[p][0], 1'b1}, $sformatf(
              "page %0d peek status 0x%08x for word 0x%011x", p, status, word[p]));
        for (int k = 0; k < 16; k++) begin
          read_expect(p, 18'('h440 + 4 * k), data[32*k+:32]);
        end
        write_expect(p, 'h100, '1, RESP_OKAY);
      end
    end
    $display("ring peek from both pages: done");
  endtask

  // An index write 0 to 3 clocks after the PEEK_CTRL response lands while the
  // peek is busy. The peek returns the word it started with, and the index
  // registers read back the new value.
  task automatic ring_peek_index_moved();
    for (int p = 0; p < 2; p++) begin
      for (int b = 0; b < NUM_BANDS; b++) begin
        for (int delay = 0; delay < 4; delay++) begin
          logic [RING_WIDX_W-1:0] first;
          logic [RING_WIDX_W-1:0] moved;
          logic [RING_WORD_W-1:0] data;
          logic [           31:0] status;
          first = {9'(4 * b + delay + 1), 32'($urandom)};
          moved = {first[40:32] ^ 9'(delay == 3), ~first[31:0]};
          data  = ring_data(b, first);
          write_expect(p, 'h400, first[31:0], RESP_OKAY);
          write_expect(p, 'h404, 32'(first[40:32]), RESP_OKAY);
          if (p == PORT_A) host_a.no_delay = 1'b1;
          else host_b.no_delay = 1'b1;
          write_expect(p, 'h408, 32'(b), RESP_OKAY);
          repeat (delay) @(posedge clk);
          write_expect(p, 'h400, moved[31:0], RESP_OKAY);
          if (delay == 3) write_expect(p, 'h404, 32'(moved[40:32]), RESP_OKAY);
          read_value(p, 'h40C, status);
          host_a.no_delay = 1'b0;
          host_b.no_delay = 1'b0;
          check(status[0], $sformatf("page %0d band %0d delay %0d: peek done before the index write",
                                     p, b, delay));
          read_expect(p, 'h400, moved[31:0]);
          read_expect(p, 'h404, 32'(moved[40:32]));
          do begin
            read_value(p, 'h40C, status);
          end while (status[0]);
          check(status[3:1] == {first[1], first[0], 1'b1}, $sformatf(
                "page %0d band %0d delay %0d: peek status 0x%08x for word 0x%011x", p, b, delay,
                status, first));
          read_expect(p, 'h410, 32'(RING_BLANK_W'(32'(first) ^ 32'h5A5A_0000)));
          for (int k = 0; k < 16; k++) begin
            read_expect(p, 18'('h440 + 4 * k), data[32*k+:32]);
          end
          read_expect(p, 'h400, moved[31:0]);
          write_expect(p, 'h100, '1, RESP_OKAY);
        end
      end
    end
    $display("ring peek with the index moved while busy: done");
  endtask

  // DMA ring registers drive the DMA settings and show its status
  task automatic dma_registers();
    write_expect(PORT_B, 'h300, 32'h1234_5FFF, RESP_OKAY);
    write_expect(PORT_B, 'h304, 32'h0000_00AB, RESP_OKAY);
    write_expect(PORT_B, 'h308, 32'h0000_0400, RESP_OKAY);
    write_expect(PORT_B, 'h314, 32'h0000_0011, RESP_OKAY);
    write_expect(PORT_B, 'h30C, 32'h1, RESP_OKAY);
    check(
        dma_cfg[1].enable && dma_cfg[1].base == 40'hAB_1234_5F80 && dma_cfg[1].size == 20'h400
          && dma_cfg[1].read_index == 20'h11 && !dma_cfg[0].enable,
        "DMA settings at the port");
    dma_status[1].write_index  = 20'h00123;
    dma_status[1].drops        = 32'h0000_0777;
    dma_status[1].active       = 1'b1;
    dma_status[1].window_error = 1'b0;
    dma_status[1].halted       = 1'b1;
    dma_status[1].busy         = 1'b1;
    @(posedge clk);
    read_expect(PORT_B, 'h310, 32'h123);
    read_expect(PORT_B, 'h318, 32'h777);
    read_expect(PORT_B, 'h31C, 32'hB);
    read_expect(PORT_A, 'h31C, 32'h0);
    dma_status[1] = '0;
    $display("DMA registers: done");
  endtask

  // Peak and snapshot rings, capture and the regulators of partition B
  task automatic dma_class_registers();
    int unsigned pulses;
    write_expect(PORT_A, 'h620, 32'h0002_0080, RESP_OKAY);
    write_expect(PORT_A, 'h624, 32'h0000_0012, RESP_OKAY);
    write_expect(PORT_A, 'h628, 32'h0000_0200, RESP_OKAY);
    write_expect(PORT_A, 'h634, 32'h0000_0005, RESP_OKAY);
    write_expect(PORT_A, 'h62C, 32'h1, RESP_OKAY);
    write_expect(PORT_B, 'h600, 32'h0000_1000, RESP_OKAY);
    write_expect(PORT_B, 'h60C, 32'h1, RESP_OKAY);
    check(class_cfg[0][1].enable && class_cfg[0][1].base == 40'h12_0002_0080
            && class_cfg[0][1].size == 20'h200 && class_cfg[0][1].read_index == 20'h5
            && !class_cfg[0][0].enable && class_cfg[1][0].enable
            && class_cfg[1][0].base == 40'h1000 && !class_cfg[1][1].enable,
          "peak and snapshot settings at the port");
    class_status[0][1].write_index  = 20'h00077;
    class_status[0][1].drops        = 32'h0000_0321;
    class_status[0][1].halted       = 1'b1;
    class_status[0][1].active       = 1'b1;
    class_status[1][0].window_error = 1'b1;
    capture_status[1].busy          = 1'b1;
    capture_status[1].truncated     = 1'b1;
    capture_status[1].seq           = 16'h0042;
    capture_status[1].count         = 20'h0_0123;
    stale_drops[1]                  = 32'h0000_0009;
    @(posedge clk);
    read_expect(PORT_A, 'h630, 32'h77);
    read_expect(PORT_A, 'h638, 32'h321);
    read_expect(PORT_A, 'h63C, 32'h3);
    read_expect(PORT_B, 'h61C, 32'h4);
    read_expect(PORT_B, 'h650, 32'h0042_0005);
    read_expect(PORT_B, 'h654, 32'h123);
    read_expect(PORT_B, 'h660, 32'h9);
    read_expect(PORT_A, 'h660, 32'h0);
    read_expect(PORT_A, 'h664, 32'h0, RESP_SLVERR);
    class_status   = '0;
    capture_status = '0;
    stale_drops    = '0;

    // A write of CAPTURE_CTRL with bit 0 sends one request with the staged settings
    write_expect(PORT_B, 'h644, 32'h0000_1F80, RESP_OKAY);
    write_expect(PORT_B, 'h648, 32'h0000_00AB, RESP_OKAY);
    write_expect(PORT_B, 'h64C, 32'h0000_0040, RESP_OKAY);
    write_expect(PORT_B, 'h658, 32'h8765_43FF, RESP_OKAY);
    write_expect(PORT_B, 'h65C, 32'h0000_0134, RESP_OKAY);
    read_expect(PORT_B, 'h658, 32'h8765_4380);
    read_expect(PORT_B, 'h65C, 32'h34);
    pulses = 0;
    fork
      repeat (20) begin
        @(posedge clk);
        if (capture_req[1].valid) begin
          pulses++;
          check(capture_req[1].next && capture_req[1].band == BAND_W'(NUM_BANDS - 1)
                  && capture_req[1].start_word == 41'h1_5600_003F && capture_req[1].length == 20'h40
                  && capture_req[1].buffer == 40'h34_8765_4380,
                "capture request fields");
        end
        check(!capture_req[0].valid, "capture request on the other partition");
      end
      write_expect(PORT_B, 'h640, 32'h3 | ((NUM_BANDS - 1) << 4), RESP_OKAY);
    join
    check(pulses == 1, $sformatf("capture start gave %0d requests", pulses));
    read_expect(PORT_B, 'h640, 32'h2 | ((NUM_BANDS - 1) << 4));

    // Regulators: partition A from the first block, partition B from the second
    write_expect(PORT_LOCK, 'h054, 32'h0200_0003, RESP_OKAY);
    write_expect(PORT_LOCK, 'h068, 32'h0300_0004, RESP_OKAY);
    write_expect(PORT_LOCK, 'h06C, 32'h0, RESP_SLVERR);
    @(posedge clk);
    check(regulator[0][1] == 32'h0200_0003 && regulator[1][2] == 32'h0300_0004
            && regulator[1][0] == 32'h1000_0008 && regulator[0][2] == 32'h1000_0008,
          "regulator settings at the port");
    write_expect(PORT_LOCK, 'h054, 32'h1000_0008, RESP_OKAY);
    write_expect(PORT_LOCK, 'h068, 32'h1000_0008, RESP_OKAY);
    $display("DMA class registers: done");
  endtask

  // ---------------------------------------------------------------------------
  // Ring restarts
  // ---------------------------------------------------------------------------
  localparam int unsigned RESTART_SIZE = 14;

  function automatic logic [17:0] ring_reg(int r, int unsigned word);
    return 18'(((r == 0) ? 'h300 : (r == 1) ? 'h600 : 'h620) + 4 * word);
  endfunction

  task automatic poll_status(int p, int r, logic [31:0] mask, logic [31:0] want, string what);
    logic [31:0] data;
    int unsigned polls;
    polls = 0;
    do begin
      read_value(p, ring_reg(r, 7), data);
      if (++polls > 50) $fatal(1, "partition %0d ring %0d: %s never seen", p, r, what);
    end while ((data & mask) != want);
  endtask

  task automatic offer_records(int p, int r, int unsigned count);
    ring_offers[p][r] = count;
    while (ring_offers[p][r] != 0) @(posedge clk);
    repeat (2) @(posedge clk);
  endtask

  // The ring takes size - 1 records from slot 0 and drops the next one
  task automatic expect_fresh_ring(int p, int r, string what);
    int unsigned drops;
    read_expect(p, ring_reg(r, 5), 32'h0);
    read_expect(p, ring_reg(r, 4), 32'h0);
    check(port_cfg(p, r).read_index == 0, $sformatf(
          "%s: partition %0d ring %0d read index %0d at the port", what, p, r,
          port_cfg(p, r).read_index));
    drops = model_drops[p][r];
    offer_records(p, r, RESTART_SIZE - 1);
    read_expect(p, ring_reg(r, 4), RESTART_SIZE - 1);
    read_expect(p, ring_reg(r, 6), drops);
    offer_records(p, r, 1);
    read_expect(p, ring_reg(r, 6), drops + 1);
  endtask

  task automatic set_window(int p, logic [39:0] base, logic [39:0] size);
    logic [17:0] at;
    at = 18'('h030 + 'h10 * p);
    write_expect(PORT_LOCK, at, base[31:0], RESP_OKAY);
    write_expect(PORT_LOCK, at + 4, 32'(base[39:32]), RESP_OKAY);
    write_expect(PORT_LOCK, at + 8, size[31:0], RESP_OKAY);
    write_expect(PORT_LOCK, at + 12, 32'(size[39:32]), RESP_OKAY);
  endtask

  // Every ring of both partitions restarted by its enable and by its window
  task automatic ring_restarts();
    logic [39:0] window[2];
    window = '{40'h00_4000_0000, 40'h00_8000_0000};
    ring_model_clear();
    ring_model_on = 1'b1;
    for (int p = 0; p < 2; p++) set_window(p, window[p], 40'h10_0000);
    for (int p = 0; p < 2; p++) begin
      for (int r = 0; r < 3; r++) begin
        logic [39:0] base;
        base = window[p] + 40'h1000 * (r + 1);
        write_expect(p, ring_reg(r, 0), base[31:0], RESP_OKAY);
        write_expect(p, ring_reg(r, 1), 32'(base[39:32]), RESP_OKAY);
        write_expect(p, ring_reg(r, 2), RESTART_SIZE, RESP_OKAY);
        write_expect(p, ring_reg(r, 3), 32'h1, RESP_OKAY);
        poll_status(p, r, 32'h1, 32'h1, "first activation");

        // Nine records read, then the enable cleared and set again
        offer_records(p, r, 9);
        read_expect(p, ring_reg(r, 4), 32'd9);
        write_expect(p, ring_reg(r, 5), 32'd9, RESP_OKAY);
        write_expect(p, ring_reg(r, 3), 32'h0, RESP_OKAY);
        poll_status(p, r, 32'h1, 32'h0, "disable");
        read_expect(p, ring_reg(r, 5), 32'd9);
        write_expect(p, ring_reg(r, 3), 32'h1, RESP_OKAY);
        poll_status(p, r, 32'h1, 32'h1, "activation by the enable");
        expect_fresh_ring(p, r, "enable");

        // Every record read, two more written, then the window shrunk and restored
        write_expect(p, ring_reg(r, 5), RESTART_SIZE - 1, RESP_OKAY);
        offer_records(p, r, 3);
        read_expect(p, ring_reg(r, 4), 32'd2);
        write_expect(p, ring_reg(r, 5), 32'd2, RESP_OKAY);
        set_window(p, window[p], 40'h1000);
        poll_status(p, r, 32'h5, 32'h4, "window error");
        read_expect(p, ring_reg(r, 5), 32'd2);
        set_window(p, window[p], 40'h10_0000);
        poll_status(p, r, 32'h5, 32'h1, "activation by the window");
        expect_fresh_ring(p, r, "window");
        write_expect(p, ring_reg(r, 3), 32'h0, RESP_OKAY);
        write_expect(p, ring_reg(r, 5), 32'h0, RESP_OKAY);
      end
    end
    ring_restart_race();
    repeat (4) @(posedge clk);
    ring_model_on = 1'b0;
    @(posedge clk);
    dma_status   = '0;
    class_status = '0;
    for (int p = 0; p < 2; p++) set_window(p, '0, '0);
    $display("ring restarts: done");
  endtask

  // A write of the read index around the clock in which the page sees the ring
  // start: one performed up to that clock is lost, a later one is kept.
  longint ridx_taken[2];

  always @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      if (page_req[p].awvalid && page_req[p].wvalid && page_rsp[p].awready) ridx_taken[p] = cycle;
    end
  end

  task automatic ring_restart_race();
    int unsigned lost;
    int unsigned kept;
    int unsigned same;
    lost = 0;
    kept = 0;
    same = 0;
    host_a.no_delay    = 1'b1;
    host_b.no_delay    = 1'b1;
    host_lock.no_delay = 1'b1;
    for (int p = 0; p < 2; p++) begin
      for (int r = 0; r < 3; r++) begin
        logic [39:0] base;
        base = 40'h00_4000_0000 + 40'h4000_0000 * p + 40'h1000 * (r + 1);
        write_expect(p, ring_reg(r, 0), base[31:0], RESP_OKAY);
        write_expect(p, ring_reg(r, 2), RESTART_SIZE, RESP_OKAY);
        write_expect(p, ring_reg(r, 3), 32'h1, RESP_OKAY);
        poll_status(p, r, 32'h1, 32'h1, "activation before the race");
        for (int d = 0; d < 18; d++) begin
          logic [31:0] value;
          logic [31:0] data;
          longint      performed;
          longint      cleared;
          value = 32'(3 + d % 7);
          set_window(p, 40'h00_4000_0000 + 40'h4000_0000 * p, 40'h1000);
          poll_status(p, r, 32'h1, 32'h0, "window error before the race");
          write_expect(p, ring_reg(r, 5), 32'h1, RESP_OKAY);
          fork
            set_window(p, 40'h00_4000_0000 + 40'h4000_0000 * p, 40'h10_0000);
            begin
              repeat (d) @(posedge clk);
              write_expect(p, ring_reg(r, 5), value, RESP_OKAY);
            end
          join
          poll_status(p, r, 32'h1, 32'h1, "activation in the race");
          performed = ridx_taken[p] + 1;
          cleared   = ring_started[p][r];
          read_value(p, ring_reg(r, 5), data);
          if (performed <= cleared) begin
            check(data == 0, $sformatf(
                  "partition %0d ring %0d: write performed %0d clocks before the start kept, %0d",
                  p, r, cleared - performed, data));
            lost++;
            same += (performed == cleared);
          end else begin
            check(data == value, $sformatf(
                  "partition %0d ring %0d: write performed %0d clocks after the start lost, %0d",
                  p, r, performed - cleared, data));
            kept++;
          end
        end
        write_expect(p, ring_reg(r, 3), 32'h0, RESP_OKAY);
        write_expect(p, ring_reg(r, 5), 32'h0, RESP_OKAY);
      end
    end
    host_a.no_delay    = 1'b0;
    host_b.no_delay    = 1'b0;
    host_lock.no_delay = 1'b0;
    check(same > 0 && lost > same && kept > 0, $sformatf(
          "race: %0d writes lost, %0d of them in the clock of the start, %0d kept", lost, same,
          kept));
    $display("ring restart race: %0d writes lost (%0d in the clock of the start), %0d kept", lost,
             same, kept);
  endtask

  // Acquisition job fields, submission, answer and soft reset
  task automatic acquisition_jobs(int port);
    int                              other;
    logic                     [31:0] fields      [13];
    logic                     [31:0] status;
    logic                     [31:0] accepted;
    logic                     [31:0] refused;
    int unsigned                     offers;
    int unsigned                     other_offers;
    sn_acq_pkg::sn_acq_job_t         want;
    other = 1 - port;

    // Job fields as the register table of the specification places them
    for (int k = 0; k < 13; k++) begin
      fields[k] = $urandom;
      write_expect(port, 18'('h700 + 4 * k), fields[k], RESP_OKAY);
    end
    want               = '0;
    want.tag           = fields[0][15:0];
    want.snapshot_addr = {fields[2][7:0], fields[1][31:3], 3'b000};
    want.snapshot_beats = fields[3][23:0];
    want.code_pilot    = fields[4][31];
    want.code_addr     = fields[4][12:0];
    want.code_length   = fields[5][13:0];
    want.signal        = sn_acq_pkg::sn_acq_signal_e'(fields[6][1:0]);
    want.log2_points   = fields[6][7:4];
    want.coherent      = fields[6][12:8];
    want.noncoherent   = fields[6][20:16];
    want.carrier_rate  = fields[7];
    want.resample_rate = fields[8];
    want.code_rate     = fields[9];
    want.doppler_first = fields[10][13:0];
    want.doppler_step  = fields[10][23:16];
    want.doppler_bins  = fields[11][9:0];
    want.threshold     = fields[12];

    // Engine status words
    acq_status[port].queued      = 3'($urandom_range(1, 4));
    acq_status[port].active      = 1'b1;
    acq_status[port].bins_served = $urandom;
    acq_status[port].jobs_done   = $urandom;
    read_value(port, 'h748, accepted);
    read_value(port, 'h74C, refused);
    read_expect(port, 'h750, acq_status[port].bins_served);
    read_expect(port, 'h754, acq_status[port].jobs_done);
    read_value(port, 'h744, status);
    check(status[2:0] == acq_status[port].queued && status[4] && status[10:8] == 3'b000,
          $sformatf("page %0d ACQ_STATUS 0x%08x before a submission", port, status));

    // A write without bit 0 offers nothing
    offers       = acq_offers[port];
    other_offers = acq_offers[other];
    write_expect(port, 'h740, 32'hFFFF_FFFE, RESP_OKAY);
    repeat (8) @(posedge clk);
    check(acq_offers[port] == offers, $sformatf("page %0d offered a job without bit 0", port));

    // Accepted job
    acq_refusing[port] = 1'b0;
    acq_delay[port]    = 0;
    write_expect(port, 'h740, 32'h1, RESP_OKAY);
    read_value(port, 'h744, status);
    check(acq_offers[port] == offers + 1, $sformatf(
          "page %0d made %0d offers for one submission", port, acq_offers[port] - offers));
    check(acq_offered[port] == want, $sformatf(
          "page %0d offered job %h, expected %h", port, acq_offered[port], want));
    check(status[10:8] == 3'b010, $sformatf(
          "page %0d ACQ_STATUS 0x%08x after an accepted job", port, status));
    read_expect(port, 'h748, accepted + 1);
    read_expect(port, 'h74C, refused);

    // Refused job, with the reason in ACQ_STATUS
    acq_refusing[port]    = 1'b1;
    acq_answer_code[port] = sn_acq_pkg::REFUSE_BINS;
    write_expect(port, 'h740, 32'h1, RESP_OKAY);
    read_value(port, 'h744, status);
    check(status[10:8] == 3'b100 && status[14:12] == 3'(sn_acq_pkg::REFUSE_BINS), $sformatf(
          "page %0d ACQ_STATUS 0x%08x after a job refused with BINS", port, status));
    read_expect(port, 'h748, accepted + 1);
    read_expect(port, 'h74C, refused + 1);

    // A late answer leaves the submission pending until it comes
    acq_refusing[port] = 1'b0;
    acq_delay[port]    = 40;
    write_expect(port, 'h740, 32'h1, RESP_OKAY);
    read_value(port, 'h744, status);
    check(status[10:8] == 3'b001 && status[14:12] == 3'(sn_acq_pkg::REFUSE_BINS), $sformatf(
          "page %0d ACQ_STATUS 0x%08x while the answer is pending", port, status));
    repeat (50) @(posedge clk);
    read_value(port, 'h744, status);
    check(status[10:8] == 3'b010, $sformatf(
          "page %0d ACQ_STATUS 0x%08x after the late answer", port, status));
    read_expect(port, 'h748, accepted + 2);
    acq_delay[port] = 0;
    check(acq_offers[port] == offers + 3 && acq_offers[other] == other_offers, $sformatf(
          "offers of pages %0d and %0d changed by %0d and %0d, expected 3 and 0", port, other,
          acq_offers[port] - offers, acq_offers[other] - other_offers));

    // The fields survive a submission and are cleared by a soft reset
    read_expect(port, 'h700, 32'(want.tag));
    read_expect(port, 'h718, fields[6] & 32'h001F_1FF3);
    write_expect(port, 'h110, 32'h1, RESP_OKAY);
    repeat (2) @(posedge clk);
    wait (!soft_reset[port]);
    for (int k = 0; k < 13; k++) begin
      read_expect(port, 18'('h700 + 4 * k), 0);
    end
    read_expect(port, 'h748, 0);
    read_expect(port, 'h74C, 0);
    read_value(port, 'h744, status);
    check(status[10:8] == 3'b000, $sformatf(
          "page %0d ACQ_STATUS 0x%08x after the soft reset", port, status));
    acq_status[port] = '0;
    write_expect(port, 'h100, '1, RESP_OKAY);
    $display("acquisition jobs of port %0d: done", port);
  endtask

  // Soft reset of one partition: its page is closed, the others keep working
  task automatic soft_reset_gating(int port);
    int     other;
    longint end_cycle;
    longint taken_cycle;
    other = 1 - port;
    write_expect(port, 'h104, 32'h0000_0004, RESP_OKAY);
    write_expect(port, 'h240, 32'h1, RESP_OKAY);
    write_expect(port, 'h300, 32'h0000_1000, RESP_OKAY);
    write_expect(port, 'h30C, 32'h1, RESP_OKAY);
    pulse_event(port, 12'h080);
    soft_reset_idle[port] = 1'b0;
    write_expect(port, 'h110, 32'h1, RESP_OKAY);
    repeat (2) @(posedge clk);
    check(soft_reset[port], "soft reset output not raised");

    // A read offered during the reset waits for its end
    fork
      begin
        read_expect(port, 'h000, 32'h534E4753);
        taken_cycle = (port == PORT_A) ? host_a.taken_cycle : host_b.taken_cycle;
      end
      begin
        repeat (50) @(posedge clk);
        read_expect(other, 'h000, 32'h534E4753);
        read_expect(PORT_LOCK, 'h014, 32'h0);
        check(!dma_cfg[port].enable && dma_cfg[port].base == 0 && !tm_enable[port],
              "partition settings not held cleared in soft reset");
        check(soft_reset[port], "soft reset ended while a unit was busy");
        soft_reset_idle[port] = 1'b1;
        wait (!soft_reset[port]);
        end_cycle = host_a.cycle;
      end
    join
    check(taken_cycle > end_cycle, $sformatf(
          "page took a transfer in its soft reset (clock %0d, reset ended %0d)",
          taken_cycle,
          end_cycle
          ));
    read_expect(port, 'h110, 32'h2);
    read_expect(port, 'h100, 32'h4);
    read_expect(port, 'h104, 32'h4);
    read_expect(port, 'h300, 32'h0);
    read_expect(port, 'h240, 32'h0);
    read_expect(port, 'h114, 32'h0);
    check(irq[port], "soft_reset_done interrupt not raised");
    write_expect(port, 'h100, '1, RESP_OKAY);
    write_expect(port, 'h104, 0, RESP_OKAY);
    $display("soft reset of port %0d: done", port);
  endtask

  // Core reset in mid-traffic and a transfer in the first clock after it
  task automatic core_reset();
    bit seen_ready;
    logic [1:0] resp;
    write_expect(PORT_LOCK, 'h014, 32'h1, RESP_OKAY);
    write_expect(PORT_A, 'h104, 32'hF, RESP_OKAY);
    fork
      begin
        repeat (4) host_b.write('h104, 32'h3, resp);
      end
      begin
        repeat (7) @(posedge clk);
        rst_n <= 1'b0;
      end
    join_any
    disable fork;
    host_a.awvalid <= 1'b0;
    host_a.wvalid  <= 1'b0;
    host_a.arvalid <= 1'b0;
    host_b.awvalid <= 1'b0;
    host_b.wvalid  <= 1'b0;
    host_b.arvalid <= 1'b0;
    host_b.bready  <= 1'b0;
    host_b.rready  <= 1'b0;

    // Present transfers on every port throughout the reset
    @(posedge clk);
    host_a.arvalid    <= 1'b1;
    host_a.araddr     <= 'h000;
    host_b.awvalid    <= 1'b1;
    host_b.wvalid     <= 1'b1;
    host_b.awaddr     <= 'h104;
    host_b.wdata      <= 32'h5;
    host_lock.arvalid <= 1'b1;
    host_lock.araddr  <= 'h014;
    seen_ready = 1'b0;
    repeat (10) begin
      @(posedge clk);
      seen_ready |= page_rsp[0].arready || page_rsp[1].awready || lock_rsp.arready;
    end
    check(!seen_ready, "a port took a transfer in core reset");
    host_a.arvalid    <= 1'b0;
    host_b.awvalid    <= 1'b0;
    host_b.wvalid     <= 1'b0;
    host_lock.arvalid <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;

    // Transfers presented in the first clock after the release
    host_a.no_delay    = 1'b1;
    host_b.no_delay    = 1'b1;
    host_lock.no_delay = 1'b1;
    fork
      read_expect(PORT_A, 'h104, 32'h0);
      write_expect(PORT_B, 'h104, 32'h5, RESP_OKAY);
      read_expect(PORT_LOCK, 'h014, 32'h0);
    join
    read_expect(PORT_B, 'h104, 32'h5);
    host_a.no_delay    = 1'b0;
    host_b.no_delay    = 1'b0;
    host_lock.no_delay = 1'b0;
    write_expect(PORT_B, 'h104, 32'h0, RESP_OKAY);
    $display("core reset: done");
  endtask

  // ---------------------------------------------------------------------------
  // Code memory window
  // ---------------------------------------------------------------------------
  code_write_t code_expected[2][$];

  function automatic logic [31:0] code_address(logic pilot, int unsigned word);
    return {pilot, 18'h00000, CODE_ADDR_W'(word)};
  endfunction

  function automatic void code_expect(int port, logic pilot, int unsigned word, logic [63:0] data,
                                      bit error);
    code_write_t entry;
    entry.cycle = 0;
    entry.pilot = pilot;
    entry.part  = sn_part_e'(port);
    entry.addr  = CODE_ADDR_W'(word);
    entry.data  = data;
    entry.error = error;
    code_expected[port].push_back(entry);
  endfunction

  // The log from an index on holds exactly the expected words of each page, in order
  function automatic void code_match(int unsigned from);
    for (int i = int'(from); i < code_log.size(); i++) begin
      code_write_t got;
      code_write_t want;
      got = code_log[i];
      if (code_expected[got.part].size() == 0) begin
        check(1'b0, $sformatf(
              "unexpected code write of partition %0d to word %0d", got.part, got.addr));
        continue;
      end
      want = code_expected[got.part].pop_front();
      check(
          got.pilot == want.pilot && got.addr == want.addr && got.data == want.data
            && got.error == want.error,
          $sformatf(
          "code write of partition %0d: pilot %0d word %0d data 0x%016x error %0d, expected %0d %0d 0x%016x %0d",
          got.part,
          got.pilot,
          got.addr,
          got.data,
          got.error,
          want.pilot,
          want.addr,
          want.data,
          want.error
          ));
    end
    for (int p = 0; p < 2; p++) begin
      check(
          code_expected[p].size() == 0, $sformatf(
          "%0d code writes of partition %0d never reached the code unit", code_expected[p].size(), p
          ));
      code_expected[p].delete();
    end
  endfunction

  task automatic set_code_split(logic pilot, int unsigned split);
    write_expect(PORT_LOCK, pilot ? 18'h024 : 18'h020, 32'(split), RESP_OKAY);
    code_split[pilot] = CODE_ADDR_W'(split);
  endtask

  // One word through the window, low half first
  task automatic code_word(int port, logic [63:0] data, output logic [1:0] resp);
    write_expect(port, 'h504, data[31:0], RESP_OKAY);
    write(port, 'h508, data[63:32], resp);
  endtask

  // A run of words from one start address, with the address advancing by itself
  task automatic code_stream(int port, logic pilot, int unsigned first, int unsigned count);
    logic [63:0] data;
    logic [ 1:0] resp;
    write_expect(port, 'h500, code_address(pilot, first), RESP_OKAY);
    for (int unsigned i = 0; i < count; i++) begin
      data = {$urandom, $urandom};
      code_expect(port, pilot, first + i, data, 1'b0);
      code_word(port, data, resp);
      check(resp === RESP_OKAY, $sformatf(
            "port %0d code word %0d of %s SRAM: resp %0d",
            port,
            first + i,
            pilot ? "pilot" : "data",
            resp
            ));
    end
    read_expect(port, 'h500, code_address(pilot, first + count));
  endtask

  // A word the partition does not own: SLVERR, counted, nothing sent, address kept
  task automatic code_refused(int port, logic pilot, int unsigned word);
    logic [31:0] count;
    logic [31:0] status;
    int unsigned logged;
    read_value(port, 'h114, count);
    write_expect(port, 'h500, code_address(pilot, word), RESP_OKAY);
    logged = code_log.size();
    write_expect(port, 'h508, $urandom, RESP_SLVERR);
    check(code_log.size() == logged, $sformatf(
          "port %0d refused code word %0d reached the code unit", port, word));
    read_expect(port, 'h114, count + 1);
    read_expect(port, 'h500, code_address(pilot, word));
    read_value(port, 'h100, status);
    check(status[11], $sformatf("port %0d refused code word did not raise access_error", port));
    write_expect(port, 'h100, '1, RESP_OKAY);
  endtask

  task automatic code_window();
    int unsigned half;
    int unsigned logged;
    logic [63:0] data;
    logic [1:0] resp;
    logic [31:0] count;
    half = CODE_WORDS / 2;
    code_reset_splits();
    logged = code_log.size();

    // Region edges of both code SRAMs
    code_stream(PORT_A, 1'b0, half - 4, 4);
    code_stream(PORT_B, 1'b1, half, 5);
    code_stream(PORT_B, 1'b0, CODE_WORDS - 3, 3);
    code_stream(PORT_A, 1'b1, 0, 3);
    code_match(logged);

    // Words of the other partition and words that do not exist
    logged = code_log.size();
    code_refused(PORT_A, 1'b0, half);
    code_refused(PORT_A, 1'b1, CODE_WORDS - 1);
    code_refused(PORT_B, 1'b0, half - 1);
    code_refused(PORT_B, 1'b1, 0);
    code_refused(PORT_B, 1'b0, CODE_WORDS);
    code_refused(PORT_B, 1'b1, 8191);

    // A split past the last word leaves B no data word and A no word past the end
    set_code_split(1'b0, 13'h1FFF);
    code_refused(PORT_A, 1'b0, CODE_WORDS);
    code_refused(PORT_B, 1'b0, CODE_WORDS - 1);
    code_stream(PORT_A, 1'b0, CODE_WORDS - 1, 1);
    set_code_split(1'b1, 0);
    code_refused(PORT_A, 1'b1, 0);
    code_stream(PORT_B, 1'b1, 0, 2);
    set_code_split(1'b0, half);
    set_code_split(1'b1, half);
    code_match(logged);

    // A word refused by the code unit is answered SLVERR, not counted, and not advanced
    logged = code_log.size();
    read_value(PORT_A, 'h114, count);
    write_expect(PORT_A, 'h500, code_address(1'b0, 17), RESP_OKAY);
    data = {$urandom, $urandom};
    code_expect(PORT_A, 1'b0, 17, data, 1'b1);
    code_refuse = 1;
    code_word(PORT_A, data, resp);
    check(resp === RESP_SLVERR, $sformatf("code unit refusal answered resp %0d", resp));
    read_expect(PORT_A, 'h500, code_address(1'b0, 17));
    read_expect(PORT_A, 'h114, count);
    data = {$urandom, $urandom};
    code_expect(PORT_A, 1'b0, 17, data, 1'b0);
    code_word(PORT_A, data, resp);
    check(resp === RESP_OKAY, "code word after a refusal not written");
    read_expect(PORT_A, 'h500, code_address(1'b0, 18));
    code_match(logged);

    // Register fields, the unmapped word and partial strobes
    write_expect(PORT_B, 'h500, '1, RESP_OKAY);
    read_expect(PORT_B, 'h500, 32'h8000_1FFF);
    write_expect(PORT_B, 'h504, 32'h0123_4567, RESP_OKAY);
    read_expect(PORT_B, 'h504, 32'h0123_4567);
    read_expect(PORT_B, 'h508, 32'h0);
    read_value(PORT_A, 'h114, count);
    read_expect(PORT_A, 'h50C, 0, RESP_SLVERR);
    write_expect(PORT_A, 'h50C, 0, RESP_SLVERR);
    logged        = code_log.size();
    host_a.strobe = 4'h7;
    write_expect(PORT_A, 'h508, 32'h1, RESP_SLVERR);
    host_a.strobe = 4'hF;
    check(code_log.size() == logged, "code word with partial strobes reached the code unit");
    read_expect(PORT_A, 'h114, count + 3);
    read_expect(PORT_A, 'h500, code_address(1'b0, 18));
    write_expect(PORT_A, 'h100, '1, RESP_OKAY);
    write_expect(PORT_B, 'h500, 0, RESP_OKAY);
    $display("code window: done");
  endtask

  // Both pages stream at once and are served in turn
  task automatic code_both_pages();
    int unsigned half;
    int unsigned logged;
    half            = CODE_WORDS / 2;
    logged          = code_log.size();
    code_turns      = 0;
    host_a.no_delay = 1'b1;
    host_b.no_delay = 1'b1;
    for (int round = 0; round < 3; round++) begin
      code_max_delay = (round == 0) ? 0 : 4 * round;
      fork
        code_stream(PORT_A, 1'(round), 100 + 24 * round, 24);
        code_stream(PORT_B, 1'(round), half + 200 + 24 * round, 24);
      join
    end

    // Word writes performed in the same clock on both pages
    code_ties = 0;
    write_expect(PORT_A, 'h500, code_address(1'b1, 300), RESP_OKAY);
    write_expect(PORT_B, 'h500, code_address(1'b1, half + 300), RESP_OKAY);
    for (int k = 0; k < 4; k++) begin
      logic [ 1:0] resp_a;
      logic [ 1:0] resp_b;
      logic [63:0] data_a;
      logic [63:0] data_b;
      data_a = {32'(k), 32'hA000_0000};
      data_b = {32'(k), 32'hB000_0000};
      code_expect(PORT_A, 1'b1, 300 + k, data_a, 1'b0);
      code_expect(PORT_B, 1'b1, half + 300 + k, data_b, 1'b0);
      fork
        write_expect(PORT_A, 'h504, data_a[31:0], RESP_OKAY);
        write_expect(PORT_B, 'h504, data_b[31:0], RESP_OKAY);
      join
      fork
        host_a.write('h508, data_a[63:32], resp_a);
        host_b.write('h508, data_b[63:32], resp_b);
      join
      check(host_a.taken_cycle == host_b.taken_cycle, "code words not taken in one clock");
      check(resp_a === RESP_OKAY && resp_b === RESP_OKAY, "code words in one clock refused");
    end
    host_a.no_delay = 1'b0;
    host_b.no_delay = 1'b0;
    code_max_delay  = 6;
    code_match(logged);
    check(code_turns > 0, "no code write was served while the other page waited");
    check(code_ties == 4, $sformatf("%0d of 4 same-clock code words met at the port", code_ties));
    $display("code writes from both pages: done, %0d served with the other waiting", code_turns);
  endtask

  // Core reset under a waiting code write, then code writes in the first clock after it
  task automatic code_reset();
    logic [1:0] resp_a;
    logic [1:0] resp_b;
    int unsigned logged;
    write_expect(PORT_A, 'h500, code_address(1'b0, 40), RESP_OKAY);
    write_expect(PORT_A, 'h504, 32'h1111_2222, RESP_OKAY);
    logged     = code_log.size();
    code_stall = 1'b1;
    fork
      host_a.write('h508, 32'h3333_4444, resp_a);
      begin
        wait (code_req.valid);
        repeat (3) @(posedge clk);
        rst_n <= 1'b0;
        @(posedge clk);
      end
    join_any
    disable fork;
    host_a.awvalid <= 1'b0;
    host_a.wvalid  <= 1'b0;
    host_a.bready  <= 1'b0;
    code_stall = 1'b0;
    repeat (4) @(posedge clk);
    check(!code_req.valid, "code request still valid in core reset");
    rst_n <= 1'b1;
    code_reset_splits();

    host_a.no_delay = 1'b1;
    host_b.no_delay = 1'b1;
    code_expect(PORT_A, 1'b0, 0, 64'hA5A5_0001_0000_0000, 1'b0);
    fork
      host_a.write('h508, 32'hA5A5_0001, resp_a);
      host_b.write('h508, 32'hB5B5_0002, resp_b);
    join
    host_a.no_delay = 1'b0;
    host_b.no_delay = 1'b0;
    check(resp_a === RESP_OKAY && resp_b === RESP_SLVERR, $sformatf(
          "code writes after core reset: resp A %0d, resp B %0d", resp_a, resp_b));
    code_match(logged);
    read_expect(PORT_A, 'h500, code_address(1'b0, 1));
    read_expect(PORT_B, 'h500, code_address(1'b0, 0));
    read_expect(PORT_B, 'h114, 1);
    write_expect(PORT_B, 'h100, '1, RESP_OKAY);
    $display("code writes around core reset: done");
  endtask

  // Locking freezes the lock page until core reset
  task automatic lock_bit();
    logic [31:0] count;
    write_expect(PORT_LOCK, 'h404, 32'h3, RESP_OKAY);
    write_expect(PORT_LOCK, 'h000, 32'h1, RESP_OKAY);
    check(lock_cfg.locked, "locked not driven");
    read_value(PORT_LOCK, 'h004, count);
    write_expect(PORT_LOCK, 'h404, 32'h1, RESP_SLVERR);
    write_expect(PORT_LOCK, 'h000, 32'h0, RESP_SLVERR);
    write_expect(PORT_LOCK, 'h050, 32'h0, RESP_SLVERR);
    write_expect(PORT_LOCK, 'h064, 32'h0, RESP_SLVERR);
    read_expect(PORT_LOCK, 'h000, 32'h1);
    read_expect(PORT_LOCK, 'h404, 32'h3);
    read_expect(PORT_LOCK, 'h050, 32'h1000_0008);
    read_expect(PORT_LOCK, 'h064, 32'h1000_0008);
    read_expect(PORT_LOCK, 'h004, count + 4);
    read_expect(PORT_A, 'h020, 32'h7 | (((1 << NUM_BANDS) - 1) << 8));
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    check(!lock_cfg.locked, "core reset did not clear the lock");
    write_expect(PORT_LOCK, 'h404, 32'h1, RESP_OKAY);
    $display("lock bit: done");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    seed = seed_from_plusargs("reg_map");
    void'($urandom(seed));
    build_table();
    code_reset_splits();

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    reset_values();
    access_types();
    unmapped_and_strobes();
    channel_blocks();
    channel_both_pages();
    code_window();
    code_both_pages();
    lock_meets_access();
    shared_writes_same_clock();
    band_fields();
    band_commands();
    time_owners();
    tick_latch();
    interrupts();
    cadence_routing();
    time_marks();
    ring_peek();
    ring_peek_both_pages();
    ring_peek_index_moved();
    dma_registers();
    dma_class_registers();
    ring_restarts();
    acquisition_jobs(PORT_A);
    acquisition_jobs(PORT_B);
    soft_reset_gating(PORT_A);
    soft_reset_gating(PORT_B);
    core_reset();
    code_reset();
    lock_bit();

    $display("checks %0d, errors %0d", checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
