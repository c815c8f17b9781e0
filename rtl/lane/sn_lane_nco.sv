// =============================================================================
// sn_lane_nco.sv : job sequencing and per-sample NCO phases
// =============================================================================
`include "sn_assert.svh"

module sn_lane_nco
  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_lane_pkg::*;
(
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               next_valid_i,
    input  sn_lane_job_t                                       next_i,
    output logic                                               take_o,
    input  logic                                               restoring_i,
    input  logic                                               word_valid_i,
    input  sn_lane_word_t                                      word_i,
    input  logic           [ISSUE_GROUPS-1:0]                  head_valid_i,
    input  logic           [ISSUE_GROUPS-1:0][      TAG_W-1:0] head_tag_i,
    output logic                                               word_pop_o,
    input  logic                                               cs_ready_i,
    output logic                                               cs_start_o,
    output logic                                               activate_o,
    output logic                                               activate_slot_o,
    output logic           [    NUM_TAPS-1:0][    2*ACC_W-1:0] activate_acc_o,
    output logic                                               activate_saturated_o,
    output logic           [    SCOUNT_W-1:0]                  activate_count_o,
    output logic           [ LOAD_COPIES-1:0]                  load_o,
    output sn_lane_job_t                                       act_o,
    output logic           [      PHASES-1:0][CARR_STEP_W-1:0] carr_step_o,
    output sn_lane_blk_a_t                                     blk_a_o,
    input  logic                                               fire_i,
    input  logic                                               end_here_i
);

  typedef enum logic [2:0] {
    SEQ_IDLE,
    SEQ_FILL_TABLES,
    SEQ_FILL_BASE,
    SEQ_RUN,
    SEQ_ENDED
  } seq_state_e;

  localparam int unsigned LAST_OFFSET = JOB_MAX_SAMPLES - 1;

  // ---------------------------------------------------------------------------
  // Active job
  // ---------------------------------------------------------------------------
  seq_state_e                                        state_q;
  sn_lane_job_t                                      act_q;
  logic           [            1:0]                  end_wait_q;
  logic                                              phantom_q;
  logic           [            2:0]                  block_q;
  logic                                              first_q;
  logic           [     PHASES-1:0][   CODE_X_W-1:0] code_step_q;
  logic           [     PHASES-1:0][CARR_STEP_W-1:0] carr_step_q;
  logic           [     CARR_W-1:0]                  carr_base_q;
  logic           [     PHASES-1:0][   CODE_X_W-1:0] prompt_q;
  logic           [            5:0]                  prev_chip_q;
  logic           [   CODE_X_W-1:0]                  hold_q;
  logic           [CODE_CHIP_W-1:0]                  chip_q;
  logic           [   CODE_X_W-1:0]                  start_code_step_q;
  logic           [CARR_STEP_W-1:0]                  start_carr_step_q;

  sn_lane_blk_a_t                                    blk_a_q;
  sn_lane_blk_a_t                                    blk_a_d;
  logic                                              issue;
  logic                                              issue_phantom;
  logic                                              fire;
  logic                                              end_here;

  assign fire     = fire_i;
  assign end_here = end_here_i;
  logic                   start_activate;
  logic                   start_bare;

  logic [CODE_CHIP_W-1:0] period;

  assign period = act_q.cfg.period;

  // ---------------------------------------------------------------------------
  // Words of the ring buffer
  // ---------------------------------------------------------------------------
  logic [ TAG_W-1:0] tag_distance;
  logic              word_stale;
  logic              word_own;
  logic              running;
  logic [SIDX_W-1:0] last_sample_q;
  logic [SIDX_W-1:0] block_start;
  logic              block_first_word;
  logic              block_last_limit;
  logic              block_last_in_word;

  assign running = (state_q == SEQ_RUN);
  assign tag_distance = act_q.tag - word_i.tag;
  assign word_own = word_valid_i && (word_i.tag == act_q.tag) && running;
  assign word_stale   = word_valid_i && ((tag_distance == TAG_W'(1)) ||
      (tag_distance == TAG_W'(2)) || ((tag_distance == '0) && !running &&
      (state_q != SEQ_FILL_TABLES) && (state_q != SEQ_FILL_BASE)));

  assign block_start = {word_i.word, block_q, 4'h0};
  assign block_first_word = (word_i.word == act_q.start[SIDX_W-1:7]);
  assign block_last_limit = (block_start[SIDX_W-1:4] == last_sample_q[SIDX_W-1:4]);
  assign block_last_in_word = (block_q == 3'd7) || block_last_limit || word_i.faulty;

  // ---------------------------------------------------------------------------
  // Block issue, one per clock into the phase stage
  // ---------------------------------------------------------------------------
  logic                 a_free;
  logic                 may_end_q;
  logic                 may_end;

  // Issue-stage copies of the mask stage's arming flag and period counters
  logic                 armed_q;
  logic [PERIODS_W-1:0] dump_count_q;
  logic [    SEC_W-1:0] sec_index_q;
  logic                 sec_held_q;
  logic                 armed_d;
  logic                 seen;
  logic                 wrap_seen;
  logic                 sec_edge;
  logic                 dump;
  logic [   SIDX_W-1:0] expected_block_q;

  // Sample index of the next block of the job, for the order check
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_block_q <= '0;
    end else if (state_q == SEQ_FILL_BASE) begin
      expected_block_q <= {act_q.start[SIDX_W-1:4], 4'h0};
    end else if (issue) begin
      expected_block_q <= block_start + SIDX_W'(LANE_BLOCK);
    end
  end

  // The end decision of a block is taken at its issue, so that the mask stage's
  // decision stays off the wide issue enable. A block that does not end the job
  // always moves on in the next clock.
  assign a_free = !blk_a_q.valid || !may_end_q;
  assign issue_phantom = running && phantom_q && cs_ready_i && a_free;
  assign issue = running && !phantom_q && word_own && cs_ready_i && a_free;
  assign word_pop_o = (issue && block_last_in_word) || (word_stale && !issue);

  // ---------------------------------------------------------------------------
  // Issue enables per group
  // ---------------------------------------------------------------------------
  // The block register, the prompts and the bases take about 2,600 enables. Each
  // phase, the bases and the rest of the block register form a group whose
  // enable is formed from flop copies of its own (running, phantom, slot free,
  // and the fetch head's valid flag and tag), so only the code unit's ready is
  // shared. The keep attribute stops synthesis from merging the copies.
  localparam int unsigned GROUP_BASES = PHASES;
  localparam int unsigned GROUP_BLOCK = PHASES + 1;

  logic                    phantom_start;
  logic                    running_d;
  logic                    phantom_d;
  logic                    free_d;
  logic [ISSUE_GROUPS-1:0] running_copy_q;
  logic [ISSUE_GROUPS-1:0] phantom_copy_q;
  logic [ISSUE_GROUPS-1:0] free_copy_q;
  logic [ISSUE_GROUPS-1:0] issue_group;
  logic [ISSUE_GROUPS-1:0] load_group;

  assign phantom_start = (act_q.kind != KIND_RUN) || (act_q.pre_advance != '0);
  assign running_d     = (state_q == SEQ_FILL_BASE) || (running && !(fire && end_here));
  assign phantom_d     = (state_q == SEQ_FILL_BASE) ? phantom_start : (phantom_q && !issue_phantom);
  assign free_d        = (issue || issue_phantom) ? !may_end : (fire || a_free);

  for (genvar g = 0; g < ISSUE_GROUPS; g++) begin : g_issue_copy
    logic own;

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        running_copy_q[g] <= 1'b0;
        phantom_copy_q[g] <= 1'b0;
        free_copy_q[g]    <= 1'b1;
      end else begin
        running_copy_q[g] <= running_d;
        phantom_copy_q[g] <= phantom_d;
        free_copy_q[g]    <= free_d;
      end
    end

    assign own = head_valid_i[g] && (head_tag_i[g] == act_q.tag);
    assign issue_group[g] = cs_ready_i && free_copy_q[g] && running_copy_q[g] &&
        !phantom_copy_q[g] && own;
    assign load_group[g] = cs_ready_i && free_copy_q[g] && running_copy_q[g] &&
        (phantom_copy_q[g] || own);
  end

  // Phases of one block from the registered bases
  logic [  ADVANCE_W-1:0] advance;
  logic [CODE_CHIP_W-1:0] chip_to_period;
  logic [CODE_CHIP_W-1:0] chip_over;
  logic                   chip_wraps;
  logic [CODE_CHIP_W-1:0] chip_next;

  always_comb begin
    blk_a_d = '0;
    blk_a_d.valid = 1'b1;
    blk_a_d.tag = act_q.tag;
    blk_a_d.slot = act_q.tag[0];
    blk_a_d.first = first_q;
    blk_a_d.phantom = phantom_q;
    blk_a_d.block_start = phantom_q ? {act_q.start[SIDX_W-1:4], 4'h0} : block_start;
    blk_a_d.offset      = (phantom_q || (block_first_word && (block_q == act_q.start[6:4]))) ?
        act_q.start[3:0] : 4'h0;
    blk_a_d.faulty = !phantom_q && word_i.faulty;
    blk_a_d.last_limit = !phantom_q && block_last_limit;
    blk_a_d.limit_end = 5'(last_sample_q[3:0]) + 5'd1;
    blk_a_d.samples = word_i.data[64*block_q+:64];
    blk_a_d.blank = word_i.blank[4*block_q+:4];
    for (int unsigned k = 0; k < LANE_BLOCK; k++) begin
      blk_a_d.in_job[k] = !phantom_q && !word_i.faulty && (4'(k) >= blk_a_d.offset) &&
          (!blk_a_d.last_limit || (5'(k) < blk_a_d.limit_end));
      blk_a_d.held[k] = (code_step_q[k] < hold_q);
      blk_a_d.carr_low[k] = carr_base_q[31:0] + carr_step_q[k][31:0];
    end
    // Advance to the write-back chip for every sample where the job could end, taken
    // here so that the end decision only selects it. The lead is below one chip
    // and its lower 16 bits are zero, so only a borrow reaches the chip count.
    for (int unsigned k = 0; k < PHASES; k++) begin
      logic [CODE_X_W-33:0] end_chips;
      blk_a_d.prompt[k] = prompt_q[k];
      end_chips              = blk_a_d.prompt[k][CODE_X_W-1:32] -
          (CODE_X_W - 32)'(blk_a_d.prompt[k][31:16] < act_q.cfg.lead);
      blk_a_d.end_advance[k] = end_chips[CODE_X_W-33] ? '0 : ADVANCE_W'(end_chips);
    end
    blk_a_d.prompt_prev_chip = prev_chip_q;
    blk_a_d.carr_base        = carr_base_q;
    blk_a_d.epoch_phase      = prompt_q[0] + hold_q;
    blk_a_d.chip             = chip_q;
    blk_a_d.target_low_ok    = (chip_q < CODE_CHIP_W'(32));
    blk_a_d.target_low       = 6'(-chip_q);
    blk_a_d.target_high_ok   = (chip_to_period < CODE_CHIP_W'(32));
    blk_a_d.target_high      = 6'(chip_to_period);

    // End decision of the block, the same as the mask stage will take, from the
    // issue stage's own copies of the arming flag and the period counters
    wrap_seen                = 1'b0;
    seen                     = armed_q;
    for (int unsigned k = 0; k < LANE_BLOCK; k++) begin
      logic [5:0] chip;
      logic [5:0] prev_chip;
      logic       unheld;
      chip      = blk_a_d.prompt[k][CODE_X_W-1:CODE_X_W-6];
      prev_chip = (k == 0) ? blk_a_d.prompt_prev_chip : blk_a_d.prompt[k-1][CODE_X_W-1:CODE_X_W-6];
      unheld    = blk_a_d.in_job[k] && !blk_a_d.held[k];
      if (unheld && seen && (chip != prev_chip) &&
          ((blk_a_d.target_low_ok && (chip == blk_a_d.target_low)) ||
           (blk_a_d.target_high_ok && (chip == blk_a_d.target_high)))) begin
        wrap_seen = 1'b1;
      end
      seen = seen || unheld;
    end
    armed_d = seen;
    sec_edge = wrap_seen && !sec_held_q && ((act_q.cfg.sec_length <= SEC_W'(1)) ||
        ({1'b0, sec_index_q} + (SEC_W + 1)'(1) >= {1'b0, act_q.cfg.sec_length}));
    dump = wrap_seen && (({1'b0, dump_count_q} + (PERIODS_W + 1)'(1) >=
        {1'b0, act_q.cfg.dump_periods}) || (act_q.cfg.sec_align && sec_edge));
    may_end = phantom_q ? (act_q.kind != KIND_RUN) : (dump || word_i.faulty || block_last_limit);

    // Advance so the earliest tap of the next block starts in window chip 0
    advance = blk_a_d.end_advance[LANE_BLOCK];
    blk_a_d.advance = phantom_q ? act_q.pre_advance : advance;
  end

  // Block register, each group of fields under its own enable
  sn_lane_blk_a_t blk_a_next;

  always_comb begin
    blk_a_next = load_group[GROUP_BLOCK] ? blk_a_d : blk_a_q;
    for (int unsigned k = 0; k < PHASES; k++) begin
      if (load_group[k]) begin
        blk_a_next.prompt[k]      = blk_a_d.prompt[k];
        blk_a_next.end_advance[k] = blk_a_d.end_advance[k];
      end else begin
        blk_a_next.prompt[k]      = blk_a_q.prompt[k];
        blk_a_next.end_advance[k] = blk_a_q.end_advance[k];
      end
    end
    for (int unsigned k = 0; k < LANE_BLOCK; k++) begin
      if (load_group[k]) begin
        blk_a_next.samples[k]  = blk_a_d.samples[k];
        blk_a_next.in_job[k]   = blk_a_d.in_job[k];
        blk_a_next.held[k]     = blk_a_d.held[k];
        blk_a_next.carr_low[k] = blk_a_d.carr_low[k];
      end else begin
        blk_a_next.samples[k]  = blk_a_q.samples[k];
        blk_a_next.in_job[k]   = blk_a_q.in_job[k];
        blk_a_next.held[k]     = blk_a_q.held[k];
        blk_a_next.carr_low[k] = blk_a_q.carr_low[k];
      end
    end
    if (issue || issue_phantom) begin
      blk_a_next.valid = 1'b1;
    end else if (fire) begin
      blk_a_next.valid = 1'b0;
    end else begin
      blk_a_next.valid = blk_a_q.valid;
    end
  end

  // Chip count of the next block. Both sums start from registers while the
  // advance settles, and the wrap compares the advance with the chips left in
  // the period, so the advance meets only a short add and a select.
  assign chip_to_period = period - chip_q;
  assign chip_over = chip_q - period;
  assign chip_wraps     = (chip_q >= period) ||
      ((chip_to_period[CODE_CHIP_W-1:ADVANCE_W] == '0) &&
       (chip_to_period[ADVANCE_W-1:0] <= advance));
  assign chip_next = (chip_wraps ? chip_over : chip_q) + CODE_CHIP_W'(advance);

  // ---------------------------------------------------------------------------
  // Step tables
  // ---------------------------------------------------------------------------
  // Multiples of the rates by doubling, and odd multiples one addition or
  // subtraction away from an even one, so no multiple is more than two adders deep
  logic [     PHASES-1:0][   CODE_X_W-1:0] code_table;
  logic [     PHASES-1:0][CARR_STEP_W-1:0] carr_table;
  logic [   CODE_X_W-1:0]                  code_rate;
  logic [CARR_STEP_W-1:0]                  carr_rate;

  assign code_rate = CODE_X_W'(act_q.ctx.code_rate);
  assign carr_rate = CARR_STEP_W'(signed'(act_q.ctx.carr_rate));

  always_comb begin
    code_table[0] = '0;
    carr_table[0] = '0;
    for (int unsigned k = 1; k < PHASES; k++) begin
      if (k == 1) begin
        code_table[k] = code_rate;
        carr_table[k] = carr_rate;
      end else if (k % 2 == 0) begin
        code_table[k] = code_table[k/2] << 1;
        carr_table[k] = carr_table[k/2] << 1;
      end else if (k % 4 == 3) begin
        code_table[k] = (code_table[(k+1)/2] << 1) - code_rate;
        carr_table[k] = (carr_table[(k+1)/2] << 1) - carr_rate;
      end else begin
        code_table[k] = code_table[k-1] + code_rate;
        carr_table[k] = carr_table[k-1] + carr_rate;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer and bases
  // ---------------------------------------------------------------------------
  logic [            3:0] start_offset;
  logic [   CODE_X_W-1:0] start_code_step;
  logic [CARR_STEP_W-1:0] start_carr_step;

  // Step to the job's first sample, the rate times the start offset, as two
  // carry-save levels and one adder. This is shallower than a table entry
  // behind its select. Sums wrap at the width, like the table's.
  `SN_STATIC_ASSERT(g_step_width, CARR_STEP_W <= CODE_X_W)

  // Rate times offset in carry-save form, sum first
  function automatic logic [1:0][CODE_X_W-1:0] offset_terms(input logic [CODE_X_W-1:0] rate,
                                                            input logic [3:0] offset);
    logic [CODE_X_W-1:0] term_0;
    logic [CODE_X_W-1:0] term_1;
    logic [CODE_X_W-1:0] term_2;
    logic [CODE_X_W-1:0] term_3;
    logic [CODE_X_W-1:0] sum_a;
    logic [CODE_X_W-1:0] carry_a;
    logic [CODE_X_W-1:0] sum_b;
    logic [CODE_X_W-1:0] carry_b;
    term_0  = offset[0] ? rate : '0;
    term_1  = offset[1] ? (rate << 1) : '0;
    term_2  = offset[2] ? (rate << 2) : '0;
    term_3  = offset[3] ? (rate << 3) : '0;
    sum_a   = term_0 ^ term_1 ^ term_2;
    carry_a = ((term_0 & term_1) | (term_0 & term_2) | (term_1 & term_2)) << 1;
    sum_b   = sum_a ^ carry_a ^ term_3;
    carry_b = ((sum_a & carry_a) | (sum_a & term_3) | (carry_a & term_3)) << 1;
    return {sum_b, carry_b};
  endfunction

  function automatic logic [CODE_X_W-1:0] times_offset(input logic [CODE_X_W-1:0] rate,
                                                       input logic [3:0] offset);
    logic [1:0][CODE_X_W-1:0] terms;
    terms = offset_terms(rate, offset);
    return terms[1] + terms[0];
  endfunction

  // Code phase before the job's first block, x - hold - rate * offset, with the
  // three subtrahends inverted into two more carry-save levels, so that one
  // adder follows the step's own carry-save levels. Each inversion takes its
  // one back in the constant 3.
  logic [         1:0][CODE_X_W-1:0] first_terms;
  logic [CODE_X_W-1:0]               first_sum_a;
  logic [CODE_X_W-1:0]               first_carry_a;
  logic [CODE_X_W-1:0]               first_sum_b;
  logic [CODE_X_W-1:0]               first_carry_b;
  logic [CODE_X_W-1:0]               first_x;

  always_comb begin
    logic [CODE_X_W-1:0] hold_inv;
    logic [CODE_X_W-1:0] sum_inv;
    logic [CODE_X_W-1:0] carry_inv;
    first_terms = offset_terms(code_rate, start_offset);
    hold_inv = ~act_q.hold;
    sum_inv = ~first_terms[1];
    carry_inv = ~first_terms[0];
    first_sum_a = act_q.code_x ^ hold_inv ^ sum_inv;
    first_carry_a = ((act_q.code_x & hold_inv) | (act_q.code_x & sum_inv) |
                     (hold_inv & sum_inv)) << 1;
    first_sum_b = first_sum_a ^ first_carry_a ^ carry_inv;
    first_carry_b = ((first_sum_a & first_carry_a) | (first_sum_a & carry_inv) |
                     (first_carry_a & carry_inv)) << 1;
    first_x = first_sum_b + first_carry_b + CODE_X_W'(3);
  end

  assign start_code_step = times_offset(code_rate, start_offset);
  assign start_carr_step = CARR_STEP_W'(times_offset(CODE_X_W'(carr_rate), start_offset));

  assign start_offset = act_q.start[3:0];
  assign start_activate = next_valid_i && ((state_q == SEQ_IDLE) ||
      ((state_q == SEQ_ENDED) && end_wait_q[1]));
  assign start_bare = (state_q == SEQ_ENDED) && end_wait_q[1] && !next_valid_i && !restoring_i;
  assign take_o = start_activate;
  assign cs_start_o = start_activate || start_bare;

  assign activate_o = start_activate;
  assign activate_slot_o = next_i.tag[0];
  assign activate_acc_o = next_i.ctx.acc;
  assign activate_saturated_o = next_i.ctx.saturated;
  assign activate_count_o = next_i.ctx.sample_count;

  // ---------------------------------------------------------------------------
  // Fill flags
  // ---------------------------------------------------------------------------
  // The step tables, bases and mask-stage counters of a job take about 3,000
  // enables. Every group gets its own flop copy of the two fill flags, set from
  // the start a clock ahead, so no flag drives more than a few hundred loads.
  // The keep attribute stops synthesis from merging the copies again.
  localparam int unsigned FILL_COPIES = PHASES + 1;
  localparam int unsigned FILL_REST = PHASES;

  logic [FILL_COPIES-1:0] tables_q;
  logic [FILL_COPIES-1:0] bases_q;
  logic [LOAD_COPIES-1:0] load_q;

  for (genvar c = 0; c < FILL_COPIES; c++) begin : g_fill_copy
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tables_q[c] <= 1'b0;
        bases_q[c]  <= 1'b0;
      end else begin
        tables_q[c] <= start_activate;
        bases_q[c]  <= tables_q[c];
      end
    end
  end

  for (genvar c = 0; c < LOAD_COPIES; c++) begin : g_load_copy
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        load_q[c] <= 1'b0;
      end else begin
        load_q[c] <= start_activate;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Prompts of the next block
  // ---------------------------------------------------------------------------
  // Every prompt of a block comes from a register, so the end advance and the
  // wrap marks start at a flop. The sums of the low halves do not wait for the
  // advance, which only enters the six chip bits. The same adders form the
  // first block's prompts, from the code phase before the job's first block,
  // which the last prompt register takes while the tables are filled.
  logic [PHASES-1:0][CODE_X_W-1:0] next_prompt;
  logic [       5:0]               first_prev_chip;

  always_comb begin
    first_prev_chip = 6'((prompt_q[LANE_BLOCK] - code_step_q[1]) >> 32);
    for (int unsigned k = 0; k < PHASES; k++) begin
      logic [32:0] low;
      logic [ 5:0] shift;
      shift = bases_q[k] ? '0 : 6'(advance);
      low = {1'b0, prompt_q[LANE_BLOCK][31:0]} + {1'b0, code_step_q[k][31:0]};
      next_prompt[k] = {
        prompt_q[LANE_BLOCK][CODE_X_W-1:32] + code_step_q[k][CODE_X_W-1:32] + 6'(low[32]) - shift,
        low[31:0]
      };
    end
  end

  assign load_o = load_q;
  // The write-back takes the accumulators, their flag and count from the
  // correlator's result, so the active job register does not pass them on
  logic unused_act;

  always_comb begin
    act_o                  = act_q;
    act_o.ctx.acc          = '0;
    act_o.ctx.saturated    = 1'b0;
    act_o.ctx.sample_count = '0;
  end

  assign unused_act = ^{act_q.ctx.acc, act_q.ctx.saturated, act_q.ctx.sample_count};
  assign carr_step_o = carr_step_q;
  assign blk_a_o = blk_a_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q           <= SEQ_IDLE;
      act_q             <= '0;
      last_sample_q     <= '0;
      end_wait_q        <= '0;
      phantom_q         <= 1'b0;
      block_q           <= '0;
      first_q           <= 1'b0;
      code_step_q       <= '0;
      carr_step_q       <= '0;
      carr_base_q       <= '0;
      prompt_q          <= '0;
      prev_chip_q       <= '0;
      hold_q            <= '0;
      chip_q            <= '0;
      start_code_step_q <= '0;
      start_carr_step_q <= '0;
      blk_a_q           <= '0;
      may_end_q         <= 1'b0;
      armed_q           <= 1'b0;
      dump_count_q      <= '0;
      sec_index_q       <= '0;
      sec_held_q        <= 1'b0;
    end else begin
      // The last block of a job meets its window three clocks after its end, and the
      // engine's window stays valid up to the clock of the start
      end_wait_q <= {end_wait_q[0], state_q == SEQ_ENDED};

      case (state_q)
        SEQ_IDLE: begin
          if (start_activate) begin
            state_q <= SEQ_FILL_TABLES;
          end
        end
        SEQ_FILL_TABLES: begin
          state_q <= SEQ_FILL_BASE;
        end
        SEQ_FILL_BASE: begin
          state_q <= SEQ_RUN;
        end
        SEQ_RUN: begin
          if (fire && end_here) begin
            state_q <= SEQ_ENDED;
          end
        end
        default: begin
          if (start_activate) begin
            state_q <= SEQ_FILL_TABLES;
          end else if (start_bare) begin
            state_q <= SEQ_IDLE;
          end
        end
      endcase

      if (start_activate) begin
        act_q         <= next_i;
        last_sample_q <= next_i.start + SIDX_W'(LAST_OFFSET);
      end

      // Step tables from the job's rates, with the steps to the job's first sample
      // taken out here so that the bases need one adder each
      for (int unsigned k = 0; k < PHASES; k++) begin
        if (tables_q[k]) begin
          code_step_q[k] <= code_table[k];
          carr_step_q[k] <= carr_table[k];
        end
      end
      if (tables_q[FILL_REST]) begin
        start_code_step_q <= start_code_step;
        start_carr_step_q <= start_carr_step;
      end
      if (tables_q[LANE_BLOCK]) begin
        prompt_q[LANE_BLOCK] <= first_x;
      end

      // Bases of the job's first block, which starts before b by the offset
      for (int unsigned k = 0; k < PHASES; k++) begin
        if (bases_q[k]) begin
          prompt_q[k] <= next_prompt[k];
        end
      end
      if (bases_q[FILL_REST]) begin
        carr_base_q <= act_q.ctx.carr_phase - CARR_W'(signed'(start_carr_step_q));
        prev_chip_q <= first_prev_chip;
        hold_q      <= (act_q.hold == '0) ? '0 : act_q.hold + start_code_step_q;
        chip_q      <= act_q.ctx.chip;
        block_q     <= act_q.start[6:4];
        first_q     <= 1'b1;
        phantom_q   <= phantom_start;
      end

      // Next block
      if (issue_phantom) begin
        phantom_q <= 1'b0;
        first_q   <= 1'b0;
      end
      if (issue) begin
        first_q <= 1'b0;
      end
      for (int unsigned k = 0; k < PHASES; k++) begin
        if (issue_group[k]) begin
          prompt_q[k] <= next_prompt[k];
        end
      end
      if (issue_group[GROUP_BASES]) begin
        block_q     <= block_last_in_word ? 3'd0 : block_q + 3'd1;
        carr_base_q <= carr_base_q + CARR_W'(signed'(carr_step_q[LANE_BLOCK]));
        prev_chip_q <= prompt_q[LANE_BLOCK-1][CODE_X_W-1:32] - 6'(advance);
        hold_q      <= (hold_q > code_step_q[LANE_BLOCK]) ? hold_q - code_step_q[LANE_BLOCK] : '0;
        chip_q      <= chip_next;
      end

      if (tables_q[FILL_REST]) begin
        armed_q      <= !act_q.epoch_begin;
        dump_count_q <= act_q.ctx.dump_count;
        sec_index_q  <= act_q.ctx.sec_index;
        sec_held_q   <= (act_q.ctx.sec_index == SEC_HELD);
      end else if (issue_group[GROUP_BASES]) begin
        armed_q <= armed_d;
        if (wrap_seen) begin
          dump_count_q <= dump ? '0 : dump_count_q + PERIODS_W'(1);
          if (!sec_held_q) begin
            sec_index_q <= sec_edge ? '0 : sec_index_q + SEC_W'(1);
          end
        end
      end

      blk_a_q <= blk_a_next;
      if (issue || issue_phantom) begin
        may_end_q <= may_end;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `SN_ASSERT(a_blocks_in_order, issue |-> (block_start == expected_block_q))
  `SN_ASSERT(a_start_after_window, cs_start_o |-> !blk_a_q.valid && (state_q != SEQ_RUN))
  `SN_ASSERT(a_issue_ready, (issue || issue_phantom) |-> cs_ready_i)
  `SN_ASSERT(a_end_decided, blk_a_q.valid |-> (end_here == may_end_q))
  `SN_ASSERT(a_issue_after_fire, (issue || issue_phantom) && blk_a_q.valid |-> fire)
  `SN_ASSERT(a_tables_copies, tables_q == {FILL_COPIES{state_q == SEQ_FILL_TABLES}})
  `SN_ASSERT(a_bases_copies, bases_q == {FILL_COPIES{state_q == SEQ_FILL_BASE}})
  `SN_ASSERT(
      a_issue_copies,
      (running_copy_q == {ISSUE_GROUPS{running}}) && (phantom_copy_q == {ISSUE_GROUPS{phantom_q}}) && (free_copy_q == {ISSUE_GROUPS{a_free}}))
  `SN_ASSERT(
      a_issue_groups,
      (issue_group == {ISSUE_GROUPS{issue}}) && (load_group == {ISSUE_GROUPS{issue || issue_phantom}}))
  `SN_ASSERT_KNOWN(a_state_known, state_q)

endmodule
