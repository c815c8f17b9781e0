// =============================================================================
// sn_cs_block.sv : eight-step register pair chain of one generator
// =============================================================================
`include "sn_assert.svh"

module sn_cs_block
  import sn_cs_pkg::*;
(
    input  logic [CS_LFSR_W-1:0]                 taps_a_i,
    input  logic [CS_LFSR_W-1:0]                 taps_b_i,
    input  logic [CS_LFSR_W-1:0]                 start_a_i,
    input  logic [CS_LFSR_W-1:0]                 start_b_i,
    input  logic [CS_LFSR_W-1:0]                 reg_a_i,
    input  logic [CS_LFSR_W-1:0]                 reg_b_i,
    input  logic [ CS_BLOCK-1:0]                 restart_a_i,
    input  logic [ CS_BLOCK-1:0]                 restart_b_i,
    output logic [ CS_BLOCK:0][CS_LFSR_W-1:0]    reg_a_o,
    output logic [ CS_BLOCK:0][CS_LFSR_W-1:0]    reg_b_o,
    output logic [ CS_BLOCK-1:0]                 primary_o
);

  // ---------------------------------------------------------------------------
  // Register chains
  // ---------------------------------------------------------------------------
  // Restart bit k - 1 loads the start state in place of step k. Every restart
  // in a window is known from the registered distances, so the load is a mux
  // in the chain rather than a second chain from the start state.
  assign reg_a_o[0] = reg_a_i;
  assign reg_b_o[0] = reg_b_i;

  for (genvar k = 1; k <= CS_BLOCK; k++) begin : g_step
    assign reg_a_o[k] = restart_a_i[k-1] ? start_a_i : sn_cs_galois(reg_a_o[k-1], taps_a_i);
    assign reg_b_o[k] = restart_b_i[k-1] ? start_b_i : sn_cs_galois(reg_b_o[k-1], taps_b_i);
  end

  for (genvar k = 0; k < CS_BLOCK; k++) begin : g_chip
    assign primary_o[k] = reg_a_o[k][0] ^ reg_b_o[k][0];
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_STATIC_ASSERT(BlockMatchesAdvance, CS_BLOCK == CS_MAX_ADVANCE)
  `SN_STATIC_ASSERT(AdvanceFits, (1 << CS_ADVANCE_W) > CS_MAX_ADVANCE)

endmodule
