// =============================================================================
// fv_dump_order.sv : dump count and epoch order across one stage
// =============================================================================
// A stage takes dumps in on IN_PORTS ports (valid, channel, generation,
// epoch) and passes them out on OUT_PORTS ports. For every channel and
// generation the stage must pass out each epoch at most once, in rising epoch
// order, and never one that it has not taken in. A new generation of a
// channel starts a new run. A channel uses at most one port of each side in
// a clock. Epochs are compared as 32-bit differences, so they may wrap.
module fv_dump_order
  import sn_pkg::*;
  import sn_build_pkg::*;
#(
    parameter int unsigned IN_PORTS  = 1,
    parameter int unsigned OUT_PORTS = 1
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic [ IN_PORTS-1:0]                 in_valid_i,
    input logic [ IN_PORTS-1:0][ CHAN_W-1:0]    in_chan_i,
    input logic [ IN_PORTS-1:0][  GEN_W-1:0]    in_gen_i,
    input logic [ IN_PORTS-1:0][EPOCH_W-1:0]    in_epoch_i,
    input logic [OUT_PORTS-1:0]                 out_valid_i,
    input logic [OUT_PORTS-1:0][ CHAN_W-1:0]    out_chan_i,
    input logic [OUT_PORTS-1:0][  GEN_W-1:0]    out_gen_i,
    input logic [OUT_PORTS-1:0][EPOCH_W-1:0]    out_epoch_i
);

  localparam int unsigned COUNT_W = 8;

  // ---------------------------------------------------------------------------
  // Dumps of each channel in this clock
  // ---------------------------------------------------------------------------
  logic [NUM_CHANNELS-1:0]              take;
  logic [NUM_CHANNELS-1:0][GEN_W-1:0]   take_gen;
  logic [NUM_CHANNELS-1:0][EPOCH_W-1:0] take_epoch;
  logic [NUM_CHANNELS-1:0]              give;
  logic [NUM_CHANNELS-1:0][GEN_W-1:0]   give_gen;
  logic [NUM_CHANNELS-1:0][EPOCH_W-1:0] give_epoch;

  always_comb begin
    take       = '0;
    take_gen   = '0;
    take_epoch = '0;
    give       = '0;
    give_gen   = '0;
    give_epoch = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int i = 0; i < IN_PORTS; i++) begin
        if (in_valid_i[i] && 32'(in_chan_i[i]) == c) begin
          take[c]       = 1'b1;
          take_gen[c]   = in_gen_i[i];
          take_epoch[c] = in_epoch_i[i];
        end
      end
      for (int o = 0; o < OUT_PORTS; o++) begin
        if (out_valid_i[o] && 32'(out_chan_i[o]) == c) begin
          give[c]       = 1'b1;
          give_gen[c]   = out_gen_i[o];
          give_epoch[c] = out_epoch_i[o];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Runs per channel
  // ---------------------------------------------------------------------------
  logic [NUM_CHANNELS-1:0]               in_seen_q;
  logic [NUM_CHANNELS-1:0][GEN_W-1:0]    in_gen_q;
  logic [NUM_CHANNELS-1:0][EPOCH_W-1:0]  in_epoch_q;
  logic [NUM_CHANNELS-1:0]               out_seen_q;
  logic [NUM_CHANNELS-1:0][GEN_W-1:0]    out_gen_q;
  logic [NUM_CHANNELS-1:0][EPOCH_W-1:0]  out_epoch_q;
  logic [NUM_CHANNELS-1:0][COUNT_W-1:0]  held_q;
  logic [NUM_CHANNELS-1:0]               same_run;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      same_run[c] = in_seen_q[c] && (give_gen[c] == in_gen_q[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_seen_q   <= '0;
      in_gen_q    <= '0;
      in_epoch_q  <= '0;
      out_seen_q  <= '0;
      out_gen_q   <= '0;
      out_epoch_q <= '0;
      held_q      <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (take[c]) begin
          in_seen_q[c]  <= 1'b1;
          in_gen_q[c]   <= take_gen[c];
          in_epoch_q[c] <= take_epoch[c];
        end
        if (take[c] && (!in_seen_q[c] || take_gen[c] != in_gen_q[c])) begin
          held_q[c] <= COUNT_W'(1);
        end else begin
          held_q[c] <= held_q[c] + COUNT_W'(take[c] && held_q[c] != '1)
              - COUNT_W'(give[c] && same_run[c] && held_q[c] != '0);
        end
        if (give[c]) begin
          out_seen_q[c]  <= 1'b1;
          out_gen_q[c]   <= give_gen[c];
          out_epoch_q[c] <= give_epoch[c];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  // The lanes deliver a run's epochs in rising order, which the stage relies
  // on. A dump passed out must be later than the run's last one passed out,
  // not later than its last one taken in, and one of the run must be held.
  // A channel that has taken nothing in since reset passes nothing out.
  logic [NUM_CHANNELS-1:0] chk_in_order;
  logic [NUM_CHANNELS-1:0] chk_out_order;
  logic [NUM_CHANNELS-1:0] chk_out_taken;
  logic [NUM_CHANNELS-1:0] chk_out_held;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      chk_in_order[c] = !take[c] || !in_seen_q[c] || (take_gen[c] != in_gen_q[c])
          || ($signed(take_epoch[c] - in_epoch_q[c]) > 0);
      chk_out_order[c] = !give[c] || !out_seen_q[c] || (give_gen[c] != out_gen_q[c])
          || ($signed(give_epoch[c] - out_epoch_q[c]) > 0);
      chk_out_taken[c] = !give[c] || (in_seen_q[c]
          && (!same_run[c] || $signed(in_epoch_q[c] - give_epoch[c]) >= 0));
      chk_out_held[c] = !give[c] || !same_run[c] || (held_q[c] != '0);
    end
  end

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assume (&chk_in_order);
      assert (&chk_out_order);
      assert (&chk_out_taken);
      assert (&chk_out_held);
    end
  end
`else
  EnvInOrder: assert property (@(posedge clk_i) disable iff (!rst_ni) &chk_in_order);
  ChkOutOrder: assert property (@(posedge clk_i) disable iff (!rst_ni) &chk_out_order);
  ChkOutTaken: assert property (@(posedge clk_i) disable iff (!rst_ni) &chk_out_taken);
  ChkOutHeld: assert property (@(posedge clk_i) disable iff (!rst_ni) &chk_out_held);
`endif

endmodule
