[tasks]
all_traffic
dump_writes
reach
reach_reads

[options]
all_traffic: mode bmc
all_traffic: depth 16
dump_writes: mode bmc
dump_writes: depth 24
reach: mode cover
reach: depth 24
reach_reads: mode cover
reach_reads: depth 8
multiclock off
vcd off

[engines]
smtbmc bitwuzla

[script]
all_traffic: read_slang -D FORMAL -D SYNTHESIS --top fv_dma -I rtl/include sn_build_pkg.sv rtl/pkg/sn_pkg.sv rtl/common/sn_ram_sp.sv rtl/reg/sn_reg_pkg.sv rtl/dma/sn_dma_pkg.sv rtl/dma/sn_dma_fifo.sv rtl/dma/sn_dma_queue.sv rtl/dma/sn_dma_ring.sv rtl/dma/sn_dma_bucket.sv rtl/dma/sn_dma_read.sv rtl/dma/sn_dma_capture.sv rtl/dma/sn_dma_occupancy.sv rtl/dma/sn_dma_write.sv rtl/dma/sn_dma.sv fv_dma_isolation.sv fv_dma.sv
reach: read_slang -G DUMPS_ONLY=1 -D FORMAL -D SYNTHESIS --top fv_dma -I rtl/include sn_build_pkg.sv rtl/pkg/sn_pkg.sv rtl/common/sn_ram_sp.sv rtl/reg/sn_reg_pkg.sv rtl/dma/sn_dma_pkg.sv rtl/dma/sn_dma_fifo.sv rtl/dma/sn_dma_queue.sv rtl/dma/sn_dma_ring.sv rtl/dma/sn_dma_bucket.sv rtl/dma/sn_dma_read.sv rtl/dma/sn_dma_capture.sv rtl/dma/sn_dma_occupancy.sv rtl/dma/sn_dma_write.sv rtl/dma/sn_dma.sv fv_dma_isolation.sv fv_dma.sv
reach_reads: read_slang -D FORMAL -D SYNTHESIS --top fv_dma -I rtl/include sn_build_pkg.sv rtl/pkg/sn_pkg.sv rtl/common/sn_ram_sp.sv rtl/reg/sn_reg_pkg.sv rtl/dma/sn_dma_pkg.sv rtl/dma/sn_dma_fifo.sv rtl/dma/sn_dma_queue.sv rtl/dma/sn_dma_ring.sv rtl/dma/sn_dma_bucket.sv rtl/dma/sn_dma_read.sv rtl/dma/sn_dma_capture.sv rtl/dma/sn_dma_occupancy.sv rtl/dma/sn_dma_write.sv rtl/dma/sn_dma.sv fv_dma_isolation.sv fv_dma.sv
dump_writes: read_slang -G DUMPS_ONLY=1 -D FORMAL -D SYNTHESIS --top fv_dma -I rtl/include sn_build_pkg.sv rtl/pkg/sn_pkg.sv rtl/common/sn_ram_sp.sv rtl/reg/sn_reg_pkg.sv rtl/dma/sn_dma_pkg.sv rtl/dma/sn_dma_fifo.sv rtl/dma/sn_dma_queue.sv rtl/dma/sn_dma_ring.sv rtl/dma/sn_dma_bucket.sv rtl/dma/sn_dma_read.sv rtl/dma/sn_dma_capture.sv rtl/dma/sn_dma_occupancy.sv rtl/dma/sn_dma_write.sv rtl/dma/sn_dma.sv fv_dma_isolation.sv fv_dma.sv
prep -flatten -top fv_dma
async2sync
opt -full
opt_clean

[files]
sn_build_pkg.sv
fv_dma_isolation.sv
fv_dma.sv
rtl/include/sn_assert.svh ../../rtl/include/sn_assert.svh
rtl/pkg/sn_pkg.sv ../../rtl/pkg/sn_pkg.sv
rtl/common/sn_ram_sp.sv ../../rtl/common/sn_ram_sp.sv
rtl/reg/sn_reg_pkg.sv ../../rtl/reg/sn_reg_pkg.sv
rtl/dma/sn_dma_pkg.sv ../../rtl/dma/sn_dma_pkg.sv
rtl/dma/sn_dma_fifo.sv ../../rtl/dma/sn_dma_fifo.sv
rtl/dma/sn_dma_queue.sv ../../rtl/dma/sn_dma_queue.sv
rtl/dma/sn_dma_ring.sv ../../rtl/dma/sn_dma_ring.sv
rtl/dma/sn_dma_bucket.sv ../../rtl/dma/sn_dma_bucket.sv
rtl/dma/sn_dma_read.sv ../../rtl/dma/sn_dma_read.sv
rtl/dma/sn_dma_capture.sv ../../rtl/dma/sn_dma_capture.sv
rtl/dma/sn_dma_occupancy.sv ../../rtl/dma/sn_dma_occupancy.sv
rtl/dma/sn_dma_write.sv ../../rtl/dma/sn_dma_write.sv
rtl/dma/sn_dma.sv ../../rtl/dma/sn_dma.sv
