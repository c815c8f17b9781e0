// =============================================================================
// sn_acq_fft_rotate.sv : pipelined twiddle multiplier between stage pairs
// =============================================================================
`include "sn_assert.svh"

module sn_acq_fft_rotate
  import sn_acq_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   step_i,
    input  logic [FFT_INDEX_W-1:0] angle_i,
    input  logic                   inverse_i,
    input  sn_acq_cplx_t           data_i,
    output sn_acq_cplx_t           data_o
);

  // ---------------------------------------------------------------------------
  // Octant fold
  // ---------------------------------------------------------------------------
  logic [2:0]  octant;
  logic [10:0] offset;
  logic [11:0] rom_index;

  assign octant    = angle_i[13:11];
  assign offset    = angle_i[10:0];
  assign rom_index = octant[0] ? 12'(TWIDDLE_OCT) - 12'(offset) : 12'(offset);

  logic [11:0]  index_q;
  logic [2:0]   octant_q;
  logic         inverse_q;
  sn_acq_cplx_t data_q;

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      index_q   <= rom_index;
      octant_q  <= octant;
      inverse_q <= inverse_i;
      data_q    <= data_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Table lookup
  // ---------------------------------------------------------------------------
  logic [14:0]  rom_cos;
  logic [14:0]  rom_sin;
  logic [14:0]  cos_magnitude_q;
  logic [14:0]  sin_magnitude_q;
  logic [2:0]   octant_2q;
  logic         inverse_2q;
  sn_acq_cplx_t data_2q;

  sn_acq_twiddle_rom u_rom (
      .index_i(index_q),
      .cos_o  (rom_cos),
      .sin_o  (rom_sin)
  );

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      cos_magnitude_q <= rom_cos;
      sin_magnitude_q <= rom_sin;
      octant_2q       <= octant_q;
      inverse_2q      <= inverse_q;
      data_2q         <= data_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Octant signs
  // ---------------------------------------------------------------------------
  logic signed [TWIDDLE_W-1:0] cosine;
  logic signed [TWIDDLE_W-1:0] sine;

  always_comb begin
    logic        swap;
    logic        cos_negative;
    logic        sin_negative;
    logic [14:0] cos_magnitude;
    logic [14:0] sin_magnitude;
    swap          = (octant_2q == 3'd1) || (octant_2q == 3'd2) || (octant_2q == 3'd5) ||
                    (octant_2q == 3'd6);
    cos_negative  = (octant_2q >= 3'd2) && (octant_2q <= 3'd5);
    sin_negative  = octant_2q[2] ^ inverse_2q;
    cos_magnitude = swap ? sin_magnitude_q : cos_magnitude_q;
    sin_magnitude = swap ? cos_magnitude_q : sin_magnitude_q;
    cosine        = cos_negative ? -TWIDDLE_W'(cos_magnitude) : TWIDDLE_W'(cos_magnitude);
    sine          = sin_negative ? -TWIDDLE_W'(sin_magnitude) : TWIDDLE_W'(sin_magnitude);
  end

  logic signed  [TWIDDLE_W-1:0] cosine_q;
  logic signed  [TWIDDLE_W-1:0] sine_q;
  sn_acq_cplx_t                 data_3q;

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      cosine_q <= cosine;
      sine_q   <= sine;
      data_3q  <= data_2q;
    end
  end

  // ---------------------------------------------------------------------------
  // Partial products
  // ---------------------------------------------------------------------------
  // Each product is split at bit 8 of the twiddle and the halves are added
  // in the next clock, because a whole 16 x 16 product misses the period.
  // An inverse transform negated the sine above, so both directions share
  // (x + jy)(c - js).
  localparam int unsigned HIGH_W = FFT_DATA_W + 8;
  localparam int unsigned LOW_W  = FFT_DATA_W + 9;

  function automatic logic signed [HIGH_W-1:0] high_part(input logic signed [FFT_DATA_W-1:0] x,
                                                        input logic signed [7:0] c_high);
    return x * c_high;
  endfunction

  function automatic logic signed [LOW_W-1:0] low_part(input logic signed [FFT_DATA_W-1:0] x,
                                                      input logic [7:0] c_low);
    return x * $signed({1'b0, c_low});
  endfunction

  logic signed [HIGH_W-1:0] re_cos_high_q;
  logic signed [HIGH_W-1:0] im_sin_high_q;
  logic signed [HIGH_W-1:0] im_cos_high_q;
  logic signed [HIGH_W-1:0] re_sin_high_q;
  logic signed [ LOW_W-1:0] re_cos_low_q;
  logic signed [ LOW_W-1:0] im_sin_low_q;
  logic signed [ LOW_W-1:0] im_cos_low_q;
  logic signed [ LOW_W-1:0] re_sin_low_q;

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      re_cos_high_q <= high_part(data_3q.re, cosine_q[15:8]);
      im_sin_high_q <= high_part(data_3q.im, sine_q[15:8]);
      im_cos_high_q <= high_part(data_3q.im, cosine_q[15:8]);
      re_sin_high_q <= high_part(data_3q.re, sine_q[15:8]);
      re_cos_low_q  <= low_part(data_3q.re, cosine_q[7:0]);
      im_sin_low_q  <= low_part(data_3q.im, sine_q[7:0]);
      im_cos_low_q  <= low_part(data_3q.im, cosine_q[7:0]);
      re_sin_low_q  <= low_part(data_3q.re, sine_q[7:0]);
    end
  end

  // ---------------------------------------------------------------------------
  // Sum and round
  // ---------------------------------------------------------------------------
  localparam int unsigned SUM_W = FFT_DATA_W + TWIDDLE_W + 2;
  localparam logic signed [SUM_W-1:0] HALF = SUM_W'(1) <<< (TWIDDLE_FRAC - 1);

  logic signed [SUM_W-1:0] re_sum;
  logic signed [SUM_W-1:0] im_sum;

  assign re_sum = (SUM_W'(re_cos_high_q) <<< 8) + SUM_W'(re_cos_low_q) +
                  (SUM_W'(im_sin_high_q) <<< 8) + SUM_W'(im_sin_low_q) + HALF;
  assign im_sum = (SUM_W'(im_cos_high_q) <<< 8) + SUM_W'(im_cos_low_q) -
                  (SUM_W'(re_sin_high_q) <<< 8) - SUM_W'(re_sin_low_q) + HALF;

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      data_o.re <= FFT_DATA_W'(re_sum >>> TWIDDLE_FRAC);
      data_o.im <= FFT_DATA_W'(im_sum >>> TWIDDLE_FRAC);
    end
  end

endmodule
