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
    output sn_time_mark_t                             mark_o
);

  localparam int unsigned SYNC_STAGES = 2;
  localparam int unsigned PRIME_W = 2;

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
  logic [   TICK_W-1:0]             stamp;
  logic                             index_valid;
  logic [NUM_BANDS-1:0][SIDX_W-1:0] index;
  logic [          1:0][TICK_W-1:0] stamp_pipe_q;
  logic [          1:0]             rising_pipe_q;
  logic [          1:0][      15:0] seq_pipe_q;
  logic [         15:0]             seq_q;

  assign stamp = tick_i - TICK_W'(SYNC_STAGES);

  sn_meas_index u_index (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (edge_seen),
      .target_i      (stamp),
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
        stamp_pipe_q[0]  <= stamp;
        rising_pipe_q[0] <= level;
        seq_pipe_q[0]    <= seq_q;
      end
      stamp_pipe_q[1]  <= stamp_pipe_q[0];
      rising_pipe_q[1] <= rising_pipe_q[0];
      seq_pipe_q[1]    <= seq_pipe_q[0];
    end
  end

  // ---------------------------------------------------------------------------
  // Mark
  // ---------------------------------------------------------------------------
  sn_time_mark_t mark_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_q <= '0;
    end else begin
      mark_q.valid <= index_valid;
      if (index_valid) begin
        mark_q.seq    <= seq_pipe_q[1];
        mark_q.rising <= rising_pipe_q[1];
        mark_q.tick   <= stamp_pipe_q[1];
        mark_q.sample <= index;
      end
    end
  end

  assign mark_o = mark_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT_KNOWN(LevelKnown, level)
  `SN_ASSERT(MarkLatency, mark_q.valid == $past(edge_seen, 3))
  `SN_COVER(MarkBackToBack, mark_q.valid && $past(mark_q.valid))

endmodule
