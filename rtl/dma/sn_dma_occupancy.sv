// =============================================================================
// sn_dma_occupancy.sv : current-generation dump records per channel
// =============================================================================
`include "sn_assert.svh"

module sn_dma_occupancy
  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_dma_pkg::*;
#(
    parameter int unsigned ADDS = 2,
    parameter int unsigned SUBS = 3
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic        [NUM_CHANNELS-1:0][GEN_W-1:0] chan_gen_i,
    input  sn_dma_tag_t [        ADDS-1:0]            add_i,
    input  sn_dma_tag_t [        SUBS-1:0]            sub_i,
    output logic        [NUM_CHANNELS-1:0]            busy_o
);

  localparam int unsigned EVENTS = ADDS + SUBS;
  localparam int unsigned DELTA_W = CHAN_COUNT_W + 2;

  // ---------------------------------------------------------------------------
  // Event register
  // ---------------------------------------------------------------------------
  // Each event is matched against the generation of its own clock before it is
  // registered, and a generation change clears the count in the clock after it,
  // which also discards any event of the old generation still in the register.
  sn_dma_tag_t [      EVENTS-1:0]            event_q;
  sn_dma_tag_t [      EVENTS-1:0]            events;
  logic        [      EVENTS-1:0]            current;
  logic        [      EVENTS-1:0]            current_q;
  logic        [NUM_CHANNELS-1:0][GEN_W-1:0] gen_seen_q;

  assign events = {sub_i, add_i};

  always_comb begin
    for (int e = 0; e < EVENTS; e++) begin
      current[e] = events[e].chan_record
                && (events[e].gen == chan_gen_i[events[e].chan[$clog2(NUM_CHANNELS)-1:0]]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q    <= '0;
      current_q  <= '0;
      gen_seen_q <= '0;
    end else begin
      event_q    <= events;
      current_q  <= current;
      gen_seen_q <= chan_gen_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Counts
  // ---------------------------------------------------------------------------
  logic [NUM_CHANNELS-1:0][CHAN_COUNT_W-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        logic signed [DELTA_W-1:0] next;
        next = DELTA_W'(count_q[c]);
        for (int e = 0; e < EVENTS; e++) begin
          if (current_q[e] && event_q[e].chan == CHAN_W'(c)) begin
            next = (e < ADDS) ? next + DELTA_W'(1) : next - DELTA_W'(1);
          end
        end
        if (gen_seen_q[c] != chan_gen_i[c]) begin
          count_q[c] <= '0;
        end else if (next < 0) begin
          count_q[c] <= '0;
        end else begin
          count_q[c] <= CHAN_COUNT_W'(next);
        end
      end
    end
  end

  // A record taken in the previous clock is not in the count yet. It is shown
  // from the register, because the tracking processor has already let the
  // channel go.
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      busy_o[c] = (count_q[c] != '0);
      for (int e = 0; e < ADDS; e++) begin
        if (current_q[e] && event_q[e].chan == CHAN_W'(c)) begin
          busy_o[c] = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_check
    logic [EVENTS-1:0] hits;

    for (genvar e = 0; e < EVENTS; e++) begin : g_hit
      assign hits[e] = current_q[e] && (event_q[e].chan == CHAN_W'(c));
    end

    `SN_ASSERT(NoCountBelowZero,
               (gen_seen_q[c] == chan_gen_i[c]) |->
               (32'(count_q[c]) + $countones(hits[ADDS-1:0]) >= $countones(hits[EVENTS-1:ADDS])))
    `SN_ASSERT(CountBounded, 32'(count_q[c]) <= CHAN_RECORDS_MAX)
  end

endmodule
