// =============================================================================
// sn_ctx_check.sv : start and commit checks of the channel block
// =============================================================================
`include "sn_assert.svh"

module sn_ctx_check
  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_sched_pkg::*;
  import sn_ctx_pkg::*;
  import sn_cs_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic          [CODE_ADDR_W-1:0] split_data_i,
    input  logic          [CODE_ADDR_W-1:0] split_pilot_i,
    input  sn_part_e                        part_i,
    input  logic                            start_i,
    input  logic                            commit_i,
    input  logic          [ BAND_IDX_W-1:0] band_i,
    input  logic                            capture_i,
    input  logic          [            3:0] capture_beat_i,
    input  logic          [ CTX_BEAT_W-1:0] cfg_rdata_i,
    // Only the flag and target words of the command bank are checked.
    // verilator lint_off UNUSEDSIGNAL
    input  logic          [      CMD_W-1:0] cmd_rdata_i,
    input  logic          [      SET_W-1:0] set_rdata_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                            check_i,
    input  logic                            step_i,
    output logic                            done_o,
    output sn_cs_status_e                   cs_status_o,
    output logic                            pair_gen_o,
    output logic                            rate_ok_o,
    output logic                            staged_rate_ok_o,
    output logic                            dump_staged_o,
    output logic                            interval_ok_o,
    output logic                            switch_start_ok_o,
    output logic                            switch_commit_ok_o,
    output logic                            target_zero_o
);

  // ---------------------------------------------------------------------------
  // Captured configuration
  // ---------------------------------------------------------------------------
  logic          [      CS_CFG_W-1:0] code_words_q;
  logic          [               1:0] epoch_gen_q;
  logic                               sec_align_q;
  logic                               sec_wait_q;
  logic          [              31:0] code_rate_q;
  logic          [DUMP_PERIODS_W-1:0] dump_periods_q;
  logic                               dump_staged_q;
  logic                               sync_staged_q;
  logic          [      CS_SEC_W-1:0] sync_length_q;
  logic                               staged_rate_set_q;
  logic          [              31:0] staged_rate_q;
  logic          [              31:0] target_q;

  always_ff @(posedge clk_i) begin
    if (capture_i) begin
      for (int b = 0; b < CHAN_CFG_BEATS; b++) begin
        if (capture_beat_i == 4'(b)) begin
          if (b >= CS_CFG_FIRST_BEAT) begin
            code_words_q[CTX_BEAT_W*(b-CS_CFG_FIRST_BEAT)+:CTX_BEAT_W] <= cfg_rdata_i;
          end
          if (b == 0) begin
            epoch_gen_q    <= cfg_rdata_i[32*LANE_WORD_MODE+12+:2];
            sec_align_q    <= cfg_rdata_i[32*LANE_WORD_MODE+16];
            sec_wait_q     <= cfg_rdata_i[32*LANE_WORD_MODE+SEC_WAIT_BIT];
            code_rate_q    <= cfg_rdata_i[32*LANE_WORD_CODE_RATE+:32];
            dump_periods_q <= cfg_rdata_i[32*LANE_WORD_DUMP+:DUMP_PERIODS_W];
            dump_staged_q  <= commit_i && set_rdata_i[SET_MASK_LSB+SET_DUMP];
            sync_staged_q  <= commit_i && set_rdata_i[SET_MASK_LSB+SET_LOOP];
            sync_length_q  <= set_rdata_i[32*SET_LOOP+SYNC_LENGTH_LSB+:CS_SEC_W];
            // A commit checks the staged dump interval in place of the stored one
            if (commit_i && set_rdata_i[SET_MASK_LSB+SET_DUMP]) begin
              dump_periods_q <= set_rdata_i[32*SET_DUMP+:DUMP_PERIODS_W];
            end
          end
          // Sync length M of loop word 8, staged or stored
          if ((b == LANE_WORD_LOOP / 8) && !sync_staged_q) begin
            sync_length_q <= cfg_rdata_i[32*(LANE_WORD_LOOP%8)+SYNC_LENGTH_LSB+:CS_SEC_W];
          end
        end
      end
      if (capture_beat_i == 4'(CS_CFG_FIRST_BEAT)) begin
        staged_rate_set_q <= cmd_rdata_i[1];
        staged_rate_q     <= cmd_rdata_i[64+:32];
        target_q          <= cmd_rdata_i[32*CMD_TARGET+:32];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Shortest epoch
  // ---------------------------------------------------------------------------
  // Dump periods of the epoch generator, cut by secondary edges when aligned
  sn_cs_cfg_t                      code_cfg;
  logic          [    CS_CHIP_W:0] epoch_length;
  logic       [DUMP_PERIODS_W-1:0] epoch_periods;
  logic          [   CS_SEC_W-1:0] secondary;
  logic          [           15:0] samples_ms;

  assign code_cfg     = sn_cs_decode(code_words_q);
  assign secondary    = code_cfg.gen[epoch_gen_q].sec_length;
  assign epoch_length = (code_cfg.interleave && !epoch_gen_q[1]) ?
      {code_cfg.gen[epoch_gen_q].period, 1'b0} : {1'b0, code_cfg.gen[epoch_gen_q].period};
  assign samples_ms   = (BAND_RATE_DIV[band_i] == 2) ? 16'(SAMPLES_MS_R2) : 16'(SAMPLES_MS_R4);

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
  // Code, rate and switch checks
  // ---------------------------------------------------------------------------
  sn_cs_status_e cs_status_q;
  logic          rate_ok_q;
  logic          pair_gen_q;
  logic          switch_shape_ok_q;
  logic          switch_periods_ok_q;

  // Every generator with a secondary code keeps the epoch generator's period
  function automatic logic switch_shape_ok(input sn_cs_cfg_t cfg, input logic [1:0] gen);
    logic ok;
    ok = !cfg.interleave;
    for (int g = 0; g < CS_GENS; g++) begin
      if ((cfg.gen[g].mode != CS_MODE_OFF) && (cfg.gen[g].sec_length > CS_SEC_W'(1)) &&
          (cfg.gen[g].period != cfg.gen[gen].period)) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  always_ff @(posedge clk_i) begin
    if (check_i) begin
      cs_status_q         <= sn_cs_check(code_cfg, part_i, split_data_i, split_pilot_i);
      rate_ok_q           <= sn_cs_rate_ok(code_rate_q);
      pair_gen_q          <= code_cfg.interleave && (epoch_gen_q == 2'd1);
      switch_shape_ok_q   <= switch_shape_ok(code_cfg, epoch_gen_q);
      switch_periods_ok_q <= dump_periods_q <= DUMP_PERIODS_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Sequenced arithmetic
  // ---------------------------------------------------------------------------
  // K L and R_p S_ms are formed by shift and add, one multiplier bit per cycle,
  // over the 16 bits of S_ms, for a START and for a commit with a staged word 6
  // or 8. M mod S of every generator is formed by shift and subtract in the
  // first CS_SEC_W of these steps.
  logic                                interval_run;
  logic [     INTERVAL_STEP_W:0]       step_q;
  logic [  DUMP_PERIODS_W-1:0]         periods_shift_q;
  logic [INTERVAL_CHIPS_W-1:0]         length_shift_q;
  logic [INTERVAL_CHIPS_W-1:0]         chips_sum_q;
  logic [                15:0]         samples_shift_q;
  logic [INTERVAL_LIMIT_W-1:0]         rate_shift_q;
  logic [INTERVAL_LIMIT_W-1:0]         limit_sum_q;
  logic                                interval_ok_q;
  logic [        CS_SEC_W-1:0]         sync_shift_q;
  logic [         CS_GENS-1:0][CS_SEC_W-1:0] sync_remainder_q;
  logic [         CS_GENS-1:0][CS_SEC_W:0]   sync_partial;
  logic [         CS_GENS-1:0][CS_SEC_W:0]   sync_next;

  assign interval_run = start_i || (commit_i && (dump_staged_q || sync_staged_q));
  assign done_o       = !interval_run || (step_q == (INTERVAL_STEP_W + 1)'(16));

  always_comb begin
    for (int g = 0; g < CS_GENS; g++) begin
      sync_partial[g] = {sync_remainder_q[g], sync_shift_q[CS_SEC_W-1]};
      sync_next[g]    = sync_partial[g];
      if (sync_partial[g] >= {1'b0, code_cfg.gen[g].sec_length}) begin
        sync_next[g] = sync_partial[g] - {1'b0, code_cfg.gen[g].sec_length};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else if (check_i) begin
      step_q <= '0;
    end else if (step_i && !done_o) begin
      step_q <= step_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_i) begin
      periods_shift_q  <= epoch_periods;
      length_shift_q   <= INTERVAL_CHIPS_W'(epoch_length);
      chips_sum_q      <= '0;
      samples_shift_q  <= samples_ms;
      rate_shift_q     <= INTERVAL_LIMIT_W'(code_rate_q);
      limit_sum_q      <= '0;
      sync_shift_q     <= sync_length_q;
      sync_remainder_q <= '0;
    end else if (step_i && !done_o) begin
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
      if (step_q < (INTERVAL_STEP_W + 1)'(CS_SEC_W)) begin
        sync_shift_q <= sync_shift_q << 1;
        for (int g = 0; g < CS_GENS; g++) begin
          sync_remainder_q[g] <= sync_next[g][CS_SEC_W-1:0];
        end
      end
    end
    if (step_i && done_o) begin
      interval_ok_q <= {chips_sum_q, 32'd0} >= (INTERVAL_CHIPS_W + 32)'(limit_sum_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Outcomes
  // ---------------------------------------------------------------------------
  // A secondary length above 1 must divide a sync length that is not zero
  logic switch_divides_ok;

  always_comb begin
    switch_divides_ok = 1'b1;
    for (int g = 0; g < CS_GENS; g++) begin
      if ((code_cfg.gen[g].mode != CS_MODE_OFF) && (code_cfg.gen[g].sec_length > CS_SEC_W'(1)) &&
          ((sync_remainder_q[g] != '0) || (sync_length_q == '0))) begin
        switch_divides_ok = 1'b0;
      end
    end
  end

  assign cs_status_o        = cs_status_q;
  assign pair_gen_o         = pair_gen_q;
  assign rate_ok_o          = rate_ok_q;
  assign staged_rate_ok_o   = !staged_rate_set_q || sn_cs_rate_ok(staged_rate_q);
  assign dump_staged_o      = dump_staged_q;
  assign interval_ok_o      = interval_ok_q;
  assign switch_start_ok_o  = !sec_wait_q ||
      (switch_shape_ok_q && switch_periods_ok_q && switch_divides_ok);
  assign switch_commit_ok_o = !sec_wait_q || !sync_staged_q || switch_divides_ok;
  assign target_zero_o      = target_q == '0;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT(StepsBounded, step_q <= (INTERVAL_STEP_W + 1)'(16))
  `SN_ASSERT(CheckBeforeSteps, check_i |-> !step_i)

endmodule
