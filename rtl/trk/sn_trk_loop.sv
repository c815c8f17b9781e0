// =============================================================================
// sn_trk_loop.sv : loop filters, lock, C/N0, secondary sync, BOC check
// =============================================================================
`include "sn_assert.svh"

module sn_trk_loop
  import sn_pkg::*;
  import sn_build_pkg::*;
  import sn_trk_pkg::*;
(
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            start_i,
    input  logic                                            closed_i,
    input  logic                                            sec_on_i,
    input  logic                [NUM_TAPS-1:0][2*ACC_W-1:0] taps_i,
    input  logic                [  CHAN_W-1:0]              chan_i,
    input  logic                [   GEN_W-1:0]              gen_i,
    input  logic                [ EPOCH_W-1:0]              epoch_i,
    input  logic                [  WORD_W-1:0]              theta_i,
    input  logic signed         [  WORD_W-1:0]              eml_i,
    input  logic                [  WIDE_W-1:0]              prompt_power_i,
    input  logic                [  WIDE_W-1:0]              noise_power_i,
    output logic                                            mul_valid_o,
    output logic signed         [  WORD_W-1:0]              mul_a_o,
    output logic signed         [  WORD_W-1:0]              mul_b_o,
    input  logic                                            mul_done_i,
    input  logic signed         [  WIDE_W-1:0]              product_i,
    output logic                                            div_start_o,
    output logic signed         [  WORD_W-1:0]              div_a_o,
    output logic signed         [  WORD_W-1:0]              div_b_o,
    input  logic                                            div_done_i,
    input  logic signed         [  WORD_W-1:0]              quotient_i,
    output sn_trk_loop_req_t                                loop_o,
    input  logic                                            loop_grant_i,
    input  logic                                            loop_rvalid_i,
    input  logic                [LOOP_SEL_W-1:0]            loop_rword_i,
    input  logic                [  WIDE_W-1:0]              loop_rdata_i,
    output logic                                            done_o,
    output sn_trk_loop_result_t                             result_o
);

  typedef enum logic [4:0] {
    LOOP_IDLE,
    LOOP_READ,
    LOOP_POWERS,
    LOOP_INIT,
    LOOP_AVERAGE_DIFF,
    LOOP_AVERAGE_SHIFT,
    LOOP_AVERAGE,
    LOOP_PHASE,
    LOOP_SNR,
    LOOP_SNR_SCALE,
    LOOP_LOCK,
    LOOP_SECONDARY,
    LOOP_GAINS,
    LOOP_CARRIER_RATE,
    LOOP_CARRIER_FREQ,
    LOOP_CARRIER_OUT,
    LOOP_CARRIER_ROUND,
    LOOP_AID,
    LOOP_CODE_SUM,
    LOOP_CODE_ROUND,
    LOOP_BOC,
    LOOP_BOC_DECIDE,
    LOOP_WRITE,
    LOOP_DONE
  } loop_state_e;

  localparam logic [WIDE_W-1:0] HALF_UNIT = 64'h8000_0000;
  localparam logic [WORD_W-1:0] WORD_MAX = 32'h7fff_ffff;

  loop_state_e              state_q;
  loop_state_e              state_d;

  // ---------------------------------------------------------------------------
  // Dump fields
  // ---------------------------------------------------------------------------
  logic                     closed;
  logic        [CHAN_W-1:0] chan;
  logic signed [WORD_W-1:0] prompt_i;

  function automatic logic signed [WORD_W-1:0] tap(logic [NUM_TAPS-1:0][2*ACC_W-1:0] taps,
                                                   int unsigned index, logic quadrature);
    logic [2*ACC_W-1:0] pair;
    pair = taps[index];
    return quadrature ? WORD_W'($signed(pair[ACC_W-1:0])) : WORD_W'($signed(pair[2*ACC_W-1:ACC_W]));
  endfunction

  assign closed   = closed_i;
  assign chan     = chan_i;
  assign prompt_i = tap(taps_i, TAP_PROMPT, 1'b0);

  // ---------------------------------------------------------------------------
  // Loop bank words
  // ---------------------------------------------------------------------------
  logic         [LOOP_WORD_COUNT-1:0][WIDE_W-1:0] word_q;
  logic         [       LOOP_SEL_W:0]             read_issue_q;
  logic         [       LOOP_SEL_W:0]             read_count_q;
  logic         [       LOOP_SEL_W:0]             write_issue_q;

  // Settings
  sn_trk_ctl_t                                    ctl;
  logic signed  [         WORD_W-1:0]             carr_seed;
  logic         [         WORD_W-1:0]             code_seed;
  logic signed  [         WORD_W-1:0]             aid_ratio;
  logic         [               15:0]             gain_c1;
  logic         [               15:0]             gain_c2;
  logic         [               15:0]             gain_c3;
  logic         [               15:0]             gain_f1;
  logic         [               15:0]             gain_f2;
  logic         [               15:0]             gain_k1;
  logic         [               15:0]             gain_k2;
  logic         [               15:0]             phase_thr;
  logic         [               15:0]             snr_thr;
  logic         [               15:0]             boc_thr;
  logic         [               15:0]             snr_scale;
  logic         [              127:0]             sec_bits;
  sn_trk_tag_t                                    tag;
  sn_trk_misc_t                                   stored_misc;

  assign carr_seed   = word_q[LW_SEEDS][31:0];
  assign code_seed   = word_q[LW_SEEDS][63:32];
  assign ctl         = word_q[LW_CTL][31:0];
  assign aid_ratio   = word_q[LW_CTL][63:32];
  assign gain_c1     = word_q[LW_GAIN_C][15:0];
  assign gain_c2     = word_q[LW_GAIN_C][31:16];
  assign gain_c3     = word_q[LW_GAIN_C][47:32];
  assign gain_f1     = word_q[LW_GAIN_C][63:48];
  assign gain_f2     = word_q[LW_GAIN_F][15:0];
  assign gain_k1     = word_q[LW_GAIN_F][31:16];
  assign gain_k2     = word_q[LW_GAIN_F][47:32];
  assign phase_thr   = word_q[LW_GAIN_F][63:48];
  assign snr_thr     = word_q[LW_GAIN_K][15:0];
  assign boc_thr     = word_q[LW_GAIN_K][31:16];
  assign snr_scale   = word_q[LW_GAIN_K][47:32];
  assign sec_bits    = {28'd0, word_q[LW_SEC_HIGH][35:0], word_q[LW_SEC_LOW]};
  assign tag         = word_q[LW_TAG];
  assign stored_misc = word_q[LW_MISC];

  // ---------------------------------------------------------------------------
  // State of the dump in progress
  // ---------------------------------------------------------------------------
  logic                             cont_q;
  logic signed         [WIDE_W-1:0] freq_q;
  logic signed         [WIDE_W-1:0] freq_step_q;
  logic signed         [WIDE_W-1:0] rate_q;
  logic signed         [WIDE_W-1:0] code_q;
  logic signed         [WIDE_W-1:0] pd_q;
  logic signed         [WIDE_W-1:0] pp_q;
  logic signed         [WIDE_W-1:0] pn_q;
  logic signed         [WIDE_W-1:0] pd_diff_q;
  logic signed         [WIDE_W-1:0] pp_diff_q;
  logic signed         [WIDE_W-1:0] pn_diff_q;
  logic signed         [WIDE_W-1:0] dp_q;
  logic                [WIDE_W-1:0] pve_q;
  logic                [WIDE_W-1:0] pvl_q;
  logic                [WORD_W-1:0] sum_ve_q;
  logic                [WORD_W-1:0] sum_vl_q;
  sn_trk_misc_t                     misc_q;
  logic signed         [WIDE_W-1:0] out_q;
  logic signed         [WIDE_W-1:0] aid_q;
  logic                [WORD_W-1:0] ratio_q;
  logic                [WORD_W-1:0] snr;
  logic                [      15:0] angle16_q;
  sn_trk_loop_result_t              result_q;

  // ---------------------------------------------------------------------------
  // Multiplier issue and capture
  // ---------------------------------------------------------------------------
  localparam int unsigned PRODUCTS = 7;
  localparam int unsigned PROD_SEL_W = 3;

  logic [PROD_SEL_W-1:0]                 mul_issue_q;
  logic [PROD_SEL_W-1:0]                 mul_capture_q;
  logic [  PRODUCTS-1:0][    WIDE_W-1:0] product_q;
  logic [  PRODUCTS-1:0][GAIN_EXP_W-1:0] product_shift;
  logic [PROD_SEL_W-1:0]                 batch_size;
  logic                                  batch_issued;
  logic                                  batch_done;

  // Operands of each batch in issue order
  function automatic logic [WORD_W-1:0] mantissa(logic [GAIN_MANT_W-1:0] gain);
    return WORD_W'(gain);
  endfunction

  // Limit X >> 16 of a non-negative X to a signed 32-bit operand
  function automatic logic [WORD_W-1:0] high_part(logic [WIDE_W-1:16] value);
    if (value[WIDE_W-1:WORD_W+15] != '0) begin
      return WORD_MAX;
    end
    return value[WORD_W+15:16];
  endfunction

  logic signed [15:0] fa_q;
  logic signed [15:0] ep_q;

  always_comb begin
    batch_size    = '0;
    mul_a_o       = '0;
    mul_b_o       = '0;
    product_shift = '0;
    case (state_q)
      LOOP_POWERS: begin
        batch_size = PROD_SEL_W'(5);
        case (mul_issue_q)
          3'd0: begin
            mul_a_o = prompt_i;
            mul_b_o = prompt_i;
          end
          3'd1: begin
            mul_a_o = tap(taps_i, TAP_VERY_EARLY, 1'b0);
            mul_b_o = tap(taps_i, TAP_VERY_EARLY, 1'b0);
          end
          3'd2: begin
            mul_a_o = tap(taps_i, TAP_VERY_EARLY, 1'b1);
            mul_b_o = tap(taps_i, TAP_VERY_EARLY, 1'b1);
          end
          3'd3: begin
            mul_a_o = tap(taps_i, TAP_VERY_LATE, 1'b0);
            mul_b_o = tap(taps_i, TAP_VERY_LATE, 1'b0);
          end
          default: begin
            mul_a_o = tap(taps_i, TAP_VERY_LATE, 1'b1);
            mul_b_o = tap(taps_i, TAP_VERY_LATE, 1'b1);
          end
        endcase
      end
      LOOP_PHASE: begin
        batch_size = PROD_SEL_W'(1);
        mul_a_o    = high_part(pp_q[WIDE_W-1:16]);
        mul_b_o    = WORD_W'(phase_thr);
      end
      LOOP_SNR_SCALE: begin
        batch_size = PROD_SEL_W'(1);
        mul_a_o    = ratio_q;
        mul_b_o    = (snr_scale == '0) ? SNR_UNIT : WORD_W'(snr_scale);
      end
      LOOP_GAINS: begin
        batch_size = PROD_SEL_W'(PRODUCTS);
        case (mul_issue_q)
          3'd0: begin
            mul_a_o = mantissa(gain_c3[GAIN_MANT_W-1:0]);
            mul_b_o = WORD_W'(ep_q);
          end
          3'd1: begin
            mul_a_o = mantissa(gain_f2[GAIN_MANT_W-1:0]);
            mul_b_o = WORD_W'(fa_q);
          end
          3'd2: begin
            mul_a_o = mantissa(gain_c2[GAIN_MANT_W-1:0]);
            mul_b_o = WORD_W'(ep_q);
          end
          3'd3: begin
            mul_a_o = mantissa(gain_f1[GAIN_MANT_W-1:0]);
            mul_b_o = WORD_W'(fa_q);
          end
          3'd4: begin
            mul_a_o = mantissa(gain_c1[GAIN_MANT_W-1:0]);
            mul_b_o = WORD_W'(ep_q);
          end
          3'd5: begin
            mul_a_o = mantissa(gain_k2[GAIN_MANT_W-1:0]);
            mul_b_o = eml_i;
          end
          default: begin
            mul_a_o = mantissa(gain_k1[GAIN_MANT_W-1:0]);
            mul_b_o = eml_i;
          end
        endcase
        product_shift[0] = gain_c3[15:11];
        product_shift[1] = gain_f2[15:11];
        product_shift[2] = gain_c2[15:11];
        product_shift[3] = gain_f1[15:11];
        product_shift[4] = gain_c1[15:11];
        product_shift[5] = gain_k2[15:11];
        product_shift[6] = gain_k1[15:11];
      end
      LOOP_AID: begin
        batch_size = PROD_SEL_W'(1);
        mul_a_o    = result_q.carr_rate - carr_seed;
        mul_b_o    = aid_ratio;
      end
      LOOP_BOC_DECIDE: begin
        batch_size = PROD_SEL_W'(1);
        mul_a_o    = misc_q.sum_prompt;
        mul_b_o    = WORD_W'(boc_thr);
      end
      default: ;
    endcase
  end

  assign batch_issued = (mul_issue_q == batch_size);
  assign batch_done   = batch_issued && (mul_capture_q == batch_size);
  assign mul_valid_o  = (batch_size != '0) && !batch_issued;

  // The core's own products arrive while the engine is idle and are ignored
  logic capture;

  assign capture = mul_done_i && (state_q != LOOP_IDLE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_issue_q   <= '0;
      mul_capture_q <= '0;
    end else if (state_d != state_q) begin
      mul_issue_q   <= '0;
      mul_capture_q <= '0;
    end else begin
      if (mul_valid_o) begin
        mul_issue_q <= mul_issue_q + 1'b1;
      end
      if (capture) begin
        mul_capture_q <= mul_capture_q + 1'b1;
      end
    end
  end

  // Gain exponents are applied as each product arrives
  always_ff @(posedge clk_i) begin
    if (capture) begin
      product_q[mul_capture_q] <= product_i <<< product_shift[mul_capture_q];
    end
  end

  // ---------------------------------------------------------------------------
  // Secondary sync and carrier discriminators
  // ---------------------------------------------------------------------------
  sn_trk_misc_t                     sec_misc;
  logic                             sec_set;
  logic                [ SEC_W-1:0] sec_place;
  logic                             pure_pll;
  logic                [WORD_W-1:0] wiped_angle;
  logic                [WORD_W-1:0] phase_error;
  logic signed         [      15:0] fe16_d;
  logic                             fll_applied;
  logic                             phase_lock_q;

  sn_trk_disc u_disc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .prepare_i    (state_q == LOOP_AVERAGE_SHIFT),
      .sec_length_i (ctl.sec_length),
      .costas_i     (ctl.costas),
      .fll_i        (ctl.fll),
      .sec_bits_i   (sec_bits),
      .misc_i       (misc_q),
      .cont_i       (cont_q),
      .sec_on_i     (sec_on_i),
      .sign_i       (prompt_i[WORD_W-1]),
      .theta_i      (theta_i),
      .theta16_i    (tag.theta16),
      .phase_lock_i (phase_lock_q),
      .misc_o       (sec_misc),
      .sec_set_o    (sec_set),
      .sec_place_o  (sec_place),
      .pure_o       (pure_pll),
      .wiped_angle_o(wiped_angle),
      .phase_error_o(phase_error),
      .fe16_o       (fe16_d),
      .fll_applied_o(fll_applied)
  );

  // ---------------------------------------------------------------------------
  // Loop bank port
  // ---------------------------------------------------------------------------
  logic        [    WIDE_W-1:0] write_data;
  logic        [LOOP_SEL_W-1:0] write_word;
  logic                         write_last;
  sn_trk_tag_t                  new_tag;

  always_comb begin
    new_tag         = '0;
    new_tag.epoch   = epoch_i;
    new_tag.gen     = gen_i;
    new_tag.valid   = closed;
    new_tag.theta16 = angle16_q;
  end

  // Open-loop dumps write the tag word alone
  assign write_word = LOOP_SEL_W'(LW_TAG) + write_issue_q[LOOP_SEL_W-1:0];
  assign write_last = !closed || (write_word == LOOP_SEL_W'(LW_MISC));

  always_comb begin
    case (write_word)
      LOOP_SEL_W'(LW_TAG):  write_data = new_tag;
      LOOP_SEL_W'(LW_FREQ): write_data = freq_q;
      LOOP_SEL_W'(LW_RATE): write_data = rate_q;
      LOOP_SEL_W'(LW_CODE): write_data = code_q;
      LOOP_SEL_W'(LW_PD):   write_data = pd_q;
      LOOP_SEL_W'(LW_PP):   write_data = pp_q;
      LOOP_SEL_W'(LW_PN):   write_data = pn_q;
      LOOP_SEL_W'(LW_BOC):  write_data = {sum_vl_q, sum_ve_q};
      default:              write_data = misc_q;
    endcase
  end

  always_comb begin
    loop_o      = '0;
    loop_o.chan = chan;
    loop_o.gen  = gen_i;
    if (state_q == LOOP_READ && read_issue_q != (LOOP_SEL_W + 1)'(LOOP_WORD_COUNT)) begin
      loop_o.valid = 1'b1;
      loop_o.word  = read_issue_q[LOOP_SEL_W-1:0];
    end else if (state_q == LOOP_WRITE) begin
      loop_o.valid = 1'b1;
      loop_o.write = 1'b1;
      loop_o.word  = write_word;
      loop_o.wdata = write_data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_issue_q  <= '0;
      read_count_q  <= '0;
      write_issue_q <= '0;
    end else begin
      if (state_q == LOOP_IDLE) begin
        read_issue_q  <= '0;
        read_count_q  <= '0;
        write_issue_q <= '0;
      end
      if (loop_o.valid && !loop_o.write && loop_grant_i) begin
        read_issue_q <= read_issue_q + 1'b1;
      end
      if (loop_rvalid_i) begin
        read_count_q <= read_count_q + 1'b1;
      end
      if (loop_o.valid && loop_o.write && loop_grant_i) begin
        write_issue_q <= write_issue_q + 1'b1;
      end
    end
  end

  // Read data returns with its word number, a few clocks after the grant
  always_ff @(posedge clk_i) begin
    if (loop_rvalid_i) begin
      word_q[loop_rword_i] <= loop_rdata_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Arithmetic steps
  // ---------------------------------------------------------------------------
  logic signed [WIDE_W-1:0] pve_d;
  logic signed [WIDE_W-1:0] pvl_d;
  logic signed [WIDE_W-1:0] dp_d;
  logic                     cont_d;
  logic        [       3:0] lock_count_d;
  logic                     good;
  logic        [       7:0] boc_window;
  logic        [       7:0] boc_count_next;
  logic        [WIDE_W-1:0] boc_limit;
  logic signed [WIDE_W-1:0] rounded;
  logic signed [WIDE_W-1:0] signal_power;
  logic                     unused_bits;

  assign dp_d = (product_q[0] << 1) - prompt_power_i;
  assign pve_d = product_q[1] + product_q[2];
  assign pvl_d = product_q[3] + product_q[4];
  assign cont_d = tag.valid && (tag.gen == gen_i) && (tag.epoch == epoch_i - 1'b1) &&
      (epoch_i != '0);

  assign snr = (product_q[0][WIDE_W-1:WORD_W+SNR_FRAC_W-1] != '0) ? WORD_MAX :
      product_q[0][WORD_W+SNR_FRAC_W-1:SNR_FRAC_W];
  assign good = (snr[WORD_W-1:8] >= 24'(snr_thr));
  always_comb begin
    lock_count_d = misc_q.lock_count;
    if (good) begin
      if (misc_q.lock_count != 4'd15) lock_count_d = misc_q.lock_count + 1'b1;
    end else begin
      if (misc_q.lock_count != 4'd0) lock_count_d = misc_q.lock_count - 1'b1;
    end
  end

  assign boc_window = (ctl.boc_window == '0) ? 8'd1 : ctl.boc_window;
  assign boc_count_next = misc_q.boc_count + 1'b1;
  assign boc_limit = product_q[0] >> 8;
  assign rounded = out_q + HALF_UNIT;

  // Reserved setting fields and the bits below a rounding or a shift
  assign unused_bits = ^{ctl.reserved_high, ctl.reserved_mid, ctl.reserved_low, tag.reserved,
                         rounded[WORD_W-1:0], phase_error[15:0], signal_power[15:0],
                         product_q[0][SNR_FRAC_W-1:0], theta_i[15:0],
                         wiped_angle[15:0]};

  always_comb begin
    state_d = state_q;
    case (state_q)
      LOOP_IDLE:          if (start_i) state_d = closed ? LOOP_READ : LOOP_WRITE;
      LOOP_READ: begin
        if (read_count_q == (LOOP_SEL_W + 1)'(LOOP_WORD_COUNT)) state_d = LOOP_POWERS;
      end
      LOOP_POWERS:        if (batch_done) state_d = LOOP_INIT;
      LOOP_INIT:          state_d = LOOP_AVERAGE_DIFF;
      LOOP_AVERAGE_DIFF:  state_d = LOOP_AVERAGE_SHIFT;
      LOOP_AVERAGE_SHIFT: state_d = LOOP_AVERAGE;
      LOOP_AVERAGE:       state_d = LOOP_PHASE;
      LOOP_PHASE:         if (batch_done) state_d = LOOP_SNR;
      LOOP_SNR:           if (div_done_i) state_d = LOOP_SNR_SCALE;
      LOOP_SNR_SCALE:     if (batch_done) state_d = LOOP_LOCK;
      LOOP_LOCK:          state_d = misc_q.code_lock ? LOOP_SECONDARY : LOOP_WRITE;
      LOOP_SECONDARY:     state_d = LOOP_GAINS;
      LOOP_GAINS:         if (batch_done) state_d = LOOP_CARRIER_RATE;
      LOOP_CARRIER_RATE:  state_d = LOOP_CARRIER_FREQ;
      LOOP_CARRIER_FREQ:  state_d = LOOP_CARRIER_OUT;
      LOOP_CARRIER_OUT:   state_d = LOOP_CARRIER_ROUND;
      LOOP_CARRIER_ROUND: state_d = LOOP_AID;
      LOOP_AID:           if (batch_done) state_d = LOOP_CODE_SUM;
      LOOP_CODE_SUM:      state_d = LOOP_CODE_ROUND;
      LOOP_CODE_ROUND:    state_d = LOOP_BOC;
      LOOP_BOC: begin
        if (ctl.boc && !misc_q.holdoff && boc_count_next == boc_window) state_d = LOOP_BOC_DECIDE;
        else state_d = LOOP_WRITE;
      end
      LOOP_BOC_DECIDE:    if (batch_done) state_d = LOOP_WRITE;
      LOOP_WRITE:         if (loop_grant_i && write_last) state_d = LOOP_DONE;
      LOOP_DONE:          state_d = LOOP_IDLE;
      default:            state_d = LOOP_IDLE;
    endcase
  end

  assign div_start_o  = (state_q == LOOP_PHASE) && batch_done;
  assign signal_power = (pp_q > pn_q) ? pp_q - pn_q : '0;
  assign div_a_o      = high_part(signal_power[WIDE_W-1:16]);
  assign div_b_o      = high_part(pn_q[WIDE_W-1:16]);

  always_ff @(posedge clk_i) begin
    case (state_q)
      LOOP_IDLE: begin
        result_q         <= '0;
        result_q.is_null <= 1'b1;
        angle16_q        <= theta_i[31:16];
      end

      // Continuity and initial state
      LOOP_INIT: begin
        cont_q        <= cont_d;
        dp_q          <= dp_d;
        pve_q         <= pve_d;
        pvl_q         <= pvl_d;
        result_q.init <= !cont_d;
        if (cont_d) begin
          freq_q   <= word_q[LW_FREQ];
          rate_q   <= word_q[LW_RATE];
          code_q   <= word_q[LW_CODE];
          pd_q     <= word_q[LW_PD];
          pp_q     <= word_q[LW_PP];
          pn_q     <= word_q[LW_PN];
          sum_ve_q <= word_q[LW_BOC][31:0];
          sum_vl_q <= word_q[LW_BOC][63:32];
          misc_q   <= stored_misc;
        end else begin
          freq_q            <= {carr_seed, 32'd0};
          rate_q            <= '0;
          code_q            <= {code_seed, 32'd0};
          pd_q              <= dp_d;
          pp_q              <= prompt_power_i;
          pn_q              <= noise_power_i;
          sum_ve_q          <= '0;
          sum_vl_q          <= '0;
          misc_q            <= '0;
          misc_q.lock_count <= 4'd15;
          misc_q.code_lock  <= 1'b1;
        end
      end

      // Averages
      LOOP_AVERAGE_DIFF: begin
        pd_diff_q <= dp_q - pd_q;
        pp_diff_q <= prompt_power_i - pp_q;
        pn_diff_q <= noise_power_i - pn_q;
      end
      LOOP_AVERAGE_SHIFT: begin
        pd_diff_q <= pd_diff_q >>> ctl.avg_shift;
        pp_diff_q <= pp_diff_q >>> ctl.avg_shift;
        pn_diff_q <= pn_diff_q >>> ctl.avg_shift;
      end
      LOOP_AVERAGE: begin
        if (cont_q) begin
          pd_q <= pd_q + pd_diff_q;
          pp_q <= pp_q + pp_diff_q;
          pn_q <= pn_q + pn_diff_q;
        end
      end

      // Phase lock
      LOOP_PHASE: begin
        if (batch_done) begin
          phase_lock_q        <= (pd_q >>> 16) > ($signed(product_q[0]) >>> 16);
          result_q.phase_lock <= (pd_q >>> 16) > ($signed(product_q[0]) >>> 16);
        end
      end

      // SNR and code lock
      LOOP_SNR: begin
        if (div_done_i) begin
          ratio_q <= quotient_i;
        end
      end
      LOOP_SNR_SCALE: begin
        if (batch_done) begin
          result_q.snr <= snr;
          misc_q.lock_count <= lock_count_d;
          misc_q.code_lock <= misc_q.code_lock && (lock_count_d != '0);
          result_q.code_lock <= misc_q.code_lock && (lock_count_d != '0);
        end
      end

      // Secondary sync and discriminators
      LOOP_SECONDARY: begin
        misc_q             <= sec_misc;
        result_q.sec_sync  <= sec_misc.sec_sync;
        result_q.sec_index <= misc_q.sec_index;
        result_q.sec_set   <= sec_set;
        result_q.sec_place <= sec_set ? sec_place : '0;
        result_q.fll       <= fll_applied;
        result_q.pll       <= pure_pll;
        fa_q               <= fll_applied ? fe16_d : '0;
        ep_q               <= $signed(phase_error[31:16]);
        angle16_q          <= wiped_angle[31:16];
        result_q.e16       <= phase_error[31:16];
        result_q.fe16      <= fe16_d;
      end

      // Carrier filter
      // The frequency terms are summed a clock early to keep three operands per adder
      LOOP_CARRIER_RATE: begin
        rate_q      <= rate_q + product_q[0] + product_q[1];
        freq_step_q <= product_q[2] + product_q[3];
      end
      LOOP_CARRIER_FREQ: begin
        freq_q <= freq_q + rate_q + freq_step_q;
      end
      LOOP_CARRIER_OUT: begin
        out_q  <= freq_q + product_q[4];
        code_q <= code_q - product_q[5];
      end
      LOOP_CARRIER_ROUND: begin
        result_q.carr_rate <= rounded[63:32];
        result_q.is_null   <= 1'b0;
      end

      // Code filter with carrier aiding
      LOOP_AID: begin
        if (batch_done) begin
          aid_q <= product_q[0];
        end
      end
      LOOP_CODE_SUM: begin
        out_q <= code_q - product_q[6] + aid_q;
      end
      LOOP_CODE_ROUND: begin
        result_q.code_rate <= rounded[63] ? '0 : rounded[63:32];
      end

      // BOC ambiguity check
      LOOP_BOC: begin
        if (ctl.boc) begin
          if (misc_q.holdoff) begin
            misc_q.holdoff    <= 1'b0;
            result_q.boc_skip <= 1'b1;
          end else begin
            sum_ve_q          <= sum_ve_q + WORD_W'(pve_q >> 24);
            sum_vl_q          <= sum_vl_q + WORD_W'(pvl_q >> 24);
            misc_q.sum_prompt <= misc_q.sum_prompt + WORD_W'(prompt_power_i >> 24);
            misc_q.boc_count  <= boc_count_next;
          end
        end
      end
      LOOP_BOC_DECIDE: begin
        if (batch_done) begin
          sum_ve_q          <= '0;
          sum_vl_q          <= '0;
          misc_q.sum_prompt <= '0;
          misc_q.boc_count  <= '0;
          if (WIDE_W'(sum_ve_q) > boc_limit) begin
            result_q.jump  <= -JUMP_W'(8);
            misc_q.holdoff <= 1'b1;
          end else if (WIDE_W'(sum_vl_q) > boc_limit) begin
            result_q.jump  <= JUMP_W'(8);
            misc_q.holdoff <= 1'b1;
          end
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LOOP_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  assign done_o   = (state_q == LOOP_DONE);
  assign result_o = result_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT(StartWhenIdle, start_i |-> state_q == LOOP_IDLE)
  `SN_ASSERT(NoCaptureBeyondBatch, capture |-> 32'(mul_capture_q) < PRODUCTS)
  `SN_ASSERT_KNOWN(StateKnown, state_q)

endmodule
