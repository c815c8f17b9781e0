// =============================================================================
// sn_cs_code_ram.sv : one code SRAM and its slot frame
// =============================================================================
`include "sn_assert.svh"

module sn_cs_code_ram
  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_cs_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic             [  CS_SLOT_W-1:0] slot_i,
    input  logic             [CODE_ADDR_W-1:0] split_i,
    input  sn_cs_fetch_req_t [  NUM_LANES-1:0] fetch_req_i,
    output sn_cs_fetch_rsp_t [  NUM_LANES-1:0] fetch_rsp_o,
    input  sn_cs_host_req_t                    host_req_i,
    output sn_cs_host_rsp_t                    host_rsp_o,
    input  sn_cs_acq_req_t                     acq_req_i,
    output sn_cs_acq_rsp_t                     acq_rsp_o
);

  localparam int unsigned RAM_ADDR_W = $clog2(CODE_WORDS);

  function automatic logic owned(input logic [CODE_ADDR_W-1:0] addr, input sn_part_e part,
                                 input logic [CODE_ADDR_W-1:0] split);
    if (32'(addr) >= CODE_WORDS) begin
      return 1'b0;
    end
    return (part == PART_A) ? (addr < split) : (addr >= split);
  endfunction

  // ---------------------------------------------------------------------------
  // Slot decode
  // ---------------------------------------------------------------------------
  logic [NUM_LANES-1:0] lane_grant;
  logic                 host_slot;
  logic                 acq_slot;
  logic                 host_ok;
  logic                 acq_ok;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    assign lane_grant[l] = (slot_i == CS_SLOT_W'(l)) && fetch_req_i[l].valid;
  end

  // The ownership of a host write is checked one clock ahead, so that the split
  // and the address reach the response port from flops. A request is held, and
  // it is served only once it has been present for a clock.
  logic host_seen_q;
  logic host_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_seen_q <= 1'b0;
      host_ok_q   <= 1'b0;
    end else begin
      host_seen_q <= host_req_i.valid && !host_slot;
      host_ok_q   <= owned(host_req_i.addr, host_req_i.part, split_i);
    end
  end

  // Acquisition and the lock page are cleared as soon as rst_ni falls, so an
  // acquisition read reaches the SRAM only from copies taken a clock earlier.
  // The address copy needs no reset because it is used only with acq_seen_q.
  logic                  acq_seen_q;
  logic                  acq_ok_q;
  logic [RAM_ADDR_W-1:0] acq_addr_q;
  logic                  acq_taken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acq_seen_q <= 1'b0;
      acq_ok_q   <= 1'b0;
    end else begin
      acq_seen_q <= acq_req_i.valid && !acq_taken;
      acq_ok_q   <= owned(acq_req_i.addr, acq_req_i.part, split_i);
    end
  end

  always_ff @(posedge clk_i) begin
    acq_addr_q <= acq_req_i.addr[RAM_ADDR_W-1:0];
  end

  assign host_slot = (slot_i == CS_SLOT_W'(CS_SLOT_HOST)) && host_req_i.valid && host_seen_q;
  assign acq_slot  = (slot_i == CS_SLOT_W'(CS_SLOT_ACQ)) && acq_seen_q;
  assign acq_taken = acq_slot && acq_req_i.valid;
  assign host_ok   = host_ok_q;
  assign acq_ok    = acq_ok_q;

  // ---------------------------------------------------------------------------
  // SRAM access
  // ---------------------------------------------------------------------------
  logic                  ram_req;
  logic                  ram_we;
  logic [RAM_ADDR_W-1:0] ram_addr;
  logic [ CS_WORD_W-1:0] ram_rdata;

  always_comb begin
    ram_req  = 1'b0;
    ram_we   = 1'b0;
    ram_addr = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (lane_grant[l]) begin
        ram_req  = 1'b1;
        ram_addr = fetch_req_i[l].addr[RAM_ADDR_W-1:0];
      end
    end
    if (host_slot && host_ok) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = host_req_i.addr[RAM_ADDR_W-1:0];
    end
    if (acq_slot && acq_ok) begin
      ram_req  = 1'b1;
      ram_addr = acq_addr_q;
    end
  end

  // The code SRAM is two or three macros deep, and their 9.0 ns access leaves
  // no room for the bank select, so every macro output is registered first
  sn_ram_sp #(
      .WORDS     (CODE_WORDS),
      .WIDTH     (CS_WORD_W),
      .BANK_FLOPS(1'b1)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(host_req_i.data),
      .wmask_i({CS_WORD_W{1'b1}}),
      .rdata_o(ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Lane responses, read data two clocks after the grant
  // ---------------------------------------------------------------------------
  logic [NUM_LANES-1:0] lane_access_q;
  logic [NUM_LANES-1:0] lane_rvalid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_access_q <= '0;
      lane_rvalid_q <= '0;
    end else begin
      lane_access_q <= lane_grant;
      lane_rvalid_q <= lane_access_q;
    end
  end

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      fetch_rsp_o[l].grant  = lane_grant[l];
      fetch_rsp_o[l].rvalid = lane_rvalid_q[l];
      fetch_rsp_o[l].rdata  = ram_rdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Host write and acquisition read
  // ---------------------------------------------------------------------------
  logic acq_pending_q;
  logic acq_error_q;
  logic acq_rvalid_q;
  logic acq_rerror_q;

  assign host_rsp_o.ready = host_slot;
  assign host_rsp_o.error = host_slot && !host_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acq_pending_q <= 1'b0;
      acq_error_q   <= 1'b0;
      acq_rvalid_q  <= 1'b0;
      acq_rerror_q  <= 1'b0;
    end else begin
      acq_pending_q <= acq_taken;
      acq_error_q   <= acq_taken && !acq_ok;
      acq_rvalid_q  <= acq_pending_q;
      acq_rerror_q  <= acq_error_q;
    end
  end

  // The read data is valid with rvalid only, as later slots read the SRAM again
  always_comb begin
    acq_rsp_o        = '0;
    acq_rsp_o.ready  = acq_taken;
    acq_rsp_o.rvalid = acq_rvalid_q;
    acq_rsp_o.error  = acq_rerror_q;
    acq_rsp_o.rdata  = (acq_rvalid_q && !acq_rerror_q) ? ram_rdata : '0;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT_ONEHOT0(OneLaneGranted, lane_grant)
  `SN_ASSERT_ONEHOT0(OneUserPerSlot, {|lane_grant, host_slot, acq_slot})
  `SN_ASSERT(SlotInFrame, 32'(slot_i) < CS_FRAME)
  `SN_ASSERT(LaneAddressInRange, ram_req && !ram_we |-> (32'(ram_addr) < CODE_WORDS))
  `SN_ASSERT_HANDSHAKE(HostHeld, host_req_i.valid, host_rsp_o.ready, host_req_i)
  `SN_ASSERT_HANDSHAKE(AcqHeld, acq_req_i.valid, acq_rsp_o.ready, acq_req_i)
  `SN_ASSERT_KNOWN(GrantKnown, lane_grant)
  `SN_STATIC_ASSERT(AddressFits, RAM_ADDR_W <= CODE_ADDR_W)
  `SN_STATIC_ASSERT(AcqTwoStages, CS_ACQ_LATENCY == 2)

  // Every lane is served at most once per frame, in its own slot
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane_frame
    logic [CS_SLOT_W-1:0] since_grant_q;
    logic                 seen_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        since_grant_q <= '0;
        seen_q        <= 1'b0;
      end else if (lane_grant[l]) begin
        since_grant_q <= '0;
        seen_q        <= 1'b1;
      end else if (32'(since_grant_q) < CS_FRAME - 1) begin
        since_grant_q <= since_grant_q + CS_SLOT_W'(1);
      end
    end

    `SN_ASSERT(LaneOwnSlot, lane_grant[l] |-> (slot_i == CS_SLOT_W'(l)))
    `SN_ASSERT(LaneOncePerFrame, lane_grant[l] && seen_q |-> (32'(since_grant_q) == CS_FRAME - 1))
  end

endmodule
