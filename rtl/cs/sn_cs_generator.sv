// =============================================================================
// sn_cs_generator.sv : one code generator with its window pipeline
// =============================================================================
`include "sn_assert.svh"

// Kept as a module in synthesis, so that the mapper cannot fold the engine's
// gated copies of the steps back into the chain selects of every generator
(* keep_hierarchy *)
module sn_cs_generator
  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_cs_pkg::*;
#(
    parameter bit MEMORY = 1'b0
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  sn_cs_gen_cfg_t                                      cfg_i,
    input  logic                                                load_i,
    input  logic                                                load_registers_i,
    input  sn_cs_record_t                                       load_record_i,
    input  logic                                                sec_hold_i,
    input  logic           [   CS_CHIP_W-1:0]                   next_period_i,
    input  logic           [   CS_CHIP_W-1:0]                   next_restart_a_i,
    input  logic           [   CS_CHIP_W-1:0]                   next_restart_b_i,
    input  logic           [CS_ADVANCE_W-1:0]                   steps_i,
    input  logic           [             1:0][CS_ADVANCE_W-1:0] steps_a_i,
    input  logic           [             1:0][CS_ADVANCE_W-1:0] steps_b_i,
    input  logic           [   CS_WORD_W-1:0]                   word_current_i,
    input  logic           [   CS_WORD_W-1:0]                   word_next_i,
    input  logic           [             2:0]                   words_i,
    input  logic                                                words_checked_i,
    output logic                                                pop_o,
    output sn_cs_record_t                                       record_o,
    output logic           [   CS_WINDOW-1:0]                   chip_o,
    output logic           [   CS_WINDOW-1:0]                   primary_start_o,
    output logic           [   CS_WINDOW-1:0]                   secondary_start_o
);

  localparam int unsigned POS_W    = CS_OFFSET_W + 1;
  localparam int unsigned WINDOW_W = $clog2(CS_WINDOW);
  localparam int unsigned NEAR_W   = WINDOW_W + 1;

  // The started and slot bits of a record are resolved by the engine, and the
  // memory base by the fetch buffers
  sn_cs_record_t          unused_record;
  logic [CODE_ADDR_W-1:0] unused_base;

  assign unused_record = load_record_i;
  assign unused_base   = cfg_i.base;

  logic is_lfsr;
  logic is_memory;

  assign is_lfsr   = (cfg_i.mode == CS_MODE_LFSR);
  assign is_memory = MEMORY && (cfg_i.mode == CS_MODE_MEMORY);

  // ---------------------------------------------------------------------------
  // Generator state
  // ---------------------------------------------------------------------------
  logic [CS_CHIP_W-1:0] chip_d;
  logic [CS_CHIP_W-1:0] chip_q;
  logic [ CS_SEC_W-1:0] sec_index_d;
  logic [ CS_SEC_W-1:0] sec_index_q;
  logic [CS_LFSR_W-1:0] reg_a_d;
  logic [CS_LFSR_W-1:0] reg_a_q;
  logic [CS_LFSR_W-1:0] reg_b_d;
  logic [CS_LFSR_W-1:0] reg_b_q;

  // ---------------------------------------------------------------------------
  // Distances to the wrap and to each register's restart
  // ---------------------------------------------------------------------------
  // Only a distance of 1 to 31 chips can mark a window chip in this clock or
  // the next. Whether a distance is that short is decided a clock ahead from
  // the full subtraction and registered, and its value is then the difference
  // of the low bits, so the events reach the chains early in the clock. At a
  // load the next context's position and lengths enter the subtractions.
  localparam int unsigned HIGH_W = CS_CHIP_W - NEAR_W - 1;

  logic [   HIGH_W:0]   load_high_next;
  logic [   HIGH_W:0]   chip_high_next;
  logic                 near_wrap_load;
  logic                 near_a_load;
  logic                 near_b_load;
  logic                 near_wrap_run;
  logic                 near_a_run;
  logic                 near_b_run;
  logic                 near_wrap_q;
  logic                 near_a_q;
  logic                 near_b_q;
  logic [ NEAR_W-1:0]   low_wrap;
  logic [ NEAR_W-1:0]   low_a;
  logic [ NEAR_W-1:0]   low_b;

  // A distance below 64 has equal high parts of end and base, or a high part
  // of the end one above that of the base with a borrow from the low part
  function automatic logic near_after(input logic [CS_CHIP_W-1:0] end_chip,
                                      input logic [CS_CHIP_W-1:0] base,
                                      input logic [HIGH_W:0] base_high_plus,
                                      input logic [CS_ADVANCE_W-1:0] count);
    logic [NEAR_W+1:0] low;
    logic              short;
    logic [NEAR_W+2:0] rest;
    low   = {1'b0, end_chip[NEAR_W:0]} - {1'b0, base[NEAR_W:0]};
    short = low[NEAR_W+1] ? ({1'b0, end_chip[CS_CHIP_W-1:NEAR_W+1]} == base_high_plus) :
        (end_chip[CS_CHIP_W-1:NEAR_W+1] == base[CS_CHIP_W-1:NEAR_W+1]);
    rest  = {2'b0, low[NEAR_W:0]} - (NEAR_W + 3)'(count);
    return short && (rest[NEAR_W+2:NEAR_W] == '0) && (rest[NEAR_W-1:0] != '0);
  endfunction

  // The load and the running context each get their own subtractions, and the
  // start only selects between the two flags at the flop. The start is an input
  // with several thousand loads, so it must not enter the arithmetic.
  assign load_high_next = {1'b0, load_record_i.chip[CS_CHIP_W-1:NEAR_W+1]} + (HIGH_W + 1)'(1);
  assign chip_high_next = {1'b0, chip_q[CS_CHIP_W-1:NEAR_W+1]} + (HIGH_W + 1)'(1);

  assign low_wrap  = cfg_i.period[NEAR_W-1:0] - chip_q[NEAR_W-1:0];
  assign low_a     = cfg_i.restart_a[NEAR_W-1:0] - chip_q[NEAR_W-1:0];
  assign low_b     = cfg_i.restart_b[NEAR_W-1:0] - chip_q[NEAR_W-1:0];

  // ---------------------------------------------------------------------------
  // Events of the window
  // ---------------------------------------------------------------------------
  // A wrap and each register's restart fall at most once in any 16 chips, and
  // a register also restarts at the wrap.
  logic [CS_WINDOW-1:0] wrap_at;
  logic [CS_WINDOW-1:1] restart_a_at;
  logic [CS_WINDOW-1:1] restart_b_at;
  logic [CS_WINDOW-1:0] wrapped;

  always_comb begin
    wrap_at[0] = 1'b0;
    wrapped[0] = 1'b0;
    for (int k = 1; k < CS_WINDOW; k++) begin
      wrap_at[k] = near_wrap_q && (low_wrap == NEAR_W'(k));
      wrapped[k] = near_wrap_q && (low_wrap <= NEAR_W'(k));
    end
    for (int k = 1; k < CS_WINDOW; k++) begin
      restart_a_at[k] = wrap_at[k] || (near_a_q && (low_a == NEAR_W'(k)));
      restart_b_at[k] = wrap_at[k] || (near_b_q && (low_b == NEAR_W'(k)));
    end
  end

  // ---------------------------------------------------------------------------
  // Near chain, chips 0..7 and the register states after 0..8 steps
  // ---------------------------------------------------------------------------
  logic [CS_BLOCK:0][CS_LFSR_W-1:0] near_a;
  logic [CS_BLOCK:0][CS_LFSR_W-1:0] near_b;
  logic [ CS_BLOCK-1:0]             near_primary;

  sn_cs_block u_near (
      .taps_a_i   (cfg_i.taps_a),
      .taps_b_i   (cfg_i.taps_b),
      .start_a_i  (cfg_i.start_a),
      .start_b_i  (cfg_i.start_b),
      .reg_a_i    (reg_a_q),
      .reg_b_i    (reg_b_q),
      .restart_a_i(restart_a_at[CS_BLOCK:1]),
      .restart_b_i(restart_b_at[CS_BLOCK:1]),
      .reg_a_o    (near_a),
      .reg_b_o    (near_b),
      .primary_o  (near_primary)
  );

  // ---------------------------------------------------------------------------
  // State after the requested steps
  // ---------------------------------------------------------------------------
  logic [    CS_SEC_W-1:0] sec_index_next;
  logic [CS_ADVANCE_W-1:0] wrap_beyond;
  logic                    wrap_reached;

  // Step counts of 0 to 8 select a chain state through a tree of two-way
  // selects, as bit 3 is only set for a count of 8
  function automatic logic [CS_LFSR_W-1:0] after_steps(
      input logic [CS_BLOCK:0][CS_LFSR_W-1:0] states, input logic [CS_ADVANCE_W-1:0] count);
    logic [3:0][CS_LFSR_W-1:0] pairs;
    logic [1:0][CS_LFSR_W-1:0] quads;
    logic      [CS_LFSR_W-1:0] octet;
    for (int i = 0; i < 4; i++) begin
      pairs[i] = count[0] ? states[2*i+1] : states[2*i];
    end
    for (int i = 0; i < 2; i++) begin
      quads[i] = count[1] ? pairs[2*i+1] : pairs[2*i];
    end
    octet = count[2] ? quads[1] : quads[0];
    return count[3] ? states[CS_BLOCK] : octet;
  endfunction

  // The low and high halves of a register take their state through selects
  // with their own copies of the step count
  localparam logic [CS_LFSR_W-1:0] LOW_HALF = CS_LFSR_W'((1 << (CS_LFSR_W / 2)) - 1);

  function automatic logic [CS_LFSR_W-1:0] after_split(
      input logic [CS_BLOCK:0][CS_LFSR_W-1:0] states,
      input logic [1:0][CS_ADVANCE_W-1:0] counts);
    return (after_steps(states, counts[0]) & LOW_HALF) |
        (after_steps(states, counts[1]) & ~LOW_HALF);
  endfunction

  assign sec_index_next = ((32'(sec_index_q) + 1) >= 32'(cfg_i.sec_length)) ? '0 :
      sec_index_q + CS_SEC_W'(1);
  assign wrap_beyond  = steps_i - CS_ADVANCE_W'(low_wrap);
  assign wrap_reached = near_wrap_q && (low_wrap <= NEAR_W'(steps_i));

  always_comb begin
    chip_d      = chip_q;
    sec_index_d = sec_index_q;
    reg_a_d     = reg_a_q;
    reg_b_d     = reg_b_q;
    if (load_i) begin
      chip_d      = load_record_i.chip;
      sec_index_d = load_record_i.sec_index;
    end else if ((steps_i != '0) && (cfg_i.mode != CS_MODE_OFF)) begin
      if (wrap_reached) begin
        chip_d      = CS_CHIP_W'(wrap_beyond);
        sec_index_d = sec_index_next;
      end else begin
        chip_d = chip_q + CS_CHIP_W'(steps_i);
      end
    end

    // The registers load on their own copy of the load
    if (load_registers_i) begin
      reg_a_d = load_record_i.reg_a;
      reg_b_d = load_record_i.reg_b;
    end else if ((steps_i != '0) && (cfg_i.mode != CS_MODE_OFF)) begin
      reg_a_d = is_lfsr ? after_split(near_a, steps_a_i) : '0;
      reg_b_d = is_lfsr ? after_split(near_b, steps_b_i) : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chip_q      <= '0;
      sec_index_q <= '0;
      reg_a_q     <= '0;
      reg_b_q     <= '0;
    end else begin
      chip_q      <= chip_d;
      sec_index_q <= sec_index_d;
      reg_a_q     <= reg_a_d;
      reg_b_q     <= reg_b_d;
    end
  end

  // Short distances of the next clock, after a wrap counted from the new period
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      near_wrap_q <= 1'b0;
      near_a_q    <= 1'b0;
      near_b_q    <= 1'b0;
    end else begin
      near_wrap_q <= load_i ? near_wrap_load : near_wrap_run;
      near_a_q    <= load_i ? near_a_load : near_a_run;
      near_b_q    <= load_i ? near_b_load : near_b_run;
    end
  end

  // A load comes with no steps
  always_comb begin
    near_wrap_load = near_after(next_period_i, load_record_i.chip, load_high_next, '0);
    near_a_load    = (next_restart_a_i != '0) &&
        near_after(next_restart_a_i, load_record_i.chip, load_high_next, '0);
    near_b_load    = (next_restart_b_i != '0) &&
        near_after(next_restart_b_i, load_record_i.chip, load_high_next, '0);

    near_wrap_run  = near_after(cfg_i.period, chip_q, chip_high_next, steps_i);
    if (wrap_reached) begin
      near_a_run = (cfg_i.restart_a != '0) &&
          near_after(cfg_i.restart_a, '0, (HIGH_W + 1)'(1), wrap_beyond);
      near_b_run = (cfg_i.restart_b != '0) &&
          near_after(cfg_i.restart_b, '0, (HIGH_W + 1)'(1), wrap_beyond);
    end else begin
      near_a_run = (cfg_i.restart_a != '0) &&
          near_after(cfg_i.restart_a, chip_q, chip_high_next, steps_i);
      near_b_run = (cfg_i.restart_b != '0) &&
          near_after(cfg_i.restart_b, chip_q, chip_high_next, steps_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Flags and secondary chips of the whole window
  // ---------------------------------------------------------------------------
  logic                 sec_chip;
  logic                 sec_chip_next;
  logic                 sec_first;
  logic                 sec_first_next;
  logic [CS_WINDOW-1:0] secondary;
  logic [CS_WINDOW-1:0] primary_start;
  logic [CS_WINDOW-1:0] secondary_start;

  assign sec_chip       = cfg_i.sec_bits[sec_index_q] && !sec_hold_i;
  assign sec_chip_next  = cfg_i.sec_bits[sec_index_next] && !sec_hold_i;
  assign sec_first      = (sec_index_q == '0);
  assign sec_first_next = (sec_index_next == '0);

  always_comb begin
    for (int k = 0; k < CS_WINDOW; k++) begin
      secondary[k]       = wrapped[k] ? sec_chip_next : sec_chip;
      primary_start[k]   = (k == 0) ? (chip_q == '0) : wrap_at[k];
      secondary_start[k] = primary_start[k] && (wrapped[k] ? sec_first_next : sec_first);
    end
  end

  always_comb begin
    // A generator that is off loads a zero state and never steps, so its
    // record is zero without gating
    record_o           = '0;
    record_o.started   = (cfg_i.mode != CS_MODE_OFF);
    record_o.sec_index = sec_index_q;
    record_o.chip      = chip_q;
    record_o.reg_a     = reg_a_q;
    record_o.reg_b     = reg_b_q;
  end

  // ---------------------------------------------------------------------------
  // Memory chips of the whole window
  // ---------------------------------------------------------------------------
  logic [  CS_WINDOW-1:0] memory_chip;
  logic [CS_OFFSET_W-1:0] offset;
  logic [      POS_W-1:0] segment;

  assign offset = chip_q[CS_OFFSET_W-1:0];

  if (MEMORY) begin : g_memory
    logic [CS_CHIP_W-CS_OFFSET_W-1:0] last_word;
    logic                             partial;

    assign partial = (cfg_i.period[CS_OFFSET_W-1:0] != '0);
    assign last_word = cfg_i.period[CS_CHIP_W-1:CS_OFFSET_W] - (CS_CHIP_W - CS_OFFSET_W)'(!partial);
    assign segment   = (partial && (chip_q[CS_CHIP_W-1:CS_OFFSET_W] == last_word)) ?
        {1'b0, cfg_i.period[CS_OFFSET_W-1:0]} : POS_W'(CS_WORD_CHIPS);

    // Chips past the segment come from the first 15 chips of the next word
    logic [      CS_WINDOW-1:0] next_head;
    logic [CS_WORD_W-1:CS_WINDOW] unused_next_tail;

    assign next_head        = word_next_i[CS_WINDOW-1:0];
    assign unused_next_tail = word_next_i[CS_WORD_W-1:CS_WINDOW];

    // Each quarter of the window selects its chips with its own copy of the
    // offset, so no offset bit drives the selects of the whole window
    localparam int unsigned QUARTERS = 4;
    localparam int unsigned QUARTER  = CS_WINDOW / QUARTERS;

    logic [QUARTERS-1:0][CS_OFFSET_W-1:0] window_offset_q;
    logic [QUARTERS-1:0][      POS_W-1:0] remaining;

    for (genvar q = 0; q < QUARTERS; q++) begin : g_quarter
      (* keep *)
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          window_offset_q[q] <= '0;
        end else begin
          window_offset_q[q] <= chip_d[CS_OFFSET_W-1:0];
        end
      end

      assign remaining[q] = segment - POS_W'(window_offset_q[q]);
    end

    always_comb begin
      for (int k = 0; k < CS_WINDOW; k++) begin
        logic [CS_OFFSET_W-1:0] position;
        logic [   WINDOW_W-1:0] beyond;
        position       = window_offset_q[k/QUARTER] + CS_OFFSET_W'(k);
        beyond         = WINDOW_W'(k) - WINDOW_W'(remaining[k/QUARTER]);
        memory_chip[k] = (POS_W'(k) < remaining[k/QUARTER]) ? word_current_i[position] :
            next_head[beyond];
      end
    end

    // Leaving the segment moves to the next word, and at the wrap to word 0
    assign pop_o = is_memory && !load_i && ((POS_W'(offset) + POS_W'(steps_i)) >= segment);

    `SN_ASSERT(OffsetCopies, window_offset_q == {QUARTERS{offset}})
  end else begin : g_lfsr_only
    logic [CS_WORD_W-1:0] unused_word_current;
    logic [CS_WORD_W-1:0] unused_word_next;

    assign unused_word_current = word_current_i;
    assign unused_word_next    = word_next_i;
    assign segment             = POS_W'(CS_WORD_CHIPS);
    assign memory_chip         = '0;
    assign pop_o               = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Window stage 1, chips 0..7 and the registers eight chips on
  // ---------------------------------------------------------------------------
  logic [CS_LFSR_W-1:0] far_reg_a_q;
  logic [CS_LFSR_W-1:0] far_reg_b_q;
  logic [ CS_BLOCK-1:0] far_restart_a_q;
  logic [ CS_BLOCK-1:0] far_restart_b_q;
  logic [ CS_BLOCK-1:0] far_secondary_q;
  logic [ CS_BLOCK-1:0] far_memory_q;
  logic [ CS_BLOCK-1:0] near_chip_q;
  logic [CS_WINDOW-1:0] primary_start_q;
  logic [CS_WINDOW-1:0] secondary_start_q;
  logic [ CS_BLOCK-1:0] near_source;
  logic                 enabled_q;

  assign near_source = is_memory ? memory_chip[CS_BLOCK-1:0] : near_primary;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      far_reg_a_q       <= '0;
      far_reg_b_q       <= '0;
      far_restart_a_q   <= '0;
      far_restart_b_q   <= '0;
      far_secondary_q   <= '0;
      far_memory_q      <= '0;
      near_chip_q       <= '0;
      primary_start_q   <= '0;
      secondary_start_q <= '0;
      enabled_q         <= 1'b0;
    end else begin
      far_reg_a_q       <= near_a[CS_BLOCK];
      far_reg_b_q       <= near_b[CS_BLOCK];
      far_restart_a_q   <= {1'b0, restart_a_at[CS_WINDOW-1:CS_BLOCK+1]};
      far_restart_b_q   <= {1'b0, restart_b_at[CS_WINDOW-1:CS_BLOCK+1]};
      far_secondary_q   <= secondary[CS_WINDOW-1:CS_BLOCK];
      far_memory_q      <= memory_chip[CS_WINDOW-1:CS_BLOCK];
      near_chip_q       <= near_source ^ secondary[CS_BLOCK-1:0];
      primary_start_q   <= primary_start;
      secondary_start_q <= secondary_start;
      enabled_q         <= is_lfsr || is_memory;
    end
  end

  // ---------------------------------------------------------------------------
  // Window stage 2, chips 8..15
  // ---------------------------------------------------------------------------
  logic [CS_BLOCK-1:0] far_primary;
  logic [CS_BLOCK-1:0] far_source;

  // Only the chips of the far chain are needed, not its register states
  // verilator lint_off PINCONNECTEMPTY
  sn_cs_block u_far (
      .taps_a_i   (cfg_i.taps_a),
      .taps_b_i   (cfg_i.taps_b),
      .start_a_i  (cfg_i.start_a),
      .start_b_i  (cfg_i.start_b),
      .reg_a_i    (far_reg_a_q),
      .reg_b_i    (far_reg_b_q),
      .restart_a_i(far_restart_a_q),
      .restart_b_i(far_restart_b_q),
      .reg_a_o    (),
      .reg_b_o    (),
      .primary_o  (far_primary)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign far_source = is_memory ? far_memory_q : far_primary;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chip_o            <= '0;
      primary_start_o   <= '0;
      secondary_start_o <= '0;
    end else if (!enabled_q) begin
      chip_o            <= '0;
      primary_start_o   <= '0;
      secondary_start_o <= '0;
    end else begin
      chip_o            <= {far_source ^ far_secondary_q, near_chip_q};
      primary_start_o   <= primary_start_q;
      secondary_start_o <= secondary_start_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic running;
  logic words_cover;

  assign running = (cfg_i.mode != CS_MODE_OFF) && !load_i;
  assign words_cover       = (words_i >= 3'd2) || ((words_i == 3'd1) &&
      ((POS_W'(offset) + POS_W'(CS_WINDOW - 1)) < segment));

  `SN_ASSERT_KNOWN(StepsKnown, steps_i)
  `SN_ASSERT(StepsInRange, 32'(steps_i) <= CS_MAX_ADVANCE)
  `SN_ASSERT(StepCopiesAgree, (steps_a_i == {2{steps_i}}) && (steps_b_i == {2{steps_i}}))
  logic [CS_CHIP_W:0] exact_wrap;
  logic [CS_CHIP_W:0] exact_a;
  logic [CS_CHIP_W:0] exact_b;

  assign exact_wrap = {1'b0, cfg_i.period} - {1'b0, chip_q};
  assign exact_a    = {1'b0, cfg_i.restart_a} - {1'b0, chip_q};
  assign exact_b    = {1'b0, cfg_i.restart_b} - {1'b0, chip_q};

  `SN_ASSERT(ChipInPeriod, running |-> (chip_q < cfg_i.period))
  `SN_ASSERT(OffStateZero, (cfg_i.mode == CS_MODE_OFF) |->
             ({chip_q, sec_index_q, reg_a_q, reg_b_q} == '0))
  `SN_ASSERT(NoStepsAtLoad, load_i |-> (steps_i == '0))
  `SN_ASSERT(LoadCopiesAgree, load_registers_i == load_i)
  `SN_ASSERT(NearWrapExact, running |-> (near_wrap_q == (exact_wrap < 32)))
  `SN_ASSERT(NearRestartExact, running && is_lfsr |->
             (near_a_q == ((cfg_i.restart_a != '0) && (exact_a >= 1) && (exact_a < 32))) &&
             (near_b_q == ((cfg_i.restart_b != '0) && (exact_b >= 1) && (exact_b < 32))))
  `SN_ASSERT(SecondaryInRange,
             running && (cfg_i.sec_length > 1) |-> (sec_index_q < cfg_i.sec_length))
  `SN_ASSERT(MemoryWordsCover, is_memory && words_checked_i |-> words_cover)

  if (!MEMORY) begin : g_lfsr_check
    `SN_ASSERT(NoMemoryWithoutFetch, cfg_i.mode != CS_MODE_MEMORY)
  end

endmodule
