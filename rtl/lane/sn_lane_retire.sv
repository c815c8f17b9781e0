// =============================================================================
// sn_lane_retire.sv : dump output and context write-back
// =============================================================================
`include "sn_assert.svh"

module sn_lane_retire
  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_cs_pkg::*;
  import sn_lane_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            end_valid_i,
    input  sn_lane_end_t                                    end_i,
    input  logic                                            result_valid_i,
    input  logic                                            result_dump_i,
    input  logic         [    NUM_TAPS-1:0][   2*ACC_W-1:0] result_acc_i,
    input  logic                                            result_saturated_i,
    input  logic         [    SCOUNT_W-1:0]                 result_count_i,
    input  logic                                            cs_start_i,
    input  logic                                            cs_save_valid_i,
    input  logic         [CS_CTX_BEATS-1:0][CTX_BEAT_W-1:0] cs_save_i,
    output logic                                            retire_free_o,
    output logic                                            dump_free_o,
    output sn_dump_t                                        dump_o,
    input  logic                                            dump_ready_i,
    output sn_wb_t                                          wb_o,
    input  logic                                            wb_ready_i,
    output sn_ctx_beat_t                                    wb_beat_o,
    input  logic                                            wb_beat_ready_i
);

  localparam int unsigned BEAT_W = $clog2(LANE_CTX_BEATS);

  typedef enum logic [2:0] {
    RET_IDLE,
    RET_COLLECT,
    RET_HEADER,
    RET_BEATS
  } ret_state_e;

  // ---------------------------------------------------------------------------
  // Retiring job
  // ---------------------------------------------------------------------------
  ret_state_e                                      state_q;
  sn_lane_end_t                                    end_q;
  logic                                            have_result_q;
  logic                                            wait_start_q;
  logic                                            save_next_q;
  logic                                            have_save_q;
  logic         [CS_CTX_BEATS-1:0][CTX_BEAT_W-1:0] save_q;
  logic         [      BEAT_W-1:0]                 beat_q;
  sn_lane_ctx_t                                    ctx_q;
  logic                                            dump_reserved_q;
  sn_dump_t                                        dump_q;

  logic                                            header_take;
  logic                                            beat_take;
  logic         [  LANE_CTX_W-1:0]                 wb_bits;

  assign header_take = wb_o.valid && wb_ready_i;
  assign beat_take   = wb_beat_o.valid && wb_beat_ready_i;

  // The accumulators, their flag and count always come with the job's result,
  // so the end record's copies of them are not taken.
  sn_lane_ctx_t end_ctx;

  always_comb begin
    end_ctx              = end_i.ctx;
    end_ctx.acc          = ctx_q.acc;
    end_ctx.saturated    = ctx_q.saturated;
    end_ctx.sample_count = ctx_q.sample_count;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= RET_IDLE;
      end_q           <= '0;
      have_result_q   <= 1'b0;
      wait_start_q    <= 1'b0;
      save_next_q     <= 1'b0;
      have_save_q     <= 1'b0;
      save_q          <= '0;
      beat_q          <= '0;
      ctx_q           <= '0;
      dump_reserved_q <= 1'b0;
      dump_q          <= '0;
    end else begin
      // Job end from the mask stage
      if (end_valid_i) begin
        state_q       <= RET_COLLECT;
        end_q         <= end_i;
        ctx_q         <= end_ctx;
        have_result_q <= 1'b0;
        wait_start_q  <= 1'b1;
        have_save_q   <= 1'b0;
        if (end_i.dump) begin
          dump_reserved_q <= 1'b1;
        end
      end

      // Code engine state of this job, saved by the start that follows its end
      save_next_q <= wait_start_q && cs_start_i;
      if (wait_start_q && cs_start_i) begin
        wait_start_q <= 1'b0;
      end
      if (save_next_q) begin
        save_q      <= cs_save_i;
        have_save_q <= 1'b1;
      end

      // Final accumulators
      if (result_valid_i && (state_q == RET_COLLECT)) begin
        have_result_q <= 1'b1;
        if (result_dump_i) begin
          ctx_q.acc            <= '0;
          ctx_q.saturated      <= 1'b0;
          ctx_q.sample_count   <= '0;
          dump_q.valid         <= 1'b1;
          dump_q.chan          <= end_q.chan;
          dump_q.gen           <= end_q.gen;
          dump_q.part          <= end_q.part;
          dump_q.lane          <= LANE_W'(LANE);
          dump_q.epoch         <= end_q.epoch;
          dump_q.mode          <= end_q.ctx.mode;
          dump_q.saturated     <= result_saturated_i;
          dump_q.deadline_miss <= end_q.deadline_miss;
          dump_q.overrun       <= end_q.overrun;
          dump_q.sample_count  <= result_count_i;
          dump_q.sec_on        <= (end_q.ctx.sec_index != SEC_HELD);
          dump_q.end_sample    <= end_q.end_sample;
          dump_q.acc           <= result_acc_i;
          dump_q.meas          <= end_q.meas;
        end else begin
          ctx_q.acc          <= result_acc_i;
          ctx_q.saturated    <= result_saturated_i;
          ctx_q.sample_count <= result_count_i;
        end
      end

      if (dump_q.valid && dump_ready_i) begin
        dump_q.valid    <= 1'b0;
        dump_reserved_q <= 1'b0;
      end

      // Header, then the five context beats. The header waits until the job's
      // dump has been taken, because the channel's busy bit clears with the
      // write-back and the tracking processor's busy bit only starts at the take.
      if ((state_q == RET_COLLECT) && have_result_q && have_save_q && !dump_q.valid) begin
        state_q <= RET_HEADER;
      end
      if (header_take) begin
        state_q <= RET_BEATS;
        beat_q  <= '0;
      end
      if (beat_take) begin
        beat_q <= beat_q + BEAT_W'(1);
        if (32'(beat_q) == LANE_CTX_BEATS - 1) begin
          state_q <= RET_IDLE;
        end
      end
    end
  end

  // The end record also carries fields used only on the mask side
  logic unused_end;

  assign unused_end = ^{end_q.tag, end_q.kind, end_q.dump, end_q.ctx.acc, end_q.ctx.saturated,
                        end_q.ctx.sample_count};

  assign retire_free_o = (state_q == RET_IDLE);
  assign dump_free_o = !dump_reserved_q;
  assign dump_o = dump_q;

  always_comb begin
    wb_o                  = '0;
    wb_o.valid            = (state_q == RET_HEADER);
    wb_o.chan             = end_q.chan;
    wb_o.gen              = end_q.gen;
    wb_o.lane             = LANE_W'(LANE);
    wb_o.next_start       = end_q.next_start;
    wb_o.next_epoch_start = end_q.next_epoch_start;
    wb_o.next_epoch       = end_q.next_epoch;
    wb_o.overrun          = end_q.overrun;
    wb_o.stopped          = end_q.stopped;
  end

  assign wb_bits = {save_q, LANE_STATE_W'(ctx_q)};

  always_comb begin
    wb_beat_o       = '0;
    wb_beat_o.valid = (state_q == RET_BEATS);
    wb_beat_o.kind  = BEAT_LANE;
    wb_beat_o.index = 4'(beat_q);
    wb_beat_o.last  = (32'(beat_q) == LANE_CTX_BEATS - 1);
    wb_beat_o.data  = wb_bits[CTX_BEAT_W*beat_q+:CTX_BEAT_W];
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `SN_ASSERT(a_end_only_free, end_valid_i |-> retire_free_o)
  `SN_ASSERT(a_dump_only_free, end_valid_i && end_i.dump |-> dump_free_o)
  `SN_ASSERT(a_save_present, save_next_q |-> cs_save_valid_i)
  `SN_ASSERT(a_result_once, result_valid_i |-> (state_q == RET_COLLECT) && !have_result_q)
  `SN_ASSERT_HANDSHAKE(a_dump_handshake, dump_o.valid, dump_ready_i, dump_o)
  `SN_ASSERT_HANDSHAKE(a_wb_handshake, wb_o.valid, wb_ready_i, wb_o)
  `SN_ASSERT_HANDSHAKE(a_wb_beat_handshake, wb_beat_o.valid, wb_beat_ready_i, wb_beat_o)
  `SN_ASSERT_KNOWN(a_state_known, state_q)

endmodule
