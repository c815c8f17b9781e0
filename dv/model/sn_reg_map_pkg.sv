// =============================================================================
// sn_reg_map_pkg.sv : register offsets seen by the top-level bench
// =============================================================================
package sn_reg_map_pkg;

  import sn_build_pkg::*;

  typedef logic [17:0] sn_offset_t;

  // ---------------------------------------------------------------------------
  // Partition page
  // ---------------------------------------------------------------------------
  localparam sn_offset_t REG_ID            = 18'h00000;
  localparam sn_offset_t REG_VERSION       = 18'h00004;
  localparam sn_offset_t REG_BUILD         = 18'h00008;
  localparam sn_offset_t REG_PARTITION     = 18'h0000C;
  localparam sn_offset_t REG_TICK_LO       = 18'h00010;
  localparam sn_offset_t REG_TICK_HI       = 18'h00014;
  localparam sn_offset_t REG_OWNERSHIP     = 18'h00020;

  localparam sn_offset_t REG_IRQ_STATUS    = 18'h00100;
  localparam sn_offset_t REG_IRQ_ENABLE    = 18'h00104;
  localparam sn_offset_t REG_IRQ_PENDING   = 18'h00108;
  localparam sn_offset_t REG_SOFT_RESET    = 18'h00110;
  localparam sn_offset_t REG_ACCESS_ERRORS = 18'h00114;

  localparam sn_offset_t REG_MEAS_CTRL     = 18'h00200;
  localparam sn_offset_t REG_MEAS_INTERVAL = 18'h00204;
  localparam sn_offset_t REG_MEAS_TICK_LO  = 18'h00208;
  localparam sn_offset_t REG_MEAS_TICK_HI  = 18'h0020C;
  localparam sn_offset_t REG_PPS_CTRL      = 18'h00210;
  localparam sn_offset_t REG_PPS_PERIOD    = 18'h00214;
  localparam sn_offset_t REG_PPS_WIDTH     = 18'h00218;
  localparam sn_offset_t REG_PPS_TICK_LO   = 18'h0021C;
  localparam sn_offset_t REG_PPS_TICK_HI   = 18'h00220;
  localparam sn_offset_t REG_TM_LOST       = 18'h00230;
  localparam sn_offset_t REG_TM_CTRL       = 18'h00240;
  localparam sn_offset_t REG_TM_STATUS     = 18'h00244;
  localparam sn_offset_t REG_TM_TICK_LO    = 18'h00248;
  localparam sn_offset_t REG_TM_TICK_HI    = 18'h0024C;
  localparam sn_offset_t REG_TM_SAMPLE_LO  = 18'h00250;
  localparam sn_offset_t REG_TM_SAMPLE_HI  = 18'h00254;

  localparam sn_offset_t REG_DUMP_BASE_LO  = 18'h00300;
  localparam sn_offset_t REG_DUMP_SIZE     = 18'h00308;
  localparam sn_offset_t REG_DUMP_CTRL     = 18'h0030C;

  localparam sn_offset_t REG_PEEK_WORD_LO  = 18'h00400;
  localparam sn_offset_t REG_PEEK_WORD_HI  = 18'h00404;
  localparam sn_offset_t REG_PEEK_CTRL     = 18'h00408;
  localparam sn_offset_t REG_PEEK_STATUS   = 18'h0040C;
  localparam sn_offset_t REG_PEEK_BLANK    = 18'h00410;
  localparam sn_offset_t REG_PEEK_DATA     = 18'h00440;

  localparam sn_offset_t REG_BAND_BASE     = 18'h01000;
  localparam sn_offset_t REG_BAND_STRIDE   = 18'h00100;
  localparam sn_offset_t BAND_FE_CTRL       = 18'h000;
  localparam sn_offset_t BAND_FE_AGC_TARGET = 18'h004;
  localparam sn_offset_t BAND_FE_CMD        = 18'h008;
  localparam sn_offset_t BAND_IM_CTRL       = 18'h00C;
  localparam sn_offset_t BAND_IM_TARGET     = 18'h010;
  localparam sn_offset_t BAND_IM_BLANK      = 18'h014;
  localparam sn_offset_t BAND_IM_NOTCH      = 18'h018;
  localparam sn_offset_t BAND_FE_STATUS     = 18'h020;
  localparam sn_offset_t BAND_SAMPLE_LO     = 18'h024;
  localparam sn_offset_t BAND_SAMPLE_HI     = 18'h028;
  localparam sn_offset_t BAND_RING_WIDX_LO  = 18'h02C;
  localparam sn_offset_t BAND_RING_WIDX_HI  = 18'h030;
  localparam sn_offset_t BAND_IM_BLANK_COUNT = 18'h034;
  localparam sn_offset_t BAND_IM_NOTCH_STATUS = 18'h038;
  localparam sn_offset_t BAND_HIST_I        = 18'h040;
  localparam sn_offset_t BAND_HIST_Q        = 18'h080;

  localparam sn_offset_t REG_CHAN_BASE     = 18'h20000;

  function automatic sn_offset_t band_reg(int unsigned band, sn_offset_t offset);
    return REG_BAND_BASE + sn_offset_t'(band) * REG_BAND_STRIDE + offset;
  endfunction

  // ---------------------------------------------------------------------------
  // Lock page
  // ---------------------------------------------------------------------------
  localparam sn_offset_t LOCK_CTRL         = 18'h00000;
  localparam sn_offset_t LOCK_ERRORS       = 18'h00004;
  localparam sn_offset_t LOCK_BAND_OWNER   = 18'h00010;
  localparam sn_offset_t LOCK_PPS_OWNER    = 18'h00014;
  localparam sn_offset_t LOCK_MEAS_OWNER   = 18'h00018;
  localparam sn_offset_t LOCK_ACQ_WEIGHT   = 18'h00028;
  localparam sn_offset_t LOCK_CHAN_ASSIGN  = 18'h00400;

  // ---------------------------------------------------------------------------
  // Interrupt bits and identity values
  // ---------------------------------------------------------------------------
  localparam int unsigned IRQ_ACCESS_ERROR  = 11;
  localparam int unsigned IRQ_CADENCE_ERROR = 10;
  localparam int unsigned IRQ_TIME_MARK     = 9;

  localparam logic [31:0] ID_VALUE          = 32'h534E_4753;
  localparam logic [31:0] VERSION_VALUE     = 32'h0001_0000;
  localparam logic [31:0] BUILD_VALUE       = BUILD_SMALL ? 32'h0001_2130 : 32'h0000_4480;

  // FE_CTRL and IM_CTRL fields
  function automatic logic [31:0] fe_ctrl(int unsigned window_log2, bit agc_enable,
                                          int unsigned agc_shift, int unsigned gain_manual);
    return (32'(window_log2) & 32'h1f) | (32'(agc_enable) << 8) | ((32'(agc_shift) & 32'hf) << 12) |
           ((32'(gain_manual) & 32'hff) << 16);
  endfunction

  function automatic logic [31:0] im_ctrl(int unsigned threshold, bit adaptive,
                                          int unsigned window_log2);
    return (32'(threshold) & 32'h7) | (32'(adaptive) << 4) | ((32'(window_log2) & 32'h1f) << 8);
  endfunction

endpackage
