// =============================================================================
// sn_acq_spectrum.sv : signal and code spectra, bin-shifted products
// =============================================================================
`include "sn_assert.svh"

module sn_acq_spectrum
  import sn_pkg::*;
  import sn_acq_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  sn_acq_log2_t           log2_points_i,
    input  logic [4:0]             coherent_i,
    input  logic [4:0]             noncoherent_i,
    input  logic                   begin_i,
    input  logic                   fft_valid_i,
    input  sn_acq_cplx_t           fft_data_i,
    input  logic [FFT_INDEX_W-1:0] fft_index_i,
    input  logic                   fft_last_i,
    output logic [4:0]             signal_bits_o,
    output logic [4:0]             code_bits_o,
    output logic                   saturated_o,
    output logic                   clipped_o,
    input  logic                   bin_start_i,
    input  logic signed [15:0]     bin_offset_i,
    input  logic [4:0]             product_shift_i,
    output logic                   bin_streaming_o,
    output logic                   products_busy_o,
    output logic                   valid_o,
    output sn_acq_cplx_t           point_o
);

  localparam int unsigned WORDS  = FFT_POINTS / 2;
  localparam int unsigned ADDR_W = $clog2(WORDS);

  // ---------------------------------------------------------------------------
  // Frames arriving from the transform
  // ---------------------------------------------------------------------------
  // The first frame after begin_i is the code replica, then the signal blocks
  // in time order, coherent blocks of one group together.
  logic                  code_frame_q;
  logic [4:0]            block_q;
  logic [4:0]            group_q;
  logic [FFT_INDEX_W:0]  base_q;
  logic [FFT_INDEX_W:0]  points;
  logic                  final_block;

  assign points      = (FFT_INDEX_W + 1)'(1) << log2_points_i;
  assign final_block = (block_q + 5'd1 == coherent_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_frame_q <= 1'b1;
      block_q      <= '0;
      group_q      <= '0;
      base_q       <= '0;
    end else if (begin_i) begin
      code_frame_q <= 1'b1;
      block_q      <= '0;
      group_q      <= '0;
      base_q       <= '0;
    end else if (fft_valid_i && fft_last_i) begin
      if (code_frame_q) begin
        code_frame_q <= 1'b0;
      end else if (final_block) begin
        block_q <= '0;
        group_q <= group_q + 5'd1;
        base_q  <= base_q + points;
      end else begin
        block_q <= block_q + 5'd1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pairs of points per word
  // ---------------------------------------------------------------------------
  logic               odd;
  logic [ADDR_W-1:0]  word;
  logic [ADDR_W-1:0]  next_word;
  logic               last_even;
  sn_acq_cplx_t       held_q;
  sn_acq_cplx_t [1:0] stored_q;
  logic [63:0]        signal_rdata;
  logic [63:0]        code_rdata;

  assign odd       = fft_index_i[0];
  assign word      = ADDR_W'((base_q + (FFT_INDEX_W + 1)'(fft_index_i)) >> 1);
  assign last_even = (fft_index_i == FFT_INDEX_W'(points - 2));
  assign next_word = last_even ? ADDR_W'(base_q >> 1) : word + ADDR_W'(1);

  always_ff @(posedge clk_i) begin
    if (fft_valid_i && !odd) begin
      held_q   <= fft_data_i;
      stored_q <= signal_rdata;
    end
  end

  // Coherent sum, saturated to the point width
  function automatic logic signed [FFT_DATA_W-1:0] saturate(input logic signed [FFT_DATA_W:0] value);
    if (value > (FFT_DATA_W + 1)'(signed'(16'sh7fff))) return 16'sh7fff;
    if (value < -17'sh8000) return -16'sh8000;
    return value[FFT_DATA_W-1:0];
  endfunction

  sn_acq_cplx_t [1:0] incoming;
  sn_acq_cplx_t [1:0] summed;
  logic               overflow;

  logic signed [1:0][FFT_DATA_W:0] total_re;
  logic signed [1:0][FFT_DATA_W:0] total_im;

  always_comb begin
    incoming = {fft_data_i, held_q};
    summed   = incoming;
    overflow = 1'b0;
    for (int unsigned h = 0; h < 2; h++) begin
      total_re[h] = (FFT_DATA_W + 1)'(stored_q[h].re) + (FFT_DATA_W + 1)'(incoming[h].re);
      total_im[h] = (FFT_DATA_W + 1)'(stored_q[h].im) + (FFT_DATA_W + 1)'(incoming[h].im);
      if (block_q != '0) begin
        summed[h].re = saturate(total_re[h]);
        summed[h].im = saturate(total_im[h]);
        overflow |= (total_re[h] != (FFT_DATA_W + 1)'(summed[h].re)) ||
                    (total_im[h] != (FFT_DATA_W + 1)'(summed[h].im));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Largest component of each spectrum
  // ---------------------------------------------------------------------------
  function automatic logic [FFT_DATA_W:0] magnitudes(input sn_acq_cplx_t [1:0] pair);
    logic [FFT_DATA_W:0] bits;
    bits = '0;
    for (int unsigned h = 0; h < 2; h++) begin
      bits |= (pair[h].re < 0) ? -(FFT_DATA_W + 1)'(pair[h].re) : (FFT_DATA_W + 1)'(pair[h].re);
      bits |= (pair[h].im < 0) ? -(FFT_DATA_W + 1)'(pair[h].im) : (FFT_DATA_W + 1)'(pair[h].im);
    end
    return bits;
  endfunction

  logic [FFT_DATA_W:0] signal_or_q;
  logic [FFT_DATA_W:0] code_or_q;
  logic                saturated_q;
  logic                prologue_write;

  assign prologue_write = fft_valid_i && odd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      signal_or_q <= '0;
      code_or_q   <= '0;
      saturated_q <= 1'b0;
    end else if (begin_i) begin
      signal_or_q <= '0;
      code_or_q   <= '0;
      saturated_q <= 1'b0;
    end else if (prologue_write && code_frame_q) begin
      code_or_q <= code_or_q | magnitudes(incoming);
    end else if (prologue_write) begin
      saturated_q <= saturated_q || overflow;
      if (final_block) begin
        signal_or_q <= signal_or_q | magnitudes(summed);
      end
    end
  end

  assign signal_bits_o = bit_length(32'(signal_or_q));
  assign code_bits_o   = bit_length(32'(code_or_q));
  assign saturated_o   = saturated_q;

  // ---------------------------------------------------------------------------
  // Bin stream addresses
  // ---------------------------------------------------------------------------
  logic                   streaming_q;
  logic [FFT_INDEX_W-1:0] point_q;
  logic [4:0]             stream_group_q;
  logic [FFT_INDEX_W:0]   stream_base_q;
  logic signed [15:0]     offset_q;
  logic [FFT_INDEX_W-1:0] shifted;
  logic [FFT_INDEX_W:0]   signal_address;
  logic [FFT_INDEX_W-1:0] code_address;
  logic [FFT_INDEX_W-1:0] point_mask;

  assign point_mask     = FFT_INDEX_W'(points - 1);
  // The offset only matters modulo the transform size
  logic [1:0] unused_offset;
  assign unused_offset  = offset_q[15:14];
  assign shifted        = (point_q + FFT_INDEX_W'(offset_q)) & point_mask;
  assign signal_address = stream_base_q + (FFT_INDEX_W + 1)'(bit_reverse(shifted, log2_points_i));
  assign code_address   = bit_reverse(point_q, log2_points_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      streaming_q    <= 1'b0;
      point_q        <= '0;
      stream_group_q <= '0;
      stream_base_q  <= '0;
      offset_q       <= '0;
    end else if (bin_start_i) begin
      streaming_q    <= 1'b1;
      point_q        <= '0;
      stream_group_q <= '0;
      stream_base_q  <= '0;
      offset_q       <= bin_offset_i;
    end else if (streaming_q) begin
      point_q <= (point_q + FFT_INDEX_W'(1)) & point_mask;
      if (point_q == point_mask) begin
        stream_group_q <= stream_group_q + 5'd1;
        stream_base_q  <= stream_base_q + points;
        if (stream_group_q + 5'd1 == noncoherent_i) begin
          streaming_q <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Spectrum RAMs
  // ---------------------------------------------------------------------------
  // In the prologue, even points read the next word for the coherent sum and
  // odd points write a word. Bin streams only read.
  logic              signal_req;
  logic              signal_we;
  logic [ADDR_W-1:0] signal_addr;
  logic              code_req;
  logic              code_we;
  logic [ADDR_W-1:0] code_addr;

  always_comb begin
    signal_req  = 1'b0;
    signal_we   = 1'b0;
    signal_addr = next_word;
    code_req    = 1'b0;
    code_we     = 1'b0;
    code_addr   = word;
    if (streaming_q) begin
      signal_req  = 1'b1;
      signal_addr = ADDR_W'(signal_address >> 1);
      code_req    = 1'b1;
      code_addr   = ADDR_W'(code_address >> 1);
    end else if (fft_valid_i && code_frame_q) begin
      code_req = odd;
      code_we  = 1'b1;
    end else if (fft_valid_i) begin
      signal_req  = 1'b1;
      signal_we   = odd;
      signal_addr = odd ? word : next_word;
    end
  end

  sn_acq_ram #(
      .WORDS(WORDS)
  ) u_signal (
      .clk_i  (clk_i),
      .req_i  (signal_req),
      .we_i   (signal_we),
      .addr_i (signal_addr),
      .wdata_i(summed),
      .wmask_i('1),
      .rdata_o(signal_rdata)
  );

  sn_acq_ram #(
      .WORDS(WORDS)
  ) u_code (
      .clk_i  (clk_i),
      .req_i  (code_req),
      .we_i   (code_we),
      .addr_i (code_addr),
      .wdata_i(incoming),
      .wmask_i('1),
      .rdata_o(code_rdata)
  );

  // ---------------------------------------------------------------------------
  // Conjugate products
  // ---------------------------------------------------------------------------
  localparam int unsigned PRODUCT_W = 2 * FFT_DATA_W + 1;

  logic clipped_q;

  logic [2:0]   stage_valid_q;
  logic [1:0]   signal_half_q;
  logic [1:0]   code_half_q;
  sn_acq_cplx_t signal_q;
  sn_acq_cplx_t code_q;
  logic         operands_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q    <= '0;
      operands_valid_q <= 1'b0;
    end else begin
      stage_valid_q    <= {stage_valid_q[1:0], streaming_q};
      operands_valid_q <= stage_valid_q[1];
    end
  end

  always_ff @(posedge clk_i) begin
    signal_half_q <= {signal_half_q[0], signal_address[0]};
    code_half_q   <= {code_half_q[0], code_address[0]};
    if (stage_valid_q[1]) begin
      signal_q <= signal_half_q[1] ? signal_rdata[63:32] : signal_rdata[31:0];
      code_q   <= code_half_q[1] ? code_rdata[63:32] : code_rdata[31:0];
    end
  end

  // Products are formed from half-width parts, summed in the next clock and
  // then shifted and clipped, because a whole 16 x 16 product misses the
  // period.
  localparam int unsigned HIGH_W = FFT_DATA_W + 8;
  localparam int unsigned LOW_W  = FFT_DATA_W + 9;

  function automatic logic signed [HIGH_W-1:0] high_part(input logic signed [FFT_DATA_W-1:0] x,
                                                        input logic signed [7:0] y_high);
    return x * y_high;
  endfunction

  function automatic logic signed [LOW_W-1:0] low_part(input logic signed [FFT_DATA_W-1:0] x,
                                                      input logic [7:0] y_low);
    return x * $signed({1'b0, y_low});
  endfunction

  logic signed [HIGH_W-1:0] ac_high_q;
  logic signed [HIGH_W-1:0] bd_high_q;
  logic signed [HIGH_W-1:0] bc_high_q;
  logic signed [HIGH_W-1:0] ad_high_q;
  logic signed [ LOW_W-1:0] ac_low_q;
  logic signed [ LOW_W-1:0] bd_low_q;
  logic signed [ LOW_W-1:0] bc_low_q;
  logic signed [ LOW_W-1:0] ad_low_q;
  logic                     parts_valid_q;
  logic                     products_valid_q;

  always_ff @(posedge clk_i) begin
    ac_high_q <= high_part(signal_q.re, code_q.re[15:8]);
    bd_high_q <= high_part(signal_q.im, code_q.im[15:8]);
    bc_high_q <= high_part(signal_q.im, code_q.re[15:8]);
    ad_high_q <= high_part(signal_q.re, code_q.im[15:8]);
    ac_low_q  <= low_part(signal_q.re, code_q.re[7:0]);
    bd_low_q  <= low_part(signal_q.im, code_q.im[7:0]);
    bc_low_q  <= low_part(signal_q.im, code_q.re[7:0]);
    ad_low_q  <= low_part(signal_q.re, code_q.im[7:0]);
  end

  logic signed [PRODUCT_W:0] rounding;
  logic signed [PRODUCT_W:0] product_re_q;
  logic signed [PRODUCT_W:0] product_im_q;

  assign rounding = (product_shift_i == '0) ? '0 :
                    ((PRODUCT_W + 1)'(1) <<< (product_shift_i - 5'd1));

  always_ff @(posedge clk_i) begin
    product_re_q <= ((PRODUCT_W + 1)'(ac_high_q) <<< 8) + (PRODUCT_W + 1)'(ac_low_q) +
                    ((PRODUCT_W + 1)'(bd_high_q) <<< 8) + (PRODUCT_W + 1)'(bd_low_q) + rounding;
    product_im_q <= ((PRODUCT_W + 1)'(bc_high_q) <<< 8) + (PRODUCT_W + 1)'(bc_low_q) -
                    ((PRODUCT_W + 1)'(ad_high_q) <<< 8) - (PRODUCT_W + 1)'(ad_low_q) + rounding;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parts_valid_q    <= 1'b0;
      products_valid_q <= 1'b0;
      valid_o          <= 1'b0;
    end else begin
      parts_valid_q    <= operands_valid_q;
      products_valid_q <= parts_valid_q;
      valid_o          <= products_valid_q;
    end
  end

  // Products are clipped to the transform input range. The shift is chosen
  // from the largest spectrum values, which rarely meet in one product.
  localparam logic signed [PRODUCT_W:0] LIMIT = (PRODUCT_W + 1)'((1 << FFT_INPUT_MAX) - 1);

  logic signed [PRODUCT_W:0] shifted_re;
  logic signed [PRODUCT_W:0] shifted_im;
  logic                      clipped;

  assign shifted_re = product_re_q >>> product_shift_i;
  assign shifted_im = product_im_q >>> product_shift_i;
  assign clipped    = (shifted_re > LIMIT) || (shifted_re < -LIMIT) ||
                      (shifted_im > LIMIT) || (shifted_im < -LIMIT);

  function automatic logic signed [FFT_DATA_W-1:0] clip(input logic signed [PRODUCT_W:0] value);
    if (value > LIMIT) return FFT_DATA_W'(LIMIT);
    if (value < -LIMIT) return FFT_DATA_W'(-LIMIT);
    return FFT_DATA_W'(value);
  endfunction

  always_ff @(posedge clk_i) begin
    point_o.re <= clip(shifted_re);
    point_o.im <= clip(shifted_im);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clipped_q <= 1'b0;
    end else if (begin_i) begin
      clipped_q <= 1'b0;
    end else if (products_valid_q && clipped) begin
      clipped_q <= 1'b1;
    end
  end

  assign clipped_o = clipped_q;

  assign bin_streaming_o = streaming_q;
  assign products_busy_o = (stage_valid_q != '0) || operands_valid_q || parts_valid_q ||
                           products_valid_q || valid_o;

  `SN_ASSERT(NoWriteWhileStreaming, streaming_q |-> !fft_valid_i)
  // Checked only on signal points, because the counts of the job before stay
  // until begin_i while the job register may already hold the next job.
  `SN_ASSERT(BlocksInRange,
             fft_valid_i && !code_frame_q |-> (group_q < noncoherent_i) && (block_q < coherent_i))

endmodule
