// =============================================================================
// sn_cs_pkg.sv : code unit types, configuration decode and checks
// =============================================================================
package sn_cs_pkg;

  import sn_build_pkg::*;
  import sn_pkg::*;

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  localparam int unsigned CS_GENS        = 4;
  localparam int unsigned CS_WINDOW      = 16;
  localparam int unsigned CS_MAX_ADVANCE = 8;
  localparam int unsigned CS_BLOCK       = 8;
  localparam int unsigned CS_ADVANCE_W   = 4;
  localparam int unsigned CS_LFSR_W      = 27;
  localparam int unsigned CS_CHIP_W      = 20;
  localparam int unsigned CS_SEC_MAX     = 100;
  localparam int unsigned CS_SEC_W       = 7;
  localparam int unsigned CS_WORD_CHIPS  = 64;
  localparam int unsigned CS_WORD_W      = 64;
  localparam int unsigned CS_OFFSET_W    = 6;
  localparam int unsigned CS_FRAME       = NUM_LANES + 2;
  localparam int unsigned CS_SLOT_W      = $clog2(CS_FRAME);
  localparam int unsigned CS_SLOT_HOST   = NUM_LANES;
  localparam int unsigned CS_SLOT_ACQ    = NUM_LANES + 1;
  localparam int unsigned CS_FIFO_WORDS  = 4;

  // Window follows the advance by this many clocks
  localparam int unsigned CS_ADVANCE_LATENCY = 3;
  // Acquisition read data follows acceptance by this many clocks
  localparam int unsigned CS_ACQ_LATENCY = 2;

  // Configuration words 16..63, twelve per generator
  localparam int unsigned CS_CFG_FIRST      = 16;
  localparam int unsigned CS_CFG_WORDS      = 48;
  localparam int unsigned CS_GEN_WORDS      = 12;
  localparam int unsigned CS_CFG_W          = 32 * CS_CFG_WORDS;
  localparam int unsigned CS_CFG_FIRST_BEAT = CS_CFG_FIRST * 32 / CTX_BEAT_W;

  // Lane context beats 3..4, one 128-bit record per generator
  localparam int unsigned CS_CTX_FIRST_BEAT = 3;
  localparam int unsigned CS_CTX_BEATS      = 2;
  localparam int unsigned CS_CTX_W          = CS_CTX_BEATS * CTX_BEAT_W;
  localparam int unsigned CS_RECORD_W       = CS_CTX_W / CS_GENS;

  // Legal lengths
  localparam int unsigned CS_MIN_PERIOD  = 64;
  localparam int unsigned CS_MIN_MEMORY  = 1024;
  localparam int unsigned CS_MIN_SEGMENT = 16;

  // Largest code rate, 0.5 chip per sample as an unsigned 0.32 fraction
  localparam logic [32:0] CS_RATE_LIMIT = 33'h0_8000_0000;

  // ---------------------------------------------------------------------------
  // Enumerations
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    CS_MODE_OFF      = 2'd0,
    CS_MODE_LFSR     = 2'd1,
    CS_MODE_MEMORY   = 2'd2,
    CS_MODE_RESERVED = 2'd3
  } sn_cs_mode_e;

  typedef enum logic [2:0] {
    CS_STATUS_OK        = 3'd0,
    CS_STATUS_MODE      = 3'd1,
    CS_STATUS_LENGTH    = 3'd2,
    CS_STATUS_RESTART   = 3'd3,
    CS_STATUS_SECONDARY = 3'd4,
    CS_STATUS_REGION    = 3'd5,
    CS_STATUS_RATE      = 3'd6
  } sn_cs_status_e;

  // ---------------------------------------------------------------------------
  // Decoded configuration
  // ---------------------------------------------------------------------------
  typedef struct packed {
    sn_cs_mode_e            mode;
    logic [CS_SEC_W-1:0]    sec_length;
    logic [CS_CHIP_W-1:0]   period;
    logic [CS_LFSR_W-1:0]   taps_a;
    logic [CS_LFSR_W-1:0]   start_a;
    logic [CS_LFSR_W-1:0]   taps_b;
    logic [CS_LFSR_W-1:0]   start_b;
    logic [CS_CHIP_W-1:0]   restart_a;
    logic [CS_CHIP_W-1:0]   restart_b;
    logic [CODE_ADDR_W-1:0] base;
    logic [CS_SEC_MAX-1:0]  sec_bits;
  } sn_cs_gen_cfg_t;

  typedef struct packed {
    logic                         interleave;
    sn_cs_gen_cfg_t [CS_GENS-1:0] gen;
  } sn_cs_cfg_t;

  // ---------------------------------------------------------------------------
  // Saved generator record, one per generator in lane context beats 3..4
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [4:0]           reserved_b;
    logic [CS_LFSR_W-1:0] reg_b;
    logic [4:0]           reserved_a;
    logic [CS_LFSR_W-1:0] reg_a;
    logic [27:0]          reserved_chip;
    logic [CS_CHIP_W-1:0] chip;
    logic                 reserved_sec;
    logic [CS_SEC_W-1:0]  sec_index;
    logic [5:0]           reserved_flags;
    logic                 slot;
    logic                 started;
  } sn_cs_record_t;

  // ---------------------------------------------------------------------------
  // Engine and lane
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [CS_WINDOW-1:0] chip;
    logic [CS_WINDOW-1:0] zero;
    logic [CS_WINDOW-1:0] primary_start;
    logic [CS_WINDOW-1:0] secondary_start;
  } sn_cs_window_t;

  typedef struct packed {
    logic [CS_ADVANCE_W-1:0] advance;
    logic                    start;
    sn_ctx_beat_t            restore;
    logic                    sec_hold;
    logic                    sec_load;
    logic [CS_GENS-1:0][CS_SEC_W-1:0] sec_index;
  } sn_cs_lane_req_t;

  typedef struct packed {
    logic                                    ready;
    logic                                    next_loaded;
    logic                                    save_valid;
    logic [CS_CTX_BEATS-1:0][CTX_BEAT_W-1:0] save;
    logic [CS_GENS-1:0]                      enabled;
    sn_cs_window_t [CS_GENS-1:0]             window;
  } sn_cs_lane_rsp_t;

  // ---------------------------------------------------------------------------
  // Code SRAM ports
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                   valid;
    logic [CODE_ADDR_W-1:0] addr;
  } sn_cs_fetch_req_t;

  typedef struct packed {
    logic                 grant;
    logic                 rvalid;
    logic [CS_WORD_W-1:0] rdata;
  } sn_cs_fetch_rsp_t;

  typedef struct packed {
    logic                   valid;
    logic                   pilot;
    sn_part_e               part;
    logic [CODE_ADDR_W-1:0] addr;
    logic [CS_WORD_W-1:0]   data;
  } sn_cs_host_req_t;

  typedef struct packed {
    logic ready;
    logic error;
  } sn_cs_host_rsp_t;

  typedef struct packed {
    logic                   valid;
    logic                   pilot;
    sn_part_e               part;
    logic [CODE_ADDR_W-1:0] addr;
  } sn_cs_acq_req_t;

  typedef struct packed {
    logic                 ready;
    logic                 rvalid;
    logic                 error;
    logic [CS_WORD_W-1:0] rdata;
  } sn_cs_acq_rsp_t;

  // ---------------------------------------------------------------------------
  // Galois register step
  // ---------------------------------------------------------------------------
  function automatic logic [CS_LFSR_W-1:0] sn_cs_galois(input logic [CS_LFSR_W-1:0] state,
                                                        input logic [CS_LFSR_W-1:0] taps);
    return (state >> 1) ^ (state[0] ? taps : '0);
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration decode
  // ---------------------------------------------------------------------------
  function automatic sn_cs_cfg_t sn_cs_decode(input logic [CS_CFG_W-1:0] words);
    sn_cs_cfg_t cfg;
    cfg.interleave = words[31];
    for (int unsigned g = 0; g < CS_GENS; g++) begin
      logic [CS_GEN_WORDS-1:0][31:0] w;
      w                     = words[32*CS_GEN_WORDS*g+:32*CS_GEN_WORDS];
      cfg.gen[g].mode       = sn_cs_mode_e'(w[0][1:0]);
      cfg.gen[g].sec_length = w[0][14:8];
      cfg.gen[g].period     = w[1][CS_CHIP_W-1:0];
      cfg.gen[g].taps_a     = w[2][CS_LFSR_W-1:0];
      cfg.gen[g].start_a    = w[3][CS_LFSR_W-1:0];
      cfg.gen[g].taps_b     = w[4][CS_LFSR_W-1:0];
      cfg.gen[g].start_b    = w[5][CS_LFSR_W-1:0];
      cfg.gen[g].restart_a  = w[6][CS_CHIP_W-1:0];
      cfg.gen[g].restart_b  = w[7][CS_CHIP_W-1:0];
      cfg.gen[g].base       = w[2][CODE_ADDR_W-1:0];
      cfg.gen[g].sec_bits   = {w[11][CS_SEC_MAX-97:0], w[10], w[9], w[8]};
    end
    return cfg;
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration check at start and commit
  // ---------------------------------------------------------------------------
  // Words of a memory code, ceil(period / 64)
  function automatic logic [CS_CHIP_W-CS_OFFSET_W:0] sn_cs_code_words(
      input logic [CS_CHIP_W-1:0] period);
    return {1'b0, period[CS_CHIP_W-1:CS_OFFSET_W]} +
        (CS_CHIP_W - CS_OFFSET_W + 1)'(period[CS_OFFSET_W-1:0] != '0);
  endfunction

  function automatic logic sn_cs_restart_ok(input logic [CS_CHIP_W-1:0] restart,
                                            input logic [CS_CHIP_W-1:0] period);
    logic [CS_CHIP_W:0] limit;
    limit = {1'b0, period} - (CS_CHIP_W + 1)'(CS_MIN_SEGMENT);
    return (restart == '0) || ((restart >= CS_CHIP_W'(CS_MIN_SEGMENT)) &&
                               ({1'b0, restart} <= limit));
  endfunction

  function automatic logic sn_cs_region_ok(input logic [CODE_ADDR_W-1:0] base,
                                           input logic [CS_CHIP_W-1:0] period, input sn_part_e part,
                                           input logic [CODE_ADDR_W-1:0] split);
    logic [CS_CHIP_W:0] end_word;
    end_word = (CS_CHIP_W + 1)'(base) + (CS_CHIP_W + 1)'(sn_cs_code_words(period));
    if (end_word > (CS_CHIP_W + 1)'(CODE_WORDS)) begin
      return 1'b0;
    end
    if (part == PART_A) begin
      return end_word <= (CS_CHIP_W + 1)'(split);
    end
    return base >= split;
  endfunction

  function automatic sn_cs_status_e sn_cs_check(input sn_cs_cfg_t cfg, input sn_part_e part,
                                                input logic [CODE_ADDR_W-1:0] split_data,
                                                input logic [CODE_ADDR_W-1:0] split_pilot);
    sn_cs_status_e status;
    status = CS_STATUS_OK;
    for (int g = CS_GENS - 1; g >= 0; g--) begin
      logic lfsr_only;
      logic off_only;
      lfsr_only = cfg.interleave && (g < 2);
      off_only  = cfg.interleave && (g >= 2);
      if (cfg.gen[g].mode != CS_MODE_OFF) begin
        if ((cfg.gen[g].mode == CS_MODE_RESERVED) || off_only ||
            (lfsr_only && (cfg.gen[g].mode != CS_MODE_LFSR)) ||
            ((cfg.gen[g].mode == CS_MODE_MEMORY) && (g >= 2))) begin
          status = CS_STATUS_MODE;
        end else if (cfg.gen[g].period < CS_CHIP_W'(CS_MIN_PERIOD)) begin
          status = CS_STATUS_LENGTH;
        end else if ((cfg.gen[g].mode == CS_MODE_MEMORY) &&
                     ((cfg.gen[g].period < CS_CHIP_W'(CS_MIN_MEMORY)) ||
                      ((cfg.gen[g].period[CS_OFFSET_W-1:0] != '0) &&
                       (cfg.gen[g].period[CS_OFFSET_W-1:0] < CS_OFFSET_W'(CS_MIN_SEGMENT))))) begin
          status = CS_STATUS_LENGTH;
        end else if ((cfg.gen[g].mode == CS_MODE_LFSR) && (!sn_cs_restart_ok(
                cfg.gen[g].restart_a, cfg.gen[g].period
            ) || !sn_cs_restart_ok(
                cfg.gen[g].restart_b, cfg.gen[g].period
            ))) begin
          status = CS_STATUS_RESTART;
        end else if (cfg.gen[g].sec_length > CS_SEC_W'(CS_SEC_MAX)) begin
          status = CS_STATUS_SECONDARY;
        end else if ((cfg.gen[g].mode == CS_MODE_MEMORY) && !sn_cs_region_ok(
                cfg.gen[g].base, cfg.gen[g].period, part, (g == 0) ? split_data : split_pilot
            )) begin
          status = CS_STATUS_REGION;
        end
      end
    end
    return status;
  endfunction

  // Code rate in chips per sample, unsigned with 32 fraction bits
  function automatic logic sn_cs_rate_ok(input logic [31:0] chips_per_sample);
    return {1'b0, chips_per_sample} <= CS_RATE_LIMIT;
  endfunction

endpackage
