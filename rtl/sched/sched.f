rtl/sched/sn_sched_pkg.sv
rtl/sched/sn_sched_tree.sv
rtl/sched/sn_sched.sv
rtl/sched/sn_sched_busy.sv
