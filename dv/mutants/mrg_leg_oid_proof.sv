// Leg table and open-order table proof miter

// Open-order table read from the miter's free inputs
module mrg_oid_table_free
  import mrg_pkg::*;
  import mrg_oid_pkg::*;
#(
    parameter mrg_cfg_t CFG = CFG_SMALL
) (
    // verilator lint_off UNUSEDSIGNAL
    input logic clk,
    input logic rst_n,

    output logic init_done_o,

    input  logic                        ord_rd_en_i,
    input  oid_sets_t                   ord_rd_sets_i,
    output oid_order_t   [OidSlots-1:0] ord_rd_order_o,
    output oid_request_t [OidSlots-1:0] ord_rd_request_o,
    output oid_report_t  [OidSlots-1:0] ord_rd_report_o,

    input  logic                        rpt_rd_en_i,
    input  oid_sets_t                   rpt_rd_sets_i,
    output oid_order_t   [OidSlots-1:0] rpt_rd_order_o,
    output oid_request_t [OidSlots-1:0] rpt_rd_request_o,
    output oid_report_t  [OidSlots-1:0] rpt_rd_report_o,

    input oid_order_wr_t  order_wr_i,
    input oid_report_wr_t report_wr_i
    // verilator lint_on UNUSEDSIGNAL
);

  // Both designs read the same free words. The miter checks that both write the same.
  assign init_done_o      = 1'b1;
  assign ord_rd_order_o   = mrg_leg_oid_proof.ord_rd_order_i;
  assign ord_rd_request_o = mrg_leg_oid_proof.ord_rd_request_i;
  assign ord_rd_report_o  = mrg_leg_oid_proof.ord_rd_report_i;
  assign rpt_rd_order_o   = mrg_leg_oid_proof.rpt_rd_order_i;
  assign rpt_rd_request_o = mrg_leg_oid_proof.rpt_rd_request_i;
  assign rpt_rd_report_o  = mrg_leg_oid_proof.rpt_rd_report_i;

endmodule

// Leg table and open-order table wired as in the top level
module mrg_leg_oid_pair
  import mrg_pkg::*;
