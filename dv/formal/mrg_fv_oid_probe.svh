// Bring out the lookup state of u_oid

for (genvar stage = OidReadStage; stage <= OidLastStage; stage++) begin : g_probe_stage
  assign oid_state_o.ord.valid[stage] = u_oid.u_ord_pipe.valid_q[stage];
  assign oid_state_o.ord.id[stage] = u_oid.u_ord_pipe.id_q[stage];
  assign oid_state_o.ord.sets[stage] = u_oid.u_ord_pipe.sets_q[stage];
  assign oid_state_o.rpt.valid[stage] = u_oid.u_rpt_pipe.valid_q[stage];
  assign oid_state_o.rpt.id[stage] = u_oid.u_rpt_pipe.id_q[stage];
  assign oid_state_o.rpt.sets[stage] = u_oid.u_rpt_pipe.sets_q[stage];
  assign oid_state_o.ord_data[stage] = u_oid.u_ord_pipe.data_q[stage];
end

for (genvar stage = OidViewStage; stage <= OidLastStage; stage++) begin : g_probe_view
  assign oid_state_o.ord.view[stage] = u_oid.u_ord_pipe.view_q[stage];
  assign oid_state_o.rpt.view[stage] = u_oid.u_rpt_pipe.view_q[stage];
end

for (genvar stage = OidDataStage + 1; stage <= OidLookupOffset; stage++) begin : g_probe_look
  assign oid_state_o.look_valid[stage] = u_oid.look_valid_q[stage];
  assign oid_state_o.look[stage] = u_oid.look_q[stage];
end

assign oid_state_o.ord.rd_order = u_oid.ord_rd_order;
assign oid_state_o.ord.rd_request = u_oid.ord_rd_request;
assign oid_state_o.ord.rd_report = u_oid.ord_rd_report;
assign oid_state_o.rpt.rd_order = u_oid.rpt_rd_order;
assign oid_state_o.rpt.rd_request = u_oid.rpt_rd_request;
assign oid_state_o.rpt.rd_report = u_oid.rpt_rd_report;
assign oid_state_o.rpt_data = u_oid.u_rpt_pipe.data_q[OidLastStage];
assign oid_state_o.unit = u_oid.unit_q[OidLastStage];
assign oid_state_o.tick = u_oid.tick_q[OidLastStage];
assign oid_state_o.security = SecWidth'(u_oid.security_q[OidLastStage]);
assign oid_state_o.ord_commit_valid = u_oid.u_commit.ord_commit_valid_q;
assign oid_state_o.rpt_commit_valid = u_oid.u_commit.rpt_commit_valid_q;
assign oid_state_o.accepted = u_oid.u_commit.accepted_q;
assign oid_state_o.ord_res[0] = u_oid.u_commit.ord_res_q[0];
assign oid_state_o.ord_res[1] = u_oid.u_commit.ord_res_q[1];
assign oid_state_o.rpt_res[0] = u_oid.u_commit.rpt_res_q[0];
assign oid_state_o.rpt_res[1] = u_oid.u_commit.rpt_res_q[1];
assign oid_state_o.order_wr = u_oid.order_wr;
assign oid_state_o.order_wr_q1 = u_oid.order_wr_q1;
assign oid_state_o.order_wr_q2 = u_oid.order_wr_q2;
assign oid_state_o.report_wr = u_oid.report_wr;
assign oid_state_o.report_wr_q1 = u_oid.report_wr_q1;
assign oid_state_o.report_wr_q2 = u_oid.report_wr_q2;
assign oid_state_o.res_valid = u_oid.u_commit.rpt_res_valid_q;
assign oid_state_o.res = u_oid.u_commit.rpt_result_q;
