// =============================================================================
// fv_reg_isolation.sv : partition isolation checker on the register pages
// =============================================================================
// A partition is quiet while neither its page nor the lock page has a request
// waiting or a transfer open, and for QUIET_AFTER clocks after that. The
// outputs that a quiet partition owns must then hold still, and no request in
// its name may leave the pages. With FORMAL defined the checks are immediate
// assertions for SymbiYosys, otherwise concurrent assertions.
module fv_reg_isolation
  import sn_pkg::*;
  import sn_build_pkg::*;
  import sn_reg_pkg::*;
  import sn_cs_pkg::sn_cs_host_req_t;
#(
    parameter int unsigned QUIET_AFTER = 3
) (
    input logic                                             clk_i,
    input logic                                             rst_ni,
    input sn_axil_req_t        [NUM_PARTS-1:0]              page_req_i,
    input sn_axil_rsp_t        [NUM_PARTS-1:0]              page_rsp_i,
    input sn_axil_req_t                                     lock_req_i,
    input sn_axil_rsp_t                                     lock_rsp_i,
    input logic                [NUM_PARTS-1:0]              irq_i,
    input sn_lock_cfg_t                                     lock_cfg_i,
    input sn_fe_cfg_t          [NUM_BANDS-1:0]              fe_cfg_i,
    input sn_fe_cmd_t          [NUM_BANDS-1:0]              fe_cmd_i,
    input sn_im_cfg_t          [NUM_BANDS-1:0]              im_cfg_i,
    input sn_meas_cfg_t                                     meas_cfg_i,
    input sn_chan_req_t                                     chan_req_i,
    input sn_cs_host_req_t                                  code_req_i,
    input sn_events_t          [NUM_PARTS-1:0]              events_i,
    input logic                [NUM_PARTS-1:0]              soft_reset_i,
    input sn_dma_ring_cfg_t    [NUM_PARTS-1:0]              dma_cfg_i,
    input logic                [NUM_PARTS-1:0]              tm_enable_i,
    input sn_dma_ring_cfg_t    [NUM_PARTS-1:0][        1:0] class_cfg_i,
    input sn_dma_ring_status_t [NUM_PARTS-1:0]              dma_status_i,
    input sn_dma_ring_status_t [NUM_PARTS-1:0][        1:0] class_status_i,
    input sn_dma_capture_req_t [NUM_PARTS-1:0]              capture_req_i,
    input sn_regulator_t       [NUM_PARTS-1:0][NUM_CLASSES-1:0] regulator_i,
    input logic                [NUM_PARTS-1:0]              acq_job_valid_i
);

  localparam int unsigned OPEN_W = 4;

  // ---------------------------------------------------------------------------
  // Open transfers per port
  // ---------------------------------------------------------------------------
  // Port 0 and 1 are the partition pages, port 2 the lock page.
  sn_axil_req_t [2:0]             req;
  sn_axil_rsp_t [2:0]             rsp;
  logic         [2:0]             busy;
  logic         [2:0][OPEN_W-1:0] writes_q;
  logic         [2:0][OPEN_W-1:0] reads_q;
  logic         [2:0]             wdata_q;

  always_comb begin
    req = {lock_req_i, page_req_i[1], page_req_i[0]};
    rsp = {lock_rsp_i, page_rsp_i[1], page_rsp_i[0]};
    for (int p = 0; p < 3; p++) begin
      busy[p] = req[p].awvalid || req[p].wvalid || req[p].arvalid || wdata_q[p]
          || (writes_q[p] != '0) || (reads_q[p] != '0) || rsp[p].bvalid || rsp[p].rvalid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_q <= '0;
      reads_q  <= '0;
      wdata_q  <= '0;
    end else begin
      for (int p = 0; p < 3; p++) begin
        writes_q[p] <= writes_q[p] + OPEN_W'(req[p].awvalid && rsp[p].awready)
            - OPEN_W'(rsp[p].bvalid && req[p].bready);
        reads_q[p] <= reads_q[p] + OPEN_W'(req[p].arvalid && rsp[p].arready)
            - OPEN_W'(rsp[p].rvalid && req[p].rready);
        wdata_q[p] <= wdata_q[p] || (req[p].wvalid && rsp[p].wready);
        if (rsp[p].bvalid && req[p].bready) begin
          wdata_q[p] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Quiet partitions
  // ---------------------------------------------------------------------------
  logic [NUM_PARTS-1:0][QUIET_AFTER:0] calm_q;
  logic [  QUIET_AFTER:0]              lock_calm_q;
  logic [NUM_PARTS-1:0]                quiet;
  logic                                lock_quiet;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      calm_q      <= '0;
      lock_calm_q <= '0;
    end else begin
      lock_calm_q <= {lock_calm_q[QUIET_AFTER-1:0], !busy[2]};
      for (int p = 0; p < NUM_PARTS; p++) begin
        calm_q[p] <= {calm_q[p][QUIET_AFTER-1:0], !busy[p] && !busy[2]};
      end
    end
  end

  always_comb begin
    lock_quiet = (&lock_calm_q) && !busy[2];
    for (int p = 0; p < NUM_PARTS; p++) begin
      quiet[p] = (&calm_q[p]) && !busy[p] && !busy[2];
    end
  end

  // ---------------------------------------------------------------------------
  // Owned outputs of the last clock
  // ---------------------------------------------------------------------------
  sn_lock_cfg_t                                    lock_cfg_q;
  sn_fe_cfg_t          [NUM_BANDS-1:0]             fe_cfg_q;
  sn_im_cfg_t          [NUM_BANDS-1:0]             im_cfg_q;
  sn_meas_cfg_t                                    meas_cfg_q;
  sn_dma_ring_cfg_t    [NUM_PARTS-1:0]             dma_cfg_q;
  logic                [NUM_PARTS-1:0]             tm_enable_q;
  sn_dma_ring_cfg_t    [NUM_PARTS-1:0][       1:0] class_cfg_q;
  sn_regulator_t       [NUM_PARTS-1:0][NUM_CLASSES-1:0] regulator_q;
  logic                [NUM_PARTS-1:0]             soft_reset_q;
  logic                [NUM_PARTS-1:0]             acq_job_q;
  logic [NUM_PARTS-1:0]                            pristine_q;

  always_ff @(posedge clk_i) begin
    lock_cfg_q   <= lock_cfg_i;
    fe_cfg_q     <= fe_cfg_i;
    im_cfg_q     <= im_cfg_i;
    meas_cfg_q   <= meas_cfg_i;
    dma_cfg_q    <= dma_cfg_i;
    tm_enable_q  <= tm_enable_i;
    class_cfg_q  <= class_cfg_i;
    regulator_q  <= regulator_i;
    soft_reset_q <= soft_reset_i;
    acq_job_q    <= acq_job_valid_i;
  end

  // A partition stays pristine until its page or the lock page opens a
  // transfer or one of its events arrives
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pristine_q <= '1;
    end else begin
      for (int p = 0; p < NUM_PARTS; p++) begin
        if (busy[p] || busy[2] || (events_i[p] != '0)) begin
          pristine_q[p] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ring starts
  // ---------------------------------------------------------------------------
  // A partition's own ring becoming active clears its read index in the page,
  // so in the clock after a start the read index is expected to read 0.
  logic             [NUM_PARTS-1:0][2:0] ring_active;
  logic             [NUM_PARTS-1:0][2:0] ring_active_q;
  logic             [NUM_PARTS-1:0][2:0] ring_started_q;
  sn_dma_ring_cfg_t [NUM_PARTS-1:0]      dma_cfg_expected;
  sn_dma_ring_cfg_t [NUM_PARTS-1:0][1:0] class_cfg_expected;

  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      ring_active[p] = {class_status_i[p][1].active, class_status_i[p][0].active,
                        dma_status_i[p].active};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_active_q  <= '0;
      ring_started_q <= '0;
    end else begin
      ring_active_q  <= ring_active;
      ring_started_q <= ring_active & ~ring_active_q;
    end
  end

  always_comb begin
    dma_cfg_expected   = dma_cfg_q;
    class_cfg_expected = class_cfg_q;
    for (int p = 0; p < NUM_PARTS; p++) begin
      if (ring_started_q[p][0]) dma_cfg_expected[p].read_index = '0;
      for (int r = 0; r < 2; r++) begin
        if (ring_started_q[p][r+1]) class_cfg_expected[p][r].read_index = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  // Soft resets and acquisition jobs may stay up from earlier traffic, so only
  // their rising edges count. An interrupt can follow a soft reset or a time
  // mark long after the partition's own write, so it is checked only on a
  // pristine partition.
  logic                 chk_lock;
  logic [NUM_PARTS-1:0] chk_bands;
  logic [NUM_PARTS-1:0] chk_time;
  logic [NUM_PARTS-1:0] chk_rings;
  logic [NUM_PARTS-1:0] chk_requests;
  logic [NUM_PARTS-1:0] chk_raise;
  logic [NUM_PARTS-1:0] chk_irq;

  always_comb begin
    chk_lock = !lock_quiet || (lock_cfg_i == lock_cfg_q);
    for (int p = 0; p < NUM_PARTS; p++) begin
      chk_bands[p] = 1'b1;
      for (int b = 0; b < NUM_BANDS; b++) begin
        if (lock_cfg_i.band_owner[b] == p) begin
          chk_bands[p] &= (fe_cfg_i[b] == fe_cfg_q[b]) && (im_cfg_i[b] == im_cfg_q[b])
              && (fe_cmd_i[b] == '0);
        end
      end
      chk_time[p] = 1'b1;
      if (lock_cfg_i.meas_owner == p) begin
        chk_time[p] &= (meas_cfg_i.meas_enable == meas_cfg_q.meas_enable)
            && (meas_cfg_i.meas_tick == meas_cfg_q.meas_tick)
            && (meas_cfg_i.meas_interval == meas_cfg_q.meas_interval);
      end
      if (lock_cfg_i.pps_owner == p) begin
        chk_time[p] &= (meas_cfg_i.pps_enable == meas_cfg_q.pps_enable)
            && (meas_cfg_i.pps_tick == meas_cfg_q.pps_tick)
            && (meas_cfg_i.pps_period == meas_cfg_q.pps_period)
            && (meas_cfg_i.pps_width == meas_cfg_q.pps_width);
      end
      chk_rings[p] = (dma_cfg_i[p] == dma_cfg_expected[p]) && (tm_enable_i[p] == tm_enable_q[p])
          && (class_cfg_i[p] == class_cfg_expected[p]) && (regulator_i[p] == regulator_q[p])
          && !capture_req_i[p].valid;
      chk_requests[p] = !(chan_req_i.valid && (chan_req_i.part == sn_part_e'(p)))
          && !(code_req_i.valid && (code_req_i.part == sn_part_e'(p)));
      chk_raise[p] = !(soft_reset_i[p] && !soft_reset_q[p])
          && !(acq_job_valid_i[p] && !acq_job_q[p]);
      chk_irq[p] = !pristine_q[p] || !irq_i[p];
      if (!quiet[p]) begin
        chk_bands[p]    = 1'b1;
        chk_time[p]     = 1'b1;
        chk_rings[p]    = 1'b1;
        chk_requests[p] = 1'b1;
        chk_raise[p]    = 1'b1;
      end
    end
  end

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (chk_lock);
      assert (&chk_bands);
      assert (&chk_time);
      assert (&chk_rings);
      assert (&chk_requests);
      assert (&chk_raise);
      assert (&chk_irq);
    end
  end
`else
  ChkLock: assert property (@(posedge clk_i) disable iff (!rst_ni) chk_lock);
  ChkBands: assert property (@(posedge clk_i) disable iff (!rst_ni) &chk_bands);
  ChkTime: assert property (@(posedge clk_i) disable iff (!rst_ni) &chk_time);
  ChkRings: assert property (@(posedge clk_i) disable iff (!rst_ni) &chk_rings);
  ChkRequests: assert property (@(posedge clk_i) disable iff (!rst_ni) &chk_requests);
  ChkRaise: assert property (@(posedge clk_i) disable iff (!rst_ni) &chk_raise);
  ChkIrq: assert property (@(posedge clk_i) disable iff (!rst_ni) &chk_irq);
`endif

endmodule
