// =============================================================================
// sn_acq_pkg.sv : acquisition engine types and widths
// =============================================================================
package sn_acq_pkg;

  import sn_pkg::*;

  // ---------------------------------------------------------------------------
  // Transform geometry
  // ---------------------------------------------------------------------------
  localparam int unsigned FFT_LOG2_MIN  = 10;
  localparam int unsigned FFT_LOG2_MAX  = 14;
  localparam int unsigned FFT_POINTS    = 1 << FFT_LOG2_MAX;
  localparam int unsigned FFT_STAGES    = FFT_LOG2_MAX;
  localparam int unsigned FFT_PAIRS     = FFT_STAGES / 2;
  localparam int unsigned FFT_DATA_W    = 16;
  localparam int unsigned FFT_INPUT_MAX = 14;
  localparam int unsigned FFT_INDEX_W   = FFT_LOG2_MAX;
  localparam int unsigned FFT_COUNT_W   = FFT_LOG2_MAX + 2;
  localparam int unsigned FFT_LAT_W     = FFT_COUNT_W + 1;
  localparam int unsigned TWIDDLE_W     = 16;
  localparam int unsigned TWIDDLE_FRAC  = 14;
  localparam int unsigned TWIDDLE_OCT   = 2048;

  // Delay lines this short are flops, longer ones are SRAM
  localparam int unsigned FFT_RAM_MIN_DEPTH = 64;

  // Clocks from the input of a stage to its output register
  localparam int unsigned FFT_BF_LAT     = 1;
  localparam int unsigned FFT_ROTATE_LAT = 5;
  localparam int unsigned FFT_INPUT_LAT  = 1;

  typedef logic [3:0] sn_acq_log2_t;
  typedef logic [3:0] sn_acq_scale_t;

  typedef struct packed {
    logic signed [FFT_DATA_W-1:0] re;
    logic signed [FFT_DATA_W-1:0] im;
  } sn_acq_cplx_t;

  typedef struct packed {
    logic                   inverse;
    sn_acq_scale_t          scale;
  } sn_acq_frame_t;

  // ---------------------------------------------------------------------------
  // Engine limits
  // ---------------------------------------------------------------------------
  localparam int unsigned ACQ_QUEUE_DEPTH  = 4;
  localparam int unsigned ACQ_BLOCKS_MAX   = 16;
  localparam int unsigned ACQ_BINS_W       = 10;
  localparam int unsigned ACQ_QUANTUM      = 16;
  localparam int unsigned ACQ_DEFICIT_W    = 9;
  localparam int unsigned ACQ_BURST_BEATS  = 8;
  localparam int unsigned ACQ_FIFO_BEATS   = 16;
  localparam int unsigned ACQ_POWER_SHIFT  = 4;
  localparam int unsigned ACQ_NOISE_W      = 56;
  localparam int unsigned ACQ_PEAKS        = 4;
  localparam int unsigned ACQ_REPLICA_UNIT = 256;
  localparam int unsigned ACQ_CODE_SCALE   = 13;
  localparam int unsigned ACQ_MIX_BITS     = 6;
  localparam int unsigned ACQ_RATE_MIN_MSB = 24;

  typedef enum logic [1:0] {
    SIGNAL_BPSK       = 2'd0,
    SIGNAL_BOC11      = 2'd1,
    SIGNAL_CBOC_DATA  = 2'd2,
    SIGNAL_CBOC_PILOT = 2'd3
  } sn_acq_signal_e;

  typedef enum logic [2:0] {
    ACQ_DONE         = 3'd0,
    ACQ_READ_ERROR   = 3'd1,
    ACQ_SNAPSHOT_END = 3'd2,
    ACQ_CODE_ERROR   = 3'd3
  } sn_acq_status_e;

  typedef enum logic [2:0] {
    REFUSE_NONE   = 3'd0,
    REFUSE_FULL   = 3'd1,
    REFUSE_SIZE   = 3'd2,
    REFUSE_BLOCKS = 3'd3,
    REFUSE_RATE   = 3'd4,
    REFUSE_BINS   = 3'd5,
    REFUSE_REGION = 3'd6
  } sn_acq_refuse_e;

  // ---------------------------------------------------------------------------
  // Job
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [15:0]                tag;
    logic [AXI_ADDR_W-1:0]      snapshot_addr;
    logic [23:0]                snapshot_beats;
    logic                       code_pilot;
    logic [CODE_ADDR_W-1:0]     code_addr;
    logic [13:0]                code_length;
    sn_acq_signal_e             signal;
    sn_acq_log2_t               log2_points;
    logic [31:0]                carrier_rate;
    logic [31:0]                resample_rate;
    logic [31:0]                code_rate;
    logic signed [13:0]         doppler_first;
    logic [7:0]                 doppler_step;
    logic [ACQ_BINS_W-1:0]      doppler_bins;
    logic [4:0]                 coherent;
    logic [4:0]                 noncoherent;
    logic [31:0]                threshold;
  } sn_acq_job_t;

  typedef struct packed {
    logic [31:0]                value;
    logic [FFT_INDEX_W-1:0]     delay;
    logic [ACQ_BINS_W-1:0]      bin;
  } sn_acq_peak_t;

  typedef struct packed {
    logic [ACQ_PEAKS-1:0]       valid;
    sn_acq_peak_t [ACQ_PEAKS-1:0] peak;
    logic [ACQ_NOISE_W-1:0]     noise;
  } sn_acq_peaks_t;

  typedef struct packed {
    logic [2:0]                 queued;
    logic                       active;
    logic [31:0]                bins_served;
    logic [31:0]                jobs_done;
  } sn_acq_part_status_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [FFT_INDEX_W-1:0] bit_reverse(input logic [FFT_INDEX_W-1:0] index,
                                                         input sn_acq_log2_t log2_points);
    logic [FFT_INDEX_W-1:0] reversed;
    reversed = '0;
    for (int unsigned b = 0; b < FFT_INDEX_W; b++) begin
      reversed[FFT_INDEX_W-1-b] = index[b];
    end
    return reversed >> (FFT_INDEX_W - 32'(log2_points));
  endfunction

  function automatic logic [4:0] bit_length(input logic [31:0] value);
    logic [4:0] length;
    length = '0;
    for (int unsigned b = 0; b < 32; b++) begin
      if (value[b]) length = 5'(b + 1);
    end
    return length;
  endfunction

endpackage
