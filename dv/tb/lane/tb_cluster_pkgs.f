rtl/sched/sn_sched_pkg.sv
rtl/ctx/sn_ctx_pkg.sv
