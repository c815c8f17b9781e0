// =============================================================================
// sn_ring_pack.sv : gathers 2-bit samples into groups of eight
// =============================================================================
`include "sn_assert.svh"

module sn_ring_pack
  import sn_pkg::*;
#(
    localparam int unsigned GROUP_SAMPLES = 8,
    localparam int unsigned GROUP_W       = 4 * GROUP_SAMPLES,
    localparam int unsigned GROUP_BLANK_W = GROUP_SAMPLES / 4,
    localparam int unsigned GROUPS        = RING_WORD_SAMPLES / GROUP_SAMPLES,
    localparam int unsigned GROUP_SEL_W   = $clog2(GROUPS)
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  sn_im_stream_t                     stream_i,
    input  logic                              written_i,
    output logic                              pending_o,
    output logic          [  RING_WIDX_W-1:0] word_o,
    output logic          [  GROUP_SEL_W-1:0] group_o,
    output logic          [      GROUP_W-1:0] data_o,
    output logic          [GROUP_BLANK_W-1:0] blank_o
);

  localparam int unsigned POSITION_W = $clog2(GROUP_SAMPLES);

  // ---------------------------------------------------------------------------
  // Assembly
  // ---------------------------------------------------------------------------
  logic [   POSITION_W-1:0]      position;
  logic                          last;
  logic [GROUP_SAMPLES-2:0][3:0] assembly_q;
  logic [GROUP_BLANK_W-1:0]      blank_q;
  logic [GROUP_BLANK_W-1:0]      blank_d;

  assign position = stream_i.index[POSITION_W-1:0];
  assign last     = stream_i.valid && (position == POSITION_W'(GROUP_SAMPLES - 1));

  // Blank flags of a group of four are ORed, and cleared on its first sample
  always_comb begin
    blank_d = blank_q;
    for (int j = 0; j < GROUP_BLANK_W; j++) begin
      if (position[POSITION_W-1:2] == (POSITION_W - 2)'(j)) begin
        blank_d[j] = stream_i.blank || (position[1:0] != 2'd0 && blank_q[j]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      assembly_q <= '0;
      blank_q    <= '0;
    end else if (stream_i.valid) begin
      if (!last) begin
        assembly_q[position] <= stream_i.sample;
      end
      blank_q <= blank_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Pending group
  // ---------------------------------------------------------------------------
  logic                     pending_q;
  logic [  RING_WIDX_W-1:0] word_q;
  logic [  GROUP_SEL_W-1:0] group_q;
  logic [      GROUP_W-1:0] data_q;
  logic [GROUP_BLANK_W-1:0] group_blank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q     <= 1'b0;
      word_q        <= '0;
      group_q       <= '0;
      data_q        <= '0;
      group_blank_q <= '0;
    end else if (last) begin
      pending_q     <= 1'b1;
      word_q        <= stream_i.index[SIDX_W-1:$clog2(RING_WORD_SAMPLES)];
      group_q       <= stream_i.index[$clog2(RING_WORD_SAMPLES)-1:POSITION_W];
      data_q        <= {stream_i.sample, assembly_q};
      group_blank_q <= blank_d;
    end else if (written_i) begin
      pending_q <= 1'b0;
    end
  end

  assign pending_o = pending_q;
  assign word_o    = word_q;
  assign group_o   = group_q;
  assign data_o    = data_q;
  assign blank_o   = group_blank_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_STATIC_ASSERT(GroupsFillWord, GROUPS * GROUP_SAMPLES == RING_WORD_SAMPLES)

  `SN_ASSERT_KNOWN(ValidKnown, stream_i.valid)
  `SN_ASSERT(GroupNotOverwritten, last |-> !pending_q || written_i)
  `SN_ASSERT(WrittenOnlyPending, written_i |-> pending_q)

`ifdef SN_ASSERTIONS_ON
  logic [SIDX_W-1:0] expected_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_index_q <= '0;
    end else if (stream_i.valid) begin
      expected_index_q <= stream_i.index + SIDX_W'(1);
    end
  end

  `SN_ASSERT(IndexContiguous, stream_i.valid |-> stream_i.index == expected_index_q)
`endif

endmodule
