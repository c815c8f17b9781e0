// =============================================================================
// sn_lane_replica.sv : carrier wipe-off and per-sample tap replicas
// =============================================================================
`include "sn_assert.svh"

module sn_lane_replica
  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_cs_pkg::*;
  import sn_lane_pkg::*;
(
    input  logic                                                           clk_i,
    input  logic                                                           rst_ni,
    input  sn_lane_blk_c_t                                                 blk_c_i,
    input  logic           [      GENS-1:0]                                enabled_i,
    input  sn_cs_window_t  [      GENS-1:0]                                window_i,
    output sn_lane_flags_t                                                 flags_o,
    output logic           [LANE_BLOCK-1:0]                                integ_o,
    output logic           [LANE_BLOCK-1:0][    WIPE_W-1:0]                wipe_i_o,
    output logic           [LANE_BLOCK-1:0][    WIPE_W-1:0]                wipe_q_o,
    output sn_lane_rep_t   [  NUM_TAPS-1:0][LANE_BLOCK-1:0]                replica_i_o,
    output sn_lane_rep_t   [  NUM_TAPS-1:0][LANE_BLOCK-1:0]                replica_q_o,
    output sn_lane_weight_t[  NUM_TAPS-1:0]                                weight_o
);

  typedef struct packed {
    sn_lane_flags_t                             flags;
    logic [LANE_BLOCK-1:0]                      integ;
    logic [LANE_BLOCK-1:0]                      noise_sign;
    logic [LANE_BLOCK-1:0][WIPE_W-1:0]          wipe_i;
    logic [LANE_BLOCK-1:0][WIPE_W-1:0]          wipe_q;
    logic [PILOT_TAPS-1:0][LANE_BLOCK-1:0][3:0] tap_chip;
    logic [PILOT_TAPS-1:0][LANE_BLOCK-1:0]      half;
    logic [PILOT_TAPS-1:0][LANE_BLOCK-1:0][3:0] twelfth;
    logic                                       parity;
    sn_lane_mod_e                               pilot_mod;
    sn_lane_mod_e                               data_mod;
    logic [1:0]                                 pilot_gen;
    logic [1:0]                                 data_gen;
  } blk_d_t;

  // ---------------------------------------------------------------------------
  // Sub-chip indexes and wipe-off
  // ---------------------------------------------------------------------------
  blk_d_t blk_d_d;
  blk_d_t blk_d_q;

  always_comb begin
    blk_d_d            = '0;
    blk_d_d.flags      = blk_c_i.flags;
    blk_d_d.integ      = blk_c_i.integ;
    blk_d_d.noise_sign = blk_c_i.noise_sign;
    blk_d_d.tap_chip   = blk_c_i.tap_chip;
    blk_d_d.half       = blk_c_i.tap_half;
    blk_d_d.twelfth    = blk_c_i.tap_twelfth;
    blk_d_d.parity     = blk_c_i.parity;
    blk_d_d.pilot_mod  = blk_c_i.pilot_mod;
    blk_d_d.data_mod   = blk_c_i.data_mod;
    blk_d_d.pilot_gen  = blk_c_i.pilot_gen;
    blk_d_d.data_gen   = blk_c_i.data_gen;

    for (int unsigned k = 0; k < LANE_BLOCK; k++) begin
      logic signed [WIPE_W-1:0] value_i;
      logic signed [WIPE_W-1:0] value_q;
      logic signed [WIPE_W-1:0] cos_k;
      logic signed [WIPE_W-1:0] sin_k;
      value_i = WIPE_W'(sample_value(blk_c_i.samples[k][3], blk_c_i.samples[k][2]));
      value_q = WIPE_W'(sample_value(blk_c_i.samples[k][1], blk_c_i.samples[k][0]));
      cos_k = WIPE_W'(signed'(blk_c_i.cos[k]));
      sin_k = WIPE_W'(signed'(blk_c_i.sin[k]));
      blk_d_d.wipe_i[k] = value_i * cos_k + value_q * sin_k;
      blk_d_d.wipe_q[k] = value_q * cos_k - value_i * sin_k;
    end
  end

  // One more stage to meet the window of the block's own code position
  blk_d_t blk_w_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blk_d_q <= '0;
      blk_w_q <= '0;
    end else begin
      blk_d_q <= blk_d_d;
      blk_w_q <= blk_d_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Chip values from the code windows
  // ---------------------------------------------------------------------------
  function automatic logic signed [1:0] chip_value(input logic [WINDOW-1:0] chip,
                                                   input logic [WINDOW-1:0] zero,
                                                   input logic enabled, input logic [3:0] index);
    if (!enabled || zero[index]) begin
      return 2'sd0;
    end
    return chip[index] ? -2'sd1 : 2'sd1;
  endfunction

  // Period starts are counted by the lane itself
  logic unused_window;

  always_comb begin
    unused_window = 1'b0;
    for (int unsigned g = 0; g < GENS; g++) begin
      unused_window = unused_window ^ (^window_i[g].primary_start) ^ (^window_i[g].secondary_start);
    end
  end

  function automatic logic signed [REPLICA_W-1:0] widen(input logic [1:0] value);
    return REPLICA_W'(signed'(value));
  endfunction

  // One tap's replica, I in the upper half and Q in the lower
  function automatic logic [2*REPLICA_W-1:0] replica_of(
      input sn_lane_mod_e mod, input logic pilot, input logic [1:0] first,
      input logic [1:0] second, input logic half, input logic [2:0] twelfth, input logic parity);
    logic signed [REPLICA_W-1:0] rep_i;
    logic signed [REPLICA_W-1:0] rep_q;
    logic signed [REPLICA_W-1:0] c;
    logic signed [REPLICA_W-1:0] boc1;
    logic signed [REPLICA_W-1:0] boc6;
    logic signed [REPLICA_W-1:0] side_cos;
    logic signed [REPLICA_W-1:0] side_sin;
    logic [2:0] segment;

    c        = widen(first);
    boc1     = half ? -REPLICA_W'(signed'(CBOC_ALPHA)) : REPLICA_W'(signed'(CBOC_ALPHA));
    boc6     = twelfth[0] ? -REPLICA_W'(signed'(CBOC_BETA)) : REPLICA_W'(signed'(CBOC_BETA));
    segment  = twelfth + {parity, 2'b00};
    side_cos = REPLICA_W'(sideband_cos(segment));
    side_sin = REPLICA_W'(sideband_sin(segment));
    rep_q    = '0;
    case (mod)
      MOD_BOC11:      rep_i = half ? -c : c;
      MOD_CBOC_DATA:  rep_i = (c == 0) ? '0 : ((c > 0) ? boc1 + boc6 : -(boc1 + boc6));
      MOD_CBOC_PILOT: rep_i = (c == 0) ? '0 : ((c > 0) ? boc1 - boc6 : -(boc1 - boc6));
      MOD_ALTBOC: begin
        if (pilot) begin
          rep_i = (widen(first) - widen(second)) * side_sin;
          rep_q = (widen(first) + widen(second)) * side_cos;
        end else begin
          rep_i = (widen(first) + widen(second)) * side_cos;
          rep_q = (widen(second) - widen(first)) * side_sin;
        end
      end
      default:        rep_i = c;
    endcase
    return {rep_i, rep_q};
  endfunction

  // Sign, class and doubling of a replica value. Every modulation uses at most
  // the two magnitudes of its weights and their doubles, so the encoding does not
  // depend on the modulation.
  function automatic sn_lane_rep_t encode(input logic signed [REPLICA_W-1:0] value);
    sn_lane_rep_t         rep;
    logic [REPLICA_W-1:0] magnitude;
    rep.negative = value[REPLICA_W-1];
    magnitude    = rep.negative ? -value : value;
    rep.active   = 1'b1;
    rep.low      = 1'b0;
    rep.twice    = 1'b0;
    case (magnitude)
      REPLICA_W'(1), REPLICA_W'(CBOC_ALPHA + CBOC_BETA), REPLICA_W'(SIDEBAND_HIGH): rep.low = 1'b0;
      REPLICA_W'(2 * SIDEBAND_HIGH): rep.twice = 1'b1;
      REPLICA_W'(CBOC_ALPHA - CBOC_BETA), REPLICA_W'(SIDEBAND_LOW): rep.low = 1'b1;
      REPLICA_W'(2 * SIDEBAND_LOW): begin
        rep.low   = 1'b1;
        rep.twice = 1'b1;
      end
      default: begin
        rep.active   = 1'b0;
        rep.negative = 1'b0;
      end
    endcase
    return rep;
  endfunction

  // ---------------------------------------------------------------------------
  // Replicas of the seven taps
  // ---------------------------------------------------------------------------
  logic            [  NUM_TAPS-1:0][LANE_BLOCK-1:0][REPLICA_W-1:0] replica_i_d;
  logic            [  NUM_TAPS-1:0][LANE_BLOCK-1:0][REPLICA_W-1:0] replica_q_d;
  sn_lane_rep_t    [  NUM_TAPS-1:0][LANE_BLOCK-1:0]                replica_i_q;
  sn_lane_rep_t    [  NUM_TAPS-1:0][LANE_BLOCK-1:0]                replica_q_q;
  sn_lane_weight_t [  NUM_TAPS-1:0]                                weight_q;
  sn_lane_flags_t                                                  flags_q;
  logic            [LANE_BLOCK-1:0]                                integ_q;
  logic            [LANE_BLOCK-1:0][   WIPE_W-1:0]                 wipe_i_q;
  logic            [LANE_BLOCK-1:0][   WIPE_W-1:0]                 wipe_q_q;

  always_comb begin
    for (int unsigned k = 0; k < LANE_BLOCK; k++) begin
      for (int unsigned t = 0; t < PILOT_TAPS; t++) begin
        logic [GENS-1:0][1:0] chips;
        logic [     3:0]      index;
        logic                 parity;
        index  = blk_w_q.tap_chip[t][k];
        parity = blk_w_q.parity ^ index[0];
        for (int unsigned g = 0; g < GENS; g++) begin
          chips[g] = chip_value(window_i[g].chip, window_i[g].zero, enabled_i[g], index);
        end
        {replica_i_d[t][k], replica_q_d[t][k]} = replica_of(
          blk_w_q.pilot_mod,
          1'b1,
          (blk_w_q.pilot_mod == MOD_ALTBOC) ? chips[1] : chips[blk_w_q.pilot_gen],
          chips[3],
          blk_w_q.half[t][k],
          blk_w_q.twelfth[t][k][2:0],
          parity
        );
        if (t == TAP_P) begin
          {replica_i_d[TAP_D][k], replica_q_d[TAP_D][k]} = replica_of(
            blk_w_q.data_mod,
            1'b0,
            (blk_w_q.data_mod == MOD_ALTBOC) ? chips[0] : chips[blk_w_q.data_gen],
            chips[2],
            blk_w_q.half[t][k],
            blk_w_q.twelfth[t][k][2:0],
            parity
          );
        end
      end
      replica_i_d[TAP_N][k] = blk_w_q.noise_sign[k] ? -replica_i_d[TAP_P][k] :
          replica_i_d[TAP_P][k];
      replica_q_d[TAP_N][k] = blk_w_q.noise_sign[k] ? -replica_q_d[TAP_P][k] :
          replica_q_d[TAP_P][k];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_q     <= '0;
      integ_q     <= '0;
      wipe_i_q    <= '0;
      wipe_q_q    <= '0;
      replica_i_q <= '0;
      replica_q_q <= '0;
      weight_q    <= '0;
    end else begin
      flags_q     <= blk_w_q.flags;
      integ_q     <= blk_w_q.integ;
      wipe_i_q    <= blk_w_q.wipe_i;
      wipe_q_q    <= blk_w_q.wipe_q;
      for (int unsigned t = 0; t < NUM_TAPS; t++) begin
        weight_q[t] <= weight_of((t == TAP_D) ? blk_w_q.data_mod : blk_w_q.pilot_mod);
        for (int unsigned k = 0; k < LANE_BLOCK; k++) begin
          replica_i_q[t][k] <= encode(replica_i_d[t][k]);
          replica_q_q[t][k] <= encode(replica_q_d[t][k]);
        end
      end
    end
  end

  assign flags_o     = flags_q;
  assign integ_o     = integ_q;
  assign wipe_i_o    = wipe_i_q;
  assign wipe_q_o    = wipe_q_q;
  assign replica_i_o = replica_i_q;
  assign replica_q_o = replica_q_q;
  assign weight_o    = weight_q;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `SN_ASSERT(a_twelfth_range, blk_w_q.flags.valid |-> blk_w_q.twelfth[TAP_P][0] < 4'd12)
  `SN_ASSERT_KNOWN(a_flags_known, flags_q)

endmodule
