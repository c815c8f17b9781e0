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
    input  logic          block_i,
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
  logic                            writing_q;
  logic                            mark_q;
  logic          [     WORD_W-1:0] word_q;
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
  assign space     = 32'(occupancy) < QUEUE_SLOTS;
  assign start     = run_q && !soft_reset_i && !writing_q && space
                  && (tm_pending_q || record_i.valid);
  assign ram_write = writing_q && write_slot_i;
  assign commit    = ram_write && (word_q == WORD_W'(RECORD_WORDS - 1));
  assign head_take = head_issue_i || head_drop_i;
  assign free      = (free_ptr_q != issue_ptr_q) && done_q[free_ptr_q[SLOT_W-1:0]];

  // A record stays on its port while its words are written, so it is taken with
  // the last word. Records arriving in a soft reset are taken and discarded at once.
  assign record_ready_o = run_q && (soft_reset_i || (commit && !mark_q));

  // ---------------------------------------------------------------------------
  // Record write
  // ---------------------------------------------------------------------------
  // A waiting time-mark record goes before a waiting record, and a record whose
  // write has started is finished first.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q        <= 1'b0;
      writing_q    <= 1'b0;
      mark_q       <= 1'b0;
      word_q       <= '0;
      tm_pending_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
      if (soft_reset_i) begin
        writing_q    <= 1'b0;
        mark_q       <= 1'b0;
        word_q       <= '0;
        tm_pending_q <= 1'b0;
      end else begin
        if (start) begin
          writing_q <= 1'b1;
          mark_q    <= tm_pending_q;
        end else if (commit) begin
          writing_q <= 1'b0;
        end
        if (ram_write) begin
          word_q <= word_q + 1'b1;
        end
        if (time_mark_i.valid && tm_enable_i && !tm_pending_q) begin
          tm_pending_q <= 1'b1;
        end else if (start && tm_pending_q) begin
          tm_pending_q <= 1'b0;
        end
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
  logic [$clog2(QUEUE_RAM_WORDS)-1:0] ram_addr;
  logic [           QUEUE_WORD_W-1:0] ram_wdata;
  logic [               RECORD_W-1:0] source_data;

  assign source_data = mark_q ? time_mark_record(mark_data_q) : record_i.data;
  assign ram_addr    = ram_write ? {commit_ptr_q[SLOT_W-1:0], word_q}
                                 : {read_slot_i, read_word_i};
  assign ram_wdata   = source_data[QUEUE_WORD_W*word_q+:QUEUE_WORD_W];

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
  `SN_ASSERT(RecordStaysWhileWritten,
             writing_q && !mark_q && !soft_reset_i |-> record_i.valid)
  `SN_ASSERT_KNOWN(ReadyKnown, record_ready_o)

endmodule
