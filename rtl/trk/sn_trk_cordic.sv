// =============================================================================
// sn_trk_cordic.sv : iterative vectoring CORDIC, angle and magnitude
// =============================================================================
`include "sn_assert.svh"

module sn_trk_cordic
  import sn_trk_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     start_i,
    input  logic signed [WORD_W-1:0] x_i,
    input  logic signed [WORD_W-1:0] y_i,
    output logic                     done_o,
    output logic        [WORD_W-1:0] angle_o,
    output logic        [WORD_W-1:0] magnitude_o
);

  localparam int unsigned ITER_W = $clog2(CORDIC_ITER);

  // Inputs are scaled up before rotation and must fit this range
  localparam int signed INPUT_LIMIT = 2 ** (WORD_W - CORDIC_PRESHIFT - 4);

  logic signed [WORD_W-1:0] x_d;
  logic signed [WORD_W-1:0] x_q;
  logic signed [WORD_W-1:0] y_d;
  logic signed [WORD_W-1:0] y_q;
  logic        [WORD_W-1:0] z_d;
  logic        [WORD_W-1:0] z_q;
  logic        [ITER_W-1:0] iter_d;
  logic        [ITER_W-1:0] iter_q;
  logic                     load_q;
  logic                     busy_d;
  logic                     busy_q;
  logic                     add_d;
  logic                     add_q;
  logic                     done_d;
  logic                     done_q;

  // ---------------------------------------------------------------------------
  // Input registers
  // ---------------------------------------------------------------------------
  // Inputs are registered before the half-plane step to keep the operand
  // select of the datapath out of this path.
  logic signed [WORD_W-1:0] x_in_q;
  logic signed [WORD_W-1:0] y_in_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      x_in_q <= x_i <<< CORDIC_PRESHIFT;
      y_in_q <= y_i <<< CORDIC_PRESHIFT;
    end
  end

  // ---------------------------------------------------------------------------
  // Rotation step
  // ---------------------------------------------------------------------------
  // Each iteration takes two clocks. The first registers the three terms,
  // inverted where the rotation subtracts them, and the second adds them with
  // a carry in of one for a subtraction. Every register is updated through a
  // single adder, and no negation sits behind the shifter.
  logic signed [WORD_W-1:0] x_shifted;
  logic signed [WORD_W-1:0] y_shifted;
  logic        [WORD_W-1:0] atan;
  logic                     upper;
  logic signed [WORD_W-1:0] x_step_q;
  logic signed [WORD_W-1:0] y_step_q;
  logic        [WORD_W-1:0] z_step_q;
  logic                     upper_q;

  assign x_shifted = x_q >>> iter_q;
  assign y_shifted = y_q >>> iter_q;
  assign atan      = CORDIC_ATAN[iter_q];
  assign upper     = !y_q[WORD_W-1];

  always_ff @(posedge clk_i) begin
    if (busy_q && !add_q) begin
      x_step_q <= upper ? y_shifted : ~y_shifted;
      y_step_q <= upper ? ~x_shifted : x_shifted;
      z_step_q <= upper ? atan : ~atan;
      upper_q  <= upper;
    end
  end

  always_comb begin
    x_d    = x_q;
    y_d    = y_q;
    z_d    = z_q;
    iter_d = iter_q;
    busy_d = busy_q;
    add_d  = 1'b0;
    done_d = 1'b0;

    if (load_q) begin
      // Start in the right half plane
      busy_d = 1'b1;
      iter_d = '0;
      if (x_in_q < 0) begin
        x_d = -x_in_q;
        y_d = -y_in_q;
        z_d = 32'h8000_0000;
      end else begin
        x_d = x_in_q;
        y_d = y_in_q;
        z_d = '0;
      end
    end else if (busy_q && !add_q) begin
      add_d = 1'b1;
    end else if (busy_q) begin
      x_d    = x_q + x_step_q + WORD_W'(!upper_q);
      y_d    = y_q + y_step_q + WORD_W'(upper_q);
      z_d    = z_q + z_step_q + WORD_W'(!upper_q);
      iter_d = iter_q + 1'b1;
      if (iter_q == ITER_W'(CORDIC_ITER - 1)) begin
        busy_d = 1'b0;
        done_d = 1'b1;
      end
    end
  end

  // Datapath registers
  always_ff @(posedge clk_i) begin
    x_q <= x_d;
    y_q <= y_d;
    z_q <= z_d;
  end

  // Control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iter_q <= '0;
      load_q <= 1'b0;
      busy_q <= 1'b0;
      add_q  <= 1'b0;
      done_q <= 1'b0;
    end else begin
      iter_q <= iter_d;
      load_q <= start_i;
      busy_q <= busy_d;
      add_q  <= add_d;
      done_q <= done_d;
    end
  end

  assign done_o      = done_q;
  assign angle_o     = z_q;
  assign magnitude_o = x_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT(StartWhenIdle, start_i |-> !busy_q && !load_q)
  `SN_ASSERT(
      InputInRange,
      start_i |-> (x_i < INPUT_LIMIT && x_i > -INPUT_LIMIT && y_i < INPUT_LIMIT && y_i > -INPUT_LIMIT))
  `SN_ASSERT(DoneAfterIterations, done_q |-> $past(busy_q) && !busy_q)
  `SN_ASSERT_KNOWN(DoneKnown, done_o)

endmodule
