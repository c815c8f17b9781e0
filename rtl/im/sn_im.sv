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
  // Blanker and notches
  // ---------------------------------------------------------------------------
  // The pulse blanker and the two notch filters are not built yet, so samples
  // reach the requantizer unchanged with the blank flag clear. Each stage will
  // take and pass an sn_im_raw_t here, in that order.
  sn_im_raw_t notched;

  always_comb begin
    notched.valid  = stream_i.valid;
    notched.index  = stream_i.index;
    notched.sample = stream_i.sample;
    notched.blank  = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Requantizer
  // ---------------------------------------------------------------------------
  logic [RQ_THRESHOLD_W-1:0] threshold;

  sn_im_rq u_rq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .stream_i     (notched),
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
    status_o.rq_threshold     = threshold;
    status_o.ring_write_index = ring_write_index_i;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT_KNOWN(StreamValidKnown, stream_i.valid)
  `SN_ASSERT(OutputFollowsInput, stream_o.valid == $past(stream_i.valid && rst_ni))

endmodule
