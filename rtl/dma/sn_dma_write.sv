// =============================================================================
// sn_dma_write.sv : record data from the queues to the W channel
// =============================================================================
`include "sn_assert.svh"

module sn_dma_write
  import sn_pkg::*;
  import sn_reg_pkg::*;
  import sn_dma_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic write_slot_i,

    // Bursts whose address was accepted
    input  logic                                            burst_i,
    input  sn_dma_order_t                                   burst_order_i,
    output logic                                            order_full_o,
    output logic          [$clog2(OUTSTANDING_MAX + 1)-1:0] order_count_o,

    // Queue reads
    output logic [NUM_PARTS-1:0][NUM_CLASSES-1:0]                   read_o,
    output logic [   SLOT_W-1:0]                                    read_slot_o,
    output logic [   WORD_W-1:0]                                    read_word_o,
    input  logic [NUM_PARTS-1:0][NUM_CLASSES-1:0][QUEUE_WORD_W-1:0] read_data_i,
    output logic [NUM_PARTS-1:0][NUM_CLASSES-1:0]                   read_done_o,
    output logic [   SLOT_W-1:0]                                    read_done_slot_o,

    // Write channel
    output logic                  w_valid_o,
    output logic [AXI_DATA_W-1:0] w_data_o,
    output logic                  w_last_o,
    input  logic                  w_ready_i
);

  localparam int unsigned WDATA_COUNT_W = $clog2(WDATA_DEPTH + 1);
  localparam int unsigned SELECT_GROUPS = 4;
  localparam int unsigned SELECT_GROUP_W = QUEUE_WORD_W / SELECT_GROUPS;

  typedef struct packed {
    logic                    last;
    logic [QUEUE_WORD_W-1:0] data;
  } sn_dma_word_t;

  // ---------------------------------------------------------------------------
  // Burst order
  // ---------------------------------------------------------------------------
  sn_dma_order_t order_head;
  logic          order_empty;
  logic          order_pop;

  sn_dma_fifo #(
      .WIDTH($bits(sn_dma_order_t)),
      .DEPTH(OUTSTANDING_MAX)
  ) u_order (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (burst_i),
      .data_i (burst_order_i),
      .pop_i  (order_pop),
      .data_o (order_head),
      .empty_o(order_empty),
      .full_o (order_full_o),
      .count_o(order_count_o)
  );

  // ---------------------------------------------------------------------------
  // Record reader
  // ---------------------------------------------------------------------------
  logic                             read;
  logic                             read_last;
  logic         [       WORD_W-1:0] read_word_q;
  logic                             pending_q;
  logic                             pending_last_q;
  sn_dma_word_t                     word_in;
  sn_dma_word_t                     word_head;
  logic                             word_empty;
  logic                             word_pop;
  logic         [WDATA_COUNT_W-1:0] word_count;
  logic                             word_full;

  assign read = !order_empty && !write_slot_i && (32'(word_count) + 32'(pending_q) < WDATA_DEPTH);
  assign read_last = (read_word_q == WORD_W'(RECORD_WORDS - 1));
  assign order_pop = read && read_last;
  assign read_slot_o = order_head.slot;
  assign read_word_o = read_word_q;
  assign read_done_slot_o = order_head.slot;

  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      for (int k = 0; k < NUM_CLASSES; k++) begin
        read_o[p][k]      = read && (order_head.part == sn_part_e'(p))
                         && (order_head.cls == sn_class_e'(k));
        read_done_o[p][k] = order_pop && (order_head.part == sn_part_e'(p))
                         && (order_head.cls == sn_class_e'(k));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_word_q    <= '0;
      pending_q      <= 1'b0;
      pending_last_q <= 1'b0;
    end else begin
      pending_q <= read;
      if (read) begin
        read_word_q    <= read_last ? '0 : read_word_q + 1'b1;
        pending_last_q <= read_last;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write data buffer
  // ---------------------------------------------------------------------------
  // The queue read in the previous clock is kept one-hot, in one copy per
  // group of 32 data bits, so no select flop drives more than 32 loads. The
  // keep attribute stops synthesis from merging the copies.
  assign word_in.last = pending_last_q;

  for (genvar g = 0; g < SELECT_GROUPS; g++) begin : g_select
    localparam int unsigned LOW = g * SELECT_GROUP_W;

    logic [     NUM_PARTS-1:0][NUM_CLASSES-1:0] pending_queue_q;
    logic [SELECT_GROUP_W-1:0]                  data;

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_queue_q <= '0;
      end else begin
        pending_queue_q <= read_o;
      end
    end

    always_comb begin
      data = '0;
      for (int p = 0; p < NUM_PARTS; p++) begin
        for (int k = 0; k < NUM_CLASSES; k++) begin
          data |= read_data_i[p][k][LOW+:SELECT_GROUP_W] & {SELECT_GROUP_W{pending_queue_q[p][k]}};
        end
      end
    end

    assign word_in.data[LOW+:SELECT_GROUP_W] = data;

    `SN_ASSERT(PendingQueueOneHot, $onehot0(pending_queue_q) && ((|pending_queue_q) == pending_q))
  end

  sn_dma_fifo #(
      .WIDTH($bits(sn_dma_word_t)),
      .DEPTH(WDATA_DEPTH)
  ) u_wdata (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (pending_q),
      .data_i (word_in),
      .pop_i  (word_pop),
      .data_o (word_head),
      .empty_o(word_empty),
      .full_o (word_full),
      .count_o(word_count)
  );

  // ---------------------------------------------------------------------------
  // Write channel, two beats per queue word
  // ---------------------------------------------------------------------------
  logic high_half_q;
  logic w_accepted;

  assign w_accepted = !word_empty && w_ready_i;
  assign word_pop   = w_accepted && high_half_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_half_q <= 1'b0;
    end else if (w_accepted) begin
      high_half_q <= !high_half_q;
    end
  end

  assign w_valid_o = !word_empty;
  assign w_data_o  = high_half_q ? word_head.data[QUEUE_WORD_W-1:AXI_DATA_W]
                                 : word_head.data[AXI_DATA_W-1:0];
  assign w_last_o = word_head.last && high_half_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT_HANDSHAKE(WHeld, w_valid_o, w_ready_i, {w_data_o, w_last_o})
  `SN_ASSERT(ReadDataHasRoom, pending_q |-> !word_full)
  `SN_ASSERT_KNOWN(WValidKnown, w_valid_o)

`ifdef SN_ASSERTIONS_ON
  // W data follows AW: a burst's first beat is sent only after its address
  int unsigned aw_bursts_q;
  int unsigned w_bursts_q;
  logic        w_in_burst_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_bursts_q  <= 0;
      w_bursts_q   <= 0;
      w_in_burst_q <= 1'b0;
    end else begin
      if (burst_i) begin
        aw_bursts_q <= aw_bursts_q + 1;
      end
      if (w_accepted && !w_in_burst_q) begin
        w_bursts_q <= w_bursts_q + 1;
      end
      if (w_accepted) begin
        w_in_burst_q <= !w_last_o;
      end
    end
  end

  `SN_ASSERT(WriteDataAfterAddress, (w_valid_o && !w_in_burst_q) |-> (aw_bursts_q > w_bursts_q))
`endif

endmodule
