// Checker bindings

// The checker takes the package's message types, which the top level gives the unit
bind mrg_dec mrg_sva_dec #(
    .CFG(CFG)
) u_sva_dec (
    .clk             (clk),
    .rst_n           (rst_n),
    .msg_valid_i     (msg_valid_i),
    .msg_i           (msg_i),
    .lane_res_valid_i(lane_res_valid_i),
    .lane_res_i      (lane_res_i),
    .unit_valid_i    (unit_valid_i),
    .unit_i          (unit_i),
    .pos_valid_i     (pos_valid_i),
    .pos_i           (pos_i),
    .iss_valid_o     (iss_valid_o),
    .iss_o           (iss_o),
    .iss_lane_valid_o(iss_lane_valid_o),
    .iss_lane_o      (iss_lane_o),
    .iss_pos_valid_o (iss_pos_valid_o),
    .iss_pos_o       (iss_pos_o),
    .oid_reason_i    (oid_reason_i),
    .thr_reason_i    (thr_reason_i),
    .expo_reason_i   (expo_reason_i),
    .leg_reason_i    (leg_reason_i),
    .pos_reason_i    (pos_reason_i),
    .commit_valid_o  (commit_valid_o),
    .commit_accept_o (commit_accept_o),
    .cnt_reason_o    (cnt_reason_o),
    .push_valid_q    (push_valid_q),
    .push_accept_q   (push_accept_q),
    .push_data       (push_data),
    .ord_free        (ord_free),
    .rej_free        (rej_free),
    .flight_q        (flight_q),
    .ord_out_tvalid  (ord_out_tvalid),
    .ord_out_tready  (ord_out_tready),
    .ord_out_tdata   (ord_out_tdata),
    .ord_out_tkeep   (ord_out_tkeep),
    .ord_out_tlast   (ord_out_tlast),
    .rej_out_tvalid  (rej_out_tvalid),
    .rej_out_tready  (rej_out_tready),
    .rej_out_tdata   (rej_out_tdata),
    .rej_out_tkeep   (rej_out_tkeep),
    .rej_out_tlast   (rej_out_tlast)
);

bind mrg_top mrg_sva_band #(
    .CFG(CFG)
) u_sva_band (
    .clk           (clk),
    .rst_n         (rst_sync_n),
    .ins_wr_valid  (ins_wr_valid),
    .ins_wr        (ins_wr),
    .band_wr_valid (band_wr_valid),
    .band_wr       (band_wr),
    .msg_valid     (msg_valid),
    .msg           (msg),
    .lane_res_valid(lane_res_valid),
    .lane_res      (lane_res)
);

bind mrg_top mrg_sva_expo #(
    .CFG(CFG)
) u_sva_expo (
    .clk                  (clk),
    .rst_n                (rst_sync_n),
    .init_done            (init_done),
    .iss_valid            (iss_valid),
    .rpt_valid            (rpt_valid),
    .table_init_done      (u_oid.u_table.init_done_o),
    .order_wr             (u_oid.u_table.order_wr_i),
    .report_wr            (u_oid.u_table.report_wr_i),
    .ord_rd_en            (u_oid.u_table.ord_rd_en_i),
    .ord_rd_sets          (u_oid.u_table.ord_rd_sets_i),
    .ord_rd_order         (u_oid.u_table.ord_rd_order_o),
    .ord_rd_request       (u_oid.u_table.ord_rd_request_o),
    .ord_rd_report        (u_oid.u_table.ord_rd_report_o),
    .rpt_rd_en            (u_oid.u_table.rpt_rd_en_i),
    .rpt_rd_sets          (u_oid.u_table.rpt_rd_sets_i),
    .rpt_rd_order         (u_oid.u_table.rpt_rd_order_o),
    .rpt_rd_request       (u_oid.u_table.rpt_rd_request_o),
    .rpt_rd_report        (u_oid.u_table.rpt_rd_report_o),
    .reserved_buy_wr_en   (u_expo.u_ord.u_reserved_buy.wr_en),
    .reserved_buy_wr_addr (u_expo.u_ord.u_reserved_buy.wr_addr),
    .reserved_buy_wr_data (u_expo.u_ord.u_reserved_buy.wr_data),
    .reserved_sell_wr_en  (u_expo.u_ord.u_reserved_sell.wr_en),
    .reserved_sell_wr_addr(u_expo.u_ord.u_reserved_sell.wr_addr),
    .reserved_sell_wr_data(u_expo.u_ord.u_reserved_sell.wr_data),
    .released_wr_en       (u_expo.u_rpt.u_own.wr_en),
    .released_wr_addr     (u_expo.u_rpt.u_own.wr_addr),
    .released_wr_data     (u_expo.u_rpt.u_own.wr_data),
    .leg_order_wr_en      (u_leg.u_order.wr_en),
    .leg_order_wr_addr    (u_leg.u_order.wr_addr),
    .leg_order_wr_data    (u_leg.group_order),
    .leg_report_wr_en     (u_leg.init_done_o && u_leg.u_report.wr_en),
    .leg_report_wr_addr   (u_leg.u_report.wr_addr),
    .leg_report_wr_data   (u_leg.u_report.wr_data)
);
