// =============================================================================
// sn_cs_engine.sv : per-lane code engine with four generators
// =============================================================================
`include "sn_assert.svh"

module sn_cs_engine
  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_cs_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  sn_cs_lane_req_t        lane_req_i,
    output sn_cs_lane_rsp_t        lane_rsp_o,
    output sn_cs_fetch_req_t [1:0] fetch_req_o,
    input  sn_cs_fetch_rsp_t [1:0] fetch_rsp_i
);

  localparam int unsigned CFG_BEAT_W  = $clog2(CHAN_CFG_BEATS);
  localparam int unsigned LANE_BEAT_W = $clog2(LANE_CTX_BEATS);
  localparam int unsigned FILL_WORDS  = 3;
  localparam int unsigned PART_W      = 64;
  localparam int unsigned BEAT_PARTS  = CTX_BEAT_W / PART_W;
  localparam int unsigned CFG_PARTS   = CS_CFG_W / PART_W;
  localparam int unsigned STATE_PARTS = CS_CTX_W / PART_W;
  localparam int unsigned STEP_COPIES = 5;
  localparam int unsigned SAVE_PARTS  = CS_RECORD_W / 32;
  localparam int unsigned SAVE_PART_W = CS_RECORD_W / SAVE_PARTS;

  // ---------------------------------------------------------------------------
  // Next context capture from the restore stream
  // ---------------------------------------------------------------------------
  sn_ctx_beat_t                                    beat;
  logic         [ BEAT_PARTS-1:0][ CFG_BEAT_W-1:0] cfg_beat_q;
  logic         [ BEAT_PARTS-1:0][LANE_BEAT_W-1:0] lane_beat_q;
  logic         [ CFG_BEAT_W-1:0]                  cfg_beat_d;
  logic         [LANE_BEAT_W-1:0]                  lane_beat_d;
  logic         [   CS_CFG_W-1:0]                  next_words_q;
  logic         [   CS_CTX_W-1:0]                  next_state_q;
  logic                                            next_loaded_d;
  logic                                            next_loaded_q;
  logic                                            start;
  logic                                            arm;
  logic                                            cfg_beat;
  logic                                            lane_beat;

  assign beat = lane_req_i.restore;

  // Beats are counted in stream order, so the beat index goes unused
  logic [3:0] unused_index;

  assign unused_index = beat.index;
  assign start        = lane_req_i.start;
  assign arm          = beat.valid && (beat.kind == BEAT_CMD);
  assign cfg_beat     = beat.valid && (beat.kind == BEAT_CFG);
  assign lane_beat    = beat.valid && (beat.kind == BEAT_LANE);

  always_comb begin
    cfg_beat_d    = cfg_beat_q[0];
    lane_beat_d   = lane_beat_q[0];
    next_loaded_d = next_loaded_q;
    if (cfg_beat) begin
      cfg_beat_d = cfg_beat_q[0] + CFG_BEAT_W'(1);
    end
    if (lane_beat) begin
      lane_beat_d = (32'(lane_beat_q[0]) == LANE_CTX_BEATS - 1) ? '0 :
          lane_beat_q[0] + LANE_BEAT_W'(1);
    end
    if (arm) begin
      cfg_beat_d    = '0;
      lane_beat_d   = '0;
      next_loaded_d = 1'b1;
    end else if (start) begin
      next_loaded_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_loaded_q <= 1'b0;
    end else begin
      next_loaded_q <= next_loaded_d;
    end
  end

  // A beat writes 256 flops, so each 64-bit part of it takes its write enable
  // from its own copy of the beat counters. The keep attribute stops synthesis
  // from merging the copies and the enables.
  for (genvar c = 0; c < BEAT_PARTS; c++) begin : g_beat_copy
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cfg_beat_q[c]  <= '0;
        lane_beat_q[c] <= '0;
      end else begin
        cfg_beat_q[c]  <= cfg_beat_d;
        lane_beat_q[c] <= lane_beat_d;
      end
    end
  end

  (* keep *) logic [  CFG_PARTS-1:0] cfg_write;
  (* keep *) logic [STATE_PARTS-1:0] state_write;

  for (genvar p = 0; p < CFG_PARTS; p++) begin : g_cfg_write
    assign cfg_write[p] = cfg_beat &&
        (32'(cfg_beat_q[p%BEAT_PARTS]) == CS_CFG_FIRST_BEAT + p / BEAT_PARTS);
  end

  for (genvar p = 0; p < STATE_PARTS; p++) begin : g_state_write
    assign state_write[p] = lane_beat &&
        (32'(lane_beat_q[p%BEAT_PARTS]) == CS_CTX_FIRST_BEAT + p / BEAT_PARTS);
  end

  // Context payload needs no reset, next_loaded_q qualifies it
  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < CFG_PARTS; p++) begin
      if (cfg_write[p]) begin
        next_words_q[PART_W*p+:PART_W] <= beat.data[PART_W*(p%BEAT_PARTS)+:PART_W];
      end
    end
    for (int unsigned p = 0; p < STATE_PARTS; p++) begin
      if (state_write[p]) begin
        next_state_q[PART_W*p+:PART_W] <= beat.data[PART_W*(p%BEAT_PARTS)+:PART_W];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Start copies
  // ---------------------------------------------------------------------------
  // The generators load in the start clock, so the start bit is not registered.
  // Each group of flops takes it through its own gate with a kept flop copy,
  // of next_loaded_q for the configuration words and otherwise of a flag set
  // in the first clock after reset, when every register it gates still holds
  // its reset value.
  logic [CFG_PARTS-1:0]                 loaded_copy_q;
  logic [  CS_GENS-1:0][           1:0] load_awake_q;
  logic [  CS_GENS-1:0][SAVE_PARTS-1:0] save_awake_q;

  (* keep *) logic [CFG_PARTS-1:0]                 word_take;
  (* keep *) logic [  CS_GENS-1:0][           1:0] gen_load;
  (* keep *) logic [  CS_GENS-1:0][SAVE_PARTS-1:0] record_take;

  for (genvar p = 0; p < CFG_PARTS; p++) begin : g_loaded_copy
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        loaded_copy_q[p] <= 1'b0;
      end else begin
        loaded_copy_q[p] <= next_loaded_d;
      end
    end

    assign word_take[p] = start && loaded_copy_q[p];
  end

  // One flop per block, because synthesis merges equal bits of one flop block
  for (genvar g = 0; g < CS_GENS; g++) begin : g_awake
    for (genvar c = 0; c < 2; c++) begin : g_load
      (* keep *)
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          load_awake_q[g][c] <= 1'b0;
        end else begin
          load_awake_q[g][c] <= 1'b1;
        end
      end

      assign gen_load[g][c] = start && load_awake_q[g][c];
    end

    for (genvar p = 0; p < SAVE_PARTS; p++) begin : g_save
      (* keep *)
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          save_awake_q[g][p] <= 1'b0;
        end else begin
          save_awake_q[g][p] <= 1'b1;
        end
      end

      assign record_take[g][p] = start && save_awake_q[g][p];
    end
  end

  // ---------------------------------------------------------------------------
  // Active configuration
  // ---------------------------------------------------------------------------
  logic       [CS_CFG_W-1:0] active_words_q;
  logic                      active_valid_q;
  sn_cs_cfg_t                active_cfg;
  sn_cs_cfg_t                next_cfg;

  // Secondary chips of the active context held by the lane
  logic sec_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_valid_q <= 1'b0;
      sec_hold_q     <= 1'b0;
    end else if (start) begin
      active_valid_q <= next_loaded_q;
      sec_hold_q     <= lane_req_i.sec_hold;
    end
  end

  // A start without a restored context only retires the active one. Its words
  // stay, and the cleared valid turns every generator off.
  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < CFG_PARTS; p++) begin
      if (word_take[p]) begin
        active_words_q[PART_W*p+:PART_W] <= next_words_q[PART_W*p+:PART_W];
      end
    end
  end

  always_comb begin
    active_cfg = sn_cs_decode(active_words_q);
    if (!active_valid_q) begin
      active_cfg.interleave = 1'b0;
      for (int g = 0; g < CS_GENS; g++) begin
        active_cfg.gen[g].mode = CS_MODE_OFF;
      end
    end
  end

  assign next_cfg = sn_cs_decode(next_words_q);

  // ---------------------------------------------------------------------------
  // Restored records, a cleared started bit means the code start
  // ---------------------------------------------------------------------------
  sn_cs_record_t [CS_GENS-1:0] load_record;
  sn_cs_record_t [CS_GENS-1:0] restored;
  logic          [CS_GENS-1:0] unused_reserved;

  assign restored = next_state_q;

  // Position of the next context for the fetch buffers, valid from its last
  // beat on
  logic [1:0][CS_CHIP_W-1:0] restored_chip;

  // Register A of each load record takes the restored started bit, and the
  // other fields and the fetch buffers take a copy of it. The copies are reset,
  // so that synthesis cannot merge them with the restored state.
  logic [CS_GENS-1:0] restored_started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restored_started_q <= '0;
    end else begin
      for (int unsigned g = 0; g < CS_GENS; g++) begin
        if (state_write[CS_RECORD_W*g/PART_W]) begin
          restored_started_q[g] <= beat.data[(CS_RECORD_W*g)%CTX_BEAT_W];
        end
      end
    end
  end

  for (genvar g = 0; g < 2; g++) begin : g_restored_chip
    assign restored_chip[g] = restored_started_q[g] ? restored[g].chip : '0;
  end

  // Reserved record bits are ignored on restore
  for (genvar g = 0; g < CS_GENS; g++) begin : g_reserved
    assign unused_reserved[g] = ^{
      restored[g].reserved_b,
      restored[g].reserved_a,
      restored[g].reserved_chip,
      restored[g].reserved_sec,
      restored[g].reserved_flags
    };
  end

  always_comb begin
    for (int g = 0; g < CS_GENS; g++) begin
      load_record[g] = '0;
      if (next_loaded_q && (next_cfg.gen[g].mode != CS_MODE_OFF)) begin
        load_record[g].started = 1'b1;
        if (restored_started_q[g]) begin
          load_record[g].slot      = restored[g].slot;
          load_record[g].sec_index = lane_req_i.sec_load ? lane_req_i.sec_index[g] :
              restored[g].sec_index;
          load_record[g].chip      = restored[g].chip;
        end
        if (restored[g].started) begin
          load_record[g].reg_a     = restored[g].reg_a;
        end else begin
          load_record[g].reg_a = next_cfg.gen[g].start_a;
        end
        if (restored_started_q[g]) begin
          load_record[g].reg_b     = restored[g].reg_b;
        end else begin
          load_record[g].reg_b = next_cfg.gen[g].start_b;
        end
        if (next_cfg.gen[g].mode != CS_MODE_LFSR) begin
          load_record[g].reg_a = '0;
          load_record[g].reg_b = '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Steps per generator, halved for the CM/CL pair
  // ---------------------------------------------------------------------------
  logic [CS_ADVANCE_W-1:0]                   advance;
  logic                                      slot_d;
  logic                                      slot_q;
  logic [     CS_GENS-1:0][CS_ADVANCE_W-1:0] steps;

  assign advance = lane_req_i.advance;

  always_comb begin
    slot_d = slot_q;
    for (int g = 0; g < CS_GENS; g++) begin
      steps[g] = advance;
    end
    if (active_cfg.interleave) begin
      steps[0] = (advance + CS_ADVANCE_W'(!slot_q)) >> 1;
      steps[1] = (advance + CS_ADVANCE_W'(slot_q)) >> 1;
      slot_d   = slot_q ^ advance[0];
    end
    if (start) begin
      slot_d = next_loaded_q && next_cfg.interleave && load_record[0].slot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= 1'b0;
    end else begin
      slot_q <= slot_d;
    end
  end

  // Each generator reads the steps of its position and of each half of each
  // register chain from its own copy, gated by its own flop copy of ready, so
  // no step bit drives more than about 100 selects. The advance is 0 while
  // ready is low, so the gate changes no step.
  logic                                                        ready_stage_q;
  logic                                                        ready_d;
  logic                                                        ready_q;
  logic [CS_GENS-1:0][STEP_COPIES-1:0]                         ready_copy_q;

  (* keep *) logic [CS_GENS-1:0][STEP_COPIES-1:0][CS_ADVANCE_W-1:0] gen_steps;

  assign ready_d = ready_stage_q && !start;

  for (genvar g = 0; g < CS_GENS; g++) begin : g_step_copy
    for (genvar c = 0; c < STEP_COPIES; c++) begin : g_copy
      (* keep *)
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          ready_copy_q[g][c] <= 1'b0;
        end else begin
          ready_copy_q[g][c] <= ready_d;
        end
      end

      assign gen_steps[g][c] = ready_copy_q[g][c] ? steps[g] : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Memory-code word buffers, data code SRAM for generator 0 and pilot for 1
  // ---------------------------------------------------------------------------
  logic [1:0][CS_WORD_W-1:0] word_current;
  logic [1:0][CS_WORD_W-1:0] word_next;
  logic [1:0][          2:0] words;
  logic [1:0]                pop;
  logic [1:0]                memory_ok;
  logic                      filled_q;

  for (genvar m = 0; m < 2; m++) begin : g_fetch
    sn_cs_fetch u_fetch (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .active_cfg_i  (active_cfg.gen[m]),
        .next_cfg_i    (next_cfg.gen[m]),
        .next_chip_i   (restored_chip[m]),
        .arm_i         (arm),
        .start_i       (start),
        .pop_i         (pop[m]),
        .fetch_req_o   (fetch_req_o[m]),
        .fetch_rsp_i   (fetch_rsp_i[m]),
        .word_current_o(word_current[m]),
        .word_next_o   (word_next[m]),
        .words_o       (words[m])
    );

    assign memory_ok[m] = (active_cfg.gen[m].mode != CS_MODE_MEMORY) ||
        (words[m] >= 3'(FILL_WORDS));
  end

  // ---------------------------------------------------------------------------
  // Generators
  // ---------------------------------------------------------------------------
  sn_cs_record_t [CS_GENS-1:0]                record;
  logic          [CS_GENS-1:0][CS_WINDOW-1:0] own_chip;
  logic          [CS_GENS-1:0][CS_WINDOW-1:0] own_primary_start;
  logic          [CS_GENS-1:0][CS_WINDOW-1:0] own_secondary_start;

  for (genvar g = 0; g < CS_GENS; g++) begin : g_gen
    logic                 gen_pop;
    logic [CS_WORD_W-1:0] gen_word_current;
    logic [CS_WORD_W-1:0] gen_word_next;
    logic [          2:0] gen_words;

    if (g < 2) begin : g_memory_words
      assign gen_word_current = word_current[g];
      assign gen_word_next    = word_next[g];
      assign gen_words        = words[g];
      assign pop[g]           = gen_pop;
    end else begin : g_no_words
      logic unused_pop;

      assign gen_word_current = '0;
      assign gen_word_next    = '0;
      assign gen_words        = '0;
      assign unused_pop       = gen_pop;
    end

    sn_cs_generator #(
        .MEMORY(g < 2)
    ) u_generator (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .cfg_i            (active_cfg.gen[g]),
        .load_i           (gen_load[g][0]),
        .load_registers_i (gen_load[g][1]),
        .load_record_i    (load_record[g]),
        .sec_hold_i       (sec_hold_q),
        .next_period_i    (next_cfg.gen[g].period),
        .next_restart_a_i (next_cfg.gen[g].restart_a),
        .next_restart_b_i (next_cfg.gen[g].restart_b),
        .steps_i          (gen_steps[g][0]),
        .steps_a_i        (gen_steps[g][2:1]),
        .steps_b_i        (gen_steps[g][4:3]),
        .word_current_i   (gen_word_current),
        .word_next_i      (gen_word_next),
        .words_i          (gen_words),
        .words_checked_i  (filled_q),
        .pop_o            (gen_pop),
        .record_o         (record[g]),
        .chip_o           (own_chip[g]),
        .primary_start_o  (own_primary_start[g]),
        .secondary_start_o(own_secondary_start[g])
    );
  end

  // ---------------------------------------------------------------------------
  // Fill and ready
  // ---------------------------------------------------------------------------
  logic fill_ok;

  assign fill_ok = active_valid_q && !start && (filled_q || (&memory_ok));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q      <= 1'b0;
      ready_stage_q <= 1'b0;
      ready_q       <= 1'b0;
    end else begin
      filled_q      <= fill_ok;
      ready_stage_q <= fill_ok;
      ready_q       <= ready_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Saved state of the retiring context
  // ---------------------------------------------------------------------------
  logic          [CS_CTX_W-1:0] save_q;
  logic                         save_valid_q;
  sn_cs_record_t [ CS_GENS-1:0] saved;

  // Only the fields of a record are taken, so its reserved bits need no flops
  always_comb begin
    saved = '0;
    for (int g = 0; g < CS_GENS; g++) begin
      saved[g].started   = record[g].started;
      saved[g].sec_index = record[g].sec_index;
      saved[g].chip      = record[g].chip;
      saved[g].reg_a     = record[g].reg_a;
      saved[g].reg_b     = record[g].reg_b;
    end
    saved[0].slot = active_cfg.interleave && slot_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      save_q       <= '0;
      save_valid_q <= 1'b0;
    end else begin
      for (int g = 0; g < CS_GENS; g++) begin
        for (int p = 0; p < SAVE_PARTS; p++) begin
          if (record_take[g][p]) begin
            save_q[CS_RECORD_W*g+SAVE_PART_W*p+:SAVE_PART_W] <=
                saved[g][SAVE_PART_W*p+:SAVE_PART_W];
          end
        end
      end
      if (start) begin
        save_valid_q <= active_valid_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Windows, with the CM/CL pair spread over combined chips
  // ---------------------------------------------------------------------------
  logic       slot_near_q;
  logic       interleave_near_q;
  logic [1:0] slot_window_q;
  logic [1:0] interleave_window_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_near_q       <= 1'b0;
      interleave_near_q <= 1'b0;
    end else begin
      slot_near_q       <= slot_q;
      interleave_near_q <= active_cfg.interleave;
    end
  end

  // One copy per generator of the pair, each selecting 64 window bits
  for (genvar g = 0; g < 2; g++) begin : g_window_copy
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_window_q[g]       <= 1'b0;
        interleave_window_q[g] <= 1'b0;
      end else begin
        slot_window_q[g]       <= slot_near_q;
        interleave_window_q[g] <= interleave_near_q;
      end
    end
  end

  always_comb begin
    lane_rsp_o             = '0;
    lane_rsp_o.ready       = ready_q;
    lane_rsp_o.next_loaded = next_loaded_q;
    lane_rsp_o.save_valid  = save_valid_q;
    lane_rsp_o.save        = save_q;
    for (int g = 0; g < CS_GENS; g++) begin
      lane_rsp_o.enabled[g]                = active_cfg.gen[g].mode != CS_MODE_OFF;
      lane_rsp_o.window[g].chip            = own_chip[g];
      lane_rsp_o.window[g].primary_start   = own_primary_start[g];
      lane_rsp_o.window[g].secondary_start = own_secondary_start[g];
    end
    for (int g = 0; g < 2; g++) begin
      if (interleave_window_q[g]) begin
        for (int i = 0; i < CS_WINDOW; i++) begin
          // Generator 0 owns even combined chips, generator 1 odd ones
          if (!(1'(i) ^ slot_window_q[g] ^ 1'(g))) begin
            lane_rsp_o.window[g].chip[i]            = own_chip[g][i>>1];
            lane_rsp_o.window[g].primary_start[i]   = own_primary_start[g][i>>1];
            lane_rsp_o.window[g].secondary_start[i] = own_secondary_start[g][i>>1];
            lane_rsp_o.window[g].zero[i]            = 1'b0;
          end else begin
            lane_rsp_o.window[g].chip[i]            = 1'b0;
            lane_rsp_o.window[g].primary_start[i]   = 1'b0;
            lane_rsp_o.window[g].secondary_start[i] = 1'b0;
            lane_rsp_o.window[g].zero[i]            = 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT_KNOWN(AdvanceKnown, lane_req_i.advance)
  `SN_ASSERT_KNOWN(StartKnown, lane_req_i.start)
  `SN_ASSERT_KNOWN(BeatKnown, lane_req_i.restore.valid)
  `SN_ASSERT(AdvanceInRange, 32'(advance) <= CS_MAX_ADVANCE)
  `SN_ASSERT(AdvanceOnlyWhenReady, !ready_q |-> (advance == '0))
  `SN_ASSERT(NoAdvanceAtStart, start |-> (advance == '0))
  `SN_ASSERT(NoWindowWhenIdle, !active_valid_q |-> !ready_q && (lane_rsp_o.enabled == '0))
  `SN_COVER(RetireWithoutNext, start && !next_loaded_q && active_valid_q)
  `SN_ASSERT(OneNextContext, beat.valid |-> !next_loaded_q || start)
  `SN_ASSERT(ReadyStays, ready_q && !start |=> ready_q)
  `SN_ASSERT(RestoreOrder, beat.valid && (beat.kind == BEAT_CMD) |-> beat.last)
  `SN_ASSERT(CfgBeatsBeforeLane, beat.valid && (beat.kind == BEAT_LANE) |-> (cfg_beat_q == '0))
  `SN_COVER(StartWhilePrefetched, start && (&memory_ok))
  `SN_ASSERT(LoadedCopies, loaded_copy_q == {CFG_PARTS{next_loaded_q}})
  `SN_ASSERT(StartedCopies, next_loaded_q |->
             (restored_started_q == {restored[3].started, restored[2].started,
                                     restored[1].started, restored[0].started}))
  `SN_ASSERT(ReadyCopies, ready_copy_q == {(CS_GENS * STEP_COPIES) {ready_q}})
  `SN_ASSERT(BeatCopies, (cfg_beat_q == {BEAT_PARTS{cfg_beat_q[0]}}) &&
             (lane_beat_q == {BEAT_PARTS{lane_beat_q[0]}}))
  `SN_ASSERT(StartAsleepIdle, start && !(&{load_awake_q, save_awake_q}) |->
             !next_loaded_q && !active_valid_q && (save_q == '0))
  `SN_STATIC_ASSERT(TwoBeatsOfState, CS_CTX_W == CS_RECORD_W * CS_GENS)
  `SN_STATIC_ASSERT(StateThenTwoStages, CS_ADVANCE_LATENCY == 3)

endmodule
