// =============================================================================
// sn_lane.sv : 16-sample correlator lane
// =============================================================================
`include "sn_assert.svh"

module sn_lane
  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_cs_pkg::*;
  import sn_lane_pkg::*;
#(
    parameter int unsigned LANE        = 0,
    parameter int unsigned FETCH_DEPTH = 3
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic            [   TICK_W-1:0] tick_i,
    input  sn_job_t                         job_i,
    output logic                            job_ready_o,
    input  sn_ctx_beat_t                    beat_i,
    output logic                            beat_ready_o,
    output sn_wb_t                          wb_o,
    input  logic                            wb_ready_i,
    output sn_ctx_beat_t                    wb_beat_o,
    input  logic                            wb_beat_ready_i,
    output sn_dump_t                        dump_o,
    input  logic                            dump_ready_i,
    output sn_ring_rd_req_t [NUM_BANDS-1:0] ring_req_o,
    input  sn_ring_rd_rsp_t [NUM_BANDS-1:0] ring_rsp_i,
    input  sn_meas_epoch_t                  meas_epoch_i,
    output sn_cs_lane_req_t                 cs_req_o,
    input  sn_cs_lane_rsp_t                 cs_rsp_i
);

  `SN_STATIC_ASSERT(g_lane_index, LANE < NUM_LANES)
  `SN_STATIC_ASSERT(g_window, CS_WINDOW == WINDOW)
  `SN_STATIC_ASSERT(g_generators, CS_GENS == GENS)
  `SN_STATIC_ASSERT(g_context, LANE_STATE_W + CS_CTX_W == LANE_CTX_W)
  `SN_STATIC_ASSERT(g_window_latency, CS_ADVANCE_LATENCY == 3)
  `SN_STATIC_ASSERT(g_advance_width, CS_ADVANCE_W == ADVANCE_W)

  // ---------------------------------------------------------------------------
  // Restore and preparation
  // ---------------------------------------------------------------------------
  logic                               restoring;
  logic                               fetch_push;
  logic                               next_valid;
  sn_lane_job_t                       next_job;
  logic                               sec_load;
  logic         [GENS-1:0][SEC_W-1:0] sec_place;
  logic                               take;
  sn_ctx_beat_t                       cs_restore;

  sn_lane_restore u_restore (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .job_i           (job_i),
      .job_ready_o     (job_ready_o),
      .beat_i          (beat_i),
      .beat_ready_o    (beat_ready_o),
      .meas_epoch_i    (meas_epoch_i),
      .cs_next_loaded_i(cs_rsp_i.next_loaded),
      .cs_restore_o    (cs_restore),
      .restoring_o     (restoring),
      .fetch_push_o    (fetch_push),
      .next_valid_o    (next_valid),
      .next_o          (next_job),
      .sec_load_o      (sec_load),
      .sec_place_o     (sec_place),
      .take_i          (take)
  );

  // ---------------------------------------------------------------------------
  // Ring reads
  // ---------------------------------------------------------------------------
  logic                                        word_valid;
  sn_lane_word_t                               word;
  logic          [ISSUE_GROUPS-1:0]            head_valid;
  logic          [ISSUE_GROUPS-1:0][TAG_W-1:0] head_tag;
  logic                                        word_pop;
  logic                                        kill;
  logic          [       TAG_W-1:0]            kill_tag;

  sn_lane_fetch #(
      .DEPTH (FETCH_DEPTH),
      .COPIES(ISSUE_GROUPS)
  ) u_fetch (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (fetch_push),
      .push_tag_i  (next_job.tag),
      .push_band_i (next_job.band),
      .push_start_i(next_job.start),
      .kill_i      (kill),
      .kill_tag_i  (kill_tag),
      .ring_req_o  (ring_req_o),
      .ring_rsp_i  (ring_rsp_i),
      .word_valid_o(word_valid),
      .word_o      (word),
      .head_valid_o(head_valid),
      .head_tag_o  (head_tag),
      .word_pop_i  (word_pop)
  );

  // ---------------------------------------------------------------------------
  // Sequencing, phases and masks
  // ---------------------------------------------------------------------------
  logic                                              cs_start;
  logic           [  ADVANCE_W-1:0]                  cs_advance;
  logic                                              retire_free;
  logic                                              dump_free;
  logic                                              activate;
  logic                                              activate_slot;
  logic           [   NUM_TAPS-1:0][    2*ACC_W-1:0] activate_acc;
  logic                                              activate_saturated;
  logic           [   SCOUNT_W-1:0]                  activate_count;
  logic                                              end_valid;
  sn_lane_end_t                                      end_state;
  sn_lane_blk_c_t                                    blk_c;
  logic           [LOAD_COPIES-1:0]                  load;
  sn_lane_job_t                                      act;
  logic           [     PHASES-1:0][CARR_STEP_W-1:0] carr_step;
  sn_lane_blk_a_t                                    blk_a;
  logic                                              fire;
  logic                                              end_here;

  sn_lane_nco u_nco (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .next_valid_i        (next_valid),
      .next_i              (next_job),
      .take_o              (take),
      .restoring_i         (restoring),
      .word_valid_i        (word_valid),
      .word_i              (word),
      .head_valid_i        (head_valid),
      .head_tag_i          (head_tag),
      .word_pop_o          (word_pop),
      .cs_ready_i          (cs_rsp_i.ready),
      .cs_start_o          (cs_start),
      .activate_o          (activate),
      .activate_slot_o     (activate_slot),
      .activate_acc_o      (activate_acc),
      .activate_saturated_o(activate_saturated),
      .activate_count_o    (activate_count),
      .load_o              (load),
      .act_o               (act),
      .carr_step_o         (carr_step),
      .blk_a_o             (blk_a),
      .fire_i              (fire),
      .end_here_i          (end_here)
  );

  sn_lane_mask u_mask (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tick_i       (tick_i),
      .load_i       (load),
      .act_i        (act),
      .carr_step_i  (carr_step),
      .blk_a_i      (blk_a),
      .meas_epoch_i (meas_epoch_i),
      .retire_free_i(retire_free),
      .dump_free_i  (dump_free),
      .fire_o       (fire),
      .end_here_o   (end_here),
      .cs_advance_o (cs_advance),
      .end_valid_o  (end_valid),
      .end_o        (end_state),
      .kill_o       (kill),
      .kill_tag_o   (kill_tag),
      .blk_c_o      (blk_c)
  );

  always_comb begin
    cs_req_o           = '0;
    cs_req_o.advance   = cs_advance;
    cs_req_o.start     = cs_start;
    cs_req_o.restore   = cs_restore;
    cs_req_o.sec_hold  = (next_job.ctx.sec_index == SEC_HELD);
    cs_req_o.sec_load  = sec_load;
    cs_req_o.sec_index = sec_place;
  end

  // ---------------------------------------------------------------------------
  // Replicas and correlation
  // ---------------------------------------------------------------------------
  sn_lane_flags_t                                   flags_e;
  logic            [LANE_BLOCK-1:0]                 integ_e;
  logic            [LANE_BLOCK-1:0][    WIPE_W-1:0] wipe_i_e;
  logic            [LANE_BLOCK-1:0][    WIPE_W-1:0] wipe_q_e;
  sn_lane_rep_t    [  NUM_TAPS-1:0][LANE_BLOCK-1:0] replica_i_e;
  sn_lane_rep_t    [  NUM_TAPS-1:0][LANE_BLOCK-1:0] replica_q_e;
  sn_lane_weight_e [  NUM_TAPS-1:0]                 weight_e;

  sn_lane_replica u_replica (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .blk_c_i    (blk_c),
      .enabled_i  (cs_rsp_i.enabled),
      .window_i   (cs_rsp_i.window),
      .flags_o    (flags_e),
      .integ_o    (integ_e),
      .wipe_i_o   (wipe_i_e),
      .wipe_q_o   (wipe_q_e),
      .replica_i_o(replica_i_e),
      .replica_q_o(replica_q_e),
      .weight_o   (weight_e)
  );

  logic                             result_valid;
  logic                             result_dump;
  logic [NUM_TAPS-1:0][2*ACC_W-1:0] result_acc;
  logic                             result_saturated;
  logic [SCOUNT_W-1:0]              result_count;

  sn_lane_corr u_corr (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .flags_i             (flags_e),
      .integ_i             (integ_e),
      .wipe_i_i            (wipe_i_e),
      .wipe_q_i            (wipe_q_e),
      .replica_i_i         (replica_i_e),
      .replica_q_i         (replica_q_e),
      .weight_i            (weight_e),
      .activate_i          (activate),
      .activate_slot_i     (activate_slot),
      .activate_acc_i      (activate_acc),
      .activate_saturated_i(activate_saturated),
      .activate_count_i    (activate_count),
      .result_valid_o      (result_valid),
      .result_dump_o       (result_dump),
      .result_acc_o        (result_acc),
      .result_saturated_o  (result_saturated),
      .result_count_o      (result_count)
  );

  // ---------------------------------------------------------------------------
  // Dumps and write-back
  // ---------------------------------------------------------------------------
  sn_lane_retire #(
      .LANE(LANE)
  ) u_retire (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .end_valid_i       (end_valid),
      .end_i             (end_state),
      .result_valid_i    (result_valid),
      .result_dump_i     (result_dump),
      .result_acc_i      (result_acc),
      .result_saturated_i(result_saturated),
      .result_count_i    (result_count),
      .cs_start_i        (cs_start),
      .cs_save_valid_i   (cs_rsp_i.save_valid),
      .cs_save_i         (cs_rsp_i.save),
      .retire_free_o     (retire_free),
      .dump_free_o       (dump_free),
      .dump_o            (dump_o),
      .dump_ready_i      (dump_ready_i),
      .wb_o              (wb_o),
      .wb_ready_i        (wb_ready_i),
      .wb_beat_o         (wb_beat_o),
      .wb_beat_ready_i   (wb_beat_ready_i)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `SN_ASSERT(a_advance_with_ready, cs_advance != '0 |-> cs_rsp_i.ready)
  `SN_ASSERT(a_start_after_restore, cs_start |-> !restoring)
  `SN_ASSERT_KNOWN(a_job_ready_known, job_ready_o)
  `SN_ASSERT_KNOWN(a_dump_valid_known, dump_o.valid)
  `SN_ASSERT_KNOWN(a_wb_valid_known, wb_o.valid)

endmodule
