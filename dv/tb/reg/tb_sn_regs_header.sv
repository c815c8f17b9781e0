// =============================================================================
// tb_sn_regs_header.sv : C register header against the offset package
// =============================================================================
`timescale 1ns / 1ps

module tb_sn_regs_header;

  import sn_pkg::*;
  import sn_reg_pkg::*;
  import sn_ctx_pkg::cmd_from_words;
  import sn_ctx_pkg::sn_ctx_cmd_t;
  import sn_ctx_pkg::CMD_WORDS;
  import sn_ctx_pkg::CMD_W;

  import "DPI-C" function int sn_regs_count();
  import "DPI-C" function string sn_regs_name(input int index);
  import "DPI-C" function int sn_regs_value(input int index);

  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned expected[string];
  int unsigned entries;

  // Interrupt bit of one sn_events_t field, found by setting only that field
  function automatic int unsigned event_bit(string field);
    sn_events_t events;
    events = '0;
    case (field)
      "access_error":    events.access_error = 1'b1;
      "cadence_error":   events.cadence_error = 1'b1;
      "time_mark":       events.time_mark = 1'b1;
      "ring_overrun":    events.ring_overrun = 1'b1;
      "deadline_miss":   events.deadline_miss = 1'b1;
      "command_late":    events.command_late = 1'b1;
      "stale_drop":      events.stale_drop = 1'b1;
      "dma_ring_full":   events.dma_ring_full = 1'b1;
      "dma_error":       events.dma_error = 1'b1;
      "soft_reset_done": events.soft_reset_done = 1'b1;
      "acq_done":        events.acq_done = 1'b1;
      default:           events.snapshot_done = 1'b1;
    endcase
    return 32'(events);
  endfunction

  // Channel block byte offset of a channel state store register word
  function automatic int unsigned chan_offset(logic [CHAN_REG_W-1:0] word);
    return 4 * int'(word);
  endfunction

  // Staging word of a command field, found by decoding one filled word at a time
  function automatic int unsigned command_word(string field);
    for (int k = 0; k < CMD_WORDS; k++) begin
      logic        [CMD_W-1:0] words;
      sn_ctx_cmd_t             cmd;
      words           = '0;
      words[32*k+:32] = '1;
      cmd             = cmd_from_words(words);
      case (field)
        "carr_rate":  if (cmd.carr_rate != 0) return k;
        "code_rate":  if (cmd.code_rate != 0) return k;
        "carr_phase": if (cmd.carr_phase != 0) return k;
        default:      ;
      endcase
    end
    $error("no staging word decodes to %s", field);
    return 0;
  endfunction

  initial begin
    expected["ID_VALUE"] = ID_VALUE;
    expected["VERSION_VALUE"] = VERSION_VALUE;
    expected["REG_ID"] = REG_ID;
    expected["REG_VERSION"] = REG_VERSION;
    expected["REG_BUILD"] = REG_BUILD;
    expected["REG_PARTITION"] = REG_PARTITION;
    expected["REG_TICK_LO"] = REG_TICK_LO;
    expected["REG_TICK_HI"] = REG_TICK_HI;
    expected["REG_OWNERSHIP"] = REG_OWNERSHIP;
    expected["REG_IRQ_STATUS"] = REG_IRQ_STATUS;
    expected["REG_IRQ_ENABLE"] = REG_IRQ_ENABLE;
    expected["REG_IRQ_PENDING"] = REG_IRQ_PENDING;
    expected["REG_SOFT_RESET"] = REG_SOFT_RESET;
    expected["REG_ACCESS_ERRORS"] = REG_ACCESS_ERRORS;
    expected["REG_MEAS_CTRL"] = REG_MEAS_CTRL;
    expected["REG_MEAS_INTERVAL"] = REG_MEAS_INTERVAL;
    expected["REG_MEAS_TICK_LO"] = REG_MEAS_TICK_LO;
    expected["REG_MEAS_TICK_HI"] = REG_MEAS_TICK_HI;
    expected["REG_PPS_CTRL"] = REG_PPS_CTRL;
    expected["REG_PPS_PERIOD"] = REG_PPS_PERIOD;
    expected["REG_PPS_WIDTH"] = REG_PPS_WIDTH;
    expected["REG_PPS_TICK_LO"] = REG_PPS_TICK_LO;
    expected["REG_PPS_TICK_HI"] = REG_PPS_TICK_HI;
    expected["REG_TM_CTRL"] = REG_TM_CTRL;
    expected["REG_TM_STATUS"] = REG_TM_STATUS;
    expected["REG_TM_LOST"] = REG_TM_LOST;
    expected["REG_TM_TICK_LO"] = REG_TM_TICK_LO;
    expected["REG_TM_TICK_HI"] = REG_TM_TICK_HI;
    expected["REG_TM_SAMPLE_LO(0)"] = REG_TM_SAMPLE;
    expected["REG_TM_SAMPLE_HI(3)"] = REG_TM_SAMPLE + 3 * TM_SAMPLE_STRIDE + 4;
    expected["REG_DUMP_BASE_LO"] = REG_DUMP_BASE_LO;
    expected["REG_DUMP_BASE_HI"] = REG_DUMP_BASE_HI;
    expected["REG_DUMP_SIZE"] = REG_DUMP_SIZE;
    expected["REG_DUMP_CTRL"] = REG_DUMP_CTRL;
    expected["REG_DUMP_WIDX"] = REG_DUMP_WIDX;
    expected["REG_DUMP_RIDX"] = REG_DUMP_RIDX;
    expected["REG_DUMP_DROPS"] = REG_DUMP_DROPS;
    expected["REG_DUMP_STATUS"] = REG_DUMP_STATUS;
    expected["REG_PEAK_BASE_LO"] = REG_PEAK_BASE_LO;
    expected["REG_PEAK_BASE_HI"] = REG_PEAK_BASE_HI;
    expected["REG_PEAK_SIZE"] = REG_PEAK_SIZE;
    expected["REG_PEAK_CTRL"] = REG_PEAK_CTRL;
    expected["REG_PEAK_WIDX"] = REG_PEAK_WIDX;
    expected["REG_PEAK_RIDX"] = REG_PEAK_RIDX;
    expected["REG_PEAK_DROPS"] = REG_PEAK_DROPS;
    expected["REG_PEAK_STATUS"] = REG_PEAK_STATUS;
    expected["REG_ACQ_TAG"] = REG_ACQ_TAG;
    expected["REG_ACQ_SNAPSHOT_LO"] = REG_ACQ_SNAPSHOT_LO;
    expected["REG_ACQ_SNAPSHOT_HI"] = REG_ACQ_SNAPSHOT_HI;
    expected["REG_ACQ_SNAPSHOT_BEATS"] = REG_ACQ_SNAPSHOT_BEATS;
    expected["REG_ACQ_CODE"] = REG_ACQ_CODE;
    expected["REG_ACQ_CODE_LENGTH"] = REG_ACQ_CODE_LENGTH;
    expected["REG_ACQ_MODE"] = REG_ACQ_MODE;
    expected["REG_ACQ_CARRIER_RATE"] = REG_ACQ_CARRIER_RATE;
    expected["REG_ACQ_RESAMPLE_RATE"] = REG_ACQ_RESAMPLE_RATE;
    expected["REG_ACQ_CODE_RATE"] = REG_ACQ_CODE_RATE;
    expected["REG_ACQ_DOPPLER"] = REG_ACQ_DOPPLER;
    expected["REG_ACQ_BINS"] = REG_ACQ_BINS;
    expected["REG_ACQ_THRESHOLD"] = REG_ACQ_THRESHOLD;
    expected["REG_ACQ_SUBMIT"] = REG_ACQ_SUBMIT;
    expected["REG_ACQ_STATUS"] = REG_ACQ_STATUS;
    expected["REG_ACQ_ACCEPTED"] = REG_ACQ_ACCEPTED;
    expected["REG_ACQ_REFUSED"] = REG_ACQ_REFUSED;
    expected["REG_ACQ_BINS_SERVED"] = REG_ACQ_BINS_SERVED;
    expected["REG_ACQ_JOBS_DONE"] = REG_ACQ_JOBS_DONE;
    expected["REG_SNAP_BASE_LO"] = REG_SNAP_BASE_LO;
    expected["REG_SNAP_BASE_HI"] = REG_SNAP_BASE_HI;
    expected["REG_SNAP_SIZE"] = REG_SNAP_SIZE;
    expected["REG_SNAP_CTRL"] = REG_SNAP_CTRL;
    expected["REG_SNAP_WIDX"] = REG_SNAP_WIDX;
    expected["REG_SNAP_RIDX"] = REG_SNAP_RIDX;
    expected["REG_SNAP_DROPS"] = REG_SNAP_DROPS;
    expected["REG_SNAP_STATUS"] = REG_SNAP_STATUS;
    expected["REG_CAPTURE_CTRL"] = REG_CAPTURE_CTRL;
    expected["REG_CAPTURE_START_LO"] = REG_CAPTURE_START_LO;
    expected["REG_CAPTURE_START_HI"] = REG_CAPTURE_START_HI;
    expected["REG_CAPTURE_LENGTH"] = REG_CAPTURE_LENGTH;
    expected["REG_CAPTURE_STATUS"] = REG_CAPTURE_STATUS;
    expected["REG_CAPTURE_COUNT"] = REG_CAPTURE_COUNT;
    expected["REG_CAPTURE_BUFFER_LO"] = REG_CAPTURE_BUFFER_LO;
    expected["REG_CAPTURE_BUFFER_HI"] = REG_CAPTURE_BUFFER_HI;
    expected["REG_DMA_STALE"] = REG_DMA_STALE;
    expected["REG_PEEK_WORD_LO"] = REG_PEEK_WORD_LO;
    expected["REG_PEEK_WORD_HI"] = REG_PEEK_WORD_HI;
    expected["REG_PEEK_CTRL"] = REG_PEEK_CTRL;
    expected["REG_PEEK_STATUS"] = REG_PEEK_STATUS;
    expected["REG_PEEK_BLANK"] = REG_PEEK_BLANK;
    expected["REG_PEEK_DATA(0)"] = REG_PEEK_DATA;
    expected["REG_PEEK_DATA(15)"] = REG_PEEK_DATA + 15 * 4;
    expected["REG_BAND(0)"] = REG_BAND_BASE;
    expected["REG_BAND(3)"] = REG_BAND_BASE + 3 * BAND_STRIDE;
    expected["BAND_FE_CTRL"] = BAND_FE_CTRL;
    expected["BAND_FE_AGC_TARGET"] = BAND_FE_AGC_TARGET;
    expected["BAND_FE_CMD"] = BAND_FE_CMD;
    expected["BAND_IM_CTRL"] = BAND_IM_CTRL;
    expected["BAND_IM_TARGET"] = BAND_IM_TARGET;
    expected["BAND_IM_BLANK"] = BAND_IM_BLANK;
    expected["BAND_IM_NOTCH(1)"] = BAND_IM_NOTCH + 4;
    expected["BAND_IM_BLANK_COUNT"] = BAND_IM_BLANK_COUNT;
    expected["BAND_IM_NOTCH_STATUS(1)"] = BAND_IM_NOTCH_STATUS + 4;
    expected["BAND_FE_STATUS"] = BAND_FE_STATUS;
    expected["BAND_SAMPLE_INDEX_LO"] = BAND_SAMPLE_LO;
    expected["BAND_SAMPLE_INDEX_HI"] = BAND_SAMPLE_HI;
    expected["BAND_RING_WIDX_LO"] = BAND_RING_WIDX_LO;
    expected["BAND_RING_WIDX_HI"] = BAND_RING_WIDX_HI;
    expected["BAND_HIST_I(0)"] = BAND_HIST_I;
    expected["BAND_HIST_Q(15)"] = BAND_HIST_Q + 15 * 4;
    expected["REG_CHAN(0,0)"] = REG_CHAN_BASE;
    expected["REG_CHAN(127,255)"] = REG_CHAN_BASE + 127 * CHAN_STRIDE + 255 * 4;
    expected["REG_CODE_ADDR"] = REG_CODE_ADDR;
    expected["REG_CODE_DATA_LO"] = REG_CODE_DATA_LO;
    expected["REG_CODE_DATA_HI"] = REG_CODE_DATA_HI;
    expected["CODE_ADDR_PILOT"] = 1 << CODE_ADDR_PILOT;
    expected["CODE_ADDR_WORD"] = (1 << CODE_ADDR_W) - 1;

    // Channel block words from the channel state store's own constants
    expected["CHAN_BASE(127)"] = REG_CHAN_BASE + 127 * CHAN_STRIDE;
    expected["CHAN_CFG(0)"] = chan_offset(sn_ctx_pkg::REG_CFG_LAST + 1 - CHAN_CFG_WORDS);
    expected["CHAN_CFG(63)"] = chan_offset(sn_ctx_pkg::REG_CFG_LAST);
    expected["CHAN_CMD_FLAGS"] = chan_offset(sn_ctx_pkg::REG_CMD_FLAGS);
    expected["CHAN_CMD_CARR_RATE"] =
        chan_offset(sn_ctx_pkg::REG_CMD_FLAGS + CHAN_REG_W'(command_word("carr_rate")));
    expected["CHAN_CMD_CODE_RATE"] =
        chan_offset(sn_ctx_pkg::REG_CMD_FLAGS + CHAN_REG_W'(command_word("code_rate")));
    expected["CHAN_CMD_CARR_PHASE"] =
        chan_offset(sn_ctx_pkg::REG_CMD_FLAGS + CHAN_REG_W'(command_word("carr_phase")));
    expected["CHAN_CMD_SLEW"] = chan_offset(sn_ctx_pkg::REG_CMD_LAST);
    expected["CHAN_CMD_COMMIT"] = chan_offset(sn_ctx_pkg::REG_CMD_COMMIT);
    expected["CHAN_ALLOC"] = chan_offset(sn_ctx_pkg::REG_ALLOC);
    expected["CHAN_START_LO"] = chan_offset(sn_ctx_pkg::REG_START_LO);
    expected["CHAN_START"] = chan_offset(sn_ctx_pkg::REG_START);
    expected["CHAN_STOP"] = chan_offset(sn_ctx_pkg::REG_STOP);
    expected["CHAN_FREE"] = chan_offset(sn_ctx_pkg::REG_FREE);
    expected["CHAN_STATUS"] = chan_offset(sn_ctx_pkg::REG_STATUS);
    expected["CHAN_RESULT"] = chan_offset(sn_ctx_pkg::REG_RESULT);
    expected["CHAN_GEN"] = chan_offset(sn_ctx_pkg::REG_GEN);
    expected["CHAN_EPOCH"] = chan_offset(sn_ctx_pkg::REG_EPOCH);
    expected["CHAN_CMD_EPOCH"] = chan_offset(sn_ctx_pkg::REG_CMD_EPOCH);
    expected["CHAN_FLAGS"] = chan_offset(sn_ctx_pkg::REG_FLAGS);
    expected["CHAN_LANE_LOAD(0)"] = chan_offset(sn_ctx_pkg::REG_LANE_LOAD);
    expected["CHAN_LANE_LOAD(3)"] = chan_offset(sn_ctx_pkg::REG_LANE_LOAD + 8'd3);
    expected["CHAN_STALE_COUNT"] = chan_offset(sn_ctx_pkg::REG_STALE_COUNT);
    expected["CHAN_LATE_COUNT"] = chan_offset(sn_ctx_pkg::REG_LATE_COUNT);
    expected["CHAN_MISS_COUNT"] = chan_offset(sn_ctx_pkg::REG_MISS_COUNT);
    expected["LOCK_CTRL"] = LOCK_CTRL;
    expected["LOCK_ERRORS"] = LOCK_ERRORS;
    expected["LOCK_BAND_OWNER"] = LOCK_BAND_OWNER;
    expected["LOCK_PPS_OWNER"] = LOCK_PPS_OWNER;
    expected["LOCK_MEAS_OWNER"] = LOCK_MEAS_OWNER;
    expected["LOCK_CODE_SPLIT_DATA"] = LOCK_CODE_SPLIT_D;
    expected["LOCK_CODE_SPLIT_PILOT"] = LOCK_CODE_SPLIT_P;
    expected["LOCK_ACQ_WEIGHT"] = LOCK_ACQ_WEIGHT;
    expected["LOCK_WINDOW_BASE_LO(0)"] = LOCK_WINDOW_BASE;
    expected["LOCK_WINDOW_BASE_HI(0)"] = LOCK_WINDOW_BASE + 4;
    expected["LOCK_WINDOW_SIZE_LO(1)"] = LOCK_WINDOW_BASE + WINDOW_STRIDE + 8;
    expected["LOCK_WINDOW_SIZE_HI(1)"] = LOCK_WINDOW_BASE + WINDOW_STRIDE + 12;
    expected["LOCK_REGULATOR(0)"] = LOCK_REGULATOR;
    expected["LOCK_REGULATOR(2)"] = LOCK_REGULATOR + 8;
    expected["LOCK_REGULATOR_B(0)"] = LOCK_REGULATOR_B;
    expected["LOCK_REGULATOR_B(2)"] = LOCK_REGULATOR_B + 8;
    expected["LOCK_LANE_OWNER(3)"] = LOCK_LANE_OWNER + 12;
    expected["LOCK_LANE_SHARE(3)"] = LOCK_LANE_SHARE + 12;
    expected["LOCK_CHAN_ASSIGN(127)"] = LOCK_CHAN_ASSIGN + 127 * 4;
    expected["IRQ_ACCESS_ERROR"] = event_bit("access_error");
    expected["IRQ_CADENCE_ERROR"] = event_bit("cadence_error");
    expected["IRQ_TIME_MARK"] = event_bit("time_mark");
    expected["IRQ_RING_OVERRUN"] = event_bit("ring_overrun");
    expected["IRQ_DEADLINE_MISS"] = event_bit("deadline_miss");
    expected["IRQ_COMMAND_LATE"] = event_bit("command_late");
    expected["IRQ_STALE_DROP"] = event_bit("stale_drop");
    expected["IRQ_DMA_RING_FULL"] = event_bit("dma_ring_full");
    expected["IRQ_DMA_ERROR"] = event_bit("dma_error");
    expected["IRQ_SOFT_RESET_DONE"] = event_bit("soft_reset_done");
    expected["IRQ_ACQ_DONE"] = event_bit("acq_done");
    expected["IRQ_SNAPSHOT_DONE"] = event_bit("snapshot_done");
    expected["LANE_OWNER_A"] = LANE_OWNER_A;
    expected["LANE_OWNER_B"] = LANE_OWNER_B;
    expected["LANE_OWNER_SHARED"] = LANE_OWNER_SHARED;
    expected["LANE_OWNER_NONE"] = LANE_OWNER_NONE;
    expected["RECORD_BYTES"] = RECORD_BYTES;

    // Every header entry has a package value and matches it
    entries = expected.num();
    for (int i = 0; i < sn_regs_count(); i++) begin
      string       name;
      int unsigned value;
      name  = sn_regs_name(i);
      value = sn_regs_value(i);
      checks++;
      if (!expected.exists(name)) begin
        errors++;
        $error("header entry %s has no package value", name);
      end else if (expected[name] != value) begin
        errors++;
        $error("%s: header 0x%05x, package 0x%05x", name, value, expected[name]);
      end else begin
        expected.delete(name);
      end
    end

    // And every package value was found in the header
    foreach (expected[name]) begin
      errors++;
      $error("package value %s missing from the header", name);
    end

    $display("checks %0d, errors %0d", checks, errors);
    if (errors == 0 && checks == entries && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d package values, %0d header entries compared", entries, checks);
    end
    $finish;
  end

endmodule
