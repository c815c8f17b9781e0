// =============================================================================
// sn_build_pkg.sv : build parameters, large build
// =============================================================================
package sn_build_pkg;

  localparam bit          BUILD_SMALL  = 1'b0;
  localparam int unsigned NUM_BANDS    = 4;
  localparam int unsigned NUM_LANES    = 4;
  localparam int unsigned NUM_CHANNELS = 128;
  localparam int unsigned CODE_WORDS   = 6144;

  // Band order: L1/E1, L2, E5, E6
  localparam int unsigned BAND_RATE_DIV  [NUM_BANDS] = '{4, 4, 2, 4};
  localparam int unsigned RING_WORDS_LOG2[NUM_BANDS] = '{10, 10, 11, 10};

endpackage
