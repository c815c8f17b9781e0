// =============================================================================
// fv_trk_dump_order.sv : dump order from lane intake to tracking records
// =============================================================================
// Dumps count from their acceptance when they pass the intake check of the
// tracking processor, and records from their hand-over to the DMA engine.
module fv_trk_dump_order
  import sn_pkg::*;
  import sn_build_pkg::*;
(
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input sn_dump_t     [   NUM_LANES-1:0]        dump_i,
    input logic         [   NUM_LANES-1:0]        dump_ready_i,
    input logic         [NUM_CHANNELS-1:0][GEN_W-1:0] gen_i,
    input sn_lock_cfg_t                           lock_i,
    input sn_record_t   [             1:0]        record_i,
    input logic         [             1:0]        record_ready_i
);

  logic [NUM_LANES-1:0]              in_valid;
  logic [NUM_LANES-1:0][ CHAN_W-1:0] in_chan;
  logic [NUM_LANES-1:0][  GEN_W-1:0] in_gen;
  logic [NUM_LANES-1:0][EPOCH_W-1:0] in_epoch;
  logic [          1:0]              out_valid;
  logic [          1:0][ CHAN_W-1:0] out_chan;
  logic [          1:0][  GEN_W-1:0] out_gen;
  logic [          1:0][EPOCH_W-1:0] out_epoch;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      logic [$clog2(NUM_CHANNELS)-1:0] c;
      c           = dump_i[l].chan[$clog2(NUM_CHANNELS)-1:0];
      in_valid[l] = dump_i[l].valid && dump_ready_i[l] && (32'(dump_i[l].chan) < NUM_CHANNELS)
          && (dump_i[l].gen == gen_i[c]) && lock_i.chan_assigned[c]
          && (lock_i.chan_owner[c] == dump_i[l].part);
      in_chan[l]  = dump_i[l].chan;
      in_gen[l]   = dump_i[l].gen;
      in_epoch[l] = dump_i[l].epoch;
    end
    for (int p = 0; p < 2; p++) begin
      out_valid[p] = record_i[p].valid && record_ready_i[p];
      out_chan[p]  = record_i[p].chan;
      out_gen[p]   = record_i[p].gen;
      out_epoch[p] = record_i[p].data[63:32];
    end
  end

  fv_dump_order #(
      .IN_PORTS (NUM_LANES),
      .OUT_PORTS(2)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid),
      .in_chan_i  (in_chan),
      .in_gen_i   (in_gen),
      .in_epoch_i (in_epoch),
      .out_valid_i(out_valid),
      .out_chan_i (out_chan),
      .out_gen_i  (out_gen),
      .out_epoch_i(out_epoch)
  );

endmodule

bind sn_trk fv_trk_dump_order u_dump_order_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .dump_i        (dump_i),
    .dump_ready_i  (dump_ready_o),
    .gen_i         (gen_i),
    .lock_i        (lock_i),
    .record_i      (record_o),
    .record_ready_i(record_ready_i)
);
