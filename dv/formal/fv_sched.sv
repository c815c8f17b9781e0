// =============================================================================
// fv_sched.sv : proof bench of deadlines under admitted load
// =============================================================================
// One lane's scheduler with a model of the store, the lane and the sample
// rings around it. Ticks count clocks from core reset and every ring advances
// one word every 128 R(b) clocks, so B(b) stays 0. The store allocates and
// starts channels on the lane within the admission limit, the lane takes each
// job for a free time of at most JOB_CLOCKS and then writes it back.
//
// A job is released 2,048 R(b) ticks after its start sample and is due 2,048
// R(b) ticks after that, so no bounded depth of practical size reaches a
// deadline, and the proof is run by induction. With TIMING clear only the
// deadline of every job is checked, since the issue time and the miss check
// need a bound on the wait of a released job that no invariant states yet.
module fv_sched
  import sn_pkg::*;
  import sn_build_pkg::*;
  import sn_sched_pkg::*;
#(
    parameter int unsigned JOB_CLOCKS = 144,
    parameter bit          TIMING     = 1'b1
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             alloc_i,
    input logic                             start_i,
    input logic [           1:0]            chan_i,
    input logic [BAND_IDX_W-1:0]            band_i,
    input logic [          15:0]            start_ahead_i,
    input logic                             done_i,
    input logic                             next_epoch_start_i,
    input logic [NUM_CHANNELS-1:0][GEN_W-1:0] chan_gen_i
);

  localparam int unsigned WORD_CLOCKS_W = 12;
  localparam int unsigned JOB_W         = $clog2(JOB_CLOCKS + 1);

  // The 48-bit write index wraps at tick 2^50, 133 days after core reset,
  // and B(b) leaves 0 there, so the induction is held below it.
  localparam logic [TICK_W-1:0] TICK_LIMIT = TICK_W'(1) << 50;

  // ---------------------------------------------------------------------------
  // Ticks and rings
  // ---------------------------------------------------------------------------
  logic [TICK_W-1:0]                          tick_q;
  logic [NUM_BANDS-1:0][SIDX_W-1:0]           widx_q;
  logic [NUM_BANDS-1:0][WORD_CLOCKS_W-1:0]    word_clock_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_q       <= '0;
      widx_q       <= '0;
      word_clock_q <= '0;
    end else begin
      tick_q <= tick_q + 1'b1;
      for (int b = 0; b < NUM_BANDS; b++) begin
        if (32'(word_clock_q[b]) == RING_WORD_SAMPLES * BAND_RATE_DIV[b] - 1) begin
          word_clock_q[b] <= '0;
          widx_q[b]       <= widx_q[b] + SIDX_W'(RING_WORD_SAMPLES);
        end else begin
          word_clock_q[b] <= word_clock_q[b] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Store model
  // ---------------------------------------------------------------------------
  // One slot table change per clock, never in two consecutive clocks. An
  // ALLOC takes the lowest free slot, and only while the lane's load plus
  // the channel's cost stays within the admission limit. A START begins at
  // or after the band's write index.
  sn_sched_ctl_t                         ctl;
  sn_sched_update_t                      update;
  sn_sched_wb_t                          wb;
  logic [NUM_CHANNELS-1:0]               alloc_q;
  logic [NUM_CHANNELS-1:0]               run_q;
  logic [NUM_CHANNELS-1:0][BAND_IDX_W-1:0] band_q;
  logic [NUM_CHANNELS-1:0][SLOT_W-1:0]   slot_q;
  logic [NUM_CHANNELS-1:0]               busy_q;
  logic [LOAD_W-1:0]                     load_q;
  logic [SLOT_W-1:0]                     free_slot;
  logic [SLOT_W-1:0]                     slots_used_q;
  logic                                  ctl_q;

  assign free_slot = slots_used_q;

  always_comb begin
    ctl       = '0;
    ctl.valid = (alloc_i || start_i) && !ctl_q && !wb.valid;
    ctl.op    = alloc_i ? SCHED_OP_ALLOC : SCHED_OP_START;
    ctl.lane  = '0;
    ctl.slot  = alloc_i ? free_slot : slot_q[chan_i];
    ctl.chan  = CHAN_W'(chan_i);
    ctl.part  = PART_A;
    ctl.band  = BAND_W'(alloc_i ? band_i : band_q[chan_i]);
    ctl.start = widx_q[band_q[chan_i]] + SIDX_W'(start_ahead_i);
  end

  // ---------------------------------------------------------------------------
  // Lane model
  // ---------------------------------------------------------------------------
  // The lane runs one job at a time. It writes back with the next job one
  // job length later, and the update entry of a new epoch is written with the
  // write-back, so no channel is held.
  sn_job_t                job;
  sn_sched_claim_t        claim;
  sn_sched_miss_t         miss;
  sn_job_t                job_q;
  logic                   job_busy_q;
  logic [JOB_W-1:0]       job_clocks_q;
  logic                   taken_q;

  always_comb begin
    wb                  = '0;
    wb.valid            = job_busy_q && (done_i || (32'(job_clocks_q) == JOB_CLOCKS));
    wb.chan             = job_q.chan;
    wb.next_start       = job_q.start + SIDX_W'(JOB_MAX_SAMPLES);
    wb.next_epoch_start = next_epoch_start_i;
    wb.next_epoch       = job_q.epoch + EPOCH_W'(next_epoch_start_i);
    wb.tick             = tick_q;
    update              = '0;
    update.valid        = wb.valid && next_epoch_start_i;
    update.chan         = job_q.chan;
    update.parity       = wb.next_epoch[0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q      <= '0;
      run_q        <= '0;
      band_q       <= '0;
      slot_q       <= '0;
      busy_q       <= '0;
      load_q       <= '0;
      slots_used_q <= '0;
      ctl_q        <= 1'b0;
      job_q        <= '0;
      job_busy_q   <= 1'b0;
      job_clocks_q <= '0;
      taken_q      <= 1'b0;
    end else begin
      ctl_q   <= ctl.valid;
      taken_q <= job.valid;
      if (ctl.valid && ctl.op == SCHED_OP_ALLOC) begin
        alloc_q[chan_i] <= 1'b1;
        band_q[chan_i]  <= band_i;
        slot_q[chan_i]  <= free_slot;
        slots_used_q    <= slots_used_q + 1'b1;
        load_q          <= load_q + LOAD_W'(load_cost(band_i));
      end
      if (ctl.valid && ctl.op == SCHED_OP_START) begin
        run_q[chan_i] <= 1'b1;
      end
      if (claim.valid) begin
        busy_q[claim.chan[CHAN_IDX_W-1:0]] <= 1'b1;
      end
      if (wb.valid) begin
        busy_q[wb.chan[CHAN_IDX_W-1:0]] <= 1'b0;
      end
      if (job.valid) begin
        job_q        <= job;
        job_busy_q   <= 1'b1;
        job_clocks_q <= '0;
      end else if (wb.valid) begin
        job_busy_q <= 1'b0;
      end else if (job_busy_q) begin
        job_clocks_q <= job_clocks_q + 1'b1;
      end
    end
  end

  sn_sched #(
      .LANE(0)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .tick_i      (tick_q),
      .ring_widx_i (widx_q),
      .ctl_i       (ctl),
      .update_i    (update),
      .wb_i        (wb),
      .part_stop_i (2'b00),
      .busy_i      (busy_q | (claim.valid ? NUM_CHANNELS'(1) << claim.chan : '0)),
      .chan_gen_i  (chan_gen_i),
      .chan_run_i  (run_q),
      .lane_ready_i(!job_busy_q),
      .ctx_ready_i (!taken_q),
      .job_o       (job),
      .claim_o     (claim),
      .miss_o      (miss)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  logic                              first_q = 1'b1;
  logic [NUM_CHANNELS-1:0][GEN_W-1:0] chan_gen_q;

  always_ff @(posedge clk_i) begin
    first_q    <= 1'b0;
    chan_gen_q <= chan_gen_i;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
      assume (tick_q < TICK_LIMIT);
      assume (chan_gen_i == chan_gen_q);
      assume (!(alloc_i && start_i));
      if (alloc_i) begin
        assume (!alloc_q[chan_i]);
        assume (32'(band_i) < NUM_BANDS);
        assume (32'(load_q) + load_cost(band_i) <= LANE_LOAD_LIMIT);
      end
      if (start_i) begin
        assume (alloc_q[chan_i] && !run_q[chan_i]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  // Every job is issued early enough for the lane to finish it by its
  // deadline, which is the tick at which sample s + 4,096 reaches the ring,
  // 4,096 R(b) ticks after the start because B(b) is 0. No miss is reported.
  logic [TICK_W-1:0] due;
  logic              chk_issue;
  logic              chk_miss;
  logic              chk_deadline;

  always_comb begin
    due          = TICK_W'(BAND_RATE_DIV[job.band[BAND_IDX_W-1:0]])
                 * (TICK_W'(job.start) + TICK_W'(DEADLINE_SAMPLES));
    chk_deadline = !job.valid || (job.deadline == due);
    chk_issue    = !job.valid || (tick_q + TICK_W'(JOB_CLOCKS) <= due);
    chk_miss     = !miss.valid;
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && !first_q) begin
      assert (chk_deadline);
      if (TIMING) begin
        assert (chk_issue);
        assert (chk_miss);
      end
      cover (job.valid);
    end
  end

  // ---------------------------------------------------------------------------
  // Helper invariants
  // ---------------------------------------------------------------------------
  // They tie the tick base, the record table and the record and issue
  // pipelines to the model's tick, so that the deadline check holds by
  // induction. Both bands have the same rate, so one word period serves both.
  localparam int unsigned WORD_PERIOD_W = $clog2(RING_WORD_SAMPLES * BAND_RATE_DIV[0]);
  localparam int unsigned RATE_W        = $clog2(BAND_RATE_DIV[0]);

  function automatic logic consistent(input logic [TICK_W-1:0] deadline,
                                      input logic [SIDX_W-1:0] start);
    return deadline == (TICK_W'(start) + TICK_W'(DEADLINE_SAMPLES)) << RATE_W;
  endfunction

  logic [4:0] inv_ok;

  always_comb begin
    sn_sched_record_t  record;
    logic [TICK_W-1:0] prior;

    inv_ok = '1;
    prior = (tick_q < TICK_W'(2)) ? '0 : tick_q - TICK_W'(2);

    // Tick, rings and the band tick base
    inv_ok[0] &= u_dut.tick_q == ((tick_q == '0) ? '0 : tick_q - 1'b1);
    if (tick_q == '0) begin
      inv_ok[0] &= u_dut.stale_tick_q == '0;
      inv_ok[0] &= !u_dut.stale_armed_q;
    end else begin
      inv_ok[0] &= u_dut.stale_tick_q == prior - TICK_W'(STALE_TICKS - 1);
      inv_ok[0] &= u_dut.stale_armed_q == (prior >= TICK_W'(STALE_TICKS - 1));
    end
    for (int b = 0; b < NUM_BANDS; b++) begin
      inv_ok[0] &= BAND_RATE_DIV[b] == BAND_RATE_DIV[0];
      inv_ok[0] &= widx_q[b] == SIDX_W'((tick_q >> WORD_PERIOD_W) << WORD_SHIFT);
      inv_ok[0] &= word_clock_q[b] == WORD_CLOCKS_W'(tick_q[WORD_PERIOD_W-1:0]);
      inv_ok[0] &= u_dut.word_q[b] == WORD_INDEX_W'(u_dut.tick_q >> WORD_PERIOD_W);
      inv_ok[0] &= u_dut.step_tick_q[b] == TICK_W'(u_dut.word_q[b]) << WORD_PERIOD_W;
      inv_ok[0] &= u_dut.base_q[b] == '0;
    end

    // Records of every slot that may be read. The store never frees a slot,
    // so only the lowest slots are ever allocated.
    inv_ok[1] &= 32'(slots_used_q) == $countones(alloc_q);
    inv_ok[1] &= !u_dut.ctl_q.valid || (32'(u_dut.ctl_q.slot) < NUM_CHANNELS);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      inv_ok[1] &= 32'(slot_q[c]) < NUM_CHANNELS;
    end
    for (int s = 0; s < SCHED_SLOTS; s++) begin
      if (s >= NUM_CHANNELS) begin
        inv_ok[1] &= !u_dut.valid_q[s];
      end else if (u_dut.valid_q[s] && !u_dut.pending_q[s]) begin
        record = u_dut.u_table.mem_q[s];
        inv_ok[1] &= consistent(record.deadline, record.start);
      end
    end

    // Record pipeline
    if (u_dut.write_q.valid) begin
      inv_ok[2] &= consistent(u_dut.write_deadline_q, u_dut.write_q.start);
    end

    // Read and issue
    if (u_dut.read_q) begin
      inv_ok[3] &= consistent(u_dut.table_rdata.deadline, u_dut.table_rdata.start);
    end
    if (u_dut.job_valid_q) begin
      inv_ok[4] &= consistent(u_dut.job_data_q.deadline, u_dut.job_data_q.start);
    end
  end

  always_comb begin
    if (rst_ni && !first_q) begin
      assert (inv_ok[0]);
      assert (inv_ok[1]);
      assert (inv_ok[2]);
      assert (inv_ok[3]);
      assert (inv_ok[4]);
    end
  end

endmodule
