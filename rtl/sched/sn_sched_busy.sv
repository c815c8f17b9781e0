// =============================================================================
// sn_sched_busy.sv : channel busy bits shared by every lane
// =============================================================================
`include "sn_assert.svh"

module sn_sched_busy
  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_sched_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  sn_sched_claim_t [   NUM_LANES-1:0] claim_i,
    input  logic                               done_valid_i,
    input  logic            [      CHAN_W-1:0] done_chan_i,
    output logic            [NUM_CHANNELS-1:0] busy_o
);

  logic [NUM_CHANNELS-1:0] busy_q;
  logic [NUM_CHANNELS-1:0] busy_d;
  logic [NUM_CHANNELS-1:0] claimed;

  // ---------------------------------------------------------------------------
  // Set on a claim, clear on a write-back done
  // ---------------------------------------------------------------------------
  always_comb begin
    claimed = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (claim_i[l].valid) begin
        claimed[claim_i[l].chan[CHAN_IDX_W-1:0]] = 1'b1;
      end
    end
  end

  always_comb begin
    busy_d = busy_q | claimed;
    if (done_valid_i) begin
      busy_d[done_chan_i[CHAN_IDX_W-1:0]] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      busy_q <= busy_d;
    end
  end

  // A claim arrives with its job, so it shows at once
  assign busy_o = busy_q | claimed;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_check
    `SN_ASSERT(ClaimOnIdleChannel, claim_i[l].valid |-> !busy_q[claim_i[l].chan[CHAN_IDX_W-1:0]])
    `SN_ASSERT(ClaimNotOnDone,
               claim_i[l].valid |-> !(done_valid_i && (done_chan_i == claim_i[l].chan)))
    for (genvar m = l + 1; m < NUM_LANES; m++) begin : g_pair
      `SN_ASSERT(OneLanePerChannel,
                 claim_i[l].valid && claim_i[m].valid |-> claim_i[l].chan != claim_i[m].chan)
    end
  end
  `SN_ASSERT(DoneOnBusyChannel, done_valid_i |-> busy_q[done_chan_i[CHAN_IDX_W-1:0]])

endmodule
