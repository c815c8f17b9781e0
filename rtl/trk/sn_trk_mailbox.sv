// =============================================================================
// sn_trk_mailbox.sv : dump mailbox and per-partition arrival queues
// =============================================================================
`include "sn_assert.svh"

module sn_trk_mailbox
  import sn_pkg::*;
  import sn_build_pkg::*;
  import sn_trk_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  sn_dump_t [   NUM_LANES-1:0]             dump_i,
    output logic     [   NUM_LANES-1:0]             dump_ready_o,
    input  logic     [NUM_CHANNELS-1:0][ GEN_W-1:0] gen_i,
    input  logic     [NUM_CHANNELS-1:0]             chan_assigned_i,
    input  logic     [NUM_CHANNELS-1:0]             chan_owner_i,
    output logic     [             1:0]             queue_ready_o,
    input  logic                                    fetch_req_i,
    input  sn_part_e                                fetch_part_i,
    output logic                                    fetch_valid_o,
    output sn_dump_t                                fetch_dump_o,
    output logic     [             1:0][DROP_W-1:0] drop_o,
    output logic     [NUM_CHANNELS-1:0]             occupied_o
);

  // Each lane has its holding register and one waiting register per partition
  localparam int unsigned SLOTS = 3;
  localparam int unsigned SLOT_HOLD = 0;
  localparam int unsigned CANDIDATES = SLOTS * NUM_LANES;
  localparam int unsigned PICK_W = $clog2(CANDIDATES);

  typedef enum logic [1:0] {
    FETCH_IDLE,
    FETCH_QUEUE,
    FETCH_MAIL
  } fetch_state_e;

  // ---------------------------------------------------------------------------
  // Reset guard
  // ---------------------------------------------------------------------------
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Lane intake
  // ---------------------------------------------------------------------------
  logic     [NUM_CHANNELS-1:0][       1:0] occupied_q;
  logic     [NUM_CHANNELS-1:0][       1:0] occupied_d;
  sn_dump_t [   NUM_LANES-1:0]             hold_q;
  logic     [   NUM_LANES-1:0]             hold_valid_q;
  logic     [   NUM_LANES-1:0]             hold_valid_d;
  logic     [   NUM_LANES-1:0]             accept;
  logic     [   NUM_LANES-1:0]             current;
  logic                                    write_valid_q;
  logic     [  CANDIDATES-1:0]             write_select_q;
  logic     [             1:0][DROP_W-1:0] drop_d;
  logic     [             1:0][DROP_W-1:0] drop_q;
  sn_dump_t [   NUM_LANES-1:0][       1:0] wait_q;
  logic     [   NUM_LANES-1:0][       1:0] wait_valid_q;
  logic     [   NUM_LANES-1:0][       1:0] wait_valid_d;
  logic     [   NUM_LANES-1:0]             move;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    logic [CHAN_IDX_W-1:0] chan;

    assign chan = dump_i[l].chan[CHAN_IDX_W-1:0];

    // Ready comes from flops alone. It stays low until the held dump has been
    // written, so the holding register is free when the next dump arrives.
    assign dump_ready_o[l] = active_q && !hold_valid_q[l]
                          && !(write_valid_q && write_select_q[SLOTS*l+SLOT_HOLD]);
    assign accept[l] = dump_i[l].valid && dump_ready_o[l];

    // Generation and owner at arrival
    assign current[l] = (gen_i[chan] == dump_i[l].gen)
                      && chan_assigned_i[chan]
                      && (chan_owner_i[chan] == dump_i[l].part);

    // The payload is taken on every acceptance, so the channel lookup stays
    // off its enable. A dropped dump leaves the register marked empty.
    always_ff @(posedge clk_i) begin
      if (accept[l]) begin
        hold_q[l] <= dump_i[l];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Mailbox writer
  // ---------------------------------------------------------------------------
  // One clock picks a holding or waiting register whose entry is free. The
  // entry is marked occupied from the clock after the pick, which keeps the
  // channel decode off the pick path. No other register can hold the same
  // entry, so nothing else is picked for it meanwhile. The picked register is
  // written into the mailbox and the arrival queue through a registered
  // one-hot select.
  fetch_state_e                  fetch_state_d;
  fetch_state_e                  fetch_state_q;
  logic                          ram_taken;
  logic                          write_go;
  logic                          pick_any;
  logic                          pick_load;
  logic         [    PICK_W-1:0] pick_index;
  logic         [    PICK_W-1:0] rr_next_d;
  logic         [    PICK_W-1:0] rr_next_q;
  logic         [    CHAN_W-1:0] write_chan_q;
  logic                          write_parity_q;
  sn_part_e                      write_part_q;
  sn_dump_t                      write_dump;
  sn_dump_t     [CANDIDATES-1:0] candidate;
  logic         [CANDIDATES-1:0] candidate_free;
  logic         [CANDIDATES-1:0] picked;

  // Fetch reads use both RAMs, so the write waits during those clocks
  assign ram_taken = (fetch_state_q == FETCH_IDLE && fetch_req_i) || (fetch_state_q == FETCH_QUEUE);
  assign write_go  = write_valid_q && !ram_taken;

  // The entry of the picked dump counts as occupied while it waits for its
  // write, because its flag is set only from the clock after the pick.
  function automatic logic entry_taken(logic [CHAN_W-1:0] chan, logic parity);
    return occupied_q[chan[CHAN_IDX_W-1:0]][parity]
        || (write_valid_q && write_chan_q == chan && write_parity_q == parity);
  endfunction

  // A held dump whose entry is still occupied moves to its partition's
  // waiting register of the lane, so the lane can deliver the next dump. A
  // held dump never passes a waiting dump of its own channel.
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_slot
    logic                  hold_blocked;
    logic                  hold_behind;
    logic                  wait_writing;

    assign hold_blocked = entry_taken(hold_q[l].chan, hold_q[l].epoch[0]);
    assign hold_behind  = (wait_valid_q[l][0] && wait_q[l][0].chan == hold_q[l].chan)
                       || (wait_valid_q[l][1] && wait_q[l][1].chan == hold_q[l].chan);
    assign wait_writing = write_valid_q && write_select_q[SLOTS*l+1+hold_q[l].part];

    assign move[l] = hold_valid_q[l] && hold_blocked && !wait_valid_q[l][hold_q[l].part]
                  && !wait_writing;

    assign candidate[SLOTS*l+SLOT_HOLD] = hold_q[l];
    assign candidate_free[SLOTS*l+SLOT_HOLD] = hold_valid_q[l] && !hold_blocked && !hold_behind;

    for (genvar p = 0; p < 2; p++) begin : g_wait
      assign candidate[SLOTS*l+1+p] = wait_q[l][p];
      assign candidate_free[SLOTS*l+1+p] = wait_valid_q[l][p] &&
          !entry_taken(wait_q[l][p].chan, wait_q[l][p].epoch[0]);

      always_ff @(posedge clk_i) begin
        if (move[l] && hold_q[l].part == sn_part_e'(p)) begin
          wait_q[l][p] <= hold_q[l];
        end
      end
    end
  end

  // Round robin over the holding and waiting registers
  always_comb begin
    pick_any   = 1'b0;
    pick_index = rr_next_q;
    for (int k = CANDIDATES - 1; k >= 0; k--) begin
      int unsigned index;
      index = int'(rr_next_q) + k;
      if (index >= CANDIDATES) begin
        index = index - CANDIDATES;
      end
      if (candidate_free[index]) begin
        pick_any   = 1'b1;
        pick_index = PICK_W'(index);
      end
    end
  end

  assign pick_load = pick_any && (!write_valid_q || write_go);

  always_comb begin
    picked = '0;
    if (pick_load) begin
      picked[pick_index] = 1'b1;
    end
    rr_next_d = rr_next_q;
    if (pick_load) begin
      rr_next_d = (pick_index == PICK_W'(CANDIDATES - 1)) ? '0 : pick_index + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_load) begin
      write_chan_q   <= candidate[pick_index].chan;
      write_parity_q <= candidate[pick_index].epoch[0];
      write_part_q   <= candidate[pick_index].part;
    end
  end

  always_comb begin
    write_dump = '0;
    for (int i = 0; i < CANDIDATES; i++) begin
      write_dump = write_dump | (candidate[i] & {DUMP_W{write_select_q[i]}});
    end
  end

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      hold_valid_d[l] = (hold_valid_q[l] && !picked[SLOTS*l+SLOT_HOLD] && !move[l])
                     || (accept[l] && current[l]);
      for (int p = 0; p < 2; p++) begin
        wait_valid_d[l][p] = (wait_valid_q[l][p] && !picked[SLOTS*l+1+p])
                          || (move[l] && hold_q[l].part == sn_part_e'(p));
      end
    end
    drop_d = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (accept[l] && !current[l]) begin
        drop_d[dump_i[l].part] = drop_d[dump_i[l].part] + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Arrival queues
  // ---------------------------------------------------------------------------
  logic         [                    1:0][  QUEUE_PTR_W-1:0] head_d;
  logic         [                    1:0][  QUEUE_PTR_W-1:0] head_q;
  logic         [                    1:0][  QUEUE_PTR_W-1:0] tail_d;
  logic         [                    1:0][  QUEUE_PTR_W-1:0] tail_q;
  logic         [                    1:0][QUEUE_COUNT_W-1:0] count_d;
  logic         [                    1:0][QUEUE_COUNT_W-1:0] count_q;
  logic                                                      queue_req;
  logic                                                      queue_we;
  logic         [$clog2(QUEUE_WORDS)-1:0]                    queue_addr;
  sn_trk_slot_t                                              queue_wdata;
  sn_trk_slot_t                                              queue_rdata;
  logic                                                      pop;

  assign pop = (fetch_state_q == FETCH_IDLE) && fetch_req_i;

  always_comb begin
    head_d  = head_q;
    tail_d  = tail_q;
    count_d = count_q;
    if (write_go) begin
      tail_d[write_part_q]  = tail_q[write_part_q] + 1'b1;
      count_d[write_part_q] = count_q[write_part_q] + 1'b1;
    end
    if (pop) begin
      head_d[fetch_part_i]  = head_q[fetch_part_i] + 1'b1;
      count_d[fetch_part_i] = count_q[fetch_part_i] - 1'b1;
    end
  end

  assign queue_req = write_go || pop;
  assign queue_we = write_go;
  assign queue_addr = pop ? {fetch_part_i, head_q[fetch_part_i]}
                          : {write_part_q, tail_q[write_part_q]};
  assign queue_wdata.chan = write_chan_q;
  assign queue_wdata.parity = write_parity_q;

  sn_ram_sp #(
      .WORDS(QUEUE_WORDS),
      .WIDTH($bits(sn_trk_slot_t))
  ) u_queue_ram (
      .clk_i  (clk_i),
      .req_i  (queue_req),
      .we_i   (queue_we),
      .addr_i (queue_addr),
      .wdata_i(queue_wdata),
      .wmask_i('1),
      .rdata_o(queue_rdata)
  );

  assign queue_ready_o[PART_A] = count_q[PART_A] != '0;
  assign queue_ready_o[PART_B] = count_q[PART_B] != '0;

  // ---------------------------------------------------------------------------
  // Mailbox RAM
  // ---------------------------------------------------------------------------
  logic                          mail_req;
  logic                          mail_we;
  logic     [MAILBOX_ADDR_W-1:0] mail_addr;
  sn_dump_t                      mail_rdata;
  logic                          mail_read;

  assign mail_read = (fetch_state_q == FETCH_QUEUE);
  assign mail_req = write_go || mail_read;
  assign mail_we = write_go;
  assign mail_addr = mail_read ? {queue_rdata.chan[CHAN_IDX_W-1:0], queue_rdata.parity}
                               : {write_chan_q[CHAN_IDX_W-1:0], write_parity_q};

  sn_ram_sp #(
      .WORDS(MAILBOX_WORDS),
      .WIDTH(DUMP_W)
  ) u_mailbox_ram (
      .clk_i  (clk_i),
      .req_i  (mail_req),
      .we_i   (mail_we),
      .addr_i (mail_addr),
      .wdata_i(write_dump),
      .wmask_i('1),
      .rdata_o(mail_rdata)
  );

  // ---------------------------------------------------------------------------
  // Fetch sequence
  // ---------------------------------------------------------------------------
  always_comb begin
    fetch_state_d = fetch_state_q;
    case (fetch_state_q)
      FETCH_IDLE:  if (fetch_req_i) fetch_state_d = FETCH_QUEUE;
      FETCH_QUEUE: fetch_state_d = FETCH_MAIL;
      FETCH_MAIL:  fetch_state_d = FETCH_IDLE;
      default:     fetch_state_d = FETCH_IDLE;
    endcase
  end

  // An entry is occupied from the pick of its dump until the clock in which
  // the datapath takes it. Releasing it at the read would leave the channel
  // shown idle for one clock while its dump is on the way to the datapath.
  logic [CHAN_IDX_W-1:0] release_chan_q;
  logic                  release_parity_q;

  always_ff @(posedge clk_i) begin
    if (mail_read) begin
      release_chan_q   <= queue_rdata.chan[CHAN_IDX_W-1:0];
      release_parity_q <= queue_rdata.parity;
    end
  end

  always_comb begin
    occupied_d = occupied_q;
    if (fetch_state_q == FETCH_MAIL) begin
      occupied_d[release_chan_q][release_parity_q] = 1'b0;
    end
    if (write_valid_q) begin
      occupied_d[write_chan_q[CHAN_IDX_W-1:0]][write_parity_q] = 1'b1;
    end
  end

  assign fetch_valid_o = (fetch_state_q == FETCH_MAIL);
  assign fetch_dump_o  = mail_rdata;
  assign drop_o        = drop_q;

  // A channel is busy while a dump of it is held, waiting, picked or in the mailbox
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      occupied_o[c] = |occupied_q[c] || (write_valid_q && write_chan_q == CHAN_W'(c));
      for (int l = 0; l < NUM_LANES; l++) begin
        if (hold_valid_q[l] && hold_q[l].chan == CHAN_W'(c)) begin
          occupied_o[c] = 1'b1;
        end
        for (int p = 0; p < 2; p++) begin
          if (wait_valid_q[l][p] && wait_q[l][p].chan == CHAN_W'(c)) begin
            occupied_o[c] = 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Control registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupied_q     <= '0;
      hold_valid_q   <= '0;
      wait_valid_q   <= '0;
      write_valid_q  <= 1'b0;
      write_select_q <= '0;
      rr_next_q      <= '0;
      head_q         <= '0;
      tail_q         <= '0;
      count_q        <= '0;
      fetch_state_q  <= FETCH_IDLE;
      drop_q         <= '0;
    end else begin
      occupied_q    <= occupied_d;
      hold_valid_q  <= hold_valid_d;
      wait_valid_q  <= wait_valid_d;
      rr_next_q     <= rr_next_d;
      head_q        <= head_d;
      tail_q        <= tail_d;
      count_q       <= count_d;
      fetch_state_q <= fetch_state_d;
      drop_q        <= drop_d;
      if (pick_load) begin
        write_valid_q  <= 1'b1;
        write_select_q <= picked;
      end else if (write_go) begin
        write_valid_q  <= 1'b0;
        write_select_q <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_STATIC_ASSERT(QueueHoldsAllEntries, QUEUE_DEPTH >= MAILBOX_WORDS)

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane_assert
    for (genvar p = 0; p < 2; p++) begin : g_wait_assert
      `SN_ASSERT(WaitOfItsPartition, wait_valid_q[l][p] |-> wait_q[l][p].part == sn_part_e'(p))
      `SN_ASSERT(WaitNotOverwritten,
                 wait_valid_q[l][p] && !picked[SLOTS*l+1+p] |=> $stable(wait_q[l][p]))
    end
    `SN_ASSERT_HANDSHAKE(DumpHeld, dump_i[l].valid, dump_ready_o[l], dump_i[l])
    `SN_ASSERT(ChannelInRange, dump_i[l].valid |-> 32'(dump_i[l].chan) < NUM_CHANNELS)
    for (genvar m = l + 1; m < NUM_LANES; m++) begin : g_pair
      `SN_ASSERT(OneLanePerEntry,
                 accept[l] && accept[m] |->
                 {dump_i[l].chan, dump_i[l].epoch[0]} != {dump_i[m].chan, dump_i[m].epoch[0]})
    end
  end

  `SN_ASSERT(FetchOnlyWhenQueued,
             fetch_req_i && fetch_state_q == FETCH_IDLE |-> count_q[fetch_part_i] != '0)
  `SN_ASSERT(
      QueueNeverOverflows,
      count_q[PART_A] <= QUEUE_COUNT_W'(QUEUE_DEPTH) && count_q[PART_B] <= QUEUE_COUNT_W'(QUEUE_DEPTH))
  `SN_ASSERT(PickFreeEntry,
             pick_load |->
             !occupied_q[candidate[pick_index].chan[CHAN_IDX_W-1:0]][candidate[pick_index].epoch[0]])
  `SN_ASSERT(PickOneSlot, $onehot0(picked))
  `SN_ASSERT(WriteMarksEntry,
             write_valid_q |=>
             occupied_q[$past(write_chan_q[CHAN_IDX_W-1:0])][$past(write_parity_q)])
  `SN_ASSERT(WriteSelectOneHot, write_valid_q |-> $onehot(write_select_q))
  `SN_ASSERT(WriteMatchesSelect,
             write_valid_q |-> write_dump.chan == write_chan_q && write_dump.part == write_part_q)
  `SN_ASSERT(FetchedEntryOccupied,
             mail_read |-> occupied_q[queue_rdata.chan[CHAN_IDX_W-1:0]][queue_rdata.parity])
  `SN_ASSERT(HandedEntryOccupied,
             fetch_valid_o |-> occupied_q[fetch_dump_o.chan[CHAN_IDX_W-1:0]][fetch_dump_o.epoch[0]])
  `SN_ASSERT(FetchedEntryMatches,
             fetch_valid_o |-> fetch_dump_o.valid && fetch_dump_o.part == $past(fetch_part_i, 2))
  `SN_ASSERT_KNOWN(ReadyKnown, dump_ready_o)

endmodule
