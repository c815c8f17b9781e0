// =============================================================================
// sn_sched_tree.sv : pipelined earliest-key comparator tree
// =============================================================================
`include "sn_assert.svh"

module sn_sched_tree
  import sn_sched_pkg::*;
#(
    parameter  int unsigned LEAVES  = 64,
    localparam int unsigned INDEX_W = $clog2(LEAVES),
    localparam int unsigned LEVELS  = INDEX_W
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic          [ LEAVES-1:0]  valid_i,
    input  sn_sched_key_t [ LEAVES-1:0]  key_i,
    output logic                         valid_o,
    output logic          [INDEX_W-1:0]  index_o,
    output sn_sched_key_t                key_o
);

  // ---------------------------------------------------------------------------
  // Levels
  // ---------------------------------------------------------------------------
  // Every second level is registered, so two compares share one clock.
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int unsigned NODES = LEAVES >> level;

    logic          [NODES-1:0]              valid;
    sn_sched_key_t [NODES-1:0]              key;
    logic          [NODES-1:0][INDEX_W-1:0] index;

    if (level == 0) begin : g_leaves
      assign valid = valid_i;
      assign key   = key_i;
      for (genvar node = 0; node < NODES; node++) begin : g_index
        assign index[node] = INDEX_W'(node);
      end
    end else begin : g_nodes
      logic          [NODES-1:0]              pick_right;
      logic          [NODES-1:0]              valid_n;
      sn_sched_key_t [NODES-1:0]              key_n;
      logic          [NODES-1:0][INDEX_W-1:0] index_n;

      // Pair compare
      for (genvar node = 0; node < NODES; node++) begin : g_pick
        assign pick_right[node] = g_level[level-1].valid[2*node+1] &&
            (!g_level[level-1].valid[2*node] ||
             key_before(g_level[level-1].key[2*node+1], g_level[level-1].key[2*node]));
        assign valid_n[node] = g_level[level-1].valid[2*node] || g_level[level-1].valid[2*node+1];
        assign key_n[node] = pick_right[node] ? g_level[level-1].key[2*node+1] :
            g_level[level-1].key[2*node];
        assign index_n[node] = pick_right[node] ? g_level[level-1].index[2*node+1] :
            g_level[level-1].index[2*node];
      end

      if (level % 2 == 0) begin : g_stage
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            valid <= '0;
          end else begin
            valid <= valid_n;
          end
        end

        always_ff @(posedge clk_i) begin
          key   <= key_n;
          index <= index_n;
        end
      end else begin : g_pass
        assign valid = valid_n;
        assign key   = key_n;
        assign index = index_n;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Root
  // ---------------------------------------------------------------------------
  assign valid_o = g_level[LEVELS].valid[0];
  assign index_o = g_level[LEVELS].index[0];
  assign key_o   = g_level[LEVELS].key[0];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_STATIC_ASSERT(LeavesPowerOfTwo, (1 << INDEX_W) == LEAVES)
  `SN_STATIC_ASSERT(RegisteredRoot, LEVELS % 2 == 0)
  `SN_ASSERT_KNOWN(RootValidKnown, valid_o)
  `SN_ASSERT_KNOWN(RootIndexKnown, valid_o ? index_o : '0)

endmodule
