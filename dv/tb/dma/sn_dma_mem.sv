// =============================================================================
// sn_dma_mem.sv : AXI4 memory with backpressure and errors
// =============================================================================
module sn_dma_mem
  import sn_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  sn_axi_req_t req_i,
    output sn_axi_rsp_t rsp_o
);

  // ---------------------------------------------------------------------------
  // Settings, changed by the test at any time
  // ---------------------------------------------------------------------------
  int unsigned aw_ready_pct = 60;
  int unsigned w_ready_pct = 70;
  int unsigned b_latency_min = 1;
  int unsigned b_latency_max = 30;
  int unsigned error_bursts = 0;
  int          error_id = -1;
  int unsigned ar_ready_pct = 60;
  int unsigned r_ready_pct = 70;
  int unsigned r_latency_min = 1;
  int unsigned r_latency_max = 20;
  int unsigned read_error_bursts = 0;

  // One write beat accepted in four clocks on average
  function automatic void slow_mode(bit enable);
    w_ready_pct = enable ? 25 : 70;
  endfunction

  // ---------------------------------------------------------------------------
  // Storage, statistics and protocol errors
  // ---------------------------------------------------------------------------
  logic        [63:0] memory              [longint unsigned];
  longint             cycle = 0;
  int unsigned        protocol_errors = 0;
  int unsigned        bursts = 0;
  int unsigned        beats = 0;
  int unsigned        error_responses = 0;
  int unsigned        responses           [2];
  int unsigned        open_bursts         [2];
  int unsigned        aw_wait_max = 0;
  int unsigned        w_gap_max = 0;
  int unsigned        b_latency_seen = 0;
  int unsigned        reads = 0;
  int unsigned        read_beats = 0;
  int unsigned        open_reads          [2];
  int unsigned        class_bursts        [2][3];

  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned           beats;
    bit                    error;
    logic [63:0]           data[16];
  } burst_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    longint              due;
    bit                  error;
    longint              last_beat;
  } response_t;

  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned           len;
    int unsigned           beat;
    bit                    error;
    longint                due;
  } read_t;

  burst_t    address_queue[$];
  response_t response_queue[$];
  read_t     read_queue[$];

  function automatic void protocol(bit ok, string text);
    if (!ok) begin
      protocol_errors++;
      $error("memory: %s", text);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Ready and response drive
  // ---------------------------------------------------------------------------
  logic              awready = 1'b0;
  logic              wready = 1'b0;
  logic              bvalid = 1'b0;
  logic        [3:0] bid = '0;
  logic        [1:0] bresp = '0;
  int unsigned       aw_wait = 0;
  int unsigned       w_gap = 0;
  response_t         current;

  logic              arready = 1'b0;
  logic              rvalid = 1'b0;
  logic        [3:0] rid = '0;
  logic       [63:0] rdata = '0;
  logic        [1:0] rresp = '0;
  logic              rlast = 1'b0;

  always_comb begin
    rsp_o         = '0;
    rsp_o.awready = awready;
    rsp_o.wready  = wready;
    rsp_o.bvalid  = bvalid;
    rsp_o.bid     = bid;
    rsp_o.bresp   = bresp;
    rsp_o.arready = arready;
    rsp_o.rvalid  = rvalid;
    rsp_o.rid     = rid;
    rsp_o.rdata   = rdata;
    rsp_o.rresp   = rresp;
    rsp_o.rlast   = rlast;
  end

  sn_axi_req_t previous;
  bit          aw_held = 1'b0;
  bit          w_held = 1'b0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      arready <= 1'b0;
      rvalid  <= 1'b0;
      address_queue.delete();
      response_queue.delete();
      read_queue.delete();
      open_bursts[0] = 0;
      open_bursts[1] = 0;
      open_reads[0] = 0;
      open_reads[1] = 0;
      aw_wait = 0;
      w_gap = 0;
      previous = '0;
      aw_held = 1'b0;
      w_held = 1'b0;
    end else begin
      cycle <= cycle + 1;

      // Payload held while valid waits, checked independently of the design
      if (aw_held) begin
        protocol(req_i.awvalid && req_i.awaddr == previous.awaddr && req_i.awid == previous.awid,
                 "AW changed before awready");
      end
      if (w_held) begin
        protocol(req_i.wvalid && req_i.wdata == previous.wdata && req_i.wlast == previous.wlast,
                 "W changed before wready");
      end
      aw_held  = req_i.awvalid && !awready;
      w_held   = req_i.wvalid && !wready;
      previous = req_i;

      // Address channel
      if (req_i.awvalid && awready) begin
        burst_t burst;
        burst.id    = req_i.awid;
        burst.addr  = req_i.awaddr;
        burst.beats = 0;
        burst.error = (error_bursts > 0) && (error_id < 0 || error_id == int'(req_i.awid));
        if (burst.error) error_bursts--;
        protocol(req_i.awlen == 8'd15 && req_i.awsize == 3'd3 && req_i.awburst == 2'b01, $sformatf(
                 "burst form len %0d size %0d burst %0d", req_i.awlen, req_i.awsize, req_i.awburst
                 ));
        protocol(req_i.awaddr[11:0] + 12'd127 >= req_i.awaddr[11:0] && req_i.awaddr[6:0] == 0,
                 $sformatf("burst at 0x%010x crosses 4 KB or is unaligned", req_i.awaddr));
        protocol((req_i.awid[3] == 1'b0 || req_i.awid[2:1] == 2'd2) && req_i.awid[2:1] != 2'd3,
                 $sformatf("AW id 0x%0x is not a record or sample block write", req_i.awid));
        class_bursts[req_i.awid[0]][req_i.awid[2:1]]++;
        address_queue.push_back(burst);
        open_bursts[req_i.awid[0]]++;
        aw_wait_max = (aw_wait > aw_wait_max) ? aw_wait : aw_wait_max;
        aw_wait = 0;
      end else if (req_i.awvalid) begin
        aw_wait++;
      end

      // Data channel, in address order
      if (req_i.wvalid && wready) begin
        w_gap_max = (w_gap > w_gap_max) ? w_gap : w_gap_max;
        w_gap = 0;
        beats++;
        if (address_queue.size() == 0 || address_queue[0].beats >= 16) begin
          protocol(0, "W beat with no address accepted before it");
        end else begin
          protocol(req_i.wstrb == 8'hFF, "partial write strobe");
          address_queue[0].data[address_queue[0].beats] = req_i.wdata;
          address_queue[0].beats++;
          protocol(req_i.wlast == (address_queue[0].beats == 16), "wlast misplaced");
          if (address_queue[0].beats == 16) begin
            burst_t    done;
            response_t response;
            done = address_queue.pop_front();
            if (!done.error) begin
              for (int k = 0; k < 16; k++) begin
                memory[(longint'(done.addr)>>3)+k] = done.data[k];
              end
            end
            response.id        = done.id;
            response.error     = done.error;
            response.last_beat = cycle;
            response.due       = cycle + $urandom_range(b_latency_max, b_latency_min);
            response_queue.push_back(response);
            bursts++;
          end
        end
      end else if (req_i.wvalid) begin
        w_gap++;
      end

      // Response channel: in order per ID, any order between IDs
      if (bvalid && req_i.bready) begin
        bvalid <= 1'b0;
        responses[bid[0]]++;
        open_bursts[bid[0]]--;
        if (bresp != RESP_OKAY) error_responses++;
      end
      if (!bvalid || req_i.bready) begin
        int pick;
        pick = -1;
        for (int i = 0; i < response_queue.size(); i++) begin
          bit first_of_id;
          first_of_id = 1'b1;
          for (int j = 0; j < i; j++) begin
            if (response_queue[j].id == response_queue[i].id) first_of_id = 1'b0;
          end
          if (first_of_id && response_queue[i].due <= cycle && (pick < 0 || $urandom_range(
                  1
              ))) begin
            pick = i;
          end
        end
        if (pick >= 0) begin
          current = response_queue[pick];
          response_queue.delete(pick);
          bvalid <= 1'b1;
          bid    <= current.id;
          bresp  <= current.error ? RESP_SLVERR : RESP_OKAY;
          if (cycle - current.last_beat > b_latency_seen) begin
            b_latency_seen = int'(cycle - current.last_beat);
          end
        end
      end

      // Read address channel
      if (req_i.arvalid && arready) begin
        read_t rd;
        rd.id    = req_i.arid;
        rd.addr  = req_i.araddr;
        rd.len   = req_i.arlen;
        rd.beat  = 0;
        rd.error = read_error_bursts > 0;
        rd.due   = cycle + $urandom_range(r_latency_max, r_latency_min);
        if (rd.error) read_error_bursts--;
        protocol(req_i.arid[3] == 1'b0 && req_i.arid[2:1] == 2'd3, $sformatf(
                 "AR id 0x%0x is not a read", req_i.arid));
        protocol(req_i.arsize == 3'd3 && req_i.arburst == 2'b01 && req_i.araddr[2:0] == 0,
                 "read burst form");
        protocol(32'(req_i.araddr[11:0]) + 8 * (32'(req_i.arlen) + 1) <= 4096,
                 $sformatf("read at 0x%010x crosses 4 KB", req_i.araddr));
        read_queue.push_back(rd);
        open_reads[req_i.arid[0]]++;
        reads++;
      end

      // Read data, in request order, held until rready
      if (rvalid && req_i.rready) begin
        read_beats++;
        if (rlast) begin
          open_reads[rid[0]]--;
          void'(read_queue.pop_front());
        end else begin
          read_queue[0].beat++;
        end
      end
      if (!rvalid || req_i.rready) begin
        rvalid <= 1'b0;
        if (read_queue.size() > 0 && read_queue[0].due <= cycle
            && $urandom_range(99) < r_ready_pct) begin
          read_t rd;
          rd = read_queue[0];
          begin
            rvalid <= 1'b1;
            rid    <= rd.id;
            rdata  <= read_beat(rd.addr + AXI_ADDR_W'(8 * rd.beat));
            rresp  <= rd.error ? RESP_SLVERR : RESP_OKAY;
            rlast  <= (rd.beat == rd.len);
          end
        end
      end

      awready <= ($urandom_range(99) < aw_ready_pct);
      arready <= ($urandom_range(99) < ar_ready_pct);
      wready  <= ($urandom_range(99) < w_ready_pct);
    end
  end

  // ---------------------------------------------------------------------------
  // Access for the checker
  // ---------------------------------------------------------------------------
  function automatic logic [63:0] read_beat(logic [AXI_ADDR_W-1:0] addr);
    longint unsigned key;
    key = longint'(addr) >> 3;
    return memory.exists(key) ? memory[key] : 64'hDEAD_DEAD_DEAD_DEAD;
  endfunction

  function automatic void write_beat(logic [AXI_ADDR_W-1:0] addr, logic [63:0] data);
    memory[longint'(addr) >> 3] = data;
  endfunction

  function automatic void clear();
    memory.delete();
  endfunction

endmodule
