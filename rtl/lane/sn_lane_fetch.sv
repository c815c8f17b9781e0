// =============================================================================
// sn_lane_fetch.sv : ring word reads ahead of the correlator
// =============================================================================
`include "sn_assert.svh"

module sn_lane_fetch
  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_lane_pkg::*;
#(
    parameter int unsigned DEPTH = 3
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            push_i,
    input  logic            [    TAG_W-1:0] push_tag_i,
    input  logic            [   BAND_W-1:0] push_band_i,
    input  logic            [   SIDX_W-1:0] push_start_i,
    input  logic                            kill_i,
    input  logic            [    TAG_W-1:0] kill_tag_i,
    output sn_ring_rd_req_t [NUM_BANDS-1:0] ring_req_o,
    input  sn_ring_rd_rsp_t [NUM_BANDS-1:0] ring_rsp_i,
    output logic                            word_valid_o,
    output sn_lane_word_t                   word_o,
    input  logic                            word_pop_i
);

  localparam int unsigned JOBS = 2;
  localparam int unsigned FILL_W = $clog2(DEPTH + 1);
  localparam int unsigned LAST_OFFSET = JOB_MAX_SAMPLES - 1;

  typedef struct packed {
    logic [TAG_W-1:0]       tag;
    logic [BAND_W-1:0]      band;
    logic [RING_WIDX_W-1:0] next;
    logic [RING_WIDX_W-1:0] last;
  } fetch_job_t;

  // ---------------------------------------------------------------------------
  // Job queue
  // ---------------------------------------------------------------------------
  fetch_job_t [  JOBS-1:0] jobs_q;
  logic       [  JOBS-1:0] jobs_valid_q;
  fetch_job_t              head;
  logic                    head_valid;
  logic       [SIDX_W-1:0] push_last_sample;

  assign head             = jobs_q[0];
  assign head_valid       = jobs_valid_q[0];
  assign push_last_sample = push_start_i + SIDX_W'(LAST_OFFSET);

  // Only the word index of the job's last sample is needed
  logic unused_last_bits;

  assign unused_last_bits = ^push_last_sample[SIDX_W-RING_WIDX_W-1:0];

  // ---------------------------------------------------------------------------
  // Outstanding read
  // ---------------------------------------------------------------------------
  logic                              out_valid_q;
  logic            [     BAND_W-1:0] out_band_q;
  logic            [RING_WIDX_W-1:0] out_word_q;
  logic            [      TAG_W-1:0] out_tag_q;
  logic                              out_drop_q;
  sn_ring_rd_rsp_t                   rsp;
  logic                              rsp_hit;
  logic                              rsp_faulty;

  assign rsp        = ring_rsp_i[out_band_q];
  assign rsp_hit    = out_valid_q && rsp.valid && (rsp.word == out_word_q);
  assign rsp_faulty = rsp.overrun || rsp.error;

  always_comb begin
    for (int unsigned b = 0; b < NUM_BANDS; b++) begin
      ring_req_o[b].valid = out_valid_q && (out_band_q == BAND_W'(b));
      ring_req_o[b].word  = out_word_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Word buffer, oldest word always in entry 0
  // ---------------------------------------------------------------------------
  sn_lane_word_t [ DEPTH-1:0] buffer_q;
  sn_lane_word_t              arriving;
  logic          [FILL_W-1:0] count_q;
  logic          [FILL_W-1:0] kept;
  logic                       store;
  logic                       pop;
  logic                       issue;
  logic                       head_kill;
  logic                       head_done;
  logic                       in_flight;
  logic                       head_faulty;

  assign store = rsp_hit && !out_drop_q;
  assign pop = word_pop_i && (count_q != '0);
  assign kept = count_q - FILL_W'(pop);
  assign in_flight = out_valid_q && !rsp_hit;
  assign head_kill = kill_i && head_valid && (head.tag == kill_tag_i);
  assign head_faulty = rsp_hit && rsp_faulty && !out_drop_q && head_valid &&
      (out_tag_q == head.tag);
  assign issue       = head_valid && !head_kill && !head_faulty && (!out_valid_q || rsp_hit) &&
      (32'(count_q) + 32'(in_flight) + 32'(store) - 32'(pop) < DEPTH);
  assign head_done = head_kill || head_faulty || (issue && (head.next == head.last));

  always_comb begin
    arriving        = '0;
    arriving.tag    = out_tag_q;
    arriving.faulty = rsp_faulty;
    arriving.word   = out_word_q;
    arriving.blank  = rsp.blank;
    arriving.data   = rsp.data;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jobs_q       <= '0;
      jobs_valid_q <= '0;
      out_valid_q  <= 1'b0;
      out_band_q   <= '0;
      out_word_q   <= '0;
      out_tag_q    <= '0;
      out_drop_q   <= 1'b0;
      count_q      <= '0;
    end else begin
      // Queue of jobs still to read
      if (issue && !head_done) begin
        jobs_q[0].next <= head.next + RING_WIDX_W'(1);
      end
      if (head_done) begin
        jobs_q[0]       <= jobs_q[1];
        jobs_valid_q[0] <= jobs_valid_q[1];
        jobs_valid_q[1] <= 1'b0;
      end
      if (push_i) begin
        if (!jobs_valid_q[0] || (head_done && !jobs_valid_q[1])) begin
          jobs_q[0].tag   <= push_tag_i;
          jobs_q[0].band  <= push_band_i;
          jobs_q[0].next  <= push_start_i[SIDX_W-1:SIDX_W-RING_WIDX_W];
          jobs_q[0].last  <= push_last_sample[SIDX_W-1:SIDX_W-RING_WIDX_W];
          jobs_valid_q[0] <= 1'b1;
        end else begin
          jobs_q[1].tag   <= push_tag_i;
          jobs_q[1].band  <= push_band_i;
          jobs_q[1].next  <= push_start_i[SIDX_W-1:SIDX_W-RING_WIDX_W];
          jobs_q[1].last  <= push_last_sample[SIDX_W-1:SIDX_W-RING_WIDX_W];
          jobs_valid_q[1] <= 1'b1;
        end
      end

      // Request held until its own response
      if (rsp_hit) begin
        out_valid_q <= 1'b0;
      end
      if (kill_i && out_valid_q && (out_tag_q == kill_tag_i)) begin
        out_drop_q <= 1'b1;
      end
      if (issue) begin
        out_valid_q <= 1'b1;
        out_band_q  <= head.band;
        out_word_q  <= head.next;
        out_tag_q   <= head.tag;
        out_drop_q  <= 1'b0;
      end

      count_q <= kept + FILL_W'(store);
    end
  end

  // Word payload needs no reset, count_q qualifies it
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (store && (kept == FILL_W'(i))) begin
        buffer_q[i] <= arriving;
      end else if (pop && (i + 1 < DEPTH)) begin
        buffer_q[i] <= buffer_q[(i+1)%DEPTH];
      end
    end
  end

  assign word_valid_o = (count_q != '0);
  assign word_o       = buffer_q[0];

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `SN_ASSERT(a_queue_not_full, push_i |-> !jobs_valid_q[1] || head_done)
  `SN_ASSERT(a_buffer_no_overflow, store |-> (32'(count_q) - 32'(pop) < DEPTH))
  `SN_ASSERT(a_pop_only_valid, word_pop_i |-> word_valid_o)
  `SN_ASSERT(a_request_held, out_valid_q && !rsp_hit |=> out_valid_q && $stable(out_word_q)
                             && $stable(out_band_q))
  `SN_ASSERT_KNOWN(a_count_known, count_q)
  `SN_ASSERT_KNOWN(a_request_known, out_valid_q)

endmodule
