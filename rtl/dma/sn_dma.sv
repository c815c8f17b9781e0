// =============================================================================
// sn_dma.sv : record rings of both partitions on the AXI4 manager
// =============================================================================
`include "sn_assert.svh"

module sn_dma
  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_reg_pkg::*;
  import sn_dma_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Records and time marks
    input  sn_record_t    [NUM_PARTS-1:0] record_i,
    output logic          [NUM_PARTS-1:0] record_ready_o,
    input  sn_time_mark_t                 time_mark_i,
    input  logic          [NUM_PARTS-1:0] tm_enable_i,

    // Settings, status and partition control
    input  sn_lock_cfg_t                        lock_cfg_i,
    input  sn_dma_ring_cfg_t    [NUM_PARTS-1:0] ring_cfg_i,
    output sn_dma_ring_status_t [NUM_PARTS-1:0] ring_status_o,
    input  logic                [NUM_PARTS-1:0] soft_reset_i,
    output logic                [NUM_PARTS-1:0] soft_reset_idle_o,
    output sn_events_t          [NUM_PARTS-1:0] events_o,

    // Memory
    output sn_axi_req_t mem_req_o,
    input  sn_axi_rsp_t mem_rsp_i
);

  // ---------------------------------------------------------------------------
  // RAM slot phase
  // ---------------------------------------------------------------------------
  // Queue RAMs take staged record words on even clocks and serve the write
  // channel on odd clocks, so each side gets 128 bits every two clocks.
  logic write_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_slot_q <= 1'b0;
    end else begin
      write_slot_q <= !write_slot_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Queues and rings
  // ---------------------------------------------------------------------------
  logic [NUM_PARTS-1:0]                    head_valid;
  logic [NUM_PARTS-1:0][       SLOT_W-1:0] head_slot;
  logic [NUM_PARTS-1:0]                    head_issue;
  logic [NUM_PARTS-1:0]                    head_drop;
  logic [NUM_PARTS-1:0]                    tm_lost;
  logic [NUM_PARTS-1:0]                    queue_read;
  logic [NUM_PARTS-1:0][ QUEUE_WORD_W-1:0] queue_data;
  logic [NUM_PARTS-1:0]                    read_done;
  logic [NUM_PARTS-1:0]                    queue_idle;
  logic [NUM_PARTS-1:0]                    ring_accept;
  logic [NUM_PARTS-1:0][   AXI_ADDR_W-1:0] ring_address;
  logic [NUM_PARTS-1:0]                    response;
  logic [NUM_PARTS-1:0]                    full_event;
  logic [NUM_PARTS-1:0]                    error_event;
  logic [NUM_PARTS-1:0][OUTSTANDING_W-1:0] outstanding_q;
  logic [   SLOT_W-1:0]                    read_slot;
  logic [   WORD_W-1:0]                    read_word_q;
  logic [   SLOT_W-1:0]                    done_slot;
  logic                                    response_error;

  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_part
    sn_dma_queue #(
        .PART(sn_part_e'(p))
    ) u_queue (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .soft_reset_i    (soft_reset_i[p]),
        .write_slot_i    (write_slot_q),
        .record_i        (record_i[p]),
        .record_ready_o  (record_ready_o[p]),
        .time_mark_i     (time_mark_i),
        .tm_enable_i     (tm_enable_i[p]),
        .tm_lost_o       (tm_lost[p]),
        .head_valid_o    (head_valid[p]),
        .head_slot_o     (head_slot[p]),
        .head_issue_i    (head_issue[p]),
        .head_drop_i     (head_drop[p]),
        .read_i          (queue_read[p]),
        .read_slot_i     (read_slot),
        .read_word_i     (read_word_q),
        .read_data_o     (queue_data[p]),
        .read_done_i     (read_done[p]),
        .read_done_slot_i(done_slot),
        .idle_o          (queue_idle[p])
    );

    sn_dma_ring u_ring (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .soft_reset_i    (soft_reset_i[p]),
        .cfg_i           (ring_cfg_i[p]),
        .window_base_i   (lock_cfg_i.window_base[p]),
        .window_size_i   (lock_cfg_i.window_size[p]),
        .outstanding_i   (outstanding_q[p]),
        .accept_o        (ring_accept[p]),
        .address_o       (ring_address[p]),
        .issue_i         (head_issue[p]),
        .drop_i          (head_drop[p] && !soft_reset_i[p]),
        .lost_i          (tm_lost[p]),
        .response_i      (response[p]),
        .response_error_i(response_error),
        .status_o        (ring_status_o[p]),
        .full_event_o    (full_event[p]),
        .error_event_o   (error_event[p])
    );

    always_comb begin
      events_o[p]               = '0;
      events_o[p].dma_ring_full = full_event[p];
      events_o[p].dma_error     = error_event[p];
    end

    assign soft_reset_idle_o[p] = queue_idle[p] && (outstanding_q[p] == '0);
  end

  // ---------------------------------------------------------------------------
  // Issue arbitration
  // ---------------------------------------------------------------------------
  logic                       aw_valid_q;
  logic     [   AXI_ID_W-1:0] aw_id_q;
  logic     [ AXI_ADDR_W-1:0] aw_addr_q;
  sn_part_e                   aw_part_q;
  logic     [     SLOT_W-1:0] aw_slot_q;
  sn_part_e                   priority_q;
  logic     [  NUM_PARTS-1:0] want;
  logic                       issue_open;
  logic                       token;
  logic                       grant_valid;
  sn_part_e                   grant;
  logic     [OUTSTANDING_W:0] outstanding_total;
  logic                       aw_accepted;
  logic                       order_full;

  assign outstanding_total = (OUTSTANDING_W + 1)'(outstanding_q[PART_A])
                           + (OUTSTANDING_W + 1)'(outstanding_q[PART_B]);
  assign issue_open = !aw_valid_q && token && !order_full
                   && (32'(outstanding_total) < OUTSTANDING_MAX);

  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      want[p]      = head_valid[p] && !soft_reset_i[p] && ring_accept[p];
      head_drop[p] = head_valid[p] && (soft_reset_i[p] || !ring_accept[p]);
    end
    grant_valid = issue_open && (|want);
    if (want[PART_A] && want[PART_B]) begin
      grant = priority_q;
    end else if (want[PART_B]) begin
      grant = PART_B;
    end else begin
      grant = PART_A;
    end
    head_issue        = '0;
    head_issue[grant] = grant_valid;
  end

  assign aw_accepted = aw_valid_q && mem_rsp_i.awready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_id_q    <= '0;
      aw_addr_q  <= '0;
      aw_part_q  <= PART_A;
      aw_slot_q  <= '0;
      priority_q <= PART_A;
    end else begin
      if (grant_valid) begin
        aw_valid_q <= 1'b1;
        aw_id_q    <= axi_id(grant, CLASS_DUMP);
        aw_addr_q  <= ring_address[grant];
        aw_part_q  <= grant;
        aw_slot_q  <= head_slot[grant];
        priority_q <= sn_part_e'(!grant);
      end else if (aw_accepted) begin
        aw_valid_q <= 1'b0;
      end
    end
  end

  sn_dma_bucket u_dump_bucket (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .setting_i(lock_cfg_i.regulator[CLASS_DUMP]),
      .take_i   (grant_valid),
      .token_o  (token)
  );

  // ---------------------------------------------------------------------------
  // Outstanding writes, counted from issue to B response
  // ---------------------------------------------------------------------------
  sn_part_e response_part;

  assign response_part  = sn_part_e'(mem_rsp_i.bid[0]);
  assign response_error = (mem_rsp_i.bresp != RESP_OKAY);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PARTS; p++) begin
        outstanding_q[p] <= outstanding_q[p]
                          + OUTSTANDING_W'(head_issue[p])
                          - OUTSTANDING_W'(mem_rsp_i.bvalid && (response_part == sn_part_e'(p)));
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      response[p] = mem_rsp_i.bvalid && (response_part == sn_part_e'(p)) && !soft_reset_i[p];
    end
  end

  // ---------------------------------------------------------------------------
  // Write data order
  // ---------------------------------------------------------------------------
  sn_dma_order_t                                   order_in;
  sn_dma_order_t                                   order_head;
  logic                                            order_empty;
  logic                                            order_pop;
  logic          [$clog2(OUTSTANDING_MAX + 1)-1:0] order_count;

  assign order_in.part = aw_part_q;
  assign order_in.slot = aw_slot_q;

  sn_dma_fifo #(
      .WIDTH($bits(sn_dma_order_t)),
      .DEPTH(OUTSTANDING_MAX)
  ) u_order (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (aw_accepted),
      .data_i (order_in),
      .pop_i  (order_pop),
      .data_o (order_head),
      .empty_o(order_empty),
      .full_o (order_full),
      .count_o(order_count)
  );

  // ---------------------------------------------------------------------------
  // Record reader
  // ---------------------------------------------------------------------------
  localparam int unsigned WDATA_COUNT_W = $clog2(WDATA_DEPTH + 1);

  typedef struct packed {
    logic                    last;
    logic [QUEUE_WORD_W-1:0] data;
  } sn_dma_word_t;

  logic                             read;
  logic                             read_last;
  logic                             pending_q;
  logic                             pending_last_q;
  sn_part_e                         pending_part_q;
  sn_dma_word_t                     word_in;
  sn_dma_word_t                     word_head;
  logic                             word_empty;
  logic                             word_pop;
  logic         [WDATA_COUNT_W-1:0] word_count;
  logic                             word_full;

  assign read = !order_empty && !write_slot_q && (32'(word_count) + 32'(pending_q) < WDATA_DEPTH);
  assign read_last = (read_word_q == WORD_W'(RECORD_WORDS - 1));
  assign read_slot = order_head.slot;
  assign done_slot = order_head.slot;
  assign order_pop = read && read_last;

  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      queue_read[p] = read && (order_head.part == sn_part_e'(p));
      read_done[p]  = order_pop && (order_head.part == sn_part_e'(p));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_word_q    <= '0;
      pending_q      <= 1'b0;
      pending_last_q <= 1'b0;
      pending_part_q <= PART_A;
    end else begin
      pending_q <= read;
      if (read) begin
        read_word_q    <= read_last ? '0 : read_word_q + 1'b1;
        pending_last_q <= read_last;
        pending_part_q <= order_head.part;
      end
    end
  end

  assign word_in.last = pending_last_q;
  assign word_in.data = queue_data[pending_part_q];

  sn_dma_fifo #(
      .WIDTH($bits(sn_dma_word_t)),
      .DEPTH(WDATA_DEPTH)
  ) u_wdata (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (pending_q),
      .data_i (word_in),
      .pop_i  (word_pop),
      .data_o (word_head),
      .empty_o(word_empty),
      .full_o (word_full),
      .count_o(word_count)
  );

  // ---------------------------------------------------------------------------
  // Write channel, two beats per queue word
  // ---------------------------------------------------------------------------
  logic high_half_q;
  logic w_accepted;

  assign w_accepted = !word_empty && mem_rsp_i.wready;
  assign word_pop   = w_accepted && high_half_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_half_q <= 1'b0;
    end else if (w_accepted) begin
      high_half_q <= !high_half_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Memory port
  // ---------------------------------------------------------------------------
  always_comb begin
    mem_req_o = '0;
    mem_req_o.awvalid = aw_valid_q;
    mem_req_o.awid = aw_id_q;
    mem_req_o.awaddr = aw_addr_q;
    mem_req_o.awlen = AXI_LEN_RECORD;
    mem_req_o.awsize = AXI_SIZE_8_BYTES;
    mem_req_o.awburst = AXI_BURST_INCR;
    mem_req_o.wvalid = !word_empty;
    mem_req_o.wdata   = high_half_q ? word_head.data[QUEUE_WORD_W-1:AXI_DATA_W]
                                    : word_head.data[AXI_DATA_W-1:0];
    mem_req_o.wstrb = '1;
    mem_req_o.wlast = word_head.last && high_half_q;
    mem_req_o.bready = 1'b1;
    mem_req_o.arvalid = 1'b0;
    mem_req_o.arsize = AXI_SIZE_8_BYTES;
    mem_req_o.arburst = AXI_BURST_INCR;
    mem_req_o.rready = 1'b1;
  end

  // This landing issues no reads, so the read data fields are not used.
  logic unused_fields;

  assign unused_fields = ^{
    mem_rsp_i.arready,
    mem_rsp_i.rvalid,
    mem_rsp_i.rid,
    mem_rsp_i.rdata,
    mem_rsp_i.rresp,
    mem_rsp_i.rlast,
    mem_rsp_i.bid[AXI_ID_W-1:1],
    lock_cfg_i
  };

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT_HANDSHAKE(AwHeld, mem_req_o.awvalid, mem_rsp_i.awready, {
                       mem_req_o.awid, mem_req_o.awaddr, mem_req_o.awlen, mem_req_o.awsize,
                       mem_req_o.awburst})
  `SN_ASSERT_HANDSHAKE(WHeld, mem_req_o.wvalid, mem_rsp_i.wready, {
                       mem_req_o.wdata, mem_req_o.wstrb, mem_req_o.wlast})
  `SN_ASSERT(NoBurstAcross4k,
             mem_req_o.awvalid |-> ({1'b0, mem_req_o.awaddr[11:0]} + 13'(RECORD_BYTES) <= 13'h1000))
  `SN_ASSERT(ResponseOnlyWhenOutstanding, mem_rsp_i.bvalid |-> (outstanding_q[response_part] != '0))
  `SN_ASSERT(ResponseIdOfDumpWrite,
             mem_rsp_i.bvalid |-> (mem_rsp_i.bid[AXI_ID_W-1:1] == {1'b0, CLASS_DUMP}))
  `SN_ASSERT(NoReadData, !mem_rsp_i.rvalid)
  `SN_ASSERT(OutstandingBounded, 32'(outstanding_total) <= OUTSTANDING_MAX)
  `SN_ASSERT(OrderWithinOutstanding, 32'(order_count) <= 32'(outstanding_total))
  `SN_ASSERT(ReadDataHasRoom, pending_q |-> !word_full)
  `SN_ASSERT(OneIssuePerClock, $onehot0(head_issue))
  `SN_ASSERT(IssueNotInSoftReset, |(head_issue & soft_reset_i) == 1'b0)
  `SN_ASSERT_KNOWN(AwValidKnown, mem_req_o.awvalid)
  `SN_ASSERT_KNOWN(WValidKnown, mem_req_o.wvalid)

`ifdef SN_ASSERTIONS_ON
  // W data follows AW: a burst's first beat is sent only after its address
  int unsigned aw_bursts_q;
  int unsigned w_bursts_q;
  logic        w_in_burst_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_bursts_q  <= 0;
      w_bursts_q   <= 0;
      w_in_burst_q <= 1'b0;
    end else begin
      if (aw_accepted) begin
        aw_bursts_q <= aw_bursts_q + 1;
      end
      if (w_accepted && !w_in_burst_q) begin
        w_bursts_q <= w_bursts_q + 1;
      end
      if (w_accepted) begin
        w_in_burst_q <= !mem_req_o.wlast;
      end
    end
  end

  `SN_ASSERT(WriteDataAfterAddress,
             (mem_req_o.wvalid && !w_in_burst_q) |-> (aw_bursts_q > w_bursts_q))
`endif

endmodule
