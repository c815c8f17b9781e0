// =============================================================================
// sn_ctx_admit.sv : admission control, lane loads and slot tables
// =============================================================================
`include "sn_assert.svh"

module sn_ctx_admit
  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_sched_pkg::*;
  import sn_ctx_pkg::*;
(
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    // Only the lane owner and share fields of the lock page are used here.
    // verilator lint_off UNUSEDSIGNAL
    input  sn_lock_cfg_t                                      lock_cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  sn_part_e                                          part_i,
    input  logic               [      LANE_W-1:0]             lane_field_i,
    input  logic               [      BAND_W-1:0]             band_field_i,
    input  logic               [  LANE_IDX_W-1:0]             load_lane_i,
    output logic               [      LOAD_W-1:0]             load_own_o,
    output logic               [      LOAD_W-1:0]             load_total_o,
    output logic                                              alloc_band_ok_o,
    output logic                                              alloc_lane_ok_o,
    output logic                                              alloc_load_ok_o,
    output logic                                              alloc_share_ok_o,
    output logic                                              alloc_slot_ok_o,
    output logic               [      SLOT_W-1:0]             alloc_slot_o,
    input  logic                                              op_valid_i,
    input  sn_ctx_op_e                                        op_kind_i,
    input  logic               [      CHAN_W-1:0]             op_chan_i,
    input  logic               [NUM_CHANNELS-1:0]             op_hit_i,
    input  logic                                              chan_running_i,
    input  logic               [      SIDX_W-1:0]             start_i,
    input  logic               [NUM_CHANNELS-1:0]             release_pending_i,
    input  logic               [NUM_CHANNELS-1:0][LANE_W-1:0] lane_i,
    input  logic               [NUM_CHANNELS-1:0][BAND_W-1:0] band_i,
    input  logic               [NUM_CHANNELS-1:0][SLOT_W-1:0] slot_i,
    input  logic               [NUM_CHANNELS-1:0]             part_vec_i,
    output sn_ctx_chan_event_t                                release_ack_o,
    output logic               [NUM_CHANNELS-1:0]             release_hit_o,
    output sn_sched_ctl_t                                     sched_ctl_o
);

  localparam int unsigned C = NUM_CHANNELS;

  // ---------------------------------------------------------------------------
  // Loads per lane and partition, and slots in use per lane
  // ---------------------------------------------------------------------------
  logic [NUM_LANES-1:0][            1:0][LOAD_W-1:0] load_q;
  logic [NUM_LANES-1:0][            1:0][LOAD_W-1:0] load_d;
  logic [NUM_LANES-1:0][SCHED_SLOTS-1:0]             slot_used_q;
  logic [NUM_LANES-1:0][SCHED_SLOTS-1:0]             slot_used_d;

  assign load_own_o   = load_q[load_lane_i][part_i];
  assign load_total_o = load_q[load_lane_i][0] + load_q[load_lane_i][1];

  // ---------------------------------------------------------------------------
  // Allocation checks
  // ---------------------------------------------------------------------------
  logic                  lane_exists;
  logic                  band_exists;
  logic [LANE_IDX_W-1:0] lane;
  logic [BAND_IDX_W-1:0] band;
  logic                  lane_shared;
  logic [      LOAD_W:0] cost;
  logic [    LOAD_W+1:0] total;
  logic [      LOAD_W:0] own;
  logic [    LOAD_W-1:0] share;

  assign lane_exists = 32'(lane_field_i) < NUM_LANES;
  assign band_exists = 32'(band_field_i) < NUM_BANDS;
  assign lane = lane_exists ? lane_field_i[LANE_IDX_W-1:0] : '0;
  assign band = band_exists ? band_field_i[BAND_IDX_W-1:0] : '0;
  assign lane_shared = lock_cfg_i.lane_owner[lane] == LANE_OWNER_SHARED;
  assign cost = (LOAD_W + 1)'(load_cost(band));
  assign total       = (LOAD_W + 2)'(load_q[lane][0]) + (LOAD_W + 2)'(load_q[lane][1]) +
      (LOAD_W + 2)'(cost);
  assign own = (LOAD_W + 1)'(load_q[lane][part_i]) + cost;
  assign share = (part_i == PART_A) ? lock_cfg_i.lane_share_a[lane] : lock_cfg_i.lane_share_b[lane];

  assign alloc_band_ok_o = band_exists;
  assign alloc_lane_ok_o  = lane_exists && (lane_shared ||
      (lock_cfg_i.lane_owner[lane] == ((part_i == PART_A) ? LANE_OWNER_A : LANE_OWNER_B)));
  assign alloc_load_ok_o = total <= (LOAD_W + 2)'(LANE_LOAD_LIMIT);
  assign alloc_share_ok_o = !lane_shared || (own <= (LOAD_W + 1)'(share));

  // Lowest free slot
  always_comb begin
    alloc_slot_ok_o = 1'b0;
    alloc_slot_o    = '0;
    for (int s = SCHED_SLOTS - 1; s >= 0; s--) begin
      if (!slot_used_q[lane][s]) begin
        alloc_slot_ok_o = 1'b1;
        alloc_slot_o    = SLOT_W'(s);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Release of channels taken away by the lock page, lowest first
  // ---------------------------------------------------------------------------
  logic                  release_valid;
  logic [CHAN_IDX_W-1:0] release_chan;
  logic [LANE_IDX_W-1:0] release_lane;
  logic [BAND_IDX_W-1:0] release_band;
  logic [         C-1:0] release_hit;
  logic [    LANE_W-1:0] release_lane_field;
  logic [    BAND_W-1:0] release_band_field;
  logic [    SLOT_W-1:0] release_slot;
  logic                  release_part;
  logic [    LANE_W-1:0] op_lane_field;
  logic [    BAND_W-1:0] op_band_field;
  logic [    SLOT_W-1:0] op_slot;
  logic                  op_part;
  logic [LANE_IDX_W-1:0] op_lane;
  logic [BAND_IDX_W-1:0] op_band;

  always_comb begin
    release_valid = 1'b0;
    release_chan  = '0;
    for (int c = C - 1; c >= 0; c--) begin
      if (release_pending_i[c]) begin
        release_valid = 1'b1;
        release_chan  = CHAN_IDX_W'(c);
      end
    end
  end

  // Lowest pending channel as a one-hot, and the fields of both channels by
  // AND-OR selects
  assign release_hit = release_pending_i & ~(release_pending_i - C'(1));

  always_comb begin
    release_lane_field = '0;
    release_band_field = '0;
    release_slot       = '0;
    release_part       = 1'b0;
    op_lane_field      = '0;
    op_band_field      = '0;
    op_slot            = '0;
    op_part            = 1'b0;
    for (int c = 0; c < C; c++) begin
      release_lane_field = release_lane_field | (lane_i[c] & {LANE_W{release_hit[c]}});
      release_band_field = release_band_field | (band_i[c] & {BAND_W{release_hit[c]}});
      release_slot       = release_slot | (slot_i[c] & {SLOT_W{release_hit[c]}});
      release_part       = release_part | (part_vec_i[c] & release_hit[c]);
      op_lane_field      = op_lane_field | (lane_i[c] & {LANE_W{op_hit_i[c]}});
      op_band_field      = op_band_field | (band_i[c] & {BAND_W{op_hit_i[c]}});
      op_slot            = op_slot | (slot_i[c] & {SLOT_W{op_hit_i[c]}});
      op_part            = op_part | (part_vec_i[c] & op_hit_i[c]);
    end
  end

  assign release_lane = release_lane_field[LANE_IDX_W-1:0];
  assign release_band = release_band_field[BAND_IDX_W-1:0];
  assign op_lane      = op_lane_field[LANE_IDX_W-1:0];
  assign op_band      = op_band_field[BAND_IDX_W-1:0];

  // ---------------------------------------------------------------------------
  // Slot table changes
  // ---------------------------------------------------------------------------
  sn_sched_ctl_t ctl_d;

  always_comb begin
    ctl_d         = '0;
    load_d        = load_q;
    slot_used_d   = slot_used_q;
    release_ack_o = '0;
    release_hit_o = '0;
    if (op_valid_i) begin
      ctl_d.lane  = (op_kind_i == OP_ALLOC) ? lane_field_i : op_lane_field;
      ctl_d.slot  = (op_kind_i == OP_ALLOC) ? alloc_slot_o : op_slot;
      ctl_d.chan  = op_chan_i;
      ctl_d.part  = part_i;
      ctl_d.band  = (op_kind_i == OP_ALLOC) ? band_field_i : op_band_field;
      ctl_d.start = start_i;
      case (op_kind_i)
        OP_ALLOC: begin
          ctl_d.valid                     = 1'b1;
          ctl_d.op                        = SCHED_OP_ALLOC;
          load_d[lane][part_i]            = load_q[lane][part_i] + LOAD_W'(cost);
          slot_used_d[lane][alloc_slot_o] = 1'b1;
        end
        OP_START: begin
          ctl_d.valid = 1'b1;
          ctl_d.op    = SCHED_OP_START;
        end
        OP_STOP: begin
          ctl_d.valid = chan_running_i;
          ctl_d.op    = SCHED_OP_STOP;
        end
        OP_FREE: begin
          ctl_d.valid = 1'b1;
          ctl_d.op = SCHED_OP_FREE;
          load_d[op_lane][op_part] = load_q[op_lane][op_part] - LOAD_W'(load_cost(op_band));
          slot_used_d[op_lane][op_slot] = 1'b0;
        end
        default: ;
      endcase
    end else if (release_valid) begin
      ctl_d.valid = 1'b1;
      ctl_d.op = SCHED_OP_FREE;
      ctl_d.lane = release_lane_field;
      ctl_d.slot = release_slot;
      ctl_d.chan[CHAN_IDX_W-1:0] = release_chan;
      ctl_d.part = sn_part_e'(release_part);
      ctl_d.band = release_band_field;
      load_d[release_lane][release_part] =
          load_q[release_lane][release_part] - LOAD_W'(load_cost(release_band));
      slot_used_d[release_lane][release_slot] = 1'b0;
      release_ack_o.valid = 1'b1;
      release_ack_o.chan[CHAN_IDX_W-1:0] = release_chan;
      release_hit_o = release_hit;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q      <= '0;
      slot_used_q <= '0;
      sched_ctl_o <= '0;
    end else begin
      load_q      <= load_d;
      slot_used_q <= slot_used_d;
      sched_ctl_o <= ctl_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT(OpOnlyWhenReleased, op_valid_i |-> !release_valid)
  `SN_ASSERT(OpHitIsChannel, op_valid_i |-> op_hit_i == (C'(1) << op_chan_i[CHAN_IDX_W-1:0]))
  `SN_ASSERT(ReleaseHitIsLowest, release_valid |-> release_hit == (C'(1) << release_chan))
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_load
    `SN_ASSERT(LoadWithinLimit, 32'(load_q[l][0]) + 32'(load_q[l][1]) <= LANE_LOAD_LIMIT)
  end
  `SN_ASSERT(AllocIntoFreeSlot, op_valid_i && (op_kind_i == OP_ALLOC) |-> alloc_slot_ok_o)
  `SN_COVER(AllocAtLimit,
            op_valid_i && (op_kind_i == OP_ALLOC) && (total == (LOAD_W + 2)'(LANE_LOAD_LIMIT)))

endmodule
