// =============================================================================
// sn_ctx_banks.sv : configuration, settings, command and lane banks
// =============================================================================
`include "sn_assert.svh"

module sn_ctx_banks
  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_ctx_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,

    // Host, served in the slots that no lane uses
    input  logic                                     host_bank_req_i,
    output logic                                     host_bank_gnt_o,
    input  logic                                     host_cfg_req_i,
    input  logic                                     host_cfg_we_i,
    input  logic                [   CFG_ADDR_W-1:0]  host_cfg_addr_i,
    input  logic                [   CTX_BEAT_W-1:0]  host_cfg_wdata_i,
    input  logic                [   CTX_BEAT_W-1:0]  host_cfg_wmask_i,
    input  logic                                     host_cmd_req_i,
    input  logic                                     host_cmd_we_i,
    input  logic                [        CMD_W-1:0]  host_cmd_wdata_i,
    input  logic                [        CMD_W-1:0]  host_cmd_wmask_i,
    input  logic                                     host_set_req_i,
    input  logic                                     host_set_we_i,
    input  logic                [        SET_W-1:0]  host_set_wdata_i,
    input  logic                [        SET_W-1:0]  host_set_wmask_i,
    input  logic                                     host_lane_req_i,
    input  logic                [  LANE_ADDR_W-1:0]  host_lane_addr_i,
    output logic                                     host_lane_gnt_o,

    // Restore reads in each lane's slots
    input  logic [NUM_LANES-1:0]                     rs_cfg_req_i,
    input  logic [NUM_LANES-1:0]                     rs_cfg_we_i,
    input  logic [NUM_LANES-1:0][   CFG_ADDR_W-1:0]  rs_cfg_addr_i,
    input  logic [NUM_LANES-1:0]                     rs_set_req_i,
    input  logic [NUM_LANES-1:0][   CMD_ADDR_W-1:0]  rs_set_addr_i,
    input  logic [NUM_LANES-1:0]                     rs_cmd_req_i,
    input  logic [NUM_LANES-1:0][   CMD_ADDR_W-1:0]  rs_cmd_addr_i,
    input  logic [NUM_LANES-1:0]                     rs_update_req_i,
    input  logic [NUM_LANES-1:0]                     rs_lane_req_i,
    input  logic [NUM_LANES-1:0][  LANE_ADDR_W-1:0]  rs_lane_addr_i,

    // Write-back writes in each lane's slots
    input  logic [NUM_LANES-1:0]                     wb_lane_req_i,
    input  logic [NUM_LANES-1:0][  LANE_ADDR_W-1:0]  wb_lane_addr_i,
    input  logic [NUM_LANES-1:0][   CTX_BEAT_W-1:0]  wb_lane_wdata_i,

    output logic                [   CTX_BEAT_W-1:0]  cfg_rdata_o,
    output logic                [        SET_W-1:0]  set_rdata_o,
    output logic                [        CMD_W-1:0]  cmd_rdata_o,
    output logic                [   CTX_BEAT_W-1:0]  lane_rdata_o
);

  localparam int unsigned N = NUM_LANES;

  // ---------------------------------------------------------------------------
  // Configuration, settings and command banks
  // ---------------------------------------------------------------------------
  logic                   lane_cfg_use;
  logic                   cfg_req;
  logic                   cfg_we;
  logic [ CFG_ADDR_W-1:0] cfg_addr;
  logic [ CTX_BEAT_W-1:0] cfg_wdata;
  logic [ CTX_BEAT_W-1:0] cfg_wmask;
  logic                   set_req;
  logic                   set_we;
  logic [ CMD_ADDR_W-1:0] set_addr;
  logic                   set_read_q;
  logic [      SET_W-1:0] set_hold_q;
  logic                   cmd_req;
  logic                   cmd_we;
  logic [ CMD_ADDR_W-1:0] cmd_addr;

  // A lane's requests are raised only in its own slots, so at most one is set
  always_comb begin
    lane_cfg_use = 1'b0;
    cfg_addr     = host_cfg_addr_i;
    cfg_we       = host_cfg_we_i;
    cfg_wdata    = host_cfg_wdata_i;
    cfg_wmask    = host_cfg_wmask_i;
    set_addr     = host_cfg_addr_i[CFG_ADDR_W-1:3];
    set_we       = host_set_we_i;
    cmd_addr     = host_cfg_addr_i[CFG_ADDR_W-1:3];
    for (int l = 0; l < N; l++) begin
      if (rs_cfg_req_i[l] || rs_set_req_i[l] || rs_cmd_req_i[l] || rs_update_req_i[l]) begin
        lane_cfg_use = 1'b1;
      end
      if (rs_cfg_req_i[l]) begin
        cfg_addr  = rs_cfg_addr_i[l];
        cfg_we    = rs_cfg_we_i[l];
        cfg_wdata = set_beat_data(set_hold_q, rs_cfg_addr_i[l][0]);
        cfg_wmask = set_beat_mask(set_hold_q, rs_cfg_addr_i[l][0]);
      end
      if (rs_set_req_i[l]) begin
        set_addr = rs_set_addr_i[l];
        set_we   = 1'b0;
      end
      if (rs_cmd_req_i[l]) begin
        cmd_addr = rs_cmd_addr_i[l];
      end
    end
  end

  assign host_bank_gnt_o = host_bank_req_i && !lane_cfg_use;
  assign cfg_req         = (|rs_cfg_req_i) || host_cfg_req_i;
  assign set_req         = (|rs_set_req_i) || host_set_req_i;
  assign cmd_req         = (|rs_cmd_req_i) || host_cmd_req_i;
  assign cmd_we          = !(|rs_cmd_req_i) && host_cmd_we_i;

  sn_ram_sp #(
      .WORDS(CFG_BANK_WORDS),
      .WIDTH(CTX_BEAT_W)
  ) u_cfg_bank (
      .clk_i  (clk_i),
      .req_i  (cfg_req),
      .we_i   (cfg_we),
      .addr_i (cfg_addr),
      .wdata_i(cfg_wdata),
      .wmask_i(cfg_wmask),
      .rdata_o(cfg_rdata_o)
  );

  // Staged loop words and their staged bits
  sn_ram_sp #(
      .WORDS(NUM_CHANNELS),
      .WIDTH(SET_W)
  ) u_set_bank (
      .clk_i  (clk_i),
      .req_i  (set_req),
      .we_i   (set_we),
      .addr_i (set_addr),
      .wdata_i(host_set_wdata_i),
      .wmask_i(host_set_wmask_i),
      .rdata_o(set_rdata_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_read_q <= 1'b0;
    end else begin
      set_read_q <= |rs_set_req_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (set_read_q) begin
      set_hold_q <= set_rdata_o;
    end
  end

  sn_ram_sp #(
      .WORDS(NUM_CHANNELS),
      .WIDTH(CMD_W)
  ) u_cmd_bank (
      .clk_i  (clk_i),
      .req_i  (cmd_req),
      .we_i   (cmd_we),
      .addr_i (cmd_addr),
      .wdata_i(host_cmd_wdata_i),
      .wmask_i(host_cmd_wmask_i),
      .rdata_o(cmd_rdata_o)
  );

  // ---------------------------------------------------------------------------
  // Lane bank
  // ---------------------------------------------------------------------------
  logic                   lane_use;
  logic                   lane_req;
  logic                   lane_we;
  logic [LANE_ADDR_W-1:0] lane_addr;
  logic [ CTX_BEAT_W-1:0] lane_wdata;

  always_comb begin
    lane_use   = 1'b0;
    lane_we    = 1'b0;
    lane_addr  = host_lane_addr_i;
    lane_wdata = '0;
    for (int l = 0; l < N; l++) begin
      if (rs_lane_req_i[l]) begin
        lane_use  = 1'b1;
        lane_addr = rs_lane_addr_i[l];
      end
      if (wb_lane_req_i[l]) begin
        lane_use   = 1'b1;
        lane_we    = 1'b1;
        lane_addr  = wb_lane_addr_i[l];
        lane_wdata = wb_lane_wdata_i[l];
      end
    end
    if (!lane_use && host_lane_req_i) begin
      lane_we = 1'b1;
    end
  end

  assign host_lane_gnt_o = host_lane_req_i && !lane_use;
  assign lane_req        = lane_use || host_lane_req_i;

  sn_ram_sp #(
      .WORDS(LANE_BANK_WORDS),
      .WIDTH(CTX_BEAT_W)
  ) u_lane_bank (
      .clk_i  (clk_i),
      .req_i  (lane_req),
      .we_i   (lane_we),
      .addr_i (lane_addr),
      .wdata_i(lane_wdata),
      .wmask_i('1),
      .rdata_o(lane_rdata_o)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic [N-1:0] cfg_bank_lane;
  logic [N-1:0] lane_bank_lane;

  for (genvar l = 0; l < N; l++) begin : g_check
    assign cfg_bank_lane[l]  = rs_cfg_req_i[l] || rs_cmd_req_i[l] || rs_update_req_i[l];
    assign lane_bank_lane[l] = rs_lane_req_i[l] || wb_lane_req_i[l];
  end
  `SN_ASSERT_ONEHOT0(OneLaneOnConfigBanks, cfg_bank_lane)
  `SN_ASSERT_ONEHOT0(OneLaneOnSettingsBank, rs_set_req_i)
  `SN_ASSERT_ONEHOT0(OneLaneOnLaneBank, lane_bank_lane)
  `SN_ASSERT(HostWaitsForLane, !(host_cfg_req_i && lane_cfg_use))
  `SN_COVER(LoopWordsApplied, |rs_cfg_we_i)

endmodule
