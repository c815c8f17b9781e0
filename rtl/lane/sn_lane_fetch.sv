// =============================================================================
// sn_lane_fetch.sv : ring word reads ahead of the correlator
// =============================================================================
`include "sn_assert.svh"

module sn_lane_fetch
  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_lane_pkg::*;
#(
    parameter int unsigned DEPTH  = 3,
    parameter int unsigned COPIES = 1
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       push_i,
    input  logic            [    TAG_W-1:0]            push_tag_i,
    input  logic            [   BAND_W-1:0]            push_band_i,
    input  logic            [   SIDX_W-1:0]            push_start_i,
    input  logic                                       kill_i,
    input  logic            [    TAG_W-1:0]            kill_tag_i,
    output sn_ring_rd_req_t [NUM_BANDS-1:0]            ring_req_o,
    input  sn_ring_rd_rsp_t [NUM_BANDS-1:0]            ring_rsp_i,
    output logic                                       word_valid_o,
    output sn_lane_word_t                              word_o,
    output logic            [   COPIES-1:0]            head_valid_o,
    output logic            [   COPIES-1:0][TAG_W-1:0] head_tag_o,
    input  logic                                       word_pop_i
);

  `SN_STATIC_ASSERT(g_depth, DEPTH >= 2)

  localparam int unsigned JOBS = 2;
  localparam int unsigned QUEUE = DEPTH - 1;
  localparam int unsigned QPTR_W = (QUEUE > 1) ? $clog2(QUEUE) : 1;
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
  fetch_job_t              job;
  logic                    job_valid;
  logic       [SIDX_W-1:0] push_last_sample;

  assign job              = jobs_q[0];
  assign job_valid        = jobs_valid_q[0];
  assign push_last_sample = push_start_i + SIDX_W'(LAST_OFFSET);

  // Only the word index of the job's last sample is needed
  logic unused_last_bits;

  assign unused_last_bits = ^push_last_sample[SIDX_W-RING_WIDX_W-1:0];

  // ---------------------------------------------------------------------------
  // Outstanding read
  // ---------------------------------------------------------------------------
  // The band is held one-hot, so the response select is an AND-OR of each band
  // with no decode between the band register and its few hundred loads.
  logic                            out_valid_q;
  logic          [  NUM_BANDS-1:0] out_band_q;
  logic          [RING_WIDX_W-1:0] out_word_q;
  logic          [      TAG_W-1:0] out_tag_q;
  logic                            out_drop_q;
  logic          [  NUM_BANDS-1:0] band_hit;
  logic          [  NUM_BANDS-1:0] issue_band;
  logic                            rsp_hit;
  logic                            rsp_faulty;
  sn_lane_word_t                   arriving;

  always_comb begin
    issue_band = '0;
    band_hit   = '0;
    rsp_faulty = 1'b0;
    arriving   = '0;
    for (int unsigned b = 0; b < NUM_BANDS; b++) begin
      issue_band[b] = (job.band == BAND_W'(b));
      ring_req_o[b].valid = out_valid_q && out_band_q[b];
      ring_req_o[b].word = out_word_q;
      band_hit[b] = out_band_q[b] && ring_rsp_i[b].valid && (ring_rsp_i[b].word == out_word_q);
      rsp_faulty = rsp_faulty || (out_band_q[b] && (ring_rsp_i[b].overrun || ring_rsp_i[b].error));
      arriving.blank = arriving.blank | (ring_rsp_i[b].blank & {RING_BLANK_W{out_band_q[b]}});
      arriving.data = arriving.data | (ring_rsp_i[b].data & {RING_WORD_W{out_band_q[b]}});
    end
    arriving.tag    = out_tag_q;
    arriving.faulty = rsp_faulty;
    arriving.word   = out_word_q;
  end

  assign rsp_hit = out_valid_q && (band_hit != '0);

  // ---------------------------------------------------------------------------
  // Word buffer: arrival register, queue and head
  // ---------------------------------------------------------------------------
  // A word spends one clock in the arrival register before it joins the queue or
  // the head, so no ring response reaches the wide write enables. Only the tag,
  // fault flag, word index and slot pass through the queue and the head. The
  // samples are written once, from the arrival register into a slot of their
  // own, and read from there through the head's slot, so the correlator's pop
  // moves no sample register.
  typedef struct packed {
    logic [TAG_W-1:0]       tag;
    logic                   faulty;
    logic [RING_WIDX_W-1:0] word;
    logic [DEPTH-1:0]       slot;
  } head_t;

  typedef struct packed {
    logic [RING_BLANK_W-1:0] blank;
    logic [RING_WORD_W-1:0]  data;
  } payload_t;

  sn_lane_word_t              arrive_q;
  logic                       arrive_valid_q;
  logic          [ DEPTH-1:0] arrive_slot_q;
  payload_t      [ DEPTH-1:0] payload_q;
  head_t         [ QUEUE-1:0] queue_q;
  logic          [QPTR_W-1:0] write_ptr_q;
  logic          [QPTR_W-1:0] read_ptr_q;
  logic          [FILL_W-1:0] queued_q;
  head_t                      head_q;
  logic                       head_valid_q;
  head_t                      arrive_head;
  head_t                      head_d;
  logic                       head_valid_d;

  logic                       store;
  logic                       head_take;
  logic                       from_queue;
  logic                       from_arrival;
  logic                       enqueue;
  logic          [FILL_W-1:0] held;
  logic                       issue;
  logic                       job_kill;
  logic                       job_faulty;
  logic                       job_done;

  assign store              = rsp_hit && !out_drop_q;
  assign head_take          = !head_valid_q || word_pop_i;
  assign from_queue         = head_take && (queued_q != '0);
  assign from_arrival       = head_take && (queued_q == '0) && arrive_valid_q;
  assign enqueue            = arrive_valid_q && !from_arrival;
  assign held               = FILL_W'(head_valid_q) + queued_q + FILL_W'(arrive_valid_q);

  assign arrive_head.tag    = arrive_q.tag;
  assign arrive_head.faulty = arrive_q.faulty;
  assign arrive_head.word   = arrive_q.word;
  assign arrive_head.slot   = arrive_slot_q;

  always_comb begin
    head_valid_d = head_valid_q;
    head_d       = head_q;
    if (from_queue) begin
      head_d = queue_q[read_ptr_q];
    end else if (from_arrival) begin
      head_d = arrive_head;
    end
    if (head_take) begin
      head_valid_d = from_queue || from_arrival;
    end
  end

  // The next read issues in the clock after the response, and a faulty word
  // stops its job from the arrival register, so no ring response reaches the
  // job queue. The response comes two clocks after the slot, so the request is
  // still in time for the next frame. A pop frees its place one clock late,
  // which keeps the correlator's pop off the issue path as well.
  assign issue = job_valid && !job_kill && !job_faulty && !out_valid_q && (32'(held) < DEPTH);
  assign job_kill = kill_i && job_valid && (job.tag == kill_tag_i);
  assign job_faulty = arrive_valid_q && arrive_q.faulty && job_valid && (arrive_q.tag == job.tag);
  assign job_done = job_kill || job_faulty || (issue && (job.next == job.last));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jobs_q         <= '0;
      jobs_valid_q   <= '0;
      out_valid_q    <= 1'b0;
      out_band_q     <= '0;
      out_word_q     <= '0;
      out_tag_q      <= '0;
      out_drop_q     <= 1'b0;
      arrive_valid_q <= 1'b0;
      arrive_slot_q  <= DEPTH'(1);
      write_ptr_q    <= '0;
      read_ptr_q     <= '0;
      queued_q       <= '0;
      head_valid_q   <= 1'b0;
      head_q         <= '0;
    end else begin
      // Jobs still to read
      if (issue && !job_done) begin
        jobs_q[0].next <= job.next + RING_WIDX_W'(1);
      end
      if (job_done) begin
        jobs_q[0]       <= jobs_q[1];
        jobs_valid_q[0] <= jobs_valid_q[1];
        jobs_valid_q[1] <= 1'b0;
      end
      if (push_i) begin
        if (!jobs_valid_q[0] || (job_done && !jobs_valid_q[1])) begin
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
        out_band_q  <= issue_band;
        out_word_q  <= job.next;
        out_tag_q   <= job.tag;
        out_drop_q  <= 1'b0;
      end

      // Buffer occupancy
      arrive_valid_q <= store;
      if (arrive_valid_q) begin
        arrive_slot_q <= {arrive_slot_q[DEPTH-2:0], arrive_slot_q[DEPTH-1]};
      end
      if (enqueue) begin
        write_ptr_q <= (32'(write_ptr_q) == QUEUE - 1) ? '0 : write_ptr_q + QPTR_W'(1);
      end
      if (from_queue) begin
        read_ptr_q <= (32'(read_ptr_q) == QUEUE - 1) ? '0 : read_ptr_q + QPTR_W'(1);
      end
      queued_q     <= queued_q + FILL_W'(enqueue) - FILL_W'(from_queue);
      head_valid_q <= head_valid_d;
      head_q       <= head_d;
    end
  end

  // Queue entries and payloads need no reset, the valid flags and the fill
  // qualify them. The arrival register loads every clock.
  always_ff @(posedge clk_i) begin
    arrive_q <= arriving;
    if (enqueue) begin
      queue_q[write_ptr_q] <= arrive_head;
    end
    for (int unsigned d = 0; d < DEPTH; d++) begin
      if (arrive_valid_q && arrive_slot_q[d]) begin
        payload_q[d].blank <= arrive_q.blank;
        payload_q[d].data  <= arrive_q.data;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Head towards the correlator
  // ---------------------------------------------------------------------------
  payload_t head_payload;

  always_comb begin
    head_payload = '0;
    for (int unsigned d = 0; d < DEPTH; d++) begin
      head_payload = head_payload | (payload_q[d] & {$bits(payload_t) {head_q.slot[d]}});
    end
  end

  assign word_valid_o  = head_valid_q;
  assign word_o.tag    = head_q.tag;
  assign word_o.faulty = head_q.faulty;
  assign word_o.word   = head_q.word;
  assign word_o.blank  = head_payload.blank;
  assign word_o.data   = head_payload.data;

  // Head valid flag and tag, one flop copy per issue group of the phase stage,
  // so that the issue enable of each group starts at flops of its own. The keep
  // attribute stops synthesis from merging the copies.
  logic [COPIES-1:0]            head_valid_copy_q;
  logic [COPIES-1:0][TAG_W-1:0] head_tag_copy_q;

  for (genvar c = 0; c < COPIES; c++) begin : g_head_copy
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_valid_copy_q[c] <= 1'b0;
        head_tag_copy_q[c]   <= '0;
      end else begin
        head_valid_copy_q[c] <= head_valid_d;
        head_tag_copy_q[c]   <= head_d.tag;
      end
    end
  end

  assign head_valid_o = head_valid_copy_q;
  assign head_tag_o   = head_tag_copy_q;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `SN_ASSERT(a_queue_not_full, push_i |-> !jobs_valid_q[1] || job_done)
  `SN_ASSERT(a_buffer_no_overflow, enqueue |-> (32'(queued_q) < QUEUE) || from_queue)
  `SN_ASSERT(a_buffer_bound, 32'(held) + 32'(out_valid_q) <= DEPTH)
  `SN_ASSERT(a_pop_only_valid, word_pop_i |-> word_valid_o)
  `SN_ASSERT_ONEHOT0(a_band_onehot, out_band_q)
  `SN_ASSERT(a_request_band, out_valid_q |-> out_band_q != '0)
  `SN_ASSERT(a_request_held, out_valid_q && !rsp_hit |=> out_valid_q && $stable(out_word_q)
                             && $stable(out_band_q))
  `SN_ASSERT(a_arrive_slot_onehot, $onehot(arrive_slot_q))
  `SN_ASSERT(a_head_slot, head_valid_q |-> $onehot(head_q.slot))
  `SN_ASSERT(a_slot_free,
             arrive_valid_q && head_valid_q && !head_take |-> ((arrive_slot_q & head_q.slot) == '0))
  `SN_ASSERT(
      a_head_copies,
      (head_valid_copy_q == {COPIES{head_valid_q}}) && (head_tag_copy_q == {COPIES{head_q.tag}}))
  `SN_ASSERT_KNOWN(a_fill_known, queued_q)
  `SN_ASSERT_KNOWN(a_request_known, out_valid_q)

endmodule
