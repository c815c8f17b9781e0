// =============================================================================
// sn_im.sv : interference stages and requantizer of one band
// =============================================================================
`include "sn_assert.svh"

module sn_im
  import sn_pkg::*;
  import sn_fe_pkg::*;
  import sn_im_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  sn_fe_stream_t              stream_i,
    input  sn_im_cfg_t                 cfg_i,
    input  logic          [SIDX_W-1:0] ring_write_index_i,
    output sn_im_status_t              status_o,
    output sn_im_stream_t              stream_o
);

  // ---------------------------------------------------------------------------
  // Pulse blanker
  // ---------------------------------------------------------------------------
  sn_im_raw_t                     blanked;
  logic       [BLANK_COUNT_W-1:0] blank_count;

  sn_im_blank u_blank (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .stream_i   (stream_i),
      .enable_i   (cfg_i.blank_enable),
      .threshold_i(cfg_i.blank_threshold),
      .pre_i      (cfg_i.blank_pre),
      .post_i     (cfg_i.blank_post),
      .count_o    (blank_count),
      .stream_o   (blanked)
  );

  // ---------------------------------------------------------------------------
  // Notches
  // ---------------------------------------------------------------------------
  sn_im_raw_t [NUM_NOTCHES:0]                   notch_stream;
  logic       [NUM_NOTCHES-1:0][NOTCH_FREQ_W-1:0] notch_freq;
  logic       [NUM_NOTCHES-1:0]                   notch_converged;

  assign notch_stream[0] = blanked;

  for (genvar n = 0; n < NUM_NOTCHES; n++) begin : g_notch
    sn_im_notch u_notch (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .stream_i   (notch_stream[n]),
        .cfg_i      (cfg_i.notch[n]),
        .freq_o     (notch_freq[n]),
        .converged_o(notch_converged[n]),
        .stream_o   (notch_stream[n+1])
    );
  end

  // ---------------------------------------------------------------------------
  // Requantizer
  // ---------------------------------------------------------------------------
  sn_im_code_t                        cleaned;
  logic          [RQ_THRESHOLD_W-1:0] threshold;

  always_comb begin
    cleaned.valid    = notch_stream[NUM_NOTCHES].valid;
    cleaned.index    = notch_stream[NUM_NOTCHES].index;
    cleaned.sample.i = value_to_code(notch_stream[NUM_NOTCHES].value.i);
    cleaned.sample.q = value_to_code(notch_stream[NUM_NOTCHES].value.q);
    cleaned.blank    = notch_stream[NUM_NOTCHES].blank;
  end

  sn_im_rq u_rq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .stream_i     (cleaned),
      .adaptive_i   (cfg_i.rq_adaptive),
      .threshold_i  (cfg_i.rq_threshold),
      .target_i     (cfg_i.rq_target),
      .window_log2_i(clamp_window_log2(cfg_i.rq_window_log2)),
      .threshold_o  (threshold),
      .stream_o     (stream_o)
  );

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  always_comb begin
    status_o                  = '0;
    status_o.blank_count      = blank_count;
    status_o.notch_freq       = notch_freq;
    status_o.notch_converged  = notch_converged;
    status_o.rq_threshold     = threshold;
    status_o.ring_write_index = ring_write_index_i;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  localparam int unsigned CHAIN_CYCLES = 3 + NUM_NOTCHES * NOTCH_LATENCY;

  `SN_ASSERT_KNOWN(StreamValidKnown, stream_i.valid)
  `SN_ASSERT(IndexFollows, stream_o.valid |-> stream_o.index + SIDX_W'(BLANK_DELAY)
                           == $past(stream_i.index, CHAIN_CYCLES))

endmodule
