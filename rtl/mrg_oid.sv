// Open-order table

module mrg_oid
  import mrg_pkg::*;
  import mrg_oid_pkg::*;
#(
    parameter mrg_cfg_t CFG = CFG_SMALL,
    parameter type iss_t = ord_iss_t,
    parameter type lane_t = lane_res_t,
    parameter type pos_t = pos_lane_t,
    parameter type look_t = oid_look_t,
    parameter type rpt_t = rpt_iss_t,
    parameter type rpt_res_t = oid_rpt_res_t,
    parameter type grp_t = grp_iss_t,
    parameter type alloc_t = leg_alloc_t,
    parameter type order_rec_t = leg_order_wr_t,
    parameter type rec_req_t = leg_rpt_req_t,
    parameter type rec_rsp_t = leg_rpt_rsp_t,
    parameter type rec_wr_t = leg_report_wr_t,
    parameter type grp_res_t = grp_rpt_res_t,
    parameter type stp_commit_t = mrg_pkg::stp_commit_t,
    parameter type stp_amt_t = mrg_pkg::stp_amt_t
) (
    input logic clk,
    // The assertions also read the reset in their disable condition.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    output logic init_done_o,

    // Order stream
    input  logic                          iss_valid_i,
    input  iss_t                          iss_i,
    input  logic                          iss_lane_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // The lane reason and notional belong to the decision and exposure units.
    input  lane_t                         iss_lane_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                          iss_pos_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // The entry records only leg 0's security, the share terms belong to the position unit.
    input  pos_t                          iss_pos_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                          look_valid_o,
    output look_t                         look_o,
    output logic        [ReasonWidth-1:0] reason_o,
    input  logic                          commit_valid_i,
    input  logic                          commit_accept_i,
    input  stp_commit_t                   stp_commit_i,

    // Groups on the order stream
    // verilator lint_off UNUSEDSIGNAL
    // The table takes only the group flag, the tokens belong to the throttles.
    input grp_t       grp_iss_i,
    // verilator lint_on UNUSEDSIGNAL
    input alloc_t     leg_alloc_i,
    input order_rec_t leg_order_i,

    // Report stream
    input  logic     rpt_valid_i,
    input  rpt_t     rpt_i,
    output logic     rpt_res_valid_o,
    output rpt_res_t rpt_res_o,
    output logic     stp_rel_valid_o,
    output stp_amt_t stp_rel_o,

    // Leg records on the report stream
    input  logic     [RptLegWidth-1:0] rpt_leg_i,
    output logic                       leg_req_valid_o,
    output rec_req_t                   leg_req_o,
    input  rec_rsp_t                   leg_rsp_i,
    output rec_wr_t                    leg_wr_o,
    output grp_res_t                   grp_res_o
);

  localparam int unsigned LookStage = OidLookupOffset;
  localparam int unsigned LaneStage = LaneResultOffset;
  localparam int unsigned PosStage = PosIssueOffset;
  localparam int unsigned SecBits = $clog2(CFG.securities);

  // Table
  logic                          ord_rd_en;
  oid_sets_t                     ord_rd_sets;
  oid_order_t     [OidSlots-1:0] ord_rd_order;
  oid_request_t   [OidSlots-1:0] ord_rd_request;
  oid_report_t    [OidSlots-1:0] ord_rd_report;
  logic                          rpt_rd_en;
  oid_sets_t                     rpt_rd_sets;
  oid_order_t     [OidSlots-1:0] rpt_rd_order;
  oid_request_t   [OidSlots-1:0] rpt_rd_request;
  oid_report_t    [OidSlots-1:0] rpt_rd_report;
  oid_order_wr_t                 order_wr;
  oid_order_wr_t                 order_wr_q1;
  oid_order_wr_t                 order_wr_q2;
  oid_report_wr_t                report_wr;
  oid_report_wr_t                report_wr_q1;
  oid_report_wr_t                report_wr_q2;

  mrg_oid_table #(
      .CFG(CFG)
  ) u_table (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done_o     (init_done_o),
      .ord_rd_en_i     (ord_rd_en),
      .ord_rd_sets_i   (ord_rd_sets),
      .ord_rd_order_o  (ord_rd_order),
      .ord_rd_request_o(ord_rd_request),
      .ord_rd_report_o (ord_rd_report),
      .rpt_rd_en_i     (rpt_rd_en),
      .rpt_rd_sets_i   (rpt_rd_sets),
      .rpt_rd_order_o  (rpt_rd_order),
      .rpt_rd_request_o(rpt_rd_request),
      .rpt_rd_report_o (rpt_rd_report),
      .order_wr_i      (order_wr),
      .report_wr_i     (report_wr)
  );

  // Order lookup
  logic                    ord_read_valid;
  // verilator lint_off UNUSEDSIGNAL
  // The lookup result takes only the hit and the open slot's live terms.
  oid_view_t               ord_read_view;
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_off UNUSEDSIGNAL
  // The order stream has no leg read.
  logic                    ord_caught_valid;
  logic      [IdWidth-1:0] ord_caught_id;
  oid_view_t               ord_caught_view;
  // verilator lint_on UNUSEDSIGNAL
  logic                    ord_valid;
  logic      [IdWidth-1:0] ord_id;
  oid_sets_t               ord_sets;
  iss_t                    ord_iss;
  oid_view_t               ord_view;

  mrg_oid_pipe #(
      .CFG   (CFG),
      .data_t(iss_t)
  ) u_ord_pipe (
      .clk           (clk),
      .rst_n         (rst_n),
      .valid_i       (iss_valid_i),
      .id_i          (iss_i.id),
      .data_i        (iss_i),
      .rd_en_o       (ord_rd_en),
      .rd_sets_o     (ord_rd_sets),
      .rd_order_i    (ord_rd_order),
      .rd_request_i  (ord_rd_request),
      .rd_report_i   (ord_rd_report),
      .report_wr_i   (report_wr),
      .report_wr_q1_i(report_wr_q1),
      .report_wr_q2_i(report_wr_q2),
      .order_wr_q1_i (order_wr_q1),
      .order_wr_q2_i (order_wr_q2),
      .read_valid_o  (ord_read_valid),
      .read_view_o   (ord_read_view),
      .caught_valid_o(ord_caught_valid),
      .caught_id_o   (ord_caught_id),
      .caught_view_o (ord_caught_view),
      .valid_o       (ord_valid),
      .id_o          (ord_id),
      .sets_o        (ord_sets),
      .data_o        (ord_iss),
      .view_o        (ord_view)
  );

  // Report lookup
  // verilator lint_off UNUSEDSIGNAL
  // The report stream gives no result before its commit.
  logic                    rpt_read_valid;
  oid_view_t               rpt_read_view;
  // verilator lint_on UNUSEDSIGNAL
  logic                    rpt_caught_valid;
  logic      [IdWidth-1:0] rpt_caught_id;
  // verilator lint_off UNUSEDSIGNAL
  // The leg read takes only the hit and the group's committed terms.
  oid_view_t               rpt_caught_view;
  // verilator lint_on UNUSEDSIGNAL
  logic                    rpt_valid;
  logic      [IdWidth-1:0] rpt_id;
  oid_sets_t               rpt_sets;
  rpt_t                    rpt;
  oid_view_t               rpt_view;

  mrg_oid_pipe #(
      .CFG   (CFG),
      .data_t(rpt_t)
  ) u_rpt_pipe (
      .clk           (clk),
      .rst_n         (rst_n),
      .valid_i       (rpt_valid_i),
      .id_i          (rpt_i.id),
      .data_i        (rpt_i),
      .rd_en_o       (rpt_rd_en),
      .rd_sets_o     (rpt_rd_sets),
      .rd_order_i    (rpt_rd_order),
      .rd_request_i  (rpt_rd_request),
      .rd_report_i   (rpt_rd_report),
      .report_wr_i   (report_wr),
      .report_wr_q1_i(report_wr_q1),
      .report_wr_q2_i(report_wr_q2),
      .order_wr_q1_i (order_wr_q1),
      .order_wr_q2_i (order_wr_q2),
      .read_valid_o  (rpt_read_valid),
      .read_view_o   (rpt_read_view),
      .caught_valid_o(rpt_caught_valid),
      .caught_id_o   (rpt_caught_id),
      .caught_view_o (rpt_caught_view),
      .valid_o       (rpt_valid),
      .id_o          (rpt_id),
      .sets_o        (rpt_sets),
      .data_o        (rpt),
      .view_o        (rpt_view)
  );

  // Lookup result as read, for the exposure unit
  // verilator lint_off UNUSEDSIGNAL
  oid_entry_t read_entry;
  // verilator lint_on UNUSEDSIGNAL
  logic       look_valid_q[OidDataStage+1:LookStage];
  look_t      look_q      [OidDataStage+1:LookStage];

  assign read_entry = oid_entry(ord_read_view.order, ord_read_view.request, ord_read_view.report);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = OidDataStage + 1; stage <= LookStage; stage++) begin
        look_valid_q[stage] <= 1'b0;
      end
    end else begin
      look_valid_q[OidDataStage+1] <= ord_read_valid;
      for (int stage = OidDataStage + 2; stage <= LookStage; stage++) begin
        look_valid_q[stage] <= look_valid_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    look_q[OidDataStage+1].hit <= ord_read_view.hit;
    look_q[OidDataStage+1].live_qty <= read_entry.live.qty;
    look_q[OidDataStage+1].live_unit <= read_entry.live.unit_notional;
    for (int stage = OidDataStage + 2; stage <= LookStage; stage++) begin
      look_q[stage] <= look_q[stage-1];
    end
  end

  assign look_valid_o = look_valid_q[LookStage];
  assign look_o = look_q[LookStage];

  // Hold the lane's unit notional and tick size until the commit
  logic [UnitWidth-1:0] unit_q[LaneStage+1:OidLastStage];
  logic [TickWidth-1:0] tick_q[LaneStage+1:OidLastStage];

  always_ff @(posedge clk) begin
    unit_q[LaneStage+1] <= iss_lane_i.unit_notional;
    tick_q[LaneStage+1] <= iss_lane_i.tick;
    for (int stage = LaneStage + 2; stage <= OidLastStage; stage++) begin
      unit_q[stage] <= unit_q[stage-1];
      tick_q[stage] <= tick_q[stage-1];
    end
  end

  // Hold leg 0's security from the serializer until the commit, in the build's width
  logic [SecBits-1:0] security_q[PosStage+1:OidLastStage];

  always_ff @(posedge clk) begin
    security_q[PosStage+1] <= iss_pos_i.legs[0].security[SecBits-1:0];
    for (int stage = PosStage + 2; stage <= OidLastStage; stage++) begin
      security_q[stage] <= security_q[stage-1];
    end
  end

  // Carry the group flag to the commit
  logic grp_q[1:OidLastStage];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= OidLastStage; stage++) begin
        grp_q[stage] <= 1'b0;
      end
    end else begin
      grp_q[1] <= iss_valid_i && grp_iss_i.group;
      for (int stage = 2; stage <= OidLastStage; stage++) begin
        grp_q[stage] <= grp_q[stage-1];
      end
    end
  end

  // Carry the filled leg of each report
  logic [RptLegWidth-1:0] rpt_leg_q[1:OidLastStage];

  always_ff @(posedge clk) begin
    rpt_leg_q[1] <= rpt_leg_i;
    for (int stage = 2; stage <= OidLastStage; stage++) begin
      rpt_leg_q[stage] <= rpt_leg_q[stage-1];
    end
  end

  // Ask for the record of a group entry from the caught-up view
  assign leg_req_valid_o = rpt_caught_valid;

  always_comb begin
    leg_req_o.group = rpt_caught_view.hit && oid_is_group(rpt_caught_view.order);
    leg_req_o.index = oid_group_ref(rpt_caught_view.order).index;
    leg_req_o.leg   = rpt_leg_q[OidViewStage];
    leg_req_o.id    = rpt_caught_id;
  end

  // Commit both streams
  mrg_oid_commit #(
      .CFG         (CFG),
      .iss_t       (iss_t),
      .rpt_t       (rpt_t),
      .rpt_res_t   (rpt_res_t),
      .alloc_t     (alloc_t),
      .order_rec_t (order_rec_t),
      .rec_rsp_t   (rec_rsp_t),
      .rec_wr_t    (rec_wr_t),
      .grp_res_t   (grp_res_t),
      .stp_commit_t(stp_commit_t),
      .stp_amt_t   (stp_amt_t)
  ) u_commit (
      .clk            (clk),
      .rst_n          (rst_n),
      .ord_valid_i    (ord_valid),
      .ord_id_i       (ord_id),
      .ord_sets_i     (ord_sets),
      .ord_iss_i      (ord_iss),
      .ord_unit_i     (unit_q[OidLastStage]),
      .ord_tick_i     (tick_q[OidLastStage]),
      .ord_security_i (SecWidth'(security_q[OidLastStage])),
      .ord_view_i     (ord_view),
      .ord_group_i    (grp_q[OidLastStage]),
      .leg_alloc_i    (leg_alloc_i),
      .leg_order_i    (leg_order_i),
      .rpt_valid_i    (rpt_valid),
      .rpt_id_i       (rpt_id),
      .rpt_sets_i     (rpt_sets),
      .rpt_i          (rpt),
      .rpt_view_i     (rpt_view),
      .rpt_leg_i      (rpt_leg_q[OidLastStage]),
      .leg_rsp_i      (leg_rsp_i),
      .reason_o       (reason_o),
      .commit_valid_i (commit_valid_i),
      .commit_accept_i(commit_accept_i),
      .stp_commit_i   (stp_commit_i),
      .order_wr_o     (order_wr),
      .order_wr_q1_o  (order_wr_q1),
      .order_wr_q2_o  (order_wr_q2),
      .report_wr_o    (report_wr),
      .report_wr_q1_o (report_wr_q1),
      .report_wr_q2_o (report_wr_q2),
      .rpt_res_valid_o(rpt_res_valid_o),
      .rpt_res_o      (rpt_res_o),
      .leg_wr_o       (leg_wr_o),
      .grp_res_o      (grp_res_o),
      .stp_rel_valid_o(stp_rel_valid_o),
      .stp_rel_o      (stp_rel_o)
  );

`ifndef SYNTHESIS
  // The lane result follows the issue by a fixed offset
  assert property (@(posedge clk) disable iff (!rst_n) iss_lane_valid_i == look_valid_q[LaneStage])
  else $error("mrg_oid: iss_lane_valid_i out of step with the issue");

  // verilog_format: off
  // So do the share terms
  assert property (@(posedge clk) disable iff (!rst_n)
      iss_pos_valid_i == $past(iss_valid_i, PosStage))
  else $error("mrg_oid: iss_pos_valid_i out of step with the issue");
  // verilog_format: on

  // The serializer presents the security in the build's width
  assert property (@(posedge clk) disable iff (!rst_n)
      iss_pos_valid_i && iss_pos_i.valid[0] |-> 32'(iss_pos_i.legs[0].security) < CFG.securities)
  else $error("mrg_oid: security out of range");

  // References are removed only beside a report result
  assert property (@(posedge clk) disable iff (!rst_n) stp_rel_valid_o |-> rpt_res_valid_o)
  else $error("mrg_oid: stp_rel_valid_o without a report result");

  // Streams wait for the table to be cleared
  assert property (@(posedge clk) disable iff (!rst_n) !init_done_o |-> !iss_valid_i && !rpt_valid_i)
  else $error("mrg_oid: request before initialization");
`endif

endmodule
