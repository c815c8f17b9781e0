// =============================================================================
// sn_axil_host.sv : AXI4-Lite host with randomly delayed handshakes
// =============================================================================
`timescale 1ns / 1ps

module sn_axil_host
  import sn_pkg::*;
  import sn_top_tb_pkg::*;
#(
  parameter string NAME = "host"
) (
  input  logic         clk_i,
  input  logic         blocked_i,
  output sn_axil_req_t req_o,
  input  sn_axil_rsp_t rsp_i
);

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  int unsigned max_delay       = 4;
  int unsigned min_ready_delay = 0;
  int unsigned max_ready_delay = 4;
  int unsigned timeout         = 20000;
  bit          no_delay        = 1'b0;

  int unsigned writes;
  int unsigned reads;
  int unsigned checks;
  int unsigned errors;

  sn_rng rng;

  initial begin
    rng = new({seed_name("axil_host"), "/", NAME});
  end

  // ---------------------------------------------------------------------------
  // Request signals
  // ---------------------------------------------------------------------------
  logic                   awvalid;
  logic [AXIL_ADDR_W-1:0] awaddr;
  logic                   wvalid;
  logic [AXIL_DATA_W-1:0] wdata;
  logic                   bready;
  logic                   arvalid;
  logic [AXIL_ADDR_W-1:0] araddr;
  logic                   rready;
  int unsigned            writes_open;
  int unsigned            reads_open;
  int unsigned            resets;

  always @(posedge blocked_i) resets++;

  initial begin
    awvalid     = 1'b0;
    awaddr      = '0;
    wvalid      = 1'b0;
    wdata       = '0;
    bready      = 1'b0;
    arvalid     = 1'b0;
    araddr      = '0;
    rready      = 1'b0;
    writes_open = 0;
    reads_open  = 0;
  end

  always_comb begin
    req_o         = '0;
    req_o.awvalid = awvalid;
    req_o.awaddr  = awaddr;
    req_o.wvalid  = wvalid;
    req_o.wdata   = wdata;
    req_o.wstrb   = '1;
    req_o.bready  = bready;
    req_o.arvalid = arvalid;
    req_o.araddr  = araddr;
    req_o.rready  = rready;
  end

  task automatic pause(int unsigned limit, int unsigned least = 0);
    int unsigned cycles;
    cycles = no_delay ? 0 : rng.range(least, (limit > least) ? limit : least);
    repeat (cycles) @(posedge clk_i);
    @(negedge clk_i);
  endtask

  // ---------------------------------------------------------------------------
  // Transactions
  // ---------------------------------------------------------------------------
  // Requests change on the falling edge. Ready and response signals are read a
  // quarter period later, when they hold what the next rising edge samples, so
  // the order of processes inside one time step never matters. A response
  // lost to a reset that began during the transaction ends it with resp 'x.
  task automatic await(input string what, input logic [AXIL_ADDR_W-1:0] addr, input int kind,
                       input bit abort_on_reset, input int unsigned resets_at_start,
                       output bit aborted);
    int unsigned waited;
    bit          done;
    waited  = 0;
    aborted = 1'b0;
    forever begin
      #(CLK_PERIOD_NS / 4.0);
      case (kind)
        0:       done = rsp_i.awready;
        1:       done = rsp_i.wready;
        2:       done = rsp_i.bvalid;
        3:       done = rsp_i.arready;
        default: done = rsp_i.rvalid;
      endcase
      if (abort_on_reset && (blocked_i || resets != resets_at_start)) begin
        aborted = 1'b1;
        done    = 1'b1;
      end
      if (done) begin
        break;
      end
      if (++waited > timeout) begin
        $fatal(1, "%s: no %s for 0x%05x within %0d clocks", NAME, what, addr, timeout);
      end
      @(negedge clk_i);
    end
  endtask

  task automatic write(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data,
                       output logic [1:0] resp);
    bit          aborted;
    int unsigned resets_at_start;
    writes_open++;
    fork
      begin
        bit unused;
        pause(max_delay);
        awvalid = 1'b1;
        awaddr  = addr;
        await("awready", addr, 0, 1'b0, 0, unused);
        @(negedge clk_i);
        awvalid = 1'b0;
      end
      begin
        bit unused;
        pause(max_delay);
        wvalid = 1'b1;
        wdata  = data;
        await("wready", addr, 1, 1'b0, 0, unused);
        @(negedge clk_i);
        wvalid = 1'b0;
      end
    join

    // A request held through a reset is taken after it and still answered
    resets_at_start = resets;
    pause(max_ready_delay, min_ready_delay);
    bready = 1'b1;
    await("write response", addr, 2, 1'b1, resets_at_start, aborted);
    resp = aborted ? 2'bxx : rsp_i.bresp;
    @(negedge clk_i);
    bready = 1'b0;
    writes_open--;
    writes++;
  endtask

  task automatic read(input logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data,
                      output logic [1:0] resp);
    bit          aborted;
    int unsigned resets_at_start;
    reads_open++;
    pause(max_delay);
    arvalid = 1'b1;
    araddr  = addr;
    await("arready", addr, 3, 1'b0, 0, aborted);
    resets_at_start = resets;
    @(negedge clk_i);
    arvalid = 1'b0;

    pause(max_ready_delay, min_ready_delay);
    rready = 1'b1;
    await("read data", addr, 4, 1'b1, resets_at_start, aborted);
    data = aborted ? 'x : rsp_i.rdata;
    resp = aborted ? 2'bxx : rsp_i.rresp;
    @(negedge clk_i);
    rready = 1'b0;
    reads_open--;
    reads++;
  endtask

  // ---------------------------------------------------------------------------
  // Checked transactions
  // ---------------------------------------------------------------------------
  function automatic void check(bit ok, string text);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s: %s", NAME, text);
    end
  endfunction

  task automatic write_expect(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data,
                              input logic [1:0] want);
    logic [1:0] resp;
    write(addr, data, resp);
    check(resp === want, $sformatf("write 0x%05x = 0x%08x answered %0d, expected %0d",
                                   addr, data, resp, want));
  endtask

  task automatic write_ok(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data);
    write_expect(addr, data, RESP_OKAY);
  endtask

  task automatic read_expect(input logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data,
                             input logic [1:0] want);
    logic [1:0] resp;
    read(addr, data, resp);
    check(resp === want, $sformatf("read 0x%05x answered %0d, expected %0d", addr, resp, want));
    if (want != RESP_OKAY) begin
      check(data === '0, $sformatf("read 0x%05x with error returned 0x%08x, expected 0",
                                   addr, data));
    end
  endtask

  task automatic read_ok(input logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data);
    read_expect(addr, data, RESP_OKAY);
  endtask

  task automatic read_check(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] want,
                            input logic [31:0] mask = '1);
    logic [31:0] data;
    read_ok(addr, data);
    check((data & mask) === (want & mask),
          $sformatf("read 0x%05x = 0x%08x, expected 0x%08x (mask 0x%08x)", addr, data, want,
                    mask));
  endtask

  // ---------------------------------------------------------------------------
  // Response protocol
  // ---------------------------------------------------------------------------
  b_stable : assert property (@(posedge clk_i) disable iff (blocked_i) rsp_i.bvalid && !req_o.bready |=>
      rsp_i.bvalid && $stable(rsp_i.bresp))
    else $error("%s: bvalid dropped or changed before bready", NAME);

  r_stable : assert property (@(posedge clk_i) disable iff (blocked_i) rsp_i.rvalid && !req_o.rready |=>
      rsp_i.rvalid && $stable({rsp_i.rdata, rsp_i.rresp}))
    else $error("%s: rvalid dropped or changed before rready", NAME);

  b_expected : assert property (@(posedge clk_i) disable iff (blocked_i) rsp_i.bvalid |-> writes_open != 0)
    else $error("%s: write response without a write", NAME);

  r_expected : assert property (@(posedge clk_i) disable iff (blocked_i) rsp_i.rvalid |-> reads_open != 0)
    else $error("%s: read response without a read", NAME);

  // No transfer is accepted while the logic behind the port is in reset. The
  // first edge of the run is not checked: flops start from random values, and
  // a synchronized reset net that starts low gives their asynchronous reset no
  // falling edge, so they clear only at that edge. The reset test checks the
  // asynchronous assertion in mid-run instead.
  bit started;

  always @(posedge clk_i) started <= 1'b1;

  in_reset : assert property (@(posedge clk_i) started && blocked_i |->
      !(req_o.awvalid && rsp_i.awready) && !(req_o.wvalid && rsp_i.wready) &&
      !(req_o.arvalid && rsp_i.arready) && !rsp_i.bvalid && !rsp_i.rvalid)
    else $error("%s: transfer during reset", NAME);

endmodule
