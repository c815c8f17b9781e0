// =============================================================================
// sn_cs.sv : code SRAMs and per-lane code engines
// =============================================================================
`include "sn_assert.svh"

module sn_cs
  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_cs_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  sn_lock_cfg_t                    lock_i,
    input  sn_cs_lane_req_t [NUM_LANES-1:0] lane_req_i,
    output sn_cs_lane_rsp_t [NUM_LANES-1:0] lane_rsp_o,
    input  sn_cs_host_req_t                 host_req_i,
    output sn_cs_host_rsp_t                 host_rsp_o,
    input  sn_cs_acq_req_t                  acq_req_i,
    output sn_cs_acq_rsp_t                  acq_rsp_o
);

  localparam int unsigned RAMS = 2;

  // Only the code splits of the lock page concern the code unit
  logic         [RAMS-1:0][CODE_ADDR_W-1:0] split;
  sn_lock_cfg_t                             unused_lock;

  assign split       = {lock_i.code_split_pilot, lock_i.code_split_data};
  assign unused_lock = lock_i;

  // ---------------------------------------------------------------------------
  // Frame slot, shared by both code SRAMs
  // ---------------------------------------------------------------------------
  logic [CS_SLOT_W-1:0] slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else if (32'(slot_q) == CS_FRAME - 1) begin
      slot_q <= '0;
    end else begin
      slot_q <= slot_q + CS_SLOT_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Engines
  // ---------------------------------------------------------------------------
  sn_cs_fetch_req_t [NUM_LANES-1:0][RAMS-1:0] fetch_req;
  sn_cs_fetch_rsp_t [NUM_LANES-1:0][RAMS-1:0] fetch_rsp;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    sn_cs_engine u_engine (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .lane_req_i (lane_req_i[l]),
        .lane_rsp_o (lane_rsp_o[l]),
        .fetch_req_o(fetch_req[l]),
        .fetch_rsp_i(fetch_rsp[l])
    );
  end

  // ---------------------------------------------------------------------------
  // Code SRAMs, data then pilot
  // ---------------------------------------------------------------------------
  sn_cs_host_rsp_t [RAMS-1:0] host_rsp;
  sn_cs_acq_rsp_t  [RAMS-1:0] acq_rsp;
  logic            [RAMS-1:0] acq_pilot_q;

  for (genvar r = 0; r < RAMS; r++) begin : g_ram
    sn_cs_fetch_req_t [NUM_LANES-1:0] ram_fetch_req;
    sn_cs_fetch_rsp_t [NUM_LANES-1:0] ram_fetch_rsp;
    sn_cs_host_req_t                  ram_host_req;
    sn_cs_acq_req_t                   ram_acq_req;

    for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane_port
      assign ram_fetch_req[l] = fetch_req[l][r];
      assign fetch_rsp[l][r]  = ram_fetch_rsp[l];
    end

    always_comb begin
      ram_host_req       = host_req_i;
      ram_host_req.valid = host_req_i.valid && (host_req_i.pilot == 1'(r));
      ram_acq_req        = acq_req_i;
      ram_acq_req.valid  = acq_req_i.valid && (acq_req_i.pilot == 1'(r));
    end

    sn_cs_code_ram u_code_ram (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .slot_i     (slot_q),
        .split_i    (split[r]),
        .fetch_req_i(ram_fetch_req),
        .fetch_rsp_o(ram_fetch_rsp),
        .host_req_i (ram_host_req),
        .host_rsp_o (host_rsp[r]),
        .acq_req_i  (ram_acq_req),
        .acq_rsp_o  (acq_rsp[r])
    );
  end

  // Acquisition responses follow the SRAM of their request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acq_pilot_q <= '0;
    end else begin
      acq_pilot_q <= {acq_pilot_q[0], acq_req_i.pilot};
    end
  end

  assign host_rsp_o = host_req_i.pilot ? host_rsp[1] : host_rsp[0];

  always_comb begin
    acq_rsp_o        = acq_req_i.pilot ? acq_rsp[1] : acq_rsp[0];
    acq_rsp_o.rvalid = acq_pilot_q[1] ? acq_rsp[1].rvalid : acq_rsp[0].rvalid;
    acq_rsp_o.error  = acq_pilot_q[1] ? acq_rsp[1].error : acq_rsp[0].error;
    acq_rsp_o.rdata  = acq_pilot_q[1] ? acq_rsp[1].rdata : acq_rsp[0].rdata;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT(SlotInFrame, 32'(slot_q) < CS_FRAME)
  `SN_ASSERT_KNOWN(SlotKnown, slot_q)
  `SN_ASSERT(AcqOneAtATime, acq_rsp_o.ready |=> !acq_rsp_o.ready)

endmodule
