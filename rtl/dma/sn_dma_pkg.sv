// =============================================================================
// sn_dma_pkg.sv : DMA engine sizes and internal types
// =============================================================================
package sn_dma_pkg;

  import sn_pkg::*;
  import sn_reg_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned OUTSTANDING_MAX = 8;
  localparam int unsigned OUTSTANDING_W = $clog2(OUTSTANDING_MAX + 1);
  localparam int unsigned QUEUE_SLOTS = RECORD_QUEUE;
  localparam int unsigned SLOT_W = $clog2(QUEUE_SLOTS);
  localparam int unsigned SLOT_PTR_W = SLOT_W + 1;
  localparam int unsigned QUEUE_WORD_W = 2 * AXI_DATA_W;
  localparam int unsigned RECORD_WORDS = RECORD_W / QUEUE_WORD_W;
  localparam int unsigned WORD_W = $clog2(RECORD_WORDS);
  localparam int unsigned QUEUE_RAM_WORDS = QUEUE_SLOTS * RECORD_WORDS;
  localparam int unsigned WDATA_DEPTH = 4;
  localparam int unsigned READS_MAX = 4;
  localparam int unsigned READS_W = $clog2(READS_MAX + 1);
  localparam int unsigned CHAN_RECORDS_MAX = 63;
  localparam int unsigned CHAN_COUNT_W = $clog2(CHAN_RECORDS_MAX + 1);

  localparam logic [7:0] AXI_LEN_RECORD = 8'(RECORD_BEATS - 1);
  localparam logic [2:0] AXI_SIZE_8_BYTES = 3'd3;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  // Token bucket level in 1/65536 record
  localparam int unsigned TOKEN_FRACTION_W = 16;
  localparam int unsigned TOKEN_LEVEL_W = 32;

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  // One burst whose address has been accepted and whose data is still due
  typedef struct packed {
    sn_part_e          part;
    sn_class_e         cls;
    logic [SLOT_W-1:0] slot;
  } sn_dma_order_t;

  // Channel and generation of a queued record, for the stale check, and the
  // sample block flag of a snapshot queue entry
  typedef struct packed {
    logic              block;
    logic              chan_record;
    logic [CHAN_W-1:0] chan;
    logic [GEN_W-1:0]  gen;
  } sn_dma_tag_t;

  // AXI ID: bit 0 partition, bits 2:1 traffic class, bit 3 zero, or set on the
  // sample blocks of a capture
  localparam int unsigned AXI_ID_BLOCK = AXI_ID_W - 1;

  function automatic logic [AXI_ID_W-1:0] axi_id(sn_part_e part, sn_class_e cls);
    return {1'b0, cls, part};
  endfunction

endpackage
