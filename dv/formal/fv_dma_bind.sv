// =============================================================================
// fv_dma_bind.sv : window and ring isolation checker bound into the DMA
// =============================================================================
// The unit bench offers records with a free payload, so only the records
// that the engine forms itself are checked for their partition
bind sn_dma fv_dma_isolation #(
    .TAG_INPUTS(1'b0)
) u_isolation_check (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .lock_cfg_i   (lock_cfg_i),
    .ring_cfg_i   (ring_cfg_i),
    .ring_status_i(ring_status_o),
    .soft_reset_i (soft_reset_i),
    .mem_req_i    (mem_req_o),
    .mem_rsp_i    (mem_rsp_i)
);
