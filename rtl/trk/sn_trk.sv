// =============================================================================
// sn_trk.sv : tracking processor
// =============================================================================
`include "sn_assert.svh"

module sn_trk
  import sn_pkg::*;
  import sn_build_pkg::*;
  import sn_trk_pkg::*;
(
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  sn_dump_t     [   NUM_LANES-1:0]                    dump_i,
    output logic         [   NUM_LANES-1:0]                    dump_ready_o,
    input  logic         [NUM_CHANNELS-1:0][        GEN_W-1:0] gen_i,
    input  sn_lock_cfg_t                                       lock_i,
    input  sn_job_t      [   NUM_LANES-1:0]                    job_i,
    input  sn_ctx_beat_t [   NUM_LANES-1:0]                    restore_i,
    input  logic         [   NUM_LANES-1:0]                    restore_ready_i,
    output sn_trk_loop_req_t                                   loop_o,
    input  logic                                               loop_ready_i,
    input  logic         [      WIDE_W-1:0]                    loop_rdata_i,
    output sn_update_t                                         update_o,
    output logic         [      CHAN_W-1:0]                    update_chan_o,
    input  logic                                               update_ready_i,
    output sn_record_t   [             1:0]                    record_o,
    input  logic         [             1:0]                    record_ready_i,
    output logic         [             1:0]                    stale_drop_o,
    output logic         [             1:0][STALE_COUNT_W-1:0] stale_count_o,
    output logic         [NUM_CHANNELS-1:0]                    chan_busy_o,
    output logic                                               busy_o
);

  logic     [1:0]             queue_ready;
  logic                       fetch_req;
  sn_part_e                   fetch_part;
  logic                       fetch_valid;
  sn_dump_t                   fetch_dump;
  logic     [1:0][DROP_W-1:0] intake_drop;
  logic     [1:0]             core_drop;
  logic                       unused_lock;
  logic     [NUM_CHANNELS-1:0] mailbox_occupied;
  logic     [NUM_CHANNELS-1:0] core_chan_busy;
  sn_trk_loop_req_t           core_loop;
  logic                       core_loop_grant;
  logic                       loop_rvalid_q;
  logic     [LOOP_SEL_W-1:0]  loop_rword_q;

  // Only channel ownership is read from the lock page
  assign unused_lock = ^lock_i;

  // ---------------------------------------------------------------------------
  // Mailbox and queues
  // ---------------------------------------------------------------------------
  sn_trk_mailbox u_mailbox (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .dump_i         (dump_i),
      .dump_ready_o   (dump_ready_o),
      .gen_i          (gen_i),
      .chan_assigned_i(lock_i.chan_assigned),
      .chan_owner_i   (lock_i.chan_owner),
      .queue_ready_o  (queue_ready),
      .fetch_req_i    (fetch_req),
      .fetch_part_i   (fetch_part),
      .fetch_valid_o  (fetch_valid),
      .fetch_dump_o   (fetch_dump),
      .drop_o         (intake_drop),
      .occupied_o     (mailbox_occupied)
  );

  // ---------------------------------------------------------------------------
  // Datapath
  // ---------------------------------------------------------------------------
  sn_trk_core u_core (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .queue_ready_i  (queue_ready),
      .fetch_req_o    (fetch_req),
      .fetch_part_o   (fetch_part),
      .fetch_valid_i  (fetch_valid),
      .fetch_dump_i   (fetch_dump),
      .gen_i          (gen_i),
      .chan_assigned_i(lock_i.chan_assigned),
      .chan_owner_i   (lock_i.chan_owner),
      .record_o       (record_o),
      .record_ready_i (record_ready_i),
      .update_o       (update_o),
      .update_chan_o  (update_chan_o),
      .update_ready_i (update_ready_i),
      .drop_o         (core_drop),
      .loop_o         (core_loop),
      .loop_grant_i   (core_loop_grant),
      .loop_rvalid_i  (loop_rvalid_q),
      .loop_rword_i   (loop_rword_q),
      .loop_rdata_i   (loop_rdata_i),
      .chan_busy_o    (core_chan_busy),
      .busy_o         (busy_o)
  );


  // ---------------------------------------------------------------------------
  // Loop bank port
  // ---------------------------------------------------------------------------
  // Settings copies go first. They come at most seven words per restore, so the
  // datapath waits a few clocks at worst.
  sn_trk_loop_req_t copy_loop;
  logic             copy_ready;

  sn_trk_copy u_copy (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .job_i          (job_i),
      .restore_i      (restore_i),
      .restore_ready_i(restore_ready_i),
      .chan_busy_i    (chan_busy_o),
      .req_o          (copy_loop),
      .ready_i        (copy_ready)
  );

  // The request is registered before it leaves the unit, and stays in the
  // register until the store takes it.
  sn_trk_loop_req_t loop_q;
  logic             loop_from_core_q;
  logic             loop_load;
  logic             pick_copy;

  assign loop_load       = !loop_q.valid || loop_ready_i;
  assign pick_copy       = copy_loop.valid;
  assign copy_ready      = loop_load && pick_copy;
  assign core_loop_grant = loop_load && !pick_copy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_q           <= '0;
      loop_from_core_q <= 1'b0;
    end else if (loop_load) begin
      loop_q           <= pick_copy ? copy_loop : core_loop;
      loop_from_core_q <= !pick_copy;
    end
  end

  assign loop_o = loop_q;

  // A datapath write that waits in the loop port register keeps its channel
  // busy, so it always lands before the store accepts a new START.
  logic [NUM_CHANNELS-1:0] loop_write_busy;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      loop_write_busy[c] = loop_q.valid && loop_q.write && loop_from_core_q
                        && loop_q.chan == CHAN_W'(c);
    end
  end

  assign chan_busy_o = mailbox_occupied | core_chan_busy | loop_write_busy;

  // Read data comes one clock after the store takes a read, and only the
  // datapath reads.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_rvalid_q <= 1'b0;
    end else begin
      loop_rvalid_q <= loop_q.valid && loop_ready_i && !loop_q.write;
    end
  end

  always_ff @(posedge clk_i) begin
    loop_rword_q <= loop_q.word;
  end

  // ---------------------------------------------------------------------------
  // Stale drop counters
  // ---------------------------------------------------------------------------
  logic [1:0][STALE_COUNT_W-1:0] stale_count_d;
  logic [1:0][STALE_COUNT_W-1:0] stale_count_q;
  logic [1:0]                    stale_drop_d;
  logic [1:0]                    stale_drop_q;

  // Counters saturate at their maximum
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      logic [DROP_W-1:0] drops;
      drops            = intake_drop[p] + DROP_W'(core_drop[p]);
      stale_drop_d[p]  = |drops;
      stale_count_d[p] = stale_count_q[p];
      if (stale_count_q[p] > {STALE_COUNT_W{1'b1}} - STALE_COUNT_W'(drops)) begin
        stale_count_d[p] = '1;
      end else begin
        stale_count_d[p] = stale_count_q[p] + STALE_COUNT_W'(drops);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_count_q <= '0;
      stale_drop_q  <= '0;
    end else begin
      stale_count_q <= stale_count_d;
      stale_drop_q  <= stale_drop_d;
    end
  end

  assign stale_count_o = stale_count_q;
  assign stale_drop_o  = stale_drop_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT_KNOWN(RecordValidKnown, {record_o[1].valid, record_o[0].valid})
  `SN_ASSERT_KNOWN(UpdateValidKnown, update_o.valid)
  `SN_ASSERT(UpdateHasChannel, update_o.valid |-> 32'(update_chan_o) < NUM_CHANNELS)
  `SN_ASSERT_HANDSHAKE(LoopRequestHeld, loop_o.valid, loop_ready_i, loop_o)

endmodule
