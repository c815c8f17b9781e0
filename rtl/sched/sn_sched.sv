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
  localparam int unsigned K = KEY_DEADLINE_W;

  // ---------------------------------------------------------------------------
  // Slot flags
  // ---------------------------------------------------------------------------
  logic [S-1:0]                 valid_q;
  logic [S-1:0]                 run_q;
  logic [S-1:0]                 busy_q;
  logic [S-1:0]                 resuming_q;
  logic [S-1:0]                 released_q;
  logic [S-1:0]                 pending_q;
  logic [S-1:0]                 late_q;
  logic [S-1:0]                 stale_q;
  logic [S-1:0]                 epoch_start_q;
  logic [S-1:0]                 parity_q;
  logic [S-1:0][         1:0]   present_q;
  logic [S-1:0]                 part_q;
  logic [S-1:0][  CHAN_W-1:0]   chan_q;
  logic [S-1:0][  BAND_W-1:0]   band_q;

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
  // Band tick base
  // ---------------------------------------------------------------------------
  // The write index moves one ring word at a time, so its word bit 0 toggles
  // on every change. The tick of that cycle is kept with the new word.
  logic [   TICK_W-1:0]                 tick_q;
  logic [   TICK_W-1:0]                 stale_tick_q;
  logic                                 stale_armed_q;
  logic [NUM_BANDS-1:0][WORD_INDEX_W-1:0] word_q;
  logic [NUM_BANDS-1:0][      TICK_W-1:0] step_tick_q;

  for (genvar b = 0; b < NUM_BANDS; b++) begin : g_band
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        word_q[b]      <= '0;
        step_tick_q[b] <= '0;
      end else begin
        word_q[b] <= ring_widx_i[b][SIDX_W-1:WORD_SHIFT];
        if (ring_widx_i[b][WORD_SHIFT] != word_q[b][0]) begin
          step_tick_q[b] <= tick_i;
        end
      end
    end
  end

  // The registered tick is t - 1. The stale tick, t - 1 - 2^14, is formed
  // from it one cycle later because the tick steps by one every cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_q        <= '0;
      stale_tick_q  <= '0;
      stale_armed_q <= 1'b0;
    end else begin
      tick_q        <= tick_i;
      stale_tick_q  <= tick_q - TICK_W'(STALE_TICKS - 1);
      stale_armed_q <= tick_q >= TICK_W'(STALE_TICKS - 1);
    end
  end

  // ---------------------------------------------------------------------------
  // Candidates and comparator tree
  // ---------------------------------------------------------------------------
  logic            [S-1:0]      candidate;
  logic                         tree_valid;
  logic            [SLOT_W-1:0] tree_slot;
  sn_sched_order_t              tree_order;
  logic                         key_write;
  logic            [SLOT_W-1:0] key_write_slot;
  sn_sched_order_t              key_write_order;
  logic                         read_ok;

  for (genvar s = 0; s < S; s++) begin : g_candidate
    assign candidate[s] = valid_q[s] && run_q[s] && released_q[s] && !pending_q[s] &&
        !busy_q[s] && !(epoch_start_q[s] && !present_q[s][parity_q[s]]);
  end

  sn_sched_tree u_tree (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_i      (key_write),
      .write_slot_i (key_write_slot),
      .write_order_i(key_write_order),
      .candidate_i  (candidate),
      .resuming_i   (resuming_q),
      .stale_i      (stale_q),
      .take_i       (read_ok),
      .valid_o      (tree_valid),
      .slot_o       (tree_slot),
      .order_o      (tree_order)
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
  logic                read_q;
  logic   [SLOT_W-1:0] read_slot_q;
  sn_sched_order_t     read_order_q;
  logic   [SLOT_W-1:0] issue_slot_q;
  logic                decide;
  logic                job_valid_q;
  sn_job_t             job_data_q;
  sn_job_t             job_d;
  logic                write_now;
  logic                miss_read;

  assign read_ok = tree_valid && candidate[tree_slot] && lane_ready_i && ctx_ready_i &&
      !job_valid_q && !read_q && !write_now && !miss_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q       <= 1'b0;
      read_slot_q  <= '0;
      read_order_q <= '0;
      issue_slot_q <= '0;
    end else begin
      read_q       <= read_ok;
      read_slot_q  <= tree_slot;
      read_order_q <= tree_order;
      issue_slot_q <= read_slot_q;
    end
  end

  // The record read back must still carry the key the tree ranked
  assign decide = read_q && candidate[read_slot_q] &&
      (table_rdata.deadline[K-1:0] == read_order_q.deadline) &&
      (table_rdata.chan == read_order_q.chan) &&
      chan_run_i[read_order_q.chan[CHAN_IDX_W-1:0]] && lane_ready_i && ctx_ready_i && !job_valid_q;

  always_comb begin
    job_d             = '0;
    job_d.valid       = decide;
    job_d.chan        = read_order_q.chan;
    job_d.gen         = chan_gen_i[read_order_q.chan[CHAN_IDX_W-1:0]];
    job_d.part        = sn_part_e'(part_q[read_slot_q]);
    job_d.band        = band_q[read_slot_q];
    job_d.start       = table_rdata.start;
    job_d.deadline    = table_rdata.deadline;
    job_d.epoch_start = epoch_start_q[read_slot_q];
    job_d.epoch       = table_rdata.epoch;
  end

  // The claim leaves with the job, and sn_sched_busy shows it at once
  assign claim_o.valid = job_valid_q;
  assign claim_o.chan  = job_data_q.chan;

  // ---------------------------------------------------------------------------
  // Write-back and update matches
  // ---------------------------------------------------------------------------
  logic [     S-1:0] wb_match;
  logic [     S-1:0] update_match;
  logic [SLOT_W-1:0] wb_slot;
  logic [BAND_W-1:0] wb_band;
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
    wb_slot = '0;
    wb_band = '0;
    for (int s = 0; s < S; s++) begin
      wb_slot |= wb_match[s] ? SLOT_W'(s) : '0;
      wb_band |= wb_match[s] ? band_q[s] : '0;
    end
  end

  assign wb_take = (|wb_match) && !wb_q.dropped;

  assign alloc_busy = busy_i[ctl_q.chan[CHAN_IDX_W-1:0]] &&
      !(wb_i.valid && (wb_i.chan == ctl_q.chan));

  // ---------------------------------------------------------------------------
  // Deadline miss
  // ---------------------------------------------------------------------------
  // The slot's record still holds the finished job until the write-back's own
  // record is written, and that write is at least two cycles later.
  logic                miss_pending_q;
  logic                miss_check_q;
  logic [SLOT_W-1:0]   miss_slot_q;
  logic [CHAN_W-1:0]   miss_chan_q;
  logic [TICK_W-1:0]   miss_tick_q;

  assign miss_read = (wb_take || miss_pending_q) && !write_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_pending_q <= 1'b0;
      miss_check_q   <= 1'b0;
      miss_slot_q    <= '0;
      miss_chan_q    <= '0;
      miss_tick_q    <= '0;
      miss_o         <= '0;
    end else begin
      miss_pending_q <= (wb_take || miss_pending_q) && !miss_read;
      if (wb_take) begin
        miss_slot_q    <= wb_slot;
        miss_chan_q    <= wb_q.chan;
        miss_tick_q    <= wb_q.tick;
      end
      miss_check_q <= miss_read;
      miss_o.valid <= miss_check_q && (table_rdata.deadline < miss_tick_q);
      miss_o.chan  <= miss_chan_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Record pipeline
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                valid;
    logic                from_start;
    logic [SLOT_W-1:0]   slot;
    logic [BAND_W-1:0]   band;
    logic [CHAN_W-1:0]   chan;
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
  logic            [BAND_IDX_W-1:0] sum_band;
  logic            [  TICK_W-1:0]  sum_span;
  logic            [  TICK_W-1:0]  sum_deadline;

  assign start_now = ctl_hit && (ctl_q.op == SCHED_OP_START);

  always_comb begin
    ctl_entry             = '0;
    ctl_entry.valid       = 1'b1;
    ctl_entry.from_start  = 1'b1;
    ctl_entry.slot        = ctl_q.slot;
    ctl_entry.band        = band_q[ctl_q.slot];
    ctl_entry.chan        = ctl_q.chan;
    ctl_entry.start       = ctl_q.start;
    ctl_entry.epoch_start = 1'b1;

    wb_entry.valid        = 1'b1;
    wb_entry.from_start   = 1'b0;
    wb_entry.slot         = wb_slot;
    wb_entry.band         = wb_band;
    wb_entry.chan         = wb_q.chan;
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

  // D = B(b) + R(b) (s + 4096), with B(b) the step tick less R(b) W(b)
  assign sum_band     = sum_q.band[BAND_IDX_W-1:0];
  assign sum_span     = TICK_W'(sum_q.start) + TICK_W'(2 * JOB_MAX_SAMPLES) -
      (TICK_W'(word_q[sum_band]) << WORD_SHIFT);
  assign sum_deadline = step_tick_q[sum_band] +
      ((BAND_RATE_DIV[sum_band] == 2) ? (sum_span << 1) : (sum_span << 2));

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

  assign write_now            = write_q.valid;
  assign table_wdata.start    = write_q.start;
  assign table_wdata.epoch    = write_q.epoch;
  assign table_wdata.deadline = write_deadline_q;
  assign table_wdata.chan     = write_q.chan;

  assign key_write                = write_now;
  assign key_write_slot           = write_q.slot;
  assign key_write_order.deadline = write_deadline_q[K-1:0];
  assign key_write_order.chan     = write_q.chan;

  // ---------------------------------------------------------------------------
  // Release scan
  // ---------------------------------------------------------------------------
  // Records are read one slot at a time in cycles the table is otherwise free
  // and no record write follows, so the evaluation below serves either a
  // record write or a scan read in any one cycle.
  logic [SLOT_W-1:0] scan_ptr_q;
  logic              scan_read;
  logic              scan_q;
  logic [SLOT_W-1:0] scan_slot_q;

  assign scan_read = !write_now && !miss_read && !read_ok && !sum_q.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_ptr_q  <= '0;
      scan_q      <= 1'b0;
      scan_slot_q <= '0;
    end else begin
      if (scan_read) begin
        scan_ptr_q <= scan_ptr_q + 1'b1;
      end
      scan_q      <= scan_read;
      scan_slot_q <= scan_ptr_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Release and deadline evaluation
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                valid;
    logic                write;
    logic                from_start;
    logic [SLOT_W-1:0]   slot;
    logic                released;
    logic                late;
    logic                stale;
    logic                epoch_start;
    logic                parity;
  } sn_sched_eval_t;

  sn_sched_eval_t              eval_q;
  sn_sched_eval_t              eval_d;
  logic                        eval_cancel;
  logic [       SLOT_W-1:0]    eval_slot;
  logic [       SIDX_W-1:0]    eval_start;
  logic [       TICK_W-1:0]    eval_deadline;
  logic [   BAND_IDX_W-1:0]    eval_band;
  logic [       SIDX_W-1:0]    eval_limit;
  logic [       SIDX_W-1:0]    eval_distance;

  assign eval_slot     = write_now ? write_q.slot : scan_slot_q;
  assign eval_start    = write_now ? write_q.start : table_rdata.start;
  assign eval_deadline = write_now ? write_deadline_q : table_rdata.deadline;
  assign eval_band     = write_now ? write_q.band[BAND_IDX_W-1:0] : band_q[scan_slot_q][BAND_IDX_W-1:0];

  // Released when W(b) >= s + 2048, late when t > D and stale when
  // t > D + 2^14. The record read arrives late in the cycle, so everything
  // that does not depend on it is formed first.
  assign eval_limit    = (SIDX_W'(word_q[eval_band]) << WORD_SHIFT) - SIDX_W'(JOB_MAX_SAMPLES);
  assign eval_distance = eval_limit - eval_start;

  // An ALLOC or START of the slot in this cycle starts a new record, so the
  // evaluation of the old one is dropped.
  assign eval_cancel = ctl_hit && (ctl_q.slot == eval_slot) &&
      ((ctl_q.op == SCHED_OP_ALLOC) || (ctl_q.op == SCHED_OP_START));

  always_comb begin
    eval_d             = '0;
    eval_d.valid       = (write_now || scan_q) && !eval_cancel;
    eval_d.write       = write_now;
    eval_d.from_start  = write_q.from_start;
    eval_d.slot        = eval_slot;
    eval_d.released    = !eval_distance[SIDX_W-1];
    eval_d.late        = tick_q >= eval_deadline;
    eval_d.stale       = stale_armed_q && (stale_tick_q >= eval_deadline);
    eval_d.epoch_start = write_q.epoch_start;
    eval_d.parity      = write_q.epoch[0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eval_q <= '0;
    end else begin
      eval_q <= eval_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Table port
  // ---------------------------------------------------------------------------
  always_comb begin
    table_req  = write_now || miss_read || read_ok || scan_read;
    table_we   = write_now;
    table_addr = write_now ? write_q.slot : (miss_read && !miss_pending_q) ? wb_slot :
        miss_read ? miss_slot_q : read_ok ? tree_slot : scan_ptr_q;
  end

  // ---------------------------------------------------------------------------
  // Slot next state
  // ---------------------------------------------------------------------------
  // Changes apply in this order, so a store control change wins over a
  // write-back or update of the same slot in the same cycle.
  for (genvar s = 0; s < S; s++) begin : g_slot
    logic ctl_sel;
    logic eval_sel;
    logic issue_sel;

    assign ctl_sel   = ctl_hit && (ctl_q.slot == SLOT_W'(s));
    assign eval_sel  = eval_q.valid && (eval_q.slot == SLOT_W'(s));
    assign issue_sel = job_valid_q && (issue_slot_q == SLOT_W'(s));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[s]       <= 1'b0;
        run_q[s]         <= 1'b0;
        busy_q[s]        <= 1'b0;
        resuming_q[s]    <= 1'b0;
        released_q[s]    <= 1'b0;
        pending_q[s]     <= 1'b0;
        late_q[s]        <= 1'b0;
        stale_q[s]       <= 1'b0;
        epoch_start_q[s] <= 1'b0;
        parity_q[s]      <= 1'b0;
        present_q[s]     <= '0;
        part_q[s]        <= 1'b0;
        chan_q[s]        <= '0;
        band_q[s]        <= '0;
      end else begin
        // Record written, or a scan of a settled record
        if (eval_sel) begin
          if (eval_q.write) begin
            pending_q[s]     <= 1'b0;
            released_q[s]    <= eval_q.released;
            late_q[s]        <= eval_q.late;
            stale_q[s]       <= eval_q.stale;
            epoch_start_q[s] <= eval_q.epoch_start;
            parity_q[s]      <= eval_q.parity;
            if (!eval_q.from_start && !eval_q.released) begin
              resuming_q[s] <= 1'b0;
            end
          end else if (!pending_q[s]) begin
            released_q[s] <= released_q[s] || eval_q.released;
            late_q[s]     <= late_q[s] || eval_q.late;
            stale_q[s]    <= stale_q[s] || eval_q.stale;
          end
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
              late_q[s]) begin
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
            end
          endcase
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q <= 1'b0;
    end else begin
      job_valid_q <= decide;
    end
  end

  always_ff @(posedge clk_i) begin
    job_data_q <= job_d;
  end

  always_comb begin
    job_o       = job_data_q;
    job_o.valid = job_valid_q;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT(JobOnlyWhenReady, job_o.valid |-> lane_ready_i && ctx_ready_i)
  `SN_ASSERT(JobOneCycle, job_o.valid |=> !job_o.valid)
  `SN_ASSERT_KNOWN(JobValidKnown, job_o.valid)
  `SN_ASSERT_KNOWN(JobKnown, job_o.valid ? job_o : '0)
  `SN_ASSERT_ONEHOT0(OneWriteBackSlot, wb_match)
  `SN_ASSERT_ONEHOT0(OneUpdateSlot, update_match)
  `SN_ASSERT(DecideNeverBusy, decide |-> !busy_i[read_order_q.chan[CHAN_IDX_W-1:0]])
  `SN_ASSERT(AllocFreeSlot, ctl_hit && (ctl_q.op == SCHED_OP_ALLOC) |-> !valid_q[ctl_q.slot])
  `SN_ASSERT(
      ControlOwnSlot,
      ctl_hit && (ctl_q.op != SCHED_OP_ALLOC) |-> valid_q[ctl_q.slot] && (chan_q[ctl_q.slot] == ctl_q.chan))
  `SN_ASSERT(StartOnlyIdle, ctl_hit && (ctl_q.op == SCHED_OP_START) |-> !busy_q[ctl_q.slot])
  `SN_ASSERT(IssueOnlyPresent,
             decide && epoch_start_q[read_slot_q] |-> present_q[read_slot_q][parity_q[read_slot_q]])
  `SN_ASSERT(UpdateNotOverwritten, !(|(update_match & run_q & present_parity_set)))
  `SN_ASSERT(OneParkedStart, start_now |-> !park_q.valid)
  `SN_ASSERT(StartsApart, start_now |=> !start_now)
  `SN_ASSERT(TickSteps, (tick_i != '0) |-> (tick_i == $past(tick_i) + TICK_W'(1)))
  `SN_ASSERT(IssueWithRecord, decide |-> !pending_q[read_slot_q])
  `SN_ASSERT(MissReadFirst, write_now && (write_q.slot == miss_slot_q) |-> !miss_pending_q)
  `SN_ASSERT(ScanNotOnWrite, scan_q |-> !write_now)
  `SN_COVER(ResumingIssued, decide && resuming_q[read_slot_q])
  `SN_COVER(LateIssued, decide && late_q[read_slot_q] && !stale_q[read_slot_q])
  `SN_COVER(StaleIssued, decide && stale_q[read_slot_q])
  `SN_COVER(ScanReleased, eval_q.valid && !eval_q.write && eval_q.released &&
            !released_q[eval_q.slot] && !pending_q[eval_q.slot])
  `SN_COVER(StartParked, start_now && wb_take)
  `SN_COVER(WinnerRefused, read_q && !decide)
  `SN_COVER(MissReported, miss_o.valid)

endmodule
