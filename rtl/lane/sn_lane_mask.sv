// =============================================================================
// sn_lane_mask.sv : per-sample masks, job end and tap phases
// =============================================================================
`include "sn_assert.svh"

module sn_lane_mask
  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_lane_pkg::*;
(
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic           [   TICK_W-1:0]                  tick_i,
    input  logic           [LOAD_COPIES-1:0]                load_i,
    input  sn_lane_job_t                                    act_i,
    input  logic           [   PHASES-1:0][CARR_STEP_W-1:0] carr_step_i,
    input  sn_lane_blk_a_t                                  blk_a_i,
    input  sn_meas_epoch_t                                  meas_epoch_i,
    input  logic                                            retire_free_i,
    input  logic                                            dump_free_i,
    output logic                                            fire_o,
    output logic                                            end_here_o,
    output logic           [ADVANCE_W-1:0]                  cs_advance_o,
    output logic                                            end_valid_o,
    output sn_lane_end_t                                    end_o,
    output logic                                            kill_o,
    output logic           [    TAG_W-1:0]                  kill_tag_o,
    output sn_lane_blk_c_t                                  blk_c_o
);

  sn_lane_job_t                                   act_q;
  sn_lane_blk_a_t                                 blk_a_q;
  logic           [  PHASES-1:0][CARR_STEP_W-1:0] carr_step_q;
  sn_lane_cfg_t                                   cfg;
  logic           [CODE_X_W-1:0]                  lead_units;
  logic                                           fire;
  logic                                           end_here;

  // Inputs keep the names of the phase stage registers they come from
  assign act_q       = act_i;
  assign blk_a_q     = blk_a_i;
  assign carr_step_q = carr_step_i;
  assign cfg         = act_q.cfg;
  assign lead_units  = CODE_X_W'({cfg.lead, 16'h0});

  // Mask-stage state of the active job
  logic          [ PERIODS_W-1:0]      dump_count_q;
  logic          [     SEC_W-1:0]      sec_index_q;
  logic                                sec_held_q;
  logic          [   EPOCH_W-1:0]      periods_q;
  logic                                armed_q;
  logic          [   NOISE_W-1:0]      noise_q;
  sn_lane_meas_t                       meas_q;

  // ---------------------------------------------------------------------------
  // Mask stage: period wraps, secondary edges, dump boundary and job end
  // ---------------------------------------------------------------------------
  logic          [LANE_BLOCK-1:0]      unheld;
  logic          [LANE_BLOCK-1:0]      armed;
  logic                                seen;
  logic          [LANE_BLOCK-1:0]      entry;
  logic          [LANE_BLOCK-1:0]      wrap;
  logic          [LANE_BLOCK-1:0][5:0] prompt_chip;
  logic          [LANE_BLOCK-1:0][5:0] prev_chip;
  logic                                wrap_any;
  logic          [           4:0]      wrap_pos;
  logic                                sec_edge;
  logic                                dump;
  logic                                phantom_end;
  logic          [           4:0]      end_pos;
  logic          [LANE_BLOCK-1:0]      included;
  logic          [LANE_BLOCK-1:0]      integ;
  logic                                need_dump;

  always_comb begin
    for (int unsigned k = 0; k < LANE_BLOCK; k++) begin
      prompt_chip[k] = blk_a_q.prompt[k][37:32];
      prev_chip[k]   = (k == 0) ? blk_a_q.prompt_prev_chip : blk_a_q.prompt[k-1][37:32];
      unheld[k]      = blk_a_q.in_job[k] && !blk_a_q.held[k];
    end

    seen = armed_q;
    for (int unsigned k = 0; k < LANE_BLOCK; k++) begin
      armed[k] = seen;
      seen     = seen || unheld[k];
    end

    wrap_any = 1'b0;
    wrap_pos = 5'd0;
    for (int k = LANE_BLOCK - 1; k >= 0; k--) begin
      entry[k] = unheld[k] && armed[k] && (prompt_chip[k] != prev_chip[k]);
      wrap[k]  = entry[k] && ((blk_a_q.target_low_ok && (prompt_chip[k] == blk_a_q.target_low)) ||
          (blk_a_q.target_high_ok && (prompt_chip[k] == blk_a_q.target_high)));
      if (wrap[k]) begin
        wrap_any = 1'b1;
        wrap_pos = 5'(k);
      end
    end

    sec_edge    = wrap_any && !sec_held_q && ((cfg.sec_length <= SEC_W'(1)) ||
        ({1'b0, sec_index_q} + (SEC_W + 1)'(1) >= {1'b0, cfg.sec_length}));
    dump        = wrap_any && (({1'b0, dump_count_q} + (PERIODS_W + 1)'(1) >=
        {1'b0, cfg.dump_periods}) || (cfg.sec_align && sec_edge));
    phantom_end = blk_a_q.phantom && (act_q.kind != KIND_RUN);
    end_here = dump || blk_a_q.last_limit || blk_a_q.faulty || phantom_end;

    if (dump) begin
      end_pos = wrap_pos;
    end else if (blk_a_q.faulty || phantom_end) begin
      end_pos = 5'(blk_a_q.offset);
    end else begin
      end_pos = blk_a_q.limit_end;
    end

    for (int unsigned k = 0; k < LANE_BLOCK; k++) begin
      included[k] = blk_a_q.in_job[k] && (!dump || (5'(k) < wrap_pos));
      integ[k]    = included[k] && !blk_a_q.held[k] && !blk_a_q.blank[k/4];
    end

    need_dump = dump || blk_a_q.faulty;
  end

  assign fire = blk_a_q.valid && (!end_here || (retire_free_i && (!need_dump || dump_free_i)));

  // ---------------------------------------------------------------------------
  // Noise signs, one sequence step per job sample
  // ---------------------------------------------------------------------------
  logic [        LANE_BLOCK-1:0] noise_new;
  logic [NOISE_W+LANE_BLOCK-1:0] noise_sequence;
  logic [                   4:0] noise_steps;
  logic [                   3:0] noise_first;
  logic [        LANE_BLOCK-1:0] noise_sign;
  logic [           NOISE_W-1:0] noise_next;

  always_comb begin
    for (int unsigned t = 0; t < LANE_BLOCK; t++) begin
      noise_new[t] = noise_q[NOISE_W-1-t] ^ noise_q[NOISE_W-4-t];
    end
    for (int unsigned j = 0; j < NOISE_W + LANE_BLOCK; j++) begin
      noise_sequence[j] = (j < NOISE_W) ? noise_q[NOISE_W-1-j] : noise_new[j-NOISE_W];
    end
    noise_steps = '0;
    noise_first = 4'd15;
    for (int k = LANE_BLOCK - 1; k >= 0; k--) begin
      if (included[k]) begin
        noise_first = 4'(k);
      end
    end
    for (int unsigned k = 0; k < LANE_BLOCK; k++) begin
      noise_steps = noise_steps + 5'(included[k]);
    end
    noise_sign = (noise_new << noise_first) & included;
    for (int unsigned i = 0; i < NOISE_W; i++) begin
      noise_next[NOISE_W-1-i] = noise_sequence[32'(noise_steps)+i];
    end
  end

  // ---------------------------------------------------------------------------
  // Measurement capture
  // ---------------------------------------------------------------------------
  logic        [     SIDX_W-1:0] meas_sample;
  logic                          meas_hit;
  logic        [            3:0] meas_pos;
  logic                          meas_block;
  logic        [   CODE_X_W-1:0] meas_phase;
  logic        [  CODE_CHIP_W:0] meas_chip_sum;
  logic        [CODE_CHIP_W-1:0] meas_chip;
  logic        [  PERIODS_W-1:0] meas_periods;
  logic        [     CARR_W-1:0] meas_carr;
  sn_lane_capture_t              capture_q;

  assign meas_sample = meas_epoch_i.sample[act_q.band];
  assign meas_pos = meas_sample[3:0];
  assign meas_block = (meas_sample[SIDX_W-1:4] == blk_a_q.block_start[SIDX_W-1:4]);
  assign meas_hit = meas_epoch_i.valid && !blk_a_q.phantom && meas_block && included[meas_pos];
  assign meas_phase = blk_a_q.held[meas_pos] ? blk_a_q.epoch_phase : blk_a_q.prompt[meas_pos];
  assign meas_chip_sum = {1'b0, capture_q.chip} + (CODE_CHIP_W + 1)'(capture_q.phase[37:32]);
  assign meas_periods = dump_count_q + PERIODS_W'(wrap_any && (wrap_pos <= 5'(meas_pos)));
  assign meas_carr = capture_q.carr_base + CARR_W'(signed'(capture_q.meas_step));

  // A capture phase is the prompt or the epoch start phase, both at least the tap
  // lead above the window base chip, so the chip sum is never below zero
  assign meas_chip = (meas_chip_sum >= {1'b0, cfg.period}) ?
      CODE_CHIP_W'(meas_chip_sum - {1'b0, cfg.period}) : CODE_CHIP_W'(meas_chip_sum);

  // ---------------------------------------------------------------------------
  // Mask-stage next state
  // ---------------------------------------------------------------------------
  logic [PERIODS_W-1:0] count_next;
  logic [    SEC_W-1:0] sec_next;
  logic [  EPOCH_W-1:0] periods_next;
  logic                 deadline_miss;

  assign periods_next  = periods_q + EPOCH_W'(wrap_any);
  assign sec_next      = (!wrap_any || sec_held_q) ? sec_index_q :
      (sec_edge ? '0 : sec_index_q + SEC_W'(1));
  assign count_next    = !wrap_any ? dump_count_q : (dump ? '0 : dump_count_q + PERIODS_W'(1));
  assign deadline_miss = act_q.ctx.deadline_miss || (tick_i > act_q.deadline);

  // ---------------------------------------------------------------------------
  // Capture stage
  // ---------------------------------------------------------------------------
  // The phase arithmetic of a capture and of the job end runs one clock after the
  // mask stage, from operands selected there. The mask-stage counters already
  // hold their end values then, and the next job loads no earlier than four
  // clocks after the end.
  sn_lane_capture_t capture_d;

  always_comb begin
    capture_d               = '0;
    capture_d.hit           = fire && meas_hit;
    capture_d.seq           = meas_epoch_i.seq;
    capture_d.periods       = meas_periods;
    capture_d.phase         = meas_phase;
    capture_d.meas_step     = carr_step_q[meas_pos];
    capture_d.ended         = fire && end_here;
    capture_d.dump          = dump;
    capture_d.need_dump     = need_dump;
    capture_d.faulty        = blk_a_q.faulty;
    capture_d.phantom_end   = phantom_end;
    capture_d.deadline_miss = deadline_miss;
    capture_d.epoch_count   = dump ? dump_count_q + PERIODS_W'(1) : count_next;
    capture_d.end_pos       = end_pos;
    capture_d.end_prompt    = blk_a_q.prompt[end_pos];
    capture_d.end_advance   = blk_a_q.end_advance[end_pos];
    capture_d.end_step      = carr_step_q[end_pos];
    capture_d.chip          = blk_a_q.chip;
    capture_d.carr_base     = blk_a_q.carr_base;
    capture_d.block_start   = blk_a_q.block_start;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_q <= '0;
    end else begin
      capture_q <= capture_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Job end state
  // ---------------------------------------------------------------------------
  sn_lane_end_t                  end_d;
  logic          [ CODE_X_W-1:0] end_sum;
  logic          [CODE_CHIP_W:0] end_chip_sum;
  sn_lane_meas_t                 meas_next;
  logic          [  EPOCH_W-1:0] dump_code_epoch;

  assign end_sum      = capture_q.end_prompt - lead_units;
  assign end_chip_sum = {1'b0, capture_q.chip} + (CODE_CHIP_W + 1)'(capture_q.end_advance);

  always_comb begin
    meas_next = meas_q;
    if (capture_q.hit) begin
      meas_next.valid     = 1'b1;
      meas_next.seq       = capture_q.seq;
      meas_next.periods   = capture_q.periods;
      meas_next.chip      = meas_chip;
      meas_next.code_frac = capture_q.phase[31:0];
      meas_next.carr      = meas_carr;
    end
  end

  assign dump_code_epoch = periods_q - EPOCH_W'(capture_q.epoch_count) +
      EPOCH_W'(meas_next.periods);

  always_comb begin
    end_d = '0;
    end_d.tag = act_q.tag;
    end_d.kind = act_q.kind;
    end_d.chan = act_q.chan;
    end_d.gen = act_q.gen;
    end_d.part = act_q.part;
    end_d.epoch = act_q.epoch;
    end_d.dump = capture_q.need_dump;
    end_d.overrun = capture_q.faulty;
    end_d.stopped = capture_q.faulty || (capture_q.phantom_end && (act_q.kind == KIND_STOP));
    end_d.next_epoch_start = capture_q.dump || capture_q.phantom_end;
    end_d.next_epoch = capture_q.dump ? act_q.epoch + EPOCH_W'(1'b1) : act_q.epoch;
    end_d.end_sample = capture_q.block_start + SIDX_W'(capture_q.end_pos);
    end_d.next_start       = (act_q.kind == KIND_SLEW) ? act_q.next_start :
        (capture_q.faulty ? act_q.start : end_d.end_sample);
    end_d.deadline_miss = capture_q.deadline_miss;

    end_d.meas.valid = meas_next.valid;
    end_d.meas.seq = meas_next.seq;
    end_d.meas.code_epoch = dump_code_epoch;
    end_d.meas.code_chip = meas_next.chip;
    end_d.meas.code_frac = meas_next.code_frac;
    end_d.meas.carr_cycles = meas_next.carr[63:32];
    end_d.meas.carr_frac = meas_next.carr[31:0];

    // A capture in a slewed span has no phases and carries its epoch count
    if (meas_next.chip == '1) begin
      end_d.meas.code_epoch = meas_next.code_frac;
      end_d.meas.code_frac  = '0;
    end
    if (!meas_next.valid) begin
      end_d.meas = '0;
    end

    end_d.ctx = act_q.ctx;
    end_d.ctx.carr_phase = capture_q.carr_base + CARR_W'(signed'(capture_q.end_step));
    end_d.ctx.code_frac = end_sum[31:0];
    end_d.ctx.chip          = (end_chip_sum >= {1'b0, cfg.period}) ?
        CODE_CHIP_W'(end_chip_sum - {1'b0, cfg.period}) : CODE_CHIP_W'(end_chip_sum);
    end_d.ctx.periods = periods_q;
    end_d.ctx.dump_count = dump_count_q;
    end_d.ctx.sec_index = sec_index_q;
    end_d.ctx.noise = noise_q;
    end_d.ctx.meas = capture_q.need_dump ? '0 : meas_next;
    end_d.ctx.deadline_miss = capture_q.need_dump ? 1'b0 : capture_q.deadline_miss;
    if (capture_q.phantom_end) begin
      end_d.ctx = act_q.ctx;
      end_d.ctx.deadline_miss = capture_q.deadline_miss;
    end
  end

  // The integer part of the end phase is taken out by the advance, and the
  // epoch_start flag is replaced by epoch_begin
  logic unused_end_bits;

  assign unused_end_bits = ^{end_sum[CODE_X_W-1:32], act_q.epoch_start, meas_epoch_i.tick,
                             blk_a_q.tag, act_q.code_x, act_q.hold, act_q.pre_advance};

  assign end_valid_o = capture_q.ended;
  assign end_o = end_d;
  assign kill_o = fire && end_here;
  assign kill_tag_o = act_q.tag;

  // Advance for the next block, or to the write-back chip at the job end
  // The advance leaves through a register, so the engine's step logic starts a clock
  // later and every block meets its window one stage further down
  logic [ADVANCE_W-1:0] advance_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      advance_q <= '0;
    end else begin
      advance_q <= !fire ? '0 : (end_here ? blk_a_q.end_advance[end_pos] : blk_a_q.advance);
    end
  end

  assign cs_advance_o = advance_q;

  // ---------------------------------------------------------------------------
  // Mask-stage registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dump_count_q <= '0;
      sec_index_q  <= '0;
      sec_held_q   <= 1'b0;
      periods_q    <= '0;
      armed_q      <= 1'b0;
      noise_q      <= '0;
    end else if (load_i[0]) begin
      dump_count_q <= act_q.ctx.dump_count;
      sec_index_q  <= act_q.ctx.sec_index;
      sec_held_q   <= (act_q.ctx.sec_index == SEC_HELD);
      periods_q    <= act_q.ctx.periods;
      armed_q      <= !act_q.epoch_begin;
      noise_q      <= act_q.ctx.noise;
    end else if (fire) begin
      dump_count_q <= count_next;
      sec_index_q  <= sec_next;
      periods_q    <= periods_next;
      armed_q      <= armed[LANE_BLOCK-1] || unheld[LANE_BLOCK-1];
      noise_q      <= noise_next;
    end
  end

  // Captures land one clock after their block
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meas_q <= '0;
    end else if (load_i[1]) begin
      meas_q <= act_q.ctx.meas;
    end else if (capture_q.hit) begin
      meas_q <= meas_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Tap phases, carrier look-up and block register towards the correlator
  // ---------------------------------------------------------------------------
  localparam int unsigned THIRDS_W = 20;

  typedef logic signed [THIRDS_W-1:0] thirds_t;

  sn_lane_blk_c_t                          blk_c_d;
  sn_lane_blk_c_t                          blk_c_q;
  thirds_t        [PILOT_TAPS-1:0]         offset_thirds;
  logic           [LANE_BLOCK-1:0]         outside;

  // Tap offsets are below one chip, so a tap lies at most one chip from the
  // prompt and only the upper half of the fraction is added. Each tap works on
  // three times its fraction, in units of 2**-48 chip over the 16 bits, because
  // twelfths of a chip are then its top bits. A sum below zero or at twelve
  // twelfths or more moves the tap one chip down or up.
  function automatic thirds_t thirds(input logic [15:0] offset);
    return THIRDS_W'(offset) + THIRDS_W'({offset, 1'b0});
  endfunction

  always_comb begin
    offset_thirds[TAP_VE] = -thirds(cfg.very);
    offset_thirds[TAP_E]  = -thirds(cfg.early);
    offset_thirds[TAP_P]  = '0;
    offset_thirds[TAP_L]  = thirds(cfg.early);
    offset_thirds[TAP_VL] = thirds(cfg.very);

    blk_c_d             = '0;
    blk_c_d.flags.valid = fire;
    blk_c_d.flags.slot  = blk_a_q.slot;
    blk_c_d.flags.first = blk_a_q.first;
    blk_c_d.flags.last  = end_here;
    blk_c_d.flags.dump  = need_dump;
    blk_c_d.integ       = integ;
    blk_c_d.noise_sign  = noise_sign;
    blk_c_d.samples     = blk_a_q.samples;
    blk_c_d.parity      = blk_a_q.chip[0];
    blk_c_d.pilot_mod   = cfg.pilot_mod;
    blk_c_d.data_mod    = cfg.data_mod;
    blk_c_d.pilot_gen   = cfg.pilot_gen;
    blk_c_d.data_gen    = cfg.data_gen;
    for (int unsigned k = 0; k < LANE_BLOCK; k++) begin
      logic    [15:0] upper;
      logic    [15:0] lower;
      logic    [ 1:0] lower_carry;
      thirds_t        prompt_thirds;
      blk_c_d.cos[k] = carrier_cos(blk_a_q.carr_low[k][31:28]);
      blk_c_d.sin[k] = carrier_sin(blk_a_q.carr_low[k][31:28]);
      outside[k]     = 1'b0;

      // Three times the prompt fraction, the lower half entering as its carry,
      // which every tap shares because the offsets have no lower half
      upper          = blk_a_q.prompt[k][31:16];
      lower          = blk_a_q.prompt[k][15:0];
      lower_carry    = 2'(({2'b00, lower} + {1'b0, lower, 1'b0}) >> 16);
      prompt_thirds  = thirds(upper) + THIRDS_W'(lower_carry);

      for (int unsigned t = 0; t < PILOT_TAPS; t++) begin
        thirds_t           sum;
        logic signed [5:0] twelfths;
        logic        [5:0] chip;
        sum      = prompt_thirds + offset_thirds[t];
        twelfths = 6'(sum >>> 14);
        chip     = blk_a_q.prompt[k][CODE_X_W-1:32];
        if (twelfths < 0) begin
          twelfths = twelfths + 6'sd12;
          chip     = chip - 6'd1;
        end else if (twelfths >= 6'sd12) begin
          twelfths = twelfths - 6'sd12;
          chip     = chip + 6'd1;
        end
        blk_c_d.tap_chip[t][k]    = chip[3:0];
        blk_c_d.tap_half[t][k]    = (twelfths >= 6'sd6);
        blk_c_d.tap_twelfth[t][k] = twelfths[3:0];
        if (chip[5:4] != '0) begin
          outside[k] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blk_c_q <= '0;
    end else begin
      blk_c_q <= blk_c_d;
    end
  end

  assign blk_c_o    = blk_c_q;

  assign fire_o     = fire;
  assign end_here_o = end_here;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `SN_ASSERT(a_advance_range, cs_advance_o <= ADVANCE_W'(MAX_ADVANCE))
  `SN_ASSERT(a_one_wrap_per_block, $onehot0(wrap))
  `SN_ASSERT(a_load_after_capture, load_i[0] |-> !capture_q.hit && !capture_q.ended)
  `SN_ASSERT(a_load_copies, load_i == '0 || load_i == '1)
  `SN_ASSERT(a_capture_after_base, capture_q.hit |-> !capture_q.phase[CODE_X_W-1])
  `SN_ASSERT(a_taps_in_window, fire |-> (outside & integ) == '0)
  `SN_ASSERT_KNOWN(a_fire_known, fire)
  `SN_COVER(c_wrap_and_dump, fire && dump)
  `SN_COVER(c_wrap_not_dump, fire && wrap_any && !dump)
  `SN_COVER(c_sec_edge, fire && sec_edge)

endmodule
