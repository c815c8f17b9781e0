// =============================================================================
// sn_acq_fft_stage.sv : radix-2 delay feedback butterfly
// =============================================================================
`include "sn_assert.svh"

module sn_acq_fft_stage
  import sn_acq_pkg::*;
#(
    parameter int unsigned DEPTH    = 64,
    parameter bit          VARIABLE = 1'b0
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         clear_i,
    input  logic         step_i,
    input  logic         active_i,
    input  logic         half_i,
    input  logic         combine_i,
    input  logic         shift_i,
    input  logic         rotate_i,
    input  logic         inverse_i,
    input  sn_acq_cplx_t data_i,
    output sn_acq_cplx_t data_o
);

  localparam int unsigned SUM_W = FFT_DATA_W + 1;

  // ---------------------------------------------------------------------------
  // Trivial rotation by -j, or +j in an inverse transform
  // ---------------------------------------------------------------------------
  sn_acq_cplx_t lower;

  always_comb begin
    lower = data_i;
    if (rotate_i && !inverse_i) begin
      lower.re = data_i.im;
      lower.im = -data_i.re;
    end else if (rotate_i) begin
      lower.re = -data_i.im;
      lower.im = data_i.re;
    end
  end

  // ---------------------------------------------------------------------------
  // Butterfly
  // ---------------------------------------------------------------------------
  sn_acq_cplx_t upper;
  sn_acq_cplx_t sum;
  sn_acq_cplx_t difference;

  function automatic logic signed [FFT_DATA_W-1:0] scaled(input logic signed [SUM_W-1:0] value,
                                                          input logic shift);
    return shift ? FFT_DATA_W'((value + SUM_W'(1)) >>> 1) : FFT_DATA_W'(value);
  endfunction

  always_comb begin
    sum.re        = scaled(SUM_W'(upper.re) + SUM_W'(lower.re), shift_i);
    sum.im        = scaled(SUM_W'(upper.im) + SUM_W'(lower.im), shift_i);
    difference.re = scaled(SUM_W'(upper.re) - SUM_W'(lower.re), shift_i);
    difference.im = scaled(SUM_W'(upper.im) - SUM_W'(lower.im), shift_i);
  end

  // ---------------------------------------------------------------------------
  // Delay line and output register
  // ---------------------------------------------------------------------------
  sn_acq_cplx_t line_in;
  sn_acq_cplx_t result;

  always_comb begin
    line_in = lower;
    result  = upper;
    if (!active_i) begin
      result = data_i;
    end else if (combine_i) begin
      line_in = difference;
      result  = sum;
    end
  end

  sn_acq_fft_delay #(
      .DEPTH   (DEPTH),
      .VARIABLE(VARIABLE)
  ) u_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .step_i (step_i),
      .half_i (half_i),
      .wdata_i(line_in),
      .rdata_o(upper)
  );

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      data_o <= result;
    end
  end

endmodule
