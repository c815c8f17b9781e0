// =============================================================================
// sn_dma.sv : record rings and acquisition reads on the AXI4 manager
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
    input  sn_record_t    [NUM_PARTS-1:0] peak_i,
    output logic          [NUM_PARTS-1:0] peak_ready_o,
    input  sn_time_mark_t                 time_mark_i,
    input  logic          [NUM_PARTS-1:0] tm_enable_i,

    // Acquisition reads
    input  sn_acq_rd_req_t acq_rd_req_i,
    output logic           acq_rd_ready_o,
    output sn_acq_rd_rsp_t acq_rd_rsp_o,

    // Snapshot capture
    input  sn_dma_capture_req_t    [NUM_PARTS-1:0]             capture_req_i,
    output sn_dma_capture_status_t [NUM_PARTS-1:0]             capture_status_o,
    input  logic                   [NUM_BANDS-1:0][SIDX_W-1:0] ring_widx_i,
    output sn_ring_rd_req_t        [NUM_BANDS-1:0]             snap_req_o,
    input  sn_ring_rd_rsp_t        [NUM_BANDS-1:0]             snap_rsp_i,

    // Channel generations and occupancy
    input  logic [NUM_CHANNELS-1:0][GEN_W-1:0] chan_gen_i,
    output logic [NUM_CHANNELS-1:0]            chan_busy_o,

    // Settings, status and partition control
    input  sn_lock_cfg_t                                            lock_cfg_i,
    input  sn_regulator_t       [NUM_PARTS-1:0][NUM_CLASSES-1:0] regulator_i,
    input  sn_dma_ring_cfg_t    [NUM_PARTS-1:0][NUM_CLASSES-1:0] ring_cfg_i,
    output sn_dma_ring_status_t [NUM_PARTS-1:0][NUM_CLASSES-1:0] ring_status_o,
    output logic                [NUM_PARTS-1:0][DROP_COUNT_W-1:0] stale_drops_o,
    input  logic                [NUM_PARTS-1:0]                  soft_reset_i,
    output logic                [NUM_PARTS-1:0]                  soft_reset_idle_o,
    output sn_events_t          [NUM_PARTS-1:0]                  events_o,

    // Memory
    output sn_axi_req_t mem_req_o,
    input  sn_axi_rsp_t mem_rsp_i
);

  localparam int unsigned K = NUM_CLASSES;
  localparam int unsigned CHAN_IDX_W = $clog2(NUM_CHANNELS);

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
  // Snapshot capture
  // ---------------------------------------------------------------------------
  sn_record_t [NUM_PARTS-1:0]                 capture_record;
  logic       [NUM_PARTS-1:0]                 capture_block;
  logic       [NUM_PARTS-1:0]                 capture_ready;
  logic       [NUM_PARTS-1:0]                 capture_done;
  logic       [NUM_PARTS-1:0]                 capture_idle;
  logic       [NUM_PARTS-1:0][AXI_ADDR_W-1:0] block_address;
  logic       [NUM_PARTS-1:0]                 block_ok;
  logic       [NUM_PARTS-1:0]                 block_take;
  logic       [NUM_PARTS-1:0]                 capture_take;

  sn_dma_capture u_capture (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .soft_reset_i  (soft_reset_i),
      .window_base_i (lock_cfg_i.window_base),
      .window_size_i (lock_cfg_i.window_size),
      .req_i         (capture_req_i),
      .status_o      (capture_status_o),
      .done_o        (capture_done),
      .idle_o        (capture_idle),
      .ring_widx_i   (ring_widx_i),
      .snap_req_o    (snap_req_o),
      .snap_rsp_i    (snap_rsp_i),
      .record_o      (capture_record),
      .record_block_o(capture_block),
      .record_ready_i(capture_ready),
      .block_address_o(block_address),
      .block_ok_o    (block_ok),
      .block_take_i  (block_take),
      .record_take_i (capture_take)
  );

  // ---------------------------------------------------------------------------
  // Queues and rings
  // ---------------------------------------------------------------------------
  logic        [NUM_PARTS-1:0][K-1:0]                    head_valid;
  logic        [NUM_PARTS-1:0][K-1:0][       SLOT_W-1:0] head_slot;
  sn_dma_tag_t [NUM_PARTS-1:0][K-1:0]                    head_tag;
  logic        [NUM_PARTS-1:0][K-1:0]                    head_issue;
  logic        [NUM_PARTS-1:0][K-1:0]                    head_drop;
  logic        [NUM_PARTS-1:0][K-1:0]                    ring_drop;
  logic        [NUM_PARTS-1:0][K-1:0]                    stale_drop;
  logic        [NUM_PARTS-1:0][K-1:0]                    want;
  logic        [NUM_PARTS-1:0][K-1:0]                    token;
  logic        [NUM_PARTS-1:0]                           tm_lost;
  logic        [NUM_PARTS-1:0][K-1:0]                    queue_read;
  logic        [NUM_PARTS-1:0][K-1:0][ QUEUE_WORD_W-1:0] queue_data;
  logic        [NUM_PARTS-1:0][K-1:0]                    read_done;
  logic        [NUM_PARTS-1:0][K-1:0]                    queue_idle;
  logic        [NUM_PARTS-1:0][K-1:0]                    ring_accept;
  logic        [NUM_PARTS-1:0][K-1:0]                    ring_open;
  logic        [NUM_PARTS-1:0][K-1:0][   AXI_ADDR_W-1:0] ring_address;
  logic        [NUM_PARTS-1:0][K-1:0]                    head_block;
  logic        [NUM_PARTS-1:0][OUTSTANDING_W-1:0]        blocks_q;
  logic        [NUM_PARTS-1:0][K-1:0]                    response;
  logic        [NUM_PARTS-1:0][K-1:0]                    full_event;
  logic        [NUM_PARTS-1:0][K-1:0]                    error_event;
  logic        [NUM_PARTS-1:0][OUTSTANDING_W-1:0]        outstanding_q;
  logic        [NUM_PARTS-1:0][READS_W-1:0]              reads_open;
  logic        [   SLOT_W-1:0]                           read_slot;
  logic        [   WORD_W-1:0]                           read_word;
  logic        [   SLOT_W-1:0]                           done_slot;
  logic                                                  response_error;
  logic                                                  response_block;
  sn_part_e                                              response_part;
  sn_class_e                                             response_class;
  logic        [NUM_PARTS-1:0]                           stale_event_q;
  logic        [NUM_PARTS-1:0][DROP_COUNT_W-1:0]         stale_count_q;

  assign response_part  = sn_part_e'(mem_rsp_i.bid[0]);
  assign response_class = sn_class_e'(mem_rsp_i.bid[2:1]);
  assign response_error = (mem_rsp_i.bresp != RESP_OKAY);
  assign response_block = mem_rsp_i.bid[AXI_ID_BLOCK];

  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_part
    sn_record_t [K-1:0] source;
    logic       [K-1:0] source_ready;

    assign source[CLASS_DUMP]     = record_i[p];
    assign source[CLASS_PEAK]     = peak_i[p];
    assign source[CLASS_SNAPSHOT] = capture_record[p];
    assign record_ready_o[p]      = source_ready[CLASS_DUMP];
    assign peak_ready_o[p]        = source_ready[CLASS_PEAK];
    assign capture_ready[p]       = source_ready[CLASS_SNAPSHOT];

    for (genvar k = 0; k < K; k++) begin : g_class
      logic decided_q;
      logic accept_q;
      logic stale_q;
      logic stale;
      logic lost;
      logic block_q;
      logic waits_q;
      logic tag_block;
      logic head_ready;
      logic head_open;
      logic [AXI_ADDR_W-1:0] slot_address;

      sn_dma_queue #(
          .PART (sn_part_e'(p)),
          .CLASS(sn_class_e'(k))
      ) u_queue (
          .clk_i           (clk_i),
          .rst_ni          (rst_ni),
          .soft_reset_i    (soft_reset_i[p]),
          .write_slot_i    (write_slot_q),
          .record_i        (source[k]),
          .block_i         ((k == CLASS_SNAPSHOT) ? capture_block[p] : 1'b0),
          .record_ready_o  (source_ready[k]),
          .time_mark_i     (time_mark_i),
          .tm_enable_i     (tm_enable_i[p] && (k == CLASS_DUMP)),
          .tm_lost_o       (lost),
          .head_valid_o    (head_valid[p][k]),
          .head_slot_o     (head_slot[p][k]),
          .head_tag_o      (head_tag[p][k]),
          .head_issue_i    (head_issue[p][k]),
          .head_drop_i     (head_drop[p][k]),
          .read_i          (queue_read[p][k]),
          .read_slot_i     (read_slot),
          .read_word_i     (read_word),
          .read_data_o     (queue_data[p][k]),
          .read_done_i     (read_done[p][k]),
          .read_done_slot_i(done_slot),
          .idle_o          (queue_idle[p][k])
      );

      if (k == CLASS_DUMP) begin : g_marks
        assign tm_lost[p] = lost;
      end else begin : g_no_marks
        logic unused_lost;
        assign unused_lost = lost;
      end

      sn_dma_ring u_ring (
          .clk_i           (clk_i),
          .rst_ni          (rst_ni),
          .soft_reset_i    (soft_reset_i[p]),
          .cfg_i           (ring_cfg_i[p][k]),
          .window_base_i   (lock_cfg_i.window_base[p]),
          .window_size_i   (lock_cfg_i.window_size[p]),
          .outstanding_i   (outstanding_q[p]),
          .accept_o        (ring_accept[p][k]),
          .open_o          (ring_open[p][k]),
          .address_o       (slot_address),
          .issue_i         (head_issue[p][k] && !head_block[p][k]),
          .drop_i          (ring_drop[p][k]),
          .lost_i          ((k == CLASS_DUMP) ? tm_lost[p] : 1'b0),
          .response_i      (response[p][k]),
          .response_error_i(response_error),
          .halt_i          ((k == CLASS_SNAPSHOT) && mem_rsp_i.bvalid && response_block
                            && response_error && (response_part == sn_part_e'(p))
                            && !soft_reset_i[p]),
          .status_o        (ring_status_o[p][k]),
          .full_event_o    (full_event[p][k]),
          .error_event_o   (error_event[p][k])
      );

      sn_dma_bucket u_bucket (
          .clk_i    (clk_i),
          .rst_ni   (rst_ni),
          .setting_i(regulator_i[p][k]),
          .take_i   (head_issue[p][k]),
          .token_o  (token[p][k])
      );

      // Head decision
      // The head is judged one clock before it is issued or dropped, so the
      // generation lookup and the ring-full compare end in flops. A sample
      // block needs its window only, and a capture record waits until every
      // block before it has been answered, because their IDs differ. The
      // wait is judged too, which can only hold the record one clock longer.
      assign tag_block          = (k == CLASS_SNAPSHOT) && head_tag[p][k].block;
      assign head_block[p][k]   = block_q;
      assign ring_address[p][k] = block_q ? block_address[p] : slot_address;
      assign head_ready         = tag_block ? block_ok[p] : ring_accept[p][k];
      assign head_open          = block_q || ring_open[p][k];

      assign stale = head_tag[p][k].chan_record
                  && (head_tag[p][k].gen != chan_gen_i[head_tag[p][k].chan[CHAN_IDX_W-1:0]]);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          decided_q <= 1'b0;
          accept_q  <= 1'b0;
          stale_q   <= 1'b0;
          block_q   <= 1'b0;
          waits_q   <= 1'b0;
        end else begin
          decided_q <= head_valid[p][k] && !head_issue[p][k] && !head_drop[p][k] && !soft_reset_i[p];
          accept_q  <= head_ready;
          stale_q   <= stale;
          block_q   <= tag_block;
          waits_q   <= (k == CLASS_SNAPSHOT) && !tag_block && (blocks_q[p] != '0);
        end
      end

      assign want[p][k]       = decided_q && accept_q && head_open && !stale_q && token[p][k]
                             && !waits_q && !soft_reset_i[p];
      assign ring_drop[p][k]  = decided_q && !(accept_q && head_open) && !stale_q
                             && !soft_reset_i[p];
      assign stale_drop[p][k] = decided_q && stale_q && !soft_reset_i[p];
      assign head_drop[p][k]  = (head_valid[p][k] && soft_reset_i[p])
                             || ring_drop[p][k] || stale_drop[p][k];

      assign response[p][k] = mem_rsp_i.bvalid && (response_part == sn_part_e'(p))
                           && (response_class == sn_class_e'(k)) && !response_block
                           && !soft_reset_i[p];
    end

    // Snapshot queue head taken
    assign block_take[p]   = (head_issue[p][CLASS_SNAPSHOT] || head_drop[p][CLASS_SNAPSHOT])
                          && head_block[p][CLASS_SNAPSHOT];
    assign capture_take[p] = (head_issue[p][CLASS_SNAPSHOT] || head_drop[p][CLASS_SNAPSHOT])
                          && !head_block[p][CLASS_SNAPSHOT];

    always_comb begin
      events_o[p]               = '0;
      events_o[p].dma_ring_full = |full_event[p];
      events_o[p].dma_error     = |error_event[p];
      events_o[p].stale_drop    = stale_event_q[p];
      events_o[p].snapshot_done = capture_done[p];
    end

    assign soft_reset_idle_o[p] = (&queue_idle[p]) && (outstanding_q[p] == '0)
                               && (reads_open[p] == '0) && capture_idle[p];
  end

  // ---------------------------------------------------------------------------
  // Stale drops
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_event_q <= '0;
      stale_count_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PARTS; p++) begin
        stale_event_q[p] <= |stale_drop[p];
        if (soft_reset_i[p]) begin
          stale_count_q[p] <= '0;
        end else if ((|stale_drop[p]) && !(&stale_count_q[p])) begin
          stale_count_q[p] <= stale_count_q[p] + 1'b1;
        end
      end
    end
  end

  assign stale_drops_o = stale_count_q;

  // ---------------------------------------------------------------------------
  // Issue arbitration
  // ---------------------------------------------------------------------------
  // Dumps go first, then peaks, then snapshots. Within a class the partition
  // that did not issue last goes first.
  logic                             aw_valid_q;
  logic      [      AXI_ID_W-1:0]   aw_id_q;
  logic                             aw_block_q;
  logic      [    AXI_ADDR_W-1:0]   aw_addr_q;
  sn_part_e                         aw_part_q;
  sn_class_e                        aw_class_q;
  logic      [        SLOT_W-1:0]   aw_slot_q;
  sn_part_e  [             K-1:0]   priority_q;
  logic                             issue_open;
  logic                             grant_valid;
  sn_part_e                         grant_part;
  sn_class_e                        grant_class;
  logic      [   OUTSTANDING_W:0]   outstanding_total;
  logic                             aw_accepted;
  logic                             order_full;

  assign outstanding_total = (OUTSTANDING_W + 1)'(outstanding_q[PART_A])
                           + (OUTSTANDING_W + 1)'(outstanding_q[PART_B]);
  assign issue_open = !aw_valid_q && !order_full && (32'(outstanding_total) < OUTSTANDING_MAX);

  always_comb begin
    grant_valid = 1'b0;
    grant_part  = PART_A;
    grant_class = CLASS_DUMP;
    for (int k = K - 1; k >= 0; k--) begin
      if (want[PART_A][k] || want[PART_B][k]) begin
        grant_valid = issue_open;
        grant_class = sn_class_e'(k);
        if (want[PART_A][k] && want[PART_B][k]) begin
          grant_part = priority_q[k];
        end else begin
          grant_part = want[PART_B][k] ? PART_B : PART_A;
        end
      end
    end
    head_issue = '0;
    head_issue[grant_part][grant_class] = grant_valid;
  end

  assign aw_accepted = aw_valid_q && mem_rsp_i.awready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_id_q    <= '0;
      aw_block_q <= 1'b0;
      aw_addr_q  <= '0;
      aw_part_q  <= PART_A;
      aw_class_q <= CLASS_DUMP;
      aw_slot_q  <= '0;
      priority_q <= {K{PART_A}};
    end else begin
      if (grant_valid) begin
        aw_valid_q              <= 1'b1;
        aw_id_q                 <= axi_id(grant_part, grant_class);
        aw_block_q              <= head_block[grant_part][grant_class];
        aw_addr_q               <= ring_address[grant_part][grant_class];
        aw_part_q               <= grant_part;
        aw_class_q              <= grant_class;
        aw_slot_q               <= head_slot[grant_part][grant_class];
        priority_q[grant_class] <= sn_part_e'(!grant_part);
      end else if (aw_accepted) begin
        aw_valid_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outstanding writes, counted from issue to B response
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PARTS; p++) begin
        outstanding_q[p] <= outstanding_q[p]
                          + OUTSTANDING_W'(|head_issue[p])
                          - OUTSTANDING_W'(mem_rsp_i.bvalid && (response_part == sn_part_e'(p)));
      end
    end
  end

  // Sample blocks of each partition, counted from issue to B response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blocks_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PARTS; p++) begin
        blocks_q[p] <= blocks_q[p]
                     + OUTSTANDING_W'(head_issue[p][CLASS_SNAPSHOT] && head_block[p][CLASS_SNAPSHOT])
                     - OUTSTANDING_W'(mem_rsp_i.bvalid && response_block
                                      && (response_part == sn_part_e'(p)));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Channel occupancy
  // ---------------------------------------------------------------------------
  // Dump records are tracked per channel from the record port to their B
  // response or drop. Tags of issued dumps wait in issue order, which is the
  // response order of their ID.
  sn_dma_tag_t [NUM_PARTS-1:0] issued_tag;
  logic        [NUM_PARTS-1:0] tag_pop;
  sn_dma_tag_t [NUM_PARTS-1:0] occupancy_add;
  sn_dma_tag_t [NUM_PARTS:0]   occupancy_sub;

  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_tags
    logic                               tag_empty;
    logic                               tag_full;
    logic [$clog2(OUTSTANDING_MAX+1)-1:0] tag_count;

    assign tag_pop[p] = mem_rsp_i.bvalid && (response_part == sn_part_e'(p))
                     && (response_class == CLASS_DUMP);

    sn_dma_fifo #(
        .WIDTH($bits(sn_dma_tag_t)),
        .DEPTH(OUTSTANDING_MAX)
    ) u_issued (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (head_issue[p][CLASS_DUMP]),
        .data_i (head_tag[p][CLASS_DUMP]),
        .pop_i  (tag_pop[p]),
        .data_o (issued_tag[p]),
        .empty_o(tag_empty),
        .full_o (tag_full),
        .count_o(tag_count)
    );

    always_comb begin
      occupancy_add[p]             = '0;
      occupancy_add[p].chan_record = record_i[p].valid && record_ready_o[p] && !soft_reset_i[p];
      occupancy_add[p].chan        = record_i[p].chan;
      occupancy_add[p].gen         = record_i[p].gen;
      occupancy_sub[p]             = head_tag[p][CLASS_DUMP];
      occupancy_sub[p].chan_record = head_tag[p][CLASS_DUMP].chan_record
                                  && head_drop[p][CLASS_DUMP];
    end

    `SN_ASSERT(TagForEveryDumpResponse, tag_pop[p] |-> !tag_empty)
    `SN_ASSERT(TagsWithinOutstanding, 32'(tag_count) <= 32'(outstanding_q[p]))
    logic unused_tag;
    assign unused_tag = tag_full;
  end

  always_comb begin
    occupancy_sub[NUM_PARTS]             = issued_tag[response_part];
    occupancy_sub[NUM_PARTS].chan_record = issued_tag[response_part].chan_record
                                        && tag_pop[response_part];
  end

  sn_dma_occupancy #(
      .ADDS(NUM_PARTS),
      .SUBS(NUM_PARTS + 1)
  ) u_occupancy (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .chan_gen_i(chan_gen_i),
      .add_i     (occupancy_add),
      .sub_i     (occupancy_sub),
      .busy_o    (chan_busy_o)
  );

  // ---------------------------------------------------------------------------
  // Acquisition reads
  // ---------------------------------------------------------------------------
  logic                  ar_valid;
  logic [  AXI_ID_W-1:0] ar_id;
  logic [AXI_ADDR_W-1:0] ar_addr;
  logic [           7:0] ar_len;
  logic                  r_ready;

  sn_dma_read u_read (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .soft_reset_i (soft_reset_i),
      .window_base_i(lock_cfg_i.window_base),
      .window_size_i(lock_cfg_i.window_size),
      .req_i        (acq_rd_req_i),
      .ready_o      (acq_rd_ready_o),
      .rsp_o        (acq_rd_rsp_o),
      .ar_valid_o   (ar_valid),
      .ar_id_o      (ar_id),
      .ar_addr_o    (ar_addr),
      .ar_len_o     (ar_len),
      .ar_ready_i   (mem_rsp_i.arready),
      .r_valid_i    (mem_rsp_i.rvalid),
      .r_id_i       (mem_rsp_i.rid),
      .r_data_i     (mem_rsp_i.rdata),
      .r_resp_i     (mem_rsp_i.rresp),
      .r_last_i     (mem_rsp_i.rlast),
      .r_ready_o    (r_ready),
      .open_o       (reads_open)
  );

  // ---------------------------------------------------------------------------
  // Write data
  // ---------------------------------------------------------------------------
  sn_dma_order_t                                   order_in;
  logic                                            w_valid;
  logic          [                 AXI_DATA_W-1:0] w_data;
  logic                                            w_last;
  logic          [$clog2(OUTSTANDING_MAX + 1)-1:0] order_count;

  assign order_in.part = aw_part_q;
  assign order_in.cls  = aw_class_q;
  assign order_in.slot = aw_slot_q;

  sn_dma_write u_write (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .write_slot_i    (write_slot_q),
      .burst_i         (aw_accepted),
      .burst_order_i   (order_in),
      .order_full_o    (order_full),
      .order_count_o   (order_count),
      .read_o          (queue_read),
      .read_slot_o     (read_slot),
      .read_word_o     (read_word),
      .read_data_i     (queue_data),
      .read_done_o     (read_done),
      .read_done_slot_o(done_slot),
      .w_valid_o       (w_valid),
      .w_data_o        (w_data),
      .w_last_o        (w_last),
      .w_ready_i       (mem_rsp_i.wready)
  );

  // ---------------------------------------------------------------------------
  // Memory port
  // ---------------------------------------------------------------------------
  always_comb begin
    mem_req_o = '0;
    mem_req_o.awvalid = aw_valid_q;
    mem_req_o.awid = aw_id_q | (AXI_ID_W'(aw_block_q) << AXI_ID_BLOCK);
    mem_req_o.awaddr = aw_addr_q;
    mem_req_o.awlen = AXI_LEN_RECORD;
    mem_req_o.awsize = AXI_SIZE_8_BYTES;
    mem_req_o.awburst = AXI_BURST_INCR;
    mem_req_o.wvalid = w_valid;
    mem_req_o.wdata = w_data;
    mem_req_o.wstrb = '1;
    mem_req_o.wlast = w_last;
    mem_req_o.bready = 1'b1;
    mem_req_o.arvalid = ar_valid;
    mem_req_o.arid = ar_id;
    mem_req_o.araddr = ar_addr;
    mem_req_o.arlen = ar_len;
    mem_req_o.arsize = AXI_SIZE_8_BYTES;
    mem_req_o.arburst = AXI_BURST_INCR;
    mem_req_o.rready = r_ready;
  end

  // Only the memory windows of the lock page are used here.
  logic unused_fields;

  assign unused_fields = ^{lock_cfg_i};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT_HANDSHAKE(AwHeld, mem_req_o.awvalid, mem_rsp_i.awready, {
                       mem_req_o.awid, mem_req_o.awaddr, mem_req_o.awlen, mem_req_o.awsize,
                       mem_req_o.awburst})
  `SN_ASSERT(NoBurstAcross4k,
             mem_req_o.awvalid |-> ({1'b0, mem_req_o.awaddr[11:0]} + 13'(RECORD_BYTES) <= 13'h1000))
  `SN_ASSERT(ResponseOnlyWhenOutstanding, mem_rsp_i.bvalid |-> (outstanding_q[response_part] != '0))
  `SN_ASSERT(ResponseIdOfWrite,
             mem_rsp_i.bvalid |-> (!response_block || (response_class == CLASS_SNAPSHOT))
                                  && (mem_rsp_i.bid[2:1] != CLASS_READ))
  `SN_ASSERT(BlockResponseOnlyWhenOutstanding,
             mem_rsp_i.bvalid && response_block |-> (blocks_q[response_part] != '0))
  `SN_ASSERT(BlocksWithinOutstanding,
             (blocks_q[PART_A] <= outstanding_q[PART_A]) && (blocks_q[PART_B] <= outstanding_q[PART_B]))
  `SN_ASSERT_HANDSHAKE(ArHeld, mem_req_o.arvalid, mem_rsp_i.arready, {
                       mem_req_o.arid, mem_req_o.araddr, mem_req_o.arlen})
  `SN_ASSERT(NoReadAcross4k, mem_req_o.arvalid |->
             ({1'b0, mem_req_o.araddr[11:0]} + {2'b00, mem_req_o.arlen, 3'b000} + 13'd8 <= 13'h1000))
  `SN_ASSERT(OutstandingBounded, 32'(outstanding_total) <= OUTSTANDING_MAX)
  `SN_ASSERT(OrderWithinOutstanding, 32'(order_count) <= 32'(outstanding_total))
  `SN_ASSERT(OneIssuePerClock, $onehot0(head_issue))
  `SN_ASSERT(IssueNotInSoftReset,
             !(|head_issue[PART_A] && soft_reset_i[PART_A]) && !(|head_issue[PART_B] && soft_reset_i[PART_B]))
  `SN_ASSERT(DumpsFirst,
             (|head_issue[PART_A][K-1:1] || |head_issue[PART_B][K-1:1])
             |-> !(want[PART_A][CLASS_DUMP] || want[PART_B][CLASS_DUMP]))
  `SN_ASSERT_KNOWN(AwValidKnown, mem_req_o.awvalid)

endmodule
