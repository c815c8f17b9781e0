// =============================================================================
// sn_reg_pkg.sv : register offsets and host path types
// =============================================================================
// The offsets also serve the testbenches and the C header check, so not every
// module that imports the package uses every constant.
// verilator lint_off UNUSEDPARAM
package sn_reg_pkg;

  import sn_build_pkg::*;
  import sn_pkg::*;

  // ---------------------------------------------------------------------------
  // Identity values
  // ---------------------------------------------------------------------------
  localparam logic [31:0] ID_VALUE = 32'h534E_4753;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  localparam logic [31:0] BUILD_VALUE = {
    15'd0, BUILD_SMALL, 4'(NUM_BANDS), 4'(NUM_LANES), 8'(NUM_CHANNELS)
  };

  // ---------------------------------------------------------------------------
  // Partition page: identity and control
  // ---------------------------------------------------------------------------
  typedef logic [AXIL_ADDR_W-1:0] sn_reg_addr_t;

  localparam sn_reg_addr_t REG_ID = 18'h0_0000;
  localparam sn_reg_addr_t REG_VERSION = 18'h0_0004;
  localparam sn_reg_addr_t REG_BUILD = 18'h0_0008;
  localparam sn_reg_addr_t REG_PARTITION = 18'h0_000C;
  localparam sn_reg_addr_t REG_TICK_LO = 18'h0_0010;
  localparam sn_reg_addr_t REG_TICK_HI = 18'h0_0014;
  localparam sn_reg_addr_t REG_OWNERSHIP = 18'h0_0020;

  localparam sn_reg_addr_t REG_IRQ_STATUS = 18'h0_0100;
  localparam sn_reg_addr_t REG_IRQ_ENABLE = 18'h0_0104;
  localparam sn_reg_addr_t REG_IRQ_PENDING = 18'h0_0108;
  localparam sn_reg_addr_t REG_SOFT_RESET = 18'h0_0110;
  localparam sn_reg_addr_t REG_ACCESS_ERRORS = 18'h0_0114;

  // ---------------------------------------------------------------------------
  // Partition page: time
  // ---------------------------------------------------------------------------
  localparam sn_reg_addr_t REG_MEAS_CTRL = 18'h0_0200;
  localparam sn_reg_addr_t REG_MEAS_INTERVAL = 18'h0_0204;
  localparam sn_reg_addr_t REG_MEAS_TICK_LO = 18'h0_0208;
  localparam sn_reg_addr_t REG_MEAS_TICK_HI = 18'h0_020C;
  localparam sn_reg_addr_t REG_PPS_CTRL = 18'h0_0210;
  localparam sn_reg_addr_t REG_PPS_PERIOD = 18'h0_0214;
  localparam sn_reg_addr_t REG_PPS_WIDTH = 18'h0_0218;
  localparam sn_reg_addr_t REG_PPS_TICK_LO = 18'h0_021C;
  localparam sn_reg_addr_t REG_PPS_TICK_HI = 18'h0_0220;
  localparam sn_reg_addr_t REG_TM_CTRL = 18'h0_0240;
  localparam sn_reg_addr_t REG_TM_STATUS = 18'h0_0244;
  localparam sn_reg_addr_t REG_TM_TICK_LO = 18'h0_0248;
  localparam sn_reg_addr_t REG_TM_TICK_HI = 18'h0_024C;
  localparam sn_reg_addr_t REG_TM_SAMPLE = 18'h0_0250;
  localparam sn_reg_addr_t REG_TM_LOST = 18'h0_0230;
  localparam int unsigned TM_SAMPLE_STRIDE = 8;

  // ---------------------------------------------------------------------------
  // Partition page: dump ring and ring peek
  // ---------------------------------------------------------------------------
  localparam sn_reg_addr_t REG_DUMP_BASE_LO = 18'h0_0300;
  localparam sn_reg_addr_t REG_DUMP_BASE_HI = 18'h0_0304;
  localparam sn_reg_addr_t REG_DUMP_SIZE = 18'h0_0308;
  localparam sn_reg_addr_t REG_DUMP_CTRL = 18'h0_030C;
  localparam sn_reg_addr_t REG_DUMP_WIDX = 18'h0_0310;
  localparam sn_reg_addr_t REG_DUMP_RIDX = 18'h0_0314;
  localparam sn_reg_addr_t REG_DUMP_DROPS = 18'h0_0318;
  localparam sn_reg_addr_t REG_DUMP_STATUS = 18'h0_031C;

  localparam sn_reg_addr_t REG_PEEK_WORD_LO = 18'h0_0400;
  localparam sn_reg_addr_t REG_PEEK_WORD_HI = 18'h0_0404;
  localparam sn_reg_addr_t REG_PEEK_CTRL = 18'h0_0408;
  localparam sn_reg_addr_t REG_PEEK_STATUS = 18'h0_040C;
  localparam sn_reg_addr_t REG_PEEK_BLANK = 18'h0_0410;
  localparam sn_reg_addr_t REG_PEEK_DATA = 18'h0_0440;

  // ---------------------------------------------------------------------------
  // Partition page: code memory window
  // ---------------------------------------------------------------------------
  localparam sn_reg_addr_t REG_CODE_ADDR = 18'h0_0500;
  localparam sn_reg_addr_t REG_CODE_DATA_LO = 18'h0_0504;
  localparam sn_reg_addr_t REG_CODE_DATA_HI = 18'h0_0508;
  localparam int unsigned CODE_ADDR_PILOT = 31;

  // ---------------------------------------------------------------------------
  // Partition page: band blocks
  // ---------------------------------------------------------------------------
  localparam sn_reg_addr_t REG_BAND_BASE = 18'h0_1000;
  localparam int unsigned BAND_STRIDE = 'h100;

  localparam logic [7:0] BAND_FE_CTRL = 8'h00;
  localparam logic [7:0] BAND_FE_AGC_TARGET = 8'h04;
  localparam logic [7:0] BAND_FE_CMD = 8'h08;
  localparam logic [7:0] BAND_IM_CTRL = 8'h0C;
  localparam logic [7:0] BAND_IM_TARGET = 8'h10;
  localparam logic [7:0] BAND_IM_BLANK = 8'h14;
  localparam logic [7:0] BAND_IM_NOTCH = 8'h18;
  localparam logic [7:0] BAND_IM_BLANK_COUNT = 8'h34;
  localparam logic [7:0] BAND_IM_NOTCH_STATUS = 8'h38;
  localparam logic [7:0] BAND_FE_STATUS = 8'h20;
  localparam logic [7:0] BAND_SAMPLE_LO = 8'h24;
  localparam logic [7:0] BAND_SAMPLE_HI = 8'h28;
  localparam logic [7:0] BAND_RING_WIDX_LO = 8'h2C;
  localparam logic [7:0] BAND_RING_WIDX_HI = 8'h30;
  localparam logic [7:0] BAND_HIST_I = 8'h40;
  localparam logic [7:0] BAND_HIST_Q = 8'h80;

  // ---------------------------------------------------------------------------
  // Partition page: channel blocks
  // ---------------------------------------------------------------------------
  localparam sn_reg_addr_t REG_CHAN_BASE = 18'h2_0000;
  localparam int unsigned CHAN_STRIDE = 'h400;

  // ---------------------------------------------------------------------------
  // Lock page
  // ---------------------------------------------------------------------------
  localparam sn_reg_addr_t LOCK_CTRL = 18'h0_0000;
  localparam sn_reg_addr_t LOCK_ERRORS = 18'h0_0004;
  localparam sn_reg_addr_t LOCK_BAND_OWNER = 18'h0_0010;
  localparam sn_reg_addr_t LOCK_PPS_OWNER = 18'h0_0014;
  localparam sn_reg_addr_t LOCK_MEAS_OWNER = 18'h0_0018;
  localparam sn_reg_addr_t LOCK_CODE_SPLIT_D = 18'h0_0020;
  localparam sn_reg_addr_t LOCK_CODE_SPLIT_P = 18'h0_0024;
  localparam sn_reg_addr_t LOCK_ACQ_WEIGHT = 18'h0_0028;
  localparam sn_reg_addr_t LOCK_WINDOW_BASE = 18'h0_0030;
  localparam int unsigned WINDOW_STRIDE = 'h10;
  localparam sn_reg_addr_t LOCK_REGULATOR = 18'h0_0050;
  localparam sn_reg_addr_t LOCK_LANE_OWNER = 18'h0_0100;
  localparam sn_reg_addr_t LOCK_LANE_SHARE = 18'h0_0140;
  localparam sn_reg_addr_t LOCK_CHAN_ASSIGN = 18'h0_0400;

  localparam int unsigned NUM_CLASSES = 3;
  localparam int unsigned NUM_PARTS = 2;

  localparam logic [31:0] REGULATOR_RESET = 32'h1000_0008;
  localparam logic [3:0] ACQ_WEIGHT_RESET = 4'd1;

  // ---------------------------------------------------------------------------
  // Interrupt bits, in sn_events_t field order
  // ---------------------------------------------------------------------------
  localparam int unsigned IRQ_W = $bits(sn_events_t);

  localparam int unsigned IRQ_ACCESS_ERROR = 11;
  localparam int unsigned IRQ_CADENCE_ERROR = 10;
  localparam int unsigned IRQ_TIME_MARK = 9;
  localparam int unsigned IRQ_DMA_RING_FULL = 4;
  localparam int unsigned IRQ_DMA_ERROR = 3;
  localparam int unsigned IRQ_SOFT_RESET_DONE = 2;

  // ---------------------------------------------------------------------------
  // Dump ring settings and status between sn_reg and sn_dma
  // ---------------------------------------------------------------------------
  localparam int unsigned RING_IDX_W = 20;
  localparam int unsigned RECORD_BYTES = RECORD_BEATS * AXI_DATA_W / 8;
  localparam int unsigned RECORD_SHIFT = $clog2(RECORD_BYTES);
  localparam int unsigned DROP_COUNT_W = 32;

  typedef struct packed {
    logic                  enable;
    logic [AXI_ADDR_W-1:0] base;
    logic [RING_IDX_W-1:0] size;
    logic [RING_IDX_W-1:0] read_index;
  } sn_dma_ring_cfg_t;

  typedef struct packed {
    logic                    active;
    logic                    halted;
    logic                    window_error;
    logic                    busy;
    logic [RING_IDX_W-1:0]   write_index;
    logic [DROP_COUNT_W-1:0] drops;
  } sn_dma_ring_status_t;

  // ---------------------------------------------------------------------------
  // Address and soft reset copies of the pages
  // ---------------------------------------------------------------------------
  localparam int unsigned COPY_BAND = 0;
  localparam int unsigned COPY_DMA = 1;
  localparam int unsigned COPY_ACQ = 2;
  localparam int unsigned PAGE_ADDR_COPIES = 3;

  localparam int unsigned LOCK_COPY_DMA = 0;
  localparam int unsigned LOCK_COPY_OWNER = 1;
  localparam int unsigned LOCK_COPY_ASSIGNED = 2;
  localparam int unsigned LOCK_ADDR_COPIES = 3;

  localparam int unsigned DMA_CLEARS = 2;
  localparam int unsigned ACQ_CLEARS = 3;
  localparam int unsigned CLEAR_PAGE = 0;
  localparam int unsigned CLEAR_DMA = 1;
  localparam int unsigned CLEAR_ACQ = CLEAR_DMA + DMA_CLEARS;
  localparam int unsigned PAGE_CLEARS = CLEAR_ACQ + ACQ_CLEARS;

  // ---------------------------------------------------------------------------
  // Internal register bus between a port and its page decoder
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                   valid;
    logic                   write;
    logic                   full_strobe;
    sn_reg_addr_t           addr;
    logic [AXIL_DATA_W-1:0] wdata;
  } sn_reg_req_t;

  typedef struct packed {
    logic                   valid;
    logic                   error;
    logic [AXIL_DATA_W-1:0] rdata;
  } sn_reg_rsp_t;

  // Shared-register write from one partition page, already ownership checked
  typedef struct packed {
    logic                   valid;
    sn_reg_addr_t           addr;
    logic [AXIL_DATA_W-1:0] wdata;
  } sn_reg_write_t;

  // Shared settings held once and read by both partition pages
  typedef struct packed {
    sn_fe_cfg_t [NUM_BANDS-1:0] fe_cfg;
    sn_im_cfg_t [NUM_BANDS-1:0] im_cfg;
    sn_meas_cfg_t               meas_cfg;
    logic                       tm_captured;
    sn_time_mark_t              tm;
  } sn_reg_shared_t;

  // Ring peek between a page and the snapshot port arbiter
  typedef struct packed {
    logic                   valid;
    logic [BAND_W-1:0]      band;
    logic [RING_WIDX_W-1:0] word;
  } sn_reg_peek_req_t;

  // Code word write response returned to one page
  typedef struct packed {
    logic valid;
    logic error;
  } sn_reg_code_rsp_t;

  // Channel block response returned to one page
  typedef struct packed {
    logic                   valid;
    logic                   error;
    logic [AXIL_DATA_W-1:0] rdata;
  } sn_reg_chan_rsp_t;

  // ---------------------------------------------------------------------------
  // Peak and snapshot rings, capture and regulators of partition B
  // ---------------------------------------------------------------------------
  // Partition page block of the DMA engine, one ring block per class
  localparam sn_reg_addr_t REG_DMA_BLOCK = 18'h0_0600;
  localparam int unsigned DMA_RING_STRIDE = 'h20;

  localparam sn_reg_addr_t REG_PEAK_BASE_LO = 18'h0_0600;
  localparam sn_reg_addr_t REG_PEAK_BASE_HI = 18'h0_0604;
  localparam sn_reg_addr_t REG_PEAK_SIZE = 18'h0_0608;
  localparam sn_reg_addr_t REG_PEAK_CTRL = 18'h0_060C;
  localparam sn_reg_addr_t REG_PEAK_WIDX = 18'h0_0610;
  localparam sn_reg_addr_t REG_PEAK_RIDX = 18'h0_0614;
  localparam sn_reg_addr_t REG_PEAK_DROPS = 18'h0_0618;
  localparam sn_reg_addr_t REG_PEAK_STATUS = 18'h0_061C;

  localparam sn_reg_addr_t REG_SNAP_BASE_LO = 18'h0_0620;
  localparam sn_reg_addr_t REG_SNAP_BASE_HI = 18'h0_0624;
  localparam sn_reg_addr_t REG_SNAP_SIZE = 18'h0_0628;
  localparam sn_reg_addr_t REG_SNAP_CTRL = 18'h0_062C;
  localparam sn_reg_addr_t REG_SNAP_WIDX = 18'h0_0630;
  localparam sn_reg_addr_t REG_SNAP_RIDX = 18'h0_0634;
  localparam sn_reg_addr_t REG_SNAP_DROPS = 18'h0_0638;
  localparam sn_reg_addr_t REG_SNAP_STATUS = 18'h0_063C;

  localparam sn_reg_addr_t REG_CAPTURE_CTRL = 18'h0_0640;
  localparam sn_reg_addr_t REG_CAPTURE_START_LO = 18'h0_0644;
  localparam sn_reg_addr_t REG_CAPTURE_START_HI = 18'h0_0648;
  localparam sn_reg_addr_t REG_CAPTURE_LENGTH = 18'h0_064C;
  localparam sn_reg_addr_t REG_CAPTURE_STATUS = 18'h0_0650;
  localparam sn_reg_addr_t REG_CAPTURE_COUNT = 18'h0_0654;
  localparam sn_reg_addr_t REG_CAPTURE_BUFFER_LO = 18'h0_0658;
  localparam sn_reg_addr_t REG_CAPTURE_BUFFER_HI = 18'h0_065C;

  localparam sn_reg_addr_t REG_DMA_STALE = 18'h0_0660;

  // Lock page: partition A uses LOCK_REGULATOR, partition B these
  localparam sn_reg_addr_t LOCK_REGULATOR_B = 18'h0_0060;

  // Snapshot capture request from a page, one clock wide
  typedef struct packed {
    logic                   valid;
    logic                   next;
    logic [BAND_W-1:0]      band;
    logic [RING_WIDX_W-1:0] start_word;
    logic [RING_IDX_W-1:0]  length;
    logic [AXI_ADDR_W-1:0]  buffer;
  } sn_dma_capture_req_t;

  typedef struct packed {
    logic                  busy;
    logic                  done;
    logic                  truncated;
    logic                  refused;
    logic [15:0]           seq;
    logic [RING_IDX_W-1:0] count;
  } sn_dma_capture_status_t;

  // Partition page block of the acquisition engine
  localparam sn_reg_addr_t REG_ACQ_BLOCK = 18'h0_0700;

  localparam sn_reg_addr_t REG_ACQ_TAG = 18'h0_0700;
  localparam sn_reg_addr_t REG_ACQ_SNAPSHOT_LO = 18'h0_0704;
  localparam sn_reg_addr_t REG_ACQ_SNAPSHOT_HI = 18'h0_0708;
  localparam sn_reg_addr_t REG_ACQ_SNAPSHOT_BEATS = 18'h0_070C;
  localparam sn_reg_addr_t REG_ACQ_CODE = 18'h0_0710;
  localparam sn_reg_addr_t REG_ACQ_CODE_LENGTH = 18'h0_0714;
  localparam sn_reg_addr_t REG_ACQ_MODE = 18'h0_0718;
  localparam sn_reg_addr_t REG_ACQ_CARRIER_RATE = 18'h0_071C;
  localparam sn_reg_addr_t REG_ACQ_RESAMPLE_RATE = 18'h0_0720;
  localparam sn_reg_addr_t REG_ACQ_CODE_RATE = 18'h0_0724;
  localparam sn_reg_addr_t REG_ACQ_DOPPLER = 18'h0_0728;
  localparam sn_reg_addr_t REG_ACQ_BINS = 18'h0_072C;
  localparam sn_reg_addr_t REG_ACQ_THRESHOLD = 18'h0_0730;
  localparam sn_reg_addr_t REG_ACQ_SUBMIT = 18'h0_0740;
  localparam sn_reg_addr_t REG_ACQ_STATUS = 18'h0_0744;
  localparam sn_reg_addr_t REG_ACQ_ACCEPTED = 18'h0_0748;
  localparam sn_reg_addr_t REG_ACQ_REFUSED = 18'h0_074C;
  localparam sn_reg_addr_t REG_ACQ_BINS_SERVED = 18'h0_0750;
  localparam sn_reg_addr_t REG_ACQ_JOBS_DONE = 18'h0_0754;

  // Decode hook of a register block kept outside the page decoder
  typedef struct packed {
    logic                   hit;
    logic                   mapped;
    logic [AXIL_DATA_W-1:0] rdata;
  } sn_reg_block_rsp_t;

endpackage
// verilator lint_on UNUSEDPARAM
