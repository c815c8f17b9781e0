// =============================================================================
// sn_trk_loop_mul.sv : multiplier batches of the loop engine
// =============================================================================
`include "sn_assert.svh"

module sn_trk_loop_mul
  import sn_pkg::*;
  import sn_trk_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  sn_trk_batch_e                                  batch_i,
    input  logic                                           restart_i,
    input  logic                                           active_i,
    input  logic          [     NUM_TAPS-1:0][2*ACC_W-1:0] taps_i,
    input  logic signed   [       WORD_W-1:0]              eml_i,
    input  logic          [      WIDE_W-1:16]              power_i,
    input  logic          [             15:0]              phase_thr_i,
    input  logic          [       WORD_W-1:0]              ratio_i,
    input  logic          [             15:0]              snr_scale_i,
    input  logic          [LOOP_PRODUCTS-1:0][       15:0] gains_i,
    input  logic signed   [             15:0]              phase_error_i,
    input  logic signed   [             15:0]              freq_error_i,
    input  logic signed   [       WORD_W-1:0]              carr_rate_i,
    input  logic signed   [       WORD_W-1:0]              carr_seed_i,
    input  logic signed   [       WORD_W-1:0]              aid_ratio_i,
    input  logic          [       WORD_W-1:0]              sum_prompt_i,
    input  logic          [             15:0]              boc_thr_i,
    output logic                                           mul_valid_o,
    output logic signed   [       WORD_W-1:0]              mul_a_o,
    output logic signed   [       WORD_W-1:0]              mul_b_o,
    input  logic                                           mul_done_i,
    input  logic signed   [       WIDE_W-1:0]              product_i,
    output logic          [LOOP_PRODUCTS-1:0][ WIDE_W-1:0] products_o,
    output logic                                           done_o
);

  localparam int unsigned PROD_SEL_W = 3;
  localparam logic [WORD_W-1:0] WORD_MAX = 32'h7fff_ffff;

  function automatic logic signed [WORD_W-1:0] tap(logic [NUM_TAPS-1:0][2*ACC_W-1:0] taps,
                                                   int unsigned index, logic quadrature);
    logic [2*ACC_W-1:0] pair;
    pair = taps[index];
    return quadrature ? WORD_W'($signed(pair[ACC_W-1:0])) : WORD_W'($signed(pair[2*ACC_W-1:ACC_W]));
  endfunction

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

  // ---------------------------------------------------------------------------
  // Operand select
  // ---------------------------------------------------------------------------
  logic        [   PROD_SEL_W-1:0]                 issue_q;
  logic        [   PROD_SEL_W-1:0]                 capture_q;
  logic        [   PROD_SEL_W-1:0]                 batch_size;
  logic                                            batch_issued;
  logic                                            issue;
  logic                                            capture;
  logic signed [       WORD_W-1:0]                 operand_a;
  logic signed [       WORD_W-1:0]                 operand_b;
  logic        [LOOP_PRODUCTS-1:0][GAIN_EXP_W-1:0] product_shift;

  always_comb begin
    batch_size = '0;
    operand_a  = '0;
    operand_b  = '0;
    case (batch_i)
      BATCH_POWERS: begin
        batch_size = PROD_SEL_W'(5);
        case (issue_q)
          3'd0: begin
            operand_a = tap(taps_i, TAP_PROMPT, 1'b0);
            operand_b = tap(taps_i, TAP_PROMPT, 1'b0);
          end
          3'd1: begin
            operand_a = tap(taps_i, TAP_VERY_EARLY, 1'b0);
            operand_b = tap(taps_i, TAP_VERY_EARLY, 1'b0);
          end
          3'd2: begin
            operand_a = tap(taps_i, TAP_VERY_EARLY, 1'b1);
            operand_b = tap(taps_i, TAP_VERY_EARLY, 1'b1);
          end
          3'd3: begin
            operand_a = tap(taps_i, TAP_VERY_LATE, 1'b0);
            operand_b = tap(taps_i, TAP_VERY_LATE, 1'b0);
          end
          default: begin
            operand_a = tap(taps_i, TAP_VERY_LATE, 1'b1);
            operand_b = tap(taps_i, TAP_VERY_LATE, 1'b1);
          end
        endcase
      end
      BATCH_PHASE: begin
        batch_size = PROD_SEL_W'(1);
        operand_a  = high_part(power_i);
        operand_b  = WORD_W'(phase_thr_i);
      end
      BATCH_SNR: begin
        batch_size = PROD_SEL_W'(1);
        operand_a  = ratio_i;
        operand_b  = (snr_scale_i == '0) ? SNR_UNIT : WORD_W'(snr_scale_i);
      end
      BATCH_GAINS: begin
        batch_size = PROD_SEL_W'(LOOP_PRODUCTS);
        case (issue_q)
          3'd0, 3'd2, 3'd4: begin
            operand_a = mantissa(gains_i[issue_q][GAIN_MANT_W-1:0]);
            operand_b = WORD_W'(phase_error_i);
          end
          3'd1, 3'd3: begin
            operand_a = mantissa(gains_i[issue_q][GAIN_MANT_W-1:0]);
            operand_b = WORD_W'(freq_error_i);
          end
          3'd5: begin
            operand_a = mantissa(gains_i[5][GAIN_MANT_W-1:0]);
            operand_b = eml_i;
          end
          default: begin
            operand_a = mantissa(gains_i[6][GAIN_MANT_W-1:0]);
            operand_b = eml_i;
          end
        endcase
      end
      BATCH_AID: begin
        batch_size = PROD_SEL_W'(1);
        operand_a  = carr_rate_i - carr_seed_i;
        operand_b  = aid_ratio_i;
      end
      BATCH_BOC: begin
        batch_size = PROD_SEL_W'(1);
        operand_a  = sum_prompt_i;
        operand_b  = WORD_W'(boc_thr_i);
      end
      default: ;
    endcase
  end

  for (genvar i = 0; i < LOOP_PRODUCTS; i++) begin : g_shift
    assign product_shift[i] = (batch_i == BATCH_GAINS) ? gains_i[i][15:11] : '0;
  end

  assign batch_issued = (issue_q == batch_size);
  assign done_o       = batch_issued && (capture_q == batch_size);
  assign issue        = (batch_size != '0) && !batch_issued;

  // The core's own products arrive while the engine is idle and are ignored
  assign capture      = mul_done_i && active_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q   <= '0;
      capture_q <= '0;
    end else if (restart_i) begin
      issue_q   <= '0;
      capture_q <= '0;
    end else begin
      if (issue) begin
        issue_q <= issue_q + 1'b1;
      end
      if (capture) begin
        capture_q <= capture_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Operand register
  // ---------------------------------------------------------------------------
  // Operands leave through a register, so the select and the aiding subtraction
  // end here and only the core's two-way select lies before the multiplier.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_valid_o <= 1'b0;
    end else begin
      mul_valid_o <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      mul_a_o <= operand_a;
      mul_b_o <= operand_b;
    end
  end

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------
  // Gain exponents are applied as each product arrives
  always_ff @(posedge clk_i) begin
    if (capture) begin
      products_o[capture_q] <= product_i <<< product_shift[capture_q];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT(NoCaptureBeyondBatch, capture |-> 32'(capture_q) < LOOP_PRODUCTS)
  `SN_ASSERT(NoRestartWithIssue, restart_i |-> !issue && !mul_valid_o)
  `SN_ASSERT_KNOWN(ValidKnown, mul_valid_o)

endmodule
