[tasks]
prove
issue

[options]
prove: mode prove
prove: depth 1
issue: mode prove
issue: depth 2
multiclock off
vcd off

[engines]
smtbmc yices

[script]
prove: read_slang -G TIMING=0 -D FORMAL -D SYNTHESIS --top fv_sched -I rtl/include sn_build_pkg.sv rtl/pkg/sn_pkg.sv rtl/common/sn_ram_sp.sv rtl/sched/sn_sched_pkg.sv rtl/sched/sn_sched_tree.sv rtl/sched/sn_sched.sv fv_sched.sv
issue: read_slang -G TIMING=1 -D FORMAL -D SYNTHESIS --top fv_sched -I rtl/include sn_build_pkg.sv rtl/pkg/sn_pkg.sv rtl/common/sn_ram_sp.sv rtl/sched/sn_sched_pkg.sv rtl/sched/sn_sched_tree.sv rtl/sched/sn_sched.sv fv_sched.sv
prep -flatten -top fv_sched
async2sync
opt -full
opt_clean

[files]
sn_build_pkg.sv
fv_sched.sv
rtl/include/sn_assert.svh ../../rtl/include/sn_assert.svh
rtl/pkg/sn_pkg.sv ../../rtl/pkg/sn_pkg.sv
rtl/common/sn_ram_sp.sv ../../rtl/common/sn_ram_sp.sv
rtl/sched/sn_sched_pkg.sv ../../rtl/sched/sn_sched_pkg.sv
rtl/sched/sn_sched_tree.sv ../../rtl/sched/sn_sched_tree.sv
rtl/sched/sn_sched.sv ../../rtl/sched/sn_sched.sv
