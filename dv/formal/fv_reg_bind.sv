// =============================================================================
// fv_reg_bind.sv : isolation checker bound into the register pages
// =============================================================================
bind sn_reg fv_reg_isolation u_isolation_check (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .page_req_i     (page_req_i),
    .page_rsp_i     (page_rsp_o),
    .lock_req_i     (lock_req_i),
    .lock_rsp_i     (lock_rsp_o),
    .irq_i          (irq_o),
    .lock_cfg_i     (lock_cfg_o),
    .fe_cfg_i       (fe_cfg_o),
    .fe_cmd_i       (fe_cmd_o),
    .im_cfg_i       (im_cfg_o),
    .meas_cfg_i     (meas_cfg_o),
    .chan_req_i     (chan_req_o),
    .code_req_i     (code_req_o),
    .events_i       (events_i),
    .soft_reset_i   (soft_reset_o),
    .dma_cfg_i      (dma_cfg_o),
    .tm_enable_i    (tm_enable_o),
    .class_cfg_i    (class_cfg_o),
    .dma_status_i   (dma_status_i),
    .class_status_i (class_status_i),
    .capture_req_i  (capture_req_o),
    .regulator_i    (regulator_o),
    .acq_job_valid_i(acq_job_valid_o)
);
