// =============================================================================
// sn_reg.sv : host register pages, interrupts and partition lock
// =============================================================================
`include "sn_assert.svh"

module sn_reg
  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_cs_pkg::sn_cs_host_req_t;
  import sn_cs_pkg::sn_cs_host_rsp_t;
  import sn_reg_pkg::*;
  import sn_acq_pkg::sn_acq_job_t;
  import sn_acq_pkg::sn_acq_refuse_e;
  import sn_acq_pkg::sn_acq_part_status_t;
(
    input logic clk_i,
    input logic rst_ni,
    input logic rst_code_ni,

    // Host ports
    input  sn_axil_req_t [NUM_PARTS-1:0] page_req_i,
    output sn_axil_rsp_t [NUM_PARTS-1:0] page_rsp_o,
    input  sn_axil_req_t                 lock_req_i,
    output sn_axil_rsp_t                 lock_rsp_o,
    output logic         [NUM_PARTS-1:0] irq_o,

    // Ownership
    output sn_lock_cfg_t lock_cfg_o,

    // Sample path and time base
    output sn_fe_cfg_t      [NUM_BANDS-1:0] fe_cfg_o,
    output sn_fe_cmd_t      [NUM_BANDS-1:0] fe_cmd_o,
    input  sn_fe_status_t   [NUM_BANDS-1:0] fe_status_i,
    output sn_im_cfg_t      [NUM_BANDS-1:0] im_cfg_o,
    input  sn_im_status_t   [NUM_BANDS-1:0] im_status_i,
    output sn_meas_cfg_t                    meas_cfg_o,
    input  logic            [   TICK_W-1:0] tick_i,
    input  sn_time_mark_t                   time_mark_i,
    input  logic            [         15:0] mark_lost_i,
    output sn_ring_rd_req_t [NUM_BANDS-1:0] snap_req_o,
    input  sn_ring_rd_rsp_t [NUM_BANDS-1:0] snap_rsp_i,

    // Channel state store
    output sn_chan_req_t chan_req_o,
    input  sn_chan_rsp_t chan_rsp_i,

    // Code memory
    output sn_cs_host_req_t code_req_o,
    input  sn_cs_host_rsp_t code_rsp_i,

    // Partition events and soft reset
    input  sn_events_t [NUM_PARTS-1:0] events_i,
    output logic       [NUM_PARTS-1:0] soft_reset_o,
    input  logic       [NUM_PARTS-1:0] soft_reset_idle_i,

    // Dump rings
    output sn_dma_ring_cfg_t    [NUM_PARTS-1:0] dma_cfg_o,
    input  sn_dma_ring_status_t [NUM_PARTS-1:0] dma_status_i,
    output logic                [NUM_PARTS-1:0] tm_enable_o,

    // Peak and snapshot rings, capture and regulators
    output sn_dma_ring_cfg_t       [NUM_PARTS-1:0][1:0]              class_cfg_o,
    input  sn_dma_ring_status_t    [NUM_PARTS-1:0][1:0]              class_status_i,
    output sn_dma_capture_req_t    [NUM_PARTS-1:0]                   capture_req_o,
    input  sn_dma_capture_status_t [NUM_PARTS-1:0]                   capture_status_i,
    input  logic                   [NUM_PARTS-1:0][DROP_COUNT_W-1:0] stale_drops_i,
    output sn_regulator_t          [NUM_PARTS-1:0][NUM_CLASSES-1:0]  regulator_o,

    // Acquisition jobs
    output logic                [NUM_PARTS-1:0] acq_job_valid_o,
    output sn_acq_job_t         [NUM_PARTS-1:0] acq_job_o,
    input  logic                [NUM_PARTS-1:0] acq_job_accept_i,
    input  logic                [NUM_PARTS-1:0] acq_job_refuse_i,
    input  sn_acq_refuse_e      [NUM_PARTS-1:0] acq_refuse_code_i,
    input  sn_acq_part_status_t [NUM_PARTS-1:0] acq_status_i
);

  // ---------------------------------------------------------------------------
  // Lock page
  // ---------------------------------------------------------------------------
  sn_reg_req_t                         lock_bus_req;
  sn_reg_addr_t                        lock_addr_next;
  sn_reg_addr_t [LOCK_ADDR_COPIES-1:0] lock_addr_copy;
  sn_reg_rsp_t                         lock_bus_rsp;
  sn_lock_cfg_t                        lock_cfg;

  sn_reg_port #(
      .COPIES(LOCK_ADDR_COPIES)
  ) u_lock_port (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .hold_i     (1'b0),
      .axil_req_i (lock_req_i),
      .axil_rsp_o (lock_rsp_o),
      .bus_req_o  (lock_bus_req),
      .addr_next_o(lock_addr_next),
      .addr_copy_o(lock_addr_copy),
      .bus_rsp_i  (lock_bus_rsp)
  );

  sn_reg_block_rsp_t lock_block;

  sn_reg_lock u_lock (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .bus_req_i      (lock_bus_req),
      .owner_addr_i   (lock_addr_copy[LOCK_COPY_OWNER]),
      .assigned_addr_i(lock_addr_copy[LOCK_COPY_ASSIGNED]),
      .bus_rsp_o      (lock_bus_rsp),
      .block_i        (lock_block),
      .lock_cfg_o     (lock_cfg)
  );

  // ---------------------------------------------------------------------------
  // Shared settings
  // ---------------------------------------------------------------------------
  sn_reg_write_t  [NUM_PARTS-1:0] shared_write;
  sn_reg_shared_t                 shared;
  logic                           tm_capture;

  sn_reg_shared u_shared (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_i     (shared_write),
      .time_mark_i (time_mark_i),
      .shared_o    (shared),
      .fe_cmd_o    (fe_cmd_o),
      .tm_capture_o(tm_capture)
  );

  // ---------------------------------------------------------------------------
  // Cadence error routing
  // ---------------------------------------------------------------------------
  // The event goes to the band's control owner at the time the error rises.
  logic [NUM_BANDS-1:0] cadence_q;
  logic [NUM_PARTS-1:0] cadence_event;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cadence_q <= '0;
    end else begin
      for (int b = 0; b < NUM_BANDS; b++) begin
        cadence_q[b] <= fe_status_i[b].cadence_error;
      end
    end
  end

  always_comb begin
    cadence_event = '0;
    for (int b = 0; b < NUM_BANDS; b++) begin
      if (fe_status_i[b].cadence_error && !cadence_q[b]) begin
        cadence_event[lock_cfg.band_owner[b]] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Partition pages
  // ---------------------------------------------------------------------------
  sn_reg_peek_req_t [NUM_PARTS-1:0] peek_req;
  sn_ring_rd_rsp_t  [NUM_PARTS-1:0] peek_rsp;
  sn_chan_req_t     [NUM_PARTS-1:0] page_chan_req;
  sn_reg_chan_rsp_t [NUM_PARTS-1:0] page_chan_rsp;
  sn_cs_host_req_t  [NUM_PARTS-1:0] page_code_req;
  sn_reg_code_rsp_t [NUM_PARTS-1:0] page_code_rsp;

  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_page
    sn_reg_req_t                              bus_req;
    sn_reg_addr_t                             addr_next;
    sn_reg_addr_t      [PAGE_ADDR_COPIES-1:0] addr_copy;
    sn_reg_req_t                              dma_bus_req;
    sn_reg_req_t                              acq_bus_req;
    sn_reg_rsp_t                              bus_rsp;
    logic                                     hold;
    logic              [      DMA_CLEARS-1:0] dma_clear;
    logic              [      ACQ_CLEARS-1:0] acq_clear;
    sn_events_t                               events;
    sn_reg_block_rsp_t                        dma_block;
    sn_reg_block_rsp_t                        acq_block;

    always_comb begin
      events               = events_i[p];
      events.cadence_error = events_i[p].cadence_error || cadence_event[p];
    end

    sn_reg_port #(
        .COPIES(PAGE_ADDR_COPIES)
    ) u_port (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .hold_i     (hold),
        .axil_req_i (page_req_i[p]),
        .axil_rsp_o (page_rsp_o[p]),
        .bus_req_o  (bus_req),
        .addr_next_o(addr_next),
        .addr_copy_o(addr_copy),
        .bus_rsp_i  (bus_rsp)
    );

    // The register blocks decode their own address copies
    always_comb begin
      dma_bus_req      = bus_req;
      dma_bus_req.addr = addr_copy[COPY_DMA];
      acq_bus_req      = bus_req;
      acq_bus_req.addr = addr_copy[COPY_ACQ];
    end

    sn_reg_page #(
        .PART(sn_part_e'(p))
    ) u_page (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .rst_code_ni      (rst_code_ni),
        .bus_req_i        (bus_req),
        .addr_next_i      (addr_next),
        .band_addr_i      (addr_copy[COPY_BAND]),
        .bus_rsp_o        (bus_rsp),
        .hold_o           (hold),
        .lock_cfg_i       (lock_cfg),
        .shared_i         (shared),
        .fe_status_i      (fe_status_i),
        .im_status_i      (im_status_i),
        .tick_i           (tick_i),
        .shared_write_o   (shared_write[p]),
        .events_i         (events),
        .tm_capture_i     (tm_capture),
        .mark_lost_i      (mark_lost_i),
        .irq_o            (irq_o[p]),
        .soft_reset_o     (soft_reset_o[p]),
        .dma_clear_o      (dma_clear),
        .acq_clear_o      (acq_clear),
        .soft_reset_idle_i(soft_reset_idle_i[p]),
        .dma_cfg_o        (dma_cfg_o[p]),
        .dma_status_i     (dma_status_i[p]),
        .tm_enable_o      (tm_enable_o[p]),
        .peek_req_o       (peek_req[p]),
        .peek_rsp_i       (peek_rsp[p]),
        .chan_req_o       (page_chan_req[p]),
        .chan_rsp_i       (page_chan_rsp[p]),
        .code_req_o       (page_code_req[p]),
        .code_rsp_i       (page_code_rsp[p]),
        .dma_block_i      (dma_block),
        .acq_block_i      (acq_block)
    );

    sn_reg_dma u_dma (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .bus_req_i       (dma_bus_req),
        .block_o         (dma_block),
        .soft_reset_i    (dma_clear),
        .ring_cfg_o      (class_cfg_o[p]),
        .ring_status_i   (class_status_i[p]),
        .capture_req_o   (capture_req_o[p]),
        .capture_status_i(capture_status_i[p]),
        .stale_drops_i   (stale_drops_i[p])
    );

    sn_reg_acq u_acq (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .bus_req_i    (acq_bus_req),
        .block_o      (acq_block),
        .soft_reset_i (acq_clear),
        .job_valid_o  (acq_job_valid_o[p]),
        .job_o        (acq_job_o[p]),
        .job_accept_i (acq_job_accept_i[p]),
        .job_refuse_i (acq_job_refuse_i[p]),
        .refuse_code_i(acq_refuse_code_i[p]),
        .status_i     (acq_status_i[p])
    );
  end

  // ---------------------------------------------------------------------------
  // Regulators of both partitions
  // ---------------------------------------------------------------------------
  sn_regulator_t [NUM_CLASSES-1:0] regulator_b;
  sn_reg_req_t                     lock_dma_bus_req;

  always_comb begin
    lock_dma_bus_req      = lock_bus_req;
    lock_dma_bus_req.addr = lock_addr_copy[LOCK_COPY_DMA];
  end

  sn_reg_lock_dma u_lock_dma (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .bus_req_i  (lock_dma_bus_req),
      .locked_i   (lock_cfg.locked),
      .block_o    (lock_block),
      .regulator_o(regulator_b)
  );

  for (genvar k = 0; k < NUM_CLASSES; k++) begin : g_regulator
    assign regulator_o[PART_A][k] = lock_cfg.regulator[k];
    assign regulator_o[PART_B][k] = regulator_b[k];
  end

  // ---------------------------------------------------------------------------
  // Shared request ports
  // ---------------------------------------------------------------------------
  sn_reg_chan_arb u_chan_arb (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .page_req_i(page_chan_req),
      .page_rsp_o(page_chan_rsp),
      .chan_req_o(chan_req_o),
      .chan_rsp_i(chan_rsp_i)
  );

  sn_reg_code_arb u_code_arb (
      .clk_i     (clk_i),
      .rst_ni    (rst_code_ni),
      .page_req_i(page_code_req),
      .page_rsp_o(page_code_rsp),
      .code_req_o(code_req_o),
      .code_rsp_i(code_rsp_i)
  );

  sn_reg_peek_arb u_peek_arb (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .page_req_i(peek_req),
      .page_rsp_o(peek_rsp),
      .snap_req_o(snap_req_o),
      .snap_rsp_i(snap_rsp_i)
  );

  // The lock page has no registered decodes
  logic unused_lock_addr;

  assign unused_lock_addr = ^lock_addr_next;

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign lock_cfg_o = lock_cfg;
  assign fe_cfg_o   = shared.fe_cfg;
  assign im_cfg_o   = shared.im_cfg;
  assign meas_cfg_o = shared.meas_cfg;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT_KNOWN(IrqKnown, irq_o)
  `SN_ASSERT_KNOWN(SoftResetKnown, soft_reset_o)

endmodule
