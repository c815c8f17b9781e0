// =============================================================================
// sn_cs_block.sv : eight-chip step network of one generator
// =============================================================================
`include "sn_assert.svh"

module sn_cs_block
  import sn_cs_pkg::*;
(
    input  sn_cs_gen_cfg_t                                 cfg_i,
    input  logic            [CS_CHIP_W-1:0]                chip_i,
    input  sn_cs_distance_t                                distance_i,
    input  logic            [ CS_SEC_W-1:0]                sec_index_i,
    input  logic            [CS_LFSR_W-1:0]                reg_a_i,
    input  logic            [CS_LFSR_W-1:0]                reg_b_i,
    output logic            [ CS_BLOCK-1:0]                primary_o,
    output logic            [ CS_BLOCK-1:0]                secondary_o,
    output logic            [ CS_BLOCK-1:0]                primary_start_o,
    output logic            [ CS_BLOCK-1:0]                secondary_start_o,
    output logic            [   CS_BLOCK:0][CS_CHIP_W-1:0] chip_o,
    output sn_cs_distance_t [   CS_BLOCK:0]                distance_o,
    output logic            [   CS_BLOCK:0][ CS_SEC_W-1:0] sec_index_o,
    output logic            [   CS_BLOCK:0][CS_LFSR_W-1:0] reg_a_o,
    output logic            [   CS_BLOCK:0][CS_LFSR_W-1:0] reg_b_o
);

  // Mode and memory base do not affect the step network
  sn_cs_gen_cfg_t unused_cfg;

  assign unused_cfg = cfg_i;

  // ---------------------------------------------------------------------------
  // Wrap and restarts within the block
  // ---------------------------------------------------------------------------
  logic [  CS_BLOCK:1] wrap_at;
  logic [  CS_BLOCK:1] restart_a_at;
  logic [  CS_BLOCK:1] restart_b_at;
  logic [CS_SEC_W-1:0] sec_index_next;

  for (genvar k = 1; k <= CS_BLOCK; k++) begin : g_offset
    assign wrap_at[k]      = (distance_i.wrap == CS_CHIP_W'(k));
    assign restart_a_at[k] = (distance_i.restart_a == CS_CHIP_W'(k));
    assign restart_b_at[k] = (distance_i.restart_b == CS_CHIP_W'(k));
  end

  // Distances after a wrap count from the configuration, which is static
  // while the channel runs
  logic [CS_BLOCK-1:0][CS_CHIP_W-1:0] period_less;
  logic [CS_BLOCK-1:0][CS_CHIP_W-1:0] restart_a_less;
  logic [CS_BLOCK-1:0][CS_CHIP_W-1:0] restart_b_less;

  for (genvar m = 0; m < CS_BLOCK; m++) begin : g_less
    assign period_less[m] = cfg_i.period - CS_CHIP_W'(m);
    assign restart_a_less[m] = (cfg_i.restart_a != '0) ? cfg_i.restart_a - CS_CHIP_W'(m) :
        period_less[m];
    assign restart_b_less[m] = (cfg_i.restart_b != '0) ? cfg_i.restart_b - CS_CHIP_W'(m) :
        period_less[m];
  end

  assign sec_index_next = ((32'(sec_index_i) + 1) >= 32'(cfg_i.sec_length)) ? '0 :
      sec_index_i + CS_SEC_W'(1);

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
  // State after n steps
  // ---------------------------------------------------------------------------
  // At most one restart of each register and one wrap fall in any 16 chips,
  // so the offset vectors are one-hot or empty and need no priority.
  always_comb begin
    for (int n = 0; n <= CS_BLOCK; n++) begin
      reg_a_o[n] = stream_a[n];
      reg_b_o[n] = stream_b[n];
      chip_o[n] = chip_i + CS_CHIP_W'(n);
      sec_index_o[n] = sec_index_i;
      distance_o[n] = '{
          wrap: distance_i.wrap - CS_CHIP_W'(n),
          restart_a: distance_i.restart_a - CS_CHIP_W'(n),
          restart_b: distance_i.restart_b - CS_CHIP_W'(n)
      };
      for (int j = 1; j <= n; j++) begin
        if (restart_a_at[j]) begin
          reg_a_o[n]              = head_a[n-j];
          distance_o[n].restart_a = distance_i.wrap - CS_CHIP_W'(n);
        end
        if (restart_b_at[j]) begin
          reg_b_o[n]              = head_b[n-j];
          distance_o[n].restart_b = distance_i.wrap - CS_CHIP_W'(n);
        end
        if (wrap_at[j]) begin
          chip_o[n]               = CS_CHIP_W'(n - j);
          sec_index_o[n]          = sec_index_next;
          distance_o[n].wrap      = period_less[n-j];
          distance_o[n].restart_a = restart_a_less[n-j];
          distance_o[n].restart_b = restart_b_less[n-j];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Chips and flags of the block
  // ---------------------------------------------------------------------------
  logic sec_chip;
  logic sec_chip_next;

  assign sec_chip      = cfg_i.sec_bits[sec_index_i];
  assign sec_chip_next = cfg_i.sec_bits[sec_index_next];

  always_comb begin
    logic wrapped;
    wrapped = 1'b0;
    for (int k = 0; k < CS_BLOCK; k++) begin
      if ((k > 0) && wrap_at[k]) begin
        wrapped = 1'b1;
      end
      primary_o[k]         = reg_a_o[k][0] ^ reg_b_o[k][0];
      secondary_o[k]       = wrapped ? sec_chip_next : sec_chip;
      primary_start_o[k]   = (k == 0) ? (chip_i == '0) : wrap_at[k];
      secondary_start_o[k] = primary_start_o[k] && (sec_index_o[k] == '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_STATIC_ASSERT(BlockMatchesAdvance, CS_BLOCK == CS_MAX_ADVANCE)
  `SN_STATIC_ASSERT(AdvanceFits, (1 << CS_ADVANCE_W) > CS_MAX_ADVANCE)

endmodule
