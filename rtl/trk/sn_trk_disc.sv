// =============================================================================
// sn_trk_disc.sv : secondary sync and carrier discriminators
// =============================================================================
`include "sn_assert.svh"

module sn_trk_disc
  import sn_pkg::*;
  import sn_trk_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      prepare_i,
    input  logic         [ SEC_W-1:0] sec_length_i,
    input  logic                      costas_i,
    input  logic                      fll_i,
    input  logic         [     127:0] sec_bits_i,
    input  sn_trk_misc_t              misc_i,
    input  logic                      cont_i,
    input  logic                      sec_on_i,
    input  logic                      sign_i,
    input  logic         [WORD_W-1:0] theta_i,
    input  logic         [      15:0] theta16_i,
    input  logic                      phase_lock_i,
    output sn_trk_misc_t              misc_o,
    output logic                      sec_set_o,
    output logic         [ SEC_W-1:0] sec_place_o,
    output logic                      pure_o,
    output logic         [WORD_W-1:0] wiped_angle_o,
    output logic         [WORD_W-1:0] phase_error_o,
    output logic signed  [      15:0] fe16_o,
    output logic                      fll_applied_o
);

  function automatic logic [WORD_W-1:0] fold32(logic [WORD_W-1:0] angle);
    if (!angle[31] && angle[30]) return angle - 32'h8000_0000;
    if (angle[31] && !angle[30]) return angle + 32'h8000_0000;
    return angle;
  endfunction

  function automatic logic [15:0] fold16(logic [15:0] angle);
    if (!angle[15] && angle[14]) return angle - 16'h8000;
    if (angle[15] && !angle[14]) return angle + 16'h8000;
    return angle;
  endfunction

  function automatic logic [SEC_W-1:0] sec_wrap(logic [SEC_W:0] index, logic [SEC_W-1:0] length);
    return (index >= {1'b0, length}) ? SEC_W'(index - {1'b0, length}) : index[SEC_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Index terms
  // ---------------------------------------------------------------------------
  logic [SEC_W-1:0] sec_length;
  logic             sec_active;
  logic [SEC_W-1:0] sec_j;
  logic [SEC_W-1:0] sec_previous;
  logic             sec_chip;
  logic             sec_chip_previous;

  assign sec_length        = sec_length_i;
  assign sec_active        = (sec_length >= SEC_W'(2));
  assign sec_j             = misc_i.sec_index;
  assign sec_previous      = (sec_j == '0) ? sec_length - 1'b1 : sec_j - 1'b1;
  assign sec_chip          = sec_bits_i[sec_j];
  assign sec_chip_previous = sec_bits_i[sec_previous];

  // Registered while the averages run. The index and count of the state do
  // not change between the state read and the sync step.
  logic             sec_chip_q;
  logic             sec_transition_q;
  logic             sec_first_q;
  logic             sec_full_q;
  logic [SEC_W-1:0] sec_step_q;
  logic [SEC_W-1:0] sec_skip_q;

  always_ff @(posedge clk_i) begin
    if (prepare_i) begin
      sec_chip_q       <= sec_chip;
      sec_transition_q <= sec_chip ^ sec_chip_previous;
      sec_first_q      <= (sec_j == '0);
      sec_full_q       <= (misc_i.sec_count + 1'b1 == sec_length);
      sec_step_q       <= sec_wrap({1'b0, sec_j} + (SEC_W + 1)'(1), sec_length);
      sec_skip_q       <= sec_wrap({1'b0, sec_j} + (SEC_W + 1)'(2), sec_length);
    end
  end

  // ---------------------------------------------------------------------------
  // Secondary sync
  // ---------------------------------------------------------------------------
  // With the secondary code wiped in the lane every expected transition is
  // zero, so a state initialized after the switch finds its polarity again.
  logic sec_compare;
  logic sec_match;

  assign sec_compare = sec_active && cont_i && !misc_i.sec_sync;
  assign sec_match = sec_on_i ? (sign_i == misc_i.sign) :
      (sec_first_q || ((sign_i ^ misc_i.sign) == sec_transition_q));

  always_comb begin
    misc_o           = misc_i;
    misc_o.sign      = sign_i;
    misc_o.sec_index = sec_active ? sec_step_q : '0;
    if (sec_compare) begin
      if (sec_match) begin
        misc_o.sec_count = misc_i.sec_count + 1'b1;
        if (sec_full_q) begin
          misc_o.sec_sync = 1'b1;
          misc_o.sec_pol  = sign_i ^ (sec_chip_q && !sec_on_i);
        end
      end else begin
        misc_o.sec_count = '0;
        misc_o.sec_index = sec_skip_q;
      end
    end
    // The lane has wiped the secondary code, so the index stops
    if (sec_on_i) begin
      misc_o.sec_index = misc_i.sec_index;
    end
  end

  // Switch request with the index of epoch k + 2
  assign sec_place_o = sec_skip_q;
  assign sec_set_o   = sec_active && misc_o.sec_sync && !sec_on_i;

  // ---------------------------------------------------------------------------
  // Carrier and FLL discriminators
  // ---------------------------------------------------------------------------
  logic        wipe;
  logic        four_quadrant;
  logic [15:0] frequency_step;

  assign pure_o = !costas_i && (!sec_active || misc_o.sec_sync);
  assign wipe = pure_o && sec_active && (sec_on_i ? misc_o.sec_pol : (sec_chip_q ^ misc_o.sec_pol));
  assign wiped_angle_o = theta_i + {wipe, 31'd0};
  assign phase_error_o = pure_o ? wiped_angle_o : fold32(theta_i);

  // The previous angle was wiped if sync was held before this dump or the lane wiped both
  assign four_quadrant = !costas_i && (!sec_active || misc_i.sec_sync || sec_on_i);
  assign frequency_step = wiped_angle_o[31:16] - theta16_i;
  assign fe16_o = !(fll_i && cont_i) ? '0 : four_quadrant ? $signed(
      frequency_step
  ) : $signed(
      fold16(frequency_step)
  );
  assign fll_applied_o = fll_i && cont_i && !phase_lock_i;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT(SecondaryIndexInRange, prepare_i && sec_active |-> sec_j < sec_length)

endmodule
