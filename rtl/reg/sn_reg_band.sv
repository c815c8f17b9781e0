// =============================================================================
// sn_reg_band.sv : band block read words of a partition page
// =============================================================================
`include "sn_assert.svh"

module sn_reg_band
  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_reg_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  sn_reg_addr_t                  addr_i,
    input  sn_reg_addr_t                  addr_next_i,
    input  logic          [NUM_BANDS-1:0] bands_owned_i,
    input  sn_fe_cfg_t    [NUM_BANDS-1:0] fe_cfg_i,
    input  sn_im_cfg_t    [NUM_BANDS-1:0] im_cfg_i,
    input  sn_fe_status_t [NUM_BANDS-1:0] fe_status_i,
    input  sn_im_status_t [NUM_BANDS-1:0] im_status_i,
    input  logic          [         31:0] latch_i,
    output logic                          mapped_o,
    output logic                          allowed_o,
    output logic                          shared_o,
    output logic          [         31:0] rdata_o,
    output logic                          latch_load_o,
    output logic          [         31:0] latch_value_o
);

  localparam int unsigned BAND_IDX_W = (NUM_BANDS > 1) ? $clog2(NUM_BANDS) : 1;
  localparam int unsigned QUARTERS = 4;
  localparam int unsigned BINS = 16;
  localparam int unsigned SAMPLE_BIN = 32'(BAND_SAMPLE_LO[5:2]);
  localparam int unsigned RING_BIN = 32'(BAND_RING_WIDX_LO[5:2]);

  // ---------------------------------------------------------------------------
  // Word kinds
  // ---------------------------------------------------------------------------
  logic [           7:0] offset;
  logic [    BAND_W-1:0] band_field;
  logic [BAND_IDX_W-1:0] band;
  logic                  band_exists;
  logic                  setting;
  logic                  latch_read;
  logic                  low_word;
  logic                  hist;

  assign offset       = addr_i[7:0];
  assign band_field   = addr_i[8+:BAND_W];
  assign band         = addr_i[8+:BAND_IDX_W];
  assign band_exists  = 32'(band_field) < NUM_BANDS;

  assign setting      = offset < BAND_IM_NOTCH + 8'h08;
  assign latch_read   = (offset == BAND_SAMPLE_HI) || (offset == BAND_RING_WIDX_HI);
  assign low_word     = (offset == BAND_SAMPLE_LO) || (offset == BAND_RING_WIDX_LO);
  assign hist         = (offset[7:6] == BAND_HIST_I[7:6]) || (offset[7:6] == BAND_HIST_Q[7:6]);

  // Every word below the histograms is mapped, the top quarter is not
  assign mapped_o     = band_exists && ((offset < BAND_HIST_I) || hist);
  assign allowed_o    = !setting || bands_owned_i[band];
  assign shared_o     = setting;
  assign latch_load_o = low_word;

  // ---------------------------------------------------------------------------
  // Registered decodes
  // ---------------------------------------------------------------------------
  // The band, quarter and bin of the next address are decoded one-hot into
  // flops, and every band has its own quarter and bin flops. A word is then
  // picked by AND-OR terms of flop outputs, so no address bit reaches the
  // status words and no decode line drives more than one band's word bits.
  // The keep attribute stops synthesis from merging the equal flops.
  logic [NUM_BANDS-1:0]               band_hit_q;
  logic [NUM_BANDS-1:0][QUARTERS-1:0] quarter_q;
  logic [NUM_BANDS-1:0][    BINS-1:0] bin_q;

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      band_hit_q <= NUM_BANDS'(1);
      quarter_q  <= {NUM_BANDS{QUARTERS'(1)}};
      bin_q      <= {NUM_BANDS{BINS'(1)}};
    end else begin
      for (int b = 0; b < NUM_BANDS; b++) begin
        band_hit_q[b] <= addr_next_i[8+:BAND_IDX_W] == BAND_IDX_W'(b);
        quarter_q[b]  <= QUARTERS'(1) << addr_next_i[7:6];
        bin_q[b]      <= BINS'(1) << addr_next_i[5:2];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Words of each band
  // ---------------------------------------------------------------------------
  logic [NUM_BANDS-1:0][31:0] band_word;
  logic [NUM_BANDS-1:0][31:0] band_high;

  for (genvar b = 0; b < NUM_BANDS; b++) begin : g_band
    logic          [QUARTERS-1:0][BINS-1:0][31:0] value;
    logic          [QUARTERS-1:0][    31:0]       part;
    sn_fe_cfg_t                                   fe_cfg;
    sn_im_cfg_t                                   im_cfg;
    sn_fe_status_t                                fe_status;
    sn_im_status_t                                im_status;

    assign fe_cfg    = fe_cfg_i[b];
    assign im_cfg    = im_cfg_i[b];
    assign fe_status = fe_status_i[b];
    assign im_status = im_status_i[b];

    // Words by quarter and bin, the latched upper halves left at zero
    always_comb begin
      value = '0;
      value[0][BAND_FE_CTRL[5:2]] = {
        8'h00,
        fe_cfg.agc_gain_manual,
        fe_cfg.agc_shift,
        3'b000,
        fe_cfg.agc_enable,
        3'b000,
        fe_cfg.hist_window_log2
      };
      value[0][BAND_FE_AGC_TARGET[5:2]] = {16'h0000, fe_cfg.agc_target};
      value[0][BAND_IM_CTRL[5:2]] = {
        19'h00000, im_cfg.rq_window_log2, 3'b000, im_cfg.rq_adaptive, 1'b0, im_cfg.rq_threshold
      };
      value[0][BAND_IM_TARGET[5:2]] = {16'h0000, im_cfg.rq_target};
      value[0][BAND_IM_BLANK[5:2]] = {
        8'h00,
        im_cfg.blank_post,
        5'h00,
        im_cfg.blank_pre,
        im_cfg.blank_threshold,
        3'b000,
        im_cfg.blank_enable
      };
      for (int n = 0; n < NUM_NOTCHES; n++) begin
        value[0][32'(BAND_IM_NOTCH[5:2])+n] = {
          im_cfg.notch[n].start,
          im_cfg.notch[n].step,
          1'b0,
          im_cfg.notch[n].radius,
          2'b00,
          im_cfg.notch[n].freeze,
          im_cfg.notch[n].enable
        };
        value[0][32'(BAND_IM_NOTCH_STATUS[5:2])+n] = {
          im_status.notch_converged[n], 11'h000, im_status.notch_freq[n]
        };
      end
      value[0][BAND_IM_BLANK_COUNT[5:2]] = im_status.blank_count;
      value[0][BAND_FE_STATUS[5:2]] = {
        fe_status.hist_seq,
        fe_status.gain,
        1'b0,
        im_status.rq_threshold,
        2'b00,
        fe_status.cadence_error,
        fe_status.started
      };
      value[0][SAMPLE_BIN] = fe_status.sample_index[31:0];
      value[0][RING_BIN] = im_status.ring_write_index[31:0];
      for (int i = 0; i < HIST_BINS; i++) begin
        value[BAND_HIST_I[7:6]][i] = 32'(fe_status.hist_i[i]);
        value[BAND_HIST_Q[7:6]][i] = 32'(fe_status.hist_q[i]);
      end
    end

    // Bin first, then quarter
    always_comb begin
      part = '0;
      for (int q = 0; q < QUARTERS; q++) begin
        for (int k = 0; k < BINS; k++) begin
          part[q] = part[q] | ({32{bin_q[b][k]}} & value[q][k]);
        end
      end
      band_word[b] = '0;
      for (int q = 0; q < QUARTERS; q++) begin
        band_word[b] = band_word[b] | ({32{quarter_q[b][q]}} & part[q]);
      end
      band_high[b] = {32{quarter_q[b][0]}} & (
          ({32{bin_q[b][SAMPLE_BIN]}} & 32'(fe_status.sample_index[SIDX_W-1:32])) |
          ({32{bin_q[b][RING_BIN]}} & 32'(im_status.ring_write_index[SIDX_W-1:32])));
    end

    `SN_ASSERT(QuarterMatchesAddress, quarter_q[b] == QUARTERS'(1) << addr_i[7:6])
    `SN_ASSERT(BinMatchesAddress, bin_q[b] == BINS'(1) << addr_i[5:2])
  end

  // ---------------------------------------------------------------------------
  // Band select
  // ---------------------------------------------------------------------------
  logic [31:0] word;

  always_comb begin
    word          = '0;
    latch_value_o = '0;
    for (int b = 0; b < NUM_BANDS; b++) begin
      word          = word | ({32{band_hit_q[b]}} & band_word[b]);
      latch_value_o = latch_value_o | ({32{band_hit_q[b]}} & band_high[b]);
    end
  end

  assign rdata_o = latch_read ? latch_i : word;

  // The band copy feeds only the offset and band fields, and the next address
  // only the decodes
  logic unused_address;

  assign unused_address = ^{
    addr_i[AXIL_ADDR_W-1:8+BAND_W],
    offset[1:0],
    addr_next_i[AXIL_ADDR_W-1:8+BAND_IDX_W],
    addr_next_i[1:0]
  };

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT(BandMatchesAddress, $onehot(band_hit_q) && band_hit_q[band])
  `SN_ASSERT(SettingsShared, setting |-> !latch_read && !low_word && !hist)

endmodule
