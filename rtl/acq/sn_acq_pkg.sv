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
  localparam int unsigned FFT_ROTATE_LAT = 4;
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

endpackage
