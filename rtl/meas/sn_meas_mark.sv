// =============================================================================
// sn_meas_mark.sv : time-mark edge capture and sample stamp
// =============================================================================
`include "sn_assert.svh"

module sn_meas_mark
  import sn_pkg::*;
  import sn_build_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic          [   TICK_W-1:0]             tick_i,
    input  logic          [NUM_BANDS-1:0]             band_started_i,
    input  logic          [NUM_BANDS-1:0][TICK_W-1:0] band_tick_i,
    input  logic          [NUM_BANDS-1:0][SIDX_W-1:0] band_index_i,
    input  logic                                      time_mark_i,
    output sn_time_mark_t                             mark_o,
    output logic          [                 15:0]     lost_o
);

  localparam int unsigned PRIME_W = 2;

  // Stamps leave at least MARK_SPACING clocks apart, the time the DMA engine
  // needs to stage one time-mark record behind another record.
  localparam int unsigned MARK_QUEUE   = 4;
  localparam int unsigned MARK_SPACING = 18;

  localparam int unsigned QUEUE_W = $clog2(MARK_QUEUE + 1);
  localparam int unsigned SLOT_W  = $clog2(MARK_QUEUE);
  localparam int unsigned GAP_W   = $clog2(MARK_SPACING);

  // ---------------------------------------------------------------------------
  // Synchronizer and edge detect
  // ---------------------------------------------------------------------------
  logic               level;
  logic               level_q;
  logic [PRIME_W-1:0] prime_q;
  logic               primed;
  logic               edge_seen;

  sn_sync2 #(
      .WIDTH(1)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (time_mark_i),
      .q_o   (level)
  );

  // Edges count only once both synchronizer flops and level_q hold input
  // samples, so a level present at reset release is not taken for an edge.
  assign primed    = prime_q == '1;
  assign edge_seen = primed && (level != level_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= 1'b0;
      prime_q <= '0;
    end else begin
      level_q <= level;
      if (!primed) begin
        prime_q <= prime_q + PRIME_W'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stamp
  // ---------------------------------------------------------------------------
  logic [   TICK_W-1:0]             tick_q;
  logic [   TICK_W-1:0]             stamp_q;
  logic                             index_valid;
  logic [NUM_BANDS-1:0][SIDX_W-1:0] index;
  logic [          1:0][TICK_W-1:0] stamp_pipe_q;
  logic [          1:0]             rising_pipe_q;
  logic [          1:0][      15:0] seq_pipe_q;
  logic [         15:0]             seq_q;

  // The stamp is the tick two clocks back, the synchronizer latency, taken
  // from two register stages so that no port feeds a 64-bit decrement.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_q  <= '0;
      stamp_q <= '0;
    end else begin
      tick_q  <= tick_i;
      stamp_q <= tick_q;
    end
  end

  sn_meas_index u_index (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (edge_seen),
      .target_i      (stamp_q),
      .band_started_i(band_started_i),
      .band_tick_i   (band_tick_i),
      .band_index_i  (band_index_i),
      .valid_o       (index_valid),
      .index_o       (index)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q         <= '0;
      stamp_pipe_q  <= '0;
      rising_pipe_q <= '0;
      seq_pipe_q    <= '0;
    end else begin
      if (edge_seen) begin
        seq_q            <= seq_q + 16'd1;
        stamp_pipe_q[0]  <= stamp_q;
        rising_pipe_q[0] <= level;
        seq_pipe_q[0]    <= seq_q;
      end
      stamp_pipe_q[1]  <= stamp_pipe_q[0];
      rising_pipe_q[1] <= rising_pipe_q[0];
      seq_pipe_q[1]    <= seq_pipe_q[0];
    end
  end

  // ---------------------------------------------------------------------------
  // Stamp queue
  // ---------------------------------------------------------------------------
  sn_time_mark_t                    captured;
  sn_time_mark_t [MARK_QUEUE-1:0]   queue_q;
  logic          [   QUEUE_W-1:0]   count_q;
  logic          [    SLOT_W-1:0]   head_q;
  logic          [    SLOT_W-1:0]   tail;
  logic          [     GAP_W-1:0]   gap_q;
  logic                             ready;
  logic                             pass;
  logic                             pop;
  logic                             push;
  logic                             lost;
  logic          [          15:0]   lost_q;

  always_comb begin
    captured.valid  = index_valid;
    captured.seq    = seq_pipe_q[1];
    captured.rising = rising_pipe_q[1];
    captured.tick   = stamp_pipe_q[1];
    captured.sample = index;
  end

  assign ready = gap_q == GAP_W'(MARK_SPACING - 1);
  assign pass  = ready && index_valid && count_q == '0;
  assign pop   = ready && count_q != '0;
  assign push  = index_valid && !pass && (count_q != QUEUE_W'(MARK_QUEUE) || pop);
  assign lost  = index_valid && !pass && !push;
  assign tail  = head_q + SLOT_W'(count_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      head_q  <= '0;
      lost_q  <= '0;
    end else begin
      count_q <= count_q + QUEUE_W'(push) - QUEUE_W'(pop);
      if (pop) begin
        head_q <= head_q + SLOT_W'(1);
      end
      if (lost) begin
        lost_q <= lost_q + 16'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      queue_q[tail] <= captured;
    end
  end

  // ---------------------------------------------------------------------------
  // Mark
  // ---------------------------------------------------------------------------
  sn_time_mark_t mark_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_q <= '0;
      gap_q  <= GAP_W'(MARK_SPACING - 1);
    end else begin
      mark_q.valid <= pass || pop;
      if (pass) begin
        mark_q <= captured;
      end else if (pop) begin
        mark_q <= queue_q[head_q];
      end
      if (pass || pop) begin
        gap_q <= '0;
      end else if (!ready) begin
        gap_q <= gap_q + GAP_W'(1);
      end
    end
  end

  assign mark_o = mark_q;
  assign lost_o = lost_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT_KNOWN(LevelKnown, level)
  `SN_ASSERT(CaptureLatency, index_valid == $past(edge_seen, 2))
  `SN_ASSERT(QueueBounded, count_q <= QUEUE_W'(MARK_QUEUE))
  `SN_ASSERT(MarksSpaced, mark_q.valid |=> !mark_q.valid [* MARK_SPACING - 1])
  `SN_COVER(QueueFull, count_q == QUEUE_W'(MARK_QUEUE))
  `SN_COVER(MarkLost, lost)

endmodule
