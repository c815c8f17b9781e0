// =============================================================================
// tb_e2e.sv : channels from band port to memory, records checked
// =============================================================================
`timescale 1ns / 1ps

module tb_e2e
  import sn_pkg::*;
  import sn_build_pkg::*;
  import sn_reg_pkg::*;
  import sn_top_tb_pkg::*;
  import sn_im_model_pkg::*;
();

  localparam int unsigned NB        = NUM_BANDS;
  localparam int unsigned SLOTS     = 2;
  localparam int unsigned RING_SIZE = 256;
  localparam int unsigned REC_WORDS = 16;
  localparam int unsigned REC_BYTES = 128;
  localparam int unsigned THRESHOLD = 2;

  // Bounds of the specification for a converged notch
  localparam int unsigned NOTCH_FREQ_BOUND  = 8192;
  localparam real         PN_LOSS_BOUND_DB  = 1.0;

  // Register offsets
  localparam logic [17:0] PAGE_DUMP_BASE_LO = 18'h0_0300;
  localparam logic [17:0] PAGE_DUMP_BASE_HI = 18'h0_0304;
  localparam logic [17:0] PAGE_DUMP_SIZE    = 18'h0_0308;
  localparam logic [17:0] PAGE_DUMP_CTRL    = 18'h0_030C;
  localparam logic [17:0] PAGE_DUMP_WIDX    = 18'h0_0310;
  localparam logic [17:0] PAGE_DUMP_DROPS   = 18'h0_0318;
  localparam logic [17:0] PAGE_DUMP_STATUS  = 18'h0_031C;
  localparam logic [17:0] PAGE_BAND         = 18'h0_1000;
  localparam logic [17:0] BLOCK_FE_CTRL     = 18'h00;
  localparam logic [17:0] BLOCK_IM_CTRL     = 18'h0C;
  localparam logic [17:0] BLOCK_IM_BLANK    = 18'h14;
  localparam logic [17:0] BLOCK_IM_NOTCH    = 18'h18;
  localparam logic [17:0] BLOCK_BLANK_COUNT = 18'h34;
  localparam logic [17:0] BLOCK_NOTCH_STATE = 18'h38;
  localparam logic [17:0] BLOCK_WIDX_LO     = 18'h2C;
  localparam logic [17:0] BLOCK_WIDX_HI     = 18'h30;
  localparam logic [17:0] PAGE_CHAN         = 18'h2_0000;
  localparam int unsigned CHAN_ALLOC        = 'h80;
  localparam int unsigned CHAN_START_LO     = 'h81;
  localparam int unsigned CHAN_START        = 'h82;
  localparam int unsigned CHAN_STATUS       = 'h88;
  localparam int unsigned CHAN_RESULT       = 'h89;
  localparam logic [17:0] LOCK_WINDOW       = 18'h0_0030;
  localparam logic [17:0] LOCK_LANE         = 18'h0_0100;
  localparam logic [17:0] LOCK_SHARE        = 18'h0_0140;
  localparam logic [17:0] LOCK_ASSIGN       = 18'h0_0400;

  // Memory windows and rings
  localparam logic [AXI_ADDR_W-1:0] WINDOW_BASE[2] = '{40'h00_0080_0000, 40'h00_0100_0000};
  localparam logic [AXI_ADDR_W-1:0] WINDOW_SIZE    = 40'h00_0010_0000;
  localparam logic [AXI_ADDR_W-1:0] RING_OFFSET    = 40'h00_0000_1000;

  // Expected generation: the lock page assignment and the ALLOC each bump it once
  localparam int unsigned GEN_AFTER_ALLOC = 2;

  // ===========================================================================
  // Clock, reset and time base
  // ===========================================================================
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD_NS / 2.0) clk = ~clk;
  end

  // The block leaves reset on the second rising edge after rst_ni rises
  logic            reset_sync;
  logic            active;
  longint unsigned tick;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_sync <= 1'b0;
      active     <= 1'b0;
      tick       <= 0;
    end else begin
      reset_sync <= 1'b1;
      active     <= reset_sync;
      if (active) begin
        tick <= tick + 1;
      end
    end
  end

  logic port_blocked;
  assign port_blocked = !active || tick == 0;

  longint unsigned max_cycles;

  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) begin
      max_cycles = 3_000_000;
    end
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (active && tick >= max_cycles) begin
      $fatal(1, "watchdog: %0d cycles, %0d of %0d records checked", tick, checked_total,
             want_records);
    end
  end

  // ===========================================================================
  // Design under test and outside devices
  // ===========================================================================
  logic           [NB-1:0]             band_valid;
  sn_raw_sample_t [NB-1:0]             band_sample;
  logic           [NB-1:0][GAIN_W-1:0] band_gain;
  sn_axil_req_t                        host_req[3];
  sn_axil_rsp_t                        host_rsp[3];
  sn_axi_req_t                         mem_req;
  sn_axi_rsp_t                         mem_rsp;
  logic           [1:0]                irq;
  logic                                pps;

  sn_top u_dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .band_valid_i (band_valid),
    .band_sample_i(band_sample),
    .band_gain_o  (band_gain),
    .host_a_req_i (host_req[0]),
    .host_a_rsp_o (host_rsp[0]),
    .host_b_req_i (host_req[1]),
    .host_b_rsp_o (host_rsp[1]),
    .lock_req_i   (host_req[2]),
    .lock_rsp_o   (host_rsp[2]),
    .mem_req_o    (mem_req),
    .mem_rsp_i    (mem_rsp),
    .irq_o        (irq),
    .pps_o        (pps),
    .time_mark_i  (1'b0)
  );

  bit fe_go[NB];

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

    initial begin
      wait (fe_go[b]);
      u_fe.load($sformatf("band%0d.txt", b));
      u_fe.start(0);
    end
  end

  sn_axi_mem_model u_mem (
    .clk_i (clk),
    .rst_ni(rst_n),
    .req_i (mem_req),
    .rsp_o (mem_rsp)
  );

  sn_axil_host #(
    .NAME("page_a")
  ) u_host_a (
    .clk_i    (clk),
    .blocked_i(port_blocked),
    .req_o    (host_req[0]),
    .rsp_i    (host_rsp[0])
  );

  sn_axil_host #(
    .NAME("page_b")
  ) u_host_b (
    .clk_i    (clk),
    .blocked_i(port_blocked),
    .req_o    (host_req[1]),
    .rsp_i    (host_rsp[1])
  );

  sn_axil_host #(
    .NAME("lock")
  ) u_lock (
    .clk_i    (clk),
    .blocked_i(port_blocked),
    .req_o    (host_req[2]),
    .rsp_i    (host_rsp[2])
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================
  import "DPI-C" function void sn_e2e_reset(int code_words, int band_count);
  import "DPI-C" function void sn_e2e_code(int pilot, int addr, longint data);
  import "DPI-C" function void sn_e2e_cfg(int slot, int word, int value);
  import "DPI-C" function void sn_e2e_sample(int band, int q2);
  import "DPI-C" function void sn_e2e_sample_blank(int band, int q2, int blank);
  import "DPI-C" function void sn_e2e_start(int slot, int chan, int gen, int part, int lane,
                                            int band, longint start);
  import "DPI-C" function int sn_e2e_predict(int slot);
  import "DPI-C" function void sn_e2e_closed(int slot, int closed);
  import "DPI-C" function longint sn_e2e_record_word(int slot, int record, int word);
  import "DPI-C" function longint sn_e2e_record_end(int slot, int record);

  // ===========================================================================
  // Channel plan
  // ===========================================================================
  typedef struct {
    bit          used;
    int unsigned chan;
    int unsigned lane;
    int unsigned band;
    int unsigned part;
    bit          closed;
    logic [31:0] cfg[64];
  } sn_plan_t;

  typedef struct {
    int unsigned pilot;
    int unsigned addr;
    logic [63:0] data;
  } sn_code_word_t;

  sn_plan_t      plan[SLOTS];
  sn_code_word_t code_words[SLOTS][$];
  int unsigned   want_records;
  longint        start_sample;
  int unsigned   errors;
  int unsigned   checks;

  function automatic void check(bit ok, string text);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", text);
    end
  endfunction

  function automatic void read_plan(string path);
    int    fd;
    string key;
    int    slot;
    int    a;
    int    b;
    int    c;
    int    d;
    longint unsigned value;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    while ($fscanf(fd, "%s %d", key, slot) == 2) begin
      if (slot < 0 || slot >= SLOTS) begin
        $fatal(1, "%s: slot %0d", path, slot);
      end
      if (key == "chan") begin
        if ($fscanf(fd, "%d %d %d %d", a, b, c, d) != 4) $fatal(1, "%s: chan line", path);
        plan[slot].used = 1'b1;
        plan[slot].chan = a;
        plan[slot].lane = b;
        plan[slot].band = c;
        plan[slot].part = d;
      end else if (key == "cfg") begin
        if ($fscanf(fd, "%d %h", a, value) != 2) $fatal(1, "%s: cfg line", path);
        plan[slot].cfg[a] = value[31:0];
      end else if (key == "code") begin
        if ($fscanf(fd, "%d %d %h", a, b, value) != 3) $fatal(1, "%s: code line", path);
        code_words[slot].push_back('{pilot: a, addr: b, data: value});
      end else if (key == "closed") begin
        plan[slot].closed = 1'b1;
      end else begin
        $fatal(1, "%s: unknown line '%s'", path, key);
      end
    end
    $fclose(fd);
  endfunction

  // ===========================================================================
  // Interference settings and stage models
  // ===========================================================================
  // +blank=THRESHOLD,PRE,POST runs the blanker of every band, and
  // +notch=RADIUS,STEP,START runs notch 0 of every band from a hexadecimal
  // start word. Both are set before the first sample, so the stage models use
  // fixed settings.
  // +reference runs a shadow channel on the jammer-free files in clean/.
  bit              blank_on;
  int unsigned     blank_threshold;
  int unsigned     blank_pre;
  int unsigned     blank_post;
  bit              notch_on;
  int unsigned     notch_radius;
  int unsigned     notch_step;
  int unsigned     notch_start;
  bit              reference_on;
  sn_blank_model   blanker[NB];
  sn_notch_model   notch[NB][2];
  longint unsigned blank_ticks[NB][$];
  longint unsigned blank_counts[NB][$];
  int              clean_fd[NB];

  initial begin
    string text;
    blank_on     = $value$plusargs("blank=%s", text);
    if (blank_on) void'($sscanf(text, "%d,%d,%d", blank_threshold, blank_pre, blank_post));
    notch_on     = $value$plusargs("notch=%s", text);
    if (notch_on) void'($sscanf(text, "%d,%d,%h", notch_radius, notch_step, notch_start));
    reference_on = $test$plusargs("reference");
    for (int b = 0; b < NB; b++) begin
      blanker[b]  = new();
      notch[b][0] = new();
      notch[b][1] = new();
      notch[b][0].idle(1'b0, notch_start);
      clean_fd[b] = 0;
    end
  end

  // ===========================================================================
  // Band port monitor
  // ===========================================================================
  // Every accepted sample goes to the model through the stage models and the
  // requantizer rule, and its port cycle is kept for the latency check.
  longint unsigned port_cycle[NB][$];

  function automatic logic [1:0] requantize(int value);
    int magnitude;
    magnitude = (value < 0) ? -1 - value : value;
    return {value < 0, magnitude >= THRESHOLD};
  endfunction

  function automatic void stage_sample(int b, longint unsigned index, sn_raw_sample_t sample);
    sn_im_sample_t leaving;
    if (!blanker[b].push(index, int'(sample.i), int'(sample.q), blank_on, blank_threshold,
                         blank_pre, blank_post, leaving)) begin
      return;
    end
    leaving = notch[b][0].step(leaving, notch_on, 1'b0, notch_radius, notch_step, 0);
    leaving = notch[b][1].step(leaving, 1'b0, 1'b0, 0, 0, 0);
    sn_e2e_sample_blank(b, {requantize(value_code(leaving.re)), requantize(value_code(leaving.im))},
                        int'(leaving.blank));
    blank_ticks[b].push_back(tick);
    blank_counts[b].push_back(blanker[b].count);
  endfunction

  // Jammer-free twin of a sample at unity gain, for the shadow band NB + b
  function automatic void clean_sample(int b);
    int value_i;
    int value_q;
    int code_i;
    int code_q;
    if (clean_fd[b] == 0) clean_fd[b] = $fopen($sformatf("clean/band%0d.txt", b), "r");
    if (clean_fd[b] == 0) $fatal(1, "clean/band%0d.txt cannot be read", b);
    if ($fscanf(clean_fd[b], "%d %d", value_i, value_q) != 2) begin
      $fatal(1, "clean/band%0d.txt ends early", b);
    end
    code_i = value_i >>> 10;
    code_q = value_q >>> 10;
    code_i = (code_i < -8) ? -8 : (code_i > 7) ? 7 : code_i;
    code_q = (code_q < -8) ? -8 : (code_q > 7) ? 7 : code_q;
    sn_e2e_sample(NB + b, {requantize(code_i), requantize(code_q)});
  endfunction

  always @(posedge clk) begin
    if (active) begin
      for (int b = 0; b < NB; b++) begin
        if (band_valid[b]) begin
          stage_sample(b, longint'(port_cycle[b].size()), band_sample[b]);
          if (reference_on) clean_sample(b);
          port_cycle[b].push_back(tick);
        end
      end
    end
  end

  // Model blank count of band b as the register shows it in cycle t, which
  // is three cycles after the seventh sample behind the last blanked one
  function automatic longint unsigned blank_count_at(int b, longint unsigned t);
    longint unsigned value;
    value = 0;
    foreach (blank_ticks[b][k]) begin
      if (blank_ticks[b][k] + 3 <= t) value = blank_counts[b][k];
    end
    return value;
  endfunction

  // ===========================================================================
  // Memory write monitor
  // ===========================================================================
  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned           beats;
    logic [63:0]           data[$];
    logic [1:0]            resp;
    longint unsigned       done;
  } sn_burst_t;

  sn_burst_t       aw_order[$];
  sn_burst_t       w_done[$];
  sn_burst_t       arrived[2][$];
  sn_burst_t       filling;
  bit              filling_open;

  always @(posedge clk) begin
    if (active) begin
      if (mem_req.awvalid && mem_rsp.awready) begin
        sn_burst_t burst;
        burst.id    = mem_req.awid;
        burst.addr  = mem_req.awaddr;
        burst.beats = int'(mem_req.awlen) + 1;
        aw_order.push_back(burst);
      end
      if (mem_req.wvalid && mem_rsp.wready) begin
        if (!filling_open) begin
          check(aw_order.size() != 0, "W beat before its AW transfer");
          filling      = aw_order.pop_front();
          filling_open = 1'b1;
        end
        filling.data.push_back(mem_req.wdata);
        check(mem_req.wstrb == '1, "write strobes not all set");
        if (mem_req.wlast) begin
          check(filling.data.size() == filling.beats,
                $sformatf("burst at 0x%010x has %0d beats, awlen says %0d", filling.addr,
                          filling.data.size(), filling.beats));
          w_done.push_back(filling);
          filling_open = 1'b0;
        end
      end
      if (mem_rsp.bvalid && mem_req.bready) begin
        int found;
        found = -1;
        for (int k = 0; k < w_done.size(); k++) begin
          if (w_done[k].id == mem_rsp.bid) begin
            found = k;
            break;
          end
        end
        check(found >= 0, $sformatf("B response for id %0d without a written burst",
                                    mem_rsp.bid));
        if (found >= 0) begin
          sn_burst_t burst;
          burst      = w_done[found];
          burst.resp = mem_rsp.bresp;
          burst.done = tick;
          w_done.delete(found);
          arrived[burst.id[0]].push_back(burst);
        end
      end
    end
  end

  // ===========================================================================
  // Record checks
  // ===========================================================================
  int unsigned     checked[SLOTS];
  int unsigned     checked_total;
  int unsigned     predicted[SLOTS];
  int unsigned     ring_records[2];
  longint unsigned worst_latency;

  function automatic logic [AXI_ADDR_W-1:0] ring_base(int unsigned part);
    return WINDOW_BASE[part] + RING_OFFSET;
  endfunction

  // The ring of one partition takes the records of the slots it owns in slot order
  function automatic int slot_of(int unsigned part, logic [63:0] header);
    for (int s = 0; s < SLOTS; s++) begin
      if (plan[s].used && plan[s].part == part && int'(header[14:8]) == plan[s].chan) begin
        return s;
      end
    end
    return -1;
  endfunction

  // A burst is checked once the model has predicted its record
  task automatic check_arrivals();
    for (int p = 0; p < 2; p++) begin
      while (arrived[p].size() != 0) begin
        sn_burst_t burst;
        int        slot;
        int        index;
        longint    end_sample;
        longint unsigned latency;
        burst = arrived[p][0];
        slot  = slot_of(p, burst.data[0]);
        if (slot < 0) begin
          void'(arrived[p].pop_front());
          check(1'b0, $sformatf("partition %0d record for channel %0d, which it does not own",
                                p, burst.data[0][14:8]));
          continue;
        end
        predicted[slot] = sn_e2e_predict(slot);
        index = checked[slot];
        if (index >= predicted[slot]) begin
          break;
        end
        void'(arrived[p].pop_front());

        check(burst.id == {1'b0, CLASS_DUMP, 1'(p)},
              $sformatf("record id %0d, expected partition %0d dump class", burst.id, p));
        check(burst.addr == ring_base(p) + REC_BYTES * (ring_records[p] % RING_SIZE),
              $sformatf("record at 0x%010x, expected ring slot %0d", burst.addr,
                        ring_records[p] % RING_SIZE));
        check(burst.resp == RESP_OKAY, "record burst answered with an error");
        check(burst.beats == REC_WORDS, $sformatf("record of %0d beats", burst.beats));
        for (int w = 0; w < REC_WORDS && w < burst.data.size(); w++) begin
          logic [63:0] want;
          want = 64'(sn_e2e_record_word(slot, index, w));
          check(burst.data[w] === want,
                $sformatf("channel %0d record %0d word %0d = 0x%016x, model 0x%016x",
                          plan[slot].chan, index, w, burst.data[w], want));
        end

        end_sample = sn_e2e_record_end(slot, index);
        check(end_sample > 0 && end_sample <= port_cycle[plan[slot].band].size(),
              $sformatf("record %0d ends at sample %0d, never seen", index, end_sample));
        if (end_sample > 0 && end_sample <= port_cycle[plan[slot].band].size()) begin
          latency = burst.done - port_cycle[plan[slot].band][end_sample - 1];
          if (latency > worst_latency) worst_latency = latency;
          check(latency <= DUMP_LATENCY,
                $sformatf("channel %0d record %0d landed %0d clocks after its last sample",
                          plan[slot].chan, index, latency));
        end
        $display("record: channel %0d epoch %0d end %0d latency %0d, prompt power %0d, noise power %0d",
                 plan[slot].chan, burst.data[0][63:32], end_sample, latency, burst.data[12],
                 burst.data[13]);
        checked[slot]++;
        checked_total++;
        ring_records[p]++;
      end
    end
  endtask

  // Every record whose epoch ended more than the latency bound ago has arrived,
  // and none arrived that the model does not predict
  task automatic check_nothing_missing();
    check_arrivals();
    for (int p = 0; p < 2; p++) begin
      check(arrived[p].size() == 0,
            $sformatf("partition %0d has %0d records the model does not predict", p,
                      arrived[p].size()));
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (!plan[s].used) continue;
      predicted[s] = sn_e2e_predict(s);
      for (int r = checked[s]; r < predicted[s]; r++) begin
        longint end_sample;
        end_sample = sn_e2e_record_end(s, r);
        if (port_cycle[plan[s].band][end_sample - 1] + DUMP_LATENCY < tick) begin
          check(1'b0, $sformatf("channel %0d record %0d (end sample %0d) missing",
                                plan[s].chan, r, end_sample));
        end
      end
    end
  endtask

  // ===========================================================================
  // Host sequences
  // ===========================================================================
  task automatic page_write(int unsigned part, logic [17:0] addr, logic [31:0] data);
    if (part == 0) u_host_a.write_ok(addr, data);
    else u_host_b.write_ok(addr, data);
  endtask

  task automatic page_read(int unsigned part, logic [17:0] addr, output logic [31:0] data);
    if (part == 0) u_host_a.read_ok(addr, data);
    else u_host_b.read_ok(addr, data);
  endtask

  function automatic logic [17:0] chan_reg(int unsigned chan, int unsigned word);
    return PAGE_CHAN + 18'(chan * 'h400) + 18'(word * 4);
  endfunction

  task automatic setup_lock();
    bit lane_used[2][NUM_LANES];
    for (int s = 0; s < SLOTS; s++) begin
      if (plan[s].used) begin
        lane_used[plan[s].part][plan[s].lane] = 1'b1;
        u_lock.write_ok(LOCK_ASSIGN + 18'(4 * plan[s].chan), {30'd0, 1'(plan[s].part), 1'b1});
      end
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      if (lane_used[0][l] && lane_used[1][l]) begin
        u_lock.write_ok(LOCK_LANE + 18'(4 * l), 32'd2);
        u_lock.write_ok(LOCK_SHARE + 18'(4 * l), {5'd0, 11'd400, 5'd0, 11'd400});
      end else if (lane_used[0][l] || lane_used[1][l]) begin
        u_lock.write_ok(LOCK_LANE + 18'(4 * l), {31'd0, lane_used[1][l]});
      end
    end
    for (int p = 0; p < 2; p++) begin
      u_lock.write_ok(LOCK_WINDOW + 18'(16 * p), WINDOW_BASE[p][31:0]);
      u_lock.write_ok(LOCK_WINDOW + 18'(16 * p + 4), {24'd0, WINDOW_BASE[p][39:32]});
      u_lock.write_ok(LOCK_WINDOW + 18'(16 * p + 8), WINDOW_SIZE[31:0]);
      u_lock.write_ok(LOCK_WINDOW + 18'(16 * p + 12), {24'd0, WINDOW_SIZE[39:32]});
    end
  endtask

  // Unity gain and a fixed requantizer threshold before the first sample
  task automatic setup_bands();
    for (int b = 0; b < NB; b++) begin
      u_host_a.write_ok(PAGE_BAND + 18'(b * 'h100) + BLOCK_FE_CTRL, 32'h0080_0000);
      u_host_a.write_ok(PAGE_BAND + 18'(b * 'h100) + BLOCK_IM_CTRL, THRESHOLD);
      if (blank_on) begin
        u_host_a.write_ok(PAGE_BAND + 18'(b * 'h100) + BLOCK_IM_BLANK,
                          {8'd0, 8'(blank_post), 5'd0, 3'(blank_pre), 4'(blank_threshold), 4'd1});
      end
      // The start word is loaded while the notch is off
      if (notch_on) begin
        u_host_a.write_ok(PAGE_BAND + 18'(b * 'h100) + BLOCK_IM_NOTCH,
                          {20'(notch_start), 4'(notch_step), 1'b0, 3'(notch_radius), 4'd0});
        u_host_a.write_ok(PAGE_BAND + 18'(b * 'h100) + BLOCK_IM_NOTCH,
                          {20'(notch_start), 4'(notch_step), 1'b0, 3'(notch_radius), 4'd1});
      end
    end
  endtask

  task automatic setup_ring(int unsigned part);
    logic [AXI_ADDR_W-1:0] base;
    base = ring_base(part);
    page_write(part, PAGE_DUMP_BASE_LO, base[31:0]);
    page_write(part, PAGE_DUMP_BASE_HI, {24'd0, base[39:32]});
    page_write(part, PAGE_DUMP_SIZE, RING_SIZE);
    page_write(part, PAGE_DUMP_CTRL, 32'd1);
  endtask

  task automatic load_codes(int unsigned slot);
    foreach (code_words[slot][k]) begin
      sn_code_word_t word;
      word = code_words[slot][k];
      page_write(plan[slot].part, REG_CODE_ADDR, {1'(word.pilot), 18'd0, 13'(word.addr)});
      page_write(plan[slot].part, REG_CODE_DATA_LO, word.data[31:0]);
      page_write(plan[slot].part, REG_CODE_DATA_HI, word.data[63:32]);
      sn_e2e_code(word.pilot, word.addr, word.data);
    end
  endtask

  task automatic configure(int unsigned slot);
    logic [31:0] data;
    page_write(plan[slot].part, chan_reg(plan[slot].chan, CHAN_ALLOC),
               {26'd0, 2'(plan[slot].band), 2'd0, 2'(plan[slot].lane)});
    for (int w = 0; w < 64; w++) begin
      page_write(plan[slot].part, chan_reg(plan[slot].chan, w), plan[slot].cfg[w]);
      sn_e2e_cfg(slot, w, plan[slot].cfg[w]);
    end
    page_read(plan[slot].part, chan_reg(plan[slot].chan, CHAN_STATUS), data);
    check(data[1:0] == 2'd1, $sformatf("channel %0d state %0d after ALLOC, expected STOPPED",
                                       plan[slot].chan, data[1:0]));
  endtask

  // Start a little after the write index, which moves every 128 samples
  task automatic start(int unsigned slot, int unsigned margin);
    logic [31:0]     low;
    logic [31:0]     high;
    logic [31:0]     result;
    longint unsigned widx;
    longint unsigned first;
    page_read(plan[slot].part, PAGE_BAND + 18'(plan[slot].band * 'h100) + BLOCK_WIDX_LO, low);
    page_read(plan[slot].part, PAGE_BAND + 18'(plan[slot].band * 'h100) + BLOCK_WIDX_HI, high);
    widx  = {high[15:0], low};
    first = widx + margin;

    // A fixed start sample lets the signal's code phase be placed on the channel's first chip
    if (start_sample != 0) begin
      check(start_sample >= widx, $sformatf("start sample %0d is behind the write index %0d",
                                            start_sample, widx));
      first = start_sample;
    end
    page_write(plan[slot].part, chan_reg(plan[slot].chan, CHAN_START_LO), first[31:0]);
    page_write(plan[slot].part, chan_reg(plan[slot].chan, CHAN_START),
               {15'd0, plan[slot].closed, first[47:32]});
    page_read(plan[slot].part, chan_reg(plan[slot].chan, CHAN_RESULT), result);
    check(result[3:0] == 4'd0, $sformatf("START of channel %0d answered result %0d",
                                         plan[slot].chan, result[3:0]));
    sn_e2e_start(slot, plan[slot].chan, GEN_AFTER_ALLOC, plan[slot].part, plan[slot].lane,
                 plan[slot].band, first);
    sn_e2e_closed(slot, plan[slot].closed);
    if (reference_on) begin
      for (int w = 0; w < 64; w++) sn_e2e_cfg(SLOTS + slot, w, plan[slot].cfg[w]);
      sn_e2e_start(SLOTS + slot, plan[slot].chan, GEN_AFTER_ALLOC, plan[slot].part,
                   plan[slot].lane, NB + plan[slot].band, first);
      sn_e2e_closed(SLOTS + slot, plan[slot].closed);
    end
    $display("channel %0d started at sample %0d (write index %0d)", plan[slot].chan, first,
             widx);
  endtask

  // ===========================================================================
  // Interference checks
  // ===========================================================================
  // Prompt-to-noise power over the first records of a model slot, in dB
  function automatic real prompt_to_noise_db(int slot);
    real prompt;
    real noise;
    prompt = 0.0;
    noise  = 0.0;
    for (int r = 0; r < int'(want_records); r++) begin
      prompt += real'(sn_e2e_record_word(slot, r, 12));
      noise  += real'(sn_e2e_record_word(slot, r, 13));
    end
    if (noise <= 0.0 || prompt <= 0.0) return -999.0;
    return 10.0 * $log10(prompt / noise);
  endfunction

  task automatic check_interference(int unsigned slot);
    int unsigned     band;
    logic [31:0]     data;
    longint unsigned read_start;
    longint unsigned low;
    longint unsigned high;
    int unsigned     jammer_word;
    int              distance;
    real             measured;
    real             reference;
    band = plan[slot].band;

    // Blanked samples, counted by the band and by the model
    read_start = tick;
    page_read(plan[slot].part, PAGE_BAND + 18'(band * 'h100) + BLOCK_BLANK_COUNT, data);
    low  = blank_count_at(int'(band), read_start);
    high = blank_count_at(int'(band), tick);
    check(longint'(data) >= low && longint'(data) <= high, $sformatf(
          "band %0d blank count %0d, model %0d to %0d", band, data, low, high));
    if (blank_on) check(data != 0, $sformatf("band %0d blanked no sample", band));
    $display("band %0d blanked samples %0d (model %0d to %0d)", band, data, low, high);

    // Notch 0 near the jammer
    if (notch_on && $value$plusargs("jammer_word=%h", jammer_word)) begin
      page_read(plan[slot].part, PAGE_BAND + 18'(band * 'h100) + BLOCK_NOTCH_STATE, data);
      distance = int'((data[19:0] - 20'(jammer_word)) & 20'hFFFFF);
      if (distance >= 524288) distance -= 1048576;
      $display("band %0d notch 0 frequency word %05x, jammer %05x, distance %0d (bound %0d)",
               band, data[19:0], jammer_word, distance, NOTCH_FREQ_BOUND);
      check(distance <= int'(NOTCH_FREQ_BOUND) && distance >= -int'(NOTCH_FREQ_BOUND),
            $sformatf("notch 0 of band %0d is %0d words from the jammer", band, distance));
    end

    // Prompt-to-noise power against the jammer-free shadow channel
    if (reference_on) begin
      void'(sn_e2e_predict(SLOTS + slot));
      measured  = prompt_to_noise_db(int'(slot));
      reference = prompt_to_noise_db(int'(SLOTS + slot));
      $display("channel %0d prompt to noise %.2f dB, jammer-free %.2f dB, %s", plan[slot].chan,
               measured, reference, notch_on ? "notch on" : "notch off");
      if (notch_on) begin
        check(measured >= reference - PN_LOSS_BOUND_DB, $sformatf(
              "prompt to noise %.2f dB with the notch, jammer-free %.2f dB", measured, reference));
      end else if ($test$plusargs("expect_loss")) begin
        check(measured < reference - PN_LOSS_BOUND_DB, $sformatf(
              "prompt to noise %.2f dB without the notch is not below %.2f dB", measured,
              reference - PN_LOSS_BOUND_DB));
      end
    end
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================
  initial begin
    string       seed;
    logic [31:0] data;
    bit          parts_used[2];
    int unsigned margin;

    seed = seed_name("e2e");
    if (!$value$plusargs("records=%d", want_records)) want_records = 5;
    if (!$value$plusargs("start_margin=%d", margin)) margin = 2048;
    if (!$value$plusargs("start_sample=%d", start_sample)) start_sample = 0;
    read_plan("channel.txt");
    sn_e2e_reset(CODE_WORDS, 2 * NB);
    u_mem.slow_mode(1'b1);
    $display("seed %s, %0d records per channel wanted", seed, want_records);

    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (8) @(posedge clk);
    rst_n = 1'b1;
    wait (!port_blocked);

    // Ownership, bands and rings
    setup_lock();
    setup_bands();
    repeat (4) @(posedge clk);
    for (int s = 0; s < SLOTS; s++) begin
      if (plan[s].used && !fe_go[plan[s].band]) begin
        fe_go[plan[s].band] = 1'b1;
      end
      if (plan[s].used) parts_used[plan[s].part] = 1'b1;
    end
    for (int p = 0; p < 2; p++) begin
      if (parts_used[p]) setup_ring(p);
    end

    // Codes, allocation, configuration and start
    for (int s = 0; s < SLOTS; s++) begin
      if (plan[s].used) begin
        load_codes(s);
        configure(s);
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (plan[s].used) start(s, margin);
    end

    // Run until every channel has its records
    forever begin
      bit done;
      repeat (1024) @(posedge clk);
      check_arrivals();
      done = 1'b1;
      for (int s = 0; s < SLOTS; s++) begin
        if (plan[s].used && checked[s] < want_records) done = 1'b0;
      end
      if (done) break;
    end
    check_nothing_missing();

    // Ring registers agree with the records seen
    for (int p = 0; p < 2; p++) begin
      if (!parts_used[p]) continue;
      page_read(p, PAGE_DUMP_WIDX, data);
      check(data >= ring_records[p] % RING_SIZE && data <= (ring_records[p] + 1) % RING_SIZE,
            $sformatf("partition %0d DUMP_WIDX %0d, %0d records checked", p, data,
                      ring_records[p]));
      page_read(p, PAGE_DUMP_DROPS, data);
      check(data == 0, $sformatf("partition %0d DUMP_DROPS %0d", p, data));
      page_read(p, PAGE_DUMP_STATUS, data);
      check(data[1] == 1'b0, $sformatf("partition %0d ring halted", p));
    end

    // Interference stages of the bands in use
    for (int s = 0; s < SLOTS; s++) begin
      if (plan[s].used) check_interference(s);
    end

    errors += u_host_a.errors + u_host_b.errors + u_lock.errors;
    checks += u_host_a.checks + u_host_b.checks + u_lock.checks;
    $display("worst record latency %0d clocks (limit %0d)", worst_latency, DUMP_LATENCY);
    if (errors == 0 && checked_total != 0 && checks != 0) begin
      $display("TEST PASSED %0d records bit exact, %0d checks", checked_total, checks);
    end else begin
      $error("TEST FAILED %0d errors, %0d records checked", errors, checked_total);
    end
    $finish;
  end

endmodule
