// =============================================================================
// sn_dma_bucket.sv : token-bucket regulator of one traffic class
// =============================================================================
`include "sn_assert.svh"

module sn_dma_bucket
  import sn_pkg::*;
  import sn_dma_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  sn_regulator_t setting_i,
    input  logic          take_i,
    output logic          token_o
);

  localparam logic [TOKEN_LEVEL_W-1:0] ONE_RECORD = 1 << TOKEN_FRACTION_W;

  logic [  TOKEN_LEVEL_W:0] filled;
  logic [  TOKEN_LEVEL_W:0] capacity;
  logic [TOKEN_LEVEL_W-1:0] capped;
  logic [TOKEN_LEVEL_W-1:0] level_q;
  sn_regulator_t            setting_q;

  // The setting is registered, because it arrives from another unit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setting_q <= '0;
    end else begin
      setting_q <= setting_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Fill, cap and take
  // ---------------------------------------------------------------------------
  assign filled   = (TOKEN_LEVEL_W + 1)'(level_q) + (TOKEN_LEVEL_W + 1)'(setting_q.rate);
  assign capacity = (TOKEN_LEVEL_W + 1)'(setting_q.burst) << TOKEN_FRACTION_W;
  assign capped   = (filled > capacity) ? TOKEN_LEVEL_W'(capacity) : TOKEN_LEVEL_W'(filled);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else if (take_i) begin
      // A burst setting lowered below one record empties the bucket.
      level_q <= (capped >= ONE_RECORD) ? capped - ONE_RECORD : '0;
    end else begin
      level_q <= capped;
    end
  end

  assign token_o = (level_q >= ONE_RECORD);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT(TakeOnlyWithToken, take_i |-> token_o)
  `SN_COVER(BucketEmpty, !token_o)

endmodule
