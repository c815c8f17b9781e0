// =============================================================================
// sn_trk_loop_bank.sv : loop bank reads and write-back
// =============================================================================
`include "sn_assert.svh"

module sn_trk_loop_bank
  import sn_pkg::*;
  import sn_trk_pkg::*;
(
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               idle_i,
    input  logic                                               read_i,
    input  logic                                               write_i,
    input  logic                                               closed_i,
    input  logic             [         CHAN_W-1:0]             chan_i,
    input  logic             [          GEN_W-1:0]             gen_i,
    input  logic             [LOOP_WORD_COUNT-1:0][WIDE_W-1:0] words_i,
    output sn_trk_loop_req_t                                   loop_o,
    input  logic                                               loop_grant_i,
    input  logic                                               loop_rvalid_i,
    input  logic             [     LOOP_SEL_W-1:0]             loop_rword_i,
    input  logic             [         WIDE_W-1:0]             loop_rdata_i,
    output logic             [LOOP_WORD_COUNT-1:0][WIDE_W-1:0] words_o,
    output logic                                               read_done_o,
    output logic                                               write_last_o
);

  logic [  LOOP_SEL_W:0] read_issue_q;
  logic [  LOOP_SEL_W:0] read_count_q;
  logic [  LOOP_SEL_W:0] write_issue_q;
  logic [LOOP_SEL_W-1:0] write_word;

  // ---------------------------------------------------------------------------
  // Request
  // ---------------------------------------------------------------------------
  // Open-loop dumps write the tag word alone
  assign write_word   = LOOP_SEL_W'(LW_TAG) + write_issue_q[LOOP_SEL_W-1:0];
  assign write_last_o = !closed_i || (write_word == LOOP_SEL_W'(LW_MISC));
  assign read_done_o  = (read_count_q == (LOOP_SEL_W + 1)'(LOOP_WORD_COUNT));

  always_comb begin
    loop_o      = '0;
    loop_o.chan = chan_i;
    loop_o.gen  = gen_i;
    if (read_i && read_issue_q != (LOOP_SEL_W + 1)'(LOOP_WORD_COUNT)) begin
      loop_o.valid = 1'b1;
      loop_o.word  = read_issue_q[LOOP_SEL_W-1:0];
    end else if (write_i) begin
      loop_o.valid = 1'b1;
      loop_o.write = 1'b1;
      loop_o.word  = write_word;
      loop_o.wdata = words_i[write_word];
    end
  end

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_issue_q  <= '0;
      read_count_q  <= '0;
      write_issue_q <= '0;
    end else begin
      if (idle_i) begin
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

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  // Read data returns with its word number, a few clocks after the grant
  always_ff @(posedge clk_i) begin
    if (loop_rvalid_i) begin
      words_o[loop_rword_i] <= loop_rdata_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT(ReadOrWrite, !(read_i && write_i))
  `SN_ASSERT(WriteFromTag, write_i |-> write_word >= LOOP_SEL_W'(LW_TAG))

endmodule
