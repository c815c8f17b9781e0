// =============================================================================
// sn_reg_host.sv : AXI4-Lite host for one register page
// =============================================================================
module sn_reg_host
  import sn_pkg::*;
#(
    parameter string NAME = "host"
) (
    input  logic         clk_i,
    output sn_axil_req_t req_o,
    input  sn_axil_rsp_t rsp_i
);

  // ---------------------------------------------------------------------------
  // Settings and counters
  // ---------------------------------------------------------------------------
  int unsigned       max_delay = 3;
  int unsigned       timeout = 5000;
  bit                no_delay = 1'b0;
  logic        [3:0] strobe = 4'hF;
  longint            cycle = 0;
  longint            taken_cycle = 0;

  clocking cb @(posedge clk_i);
    default input #1step;
    input rsp_i;
  endclocking

  always @(posedge clk_i) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Request signals
  // ---------------------------------------------------------------------------
  logic                   awvalid = 1'b0;
  logic [AXIL_ADDR_W-1:0] awaddr = '0;
  logic                   wvalid = 1'b0;
  logic [AXIL_DATA_W-1:0] wdata = '0;
  logic [            3:0] wstrb = 4'hF;
  logic                   bready = 1'b0;
  logic                   arvalid = 1'b0;
  logic [AXIL_ADDR_W-1:0] araddr = '0;
  logic                   rready = 1'b0;

  always_comb begin
    req_o         = '0;
    req_o.awvalid = awvalid;
    req_o.awaddr  = awaddr;
    req_o.wvalid  = wvalid;
    req_o.wdata   = wdata;
    req_o.wstrb   = wstrb;
    req_o.bready  = bready;
    req_o.arvalid = arvalid;
    req_o.araddr  = araddr;
    req_o.rready  = rready;
  end

  task automatic pause();
    if (!no_delay) begin
      repeat ($urandom_range(max_delay)) @(cb);
    end
  endtask

  task automatic await_signal(input int kind, input logic [AXIL_ADDR_W-1:0] addr);
    int unsigned waited;
    bit          done;
    waited = 0;
    do begin
      @(cb);
      case (kind)
        0:       done = cb.rsp_i.awready;
        1:       done = cb.rsp_i.bvalid;
        2:       done = cb.rsp_i.arready;
        default: done = cb.rsp_i.rvalid;
      endcase
      waited++;
      if (waited > timeout) begin
        $fatal(1, "%s: no handshake %0d for 0x%05x within %0d clocks", NAME, kind, addr, timeout);
      end
    end while (!done);
  endtask

  // ---------------------------------------------------------------------------
  // Transfers
  // ---------------------------------------------------------------------------
  // The address may lead the data by a few clocks, and the port takes both at once.
  task automatic write(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data,
                       output logic [1:0] resp);
    pause();
    awvalid <= 1'b1;
    awaddr  <= addr;
    if (!no_delay && $urandom_range(3) == 0) begin
      repeat ($urandom_range(1, 3)) @(cb);
    end
    wvalid <= 1'b1;
    wdata  <= data;
    wstrb  <= strobe;
    await_signal(0, addr);
    taken_cycle = cycle;
    awvalid <= 1'b0;
    wvalid  <= 1'b0;

    if (!no_delay) begin
      repeat ($urandom_range(max_delay)) @(cb);
    end
    bready <= 1'b1;
    await_signal(1, addr);
    bready <= 1'b0;
    resp = cb.rsp_i.bresp;
  endtask

  task automatic read(input logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data,
                      output logic [1:0] resp);
    pause();
    arvalid <= 1'b1;
    araddr  <= addr;
    await_signal(2, addr);
    taken_cycle = cycle;
    arvalid <= 1'b0;

    if (!no_delay) begin
      repeat ($urandom_range(max_delay)) @(cb);
    end
    rready <= 1'b1;
    await_signal(3, addr);
    rready <= 1'b0;
    data = cb.rsp_i.rdata;
    resp = cb.rsp_i.rresp;
  endtask

endmodule
