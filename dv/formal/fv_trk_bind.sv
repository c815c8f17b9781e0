// =============================================================================
// fv_trk_bind.sv : dump order checkers bound into the tracking mailbox
// =============================================================================
module fv_trk_order_all
  import sn_pkg::*;
  import sn_build_pkg::*;
(
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input sn_dump_t [   NUM_LANES-1:0]            dump_i,
    input logic     [   NUM_LANES-1:0]            dump_ready_i,
    input logic     [NUM_CHANNELS-1:0][GEN_W-1:0] gen_i,
    input logic     [NUM_CHANNELS-1:0]            chan_assigned_i,
    input logic     [NUM_CHANNELS-1:0]            chan_owner_i,
    input logic                                   fetch_valid_i,
    input sn_dump_t                               fetch_dump_i
);

  // The wait bound is the 16-bit age counter's range, far above the tracking
  // wait of the specification, because the benches stall the record outputs.
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan
    fv_trk_order #(
        .CHAN     (c),
        .AGE_LIMIT(65535)
    ) u_order (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .dump_i         (dump_i),
        .dump_ready_i   (dump_ready_i),
        .gen_i          (gen_i),
        .chan_assigned_i(chan_assigned_i),
        .chan_owner_i   (chan_owner_i),
        .fetch_valid_i  (fetch_valid_i),
        .fetch_dump_i   (fetch_dump_i)
    );
  end

endmodule

bind sn_trk_mailbox fv_trk_order_all u_order_check (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .dump_i         (dump_i),
    .dump_ready_i   (dump_ready_o),
    .gen_i          (gen_i),
    .chan_assigned_i(chan_assigned_i),
    .chan_owner_i   (chan_owner_i),
    .fetch_valid_i  (fetch_valid_o),
    .fetch_dump_i   (fetch_dump_o)
);
