// =============================================================================
// sn_cs_block.sv : eight-chip step network of one generator
// =============================================================================
`include "sn_assert.svh"

module sn_cs_block
  import sn_cs_pkg::*;
(
    input  sn_cs_gen_cfg_t                                 cfg_i,
    input  logic            [   CS_CHIP_W-1:0]             chip_i,
    input  sn_cs_distance_t                                distance_i,
    input  logic            [    CS_SEC_W-1:0]             sec_index_i,
    input  logic            [   CS_LFSR_W-1:0]             reg_a_i,
    input  logic            [   CS_LFSR_W-1:0]             reg_b_i,
    input  logic            [CS_ADVANCE_W-1:0]             steps_i,
    output logic            [    CS_BLOCK-1:0]             primary_o,
    output logic            [    CS_BLOCK-1:0]             secondary_o,
    output logic            [    CS_BLOCK-1:0]             primary_start_o,
    output logic            [    CS_BLOCK-1:0]             secondary_start_o,
    output sn_cs_state_t                                   step_o,
    output sn_cs_state_t                                   block_o
);

  // Mode and memory base do not affect the step network
  sn_cs_gen_cfg_t unused_cfg;

  assign unused_cfg = cfg_i;

  // ---------------------------------------------------------------------------
  // Wrap and restarts reached the block
  // ---------------------------------------------------------------------------
  // At most one restart of each register and one wrap fall in any 16 chips, and
  // a distance is never 0 while a generator runs, so each event is found by
  // comparing its distance with the step count.
  logic [CS_SEC_W-1:0] sec_index_next;

  assign sec_index_next = ((32'(sec_index_i) + 1) >= 32'(cfg_i.sec_length)) ? '0 :
      sec_index_i + CS_SEC_W'(1);

  function automatic logic reached(input logic [CS_CHIP_W-1:0] distance,
                                  input logic [CS_ADVANCE_W-1:0] count);
    return (distance != '0) && (distance <= CS_CHIP_W'(count));
  endfunction

  // ---------------------------------------------------------------------------
  // Free-running and restarted register streams
  // ---------------------------------------------------------------------------
  logic [CS_BLOCK:0][CS_LFSR_W-1:0] stream_a;
  logic [CS_BLOCK:0][CS_LFSR_W-1:0] stream_b;
  logic [CS_BLOCK:0][CS_LFSR_W-1:0] head_a;
  logic [CS_BLOCK:0][CS_LFSR_W-1:0] head_b;

  assign stream_a[0] = reg_a_i;
  assign stream_b[0] = reg_b_i;
  assign head_a[0]   = cfg_i.start_a;
  assign head_b[0]   = cfg_i.start_b;

  for (genvar k = 1; k <= CS_BLOCK; k++) begin : g_stream
    assign stream_a[k] = sn_cs_galois(stream_a[k-1], cfg_i.taps_a);
    assign stream_b[k] = sn_cs_galois(stream_b[k-1], cfg_i.taps_b);
    assign head_a[k]   = sn_cs_galois(head_a[k-1], cfg_i.taps_a);
    assign head_b[k]   = sn_cs_galois(head_b[k-1], cfg_i.taps_b);
  end

  // ---------------------------------------------------------------------------
  // State after a number of steps
  // ---------------------------------------------------------------------------
  function automatic sn_cs_state_t state_after(input logic [CS_ADVANCE_W-1:0] count);
    sn_cs_state_t            position;
    logic [CS_ADVANCE_W-1:0] beyond;
    beyond                      = count - CS_ADVANCE_W'(distance_i.wrap);
    position.chip               = chip_i + CS_CHIP_W'(count);
    position.sec_index          = sec_index_i;
    position.distance.wrap      = distance_i.wrap - CS_CHIP_W'(count);
    position.distance.restart_a = distance_i.restart_a - CS_CHIP_W'(count);
    position.distance.restart_b = distance_i.restart_b - CS_CHIP_W'(count);
    position.reg_a              = stream_a[count];
    position.reg_b              = stream_b[count];
    if (reached(distance_i.restart_a, count)) begin
      position.reg_a              = head_a[count-CS_ADVANCE_W'(distance_i.restart_a)];
      position.distance.restart_a = distance_i.wrap - CS_CHIP_W'(count);
    end
    if (reached(distance_i.restart_b, count)) begin
      position.reg_b              = head_b[count-CS_ADVANCE_W'(distance_i.restart_b)];
      position.distance.restart_b = distance_i.wrap - CS_CHIP_W'(count);
    end
    if (reached(distance_i.wrap, count)) begin
      position.chip               = CS_CHIP_W'(beyond);
      position.sec_index          = sec_index_next;
      position.distance.wrap      = cfg_i.period - CS_CHIP_W'(beyond);
      position.distance.restart_a = ((cfg_i.restart_a != '0) ? cfg_i.restart_a :
          cfg_i.period) - CS_CHIP_W'(beyond);
      position.distance.restart_b = ((cfg_i.restart_b != '0) ? cfg_i.restart_b :
          cfg_i.period) - CS_CHIP_W'(beyond);
    end
    return position;
  endfunction

  assign step_o  = state_after(steps_i);
  assign block_o = state_after(CS_ADVANCE_W'(CS_BLOCK));

  // ---------------------------------------------------------------------------
  // Chips and flags of the block
  // ---------------------------------------------------------------------------
  logic sec_chip;
  logic sec_chip_next;

  assign sec_chip      = cfg_i.sec_bits[sec_index_i];
  assign sec_chip_next = cfg_i.sec_bits[sec_index_next];

  always_comb begin
    for (int k = 0; k < CS_BLOCK; k++) begin
      logic wrapped;
      logic bit_a;
      logic bit_b;
      wrapped = reached(distance_i.wrap, CS_ADVANCE_W'(k));
      bit_a   = stream_a[k][0];
      bit_b   = stream_b[k][0];
      for (int j = 1; j <= k; j++) begin
        if (distance_i.restart_a == CS_CHIP_W'(j)) begin
          bit_a = head_a[k-j][0];
        end
        if (distance_i.restart_b == CS_CHIP_W'(j)) begin
          bit_b = head_b[k-j][0];
        end
      end
      primary_o[k]         = bit_a ^ bit_b;
      secondary_o[k]       = wrapped ? sec_chip_next : sec_chip;
      primary_start_o[k]   = (k == 0) ? (chip_i == '0) : (distance_i.wrap == CS_CHIP_W'(k));
      secondary_start_o[k] = primary_start_o[k] &&
          ((wrapped ? sec_index_next : sec_index_i) == '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_STATIC_ASSERT(BlockMatchesAdvance, CS_BLOCK == CS_MAX_ADVANCE)
  `SN_STATIC_ASSERT(AdvanceFits, (1 << CS_ADVANCE_W) > CS_MAX_ADVANCE)

endmodule
