// =============================================================================
// sn_rst_sync.sv : reset synchronizer, asynchronous assert
// =============================================================================
`include "sn_assert.svh"

module sn_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic stage_q;
  logic release_q;

  // Release stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q   <= 1'b0;
      release_q <= 1'b0;
    end else begin
      stage_q   <= 1'b1;
      release_q <= stage_q;
    end
  end

  assign rst_no = release_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT(ReleaseFollowsStage, rst_no |-> $past(stage_q))
  `SN_ASSERT_KNOWN(OutputKnown, rst_no)

endmodule
