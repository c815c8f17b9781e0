// =============================================================================
// sn_rst_sync.sv : reset synchronizer, asynchronous and clocked copies
// =============================================================================
`include "sn_assert.svh"

// rst_no asserts as soon as rst_ni falls. rst_clocked_no asserts on the second
// or third rising edge after it, so the flops that it clears change only just
// after a clock edge. Both copies release on the same edge, because both take
// the one first stage.
module sn_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no,
    output logic rst_clocked_no
);

  logic stage_q;
  logic release_q;
  logic clocked_q;

  // First stage, shared
  always_ff @(posedge clk_i) begin
    stage_q <= rst_ni;
  end

  // Asynchronous assertion
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= 1'b0;
    end else begin
      release_q <= stage_q;
    end
  end

  // Clocked assertion
  always_ff @(posedge clk_i) begin
    clocked_q <= stage_q;
  end

  assign rst_no = release_q;

`ifdef SN_ASSERTIONS_ON
  // The simulator starts the clocked stages at random values, so the copy is
  // held asserted until they have taken rst_ni once. Without this the units on
  // the copy would run unreset, with their assertions on, for up to two clocks.
  bit clocked_started;

  initial begin
    clocked_started = 1'b0;
  end

  always @(posedge clk_i) begin
    if (!clocked_q) begin
      clocked_started <= 1'b1;
    end
  end

  assign rst_clocked_no = clocked_q && clocked_started;
`else
  assign rst_clocked_no = clocked_q;
`endif

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT(ReleaseFollowsStage, rst_no |-> $past(stage_q))
  `SN_ASSERT(ReleaseTogether, rst_no |-> rst_clocked_no)
  `SN_ASSERT_KNOWN(OutputKnown, rst_no)
  `SN_ASSERT_KNOWN(ClockedKnown, rst_clocked_no, clk_i, rst_no)

endmodule
