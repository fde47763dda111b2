// Scheduler properties on the bench wrapper, which holds the timing registers.
bind hbc_pc_sched_tb hbc_pc_sched_prop_chk prop (
    .clk        (clk),
    .rst_n      (rst_n),
    .cfg_timing (cfg_timing),
    .cfg_sched  (cfg_sched),
    .cfg_refresh(cfg_refresh),
    .recovered  (recovered[0]),
    .phy_ready  (phy_ready),
    .ref_tick   (ref_tick),
    .enq_valid  (enq_valid),
    .enq_req    (enq_req),
    .credit     (credit),
    .rd_grant   (rd_grant),
    .wr_grant   (wr_grant),
    .row_cmd    (row_cmd),
    .col_cmd    (col_cmd)
);
