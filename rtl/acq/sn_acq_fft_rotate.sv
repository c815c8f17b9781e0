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

  localparam int unsigned PRODUCT_W = FFT_DATA_W + TWIDDLE_W;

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
  // Table lookup and sign
  // ---------------------------------------------------------------------------
  logic        [14:0]          rom_cos;
  logic        [14:0]          rom_sin;
  logic signed [TWIDDLE_W-1:0] cosine;
  logic signed [TWIDDLE_W-1:0] sine;

  sn_acq_twiddle_rom u_rom (
      .index_i(index_q),
      .cos_o  (rom_cos),
      .sin_o  (rom_sin)
  );

  always_comb begin
    logic swap;
    logic cos_negative;
    logic sin_negative;
    logic [14:0] cos_magnitude;
    logic [14:0] sin_magnitude;
    swap          = (octant_q == 3'd1) || (octant_q == 3'd2) || (octant_q == 3'd5) ||
                    (octant_q == 3'd6);
    cos_negative  = (octant_q >= 3'd2) && (octant_q <= 3'd5);
    sin_negative  = octant_q[2];
    cos_magnitude = swap ? rom_sin : rom_cos;
    sin_magnitude = swap ? rom_cos : rom_sin;
    cosine        = cos_negative ? -TWIDDLE_W'(cos_magnitude) : TWIDDLE_W'(cos_magnitude);
    sine          = sin_negative ? -TWIDDLE_W'(sin_magnitude) : TWIDDLE_W'(sin_magnitude);
  end

  logic signed  [TWIDDLE_W-1:0] cosine_q;
  logic signed  [TWIDDLE_W-1:0] sine_q;
  logic                         inverse_2q;
  sn_acq_cplx_t                 data_2q;

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      cosine_q   <= cosine;
      sine_q     <= inverse_q ? -sine : sine;
      inverse_2q <= inverse_q;
      data_2q    <= data_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------
  // The forward twiddle is cos - j sin. An inverse transform negates the sine
  // above, so both directions share (x + jy)(c - js).
  logic signed [PRODUCT_W-1:0] re_cos_q;
  logic signed [PRODUCT_W-1:0] im_sin_q;
  logic signed [PRODUCT_W-1:0] im_cos_q;
  logic signed [PRODUCT_W-1:0] re_sin_q;

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      re_cos_q <= data_2q.re * cosine_q;
      im_sin_q <= data_2q.im * sine_q;
      im_cos_q <= data_2q.im * cosine_q;
      re_sin_q <= data_2q.re * sine_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Sum and round
  // ---------------------------------------------------------------------------
  localparam logic signed [PRODUCT_W:0] HALF = (PRODUCT_W + 1)'(1) <<< (TWIDDLE_FRAC - 1);

  logic signed [PRODUCT_W:0] re_sum;
  logic signed [PRODUCT_W:0] im_sum;

  assign re_sum = (PRODUCT_W + 1)'(re_cos_q) + (PRODUCT_W + 1)'(im_sin_q) + HALF;
  assign im_sum = (PRODUCT_W + 1)'(im_cos_q) - (PRODUCT_W + 1)'(re_sin_q) + HALF;

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      data_o.re <= FFT_DATA_W'(re_sum >>> TWIDDLE_FRAC);
      data_o.im <= FFT_DATA_W'(im_sum >>> TWIDDLE_FRAC);
    end
  end

endmodule
