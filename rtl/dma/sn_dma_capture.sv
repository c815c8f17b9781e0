// =============================================================================
// sn_dma_capture.sv : snapshot capture from the ring snapshot slots
// =============================================================================
`include "sn_assert.svh"

module sn_dma_capture
  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_reg_pkg::*;
  import sn_dma_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [NUM_PARTS-1:0] soft_reset_i,

    // Requests and status of each partition
    input  sn_dma_capture_req_t    [NUM_PARTS-1:0] req_i,
    output sn_dma_capture_status_t [NUM_PARTS-1:0] status_o,
    output logic                   [NUM_PARTS-1:0] done_o,
    output logic                   [NUM_PARTS-1:0] idle_o,

    // Sample rings
    input  logic            [NUM_BANDS-1:0][SIDX_W-1:0] ring_widx_i,
    output sn_ring_rd_req_t [NUM_BANDS-1:0]             snap_req_o,
    input  sn_ring_rd_rsp_t [NUM_BANDS-1:0]             snap_rsp_i,

    // Snapshot records
    output sn_record_t [NUM_PARTS-1:0] record_o,
    input  logic       [NUM_PARTS-1:0] record_ready_i
);

  localparam int unsigned BAND_IDX_W = (NUM_BANDS > 1) ? $clog2(NUM_BANDS) : 1;
  localparam int unsigned WORD_SHIFT = $clog2(RING_WORD_SAMPLES);

  // ---------------------------------------------------------------------------
  // Completed ring words
  // ---------------------------------------------------------------------------
  // The write indices are sampled once before the read decision, which keeps the
  // ring outputs off the arbitration path. A word then counts as completed a
  // clock late, which only delays its read.
  logic [NUM_BANDS-1:0][RING_WIDX_W-1:0] completed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      completed_q <= '0;
    end else begin
      for (int b = 0; b < NUM_BANDS; b++) begin
        completed_q[b] <= ring_widx_i[b][SIDX_W-1:WORD_SHIFT];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Band arbitration
  // ---------------------------------------------------------------------------
  logic     [NUM_PARTS-1:0]                        want;
  logic     [NUM_PARTS-1:0][       BAND_W-1:0]     want_band;
  logic     [NUM_PARTS-1:0][  RING_WIDX_W-1:0]     want_word;
  logic     [NUM_PARTS-1:0]                        in_flight;
  logic     [NUM_PARTS-1:0]                        answer;
  sn_ring_rd_rsp_t [NUM_PARTS-1:0]                 answer_rsp;
  logic     [NUM_BANDS-1:0]                        band_busy_q;
  sn_part_e [NUM_BANDS-1:0]                        band_owner_q;
  sn_part_e [NUM_BANDS-1:0]                        band_priority_q;
  logic     [NUM_BANDS-1:0][  RING_WIDX_W-1:0]     band_word_q;
  logic     [NUM_BANDS-1:0][    NUM_PARTS-1:0]     band_grant;

  for (genvar b = 0; b < NUM_BANDS; b++) begin : g_band
    logic [NUM_PARTS-1:0] asking;
    logic                 finish;

    always_comb begin
      for (int p = 0; p < NUM_PARTS; p++) begin
        asking[p] = want[p] && (32'(want_band[p]) == b);
      end
      band_grant[b] = '0;
      if (!band_busy_q[b]) begin
        if (asking[PART_A] && asking[PART_B]) begin
          band_grant[b][band_priority_q[b]] = 1'b1;
        end else begin
          band_grant[b] = asking;
        end
      end
    end

    assign finish = band_busy_q[b] && snap_rsp_i[b].valid;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        band_busy_q[b]     <= 1'b0;
        band_owner_q[b]    <= PART_A;
        band_priority_q[b] <= PART_A;
        band_word_q[b]     <= '0;
      end else begin
        if (|band_grant[b]) begin
          band_busy_q[b]  <= 1'b1;
          band_owner_q[b] <= band_grant[b][PART_B] ? PART_B : PART_A;
          band_word_q[b]  <= band_grant[b][PART_B] ? want_word[PART_B] : want_word[PART_A];
        end else if (finish) begin
          band_busy_q[b]     <= 1'b0;
          band_priority_q[b] <= sn_part_e'(!band_owner_q[b]);
        end
      end
    end

    // The request stays up until its word returns, even for an engine that a
    // soft reset has cleared, because the ring needs the request held.
    assign snap_req_o[b].valid = band_busy_q[b];
    assign snap_req_o[b].word  = band_word_q[b];

    `SN_ASSERT(ResponseNamesWord, finish |-> (snap_rsp_i[b].word == band_word_q[b]))
    `SN_ASSERT(NoResponseUnasked, snap_rsp_i[b].valid |-> band_busy_q[b])
  end

  always_comb begin
    in_flight  = '0;
    answer     = '0;
    answer_rsp = '0;
    for (int b = 0; b < NUM_BANDS; b++) begin
      if (band_busy_q[b]) begin
        in_flight[band_owner_q[b]] = 1'b1;
        if (snap_rsp_i[b].valid) begin
          answer[band_owner_q[b]]     = 1'b1;
          answer_rsp[band_owner_q[b]] = snap_rsp_i[b];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Capture engines
  // ---------------------------------------------------------------------------
  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_engine
    logic                         run_q;
    logic                         pending_q;
    logic [           BAND_W-1:0] band_q;
    logic [      RING_WIDX_W-1:0] word_q;
    logic [       RING_IDX_W-1:0] remaining_q;
    logic [       RING_IDX_W-1:0] count_q;
    logic [                 15:0] seq_q;
    logic                         done_q;
    logic                         truncated_q;
    logic                         refused_q;
    logic                         held_q;
    logic                         held_last_q;
    logic                         held_truncated_q;
    logic [      RING_WIDX_W-1:0] held_word_q;
    logic [       RING_IDX_W-1:0] held_number_q;
    logic [      RING_WORD_W-1:0] held_data_q;
    logic [     RING_BLANK_W-1:0] held_blank_q;
    logic [      RING_WIDX_W-1:0] written;
    logic                         band_present;
    logic                         start;
    logic                         refuse;
    logic                         flagged;
    logic                         final_word;
    logic                         handed;

    assign written      = ring_widx_i[req_i[p].band[BAND_IDX_W-1:0]][SIDX_W-1:WORD_SHIFT];
    assign band_present = 32'(req_i[p].band) < NUM_BANDS;
    assign refuse       = run_q || held_q || !band_present || (req_i[p].length == '0);
    assign start        = req_i[p].valid && !soft_reset_i[p] && !refuse;

    // Read the next word once the writer has finished it
    assign want[p]      = run_q && !pending_q && !held_q && !in_flight[p]
                       && (word_q < completed_q[band_q[BAND_IDX_W-1:0]]);
    assign want_band[p] = band_q;
    assign want_word[p] = word_q;

    assign flagged      = answer_rsp[p].overrun || answer_rsp[p].error;
    assign final_word   = (remaining_q == RING_IDX_W'(1));
    assign handed       = held_q && record_ready_i[p];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        run_q            <= 1'b0;
        pending_q        <= 1'b0;
        band_q           <= '0;
        word_q           <= '0;
        remaining_q      <= '0;
        count_q          <= '0;
        seq_q            <= '0;
        done_q           <= 1'b0;
        truncated_q      <= 1'b0;
        refused_q        <= 1'b0;
        held_q           <= 1'b0;
        held_last_q      <= 1'b0;
        held_truncated_q <= 1'b0;
        held_word_q      <= '0;
        held_number_q    <= '0;
      end else if (soft_reset_i[p]) begin
        run_q       <= 1'b0;
        pending_q   <= 1'b0;
        count_q     <= '0;
        seq_q       <= '0;
        done_q      <= 1'b0;
        truncated_q <= 1'b0;
        refused_q   <= 1'b0;
        held_q      <= 1'b0;
      end else begin
        if (req_i[p].valid) begin
          refused_q <= refuse;
        end

        // Start
        if (start) begin
          run_q       <= 1'b1;
          band_q      <= req_i[p].band;
          word_q      <= req_i[p].next ? written : req_i[p].start_word;
          remaining_q <= req_i[p].length;
          count_q     <= '0;
          seq_q       <= seq_q + 16'd1;
          done_q      <= 1'b0;
          truncated_q <= 1'b0;
        end

        // Ring read
        if (|band_grant[band_q[BAND_IDX_W-1:0]] && want[p]
            && band_grant[band_q[BAND_IDX_W-1:0]][p]) begin
          pending_q <= 1'b1;
        end
        if (answer[p] && pending_q) begin
          pending_q        <= 1'b0;
          held_q           <= 1'b1;
          held_word_q      <= word_q;
          held_number_q    <= count_q;
          held_truncated_q <= flagged;
          held_last_q      <= flagged || final_word;
          word_q           <= word_q + RING_WIDX_W'(1);
          remaining_q      <= remaining_q - RING_IDX_W'(1);
          if (flagged || final_word) begin
            run_q <= 1'b0;
          end
        end

        // Hand-over to the snapshot queue
        if (handed) begin
          held_q  <= 1'b0;
          count_q <= count_q + RING_IDX_W'(1);
          if (held_last_q) begin
            done_q      <= 1'b1;
            truncated_q <= held_truncated_q;
          end
        end
      end
    end

    // Sample words carry no control state
    always_ff @(posedge clk_i) begin
      if (answer[p] && pending_q) begin
        held_data_q  <= answer_rsp[p].data;
        held_blank_q <= answer_rsp[p].blank;
      end
    end

    // Record layout
    always_comb begin
      logic [RECORD_BEATS-1:0][AXI_DATA_W-1:0] beats;
      beats = '0;
      for (int k = 0; k < RING_WORD_W / AXI_DATA_W; k++) begin
        beats[k] = held_data_q[AXI_DATA_W*k+:AXI_DATA_W];
      end
      beats[8]  = {
        32'(held_number_q),
        6'h00,
        held_truncated_q,
        held_last_q,
        6'h00,
        band_q,
        sn_part_e'(p),
        11'h000,
        REC_SNAPSHOT
      };
      beats[9]  = {seq_q, {held_word_q, WORD_SHIFT'(0)}};
      beats[10] = AXI_DATA_W'(held_blank_q);

      record_o[p]       = '0;
      record_o[p].valid = held_q;
      record_o[p].part  = sn_part_e'(p);
      record_o[p].cls   = CLASS_SNAPSHOT;
      record_o[p].data  = beats;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        done_o[p] <= 1'b0;
      end else begin
        done_o[p] <= handed && held_last_q && !soft_reset_i[p];
      end
    end

    assign status_o[p].busy      = run_q || held_q;
    assign status_o[p].done      = done_q;
    assign status_o[p].truncated = truncated_q;
    assign status_o[p].refused   = refused_q;
    assign status_o[p].seq       = seq_q;
    assign status_o[p].count     = count_q;
    assign idle_o[p]             = !run_q && !held_q && !in_flight[p];

    `SN_ASSERT(OneReadPerEngine, pending_q |-> in_flight[p])
    `SN_ASSERT_HANDSHAKE(RecordHeld, record_o[p].valid, record_ready_i[p], record_o[p].data)
    `SN_COVER(CaptureTruncated, handed && held_truncated_q)
  end

endmodule
