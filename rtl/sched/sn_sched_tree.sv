// =============================================================================
// sn_sched_tree.sv : key table and time-shared comparator tree
// =============================================================================
`include "sn_assert.svh"

module sn_sched_tree
  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_sched_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                write_i,
    input  logic            [     SLOT_W-1:0]   write_slot_i,
    input  sn_sched_order_t                     write_order_i,
    input  logic            [SCHED_SLOTS-1:0]   candidate_i,
    input  logic            [SCHED_SLOTS-1:0]   resuming_i,
    input  logic            [SCHED_SLOTS-1:0]   stale_i,
    input  logic                                take_i,
    output logic                                valid_o,
    output logic            [     SLOT_W-1:0]   slot_o,
    output sn_sched_order_t                     order_o
);

  localparam int unsigned ROW_W    = $clog2(KEY_ROWS);
  localparam int unsigned COLUMN_W = $clog2(KEYS_PER_ROW);
  localparam int unsigned ORDER_W  = $bits(sn_sched_order_t);
  localparam int unsigned ROW_BITS = KEYS_PER_ROW * ORDER_W;

  typedef struct packed {
    logic                 valid;
    logic [SLOT_W-1:0]    slot;
    sn_sched_key_t        key;
  } sn_sched_leaf_t;

  // Ties go to the left leaf, which holds the lower slot
  function automatic sn_sched_leaf_t earlier(input sn_sched_leaf_t left,
                                             input sn_sched_leaf_t right);
    if (right.valid && (!left.valid || key_before(right.key, left.key))) return right;
    return left;
  endfunction

  // ---------------------------------------------------------------------------
  // Key table
  // ---------------------------------------------------------------------------
  // A key write takes the port, and the pass reads its row one cycle later.
  logic [   ROW_W-1:0] row_q;
  logic [   ROW_W-1:0] table_addr;
  logic [ROW_BITS-1:0] table_wdata;
  logic [ROW_BITS-1:0] table_wmask;
  logic [ROW_BITS-1:0] table_rdata;

  always_comb begin
    table_wdata = '0;
    table_wmask = '0;
    for (int k = 0; k < KEYS_PER_ROW; k++) begin
      table_wdata[k*ORDER_W+:ORDER_W] = write_order_i;
      if (write_slot_i[COLUMN_W-1:0] == COLUMN_W'(k)) begin
        table_wmask[k*ORDER_W+:ORDER_W] = '1;
      end
    end
    table_addr = write_i ? write_slot_i[SLOT_W-1:COLUMN_W] : row_q;
  end

  sn_ram_sp #(
      .WORDS(KEY_ROWS),
      .WIDTH(ROW_BITS)
  ) u_keys (
      .clk_i  (clk_i),
      .req_i  (1'b1),
      .we_i   (write_i),
      .addr_i (table_addr),
      .wdata_i(table_wdata),
      .wmask_i(table_wmask),
      .rdata_o(table_rdata)
  );

  // ---------------------------------------------------------------------------
  // Row read and pair compare
  // ---------------------------------------------------------------------------
  logic                                fetch_q;
  logic           [   ROW_W-1:0]       fetch_row_q;
  sn_sched_leaf_t [KEYS_PER_ROW-1:0]   leaf;
  sn_sched_leaf_t [KEYS_PER_ROW/2-1:0] pair_d;
  sn_sched_leaf_t [KEYS_PER_ROW/2-1:0] pair_q;
  logic                                pair_q_valid;
  logic                                pair_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q       <= '0;
      fetch_q     <= 1'b0;
      fetch_row_q <= '0;
    end else begin
      fetch_q     <= !write_i;
      fetch_row_q <= row_q;
      if (!write_i) begin
        row_q <= row_q + 1'b1;
      end
    end
  end

  for (genvar k = 0; k < KEYS_PER_ROW; k++) begin : g_leaf
    localparam int unsigned COLUMN = k;
    logic [SLOT_W-1:0] slot;

    assign slot                = {fetch_row_q, COLUMN_W'(COLUMN)};
    assign leaf[k].valid       = fetch_q && candidate_i[slot];
    assign leaf[k].slot        = slot;
    assign leaf[k].key.resuming = resuming_i[slot];
    assign leaf[k].key.stale   = stale_i[slot];
    assign leaf[k].key.order   = table_rdata[k*ORDER_W+:ORDER_W];
  end

  for (genvar p = 0; p < KEYS_PER_ROW / 2; p++) begin : g_pair
    assign pair_d[p] = earlier(leaf[2*p], leaf[2*p+1]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_q_valid <= 1'b0;
      pair_last_q  <= 1'b0;
    end else begin
      pair_q_valid <= fetch_q;
      pair_last_q  <= fetch_q && (fetch_row_q == ROW_W'(KEY_ROWS - 1));
    end
  end

  always_ff @(posedge clk_i) begin
    pair_q <= pair_d;
  end

  // ---------------------------------------------------------------------------
  // Row winner, pass accumulator and result
  // ---------------------------------------------------------------------------
  sn_sched_leaf_t    row_best;
  sn_sched_leaf_t    pass_best;
  sn_sched_leaf_t    best;
  logic              best_valid_q;
  logic [SLOT_W-1:0] best_slot_q;
  sn_sched_key_t     best_key_q;
  logic              result_valid_q;
  logic [SLOT_W-1:0] result_slot_q;
  sn_sched_order_t   result_order_q;

  assign best.valid = best_valid_q;
  assign best.slot  = best_slot_q;
  assign best.key   = best_key_q;
  assign row_best   = earlier(pair_q[0], pair_q[1]);
  assign pass_best  = earlier(best, row_best);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_valid_q   <= 1'b0;
      result_valid_q <= 1'b0;
    end else begin
      if (pair_q_valid) begin
        best_valid_q <= pass_best.valid && !pair_last_q;
      end
      if (pair_q_valid && pair_last_q) begin
        result_valid_q <= pass_best.valid;
      end else if (take_i) begin
        result_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pair_q_valid) begin
      best_slot_q <= pass_best.slot;
      best_key_q  <= pass_best.key;
    end
    if (pair_q_valid && pair_last_q) begin
      result_slot_q  <= pass_best.slot;
      result_order_q <= pass_best.key.order;
    end
  end

  assign valid_o = result_valid_q;
  assign slot_o  = result_slot_q;
  assign order_o = result_order_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_STATIC_ASSERT(RowsPowerOfTwo, (1 << ROW_W) == KEY_ROWS)
  `SN_STATIC_ASSERT(PairedLeaves, KEYS_PER_ROW == 4)
  `SN_ASSERT_KNOWN(ResultValidKnown, valid_o)
  `SN_ASSERT_KNOWN(ResultSlotKnown, valid_o ? slot_o : '0)

endmodule
