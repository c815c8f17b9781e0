// =============================================================================
// sn_reg_port.sv : AXI4-Lite subordinate front end of one page
// =============================================================================
`include "sn_assert.svh"

module sn_reg_port
  import sn_pkg::*;
  import sn_reg_pkg::*;
#(
    parameter int unsigned COPIES = 1
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      hold_i,
    input  sn_axil_req_t              axil_req_i,
    output sn_axil_rsp_t              axil_rsp_o,
    output sn_reg_req_t               bus_req_o,
    output sn_reg_addr_t              addr_next_o,
    output sn_reg_addr_t [COPIES-1:0] addr_copy_o,
    input  sn_reg_rsp_t               bus_rsp_i
);

  typedef enum logic [1:0] {
    PORT_IDLE    = 2'd0,
    PORT_PERFORM = 2'd1,
    PORT_WRITE   = 2'd2,
    PORT_READ    = 2'd3
  } sn_port_state_e;

  sn_port_state_e                   state_d;
  sn_port_state_e                   state_q;
  logic                             run_q;
  logic                             last_write_d;
  logic                             last_write_q;
  logic                             issue_q;
  logic                             write_q;
  logic                             full_strobe_q;
  sn_reg_addr_t                     addr_d;
  sn_reg_addr_t                     addr_q;
  logic           [AXIL_DATA_W-1:0] wdata_q;
  logic                             error_q;
  logic           [AXIL_DATA_W-1:0] rdata_q;
  logic                             open;
  logic                             take_write;
  logic                             take_read;
  logic                             write_ready;

  // ---------------------------------------------------------------------------
  // Acceptance
  // ---------------------------------------------------------------------------
  assign open        = run_q && !hold_i && (state_q == PORT_IDLE);
  assign write_ready = axil_req_i.awvalid && axil_req_i.wvalid;
  assign take_write  = open && write_ready && (!axil_req_i.arvalid || !last_write_q);
  assign take_read   = open && axil_req_i.arvalid && !take_write;

  always_comb begin
    state_d      = state_q;
    last_write_d = last_write_q;
    case (state_q)
      PORT_IDLE: begin
        if (take_write || take_read) begin
          state_d      = PORT_PERFORM;
          last_write_d = take_write;
        end
      end
      PORT_PERFORM: begin
        if (bus_rsp_i.valid) begin
          state_d = write_q ? PORT_WRITE : PORT_READ;
        end
      end
      PORT_WRITE: begin
        if (axil_req_i.bready) begin
          state_d = PORT_IDLE;
        end
      end
      PORT_READ: begin
        if (axil_req_i.rready) begin
          state_d = PORT_IDLE;
        end
      end
      default: state_d = PORT_IDLE;
    endcase
  end

  // Next address, also the source of the copies and the registered decodes
  always_comb begin
    addr_d = addr_q;
    if (take_write) begin
      addr_d = {axil_req_i.awaddr[AXIL_ADDR_W-1:2], 2'b00};
    end else if (take_read) begin
      addr_d = {axil_req_i.araddr[AXIL_ADDR_W-1:2], 2'b00};
    end
  end

  // ---------------------------------------------------------------------------
  // State and transfer registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= PORT_IDLE;
      run_q         <= 1'b0;
      last_write_q  <= 1'b0;
      issue_q       <= 1'b0;
      write_q       <= 1'b0;
      full_strobe_q <= 1'b0;
      addr_q        <= '0;
      wdata_q       <= '0;
      error_q       <= 1'b0;
      rdata_q       <= '0;
    end else begin
      state_q      <= state_d;
      run_q        <= 1'b1;
      last_write_q <= last_write_d;
      issue_q      <= take_write || take_read;
      addr_q       <= addr_d;
      if (take_write) begin
        write_q       <= 1'b1;
        full_strobe_q <= &axil_req_i.wstrb;
        wdata_q       <= axil_req_i.wdata;
      end else if (take_read) begin
        write_q       <= 1'b0;
        full_strobe_q <= 1'b1;
        wdata_q       <= '0;
      end
      if (state_q == PORT_PERFORM && bus_rsp_i.valid) begin
        error_q <= bus_rsp_i.error;
        rdata_q <= (write_q || bus_rsp_i.error) ? '0 : bus_rsp_i.rdata;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Address copies
  // ---------------------------------------------------------------------------
  // Each decoder group reads its own copy of the address, so no address bit
  // drives more than one group's loads. The keep attribute stops synthesis
  // from merging the copies back into addr_q.
  sn_reg_addr_t [COPIES-1:0] addr_copy_q;

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_copy_q <= '0;
    end else begin
      addr_copy_q <= {COPIES{addr_d}};
    end
  end

  // Protection and byte lane bits are ignored
  logic unused_fields;

  assign unused_fields = ^{
    axil_req_i.awprot,
    axil_req_i.arprot,
    axil_req_i.awaddr[1:0],
    axil_req_i.araddr[1:0]
  };

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign bus_req_o.valid = issue_q;
  assign bus_req_o.write = write_q;
  assign bus_req_o.full_strobe = full_strobe_q;
  assign bus_req_o.addr = addr_q;
  assign bus_req_o.wdata = wdata_q;
  assign addr_next_o = addr_d;
  assign addr_copy_o = addr_copy_q;

  assign axil_rsp_o.awready = take_write;
  assign axil_rsp_o.wready = take_write;
  assign axil_rsp_o.bvalid = (state_q == PORT_WRITE);
  assign axil_rsp_o.bresp = error_q ? RESP_SLVERR : RESP_OKAY;
  assign axil_rsp_o.arready = take_read;
  assign axil_rsp_o.rvalid = (state_q == PORT_READ);
  assign axil_rsp_o.rdata = rdata_q;
  assign axil_rsp_o.rresp = error_q ? RESP_SLVERR : RESP_OKAY;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT_HANDSHAKE(BValidHeld, axil_rsp_o.bvalid, axil_req_i.bready, {axil_rsp_o.bresp})
  `SN_ASSERT_HANDSHAKE(RValidHeld, axil_rsp_o.rvalid, axil_req_i.rready, {axil_rsp_o.rresp,
                                                                          axil_rsp_o.rdata})
  `SN_ASSERT_HANDSHAKE(AwValidHeld, axil_req_i.awvalid, axil_rsp_o.awready, {axil_req_i.awaddr})
  `SN_ASSERT_HANDSHAKE(WValidHeld, axil_req_i.wvalid, axil_rsp_o.wready, {axil_req_i.wdata,
                                                                          axil_req_i.wstrb})
  `SN_ASSERT_HANDSHAKE(ArValidHeld, axil_req_i.arvalid, axil_rsp_o.arready, {axil_req_i.araddr})
  `SN_ASSERT(ResponseOnlyWhenWaiting, bus_rsp_i.valid |-> (state_q == PORT_PERFORM))
  `SN_ASSERT(NoTakeWhileHeld, hold_i |-> !(axil_rsp_o.awready || axil_rsp_o.arready))
  `SN_ASSERT(AddressWithWrite, axil_rsp_o.awready |-> axil_req_i.wvalid)
  `SN_ASSERT_KNOWN(StateKnown, state_q)
  `SN_ASSERT(AddressCopiesEqual, addr_copy_q == {COPIES{addr_q}})

endmodule
