// =============================================================================
// sn_im_pkg.sv : interference stage types and constants
// =============================================================================
package sn_im_pkg;

  import sn_pkg::*;

  // ---------------------------------------------------------------------------
  // Stage samples
  // ---------------------------------------------------------------------------
  // Components are in sixteenths of a code step, so code v enters as 16v + 8.
  localparam int unsigned VALUE_W    = 10;
  localparam int unsigned VALUE_FRAC = 4;

  typedef logic signed [VALUE_W-1:0] sn_im_value_t;

  typedef struct packed {
    sn_im_value_t i;
    sn_im_value_t q;
  } sn_im_complex_t;

  typedef struct packed {
    logic              valid;
    logic [SIDX_W-1:0] index;
    sn_im_complex_t    value;
    logic              blank;
  } sn_im_raw_t;

  // Requantizer input, codes again
  typedef struct packed {
    logic              valid;
    logic [SIDX_W-1:0] index;
    sn_raw_sample_t    sample;
    logic              blank;
  } sn_im_code_t;

  // ---------------------------------------------------------------------------
  // Blanker
  // ---------------------------------------------------------------------------
  localparam int unsigned BLANK_DELAY = 7;

  // ---------------------------------------------------------------------------
  // Notch
  // ---------------------------------------------------------------------------
  localparam int unsigned STATE_W       = 20;
  localparam int unsigned COEFF_W       = 11;
  localparam int unsigned COEFF_FRAC    = 10;
  localparam int unsigned PHASE_W       = 9;
  localparam int unsigned RADIUS_BASE   = 2;
  localparam int unsigned GRADIENT_LAG  = 3;
  localparam int unsigned CONVERGE_LOG2 = 10;
  localparam int unsigned CONVERGE_BAND = 64;
  localparam int unsigned NOTCH_LATENCY = 3;

  // ---------------------------------------------------------------------------
  // Requantizer threshold
  // ---------------------------------------------------------------------------
  localparam int unsigned RQ_THRESHOLD_W = 3;

  localparam logic [RQ_THRESHOLD_W-1:0] RQ_THRESHOLD_RESET = 3'd2;
  localparam logic [RQ_THRESHOLD_W-1:0] RQ_THRESHOLD_MIN   = 3'd1;
  localparam logic [RQ_THRESHOLD_W-1:0] RQ_THRESHOLD_MAX   = 3'd7;

  // Dead band around the target, one sixteenth in units of 2**-16
  localparam int unsigned RQ_DEAD_BAND = 4096;

  // ---------------------------------------------------------------------------
  // Conversions
  // ---------------------------------------------------------------------------
  function automatic sn_im_value_t code_to_value(logic signed [3:0] code);
    return sn_im_value_t'($signed({code, 4'b1000}));
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // The fraction bits are dropped on purpose, which floors the value to a code.
  function automatic logic signed [3:0] value_to_code(sn_im_value_t value);
    logic signed [VALUE_W-VALUE_FRAC-1:0] whole;
    whole = value[VALUE_W-1:VALUE_FRAC];
    if (whole < -8) begin
      return 4'sh8;
    end
    if (whole > 7) begin
      return 4'sh7;
    end
    return whole[3:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
