// =============================================================================
// sn_lane_corr.sv : tap products, adder trees and saturating accumulators
// =============================================================================
`include "sn_assert.svh"

module sn_lane_corr
  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_lane_pkg::*;
(
    input  logic                                                           clk_i,
    input  logic                                                           rst_ni,
    input  sn_lane_flags_t                                                 flags_i,
    input  logic           [LANE_BLOCK-1:0]                                integ_i,
    input  logic           [LANE_BLOCK-1:0][    WIPE_W-1:0]                wipe_i_i,
    input  logic           [LANE_BLOCK-1:0][    WIPE_W-1:0]                wipe_q_i,
    input  logic           [  NUM_TAPS-1:0][LANE_BLOCK-1:0][REPLICA_W-1:0] replica_i_i,
    input  logic           [  NUM_TAPS-1:0][LANE_BLOCK-1:0][REPLICA_W-1:0] replica_q_i,
    input  logic                                                           activate_i,
    input  logic                                                           activate_slot_i,
    input  logic           [  NUM_TAPS-1:0][   2*ACC_W-1:0]                activate_acc_i,
    input  logic                                                           activate_saturated_i,
    input  logic           [  SCOUNT_W-1:0]                                activate_count_i,
    output logic                                                           result_valid_o,
    output logic                                                           result_dump_o,
    output logic           [  NUM_TAPS-1:0][   2*ACC_W-1:0]                result_acc_o,
    output logic                                                           result_saturated_o,
    output logic           [  SCOUNT_W-1:0]                                result_count_o
);

  localparam int unsigned TREE_GROUPS = LANE_BLOCK / 4;
  localparam int unsigned SUM_W = ACC_W + 1;

  // ---------------------------------------------------------------------------
  // Products with the conjugate replica
  // ---------------------------------------------------------------------------
  sn_lane_flags_t                                                    flags_e_q;
  logic           [NUM_TAPS-1:0][1:0][LANE_BLOCK-1:0][PRODUCT_W-1:0] product_q;
  logic           [ COUNT_W-1:0]                                     count_e_q;
  logic           [ COUNT_W-1:0]                                     count_e_d;

  always_comb begin
    count_e_d = '0;
    for (int unsigned k = 0; k < LANE_BLOCK; k++) begin
      count_e_d = count_e_d + COUNT_W'(integ_i[k]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_e_q <= '0;
      product_q <= '0;
      count_e_q <= '0;
    end else begin
      flags_e_q <= flags_i;
      count_e_q <= count_e_d;
      for (int unsigned t = 0; t < NUM_TAPS; t++) begin
        for (int unsigned k = 0; k < LANE_BLOCK; k++) begin
          logic signed [PRODUCT_W-1:0] wipe_re;
          logic signed [PRODUCT_W-1:0] wipe_im;
          logic signed [PRODUCT_W-1:0] rep_re;
          logic signed [PRODUCT_W-1:0] rep_im;
          wipe_re = PRODUCT_W'(signed'(wipe_i_i[k]));
          wipe_im = PRODUCT_W'(signed'(wipe_q_i[k]));
          rep_re  = PRODUCT_W'(signed'(replica_i_i[t][k]));
          rep_im  = PRODUCT_W'(signed'(replica_q_i[t][k]));
          if (integ_i[k]) begin
            product_q[t][0][k] <= wipe_re * rep_re + wipe_im * rep_im;
            product_q[t][1][k] <= wipe_im * rep_re - wipe_re * rep_im;
          end else begin
            product_q[t][0][k] <= '0;
            product_q[t][1][k] <= '0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Adder trees, four samples per stage
  // ---------------------------------------------------------------------------
  sn_lane_flags_t                                                  flags_f_q;
  logic           [NUM_TAPS-1:0][1:0][TREE_GROUPS-1:0][SUM4_W-1:0] sum4_q;
  logic           [ COUNT_W-1:0]                                   count_f_q;
  sn_lane_flags_t                                                  flags_g_q;
  logic           [NUM_TAPS-1:0][1:0][    SUM16_W-1:0]             sum16_q;
  logic           [ COUNT_W-1:0]                                   count_g_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_f_q <= '0;
      sum4_q    <= '0;
      count_f_q <= '0;
      flags_g_q <= '0;
      sum16_q   <= '0;
      count_g_q <= '0;
    end else begin
      flags_f_q <= flags_e_q;
      count_f_q <= count_e_q;
      flags_g_q <= flags_f_q;
      count_g_q <= count_f_q;
      for (int unsigned t = 0; t < NUM_TAPS; t++) begin
        for (int unsigned c = 0; c < 2; c++) begin
          logic signed [SUM16_W-1:0] total;
          for (int unsigned g = 0; g < TREE_GROUPS; g++) begin
            logic signed [SUM4_W-1:0] part;
            part = '0;
            for (int unsigned j = 0; j < 4; j++) begin
              part = part + SUM4_W'(signed'(product_q[t][c][4*g+j]));
            end
            sum4_q[t][c][g] <= part;
          end
          total = '0;
          for (int unsigned g = 0; g < TREE_GROUPS; g++) begin
            total = total + SUM16_W'(signed'(sum4_q[t][c][g]));
          end
          sum16_q[t][c] <= total;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Partial accumulators restored per job, two slots by job parity
  // ---------------------------------------------------------------------------
  logic [1:0][NUM_TAPS-1:0][2*ACC_W-1:0] partial_acc_q;
  logic [1:0]                            partial_sat_q;
  logic [1:0][SCOUNT_W-1:0]              partial_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partial_acc_q   <= '0;
      partial_sat_q   <= '0;
      partial_count_q <= '0;
    end else if (activate_i) begin
      partial_acc_q[activate_slot_i]   <= activate_acc_i;
      partial_sat_q[activate_slot_i]   <= activate_saturated_i;
      partial_count_q[activate_slot_i] <= activate_count_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulate and saturate once per block
  // ---------------------------------------------------------------------------
  logic [NUM_TAPS-1:0][2*ACC_W-1:0] acc_q;
  logic                             sat_q;
  logic [SCOUNT_W-1:0]              count_q;
  logic [NUM_TAPS-1:0][2*ACC_W-1:0] acc_base;
  logic                             sat_base;
  logic [SCOUNT_W-1:0]              count_base;
  logic [NUM_TAPS-1:0][2*ACC_W-1:0] acc_next;
  logic                             sat_next;
  logic [  SCOUNT_W:0]              count_sum;
  logic [SCOUNT_W-1:0]              count_next;

  localparam logic signed [SUM_W-1:0] ACC_MAX = SUM_W'((1 << (ACC_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] ACC_MIN = -SUM_W'(1 << (ACC_W - 1));

  always_comb begin
    acc_base   = flags_g_q.first ? partial_acc_q[flags_g_q.slot] : acc_q;
    sat_base   = flags_g_q.first ? partial_sat_q[flags_g_q.slot] : sat_q;
    count_base = flags_g_q.first ? partial_count_q[flags_g_q.slot] : count_q;
    sat_next   = sat_base;
    for (int unsigned t = 0; t < NUM_TAPS; t++) begin
      for (int unsigned c = 0; c < 2; c++) begin
        logic signed [SUM_W-1:0] sum;
        sum = SUM_W'(signed'(acc_base[t][ACC_W*(1-c)+:ACC_W])) + SUM_W'(signed'(sum16_q[t][c]));
        if (sum > ACC_MAX) begin
          acc_next[t][ACC_W*(1-c)+:ACC_W] = ACC_MAX[ACC_W-1:0];
          sat_next = 1'b1;
        end else if (sum < ACC_MIN) begin
          acc_next[t][ACC_W*(1-c)+:ACC_W] = ACC_MIN[ACC_W-1:0];
          sat_next = 1'b1;
        end else begin
          acc_next[t][ACC_W*(1-c)+:ACC_W] = sum[ACC_W-1:0];
        end
      end
    end

    // Sample count saturates rather than wraps
    count_sum  = {1'b0, count_base} + (SCOUNT_W + 1)'(count_g_q);
    count_next = count_sum[SCOUNT_W] ? '1 : count_sum[SCOUNT_W-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q              <= '0;
      sat_q              <= 1'b0;
      count_q            <= '0;
      result_valid_o     <= 1'b0;
      result_dump_o      <= 1'b0;
      result_acc_o       <= '0;
      result_saturated_o <= 1'b0;
      result_count_o     <= '0;
    end else begin
      result_valid_o <= flags_g_q.valid && flags_g_q.last;
      if (flags_g_q.valid) begin
        acc_q   <= acc_next;
        sat_q   <= sat_next;
        count_q <= count_next;
      end
      if (flags_g_q.valid && flags_g_q.last) begin
        result_dump_o      <= flags_g_q.dump;
        result_acc_o       <= acc_next;
        result_saturated_o <= sat_next;
        result_count_o     <= count_next;
      end
    end
  end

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

  `SN_ASSERT(a_first_opens_job, flags_g_q.valid |-> (flags_g_q.first == !in_job_q))
  `SN_ASSERT_KNOWN(a_result_known, result_valid_o)
  `SN_COVER(c_saturated, flags_g_q.valid && sat_next && !sat_base)

endmodule
