// =============================================================================
// sn_ctx_decode.sv : channel block word decode and result codes
// =============================================================================
`include "sn_assert.svh"

module sn_ctx_decode
  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_sched_pkg::*;
  import sn_ctx_pkg::*;
  import sn_cs_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Only the write, address and channel fields of the request are used here.
    // verilator lint_off UNUSEDSIGNAL
    input  sn_chan_req_t                   req_i,
    // verilator lint_on UNUSEDSIGNAL
    input  sn_chan_state_e                 chan_state_i,
    input  sn_cmd_state_e                  cmd_state_i,
    input  logic                           owner_ok_i,
    input  logic                           inflight_i,
    input  logic                           query_late_i,
    input  logic           [   SIDX_W-1:0] start_sample_i,
    input  logic           [   SIDX_W-1:0] chan_widx_i,
    input  sn_cs_status_e                  cs_status_i,
    input  logic                           pair_gen_i,
    input  logic                           rate_ok_i,
    input  logic                           staged_rate_ok_i,
    input  logic                           dump_staged_i,
    input  logic                           interval_ok_i,
    input  logic                           switch_start_ok_i,
    input  logic                           switch_commit_ok_i,
    input  logic                           alloc_band_ok_i,
    input  logic                           alloc_lane_ok_i,
    input  logic                           alloc_load_ok_i,
    input  logic                           alloc_share_ok_i,
    input  logic                           alloc_slot_ok_i,
    output logic                           is_cfg_o,
    output logic                           is_set_o,
    output logic                           is_cmd_o,
    output logic                           is_target_o,
    output logic                           is_commit_o,
    output logic                           is_mapped_o,
    output logic           [LANE_IDX_W-1:0] load_lane_o,
    output logic                           decode_effect_o,
    output sn_result_e                     result_o,
    output logic           [          2:0] result_check_o
);

  logic [CHAN_REG_W-1:0] addr;

  assign addr = req_i.addr;

  // ---------------------------------------------------------------------------
  // Word decode
  // ---------------------------------------------------------------------------
  logic is_cfg;
  logic is_set;
  logic is_cmd;
  logic is_target;
  logic is_commit;
  logic is_lane_load;
  logic is_mapped;
  logic is_writable;

  assign is_cfg       = addr <= REG_CFG_LAST;
  assign is_set       = is_set_word(addr);
  assign is_cmd       = (addr >= REG_CMD_FLAGS) && (addr <= REG_CMD_LAST);
  assign is_target    = !req_i.write && (addr == REG_CMD_EPOCH);
  assign is_commit    = addr == REG_CMD_COMMIT;
  assign is_lane_load = (addr >= REG_LANE_LOAD) && (32'(addr - REG_LANE_LOAD) < NUM_LANES);
  assign load_lane_o  = LANE_IDX_W'(addr - REG_LANE_LOAD);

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

  assign is_cfg_o    = is_cfg;
  assign is_set_o    = is_set;
  assign is_cmd_o    = is_cmd;
  assign is_target_o = is_target;
  assign is_commit_o = is_commit;
  assign is_mapped_o = is_mapped;

  // ---------------------------------------------------------------------------
  // Requests settled in the decode cycle
  // ---------------------------------------------------------------------------
  logic start_precheck_ok;
  logic commit_precheck_ok;

  assign start_precheck_ok = (chan_state_i == CHAN_STOPPED) && !inflight_i && owner_ok_i;
  assign commit_precheck_ok = (chan_state_i != CHAN_FREE) && (cmd_state_i == CMD_NONE) &&
      owner_ok_i;

  always_comb begin
    decode_effect_o = 1'b0;
    if (req_i.write) begin
      if (addr == REG_START) begin
        decode_effect_o = !start_precheck_ok;
      end else if (is_commit) begin
        decode_effect_o = !commit_precheck_ok;
      end else if (!is_cfg && !is_cmd) begin
        decode_effect_o = 1'b1;
      end
    end else if (!is_cfg && !is_cmd && !is_target && (addr != REG_RESULT)) begin
      decode_effect_o = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Result of a write
  // ---------------------------------------------------------------------------
  sn_chan_state_e chan_state;
  sn_cmd_state_e  chan_cmd_state;
  sn_result_e     result;
  sn_cs_status_e  cs_status;
  logic           staged_rate_ok;
  logic           dump_staged;
  logic           interval_ok;

  assign chan_state     = chan_state_i;
  assign chan_cmd_state = cmd_state_i;
  assign cs_status      = cs_status_i;
  assign staged_rate_ok = staged_rate_ok_i;
  assign dump_staged    = dump_staged_i;
  assign interval_ok    = interval_ok_i;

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
      else if (!staged_rate_ok) result = RESULT_RATE;
      else if (dump_staged && !interval_ok) result = RESULT_INTERVAL;
      else if (cs_status != CS_STATUS_OK) result = RESULT_CODE;
      else if (!switch_commit_ok_i) result = RESULT_CODE;
    end else begin
      case (addr)
        REG_ALLOC: begin
          if (chan_state != CHAN_FREE) result = RESULT_STATE;
          else if (!alloc_band_ok_i) result = RESULT_BAND;
          else if (!alloc_lane_ok_i) result = RESULT_LANE;
          else if (!alloc_load_ok_i) result = RESULT_LOAD;
          else if (!alloc_share_ok_i) result = RESULT_SHARE;
          else if (!alloc_slot_ok_i) result = RESULT_SLOTS;
        end
        REG_START: begin
          if (chan_state != CHAN_STOPPED) result = RESULT_STATE;
          else if (inflight_i) result = RESULT_BUSY;
          else if (start_sample_i < chan_widx_i) result = RESULT_PAST;
          else if (!interval_ok) result = RESULT_INTERVAL;
          else if (cs_status != CS_STATUS_OK) result = RESULT_CODE;
          else if (pair_gen_i) result = RESULT_CODE;
          else if (!switch_start_ok_i) result = RESULT_CODE;
          else if (!rate_ok_i) result = RESULT_RATE;
        end
        REG_STOP, REG_FREE: begin
          if (chan_state == CHAN_FREE) result = RESULT_STATE;
        end
        default: ;
      endcase
    end
  end

  assign result_o = result;

  // The lane takes CM/CL epochs from generator 0 only, so a pair timed by
  // generator 1 is refused with the MODE code check status.
  always_comb begin
    result_check_o = CS_STATUS_OK;
    if (result == RESULT_CODE) begin
      if (cs_status != CS_STATUS_OK) begin
        result_check_o = cs_status;
      end else if (pair_gen_i && !is_commit) begin
        result_check_o = CS_STATUS_MODE;
      end else begin
        result_check_o = CODE_CHECK_SWITCH;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT(TargetOnlyRead, is_target |-> !req_i.write)
  `SN_ASSERT(WritableIsMapped, is_writable |-> is_mapped)

endmodule
