// Self-trade checker binding

bind mrg_top mrg_sva_stp #(
    .CFG(CFG)
) u_sva_stp (
    .clk               (clk),
    .rst_n             (rst_sync_n),
    .init_done         (init_done),
    .acct_wr_valid     (u_stp.acct_wr_valid_i),
    .acct_wr           (u_stp.acct_wr_i),
    .iss_valid         (u_stp.iss_valid_i),
    .iss               (u_stp.iss_i),
    .grp_iss           (u_stp.grp_iss_i),
    .stp_valid         (u_stp.stp_valid_i),
    .stp               (u_stp.stp_i),
    .commit_valid      (u_stp.commit_valid_i),
    .commit_accept     (u_stp.commit_accept_i),
    .stp_reason        (u_stp.reason_o),
    .stp_commit        (u_stp.commit_o),
    .rel_valid         (u_stp.rel_valid_i),
    .rel               (u_stp.rel_i),
    .table_init_done   (u_oid.u_table.init_done_o),
    .order_wr          (u_oid.u_table.order_wr_i),
    .report_wr         (u_oid.u_table.report_wr_i),
    .leg_order_wr_en   (u_leg.u_order.wr_en),
    .leg_order_wr_addr (u_leg.u_order.wr_addr),
    .leg_order_wr_data (u_leg.group_order),
    .leg_report_wr_en  (u_leg.init_done_o && u_leg.u_report.wr_en),
    .leg_report_wr_addr(u_leg.u_report.wr_addr),
    .leg_report_wr_data(u_leg.u_report.wr_data)
);
