// =============================================================================
// sn_sched.sv : per-lane earliest-deadline-first job scheduler
// =============================================================================
`include "sn_assert.svh"

module sn_sched
  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_sched_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic             [      TICK_W-1:0]             tick_i,
    input  logic             [   NUM_BANDS-1:0][SIDX_W-1:0] ring_widx_i,
    input  sn_sched_ctl_t                                   ctl_i,
    input  sn_sched_update_t                                update_i,
    input  sn_sched_wb_t                                    wb_i,
    input  logic             [             1:0]             part_stop_i,
    input  logic             [NUM_CHANNELS-1:0]             busy_i,
    input  logic             [NUM_CHANNELS-1:0][ GEN_W-1:0] chan_gen_i,
    input  logic             [NUM_CHANNELS-1:0]             chan_run_i,
    input  logic                                            lane_ready_i,
    input  logic                                            ctx_ready_i,
    output sn_job_t                                         job_o,
    output sn_sched_claim_t                                 claim_o,
    output sn_sched_miss_t                                  miss_o
);

  localparam int unsigned S = SCHED_SLOTS;

  // ---------------------------------------------------------------------------
  // Slot table
  // ---------------------------------------------------------------------------
  logic [        S-1:0]              valid_q;
  logic [        S-1:0]              valid_d;
  logic [        S-1:0]              run_q;
  logic [        S-1:0]              run_d;
  logic [        S-1:0]              busy_q;
  logic [        S-1:0]              busy_d;
  logic [        S-1:0]              resuming_q;
  logic [        S-1:0]              resuming_d;
  logic [        S-1:0]              released_q;
  logic [        S-1:0]              released_d;
  logic [        S-1:0]              epoch_start_q;
  logic [        S-1:0]              epoch_start_d;
  logic [        S-1:0][        1:0] present_q;
  logic [        S-1:0][        1:0] present_d;
  logic [        S-1:0]              part_q;
  logic [        S-1:0]              part_d;
  logic [        S-1:0][ CHAN_W-1:0] chan_q;
  logic [        S-1:0][ CHAN_W-1:0] chan_d;
  logic [        S-1:0][ BAND_W-1:0] band_q;
  logic [        S-1:0][ BAND_W-1:0] band_d;
  logic [        S-1:0][ SIDX_W-1:0] start_q;
  logic [        S-1:0][ SIDX_W-1:0] start_d;
  logic [        S-1:0][EPOCH_W-1:0] epoch_q;
  logic [        S-1:0][EPOCH_W-1:0] epoch_d;
  logic [        S-1:0][ TICK_W-1:0] deadline_q;
  logic [        S-1:0][ TICK_W-1:0] deadline_d;
  logic [        S-1:0]              start_written;

  // ---------------------------------------------------------------------------
  // Band tick base and release threshold
  // ---------------------------------------------------------------------------
  logic [NUM_BANDS-1:0][ SIDX_W-1:0] widx_q;
  logic [NUM_BANDS-1:0][ TICK_W-1:0] base_q;
  logic [NUM_BANDS-1:0][ SIDX_W-1:0] threshold;
  logic [NUM_BANDS-1:0]              threshold_ok;

  for (genvar b = 0; b < NUM_BANDS; b++) begin : g_band
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        widx_q[b] <= '0;
        base_q[b] <= '0;
      end else begin
        widx_q[b] <= ring_widx_i[b];
        if (ring_widx_i[b] != widx_q[b]) begin
          base_q[b] <= tick_i - (TICK_W'(ring_widx_i[b]) << rate_shift(BAND_IDX_W'(b)));
        end
      end
    end

    assign threshold[b]    = ring_widx_i[b] - SIDX_W'(RELEASE_SAMPLES);
    assign threshold_ok[b] = ring_widx_i[b] >= SIDX_W'(RELEASE_SAMPLES);
  end

  function automatic logic [TICK_W-1:0] deadline_of(input logic [NUM_BANDS-1:0][TICK_W-1:0] base,
                                                    input int unsigned band,
                                                    input logic [SIDX_W-1:0] start);
    return base[band] +
        ((TICK_W'(start) + TICK_W'(DEADLINE_SAMPLES)) << rate_shift(BAND_IDX_W'(band)));
  endfunction

  // ---------------------------------------------------------------------------
  // Candidates and comparator tree
  // ---------------------------------------------------------------------------
  logic [          S-1:0]                  candidate;
  logic [          S-1:0][SCHED_KEY_W-1:0] key;
  logic                                    tree_valid;
  logic [     SLOT_W-1:0]                  tree_slot;
  logic [SCHED_KEY_W-1:0]                  tree_key;

  for (genvar s = 0; s < S; s++) begin : g_candidate
    assign candidate[s] = valid_q[s] && run_q[s] && released_q[s] && !busy_q[s] &&
        !(epoch_start_q[s] && !present_q[s][epoch_q[s][0]]);
    assign key[s] = {resuming_q[s], deadline_q[s], chan_q[s]};
  end

  sn_sched_tree #(
      .LEAVES(S),
      .KEY_W (SCHED_KEY_W)
  ) u_tree (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(candidate),
      .key_i  (key),
      .valid_o(tree_valid),
      .index_o(tree_slot),
      .key_o  (tree_key)
  );

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------
  sn_job_t              job_q;
  sn_job_t              job_d;
  logic    [CHAN_W-1:0] win_chan;
  logic                 decide;

  assign win_chan = tree_key[CHAN_W-1:0];
  assign decide   = tree_valid && candidate[tree_slot] && (key[tree_slot] == tree_key) &&
      chan_run_i[win_chan[CHAN_IDX_W-1:0]] && lane_ready_i && ctx_ready_i && !job_q.valid;

  always_comb begin
    job_d = '0;
    if (decide) begin
      job_d.valid       = 1'b1;
      job_d.chan        = win_chan;
      job_d.gen         = chan_gen_i[win_chan[CHAN_IDX_W-1:0]];
      job_d.part        = sn_part_e'(part_q[tree_slot]);
      job_d.band        = band_q[tree_slot];
      job_d.start       = start_q[tree_slot];
      job_d.deadline    = deadline_q[tree_slot];
      job_d.epoch_start = epoch_start_q[tree_slot];
      job_d.epoch       = epoch_q[tree_slot];
    end
  end

  assign claim_o.valid = decide;
  assign claim_o.chan  = win_chan;

  // ---------------------------------------------------------------------------
  // Write-back and update matches
  // ---------------------------------------------------------------------------
  logic [        S-1:0]             wb_match;
  logic [        S-1:0]             update_match;
  logic [   BAND_W-1:0]             wb_band;
  logic [   TICK_W-1:0]             wb_deadline;
  logic [   TICK_W-1:0]             update_deadline;
  logic [NUM_BANDS-1:0][TICK_W-1:0] wb_next_deadline;
  logic                             wb_caught_up;
  logic                             wb_late;
  logic                             update_late;
  logic                             ctl_hit;
  logic [   TICK_W-1:0]             ctl_deadline;
  logic                             alloc_busy;

  logic [        S-1:0]             present_parity_set;

  for (genvar s = 0; s < S; s++) begin : g_match
    assign wb_match[s]           = wb_i.valid && valid_q[s] && (chan_q[s] == wb_i.chan);
    assign update_match[s]       = update_i.valid && valid_q[s] && (chan_q[s] == update_i.chan);
    assign present_parity_set[s] = present_q[s][update_i.parity];
  end

  // One-hot selects of the matched slot
  always_comb begin
    wb_band         = '0;
    wb_deadline     = '0;
    update_deadline = '0;
    for (int s = 0; s < S; s++) begin
      wb_band |= wb_match[s] ? band_q[s] : '0;
      wb_deadline |= wb_match[s] ? deadline_q[s] : '0;
      update_deadline |= update_match[s] ? deadline_q[s] : '0;
    end
  end

  for (genvar b = 0; b < NUM_BANDS; b++) begin : g_wb_deadline
    assign wb_next_deadline[b] = deadline_of(base_q, b, wb_i.next_start);
  end

  assign wb_caught_up = !(threshold_ok[wb_band[BAND_IDX_W-1:0]] &&
                          (wb_i.next_start <= threshold[wb_band[BAND_IDX_W-1:0]]));
  assign wb_late = (|wb_match) && !wb_i.dropped && (wb_i.tick > wb_deadline);
  assign update_late = tick_i > update_deadline;

  assign ctl_hit = ctl_i.valid && (32'(ctl_i.lane) == LANE);
  assign ctl_deadline = deadline_of(base_q, 32'(ctl_i.band), ctl_i.start);
  assign alloc_busy   = busy_i[ctl_i.chan[CHAN_IDX_W-1:0]] &&
      !(wb_i.valid && (wb_i.chan == ctl_i.chan));

  // ---------------------------------------------------------------------------
  // Slot next state
  // ---------------------------------------------------------------------------
  // Changes apply in this order, so a store control change wins over a
  // write-back or update of the same slot in the same cycle.
  always_comb begin
    valid_d       = valid_q;
    run_d         = run_q;
    busy_d        = busy_q;
    resuming_d    = resuming_q;
    epoch_start_d = epoch_start_q;
    present_d     = present_q;
    part_d        = part_q;
    chan_d        = chan_q;
    band_d        = band_q;
    start_d       = start_q;
    epoch_d       = epoch_q;
    deadline_d    = deadline_q;
    start_written = '0;

    // Issue
    if (decide) begin
      busy_d[tree_slot] = 1'b1;
      if (epoch_start_q[tree_slot]) begin
        present_d[tree_slot][epoch_q[tree_slot][0]] = 1'b0;
      end
    end

    for (int s = 0; s < S; s++) begin
      // Update entry written
      if (update_match[s]) begin
        present_d[s][update_i.parity] = 1'b1;
        if (run_q[s] && released_q[s] && epoch_start_q[s] && !busy_q[s] &&
            (epoch_q[s][0] == update_i.parity) && !present_q[s][update_i.parity] &&
            update_late) begin
          resuming_d[s] = 1'b1;
        end
      end

      // Write-back done
      if (wb_match[s]) begin
        busy_d[s] = 1'b0;
        if (!wb_i.dropped) begin
          start_written[s] = 1'b1;
          start_d[s]       = wb_i.next_start;
          epoch_start_d[s] = wb_i.next_epoch_start;
          epoch_d[s]       = wb_i.next_epoch;
          deadline_d[s]    = wb_next_deadline[wb_band[BAND_IDX_W-1:0]];
          if (wb_i.stopped || wb_i.overrun) begin
            run_d[s] = 1'b0;
          end
          if (wb_caught_up) begin
            resuming_d[s] = 1'b0;
          end
        end
      end

      // Partition soft reset
      if (part_stop_i[part_q[s]]) begin
        run_d[s] = 1'b0;
      end
    end

    // Store control
    if (ctl_hit) begin
      case (ctl_i.op)
        SCHED_OP_ALLOC: begin
          valid_d[ctl_i.slot]       = 1'b1;
          run_d[ctl_i.slot]         = 1'b0;
          busy_d[ctl_i.slot]        = alloc_busy;
          resuming_d[ctl_i.slot]    = 1'b0;
          epoch_start_d[ctl_i.slot] = 1'b0;
          present_d[ctl_i.slot]     = '0;
          part_d[ctl_i.slot]        = ctl_i.part;
          chan_d[ctl_i.slot]        = ctl_i.chan;
          band_d[ctl_i.slot]        = ctl_i.band;
        end
        SCHED_OP_START: begin
          run_d[ctl_i.slot]         = 1'b1;
          resuming_d[ctl_i.slot]    = 1'b0;
          epoch_start_d[ctl_i.slot] = 1'b1;
          present_d[ctl_i.slot]     = 2'b11;
          start_d[ctl_i.slot]       = ctl_i.start;
          epoch_d[ctl_i.slot]       = '0;
          deadline_d[ctl_i.slot]    = ctl_deadline;
          start_written[ctl_i.slot] = 1'b1;
        end
        SCHED_OP_STOP: begin
          run_d[ctl_i.slot] = 1'b0;
        end
        SCHED_OP_FREE: begin
          valid_d[ctl_i.slot]    = 1'b0;
          run_d[ctl_i.slot]      = 1'b0;
          busy_d[ctl_i.slot]     = 1'b0;
          resuming_d[ctl_i.slot] = 1'b0;
        end
      endcase
    end
  end

  // Release against the band's write index
  always_comb begin
    for (int s = 0; s < S; s++) begin
      released_d[s] = valid_q[s] && !start_written[s] &&
          threshold_ok[band_q[s][BAND_IDX_W-1:0]] &&
          (start_q[s] <= threshold[band_q[s][BAND_IDX_W-1:0]]);
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= '0;
      run_q         <= '0;
      busy_q        <= '0;
      resuming_q    <= '0;
      released_q    <= '0;
      epoch_start_q <= '0;
      present_q     <= '0;
      part_q        <= '0;
      chan_q        <= '0;
      band_q        <= '0;
      job_q         <= '0;
      miss_o        <= '0;
    end else begin
      valid_q       <= valid_d;
      run_q         <= run_d;
      busy_q        <= busy_d;
      resuming_q    <= resuming_d;
      released_q    <= released_d;
      epoch_start_q <= epoch_start_d;
      present_q     <= present_d;
      part_q        <= part_d;
      chan_q        <= chan_d;
      band_q        <= band_d;
      job_q         <= job_d;
      miss_o.valid  <= wb_late;
      miss_o.chan   <= wb_i.chan;
    end
  end

  // Start sample, epoch and deadline are loaded before the slot runs
  always_ff @(posedge clk_i) begin
    start_q    <= start_d;
    epoch_q    <= epoch_d;
    deadline_q <= deadline_d;
  end

  assign job_o = job_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT(JobOnlyWhenReady, job_o.valid |-> lane_ready_i && ctx_ready_i)
  `SN_ASSERT(JobOneCycle, job_o.valid |=> !job_o.valid)
  `SN_ASSERT_KNOWN(JobValidKnown, job_o.valid)
  `SN_ASSERT_KNOWN(JobKnown, job_o.valid ? job_o : '0)
  `SN_ASSERT_ONEHOT0(OneWriteBackSlot, wb_match)
  `SN_ASSERT_ONEHOT0(OneUpdateSlot, update_match)
  `SN_ASSERT(ClaimNeverBusy, claim_o.valid |-> !busy_i[claim_o.chan[CHAN_IDX_W-1:0]])
  `SN_ASSERT(AllocFreeSlot, ctl_hit && (ctl_i.op == SCHED_OP_ALLOC) |-> !valid_q[ctl_i.slot])
  `SN_ASSERT(
      ControlOwnSlot,
      ctl_hit && (ctl_i.op != SCHED_OP_ALLOC) |-> valid_q[ctl_i.slot] && (chan_q[ctl_i.slot] == ctl_i.chan))
  `SN_ASSERT(StartOnlyIdle, ctl_hit && (ctl_i.op == SCHED_OP_START) |-> !busy_q[ctl_i.slot])
  `SN_ASSERT(IssueOnlyPresent,
             decide && epoch_start_q[tree_slot] |-> present_q[tree_slot][epoch_q[tree_slot][0]])
  `SN_ASSERT(UpdateNotOverwritten, !(|(update_match & run_q & present_parity_set)))
  `SN_COVER(ResumingIssued, decide && resuming_q[tree_slot])
  `SN_COVER(MissReported, miss_o.valid)

endmodule
