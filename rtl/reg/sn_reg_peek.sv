// =============================================================================
// sn_reg_peek.sv : ring peek registers of one partition page
// =============================================================================
`include "sn_assert.svh"

module sn_reg_peek
  import sn_pkg::*;
  import sn_reg_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                write_word_lo_i,
    input  logic                                write_word_hi_i,
    input  logic                                start_i,
    input  logic             [            31:0] wdata_i,
    output sn_reg_peek_req_t                    peek_req_o,
    output logic             [ RING_WIDX_W-1:0] word_o,
    input  sn_ring_rd_rsp_t                     peek_rsp_i,
    output logic                                valid_o,
    output logic                                overrun_o,
    output logic                                error_o,
    output logic             [RING_BLANK_W-1:0] blank_o,
    output logic             [ RING_WORD_W-1:0] data_o
);

  localparam int unsigned WORD_HI_W = RING_WIDX_W - 32;

  logic [            31:0] peek_word_lo_q;
  logic [   WORD_HI_W-1:0] peek_word_hi_q;
  logic [ RING_WIDX_W-1:0] peek_request_q;
  logic [      BAND_W-1:0] peek_band_q;
  logic                    peek_busy_q;
  logic                    peek_valid_q;
  logic                    peek_overrun_q;
  logic                    peek_error_q;
  logic [RING_BLANK_W-1:0] peek_blank_q;
  logic [ RING_WORD_W-1:0] peek_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peek_word_lo_q <= '0;
      peek_word_hi_q <= '0;
      peek_band_q    <= '0;
      peek_busy_q    <= 1'b0;
      peek_valid_q   <= 1'b0;
      peek_overrun_q <= 1'b0;
      peek_error_q   <= 1'b0;
      peek_blank_q   <= '0;
      peek_data_q    <= '0;
      peek_request_q <= '0;
    end else begin
      if (write_word_lo_i) begin
        peek_word_lo_q <= wdata_i;
      end
      if (write_word_hi_i) begin
        peek_word_hi_q <= wdata_i[WORD_HI_W-1:0];
      end
      // The index registers may be written while the peek is busy, so the
      // request takes its own copy of the index when the peek starts.
      if (start_i) begin
        peek_request_q <= {peek_word_hi_q, peek_word_lo_q};
        peek_band_q    <= wdata_i[BAND_W-1:0];
        peek_busy_q    <= 1'b1;
        peek_valid_q   <= 1'b0;
      end else if (peek_rsp_i.valid) begin
        peek_busy_q    <= 1'b0;
        peek_valid_q   <= 1'b1;
        peek_overrun_q <= peek_rsp_i.overrun;
        peek_error_q   <= peek_rsp_i.error;
        peek_blank_q   <= peek_rsp_i.blank;
        peek_data_q    <= peek_rsp_i.data;
      end
    end
  end

  assign peek_req_o.valid = peek_busy_q;
  assign peek_req_o.band  = peek_band_q;
  assign peek_req_o.word  = peek_request_q;
  assign word_o           = {peek_word_hi_q, peek_word_lo_q};

  assign valid_o          = peek_valid_q;
  assign overrun_o        = peek_overrun_q;
  assign error_o          = peek_error_q;
  assign blank_o          = peek_blank_q;
  assign data_o           = peek_data_q;

  // The ring word echo is matched by the arbiter
  logic unused_word;

  assign unused_word = ^peek_rsp_i.word;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT(PeekResponseOnlyWhenBusy, peek_rsp_i.valid |-> peek_busy_q)
  `SN_ASSERT(NoStartWhileBusy, start_i |-> !peek_busy_q)
  `SN_ASSERT_HANDSHAKE(RequestHeld, peek_req_o.valid, peek_rsp_i.valid, peek_req_o)

endmodule
