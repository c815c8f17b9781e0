// =============================================================================
// sn_dma_read.sv : window-checked read engine for acquisition
// =============================================================================
`include "sn_assert.svh"

module sn_dma_read
  import sn_pkg::*;
  import sn_reg_pkg::*;
  import sn_dma_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [NUM_PARTS-1:0]                 soft_reset_i,
    input logic [NUM_PARTS-1:0][AXI_ADDR_W-1:0] window_base_i,
    input logic [NUM_PARTS-1:0][AXI_ADDR_W-1:0] window_size_i,

    // Acquisition side
    input  sn_acq_rd_req_t req_i,
    output logic           ready_o,
    output sn_acq_rd_rsp_t rsp_o,

    // Memory read channels
    output logic                  ar_valid_o,
    output logic [  AXI_ID_W-1:0] ar_id_o,
    output logic [AXI_ADDR_W-1:0] ar_addr_o,
    output logic [           7:0] ar_len_o,
    input  logic                  ar_ready_i,
    input  logic                  r_valid_i,
    input  logic [  AXI_ID_W-1:0] r_id_i,
    input  logic [AXI_DATA_W-1:0] r_data_i,
    input  logic [           1:0] r_resp_i,
    input  logic                  r_last_i,
    output logic                  r_ready_o,

    output logic [NUM_PARTS-1:0][READS_W-1:0] open_o
);

  localparam int unsigned END_W = AXI_ADDR_W + 1;
  localparam int unsigned PAGE_W = 13;

  typedef struct packed {
    sn_part_e   part;
    logic       refused;
    logic [7:0] len;
  } sn_dma_burst_t;

  // ---------------------------------------------------------------------------
  // Request register
  // ---------------------------------------------------------------------------
  sn_acq_rd_req_t req_q;
  logic           run_q;
  logic           advance;

  // Ready comes from flops only, so no input reaches it in the same clock.
  assign ready_o = run_q && !req_q.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
      req_q <= '0;
    end else begin
      run_q <= 1'b1;
      if (ready_o) begin
        req_q <= req_i;
      end else if (advance) begin
        req_q.valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window, page and alignment check
  // ---------------------------------------------------------------------------
  // The windows are sampled, then summed from the samples, to keep the lock
  // page inputs and the window adder off the issue path.
  logic [NUM_PARTS-1:0][AXI_ADDR_W-1:0] window_sample_base_q;
  logic [NUM_PARTS-1:0][AXI_ADDR_W-1:0] window_sample_size_q;
  logic [NUM_PARTS-1:0][AXI_ADDR_W-1:0] window_base_q;
  logic [NUM_PARTS-1:0][     END_W-1:0] window_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_sample_base_q <= '0;
      window_sample_size_q <= '0;
      window_base_q        <= '0;
      window_end_q         <= '0;
    end else begin
      window_sample_base_q <= window_base_i;
      window_sample_size_q <= window_size_i;
      window_base_q        <= window_sample_base_q;
      for (int p = 0; p < NUM_PARTS; p++) begin
        window_end_q[p] <= END_W'(window_sample_base_q[p]) + END_W'(window_sample_size_q[p]);
      end
    end
  end

  logic [     END_W-1:0] burst_bytes;
  logic [     END_W-1:0] burst_end;
  logic [    PAGE_W-1:0] page_end;
  logic                  in_window;
  logic                  in_page;
  logic                  aligned;
  logic                  refuse;

  assign burst_bytes = END_W'({req_q.len, 3'b000}) + END_W'(8);
  assign burst_end   = END_W'(req_q.addr) + burst_bytes;
  assign page_end    = PAGE_W'(req_q.addr[11:0]) + PAGE_W'(burst_bytes);
  assign in_window   = (req_q.addr >= window_base_q[req_q.part]) && (burst_end <= window_end_q[req_q.part]);
  assign in_page     = (page_end <= 13'h1000);
  assign aligned     = (req_q.addr[2:0] == 3'b000);
  assign refuse      = !(in_window && in_page && aligned) || soft_reset_i[req_q.part];

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------
  // Reads of one partition share one ID, so only one partition has reads on
  // the bus at a time. R beats of two IDs could otherwise interleave.
  logic          [NUM_PARTS-1:0][READS_W-1:0] issued_q;
  logic          [NUM_PARTS-1:0][READS_W-1:0] open_q;
  logic                                       ar_valid_q;
  logic          [ AXI_ID_W-1:0]              ar_id_q;
  logic          [AXI_ADDR_W-1:0]             ar_addr_q;
  logic          [           7:0]             ar_len_q;
  logic                                       ar_free;
  logic                                       other_quiet;
  logic                                       burst_full;
  sn_dma_burst_t                              burst_in;
  sn_dma_burst_t                              burst_head;
  logic                                       burst_empty;
  logic                                       burst_pop;
  logic          [ $clog2(READS_MAX + 1)-1:0] burst_count;

  assign ar_free     = !ar_valid_q || ar_ready_i;
  assign other_quiet = (issued_q[!req_q.part] == '0);
  assign advance     = req_q.valid && !burst_full && (refuse || (ar_free && other_quiet));

  assign burst_in.part    = req_q.part;
  assign burst_in.refused = refuse;
  assign burst_in.len     = req_q.len;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_id_q    <= '0;
      ar_addr_q  <= '0;
      ar_len_q   <= '0;
    end else begin
      if (advance && !refuse) begin
        ar_valid_q <= 1'b1;
        ar_id_q    <= axi_id(req_q.part, CLASS_READ);
        ar_addr_q  <= req_q.addr;
        ar_len_q   <= req_q.len;
      end else if (ar_ready_i) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  sn_dma_fifo #(
      .WIDTH($bits(sn_dma_burst_t)),
      .DEPTH(READS_MAX)
  ) u_bursts (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (advance),
      .data_i (burst_in),
      .pop_i  (burst_pop),
      .data_o (burst_head),
      .empty_o(burst_empty),
      .full_o (burst_full),
      .count_o(burst_count)
  );

  // ---------------------------------------------------------------------------
  // Return
  // ---------------------------------------------------------------------------
  logic [7:0] beat_q;
  logic       error_q;
  logic       local_beat;
  logic       bus_beat;
  logic       beat_last;
  logic       beat_error;

  assign local_beat = !burst_empty && burst_head.refused;
  assign r_ready_o  = !burst_empty && !burst_head.refused;
  assign bus_beat   = r_valid_i && r_ready_o;
  assign beat_last  = local_beat ? (beat_q == burst_head.len) : r_last_i;
  assign beat_error = local_beat || error_q || (r_resp_i != RESP_OKAY);
  assign burst_pop  = (local_beat || bus_beat) && beat_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q  <= '0;
      error_q <= 1'b0;
      rsp_o   <= '0;
    end else begin
      if (local_beat || bus_beat) begin
        beat_q  <= beat_last ? '0 : beat_q + 8'd1;
        error_q <= !beat_last && beat_error;
      end
      // Every owed beat is shown, also in a soft reset, because the reader
      // counts its bursts down only on shown beats.
      rsp_o.valid <= local_beat || bus_beat;
      rsp_o.last  <= beat_last;
      rsp_o.error <= beat_error;
      rsp_o.data  <= local_beat ? '0 : r_data_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Open bursts per partition
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
      open_q   <= '0;
    end else begin
      for (int p = 0; p < NUM_PARTS; p++) begin
        issued_q[p] <= issued_q[p]
                     + READS_W'(advance && !refuse && req_q.part == sn_part_e'(p))
                     - READS_W'(bus_beat && r_last_i && burst_head.part == sn_part_e'(p));
        open_q[p]   <= open_q[p]
                     + READS_W'(advance && req_q.part == sn_part_e'(p))
                     - READS_W'(burst_pop && burst_head.part == sn_part_e'(p));
      end
    end
  end

  assign open_o     = open_q;
  assign ar_valid_o = ar_valid_q;
  assign ar_id_o    = ar_id_q;
  assign ar_addr_o  = ar_addr_q;
  assign ar_len_o   = ar_len_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT_HANDSHAKE(RequestHeld, req_i.valid, ready_o, {req_i.part, req_i.addr, req_i.len})
  `SN_ASSERT(ReadDataOfHeadBurst, bus_beat |-> (r_id_i == axi_id(burst_head.part, CLASS_READ)))
  `SN_ASSERT(NoReadDataUnasked, r_valid_i |-> !burst_empty)
  `SN_ASSERT(OnePartitionOnBus, (issued_q[PART_A] == '0) || (issued_q[PART_B] == '0))
  `SN_ASSERT(BeatShown, (local_beat || bus_beat) |=> rsp_o.valid)
  `SN_ASSERT(OpenMatchesFifo, 32'(open_q[PART_A]) + 32'(open_q[PART_B]) == 32'(burst_count))
  `SN_COVER(ReadRefused, advance && refuse)
  `SN_COVER(ReadIssued, advance && !refuse)

endmodule
