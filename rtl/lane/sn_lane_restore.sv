// =============================================================================
// sn_lane_restore.sv : job restore and epoch-start preparation
// =============================================================================
`include "sn_assert.svh"

module sn_lane_restore
  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_lane_pkg::*;
  import sn_ctx_pkg::sn_ctx_cmd_beat_t;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  sn_job_t        job_i,
    output logic           job_ready_o,
    input  sn_ctx_beat_t   beat_i,
    output logic           beat_ready_o,
    input  sn_meas_epoch_t meas_epoch_i,
    input  logic           cs_next_loaded_i,
    output sn_ctx_beat_t   cs_restore_o,
    output logic           restoring_o,
    output logic           fetch_push_o,
    output logic           next_valid_o,
    output sn_lane_job_t   next_o,
    output logic           sec_load_o,
    output logic [GENS-1:0][SEC_W-1:0] sec_place_o,
    input  logic           take_i
);

  localparam int unsigned LANE_WORDS = 8;
  localparam int unsigned CS_FIRST = 16;
  localparam int unsigned CS_STRIDE = 12;

  `SN_STATIC_ASSERT(g_cmd_fits, $bits(sn_ctx_cmd_beat_t) == CTX_BEAT_W)
  `SN_STATIC_ASSERT(g_ctx_fits, $bits(sn_lane_ctx_t) == LANE_STATE_W)

  typedef enum logic [2:0] {
    REST_IDLE,
    REST_BEATS,
    REST_PREP,
    REST_REDUCE,
    REST_PLACE,
    REST_MUL,
    REST_READY
  } rest_state_e;

  // ---------------------------------------------------------------------------
  // Restore registers
  // ---------------------------------------------------------------------------
  rest_state_e                                          state_q;
  rest_state_e                                          state_d;
  sn_job_t                                              job_q;
  logic             [       TAG_W-1:0]                  tag_q;
  logic             [  LANE_WORDS-1:0][           31:0] words_q;
  logic             [        GENS-1:0][CODE_CHIP_W-1:0] gen_period_q;
  logic             [        GENS-1:0][      SEC_W-1:0] gen_sec_q;
  logic                                                 interleave_q;
  sn_ctx_cmd_beat_t                                     cmd_beat_q;
  sn_lane_job_t                                         record_q;
  sn_lane_job_t                                         record_d;
  logic                                                 push_q;

  logic                                                 beat_take;

  // Jobs are refused while the lane is in reset, as the restore state reads idle there
  logic                                                 alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign job_ready_o = alive_q && (state_q == REST_IDLE) && !cs_next_loaded_i;
  assign beat_ready_o = (state_q == REST_BEATS);
  assign beat_take    = beat_i.valid && beat_ready_o;
  // A restore counts until its job is ready, because the code engine takes its next
  // context at any start once the command beat has passed
  assign restoring_o  = (state_q != REST_IDLE) && (state_q != REST_READY);

  assign cs_restore_o = beat_take ? beat_i : '0;

  // ---------------------------------------------------------------------------
  // Beat capture
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q        <= '0;
      tag_q        <= '0;
      words_q      <= '0;
      gen_period_q <= '0;
      gen_sec_q    <= '0;
      interleave_q <= 1'b0;
      cmd_beat_q   <= '0;
    end else begin
      if (job_i.valid && job_ready_o) begin
        job_q <= job_i;
        tag_q <= tag_q + TAG_W'(1);
      end

      if (beat_take) begin
        case (beat_i.kind)
          BEAT_CFG: begin
            if (beat_i.index == 4'd0) begin
              words_q <= beat_i.data;
            end
            for (int unsigned g = 0; g < GENS; g++) begin
              if (32'(beat_i.index) == (CS_FIRST + CS_STRIDE * g) / 8) begin
                gen_sec_q[g] <= beat_i.data[32*((CS_FIRST+CS_STRIDE*g)%8)+8+:SEC_W];
              end
              if (32'(beat_i.index) == (CS_FIRST + CS_STRIDE * g + 1) / 8) begin
                gen_period_q[g] <= beat_i.data[32*((CS_FIRST+CS_STRIDE*g+1)%8)+:CODE_CHIP_W];
              end
            end
            if (32'(beat_i.index) == CS_FIRST / 8) begin
              interleave_q <= beat_i.data[32*(CS_FIRST%8)+31];
            end
          end
          // Lane state beats go to the record
          BEAT_LANE: begin
          end
          default: begin
            cmd_beat_q <= beat_i.data;
          end
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Configuration decode
  // ---------------------------------------------------------------------------
  sn_lane_cfg_t                 cfg;
  logic         [          1:0] epoch_gen;
  logic         [PERIODS_W-1:0] dump_word;

  function automatic sn_lane_mod_e mod_of(input logic [2:0] code);
    return (code > 3'd4) ? MOD_BPSK : sn_lane_mod_e'(code);
  endfunction

  always_comb begin
    cfg              = '0;
    epoch_gen        = words_q[0][13:12];
    dump_word        = words_q[6][PERIODS_W-1:0];
    cfg.pilot_mod    = mod_of(words_q[0][2:0]);
    cfg.data_mod     = mod_of(words_q[0][6:4]);
    cfg.pilot_gen    = words_q[0][9:8];
    cfg.data_gen     = words_q[0][11:10];
    cfg.sec_align    = words_q[0][16];
    cfg.early        = words_q[5][15:0];
    cfg.very         = words_q[5][31:16];
    cfg.lead         = (cfg.very > cfg.early) ? cfg.very : cfg.early;
    cfg.dump_periods = (dump_word == '0) ? PERIODS_W'(1) : dump_word;
    cfg.period       = gen_period_q[epoch_gen];
    if (interleave_q && (epoch_gen == 2'd0)) begin
      cfg.period = gen_period_q[0] << 1;
    end
    cfg.sec_length = gen_sec_q[epoch_gen];
  end

  // ---------------------------------------------------------------------------
  // Epoch-start preparation
  // ---------------------------------------------------------------------------
  sn_lane_ctx_t                 restored;
  sn_lane_ctx_t                 base;
  logic                         fresh;
  logic                         command_ok;
  logic                         update_ok;
  logic                         apply;
  logic                         closed;
  logic                         switch_on;
  logic signed  [   JUMP_W-1:0] jump_raw;
  logic signed  [   JUMP_W-1:0] jump;
  logic         [ CODE_X_W-1:0] prompt_start;
  logic         [ CODE_X_W-1:0] jump_units;
  logic         [ CODE_X_W-1:0] jumped;
  logic         [   JUMP_W-1:0] jump_size;
  logic         [         42:0] hold_request;
  logic         [         42:0] hold_limit;
  logic         [CODE_CHIP_W:0] chip_sum;

  assign restored = record_q.ctx;
  assign fresh    = (restored.noise == '0);

  always_comb begin
    base = restored;
    if (fresh) begin
      base            = '0;
      base.carr_phase = {32'h0, words_q[2]};
      base.carr_rate  = words_q[1];
      base.code_rate  = words_q[3][30:0];
      base.code_frac  = words_q[4];
      base.noise      = (words_q[7][NOISE_W-1:0] == '0) ? NOISE_W'(1) : words_q[7][NOISE_W-1:0];
      base.mode       = MODE_OPEN;
      base.sec_index  = words_q[0][17] ? SEC_HELD : '0;
    end
  end

  always_comb begin
    record_d             = '0;
    record_d.tag         = tag_q;
    record_d.kind        = KIND_RUN;
    record_d.chan        = job_q.chan;
    record_d.gen         = job_q.gen;
    record_d.part        = job_q.part;
    record_d.band        = job_q.band;
    record_d.start       = job_q.start;
    record_d.next_start  = job_q.start;
    record_d.deadline    = job_q.deadline;
    record_d.epoch_start = job_q.epoch_start;
    record_d.epoch       = job_q.epoch;
    record_d.cfg         = cfg;
    record_d.ctx         = base;

    // The store delivers the command of this epoch and the update of epoch - 2
    command_ok           = cmd_beat_q.cmd.valid;
    update_ok            = cmd_beat_q.update.valid && !cmd_beat_q.update.is_null;
    apply                = job_q.epoch_start && !base.prepared;
    jump_raw             = '0;

    // Mode, rates and phase, once per epoch
    if (apply && command_ok && cmd_beat_q.cmd.set_mode) begin
      record_d.ctx.mode = cmd_beat_q.cmd.mode;
    end
    closed = (record_d.ctx.mode == MODE_CLOSED);

    switch_on            = apply && closed && update_ok && cmd_beat_q.update.sec_set;

    if (apply) begin
      if (closed && update_ok) begin
        record_d.ctx.carr_rate = cmd_beat_q.update.carr_rate;
        record_d.ctx.code_rate = cmd_beat_q.update.code_rate[30:0];
        jump_raw               = cmd_beat_q.update.jump_sixteenths;
      end
      if (command_ok && cmd_beat_q.cmd.set_carr_rate) begin
        record_d.ctx.carr_rate = cmd_beat_q.cmd.carr_rate;
      end
      if (command_ok && cmd_beat_q.cmd.set_code_rate) begin
        record_d.ctx.code_rate = cmd_beat_q.cmd.code_rate[30:0];
      end
      if (command_ok && cmd_beat_q.cmd.set_carr_phase) begin
        record_d.ctx.carr_phase[31:0] = cmd_beat_q.cmd.carr_phase;
      end
      if (command_ok && cmd_beat_q.cmd.jump) begin
        jump_raw = cmd_beat_q.cmd.jump_sixteenths;
      end
      if (command_ok && cmd_beat_q.cmd.stop) begin
        record_d.kind = KIND_STOP;
      end else if (command_ok && cmd_beat_q.cmd.slew) begin
        record_d.kind       = KIND_SLEW;
        record_d.next_start = job_q.start + SIDX_W'(cmd_beat_q.cmd.slew_samples);
      end
    end

    if (jump_raw > JUMP_W'(signed'(JUMP_LIMIT))) begin
      jump = JUMP_W'(signed'(JUMP_LIMIT));
    end else if (jump_raw < -JUMP_W'(signed'(JUMP_LIMIT))) begin
      jump = -JUMP_W'(signed'(JUMP_LIMIT));
    end else begin
      jump = jump_raw;
    end

    // A slew keeps the epoch start and its jump for the job that follows
    if (base.prepared) begin
      jump = base.jump;
    end
    record_d.ctx.prepared = (record_d.kind == KIND_SLEW);
    record_d.ctx.jump     = (record_d.kind == KIND_SLEW) ? jump : '0;
    record_d.epoch_begin  = (record_d.kind == KIND_RUN) && (job_q.epoch_start || base.prepared);

    // Code phase of the first sample, prompt relative to the engine chip
    prompt_start          = CODE_X_W'({base.code_frac}) + CODE_X_W'({cfg.lead, 16'h0});
    jump_units            = CODE_X_W'(signed'(jump)) <<< 28;
    jumped                = CODE_X_W'({base.code_frac}) + jump_units;
    jump_size             = -jump;
    hold_request          = 43'(jump_size) << 28;
    hold_limit            = (43'(record_d.ctx.code_rate) << 11) - 43'(record_d.ctx.code_rate);
    chip_sum              = '0;

    record_d.code_x       = prompt_start;
    if (record_d.epoch_begin && jump > 0) begin
      record_d.pre_advance = ADVANCE_W'(jumped[CODE_X_W-1:32]);
      record_d.code_x = CODE_X_W'({jumped[31:0]}) + CODE_X_W'({cfg.lead, 16'h0});
      chip_sum = {1'b0, base.chip} + (CODE_CHIP_W + 1)'(record_d.pre_advance);
      record_d.ctx.chip    = (chip_sum >= {1'b0, cfg.period}) ?
          CODE_CHIP_W'(chip_sum - {1'b0, cfg.period}) : CODE_CHIP_W'(chip_sum);
    end
    if (record_d.epoch_begin && jump < 0) begin
      record_d.hold = CODE_X_W'((hold_request < hold_limit) ? hold_request : hold_limit);
    end
  end

  // ---------------------------------------------------------------------------
  // Secondary index placement
  // ---------------------------------------------------------------------------
  // The update's index is reduced modulo each generator's secondary length by
  // restoring division, one quotient bit per clock from bit 6 down, only for an
  // epoch start that switches.
  logic [ 2:0]                  reduce_step_q;
  logic [GENS-1:0][  SEC_W-1:0] remainder_q;
  logic                         engine_behind_q;
  logic [GENS-1:0][  SEC_W-1:0] placed;
  logic                         sec_load_q;
  logic [GENS-1:0][  SEC_W-1:0] sec_place_q;
  logic [GENS-1:0]              reduce_fits;

  always_comb begin
    for (int unsigned g = 0; g < GENS; g++) begin
      reduce_fits[g] = (14'(remainder_q[g]) >= (14'(gen_sec_q[g]) << reduce_step_q));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sec_load_q  <= 1'b0;
      sec_place_q <= '0;
    end else if (state_q == REST_PREP) begin
      sec_load_q  <= 1'b0;
      sec_place_q <= '0;
    end else if (state_q == REST_PLACE) begin
      sec_load_q  <= 1'b1;
      sec_place_q <= placed;
    end
  end

  assign sec_load_o  = sec_load_q;
  assign sec_place_o = sec_place_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reduce_step_q   <= '0;
      remainder_q     <= '0;
      engine_behind_q <= 1'b0;
    end else if (state_q == REST_PREP) begin
      reduce_step_q   <= 3'd6;
      remainder_q     <= {GENS{cmd_beat_q.update.sec_index}};
      engine_behind_q <= (base.chip != '0);
    end else if (state_q == REST_REDUCE) begin
      reduce_step_q <= reduce_step_q - 3'd1;
      for (int unsigned g = 0; g < GENS; g++) begin
        if (reduce_fits[g]) begin
          remainder_q[g] <= remainder_q[g] - (gen_sec_q[g] << reduce_step_q);
        end
      end
    end
  end

  // An engine that is still in the period before the epoch's first prompt chip
  // takes the index before the placed one, and its next wrap advances it
  always_comb begin
    for (int unsigned g = 0; g < GENS; g++) begin
      if (gen_sec_q[g] <= SEC_W'(1)) begin
        placed[g] = '0;
      end else if (engine_behind_q) begin
        placed[g] = (remainder_q[g] == '0) ? gen_sec_q[g] - SEC_W'(1) : remainder_q[g] - SEC_W'(1);
      end else begin
        placed[g] = remainder_q[g];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Measurement epoch of the job's band
  // ---------------------------------------------------------------------------
  // The epoch is taken into flops and its offset from the job start is formed in
  // a second stage, so the input port meets no arithmetic. Both stages settle
  // during the beats, as the job header is held from its take on.
  logic              epoch_valid_q;
  logic [      15:0] epoch_seq_q;
  logic [SIDX_W-1:0] epoch_sample_q;
  logic              offset_valid_q;
  logic [      15:0] offset_seq_q;
  logic [  SIDX_W:0] offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_valid_q  <= 1'b0;
      epoch_seq_q    <= '0;
      epoch_sample_q <= '0;
      offset_valid_q <= 1'b0;
      offset_seq_q   <= '0;
      offset_q       <= '0;
    end else begin
      epoch_valid_q  <= meas_epoch_i.valid;
      epoch_seq_q    <= meas_epoch_i.seq;
      epoch_sample_q <= meas_epoch_i.sample[job_q.band];
      offset_valid_q <= epoch_valid_q;
      offset_seq_q   <= epoch_seq_q;
      offset_q       <= {1'b0, epoch_sample_q} - {1'b0, job_q.start};
    end
  end

  // ---------------------------------------------------------------------------
  // Captures in a slewed span
  // ---------------------------------------------------------------------------
  // A slewed span has no code or carrier phase, so an epoch in it gets a
  // capture without phases, marked by a chip of all ones. The slew job
  // captures the epoch it sees in its span, and it leaves the sequence number
  // it saw in the context, so that the next job can capture the epochs
  // published while the channel waited. The count of epochs that a capture
  // stands for is kept in its code fraction.
  logic              epoch_before;
  logic              epoch_in_slew;
  logic              seen_valid;
  logic [      15:0] seen_seq;
  logic              seen_captured;
  logic              epoch_newer;
  logic              missed_before;
  logic [      15:0] late_seq;
  logic [      15:0] late_gap;
  sn_lane_meas_t     slew_meas;
  sn_lane_meas_t     late_meas;

  assign epoch_before  = offset_q[SIDX_W];
  assign epoch_in_slew = offset_valid_q && !epoch_before &&
      (offset_q[SIDX_W-1:0] < SIDX_W'(cmd_beat_q.cmd.slew_samples));

  // What the slew job saw, read back in the job that follows it
  assign seen_valid    = base.meas.periods[0];
  assign seen_seq      = base.meas.seq;
  assign seen_captured = base.meas.valid;
  assign epoch_newer   = offset_valid_q && (!seen_valid || (offset_seq_q != seen_seq));
  assign missed_before = epoch_newer && !epoch_before &&
      (seen_valid ? (offset_seq_q - seen_seq >= 16'd2) : (offset_seq_q != '0));
  assign late_seq      = epoch_before ? offset_seq_q : offset_seq_q - 16'd1;
  assign late_gap      = late_seq - seen_seq;

  always_comb begin
    slew_meas              = '0;
    slew_meas.valid        = epoch_in_slew;
    slew_meas.seq          = offset_valid_q ? offset_seq_q : '0;
    slew_meas.periods[0]   = offset_valid_q;
    slew_meas.chip         = epoch_in_slew ? '1 : '0;
    slew_meas.code_frac[0] = epoch_in_slew;

    late_meas = base.meas;
    late_meas.periods = '0;
    if ((epoch_newer && epoch_before) || missed_before) begin
      late_meas.valid     = 1'b1;
      late_meas.seq       = late_seq;
      late_meas.chip      = '1;
      late_meas.code_frac = seen_valid ? 32'(late_gap) + 32'(seen_captured) :
          32'(late_seq) + 32'd1;
      late_meas.carr      = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Slew product and carrier advance
  // ---------------------------------------------------------------------------
  logic        slew_start;
  logic        advance_busy;
  logic [63:0] advance_product;

  assign slew_start = (state_q == REST_PREP) && (record_d.kind == KIND_SLEW);

  sn_lane_mul u_advance_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (slew_start),
      .a_i      (cmd_beat_q.cmd.slew_samples),
      .b_i      (record_d.ctx.carr_rate),
      .busy_o   (advance_busy),
      .product_o(advance_product)
  );

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    case (state_q)
      REST_IDLE:  if (job_i.valid && job_ready_o) state_d = REST_BEATS;
      REST_BEATS: if (beat_take && beat_i.last) state_d = REST_PREP;
      REST_PREP: begin
        if (switch_on) state_d = REST_REDUCE;
        else state_d = (record_d.kind == KIND_SLEW) ? REST_MUL : REST_READY;
      end
      REST_REDUCE: if (reduce_step_q == '0) state_d = REST_PLACE;
      REST_PLACE:  state_d = (record_q.kind == KIND_SLEW) ? REST_MUL : REST_READY;
      REST_MUL:   if (!advance_busy) state_d = REST_READY;
      REST_READY: if (take_i) state_d = REST_IDLE;
      default:    state_d = REST_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= REST_IDLE;
      record_q       <= '0;
      push_q         <= 1'b0;
    end else begin
      state_q <= state_d;
      push_q  <= (state_q == REST_PREP) && (record_d.kind == KIND_RUN);
      // The record's context holds the lane state beats, as it is free from the
      // take of the previous job until the preparation
      if (beat_take && (beat_i.kind == BEAT_LANE) && (32'(beat_i.index) < LANE_BEATS)) begin
        record_q.ctx[CTX_BEAT_W*beat_i.index+:CTX_BEAT_W] <= beat_i.data;
      end
      if (state_q == REST_PREP) begin
        record_q <= record_d;
        if (record_d.kind == KIND_SLEW) begin
          record_q.ctx.meas <= slew_meas;
        end else if (base.prepared) begin
          record_q.ctx.meas <= late_meas;
        end
      end
      if (state_q == REST_PLACE) begin
        record_q.ctx.sec_index <= (gen_sec_q[epoch_gen] <= SEC_W'(1)) ? '0 :
            remainder_q[epoch_gen];
      end
      if (state_q == REST_MUL && state_d == REST_READY) begin
        record_q.ctx.carr_phase <= record_q.ctx.carr_phase + advance_product;
      end
    end
  end

  assign next_valid_o = (state_q == REST_READY);
  assign next_o       = record_q;
  assign fetch_push_o = push_q;

  // Fields that the lane does not use: the header valid, the epoch tick and the beat padding
  logic unused_fields;

  assign unused_fields = ^{job_q.valid, meas_epoch_i.tick, cmd_beat_q.reserved,
                           cmd_beat_q.update.gen};

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `SN_ASSERT(a_take_only_ready, take_i |-> next_valid_o)
  `SN_ASSERT(a_beat_order, beat_take && beat_i.last |-> beat_i.kind == BEAT_CMD)
  `SN_ASSERT(a_pre_advance_range, record_d.pre_advance <= ADVANCE_W'(MAX_ADVANCE))
  `SN_ASSERT_HANDSHAKE(a_job_handshake, job_i.valid, job_ready_o, job_i)
  `SN_ASSERT_HANDSHAKE(a_beat_handshake, beat_i.valid, beat_ready_o, beat_i)
  `SN_ASSERT_KNOWN(a_state_known, state_q)

endmodule
