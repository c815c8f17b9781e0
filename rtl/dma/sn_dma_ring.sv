// =============================================================================
// sn_dma_ring.sv : ring indices, window check and drop count
// =============================================================================
`include "sn_assert.svh"

module sn_dma_ring
  import sn_pkg::*;
  import sn_reg_pkg::*;
  import sn_dma_pkg::*;
(
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 soft_reset_i,
    input sn_dma_ring_cfg_t                     cfg_i,
    input logic             [   AXI_ADDR_W-1:0] window_base_i,
    input logic             [   AXI_ADDR_W-1:0] window_size_i,
    input logic             [OUTSTANDING_W-1:0] outstanding_i,

    output logic                  accept_o,
    output logic                  open_o,
    output logic [AXI_ADDR_W-1:0] address_o,
    input  logic                  issue_i,
    input  logic                  drop_i,
    input  logic                  lost_i,
    input  logic                  response_i,
    input  logic                  response_error_i,
    input  logic                  halt_i,

    output sn_dma_ring_status_t status_o,
    output logic                full_event_o,
    output logic                error_event_o
);

  localparam int unsigned END_W = AXI_ADDR_W + 1;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  // The ring registers and the window are sampled once, so no path starts at the
  // register unit, and the check follows them by one more clock.
  sn_dma_ring_cfg_t                  cfg_q;
  logic             [AXI_ADDR_W-1:0] window_base_q;
  logic             [AXI_ADDR_W-1:0] window_size_q;
  logic                              activate;
  logic                              restart_q;

  // The page clears the read index in the clock after activation, so the two
  // values sampled before that clear arrives are replaced by 0.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q         <= '0;
      restart_q     <= 1'b0;
      window_base_q <= '0;
      window_size_q <= '0;
    end else begin
      cfg_q         <= cfg_i;
      restart_q     <= activate;
      window_base_q <= window_base_i;
      window_size_q <= window_size_i;
      if (activate || restart_q) begin
        cfg_q.read_index <= '0;
      end
    end
  end

  logic [END_W-1:0] ring_end;
  logic [END_W-1:0] window_end;
  logic             settings_ok_q;

  assign ring_end   = END_W'(cfg_q.base) + (END_W'(cfg_q.size) << RECORD_SHIFT);
  assign window_end = END_W'(window_base_q) + END_W'(window_size_q);

  // The check made in the activation clock leaves out the read index, which
  // was sampled before the page cleared it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settings_ok_q <= 1'b0;
    end else begin
      settings_ok_q <= (cfg_q.size != '0)
                    && ((cfg_q.read_index < cfg_q.size) || activate)
                    && (cfg_q.base >= window_base_q)
                    && (ring_end <= window_end);
    end
  end

  // ---------------------------------------------------------------------------
  // Indices
  // ---------------------------------------------------------------------------
  logic                    active_q;
  logic                    halted_q;
  logic [  RING_IDX_W-1:0] issue_index_q;
  logic [  RING_IDX_W-1:0] write_index_q;
  logic [DROP_COUNT_W-1:0] drops_q;
  logic [  RING_IDX_W-1:0] issue_next;
  logic [  RING_IDX_W-1:0] write_next;
  logic                    full;

  logic                    drop_q;
  logic                    lost_q;
  logic [  DROP_COUNT_W:0] drops_sum;
  logic [DROP_COUNT_W-1:0] saturated_drops;

  // Drops are counted a clock after they happen, so the count adds only flops.
  assign drops_sum       = (DROP_COUNT_W + 1)'(drops_q) + (DROP_COUNT_W + 1)'(drop_q)
                         + (DROP_COUNT_W + 1)'(lost_q);
  assign saturated_drops = drops_sum[DROP_COUNT_W] ? '1 : drops_sum[DROP_COUNT_W-1:0];

  assign issue_next = (issue_index_q == cfg_q.size - 1'b1) ? '0 : issue_index_q + 1'b1;
  assign write_next = (write_index_q == cfg_q.size - 1'b1) ? '0 : write_index_q + 1'b1;
  assign full = (issue_next == cfg_q.read_index);

  // A ring starts at index zero, once its earlier writes have all completed.
  assign activate = !soft_reset_i && !active_q && cfg_q.enable && settings_ok_q
                  && (outstanding_i == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q      <= 1'b0;
      halted_q      <= 1'b0;
      issue_index_q <= '0;
      write_index_q <= '0;
      drops_q       <= '0;
      drop_q        <= 1'b0;
      lost_q        <= 1'b0;
    end else if (soft_reset_i) begin
      active_q      <= 1'b0;
      halted_q      <= 1'b0;
      issue_index_q <= '0;
      write_index_q <= '0;
      drops_q       <= '0;
      drop_q        <= 1'b0;
      lost_q        <= 1'b0;
    end else begin
      if (activate) begin
        active_q      <= 1'b1;
        issue_index_q <= '0;
        write_index_q <= '0;
      end else begin
        if (!cfg_q.enable || !settings_ok_q) begin
          active_q <= 1'b0;
        end
        if (issue_i) begin
          issue_index_q <= issue_next;
        end
        if (response_i && !response_error_i && !halted_q) begin
          write_index_q <= write_next;
        end
      end
      if ((response_i && response_error_i) || halt_i) begin
        halted_q <= 1'b1;
      end
      drops_q <= saturated_drops;
      drop_q  <= drop_i;
      lost_q  <= lost_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign accept_o              = active_q && !halted_q && !full;
  assign open_o                = active_q && !halted_q;
  assign address_o             = cfg_q.base + (AXI_ADDR_W'(issue_index_q) << RECORD_SHIFT);

  assign status_o.active       = active_q;
  assign status_o.halted       = halted_q;
  assign status_o.window_error = cfg_q.enable && !settings_ok_q;
  assign status_o.busy         = (outstanding_i != '0);
  assign status_o.write_index  = write_index_q;
  assign status_o.drops        = drops_q;

  // Events are registered, because the full decision reaches back to the
  // ring settings and a port-to-port path cannot meet the slow corner.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_event_o  <= 1'b0;
      error_event_o <= 1'b0;
    end else begin
      full_event_o  <= (drop_i || lost_i) && !soft_reset_i;
      error_event_o <= ((response_i && response_error_i) || halt_i) && !soft_reset_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // The full decision is a clock old at the issue. Only the ring's own issue
  // moves the issue index, so a ring that had room still has room.
  `SN_ASSERT(IssueOnlyWhenOpen, issue_i |-> open_o)
  `SN_ASSERT(IssueIndexInRing, (active_q && cfg_q.enable) |-> (issue_index_q < cfg_q.size))
  `SN_ASSERT(WriteIndexInRing, (active_q && cfg_q.enable) |-> (write_index_q < cfg_q.size))
  `SN_ASSERT(BaseAligned, cfg_q.base[RECORD_SHIFT-1:0] == '0)
  `SN_ASSERT(NoDropAndIssue, !(drop_i && issue_i))
  `SN_ASSERT(RestartEmpty, restart_q |-> (cfg_q.read_index == '0) && (issue_index_q == '0))
  `SN_COVER(RingFull, active_q && full)
  `SN_COVER(RingHalted, halted_q)

endmodule