#(
    parameter mrg_cfg_t CFG = CFG_SMALL
) (
    input logic clk,
    input logic rst_n,

    input  logic                         iss_valid_i,
    input  ord_iss_t                     iss_i,
    input  grp_iss_t                     grp_iss_i,
    input  lane_res_t                    iss_lane_i,
    input  logic                         iss_pos_valid_i,
    input  pos_lane_t                    iss_pos_i,
    input  leg_bank_rsp_t                bank_rsp_i,
    input  logic                         commit_valid_i,
    input  logic                         commit_accept_i,
    input  logic                         rpt_valid_i,
    input  rpt_iss_t                     rpt_i,
    input  logic       [RptLegWidth-1:0] rpt_leg_i,

    output logic                           leg_init_done_o,
    output leg_bank_req_t                  bank_req_o,
    output leg_alloc_t                     alloc_o,
    output logic         [ReasonWidth-1:0] leg_reason_o,
    output leg_order_wr_t                  order_wr_o,
    output logic   [LegRecordWidthMax:0]   free_count_o,
    output logic                           look_valid_o,
    output oid_look_t                      look_o,
    output logic         [ReasonWidth-1:0] oid_reason_o,
    output logic                           rpt_res_valid_o,
    output oid_rpt_res_t                   rpt_res_o,
    output grp_rpt_res_t                   grp_res_o,
    output logic                           leg_req_valid_o,
    output leg_rpt_req_t                   leg_req_o,
    output leg_rpt_rsp_t                   leg_rsp_o,
    output leg_report_wr_t                 leg_wr_o
);

  mrg_leg #(
      .CFG        (CFG),
      .iss_t      (ord_iss_t),
      .grp_t      (grp_iss_t),
      .lane_t     (lane_res_t),
      .bank_req_t (leg_bank_req_t),
      .bank_rsp_t (leg_bank_rsp_t),
      .alloc_t    (leg_alloc_t),
      .order_wr_t (leg_order_wr_t),
      .rpt_req_t  (leg_rpt_req_t),
      .rpt_rsp_t  (leg_rpt_rsp_t),
      .report_wr_t(leg_report_wr_t),
      .pos_t      (pos_lane_t)
  ) u_leg (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done_o    (leg_init_done_o),
      .iss_valid_i    (iss_valid_i),
      .iss_i          (iss_i),
      .grp_iss_i      (grp_iss_i),
      .iss_lane_i     (iss_lane_i),
      .bank_req_o     (bank_req_o),
      .bank_rsp_i     (bank_rsp_i),
      .alloc_o        (alloc_o),
      .reason_o       (leg_reason_o),
      .order_wr_o     (order_wr_o),
      .commit_valid_i (commit_valid_i),
      .commit_accept_i(commit_accept_i),
      .rpt_req_valid_i(leg_req_valid_o),
      .rpt_req_i      (leg_req_o),
      .rpt_rsp_o      (leg_rsp_o),
      .report_wr_i    (leg_wr_o),
      .free_count_o   (free_count_o),
      .iss_pos_valid_i(iss_pos_valid_i),
      .iss_pos_i      (iss_pos_i),
      .iss_stp_valid_i(iss_pos_valid_i),
      .iss_stp_i      ('0),
      .stp_commit_i   ('0)
  );

  // verilator lint_off PINCONNECTEMPTY
  mrg_oid #(
      .CFG        (CFG),
      .iss_t      (ord_iss_t),
      .lane_t     (lane_res_t),
      .look_t     (oid_look_t),
      .rpt_t      (rpt_iss_t),
      .rpt_res_t  (oid_rpt_res_t),
      .grp_t      (grp_iss_t),
      .alloc_t    (leg_alloc_t),
      .order_rec_t(leg_order_wr_t),
      .rec_req_t  (leg_rpt_req_t),
      .rec_rsp_t  (leg_rpt_rsp_t),
      .rec_wr_t   (leg_report_wr_t),
      .grp_res_t  (grp_rpt_res_t),
      .pos_t      (pos_lane_t)
  ) u_oid (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done_o     (),
      .iss_valid_i     (iss_valid_i),
      .iss_i           (iss_i),
      .iss_lane_valid_i(1'b0),
      .iss_lane_i      (iss_lane_i),
      .look_valid_o    (look_valid_o),
      .look_o          (look_o),
      .reason_o        (oid_reason_o),
      .commit_valid_i  (commit_valid_i),
      .commit_accept_i (commit_accept_i),
      .grp_iss_i       (grp_iss_i),
      .leg_alloc_i     (alloc_o),
      .leg_order_i     (order_wr_o),
      .rpt_valid_i     (rpt_valid_i),
      .rpt_i           (rpt_i),
      .rpt_res_valid_o (rpt_res_valid_o),
      .rpt_res_o       (rpt_res_o),
      .rpt_leg_i       (rpt_leg_i),
      .leg_req_valid_o (leg_req_valid_o),
      .leg_req_o       (leg_req_o),
      .leg_rsp_i       (leg_rsp_o),
      .leg_wr_o        (leg_wr_o),
      .grp_res_o       (grp_res_o),
      .iss_pos_valid_i (iss_pos_valid_i),
      .iss_pos_i       (iss_pos_i),
      .stp_commit_i    ('0),
      .stp_rel_valid_o (),
      .stp_rel_o       ()
  );
  // verilator lint_on PINCONNECTEMPTY

endmodule

// Miter of the unmodified and the mutated pair
module mrg_leg_oid_proof
  import mrg_pkg::*;
  import mrg_oid_pkg::*;
#(
    // Two of everything the tables index, four leg records
    localparam mrg_cfg_t CFG = '{
        ord_lanes: 1,
        rpt_lanes: 1,
        md_lanes: 1,
        instruments: 2,
        accounts: 2,
        open_orders: 32,
        oid_sets: 2,
        sessions: 2,
        classes: 16,
        leg_records: 4,
        securities: 2,
        stp_groups: 4
    }
) (
    input logic clk,

    output logic       started_o,
    output logic       alike_o,
    output logic [4:0] holds_o,

    input logic                         iss_valid_i,
    input ord_iss_t                     iss_i,
    input grp_iss_t                     grp_iss_i,
    input lane_res_t                    iss_lane_i,
    input logic                         iss_pos_valid_i,
    input pos_lane_t                    iss_pos_i,
    input leg_bank_rsp_t                bank_rsp_i,
    input logic                         commit_valid_i,
    input logic                         commit_accept_i,
    input logic                         rpt_valid_i,
    input rpt_iss_t                     rpt_i,
    input logic       [RptLegWidth-1:0] rpt_leg_i,

    // Words of the open-order table, read by both designs
    input oid_order_t   [OidSlots-1:0] ord_rd_order_i,
    input oid_request_t [OidSlots-1:0] ord_rd_request_i,
    input oid_report_t  [OidSlots-1:0] ord_rd_report_i,
    input oid_order_t   [OidSlots-1:0] rpt_rd_order_i,
    input oid_request_t [OidSlots-1:0] rpt_rd_request_i,
    input oid_report_t  [OidSlots-1:0] rpt_rd_report_i
);

  localparam int unsigned LegCommit = CommitOffset;
  localparam int unsigned TrackFirst = OidViewStage + 1;
  localparam int unsigned TrackLast = RptCommitOffset - 1;

  // Hold the reset in the first cycle
  logic started = 1'b0;
  logic reset_n;

  always_ff @(posedge clk) started <= 1'b1;

  assign reset_n = started;

  // Issue no order and pass no report before the leg table's sweep ends, as the top level
  // holds its ingress. The order receiver turns a priced message with a zero quantity into
  // no order at all, so no new order or replace carries a zero quantity.
  logic     init_done;
  logic     iss_valid;
  logic     rpt_valid;
  ord_iss_t iss;

  always_comb begin
    iss_valid = iss_valid_i && init_done;
    rpt_valid = rpt_valid_i && init_done;
    iss = iss_i;
    if (((iss_i.kind == KIND_NEW) || (iss_i.kind == KIND_REPLACE)) && (iss_i.qty == '0)) begin
      iss.kind = KIND_NONE;
    end
  end

  // Both pairs
  logic                           gold_leg_init_done;
  leg_bank_req_t                  gold_bank_req;
  leg_alloc_t                     gold_alloc;
  logic         [ReasonWidth-1:0] gold_leg_reason;
  leg_order_wr_t                  gold_order_wr;
  logic  [LegRecordWidthMax:0]    gold_free_count;
  logic                           gold_look_valid;
  oid_look_t                      gold_look;
  logic         [ReasonWidth-1:0] gold_oid_reason;
  logic                           gold_rpt_res_valid;
  oid_rpt_res_t                   gold_rpt_res;
  grp_rpt_res_t                   gold_grp_res;
  logic                           gold_leg_req_valid;
  leg_rpt_req_t                   gold_leg_req;
  leg_rpt_rsp_t                   gold_leg_rsp;
  leg_report_wr_t                 gold_leg_wr;

  logic                           gate_leg_init_done;
  leg_bank_req_t                  gate_bank_req;
  leg_alloc_t                     gate_alloc;
  logic         [ReasonWidth-1:0] gate_leg_reason;
  leg_order_wr_t                  gate_order_wr;
  logic  [LegRecordWidthMax:0]    gate_free_count;
  logic                           gate_look_valid;
  oid_look_t                      gate_look;
  logic         [ReasonWidth-1:0] gate_oid_reason;
  logic                           gate_rpt_res_valid;
  oid_rpt_res_t                   gate_rpt_res;
  grp_rpt_res_t                   gate_grp_res;
  logic                           gate_leg_req_valid;
  leg_rpt_req_t                   gate_leg_req;
  leg_rpt_rsp_t                   gate_leg_rsp;
  leg_report_wr_t                 gate_leg_wr;

  assign init_done = gold_leg_init_done;

  mrg_leg_oid_pair #(
      .CFG(CFG)
  ) u_gold (
      .clk            (clk),
      .rst_n          (reset_n),
      .iss_valid_i    (iss_valid),
      .iss_i          (iss),
      .grp_iss_i      (grp_iss_i),
      .iss_lane_i     (iss_lane_i),
      .iss_pos_valid_i(iss_pos_valid_i),
      .iss_pos_i      (iss_pos_i),
      .bank_rsp_i     (bank_rsp_i),
      .commit_valid_i (commit_valid_i),
      .commit_accept_i(commit_accept_i),
      .rpt_valid_i    (rpt_valid),
      .rpt_i          (rpt_i),
      .rpt_leg_i      (rpt_leg_i),
      .leg_init_done_o(gold_leg_init_done),
      .bank_req_o     (gold_bank_req),
      .alloc_o        (gold_alloc),
      .leg_reason_o   (gold_leg_reason),
      .order_wr_o     (gold_order_wr),
      .free_count_o   (gold_free_count),
      .look_valid_o   (gold_look_valid),
      .look_o         (gold_look),
      .oid_reason_o   (gold_oid_reason),
      .rpt_res_valid_o(gold_rpt_res_valid),
      .rpt_res_o      (gold_rpt_res),
      .grp_res_o      (gold_grp_res),
      .leg_req_valid_o(gold_leg_req_valid),
      .leg_req_o      (gold_leg_req),
      .leg_rsp_o      (gold_leg_rsp),
      .leg_wr_o       (gold_leg_wr)
  );

  mrg_leg_oid_pair #(
      .CFG(CFG)
  ) u_gate (
      .clk            (clk),
      .rst_n          (reset_n),
      .iss_valid_i    (iss_valid),
      .iss_i          (iss),
      .grp_iss_i      (grp_iss_i),
      .iss_lane_i     (iss_lane_i),
      .iss_pos_valid_i(iss_pos_valid_i),
      .iss_pos_i      (iss_pos_i),
      .bank_rsp_i     (bank_rsp_i),
      .commit_valid_i (commit_valid_i),
      .commit_accept_i(commit_accept_i),
      .rpt_valid_i    (rpt_valid),
      .rpt_i          (rpt_i),
      .rpt_leg_i      (rpt_leg_i),
      .leg_init_done_o(gate_leg_init_done),
      .bank_req_o     (gate_bank_req),
      .alloc_o        (gate_alloc),
      .leg_reason_o   (gate_leg_reason),
      .order_wr_o     (gate_order_wr),
      .free_count_o   (gate_free_count),
      .look_valid_o   (gate_look_valid),
      .look_o         (gate_look),
      .oid_reason_o   (gate_oid_reason),
      .rpt_res_valid_o(gate_rpt_res_valid),
      .rpt_res_o      (gate_rpt_res),
      .grp_res_o      (gate_grp_res),
      .leg_req_valid_o(gate_leg_req_valid),
      .leg_req_o      (gate_leg_req),
      .leg_rsp_o      (gate_leg_rsp),
      .leg_wr_o       (gate_leg_wr)
  );

  // Outputs of both units, each record only with its valid flag
  logic outputs_equal;

  assign outputs_equal =
      (gold_leg_init_done == gate_leg_init_done) &&
      (gold_bank_req == gate_bank_req) &&
      (gold_alloc == gate_alloc) &&
      (gold_leg_reason == gate_leg_reason) &&
      (gold_order_wr == gate_order_wr) &&
      (gold_free_count == gate_free_count) &&
      (gold_look_valid == gate_look_valid) &&
      (!gold_look_valid || (gold_look == gate_look)) &&
      (gold_oid_reason == gate_oid_reason) &&
      (gold_rpt_res_valid == gate_rpt_res_valid) &&
      (!gold_rpt_res_valid || ((gold_rpt_res == gate_rpt_res) &&
                               (gold_grp_res == gate_grp_res))) &&
      (gold_leg_req_valid == gate_leg_req_valid) &&
      (!gold_leg_req_valid || (gold_leg_req == gate_leg_req)) &&
      (gold_leg_wr.valid == gate_leg_wr.valid) &&
      (!gold_leg_wr.valid || (gold_leg_wr == gate_leg_wr)) &&
      (u_gold.u_oid.u_commit.order_wr_o == u_gate.u_oid.u_commit.order_wr_o) &&
      (u_gold.u_oid.u_commit.report_wr_o.valid == u_gate.u_oid.u_commit.report_wr_o.valid) &&
      (!u_gold.u_oid.u_commit.report_wr_o.valid ||
       (u_gold.u_oid.u_commit.report_wr_o == u_gate.u_oid.u_commit.report_wr_o));

  // Leg table state of both designs. The report stages may differ only in the order half of a
  // report whose record names no group, and stages and read data only while not in use.
  logic leg_equal;

  always_comb begin
    leg_equal = 1'b1;
    leg_equal &= u_gold.u_leg.init_done_q == u_gate.u_leg.init_done_q;
    leg_equal &= u_gold.u_leg.init_index_q == u_gate.u_leg.init_index_q;
    for (int stage = 1; stage <= LegCommit; stage++) begin
      leg_equal &= u_gold.u_leg.stage_valid_q[stage] == u_gate.u_leg.stage_valid_q[stage];
      leg_equal &= u_gold.u_leg.stage_q[stage] == u_gate.u_leg.stage_q[stage];
    end
    for (int stage = LaneResultOffset + 1; stage <= LegCommit; stage++) begin
      leg_equal &= u_gold.u_leg.tick_q[stage] == u_gate.u_leg.tick_q[stage];
      leg_equal &= u_gold.u_leg.unit_q[stage] == u_gate.u_leg.unit_q[stage];
    end
    for (int stage = PosIssueOffset + 1; stage <= LegCommit; stage++) begin
      leg_equal &= u_gold.u_leg.securities_q[stage] == u_gate.u_leg.securities_q[stage];
      leg_equal &= u_gold.u_leg.instruments_q[stage] == u_gate.u_leg.instruments_q[stage];
    end
    leg_equal &= u_gold.u_leg.head_valid_q == u_gate.u_leg.head_valid_q;
    leg_equal &= u_gold.u_leg.next_valid_q == u_gate.u_leg.next_valid_q;
    leg_equal &= u_gold.u_leg.head_q == u_gate.u_leg.head_q;
    leg_equal &= u_gold.u_leg.next_q == u_gate.u_leg.next_q;
    leg_equal &= u_gold.u_leg.list_wr_ptr_q == u_gate.u_leg.list_wr_ptr_q;
    leg_equal &= u_gold.u_leg.list_rd_ptr_q == u_gate.u_leg.list_rd_ptr_q;
    leg_equal &= u_gold.u_leg.list_count_q == u_gate.u_leg.list_count_q;
    leg_equal &= u_gold.u_leg.read_pending_q == u_gate.u_leg.read_pending_q;
    leg_equal &= u_gold.u_leg.free_count_q == u_gate.u_leg.free_count_q;
    leg_equal &= u_gold.u_leg.free_delay_q == u_gate.u_leg.free_delay_q;
    leg_equal &= u_gold.u_leg.order_seen_valid_q == u_gate.u_leg.order_seen_valid_q;
    leg_equal &= u_gold.u_leg.order_seen_id_q == u_gate.u_leg.order_seen_id_q;
    leg_equal &= u_gold.u_leg.order_seen_index_q == u_gate.u_leg.order_seen_index_q;
    leg_equal &= u_gold.u_leg.order_seen_order_q == u_gate.u_leg.order_seen_order_q;
    for (int word = 0; word < CFG.leg_records; word++) begin
      leg_equal &= u_gold.u_leg.u_order.g_flops.words[word] ==
          u_gate.u_leg.u_order.g_flops.words[word];
      leg_equal &= u_gold.u_leg.u_report.g_flops.words[word] ==
          u_gate.u_leg.u_report.g_flops.words[word];
      leg_equal &= u_gold.u_leg.u_list.g_flops.words[word] ==
          u_gate.u_leg.u_list.g_flops.words[word];
    end
    if (u_gold.u_leg.track_valid_q[TrackFirst] && u_gold.u_leg.track_q[TrackFirst].group) begin
      leg_equal &= u_gold.u_leg.u_order.rd_data == u_gate.u_leg.u_order.rd_data;
      leg_equal &= u_gold.u_leg.u_report.rd_data == u_gate.u_leg.u_report.rd_data;
    end
    if (u_gold.u_leg.read_pending_q) begin
      leg_equal &= u_gold.u_leg.u_list.rd_data == u_gate.u_leg.u_list.rd_data;
    end
    for (int stage = TrackFirst; stage <= TrackLast; stage++) begin
      leg_equal &= u_gold.u_leg.track_valid_q[stage] == u_gate.u_leg.track_valid_q[stage];
      if (u_gold.u_leg.track_valid_q[stage]) begin
        leg_equal &= u_gold.u_leg.track_q[stage].group == u_gate.u_leg.track_q[stage].group;
        leg_equal &= u_gold.u_leg.track_q[stage].index == u_gate.u_leg.track_q[stage].index;
        leg_equal &= u_gold.u_leg.track_q[stage].id == u_gate.u_leg.track_q[stage].id;
        leg_equal &= u_gold.u_leg.track_q[stage].leg == u_gate.u_leg.track_q[stage].leg;
        leg_equal &= u_gold.u_leg.track_q[stage].report == u_gate.u_leg.track_q[stage].report;
        if (u_gold.u_leg.track_q[stage].group) begin
          leg_equal &= u_gold.u_leg.track_q[stage].order == u_gate.u_leg.track_q[stage].order;
        end
      end
    end
    leg_equal &= u_gold.u_leg.report_wr_q1_valid == u_gate.u_leg.report_wr_q1_valid;
    if (u_gold.u_leg.report_wr_q1_valid) begin
      leg_equal &= u_gold.u_leg.report_wr_q1_data == u_gate.u_leg.report_wr_q1_data;
    end
  end

  // Open-order state of both designs. A report result may differ only while no report is in
  // the commit stage, and a report write only while not valid.
  logic oid_equal;

  always_comb begin
    oid_equal = 1'b1;
    for (int stage = OidReadStage; stage <= OidLastStage; stage++) begin
      oid_equal &= u_gold.u_oid.u_ord_pipe.valid_q[stage] == u_gate.u_oid.u_ord_pipe.valid_q[stage];
      oid_equal &= u_gold.u_oid.u_ord_pipe.id_q[stage] == u_gate.u_oid.u_ord_pipe.id_q[stage];
      oid_equal &= u_gold.u_oid.u_ord_pipe.sets_q[stage] == u_gate.u_oid.u_ord_pipe.sets_q[stage];
      oid_equal &= u_gold.u_oid.u_ord_pipe.data_q[stage] == u_gate.u_oid.u_ord_pipe.data_q[stage];
      oid_equal &= u_gold.u_oid.u_rpt_pipe.valid_q[stage] == u_gate.u_oid.u_rpt_pipe.valid_q[stage];
      oid_equal &= u_gold.u_oid.u_rpt_pipe.id_q[stage] == u_gate.u_oid.u_rpt_pipe.id_q[stage];
      oid_equal &= u_gold.u_oid.u_rpt_pipe.sets_q[stage] == u_gate.u_oid.u_rpt_pipe.sets_q[stage];
      oid_equal &= u_gold.u_oid.u_rpt_pipe.data_q[stage] == u_gate.u_oid.u_rpt_pipe.data_q[stage];
    end
    for (int stage = OidViewStage; stage <= OidLastStage; stage++) begin
      oid_equal &= u_gold.u_oid.u_ord_pipe.view_q[stage] == u_gate.u_oid.u_ord_pipe.view_q[stage];
      oid_equal &= u_gold.u_oid.u_rpt_pipe.view_q[stage] == u_gate.u_oid.u_rpt_pipe.view_q[stage];
    end
    for (int stage = OidDataStage + 1; stage <= OidLookupOffset; stage++) begin
      oid_equal &= u_gold.u_oid.look_valid_q[stage] == u_gate.u_oid.look_valid_q[stage];
      oid_equal &= u_gold.u_oid.look_q[stage] == u_gate.u_oid.look_q[stage];
    end
    for (int stage = LaneResultOffset + 1; stage <= OidLastStage; stage++) begin
      oid_equal &= u_gold.u_oid.unit_q[stage] == u_gate.u_oid.unit_q[stage];
      oid_equal &= u_gold.u_oid.tick_q[stage] == u_gate.u_oid.tick_q[stage];
    end
    for (int stage = PosIssueOffset + 1; stage <= OidLastStage; stage++) begin
      oid_equal &= u_gold.u_oid.security_q[stage] == u_gate.u_oid.security_q[stage];
    end
    for (int stage = 1; stage <= OidLastStage; stage++) begin
      oid_equal &= u_gold.u_oid.grp_q[stage] == u_gate.u_oid.grp_q[stage];
      oid_equal &= u_gold.u_oid.rpt_leg_q[stage] == u_gate.u_oid.rpt_leg_q[stage];
    end
    oid_equal &= u_gold.u_oid.u_commit.ord_commit_valid_q ==
        u_gate.u_oid.u_commit.ord_commit_valid_q;
    oid_equal &= u_gold.u_oid.u_commit.ord_group_q == u_gate.u_oid.u_commit.ord_group_q;
    oid_equal &= u_gold.u_oid.u_commit.rpt_commit_valid_q ==
        u_gate.u_oid.u_commit.rpt_commit_valid_q;
    oid_equal &= u_gold.u_oid.u_commit.accepted_q == u_gate.u_oid.u_commit.accepted_q;
    for (int accepted = 0; accepted < 2; accepted++) begin
      oid_equal &= u_gold.u_oid.u_commit.ord_res_q[accepted] ==
          u_gate.u_oid.u_commit.ord_res_q[accepted];
      if (u_gold.u_oid.u_commit.rpt_commit_valid_q) begin
        oid_equal &= u_gold.u_oid.u_commit.rpt_res_q[accepted] ==
            u_gate.u_oid.u_commit.rpt_res_q[accepted];
      end
    end
    oid_equal &= u_gold.u_oid.u_commit.order_wr_q1_valid ==
        u_gate.u_oid.u_commit.order_wr_q1_valid;
    oid_equal &= u_gold.u_oid.u_commit.order_wr_q2_valid ==
        u_gate.u_oid.u_commit.order_wr_q2_valid;
    oid_equal &= u_gold.u_oid.u_commit.order_wr_q1 == u_gate.u_oid.u_commit.order_wr_q1;
    oid_equal &= u_gold.u_oid.u_commit.order_wr_q2 == u_gate.u_oid.u_commit.order_wr_q2;
    oid_equal &= u_gold.u_oid.u_commit.report_wr_q1_valid ==
        u_gate.u_oid.u_commit.report_wr_q1_valid;
    oid_equal &= u_gold.u_oid.u_commit.report_wr_q2_valid ==
        u_gate.u_oid.u_commit.report_wr_q2_valid;
    if (u_gold.u_oid.u_commit.report_wr_q1_valid) begin
      oid_equal &= u_gold.u_oid.u_commit.report_wr_q1 == u_gate.u_oid.u_commit.report_wr_q1;
    end
    if (u_gold.u_oid.u_commit.report_wr_q2_valid) begin
      oid_equal &= u_gold.u_oid.u_commit.report_wr_q2 == u_gate.u_oid.u_commit.report_wr_q2;
    end
    oid_equal &= u_gold.u_oid.u_commit.ord_replace_q == u_gate.u_oid.u_commit.ord_replace_q;
    oid_equal &= u_gold.u_oid.u_commit.stp_rel_q[0] == u_gate.u_oid.u_commit.stp_rel_q[0];
    oid_equal &= u_gold.u_oid.u_commit.stp_rel_q[1] == u_gate.u_oid.u_commit.stp_rel_q[1];
    oid_equal &= u_gold.u_oid.u_commit.stp_rel_valid_q == u_gate.u_oid.u_commit.stp_rel_valid_q;
    oid_equal &= u_gold.u_oid.u_commit.stp_result_q == u_gate.u_oid.u_commit.stp_result_q;
    oid_equal &= u_gold.u_oid.u_commit.rpt_res_valid_q == u_gate.u_oid.u_commit.rpt_res_valid_q;
    if (u_gold.u_oid.u_commit.rpt_res_valid_q) begin
      oid_equal &= u_gold.u_oid.u_commit.rpt_result_q == u_gate.u_oid.u_commit.rpt_result_q;
      oid_equal &= u_gold.u_oid.u_commit.grp_result_q == u_gate.u_oid.u_commit.grp_result_q;
    end
  end

  // The unmodified leg table's report stages against the open-order report view, stage by
  // stage: the same report, and a group entry in the view only with a group record
  logic track_follows;

  always_comb begin
    track_follows = 1'b1;
    for (int stage = TrackFirst; stage <= TrackLast; stage++) begin
      track_follows &= u_gold.u_leg.track_valid_q[stage] == u_gold.u_oid.u_rpt_pipe.valid_q[stage];
      if (u_gold.u_leg.track_valid_q[stage]) begin
        track_follows &= u_gold.u_leg.track_q[stage].id == u_gold.u_oid.u_rpt_pipe.id_q[stage];
        if (u_gold.u_oid.u_rpt_pipe.view_q[stage].hit &&
            oid_is_group(u_gold.u_oid.u_rpt_pipe.view_q[stage].order)) begin
          track_follows &= u_gold.u_leg.track_q[stage].group;
        end
      end
    end
  end

  // Groups on their way to the commit in both units of the unmodified design: the same group
  // flags and IDs, and no single new order with a zero quantity
  logic group_follows;

  always_comb begin
    group_follows = 1'b1;
    for (int stage = 1; stage <= OidLastStage; stage++) begin
      group_follows &= u_gold.u_leg.stage_valid_q[stage] == u_gold.u_oid.grp_q[stage];
      if (u_gold.u_oid.grp_q[stage]) begin
        group_follows &= u_gold.u_oid.u_ord_pipe.valid_q[stage];
        group_follows &= u_gold.u_leg.stage_q[stage].id == u_gold.u_oid.u_ord_pipe.id_q[stage];
      end
      if (u_gold.u_oid.u_ord_pipe.valid_q[stage] &&
          (u_gold.u_oid.u_ord_pipe.data_q[stage].kind == KIND_NEW)) begin
        group_follows &= u_gold.u_oid.u_ord_pipe.data_q[stage].qty != '0;
      end
    end
    group_follows &= u_gold.u_leg.stage_valid_q[LegCommit] == u_gold.u_oid.u_commit.ord_group_q;
    for (int accepted = 0; accepted < 2; accepted++) begin
      if (u_gold.u_oid.u_commit.ord_commit_valid_q &&
          u_gold.u_oid.u_commit.ord_res_q[accepted].wr.insert &&
          oid_is_group(u_gold.u_oid.u_commit.ord_res_q[accepted].wr.order)) begin
        group_follows &= u_gold.u_oid.u_commit.ord_group_q;
        group_follows &= u_gold.u_oid.u_commit.ord_res_q[accepted].wr.order.id ==
            u_gold.u_leg.stage_q[LegCommit].id;
      end
    end
    if (u_gold.u_oid.u_commit.order_wr_q1_valid && u_gold.u_oid.u_commit.order_wr_q1.insert &&
        oid_is_group(u_gold.u_oid.u_commit.order_wr_q1.order)) begin
      group_follows &= u_gold.u_leg.order_seen_valid_q;
      group_follows &= u_gold.u_leg.order_seen_id_q == u_gold.u_oid.u_commit.order_wr_q1.order.id;
    end
  end

  // Hand the checks to the property wrapper, which assumes the first and asserts the rest
  assign started_o = started;
  assign alike_o = leg_equal && oid_equal;
  assign holds_o = {group_follows, track_follows, oid_equal, leg_equal, outputs_equal};

endmodule

// Take the mutated leg table into the second pair, and the free table words into both
config mrg_leg_oid_config;
  design work.mrg_leg_oid_proof;
  instance mrg_leg_oid_proof.u_gate.u_leg use gate.mrg_leg;
  instance mrg_leg_oid_proof.u_gold.u_oid.u_table use work.mrg_oid_table_free;
  instance mrg_leg_oid_proof.u_gate.u_oid.u_table use work.mrg_oid_table_free;
endconfig
