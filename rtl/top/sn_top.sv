// =============================================================================
// sn_top.sv : Snaefell-GNSS measurement engine top level
// =============================================================================
`include "sn_assert.svh"

module sn_top
  import sn_pkg::*;
  import sn_build_pkg::*;
  import sn_reg_pkg::*;
  import sn_cs_pkg::*;
  import sn_sched_pkg::*;
  import sn_ctx_pkg::*;
  import sn_trk_pkg::*;
  import sn_acq_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,

    // Band ports
    input  logic           [NUM_BANDS-1:0]       band_valid_i,
    input  sn_raw_sample_t [NUM_BANDS-1:0]       band_sample_i,
    output logic           [NUM_BANDS-1:0][GAIN_W-1:0] band_gain_o,

    // Register pages
    input  sn_axil_req_t                         host_a_req_i,
    output sn_axil_rsp_t                         host_a_rsp_o,
    input  sn_axil_req_t                         host_b_req_i,
    output sn_axil_rsp_t                         host_b_rsp_o,
    input  sn_axil_req_t                         lock_req_i,
    output sn_axil_rsp_t                         lock_rsp_o,

    // Memory
    output sn_axi_req_t                          mem_req_o,
    input  sn_axi_rsp_t                          mem_rsp_i,

    // Interrupts and timing
    output logic           [1:0]                 irq_o,
    output logic                                 pps_o,
    input  logic                                 time_mark_i
);

  localparam int unsigned CHAN_SEL_W = $clog2(NUM_CHANNELS);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  logic rst_n;
  logic rst_clocked_n;

  // The code unit and the code window take the clocked copy, so that the code
  // SRAM inputs never change inside a setup window when rst_ni falls
  sn_rst_sync u_rst_sync (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rst_no        (rst_n),
      .rst_clocked_no(rst_clocked_n)
  );

  // ---------------------------------------------------------------------------
  // Registers and ownership
  // ---------------------------------------------------------------------------
  sn_axil_req_t        [NUM_PARTS-1:0] page_req;
  sn_axil_rsp_t        [NUM_PARTS-1:0] page_rsp;
  sn_lock_cfg_t                        lock_cfg;
  sn_fe_cfg_t          [NUM_BANDS-1:0] fe_cfg;
  sn_fe_cmd_t          [NUM_BANDS-1:0] fe_cmd;
  sn_fe_status_t       [NUM_BANDS-1:0] fe_status;
  sn_im_cfg_t          [NUM_BANDS-1:0] im_cfg;
  sn_im_status_t       [NUM_BANDS-1:0] im_status;
  sn_meas_cfg_t                        meas_cfg;
  logic                [TICK_W-1:0]    tick;
  sn_time_mark_t                       mark_stamp;
  logic                [         15:0] mark_lost;
  sn_ring_rd_req_t     [NUM_BANDS-1:0] peek_req;
  sn_ring_rd_rsp_t     [NUM_BANDS-1:0] peek_rsp;
  sn_chan_req_t                        chan_req;
  sn_chan_rsp_t                        chan_rsp;
  sn_events_t          [NUM_PARTS-1:0] events;
  logic                [NUM_PARTS-1:0] soft_reset;
  logic                [NUM_PARTS-1:0] soft_reset_idle;
  sn_dma_ring_cfg_t    [NUM_PARTS-1:0] dma_cfg;
  sn_dma_ring_status_t [NUM_PARTS-1:0] dma_status;
  logic                [NUM_PARTS-1:0] mark_enable;
  sn_cs_host_req_t                     code_req;
  sn_cs_host_rsp_t                     code_rsp;
  sn_record_t          [NUM_PARTS-1:0] records;
  logic                [NUM_PARTS-1:0] record_ready;
  sn_events_t          [NUM_PARTS-1:0] dma_events;
  logic                [NUM_PARTS-1:0] dma_idle;
  sn_dma_ring_cfg_t       [NUM_PARTS-1:0][1:0]              class_cfg;
  sn_dma_ring_status_t    [NUM_PARTS-1:0][1:0]              class_status;
  sn_dma_capture_req_t    [NUM_PARTS-1:0]                   capture_req;
  sn_dma_capture_status_t [NUM_PARTS-1:0]                   capture_status;
  logic                   [NUM_PARTS-1:0][DROP_COUNT_W-1:0] stale_drops;
  sn_regulator_t          [NUM_PARTS-1:0][NUM_CLASSES-1:0]  regulator;
  logic                   [NUM_PARTS-1:0]                   acq_job_valid;
  sn_acq_job_t            [NUM_PARTS-1:0]                   acq_job;
  logic                   [NUM_PARTS-1:0]                   acq_job_accept;
  logic                   [NUM_PARTS-1:0]                   acq_job_refuse;
  sn_acq_refuse_e         [NUM_PARTS-1:0]                   acq_refuse_code;
  sn_acq_part_status_t    [NUM_PARTS-1:0]                   acq_status;

  assign page_req[PART_A] = host_a_req_i;
  assign page_req[PART_B] = host_b_req_i;
  assign host_a_rsp_o     = page_rsp[PART_A];
  assign host_b_rsp_o     = page_rsp[PART_B];

  sn_reg u_reg (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .rst_code_ni       (rst_clocked_n),
      .page_req_i        (page_req),
      .page_rsp_o        (page_rsp),
      .lock_req_i        (lock_req_i),
      .lock_rsp_o        (lock_rsp_o),
      .irq_o             (irq_o),
      .lock_cfg_o        (lock_cfg),
      .fe_cfg_o          (fe_cfg),
      .fe_cmd_o          (fe_cmd),
      .fe_status_i       (fe_status),
      .im_cfg_o          (im_cfg),
      .im_status_i       (im_status),
      .meas_cfg_o        (meas_cfg),
      .tick_i            (tick),
      .time_mark_i       (mark_stamp),
      .mark_lost_i       (mark_lost),
      .snap_req_o        (peek_req),
      .snap_rsp_i        (peek_rsp),
      .chan_req_o        (chan_req),
      .chan_rsp_i        (chan_rsp),
      .events_i          (events),
      .soft_reset_o      (soft_reset),
      .soft_reset_idle_i (soft_reset_idle),
      .dma_cfg_o         (dma_cfg),
      .dma_status_i      (dma_status),
      .tm_enable_o       (mark_enable),
      .code_req_o        (code_req),
      .code_rsp_i        (code_rsp),
      .class_cfg_o       (class_cfg),
      .class_status_i    (class_status),
      .capture_req_o     (capture_req),
      .capture_status_i  (capture_status),
      .stale_drops_i     (stale_drops),
      .regulator_o       (regulator),
      .acq_job_valid_o   (acq_job_valid),
      .acq_job_o         (acq_job),
      .acq_job_accept_i  (acq_job_accept),
      .acq_job_refuse_i  (acq_job_refuse),
      .acq_refuse_code_i (acq_refuse_code),
      .acq_status_i      (acq_status)
  );

  // ---------------------------------------------------------------------------
  // Band ingress and time base
  // ---------------------------------------------------------------------------
  sn_fe_stream_t [NUM_BANDS-1:0]             fe_stream;
  sn_events_t    [NUM_PARTS-1:0]             fe_events;
  logic          [NUM_BANDS-1:0][TICK_W-1:0] band_tick;
  logic          [NUM_BANDS-1:0][SIDX_W-1:0] band_index;
  logic          [NUM_BANDS-1:0]             band_started;

  sn_fe u_fe (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .band_valid_i  (band_valid_i),
      .band_sample_i (band_sample_i),
      .gain_o        (band_gain_o),
      .cfg_i         (fe_cfg),
      .cmd_i         (fe_cmd),
      .band_owner_i  (lock_cfg.band_owner),
      .status_o      (fe_status),
      .events_o      (fe_events),
      .stream_o      (fe_stream),
      .tick_o        (tick),
      .last_tick_o   (band_tick),
      .last_index_o  (band_index)
  );

  for (genvar b = 0; b < NUM_BANDS; b++) begin : g_band_started
    assign band_started[b] = fe_status[b].started;
  end

  // ---------------------------------------------------------------------------
  // Requantizer and sample rings
  // ---------------------------------------------------------------------------
  sn_im_stream_t   [NUM_BANDS-1:0]                ring_stream;
  logic            [NUM_BANDS-1:0][SIDX_W-1:0]    ring_write_index;
  sn_ring_rd_req_t [NUM_BANDS-1:0][NUM_LANES-1:0] ring_lane_req;
  sn_ring_rd_rsp_t [NUM_BANDS-1:0][NUM_LANES-1:0] ring_lane_rsp;
  sn_ring_rd_req_t [NUM_BANDS-1:0]                ring_snap_req;
  sn_ring_rd_rsp_t [NUM_BANDS-1:0]                ring_snap_rsp;

  for (genvar b = 0; b < NUM_BANDS; b++) begin : g_band
    sn_im u_im (
        .clk_i              (clk_i),
        .rst_ni             (rst_n),
        .stream_i           (fe_stream[b]),
        .cfg_i              (im_cfg[b]),
        .ring_write_index_i (ring_write_index[b]),
        .status_o           (im_status[b]),
        .stream_o           (ring_stream[b])
    );

    sn_ring #(
        .BAND (b)
    ) u_ring (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .stream_i      (ring_stream[b]),
        .lane_req_i    (ring_lane_req[b]),
        .lane_rsp_o    (ring_lane_rsp[b]),
        .snap_req_i    (ring_snap_req[b]),
        .snap_rsp_o    (ring_snap_rsp[b]),
        .host_req_i    (peek_req[b]),
        .host_rsp_o    (peek_rsp[b]),
        .write_index_o (ring_write_index[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Measurement epochs, PPS and time marks
  // ---------------------------------------------------------------------------
  sn_meas_epoch_t                 meas_epoch;
  sn_events_t     [NUM_PARTS-1:0] meas_events;

  sn_meas u_meas (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .tick_i         (tick),
      .band_started_i (band_started),
      .band_tick_i    (band_tick),
      .band_index_i   (band_index),
      .cfg_i          (meas_cfg),
      .mark_enable_i  (mark_enable),
      .time_mark_i    (time_mark_i),
      .epoch_o        (meas_epoch),
      .pps_o          (pps_o),
      .stamp_o        (mark_stamp),
      .mark_lost_o    (mark_lost),
      .events_o       (meas_events)
  );


  // ---------------------------------------------------------------------------
  // Code unit
  // ---------------------------------------------------------------------------
  sn_cs_lane_req_t [NUM_LANES-1:0] cs_req;
  sn_cs_lane_rsp_t [NUM_LANES-1:0] cs_rsp;
  sn_cs_acq_req_t                  acq_code_req;
  sn_cs_acq_rsp_t                  acq_code_rsp;

  sn_cs u_cs (
      .clk_i      (clk_i),
      .rst_ni     (rst_clocked_n),
      .lock_i     (lock_cfg),
      .lane_req_i (cs_req),
      .lane_rsp_o (cs_rsp),
      .host_req_i (code_req),
      .host_rsp_o (code_rsp),
      .acq_req_i  (acq_code_req),
      .acq_rsp_o  (acq_code_rsp)
  );

  // ---------------------------------------------------------------------------
  // Channel state store
  // ---------------------------------------------------------------------------
  sn_job_t            [NUM_LANES-1:0]              job;
  logic               [NUM_LANES-1:0]              ctx_job_ready;
  sn_ctx_beat_t       [NUM_LANES-1:0]              restore;
  logic               [NUM_LANES-1:0]              restore_ready;
  sn_wb_t             [NUM_LANES-1:0]              wb;
  logic               [NUM_LANES-1:0]              wb_ready;
  sn_ctx_beat_t       [NUM_LANES-1:0]              wb_beat;
  logic               [NUM_LANES-1:0]              wb_beat_ready;
  sn_ctx_update_req_t                              update_req;
  logic                                            update_ready;
  sn_ctx_loop_req_t                                loop_req;
  sn_ctx_loop_rsp_t                                loop_rsp;
  logic                                            loop_ready;
  logic               [NUM_CHANNELS-1:0]           busy;
  logic               [NUM_CHANNELS-1:0]           trk_busy;
  logic               [NUM_CHANNELS-1:0]           dma_busy;
  sn_sched_miss_t     [NUM_LANES-1:0]              miss;
  sn_sched_ctl_t                                   sched_ctl;
  sn_sched_update_t                                sched_update;
  sn_sched_wb_t                                    sched_wb;
  logic               [NUM_PARTS-1:0]              part_stop;
  logic               [NUM_CHANNELS-1:0][GEN_W-1:0] chan_gen;
  logic               [NUM_CHANNELS-1:0]           chan_run;
  logic               [NUM_CHANNELS-1:0]           chan_live;
  logic               [NUM_PARTS-1:0]              ctx_idle;
  sn_events_t         [NUM_PARTS-1:0]              ctx_events;

  sn_ctx u_ctx (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .soft_reset_i      (soft_reset),
      .soft_reset_idle_o (ctx_idle),
      .lock_cfg_i        (lock_cfg),
      .tick_i            (tick),
      .ring_widx_i       (ring_write_index),
      .chan_req_i        (chan_req),
      .chan_rsp_o        (chan_rsp),
      .job_i             (job),
      .job_ready_o       (ctx_job_ready),
      .restore_o         (restore),
      .restore_ready_i   (restore_ready),
      .wb_i              (wb),
      .wb_ready_o        (wb_ready),
      .wb_beat_i         (wb_beat),
      .wb_beat_ready_o   (wb_beat_ready),
      .update_i          (update_req),
      .update_ready_o    (update_ready),
      .loop_req_i        (loop_req),
      .loop_ready_o      (loop_ready),
      .loop_rsp_o        (loop_rsp),
      .busy_i            (busy),
      .trk_busy_i        (trk_busy),
      .dma_busy_i        (dma_busy),
      .miss_i            (miss),
      .sched_ctl_o       (sched_ctl),
      .sched_update_o    (sched_update),
      .sched_wb_o        (sched_wb),
      .part_stop_o       (part_stop),
      .chan_gen_o        (chan_gen),
      .chan_run_o        (chan_run),
      .chan_live_o       (chan_live),
      .events_o          (ctx_events)
  );

  // ---------------------------------------------------------------------------
  // Schedulers and correlator lanes
  // ---------------------------------------------------------------------------
  sn_sched_claim_t [NUM_LANES-1:0] claim;
  logic            [NUM_LANES-1:0] lane_job_ready;
  sn_dump_t        [NUM_LANES-1:0] dump;
  logic            [NUM_LANES-1:0] dump_ready;

  sn_sched_busy u_busy (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .claim_i      (claim),
      .done_valid_i (sched_wb.valid),
      .done_chan_i  (sched_wb.chan),
      .busy_o       (busy)
  );

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    sn_ring_rd_req_t [NUM_BANDS-1:0] lane_ring_req;
    sn_ring_rd_rsp_t [NUM_BANDS-1:0] lane_ring_rsp;

    for (genvar b = 0; b < NUM_BANDS; b++) begin : g_ring_port
      assign ring_lane_req[b][l] = lane_ring_req[b];
      assign lane_ring_rsp[b]    = ring_lane_rsp[b][l];
    end

    sn_sched #(
        .LANE (l)
    ) u_sched (
        .clk_i        (clk_i),
        .rst_ni       (rst_n),
        .tick_i       (tick),
        .ring_widx_i  (ring_write_index),
        .ctl_i        (sched_ctl),
        .update_i     (sched_update),
        .wb_i         (sched_wb),
        .part_stop_i  (part_stop),
        .busy_i       (busy),
        .chan_gen_i   (chan_gen),
        .chan_run_i   (chan_run),
        .lane_ready_i (lane_job_ready[l]),
        .ctx_ready_i  (ctx_job_ready[l]),
        .job_o        (job[l]),
        .claim_o      (claim[l]),
        .miss_o       (miss[l])
    );

    sn_lane #(
        .LANE (l)
    ) u_lane (
        .clk_i           (clk_i),
        .rst_ni          (rst_n),
        .tick_i          (tick),
        .job_i           (job[l]),
        .job_ready_o     (lane_job_ready[l]),
        .beat_i          (restore[l]),
        .beat_ready_o    (restore_ready[l]),
        .wb_o            (wb[l]),
        .wb_ready_i      (wb_ready[l]),
        .wb_beat_o       (wb_beat[l]),
        .wb_beat_ready_i (wb_beat_ready[l]),
        .dump_o          (dump[l]),
        .dump_ready_i    (dump_ready[l]),
        .ring_req_o      (lane_ring_req),
        .ring_rsp_i      (lane_ring_rsp),
        .meas_epoch_i    (meas_epoch),
        .cs_req_o        (cs_req[l]),
        .cs_rsp_i        (cs_rsp[l])
    );
  end

  // ---------------------------------------------------------------------------
  // Tracking processor
  // ---------------------------------------------------------------------------
  sn_update_t                                    update;
  logic       [CHAN_W-1:0]                       update_chan;
  logic       [NUM_PARTS-1:0]                    trk_stale;
  logic       [NUM_PARTS-1:0][STALE_COUNT_W-1:0] trk_stale_count;
  logic                                          trk_active;
  sn_events_t [NUM_PARTS-1:0]                    trk_events;

  sn_trk_loop_req_t                              trk_loop;

  sn_trk u_trk (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .dump_i         (dump),
      .dump_ready_o   (dump_ready),
      .gen_i          (chan_gen),
      .lock_i         (lock_cfg),
      .job_i          (job),
      .restore_i      (restore),
      .restore_ready_i(restore_ready),
      .loop_o         (trk_loop),
      .loop_ready_i   (loop_ready),
      .loop_rdata_i   (loop_rsp.rdata),
      .update_o       (update),
      .update_chan_o  (update_chan),
      .update_ready_i (update_ready),
      .record_o       (records),
      .record_ready_i (record_ready),
      .stale_drop_o   (trk_stale),
      .stale_count_o  (trk_stale_count),
      .chan_busy_o    (trk_busy),
      .busy_o         (trk_active)
  );

  // Loop bank accesses are counted to the channel's present owner when stale
  always_comb begin
    loop_req       = '0;
    loop_req.valid = trk_loop.valid;
    loop_req.write = trk_loop.write;
    loop_req.part  = sn_part_e'(lock_cfg.chan_owner[trk_loop.chan[CHAN_SEL_W-1:0]]);
    loop_req.chan  = trk_loop.chan;
    loop_req.gen   = trk_loop.gen;
    loop_req.word  = trk_loop.word;
    loop_req.wdata = trk_loop.wdata;
  end

  // Updates go to the channel's present owner, and the generation check drops stale ones
  always_comb begin
    update_req        = '0;
    update_req.valid  = update.valid;
    update_req.part   = sn_part_e'(lock_cfg.chan_owner[update_chan[CHAN_SEL_W-1:0]]);
    update_req.chan   = update_chan;
    update_req.update = update;
  end

  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_trk_events
    always_comb begin
      trk_events[p]            = '0;
      trk_events[p].stale_drop = trk_stale[p];
    end
  end

  // ---------------------------------------------------------------------------
  // DMA engine
  // ---------------------------------------------------------------------------
  sn_dma_ring_cfg_t    [NUM_PARTS-1:0][NUM_CLASSES-1:0] ring_cfg;
  sn_dma_ring_status_t [NUM_PARTS-1:0][NUM_CLASSES-1:0] ring_status;
  logic                [NUM_PARTS-1:0]                  peak_ready;
  logic                                                 acq_rd_ready;
  sn_acq_rd_rsp_t                                       acq_rd_rsp;
  sn_acq_rd_req_t                                       acq_rd_req;
  sn_record_t          [NUM_PARTS-1:0]                  peaks;

  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_dma_rings
    assign ring_cfg[p][CLASS_DUMP]     = dma_cfg[p];
    assign ring_cfg[p][CLASS_PEAK]     = class_cfg[p][0];
    assign ring_cfg[p][CLASS_SNAPSHOT] = class_cfg[p][1];
    assign dma_status[p]               = ring_status[p][CLASS_DUMP];
    assign class_status[p][0]          = ring_status[p][CLASS_PEAK];
    assign class_status[p][1]          = ring_status[p][CLASS_SNAPSHOT];
  end

  sn_dma u_dma (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .record_i          (records),
      .record_ready_o    (record_ready),
      .peak_i            (peaks),
      .peak_ready_o      (peak_ready),
      .time_mark_i       (mark_stamp),
      .tm_enable_i       (mark_enable),
      .acq_rd_req_i      (acq_rd_req),
      .acq_rd_ready_o    (acq_rd_ready),
      .acq_rd_rsp_o      (acq_rd_rsp),
      .capture_req_i     (capture_req),
      .capture_status_o  (capture_status),
      .ring_widx_i       (ring_write_index),
      .snap_req_o        (ring_snap_req),
      .snap_rsp_i        (ring_snap_rsp),
      .chan_gen_i        (chan_gen),
      .chan_busy_o       (dma_busy),
      .lock_cfg_i        (lock_cfg),
      .regulator_i       (regulator),
      .ring_cfg_i        (ring_cfg),
      .ring_status_o     (ring_status),
      .stale_drops_o     (stale_drops),
      .soft_reset_i      (soft_reset),
      .soft_reset_idle_o (dma_idle),
      .events_o          (dma_events),
      .mem_req_o         (mem_req_o),
      .mem_rsp_i         (mem_rsp_i)
  );

  // ---------------------------------------------------------------------------
  // Acquisition engine
  // ---------------------------------------------------------------------------
  logic       [NUM_PARTS-1:0] acq_done;
  logic       [NUM_PARTS-1:0] acq_bin_done;
  logic       [NUM_PARTS-1:0] acq_idle;
  sn_events_t [NUM_PARTS-1:0] acq_events;

  sn_acq u_acq (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .lock_i            (lock_cfg),
      .soft_reset_i      (soft_reset),
      .job_valid_i       (acq_job_valid),
      .job_i             (acq_job),
      .job_accept_o      (acq_job_accept),
      .job_refuse_o      (acq_job_refuse),
      .refuse_code_o     (acq_refuse_code),
      .status_o          (acq_status),
      .rd_req_o          (acq_rd_req),
      .rd_ready_i        (acq_rd_ready),
      .rd_rsp_i          (acq_rd_rsp),
      .code_req_o        (acq_code_req),
      .code_rsp_i        (acq_code_rsp),
      .peak_o            (peaks),
      .peak_ready_i      (peak_ready),
      .done_o            (acq_done),
      .bin_done_o        (acq_bin_done),
      .soft_reset_idle_o (acq_idle)
  );

  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_acq_events
    always_comb begin
      acq_events[p]          = '0;
      acq_events[p].acq_done = acq_done[p];
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs of units whose consumers are not built
  // ---------------------------------------------------------------------------
  // The tracking processor takes loop reads by ready and rdata alone. Its
  // own stale count and activity and the acquisition bin strobes are
  // diagnostic only.
  logic unused_outputs;

  assign unused_outputs = ^{loop_rsp.valid, chan_live, trk_stale_count, trk_active,
                            acq_bin_done};

  // ---------------------------------------------------------------------------
  // Events and soft reset
  // ---------------------------------------------------------------------------
  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_events
    assign events[p] = fe_events[p] | meas_events[p] | dma_events[p] | ctx_events[p] |
        trk_events[p] | acq_events[p];
    assign soft_reset_idle[p] = dma_idle[p] && ctx_idle[p] && acq_idle[p];
  end

endmodule
