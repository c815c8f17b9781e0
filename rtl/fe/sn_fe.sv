// =============================================================================
// sn_fe.sv : band ingress and core tick counter
// =============================================================================
`include "sn_assert.svh"

module sn_fe
  import sn_pkg::*;
  import sn_build_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic           [NUM_BANDS-1:0]             band_valid_i,
    input  sn_raw_sample_t [NUM_BANDS-1:0]             band_sample_i,
    output logic           [NUM_BANDS-1:0][GAIN_W-1:0] gain_o,
    input  sn_fe_cfg_t     [NUM_BANDS-1:0]             cfg_i,
    input  sn_fe_cmd_t     [NUM_BANDS-1:0]             cmd_i,
    input  logic           [NUM_BANDS-1:0]             band_owner_i,
    output sn_fe_status_t  [NUM_BANDS-1:0]             status_o,
    output sn_events_t     [          1:0]             events_o,
    output sn_fe_stream_t  [NUM_BANDS-1:0]             stream_o,
    output logic           [   TICK_W-1:0]             tick_o,
    output logic           [NUM_BANDS-1:0][TICK_W-1:0] last_tick_o,
    output logic           [NUM_BANDS-1:0][SIDX_W-1:0] last_index_o
);

  // ---------------------------------------------------------------------------
  // Tick counter
  // ---------------------------------------------------------------------------
  logic [TICK_W-1:0] tick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_q <= '0;
    end else begin
      tick_q <= tick_q + TICK_W'(1);
    end
  end

  assign tick_o = tick_q;

  // ---------------------------------------------------------------------------
  // Bands
  // ---------------------------------------------------------------------------
  logic [NUM_BANDS-1:0] cadence_set;

  for (genvar b = 0; b < NUM_BANDS; b++) begin : g_band
    sn_fe_band #(
        .BAND(b)
    ) u_band (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .valid_i      (band_valid_i[b]),
        .sample_i     (band_sample_i[b]),
        .tick_i       (tick_q),
        .cfg_i        (cfg_i[b]),
        .cmd_i        (cmd_i[b]),
        .gain_o       (gain_o[b]),
        .status_o     (status_o[b]),
        .cadence_set_o(cadence_set[b]),
        .stream_o     (stream_o[b]),
        .last_tick_o  (last_tick_o[b]),
        .last_index_o (last_index_o[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Cadence events to the band owner
  // ---------------------------------------------------------------------------
  logic [1:0] cadence_event;

  always_comb begin
    cadence_event = '0;
    for (int b = 0; b < NUM_BANDS; b++) begin
      if (cadence_set[b]) begin
        cadence_event[band_owner_i[b]] = 1'b1;
      end
    end
  end

  always_comb begin
    events_o = '0;
    for (int p = 0; p < 2; p++) begin
      events_o[p].cadence_error = cadence_event[p];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT_KNOWN(BandValidKnown, band_valid_i)
  `SN_ASSERT(TickAdvances, tick_q != '0 |-> tick_q == $past(tick_q) + TICK_W'(1))

endmodule
