// =============================================================================
// sn_acq_mixer.sv : carrier wipe-off and integrate-and-dump resampler
// =============================================================================
`include "sn_assert.svh"

module sn_acq_mixer
  import sn_pkg::*;
  import sn_acq_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          start_i,
    input  logic [31:0]   carrier_rate_i,
    input  logic [31:0]   resample_rate_i,
    input  logic          valid_i,
    input  sn_q2_sample_t sample_i,
    output logic          valid_o,
    output sn_acq_cplx_t  point_o
);

  localparam int unsigned SUM_W = FFT_DATA_W;

  // ---------------------------------------------------------------------------
  // Carrier phase
  // ---------------------------------------------------------------------------
  logic [31:0]   carrier_q;
  logic [3:0]    phase_q;
  logic          valid_q;
  sn_q2_sample_t sample_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carrier_q <= '0;
      valid_q   <= 1'b0;
    end else if (start_i) begin
      carrier_q <= '0;
      valid_q   <= 1'b0;
    end else begin
      valid_q <= valid_i;
      if (valid_i) begin
        carrier_q <= carrier_q + carrier_rate_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      phase_q  <= carrier_q[31:28];
      sample_q <= sample_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Wipe-off
  // ---------------------------------------------------------------------------
  // Sixteen carrier phases with amplitude 8
  function automatic logic signed [4:0] cosine(input logic [3:0] phase);
    case (phase)
      4'd0:  return 5'sd8;
      4'd1:  return 5'sd7;
      4'd2:  return 5'sd6;
      4'd3:  return 5'sd3;
      4'd4:  return 5'sd0;
      4'd5:  return -5'sd3;
      4'd6:  return -5'sd6;
      4'd7:  return -5'sd7;
      4'd8:  return -5'sd8;
      4'd9:  return -5'sd7;
      4'd10: return -5'sd6;
      4'd11: return -5'sd3;
      4'd12: return 5'sd0;
      4'd13: return 5'sd3;
      4'd14: return 5'sd6;
      default: return 5'sd7;
    endcase
  endfunction

  function automatic logic signed [2:0] level(input logic sign, input logic magnitude);
    return sign ? (magnitude ? -3'sd3 : -3'sd1) : (magnitude ? 3'sd3 : 3'sd1);
  endfunction

  logic signed [ACQ_MIX_BITS:0] mixed_re;
  logic signed [ACQ_MIX_BITS:0] mixed_im;

  always_comb begin
    logic signed [4:0] c;
    logic signed [4:0] s;
    logic signed [2:0] i;
    logic signed [2:0] q;
    c        = cosine(phase_q);
    s        = cosine(phase_q + 4'd12);
    i        = level(sample_q.i_sign, sample_q.i_mag);
    q        = level(sample_q.q_sign, sample_q.q_mag);
    mixed_re = (ACQ_MIX_BITS + 1)'(i * c) + (ACQ_MIX_BITS + 1)'(q * s);
    mixed_im = (ACQ_MIX_BITS + 1)'(q * c) - (ACQ_MIX_BITS + 1)'(i * s);
  end

  // ---------------------------------------------------------------------------
  // Integrate and dump
  // ---------------------------------------------------------------------------
  logic        [31:0]      resample_q;
  logic        [32:0]      resample_next;
  logic signed [SUM_W-1:0] sum_re_q;
  logic signed [SUM_W-1:0] sum_im_q;
  logic signed [SUM_W-1:0] total_re;
  logic signed [SUM_W-1:0] total_im;

  assign resample_next = {1'b0, resample_q} + {1'b0, resample_rate_i};
  assign total_re      = sum_re_q + SUM_W'(mixed_re);
  assign total_im      = sum_im_q + SUM_W'(mixed_im);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resample_q <= '0;
      sum_re_q   <= '0;
      sum_im_q   <= '0;
      valid_o    <= 1'b0;
    end else if (start_i) begin
      resample_q <= '0;
      sum_re_q   <= '0;
      sum_im_q   <= '0;
      valid_o    <= 1'b0;
    end else begin
      valid_o <= valid_q && resample_next[32];
      if (valid_q) begin
        resample_q <= resample_next[31:0];
        sum_re_q   <= resample_next[32] ? '0 : total_re;
        sum_im_q   <= resample_next[32] ? '0 : total_im;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q && resample_next[32]) begin
      point_o.re <= total_re;
      point_o.im <= total_im;
    end
  end

  `SN_ASSERT(RateInRange, valid_q |-> (resample_rate_i[31:ACQ_RATE_MIN_MSB] != '0))

endmodule
