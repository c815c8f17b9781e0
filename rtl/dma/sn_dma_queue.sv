// =============================================================================
// sn_dma_queue.sv : record queue of one partition and class
// =============================================================================
`include "sn_assert.svh"

module sn_dma_queue
  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_reg_pkg::*;
  import sn_dma_pkg::*;
#(
    parameter sn_part_e  PART = PART_A,
    parameter sn_class_e CLASS = CLASS_DUMP
) (
    input logic clk_i,
    input logic rst_ni,
    input logic soft_reset_i,
    input logic write_slot_i,

    // Producers
    input  sn_record_t    record_i,
    output logic          record_ready_o,
    input  sn_time_mark_t time_mark_i,
    input  logic          tm_enable_i,
    output logic          tm_lost_o,

    // Head of the queue
    output logic              head_valid_o,
    output logic [SLOT_W-1:0] head_slot_o,
    output sn_dma_tag_t       head_tag_o,
    input  logic              head_issue_i,
    input  logic              head_drop_i,

    // Record data for the write channel
    input  logic                    read_i,
    input  logic [      SLOT_W-1:0] read_slot_i,
    input  logic [      WORD_W-1:0] read_word_i,
    output logic [QUEUE_WORD_W-1:0] read_data_o,
    input  logic                    read_done_i,
    input  logic [      SLOT_W-1:0] read_done_slot_i,

    output logic idle_o
);

  // ---------------------------------------------------------------------------
  // Time-mark record
  // ---------------------------------------------------------------------------
  // verilator lint_off UNUSEDSIGNAL
  // The stamp's valid bit is not part of the record.
  function automatic logic [RECORD_W-1:0] time_mark_record(sn_time_mark_t mark);
    logic [RECORD_BEATS-1:0][AXI_DATA_W-1:0] beats;
    beats    = '0;
    beats[0] = {16'h0000, mark.seq, 15'h0000, mark.rising, PART, 11'h000, REC_TIME_MARK};
    beats[1] = mark.tick;
    for (int b = 0; b < NUM_BANDS; b++) begin
      beats[2+b] = AXI_DATA_W'(mark.sample[b]);
    end
    return beats;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  logic                            run_q;
  logic                            staged_q;
  logic          [   RECORD_W-1:0] staged_data_q;
  logic          [     WORD_W-1:0] staged_word_q;
  logic                            tm_pending_q;
  sn_time_mark_t                   tm_q;
  logic          [ SLOT_PTR_W-1:0] commit_ptr_q;
  logic          [ SLOT_PTR_W-1:0] issue_ptr_q;
  logic          [ SLOT_PTR_W-1:0] free_ptr_q;
  logic          [QUEUE_SLOTS-1:0] done_q;
  sn_dma_tag_t                     staged_tag_q;
  sn_dma_tag_t   [QUEUE_SLOTS-1:0] tag_q;

  logic          [ SLOT_PTR_W-1:0] occupancy;
  logic                            space;
  logic                            take_record;
  logic                            take_mark;
  logic                            ram_write;
  logic                            commit;
  logic                            head_take;
  logic                            free;

  assign occupancy      = commit_ptr_q - free_ptr_q;
  assign space          = 32'(occupancy) < QUEUE_SLOTS;
  assign take_mark      = run_q && !soft_reset_i && tm_pending_q && !staged_q && space
                       && (CLASS == CLASS_DUMP);
  assign take_record    = record_i.valid && record_ready_o && !soft_reset_i;
  assign ram_write      = staged_q && write_slot_i;
  assign commit         = ram_write && (staged_word_q == WORD_W'(RECORD_WORDS - 1));
  assign head_take      = head_issue_i || head_drop_i;
  assign free           = (free_ptr_q != issue_ptr_q) && done_q[free_ptr_q[SLOT_W-1:0]];

  // Records arriving in a soft reset are taken and discarded at once.
  assign record_ready_o = run_q && (soft_reset_i || (!staged_q && !tm_pending_q && space));

  // ---------------------------------------------------------------------------
  // Staging
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q         <= 1'b0;
      staged_q      <= 1'b0;
      staged_word_q <= '0;
      tm_pending_q  <= 1'b0;
    end else begin
      run_q <= 1'b1;
      if (soft_reset_i) begin
        staged_q      <= 1'b0;
        staged_word_q <= '0;
        tm_pending_q  <= 1'b0;
      end else begin
        if (take_record || take_mark) begin
          staged_q <= 1'b1;
        end else if (commit) begin
          staged_q <= 1'b0;
        end
        if (ram_write) begin
          staged_word_q <= staged_word_q + 1'b1;
        end
        if (time_mark_i.valid && tm_enable_i && !tm_pending_q) begin
          tm_pending_q <= 1'b1;
        end else if (take_mark) begin
          tm_pending_q <= 1'b0;
        end
      end
    end
  end

  // Record and stamp payloads are only read while their valid flags are set.
  always_ff @(posedge clk_i) begin
    if (take_mark) begin
      staged_data_q <= time_mark_record(tm_q);
      staged_tag_q  <= '0;
    end else if (take_record) begin
      staged_data_q            <= record_i.data;
      staged_tag_q.chan_record <= (CLASS == CLASS_DUMP);
      staged_tag_q.chan        <= record_i.chan;
      staged_tag_q.gen         <= record_i.gen;
    end
    if (commit) begin
      tag_q[commit_ptr_q[SLOT_W-1:0]] <= staged_tag_q;
    end
    if (time_mark_i.valid && !tm_pending_q) begin
      tm_q <= time_mark_i;
    end
  end

  assign tm_lost_o = run_q && !soft_reset_i && time_mark_i.valid && tm_enable_i && tm_pending_q;

  // ---------------------------------------------------------------------------
  // Slot pointers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_ptr_q <= '0;
      issue_ptr_q  <= '0;
      free_ptr_q   <= '0;
      done_q       <= '0;
    end else begin
      if (commit && !soft_reset_i) begin
        commit_ptr_q <= commit_ptr_q + 1'b1;
      end
      if (head_take) begin
        issue_ptr_q <= issue_ptr_q + 1'b1;
      end
      if (free) begin
        free_ptr_q <= free_ptr_q + 1'b1;
      end
      for (int s = 0; s < QUEUE_SLOTS; s++) begin
        if (free && free_ptr_q[SLOT_W-1:0] == SLOT_W'(s)) begin
          done_q[s] <= 1'b0;
        end
        if (head_drop_i && issue_ptr_q[SLOT_W-1:0] == SLOT_W'(s)) begin
          done_q[s] <= 1'b1;
        end
        if (read_done_i && read_done_slot_i == SLOT_W'(s)) begin
          done_q[s] <= 1'b1;
        end
      end
    end
  end

  assign head_valid_o = (issue_ptr_q != commit_ptr_q);
  assign head_slot_o  = issue_ptr_q[SLOT_W-1:0];
  assign head_tag_o   = tag_q[issue_ptr_q[SLOT_W-1:0]];
  assign idle_o       = !staged_q && !tm_pending_q && (free_ptr_q == commit_ptr_q);

  // ---------------------------------------------------------------------------
  // Record RAM
  // ---------------------------------------------------------------------------
  logic [$clog2(QUEUE_RAM_WORDS)-1:0] ram_addr;
  logic [           QUEUE_WORD_W-1:0] ram_wdata;

  assign ram_addr  = ram_write ? {commit_ptr_q[SLOT_W-1:0], staged_word_q}
                               : {read_slot_i, read_word_i};
  assign ram_wdata = staged_data_q[QUEUE_WORD_W*staged_word_q+:QUEUE_WORD_W];

  sn_ram_sp #(
      .WORDS(QUEUE_RAM_WORDS),
      .WIDTH(QUEUE_WORD_W)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_write || read_i),
      .we_i   (ram_write),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .wmask_i({QUEUE_WORD_W{1'b1}}),
      .rdata_o(read_data_o)
  );

  // Partition and class are fixed by the port.
  logic unused_fields;

  assign unused_fields = ^{record_i.part, record_i.cls};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT(ReadOutsideWriteSlot, read_i |-> !write_slot_i)
  `SN_ASSERT(OccupancyInRange, 32'(occupancy) <= QUEUE_SLOTS)
  logic [SLOT_PTR_W-1:0] unissued;
  logic [SLOT_PTR_W-1:0] unfreed;

  assign unissued = commit_ptr_q - issue_ptr_q;
  assign unfreed  = issue_ptr_q - free_ptr_q;

  `SN_ASSERT(IssueBehindCommit, 32'(unissued) <= QUEUE_SLOTS)
  `SN_ASSERT(FreeBehindIssue, 32'(unfreed) <= QUEUE_SLOTS)
  `SN_ASSERT(TakeOnlyHead, head_take |-> head_valid_o)
  `SN_ASSERT(IssueOrDrop, !(head_issue_i && head_drop_i))
  `SN_ASSERT(RecordOfPartition, (record_i.valid && !soft_reset_i) |-> (record_i.part == PART))
  `SN_ASSERT(RecordOfClass, (record_i.valid && !soft_reset_i) |-> (record_i.cls == CLASS))
  if (CLASS != CLASS_DUMP) begin : g_no_marks
    `SN_ASSERT(MarksOnlyInDumpQueue, !tm_pending_q)
  end
  `SN_ASSERT_HANDSHAKE(RecordHeld, record_i.valid, record_ready_o, record_i.data)
  `SN_ASSERT_KNOWN(ReadyKnown, record_ready_o)

endmodule
