// =============================================================================
// sn_im_blank.sv : pulse blanker with guards before and after a burst
// =============================================================================
`include "sn_assert.svh"

module sn_im_blank
  import sn_pkg::*;
  import sn_im_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  sn_fe_stream_t                    stream_i,
    input  logic                             enable_i,
    input  logic          [             3:0] threshold_i,
    input  logic          [             2:0] pre_i,
    input  logic          [             7:0] post_i,
    output logic          [BLANK_COUNT_W-1:0] count_o,
    output sn_im_raw_t                       stream_o
);

  localparam int unsigned FILL_W = $clog2(BLANK_DELAY + 1);

  // ---------------------------------------------------------------------------
  // Port register
  // ---------------------------------------------------------------------------
  // Settings travel with the sample, so a sample uses the settings of the
  // clock in which it arrived.
  sn_fe_stream_t       port_q;
  logic                enable_q;
  logic          [3:0] threshold_q;
  logic          [2:0] pre_q;
  logic          [7:0] guard_after_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_q      <= '0;
      enable_q    <= 1'b0;
      threshold_q <= '0;
      pre_q       <= '0;
      guard_after_q <= '0;
    end else begin
      port_q.valid <= stream_i.valid;
      if (stream_i.valid) begin
        port_q.index  <= stream_i.index;
        port_q.sample <= stream_i.sample;
        enable_q      <= enable_i;
        threshold_q   <= threshold_i;
        pre_q         <= pre_i;
        guard_after_q <= post_i;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Burst detect
  // ---------------------------------------------------------------------------
  logic [2:0] magnitude_i;
  logic [2:0] magnitude_q;
  logic [3:0] magnitude;
  logic       hot;

  assign magnitude_i = port_q.sample.i[2:0] ^ {3{port_q.sample.i[3]}};
  assign magnitude_q = port_q.sample.q[2:0] ^ {3{port_q.sample.q[3]}};
  assign magnitude   = {1'b0, magnitude_i} + {1'b0, magnitude_q};
  assign hot         = magnitude >= threshold_q;

  // ---------------------------------------------------------------------------
  // Look-ahead line
  // ---------------------------------------------------------------------------
  sn_raw_sample_t [BLANK_DELAY-1:0] line_q;
  logic           [BLANK_DELAY-1:0] hot_q;
  logic           [     FILL_W-1:0] fill_q;
  logic                             full;

  assign full = fill_q == FILL_W'(BLANK_DELAY);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hot_q  <= '0;
      fill_q <= '0;
    end else if (port_q.valid) begin
      hot_q <= {hot_q[BLANK_DELAY-2:0], hot};
      if (!full) begin
        fill_q <= fill_q + FILL_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (port_q.valid) begin
      line_q <= {line_q[BLANK_DELAY-2:0], port_q.sample};
    end
  end

  // ---------------------------------------------------------------------------
  // Guards
  // ---------------------------------------------------------------------------
  // The sample leaving the line is hot_q[BLANK_DELAY-1], and hot_q[k] with the
  // incoming sample are the ones after it.
  logic [BLANK_DELAY:0] ahead;
  logic                 ahead_hit;
  logic [        7:0]   count_after_q;
  logic                 blank;

  assign ahead = {hot_q, hot};

  always_comb begin
    ahead_hit = 1'b0;
    for (int k = 0; k <= BLANK_DELAY; k++) begin
      if (k <= int'(pre_q) && ahead[BLANK_DELAY-k]) begin
        ahead_hit = 1'b1;
      end
    end
  end

  assign blank = enable_q && (ahead_hit || count_after_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_after_q <= '0;
    end else if (port_q.valid && full) begin
      if (!enable_q) begin
        count_after_q <= '0;
      end else if (hot_q[BLANK_DELAY-1]) begin
        count_after_q <= guard_after_q;
      end else if (count_after_q != '0) begin
        count_after_q <= count_after_q - 8'd1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  sn_im_raw_t                     stream_q;
  logic       [BLANK_COUNT_W-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_q <= '0;
      count_q  <= '0;
    end else begin
      stream_q.valid <= port_q.valid && full;
      if (port_q.valid && full) begin
        stream_q.index <= port_q.index - SIDX_W'(BLANK_DELAY);
        stream_q.blank <= blank;
        if (blank) begin
          stream_q.value <= '0;
          count_q        <= count_q + 1'b1;
        end else begin
          stream_q.value.i <= code_to_value(line_q[BLANK_DELAY-1].i);
          stream_q.value.q <= code_to_value(line_q[BLANK_DELAY-1].q);
        end
      end
    end
  end

  assign stream_o = stream_q;
  assign count_o  = count_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT_KNOWN(ValidKnown, stream_i.valid)
  `SN_ASSERT(BlankOnlyEnabled, stream_q.valid && stream_q.blank |-> $past(enable_q))
  `SN_ASSERT(ZeroWhenBlank, stream_q.valid && stream_q.blank |-> stream_q.value == '0)
  `SN_COVER(GuardAfter, port_q.valid && full && blank && !ahead_hit)
  `SN_COVER(GuardBefore, port_q.valid && full && blank && !hot_q[BLANK_DELAY-1] && count_after_q == '0)

endmodule
