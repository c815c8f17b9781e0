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
  localparam int unsigned R = RELEASE_W;
  localparam int unsigned K = KEY_DEADLINE_W;

  // ---------------------------------------------------------------------------
  // Slot flags and narrow copies
  // ---------------------------------------------------------------------------
  logic [S-1:0]                 valid_q;
  logic [S-1:0]                 run_q;
  logic [S-1:0]                 busy_q;
  logic [S-1:0]                 resuming_q;
  logic [S-1:0]                 released_q;
  logic [S-1:0]                 pending_q;
  logic [S-1:0]                 far_q;
  logic [S-1:0]                 expired_q;
  logic [S-1:0]                 stale_q;
  logic [S-1:0]                 epoch_start_q;
  logic [S-1:0]                 parity_q;
  logic [S-1:0][         1:0]   present_q;
  logic [S-1:0]                 part_q;
  logic [S-1:0][  CHAN_W-1:0]   chan_q;
  logic [S-1:0][  BAND_W-1:0]   band_q;
  logic [S-1:0][       R-1:0]   word_low_q;
  logic [S-1:0][       K-1:0]   deadline_q;

  // ---------------------------------------------------------------------------
  // Input registers
  // ---------------------------------------------------------------------------
  sn_sched_ctl_t    ctl_q;
  sn_sched_update_t update_q;
  sn_sched_wb_t     wb_q;
  logic             ctl_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_q    <= '0;
      update_q <= '0;
      wb_q     <= '0;
    end else begin
      ctl_q    <= ctl_i;
      update_q <= update_i;
      wb_q     <= wb_i;
    end
  end

  assign ctl_hit = ctl_q.valid && (32'(ctl_q.lane) == LANE);

  // ---------------------------------------------------------------------------
  // Band tick base and write word
  // ---------------------------------------------------------------------------
  logic [NUM_BANDS-1:0][SIDX_W-1:0] widx_q;
  logic [NUM_BANDS-1:0][SIDX_W-1:0] widx_last_q;
  logic [   TICK_W-1:0]             tick_q;
  logic [NUM_BANDS-1:0][TICK_W-1:0] base_q;
  logic [NUM_BANDS-1:0][WORD_INDEX_W-1:0] word_q;

  for (genvar b = 0; b < NUM_BANDS; b++) begin : g_band
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        widx_q[b]         <= '0;
        widx_last_q[b]    <= '0;
        base_q[b]         <= '0;
        word_q[b]         <= '0;
      end else begin
        widx_q[b]         <= ring_widx_i[b];
        widx_last_q[b]    <= widx_q[b];
        word_q[b]         <= widx_q[b][SIDX_W-1:WORD_SHIFT];
        if (widx_q[b] != widx_last_q[b]) begin
          base_q[b] <= tick_q - (TICK_W'(widx_q[b]) << rate_shift(BAND_IDX_W'(b)));
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_q <= '0;
    end else begin
      tick_q <= tick_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Candidates and comparator tree
  // ---------------------------------------------------------------------------
  logic          [S-1:0]      candidate;
  sn_sched_key_t [S-1:0]      key;
  logic                       tree_valid;
  logic          [SLOT_W-1:0] tree_slot;
  sn_sched_key_t              tree_key;

  for (genvar s = 0; s < S; s++) begin : g_candidate
    assign candidate[s] = valid_q[s] && run_q[s] && released_q[s] && !pending_q[s] &&
        !busy_q[s] && !(epoch_start_q[s] && !present_q[s][parity_q[s]]);
    assign key[s].resuming = resuming_q[s];
    assign key[s].rank = stale_q[s] ? RANK_STALE : expired_q[s] ? RANK_LATE : RANK_ON_TIME;
    assign key[s].deadline = deadline_q[s];
    assign key[s].chan = chan_q[s];
  end

  sn_sched_tree #(
      .LEAVES(S)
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
  // Record table
  // ---------------------------------------------------------------------------
  logic                table_req;
  logic                table_we;
  logic   [SLOT_W-1:0] table_addr;
  sn_sched_record_t    table_wdata;
  sn_sched_record_t    table_rdata;

  sn_ram_sp #(
      .WORDS(S),
      .WIDTH($bits(sn_sched_record_t))
  ) u_table (
      .clk_i  (clk_i),
      .req_i  (table_req),
      .we_i   (table_we),
      .addr_i (table_addr),
      .wdata_i(table_wdata),
      .wmask_i('1),
      .rdata_o(table_rdata)
  );

  // ---------------------------------------------------------------------------
  // Winner read and decision
  // ---------------------------------------------------------------------------
  logic                read_ok;
  logic                read_q;
  logic   [SLOT_W-1:0] read_slot_q;
  logic   [CHAN_W-1:0] read_chan_q;
  logic                decide;
  sn_job_t             job_q;
  sn_job_t             job_d;
  logic                write_now;

  assign read_ok = tree_valid && candidate[tree_slot] && (key[tree_slot] == tree_key) &&
      !write_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q      <= 1'b0;
      read_slot_q <= '0;
      read_chan_q <= '0;
    end else begin
      read_q      <= read_ok;
      read_slot_q <= tree_slot;
      read_chan_q <= tree_key.chan;
    end
  end

  assign decide = read_q && candidate[read_slot_q] && chan_run_i[read_chan_q[CHAN_IDX_W-1:0]] &&
      lane_ready_i && ctx_ready_i && !job_q.valid;

  always_comb begin
    job_d = '0;
    if (decide) begin
      job_d.valid       = 1'b1;
      job_d.chan        = read_chan_q;
      job_d.gen         = chan_gen_i[read_chan_q[CHAN_IDX_W-1:0]];
      job_d.part        = sn_part_e'(part_q[read_slot_q]);
      job_d.band        = band_q[read_slot_q];
      job_d.start       = table_rdata.start;
      job_d.deadline    = table_rdata.deadline;
      job_d.epoch_start = epoch_start_q[read_slot_q];
      job_d.epoch       = table_rdata.epoch;
    end
  end

  assign claim_o.valid = decide;
  assign claim_o.chan  = read_chan_q;

  // ---------------------------------------------------------------------------
  // Write-back and update matches
  // ---------------------------------------------------------------------------
  logic [     S-1:0] wb_match;
  logic [     S-1:0] update_match;
  logic [SLOT_W-1:0] wb_slot;
  logic [     K-1:0] wb_deadline;
  logic              wb_expired;
  logic              wb_stale;
  logic [     K-1:0] wb_margin;
  logic              wb_late;
  logic              wb_take;
  logic              alloc_busy;
  logic [     S-1:0] present_parity_set;

  for (genvar s = 0; s < S; s++) begin : g_match
    assign wb_match[s]           = wb_q.valid && valid_q[s] && (chan_q[s] == wb_q.chan);
    assign update_match[s]       = update_q.valid && valid_q[s] && (chan_q[s] == update_q.chan);
    assign present_parity_set[s] = present_q[s][update_q.parity];
  end

  // One-hot select of the matched slot
  always_comb begin
    wb_slot     = '0;
    wb_deadline = '0;
    wb_expired  = 1'b0;
    wb_stale    = 1'b0;
    for (int s = 0; s < S; s++) begin
      wb_slot |= wb_match[s] ? SLOT_W'(s) : '0;
      wb_deadline |= wb_match[s] ? deadline_q[s] : '0;
      wb_expired |= wb_match[s] && expired_q[s];
      wb_stale |= wb_match[s] && stale_q[s];
    end
  end

  // The header tick trails the current tick by the write-back beats, far less
  // than the 2^14 ticks after which a slot is stale.
  assign wb_margin = wb_q.tick[K-1:0] - wb_deadline;
  assign wb_late   = (|wb_match) && !wb_q.dropped &&
      (wb_stale || (wb_expired && !wb_margin[K-1] && (wb_margin != '0)));
  assign wb_take   = (|wb_match) && !wb_q.dropped;

  assign alloc_busy = busy_i[ctl_q.chan[CHAN_IDX_W-1:0]] &&
      !(wb_i.valid && (wb_i.chan == ctl_q.chan));

  // ---------------------------------------------------------------------------
  // Deadline pipeline
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                valid;
    logic                from_start;
    logic [SLOT_W-1:0]   slot;
    logic [BAND_W-1:0]   band;
    logic [SIDX_W-1:0]   start;
    logic                epoch_start;
    logic [EPOCH_W-1:0]  epoch;
  } sn_sched_entry_t;

  sn_sched_entry_t                 park_q;
  sn_sched_entry_t                 park_d;
  sn_sched_entry_t                 ctl_entry;
  sn_sched_entry_t                 wb_entry;
  sn_sched_entry_t                 sum_q;
  sn_sched_entry_t                 sum_d;
  sn_sched_entry_t                 write_q;
  logic            [  TICK_W-1:0]  write_deadline_q;
  logic                            start_now;
  logic            [  TICK_W-1:0]  sum_deadline;
  logic                            write_expired;
  logic                            write_stale;
  logic            [WORD_INDEX_W-1:0] write_word;
  logic            [WORD_INDEX_W-1:0] write_distance;
  logic                            write_released;
  logic                            write_far;

  assign start_now = ctl_hit && (ctl_q.op == SCHED_OP_START);

  always_comb begin
    ctl_entry             = '0;
    ctl_entry.valid       = 1'b1;
    ctl_entry.from_start  = 1'b1;
    ctl_entry.slot        = ctl_q.slot;
    ctl_entry.band        = ctl_q.band;
    ctl_entry.start       = ctl_q.start;
    ctl_entry.epoch_start = 1'b1;
    ctl_entry.epoch       = '0;

    wb_entry              = '0;
    wb_entry.valid        = 1'b1;
    wb_entry.slot         = wb_slot;
    wb_entry.band         = band_q[wb_slot];
    wb_entry.start        = wb_q.next_start;
    wb_entry.epoch_start  = wb_q.next_epoch_start;
    wb_entry.epoch        = wb_q.next_epoch;
  end

  // A START that meets a write-back waits one cycle, because write-backs of one
  // store are at least six cycles apart.
  always_comb begin
    sum_d  = '0;
    park_d = park_q;
    if (wb_take) begin
      sum_d = wb_entry;
      if (start_now) begin
        park_d = ctl_entry;
      end
    end else if (park_q.valid) begin
      sum_d  = park_q;
      park_d = '0;
    end else if (start_now) begin
      sum_d = ctl_entry;
    end
  end

  assign sum_deadline = base_q[sum_q.band[BAND_IDX_W-1:0]] +
      ((TICK_W'(sum_q.start) + TICK_W'(2 * JOB_MAX_SAMPLES)) <<
       rate_shift(sum_q.band[BAND_IDX_W-1:0]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_q  <= '0;
      sum_q   <= '0;
      write_q <= '0;
    end else begin
      park_q  <= park_d;
      sum_q   <= sum_d;
      write_q <= sum_q;
    end
  end

  always_ff @(posedge clk_i) begin
    write_deadline_q <= sum_deadline;
  end

  // Key, flags and release state of the written slot
  assign write_now        = write_q.valid;
  assign write_expired    = (write_deadline_q <= tick_i);
  assign write_stale      = (write_deadline_q + TICK_W'(STALE_TICKS) <= tick_i);
  assign write_word       = release_word(write_q.start);
  assign write_distance   = write_word - word_q[write_q.band[BAND_IDX_W-1:0]];
  assign write_released   = write_distance[WORD_INDEX_W-1] || (write_distance == '0);
  assign write_far        = !write_released && (write_distance >= WORD_INDEX_W'(FAR_WORDS));

  assign table_wdata.start    = write_q.start;
  assign table_wdata.epoch    = write_q.epoch;
  assign table_wdata.deadline = write_deadline_q;

  // ---------------------------------------------------------------------------
  // Far start check
  // ---------------------------------------------------------------------------
  // A job released more than 2^8 ring words ahead is beyond the narrow release
  // compare. Such slots are checked one at a time against the full start
  // in the record table, in cycles in which the table is otherwise idle.
  logic [SLOT_W-1:0] scan_ptr_q;
  logic              scan_read;
  logic              scan_q;
  logic              scan_check_q;
  logic [SLOT_W-1:0] scan_slot_q;
  logic [SLOT_W-1:0] scan_check_slot_q;
  logic [SIDX_W-1:0] scan_start_q;
  logic [WORD_INDEX_W-1:0] scan_distance;
  logic              scan_near;

  assign scan_read = !write_now && !read_ok && far_q[scan_ptr_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_ptr_q        <= '0;
      scan_q            <= 1'b0;
      scan_check_q      <= 1'b0;
      scan_slot_q       <= '0;
      scan_check_slot_q <= '0;
    end else begin
      if (!write_now && !read_ok) begin
        scan_ptr_q <= scan_ptr_q + 1'b1;
      end
      scan_q            <= scan_read;
      scan_slot_q       <= scan_ptr_q;
      scan_check_q      <= scan_q && !write_now;
      scan_check_slot_q <= scan_slot_q;
    end
  end

  always_ff @(posedge clk_i) begin
    scan_start_q <= table_rdata.start;
  end

  assign scan_distance = release_word(scan_start_q) - word_q[band_q[scan_check_slot_q][BAND_IDX_W-1:0]];
  assign scan_near = scan_check_q && !write_now && far_q[scan_check_slot_q] &&
      (scan_distance[WORD_INDEX_W-1] || (scan_distance < WORD_INDEX_W'(FAR_WORDS)));

  // ---------------------------------------------------------------------------
  // Table port
  // ---------------------------------------------------------------------------
  always_comb begin
    table_req  = write_now || read_ok || scan_read;
    table_we   = write_now;
    table_addr = write_now ? write_q.slot : read_ok ? tree_slot : scan_ptr_q;
  end

  // ---------------------------------------------------------------------------
  // Slot next state
  // ---------------------------------------------------------------------------
  // Changes apply in this order, so a store control change wins over a
  // write-back or update of the same slot in the same cycle.
  logic [     S-1:0] tick_at_deadline;
  logic [     S-1:0] tick_at_stale;
  logic [     S-1:0] window_released;

  for (genvar s = 0; s < S; s++) begin : g_slot
    logic [K-3:0] low_equal;
    logic [  R-1:0] window;

    assign low_equal = {tick_i[K-3:0] ^ deadline_q[s][K-3:0]};
    assign tick_at_deadline[s] = (low_equal == '0) && (tick_i[K-1:K-2] == deadline_q[s][K-1:K-2]);
    assign tick_at_stale[s] = (low_equal == '0) &&
        (tick_i[K-1:K-2] == deadline_q[s][K-1:K-2] + 2'd1);
    assign window = word_q[band_q[s][BAND_IDX_W-1:0]][R-1:0] - word_low_q[s];
    assign window_released[s] = !far_q[s] && !window[R-1];

    logic ctl_sel;
    logic write_sel;
    logic issue_sel;

    assign ctl_sel   = ctl_hit && (ctl_q.slot == SLOT_W'(s));
    assign write_sel = write_now && (write_q.slot == SLOT_W'(s));
    assign issue_sel = decide && (read_slot_q == SLOT_W'(s));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[s]       <= 1'b0;
        run_q[s]         <= 1'b0;
        busy_q[s]        <= 1'b0;
        resuming_q[s]    <= 1'b0;
        released_q[s]    <= 1'b0;
        pending_q[s]     <= 1'b0;
        far_q[s]         <= 1'b0;
        expired_q[s]     <= 1'b0;
        stale_q[s]       <= 1'b0;
        epoch_start_q[s] <= 1'b0;
        parity_q[s]      <= 1'b0;
        present_q[s]     <= '0;
        part_q[s]        <= 1'b0;
        chan_q[s]        <= '0;
        band_q[s]        <= '0;
      end else begin
        // Deadline tracking of a released job
        if (released_q[s]) begin
          expired_q[s] <= expired_q[s] || tick_at_deadline[s];
          stale_q[s]   <= stale_q[s] || (expired_q[s] && tick_at_stale[s]);
        end
        released_q[s] <= valid_q[s] && !pending_q[s] && (released_q[s] || window_released[s]);

        // Far start resolved
        if (scan_near && (scan_check_slot_q == SLOT_W'(s))) begin
          far_q[s] <= 1'b0;
        end

        // Issue
        if (issue_sel) begin
          busy_q[s] <= 1'b1;
          if (epoch_start_q[s]) begin
            present_q[s][parity_q[s]] <= 1'b0;
          end
        end

        // Update entry written
        if (update_match[s]) begin
          present_q[s][update_q.parity] <= 1'b1;
          if (run_q[s] && released_q[s] && !pending_q[s] && epoch_start_q[s] && !busy_q[s] &&
              (parity_q[s] == update_q.parity) && !present_q[s][update_q.parity] &&
              expired_q[s]) begin
            resuming_q[s] <= 1'b1;
          end
        end

        // Write-back done
        if (wb_match[s]) begin
          busy_q[s] <= 1'b0;
          if (!wb_q.dropped) begin
            pending_q[s]  <= 1'b1;
            released_q[s] <= 1'b0;
            if (wb_q.stopped || wb_q.overrun) begin
              run_q[s] <= 1'b0;
            end
          end
        end

        // Record written
        if (write_sel) begin
          pending_q[s]     <= 1'b0;
          released_q[s]    <= valid_q[s] && write_released;
          far_q[s]         <= write_far;
          expired_q[s]     <= write_expired;
          stale_q[s]       <= write_stale;
          epoch_start_q[s] <= write_q.epoch_start;
          parity_q[s]      <= write_q.epoch[0];
          if (!write_q.from_start && !write_released) begin
            resuming_q[s] <= 1'b0;
          end
        end

        // Partition soft reset
        if (part_stop_i[part_q[s]]) begin
          run_q[s] <= 1'b0;
        end

        // Store control
        if (ctl_sel) begin
          case (ctl_q.op)
            SCHED_OP_ALLOC: begin
              valid_q[s]    <= 1'b1;
              run_q[s]      <= 1'b0;
              busy_q[s]     <= alloc_busy;
              resuming_q[s] <= 1'b0;
              released_q[s] <= 1'b0;
              pending_q[s]  <= 1'b1;
              far_q[s]      <= 1'b0;
              present_q[s]  <= '0;
              part_q[s]     <= ctl_q.part;
              chan_q[s]     <= ctl_q.chan;
              band_q[s]     <= ctl_q.band;
            end
            SCHED_OP_START: begin
              run_q[s]      <= 1'b1;
              resuming_q[s] <= 1'b0;
              released_q[s] <= 1'b0;
              pending_q[s]  <= 1'b1;
              present_q[s]  <= 2'b11;
            end
            SCHED_OP_STOP: begin
              run_q[s] <= 1'b0;
            end
            SCHED_OP_FREE: begin
              valid_q[s]    <= 1'b0;
              run_q[s]      <= 1'b0;
              busy_q[s]     <= 1'b0;
              resuming_q[s] <= 1'b0;
              released_q[s] <= 1'b0;
              far_q[s]      <= 1'b0;
            end
          endcase
        end
      end
    end

    // Narrow copies are loaded before the slot is released
    always_ff @(posedge clk_i) begin
      if (write_sel) begin
        word_low_q[s]    <= write_word[R-1:0];
        deadline_q[s] <= write_deadline_q[K-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q  <= '0;
      miss_o <= '0;
    end else begin
      job_q        <= job_d;
      miss_o.valid <= wb_late;
      miss_o.chan  <= wb_q.chan;
    end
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
  `SN_ASSERT(AllocFreeSlot, ctl_hit && (ctl_q.op == SCHED_OP_ALLOC) |-> !valid_q[ctl_q.slot])
  `SN_ASSERT(
      ControlOwnSlot,
      ctl_hit && (ctl_q.op != SCHED_OP_ALLOC) |-> valid_q[ctl_q.slot] && (chan_q[ctl_q.slot] == ctl_q.chan))
  `SN_ASSERT(StartOnlyIdle, ctl_hit && (ctl_q.op == SCHED_OP_START) |-> !busy_q[ctl_q.slot])
  `SN_ASSERT(IssueOnlyPresent,
             decide && epoch_start_q[read_slot_q] |-> present_q[read_slot_q][parity_q[read_slot_q]])
  `SN_ASSERT(UpdateNotOverwritten, !(|(update_match & run_q & present_parity_set)))
  `SN_ASSERT(OneParkedStart, start_now |-> !park_q.valid)
  `SN_ASSERT(TickSteps, (tick_i != '0) |-> (tick_i == $past(tick_i) + TICK_W'(1)))
  `SN_ASSERT(WriteBackRecent, wb_take |-> (tick_i - wb_q.tick) < TICK_W'(STALE_TICKS))
  `SN_ASSERT(IssueWithRecord, decide |-> !pending_q[read_slot_q])
  `SN_COVER(ResumingIssued, decide && resuming_q[read_slot_q])
  `SN_COVER(LateIssued, decide && expired_q[read_slot_q] && !stale_q[read_slot_q])
  `SN_COVER(StaleIssued, decide && stale_q[read_slot_q])
  `SN_COVER(FarStartResolved, scan_near)
  `SN_COVER(StartParked, start_now && wb_take)
  `SN_COVER(MissReported, miss_o.valid)

endmodule
