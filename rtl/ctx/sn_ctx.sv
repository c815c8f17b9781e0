// =============================================================================
// sn_ctx.sv : channel state store
// =============================================================================
`include "sn_assert.svh"

module sn_ctx
  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_sched_pkg::*;
  import sn_ctx_pkg::*;
(
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic               [             1:0]             soft_reset_i,
    output logic               [             1:0]             soft_reset_idle_o,
    input  sn_lock_cfg_t                                      lock_cfg_i,
    input  logic               [      TICK_W-1:0]             tick_i,
    input  logic               [   NUM_BANDS-1:0][SIDX_W-1:0] ring_widx_i,
    input  sn_chan_req_t                                      chan_req_i,
    output sn_chan_rsp_t                                      chan_rsp_o,
    input  sn_job_t            [   NUM_LANES-1:0]             job_i,
    output logic               [   NUM_LANES-1:0]             job_ready_o,
    output sn_ctx_beat_t       [   NUM_LANES-1:0]             restore_o,
    input  logic               [   NUM_LANES-1:0]             restore_ready_i,
    input  sn_wb_t             [   NUM_LANES-1:0]             wb_i,
    output logic               [   NUM_LANES-1:0]             wb_ready_o,
    input  sn_ctx_beat_t       [   NUM_LANES-1:0]             wb_beat_i,
    output logic               [   NUM_LANES-1:0]             wb_beat_ready_o,
    // Entries are applied by parity, so the epoch above bit 0 is not stored.
    // verilator lint_off UNUSEDSIGNAL
    input  sn_ctx_update_req_t                                update_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                              update_ready_o,
    input  sn_ctx_loop_req_t                                  loop_req_i,
    output logic                                              loop_ready_o,
    output sn_ctx_loop_rsp_t                                  loop_rsp_o,
    input  logic               [NUM_CHANNELS-1:0]             busy_i,
    input  logic               [NUM_CHANNELS-1:0]             trk_busy_i,
    input  logic               [NUM_CHANNELS-1:0]             dma_busy_i,
    input  sn_sched_miss_t     [   NUM_LANES-1:0]             miss_i,
    output sn_sched_ctl_t                                     sched_ctl_o,
    output sn_sched_update_t                                  sched_update_o,
    output sn_sched_wb_t                                      sched_wb_o,
    output logic               [             1:0]             part_stop_o,
    output logic               [NUM_CHANNELS-1:0][ GEN_W-1:0] chan_gen_o,
    output logic               [NUM_CHANNELS-1:0]             chan_run_o,
    output logic               [NUM_CHANNELS-1:0]             chan_live_o,
    output sn_events_t         [             1:0]             events_o
);

  localparam int unsigned N = NUM_LANES;
  localparam int unsigned C = NUM_CHANNELS;

  // ---------------------------------------------------------------------------
  // Slot frames
  // ---------------------------------------------------------------------------
  // Every slot decode is a flop of its own, set from the next count, so the
  // slot compares drive no wide fanout.
  logic [ CFG_FRAME_W-1:0] cfg_slot_q;
  logic [ CFG_FRAME_W-1:0] cfg_slot_d;
  logic [LANE_FRAME_W-1:0] lane_slot_q;
  logic [LANE_FRAME_W-1:0] lane_slot_d;
  logic [           N-1:0] cfg_slot_lane_q;
  logic [           N-1:0] set_slot_lane_q;
  logic [           N-1:0] read_slot_lane_q;
  logic [           N-1:0] write_slot_lane_q;
  logic                    update_slot_q;

  assign cfg_slot_d  = (32'(cfg_slot_q) == CFG_FRAME - 1) ? '0 : cfg_slot_q + 1'b1;
  assign lane_slot_d = (32'(lane_slot_q) == LANE_FRAME - 1) ? '0 : lane_slot_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_slot_q    <= '0;
      lane_slot_q   <= '0;
      update_slot_q <= CFG_FRAME == 2;
      for (int l = 0; l < N; l++) begin
        cfg_slot_lane_q[l]   <= l == 0;
        set_slot_lane_q[l]   <= (l + 2 * CFG_FRAME - 2) % CFG_FRAME == 0;
        read_slot_lane_q[l]  <= l == 0;
        write_slot_lane_q[l] <= 1'b0;
      end
    end else begin
      cfg_slot_q    <= cfg_slot_d;
      lane_slot_q   <= lane_slot_d;
      update_slot_q <= 32'(cfg_slot_d) == CFG_FRAME - 2;
      for (int l = 0; l < N; l++) begin
        cfg_slot_lane_q[l]   <= 32'(cfg_slot_d) == l;
        set_slot_lane_q[l]   <= 32'(cfg_slot_d) == (l + 2 * CFG_FRAME - 2) % CFG_FRAME;
        read_slot_lane_q[l]  <= 32'(lane_slot_d) == 2 * l;
        write_slot_lane_q[l] <= 32'(lane_slot_d) == 2 * l + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Jobs, taken one cycle after their issue
  // ---------------------------------------------------------------------------
  sn_ctx_job_t [N-1:0]        job_q;
  logic        [N-1:0][C-1:0] job_hit_q;
  logic        [N-1:0]        restore_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q     <= '0;
      job_hit_q <= '0;
    end else begin
      for (int l = 0; l < N; l++) begin
        for (int c = 0; c < C; c++) begin
          job_hit_q[l][c] <= job_i[l].valid && (job_i[l].chan[CHAN_IDX_W-1:0] == CHAN_IDX_W'(c));
        end
        job_q[l].valid       <= job_i[l].valid;
        job_q[l].chan        <= job_i[l].chan;
        job_q[l].gen         <= job_i[l].gen;
        job_q[l].part        <= job_i[l].part;
        job_q[l].epoch_start <= job_i[l].epoch_start;
        job_q[l].epoch       <= job_i[l].epoch;
      end
    end
  end

  for (genvar l = 0; l < N; l++) begin : g_job_ready
    assign job_ready_o[l] = restore_ready[l] && !job_q[l].valid;
  end

  // ---------------------------------------------------------------------------
  // Channel registers
  // ---------------------------------------------------------------------------
  sn_ctx_update_req_t                             update_q;
  // The write flag of the held loop write is implied by its valid bit.
  // verilator lint_off UNUSEDSIGNAL
  sn_ctx_loop_req_t                               loop_wr_q;
  // verilator lint_on UNUSEDSIGNAL
  sn_ctx_op_t                                     op;
  logic                [ CHAN_W-1:0]              query_chan;
  logic                [EPOCH_W-1:0]              query_epoch;
  logic                                           query_late;
  sn_ctx_take_t        [      N-1:0]              take;
  sn_ctx_chan_event_t  [      N-1:0]              cmd_read;
  sn_ctx_recheck_t     [      N-1:0]              recheck;
  sn_ctx_chan_event_t  [      N-1:0]              wb_stale;
  sn_ctx_wb_done_t                                wb_done;
  logic                                           wb_epoch_start;
  sn_ctx_update_take_t                            update_take;
  logic                                           loop_stale;
  sn_ctx_chan_event_t                             release_ack;
  logic                [      C-1:0]              release_hit;
  logic                [      C-1:0]              host_hit;
  logic                [      N-1:0][      C-1:0] restore_hit;
  logic                [      N-1:0][      C-1:0] wb_hit;
  logic                [      C-1:0]              done_hit_q;
  logic                [      C-1:0]              update_hit_q;
  logic                [      C-1:0]              release_pending;
  logic                                           owner_change;
  logic                [        1:0]              soft_rise;
  sn_chan_state_e      [      C-1:0]              state;
  logic                [      C-1:0][  GEN_W-1:0] gen;
  logic                [      C-1:0]              bump;
  logic                [      C-1:0][ LANE_W-1:0] lane;
  logic                [      C-1:0][ BAND_W-1:0] band;
  logic                [      C-1:0][ SLOT_W-1:0] slot;
  logic                [      C-1:0]              part;
  logic                [      C-1:0]              started;
  logic                [      C-1:0][EPOCH_W-1:0] started_epoch;
  sn_cmd_state_e       [      C-1:0]              cmd_state;
  logic                [      C-1:0][        1:0] present;
  logic                [      C-1:0][        1:0] null_entry;
  logic                [      C-1:0]              closed;
  logic                [      C-1:0][FLAGS_W-1:0] flags;
  logic                [        1:0][       31:0] stale_count;
  logic                [        1:0][       31:0] late_count;
  logic                [        1:0][       31:0] miss_count;

  sn_ctx_chan u_chan (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .lock_cfg_i       (lock_cfg_i),
      .soft_reset_i     (soft_reset_i),
      .op_i             (op),
      .query_chan_i     (query_chan),
      .query_epoch_i    (query_epoch),
      .query_late_o     (query_late),
      .issue_i          (job_i),
      .take_i           (job_q),
      .take_hit_i       (job_hit_q),
      .restore_hit_i    (restore_hit),
      .wb_hit_i         (wb_hit),
      .done_hit_i       (done_hit_q),
      .update_hit_i     (update_hit_q),
      .host_hit_i       (host_hit),
      .take_o           (take),
      .cmd_read_i       (cmd_read),
      .recheck_i        (recheck),
      .wb_stale_i       (wb_stale),
      .wb_done_i        (wb_done),
      .wb_epoch_start_o (wb_epoch_start),
      .update_i         (update_take),
      .loop_stale_i     (loop_stale),
      .loop_part_i      (loop_wr_q.part),
      .miss_i           (miss_i),
      .release_ack_i    (release_ack),
      .release_hit_i    (release_hit),
      .release_pending_o(release_pending),
      .owner_change_o   (owner_change),
      .part_stop_o      (soft_rise),
      .state_o          (state),
      .gen_o            (gen),
      .bump_o           (bump),
      .lane_o           (lane),
      .band_o           (band),
      .slot_o           (slot),
      .part_o           (part),
      .started_o        (started),
      .started_epoch_o  (started_epoch),
      .cmd_state_o      (cmd_state),
      .present_o        (present),
      .null_o           (null_entry),
      .closed_o         (closed),
      .flags_o          (flags),
      .stale_count_o    (stale_count),
      .late_count_o     (late_count),
      .miss_count_o     (miss_count),
      .events_o         (events_o)
  );

  // ---------------------------------------------------------------------------
  // Host requests
  // ---------------------------------------------------------------------------
  logic                   host_bank_req;
  logic                   host_bank_gnt;
  logic                   host_cfg_req;
  logic                   host_cfg_we;
  logic [ CFG_ADDR_W-1:0] host_cfg_addr;
  logic [ CTX_BEAT_W-1:0] host_cfg_wdata;
  logic [ CTX_BEAT_W-1:0] host_cfg_wmask;
  logic                   host_cmd_req;
  logic                   host_cmd_we;
  logic [      CMD_W-1:0] host_cmd_wdata;
  logic [      CMD_W-1:0] host_cmd_wmask;
  logic                   host_set_req;
  logic                   host_set_we;
  logic [      SET_W-1:0] set_rdata;
  logic [      SET_W-1:0] host_set_wdata;
  logic [      SET_W-1:0] host_set_wmask;
  logic                   host_lane_req;
  logic [LANE_ADDR_W-1:0] host_lane_addr;
  logic                   host_lane_gnt;
  logic [ CTX_BEAT_W-1:0] cfg_rdata;
  logic [      CMD_W-1:0] cmd_rdata;
  logic [ CTX_BEAT_W-1:0] lane_rdata;
  logic [   UPDATE_W-1:0] update_rdata;

  sn_ctx_host u_host (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .lock_cfg_i       (lock_cfg_i),
      .soft_reset_i     (soft_reset_i),
      .soft_reset_idle_o(soft_reset_idle_o),
      .ring_widx_i      (ring_widx_i),
      .chan_req_i       (chan_req_i),
      .chan_rsp_o       (chan_rsp_o),
      .state_i          (state),
      .gen_i            (gen),
      .lane_i           (lane),
      .band_i           (band),
      .slot_i           (slot),
      .part_i           (part),
      .started_i        (started),
      .started_epoch_i  (started_epoch),
      .cmd_state_i      (cmd_state),
      .present_i        (present),
      .null_i           (null_entry),
      .closed_i         (closed),
      .flags_i          (flags),
      .release_pending_i(release_pending),
      .owner_change_i   (owner_change),
      .soft_rise_i      (soft_rise),
      .stale_count_i    (stale_count),
      .late_count_i     (late_count),
      .miss_count_i     (miss_count),
      .busy_i           (busy_i),
      .trk_busy_i       (trk_busy_i),
      .dma_busy_i       (dma_busy_i),
      .op_o             (op),
      .chan_hit_o       (host_hit),
      .query_chan_o     (query_chan),
      .query_epoch_o    (query_epoch),
      .query_late_i     (query_late),
      .release_ack_o    (release_ack),
      .release_hit_o    (release_hit),
      .sched_ctl_o      (sched_ctl_o),
      .bank_req_o       (host_bank_req),
      .bank_gnt_i       (host_bank_gnt),
      .cfg_req_o        (host_cfg_req),
      .cfg_we_o         (host_cfg_we),
      .cfg_addr_o       (host_cfg_addr),
      .cfg_wdata_o      (host_cfg_wdata),
      .cfg_wmask_o      (host_cfg_wmask),
      .cfg_rdata_i      (cfg_rdata),
      .cmd_req_o        (host_cmd_req),
      .cmd_we_o         (host_cmd_we),
      .cmd_wdata_o      (host_cmd_wdata),
      .cmd_wmask_o      (host_cmd_wmask),
      .cmd_rdata_i      (cmd_rdata),
      .set_req_o        (host_set_req),
      .set_we_o         (host_set_we),
      .set_wdata_o      (host_set_wdata),
      .set_wmask_o      (host_set_wmask),
      .set_rdata_i      (set_rdata),
      .lane_req_o       (host_lane_req),
      .lane_addr_o      (host_lane_addr),
      .lane_gnt_i       (host_lane_gnt)
  );

  // ---------------------------------------------------------------------------
  // Restore and write-back engines
  // ---------------------------------------------------------------------------
  logic         [N-1:0]                    rs_cfg_req;
  logic         [N-1:0]                    rs_cfg_we;
  logic         [N-1:0][   CFG_ADDR_W-1:0] rs_cfg_addr;
  logic         [N-1:0]                    rs_set_req;
  logic         [N-1:0][   CMD_ADDR_W-1:0] rs_set_addr;
  logic         [N-1:0]                    rs_lane_req;
  logic         [N-1:0][  LANE_ADDR_W-1:0] rs_lane_addr;
  logic         [N-1:0]                    rs_cmd_req;
  logic         [N-1:0][   CMD_ADDR_W-1:0] rs_cmd_addr;
  logic         [N-1:0]                    rs_update_req;
  logic         [N-1:0][UPDATE_ADDR_W-1:0] rs_update_addr;
  logic         [N-1:0]                    wb_lane_req;
  logic         [N-1:0][  LANE_ADDR_W-1:0] wb_lane_addr;
  logic         [N-1:0][   CTX_BEAT_W-1:0] wb_lane_wdata;
  sn_sched_wb_t [N-1:0]                    wb_lane_done;

  for (genvar l = 0; l < N; l++) begin : g_lane
    sn_ctx_restore u_restore (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .job_valid_i    (job_q[l].valid),
        .job_chan_i     (job_q[l].chan[CHAN_IDX_W-1:0]),
        .job_hit_i      (job_hit_q[l]),
        .job_gen_i      (job_q[l].gen),
        .job_start_i    (job_q[l].epoch_start),
        .job_epoch_i    (job_q[l].epoch),
        .take_i         (take[l]),
        .job_ready_o    (restore_ready[l]),
        .cfg_slot_i     (cfg_slot_lane_q[l]),
        .set_slot_i     (set_slot_lane_q[l]),
        .lane_slot_i    (read_slot_lane_q[l]),
        .cfg_req_o      (rs_cfg_req[l]),
        .cfg_we_o       (rs_cfg_we[l]),
        .cfg_addr_o     (rs_cfg_addr[l]),
        .cfg_rdata_i    (cfg_rdata),
        .lane_req_o     (rs_lane_req[l]),
        .lane_addr_o    (rs_lane_addr[l]),
        .lane_rdata_i   (lane_rdata),
        .set_req_o      (rs_set_req[l]),
        .set_addr_o     (rs_set_addr[l]),
        .cmd_req_o      (rs_cmd_req[l]),
        .cmd_addr_o     (rs_cmd_addr[l]),
        .cmd_rdata_i    (cmd_rdata),
        .update_req_o   (rs_update_req[l]),
        .update_addr_o  (rs_update_addr[l]),
        .update_rdata_i (update_rdata),
        .cmd_read_o     (cmd_read[l]),
        .recheck_o      (recheck[l]),
        .hit_o          (restore_hit[l]),
        .restore_o      (restore_o[l]),
        .restore_ready_i(restore_ready_i[l])
    );

    sn_ctx_wb #(
        .LANE(l)
    ) u_wb (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .tick_i      (tick_i),
        .gen_i       (gen),
        .bump_i      (bump),
        .wb_i        (wb_i[l]),
        .wb_ready_o  (wb_ready_o[l]),
        .beat_i      (wb_beat_i[l]),
        .beat_ready_o(wb_beat_ready_o[l]),
        .lane_slot_i (write_slot_lane_q[l]),
        .lane_req_o  (wb_lane_req[l]),
        .lane_addr_o (wb_lane_addr[l]),
        .lane_wdata_o(wb_lane_wdata[l]),
        .stale_o     (wb_stale[l]),
        .hit_o       (wb_hit[l]),
        .done_o      (wb_lane_done[l])
    );
  end

  // ---------------------------------------------------------------------------
  // Configuration, settings, command and update banks
  // ---------------------------------------------------------------------------
  logic                     lane_cfg_use;
  logic                     cfg_req;
  logic                     cfg_we;
  logic [   CFG_ADDR_W-1:0] cfg_addr;
  logic [   CTX_BEAT_W-1:0] cfg_wdata;
  logic [   CTX_BEAT_W-1:0] cfg_wmask;
  logic                     set_req;
  logic                     set_we;
  logic [   CMD_ADDR_W-1:0] set_addr;
  logic                     set_read_q;
  logic [        SET_W-1:0] set_hold_q;
  logic                     cmd_req;
  logic                     cmd_we;
  logic [   CMD_ADDR_W-1:0] cmd_addr;
  logic                     update_req;
  logic [UPDATE_ADDR_W-1:0] update_addr;

  // A lane's requests are raised only in its own slots, so at most one is set
  always_comb begin
    lane_cfg_use = 1'b0;
    cfg_addr     = host_cfg_addr;
    cfg_we       = host_cfg_we;
    cfg_wdata    = host_cfg_wdata;
    cfg_wmask    = host_cfg_wmask;
    set_addr     = host_cfg_addr[CFG_ADDR_W-1:3];
    set_we       = host_set_we;
    cmd_addr     = host_cfg_addr[CFG_ADDR_W-1:3];
    update_addr  = {update_q.chan[CHAN_IDX_W-1:0], update_q.update.epoch[0]};
    update_req   = 1'b0;
    for (int l = 0; l < N; l++) begin
      if (rs_cfg_req[l] || rs_set_req[l] || rs_cmd_req[l] || rs_update_req[l]) begin
        lane_cfg_use = 1'b1;
      end
      if (rs_cfg_req[l]) begin
        cfg_addr  = rs_cfg_addr[l];
        cfg_we    = rs_cfg_we[l];
        cfg_wdata = set_beat_data(set_hold_q, rs_cfg_addr[l][0]);
        cfg_wmask = set_beat_mask(set_hold_q, rs_cfg_addr[l][0]);
      end
      if (rs_set_req[l]) begin
        set_addr = rs_set_addr[l];
        set_we   = 1'b0;
      end
      if (rs_cmd_req[l]) begin
        cmd_addr = rs_cmd_addr[l];
      end
      if (rs_update_req[l]) begin
        update_addr = rs_update_addr[l];
        update_req  = 1'b1;
      end
    end
  end

  assign host_bank_gnt = host_bank_req && !lane_cfg_use;
  assign cfg_req       = (|rs_cfg_req) || host_cfg_req;
  assign set_req       = (|rs_set_req) || host_set_req;
  assign cmd_req       = (|rs_cmd_req) || host_cmd_req;
  assign cmd_we        = !(|rs_cmd_req) && host_cmd_we;

  sn_ram_sp #(
      .WORDS(CFG_BANK_WORDS),
      .WIDTH(CTX_BEAT_W)
  ) u_cfg_bank (
      .clk_i  (clk_i),
      .req_i  (cfg_req),
      .we_i   (cfg_we),
      .addr_i (cfg_addr),
      .wdata_i(cfg_wdata),
      .wmask_i(cfg_wmask),
      .rdata_o(cfg_rdata)
  );

  // Staged loop words and their staged bits
  sn_ram_sp #(
      .WORDS(NUM_CHANNELS),
      .WIDTH(SET_W)
  ) u_set_bank (
      .clk_i  (clk_i),
      .req_i  (set_req),
      .we_i   (set_we),
      .addr_i (set_addr),
      .wdata_i(host_set_wdata),
      .wmask_i(host_set_wmask),
      .rdata_o(set_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_read_q <= 1'b0;
    end else begin
      set_read_q <= |rs_set_req;
    end
  end

  always_ff @(posedge clk_i) begin
    if (set_read_q) begin
      set_hold_q <= set_rdata;
    end
  end

  sn_ram_sp #(
      .WORDS(NUM_CHANNELS),
      .WIDTH(CMD_W)
  ) u_cmd_bank (
      .clk_i  (clk_i),
      .req_i  (cmd_req),
      .we_i   (cmd_we),
      .addr_i (cmd_addr),
      .wdata_i(host_cmd_wdata),
      .wmask_i(host_cmd_wmask),
      .rdata_o(cmd_rdata)
  );

  // ---------------------------------------------------------------------------
  // Update entries
  // ---------------------------------------------------------------------------
  // An entry is taken in the cycle before the shared slot, where no lane reads
  // the bank, and written in that slot after its generation check.
  logic               update_stale;
  logic               update_we;
  logic [  GEN_W-1:0] update_gen;
  sn_ctx_update_t     update_entry;

  assign update_ready_o = update_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_q     <= '0;
      update_hit_q <= '0;
    end else begin
      update_q       <= update_i;
      update_q.valid <= update_i.valid && update_ready_o;
      for (int c = 0; c < C; c++) begin
        update_hit_q[c] <= update_i.chan[CHAN_IDX_W-1:0] == CHAN_IDX_W'(c);
      end
    end
  end

  logic [GEN_W-1:0] update_gen_sel;
  logic             update_bump_sel;
  logic [GEN_W-1:0] loop_gen_sel;
  logic             loop_bump_sel;
  logic [  C-1:0]   loop_hit_q;

  always_comb begin
    update_gen_sel  = '0;
    update_bump_sel = 1'b0;
    loop_gen_sel    = '0;
    loop_bump_sel   = 1'b0;
    for (int c = 0; c < C; c++) begin
      update_gen_sel  = update_gen_sel | (gen[c] & {GEN_W{update_hit_q[c]}});
      update_bump_sel = update_bump_sel | (bump[c] & update_hit_q[c]);
      loop_gen_sel    = loop_gen_sel | (gen[c] & {GEN_W{loop_hit_q[c]}});
      loop_bump_sel   = loop_bump_sel | (bump[c] & loop_hit_q[c]);
    end
  end

  assign update_gen = update_gen_sel - GEN_W'(update_bump_sel);
  assign update_stale = update_q.update.gen != update_gen;
  assign update_we    = update_q.valid && !update_stale;

  always_comb begin
    update_entry                 = '0;
    update_entry.valid           = update_q.update.valid;
    update_entry.is_null         = update_q.update.is_null;
    update_entry.gen             = update_q.update.gen;
    update_entry.carr_rate       = update_q.update.carr_rate;
    update_entry.code_rate       = update_q.update.code_rate;
    update_entry.jump_sixteenths = update_q.update.jump_sixteenths;
    update_entry.sec_set         = update_q.update.sec_set;
    update_entry.sec_index       = update_q.update.sec_index;
  end

  sn_ram_sp #(
      .WORDS(2 * NUM_CHANNELS),
      .WIDTH(UPDATE_W)
  ) u_update_bank (
      .clk_i  (clk_i),
      .req_i  (update_req || update_we),
      .we_i   (!update_req),
      .addr_i (update_addr),
      .wdata_i(update_entry),
      .wmask_i('1),
      .rdata_o(update_rdata)
  );

  always_comb begin
    update_take        = '0;
    update_take.valid  = update_q.valid;
    update_take.chan   = update_q.chan;
    update_take.part   = update_q.part;
    update_take.parity = update_q.update.epoch[0];
    update_take.stale  = update_stale;
  end

  // ---------------------------------------------------------------------------
  // Lane bank
  // ---------------------------------------------------------------------------
  logic                   lane_use;
  logic                   lane_req;
  logic                   lane_we;
  logic [LANE_ADDR_W-1:0] lane_addr;
  logic [ CTX_BEAT_W-1:0] lane_wdata;

  always_comb begin
    lane_use   = 1'b0;
    lane_we    = 1'b0;
    lane_addr  = host_lane_addr;
    lane_wdata = '0;
    for (int l = 0; l < N; l++) begin
      if (rs_lane_req[l]) begin
        lane_use  = 1'b1;
        lane_addr = rs_lane_addr[l];
      end
      if (wb_lane_req[l]) begin
        lane_use   = 1'b1;
        lane_we    = 1'b1;
        lane_addr  = wb_lane_addr[l];
        lane_wdata = wb_lane_wdata[l];
      end
    end
    if (!lane_use && host_lane_req) begin
      lane_we = 1'b1;
    end
  end

  assign host_lane_gnt = host_lane_req && !lane_use;
  assign lane_req      = lane_use || host_lane_req;

  sn_ram_sp #(
      .WORDS(LANE_BANK_WORDS),
      .WIDTH(CTX_BEAT_W)
  ) u_lane_bank (
      .clk_i  (clk_i),
      .req_i  (lane_req),
      .we_i   (lane_we),
      .addr_i (lane_addr),
      .wdata_i(lane_wdata),
      .wmask_i('1),
      .rdata_o(lane_rdata)
  );

  // ---------------------------------------------------------------------------
  // Loop bank
  // ---------------------------------------------------------------------------
  // A write is checked and performed in the cycle after it is taken, and the
  // bank takes no access in that cycle. Reads go to the macros at once.
  logic             [  GEN_W-1:0]     loop_gen;
  logic                               loop_write;
  logic                               loop_read;
  logic                               loop_read_q;
  logic             [LOOP_ADDR_W-1:0] loop_addr;
  logic             [LOOP_PARTS-1:0]  loop_part_q;

  assign loop_ready_o = !loop_wr_q.valid;
  assign loop_read    = loop_req_i.valid && !loop_req_i.write && loop_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_wr_q   <= '0;
      loop_read_q <= 1'b0;
      loop_hit_q  <= '0;
    end else begin
      loop_wr_q       <= loop_req_i;
      loop_wr_q.valid <= loop_req_i.valid && loop_req_i.write && loop_ready_o;
      loop_read_q     <= loop_read;
      for (int c = 0; c < C; c++) begin
        loop_hit_q[c] <= loop_req_i.chan[CHAN_IDX_W-1:0] == CHAN_IDX_W'(c);
      end
    end
  end

  assign loop_gen = loop_gen_sel - GEN_W'(loop_bump_sel);
  assign loop_stale = loop_wr_q.valid && (loop_wr_q.gen != loop_gen);
  assign loop_write = loop_wr_q.valid && !loop_stale;
  assign loop_addr  = loop_wr_q.valid ? {loop_wr_q.chan[CHAN_IDX_W-1:0], loop_wr_q.word} :
      {loop_req_i.chan[CHAN_IDX_W-1:0], loop_req_i.word};

  // Macros of 256 words, whose access time leaves room for the output port
  logic [LOOP_PARTS-1:0][LOOP_WORD_W-1:0] loop_part_rdata;

  for (genvar k = 0; k < LOOP_PARTS; k++) begin : g_loop_part
    logic select;

    assign select = (LOOP_PARTS == 1) ||
        (32'(loop_addr >> LOOP_PART_AW) == k);

    sn_ram_sp #(
        .WORDS(LOOP_PART_WORDS),
        .WIDTH(LOOP_WORD_W)
    ) u_loop_bank (
        .clk_i  (clk_i),
        .req_i  (select && (loop_write || loop_read)),
        .we_i   (loop_write),
        .addr_i (LOOP_PART_AW'(loop_addr)),
        .wdata_i(loop_wr_q.wdata),
        .wmask_i('1),
        .rdata_o(loop_part_rdata[k])
    );

    always_ff @(posedge clk_i) begin
      if (loop_read) begin
        loop_part_q[k] <= select;
      end
    end
  end

  always_comb begin
    loop_rsp_o.rdata = '0;
    for (int k = 0; k < LOOP_PARTS; k++) begin
      loop_rsp_o.rdata = loop_rsp_o.rdata | (loop_part_rdata[k] & {LOOP_WORD_W{loop_part_q[k]}});
    end
  end

  assign loop_rsp_o.valid = loop_read_q;

  // ---------------------------------------------------------------------------
  // Write-back done and scheduler events
  // ---------------------------------------------------------------------------
  // The header of the lane that owns the next write slot is copied one clock
  // ahead, because a write-back ends only in its lane's write slot and its
  // header is held while it writes.
  sn_sched_wb_t done;
  sn_sched_wb_t done_pre_q;
  logic         done_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_pre_q <= '0;
      done_hit_q <= '0;
    end else begin
      for (int l = 0; l < N; l++) begin
        if (read_slot_lane_q[l]) begin
          done_pre_q <= wb_lane_done[l];
          done_hit_q <= wb_hit[l];
        end
      end
    end
  end

  always_comb begin
    done_valid = 1'b0;
    for (int l = 0; l < N; l++) begin
      done_valid = done_valid || wb_lane_done[l].valid;
    end
    done       = '0;
    if (done_valid) begin
      done       = done_pre_q;
      done.valid = 1'b1;
    end
  end

  always_comb begin
    wb_done             = '0;
    wb_done.valid       = done.valid;
    wb_done.chan        = done.chan;
    wb_done.dropped     = done.dropped;
    wb_done.stopped     = done.stopped;
    wb_done.overrun     = done.overrun;
    wb_done.epoch_start = done.next_epoch_start;
    wb_done.epoch       = done.next_epoch;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sched_wb_o     <= '0;
      sched_update_o <= '0;
      part_stop_o    <= '0;
    end else begin
      sched_wb_o                  <= done;
      sched_wb_o.next_epoch_start <= wb_epoch_start;
      sched_update_o.valid        <= update_we;
      sched_update_o.chan         <= update_q.chan;
      sched_update_o.parity       <= update_q.update.epoch[0];
      part_stop_o                 <= soft_rise;
    end
  end

  // ---------------------------------------------------------------------------
  // Channel vectors
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < C; c++) begin : g_vector
    assign chan_run_o[c]  = state[c] == CHAN_RUNNING;
    assign chan_live_o[c] = state[c] != CHAN_FREE;
  end

  assign chan_gen_o = gen;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic [N-1:0] done_lane;
  logic [N-1:0] cfg_bank_lane;
  logic [N-1:0] set_bank_lane;
  logic [N-1:0] lane_bank_lane;

  for (genvar l = 0; l < N; l++) begin : g_check
    assign done_lane[l]      = wb_lane_done[l].valid;
    assign cfg_bank_lane[l]  = rs_cfg_req[l] || rs_cmd_req[l] || rs_update_req[l];
    assign set_bank_lane[l]  = rs_set_req[l];
    assign lane_bank_lane[l] = rs_lane_req[l] || wb_lane_req[l];
    `SN_ASSERT(JobTakenWhenReady, job_i[l].valid |-> job_ready_o[l])
    `SN_ASSERT(DoneFromSlotLane, wb_lane_done[l].valid |-> done == wb_lane_done[l])
    `SN_ASSERT(DoneHitFromSlotLane, wb_lane_done[l].valid |-> done_hit_q == wb_hit[l])
  end
  `SN_ASSERT_HANDSHAKE(UpdateHeld, update_i.valid, update_ready_o, update_i)
  `SN_ASSERT_ONEHOT0(OneWriteBackDone, done_lane)
  `SN_ASSERT_ONEHOT0(OneLaneOnConfigBanks, cfg_bank_lane)
  `SN_ASSERT_ONEHOT0(OneLaneOnSettingsBank, set_bank_lane)
  `SN_ASSERT(UpdateWriteInSharedSlot, update_we |-> !update_req)
  `SN_ASSERT(LoopWriteAlone, loop_wr_q.valid |-> !loop_read)
  `SN_ASSERT_ONEHOT0(OneLaneOnLaneBank, lane_bank_lane)
  `SN_ASSERT(UpdateHitIsChannel,
             update_q.valid |-> update_hit_q == (C'(1) << update_q.chan[CHAN_IDX_W-1:0]))
  `SN_ASSERT(LoopHitIsChannel,
             loop_wr_q.valid |-> loop_hit_q == (C'(1) << loop_wr_q.chan[CHAN_IDX_W-1:0]))
  `SN_ASSERT(SlotFlagsFollowCount, update_ready_o == (32'(cfg_slot_q) == CFG_FRAME - 2))
  `SN_ASSERT(HostWaitsForLane, !(host_cfg_req && lane_cfg_use))
  `SN_COVER(StaleWriteBack, |wb_stale)
  `SN_COVER(UpdateDropped, update_q.valid && update_stale)
  `SN_COVER(LoopWordsApplied, |rs_cfg_we)

endmodule
