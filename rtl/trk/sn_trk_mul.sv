// =============================================================================
// sn_trk_mul.sv : pipelined signed 32 x 32 multiplier
// =============================================================================
`include "sn_assert.svh"

module sn_trk_mul
  import sn_trk_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     valid_i,
    input  logic signed [WORD_W-1:0] a_i,
    input  logic signed [WORD_W-1:0] b_i,
    output logic                     valid_o,
    output logic signed [WIDE_W-1:0] product_o
);

  // ---------------------------------------------------------------------------
  // Stage 1: operands
  // ---------------------------------------------------------------------------
  logic signed [WORD_W-1:0] a_q;
  logic signed [WORD_W-1:0] b_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      a_q <= a_i;
      b_q <= b_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: nibble products
  // ---------------------------------------------------------------------------
  // a is split into an unsigned low half and a signed high half, and b into
  // nibbles, unsigned except the top one, so each product has five rows.
  localparam int unsigned BYTES = WORD_W / 8;
  localparam int unsigned HALF_W = WORD_W / 2;
  localparam int unsigned LOW_W = HALF_W + 6;
  localparam int unsigned HIGH_W = HALF_W + 5;
  localparam int unsigned PART_W = WORD_W + 9;

  logic signed [BYTES-1:0][1:0][       4:0] nibble;
  logic signed [ HALF_W:0]                  a_low;
  logic signed [HALF_W-1:0]                 a_high;
  logic signed [BYTES-1:0][1:0][ LOW_W-1:0] low_d;
  logic signed [BYTES-1:0][1:0][ LOW_W-1:0] low_q;
  logic signed [BYTES-1:0][1:0][HIGH_W-1:0] high_d;
  logic signed [BYTES-1:0][1:0][HIGH_W-1:0] high_q;

  assign a_low  = {1'b0, a_q[HALF_W-1:0]};
  assign a_high = a_q[WORD_W-1:HALF_W];

  always_comb begin
    for (int k = 0; k < BYTES; k++) begin
      nibble[k][0] = {1'b0, b_q[8*k+:4]};
      nibble[k][1] = {(k == BYTES - 1) ? b_q[WORD_W-1] : 1'b0, b_q[8*k+4+:4]};
      for (int n = 0; n < 2; n++) begin
        low_d[k][n]  = LOW_W'(a_low) * LOW_W'($signed(nibble[k][n]));
        high_d[k][n] = HIGH_W'(a_high) * HIGH_W'($signed(nibble[k][n]));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    low_q  <= low_d;
    high_q <= high_d;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: half-by-byte products
  // ---------------------------------------------------------------------------
  logic signed [BYTES-1:0][ LOW_W+3:0] low_byte_d;
  logic signed [BYTES-1:0][ LOW_W+3:0] low_byte_q;
  logic signed [BYTES-1:0][HIGH_W+3:0] high_byte_d;
  logic signed [BYTES-1:0][HIGH_W+3:0] high_byte_q;

  always_comb begin
    for (int k = 0; k < BYTES; k++) begin
      low_byte_d[k]  = (LOW_W + 4)'($signed(low_q[k][0])) +
          ((LOW_W + 4)'($signed(low_q[k][1])) <<< 4);
      high_byte_d[k] = (HIGH_W + 4)'($signed(high_q[k][0])) +
          ((HIGH_W + 4)'($signed(high_q[k][1])) <<< 4);
    end
  end

  always_ff @(posedge clk_i) begin
    low_byte_q  <= low_byte_d;
    high_byte_q <= high_byte_d;
  end

  // ---------------------------------------------------------------------------
  // Stage 4: byte products
  // ---------------------------------------------------------------------------
  logic signed [BYTES-1:0][PART_W-1:0] part_d;
  logic signed [BYTES-1:0][PART_W-1:0] part_q;

  always_comb begin
    for (int k = 0; k < BYTES; k++) begin
      part_d[k] = PART_W'($signed(low_byte_q[k])) +
          (PART_W'($signed(high_byte_q[k])) <<< HALF_W);
    end
  end

  always_ff @(posedge clk_i) begin
    part_q <= part_d;
  end

  // ---------------------------------------------------------------------------
  // Stage 5: pair sums
  // ---------------------------------------------------------------------------
  logic signed [WIDE_W-1:0] low_pair_d;
  logic signed [WIDE_W-1:0] high_pair_d;
  logic signed [WIDE_W-1:0] low_pair_q;
  logic signed [WIDE_W-1:0] high_pair_q;

  assign low_pair_d  = WIDE_W'($signed(part_q[0])) + (WIDE_W'($signed(part_q[1])) <<< 8);
  assign high_pair_d = WIDE_W'($signed(part_q[2])) + (WIDE_W'($signed(part_q[3])) <<< 8);

  always_ff @(posedge clk_i) begin
    low_pair_q  <= low_pair_d;
    high_pair_q <= high_pair_d;
  end

  // ---------------------------------------------------------------------------
  // Stage 6: sum
  // ---------------------------------------------------------------------------
  logic signed [WIDE_W-1:0] product_d;
  logic signed [WIDE_W-1:0] product_q;

  assign product_d = low_pair_q + (high_pair_q <<< 16);

  always_ff @(posedge clk_i) begin
    product_q <= product_d;
  end

  assign product_o = product_q;

  // ---------------------------------------------------------------------------
  // Valid pipeline
  // ---------------------------------------------------------------------------
  logic [MUL_LATENCY-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[MUL_LATENCY-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[MUL_LATENCY-1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_STATIC_ASSERT(LatencyMatchesStages, MUL_LATENCY == 6)

  `SN_ASSERT_KNOWN(ValidKnown, valid_o)
  `SN_ASSERT(OperandsKnown, valid_i |-> !$isunknown({a_i, b_i}))

endmodule
