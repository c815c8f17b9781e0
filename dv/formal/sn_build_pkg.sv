// =============================================================================
// sn_build_pkg.sv : build parameters for proofs, two lanes and four channels
// =============================================================================
package sn_build_pkg;

  localparam bit          BUILD_SMALL  = 1'b1;
  localparam int unsigned NUM_BANDS    = 2;
  localparam int unsigned NUM_LANES    = 2;
  localparam int unsigned NUM_CHANNELS = 4;
  localparam int unsigned CODE_WORDS   = 3072;

  // Band order: L1/E1, L5/E5a
  localparam int unsigned BAND_RATE_DIV  [NUM_BANDS] = '{4, 4};
  localparam int unsigned RING_WORDS_LOG2[NUM_BANDS] = '{10, 10};

endpackage
