// =============================================================================
// sn_reg_irq.sv : partition interrupt status and soft reset sequence
// =============================================================================
`include "sn_assert.svh"

module sn_reg_irq
  import sn_pkg::*;
  import sn_reg_pkg::*;
#(
    parameter int unsigned CLEAR_COPIES = 1
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          write_status_i,
    input  logic                          write_enable_i,
    input  logic       [       IRQ_W-1:0] wdata_i,
    input  logic                          reset_start_i,
    input  logic                          soft_reset_idle_i,
    input  sn_events_t                    events_i,
    input  logic                          access_error_i,
    input  logic                          time_mark_i,
    output logic       [       IRQ_W-1:0] status_o,
    output logic       [       IRQ_W-1:0] enable_o,
    output logic                          irq_o,
    output logic                          reset_active_o,
    output logic       [CLEAR_COPIES-1:0] clear_o,
    output logic                          reset_armed_o,
    output logic                          reset_done_o,
    output logic       [            31:0] access_errors_o
);

  logic [IRQ_W-1:0] irq_status_d;
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_enable_q;
  logic             irq_q;
  logic             reset_active_q;
  logic             reset_armed_q;
  logic             reset_done_q;
  logic [     31:0] access_errors_q;
  logic             reset_end;
  logic             reset_active_d;

  assign reset_end = reset_active_q && reset_armed_q && soft_reset_idle_i;

  always_comb begin
    reset_active_d = reset_active_q;
    if (reset_start_i) begin
      reset_active_d = 1'b1;
    end else if (reset_end) begin
      reset_active_d = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupt status
  // ---------------------------------------------------------------------------
  sn_events_t events;

  always_comb begin
    events                 = events_i;
    events.access_error    = events_i.access_error || access_error_i;
    events.time_mark       = events_i.time_mark || time_mark_i;
    events.soft_reset_done = events_i.soft_reset_done || reset_end;
  end

  // A clear and a new event in the same clock leave the bit set.
  always_comb begin
    irq_status_d = irq_status_q;
    if (write_status_i) begin
      irq_status_d = irq_status_d & ~wdata_i;
    end
    irq_status_d = irq_status_d | events;
    if (reset_active_q && !reset_end) begin
      irq_status_d = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Control registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q    <= '0;
      irq_enable_q    <= '0;
      irq_q           <= 1'b0;
      reset_active_q  <= 1'b0;
      reset_armed_q   <= 1'b0;
      reset_done_q    <= 1'b0;
      access_errors_q <= '0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_q        <= |(irq_status_q & irq_enable_q);
      if (write_enable_i) begin
        irq_enable_q <= wdata_i;
      end

      reset_active_q <= reset_active_d;
      if (reset_start_i) begin
        reset_done_q <= 1'b0;
      end else if (reset_end) begin
        reset_done_q <= 1'b1;
      end
      reset_armed_q <= reset_active_q && !reset_end;

      if (reset_active_q) begin
        access_errors_q <= '0;
      end else if (access_error_i && !(&access_errors_q)) begin
        access_errors_q <= access_errors_q + 32'd1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Soft reset clear copies
  // ---------------------------------------------------------------------------
  // Every register group that the soft reset clears takes its own copy of
  // reset_active_q, kept apart from it in synthesis to bound the fanout.
  logic [CLEAR_COPIES-1:0] clear_q;

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= '0;
    end else begin
      clear_q <= {CLEAR_COPIES{reset_active_d}};
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign status_o        = irq_status_q;
  assign enable_o        = irq_enable_q;
  assign irq_o           = irq_q;
  assign reset_active_o  = reset_active_q;
  assign clear_o         = clear_q;
  assign reset_armed_o   = reset_armed_q;
  assign reset_done_o    = reset_done_q;
  assign access_errors_o = access_errors_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `SN_ASSERT(DoneOnlyAfterReset, $rose(reset_done_q) |-> $past(reset_active_q))
  `SN_ASSERT(ClearCopiesEqual, clear_q == {CLEAR_COPIES{reset_active_q}})
  `SN_COVER(ClearMeetsEvent, write_status_i && |(events & wdata_i))

endmodule
