// =============================================================================
// sn_dma_fifo.sv : small flop FIFO with occupancy count
// =============================================================================
`include "sn_assert.svh"

module sn_dma_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               push_i,
    input  logic [  WIDTH-1:0] data_i,
    input  logic               pop_i,
    output logic [  WIDTH-1:0] data_o,
    output logic               empty_o,
    output logic               full_o,
    output logic [COUNT_W-1:0] count_o
);

  logic [  DEPTH-1:0][WIDTH-1:0] entry_q;
  logic [  PTR_W-1:0]            head_q;
  logic [  PTR_W-1:0]            tail_q;
  logic [COUNT_W-1:0]            count_q;

  // ---------------------------------------------------------------------------
  // Pointers and storage
  // ---------------------------------------------------------------------------
  function automatic logic [PTR_W-1:0] advance(logic [PTR_W-1:0] pointer);
    return (32'(pointer) == DEPTH - 1) ? '0 : pointer + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push_i) begin
        tail_q <= advance(tail_q);
      end
      if (pop_i) begin
        head_q <= advance(head_q);
      end
      count_q <= count_q + COUNT_W'(push_i) - COUNT_W'(pop_i);
    end
  end

  // Payload flops hold no control state, so they are left without reset.
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      entry_q[tail_q] <= data_i;
    end
  end

  assign data_o  = entry_q[head_q];
  assign empty_o = (count_q == '0);
  assign full_o  = (32'(count_q) == DEPTH);
  assign count_o = count_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_STATIC_ASSERT(DepthAtLeastTwo, DEPTH >= 2)

  `SN_ASSERT(NoPushWhenFull, push_i |-> !full_o || pop_i)
  `SN_ASSERT(NoPopWhenEmpty, pop_i |-> !empty_o)
  `SN_ASSERT(CountInRange, 32'(count_q) <= DEPTH)
  `SN_ASSERT(CountMatchesPointers, (count_q == '0 || 32'(count_q) == DEPTH) == (head_q == tail_q))
  `SN_ASSERT_KNOWN(HeadKnown, empty_o ? '0 : data_o)

endmodule
