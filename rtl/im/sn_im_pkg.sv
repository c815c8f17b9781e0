// =============================================================================
// sn_im_pkg.sv : interference stage types and requantizer constants
// =============================================================================
package sn_im_pkg;

  import sn_pkg::*;

  // Sample between the interference stages, ahead of requantization
  typedef struct packed {
    logic              valid;
    logic [SIDX_W-1:0] index;
    sn_raw_sample_t    sample;
    logic              blank;
  } sn_im_raw_t;

  // ---------------------------------------------------------------------------
  // Requantizer threshold
  // ---------------------------------------------------------------------------
  localparam int unsigned RQ_THRESHOLD_W = 3;

  localparam logic [RQ_THRESHOLD_W-1:0] RQ_THRESHOLD_RESET = 3'd2;
  localparam logic [RQ_THRESHOLD_W-1:0] RQ_THRESHOLD_MIN   = 3'd1;
  localparam logic [RQ_THRESHOLD_W-1:0] RQ_THRESHOLD_MAX   = 3'd7;

  // Dead band around the target, one sixteenth in units of 2**-16
  localparam int unsigned RQ_DEAD_BAND = 4096;

endpackage
