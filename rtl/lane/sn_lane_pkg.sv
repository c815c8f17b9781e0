// =============================================================================
// sn_lane_pkg.sv : correlator lane types, tables and context layout
// =============================================================================
package sn_lane_pkg;

  import sn_build_pkg::*;
  import sn_pkg::*;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int unsigned GENS = 4;
  localparam int unsigned WINDOW = 16;
  localparam int unsigned PILOT_TAPS = 5;
  localparam int unsigned PHASES = LANE_BLOCK + 1;
  localparam int unsigned LOAD_COPIES = 2;
  // Issue groups of the phase stage, one per phase and two for the rest
  localparam int unsigned ISSUE_GROUPS = PHASES + 2;
  localparam int unsigned CODE_X_W = 38;
  localparam int unsigned CARR_W = 64;
  localparam int unsigned CARR_STEP_W = 37;
  localparam int unsigned NOISE_W = 20;
  localparam int unsigned SEC_W = 7;
  // Secondary edge count of a context whose secondary codes are held
  localparam logic [SEC_W-1:0] SEC_HELD = 7'h7f;
  localparam int unsigned PERIODS_W = 12;
  localparam int unsigned ADVANCE_W = 4;
  localparam int unsigned MAX_ADVANCE = 8;
  localparam int unsigned TAG_W = 2;
  localparam int unsigned WIPE_W = 6;
  localparam int unsigned CLASS_W = WIPE_W + 5;
  localparam int unsigned SUM16_W = CLASS_W + 4;
  localparam int unsigned COUNT_W = 5;
  localparam int unsigned JUMP_LIMIT = 128;
  localparam int unsigned LANE_BEATS = 3;
  localparam int unsigned LANE_STATE_W = LANE_BEATS * CTX_BEAT_W;

  // Tap order in the dump
  localparam int unsigned TAP_VE = 0;
  localparam int unsigned TAP_E = 1;
  localparam int unsigned TAP_P = 2;
  localparam int unsigned TAP_L = 3;
  localparam int unsigned TAP_VL = 4;
  localparam int unsigned TAP_D = 5;
  localparam int unsigned TAP_N = 6;

  // CBOC weights, 19 : 6 for sqrt(10/11) : sqrt(1/11)
  localparam int CBOC_ALPHA = 19;
  localparam int CBOC_BETA = 6;

  // AltBOC sideband levels
  localparam int SIDEBAND_HIGH = 12;
  localparam int SIDEBAND_LOW = 5;

  // ---------------------------------------------------------------------------
  // Enumerations
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    MOD_BPSK       = 3'd0,
    MOD_BOC11      = 3'd1,
    MOD_CBOC_DATA  = 3'd2,
    MOD_CBOC_PILOT = 3'd3,
    MOD_ALTBOC     = 3'd4
  } sn_lane_mod_e;

  // Replica value of one sample and tap as a sign, a weight class and a
  // doubling. The class weights are constants of the tap's modulation, so they
  // are applied once per block after the sum over the samples.
  typedef struct packed {
    logic active;
    logic negative;
    logic low;
    logic twice;
  } sn_lane_rep_t;

  // Weights of the two classes, 1 and 0, 25 and 13, or 12 and 5
  typedef enum logic [1:0] {
    WEIGHT_UNIT   = 2'd0,
    WEIGHT_CBOC   = 2'd1,
    WEIGHT_ALTBOC = 2'd2
  } sn_lane_weight_e;

  typedef enum logic [1:0] {
    KIND_RUN  = 2'd0,
    KIND_STOP = 2'd1,
    KIND_SLEW = 2'd2
  } sn_lane_kind_e;

  // ---------------------------------------------------------------------------
  // Decoded channel configuration
  // ---------------------------------------------------------------------------
  typedef struct packed {
    sn_lane_mod_e           pilot_mod;
    sn_lane_mod_e           data_mod;
    logic [1:0]             pilot_gen;
    logic [1:0]             data_gen;
    logic                   sec_align;
    logic [15:0]            early;
    logic [15:0]            very;
    logic [15:0]            lead;
    logic [PERIODS_W-1:0]   dump_periods;
    logic [CODE_CHIP_W-1:0] period;
    logic [SEC_W-1:0]       sec_length;
  } sn_lane_cfg_t;

  // ---------------------------------------------------------------------------
  // Measurement capture as kept in the context
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                   valid;
    logic [15:0]            seq;
    logic [PERIODS_W-1:0]   periods;
    logic [CODE_CHIP_W-1:0] chip;
    logic [CODE_FRAC_W-1:0] code_frac;
    logic [CARR_W-1:0]      carr;
  } sn_lane_meas_t;

  // ---------------------------------------------------------------------------
  // Lane context, beats 0 to 2 (768 bits)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                             prepared;
    logic signed [JUMP_W-1:0]         jump;
    sn_loop_mode_e                    mode;
    logic [NOISE_W-1:0]               noise;
    logic [SEC_W-1:0]                 sec_index;
    logic [PERIODS_W-1:0]             dump_count;
    logic [EPOCH_W-1:0]               periods;
    logic [CODE_CHIP_W-1:0]           chip;
    logic [CODE_FRAC_W-1:0]           code_frac;
    logic [30:0]                      code_rate;
    logic [31:0]                      carr_rate;
    logic [CARR_W-1:0]                carr_phase;
    sn_lane_meas_t                    meas;
    logic                             deadline_miss;
    logic                             saturated;
    logic [SCOUNT_W-1:0]              sample_count;
    logic [NUM_TAPS-1:0][2*ACC_W-1:0] acc;
  } sn_lane_ctx_t;

  // ---------------------------------------------------------------------------
  // Prepared job, handed from the restore side to the correlator
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [TAG_W-1:0]     tag;
    sn_lane_kind_e        kind;
    logic [CHAN_W-1:0]    chan;
    logic [GEN_W-1:0]     gen;
    sn_part_e             part;
    logic [BAND_W-1:0]    band;
    logic [SIDX_W-1:0]    start;
    logic [SIDX_W-1:0]    next_start;
    logic [TICK_W-1:0]    deadline;
    logic                 epoch_start;
    logic                 epoch_begin;
    logic [EPOCH_W-1:0]   epoch;
    sn_lane_cfg_t         cfg;
    logic [CODE_X_W-1:0]  code_x;
    logic [CODE_X_W-1:0]  hold;
    logic [ADVANCE_W-1:0] pre_advance;
    sn_lane_ctx_t         ctx;
  } sn_lane_job_t;

  // ---------------------------------------------------------------------------
  // Ring word as buffered for the correlator
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [TAG_W-1:0]        tag;
    logic                    faulty;
    logic [RING_WIDX_W-1:0]  word;
    logic [RING_BLANK_W-1:0] blank;
    logic [RING_WORD_W-1:0]  data;
  } sn_lane_word_t;

  // ---------------------------------------------------------------------------
  // Block after phase generation
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                             valid;
    logic [TAG_W-1:0]                 tag;
    logic                             slot;
    logic                             first;
    logic                             phantom;
    logic                             faulty;
    logic                             last_limit;
    logic [SIDX_W-1:0]                block_start;
    logic [3:0]                       offset;
    logic [4:0]                       limit_end;
    logic [LANE_BLOCK-1:0][3:0]       samples;
    logic [LANE_BLOCK/4-1:0]          blank;
    logic [LANE_BLOCK-1:0]            in_job;
    logic [LANE_BLOCK-1:0]            held;
    logic [PHASES-1:0][CODE_X_W-1:0]  prompt;
    logic [5:0]                       prompt_prev_chip;
    logic [LANE_BLOCK-1:0][31:0]      carr_low;
    logic [ADVANCE_W-1:0]             advance;
    logic [PHASES-1:0][ADVANCE_W-1:0] end_advance;
    logic [CARR_W-1:0]                carr_base;
    logic [CODE_X_W-1:0]              epoch_phase;
    logic [CODE_CHIP_W-1:0]           chip;
    logic                             target_low_ok;
    logic [5:0]                       target_low;
    logic                             target_high_ok;
    logic [5:0]                       target_high;
  } sn_lane_blk_a_t;

  // ---------------------------------------------------------------------------
  // Block flags that travel to the accumulators
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic valid;
    logic slot;
    logic first;
    logic last;
    logic dump;
  } sn_lane_flags_t;

  // ---------------------------------------------------------------------------
  // Block after masks, noise signs and tap phases
  // ---------------------------------------------------------------------------
  typedef struct packed {
    sn_lane_flags_t                             flags;
    logic [LANE_BLOCK-1:0]                      integ;
    logic [LANE_BLOCK-1:0]                      noise_sign;
    logic [LANE_BLOCK-1:0][3:0]                 samples;
    logic [LANE_BLOCK-1:0][3:0]                 cos;
    logic [LANE_BLOCK-1:0][3:0]                 sin;
    logic [PILOT_TAPS-1:0][LANE_BLOCK-1:0][3:0] tap_chip;
    logic [PILOT_TAPS-1:0][LANE_BLOCK-1:0]      tap_half;
    logic [PILOT_TAPS-1:0][LANE_BLOCK-1:0][3:0] tap_twelfth;
    logic                                       parity;
    sn_lane_mod_e                               pilot_mod;
    sn_lane_mod_e                               data_mod;
    logic [1:0]                                 pilot_gen;
    logic [1:0]                                 data_gen;
  } sn_lane_blk_c_t;

  // ---------------------------------------------------------------------------
  // Capture and job end operands, registered after the mask stage
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                   hit;
    logic [15:0]            seq;
    logic [PERIODS_W-1:0]   periods;
    logic [CODE_X_W-1:0]    phase;
    logic [CARR_STEP_W-1:0] meas_step;
    logic                   ended;
    logic                   dump;
    logic                   need_dump;
    logic                   faulty;
    logic                   phantom_end;
    logic                   deadline_miss;
    logic [PERIODS_W-1:0]   epoch_count;
    logic [4:0]             end_pos;
    logic [CODE_X_W-1:0]    end_prompt;
    logic [ADVANCE_W-1:0]   end_advance;
    logic [CARR_STEP_W-1:0] end_step;
    logic [CODE_CHIP_W-1:0] chip;
    logic [CARR_W-1:0]      carr_base;
    logic [SIDX_W-1:0]      block_start;
  } sn_lane_capture_t;

  // ---------------------------------------------------------------------------
  // Job end as seen at the mask stage
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    sn_lane_kind_e      kind;
    logic [CHAN_W-1:0]  chan;
    logic [GEN_W-1:0]   gen;
    sn_part_e           part;
    logic [EPOCH_W-1:0] epoch;
    logic               dump;
    logic               overrun;
    logic               stopped;
    logic               next_epoch_start;
    logic [EPOCH_W-1:0] next_epoch;
    logic [SIDX_W-1:0]  next_start;
    logic [SIDX_W-1:0]  end_sample;
    logic               deadline_miss;
    sn_meas_capture_t   meas;
    sn_lane_ctx_t       ctx;
  } sn_lane_end_t;

  // ---------------------------------------------------------------------------
  // Tables
  // ---------------------------------------------------------------------------
  function automatic logic signed [3:0] carrier_cos(input logic [3:0] index);
    case (index)
      4'd0, 4'd15: return 4'sd6;
      4'd1, 4'd14: return 4'sd5;
      4'd2, 4'd13: return 4'sd3;
      4'd3, 4'd12: return 4'sd1;
      4'd4, 4'd11: return -4'sd1;
      4'd5, 4'd10: return -4'sd3;
      4'd6, 4'd9:  return -4'sd5;
      default:     return -4'sd6;
    endcase
  endfunction

  function automatic logic signed [3:0] carrier_sin(input logic [3:0] index);
    return carrier_cos(index - 4'd4);
  endfunction

  // Class weights of a modulation
  function automatic sn_lane_weight_e weight_of(input sn_lane_mod_e mod);
    case (mod)
      MOD_CBOC_DATA, MOD_CBOC_PILOT: return WEIGHT_CBOC;
      MOD_ALTBOC:                    return WEIGHT_ALTBOC;
      default:                       return WEIGHT_UNIT;
    endcase
  endfunction

  function automatic logic signed [2:0] sample_value(input logic sign, input logic mag);
    case ({
      sign, mag
    })
      2'b00:   return 3'sd1;
      2'b01:   return 3'sd3;
      2'b10:   return -3'sd1;
      default: return -3'sd3;
    endcase
  endfunction

endpackage
