// =============================================================================
// fv_reg.sv : proof bench of partition isolation on the register pages
// =============================================================================
module fv_reg
  import sn_pkg::*;
  import sn_build_pkg::*;
  import sn_reg_pkg::*;
  import sn_cs_pkg::sn_cs_host_req_t;
  import sn_cs_pkg::sn_cs_host_rsp_t;
  import sn_acq_pkg::sn_acq_job_t;
  import sn_acq_pkg::sn_acq_refuse_e;
  import sn_acq_pkg::sn_acq_part_status_t;
#(
    parameter int unsigned QUIET = 0,
    parameter int unsigned SETUP = 10
) (
    input logic                                             clk_i,
    input logic                                             rst_ni,
    input sn_axil_req_t           [NUM_PARTS-1:0]           page_req_i,
    input sn_axil_req_t                                     lock_req_i,
    input sn_fe_status_t          [NUM_BANDS-1:0]           fe_status_i,
    input sn_im_status_t          [NUM_BANDS-1:0]           im_status_i,
    input logic                   [   TICK_W-1:0]           tick_i,
    input sn_time_mark_t                                    time_mark_i,
    input logic                   [         15:0]           mark_lost_i,
    input sn_ring_rd_rsp_t        [NUM_BANDS-1:0]           snap_rsp_i,
    input sn_chan_rsp_t                                     chan_rsp_i,
    input sn_cs_host_rsp_t                                  code_rsp_i,
    input sn_events_t             [NUM_PARTS-1:0]           events_i,
    input logic                   [NUM_PARTS-1:0]           soft_reset_idle_i,
    input sn_dma_ring_status_t    [NUM_PARTS-1:0]           dma_status_i,
    input sn_dma_ring_status_t    [NUM_PARTS-1:0][     1:0] class_status_i,
    input sn_dma_capture_status_t [NUM_PARTS-1:0]           capture_status_i,
    input logic [NUM_PARTS-1:0][DROP_COUNT_W-1:0]           stale_drops_i,
    input logic                   [NUM_PARTS-1:0]           acq_job_accept_i,
    input logic                   [NUM_PARTS-1:0]           acq_job_refuse_i,
    input sn_acq_refuse_e         [NUM_PARTS-1:0]           acq_refuse_code_i,
    input sn_acq_part_status_t    [NUM_PARTS-1:0]           acq_status_i
);

  sn_axil_rsp_t        [NUM_PARTS-1:0]                   page_rsp;
  sn_axil_rsp_t                                          lock_rsp;
  logic                [NUM_PARTS-1:0]                   irq;
  sn_lock_cfg_t                                          lock_cfg;
  sn_fe_cfg_t          [NUM_BANDS-1:0]                   fe_cfg;
  sn_fe_cmd_t          [NUM_BANDS-1:0]                   fe_cmd;
  sn_im_cfg_t          [NUM_BANDS-1:0]                   im_cfg;
  sn_meas_cfg_t                                          meas_cfg;
  sn_ring_rd_req_t     [NUM_BANDS-1:0]                   snap_req;
  sn_chan_req_t                                          chan_req;
  sn_cs_host_req_t                                       code_req;
  logic                [NUM_PARTS-1:0]                   soft_reset;
  sn_dma_ring_cfg_t    [NUM_PARTS-1:0]                   dma_cfg;
  logic                [NUM_PARTS-1:0]                   tm_enable;
  sn_dma_ring_cfg_t    [NUM_PARTS-1:0][             1:0] class_cfg;
  sn_dma_capture_req_t [NUM_PARTS-1:0]                   capture_req;
  sn_regulator_t       [NUM_PARTS-1:0][NUM_CLASSES-1:0]  regulator;
  logic                [NUM_PARTS-1:0]                   acq_job_valid;
  sn_acq_job_t         [NUM_PARTS-1:0]                   acq_job;

  sn_reg u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rst_code_ni      (rst_ni),
      .page_req_i       (page_req_i),
      .page_rsp_o       (page_rsp),
      .lock_req_i       (lock_req_i),
      .lock_rsp_o       (lock_rsp),
      .irq_o            (irq),
      .lock_cfg_o       (lock_cfg),
      .fe_cfg_o         (fe_cfg),
      .fe_cmd_o         (fe_cmd),
      .fe_status_i      (fe_status_i),
      .im_cfg_o         (im_cfg),
      .im_status_i      (im_status_i),
      .meas_cfg_o       (meas_cfg),
      .tick_i           (tick_i),
      .time_mark_i      (time_mark_i),
      .mark_lost_i      (mark_lost_i),
      .snap_req_o       (snap_req),
      .snap_rsp_i       (snap_rsp_i),
      .chan_req_o       (chan_req),
      .chan_rsp_i       (chan_rsp_i),
      .code_req_o       (code_req),
      .code_rsp_i       (code_rsp_i),
      .events_i         (events_i),
      .soft_reset_o     (soft_reset),
      .soft_reset_idle_i(soft_reset_idle_i),
      .dma_cfg_o        (dma_cfg),
      .dma_status_i     (dma_status_i),
      .tm_enable_o      (tm_enable),
      .class_cfg_o      (class_cfg),
      .class_status_i   (class_status_i),
      .capture_req_o    (capture_req),
      .capture_status_i (capture_status_i),
      .stale_drops_i    (stale_drops_i),
      .regulator_o      (regulator),
      .acq_job_valid_o  (acq_job_valid),
      .acq_job_o        (acq_job),
      .acq_job_accept_i (acq_job_accept_i),
      .acq_job_refuse_i (acq_job_refuse_i),
      .acq_refuse_code_i(acq_refuse_code_i),
      .acq_status_i     (acq_status_i)
  );

  fv_reg_isolation u_isolation (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .page_req_i     (page_req_i),
      .page_rsp_i     (page_rsp),
      .lock_req_i     (lock_req_i),
      .lock_rsp_i     (lock_rsp),
      .irq_i          (irq),
      .lock_cfg_i     (lock_cfg),
      .fe_cfg_i       (fe_cfg),
      .fe_cmd_i       (fe_cmd),
      .im_cfg_i       (im_cfg),
      .meas_cfg_i     (meas_cfg),
      .chan_req_i     (chan_req),
      .code_req_i     (code_req),
      .events_i       (events_i),
      .soft_reset_i   (soft_reset),
      .dma_cfg_i      (dma_cfg),
      .tm_enable_i    (tm_enable),
      .class_cfg_i    (class_cfg),
      .dma_status_i   (dma_status_i),
      .class_status_i (class_status_i),
      .capture_req_i  (capture_req),
      .regulator_i    (regulator),
      .acq_job_valid_i(acq_job_valid)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // The lock page sets up ownership in the first SETUP clocks and then takes
  // its responses. The quiet partition never sends and has no events. The
  // other partition's page and every unit input are free, protocol breaches
  // included.
  logic [7:0] clock_q = '0;

  always_ff @(posedge clk_i) begin
    if (clock_q != '1) begin
      clock_q <= clock_q + 1'b1;
    end
  end

  always_comb begin
    if (clock_q == '0) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
    assume (!page_req_i[QUIET].awvalid && !page_req_i[QUIET].wvalid
            && !page_req_i[QUIET].arvalid);
    assume (events_i[QUIET] == '0);
    if (clock_q >= 8'(SETUP)) begin
      assume (!lock_req_i.awvalid && !lock_req_i.wvalid && !lock_req_i.arvalid);
      assume (lock_req_i.bready && lock_req_i.rready);
    end
  end

  // ---------------------------------------------------------------------------
  // Reach
  // ---------------------------------------------------------------------------
  // The other partition completes a write after the setup, so the proof is not
  // passed by a page that never answers.
  always_ff @(posedge clk_i) begin
    if (rst_ni && clock_q > 8'(SETUP)) begin
      cover (page_rsp[1 - QUIET].bvalid && page_req_i[1 - QUIET].bready);
    end
  end

endmodule
