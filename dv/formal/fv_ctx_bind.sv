// =============================================================================
// fv_ctx_bind.sv : isolation checker bound into the channel store
// =============================================================================
bind sn_ctx fv_ctx_isolation #(
    .WATCH_WORD(16)
) u_isolation_check (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .watch_chan_i(7'd0),
    .soft_reset_i(soft_reset_i),
    .lock_cfg_i  (lock_cfg_i),
    .chan_req_i  (chan_req_i),
    .chan_rsp_i  (chan_rsp_o),
    .sched_ctl_i (sched_ctl_o),
    .part_stop_i (part_stop_o),
    .chan_gen_i  (chan_gen_o),
    .chan_run_i  (chan_run_o),
    .chan_live_i (chan_live_o)
);
