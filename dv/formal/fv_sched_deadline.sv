// =============================================================================
// fv_sched_deadline.sv : deadline checker on one lane's scheduler
// =============================================================================
// A job must be issued while the lane can still finish it by its deadline,
// and no deadline miss is reported. Both hold only under admitted load with
// no channel held for its update entry, so the checker is bound only into
// tests that run such a load. JOB_CLOCKS is one job of 2,048 samples at 16
// samples per clock plus the lane's overhead.
module fv_sched_deadline
  import sn_pkg::*;
  import sn_sched_pkg::*;
#(
    parameter int unsigned JOB_CLOCKS = 144
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic     [TICK_W-1:0] tick_i,
    input sn_job_t               job_i,
    input sn_sched_miss_t        miss_i
);

  logic chk_issue;
  logic chk_miss;

  assign chk_issue = !job_i.valid || (tick_i + TICK_W'(JOB_CLOCKS) <= job_i.deadline);
  assign chk_miss  = !miss_i.valid;

  ChkIssue: assert property (@(posedge clk_i) disable iff (!rst_ni) chk_issue);
  ChkMiss: assert property (@(posedge clk_i) disable iff (!rst_ni) chk_miss);

endmodule

bind sn_sched fv_sched_deadline u_deadline_check (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .tick_i(tick_i),
    .job_i (job_o),
    .miss_i(miss_o)
);
