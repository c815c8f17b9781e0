// =============================================================================
// tb_sn_cs.sv : code unit windows, contexts, code SRAM frame and checks
// =============================================================================
`timescale 1ns / 1ps

module tb_sn_cs;

  import sn_pkg::*;
  import sn_build_pkg::*;
  import sn_cs_pkg::*;
  import sn_tb_pkg::*;
  import sn_cs_model_pkg::*;

  localparam int unsigned WATCHDOG_LIMIT = 3_000_000;
  localparam int unsigned FRAME          = NUM_LANES + 2;
  localparam int unsigned FILL_LIMIT     = 3 * FRAME + 4;
  localparam int unsigned POOL           = 3;

  // ---------------------------------------------------------------------------
  // Run settings
  // ---------------------------------------------------------------------------
  string                           scenario;
  bit                              verbose;
  bit                              abort;
  int unsigned                     resets;
  int unsigned                     resets_in_job;
  int unsigned                     jobs_per_lane;
  int unsigned                     errors;
  int unsigned                     checks;
  int unsigned                     window_checks;
  int unsigned                     save_checks;
  int unsigned                     host_writes;
  int unsigned                     host_refusals;
  int unsigned                     acq_reads;
  int unsigned                     prefetched_starts;
  int unsigned                     slow_starts;
  int unsigned                     max_rate_jobs;
  int unsigned                     seen_primary_starts;
  int unsigned                     seen_secondary_starts;
  int unsigned                     seen_cl_starts;
  int unsigned                     seen_restarts;
  int unsigned                     retires_alone;
  int unsigned                     idle_checks;
  longint unsigned                 cycle;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic                            clk;
  logic                            rst_n;
  sn_lock_cfg_t                    lock;
  sn_cs_lane_req_t [NUM_LANES-1:0] lane_req;
  sn_cs_lane_rsp_t [NUM_LANES-1:0] lane_rsp;
  sn_cs_host_req_t                 host_req;
  sn_cs_host_rsp_t                 host_rsp;
  sn_cs_acq_req_t                  acq_req;
  sn_cs_acq_rsp_t                  acq_rsp;

  sn_cs u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .lock_i    (lock),
      .lane_req_i(lane_req),
      .lane_rsp_o(lane_rsp),
      .host_req_i(host_req),
      .host_rsp_o(host_rsp),
      .acq_req_i (acq_req),
      .acq_rsp_o (acq_rsp)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_LIMIT) @(posedge clk);
    $fatal(1, "watchdog: no result after %0d clocks", WATCHDOG_LIMIT);
  end

  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("[%0t] MISMATCH %s", $time, what);
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) fail(what);
  endfunction

  // ---------------------------------------------------------------------------
  // Code SRAM contents and region bookkeeping
  // ---------------------------------------------------------------------------
  cs_memory    memory;
  int unsigned split  [2];
  bit          written[2] [8192];

  function automatic bit owned_by(int unsigned addr, sn_part_e part, int unsigned sram);
    if (addr >= CODE_WORDS) return 1'b0;
    return (part == PART_A) ? (addr < split[sram]) : (addr >= split[sram]);
  endfunction

  // Host writes and acquisition reads run from one process, in turn
  semaphore host_port;

  task automatic host_write(int unsigned sram, int unsigned addr, bit [63:0] data, sn_part_e part);
    bit expect_error;
    host_port.get();
    expect_error = !owned_by(addr, part, sram);
    @(negedge clk);
    host_req.valid = 1'b1;
    host_req.pilot = sram[0];
    host_req.part  = part;
    host_req.addr  = CODE_ADDR_W'(addr);
    host_req.data  = data;
    #1;
    while (!host_rsp.ready) begin
      @(negedge clk);
      #1;
    end
    check((cycle % FRAME) == CS_SLOT_HOST, "host write outside its slot");
    check(host_rsp.error == expect_error, $sformatf("host write error flag at 0x%0x", addr));
    if (!expect_error) begin
      memory.word[sram][addr] = data;
      written[sram][addr]     = 1'b1;
    end else host_refusals++;
    host_writes++;
    @(posedge clk);
    #1 host_req.valid = 1'b0;
    host_port.put();
  endtask

  task automatic acq_read(int unsigned sram, int unsigned addr, sn_part_e part);
    bit              expect_error;
    longint unsigned accepted;
    host_port.get();
    expect_error = !owned_by(addr, part, sram);
    @(negedge clk);
    acq_req.valid = 1'b1;
    acq_req.pilot = sram[0];
    acq_req.part  = part;
    acq_req.addr  = CODE_ADDR_W'(addr);
    #1;
    while (!acq_rsp.ready) begin
      @(negedge clk);
      #1;
    end
    accepted = cycle;
    check((accepted % FRAME) == CS_SLOT_ACQ, "acquisition read outside its slot");
    @(posedge clk);
    #1 acq_req.valid = 1'b0;
    forever begin
      @(negedge clk);
      if (acq_rsp.rvalid) break;
      if (cycle - accepted > CS_ACQ_LATENCY) break;
    end
    check(acq_rsp.rvalid && ((cycle - accepted) == CS_ACQ_LATENCY), "acquisition latency");
    check(acq_rsp.error == expect_error, $sformatf("acquisition error flag at 0x%0x", addr));
    check(acq_rsp.rdata == (expect_error ? 64'd0 : memory.word[sram][addr]), $sformatf(
          "acquisition data at %0d:0x%0x", sram, addr));
    acq_reads++;
    host_port.put();
  endtask

  // ---------------------------------------------------------------------------
  // Code setups
  // ---------------------------------------------------------------------------
  function automatic bit [26:0] random_taps(int unsigned stages);
    bit [26:0] t;
    t           = 27'($urandom()) & ((27'd1 << stages) - 1);
    t[stages-1] = 1'b1;
    return t;
  endfunction

  function automatic bit [26:0] random_state(int unsigned stages);
    bit [26:0] s;
    do s = 27'($urandom()) & ((27'd1 << stages) - 1); while (s == 0);
    return s;
  endfunction

  function automatic bit [99:0] random_secondary();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  function automatic cs_gen_setup off_setup();
    cs_gen_setup s;
    s      = new();
    s.mode = MODE_OFF;
    return s;
  endfunction

  function automatic cs_gen_setup pair_setup(int unsigned stages, int unsigned period,
                                             int unsigned sec_length);
    cs_gen_setup s;
    s            = new();
    s.mode       = MODE_LFSR;
    s.period     = period;
    s.sec_length = sec_length;
    s.sec_bits   = random_secondary();
    s.taps_a     = random_taps(stages);
    s.start_a    = random_state(stages);
    s.taps_b     = random_taps(stages);
    s.start_b    = random_state(stages);
    return s;
  endfunction

  // GPS C/A: G1 = 1 + x^3 + x^10, G2 = 1 + x^2 + x^3 + x^6 + x^8 + x^9 + x^10
  function automatic cs_gen_setup ca_setup(bit [26:0] g2_start);
    cs_gen_setup s;
    s            = new();
    s.mode       = MODE_LFSR;
    s.period     = 1023;
    s.sec_length = 1;
    s.sec_bits   = '0;
    s.taps_a     = 27'h204;
    s.start_a    = 27'h007;
    s.taps_b     = 27'h3A6;
    s.start_b    = g2_start;
    return s;
  endfunction

  function automatic cs_gen_setup single_setup(int unsigned period);
    cs_gen_setup s;
    s            = new();
    s.mode       = MODE_LFSR;
    s.period     = period;
    s.sec_length = 0;
    s.sec_bits   = '0;
    s.taps_a     = random_taps(27);
    s.start_a    = random_state(27);
    return s;
  endfunction

  function automatic cs_gen_setup memory_setup(int unsigned base, int unsigned period,
                                               int unsigned sec_length);
    cs_gen_setup s;
    s            = new();
    s.mode       = MODE_MEMORY;
    s.base       = base;
    s.period     = period;
    s.sec_length = sec_length;
    s.sec_bits   = random_secondary();
    return s;
  endfunction

  function automatic int unsigned code_words(int unsigned period);
    return (period + 63) / 64;
  endfunction

  // ---------------------------------------------------------------------------
  // Channel kinds
  // ---------------------------------------------------------------------------
  typedef enum int {
    KIND_CA,
    KIND_L5,
    KIND_E5,
    KIND_ALTBOC,
    KIND_L2C,
    KIND_MEMORY,
    KIND_MIXED
  } kind_e;

  // Memory codes available to channels: base and length per code SRAM
  int unsigned code_base  [2][$];
  int unsigned code_period[2][$];

  function automatic cs_channel make_channel(int unsigned id, kind_e kind);
    cs_gen_setup s          [GENS];
    bit          interleave;
    cs_channel   ch;
    int unsigned pick;
    interleave = 1'b0;
    for (int g = 0; g < GENS; g++) s[g] = off_setup();
    case (kind)
      KIND_CA: begin
        s[0] = ca_setup(random_state(10));
      end
      KIND_L5: begin
        s[0] = pair_setup(13, 10230, 10);
        s[1] = pair_setup(13, 10230, 20);
        for (int g = 0; g < 2; g++) begin
          s[g].start_a   = 27'h1FFF;
          s[g].restart_a = 8190;
        end
      end
      KIND_E5: begin
        s[0] = pair_setup(14, 10230, 20);
        s[1] = pair_setup(14, 10230, 100);
      end
      KIND_ALTBOC: begin
        s[0] = pair_setup(14, 10230, 20);
        s[1] = pair_setup(14, 10230, 100);
        s[2] = pair_setup(14, 10230, 4);
        s[3] = pair_setup(14, 10230, 100);
      end
      KIND_L2C: begin
        s[0]       = single_setup(10230);
        s[1]       = single_setup(767250);
        interleave = 1'b1;
      end
      KIND_MEMORY: begin
        pick = $urandom_range(code_base[0].size() - 1);
        s[0] = memory_setup(code_base[0][pick], code_period[0][pick], $urandom_range(1));
        pick = $urandom_range(code_base[1].size() - 1);
        s[1] = memory_setup(code_base[1][pick], code_period[1][pick],
                            (code_period[1][pick] == 5115) ? 100 : 25);
      end
      KIND_MIXED: begin
        pick = $urandom_range(code_base[0].size() - 1);
        s[0] = memory_setup(code_base[0][pick], code_period[0][pick], $urandom_range(100));
        s[2] = pair_setup(27, 64 + $urandom_range(4000), $urandom_range(100));
        s[2].restart_a = 16 + $urandom_range(s[2].period - 32);
        s[3] = pair_setup($urandom_range(8, 27), 1024 + $urandom_range(3000), 7);
        s[3].restart_b = s[3].period - 16;
      end
      default: ;
    endcase
    ch = new(id, s, interleave, memory);
    return ch;
  endfunction

  // Start at the code start, or somewhere in the period from a crafted context
  localparam int PLACE_RANDOM  = -1;
  localparam int PLACE_END     = 1;
  localparam int PLACE_RESTART = 3;

  function automatic void place_channel(cs_channel ch, int place);
    int unsigned     choice;
    longint unsigned target;
    longint unsigned span;
    bit              near_end;
    near_end = (place == PLACE_END);
    choice   = (place == PLACE_RANDOM) ? $urandom_range(3) : place;
    span     = ch.setup[0].period * (ch.interleave ? 2 : 1);
    if (ch.setup[1].mode != MODE_OFF && ch.interleave) span = 2 * ch.setup[1].period;
    case (choice)
      0: target = 0;
      1: target = span - $urandom_range(40) - 1;
      2: target = $urandom_range(32'(span) - 1);
      default: begin
        target = (ch.setup[0].restart_a != 0) ? ch.setup[0].restart_a - $urandom_range(12) :
            $urandom_range(5000);
      end
    endcase
    if (ch.interleave && target > 4_000_000) target = 4_000_000;
    if (target != 0) begin
      ch.seek(target);
      // Near the end of a period, often also at the last secondary chip
      if (choice == 1 && (near_end || $urandom_range(1) == 0)) begin
        for (int g = 0; g < GENS; g++) begin
          if (ch.setup[g].sec_length > 1) ch.base[g].index = ch.setup[g].sec_length - 1;
        end
        ch.reset_cursor();
      end
      ch.context_bits = ch.expected_save();
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Lane driver: restore, start, advance, compare and save
  // ---------------------------------------------------------------------------
  typedef struct {
    longint unsigned at;
    int unsigned     chips;
  } pending_t;

  cs_channel pool     [NUM_LANES] [POOL];
  bit        lane_done[NUM_LANES];

  function automatic bit all_done();
    foreach (lane_done[l]) if (!lane_done[l]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit uses_memory(cs_channel ch);
    return (ch.setup[0].mode == MODE_MEMORY) || (ch.setup[1].mode == MODE_MEMORY);
  endfunction

  // The fourteen restore beats of a channel
  function automatic sn_ctx_beat_t restore_beat(cs_channel ch, int unsigned n);
    sn_ctx_beat_t beat;
    beat       = '0;
    beat.valid = 1'b1;
    if (n < CHAN_CFG_BEATS) begin
      beat.kind  = BEAT_CFG;
      beat.index = 4'(n);
      for (int w = 0; w < 8; w++) begin
        int unsigned word;
        word                = 8 * n + w;
        beat.data[32*w+:32] = (word >= 16) ? ch.cfg_words[word-16] : $urandom();
      end
    end else if (n < CHAN_CFG_BEATS + LANE_CTX_BEATS) begin
      beat.kind  = BEAT_LANE;
      beat.index = 4'(n - CHAN_CFG_BEATS);
      if (n - CHAN_CFG_BEATS >= 3) begin
        beat.data = ch.context_bits[256*(n-CHAN_CFG_BEATS-3)+:256];
      end else begin
        for (int w = 0; w < 8; w++) beat.data[32*w+:32] = $urandom();
      end
    end else begin
      beat.kind = BEAT_CMD;
      beat.last = 1'b1;
      for (int w = 0; w < 8; w++) beat.data[32*w+:32] = $urandom();
    end
    return beat;
  endfunction

  task automatic compare_windows(int unsigned lane, cs_channel ch);
    for (int g = 0; g < GENS; g++) begin
      sn_cs_window_t win;
      win = lane_rsp[lane].window[g];
      for (int i = 0; i < CS_WINDOW; i++) begin
        cs_entry_t e;
        e = ch.window_entry(g, i);
        if ({win.chip[i], win.zero[i], win.primary_start[i], win.secondary_start[i]} != e) begin
          fail($sformatf(
               "lane %0d channel %0d gen %0d chip %0d at position %0d: %b%b%b%b, model %b",
               lane,
               ch.id,
               g,
               i,
               ch.position,
               win.chip[i],
               win.zero[i],
               win.primary_start[i],
               win.secondary_start[i],
               e
               ));
        end
      end
      check(lane_rsp[lane].enabled[g] == (ch.setup[g].mode != MODE_OFF), "enabled flag");
    end
    window_checks++;

    // What the compared windows contained
    for (int g = 0; g < GENS; g++) begin
      if (lane_rsp[lane].window[g].primary_start != '0) begin
        if (ch.interleave && g == 1) seen_cl_starts++;
        else seen_primary_starts++;
      end
      if (lane_rsp[lane].window[g].secondary_start != '0 && ch.setup[g].sec_length > 1) begin
        seen_secondary_starts++;
      end
      for (int i = 0; i < CS_WINDOW; i++) begin
        if (!ch.interleave && ch.setup[g].restart_a != 0 &&
            ((ch.position + i) % ch.setup[g].period) == ch.setup[g].restart_a) begin
          seen_restarts++;
        end
      end
    end
  endtask

  task automatic run_lane(int unsigned lane);
    cs_channel       active;
    cs_channel       next;
    cs_channel       retiring;
    pending_t        pending       [$];
    int unsigned     beat_number;
    int unsigned     restore_delay;
    int unsigned     job_left;
    int unsigned     rate;
    int unsigned     jobs;
    longint unsigned start_cycle;
    longint unsigned loaded_cycle;
    bit              waiting_ready;
    bit              save_due;
    bit              no_save_due;
    bit              idle;
    int unsigned     last;

    active        = null;
    retiring      = null;
    next          = pool[lane][0];
    last          = 0;
    beat_number   = 0;
    restore_delay = 0;
    job_left      = 0;
    jobs          = 0;
    waiting_ready = 1'b0;
    save_due      = 1'b0;
    no_save_due   = 1'b0;
    idle          = 1'b0;
    rate          = 0;
    loaded_cycle  = 0;
    start_cycle   = 0;

    while ((jobs < jobs_per_lane || waiting_ready || job_left > 0) && !abort) begin
      sn_cs_lane_req_t req;
      @(negedge clk);
      req = '0;

      // Saved state of the retired job
      if (save_due) begin
        check(lane_rsp[lane].save_valid, "save valid after start");
        check(
            lane_rsp[lane].save == retiring.expected_save(), $sformatf(
            "lane %0d channel %0d saved state at position %0d", lane, retiring.id, retiring.position
            ));
        retiring.context_bits = lane_rsp[lane].save;
        retiring.reset_cursor();
        save_checks++;
        save_due = 1'b0;
      end
      if (no_save_due) begin
        check(!lane_rsp[lane].save_valid, "save valid after a start with nothing to retire");
        no_save_due = 1'b0;
      end

      // Nothing active after a retirement without a next context
      if (idle) begin
        check(!lane_rsp[lane].ready && lane_rsp[lane].enabled == '0, "windows while idle");
        idle_checks++;
      end

      // Advances presented three clocks ago are in this window
      if (active != null) begin
        while (pending.size() > 0 && pending[0].at + CS_ADVANCE_LATENCY <= cycle) begin
          active.advance(pending[0].chips);
          void'(pending.pop_front());
        end
      end

      // Fill after start
      if (waiting_ready && lane_rsp[lane].ready) begin
        longint unsigned latency;
        latency       = cycle - start_cycle;
        waiting_ready = 1'b0;
        if (!uses_memory(active)) begin
          check(latency == 3, $sformatf(
                "lane %0d fill of %0d clocks without memory codes", lane, latency));
        end else begin
          check(latency <= FILL_LIMIT, $sformatf("lane %0d fill of %0d clocks", lane, latency));
          if (latency == 3) prefetched_starts++;
          else slow_starts++;
        end
      end
      if (waiting_ready) begin
        check((cycle - start_cycle) <= FILL_LIMIT, $sformatf("lane %0d never ready", lane));
        if ((cycle - start_cycle) > FILL_LIMIT) waiting_ready = 1'b0;
      end

      if (active != null && lane_rsp[lane].ready) begin
        compare_windows(lane, active);
      end

      // Restore of the next context, with gaps
      if (next != null && beat_number < 14) begin
        if (restore_delay > 0) begin
          restore_delay--;
        end else if ($urandom_range(3) != 0) begin
          req.restore = restore_beat(next, beat_number);
          beat_number++;
        end
      end

      // Start when the job is over and the next context is in
      if (lane_rsp[lane].next_loaded && job_left == 0 && !waiting_ready && next != null) begin
        req.start = 1'b1;
        idle      = 1'b0;
        if (active == null) no_save_due = 1'b1;
        if (active != null) begin
          while (pending.size() > 0) begin
            active.advance(pending[0].chips);
            void'(pending.pop_front());
          end
          retiring = active;
          save_due = 1'b1;
        end
        active = next;
        active.reset_cursor();
        start_cycle = cycle;
        if (verbose) begin
          $display("[%0t] lane %0d starts channel %0d at position %0d", $time, lane, active.id,
                   active.position);
        end
        waiting_ready = 1'b1;
        jobs++;
        job_left = 20 + $urandom_range(250);
        rate     = $urandom_range(3);
        if (rate == 0) max_rate_jobs++;
        next = null;
        if (jobs < jobs_per_lane) begin
          // Pick a channel other than the active one
          last = (last + 1 + $urandom_range(POOL - 2)) % POOL;
          next = pool[lane][last];
          if (next == active) next = pool[lane][(last+1)%POOL];
          beat_number   = 0;
          restore_delay = ($urandom_range(3) == 0) ? 100 + $urandom_range(150) : $urandom_range(8);
        end
      end else if (active != null && job_left == 0 && !waiting_ready && !lane_rsp[lane].next_loaded &&
                   beat_number == 0 && restore_delay > 1 && $urandom_range(
              3
          ) == 0) begin
        // Retire the job with no next context restored yet
        req.start = 1'b1;
        while (pending.size() > 0) begin
          active.advance(pending[0].chips);
          void'(pending.pop_front());
        end
        retiring = active;
        save_due = 1'b1;
        active   = null;
        idle     = 1'b1;
        retires_alone++;
      end else if (active != null && lane_rsp[lane].ready && !waiting_ready) begin
        case (rate)
          0: req.advance = 4'(CS_MAX_ADVANCE);
          1: req.advance = 4'($urandom_range(CS_MAX_ADVANCE));
          2: req.advance = 4'(($urandom_range(3) == 0) ? $urandom_range(2) : 0);
          default: req.advance = 4'($urandom_range(5, 8));
        endcase
        if (job_left > 0) job_left--;
        if (req.advance != 0) pending.push_back('{at: cycle, chips: req.advance});
      end

      lane_req[lane] = req;
    end

    // Final save of the last job
    @(negedge clk);
    lane_req[lane]  = '0;
    lane_done[lane] = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Frame ownership, seen from the code SRAM slots
  // ---------------------------------------------------------------------------
  int unsigned grants[2][NUM_LANES];

  for (genvar r = 0; r < 2; r++) begin : g_frame
    for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
      always @(negedge clk) begin
        if (rst_n) begin
          if (u_dut.g_lane[l].u_engine.fetch_req_o[r].valid && ((cycle % FRAME) == l)) begin
            check(u_dut.g_lane[l].u_engine.fetch_rsp_i[r].grant, $sformatf(
                  "lane %0d not served in its slot", l));
          end
          if (u_dut.g_lane[l].u_engine.fetch_rsp_i[r].grant) begin
            check((cycle % FRAME) == l, $sformatf("lane %0d served outside its slot", l));
            grants[r][l]++;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Refusal rules, expected status written from the rule table
  // ---------------------------------------------------------------------------
  function automatic int unsigned expected_status(cs_gen_setup s[GENS], bit interleave,
                                                  sn_part_e part, int unsigned split_data,
                                                  int unsigned split_pilot);
    for (int g = 0; g < GENS; g++) begin
      int unsigned split_of;
      if (s[g].mode == MODE_OFF) continue;
      if (s[g].mode == 3 || (s[g].mode == MODE_MEMORY && g >= 2) ||
          (interleave && g < 2 && s[g].mode != MODE_LFSR) || (interleave && g >= 2))
        return 1;
      if (s[g].period < 64) return 2;
      if (s[g].mode == MODE_MEMORY &&
          (s[g].period < 1024 || (s[g].period % 64 >= 1 && s[g].period % 64 <= 15)))
        return 2;
      if (s[g].mode == MODE_LFSR &&
          ((s[g].restart_a != 0 && (s[g].restart_a < 16 || s[g].restart_a + 16 > s[g].period)) ||
           (s[g].restart_b != 0 && (s[g].restart_b < 16 || s[g].restart_b + 16 > s[g].period))))
        return 3;
      if (s[g].sec_length > 100) return 4;
      split_of = (g == 0) ? split_data : split_pilot;
      if (s[g].mode == MODE_MEMORY) begin
        int unsigned last_word;
        last_word = s[g].base + code_words(s[g].period);
        if (last_word > CODE_WORDS) return 5;
        if (part == PART_A && last_word > split_of) return 5;
        if (part == PART_B && s[g].base < split_of) return 5;
      end
    end
    return 0;
  endfunction

  function automatic logic [CS_CFG_W-1:0] pack_words(cs_gen_setup s[GENS], bit interleave);
    logic [CS_CFG_W-1:0] words;
    bit   [        31:0] gen_words[GEN_WORDS];
    for (int g = 0; g < GENS; g++) begin
      s[g].to_words(gen_words, interleave && (g == 0));
      for (int w = 0; w < GEN_WORDS; w++) words[32*(g*GEN_WORDS+w)+:32] = gen_words[w];
    end
    return words;
  endfunction

  task automatic check_refusal(cs_gen_setup s[GENS], bit interleave, sn_part_e part,
                               int unsigned split_data, int unsigned split_pilot, string what);
    sn_cs_status_e got;
    int unsigned   want;
    got = sn_cs_check(
        sn_cs_decode(
            pack_words(s, interleave)
        ),
        part,
        CODE_ADDR_W'(split_data),
        CODE_ADDR_W'(split_pilot)
    );
    want = expected_status(s, interleave, part, split_data, split_pilot);
    check(32'(got) == want, $sformatf("%s: status %0d, rule table %0d", what, got, want));
  endtask

  int unsigned status_seen[8];

  task automatic run_refusal();
    cs_gen_setup        s           [GENS];
    bit                 interleave;
    int unsigned        split_data;
    int unsigned        split_pilot;
    sn_part_e           part;
    logic        [31:0] rate;

    // Rate against the capacity of 8 chips per 16-sample clock
    check(sn_cs_rate_ok(32'h8000_0000), "0.5 chip per sample accepted");
    check(!sn_cs_rate_ok(32'h8000_0001), "just over 0.5 chip per sample refused");
    check(!sn_cs_rate_ok(32'hFFFF_FFFF), "near 1 chip per sample refused");
    check(sn_cs_rate_ok(32'h1AAA_AAAB), "10.23 Mchip/s at 49.104 Msps accepted");
    check(sn_cs_rate_ok(32'h6AAA_AAAB), "10.23 Mchip/s at 24.552 Msps accepted");
    for (int n = 0; n < 2000; n++) begin
      rate = $urandom();
      check(sn_cs_rate_ok(rate) == (64'(rate) * 16 <= 64'h8_0000_0000), "code rate rule");
    end

    // Cross-region references, both partitions and both code SRAMs
    for (int g = 0; g < GENS; g++) s[g] = off_setup();
    split_data  = CODE_WORDS / 2;
    split_pilot = CODE_WORDS / 4;
    s[0]        = memory_setup(split_data - 64, 4092, 0);
    check_refusal(s, 1'b0, PART_A, split_data, split_pilot, "E1 code ending at the split, A");
    s[0].base = split_data - 63;
    check_refusal(s, 1'b0, PART_A, split_data, split_pilot, "E1 code across the split, A");
    s[0].base = split_data - 64;
    check_refusal(s, 1'b0, PART_B, split_data, split_pilot, "A's E1 code for B");
    s[0] = off_setup();
    s[1] = memory_setup(split_pilot, 5115, 100);
    check_refusal(s, 1'b0, PART_B, split_data, split_pilot, "E6 pilot at the split, B");
    check_refusal(s, 1'b0, PART_A, split_data, split_pilot, "B's E6 pilot for A");
    s[1].base = CODE_WORDS - 79;
    check_refusal(s, 1'b0, PART_B, split_data, split_pilot, "E6 pilot past the SRAM end");

    // Random settings near every boundary of the rule table
    for (int n = 0; n < 20000; n++) begin
      interleave  = ($urandom_range(7) == 0);
      part        = sn_part_e'($urandom_range(1));
      split_data  = $urandom_range(CODE_WORDS + 8);
      split_pilot = $urandom_range(CODE_WORDS + 8);
      for (int g = 0; g < GENS; g++) begin
        s[g]        = new();
        s[g].mode   = ($urandom_range(9) == 0) ? 3 : $urandom_range(2);
        s[g].period = ($urandom_range(1) == 0) ? $urandom_range(2000) : $urandom_range(1048575);
        if ($urandom_range(3) == 0) s[g].period = 64 * $urandom_range(200) + $urandom_range(20);
        s[g].sec_length = ($urandom_range(3) == 0) ? $urandom_range(127) : $urandom_range(98, 102);
        s[g].taps_a     = random_taps(27);
        s[g].start_a    = random_state(27);
        s[g].taps_b     = random_taps(27);
        s[g].start_b    = random_state(27);
        s[g].restart_a  = ($urandom_range(1) == 0) ? 0 : $urandom_range(s[g].period + 20) % 1048576;
        s[g].restart_b  = ($urandom_range(1) == 0) ?
            0 : (s[g].period > 16 ? s[g].period - 16 + $urandom_range(2) : $urandom_range(20));
        s[g].restart_b = s[g].restart_b % 1048576;
        s[g].base      = $urandom_range(CODE_WORDS + 100) % 8192;
        if ($urandom_range(1) == 0)
          s[g].base = split_data - code_words(s[g].period) + $urandom_range(2) - 1;
        s[g].base     = s[g].base % 8192;
        s[g].sec_bits = random_secondary();
      end
      status_seen[expected_status(s, interleave, part, split_data, split_pilot)]++;
      check_refusal(s, interleave, part, split_data, split_pilot, $sformatf("random case %0d", n));
    end
    for (int k = 0; k <= 5; k++) begin
      check(status_seen[k] > 0, $sformatf("no random case reached status %0d", k));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Code loading
  // ---------------------------------------------------------------------------
  task automatic load_code(int unsigned sram, int unsigned base, int unsigned period,
                           sn_part_e part);
    for (int w = 0; w < code_words(period); w++) begin
      host_write(sram, base + w, {$urandom(), $urandom()}, part);
    end
    code_base[sram].push_back(base);
    code_period[sram].push_back(period);
  endtask

  function automatic sn_part_e owner_of(int unsigned addr, int unsigned sram);
    return (addr < split[sram]) ? PART_A : PART_B;
  endfunction

  // Host traffic while the lanes run: rewrites of codes in use, scratch
  // writes, writes and reads across the split, and read-backs
  task automatic host_traffic(int unsigned scratch_first, int unsigned scratch_last);
    while (!all_done() && !abort) begin
      int unsigned sram;
      int unsigned addr;
      int unsigned pick;
      sram = $urandom_range(1);
      case ($urandom_range(
          4
      ))
        0: begin
          if (code_base[sram].size() > 0) begin
            pick = $urandom_range(code_base[sram].size() - 1);
            addr = code_base[sram][pick] + $urandom_range(code_words(code_period[sram][pick]) - 1);
            host_write(sram, addr, memory.word[sram][addr], owner_of(addr, sram));
          end
        end
        1: begin
          addr = $urandom_range(scratch_first, scratch_last);
          host_write(sram, addr, {$urandom(), $urandom()}, owner_of(addr, sram));
        end
        2: begin
          addr = $urandom_range(CODE_WORDS - 1);
          host_write(sram, addr, {$urandom(), $urandom()}, (owner_of(addr, sram
                     ) == PART_A) ? PART_B : PART_A);
        end
        default: begin
          sn_part_e part;
          addr = $urandom_range(CODE_WORDS + 15);
          part = sn_part_e'($urandom_range(1));
          // Words never written hold no defined value
          if (!owned_by(addr, part, sram) || written[sram][addr]) acq_read(sram, addr, part);
        end
      endcase
      repeat ($urandom_range(20)) @(posedge clk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  task automatic build_pools(kind_e kinds[$]);
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int p = 0; p < POOL; p++) begin
        kind_e kind;
        kind       = kinds[$urandom_range(kinds.size()-1)];
        pool[l][p] = make_channel(l * POOL + p, kind);
        // The first channel of each lane starts just before the end of its
        // primary and secondary periods
        place_channel(pool[l][p], (p == 0) ? PLACE_END : PLACE_RANDOM);
      end
    end
  endtask

  task automatic run_lanes(int unsigned scratch_first, int unsigned scratch_last, bit traffic);
    for (int l = 0; l < NUM_LANES; l++) begin
      automatic int unsigned lane = l;
      fork
        run_lane(lane);
      join_none
    end
    if (traffic) host_traffic(scratch_first, scratch_last);
    while (!all_done()) @(posedge clk);
  endtask

  // The C/A PRN 1 code starts 1100100000 (octal 1440 in the signal documents)
  task automatic check_ca_prn1();
    cs_gen_setup       s     [GENS];
    cs_channel         ch;
    bit          [9:0] first;
    for (int g = 0; g < GENS; g++) s[g] = off_setup();
    s[0] = ca_setup(27'h03C);
    ch   = new(999, s, 1'b0, memory);
    for (int i = 0; i < 10; i++) begin
      cs_entry_t e;
      e          = ch.window_entry(0, i);
      first[9-i] = e.chip;
    end
    check(first == 10'b1100100000, $sformatf("C/A PRN 1 starts %b", first));
  endtask

  task automatic scenario_lfsr();
    kind_e kinds[$];
    check_ca_prn1();
    kinds = {KIND_CA, KIND_L5, KIND_E5, KIND_ALTBOC, KIND_L2C};
    build_pools(kinds);
    // One lane always holds the C/A PRN 1 channel from its start
    pool[0][0]                  = make_channel(100, KIND_CA);
    pool[0][0].setup[0].start_b = 27'h03C;
    pool[0][0]                  = new(100, pool[0][0].setup, 1'b0, memory);
    // Another lane holds a CM/CL channel just before the end of its CL period
    if (NUM_LANES > 1) begin
      pool[1][0] = make_channel(101, KIND_L2C);
      place_channel(pool[1][0], PLACE_END);
    end
    // And one an L5 channel just before the XA restart
    if (NUM_LANES > 2) begin
      pool[2][0] = make_channel(102, KIND_L5);
      place_channel(pool[2][0], PLACE_RESTART);
    end
    run_lanes(0, 0, 1'b0);
  endtask

  task automatic scenario_memory();
    kind_e       kinds  [$];
    int unsigned base   [2];
    int unsigned period;
    split[0]              = CODE_WORDS / 2;
    split[1]              = CODE_WORDS / 2;
    lock.code_split_data  = CODE_ADDR_W'(split[0]);
    lock.code_split_pilot = CODE_ADDR_W'(split[1]);
    base                  = '{0, 0};
    for (int sram = 0; sram < 2; sram++) begin
      for (int n = 0; n < 6; n++) begin
        case (n)
          0: period = 4092;
          1: period = 5115;
          2: period = 1024 + 16;
          3: period = 1024;
          default: begin
            do
            period = 1024 + $urandom_range(5000);
            while ((period % 64) >= 1 && (period % 64) <= 15);
          end
        endcase
        // Place codes on both sides of the split
        if (n == 3) base[sram] = split[sram];
        load_code(sram, base[sram], period, owner_of(base[sram], sram));
        base[sram] += code_words(period);
      end
    end
    kinds = {KIND_MEMORY, KIND_MEMORY, KIND_MIXED};
    build_pools(kinds);
    run_lanes(CODE_WORDS - 200, CODE_WORDS - 1, 1'b1);
  endtask

  task automatic scenario_rated_mix();
    kind_e       kinds    [   $];
    int unsigned e1_codes;
    int unsigned e6_codes;
    int unsigned addr;
    cs_gen_setup s        [GENS];
    e1_codes = 32;
    e6_codes = BUILD_SMALL ? 0 : 32;
    for (int sram = 0; sram < 2; sram++) begin
      split[sram] = (e1_codes * 64 + e6_codes * 80) / 2;
    end
    lock.code_split_data  = CODE_ADDR_W'(split[0]);
    lock.code_split_pilot = CODE_ADDR_W'(split[1]);

    // Half of each code family in each partition's region
    for (int sram = 0; sram < 2; sram++) begin
      addr = 0;
      for (int half = 0; half < 2; half++) begin
        for (int n = 0; n < e1_codes / 2; n++) begin
          load_code(sram, addr, 4092, half ? PART_B : PART_A);
          addr += 64;
        end
        for (int n = 0; n < e6_codes / 2; n++) begin
          load_code(sram, addr, 5115, half ? PART_B : PART_A);
          addr += 80;
        end
      end
      check(addr == 2 * split[sram], "rated mix fills both regions");
      check(addr <= CODE_WORDS, "rated mix fits the code SRAM");
    end
    $display("rated mix loaded: %0d E1 and %0d E6 codes per code SRAM, %0d words, split at %0d",
             e1_codes, e6_codes, 2 * split[0], split[0]);

    // Every loaded code passes the check for its owner and is refused for the other
    for (int n = 0; n < code_base[0].size(); n++) begin
      for (int g = 0; g < GENS; g++) s[g] = off_setup();
      s[0] = memory_setup(code_base[0][n], code_period[0][n], 0);
      s[1] = memory_setup(code_base[1][n], code_period[1][n], 25);
      check(sn_cs_check(
            sn_cs_decode(
                pack_words(s, 1'b0)
            ),
            owner_of(
                code_base[0][n], 0
            ),
            lock.code_split_data,
            lock.code_split_pilot
            ) == CS_STATUS_OK, $sformatf("rated mix code %0d refused for its owner", n));
      check(sn_cs_check(
            sn_cs_decode(
                pack_words(s, 1'b0)
            ),
            (owner_of(
                code_base[0][n], 0
            ) == PART_A) ? PART_B : PART_A,
            lock.code_split_data,
            lock.code_split_pilot
            ) == CS_STATUS_REGION, $sformatf(
            "rated mix code %0d accepted for the other partition", n));
    end

    kinds = {KIND_MEMORY};
    build_pools(kinds);
    run_lanes(2 * split[0], CODE_WORDS - 1, 1'b1);

    // Read every word of the mix back through the acquisition slot
    for (int sram = 0; sram < 2; sram++) begin
      for (int a = 0; a < 2 * split[sram]; a++) begin
        acq_read(sram, a, owner_of(a, sram));
      end
    end
  endtask

  task automatic scenario_small();
    kind_e       kinds[$];
    int unsigned base;
    split[0]              = 1024;
    split[1]              = 2048;
    lock.code_split_data  = CODE_ADDR_W'(split[0]);
    lock.code_split_pilot = CODE_ADDR_W'(split[1]);
    for (int sram = 0; sram < 2; sram++) begin
      base = 0;
      for (int n = 0; n < 4; n++) begin
        load_code(sram, base, (n == 3) ? 1024 + 48 : 4092, owner_of(base, sram));
        base += 700;
      end
    end
    check_ca_prn1();
    kinds = {KIND_CA, KIND_L5, KIND_L2C, KIND_MEMORY, KIND_MIXED};
    build_pools(kinds);
    run_lanes(CODE_WORDS - 100, CODE_WORDS - 1, 1'b1);
  endtask

  // Reset with every lane in a job, prefetches and reads in flight, then a
  // host write and restores from the first clock after reset
  task automatic scenario_reset();
    kind_e       kinds[$];
    int unsigned base;
    split[0]              = CODE_WORDS / 3;
    split[1]              = CODE_WORDS / 2;
    lock.code_split_data  = CODE_ADDR_W'(split[0]);
    lock.code_split_pilot = CODE_ADDR_W'(split[1]);
    for (int sram = 0; sram < 2; sram++) begin
      for (int n = 0; n < 3; n++) begin
        base = (n == 0) ? 0 : (n == 1) ? split[sram] - 90 : split[sram];
        load_code(sram, base, (n == 1) ? 5115 : 4092, owner_of(base, sram));
      end
    end
    kinds = {KIND_MEMORY, KIND_MIXED, KIND_L2C, KIND_ALTBOC};
    for (int round = 0; round < 4; round++) begin
      build_pools(kinds);
      abort     = 1'b0;
      lane_done = '{default: 1'b0};
      fork
        run_lanes(CODE_WORDS - 64, CODE_WORDS - 1, 1'b1);
      join_none
      repeat (400 + $urandom_range(1600)) @(posedge clk);
      abort = 1'b1;
      while (!all_done()) @(posedge clk);
      host_port.get();
      for (int l = 0; l < NUM_LANES; l++) if (lane_rsp[l].ready) resets_in_job++;

      // Asynchronous assertion in the middle of a clock
      #3 rst_n = 1'b0;
      host_req       = '0;
      host_req.valid = 1'b1;
      host_req.addr  = CODE_ADDR_W'(CODE_WORDS - 1);
      host_req.part  = PART_B;
      acq_req        = '0;
      acq_req.valid  = 1'b1;
      acq_req.part   = PART_B;
      repeat (2 + $urandom_range(
          4
      )) begin
        @(negedge clk);
        for (int l = 0; l < NUM_LANES; l++) begin
          check(!lane_rsp[l].ready && !lane_rsp[l].next_loaded && !lane_rsp[l].save_valid,
                $sformatf("lane %0d status in reset", l));
        end
        check(!host_rsp.ready && !acq_rsp.ready && !acq_rsp.rvalid, "port accepted in reset");
      end
      host_req = '0;
      acq_req  = '0;
      @(posedge clk);
      #1 rst_n = 1'b1;
      resets++;
      host_port.put();
      // First clock after reset: the host write waits for slot NUM_LANES
      host_write(1, CODE_WORDS - 2, {$urandom(), $urandom()}, PART_B);
      acq_read(0, code_base[0][0] + 5, owner_of(code_base[0][0], 0));
    end
    build_pools(kinds);
    abort     = 1'b0;
    lane_done = '{default: 1'b0};
    run_lanes(CODE_WORDS - 64, CODE_WORDS - 1, 1'b1);
    check(resets == 4, "reset rounds");
    check(resets_in_job > 0, "no reset hit a lane in a job");
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    seed = seed_from_plusargs("cs_lfsr");
    void'($urandom(seed));
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "lfsr";
    if (!$value$plusargs("jobs=%d", jobs_per_lane)) jobs_per_lane = 40;
    verbose               = $test$plusargs("verbose");

    memory                = new();
    host_port             = new(1);
    errors                = 0;
    checks                = 0;
    split                 = '{CODE_WORDS / 2, CODE_WORDS / 2};
    lock                  = '0;
    lock.code_split_data  = CODE_ADDR_W'(split[0]);
    lock.code_split_pilot = CODE_ADDR_W'(split[1]);
    lane_req              = '0;
    host_req              = '0;
    acq_req               = '0;
    lane_done             = '{default: 1'b0};

    rst_n                 = 1'b0;
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;

    case (scenario)
      "lfsr":      scenario_lfsr();
      "memory":    scenario_memory();
      "rated_mix": scenario_rated_mix();
      "small":     scenario_small();
      "refusal":   run_refusal();
      "reset":     scenario_reset();
      default:     $fatal(1, "unknown scenario %s", scenario);
    endcase

    if (scenario != "refusal") begin
      check(window_checks > 0 && save_checks > 0, "no windows or saves were compared");
      check(retires_alone > 0 && idle_checks > 0, "no job retired without a next context");
      check(seen_primary_starts > 0 && seen_secondary_starts > 0,
            "no primary or secondary period start was compared");
      if (scenario == "lfsr") begin
        check(seen_cl_starts > 0, "no CL period start was compared");
        check(seen_restarts > 0, "no register restart was compared");
      end
      for (int r = 0; r < 2; r++) begin
        for (int l = 0; l < NUM_LANES; l++) begin
          $display("code SRAM %0d lane %0d: %0d words fetched", r, l, grants[r][l]);
        end
      end
    end

    $display("scenario %s: %0d checks, %0d windows, %0d saves, %0d host writes (%0d refused),",
             scenario, checks, window_checks, save_checks, host_writes, host_refusals);
    $display("  %0d acquisition reads, %0d memory starts prefetched, %0d filled after start,",
             acq_reads, prefetched_starts, slow_starts);
    $display("  %0d jobs at 8 chips per clock", max_rate_jobs);
    $display("  %0d jobs retired with no next context, %0d idle clocks checked", retires_alone,
             idle_checks);
    $display("  windows with a primary start %0d, secondary start %0d, CL start %0d, restart %0d",
             seen_primary_starts, seen_secondary_starts, seen_cl_starts, seen_restarts);
    if (errors != 0 || checks == 0) begin
      $fatal(1, "TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
