// =============================================================================
// sn_trk_copy.sv : loop settings copied from restore beats
// =============================================================================
`include "sn_assert.svh"

module sn_trk_copy
  import sn_pkg::*;
  import sn_build_pkg::*;
  import sn_trk_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  sn_job_t          [   NUM_LANES-1:0] job_i,
    input  sn_ctx_beat_t     [   NUM_LANES-1:0] restore_i,
    input  logic             [   NUM_LANES-1:0] restore_ready_i,
    input  logic             [NUM_CHANNELS-1:0] chan_busy_i,
    output sn_trk_loop_req_t                    req_o,
    input  logic                                ready_i
);

  localparam int unsigned LANE_SEL_W = (NUM_LANES > 1) ? $clog2(NUM_LANES) : 1;
  localparam int unsigned SEC_W_BITS = 100;

  // ---------------------------------------------------------------------------
  // Capture per lane
  // ---------------------------------------------------------------------------
  logic [NUM_LANES-1:0][    CHAN_W-1:0]             chan_q;
  logic [NUM_LANES-1:0][     GEN_W-1:0]             gen_q;
  logic [NUM_LANES-1:0][           1:0]             pilot_gen_q;
  logic [NUM_LANES-1:0][COPY_WORDS-1:0][WIDE_W-1:0] data_q;
  logic [NUM_LANES-1:0][COPY_WORDS-1:0]             pending_q;
  logic [NUM_LANES-1:0][COPY_WORDS-1:0]             pending_set;
  logic [NUM_LANES-1:0][COPY_WORDS-1:0]             pending_clear;
  logic [NUM_LANES-1:0]                             skip_q;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    logic                  beat_taken;
    logic [           3:0] beat_index;
    logic [           3:0] wanted_sec_beat;
    logic [           1:0] beat_pilot_gen;
    logic [CTX_BEAT_W-1:0] beat;
    logic [SEC_W_BITS-1:0] sec_half;

    assign beat_taken = restore_i[l].valid && restore_ready_i[l] && restore_i[l].kind == BEAT_CFG;
    assign beat_index = restore_i[l].index;
    assign beat = restore_i[l].data;
    assign beat_pilot_gen = beat[9:8];
    assign wanted_sec_beat = sec_beat(pilot_gen_q[l]);

    // Generators 0 and 2 keep their sec_bits in the low half of the beat, 1 and 3 in the high half
    assign sec_half = pilot_gen_q[l][0] ? beat[128+:SEC_W_BITS] : beat[0+:SEC_W_BITS];

    // A restore made while a dump of its channel is still in the processor is
    // not copied, so that dump is processed with the settings of its own epoch.
    // A later restore of the epoch copies the words instead.
    logic skip;

    assign skip = job_i[l].valid ? chan_busy_i[job_i[l].chan[CHAN_IDX_W-1:0]] : skip_q[l];

    always_comb begin
      pending_set[l] = '0;
      if (beat_taken && !skip) begin
        if (beat_index == 4'd0) begin
          pending_set[l][LW_SEEDS] = 1'b1;
        end
        if (beat_index == 4'd1) begin
          pending_set[l][LW_GAIN_K:LW_CTL] = '1;
        end
        if (beat_index == wanted_sec_beat && beat_index != 4'd0) begin
          pending_set[l][LW_SEC_HIGH:LW_SEC_LOW] = '1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (job_i[l].valid) begin
        chan_q[l] <= job_i[l].chan;
        gen_q[l]  <= job_i[l].gen;
      end
      if (beat_taken && beat_index == 4'd0) begin
        pilot_gen_q[l]      <= beat_pilot_gen;
        data_q[l][LW_SEEDS] <= {beat[3*32+:32], beat[1*32+:32]};
      end
      if (beat_taken && beat_index == 4'd1) begin
        data_q[l][LW_CTL]    <= beat[63:0];
        data_q[l][LW_GAIN_C] <= beat[127:64];
        data_q[l][LW_GAIN_F] <= beat[191:128];
        data_q[l][LW_GAIN_K] <= beat[255:192];
      end
      if (pending_set[l][LW_SEC_LOW]) begin
        data_q[l][LW_SEC_LOW]  <= sec_half[63:0];
        data_q[l][LW_SEC_HIGH] <= WIDE_W'(sec_half[SEC_W_BITS-1:64]);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_q[l] <= '0;
        skip_q[l]    <= 1'b0;
      end else begin
        pending_q[l] <= (pending_q[l] & ~pending_clear[l]) | pending_set[l];
        skip_q[l]    <= skip;
      end
    end

    `SN_ASSERT(NoOverwriteOfPending, (pending_set[l] & pending_q[l] & ~pending_clear[l]) == '0)
  end

  // ---------------------------------------------------------------------------
  // Writes, round robin over the lanes
  // ---------------------------------------------------------------------------
  // Lane counts are powers of two, so the lane index wraps by its width
  function automatic logic [LANE_SEL_W-1:0] lane_after(logic [LANE_SEL_W-1:0] lane,
                                                       logic [LANE_SEL_W-1:0] n);
    if (NUM_LANES == 1) begin
      return '0;
    end
    return lane + n;
  endfunction

  logic [ NUM_LANES-1:0] lane_pending;
  logic [LANE_SEL_W-1:0] turn_q;
  logic [LANE_SEL_W-1:0] pick;
  logic                  pick_valid;
  logic [LOOP_SEL_W-1:0] pick_word;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_pending
    assign lane_pending[l] = |pending_q[l];
  end

  // A request that was not taken is offered again unchanged, so that a word
  // picked for the port stays picked until the store takes it.
  logic                  held_q;
  logic [LANE_SEL_W-1:0] held_lane_q;
  logic [LOOP_SEL_W-1:0] held_word_q;

  always_comb begin
    pick       = turn_q;
    pick_valid = 1'b0;
    for (int n = NUM_LANES - 1; n >= 0; n--) begin
      logic [LANE_SEL_W-1:0] lane;
      lane = lane_after(turn_q, LANE_SEL_W'(n));
      if (lane_pending[lane]) begin
        pick       = lane;
        pick_valid = 1'b1;
      end
    end
    if (held_q) begin
      pick       = held_lane_q;
      pick_valid = 1'b1;
    end
  end

  always_comb begin
    pick_word = '0;
    for (int w = COPY_WORDS - 1; w >= 0; w--) begin
      if (pending_q[pick][w]) begin
        pick_word = LOOP_SEL_W'(w);
      end
    end
    if (held_q) begin
      pick_word = held_word_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q      <= 1'b0;
      held_lane_q <= '0;
      held_word_q <= '0;
    end else begin
      held_q      <= pick_valid && !ready_i;
      held_lane_q <= pick;
      held_word_q <= pick_word;
    end
  end

  always_comb begin
    req_o       = '0;
    req_o.valid = pick_valid;
    req_o.write = 1'b1;
    req_o.chan  = chan_q[pick];
    req_o.gen   = gen_q[pick];
    req_o.word  = pick_word;
    req_o.wdata = data_q[pick][pick_word[2:0]];
  end

  always_comb begin
    pending_clear = '0;
    if (pick_valid && ready_i) begin
      pending_clear[pick][pick_word[2:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= '0;
    end else if (pick_valid && ready_i) begin
      turn_q <= lane_after(pick, LANE_SEL_W'(1));
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_STATIC_ASSERT(LanesPowerOfTwo, (NUM_LANES & (NUM_LANES - 1)) == 0)

  `SN_ASSERT_KNOWN(RequestValidKnown, req_o.valid)

endmodule
