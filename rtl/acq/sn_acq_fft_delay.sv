// =============================================================================
// sn_acq_fft_delay.sv : feedback delay line of one FFT stage
// =============================================================================
`include "sn_assert.svh"

module sn_acq_fft_delay
  import sn_acq_pkg::*;
#(
    parameter int unsigned DEPTH    = 64,
    parameter bit          VARIABLE = 1'b0
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         clear_i,
    input  logic         step_i,
    input  logic         half_i,
    input  sn_acq_cplx_t wdata_i,
    output sn_acq_cplx_t rdata_o
);

  localparam int unsigned SAMPLE_W = $bits(sn_acq_cplx_t);

  if (DEPTH < FFT_RAM_MIN_DEPTH) begin : g_flops

    // -------------------------------------------------------------------------
    // Shift register
    // -------------------------------------------------------------------------
    sn_acq_cplx_t line_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (step_i) begin
        line_q[0] <= wdata_i;
        for (int i = 1; i < DEPTH; i++) begin
          line_q[i] <= line_q[i-1];
        end
      end
    end

    assign rdata_o = line_q[DEPTH-1];

    logic unused_control;
    assign unused_control = ^{half_i, clear_i, rst_ni};

  end else begin : g_ram

    // -------------------------------------------------------------------------
    // Two samples per word
    // -------------------------------------------------------------------------
    // Even steps read the word that the next two steps need and keep the
    // sample to be written. Odd steps write both samples and load the word
    // read before, so the single-port RAM sees one access per step.
    localparam int unsigned WORDS  = DEPTH / 2;
    localparam int unsigned ADDR_W = $clog2(WORDS);

    logic                       odd_q;
    logic        [ADDR_W-1:0]   word_q;
    logic        [ADDR_W-1:0]   last_word;
    logic        [ADDR_W-1:0]   next_word;
    sn_acq_cplx_t               held_q;
    sn_acq_cplx_t [1:0]         pair_q;
    logic        [2*SAMPLE_W-1:0] ram_rdata;

    assign last_word = (VARIABLE && half_i) ? ADDR_W'(WORDS / 2 - 1) : ADDR_W'(WORDS - 1);
    assign next_word = (word_q == last_word) ? '0 : word_q + ADDR_W'(1);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        odd_q  <= 1'b0;
        word_q <= '0;
      end else if (clear_i) begin
        odd_q  <= 1'b0;
        word_q <= '0;
      end else if (step_i) begin
        odd_q <= !odd_q;
        if (odd_q) begin
          word_q <= next_word;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (step_i && !odd_q) begin
        held_q <= wdata_i;
      end
      if (step_i && odd_q) begin
        pair_q <= ram_rdata;
      end
    end

    sn_ram_sp #(
        .WORDS(WORDS),
        .WIDTH(2 * SAMPLE_W)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (step_i),
        .we_i   (odd_q),
        .addr_i (odd_q ? word_q : next_word),
        .wdata_i({wdata_i, held_q}),
        .wmask_i('1),
        .rdata_o(ram_rdata)
    );

    assign rdata_o = odd_q ? pair_q[1] : pair_q[0];

    `SN_ASSERT_KNOWN(PhaseKnown, {odd_q, word_q})

    if (VARIABLE) begin : g_check
      `SN_ASSERT(WordInLine, word_q <= last_word)
    end

  end

  `SN_STATIC_ASSERT(DepthEven, DEPTH % 2 == 0 || DEPTH == 1)
  `SN_STATIC_ASSERT(VariableOnRam, !VARIABLE || DEPTH >= 2 * FFT_RAM_MIN_DEPTH)

endmodule
