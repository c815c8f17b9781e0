// =============================================================================
// sn_meas.sv : measurement epochs, PPS and time marks
// =============================================================================
`include "sn_assert.svh"

module sn_meas
  import sn_pkg::*;
  import sn_build_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic           [   TICK_W-1:0]             tick_i,
    input  logic           [NUM_BANDS-1:0]             band_started_i,
    input  logic           [NUM_BANDS-1:0][TICK_W-1:0] band_tick_i,
    input  logic           [NUM_BANDS-1:0][SIDX_W-1:0] band_index_i,
    input  sn_meas_cfg_t                               cfg_i,
    input  logic           [          1:0]             mark_enable_i,
    input  logic                                       time_mark_i,
    output sn_meas_epoch_t                             epoch_o,
    output logic                                       pps_o,
    output sn_time_mark_t                              stamp_o,
    output logic           [         15:0]             mark_lost_o,
    output sn_events_t     [          1:0]             events_o
);

  // ---------------------------------------------------------------------------
  // Epochs
  // ---------------------------------------------------------------------------
  sn_meas_epoch u_epoch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tick_i        (tick_i),
      .band_started_i(band_started_i),
      .band_tick_i   (band_tick_i),
      .band_index_i  (band_index_i),
      .enable_i      (cfg_i.meas_enable),
      .first_tick_i  (cfg_i.meas_tick),
      .interval_i    (cfg_i.meas_interval),
      .epoch_o       (epoch_o)
  );

  // ---------------------------------------------------------------------------
  // PPS
  // ---------------------------------------------------------------------------
  sn_meas_pps u_pps (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .tick_i      (tick_i),
      .enable_i    (cfg_i.pps_enable),
      .first_tick_i(cfg_i.pps_tick),
      .period_i    (cfg_i.pps_period),
      .width_i     (cfg_i.pps_width),
      .pps_o       (pps_o)
  );

  // ---------------------------------------------------------------------------
  // Time marks
  // ---------------------------------------------------------------------------
  sn_time_mark_t mark;

  sn_meas_mark u_mark (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tick_i        (tick_i),
      .band_started_i(band_started_i),
      .band_tick_i   (band_tick_i),
      .band_index_i  (band_index_i),
      .time_mark_i   (time_mark_i),
      .mark_o        (mark),
      .lost_o        (mark_lost_o)
  );

  assign stamp_o = mark;

  always_comb begin
    events_o = '0;
    for (int p = 0; p < 2; p++) begin
      events_o[p].time_mark = mark.valid && mark_enable_i[p];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT_KNOWN(MarkEnableKnown, mark_enable_i)
  `SN_ASSERT(EpochHeldWhileEnabled, cfg_i.meas_enable && $past(cfg_i.meas_enable) && $past
                                    (epoch_o.valid) |-> epoch_o.valid)

endmodule
