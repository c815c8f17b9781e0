// =============================================================================
// sn_axi_mem_model.sv : AXI4 memory with backpressure and errors
// =============================================================================
`timescale 1ns / 1ps

module sn_axi_mem_model
  import sn_pkg::*;
  import sn_top_tb_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,
  input  sn_axi_req_t req_i,
  output sn_axi_rsp_t rsp_o
);

  // ---------------------------------------------------------------------------
  // Settings, changed by tests at any time
  // ---------------------------------------------------------------------------
  int unsigned aw_ready_pct  = 70;
  int unsigned w_ready_pct   = 70;
  int unsigned ar_ready_pct  = 70;
  int unsigned b_latency_min = 1;
  int unsigned b_latency_max = 40;
  int unsigned r_latency_min = 2;
  int unsigned r_latency_max = 40;
  int unsigned r_beat_pct    = 70;
  bit          stall_writes  = 1'b0;
  bit          stall_reads   = 1'b0;

  // Write bursts that get SLVERR: the next write_errors bursts, and any burst
  // starting inside [error_base, error_limit)
  int unsigned           write_errors = 0;
  int unsigned           read_errors  = 0;
  logic [AXI_ADDR_W-1:0] error_base   = '1;
  logic [AXI_ADDR_W-1:0] error_limit  = '0;

  // One write beat in four clocks on average
  function automatic void slow_mode(bit enable);
    w_ready_pct = enable ? 25 : 70;
  endfunction

  // ---------------------------------------------------------------------------
  // Storage and records
  // ---------------------------------------------------------------------------
  logic [AXI_DATA_W-1:0] memory[longint unsigned];
  mailbox #(sn_axi_burst) completed = new();
  longint unsigned        cycle;
  longint unsigned        write_beats;
  longint unsigned        write_bursts;
  longint unsigned        read_bursts;
  longint unsigned        error_bursts;

  function automatic logic [AXI_DATA_W-1:0] peek(logic [AXI_ADDR_W-1:0] addr);
    longint unsigned word;
    word = longint'(addr >> 3);
    if (memory.exists(word)) begin
      return memory[word];
    end

    // Unwritten words read back their own address
    return {24'd0, addr};
  endfunction

  function automatic void poke(logic [AXI_ADDR_W-1:0] addr, logic [AXI_DATA_W-1:0] data);
    memory[longint'(addr >> 3)] = data;
  endfunction

  // ---------------------------------------------------------------------------
  // Channel state
  // ---------------------------------------------------------------------------
  sn_rng           rng;
  sn_axi_burst     aw_queue[$];
  sn_w_beat_t      w_queue[$];
  sn_axi_burst     b_queue[$];
  longint unsigned b_due[$];
  sn_read_t        r_queue[$];

  initial begin
    rng = new({seed_name("axi_mem"), "/", $sformatf("%m")});
  end

  function automatic int unsigned latency(int unsigned low, int unsigned high);
    return (high > low) ? rng.range(low, high) : low;
  endfunction

  function automatic bit in_error_range(logic [AXI_ADDR_W-1:0] addr);
    return addr >= error_base && addr < error_limit;
  endfunction

  // ---------------------------------------------------------------------------
  // Clocked behaviour
  // ---------------------------------------------------------------------------
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      b_due.delete();
      r_queue.delete();
      rsp_o <= '0;
    end else begin
      sn_axi_rsp_t next;
      next = rsp_o;
      cycle++;

      // Handshakes of the edge
      if (req_i.awvalid && rsp_o.awready) begin
        sn_axi_burst burst;
        burst          = new();
        burst.id       = req_i.awid;
        burst.addr     = req_i.awaddr;
        burst.beats    = int'(req_i.awlen) + 1;
        burst.aw_cycle = cycle;
        aw_queue.push_back(burst);
      end

      if (req_i.wvalid && rsp_o.wready) begin
        w_queue.push_back('{data: req_i.wdata, last: req_i.wlast});
        write_beats++;
      end

      if (rsp_o.bvalid && req_i.bready) begin
        sn_axi_burst done;
        done         = b_queue.pop_front();
        void'(b_due.pop_front());
        done.b_cycle = cycle;
        void'(completed.try_put(done));
      end

      if (req_i.arvalid && rsp_o.arready) begin
        sn_read_t read;
        read.id    = req_i.arid;
        read.addr  = req_i.araddr;
        read.beats = int'(req_i.arlen) + 1;
        read.sent  = 0;
        read.resp  = RESP_OKAY;
        read.due   = cycle + latency(r_latency_min, r_latency_max);
        if (read_errors != 0) begin
          read.resp = RESP_SLVERR;
          read_errors--;
        end
        r_queue.push_back(read);
        read_bursts++;
      end

      if (rsp_o.rvalid && req_i.rready) begin
        r_queue[0].sent++;
        if (r_queue[0].sent == r_queue[0].beats) begin
          void'(r_queue.pop_front());
        end
      end

      // Bursts whose beats have all arrived are written and answered
      while (aw_queue.size() != 0 && w_queue.size() >= aw_queue[0].beats) begin
        sn_axi_burst burst;
        burst = aw_queue.pop_front();
        for (int unsigned i = 0; i < burst.beats; i++) begin
          burst.data.push_back(w_queue.pop_front().data);
        end
        burst.last_w_cycle = cycle;
        burst.resp         = RESP_OKAY;
        if (write_errors != 0 || in_error_range(burst.addr)) begin
          burst.resp = RESP_SLVERR;
          if (write_errors != 0) begin
            write_errors--;
          end
          error_bursts++;
        end else begin
          foreach (burst.data[i]) begin
            poke(burst.addr + AXI_ADDR_W'(8 * i), burst.data[i]);
          end
        end
        b_queue.push_back(burst);
        b_due.push_back(cycle + latency(b_latency_min, b_latency_max));
        write_bursts++;
      end

      // Ready signals are drawn every clock, independent of valid
      next.awready = !stall_writes && rng.percent(aw_ready_pct);
      next.wready  = !stall_writes && rng.percent(w_ready_pct);
      next.arready = !stall_reads && rng.percent(ar_ready_pct);

      // Write responses in order of completion
      if (!(rsp_o.bvalid && !req_i.bready)) begin
        next.bvalid = b_queue.size() != 0 && b_due[0] <= cycle;
        next.bid    = next.bvalid ? b_queue[0].id : '0;
        next.bresp  = next.bvalid ? b_queue[0].resp : RESP_OKAY;
      end

      // Read data in order of request, with gaps between beats
      if (!(rsp_o.rvalid && !req_i.rready)) begin
        next.rvalid = r_queue.size() != 0 && r_queue[0].due <= cycle && rng.percent(r_beat_pct);
        if (next.rvalid) begin
          next.rid   = r_queue[0].id;
          next.rdata = peek(r_queue[0].addr + AXI_ADDR_W'(8 * r_queue[0].sent));
          next.rresp = r_queue[0].resp;
          next.rlast = r_queue[0].sent + 1 == r_queue[0].beats;
        end else begin
          next.rid   = '0;
          next.rdata = '0;
          next.rresp = RESP_OKAY;
          next.rlast = 1'b0;
        end
      end

      rsp_o <= next;
    end
  end

endmodule
