// =============================================================================
// sn_ctx_track.sv : update entries and loop bank of the tracking processor
// =============================================================================
`include "sn_assert.svh"

module sn_ctx_track
  import sn_build_pkg::*;
  import sn_pkg::*;
  import sn_sched_pkg::*;
  import sn_ctx_pkg::*;
(
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic                [NUM_CHANNELS-1:0][    GEN_W-1:0] gen_i,
    input  logic                [NUM_CHANNELS-1:0]                bump_i,

    // Update entries, taken in the cycle before the shared slot
    input  logic                                                  update_slot_i,
    // Entries are applied by parity, so the epoch above bit 0 is not stored.
    // verilator lint_off UNUSEDSIGNAL
    input  sn_ctx_update_req_t                                    update_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                                  update_ready_o,
    output sn_ctx_update_take_t                                   update_take_o,
    output logic                [NUM_CHANNELS-1:0]                update_hit_o,
    output sn_sched_update_t                                      sched_update_o,
    input  logic                [   NUM_LANES-1:0]                rs_update_req_i,
    input  logic                [   NUM_LANES-1:0][UPDATE_ADDR_W-1:0] rs_update_addr_i,
    output logic                [    UPDATE_W-1:0]                update_rdata_o,

    // Loop bank
    input  sn_ctx_loop_req_t                                      loop_req_i,
    output logic                                                  loop_ready_o,
    output sn_ctx_loop_rsp_t                                      loop_rsp_o,
    output logic                                                  loop_stale_o,
    output sn_part_e                                              loop_part_o
);

  localparam int unsigned C = NUM_CHANNELS;

  // ---------------------------------------------------------------------------
  // Generation of the taken request
  // ---------------------------------------------------------------------------
  // A request registered on its way in is compared with the generation of the
  // cycle it was taken, so a bump of the cycle after is taken back.
  sn_ctx_update_req_t         update_q;
  logic               [C-1:0] update_hit_q;
  // The write flag of the held loop write is implied by its valid bit.
  // verilator lint_off UNUSEDSIGNAL
  sn_ctx_loop_req_t           loop_wr_q;
  // verilator lint_on UNUSEDSIGNAL
  logic               [C-1:0] loop_hit_q;
  logic           [GEN_W-1:0] update_gen_sel;
  logic                       update_bump_sel;
  logic           [GEN_W-1:0] loop_gen_sel;
  logic                       loop_bump_sel;

  always_comb begin
    update_gen_sel  = '0;
    update_bump_sel = 1'b0;
    loop_gen_sel    = '0;
    loop_bump_sel   = 1'b0;
    for (int c = 0; c < C; c++) begin
      update_gen_sel  = update_gen_sel | (gen_i[c] & {GEN_W{update_hit_q[c]}});
      update_bump_sel = update_bump_sel | (bump_i[c] & update_hit_q[c]);
      loop_gen_sel    = loop_gen_sel | (gen_i[c] & {GEN_W{loop_hit_q[c]}});
      loop_bump_sel   = loop_bump_sel | (bump_i[c] & loop_hit_q[c]);
    end
  end

  // ---------------------------------------------------------------------------
  // Update entries
  // ---------------------------------------------------------------------------
  // An entry is taken in the cycle before the shared slot, where no lane reads
  // the bank, and written in that slot after its generation check.
  logic                     update_stale;
  logic                     update_we;
  logic                     update_req;
  logic [UPDATE_ADDR_W-1:0] update_addr;
  sn_ctx_update_t           update_entry;

  assign update_ready_o = update_slot_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_q     <= '0;
      update_hit_q <= '0;
    end else begin
      update_q       <= update_i;
      update_q.valid <= update_i.valid && update_ready_o;
      for (int c = 0; c < C; c++) begin
        update_hit_q[c] <= update_i.chan[CHAN_IDX_W-1:0] == CHAN_IDX_W'(c);
      end
    end
  end

  assign update_stale = update_q.update.gen != (update_gen_sel - GEN_W'(update_bump_sel));
  assign update_we    = update_q.valid && !update_stale;

  always_comb begin
    update_req  = 1'b0;
    update_addr = {update_q.chan[CHAN_IDX_W-1:0], update_q.update.epoch[0]};
    for (int l = 0; l < NUM_LANES; l++) begin
      if (rs_update_req_i[l]) begin
        update_req  = 1'b1;
        update_addr = rs_update_addr_i[l];
      end
    end
  end

  always_comb begin
    update_entry                 = '0;
    update_entry.valid           = update_q.update.valid;
    update_entry.is_null         = update_q.update.is_null;
    update_entry.gen             = update_q.update.gen;
    update_entry.carr_rate       = update_q.update.carr_rate;
    update_entry.code_rate       = update_q.update.code_rate;
    update_entry.jump_sixteenths = update_q.update.jump_sixteenths;
    update_entry.sec_set         = update_q.update.sec_set;
    update_entry.sec_index       = update_q.update.sec_index;
  end

  sn_ram_sp #(
      .WORDS(2 * NUM_CHANNELS),
      .WIDTH(UPDATE_W)
  ) u_update_bank (
      .clk_i  (clk_i),
      .req_i  (update_req || update_we),
      .we_i   (!update_req),
      .addr_i (update_addr),
      .wdata_i(update_entry),
      .wmask_i('1),
      .rdata_o(update_rdata_o)
  );

  always_comb begin
    update_take_o        = '0;
    update_take_o.valid  = update_q.valid;
    update_take_o.chan   = update_q.chan;
    update_take_o.part   = update_q.part;
    update_take_o.parity = update_q.update.epoch[0];
    update_take_o.stale  = update_stale;
  end

  assign update_hit_o = update_hit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sched_update_o <= '0;
    end else begin
      sched_update_o.valid  <= update_we;
      sched_update_o.chan   <= update_q.chan;
      sched_update_o.parity <= update_q.update.epoch[0];
    end
  end

  // ---------------------------------------------------------------------------
  // Loop bank
  // ---------------------------------------------------------------------------
  // A write is checked and performed in the cycle after it is taken, and the
  // bank takes no access in that cycle. Reads go to the macros at once.
  logic                               loop_write;
  logic                               loop_read;
  logic                               loop_read_q;
  logic             [LOOP_ADDR_W-1:0] loop_addr;
  logic             [LOOP_PARTS-1:0]  loop_part_q;

  assign loop_ready_o = !loop_wr_q.valid;
  assign loop_read    = loop_req_i.valid && !loop_req_i.write && loop_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_wr_q   <= '0;
      loop_read_q <= 1'b0;
      loop_hit_q  <= '0;
    end else begin
      loop_wr_q       <= loop_req_i;
      loop_wr_q.valid <= loop_req_i.valid && loop_req_i.write && loop_ready_o;
      loop_read_q     <= loop_read;
      for (int c = 0; c < C; c++) begin
        loop_hit_q[c] <= loop_req_i.chan[CHAN_IDX_W-1:0] == CHAN_IDX_W'(c);
      end
    end
  end

  assign loop_stale_o = loop_wr_q.valid && (loop_wr_q.gen != (loop_gen_sel - GEN_W'(loop_bump_sel)));
  assign loop_part_o  = loop_wr_q.part;
  assign loop_write   = loop_wr_q.valid && !loop_stale_o;
  assign loop_addr    = loop_wr_q.valid ? {loop_wr_q.chan[CHAN_IDX_W-1:0], loop_wr_q.word} :
      {loop_req_i.chan[CHAN_IDX_W-1:0], loop_req_i.word};

  // Macros of 256 words, whose access time leaves room for the output port
  logic [LOOP_PARTS-1:0][LOOP_WORD_W-1:0] loop_part_rdata;

  for (genvar k = 0; k < LOOP_PARTS; k++) begin : g_loop_part
    logic select;

    assign select = (LOOP_PARTS == 1) ||
        (32'(loop_addr >> LOOP_PART_AW) == k);

    sn_ram_sp #(
        .WORDS(LOOP_PART_WORDS),
        .WIDTH(LOOP_WORD_W)
    ) u_loop_bank (
        .clk_i  (clk_i),
        .req_i  (select && (loop_write || loop_read)),
        .we_i   (loop_write),
        .addr_i (LOOP_PART_AW'(loop_addr)),
        .wdata_i(loop_wr_q.wdata),
        .wmask_i('1),
        .rdata_o(loop_part_rdata[k])
    );

    always_ff @(posedge clk_i) begin
      if (loop_read) begin
        loop_part_q[k] <= select;
      end
    end
  end

  always_comb begin
    loop_rsp_o.rdata = '0;
    for (int k = 0; k < LOOP_PARTS; k++) begin
      loop_rsp_o.rdata = loop_rsp_o.rdata | (loop_part_rdata[k] & {LOOP_WORD_W{loop_part_q[k]}});
    end
  end

  assign loop_rsp_o.valid = loop_read_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT_HANDSHAKE(UpdateHeld, update_i.valid, update_ready_o, update_i)
  `SN_ASSERT(UpdateWriteInSharedSlot, update_we |-> !update_req)
  `SN_ASSERT(LoopWriteAlone, loop_wr_q.valid |-> !loop_read)
  `SN_ASSERT(UpdateHitIsChannel,
             update_q.valid |-> update_hit_q == (C'(1) << update_q.chan[CHAN_IDX_W-1:0]))
  `SN_ASSERT(LoopHitIsChannel,
             loop_wr_q.valid |-> loop_hit_q == (C'(1) << loop_wr_q.chan[CHAN_IDX_W-1:0]))
  `SN_COVER(UpdateDropped, update_q.valid && update_stale)

endmodule
