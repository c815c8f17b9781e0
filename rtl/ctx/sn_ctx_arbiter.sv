// =============================================================================
// sn_ctx_arbiter.sv : commit and epoch-start take arbiter
// =============================================================================
`include "sn_assert.svh"

module sn_ctx_arbiter
  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_sched_pkg::*;
  import sn_ctx_pkg::*;
(
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    input  logic               [      CHAN_W-1:0]                   query_chan_i,
    input  logic               [     EPOCH_W-1:0]                   query_epoch_i,
    input  logic               [NUM_CHANNELS-1:0]                   host_hit_i,
    input  logic                                                    query_load_i,
    input  logic                                                    query_held_i,
    output logic                                                    query_late_o,
    output logic                                                    query_next_o,
    // Only the valid, epoch start and channel fields of an issued job are used here.
    // verilator lint_off UNUSEDSIGNAL
    input  sn_job_t            [   NUM_LANES-1:0]                   issue_i,
    // verilator lint_on UNUSEDSIGNAL
    input  sn_ctx_job_t        [   NUM_LANES-1:0]                   take_i,
    input  logic               [   NUM_LANES-1:0][NUM_CHANNELS-1:0] take_hit_i,
    output sn_ctx_take_t       [   NUM_LANES-1:0]                   take_o,
    // Only the epoch fields of the write-back done are compared here.
    // verilator lint_off UNUSEDSIGNAL
    input  sn_ctx_wb_done_t                                         wb_done_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic               [NUM_CHANNELS-1:0]                   done_hit_i,
    output logic                                                    wb_epoch_start_o,
    output logic                                                    done_part_o,

    // Channel state
    input  logic               [NUM_CHANNELS-1:0]                   part_i,
    input  logic               [NUM_CHANNELS-1:0]                   started_i,
    input  logic               [NUM_CHANNELS-1:0][     EPOCH_W-1:0] started_epoch_i,
    input  sn_cmd_state_e      [NUM_CHANNELS-1:0]                   cmd_state_i,
    input  logic               [NUM_CHANNELS-1:0]                   cmd_next_i,
    input  logic               [NUM_CHANNELS-1:0][             1:0] null_i,
    input  logic               [NUM_CHANNELS-1:0]                   inject_i
);

  localparam int unsigned C = NUM_CHANNELS;

  // ---------------------------------------------------------------------------
  // Commit
  // ---------------------------------------------------------------------------
  // Jobs are taken one cycle after their issue. A commit is late for a job
  // issued in its own cycle or the one before, which has not reached the
  // started epoch yet. Such a job starts the epoch after the started one.
  // A commit beside an epoch-start take marks its command for the epoch after
  // the taken one, because the started epoch moves at the end of that cycle.
  //
  // The started epoch of the request's channel is selected once, in the cycle
  // after the request is taken, and then follows the channel's epoch-start
  // takes, so the late check of the effect cycle starts from flops. A host
  // request reaches its effect cycle at the earliest two cycles after that.
  logic [EPOCH_W-1:0] select_started;
  logic               select_started_flag;
  logic [EPOCH_W-1:0] take_epoch;
  logic [EPOCH_W-1:0] query_started;
  logic               query_started_flag;
  logic [EPOCH_W-1:0] query_distance;
  logic [EPOCH_W-1:0] query_next_distance;
  logic               query_started_late;
  logic               query_next_late;
  logic               query_taking;
  logic               query_issued;

  always_comb begin
    select_started      = '0;
    select_started_flag = 1'b0;
    for (int c = 0; c < C; c++) begin
      select_started      = select_started | (started_epoch_i[c] & {EPOCH_W{host_hit_i[c]}});
      select_started_flag = select_started_flag | (started_i[c] & host_hit_i[c]);
    end
  end

  assign query_distance      = query_epoch_i - query_started;
  assign query_next_distance = query_started_flag ? (query_distance - 1'b1) : query_epoch_i;
  assign query_started_late  = query_started_flag &&
      (query_distance[EPOCH_W-1] || (query_distance == '0));
  assign query_next_late     = query_next_distance[EPOCH_W-1] || (query_next_distance == '0);

  always_comb begin
    query_taking = 1'b0;
    query_issued = 1'b0;
    take_epoch   = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (take_i[l].valid && take_i[l].epoch_start && (take_i[l].chan == query_chan_i)) begin
        query_taking = 1'b1;
        take_epoch   = take_i[l].epoch;
      end
      if (issue_i[l].valid && issue_i[l].epoch_start && (issue_i[l].chan == query_chan_i)) begin
        query_issued = 1'b1;
      end
    end
  end

  // An epoch-start take starts the epoch after the started one, or epoch 0
  // after a START (TakeStartsNextEpoch of the channel registers).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      query_started      <= '0;
      query_started_flag <= 1'b0;
    end else if (query_taking) begin
      query_started      <= take_epoch;
      query_started_flag <= 1'b1;
    end else if (query_load_i) begin
      query_started      <= select_started;
      query_started_flag <= select_started_flag;
    end
  end

  assign query_late_o = query_started_late || ((query_taking || query_issued) && query_next_late);
  assign query_next_o = query_taking ? (query_next_distance == EPOCH_W'(1'b1)) :
      (query_next_distance == '0);

  // ---------------------------------------------------------------------------
  // Restore takes
  // ---------------------------------------------------------------------------
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_take
    logic pending;
    logic next;
    logic null_entry;
    logic inject;

    always_comb begin
      pending    = 1'b0;
      next       = 1'b0;
      null_entry = 1'b0;
      inject     = 1'b0;
      for (int c = 0; c < C; c++) begin
        pending    = pending | (take_hit_i[l][c] & (cmd_state_i[c] == CMD_PENDING));
        next       = next | (take_hit_i[l][c] & cmd_next_i[c]);
        null_entry = null_entry | (take_hit_i[l][c] & null_i[c][take_i[l].epoch[0]]);
        inject     = inject | (take_hit_i[l][c] & inject_i[c]);
      end
    end

    assign take_o[l].claim       = take_i[l].epoch_start && pending && next;
    assign take_o[l].recheck     = take_i[l].epoch_start && pending && !next;
    assign take_o[l].null_entry  = null_entry;
    assign take_o[l].inject_mode = take_i[l].epoch_start && inject;
  end

  // ---------------------------------------------------------------------------
  // Write-back done
  // ---------------------------------------------------------------------------
  // A write-back whose next epoch is the started one restarts that epoch
  logic [EPOCH_W-1:0] done_started_epoch;
  logic               done_started;
  logic               done_part;

  always_comb begin
    done_started_epoch = '0;
    done_started       = 1'b0;
    done_part          = 1'b0;
    for (int c = 0; c < C; c++) begin
      done_started_epoch = done_started_epoch | (started_epoch_i[c] & {EPOCH_W{done_hit_i[c]}});
      done_started       = done_started | (started_i[c] & done_hit_i[c]);
      done_part          = done_part | (part_i[c] & done_hit_i[c]);
    end
  end

  assign wb_epoch_start_o = wb_done_i.epoch_start &&
      !(done_started && (done_started_epoch == wb_done_i.epoch));
  assign done_part_o      = done_part;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT(QueryFollowsChannel,
             query_held_i |->
             (query_started == select_started) && (query_started_flag == select_started_flag))
  `SN_ASSERT(QueryHitIsChannel, host_hit_i == (C'(1) << query_chan_i[CHAN_IDX_W-1:0]))
  `SN_ASSERT(DoneHitIsChannel,
             wb_done_i.valid |-> done_hit_i == (C'(1) << wb_done_i.chan[CHAN_IDX_W-1:0]))

endmodule
