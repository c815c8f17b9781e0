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
    parameter sn_part_e  PART  = PART_A,
    parameter sn_class_e CLASS = CLASS_DUMP
) (
    input logic clk_i,
    input logic rst_ni,
    input logic soft_reset_i,
    input logic write_slot_i,

    // Producers
    input  sn_record_t    record_i,
    input  logic          block_i,
    output logic          record_ready_o,
    input  sn_time_mark_t time_mark_i,
    input  logic          tm_enable_i,
    output logic          tm_lost_o,

    // Head of the queue
    output logic                     head_valid_o,
    output logic        [SLOT_W-1:0] head_slot_o,
    output sn_dma_tag_t              head_tag_o,
    input  logic                     head_issue_i,
    input  logic                     head_drop_i,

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
  localparam int unsigned WRITE_GROUPS = 16;
  localparam int unsigned GROUP_W = QUEUE_WORD_W / WRITE_GROUPS;
  localparam logic [WORD_W-1:0] LAST_WORD = WORD_W'(RECORD_WORDS - 1);

  logic                            run_q;
  logic                            writing_q;
  logic                            mark_q;
  logic          [     WORD_W-1:0] word_q;
  logic                            last_write_q;
  logic                            last_record_q;
  logic                            writing_d;
  logic                            mark_d;
  logic          [     WORD_W-1:0] word_d;
  logic                            tm_pending_q;
  sn_time_mark_t                   tm_q;
  sn_time_mark_t                   mark_data_q;
  logic          [ SLOT_PTR_W-1:0] commit_ptr_q;
  logic          [ SLOT_PTR_W-1:0] issue_ptr_q;
  logic          [ SLOT_PTR_W-1:0] free_ptr_q;
  logic          [QUEUE_SLOTS-1:0] done_q;
  sn_dma_tag_t   [QUEUE_SLOTS-1:0] tag_q;

  logic          [ SLOT_PTR_W-1:0] occupancy;
  logic                            space;
  logic                            start;
  logic                            ram_write;
  logic                            commit;
  logic                            head_take;
  logic                            free;
  sn_dma_tag_t                     record_tag;

  assign occupancy = commit_ptr_q - free_ptr_q;
  assign space = 32'(occupancy) < QUEUE_SLOTS;
  assign start = run_q && !soft_reset_i && !writing_q && space && (tm_pending_q || record_i.valid);
  assign ram_write = writing_q && write_slot_i;
  assign commit = write_slot_i && last_write_q;
  assign head_take = head_issue_i || head_drop_i;
  assign free = (free_ptr_q != issue_ptr_q) && done_q[free_ptr_q[SLOT_W-1:0]];

  // A record stays on its port while its words are written, so it is taken with
  // the last word. Records arriving in a soft reset are taken and discarded at once.
  // The last word is flagged by flops of its own, so the ready does not load the
  // word pointer.
  assign record_ready_o = run_q && (soft_reset_i || (write_slot_i && last_record_q));

  // ---------------------------------------------------------------------------
  // Record write
  // ---------------------------------------------------------------------------
  // A waiting time-mark record goes before a waiting record, and a record whose
  // write has started is finished first.
  always_comb begin
    writing_d = writing_q;
    mark_d    = mark_q;
    word_d    = word_q;
    if (soft_reset_i) begin
      writing_d = 1'b0;
      mark_d    = 1'b0;
      word_d    = '0;
    end else begin
      if (start) begin
        writing_d = 1'b1;
        mark_d    = tm_pending_q;
      end else if (commit) begin
        writing_d = 1'b0;
      end
      if (ram_write) begin
        word_d = word_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q         <= 1'b0;
      writing_q     <= 1'b0;
      mark_q        <= 1'b0;
      word_q        <= '0;
      last_write_q  <= 1'b0;
      last_record_q <= 1'b0;
      tm_pending_q  <= 1'b0;
    end else begin
      run_q         <= 1'b1;
      writing_q     <= writing_d;
      mark_q        <= mark_d;
      word_q        <= word_d;
      last_write_q  <= writing_d && (word_d == LAST_WORD);
      last_record_q <= writing_d && !mark_d && (word_d == LAST_WORD);
      if (soft_reset_i) begin
        tm_pending_q <= 1'b0;
      end else if (time_mark_i.valid && tm_enable_i && !tm_pending_q) begin
        tm_pending_q <= 1'b1;
      end else if (start && tm_pending_q) begin
        tm_pending_q <= 1'b0;
      end
    end
  end

  // The waiting stamp is copied while no record is written, so a new stamp can
  // wait while the previous one is written.
  always_ff @(posedge clk_i) begin
    if (time_mark_i.valid && !tm_pending_q) begin
      tm_q <= time_mark_i;
    end
    if (!writing_q) begin
      mark_data_q <= tm_q;
    end
  end

  assign tm_lost_o = run_q && !soft_reset_i && time_mark_i.valid && tm_enable_i && tm_pending_q;

  always_comb begin
    record_tag = '0;
    if (!mark_q) begin
      record_tag.block       = (CLASS == CLASS_SNAPSHOT) && block_i;
      record_tag.chan_record = (CLASS == CLASS_DUMP);
      record_tag.chan        = record_i.chan;
      record_tag.gen         = record_i.gen;
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit) begin
      tag_q[commit_ptr_q[SLOT_W-1:0]] <= record_tag;
    end
  end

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
  assign idle_o       = !writing_q && !tm_pending_q && (free_ptr_q == commit_ptr_q);

  // ---------------------------------------------------------------------------
  // Record RAM
  // ---------------------------------------------------------------------------
  logic [$clog2(QUEUE_RAM_WORDS)-1:0]                   ram_addr;
  logic [           QUEUE_WORD_W-1:0]                   ram_wdata;
  logic [           RECORD_WORDS-1:0][QUEUE_WORD_W-1:0] record_words;
  logic [           RECORD_WORDS-1:0][QUEUE_WORD_W-1:0] mark_words;

  assign record_words = record_i.data;
  assign mark_words   = time_mark_record(mark_data_q);
  assign ram_addr     = ram_write ? {commit_ptr_q[SLOT_W-1:0], word_q} : {read_slot_i, read_word_i};

  // Word select copies
  // Each group of the write data reads its own copy of the word pointer and
  // the mark flag, because one pointer bit would otherwise drive about 260
  // loads. The keep attribute stops synthesis from merging the copies.
  for (genvar g = 0; g < WRITE_GROUPS; g++) begin : g_write
    logic [ WORD_W-1:0] word_copy_q;
    logic               mark_copy_q;
    logic [GROUP_W-1:0] record_part;
    logic [GROUP_W-1:0] mark_part;

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        word_copy_q <= '0;
        mark_copy_q <= 1'b0;
      end else begin
        word_copy_q <= word_d;
        mark_copy_q <= mark_d;
      end
    end

    assign record_part = record_words[word_copy_q][g*GROUP_W+:GROUP_W];
    assign mark_part = mark_words[word_copy_q][g*GROUP_W+:GROUP_W];
    assign ram_wdata[g*GROUP_W+:GROUP_W] = mark_copy_q ? mark_part : record_part;

    `SN_ASSERT(WordCopyEqual, word_copy_q == word_q)
    `SN_ASSERT(MarkCopyEqual, mark_copy_q == mark_q)
  end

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
  `SN_ASSERT_HANDSHAKE(RecordHeld, record_i.valid, record_ready_o, {block_i, record_i.data})
  `SN_ASSERT(RecordStaysWhileWritten, writing_q && !mark_q && !soft_reset_i |-> record_i.valid)
  `SN_ASSERT_KNOWN(ReadyKnown, record_ready_o)
  `SN_ASSERT(LastWriteFlag, last_write_q == (writing_q && (word_q == LAST_WORD)))
  `SN_ASSERT(LastRecordFlag, last_record_q == (last_write_q && !mark_q))

endmodule
