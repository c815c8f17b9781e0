// =============================================================================
// sn_fe_pkg.sv : sample window arithmetic of the sample path
// =============================================================================
package sn_fe_pkg;

  import sn_pkg::*;

  // ---------------------------------------------------------------------------
  // Windows
  // ---------------------------------------------------------------------------
  localparam int unsigned WINDOW_LOG2_W   = 5;
  localparam int unsigned WINDOW_LOG2_MIN = 4;
  localparam int unsigned WINDOW_LOG2_MAX = 23;

  // Fractions are in units of 2**-16 of the components counted
  localparam int unsigned FRACTION_LOG2   = 16;

  // Updates take effect at this offset into the next window
  localparam int unsigned APPLY_OFFSET    = 3;

  // Component count of a window and its fraction, without overflow
  localparam int unsigned COUNT_W    = HIST_W + 2;
  localparam int unsigned FRACTION_W = COUNT_W + FRACTION_LOG2 - 1 - WINDOW_LOG2_MIN;

  function automatic logic [WINDOW_LOG2_W-1:0] clamp_window_log2(
      logic [WINDOW_LOG2_W-1:0] value);
    if (value < WINDOW_LOG2_W'(WINDOW_LOG2_MIN)) begin
      return WINDOW_LOG2_W'(WINDOW_LOG2_MIN);
    end
    if (value > WINDOW_LOG2_W'(WINDOW_LOG2_MAX)) begin
      return WINDOW_LOG2_W'(WINDOW_LOG2_MAX);
    end
    return value;
  endfunction

  // Count of 2 * 2**log2 components scaled to a fraction of 2**16
  function automatic logic [FRACTION_W-1:0] count_fraction(logic [COUNT_W-1:0] count,
                                                           logic [WINDOW_LOG2_W-1:0] log2);
    logic [FRACTION_W-1:0] wide;
    wide = FRACTION_W'(count);
    if (log2 <= WINDOW_LOG2_W'(FRACTION_LOG2 - 1)) begin
      return wide << (WINDOW_LOG2_W'(FRACTION_LOG2 - 1) - log2);
    end
    return wide >> (log2 - WINDOW_LOG2_W'(FRACTION_LOG2 - 1));
  endfunction

  // Index offset within a window of 2**log2 samples
  function automatic logic [WINDOW_LOG2_MAX-1:0] window_offset(
      logic [WINDOW_LOG2_MAX-1:0] index, logic [WINDOW_LOG2_W-1:0] log2);
    return index & window_last(log2);
  endfunction

  // Offset of the last sample of a window
  function automatic logic [WINDOW_LOG2_MAX-1:0] window_last(logic [WINDOW_LOG2_W-1:0] log2);
    return ~({WINDOW_LOG2_MAX{1'b1}} << log2);
  endfunction

endpackage
