// =============================================================================
// sn_pkg.sv : shared types and widths of the measurement engine
// =============================================================================
package sn_pkg;

  import sn_build_pkg::*;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int unsigned TICK_W      = 64;
  localparam int unsigned SIDX_W      = 48;
  localparam int unsigned CHAN_W      = 7;
  localparam int unsigned LANE_W      = 2;
  localparam int unsigned BAND_W      = 2;
  localparam int unsigned GEN_W       = 8;
  localparam int unsigned EPOCH_W     = 32;
  localparam int unsigned GAIN_W      = 8;
  localparam int unsigned LOAD_W      = 11;
  localparam int unsigned CODE_ADDR_W = 13;

  localparam int unsigned RING_WORD_SAMPLES = 128;
  localparam int unsigned RING_WORD_W       = 4 * RING_WORD_SAMPLES;
  localparam int unsigned RING_BLANK_W      = RING_WORD_SAMPLES / 4;
  localparam int unsigned RING_WIDX_W       = SIDX_W - $clog2(RING_WORD_SAMPLES);
  localparam int unsigned RING_FRAME        = 8;

  localparam int unsigned LANE_BLOCK        = 16;
  localparam int unsigned JOB_MAX_SAMPLES   = 2048;

  // Lane load, in 1/64 sample per clock
  localparam int unsigned LANE_LOAD_UNITS   = 1024;
  localparam int unsigned LANE_LOAD_LIMIT   = 819;
  localparam int unsigned LOAD_UNITS_R4     = 16;
  localparam int unsigned LOAD_UNITS_R2     = 32;

  // Channel state geometry
  localparam int unsigned CTX_BEAT_W        = 256;
  localparam int unsigned LANE_CTX_BEATS    = 5;
  localparam int unsigned LANE_CTX_W        = LANE_CTX_BEATS * CTX_BEAT_W;
  localparam int unsigned CHAN_CFG_WORDS    = 64;
  localparam int unsigned CHAN_CFG_BEATS    = CHAN_CFG_WORDS * 32 / CTX_BEAT_W;
  localparam int unsigned CHAN_CFG_W        = CHAN_CFG_WORDS * 32;

  // Correlator results
  localparam int unsigned NUM_TAPS          = 7;
  localparam int unsigned ACC_W             = 24;
  localparam int unsigned SCOUNT_W          = 24;
  localparam int unsigned CARR_FRAC_W       = 32;
  localparam int unsigned CODE_FRAC_W       = 32;
  localparam int unsigned CODE_CHIP_W       = 20;
  localparam int unsigned JUMP_W            = 9;
  localparam int unsigned SEC_INDEX_W       = 7;

  // Records and host memory
  localparam int unsigned RECORD_BEATS      = 16;
  localparam int unsigned RECORD_W          = 64 * RECORD_BEATS;
  localparam int unsigned RECORD_QUEUE      = 32;

  localparam int unsigned AXIL_ADDR_W       = 18;
  localparam int unsigned AXIL_DATA_W       = 32;
  localparam int unsigned AXI_ADDR_W        = 40;
  localparam int unsigned AXI_DATA_W        = 64;
  localparam int unsigned AXI_ID_W          = 4;

  // ---------------------------------------------------------------------------
  // Enumerations
  // ---------------------------------------------------------------------------
  typedef enum logic {
    PART_A = 1'b0,
    PART_B = 1'b1
  } sn_part_e;

  typedef enum logic [1:0] {
    LANE_OWNER_A      = 2'd0,
    LANE_OWNER_B      = 2'd1,
    LANE_OWNER_SHARED = 2'd2,
    LANE_OWNER_NONE   = 2'd3
  } sn_lane_owner_e;

  typedef enum logic [1:0] {
    CLASS_DUMP     = 2'd0,
    CLASS_PEAK     = 2'd1,
    CLASS_SNAPSHOT = 2'd2,
    CLASS_READ     = 2'd3
  } sn_class_e;

  typedef enum logic [3:0] {
    REC_DUMP      = 4'h1,
    REC_TIME_MARK = 4'h2,
    REC_PEAK      = 4'h3,
    REC_SNAPSHOT  = 4'h4
  } sn_record_e;

  typedef enum logic {
    MODE_OPEN   = 1'b0,
    MODE_CLOSED = 1'b1
  } sn_loop_mode_e;

  // ---------------------------------------------------------------------------
  // Sample path
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic signed [3:0] i;
    logic signed [3:0] q;
  } sn_raw_sample_t;

  // Two-bit sample, value (sign ? -1 : +1) * (mag ? 3 : 1)
  typedef struct packed {
    logic i_sign;
    logic i_mag;
    logic q_sign;
    logic q_mag;
  } sn_q2_sample_t;

  typedef struct packed {
    logic                       valid;
    logic [SIDX_W-1:0]          index;
    sn_raw_sample_t             sample;
  } sn_fe_stream_t;

  typedef struct packed {
    logic                       valid;
    logic [SIDX_W-1:0]          index;
    sn_q2_sample_t              sample;
    logic                       blank;
  } sn_im_stream_t;

  // Ring read: the request is held until the response names its word
  typedef struct packed {
    logic                       valid;
    logic [RING_WIDX_W-1:0]     word;
  } sn_ring_rd_req_t;

  typedef struct packed {
    logic                       valid;
    logic [RING_WIDX_W-1:0]     word;
    logic                       overrun;
    logic                       error;
    logic [RING_BLANK_W-1:0]    blank;
    logic [RING_WORD_W-1:0]     data;
  } sn_ring_rd_rsp_t;

  // ---------------------------------------------------------------------------
  // Time base and measurement epochs
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                               valid;
    logic [15:0]                        seq;
    logic [TICK_W-1:0]                  tick;
    logic [NUM_BANDS-1:0][SIDX_W-1:0]   sample;
  } sn_meas_epoch_t;

  typedef struct packed {
    logic                               valid;
    logic [15:0]                        seq;
    logic                               rising;
    logic [TICK_W-1:0]                  tick;
    logic [NUM_BANDS-1:0][SIDX_W-1:0]   sample;
  } sn_time_mark_t;

  // ---------------------------------------------------------------------------
  // Register settings and status of the sample path
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [4:0]                 hist_window_log2;
    logic                       agc_enable;
    logic [15:0]                agc_target;
    logic [3:0]                 agc_shift;
    logic [GAIN_W-1:0]          agc_gain_manual;
  } sn_fe_cfg_t;

  typedef struct packed {
    logic                       cadence_clear;
    logic                       hist_restart;
  } sn_fe_cmd_t;

  localparam int unsigned HIST_BINS = 16;
  localparam int unsigned HIST_W    = 24;

  typedef struct packed {
    logic                               started;
    logic                               cadence_error;
    logic [GAIN_W-1:0]                  gain;
    logic [SIDX_W-1:0]                  sample_index;
    logic [15:0]                        hist_seq;
    logic [HIST_BINS-1:0][HIST_W-1:0]   hist_i;
    logic [HIST_BINS-1:0][HIST_W-1:0]   hist_q;
  } sn_fe_status_t;

  localparam int unsigned NUM_NOTCHES  = 2;
  localparam int unsigned NOTCH_FREQ_W = 20;
  localparam int unsigned BLANK_COUNT_W = 32;

  typedef struct packed {
    logic                       enable;
    logic                       freeze;
    logic [2:0]                 radius;
    logic [3:0]                 step;
    logic [NOTCH_FREQ_W-1:0]    start;
  } sn_im_notch_cfg_t;

  typedef struct packed {
    logic                                   blank_enable;
    logic [3:0]                             blank_threshold;
    logic [2:0]                             blank_pre;
    logic [7:0]                             blank_post;
    sn_im_notch_cfg_t [NUM_NOTCHES-1:0]     notch;
    logic                                   rq_adaptive;
    logic [2:0]                             rq_threshold;
    logic [15:0]                            rq_target;
    logic [4:0]                             rq_window_log2;
  } sn_im_cfg_t;

  typedef struct packed {
    logic [BLANK_COUNT_W-1:0]               blank_count;
    logic [NUM_NOTCHES-1:0][NOTCH_FREQ_W-1:0] notch_freq;
    logic [NUM_NOTCHES-1:0]                 notch_converged;
    logic [2:0]                             rq_threshold;
    logic [SIDX_W-1:0]                      ring_write_index;
  } sn_im_status_t;

  typedef struct packed {
    logic                       meas_enable;
    logic [TICK_W-1:0]          meas_tick;
    logic [31:0]                meas_interval;
    logic                       pps_enable;
    logic [TICK_W-1:0]          pps_tick;
    logic [31:0]                pps_period;
    logic [31:0]                pps_width;
  } sn_meas_cfg_t;

  // ---------------------------------------------------------------------------
  // Lock page
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [15:0]                rate;
    logic [15:0]                burst;
  } sn_regulator_t;

  typedef struct packed {
    logic                                       locked;
    logic [NUM_CHANNELS-1:0]                    chan_assigned;
    logic [NUM_CHANNELS-1:0]                    chan_owner;
    logic [NUM_LANES-1:0][1:0]                  lane_owner;
    logic [NUM_LANES-1:0][LOAD_W-1:0]           lane_share_a;
    logic [NUM_LANES-1:0][LOAD_W-1:0]           lane_share_b;
    logic [NUM_BANDS-1:0]                       band_owner;
    logic                                       pps_owner;
    logic                                       meas_owner;
    logic [CODE_ADDR_W-1:0]                     code_split_data;
    logic [CODE_ADDR_W-1:0]                     code_split_pilot;
    logic [1:0][AXI_ADDR_W-1:0]                 window_base;
    logic [1:0][AXI_ADDR_W-1:0]                 window_size;
    logic [1:0][3:0]                            acq_weight;
    logic [2:0][31:0]                           regulator;
  } sn_lock_cfg_t;

  // ---------------------------------------------------------------------------
  // Events to the interrupt status registers, one set per partition
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                       access_error;
    logic                       cadence_error;
    logic                       time_mark;
    logic                       ring_overrun;
    logic                       deadline_miss;
    logic                       command_late;
    logic                       stale_drop;
    logic                       dma_ring_full;
    logic                       dma_error;
    logic                       soft_reset_done;
    logic                       acq_done;
    logic                       snapshot_done;
  } sn_events_t;

  // ---------------------------------------------------------------------------
  // Channel jobs, context beats, dumps and updates
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                       valid;
    logic [CHAN_W-1:0]          chan;
    logic [GEN_W-1:0]           gen;
    sn_part_e                   part;
    logic [BAND_W-1:0]          band;
    logic [SIDX_W-1:0]          start;
    logic [TICK_W-1:0]          deadline;
    logic                       epoch_start;
    logic [EPOCH_W-1:0]         epoch;
  } sn_job_t;

  typedef enum logic [1:0] {
    BEAT_CFG  = 2'd0,
    BEAT_LANE = 2'd1,
    BEAT_CMD  = 2'd2
  } sn_beat_e;

  typedef struct packed {
    logic                       valid;
    logic                       last;
    sn_beat_e                   kind;
    logic [3:0]                 index;
    logic [CTX_BEAT_W-1:0]      data;
  } sn_ctx_beat_t;

  // Tracking update for epoch k, applied at the start of epoch k + 2
  typedef struct packed {
    logic                       valid;
    logic                       is_null;
    logic [EPOCH_W-1:0]         epoch;
    logic [GEN_W-1:0]           gen;
    logic [31:0]                carr_rate;
    logic [31:0]                code_rate;
    logic signed [JUMP_W-1:0]   jump_sixteenths;
    logic                       sec_set;
    logic [SEC_INDEX_W-1:0]     sec_index;
  } sn_update_t;

  typedef struct packed {
    logic                       valid;
    logic [15:0]                seq;
    logic [EPOCH_W-1:0]         code_epoch;
    logic [CODE_CHIP_W-1:0]     code_chip;
    logic [CODE_FRAC_W-1:0]     code_frac;
    logic [31:0]                carr_cycles;
    logic [CARR_FRAC_W-1:0]     carr_frac;
  } sn_meas_capture_t;

  typedef struct packed {
    logic                       valid;
    logic [CHAN_W-1:0]          chan;
    logic [GEN_W-1:0]           gen;
    sn_part_e                   part;
    logic [LANE_W-1:0]          lane;
    logic [EPOCH_W-1:0]         epoch;
    sn_loop_mode_e              mode;
    logic                       saturated;
    logic                       deadline_miss;
    logic                       overrun;
    logic [SCOUNT_W-1:0]        sample_count;
    logic                       sec_on;
    logic [SIDX_W-1:0]          end_sample;
    logic [NUM_TAPS-1:0][2*ACC_W-1:0] acc;
    sn_meas_capture_t           meas;
  } sn_dump_t;

  // Lane write-back header, followed by LANE_CTX_BEATS context beats
  typedef struct packed {
    logic                       valid;
    logic [CHAN_W-1:0]          chan;
    logic [GEN_W-1:0]           gen;
    logic [LANE_W-1:0]          lane;
    logic [SIDX_W-1:0]          next_start;
    logic                       next_epoch_start;
    logic [EPOCH_W-1:0]         next_epoch;
    logic                       overrun;
    logic                       stopped;
  } sn_wb_t;

  // ---------------------------------------------------------------------------
  // Channel register access from the pages to the channel state store
  // ---------------------------------------------------------------------------
  localparam int unsigned CHAN_REG_W = 8;

  typedef struct packed {
    logic                       valid;
    logic                       write;
    sn_part_e                   part;
    logic [CHAN_W-1:0]          chan;
    logic [CHAN_REG_W-1:0]      addr;
    logic [31:0]                wdata;
  } sn_chan_req_t;

  typedef struct packed {
    logic                       ready;
    logic                       valid;
    logic                       error;
    logic [31:0]                rdata;
  } sn_chan_rsp_t;

  // ---------------------------------------------------------------------------
  // Records to memory
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                       valid;
    sn_part_e                   part;
    sn_class_e                  cls;
    logic [CHAN_W-1:0]          chan;
    logic [GEN_W-1:0]           gen;
    logic [RECORD_W-1:0]        data;
  } sn_record_t;

  // ---------------------------------------------------------------------------
  // Acquisition reads through the DMA engine
  // ---------------------------------------------------------------------------
  // One INCR burst of len + 1 beats inside one 4 KB page. The request is held
  // until acq_rd_ready; beats return in order with last on the final beat.
  typedef struct packed {
    logic                       valid;
    sn_part_e                   part;
    logic [AXI_ADDR_W-1:0]      addr;
    logic [7:0]                 len;
  } sn_acq_rd_req_t;

  // error is set on every beat of a burst refused by the window check or
  // answered with an error response.
  typedef struct packed {
    logic                       valid;
    logic [AXI_DATA_W-1:0]      data;
    logic                       last;
    logic                       error;
  } sn_acq_rd_rsp_t;

  // ---------------------------------------------------------------------------
  // AXI4-Lite subordinate and AXI4 manager
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                       awvalid;
    logic [AXIL_ADDR_W-1:0]     awaddr;
    logic [2:0]                 awprot;
    logic                       wvalid;
    logic [AXIL_DATA_W-1:0]     wdata;
    logic [AXIL_DATA_W/8-1:0]   wstrb;
    logic                       bready;
    logic                       arvalid;
    logic [AXIL_ADDR_W-1:0]     araddr;
    logic [2:0]                 arprot;
    logic                       rready;
  } sn_axil_req_t;

  typedef struct packed {
    logic                       awready;
    logic                       wready;
    logic                       bvalid;
    logic [1:0]                 bresp;
    logic                       arready;
    logic                       rvalid;
    logic [AXIL_DATA_W-1:0]     rdata;
    logic [1:0]                 rresp;
  } sn_axil_rsp_t;

  typedef struct packed {
    logic                       awvalid;
    logic [AXI_ID_W-1:0]        awid;
    logic [AXI_ADDR_W-1:0]      awaddr;
    logic [7:0]                 awlen;
    logic [2:0]                 awsize;
    logic [1:0]                 awburst;
    logic                       wvalid;
    logic [AXI_DATA_W-1:0]      wdata;
    logic [AXI_DATA_W/8-1:0]    wstrb;
    logic                       wlast;
    logic                       bready;
    logic                       arvalid;
    logic [AXI_ID_W-1:0]        arid;
    logic [AXI_ADDR_W-1:0]      araddr;
    logic [7:0]                 arlen;
    logic [2:0]                 arsize;
    logic [1:0]                 arburst;
    logic                       rready;
  } sn_axi_req_t;

  typedef struct packed {
    logic                       awready;
    logic                       wready;
    logic                       bvalid;
    logic [AXI_ID_W-1:0]        bid;
    logic [1:0]                 bresp;
    logic                       arready;
    logic                       rvalid;
    logic [AXI_ID_W-1:0]        rid;
    logic [AXI_DATA_W-1:0]      rdata;
    logic [1:0]                 rresp;
    logic                       rlast;
  } sn_axi_rsp_t;

  localparam logic [1:0] RESP_OKAY   = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

endpackage
