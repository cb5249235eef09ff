// Leg table proof wrapper

module mrg_leg_proof
  import mrg_pkg::*;
#(
    // Small build with four leg records
    localparam mrg_cfg_t CFG = '{
        ord_lanes: 1,
        rpt_lanes: 1,
        md_lanes: 1,
        instruments: 64,
        accounts: 16,
        open_orders: 512,
        oid_sets: 64,
        sessions: 4,
        classes: 16,
        leg_records: 4,
        securities: 4,
        stp_groups: 4
    },
    localparam int unsigned FreeWidth = LegRecordWidthMax + 1,
    localparam int unsigned IndexWidth = $clog2(CFG.leg_records),
    localparam int unsigned ResultWidth = 1 + IndexWidth + $bits(leg_bank_req_t) + ReasonWidth +
        $bits(leg_alloc_t) + $bits(leg_order_wr_t) + 1 + IdWidth + FreeWidth
) (
    input logic clk,
    input logic rst_n,

    input  logic           iss_valid_i,
    input  ord_iss_t       iss_i,
    input  grp_iss_t       grp_iss_i,
    input  lane_res_t      iss_lane_i,
    input  leg_bank_rsp_t  bank_rsp_i,
    input  logic           commit_valid_i,
    input  logic           commit_accept_i,
    input  logic           rpt_req_valid_i,
    input  leg_rpt_req_t   rpt_req_i,
    input  leg_report_wr_t report_wr_i,

    output logic [ResultWidth-1:0] result_o
);

  logic                   started = 1'b0;
  logic                   reset_n;
  logic                   iss_valid;
  logic                   rpt_req_valid;
  leg_report_wr_t         report_wr;
  logic                   init_done;
  leg_bank_req_t          bank_req;
  logic [ReasonWidth-1:0] reason;
  leg_alloc_t             alloc;
  leg_order_wr_t          order_wr;
  logic [  FreeWidth-1:0] free_count;

  // Hold the reset in the first cycle, so that both designs start from their reset state
  always_ff @(posedge clk) started <= 1'b1;

  assign reset_n = rst_n && started;

  // Issue no order and pass no report before the sweep ends. The top level holds every ingress
  // tready low until all units are initialized, so the leg unit sees neither before then.
  always_comb begin
    iss_valid = iss_valid_i && init_done;
    rpt_req_valid = rpt_req_valid_i && init_done;
    report_wr = report_wr_i;
    report_wr.valid = report_wr_i.valid && init_done;
  end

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
      .report_wr_t(leg_report_wr_t)
  ) u_leg (
      .clk            (clk),
      .rst_n          (reset_n),
      .init_done_o    (init_done),
      .iss_valid_i    (iss_valid),
      .iss_i          (iss_i),
      .grp_iss_i      (grp_iss_i),
      .iss_lane_i     (iss_lane_i),
      .iss_pos_valid_i(1'b0),
      .iss_pos_i      ('0),
      .iss_stp_valid_i(1'b0),
      .iss_stp_i      ('0),
      .stp_commit_i   ('0),
      .bank_req_o     (bank_req),
      .bank_rsp_i     (bank_rsp_i),
      .alloc_o        (alloc),
      .reason_o       (reason),
      .order_wr_o     (order_wr),
      .commit_valid_i (commit_valid_i),
      .commit_accept_i(commit_accept_i),
      .rpt_req_valid_i(rpt_req_valid),
      .rpt_req_i      (rpt_req_i),
      .rpt_rsp_o      (),
      .report_wr_i    (report_wr),
      .free_count_o   (free_count)
  );

  // Show the head and the order write only at a group commit, the one cycle in which mrg_oid
  // reads them (ord_group_q of mrg_oid_commit, nine cycles after the issue as here), and the ID
  // of an accepted group. Past these points both designs hold the same logic: the order half
  // written by the accepted group, the group write that the report stages match a cycle later,
  // the report half written by the sweep and the report commits, and the report stages fed by
  // the requests and these. Equal inputs there give the same responses, so the wrapper shows
  // those inputs in place of rpt_rsp_o. The result is registered, so that no flag becomes a cut
  // point of its own in the proof.
  always_ff @(posedge clk) begin
    result_o <= {
      init_done,
      u_leg.init_index_q,
      bank_req,
      reason,
      alloc.valid,
      order_wr.valid ? {alloc.head, order_wr} : '0,
      u_leg.group_accept,
      u_leg.group_accept ? u_leg.stage_q[CommitOffset].id : '0,
      free_count
    };
  end

endmodule
