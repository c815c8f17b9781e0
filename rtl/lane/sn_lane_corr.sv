// =============================================================================
// sn_lane_corr.sv : tap sums, class weights and saturating accumulators
// =============================================================================
`include "sn_assert.svh"

module sn_lane_corr
  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_lane_pkg::*;
(
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  sn_lane_flags_t                                   flags_i,
    input  logic            [LANE_BLOCK-1:0]                 integ_i,
    input  logic            [LANE_BLOCK-1:0][    WIPE_W-1:0] wipe_i_i,
    input  logic            [LANE_BLOCK-1:0][    WIPE_W-1:0] wipe_q_i,
    input  sn_lane_rep_t    [  NUM_TAPS-1:0][LANE_BLOCK-1:0] replica_i_i,
    input  sn_lane_rep_t    [  NUM_TAPS-1:0][LANE_BLOCK-1:0] replica_q_i,
    input  sn_lane_weight_e [  NUM_TAPS-1:0]                 weight_i,
    input  logic                                             activate_i,
    input  logic                                             activate_slot_i,
    input  logic            [  NUM_TAPS-1:0][   2*ACC_W-1:0] activate_acc_i,
    input  logic                                             activate_saturated_i,
    input  logic            [  SCOUNT_W-1:0]                 activate_count_i,
    output logic                                             result_valid_o,
    output logic                                             result_dump_o,
    output logic            [  NUM_TAPS-1:0][   2*ACC_W-1:0] result_acc_o,
    output logic                                             result_saturated_o,
    output logic            [  SCOUNT_W-1:0]                 result_count_o
);

  localparam int unsigned SUM_W = ACC_W + 1;

  typedef logic signed [CLASS_W-1:0] class_sum_t;

  // ---------------------------------------------------------------------------
  // Class sums over the block
  // ---------------------------------------------------------------------------
  // The I and Q replicas of a sample never fall into the same weight class, as
  // AltBOC takes its sine and cosine levels from opposite classes and no other
  // modulation has a Q replica. Each class sum of an output therefore adds one
  // term per sample, taken from whichever replica is in the class. A term is
  // seven bits and enters the carry-save tree with its sign bit inverted, so no
  // sign extension widens the tree, and the bias of 16 * 64 is taken off after
  // it. A negative term enters as its complement plus a carry in the same sum.
  localparam int unsigned TERM_W = WIPE_W + 1;
  localparam logic [CLASS_W-1:0] TERM_BIAS = CLASS_W'(LANE_BLOCK * (1 << (TERM_W - 1)));

  typedef struct packed {
    logic [TERM_W-1:0] value;
    logic              carry;
  } term_t;

  sn_lane_flags_t                           flags_e_q;
  class_sum_t      [NUM_TAPS-1:0][1:0][1:0] class_q;
  sn_lane_weight_e [NUM_TAPS-1:0]           weight_e_q;
  logic            [ COUNT_W-1:0]           count_e_q;
  logic            [ COUNT_W-1:0]           count_e_d;
  class_sum_t      [NUM_TAPS-1:0][1:0][1:0] class_d;
  logic                                     class_clash;

  function automatic term_t term(input logic [WIPE_W-1:0] wipe_a, input sn_lane_rep_t rep_a,
                                 input logic negate_a, input logic [WIPE_W-1:0] wipe_b,
                                 input sn_lane_rep_t rep_b, input logic negate_b, input logic low,
                                 input logic integ);
    term_t              result;
    logic  [WIPE_W-1:0] wipe;
    logic               twice;
    logic               negative;
    logic               used;
    logic  [TERM_W-1:0] value;
    if (rep_a.active && (rep_a.low == low)) begin
      wipe     = wipe_a;
      twice    = rep_a.twice;
      negative = rep_a.negative ^ negate_a;
      used     = integ;
    end else begin
      wipe     = wipe_b;
      twice    = rep_b.twice;
      negative = rep_b.negative ^ negate_b;
      used     = integ && rep_b.active && (rep_b.low == low);
    end
    value        = twice ? {wipe, 1'b0} : {wipe[WIPE_W-1], wipe};
    value        = used ? (value ^ {TERM_W{negative}}) : '0;
    result.value = value ^ {1'b1, (TERM_W - 1)'(0)};
    result.carry = used && negative;
    return result;
  endfunction

  always_comb begin
    count_e_d = '0;
    for (int unsigned k = 0; k < LANE_BLOCK; k++) begin
      count_e_d = count_e_d + COUNT_W'(integ_i[k]);
    end

    // re = wipe_re * rep_re + wipe_im * rep_im, im = wipe_im * rep_re - wipe_re * rep_im
    class_clash = 1'b0;
    for (int unsigned t = 0; t < NUM_TAPS; t++) begin
      for (int unsigned w = 0; w < 2; w++) begin
        logic [CLASS_W-1:0] sum_re;
        logic [CLASS_W-1:0] sum_im;
        sum_re = '0;
        sum_im = '0;
        for (int unsigned k = 0; k < LANE_BLOCK; k++) begin
          sn_lane_rep_t rep_re;
          sn_lane_rep_t rep_im;
          term_t        term_re;
          term_t        term_im;
          rep_re  = replica_i_i[t][k];
          rep_im  = replica_q_i[t][k];
          term_re = term(wipe_i_i[k], rep_re, 1'b0, wipe_q_i[k], rep_im, 1'b0, 1'(w), integ_i[k]);
          term_im = term(wipe_q_i[k], rep_re, 1'b0, wipe_i_i[k], rep_im, 1'b1, 1'(w), integ_i[k]);
          sum_re  = sum_re + CLASS_W'(term_re.value) + CLASS_W'(term_re.carry);
          sum_im  = sum_im + CLASS_W'(term_im.value) + CLASS_W'(term_im.carry);
          if (integ_i[k] && rep_re.active && rep_im.active && (rep_re.low == rep_im.low)) begin
            class_clash = 1'b1;
          end
        end
        class_d[t][0][w] = class_sum_t'(sum_re - TERM_BIAS);
        class_d[t][1][w] = class_sum_t'(sum_im - TERM_BIAS);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_e_q  <= '0;
      class_q    <= '0;
      weight_e_q <= '0;
      count_e_q  <= '0;
    end else begin
      flags_e_q  <= flags_i;
      class_q    <= class_d;
      weight_e_q <= weight_i;
      count_e_q  <= count_e_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Class weights
  // ---------------------------------------------------------------------------
  sn_lane_flags_t                                  flags_g_q;
  logic           [NUM_TAPS-1:0][1:0][SUM16_W-1:0] sum16_q;
  logic           [ COUNT_W-1:0]                   count_g_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_g_q <= '0;
      sum16_q   <= '0;
      count_g_q <= '0;
    end else begin
      flags_g_q <= flags_e_q;
      count_g_q <= count_e_q;
      for (int unsigned t = 0; t < NUM_TAPS; t++) begin
        for (int unsigned c = 0; c < 2; c++) begin
          // The weighted total is the exact block sum, which fits SUM16_W, so the
          // arithmetic wraps at that width without loss
          case (weight_e_q[t])
            WEIGHT_CBOC: begin
              sum16_q[t][c] <= SUM16_W'(class_q[t][c][0]) * SUM16_W'(CBOC_ALPHA + CBOC_BETA) +
                  SUM16_W'(class_q[t][c][1]) * SUM16_W'(CBOC_ALPHA - CBOC_BETA);
            end
            WEIGHT_ALTBOC: begin
              sum16_q[t][c] <= SUM16_W'(class_q[t][c][0]) * SUM16_W'(SIDEBAND_HIGH) +
                  SUM16_W'(class_q[t][c][1]) * SUM16_W'(SIDEBAND_LOW);
            end
            default: begin
              sum16_q[t][c] <= SUM16_W'(class_q[t][c][0]);
            end
          endcase
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Partial accumulators restored per job, two slots by job parity
  // ---------------------------------------------------------------------------
  // A slot is written in the clock after the activation, from a flop copy of the
  // activation per tap and one for the count. The restore stage holds the taken
  // job for that clock, and the job's first block reaches the accumulators
  // several clocks later.
  localparam int unsigned ACC_GROUPS = NUM_TAPS + 1;
  localparam int unsigned COUNT_GROUP = NUM_TAPS;

  logic [           1:0][NUM_TAPS-1:0][2*ACC_W-1:0] partial_acc_q;
  logic [           1:0]                            partial_sat_q;
  logic [           1:0][SCOUNT_W-1:0]              partial_count_q;
  logic [ACC_GROUPS-1:0]                            capture_q;

  for (genvar c = 0; c < ACC_GROUPS; c++) begin : g_capture_copy
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        capture_q[c] <= 1'b0;
      end else begin
        capture_q[c] <= activate_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partial_acc_q   <= '0;
      partial_sat_q   <= '0;
      partial_count_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NUM_TAPS; t++) begin
        if (capture_q[t]) begin
          partial_acc_q[activate_slot_i][t] <= activate_acc_i[t];
        end
      end
      if (capture_q[COUNT_GROUP]) begin
        partial_sat_q[activate_slot_i]   <= activate_saturated_i;
        partial_count_q[activate_slot_i] <= activate_count_i;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulate and saturate once per block
  // ---------------------------------------------------------------------------
  // A job's first block follows the previous job's last block by several idle
  // clocks, so the accumulators take the restored values in the clock before
  // the first block, and every block adds to the accumulator registers with no
  // select in front. The saturation flag is kept as the flag before the latest
  // block and that block's overflows, to keep their OR out of the loop.
  logic [NUM_TAPS-1:0][2*ACC_W-1:0] acc_q;
  logic                             sat_before_q;
  logic [NUM_TAPS-1:0][        1:0] overflow_q;
  logic [SCOUNT_W-1:0]              count_q;
  logic                             preload;
  logic                             saturated;
  logic [NUM_TAPS-1:0][2*ACC_W-1:0] acc_next;
  logic [NUM_TAPS-1:0][        1:0] overflow;
  logic [  SCOUNT_W:0]              count_sum;
  logic [SCOUNT_W-1:0]              count_next;

  localparam logic signed [SUM_W-1:0] ACC_MAX = SUM_W'((1 << (ACC_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] ACC_MIN = -SUM_W'(1 << (ACC_W - 1));

  assign preload   = flags_e_q.valid && flags_e_q.first;
  assign saturated = sat_before_q || (overflow_q != '0);

  always_comb begin
    for (int unsigned t = 0; t < NUM_TAPS; t++) begin
      for (int unsigned c = 0; c < 2; c++) begin
        logic signed [SUM_W-1:0] sum;
        sum = SUM_W'(signed'(acc_q[t][ACC_W*(1-c)+:ACC_W])) + SUM_W'(signed'(sum16_q[t][c]));
        // The sum is one bit wider than the accumulator, so it overflowed when
        // its two top bits differ
        overflow[t][c] = (sum[SUM_W-1] != sum[SUM_W-2]);
        if (overflow[t][c]) begin
          acc_next[t][ACC_W*(1-c)+:ACC_W] = sum[SUM_W-1] ? ACC_MIN[ACC_W-1:0] : ACC_MAX[ACC_W-1:0];
        end else begin
          acc_next[t][ACC_W*(1-c)+:ACC_W] = sum[ACC_W-1:0];
        end
      end
    end

    // Sample count saturates rather than wraps
    count_sum  = {1'b0, count_q} + (SCOUNT_W + 1)'(count_g_q);
    count_next = count_sum[SCOUNT_W] ? '1 : count_sum[SCOUNT_W-1:0];
  end

  // Each tap's accumulator, and the count with the flags, has its own flop copy
  // of the preload and block flags, taken a stage earlier, so neither flag
  // drives the whole accumulator bank. The copies must not be merged.
  logic [ACC_GROUPS-1:0] preload_q;
  logic [ACC_GROUPS-1:0] block_q;
  logic [ACC_GROUPS-1:0] slot_q;

  for (genvar c = 0; c < ACC_GROUPS; c++) begin : g_acc_flags
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        preload_q[c] <= 1'b0;
        block_q[c]   <= 1'b0;
        slot_q[c]    <= 1'b0;
      end else begin
        preload_q[c] <= flags_i.valid && flags_i.first;
        block_q[c]   <= flags_e_q.valid;
        slot_q[c]    <= flags_i.slot;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q          <= '0;
      sat_before_q   <= 1'b0;
      overflow_q     <= '0;
      count_q        <= '0;
      result_valid_o <= 1'b0;
      result_dump_o  <= 1'b0;
    end else begin
      result_valid_o <= flags_g_q.valid && flags_g_q.last;
      for (int unsigned t = 0; t < NUM_TAPS; t++) begin
        if (preload_q[t]) begin
          acc_q[t]      <= partial_acc_q[slot_q[t]][t];
          overflow_q[t] <= '0;
        end else if (block_q[t]) begin
          acc_q[t]      <= acc_next[t];
          overflow_q[t] <= overflow[t];
        end
      end
      if (preload_q[COUNT_GROUP]) begin
        sat_before_q <= partial_sat_q[slot_q[COUNT_GROUP]];
        count_q      <= partial_count_q[slot_q[COUNT_GROUP]];
      end else if (block_q[COUNT_GROUP]) begin
        sat_before_q <= saturated;
        count_q      <= count_next;
      end
      if (flags_g_q.valid && flags_g_q.last) begin
        result_dump_o <= flags_g_q.dump;
      end
    end
  end

  // The slot is taken one stage earlier, by the load
  logic unused_slot;

  assign unused_slot        = flags_g_q.slot;

  // The result is read in the clock after the job's last block, before the
  // next job's accumulators are loaded
  assign result_acc_o       = acc_q;
  assign result_saturated_o = saturated;
  assign result_count_o     = count_q;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  logic in_job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_job_q <= 1'b0;
    end else if (flags_g_q.valid) begin
      in_job_q <= !flags_g_q.last;
    end
  end

  `SN_ASSERT(a_one_replica_per_class, flags_i.valid |-> !class_clash)
  `SN_ASSERT(a_first_opens_job, flags_g_q.valid |-> (flags_g_q.first == !in_job_q))
  `SN_ASSERT_KNOWN(a_result_known, result_valid_o)
  `SN_ASSERT(a_gap_before_first, preload |-> !flags_g_q.valid)
  `SN_ASSERT(a_preload_copies, preload_q == {ACC_GROUPS{preload}})
  `SN_ASSERT(a_block_copies, block_q == {ACC_GROUPS{flags_g_q.valid}})
  `SN_ASSERT(a_slot_copies, slot_q == {ACC_GROUPS{flags_e_q.slot}})
  `SN_ASSERT(a_capture_copies, capture_q == {ACC_GROUPS{$past(activate_i)}})
  `SN_ASSERT(a_capture_held, capture_q[0] |-> $stable(activate_slot_i) && $stable(activate_acc_i)
                             && $stable(activate_saturated_i) && $stable(activate_count_i))
  `SN_ASSERT(a_capture_before_preload, capture_q[0] |-> !preload_q[0] && !preload)
  `SN_COVER(c_saturated, flags_g_q.valid && (overflow != '0) && !saturated)

endmodule
