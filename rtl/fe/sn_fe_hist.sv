// =============================================================================
// sn_fe_hist.sv : windowed 16-bin histograms of I and Q
// =============================================================================
`include "sn_assert.svh"

module sn_fe_hist
  import sn_pkg::*;
  import sn_fe_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  sn_fe_stream_t                                 stream_i,
    input  logic          [WINDOW_LOG2_W-1:0]             window_log2_i,
    input  logic                                          restart_i,
    output logic          [    HIST_BINS-1:0][HIST_W-1:0] hist_i_o,
    output logic          [    HIST_BINS-1:0][HIST_W-1:0] hist_q_o,
    output logic          [             15:0]             seq_o,
    output logic                                          publish_o,
    output logic          [WINDOW_LOG2_W-1:0]             publish_log2_o
);

  localparam int unsigned BIN_W = $clog2(HIST_BINS);

  typedef logic [HIST_BINS-1:0][HIST_W-1:0] hist_t;

  // ---------------------------------------------------------------------------
  // Bin selection
  // ---------------------------------------------------------------------------
  logic [BIN_W-1:0] bin_i;
  logic [BIN_W-1:0] bin_q;
  logic             count;
  logic             window_end;

  assign bin_i = {~stream_i.sample.i[3], stream_i.sample.i[2:0]};
  assign bin_q = {~stream_i.sample.q[3], stream_i.sample.q[2:0]};

  assign count = stream_i.valid && !restart_i;
  assign window_end = count && (window_offset(
      stream_i.index[WINDOW_LOG2_MAX-1:0], window_log2_i
  ) == window_last(
      window_log2_i
  ));

  // ---------------------------------------------------------------------------
  // Accumulate and publish
  // ---------------------------------------------------------------------------
  hist_t                     acc_i_q;
  hist_t                     acc_q_q;
  hist_t                     sum_i;
  hist_t                     sum_q;
  hist_t                     pub_i_q;
  hist_t                     pub_q_q;
  logic  [             15:0] seq_q;
  logic                      publish_q;
  logic  [WINDOW_LOG2_W-1:0] publish_log2_q;

  always_comb begin
    sum_i = acc_i_q;
    sum_q = acc_q_q;
    sum_i[bin_i] = acc_i_q[bin_i] + HIST_W'(1);
    sum_q[bin_q] = acc_q_q[bin_q] + HIST_W'(1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_i_q        <= '0;
      acc_q_q        <= '0;
      pub_i_q        <= '0;
      pub_q_q        <= '0;
      seq_q          <= '0;
      publish_q      <= 1'b0;
      publish_log2_q <= WINDOW_LOG2_W'(WINDOW_LOG2_MIN);
    end else begin
      publish_q <= window_end;
      if (restart_i || window_end) begin
        acc_i_q <= '0;
        acc_q_q <= '0;
      end else if (count) begin
        acc_i_q <= sum_i;
        acc_q_q <= sum_q;
      end
      if (window_end) begin
        pub_i_q        <= sum_i;
        pub_q_q        <= sum_q;
        seq_q          <= seq_q + 16'd1;
        publish_log2_q <= window_log2_i;
      end
    end
  end

  assign hist_i_o       = pub_i_q;
  assign hist_q_o       = pub_q_q;
  assign seq_o          = seq_q;
  assign publish_o      = publish_q;
  assign publish_log2_o = publish_log2_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT(WindowLog2InRange, window_log2_i == clamp_window_log2(window_log2_i))
  `SN_ASSERT(SeqStepsOnPublish, publish_q |-> seq_q == $past(seq_q) + 16'd1)
  `SN_ASSERT(BinNeverWraps, count |-> acc_i_q[bin_i] != '1 && acc_q_q[bin_q] != '1)
  `SN_COVER(Restart, restart_i && stream_i.valid)

endmodule
