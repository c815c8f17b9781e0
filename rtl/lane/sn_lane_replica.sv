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
    output sn_lane_weight_e[  NUM_TAPS-1:0]                                weight_o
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
  // A chip is zero, +1 or -1, kept as a nonzero flag and a sign
  typedef struct packed {
    logic nonzero;
    logic negative;
  } chip_t;

  // Windows of the block, a chip window and a nonzero window each
  typedef struct packed {
    logic [WINDOW-1:0] chip;
    logic [WINDOW-1:0] nonzero;
  } lane_window_t;

  // Period starts are counted by the lane itself
  logic unused_window;

  always_comb begin
    unused_window = 1'b0;
    for (int unsigned g = 0; g < GENS; g++) begin
      unused_window = unused_window ^ (^window_i[g].primary_start) ^ (^window_i[g].secondary_start);
    end
  end

  function automatic lane_window_t window_of(input logic [WINDOW-1:0] chip,
                                             input logic [WINDOW-1:0] zero, input logic enabled);
    lane_window_t result;
    result.chip    = chip;
    result.nonzero = enabled ? ~zero : '0;
    return result;
  endfunction

  function automatic chip_t chip_at(input lane_window_t window, input logic [3:0] index);
    chip_t chip;
    chip.nonzero  = window.nonzero[index];
    chip.negative = window.chip[index];
    return chip;
  endfunction

  // Sum or difference of two chips, zero or one or two in magnitude
  function automatic sn_lane_rep_t combine(input chip_t first, input chip_t second,
                                           input logic subtract);
    sn_lane_rep_t rep;
    logic         second_negative;
    second_negative = second.negative ^ subtract;
    rep             = '0;
    if (first.nonzero && second.nonzero) begin
      rep.active   = (first.negative == second_negative);
      rep.negative = rep.active && first.negative;
      rep.twice    = rep.active;
    end else if (first.nonzero) begin
      rep.active   = 1'b1;
      rep.negative = first.negative;
    end else if (second.nonzero) begin
      rep.active   = 1'b1;
      rep.negative = second_negative;
    end
    return rep;
  endfunction

  // AltBOC subcarrier cosine by segment (12, 5, -5, -12, -12, -5, 5, 12), whose
  // sine is the cosine two segments earlier
  function automatic sn_lane_rep_t sideband(input sn_lane_rep_t value, input logic [2:0] segment);
    sn_lane_rep_t rep;
    rep          = value;
    rep.low      = value.active && (segment[1] != segment[0]);
    rep.negative = value.active && (value.negative ^ (segment[2] != segment[1]));
    return rep;
  endfunction

  // One tap's replica as sign, class and doubling, I first. CBOC and AltBOC
  // values are 25 or 13 and 12 or 5 times the chip term, which follows from the
  // subcarrier signs without arithmetic.
  function automatic logic [1:0][$bits(sn_lane_rep_t)-1:0] replica_of(
      input sn_lane_mod_e mod, input logic pilot, input chip_t first, input chip_t second,
      input logic half, input logic [2:0] twelfth, input logic parity);
    sn_lane_rep_t rep_i;
    sn_lane_rep_t rep_q;
    logic [2:0]   segment;

    segment       = twelfth + {parity, 2'b00};
    rep_i         = '0;
    rep_q         = '0;
    rep_i.active  = first.nonzero;
    case (mod)
      MOD_BOC11: begin
        rep_i.negative = first.nonzero && (first.negative ^ half);
      end
      MOD_CBOC_DATA: begin
        rep_i.negative = first.nonzero && (first.negative ^ half);
        rep_i.low      = first.nonzero && (half != twelfth[0]);
      end
      MOD_CBOC_PILOT: begin
        rep_i.negative = first.nonzero && (first.negative ^ half);
        rep_i.low      = first.nonzero && (half == twelfth[0]);
      end
      MOD_ALTBOC: begin
        // Pilot (p - q) sin, (p + q) cos and data (a + b) cos, (b - a) sin
        if (pilot) begin
          rep_i = sideband(combine(first, second, 1'b1), segment - 3'd2);
          rep_q = sideband(combine(first, second, 1'b0), segment);
        end else begin
          rep_i = sideband(combine(first, second, 1'b0), segment);
          rep_q = sideband(combine(second, first, 1'b1), segment - 3'd2);
        end
      end
      default: begin
        rep_i.negative = first.nonzero && first.negative;
      end
    endcase
    return {rep_i, rep_q};
  endfunction

  // ---------------------------------------------------------------------------
  // Replicas of the seven taps
  // ---------------------------------------------------------------------------
  lane_window_t                                                    pilot_first;
  lane_window_t                                                    pilot_second;
  lane_window_t                                                    data_first;
  lane_window_t                                                    data_second;
  sn_lane_rep_t    [  NUM_TAPS-1:0][LANE_BLOCK-1:0]                replica_i_d;
  sn_lane_rep_t    [  NUM_TAPS-1:0][LANE_BLOCK-1:0]                replica_q_d;
  sn_lane_rep_t    [  NUM_TAPS-1:0][LANE_BLOCK-1:0]                replica_i_q;
  sn_lane_rep_t    [  NUM_TAPS-1:0][LANE_BLOCK-1:0]                replica_q_q;
  sn_lane_weight_e [  NUM_TAPS-1:0]                                weight_q;
  sn_lane_flags_t                                                  flags_q;
  logic            [LANE_BLOCK-1:0]                                integ_q;
  logic            [LANE_BLOCK-1:0][   WIPE_W-1:0]                 wipe_i_q;
  logic            [LANE_BLOCK-1:0][   WIPE_W-1:0]                 wipe_q_q;

  // AltBOC takes generators 1 and 3 for the pilot and 0 and 2 for the data
  always_comb begin
    logic [1:0] pilot_gen;
    logic [1:0] data_gen;
    pilot_gen    = (blk_w_q.pilot_mod == MOD_ALTBOC) ? 2'd1 : blk_w_q.pilot_gen;
    data_gen     = (blk_w_q.data_mod == MOD_ALTBOC) ? 2'd0 : blk_w_q.data_gen;
    pilot_first  = window_of(window_i[pilot_gen].chip, window_i[pilot_gen].zero,
                             enabled_i[pilot_gen]);
    data_first   = window_of(window_i[data_gen].chip, window_i[data_gen].zero, enabled_i[data_gen]);
    pilot_second = window_of(window_i[3].chip, window_i[3].zero, enabled_i[3]);
    data_second  = window_of(window_i[2].chip, window_i[2].zero, enabled_i[2]);
  end

  always_comb begin
    for (int unsigned k = 0; k < LANE_BLOCK; k++) begin
      for (int unsigned t = 0; t < PILOT_TAPS; t++) begin
        logic [3:0] index;
        logic       parity;
        index  = blk_w_q.tap_chip[t][k];
        parity = blk_w_q.parity ^ index[0];
        {replica_i_d[t][k], replica_q_d[t][k]} = replica_of(
          blk_w_q.pilot_mod,
          1'b1,
          chip_at(pilot_first, index),
          chip_at(pilot_second, index),
          blk_w_q.half[t][k],
          blk_w_q.twelfth[t][k][2:0],
          parity
        );
        if (t == TAP_P) begin
          {replica_i_d[TAP_D][k], replica_q_d[TAP_D][k]} = replica_of(
            blk_w_q.data_mod,
            1'b0,
            chip_at(data_first, index),
            chip_at(data_second, index),
            blk_w_q.half[t][k],
            blk_w_q.twelfth[t][k][2:0],
            parity
          );
        end
      end
      replica_i_d[TAP_N][k] = replica_i_d[TAP_P][k];
      replica_q_d[TAP_N][k] = replica_q_d[TAP_P][k];
      replica_i_d[TAP_N][k].negative = replica_i_d[TAP_P][k].negative ^
          (blk_w_q.noise_sign[k] && replica_i_d[TAP_P][k].active);
      replica_q_d[TAP_N][k].negative = replica_q_d[TAP_P][k].negative ^
          (blk_w_q.noise_sign[k] && replica_q_d[TAP_P][k].active);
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
        replica_i_q[t] <= replica_i_d[t];
        replica_q_q[t] <= replica_q_d[t];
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
