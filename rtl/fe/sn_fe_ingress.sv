// =============================================================================
// sn_fe_ingress.sv : band sample capture, indexing and cadence check
// =============================================================================
`include "sn_assert.svh"

module sn_fe_ingress
  import sn_pkg::*;
#(
    parameter int unsigned RATE_DIV = 4
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        valid_i,
    input  sn_raw_sample_t              sample_i,
    input  logic           [TICK_W-1:0] tick_i,
    input  logic                        cadence_clear_i,
    output sn_fe_stream_t               stream_o,
    output logic           [SIDX_W-1:0] next_index_o,
    output logic           [SIDX_W-1:0] accepted_o,
    output logic           [TICK_W-1:0] last_tick_o,
    output logic           [SIDX_W-1:0] last_index_o,
    output logic                        started_o,
    output logic                        cadence_error_o,
    output logic                        cadence_set_o
);

  localparam int unsigned SINCE_W = $clog2(RATE_DIV + 2);

  localparam logic [SINCE_W-1:0] SINCE_RATE = SINCE_W'(RATE_DIV);

  // ---------------------------------------------------------------------------
  // Capture and index
  // ---------------------------------------------------------------------------
  sn_fe_stream_t              stream_q;
  logic                       valid_q;
  logic          [SIDX_W-1:0] count_q;
  logic          [SIDX_W-1:0] next_index;
  logic          [SIDX_W-1:0] after_next;
  logic          [SIDX_W-1:0] accepted_q;
  logic          [SIDX_W-1:0] last_index_q;
  logic          [TICK_W-1:0] last_tick_q;
  logic                       started_q;

  // The count trails the port by one clock and the registered strobe makes up
  // the difference, so the strobe from the chip port never enters a carry
  // chain and samples may still arrive on consecutive clocks.
  assign next_index = count_q + SIDX_W'(valid_q);

  // The accepted count for the status is registered too. Both of its choices
  // come from registers, and the strobe only selects between them.
  assign after_next = count_q + {{(SIDX_W - 2) {1'b0}}, valid_q, !valid_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_q     <= '0;
      valid_q      <= 1'b0;
      count_q      <= '0;
      accepted_q   <= '0;
      last_index_q <= '1;
      last_tick_q  <= '0;
      started_q    <= 1'b0;
    end else begin
      stream_q.valid <= valid_i;
      valid_q        <= valid_i;
      count_q        <= next_index;
      accepted_q     <= valid_i ? after_next : next_index;
      if (valid_i) begin
        stream_q.index  <= next_index;
        stream_q.sample <= sample_i;
        last_index_q    <= next_index;
        last_tick_q     <= tick_i;
        started_q       <= 1'b1;
      end
    end
  end

  assign stream_o     = stream_q;
  assign next_index_o = next_index;
  assign accepted_o   = accepted_q;
  assign last_tick_o  = last_tick_q;
  assign last_index_o = last_index_q;
  assign started_o    = started_q;

  // ---------------------------------------------------------------------------
  // Cadence check
  // ---------------------------------------------------------------------------
  logic [SINCE_W-1:0] since_q;
  logic [SINCE_W-1:0] since_d;
  logic               armed_q;
  logic               armed_d;
  logic               error_q;
  logic               error_d;
  logic               extra;
  logic               missing;
  logic               set_q;

  assign extra   = armed_q && valid_i && (since_q < SINCE_RATE);
  assign missing = armed_q && !valid_i && (since_q == SINCE_RATE);

  always_comb begin
    since_d = since_q;
    if (valid_i) begin
      since_d = SINCE_W'(1);
    end else if (since_q <= SINCE_RATE) begin
      since_d = since_q + SINCE_W'(1);
    end

    armed_d = armed_q || valid_i;
    error_d = error_q || extra || missing;
    if (cadence_clear_i) begin
      armed_d = valid_i;
      error_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q <= '0;
      armed_q <= 1'b0;
      error_q <= 1'b0;
      set_q   <= 1'b0;
    end else begin
      since_q <= since_d;
      armed_q <= armed_d;
      error_q <= error_d;
      set_q   <= error_d && !error_q;
    end
  end

  assign cadence_error_o = error_q;
  assign cadence_set_o   = set_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_STATIC_ASSERT(RateSupported, RATE_DIV >= 2)

  `SN_ASSERT_KNOWN(ValidKnown, valid_i)
  `SN_ASSERT_KNOWN(SampleKnown, valid_i ? sample_i : '0)
  `SN_ASSERT(IndexSteps, stream_q.valid && valid_i |=> stream_q.index == $past(stream_q.index) + 1)
  `SN_ASSERT(SetOnlyOnRise, set_q |-> error_q)
  `SN_ASSERT(IndexBehind, last_index_q == next_index - SIDX_W'(1))
  `SN_ASSERT(AcceptedMatches, accepted_q == next_index)
  `SN_COVER(ExtraStrobe, extra)
  `SN_COVER(MissingStrobe, missing)

endmodule
