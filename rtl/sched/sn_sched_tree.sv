// =============================================================================
// sn_sched_tree.sv : pipelined minimum-key comparator tree
// =============================================================================
`include "sn_assert.svh"

module sn_sched_tree #(
    parameter  int unsigned LEAVES  = 64,
    parameter  int unsigned KEY_W   = 72,
    localparam int unsigned INDEX_W = $clog2(LEAVES),
    localparam int unsigned LEVELS  = INDEX_W
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic [ LEAVES-1:0]            valid_i,
    input  logic [ LEAVES-1:0][KEY_W-1:0] key_i,
    output logic                          valid_o,
    output logic [INDEX_W-1:0]            index_o,
    output logic [  KEY_W-1:0]            key_o
);

  // ---------------------------------------------------------------------------
  // Leaf and node registers
  // ---------------------------------------------------------------------------
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int unsigned NODES = LEAVES >> level;

    logic [NODES-1:0]              valid_q;
    logic [NODES-1:0][  KEY_W-1:0] key_q;
    logic [NODES-1:0][INDEX_W-1:0] index_q;

    if (level == 0) begin : g_leaves
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          valid_q <= '0;
        end else begin
          valid_q <= valid_i;
        end
      end

      always_ff @(posedge clk_i) begin
        key_q <= key_i;
      end

      for (genvar node = 0; node < NODES; node++) begin : g_index
        assign index_q[node] = INDEX_W'(node);
      end
    end else begin : g_nodes
      logic [NODES-1:0] pick_right;

      // Pair compare
      for (genvar node = 0; node < NODES; node++) begin : g_pick
        assign pick_right[node] = g_level[level-1].valid_q[2*node+1] &&
            (!g_level[level-1].valid_q[2*node] ||
             (g_level[level-1].key_q[2*node+1] < g_level[level-1].key_q[2*node]));
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          valid_q <= '0;
        end else begin
          for (int node = 0; node < NODES; node++) begin
            valid_q[node] <= g_level[level-1].valid_q[2*node] || g_level[level-1].valid_q[2*node+1];
          end
        end
      end

      always_ff @(posedge clk_i) begin
        for (int node = 0; node < NODES; node++) begin
          key_q[node]   <= pick_right[node] ? g_level[level-1].key_q[2*node+1] :
              g_level[level-1].key_q[2*node];
          index_q[node] <= pick_right[node] ? g_level[level-1].index_q[2*node+1] :
              g_level[level-1].index_q[2*node];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Root
  // ---------------------------------------------------------------------------
  assign valid_o = g_level[LEVELS].valid_q[0];
  assign index_o = g_level[LEVELS].index_q[0];
  assign key_o   = g_level[LEVELS].key_q[0];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_STATIC_ASSERT(LeavesPowerOfTwo, (1 << INDEX_W) == LEAVES)
  `SN_ASSERT_KNOWN(RootValidKnown, valid_o)
  `SN_ASSERT_KNOWN(RootIndexKnown, valid_o ? index_o : '0)

endmodule
