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

  // ---------------------------------------------------------------------------
  // Next context capture from the restore stream
  // ---------------------------------------------------------------------------
  sn_ctx_beat_t                   beat;
  logic         [ CFG_BEAT_W-1:0] cfg_beat_q;
  logic         [LANE_BEAT_W-1:0] lane_beat_q;
  logic         [   CS_CFG_W-1:0] next_words_q;
  logic         [   CS_CTX_W-1:0] next_state_q;
  logic                           next_loaded_q;
  logic                           start;
  logic                           arm;

  assign beat = lane_req_i.restore;

  // Beats are counted in stream order, so the beat index goes unused
  logic [3:0] unused_index;

  assign unused_index = beat.index;
  assign start        = lane_req_i.start;
  assign arm          = beat.valid && (beat.kind == BEAT_CMD);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_beat_q    <= '0;
      lane_beat_q   <= '0;
      next_loaded_q <= 1'b0;
    end else begin
      if (beat.valid && (beat.kind == BEAT_CFG)) begin
        cfg_beat_q <= cfg_beat_q + CFG_BEAT_W'(1);
      end
      if (beat.valid && (beat.kind == BEAT_LANE)) begin
        lane_beat_q <= (32'(lane_beat_q) == LANE_CTX_BEATS - 1) ? '0 :
            lane_beat_q + LANE_BEAT_W'(1);
      end
      if (arm) begin
        cfg_beat_q    <= '0;
        lane_beat_q   <= '0;
        next_loaded_q <= 1'b1;
      end else if (start) begin
        next_loaded_q <= 1'b0;
      end
    end
  end

  // Context payload needs no reset, next_loaded_q qualifies it. Each beat has
  // its own enable, so no beat is shifted into place.
  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < CS_CFG_W / CTX_BEAT_W; b++) begin
      if (beat.valid && (beat.kind == BEAT_CFG) &&
          (32'(cfg_beat_q) == CS_CFG_FIRST_BEAT + b)) begin
        next_words_q[CTX_BEAT_W*b+:CTX_BEAT_W] <= beat.data;
      end
    end
    for (int unsigned b = 0; b < CS_CTX_BEATS; b++) begin
      if (beat.valid && (beat.kind == BEAT_LANE) &&
          (32'(lane_beat_q) == CS_CTX_FIRST_BEAT + b)) begin
        next_state_q[CTX_BEAT_W*b+:CTX_BEAT_W] <= beat.data;
      end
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
    if (start && next_loaded_q) begin
      active_words_q <= next_words_q;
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

  for (genvar g = 0; g < 2; g++) begin : g_restored_chip
    assign restored_chip[g] = restored[g].started ? restored[g].chip : '0;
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
        if (restored[g].started) begin
          load_record[g].slot      = restored[g].slot;
          load_record[g].sec_index = lane_req_i.sec_load ? lane_req_i.sec_index[g] :
              restored[g].sec_index;
          load_record[g].chip      = restored[g].chip;
          load_record[g].reg_a     = restored[g].reg_a;
          load_record[g].reg_b     = restored[g].reg_b;
        end else begin
          load_record[g].reg_a = next_cfg.gen[g].start_a;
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
        .load_i           (start),
        .load_record_i    (load_record[g]),
        .sec_hold_i       (sec_hold_q),
        .next_period_i    (next_cfg.gen[g].period),
        .next_restart_a_i (next_cfg.gen[g].restart_a),
        .next_restart_b_i (next_cfg.gen[g].restart_b),
        .steps_i          (steps[g]),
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
  logic ready_stage_q;
  logic ready_q;

  assign fill_ok = active_valid_q && !start && (filled_q || (&memory_ok));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q      <= 1'b0;
      ready_stage_q <= 1'b0;
      ready_q       <= 1'b0;
    end else begin
      filled_q      <= fill_ok;
      ready_stage_q <= fill_ok;
      ready_q       <= ready_stage_q && !start;
    end
  end

  // ---------------------------------------------------------------------------
  // Saved state of the retiring context
  // ---------------------------------------------------------------------------
  logic [CS_CTX_W-1:0] save_q;
  logic                save_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      save_q       <= '0;
      save_valid_q <= 1'b0;
    end else if (start) begin
      for (int g = 0; g < CS_GENS; g++) begin
        save_q[CS_RECORD_W*g+:CS_RECORD_W] <= record[g];
      end
      save_q[1]    <= active_cfg.interleave && slot_q;
      save_valid_q <= active_valid_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Windows, with the CM/CL pair spread over combined chips
  // ---------------------------------------------------------------------------
  logic slot_near_q;
  logic slot_window_q;
  logic interleave_near_q;
  logic interleave_window_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_near_q         <= 1'b0;
      slot_window_q       <= 1'b0;
      interleave_near_q   <= 1'b0;
      interleave_window_q <= 1'b0;
    end else begin
      slot_near_q         <= slot_q;
      slot_window_q       <= slot_near_q;
      interleave_near_q   <= active_cfg.interleave;
      interleave_window_q <= interleave_near_q;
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
    if (interleave_window_q) begin
      for (int g = 0; g < 2; g++) begin
        for (int i = 0; i < CS_WINDOW; i++) begin
          // Generator 0 owns even combined chips, generator 1 odd ones
          if (!(1'(i) ^ slot_window_q ^ 1'(g))) begin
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
  `SN_STATIC_ASSERT(TwoBeatsOfState, CS_CTX_W == CS_RECORD_W * CS_GENS)
  `SN_STATIC_ASSERT(StateThenTwoStages, CS_ADVANCE_LATENCY == 3)

endmodule
