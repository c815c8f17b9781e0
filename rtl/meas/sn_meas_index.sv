// =============================================================================
// sn_meas_index.sv : sample index of every band at a tick
// =============================================================================
`include "sn_assert.svh"

module sn_meas_index
  import sn_pkg::*;
  import sn_build_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             valid_i,
    input  logic [   TICK_W-1:0]             target_i,
    input  logic [NUM_BANDS-1:0]             band_started_i,
    input  logic [NUM_BANDS-1:0][TICK_W-1:0] band_tick_i,
    input  logic [NUM_BANDS-1:0][SIDX_W-1:0] band_index_i,
    output logic                             valid_o,
    output logic [NUM_BANDS-1:0][SIDX_W-1:0] index_o
);

  // ---------------------------------------------------------------------------
  // Ticks past the most recent sample, rounded up to whole samples
  // ---------------------------------------------------------------------------
  logic                             valid_q;
  logic [NUM_BANDS-1:0]             started_q;
  logic [NUM_BANDS-1:0][TICK_W-1:0] delta_q;
  logic [NUM_BANDS-1:0][SIDX_W-1:0] base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= 1'b0;
      started_q <= '0;
      delta_q   <= '0;
      base_q    <= '0;
    end else begin
      valid_q <= valid_i;
      if (valid_i) begin
        started_q <= band_started_i;
        for (int b = 0; b < NUM_BANDS; b++) begin
          delta_q[b] <= (target_i + TICK_W'(BAND_RATE_DIV[b] - 1)) - band_tick_i[b];
          base_q[b]  <= band_index_i[b];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Index
  // ---------------------------------------------------------------------------
  logic                             out_valid_q;
  logic [NUM_BANDS-1:0][SIDX_W-1:0] index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      index_q     <= '0;
    end else begin
      out_valid_q <= valid_q;
      if (valid_q) begin
        for (int b = 0; b < NUM_BANDS; b++) begin
          if (started_q[b]) begin
            index_q[b] <= base_q[b] + SIDX_W'($signed(delta_q[b]) >>> $clog2(BAND_RATE_DIV[b]));
          end else begin
            index_q[b] <= '0;
          end
        end
      end
    end
  end

  assign valid_o = out_valid_q;
  assign index_o = index_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < NUM_BANDS; b++) begin : g_rate_checks
    `SN_STATIC_ASSERT(RateIsPowerOfTwo, (BAND_RATE_DIV[b] & (BAND_RATE_DIV[b] - 1)) == 0)
  end

  `SN_ASSERT_KNOWN(ValidKnown, valid_i)
  `SN_ASSERT(FixedLatency, valid_o == $past(valid_i, 2))

endmodule
