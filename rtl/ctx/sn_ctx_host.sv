// =============================================================================
// sn_ctx_host.sv : channel block requests, admission and slot tables
// =============================================================================
`include "sn_assert.svh"

module sn_ctx_host
  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_sched_pkg::*;
  import sn_ctx_pkg::*;
  import sn_cs_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // Only the channel, lane and code split fields of the lock page are used here.
    // verilator lint_off UNUSEDSIGNAL
    input  sn_lock_cfg_t                             lock_cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic         [          1:0]             soft_reset_i,
    output logic         [          1:0]             soft_reset_idle_o,
    input  logic         [NUM_BANDS-1:0][SIDX_W-1:0] ring_widx_i,
    input  sn_chan_req_t                             chan_req_i,
    output sn_chan_rsp_t                             chan_rsp_o,

    // Channel state
    input  sn_chan_state_e     [NUM_CHANNELS-1:0]              state_i,
    input  logic               [NUM_CHANNELS-1:0][  GEN_W-1:0] gen_i,
    input  logic               [NUM_CHANNELS-1:0][ LANE_W-1:0] lane_i,
    input  logic               [NUM_CHANNELS-1:0][ BAND_W-1:0] band_i,
    input  logic               [NUM_CHANNELS-1:0][ SLOT_W-1:0] slot_i,
    input  logic               [NUM_CHANNELS-1:0]              part_i,
    input  logic               [NUM_CHANNELS-1:0]              started_i,
    input  logic               [NUM_CHANNELS-1:0][EPOCH_W-1:0] started_epoch_i,
    input  sn_cmd_state_e      [NUM_CHANNELS-1:0]              cmd_state_i,
    input  logic               [NUM_CHANNELS-1:0][        1:0] present_i,
    input  logic               [NUM_CHANNELS-1:0][        1:0] null_i,
    input  logic               [NUM_CHANNELS-1:0]              closed_i,
    input  logic               [NUM_CHANNELS-1:0][FLAGS_W-1:0] flags_i,
    input  logic               [NUM_CHANNELS-1:0]              release_pending_i,
    input  logic                                               owner_change_i,
    input  logic               [             1:0]              soft_rise_i,
    input  logic               [             1:0][       31:0] stale_count_i,
    input  logic               [             1:0][       31:0] late_count_i,
    input  logic               [             1:0][       31:0] miss_count_i,
    input  logic               [NUM_CHANNELS-1:0]              busy_i,
    input  logic               [NUM_CHANNELS-1:0]              trk_busy_i,
    input  logic               [NUM_CHANNELS-1:0]              dma_busy_i,
    output sn_ctx_op_t                                         op_o,
    output logic               [NUM_CHANNELS-1:0]              chan_hit_o,
    output logic               [      CHAN_W-1:0]              query_chan_o,
    output logic               [     EPOCH_W-1:0]              query_epoch_o,
    input  logic                                               query_late_i,
    output sn_ctx_chan_event_t                                 release_ack_o,
    output logic               [NUM_CHANNELS-1:0]              release_hit_o,
    output sn_sched_ctl_t                                      sched_ctl_o,

    // Bank accesses, granted in the shared slots
    output logic                   bank_req_o,
    input  logic                   bank_gnt_i,
    output logic                   cfg_req_o,
    output logic                   cfg_we_o,
    output logic [ CFG_ADDR_W-1:0] cfg_addr_o,
    output logic [ CTX_BEAT_W-1:0] cfg_wdata_o,
    output logic [ CTX_BEAT_W-1:0] cfg_wmask_o,
    input  logic [ CTX_BEAT_W-1:0] cfg_rdata_i,
    output logic                   cmd_req_o,
    output logic                   cmd_we_o,
    output logic [      CMD_W-1:0] cmd_wdata_o,
    output logic [      CMD_W-1:0] cmd_wmask_o,
    input  logic [      CMD_W-1:0] cmd_rdata_i,
    output logic                   set_req_o,
    output logic                   set_we_o,
    output logic [      SET_W-1:0] set_wdata_o,
    output logic [      SET_W-1:0] set_wmask_o,
    input  logic [      SET_W-1:0] set_rdata_i,
    output logic                   lane_req_o,
    output logic [LANE_ADDR_W-1:0] lane_addr_o,
    input  logic                   lane_gnt_i
);

  localparam int unsigned C = NUM_CHANNELS;

  typedef enum logic [3:0] {
    HOST_IDLE,
    HOST_DECODE,
    HOST_ACCESS,
    HOST_READ,
    HOST_ZERO_LANE,
    HOST_CHECK,
    HOST_INTERVAL,
    HOST_EFFECT,
    HOST_ZERO_CFG
  } sn_host_state_e;

  // ---------------------------------------------------------------------------
  // Request
  // ---------------------------------------------------------------------------
  sn_host_state_e                  state_q;
  sn_host_state_e                  state_d;
  sn_chan_req_t                    req_q;
  logic           [CHAN_IDX_W-1:0] chan;
  logic           [CHAN_REG_W-1:0] addr;
  logic                            accept;
  logic                            idle;

  assign chan   = req_q.chan[CHAN_IDX_W-1:0];
  assign addr   = req_q.addr;
  assign idle   = state_q == HOST_IDLE;
  assign accept = idle && chan_req_i.valid && !soft_reset_i[chan_req_i.part];

  // Word decode
  logic is_cfg;
  logic is_set;
  logic is_cmd;
  logic is_target;
  logic is_commit;
  logic is_lane_load;
  logic [LANE_IDX_W-1:0] load_lane;
  logic is_mapped;
  logic is_writable;

  assign is_cfg       = addr <= REG_CFG_LAST;
  assign is_set       = is_set_word(addr);
  assign is_cmd       = (addr >= REG_CMD_FLAGS) && (addr <= REG_CMD_LAST);
  assign is_target    = !req_q.write && (addr == REG_CMD_EPOCH);
  assign is_commit    = addr == REG_CMD_COMMIT;
  assign is_lane_load = (addr >= REG_LANE_LOAD) && (32'(addr - REG_LANE_LOAD) < NUM_LANES);
  assign load_lane    = LANE_IDX_W'(addr - REG_LANE_LOAD);

  always_comb begin
    is_mapped   = is_cfg || is_cmd || is_commit || is_lane_load;
    is_writable = is_cfg || is_cmd || is_commit;
    case (addr)
      REG_ALLOC, REG_START_LO, REG_START, REG_STOP, REG_FREE, REG_FLAGS: begin
        is_mapped   = 1'b1;
        is_writable = 1'b1;
      end
      REG_STATUS, REG_RESULT, REG_GEN, REG_EPOCH, REG_CMD_EPOCH, REG_STALE_COUNT,
      REG_LATE_COUNT, REG_MISS_COUNT: begin
        is_mapped = 1'b1;
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Channel view
  // ---------------------------------------------------------------------------
  sn_chan_state_e                  chan_state;
  logic                            owner_ok;
  logic                            inflight;
  logic           [BAND_IDX_W-1:0] chan_band;
  sn_part_e                        part;
  logic                            blocked;

  // Reads of the channel arrays are AND-OR selects by the registered one-hot
  // of the request's channel, so no channel bit drives a whole mux tree.
  logic [        C-1:0] hit_q;
  logic [          1:0] view_state;
  logic                 view_assigned;
  logic                 view_owner;
  logic                 view_busy;
  logic                 view_trk_busy;
  logic                 view_dma_busy;
  logic [   BAND_W-1:0] view_band;
  logic [   LANE_W-1:0] view_lane;
  logic [          1:0] view_cmd_state;
  logic                 view_started;
  logic [          1:0] view_present;
  logic [          1:0] view_null;
  logic                 view_closed;
  logic [    GEN_W-1:0] view_gen;
  logic [  EPOCH_W-1:0] view_epoch;
  logic [  FLAGS_W-1:0] view_flags;
  logic                 view_result_valid;
  logic                 view_target_valid;
  logic [        C-1:0] result_valid_q;
  logic [        C-1:0] target_valid_q;
  sn_cmd_state_e        chan_cmd_state;

  always_comb begin
    view_state        = '0;
    view_assigned     = 1'b0;
    view_owner        = 1'b0;
    view_busy         = 1'b0;
    view_trk_busy     = 1'b0;
    view_dma_busy     = 1'b0;
    view_band         = '0;
    view_lane         = '0;
    view_cmd_state    = '0;
    view_started      = 1'b0;
    view_present      = '0;
    view_null         = '0;
    view_closed       = 1'b0;
    view_gen          = '0;
    view_epoch        = '0;
    view_flags        = '0;
    view_result_valid = 1'b0;
    view_target_valid = 1'b0;
    for (int c = 0; c < C; c++) begin
      view_state        = view_state | (state_i[c] & {2{hit_q[c]}});
      view_assigned     = view_assigned | (lock_cfg_i.chan_assigned[c] & hit_q[c]);
      view_owner        = view_owner | (lock_cfg_i.chan_owner[c] & hit_q[c]);
      view_busy         = view_busy | (busy_i[c] & hit_q[c]);
      view_trk_busy     = view_trk_busy | (trk_busy_i[c] & hit_q[c]);
      view_dma_busy     = view_dma_busy | (dma_busy_i[c] & hit_q[c]);
      view_band         = view_band | (band_i[c] & {BAND_W{hit_q[c]}});
      view_lane         = view_lane | (lane_i[c] & {LANE_W{hit_q[c]}});
      view_cmd_state    = view_cmd_state | (cmd_state_i[c] & {2{hit_q[c]}});
      view_started      = view_started | (started_i[c] & hit_q[c]);
      view_present      = view_present | (present_i[c] & {2{hit_q[c]}});
      view_null         = view_null | (null_i[c] & {2{hit_q[c]}});
      view_closed       = view_closed | (closed_i[c] & hit_q[c]);
      view_gen          = view_gen | (gen_i[c] & {GEN_W{hit_q[c]}});
      view_epoch        = view_epoch | (started_epoch_i[c] & {EPOCH_W{hit_q[c]}});
      view_flags        = view_flags | (flags_i[c] & {FLAGS_W{hit_q[c]}});
      view_result_valid = view_result_valid | (result_valid_q[c] & hit_q[c]);
      view_target_valid = view_target_valid | (target_valid_q[c] & hit_q[c]);
    end
  end

  assign chan_state     = sn_chan_state_e'(view_state);
  assign chan_cmd_state = sn_cmd_state_e'(view_cmd_state);
  assign part           = req_q.part;
  assign owner_ok       = view_assigned && (view_owner == part);
  assign inflight       = view_busy || view_trk_busy || view_dma_busy;
  assign chan_band      = view_band[BAND_IDX_W-1:0];
  assign blocked        = owner_change_i || (|soft_rise_i) || (|release_pending_i);
  assign chan_hit_o     = hit_q;

  // ---------------------------------------------------------------------------
  // Admission, lane loads and slot tables
  // ---------------------------------------------------------------------------
  logic [LANE_W-1:0] alloc_lane_field;
  logic [BAND_W-1:0] alloc_band_field;
  logic              alloc_band_ok;
  logic              alloc_lane_ok;
  logic              alloc_load_ok;
  logic              alloc_share_ok;
  logic              alloc_slot_ok;
  logic [SLOT_W-1:0] alloc_slot;
  logic [LOAD_W-1:0] load_own;
  logic [LOAD_W-1:0] load_total;

  assign alloc_lane_field = req_q.wdata[1:0];
  assign alloc_band_field = req_q.wdata[5:4];

  // ---------------------------------------------------------------------------
  // Start and commit checks
  // ---------------------------------------------------------------------------
  logic          [               1:0][31:0] start_lo_q;
  logic          [      CS_CFG_W-1:0]       code_words_q;
  logic          [               1:0]       epoch_gen_q;
  logic                                     sec_align_q;
  logic          [              31:0]       code_rate_q;
  logic          [DUMP_PERIODS_W-1:0]       dump_periods_q;
  logic                                     dump_staged_q;
  logic                                     interval_run;
  logic                                     staged_rate_set_q;
  logic          [              31:0]       target_q;
  logic          [              31:0]       staged_rate_q;
  sn_cs_status_e                            cs_status_q;
  logic                                     rate_ok_q;
  logic                                     interval_ok_q;
  logic                                     pair_gen_q;
  logic          [   INTERVAL_STEP_W:0]     interval_step_q;
  logic          [DUMP_PERIODS_W-1:0]       periods_shift_q;
  logic          [   INTERVAL_CHIPS_W-1:0]  length_shift_q;
  logic          [   INTERVAL_CHIPS_W-1:0]  chips_sum_q;
  logic          [              15:0]       samples_shift_q;
  logic          [   INTERVAL_LIMIT_W-1:0]  rate_shift_q;
  logic          [   INTERVAL_LIMIT_W-1:0]  limit_sum_q;
  logic                                     interval_done;
  logic          [        SIDX_W-1:0]       start_sample;
  logic          [        SIDX_W-1:0]       chan_widx;
  logic          [              15:0]       samples_ms;
  sn_cs_cfg_t                               code_cfg;
  logic          [               1:0]       epoch_gen;
  logic          [       CS_CHIP_W:0]       epoch_length;
  logic          [DUMP_PERIODS_W-1:0]       epoch_periods;
  logic          [      CS_SEC_W-1:0]       secondary;
  logic                                     staged_rate_set;

  assign start_sample = {req_q.wdata[15:0], start_lo_q[part]};
  assign chan_widx = ring_widx_i[chan_band];
  assign samples_ms = (BAND_RATE_DIV[chan_band] == 2) ? 16'(SAMPLES_MS_R2) : 16'(SAMPLES_MS_R4);
  assign staged_rate_set = staged_rate_set_q;

  // Shortest epoch: dump periods of the epoch generator, cut by secondary edges when aligned
  assign code_cfg = sn_cs_decode(code_words_q);
  assign epoch_gen = epoch_gen_q;
  assign secondary = code_cfg.gen[epoch_gen].sec_length;
  assign epoch_length = (code_cfg.interleave && !epoch_gen[1]) ?
      {code_cfg.gen[epoch_gen].period, 1'b0} : {1'b0, code_cfg.gen[epoch_gen].period};

  always_comb begin
    epoch_periods = (dump_periods_q == '0) ? DUMP_PERIODS_W'(1) : dump_periods_q;
    if (sec_align_q) begin
      if (secondary <= CS_SEC_W'(1)) begin
        epoch_periods = DUMP_PERIODS_W'(1);
      end else if (DUMP_PERIODS_W'(secondary) < epoch_periods) begin
        epoch_periods = DUMP_PERIODS_W'(secondary);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  logic [3:0] beat_q;
  logic [3:0] beat_d;
  logic       capture_q;
  logic [3:0] capture_beat_q;
  logic       done_reads;
  logic       start_precheck_ok;
  logic       commit_precheck_ok;

  assign start_precheck_ok = (chan_state == CHAN_STOPPED) && !inflight && owner_ok;
  assign commit_precheck_ok = (chan_state != CHAN_FREE) && (chan_cmd_state == CMD_NONE) &&
      owner_ok;
  assign done_reads = (beat_q == 4'(CHAN_CFG_BEATS)) && !capture_q;

  // Effect of a request, evaluated in its effect cycle
  sn_result_e result;
  logic       effect;
  logic       access_effect;
  logic       decode_effect;
  logic       write_ok;

  assign access_effect = (state_q == HOST_ACCESS) && bank_gnt_i && req_q.write;
  logic       commit_write;

  // An accepted commit writes its target epoch to the command bank in its
  // effect cycle, so that cycle waits for a shared slot.
  assign commit_write  = req_q.write && is_commit;
  assign effect        = ((state_q == HOST_EFFECT) && !blocked && (!commit_write || bank_gnt_i)) ||
      access_effect || ((state_q == HOST_DECODE) && !blocked && decode_effect);

  always_comb begin
    decode_effect = 1'b0;
    if (req_q.write) begin
      if (addr == REG_START) begin
        decode_effect = !start_precheck_ok;
      end else if (is_commit) begin
        decode_effect = !commit_precheck_ok;
      end else if (!is_cfg && !is_cmd) begin
        decode_effect = 1'b1;
      end
    end else if (!is_cfg && !is_cmd && !is_target && (addr != REG_RESULT)) begin
      decode_effect = 1'b1;
    end
  end

  always_comb begin
    result = RESULT_OK;
    if (!is_mapped || !is_writable) begin
      result = RESULT_ADDRESS;
    end else if (is_cfg) begin
      if ((chan_state == CHAN_FREE) || ((chan_state == CHAN_RUNNING) && !is_set)) begin
        result = RESULT_STATE;
      end else if (is_set && ((chan_cmd_state == CMD_CLAIMED) ||
                              ((chan_state == CHAN_RUNNING) && (chan_cmd_state != CMD_NONE)))) begin
        result = RESULT_PENDING;
      end
    end else if (is_cmd) begin
      if (chan_state == CHAN_FREE) result = RESULT_STATE;
      else if (chan_cmd_state != CMD_NONE) result = RESULT_PENDING;
    end else if (is_commit) begin
      if (chan_state == CHAN_FREE) result = RESULT_STATE;
      else if (chan_cmd_state != CMD_NONE) result = RESULT_PENDING;
      else if (query_late_i) result = RESULT_LATE;
      else if (staged_rate_set && !sn_cs_rate_ok(staged_rate_q)) result = RESULT_RATE;
      else if (dump_staged_q && !interval_ok_q) result = RESULT_INTERVAL;
      else if (cs_status_q != CS_STATUS_OK) result = RESULT_CODE;
    end else begin
      case (addr)
        REG_ALLOC: begin
          if (chan_state != CHAN_FREE) result = RESULT_STATE;
          else if (!alloc_band_ok) result = RESULT_BAND;
          else if (!alloc_lane_ok) result = RESULT_LANE;
          else if (!alloc_load_ok) result = RESULT_LOAD;
          else if (!alloc_share_ok) result = RESULT_SHARE;
          else if (!alloc_slot_ok) result = RESULT_SLOTS;
        end
        REG_START: begin
          if (chan_state != CHAN_STOPPED) result = RESULT_STATE;
          else if (inflight) result = RESULT_BUSY;
          else if (start_sample < chan_widx) result = RESULT_PAST;
          else if (!interval_ok_q) result = RESULT_INTERVAL;
          else if (cs_status_q != CS_STATUS_OK) result = RESULT_CODE;
          else if (pair_gen_q) result = RESULT_CODE;
          else if (!rate_ok_q) result = RESULT_RATE;
        end
        REG_STOP, REG_FREE: begin
          if (chan_state == CHAN_FREE) result = RESULT_STATE;
        end
        default: ;
      endcase
    end
  end

  assign write_ok = req_q.write && owner_ok && (result == RESULT_OK);

  // Sequencer next state
  always_comb begin
    state_d = state_q;
    beat_d  = beat_q;
    case (state_q)
      HOST_IDLE: begin
        if (accept) begin
          state_d = HOST_DECODE;
        end
      end
      HOST_DECODE: begin
        if (!blocked && decode_effect) begin
          state_d = HOST_IDLE;
          if (req_q.write && (addr == REG_ALLOC) && write_ok) begin
            state_d = HOST_ZERO_CFG;
            beat_d  = '0;
          end
        end else if (is_cfg || is_cmd || is_target) begin
          state_d = HOST_ACCESS;
        end else if (addr == REG_START) begin
          state_d = HOST_READ;
          beat_d  = '0;
        end else if (is_commit) begin
          state_d = HOST_READ;
          beat_d  = '0;
        end else if (!req_q.write && (addr == REG_RESULT)) begin
          state_d = HOST_EFFECT;
        end
      end
      HOST_ACCESS: begin
        if (bank_gnt_i) begin
          state_d = req_q.write ? HOST_IDLE : HOST_CHECK;
        end
      end
      HOST_READ: begin
        if (bank_gnt_i && (beat_q < 4'(CHAN_CFG_BEATS))) begin
          beat_d = beat_q + 4'd1;
        end
        if (done_reads) begin
          state_d = (addr == REG_START) ? HOST_ZERO_LANE : HOST_CHECK;
          beat_d  = '0;
        end
      end
      HOST_ZERO_LANE: begin
        if (lane_gnt_i) begin
          beat_d = beat_q + 4'd1;
          if (beat_q == 4'(LANE_CTX_BEATS - 1)) begin
            state_d = HOST_CHECK;
          end
        end
      end
      HOST_CHECK: begin
        state_d = HOST_INTERVAL;
      end
      HOST_INTERVAL: begin
        if (interval_done) begin
          state_d = HOST_EFFECT;
        end
      end
      HOST_EFFECT: begin
        if (!blocked && (!commit_write || bank_gnt_i)) begin
          state_d = HOST_IDLE;
        end
      end
      HOST_ZERO_CFG: begin
        if (bank_gnt_i) begin
          beat_d = beat_q + 4'd1;
          if (beat_q == 4'(CHAN_CFG_BEATS - 1)) begin
            state_d = HOST_IDLE;
          end
        end
      end
      default: state_d = HOST_IDLE;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Bank requests
  // ---------------------------------------------------------------------------
  logic [2:0] word_in_beat;
  logic [2:0] cmd_word;

  assign word_in_beat = addr[2:0];
  assign cmd_word     = is_target ? 3'(CMD_TARGET) : word_in_beat;

  always_comb begin
    case (state_q)
      HOST_ACCESS:   bank_req_o = !blocked;
      HOST_EFFECT:   bank_req_o = commit_write && !blocked;
      HOST_READ:     bank_req_o = beat_q < 4'(CHAN_CFG_BEATS);
      HOST_ZERO_CFG: bank_req_o = 1'b1;
      default:       bank_req_o = 1'b0;
    endcase
  end

  always_comb begin
    cfg_req_o   = 1'b0;
    cfg_we_o    = 1'b0;
    cfg_addr_o  = {chan, 3'b000};
    cfg_wdata_o = '0;
    cfg_wmask_o = '0;
    cmd_req_o   = 1'b0;
    cmd_we_o    = 1'b0;
    cmd_wdata_o = '0;
    cmd_wmask_o = '0;
    set_req_o   = 1'b0;
    set_we_o    = 1'b1;
    set_wdata_o = '0;
    set_wmask_o = '0;
    lane_req_o  = 1'b0;
    lane_addr_o = LANE_ADDR_W'(chan * LANE_CTX_BEATS) + LANE_ADDR_W'(beat_q);
    case (state_q)
      HOST_ACCESS: begin
        if (is_cfg) begin
          // A loop word of a running channel is staged, and a direct write
          // withdraws the word from the staged set.
          cfg_req_o   = bank_gnt_i && (!req_q.write || (write_ok && (chan_state != CHAN_RUNNING)));
          cfg_we_o    = req_q.write;
          set_req_o   = bank_gnt_i && req_q.write && write_ok && is_set;
          set_wdata_o[SET_MASK_LSB+:SET_WORDS] = {SET_WORDS{chan_state == CHAN_RUNNING}};
          set_wdata_o[SET_MASK_LSB-1:0]        = {SET_WORDS{req_q.wdata}};
          set_wmask_o[SET_MASK_LSB+32'(set_index(addr))] = 1'b1;
          if (chan_state == CHAN_RUNNING) begin
            set_wmask_o[32*set_index(addr)+:32] = '1;
          end
          cfg_addr_o  = {chan, addr[5:3]};
          cfg_wdata_o = {(CTX_BEAT_W / 32) {req_q.wdata}};
          cfg_wmask_o = CTX_BEAT_W'(32'hFFFF_FFFF) << (32 * word_in_beat);
        end else begin
          cmd_req_o   = bank_gnt_i && (!req_q.write || write_ok);
          cmd_we_o    = req_q.write;
          cmd_wdata_o = {CMD_WORDS{req_q.wdata}};
          cmd_wmask_o = CMD_W'(32'hFFFF_FFFF) << (32 * word_in_beat);
        end
      end
      HOST_READ: begin
        cfg_req_o  = bank_gnt_i && bank_req_o;
        cfg_addr_o = {chan, beat_q[2:0]};
        cmd_req_o  = bank_gnt_i && bank_req_o && (beat_q == 4'(CS_CFG_FIRST_BEAT));
        set_req_o  = bank_gnt_i && bank_req_o && (beat_q == '0) && is_commit;
        set_we_o   = 1'b0;
      end
      HOST_ZERO_LANE: begin
        lane_req_o = 1'b1;
      end
      HOST_EFFECT: begin
        cmd_req_o   = effect && commit_write && write_ok;
        cmd_we_o    = 1'b1;
        cmd_wdata_o = {CMD_WORDS{req_q.wdata}};
        cmd_wmask_o = CMD_W'(32'hFFFF_FFFF) << (32 * CMD_TARGET);
      end
      HOST_ZERO_CFG: begin
        cfg_req_o   = bank_gnt_i;
        cfg_we_o    = 1'b1;
        cfg_addr_o  = {chan, beat_q[2:0]};
        cfg_wmask_o = '1;
        cmd_req_o   = bank_gnt_i && (beat_q == '0);
        cmd_we_o    = 1'b1;
        cmd_wmask_o = '1;
        set_req_o   = bank_gnt_i && (beat_q == '0);
        set_wmask_o = '1;
      end
      default: ;
    endcase
  end

  // Read data capture
  logic [31:0] access_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_q      <= 1'b0;
      capture_beat_q <= '0;
    end else begin
      capture_q      <= (state_q == HOST_READ) && cfg_req_o;
      capture_beat_q <= beat_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture_q) begin
      for (int b = 0; b < CHAN_CFG_BEATS; b++) begin
        if (capture_beat_q == 4'(b)) begin
          if (b >= CS_CFG_FIRST_BEAT) begin
            code_words_q[CTX_BEAT_W*(b-CS_CFG_FIRST_BEAT)+:CTX_BEAT_W] <= cfg_rdata_i;
          end
          if (b == 0) begin
            epoch_gen_q    <= cfg_rdata_i[32*LANE_WORD_MODE+12+:2];
            sec_align_q    <= cfg_rdata_i[32*LANE_WORD_MODE+16];
            code_rate_q    <= cfg_rdata_i[32*LANE_WORD_CODE_RATE+:32];
            dump_periods_q <= cfg_rdata_i[32*LANE_WORD_DUMP+:DUMP_PERIODS_W];
            dump_staged_q  <= is_commit && set_rdata_i[SET_MASK_LSB+SET_DUMP];
            // A commit checks the staged dump interval in place of the stored one
            if (is_commit && set_rdata_i[SET_MASK_LSB+SET_DUMP]) begin
              dump_periods_q <= set_rdata_i[32*SET_DUMP+:DUMP_PERIODS_W];
            end
          end
        end
      end
      if (capture_beat_q == 4'(CS_CFG_FIRST_BEAT)) begin
        staged_rate_set_q <= cmd_rdata_i[1];
        staged_rate_q     <= cmd_rdata_i[64+:32];
        target_q          <= cmd_rdata_i[32*CMD_TARGET+:32];
      end
    end
    if (state_q == HOST_CHECK) begin
      access_data_q <= is_cfg ? cfg_rdata_i[32*word_in_beat+:32] : cmd_rdata_i[32*cmd_word+:32];
      cs_status_q <= sn_cs_check(
          sn_cs_decode(code_words_q), part, lock_cfg_i.code_split_data, lock_cfg_i.code_split_pilot
      );
      rate_ok_q <= sn_cs_rate_ok(code_rate_q);
      pair_gen_q <= code_cfg.interleave && (epoch_gen_q == 2'd1);
    end
  end

  // ---------------------------------------------------------------------------
  // Interval check
  // ---------------------------------------------------------------------------
  // K L and R_p S_ms are formed by shift and add, one multiplier bit per cycle,
  // over the 16 bits of S_ms, for a START and for a commit with a staged word 6.
  assign interval_run  = (addr == REG_START) || (is_commit && dump_staged_q);
  assign interval_done = !interval_run || (interval_step_q == (INTERVAL_STEP_W + 1)'(16));

  always_ff @(posedge clk_i) begin
    if (state_q == HOST_CHECK) begin
      interval_step_q <= '0;
      periods_shift_q <= epoch_periods;
      length_shift_q  <= INTERVAL_CHIPS_W'(epoch_length);
      chips_sum_q     <= '0;
      samples_shift_q <= samples_ms;
      rate_shift_q    <= INTERVAL_LIMIT_W'(code_rate_q);
      limit_sum_q     <= '0;
    end else if ((state_q == HOST_INTERVAL) && !interval_done) begin
      interval_step_q <= interval_step_q + 1'b1;
      periods_shift_q <= periods_shift_q >> 1;
      length_shift_q  <= length_shift_q << 1;
      samples_shift_q <= samples_shift_q >> 1;
      rate_shift_q    <= rate_shift_q << 1;
      if (periods_shift_q[0]) begin
        chips_sum_q <= chips_sum_q + length_shift_q;
      end
      if (samples_shift_q[0]) begin
        limit_sum_q <= limit_sum_q + rate_shift_q;
      end
    end
    if ((state_q == HOST_INTERVAL) && interval_done) begin
      interval_ok_q <= {chips_sum_q, 32'd0} >= (INTERVAL_CHIPS_W + 32)'(limit_sum_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Operations, results and responses
  // ---------------------------------------------------------------------------
  localparam int unsigned RESULT_W = 3 + CHAN_REG_W + 8;

  logic [RESULT_W-1:0] result_rdata;
  logic [         2:0] result_check;

  // The lane takes CM/CL epochs from generator 0 only, so a pair timed by
  // generator 1 is refused with the MODE code check status.
  always_comb begin
    result_check = CS_STATUS_OK;
    if (result == RESULT_CODE) begin
      result_check = (cs_status_q != CS_STATUS_OK) ? cs_status_q : CS_STATUS_MODE;
    end
  end

  logic        rsp_valid_q;
  logic        rsp_error_q;
  logic [31:0] rsp_rdata_q;
  logic [31:0] rdata;
  logic        read_error;

  always_comb begin
    rdata      = '0;
    read_error = !is_mapped;
    if (is_cfg || is_cmd) begin
      rdata = access_data_q;
    end else if (is_lane_load) begin
      rdata[LOAD_W-1:0] = load_own;
      rdata[16+:LOAD_W] = load_total;
    end else begin
      case (addr)
        REG_START_LO:    rdata = start_lo_q[part];
        REG_STATUS: begin
          rdata[1:0]   = chan_state;
          rdata[2]     = (chan_state != CHAN_RUNNING) && inflight;
          rdata[3]     = view_busy;
          rdata[4]     = view_trk_busy;
          rdata[5]     = view_dma_busy;
          rdata[6]     = chan_cmd_state == CMD_PENDING;
          rdata[7]     = chan_cmd_state == CMD_CLAIMED;
          rdata[8]     = view_started;
          rdata[10:9]  = view_present;
          rdata[12:11] = view_null;
          rdata[13]    = view_closed;
          rdata[17:16] = view_lane;
          rdata[21:20] = view_band;
        end
        REG_RESULT:      rdata = view_result_valid ? 32'(result_rdata) : '0;
        REG_GEN:         rdata = 32'(view_gen);
        REG_EPOCH:       rdata = view_epoch;
        REG_CMD_EPOCH:   rdata = view_target_valid ? access_data_q : '0;
        REG_FLAGS:       rdata = 32'(view_flags);
        REG_STALE_COUNT: rdata = stale_count_i[part];
        REG_LATE_COUNT:  rdata = late_count_i[part];
        REG_MISS_COUNT:  rdata = miss_count_i[part];
        default:         ;
      endcase
    end
  end

  // Operation to the channel registers
  always_comb begin
    op_o        = '0;
    op_o.chan   = req_q.chan;
    op_o.part   = part;
    op_o.lane   = alloc_lane_field;
    op_o.band   = alloc_band_field;
    op_o.slot   = alloc_slot;
    op_o.closed = req_q.wdata[16];
    op_o.flags  = req_q.wdata[FLAGS_W-1:0];
    op_o.target_zero = target_q == '0;
    if (effect && req_q.write && owner_ok) begin
      op_o.valid = 1'b1;
      case (addr)
        REG_ALLOC:      op_o.op = OP_ALLOC;
        REG_START:      op_o.op = OP_START;
        REG_STOP:       op_o.op = OP_STOP;
        REG_FREE:       op_o.op = OP_FREE;
        REG_CMD_COMMIT: op_o.op = (result == RESULT_LATE) ? OP_LATE : OP_COMMIT;
        REG_FLAGS:      op_o.op = OP_FLAGS_CLEAR;
        default:        op_o.valid = 1'b0;
      endcase
      if ((result != RESULT_OK) && !((addr == REG_CMD_COMMIT) && (result == RESULT_LATE))) begin
        op_o.valid = 1'b0;
      end
    end
  end

  assign query_chan_o  = req_q.chan;
  assign query_epoch_o = req_q.wdata;

  sn_ctx_admit u_admit (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .lock_cfg_i       (lock_cfg_i),
      .part_i           (part),
      .lane_field_i     (alloc_lane_field),
      .band_field_i     (alloc_band_field),
      .load_lane_i      (load_lane),
      .load_own_o       (load_own),
      .load_total_o     (load_total),
      .alloc_band_ok_o  (alloc_band_ok),
      .alloc_lane_ok_o  (alloc_lane_ok),
      .alloc_load_ok_o  (alloc_load_ok),
      .alloc_share_ok_o (alloc_share_ok),
      .alloc_slot_ok_o  (alloc_slot_ok),
      .alloc_slot_o     (alloc_slot),
      .op_valid_i       (op_o.valid),
      .op_kind_i        (op_o.op),
      .op_chan_i        (op_o.chan),
      .op_hit_i         (hit_q),
      .chan_running_i   (chan_state == CHAN_RUNNING),
      .start_i          (start_sample),
      .release_pending_i(release_pending_i),
      .lane_i           (lane_i),
      .band_i           (band_i),
      .slot_i           (slot_i),
      .part_vec_i       (part_i),
      .release_ack_o    (release_ack_o),
      .release_hit_o    (release_hit_o),
      .sched_ctl_o      (sched_ctl_o)
  );

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= HOST_IDLE;
      req_q       <= '0;
      hit_q       <= C'(1);
      beat_q      <= '0;
      rsp_valid_q <= 1'b0;
      rsp_error_q <= 1'b0;
      rsp_rdata_q <= '0;
      start_lo_q  <= '0;
    end else begin
      state_q <= state_d;
      beat_q  <= beat_d;
      if (accept) begin
        req_q <= chan_req_i;
        for (int c = 0; c < C; c++) begin
          hit_q[c] <= chan_req_i.chan[CHAN_IDX_W-1:0] == CHAN_IDX_W'(c);
        end
      end

      // Response one cycle after the effect
      rsp_valid_q <= 1'b0;
      if (effect) begin
        rsp_valid_q <= 1'b1;
        rsp_error_q <= !owner_ok || (req_q.write ? (result != RESULT_OK) : read_error);
        rsp_rdata_q <= req_q.write ? '0 : rdata;
        if (req_q.write && owner_ok) begin
          if ((addr == REG_START_LO) && (result == RESULT_OK)) begin
            start_lo_q[part] <= req_q.wdata;
          end
        end
      end
      for (int p = 0; p < 2; p++) begin
        if (soft_reset_i[p]) begin
          start_lo_q[p] <= '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Result words
  // ---------------------------------------------------------------------------
  // The words are kept in a RAM with a valid bit per channel in flops, so they
  // read as zero after core reset.
  logic result_write;
  logic result_read;

  assign result_write = effect && req_q.write && owner_ok;
  assign result_read  = (state_q == HOST_DECODE) && !req_q.write && (addr == REG_RESULT);

  sn_ram_sp #(
      .WORDS(NUM_CHANNELS),
      .WIDTH(RESULT_W)
  ) u_result (
      .clk_i  (clk_i),
      .req_i  (result_write || result_read),
      .we_i   (result_write),
      .addr_i (chan),
      .wdata_i({result_check, addr, 4'd0, result}),
      .wmask_i('1),
      .rdata_o(result_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= '0;
      target_valid_q <= '0;
    end else begin
      for (int c = 0; c < C; c++) begin
        if (result_write && hit_q[c]) begin
          result_valid_q[c] <= 1'b1;
        end
        if (cmd_req_o && cmd_we_o && (state_q == HOST_EFFECT) && hit_q[c]) begin
          target_valid_q[c] <= 1'b1;
        end
      end
    end
  end

  assign chan_rsp_o.ready = accept;
  assign chan_rsp_o.valid = rsp_valid_q;
  assign chan_rsp_o.error = rsp_error_q;
  assign chan_rsp_o.rdata = rsp_rdata_q;

  // Registered, because it leaves the unit for the register pages
  logic [1:0] soft_reset_idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      soft_reset_idle_q <= '1;
    end else begin
      for (int p = 0; p < 2; p++) begin
        soft_reset_idle_q[p] <= !soft_rise_i[p] && !(!idle && (req_q.part == sn_part_e'(p)));
      end
    end
  end

  assign soft_reset_idle_o = soft_reset_idle_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT(ReadyOnlyWhenAsked, chan_rsp_o.ready |-> chan_req_i.valid)
  `SN_ASSERT(RequestHeldWhileOpen, !idle |-> req_q.valid)
  `SN_ASSERT(ResponseAfterRequest, chan_rsp_o.valid |-> $past(effect))
  `SN_ASSERT(NoRequestInSoftReset, chan_rsp_o.ready |-> !soft_reset_i[chan_req_i.part])
  `SN_ASSERT(EffectNotBlocked, effect && !access_effect |-> !blocked)
  `SN_ASSERT(OpOnlyWhenReleased, op_o.valid |-> !(|release_pending_i))
  `SN_ASSERT(ResultReadBeforeEffect, result_read |-> !effect)

endmodule
