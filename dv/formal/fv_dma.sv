// =============================================================================
// fv_dma.sv : proof bench of the memory windows of the DMA engine
// =============================================================================
module fv_dma
  import sn_pkg::*;
  import sn_build_pkg::*;
  import sn_reg_pkg::*;
  import sn_dma_pkg::*;
#(
    parameter int unsigned SETTLE     = 8,
    parameter bit          DUMPS_ONLY = 1'b0
) (
    input logic                                                  clk_i,
    input logic                                                  rst_ni,
    input logic                [NUM_PARTS-1:0]                   record_valid_i,
    input logic                [NUM_PARTS-1:0][1:0]              record_chan_i,
    input logic                [NUM_PARTS-1:0][GEN_W-1:0]        record_gen_i,
    input logic                [NUM_PARTS-1:0]                   peak_valid_i,
    input sn_time_mark_t                                         time_mark_i,
    input logic                [NUM_PARTS-1:0]                   tm_enable_i,
    input sn_acq_rd_req_t                                        acq_rd_req_i,
    input sn_dma_capture_req_t [NUM_PARTS-1:0]                   capture_req_i,
    input logic                [NUM_BANDS-1:0][SIDX_W-1:0]       ring_widx_i,
    input logic                [NUM_BANDS-1:0]                   snap_valid_i,
    input logic                [NUM_BANDS-1:0]                   snap_overrun_i,
    input logic                [NUM_BANDS-1:0]                   snap_error_i,
    input logic                [NUM_CHANNELS-1:0][GEN_W-1:0]     chan_gen_i,
    input sn_lock_cfg_t                                          lock_cfg_i,
    input sn_regulator_t       [NUM_PARTS-1:0][NUM_CLASSES-1:0]  regulator_i,
    input sn_dma_ring_cfg_t    [NUM_PARTS-1:0][NUM_CLASSES-1:0]  ring_cfg_i,
    input logic                [NUM_PARTS-1:0]                   soft_reset_i,
    input sn_axi_rsp_t                                           mem_rsp_i
);

  logic                   [NUM_PARTS-1:0]                   record_ready;
  logic                   [NUM_PARTS-1:0]                   peak_ready;
  logic                                                     acq_rd_ready;
  sn_acq_rd_rsp_t                                           acq_rd_rsp;
  sn_dma_capture_status_t [NUM_PARTS-1:0]                   capture_status;
  sn_ring_rd_req_t        [NUM_BANDS-1:0]                   snap_req;
  logic                   [NUM_CHANNELS-1:0]                chan_busy;
  sn_dma_ring_status_t    [NUM_PARTS-1:0][NUM_CLASSES-1:0]  ring_status;
  logic                   [NUM_PARTS-1:0][DROP_COUNT_W-1:0] stale_drops;
  logic                   [NUM_PARTS-1:0]                   soft_reset_idle;
  sn_events_t             [NUM_PARTS-1:0]                   events;
  sn_axi_req_t                                              mem_req;

  // Records and ring words are built from narrow free inputs, because no
  // address or ring decision reads their payload. Only the part field of a
  // record (bit 15 of word 0) is set, so the tag check sees the partition.
  sn_record_t      [NUM_PARTS-1:0] record_i;
  sn_record_t      [NUM_PARTS-1:0] peak_i;
  sn_ring_rd_rsp_t [NUM_BANDS-1:0] snap_rsp_i;

  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      record_i[p]          = '0;
      record_i[p].valid    = record_valid_i[p];
      record_i[p].part     = sn_part_e'(p);
      record_i[p].cls      = CLASS_DUMP;
      record_i[p].chan     = CHAN_W'(record_chan_i[p]);
      record_i[p].gen      = record_gen_i[p];
      record_i[p].data[15] = 1'(p);
      peak_i[p]            = '0;
      peak_i[p].valid      = peak_valid_i[p];
      peak_i[p].part       = sn_part_e'(p);
      peak_i[p].cls        = CLASS_PEAK;
      peak_i[p].data[15]   = 1'(p);
    end
    for (int b = 0; b < NUM_BANDS; b++) begin
      snap_rsp_i[b]         = '0;
      snap_rsp_i[b].valid   = snap_valid_i[b];
      snap_rsp_i[b].word    = snap_req[b].word;
      snap_rsp_i[b].overrun = snap_overrun_i[b];
      snap_rsp_i[b].error   = snap_error_i[b];
    end
  end


  sn_dma u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .record_i         (record_i),
      .record_ready_o   (record_ready),
      .peak_i           (peak_i),
      .peak_ready_o     (peak_ready),
      .time_mark_i      (time_mark_i),
      .tm_enable_i      (tm_enable_i),
      .acq_rd_req_i     (acq_rd_req_i),
      .acq_rd_ready_o   (acq_rd_ready),
      .acq_rd_rsp_o     (acq_rd_rsp),
      .capture_req_i    (capture_req_i),
      .capture_status_o (capture_status),
      .ring_widx_i      (ring_widx_i),
      .snap_req_o       (snap_req),
      .snap_rsp_i       (snap_rsp_i),
      .chan_gen_i       (chan_gen_i),
      .chan_busy_o      (chan_busy),
      .lock_cfg_i       (lock_cfg_i),
      .regulator_i      (regulator_i),
      .ring_cfg_i       (ring_cfg_i),
      .ring_status_o    (ring_status),
      .stale_drops_o    (stale_drops),
      .soft_reset_i     (soft_reset_i),
      .soft_reset_idle_o(soft_reset_idle),
      .events_o         (events),
      .mem_req_o        (mem_req),
      .mem_rsp_i        (mem_rsp_i)
  );

  fv_dma_isolation #(
      .SETTLE(SETTLE)
  ) u_isolation (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .lock_cfg_i   (lock_cfg_i),
      .ring_cfg_i   (ring_cfg_i),
      .ring_status_i(ring_status),
      .soft_reset_i (soft_reset_i),
      .mem_req_i    (mem_req),
      .mem_rsp_i    (mem_rsp_i)
  );

  // ---------------------------------------------------------------------------
  // Depth
  // ---------------------------------------------------------------------------
  // With every input free the proof runs 16 clocks. A read burst leaves 5
  // clocks after reset and a ring is activated within 8 clocks of its
  // settings. With dump records only it runs 24 clocks, because a record
  // takes 17 clocks to enter its queue and the first burst leaves 22 clocks
  // after reset.

  // ---------------------------------------------------------------------------
  // Reset at the start
  // ---------------------------------------------------------------------------
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Host and producers
  // ---------------------------------------------------------------------------
  // The lock page holds still once locked. With DUMPS_ONLY set only dump
  // records are offered, and the lock page and the regulators are free
  // constants, because a proof deep enough for the first burst with every
  // input free does not finish in minutes. A ring's base and size change only
  // while the ring has been disabled for SETTLE clocks. Records and read
  // requests are held until taken, and a record names its own partition.
  sn_lock_cfg_t                                      lock_cfg_q;
  sn_regulator_t    [NUM_PARTS-1:0][NUM_CLASSES-1:0] regulator_q;
  sn_dma_ring_cfg_t [NUM_PARTS-1:0][NUM_CLASSES-1:0] ring_cfg_q;
  logic             [NUM_PARTS-1:0][NUM_CLASSES-1:0][SETTLE-1:0] enabled_q;
  sn_record_t       [NUM_PARTS-1:0]                  record_q;
  sn_record_t       [NUM_PARTS-1:0]                  peak_q;
  sn_acq_rd_req_t                                    acq_rd_req_q;

  always_ff @(posedge clk_i) begin
    lock_cfg_q   <= lock_cfg_i;
    regulator_q  <= regulator_i;
    ring_cfg_q   <= ring_cfg_i;
    record_q     <= record_i;
    peak_q       <= peak_i;
    acq_rd_req_q <= acq_rd_req_i;
    if (acq_rd_req_i.valid && acq_rd_ready) begin
      acq_rd_req_q.valid <= 1'b0;
    end
    for (int p = 0; p < NUM_PARTS; p++) begin
      if (record_i[p].valid && record_ready[p]) begin
        record_q[p].valid <= 1'b0;
      end
      if (peak_i[p].valid && peak_ready[p]) begin
        peak_q[p].valid <= 1'b0;
      end
      for (int k = 0; k < NUM_CLASSES; k++) begin
        enabled_q[p][k] <= {enabled_q[p][k][SETTLE-2:0], ring_cfg_i[p][k].enable};
      end
    end
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
      if (lock_cfg_q.locked) begin
        assume (lock_cfg_i == lock_cfg_q);
      end
      if (DUMPS_ONLY) begin
        assume (lock_cfg_i == lock_cfg_q);
        assume (regulator_i == regulator_q);
        assume (peak_valid_i == '0 && tm_enable_i == '0 && soft_reset_i == '0);
        assume (!acq_rd_req_i.valid && !capture_req_i[0].valid && !capture_req_i[1].valid);
      end
      if (acq_rd_req_q.valid) begin
        assume (acq_rd_req_i == acq_rd_req_q);
      end
      for (int p = 0; p < NUM_PARTS; p++) begin
        if (record_q[p].valid) begin
          assume (record_i[p] == record_q[p]);
        end
        if (peak_q[p].valid) begin
          assume (peak_i[p] == peak_q[p]);
        end
        for (int k = 0; k < NUM_CLASSES; k++) begin
          if (ring_cfg_i[p][k].enable || (enabled_q[p][k] != '0)) begin
            assume (ring_cfg_i[p][k].base == ring_cfg_q[p][k].base);
            assume (ring_cfg_i[p][k].size == ring_cfg_q[p][k].size);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sample rings
  // ---------------------------------------------------------------------------
  // A snapshot slot answers only a request, with the word asked for
  always_comb begin
    for (int b = 0; b < NUM_BANDS; b++) begin
      if (snap_rsp_i[b].valid) begin
        assume (snap_req[b].valid);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Memory
  // ---------------------------------------------------------------------------
  // Ready signals are free. A B response names an ID with a burst whose last
  // W beat has been sent, and R beats come for the oldest open read with last
  // on its final beat, as the AXI rules allow.
  localparam int unsigned AW_DEPTH = 16;
  localparam int unsigned AR_DEPTH = 8;

  logic [AW_DEPTH-1:0][AXI_ID_W-1:0]  aw_order_q;
  logic [$clog2(AW_DEPTH):0]          aw_count_q;
  logic [(1<<AXI_ID_W)-1:0][4:0]      due_q;
  logic [AR_DEPTH-1:0][AXI_ID_W+7:0]  ar_order_q;
  logic [$clog2(AR_DEPTH):0]          ar_count_q;
  logic [7:0]                         r_beat_q;
  logic                               aw_take;
  logic                               w_last;
  logic                               b_take;
  logic                               ar_take;
  logic                               r_take;

  assign aw_take = mem_req.awvalid && mem_rsp_i.awready;
  assign w_last  = mem_req.wvalid && mem_rsp_i.wready && mem_req.wlast;
  assign b_take  = mem_rsp_i.bvalid && mem_req.bready;
  assign ar_take = mem_req.arvalid && mem_rsp_i.arready;
  assign r_take  = mem_rsp_i.rvalid && mem_req.rready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_order_q <= '0;
      aw_count_q <= '0;
      due_q      <= '0;
      ar_order_q <= '0;
      ar_count_q <= '0;
      r_beat_q   <= '0;
    end else begin
      if (w_last) begin
        for (int i = 0; i < AW_DEPTH - 1; i++) begin
          aw_order_q[i] <= aw_order_q[i+1];
        end
      end
      if (aw_take) begin
        aw_order_q[aw_count_q[$clog2(AW_DEPTH)-1:0] - 4'(w_last)] <= mem_req.awid;
      end
      aw_count_q <= aw_count_q + 5'(aw_take) - 5'(w_last);
      for (int id = 0; id < (1 << AXI_ID_W); id++) begin
        due_q[id] <= due_q[id] + 5'(w_last && aw_order_q[0] == AXI_ID_W'(id))
            - 5'(b_take && mem_rsp_i.bid == AXI_ID_W'(id));
      end

      if (r_take && mem_rsp_i.rlast) begin
        for (int i = 0; i < AR_DEPTH - 1; i++) begin
          ar_order_q[i] <= ar_order_q[i+1];
        end
      end
      if (ar_take) begin
        ar_order_q[ar_count_q[$clog2(AR_DEPTH)-1:0] - 3'(r_take && mem_rsp_i.rlast)]
            <= {mem_req.arid, mem_req.arlen};
      end
      ar_count_q <= ar_count_q + 4'(ar_take) - 4'(r_take && mem_rsp_i.rlast);
      if (r_take) begin
        r_beat_q <= mem_rsp_i.rlast ? '0 : r_beat_q + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni && !first_q) begin
      if (mem_rsp_i.bvalid) begin
        assume (due_q[mem_rsp_i.bid] != '0);
      end
      if (mem_rsp_i.rvalid) begin
        assume (ar_count_q != '0);
        assume (mem_rsp_i.rid == ar_order_q[0][AXI_ID_W+7:8]);
        assume (mem_rsp_i.rlast == (r_beat_q == ar_order_q[0][7:0]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reach
  // ---------------------------------------------------------------------------
  // With dumps only, each partition gets a record burst out and a ring's write
  // index moves. With all traffic, a read burst goes out.
  always_ff @(posedge clk_i) begin
    if (rst_ni && !first_q) begin
      if (DUMPS_ONLY) begin
        cover (aw_take && mem_req.awid[0] == 1'b0);
        cover (aw_take && mem_req.awid[0] == 1'b1);
      end else begin
        cover (ar_take);
      end
    end
  end

endmodule
