// =============================================================================
// sn_reg_shared.sv : band, measurement and time-mark registers
// =============================================================================
`include "sn_assert.svh"

module sn_reg_shared
  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_reg_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  sn_reg_write_t  [NUM_PARTS-1:0] write_i,
    input  sn_time_mark_t                  time_mark_i,
    output sn_reg_shared_t                 shared_o,
    output sn_fe_cmd_t     [NUM_BANDS-1:0] fe_cmd_o,
    output logic                           tm_capture_o
);

  // ---------------------------------------------------------------------------
  // Write selection
  // ---------------------------------------------------------------------------
  // Ownership is exclusive, so at most one page writes a given register in a
  // clock. Both pages may write different registers in the same clock.
  // verilator lint_off UNUSEDSIGNAL
  // Only the valid bit and address of a write decide a hit.
  function automatic logic hits(sn_reg_write_t write, sn_reg_addr_t addr);
    return write.valid && (write.addr == addr);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [31:0] data_for(sn_reg_write_t [NUM_PARTS-1:0] writes,
                                           sn_reg_addr_t addr);
    return hits(writes[PART_A], addr) ? writes[PART_A].wdata : writes[PART_B].wdata;
  endfunction

  function automatic logic hit_any(sn_reg_write_t [NUM_PARTS-1:0] writes, sn_reg_addr_t addr);
    return hits(writes[PART_A], addr) || hits(writes[PART_B], addr);
  endfunction

  function automatic sn_reg_addr_t band_reg(int unsigned band, logic [7:0] offset);
    return REG_BAND_BASE + sn_reg_addr_t'(band * BAND_STRIDE) + sn_reg_addr_t'(offset);
  endfunction

  // ---------------------------------------------------------------------------
  // Band settings
  // ---------------------------------------------------------------------------
  sn_fe_cfg_t [NUM_BANDS-1:0] fe_cfg_q;
  sn_im_cfg_t [NUM_BANDS-1:0] im_cfg_q;
  sn_fe_cmd_t [NUM_BANDS-1:0] fe_cmd_q;

  for (genvar b = 0; b < NUM_BANDS; b++) begin : g_band
    // verilator lint_off UNUSEDSIGNAL
    // Register words have reserved bit positions.
    logic [31:0] fe_ctrl;
    logic [31:0] fe_target;
    logic [31:0] fe_cmd;
    logic [31:0] im_ctrl;
    logic [31:0] im_target;
    logic [31:0] im_blank;
    logic [NUM_NOTCHES-1:0][31:0] im_notch;
    // verilator lint_on UNUSEDSIGNAL

    assign fe_ctrl   = data_for(write_i, band_reg(b, BAND_FE_CTRL));
    assign fe_target = data_for(write_i, band_reg(b, BAND_FE_AGC_TARGET));
    assign fe_cmd    = data_for(write_i, band_reg(b, BAND_FE_CMD));
    assign im_ctrl   = data_for(write_i, band_reg(b, BAND_IM_CTRL));
    assign im_target = data_for(write_i, band_reg(b, BAND_IM_TARGET));
    assign im_blank  = data_for(write_i, band_reg(b, BAND_IM_BLANK));
    for (genvar n = 0; n < NUM_NOTCHES; n++) begin : g_notch
      assign im_notch[n] = data_for(write_i, band_reg(b, BAND_IM_NOTCH + 8'(4 * n)));
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fe_cfg_q[b] <= '0;
        im_cfg_q[b] <= '0;
        fe_cmd_q[b] <= '0;
      end else begin
        if (hit_any(write_i, band_reg(b, BAND_FE_CTRL))) begin
          fe_cfg_q[b].hist_window_log2 <= fe_ctrl[4:0];
          fe_cfg_q[b].agc_enable       <= fe_ctrl[8];
          fe_cfg_q[b].agc_shift        <= fe_ctrl[15:12];
          fe_cfg_q[b].agc_gain_manual  <= fe_ctrl[23:16];
        end
        if (hit_any(write_i, band_reg(b, BAND_FE_AGC_TARGET))) begin
          fe_cfg_q[b].agc_target <= fe_target[15:0];
        end
        if (hit_any(write_i, band_reg(b, BAND_IM_CTRL))) begin
          im_cfg_q[b].rq_threshold   <= im_ctrl[2:0];
          im_cfg_q[b].rq_adaptive    <= im_ctrl[4];
          im_cfg_q[b].rq_window_log2 <= im_ctrl[12:8];
        end
        if (hit_any(write_i, band_reg(b, BAND_IM_TARGET))) begin
          im_cfg_q[b].rq_target <= im_target[15:0];
        end
        if (hit_any(write_i, band_reg(b, BAND_IM_BLANK))) begin
          im_cfg_q[b].blank_enable    <= im_blank[0];
          im_cfg_q[b].blank_threshold <= im_blank[7:4];
          im_cfg_q[b].blank_pre       <= im_blank[10:8];
          im_cfg_q[b].blank_post      <= im_blank[23:16];
        end
        for (int n = 0; n < NUM_NOTCHES; n++) begin
          if (hit_any(write_i, band_reg(b, BAND_IM_NOTCH + 8'(4 * n)))) begin
            im_cfg_q[b].notch[n].enable <= im_notch[n][0];
            im_cfg_q[b].notch[n].freeze <= im_notch[n][1];
            im_cfg_q[b].notch[n].radius <= im_notch[n][6:4];
            im_cfg_q[b].notch[n].step   <= im_notch[n][11:8];
            im_cfg_q[b].notch[n].start  <= im_notch[n][31:12];
          end
        end

        // Commands last one clock
        if (hit_any(write_i, band_reg(b, BAND_FE_CMD))) begin
          fe_cmd_q[b].hist_restart  <= fe_cmd[0];
          fe_cmd_q[b].cadence_clear <= fe_cmd[1];
        end else begin
          fe_cmd_q[b] <= '0;
        end
      end
    end

  end

  // ---------------------------------------------------------------------------
  // Measurement and PPS settings
  // ---------------------------------------------------------------------------
  sn_meas_cfg_t meas_cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meas_cfg_q <= '0;
    end else begin
      if (hit_any(write_i, REG_MEAS_CTRL)) begin
        meas_cfg_q.meas_enable <= data_for(write_i, REG_MEAS_CTRL) [0];
      end
      if (hit_any(write_i, REG_MEAS_INTERVAL)) begin
        meas_cfg_q.meas_interval <= data_for(write_i, REG_MEAS_INTERVAL);
      end
      if (hit_any(write_i, REG_MEAS_TICK_LO)) begin
        meas_cfg_q.meas_tick[31:0] <= data_for(write_i, REG_MEAS_TICK_LO);
      end
      if (hit_any(write_i, REG_MEAS_TICK_HI)) begin
        meas_cfg_q.meas_tick[63:32] <= data_for(write_i, REG_MEAS_TICK_HI);
      end
      if (hit_any(write_i, REG_PPS_CTRL)) begin
        meas_cfg_q.pps_enable <= data_for(write_i, REG_PPS_CTRL) [0];
      end
      if (hit_any(write_i, REG_PPS_PERIOD)) begin
        meas_cfg_q.pps_period <= data_for(write_i, REG_PPS_PERIOD);
      end
      if (hit_any(write_i, REG_PPS_WIDTH)) begin
        meas_cfg_q.pps_width <= data_for(write_i, REG_PPS_WIDTH);
      end
      if (hit_any(write_i, REG_PPS_TICK_LO)) begin
        meas_cfg_q.pps_tick[31:0] <= data_for(write_i, REG_PPS_TICK_LO);
      end
      if (hit_any(write_i, REG_PPS_TICK_HI)) begin
        meas_cfg_q.pps_tick[63:32] <= data_for(write_i, REG_PPS_TICK_HI);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Time-mark capture
  // ---------------------------------------------------------------------------
  sn_time_mark_t tm_q;
  logic          tm_captured_q;
  logic          tm_capture_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tm_q          <= '0;
      tm_captured_q <= 1'b0;
      tm_capture_q  <= 1'b0;
    end else begin
      tm_capture_q <= time_mark_i.valid;
      if (time_mark_i.valid) begin
        tm_q          <= time_mark_i;
        tm_captured_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign shared_o.fe_cfg      = fe_cfg_q;
  assign shared_o.im_cfg      = im_cfg_q;
  assign shared_o.meas_cfg    = meas_cfg_q;
  assign shared_o.tm_captured = tm_captured_q;
  assign shared_o.tm          = tm_q;
  assign fe_cmd_o             = fe_cmd_q;
  assign tm_capture_o         = tm_capture_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic same_register;

  assign same_register = write_i[PART_A].valid && write_i[PART_B].valid
                      && (write_i[PART_A].addr == write_i[PART_B].addr);

  `SN_ASSERT(WriteExclusive, !same_register)
  `SN_ASSERT_KNOWN(TimeMarkValidKnown, time_mark_i.valid)

endmodule
