// =============================================================================
// fv_trk_mailbox.sv : proof bench of the tracking mailbox and queues
// =============================================================================
module fv_trk_mailbox
  import sn_pkg::*;
  import sn_build_pkg::*;
  import sn_trk_pkg::*;
#(
    parameter int unsigned ORDER_W = 3
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic     [   NUM_LANES-1:0]               valid_i,
    input logic     [   NUM_LANES-1:0][         1:0] chan_i,
    input logic     [   NUM_LANES-1:0][         1:0] gen_i,
    input logic     [   NUM_LANES-1:0]               part_i,
    input logic     [   NUM_LANES-1:0][ORDER_W-1:0]  epoch_i,
    input logic     [NUM_CHANNELS-1:0][         1:0] chan_gen_i,
    input logic     [NUM_CHANNELS-1:0]               chan_assigned_i,
    input logic     [NUM_CHANNELS-1:0]               chan_owner_i
);

  localparam int unsigned WATCHED = 1;

  // Dumps and generations are built from narrow free inputs, because no
  // control decision reads the taps or the measurement fields.
  sn_dump_t [   NUM_LANES-1:0]            dump_i;
  logic     [NUM_CHANNELS-1:0][GEN_W-1:0] gen;

  always_comb begin
    dump_i = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      dump_i[l].valid = valid_i[l];
      dump_i[l].chan  = CHAN_W'(chan_i[l]);
      dump_i[l].gen   = GEN_W'(gen_i[l]);
      dump_i[l].part  = sn_part_e'(part_i[l]);
      dump_i[l].epoch = EPOCH_W'(epoch_i[l]);
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      gen[c] = GEN_W'(chan_gen_i[c]);
    end
  end

  logic     [NUM_LANES-1:0]      dump_ready;
  logic     [          1:0]      queue_ready;
  logic                          fetch_req;
  sn_part_e                      fetch_part;
  logic                          fetch_valid;
  sn_dump_t                      fetch_dump;
  logic     [1:0][DROP_W-1:0]    drop;
  logic     [NUM_CHANNELS-1:0]   occupied;

  sn_trk_mailbox u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .dump_i         (dump_i),
      .dump_ready_o   (dump_ready),
      .gen_i          (gen),
      .chan_assigned_i(chan_assigned_i),
      .chan_owner_i   (chan_owner_i),
      .queue_ready_o  (queue_ready),
      .fetch_req_i    (fetch_req),
      .fetch_part_i   (fetch_part),
      .fetch_valid_o  (fetch_valid),
      .fetch_dump_o   (fetch_dump),
      .drop_o         (drop),
      .occupied_o     (occupied)
  );

  // ---------------------------------------------------------------------------
  // Reset at the start
  // ---------------------------------------------------------------------------
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // ---------------------------------------------------------------------------
  // Fetcher
  // ---------------------------------------------------------------------------
  // Like the datapath, it asks only when idle and alternates the partitions
  // when both have work.
  logic [1:0] wait_q;
  sn_part_e   last_q;

  always_comb begin
    fetch_req  = (wait_q == '0) && (queue_ready != '0);
    fetch_part = queue_ready[PART_A] && (!queue_ready[PART_B] || last_q == PART_B) ? PART_A
                                                                                : PART_B;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
      last_q <= PART_B;
    end else if (fetch_req) begin
      wait_q <= 2'd2;
      last_q <= fetch_part;
    end else if (wait_q != '0) begin
      wait_q <= wait_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Lane rules
  // ---------------------------------------------------------------------------
  // A dump is held with its payload until taken, and two lanes never offer
  // the same mailbox entry.
  always_comb begin
    if (rst_ni) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        for (int m = l + 1; m < NUM_LANES; m++) begin
          assume (!(dump_i[l].valid && dump_i[m].valid
                    && dump_i[l].chan == dump_i[m].chan
                    && dump_i[l].epoch[0] == dump_i[m].epoch[0]));
        end
      end
    end
  end

  sn_dump_t [NUM_LANES-1:0] dump_q;
  logic     [NUM_LANES-1:0] pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      dump_q    <= '0;
    end else begin
      for (int l = 0; l < NUM_LANES; l++) begin
        pending_q[l] <= dump_i[l].valid && !dump_ready[l];
        dump_q[l]    <= dump_i[l];
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        if (pending_q[l]) begin
          assume (dump_i[l] == dump_q[l]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Order of the watched channel
  // ---------------------------------------------------------------------------
  // No wait bound is checked, because a dump of the watched channel can wait
  // longer than any bound that a proof of this depth could reach.
  fv_trk_order #(
      .CHAN     (WATCHED),
      .AGE_LIMIT(0),
      .ORDER_W  (ORDER_W)
  ) u_order (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .dump_i         (dump_i),
      .dump_ready_i   (dump_ready),
      .gen_i          (gen),
      .chan_assigned_i(chan_assigned_i),
      .chan_owner_i   (chan_owner_i),
      .fetch_valid_i  (fetch_valid),
      .fetch_dump_i   (fetch_dump)
  );

endmodule
