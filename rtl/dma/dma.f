rtl/dma/sn_dma_pkg.sv
rtl/dma/sn_dma_fifo.sv
rtl/dma/sn_dma_queue.sv
rtl/dma/sn_dma_ring.sv
rtl/dma/sn_dma_bucket.sv
rtl/dma/sn_dma_read.sv
rtl/dma/sn_dma_capture.sv
rtl/dma/sn_dma_occupancy.sv
rtl/dma/sn_dma_write.sv
rtl/dma/sn_dma.sv
