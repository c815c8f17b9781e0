// =============================================================================
// sn_acq_reader.sv : snapshot bursts through the DMA read engine
// =============================================================================
`include "sn_assert.svh"

module sn_acq_reader
  import sn_pkg::*;
  import sn_acq_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  start_i,
    input  logic                  stop_i,
    input  sn_part_e              part_i,
    input  logic [AXI_ADDR_W-1:0] addr_i,
    input  logic [          23:0] beats_i,
    output sn_acq_rd_req_t        rd_req_o,
    input  logic                  rd_ready_i,
    input  sn_acq_rd_rsp_t        rd_rsp_i,
    input  logic                  take_i,
    output logic                  sample_valid_o,
    output sn_q2_sample_t         sample_o,
    output logic                  error_o,
    output logic                  ended_o,
    output logic                  idle_o
);

  localparam int unsigned FIFO_W  = $clog2(ACQ_FIFO_BEATS);
  localparam int unsigned COUNT_W = FIFO_W + 1;

  // Beats are counted, so last is not needed, and beats are 8-byte aligned
  logic [3:0] unused_bits;
  assign unused_bits = {rd_rsp_i.last, addr_i[2:0]};

  // ---------------------------------------------------------------------------
  // Burst issue
  // ---------------------------------------------------------------------------
  // A burst is issued only when the FIFO has room for it on top of every beat
  // still outstanding, because beats can never be refused.
  logic                  running_q;
  logic [AXI_ADDR_W-1:0] next_addr_q;
  logic [          23:0] beats_left_q;
  logic [   COUNT_W-1:0] owed_q;
  logic [   COUNT_W-1:0] fifo_count_q;
  logic [           8:0] burst_beats;
  logic [           9:0] page_beats;
  logic                  issue;
  logic                  beat_in;
  logic                  beat_out;
  sn_acq_rd_req_t        req_q;

  assign page_beats  = 10'(512) - 10'(next_addr_q[11:3]);
  always_comb begin
    burst_beats = 9'(ACQ_BURST_BEATS);
    if (32'(beats_left_q) < 32'(burst_beats)) burst_beats = 9'(beats_left_q);
    if (32'(page_beats) < 32'(burst_beats)) burst_beats = 9'(page_beats);
  end

  assign issue = running_q && !start_i && !stop_i && !req_q.valid && (beats_left_q != '0) &&
                 (32'(fifo_count_q) + 32'(owed_q) + ACQ_BURST_BEATS <= ACQ_FIFO_BEATS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q    <= 1'b0;
      next_addr_q  <= '0;
      beats_left_q <= '0;
      req_q        <= '0;
    end else begin
      if (req_q.valid && rd_ready_i) begin
        req_q.valid <= 1'b0;
      end
      if (start_i) begin
        running_q    <= 1'b1;
        next_addr_q  <= {addr_i[AXI_ADDR_W-1:3], 3'b000};
        beats_left_q <= beats_i;
      end else if (stop_i) begin
        running_q <= 1'b0;
      end else if (issue) begin
        req_q.valid  <= 1'b1;
        req_q.part   <= part_i;
        req_q.addr   <= next_addr_q;
        req_q.len    <= 8'(burst_beats - 9'd1);
        next_addr_q  <= next_addr_q + AXI_ADDR_W'({burst_beats, 3'b000});
        beats_left_q <= beats_left_q - 24'(burst_beats);
      end
    end
  end

  assign rd_req_o = req_q;

  // Beats owed by issued bursts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + ((issue) ? COUNT_W'(burst_beats) : '0) - COUNT_W'(rd_rsp_i.valid);
    end
  end

  // ---------------------------------------------------------------------------
  // Beat FIFO
  // ---------------------------------------------------------------------------
  logic [ACQ_FIFO_BEATS-1:0][63:0] fifo_q;
  logic [        FIFO_W-1:0]       write_q;
  logic [        FIFO_W-1:0]       read_q;
  logic                            error_q;
  logic [                   3:0]   sample_index_q;

  assign beat_in  = rd_rsp_i.valid && !rd_rsp_i.error && running_q && !error_q;
  assign beat_out = take_i && sample_valid_o && (sample_index_q == 4'd15);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q        <= '0;
      read_q         <= '0;
      fifo_count_q   <= '0;
      error_q        <= 1'b0;
      sample_index_q <= '0;
    end else if (start_i || stop_i) begin
      write_q        <= '0;
      read_q         <= '0;
      fifo_count_q   <= '0;
      error_q        <= start_i ? 1'b0 : error_q;
      sample_index_q <= '0;
    end else begin
      if (beat_in) begin
        write_q <= write_q + FIFO_W'(1);
      end
      if (beat_out) begin
        read_q <= read_q + FIFO_W'(1);
      end
      if (take_i && sample_valid_o) begin
        sample_index_q <= sample_index_q + 4'd1;
      end
      fifo_count_q <= fifo_count_q + COUNT_W'(beat_in) - COUNT_W'(beat_out);
      if (rd_rsp_i.valid && rd_rsp_i.error && running_q) begin
        error_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_in) begin
      fifo_q[write_q] <= rd_rsp_i.data;
    end
  end

  assign sample_valid_o = (fifo_count_q != '0) && running_q && !error_q;
  assign sample_o       = sn_q2_sample_t'(fifo_q[read_q][4*sample_index_q+:4]);
  assign error_o        = error_q;
  assign ended_o        = running_q && (beats_left_q == '0) && (owed_q == '0) &&
                          (fifo_count_q == '0) && !req_q.valid;
  assign idle_o         = (owed_q == '0) && !req_q.valid;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT_HANDSHAKE(ReadHeld, rd_req_o.valid, rd_ready_i, rd_req_o)
  `SN_ASSERT(BeatOwed, rd_rsp_i.valid |-> (owed_q != '0) || issue)
  `SN_ASSERT(FifoRoom, 32'(fifo_count_q) <= ACQ_FIFO_BEATS)
  `SN_ASSERT(BurstInPage, issue |-> (32'(next_addr_q[11:0]) + 8 * 32'(burst_beats) <= 4096))

endmodule
