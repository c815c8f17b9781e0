// =============================================================================
// sn_meas_epoch.sv : measurement epoch schedule and publication
// =============================================================================
`include "sn_assert.svh"

module sn_meas_epoch
  import sn_pkg::*;
  import sn_build_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic           [   TICK_W-1:0]             tick_i,
    input  logic           [NUM_BANDS-1:0]             band_started_i,
    input  logic           [NUM_BANDS-1:0][TICK_W-1:0] band_tick_i,
    input  logic           [NUM_BANDS-1:0][SIDX_W-1:0] band_index_i,
    input  logic                                       enable_i,
    input  logic           [   TICK_W-1:0]             first_tick_i,
    input  logic           [         31:0]             interval_i,
    output sn_meas_epoch_t                             epoch_o
);

  // Published this many ticks ahead, after a three-stage index pipeline
  localparam int unsigned LEAD = 16;
  localparam int unsigned PIPE = 3;
  localparam logic [31:0] INTERVAL_MIN = 32'd32768;

  // ---------------------------------------------------------------------------
  // Schedule
  // ---------------------------------------------------------------------------
  // The first tick is registered before its subtraction, so the schedule is
  // loaded from the setting of the previous clock.
  logic [TICK_W-1:0] first_tick_q;
  logic [TICK_W-1:0] next_tick_q;
  logic [TICK_W-1:0] trigger_tick_q;
  logic [      15:0] seq_q;
  logic [      31:0] interval;
  logic              trigger;

  assign trigger  = enable_i && (tick_i >= trigger_tick_q);

  // The interval is registered after its clamp, so the step uses the setting
  // of the previous clock.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      interval <= INTERVAL_MIN;
    end else begin
      interval <= (interval_i < INTERVAL_MIN) ? INTERVAL_MIN : interval_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_tick_q   <= '0;
      next_tick_q    <= '0;
      trigger_tick_q <= '0 - TICK_W'(LEAD + PIPE);
      seq_q          <= '0;
    end else begin
      first_tick_q <= first_tick_i;
      if (!enable_i) begin
        next_tick_q    <= first_tick_q;
        trigger_tick_q <= first_tick_q - TICK_W'(LEAD + PIPE);
        seq_q          <= '0;
      end else if (trigger) begin
        next_tick_q    <= next_tick_q + TICK_W'(interval);
        trigger_tick_q <= trigger_tick_q + TICK_W'(interval);
        seq_q          <= seq_q + 16'd1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Band indexes
  // ---------------------------------------------------------------------------
  logic                             index_valid;
  logic [NUM_BANDS-1:0][SIDX_W-1:0] index;

  sn_meas_index u_index (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (trigger),
      .target_i      (next_tick_q),
      .band_started_i(band_started_i),
      .band_tick_i   (band_tick_i),
      .band_index_i  (band_index_i),
      .valid_o       (index_valid),
      .index_o       (index)
  );

  logic [1:0][TICK_W-1:0] tick_pipe_q;
  logic [1:0][      15:0] seq_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_pipe_q <= '0;
      seq_pipe_q  <= '0;
    end else begin
      if (trigger) begin
        tick_pipe_q[0] <= next_tick_q;
        seq_pipe_q[0]  <= seq_q;
      end
      tick_pipe_q[1] <= tick_pipe_q[0];
      seq_pipe_q[1]  <= seq_pipe_q[0];
    end
  end

  // ---------------------------------------------------------------------------
  // Publication
  // ---------------------------------------------------------------------------
  sn_meas_epoch_t epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
    end else if (!enable_i) begin
      epoch_q.valid <= 1'b0;
    end else if (index_valid) begin
      epoch_q.valid  <= 1'b1;
      epoch_q.seq    <= seq_pipe_q[1];
      epoch_q.tick   <= tick_pipe_q[1];
      epoch_q.sample <= index;
    end
  end

  assign epoch_o = epoch_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT(TriggerLeadsTick, trigger_tick_q == next_tick_q - TICK_W'(LEAD + PIPE))
  `SN_ASSERT(SeqSteps, epoch_q.valid && $changed(epoch_q.seq) && $past(epoch_q.valid)
                       |-> epoch_q.seq == $past(epoch_q.seq) + 16'd1)
  `SN_COVER(EpochPublished, index_valid && enable_i)

endmodule
