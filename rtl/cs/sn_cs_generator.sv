// =============================================================================
// sn_cs_generator.sv : one code generator with its window pipeline
// =============================================================================
`include "sn_assert.svh"

module sn_cs_generator
  import sn_cs_pkg::*;
#(
    parameter bit MEMORY = 1'b0
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  sn_cs_gen_cfg_t                     cfg_i,
    input  logic                               load_i,
    input  sn_cs_record_t                      load_record_i,
    input  sn_cs_distance_t                    load_distance_i,
    input  logic            [CS_ADVANCE_W-1:0] steps_i,
    input  logic            [   CS_WORD_W-1:0] word_current_i,
    input  logic            [   CS_WORD_W-1:0] word_next_i,
    input  logic            [             2:0] words_i,
    input  logic                               words_checked_i,
    output logic                               pop_o,
    output sn_cs_record_t                      record_o,
    output logic            [   CS_WINDOW-1:0] chip_o,
    output logic            [   CS_WINDOW-1:0] primary_start_o,
    output logic            [   CS_WINDOW-1:0] secondary_start_o
);

  localparam int unsigned POS_W = CS_OFFSET_W + 1;

  // The started and slot bits of a record are resolved by the engine
  sn_cs_record_t unused_record;

  assign unused_record = load_record_i;

  logic is_lfsr;
  logic is_memory;

  assign is_lfsr   = (cfg_i.mode == CS_MODE_LFSR);
  assign is_memory = MEMORY && (cfg_i.mode == CS_MODE_MEMORY);

  // ---------------------------------------------------------------------------
  // Generator state
  // ---------------------------------------------------------------------------
  logic            [CS_CHIP_W-1:0]                chip_d;
  logic            [CS_CHIP_W-1:0]                chip_q;
  sn_cs_distance_t                                distance_d;
  sn_cs_distance_t                                distance_q;
  logic            [ CS_SEC_W-1:0]                sec_index_d;
  logic            [ CS_SEC_W-1:0]                sec_index_q;
  logic            [CS_LFSR_W-1:0]                reg_a_d;
  logic            [CS_LFSR_W-1:0]                reg_a_q;
  logic            [CS_LFSR_W-1:0]                reg_b_d;
  logic            [CS_LFSR_W-1:0]                reg_b_q;

  logic            [ CS_BLOCK-1:0]                near_primary;
  logic            [ CS_BLOCK-1:0]                near_secondary;
  logic            [ CS_BLOCK-1:0]                near_primary_start;
  logic            [ CS_BLOCK-1:0]                near_secondary_start;
  sn_cs_state_t                                   near_step;
  sn_cs_state_t                                   near_block;

  sn_cs_block u_near (
      .cfg_i            (cfg_i),
      .chip_i           (chip_q),
      .distance_i       (distance_q),
      .sec_index_i      (sec_index_q),
      .reg_a_i          (reg_a_q),
      .reg_b_i          (reg_b_q),
      .steps_i          (steps_i),
      .primary_o        (near_primary),
      .secondary_o      (near_secondary),
      .primary_start_o  (near_primary_start),
      .secondary_start_o(near_secondary_start),
      .step_o           (near_step),
      .block_o          (near_block)
  );

  always_comb begin
    chip_d      = chip_q;
    distance_d  = distance_q;
    sec_index_d = sec_index_q;
    reg_a_d     = reg_a_q;
    reg_b_d     = reg_b_q;
    if (load_i) begin
      chip_d      = load_record_i.chip;
      distance_d  = load_distance_i;
      sec_index_d = load_record_i.sec_index;
      reg_a_d     = load_record_i.reg_a;
      reg_b_d     = load_record_i.reg_b;
    end else if (steps_i != '0) begin
      chip_d      = near_step.chip;
      distance_d  = near_step.distance;
      sec_index_d = near_step.sec_index;
      reg_a_d     = is_lfsr ? near_step.reg_a : '0;
      reg_b_d     = is_lfsr ? near_step.reg_b : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chip_q      <= '0;
      distance_q  <= '0;
      sec_index_q <= '0;
      reg_a_q     <= '0;
      reg_b_q     <= '0;
    end else begin
      chip_q      <= chip_d;
      distance_q  <= distance_d;
      sec_index_q <= sec_index_d;
      reg_a_q     <= reg_a_d;
      reg_b_q     <= reg_b_d;
    end
  end

  always_comb begin
    record_o = '0;
    if (cfg_i.mode != CS_MODE_OFF) begin
      record_o.started   = 1'b1;
      record_o.sec_index = sec_index_q;
      record_o.chip      = chip_q;
      record_o.reg_a     = reg_a_q;
      record_o.reg_b     = reg_b_q;
    end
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

    always_comb begin
      for (int k = 0; k < CS_WINDOW; k++) begin
        logic [      POS_W-1:0] position;
        logic [CS_OFFSET_W-1:0] beyond;
        position = POS_W'(offset) + POS_W'(k);
        beyond = position[CS_OFFSET_W-1:0] - segment[CS_OFFSET_W-1:0];
        memory_chip[k] = (position < segment) ? word_current_i[position[CS_OFFSET_W-1:0]] :
            word_next_i[beyond];
      end
    end

    // Leaving the segment moves to the next word, and at the wrap to word 0
    assign pop_o = is_memory && !load_i && ((POS_W'(offset) + POS_W'(steps_i)) >= segment);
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
  // Window stage 1, chips 0..7 and the state eight chips on
  // ---------------------------------------------------------------------------
  logic            [CS_CHIP_W-1:0] far_chip_q;
  sn_cs_distance_t                 far_distance_q;
  logic            [ CS_SEC_W-1:0] far_sec_index_q;
  logic            [CS_LFSR_W-1:0] far_reg_a_q;
  logic            [CS_LFSR_W-1:0] far_reg_b_q;
  logic            [ CS_BLOCK-1:0] near_chip_q;
  logic            [ CS_BLOCK-1:0] near_primary_start_q;
  logic            [ CS_BLOCK-1:0] near_secondary_start_q;
  logic            [ CS_BLOCK-1:0] far_memory_q;
  logic            [ CS_BLOCK-1:0] near_source;
  logic                            enabled_q;

  assign near_source = is_memory ? memory_chip[CS_BLOCK-1:0] : near_primary;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      far_chip_q             <= '0;
      far_distance_q         <= '0;
      far_sec_index_q        <= '0;
      far_reg_a_q            <= '0;
      far_reg_b_q            <= '0;
      near_chip_q            <= '0;
      near_primary_start_q   <= '0;
      near_secondary_start_q <= '0;
      far_memory_q           <= '0;
      enabled_q              <= 1'b0;
    end else begin
      far_chip_q             <= near_block.chip;
      far_distance_q         <= near_block.distance;
      far_sec_index_q        <= near_block.sec_index;
      far_reg_a_q            <= near_block.reg_a;
      far_reg_b_q            <= near_block.reg_b;
      near_chip_q            <= near_source ^ near_secondary;
      near_primary_start_q   <= near_primary_start;
      near_secondary_start_q <= near_secondary_start;
      far_memory_q           <= memory_chip[CS_WINDOW-1:CS_BLOCK];
      enabled_q              <= is_lfsr || is_memory;
    end
  end

  // ---------------------------------------------------------------------------
  // Window stage 2, chips 8..15
  // ---------------------------------------------------------------------------
  logic [CS_BLOCK-1:0] far_primary;
  logic [CS_BLOCK-1:0] far_secondary;
  logic [CS_BLOCK-1:0] far_primary_start;
  logic [CS_BLOCK-1:0] far_secondary_start;
  logic [CS_BLOCK-1:0] far_source;

  // The far block's advanced states are not needed, only its chips and flags
  // verilator lint_off PINCONNECTEMPTY
  sn_cs_block u_far (
      .cfg_i            (cfg_i),
      .chip_i           (far_chip_q),
      .distance_i       (far_distance_q),
      .sec_index_i      (far_sec_index_q),
      .reg_a_i          (far_reg_a_q),
      .reg_b_i          (far_reg_b_q),
      .steps_i          ('0),
      .primary_o        (far_primary),
      .secondary_o      (far_secondary),
      .primary_start_o  (far_primary_start),
      .secondary_start_o(far_secondary_start),
      .step_o           (),
      .block_o          ()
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
      chip_o            <= {far_source ^ far_secondary, near_chip_q};
      primary_start_o   <= {far_primary_start, near_primary_start_q};
      secondary_start_o <= {far_secondary_start, near_secondary_start_q};
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic            running;
  logic            words_cover;
  sn_cs_distance_t distance_expected;

  assign running = (cfg_i.mode != CS_MODE_OFF) && !load_i;
  assign words_cover       = (words_i >= 3'd2) || ((words_i == 3'd1) &&
      ((POS_W'(offset) + POS_W'(CS_WINDOW - 1)) < segment));
  assign distance_expected = sn_cs_distance(cfg_i.period, cfg_i.restart_a, cfg_i.restart_b, chip_q);

  `SN_ASSERT_KNOWN(StepsKnown, steps_i)
  `SN_ASSERT(StepsInRange, 32'(steps_i) <= CS_MAX_ADVANCE)
  `SN_ASSERT(ChipInPeriod, running |-> (chip_q < cfg_i.period))
  `SN_ASSERT(WrapDistance, running |-> (distance_q.wrap == distance_expected.wrap))
  `SN_ASSERT(RestartDistance, running && is_lfsr |-> (distance_q == distance_expected))
  `SN_ASSERT(SecondaryInRange,
             running && (cfg_i.sec_length > 1) |-> (sec_index_q < cfg_i.sec_length))
  `SN_ASSERT(MemoryWordsCover, is_memory && words_checked_i |-> words_cover)

  if (!MEMORY) begin : g_lfsr_check
    `SN_ASSERT(NoMemoryWithoutFetch, cfg_i.mode != CS_MODE_MEMORY)
  end

endmodule
