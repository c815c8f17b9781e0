// =============================================================================
// sn_fe_band.sv : ingress, histograms and gain loop of one band
// =============================================================================
`include "sn_assert.svh"

module sn_fe_band
  import sn_pkg::*;
  import sn_build_pkg::*;
  import sn_fe_pkg::*;
#(
    parameter int unsigned BAND = 0
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        valid_i,
    input  sn_raw_sample_t              sample_i,
    input  logic           [TICK_W-1:0] tick_i,
    input  sn_fe_cfg_t                  cfg_i,
    input  sn_fe_cmd_t                  cmd_i,
    output logic           [GAIN_W-1:0] gain_o,
    output sn_fe_status_t               status_o,
    output logic                        cadence_set_o,
    output sn_fe_stream_t               stream_o,
    output logic           [TICK_W-1:0] last_tick_o,
    output logic           [SIDX_W-1:0] last_index_o
);

  logic [WINDOW_LOG2_W-1:0] window_log2;

  assign window_log2 = clamp_window_log2(cfg_i.hist_window_log2);

  // ---------------------------------------------------------------------------
  // Ingress
  // ---------------------------------------------------------------------------
  // verilator lint_off UNUSEDSIGNAL
  // The window logic uses only the low bits of the next index.
  logic [SIDX_W-1:0] next_index;
  // verilator lint_on UNUSEDSIGNAL
  logic [SIDX_W-1:0] accepted;
  logic              started;
  logic              cadence_error;

  sn_fe_ingress #(
      .RATE_DIV(BAND_RATE_DIV[BAND])
  ) u_ingress (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .valid_i        (valid_i),
      .sample_i       (sample_i),
      .tick_i         (tick_i),
      .cadence_clear_i(cmd_i.cadence_clear),
      .stream_o       (stream_o),
      .next_index_o   (next_index),
      .accepted_o     (accepted),
      .last_tick_o    (last_tick_o),
      .last_index_o   (last_index_o),
      .started_o      (started),
      .cadence_error_o(cadence_error),
      .cadence_set_o  (cadence_set_o)
  );

  // ---------------------------------------------------------------------------
  // Histograms
  // ---------------------------------------------------------------------------
  logic [    HIST_BINS-1:0][HIST_W-1:0] hist_i;
  logic [    HIST_BINS-1:0][HIST_W-1:0] hist_q;
  logic [             15:0]             hist_seq;
  logic                                 publish;
  logic [WINDOW_LOG2_W-1:0]             publish_log2;

  sn_fe_hist u_hist (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .stream_i      (stream_o),
      .window_log2_i (window_log2),
      .restart_i     (cmd_i.hist_restart),
      .hist_i_o      (hist_i),
      .hist_q_o      (hist_q),
      .seq_o         (hist_seq),
      .publish_o     (publish),
      .publish_log2_o(publish_log2)
  );

  // ---------------------------------------------------------------------------
  // Gain loop
  // ---------------------------------------------------------------------------
  sn_fe_agc u_agc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (cfg_i.agc_enable),
      .target_i      (cfg_i.agc_target),
      .shift_i       (cfg_i.agc_shift),
      .gain_manual_i (cfg_i.agc_gain_manual),
      .publish_i     (publish),
      .publish_log2_i(publish_log2),
      .hist_i_i      (hist_i),
      .hist_q_i      (hist_q),
      .valid_i       (valid_i),
      .next_index_i  (next_index[WINDOW_LOG2_MAX-1:0]),
      .window_log2_i (window_log2),
      .gain_o        (gain_o)
  );

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  always_comb begin
    status_o               = '0;
    status_o.started       = started;
    status_o.cadence_error = cadence_error;
    status_o.gain          = gain_o;
    status_o.sample_index  = accepted;
    status_o.hist_seq      = hist_seq;
    status_o.hist_i        = hist_i;
    status_o.hist_q        = hist_q;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_STATIC_ASSERT(BandInRange, BAND < NUM_BANDS)

  `SN_ASSERT_KNOWN(GainKnown, gain_o)
  `SN_ASSERT(StartedBeforeStream, stream_o.valid |-> started)

endmodule
