// =============================================================================
// sn_trk_mul.sv : pipelined signed 32 x 32 Booth multiplier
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

  localparam int unsigned DIGITS = WORD_W / 2;
  localparam int unsigned PP_W = WORD_W + 2;
  localparam int unsigned ROWS = DIGITS + 2;

  // Rows left after each level of 3:2 compressors
  function automatic int unsigned rows_after(int unsigned level);
    int unsigned rows;
    rows = ROWS;
    for (int unsigned l = 0; l < level; l++) begin
      rows = 2 * (rows / 3) + rows % 3;
    end
    return rows;
  endfunction

  function automatic int unsigned tree_levels();
    for (int unsigned level = 0; level < ROWS; level++) begin
      if (rows_after(level) <= 2) begin
        return level;
      end
    end
    return ROWS;
  endfunction

  localparam int unsigned LEVELS = tree_levels();

  // Each row's sign is replaced by its inverse and the constant below, so no
  // row is sign-extended across the product.
  function automatic logic [WIDE_W-1:0] sign_constant();
    logic [WIDE_W-1:0] sum;
    sum = '0;
    for (int unsigned i = 0; i < DIGITS; i++) begin
      sum = sum - (WIDE_W'(1) << (2 * i + PP_W - 1));
    end
    return sum;
  endfunction

  localparam logic [WIDE_W-1:0] SIGN_CONSTANT = sign_constant();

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
  // Stage 2: Booth partial products and carry-save tree
  // ---------------------------------------------------------------------------
  logic [DIGITS-1:0]           digit_one;
  logic [DIGITS-1:0]           digit_two;
  logic [DIGITS-1:0]           digit_neg;
  logic [DIGITS-1:0][PP_W-1:0] partial;
  logic [  PP_W-1:0]           a_single;
  logic [  PP_W-1:0]           a_double;
  logic [  WORD_W:0]           b_padded;
  logic [WIDE_W-1:0]           neg_row;

  assign b_padded = {b_q, 1'b0};
  assign a_single = {{2{a_q[WORD_W-1]}}, a_q};
  assign a_double = {a_q[WORD_W-1], a_q, 1'b0};

  always_comb begin
    neg_row = '0;
    for (int unsigned i = 0; i < DIGITS; i++) begin
      digit_one[i] = b_padded[2*i+1] ^ b_padded[2*i];
      digit_two[i] = (b_padded[2*i+2] & ~b_padded[2*i+1] & ~b_padded[2*i]) |
          (~b_padded[2*i+2] & b_padded[2*i+1] & b_padded[2*i]);
      digit_neg[i] = b_padded[2*i+2];
      partial[i] = (({PP_W{digit_one[i]}} & a_single) | ({PP_W{digit_two[i]}} & a_double)) ^
          {PP_W{digit_neg[i]}};
      neg_row[2*i] = digit_neg[i];
    end
  end

  // One variable per level, so the simulator sees no loop through the array
  logic [ROWS-1:0][WIDE_W-1:0] tree[LEVELS+1]  /* verilator split_var */;

  for (genvar i = 0; i < DIGITS; i++) begin : g_row
    assign tree[0][i] = WIDE_W'({~partial[i][PP_W-1], partial[i][PP_W-2:0]}) << (2 * i);
  end

  assign tree[0][DIGITS]   = neg_row;
  assign tree[0][DIGITS+1] = SIGN_CONSTANT;

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned IN_ROWS = rows_after(level);
    localparam int unsigned GROUPS = IN_ROWS / 3;

    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      logic [WIDE_W-1:0] x;
      logic [WIDE_W-1:0] y;
      logic [WIDE_W-1:0] z;

      assign x = tree[level][3*g];
      assign y = tree[level][3*g+1];
      assign z = tree[level][3*g+2];
      assign tree[level+1][2*g] = x ^ y ^ z;
      assign tree[level+1][2*g+1] = ((x & y) | (x & z) | (y & z)) << 1;
    end

    for (genvar r = 3 * GROUPS; r < IN_ROWS; r++) begin : g_pass
      assign tree[level+1][r-GROUPS] = tree[level][r];
    end

    for (genvar r = IN_ROWS - GROUPS; r < ROWS; r++) begin : g_unused
      assign tree[level+1][r] = '0;
    end
  end

  logic [WIDE_W-1:0] sum_q;
  logic [WIDE_W-1:0] carry_q;

  always_ff @(posedge clk_i) begin
    sum_q   <= tree[LEVELS][0];
    carry_q <= tree[LEVELS][1];
  end

  // ---------------------------------------------------------------------------
  // Stage 3: final add
  // ---------------------------------------------------------------------------
  logic [WIDE_W-1:0] product_q;

  always_ff @(posedge clk_i) begin
    product_q <= sum_q + carry_q;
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
  `SN_STATIC_ASSERT(LatencyMatchesStages, MUL_LATENCY == 3)
  `SN_STATIC_ASSERT(TreeEndsInTwoRows, rows_after(LEVELS) == 2)

  `SN_ASSERT_KNOWN(ValidKnown, valid_o)
  `SN_ASSERT(OperandsKnown, valid_i |-> !$isunknown({a_i, b_i}))

endmodule
