// Merenguix-PTR top level

module mrg_top
  import mrg_pkg::*;
#(
    parameter mrg_cfg_t CFG = CFG_SMALL,
    localparam int unsigned L = CFG.ord_lanes,
    localparam int unsigned P = CFG.rpt_lanes,
    localparam int unsigned M = CFG.md_lanes
) (
    input logic clk,
    input logic rst_n,

    // Orders in
    input  logic [L-1:0]                ord_in_tvalid,
    output logic [L-1:0]                ord_in_tready,
    input  logic [L-1:0][BeatWidth-1:0] ord_in_tdata,
    input  logic [L-1:0][          7:0] ord_in_tkeep,
    input  logic [L-1:0]                ord_in_tlast,

    // Accepted orders out
    output logic [L-1:0]                ord_out_tvalid,
    input  logic [L-1:0]                ord_out_tready,
    output logic [L-1:0][BeatWidth-1:0] ord_out_tdata,
    output logic [L-1:0][          7:0] ord_out_tkeep,
    output logic [L-1:0]                ord_out_tlast,

    // Rejects out
    output logic [L-1:0]                rej_out_tvalid,
    input  logic [L-1:0]                rej_out_tready,
    output logic [L-1:0][BeatWidth-1:0] rej_out_tdata,
    output logic [L-1:0][          7:0] rej_out_tkeep,
    output logic [L-1:0]                rej_out_tlast,

    // Execution reports in
    input  logic [P-1:0]                rpt_in_tvalid,
    output logic [P-1:0]                rpt_in_tready,
    input  logic [P-1:0][BeatWidth-1:0] rpt_in_tdata,
    input  logic [P-1:0][          7:0] rpt_in_tkeep,
    input  logic [P-1:0]                rpt_in_tlast,

    // Market data in
    input  logic [M-1:0]                md_in_tvalid,
    output logic [M-1:0]                md_in_tready,
    input  logic [M-1:0][BeatWidth-1:0] md_in_tdata,
    input  logic [M-1:0][          7:0] md_in_tkeep,
    input  logic [M-1:0]                md_in_tlast,

    // Configuration
    input  logic [15:0] s_axil_awaddr,
    input  logic [ 2:0] s_axil_awprot,
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    output logic [ 1:0] s_axil_bresp,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    input  logic [15:0] s_axil_araddr,
    input  logic [ 2:0] s_axil_arprot,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,

    // Time and kill
    input logic [TimeWidth-1:0] time_ns,
    input logic                 kill_i
);

  // Synchronize reset release
  logic rst_sync_n;

  mrg_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // Initialization done
  logic ref_init_done;
  logic oid_init_done;
  logic expo_init_done;
  logic thr_init_done;
  logic vol_init_done;
  logic leg_init_done;
  logic pos_init_done;
  logic luld_init_done;
  logic stp_init_done;
  logic init_done;

  assign init_done = ref_init_done & oid_init_done & expo_init_done & thr_init_done &
      vol_init_done & leg_init_done & pos_init_done & luld_init_done & stp_init_done;

  // Configuration commits
  logic                                ins_wr_valid;
  instr_wr_t                           ins_wr;
  logic                                acct_wr_valid;
  acct_wr_t                            acct_wr;
  logic                                sess_wr_valid;
  sess_wr_t                            sess_wr;
  class_rec_t    [    CFG.classes-1:0] class_tab;
  logic                                sweep_trigger;
  logic                                sweep_busy;
  logic                                kill_reg;
  logic                                kill_reg_q1;
  logic                                kill_reg_q2;
  logic                                kill_state;
  cnt_ev_t                             cnt_ev;
  cnt_grp_ev_t                         cnt_grp_ev;
  logic                                group_open;
  logic          [LegRecordWidthMax:0] leg_free;
  logic          [LegTimeoutWidth-1:0] leg_timeout;

  // Share tables, outside fills and security commits
  logic                                sec_wr_valid;
  sec_wr_t                             sec_wr;
  logic                                rpt_ins_rd_valid;
  logic          [     InstrWidth-1:0] rpt_ins_rd_instrument;
  ins_rpt_t                            rpt_ins;

  logic                                pos_amt_valid;
  pos_amt_t                            pos_amt;
  logic                                snap_req_valid;
  pos_snap_req_t                       snap_req;
  logic                                snap_rsp_valid;
  pos_snap_rsp_t                       snap_rsp;

  // Level table reads
  logic                                stp_snap_req_valid;
  stp_snap_req_t                       stp_snap_req;
  logic                                stp_snap_rsp_valid;
  stp_snap_rsp_t                       stp_snap_rsp;

  // Delay the kill bit so it takes effect three cycles after its write
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      kill_reg_q1 <= 1'b0;
      kill_reg_q2 <= 1'b0;
    end else begin
      kill_reg_q1 <= kill_reg;
      kill_reg_q2 <= kill_reg_q1;
    end
  end

  assign kill_state = kill_i | kill_reg_q2;

  // Order lanes
  logic          [L-1:0] credit_ok;
  logic          [L-1:0] early_valid;
  ord_early_t    [L-1:0] early;
  logic          [L-1:0] msg_valid;
  ord_msg_t      [L-1:0] msg;
  ref_req_t      [L-1:0] ref_req;
  ref_rsp_t      [L-1:0] ref_rsp;
  logic          [L-1:0] lane_res_valid;
  lane_res_t     [L-1:0] lane_res;
  sec_lim_t      [L-1:0] sec_rsp;
  logic          [L-1:0] pos_lane_valid;
  pos_lane_t     [L-1:0] pos_lane;
  stp_lane_t     [L-1:0] stp_lane;

  // Lane parts of mrg_leg
  ord_leg_t      [L-1:0] leg;
  logic          [L-1:0] pace_valid;
  leg_pace_t     [L-1:0] pace;
  logic          [L-1:0] leg_timeout_exp;
  logic          [L-1:0] unit_valid;
  leg_unit_t     [L-1:0] unit;
  logic          [L-1:0] unit_bank;
  logic          [L-1:0] unit_res_valid;
  lane_res_t     [L-1:0] unit_res;
  grp_lane_t     [L-1:0] unit_grp;
  logic          [L-1:0] grp_open;
  leg_bank_req_t         leg_bank_req;
  leg_bank_rsp_t [L-1:0] lane_bank_rsp;
  leg_bank_rsp_t         leg_bank_rsp;

  for (genvar lane = 0; lane < L; lane++) begin : g_lane
    mrg_ord_rx #(
        .CFG    (CFG),
        .LANE   (lane),
        .msg_t  (ord_msg_t),
        .early_t(ord_early_t)
    ) u_ord_rx (
        .clk          (clk),
        .rst_n        (rst_sync_n),
        .init_done_i  (init_done),
        .time_ns_i    (time_ns),
        .kill_i       (kill_state),
        .credit_ok_i  (credit_ok[lane]),
        .leg_timeout_i(leg_timeout),
        .s_tvalid_i   (ord_in_tvalid[lane]),
        .s_tready_o   (ord_in_tready[lane]),
        .s_tdata_i    (ord_in_tdata[lane]),
        .s_tkeep_i    (ord_in_tkeep[lane]),
        .s_tlast_i    (ord_in_tlast[lane]),
        .early_valid_o(early_valid[lane]),
        .early_o      (early[lane]),
        .msg_valid_o  (msg_valid[lane]),
        .msg_o        (msg[lane]),
        .leg_o        (leg[lane]),
        .pace_valid_i (pace_valid[lane]),
        .pace_i       (pace[lane]),
        .timeout_o    (leg_timeout_exp[lane])
    );

    assign ref_req[lane].instrument = msg[lane].instrument;

    mrg_collar #(
        .CFG    (CFG),
        .msg_t  (ord_msg_t),
        .early_t(ord_early_t),
        .rsp_t  (ref_rsp_t),
        .res_t  (lane_res_t)
    ) u_collar (
        .clk          (clk),
        .rst_n        (rst_sync_n),
        .early_valid_i(early_valid[lane]),
        .early_i      (early[lane]),
        .msg_valid_i  (msg_valid[lane]),
        .msg_i        (msg[lane]),
        .ref_rsp_i    (ref_rsp[lane]),
        .res_valid_o  (lane_res_valid[lane]),
        .res_o        (lane_res[lane])
    );

    mrg_leg_lane #(
        .LANE      (lane),
        .msg_t     (ord_msg_t),
        .leg_t     (ord_leg_t),
        .res_t     (lane_res_t),
        .pace_t    (leg_pace_t),
        .unit_t    (leg_unit_t),
        .grp_t     (grp_lane_t),
        .bank_req_t(leg_bank_req_t),
        .bank_rsp_t(leg_bank_rsp_t),
        .lim_t     (sec_lim_t),
        .pos_t     (pos_lane_t),
        .stp_t     (stp_lane_t)
    ) u_leg_lane (
        .clk         (clk),
        .rst_n       (rst_sync_n),
        .msg_valid_i (msg_valid[lane]),
        .msg_i       (msg[lane]),
        .leg_i       (leg[lane]),
        .timeout_i   (leg_timeout_exp[lane]),
        .unit_valid_o(unit_valid[lane]),
        .unit_o      (unit[lane]),
        .unit_bank_o (unit_bank[lane]),
        .pace_valid_o(pace_valid[lane]),
        .pace_o      (pace[lane]),
        .open_o      (grp_open[lane]),
        .res_valid_i (lane_res_valid[lane]),
        .res_i       (lane_res[lane]),
        .res_valid_o (unit_res_valid[lane]),
        .res_o       (unit_res[lane]),
        .grp_o       (unit_grp[lane]),
        .bank_req_i  (leg_bank_req),
        .bank_rsp_o  (lane_bank_rsp[lane]),
        .security_i  (ref_rsp[lane].instr.security),
        .sec_rsp_i   (sec_rsp[lane]),
        .pos_valid_o (pos_lane_valid[lane]),
        .pos_o       (pos_lane[lane]),
        .stp_o       (stp_lane[lane])
    );
  end

  // Combine the bank responses, only the requested lane drives a nonzero one
  always_comb begin
    leg_bank_rsp = '0;
    for (int lane = 0; lane < L; lane++) begin
      leg_bank_rsp = leg_bank_rsp | lane_bank_rsp[lane];
    end
  end

  // A group is open on some lane, for STATUS.GROUP_OPEN
  assign group_open = |grp_open;

  // Instrument table
  logic                      cls_rd_valid;
  logic     [InstrWidth-1:0] cls_rd_instrument;
  logic     [ClassWidth-1:0] cls_rd_class;
  logic                      band_wr_valid;
  band_wr_t                  band_wr;
  logic                      plan_wr_valid;
  plan_wr_t                  plan_wr;

  mrg_ref #(
      .CFG      (CFG),
      .req_t    (ref_req_t),
      .rsp_t    (ref_rsp_t),
      .ins_wr_t (instr_wr_t),
      .band_wr_t(band_wr_t),
      .plan_wr_t(plan_wr_t),
      .lim_t    (sec_lim_t),
      .sec_wr_t (sec_wr_t),
      .rpt_ins_t(ins_rpt_t)
  ) u_ref (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .init_done_o            (ref_init_done),
      .ins_wr_valid_i         (ins_wr_valid),
      .ins_wr_i               (ins_wr),
      .band_wr_valid_i        (band_wr_valid),
      .band_wr_i              (band_wr),
      .plan_wr_valid_i        (plan_wr_valid),
      .plan_wr_i              (plan_wr),
      .rd_valid_i             (msg_valid),
      .rd_req_i               (ref_req),
      .rd_rsp_o               (ref_rsp),
      .cls_rd_valid_i         (cls_rd_valid),
      .cls_rd_instrument_i    (cls_rd_instrument),
      .cls_rd_class_o         (cls_rd_class),
      .sec_wr_valid_i         (sec_wr_valid),
      .sec_wr_i               (sec_wr),
      .sec_rsp_o              (sec_rsp),
      .rpt_ins_rd_valid_i     (rpt_ins_rd_valid),
      .rpt_ins_rd_instrument_i(rpt_ins_rd_instrument),
      .rpt_ins_o              (rpt_ins)
  );

  // Decision, serializer and egress
  logic                          iss_valid;
  ord_iss_t                      iss;
  logic                          iss_lane_valid;
  lane_res_t                     iss_lane;
  logic        [ReasonWidth-1:0] oid_reason;
  logic        [ReasonWidth-1:0] thr_reason;
  logic        [ReasonWidth-1:0] expo_reason;
  logic                          commit_valid;
  logic                          commit_accept;
  logic        [ReasonWidth-1:0] leg_reason;
  grp_iss_t                      grp_iss;
  grp_lane_t                     iss_grp_lane;
  logic                          iss_pos_valid;
  pos_lane_t                     iss_pos;
  logic        [ReasonWidth-1:0] pos_reason;
  stp_lane_t                     iss_stp;
  logic        [ReasonWidth-1:0] stp_reason;
  stp_commit_t                   stp_commit;

  mrg_dec #(
      .CFG(CFG),
      .msg_t(ord_msg_t),
      .res_t(lane_res_t),
      .iss_t(ord_iss_t),
      .unit_t(leg_unit_t),
      .grp_t(grp_lane_t),
      .giss_t(grp_iss_t),
      .cnt_grp_t(cnt_grp_ev_t),
      .pos_t(pos_lane_t),
      .stp_t(stp_lane_t)
  ) u_dec (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .msg_valid_i     (msg_valid),
      .msg_i           (msg),
      .lane_res_valid_i(unit_res_valid),
      .lane_res_i      (unit_res),
      .unit_valid_i    (unit_valid),
      .unit_i          (unit),
      .unit_bank_i     (unit_bank),
      .grp_lane_i      (unit_grp),
      .iss_valid_o     (iss_valid),
      .iss_o           (iss),
      .grp_iss_o       (grp_iss),
      .iss_lane_valid_o(iss_lane_valid),
      .iss_lane_o      (iss_lane),
      .iss_grp_lane_o  (iss_grp_lane),
      .oid_reason_i    (oid_reason),
      .thr_reason_i    (thr_reason),
      .expo_reason_i   (expo_reason),
      .leg_reason_i    (leg_reason),
      .commit_valid_o  (commit_valid),
      .commit_accept_o (commit_accept),
      .credit_ok_o     (credit_ok),
      .ord_out_tvalid  (ord_out_tvalid),
      .ord_out_tready  (ord_out_tready),
      .ord_out_tdata   (ord_out_tdata),
      .ord_out_tkeep   (ord_out_tkeep),
      .ord_out_tlast   (ord_out_tlast),
      .rej_out_tvalid  (rej_out_tvalid),
      .rej_out_tready  (rej_out_tready),
      .rej_out_tdata   (rej_out_tdata),
      .rej_out_tkeep   (rej_out_tkeep),
      .rej_out_tlast   (rej_out_tlast),
      .cnt_valid_o     (cnt_ev.ord_valid),
      .cnt_reason_o    (cnt_ev.ord_reason),
      .cnt_grp_o       (cnt_grp_ev),
      .pos_valid_i     (pos_lane_valid),
      .pos_i           (pos_lane),
      .stp_i           (stp_lane),
      .iss_pos_valid_o (iss_pos_valid),
      .iss_pos_o       (iss_pos),
      .iss_stp_o       (iss_stp),
      .pos_reason_i    (pos_reason),
      .stp_reason_i    (stp_reason)
  );

  // Leg table
  leg_alloc_t     leg_alloc;
  leg_order_wr_t  leg_order;
  logic           leg_req_valid;
  leg_rpt_req_t   leg_req;
  leg_rpt_rsp_t   leg_rsp;
  leg_report_wr_t leg_wr;

  mrg_leg #(
      .CFG         (CFG),
      .iss_t       (ord_iss_t),
      .grp_t       (grp_iss_t),
      .lane_t      (lane_res_t),
      .bank_req_t  (leg_bank_req_t),
      .bank_rsp_t  (leg_bank_rsp_t),
      .alloc_t     (leg_alloc_t),
      .order_wr_t  (leg_order_wr_t),
      .rpt_req_t   (leg_rpt_req_t),
      .rpt_rsp_t   (leg_rpt_rsp_t),
      .report_wr_t (leg_report_wr_t),
      .pos_t       (pos_lane_t),
      .stp_lane_t  (stp_lane_t),
      .stp_commit_t(stp_commit_t)
  ) u_leg (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .init_done_o    (leg_init_done),
      .iss_valid_i    (iss_valid),
      .iss_i          (iss),
      .grp_iss_i      (grp_iss),
      .iss_lane_i     (iss_lane),
      .bank_req_o     (leg_bank_req),
      .bank_rsp_i     (leg_bank_rsp),
      .alloc_o        (leg_alloc),
      .reason_o       (leg_reason),
      .order_wr_o     (leg_order),
      .commit_valid_i (commit_valid),
      .commit_accept_i(commit_accept),
      .rpt_req_valid_i(leg_req_valid),
      .rpt_req_i      (leg_req),
      .rpt_rsp_o      (leg_rsp),
      .report_wr_i    (leg_wr),
      .free_count_o   (leg_free),
      .iss_pos_valid_i(iss_pos_valid),
      .iss_pos_i      (iss_pos),
      .iss_stp_valid_i(iss_pos_valid),
      .iss_stp_i      (iss_stp),
      .stp_commit_i   (stp_commit)
  );

  // Open-order table
  logic                           look_valid;
  oid_look_t                      look;
  logic                           rpt_valid;
  rpt_iss_t                       rpt;
  logic                           rpt_res_valid;
  oid_rpt_res_t                   rpt_res;
  logic         [RptLegWidth-1:0] rpt_leg;
  grp_rpt_res_t                   grp_rpt_res;
  logic                           stp_rel_valid;
  stp_amt_t                       stp_rel;

  mrg_oid #(
      .CFG         (CFG),
      .iss_t       (ord_iss_t),
      .lane_t      (lane_res_t),
      .look_t      (oid_look_t),
      .rpt_t       (rpt_iss_t),
      .rpt_res_t   (oid_rpt_res_t),
      .grp_t       (grp_iss_t),
      .alloc_t     (leg_alloc_t),
      .order_rec_t (leg_order_wr_t),
      .rec_req_t   (leg_rpt_req_t),
      .rec_rsp_t   (leg_rpt_rsp_t),
      .rec_wr_t    (leg_report_wr_t),
      .grp_res_t   (grp_rpt_res_t),
      .pos_t       (pos_lane_t),
      .stp_commit_t(stp_commit_t),
      .stp_amt_t   (stp_amt_t)
  ) u_oid (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .init_done_o     (oid_init_done),
      .iss_valid_i     (iss_valid),
      .iss_i           (iss),
      .iss_lane_valid_i(iss_lane_valid),
      .iss_lane_i      (iss_lane),
      .look_valid_o    (look_valid),
      .look_o          (look),
      .reason_o        (oid_reason),
      .commit_valid_i  (commit_valid),
      .commit_accept_i (commit_accept),
      .grp_iss_i       (grp_iss),
      .leg_alloc_i     (leg_alloc),
      .leg_order_i     (leg_order),
      .rpt_valid_i     (rpt_valid),
      .rpt_i           (rpt),
      .rpt_res_valid_o (rpt_res_valid),
      .rpt_res_o       (rpt_res),
      .rpt_leg_i       (rpt_leg),
      .leg_req_valid_o (leg_req_valid),
      .leg_req_o       (leg_req),
      .leg_rsp_i       (leg_rsp),
      .leg_wr_o        (leg_wr),
      .grp_res_o       (grp_rpt_res),
      .iss_pos_valid_i (iss_pos_valid),
      .iss_pos_i       (iss_pos),
      .stp_commit_i    (stp_commit),
      .stp_rel_valid_o (stp_rel_valid),
      .stp_rel_o       (stp_rel)
  );

  // Execution reports
  logic     amt_valid;
  rpt_amt_t amt;
  logic     grp_amt_valid;
  grp_amt_t grp_amt;

  mrg_exec #(
      .CFG      (CFG),
      .rpt_t    (rpt_iss_t),
      .rpt_res_t(oid_rpt_res_t),
      .grp_res_t(grp_rpt_res_t),
      .amt_t    (rpt_amt_t),
      .grp_amt_t(grp_amt_t),
      .ins_rpt_t(ins_rpt_t),
      .pos_amt_t(pos_amt_t)
  ) u_exec (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .init_done_i            (init_done),
      .s_tvalid_i             (rpt_in_tvalid),
      .s_tready_o             (rpt_in_tready),
      .s_tdata_i              (rpt_in_tdata),
      .s_tkeep_i              (rpt_in_tkeep),
      .s_tlast_i              (rpt_in_tlast),
      .rpt_valid_o            (rpt_valid),
      .rpt_o                  (rpt),
      .rpt_leg_o              (rpt_leg),
      .rpt_ins_rd_valid_o     (rpt_ins_rd_valid),
      .rpt_ins_rd_instrument_o(rpt_ins_rd_instrument),
      .rpt_ins_i              (rpt_ins),
      .rpt_res_valid_i        (rpt_res_valid),
      .rpt_res_i              (rpt_res),
      .grp_rpt_res_i          (grp_rpt_res),
      .amt_valid_o            (amt_valid),
      .amt_o                  (amt),
      .grp_amt_valid_o        (grp_amt_valid),
      .grp_amt_o              (grp_amt),
      .pos_amt_valid_o        (pos_amt_valid),
      .pos_amt_o              (pos_amt),
      .cnt_valid_o            (cnt_ev.rpt_valid),
      .cnt_outcome_o          (cnt_ev.rpt_outcome),
      .cnt_outside_o          (cnt_ev.rpt_outside),
      .cnt_malformed_o        (cnt_ev.rpt_malformed[P-1:0])
  );

  if (P < 4) begin : g_rpt_cnt_pad
    assign cnt_ev.rpt_malformed[3:P] = '0;
  end

  // Throttles
  mrg_thr #(
      .CFG      (CFG),
      .iss_t    (ord_iss_t),
      .grp_iss_t(grp_iss_t),
      .acct_wr_t(acct_wr_t),
      .sess_wr_t(sess_wr_t)
  ) u_thr (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .init_done_o    (thr_init_done),
      .acct_wr_valid_i(acct_wr_valid),
      .acct_wr_i      (acct_wr),
      .sess_wr_valid_i(sess_wr_valid),
      .sess_wr_i      (sess_wr),
      .iss_valid_i    (iss_valid),
      .iss_i          (iss),
      .grp_iss_i      (grp_iss),
      .reason_o       (thr_reason),
      .commit_valid_i (commit_valid),
      .commit_accept_i(commit_accept)
  );

  // Exposure
  mrg_expo #(
      .CFG       (CFG),
      .iss_t     (ord_iss_t),
      .grp_iss_t (grp_iss_t),
      .lane_t    (lane_res_t),
      .grp_lane_t(grp_lane_t),
      .look_t    (oid_look_t),
      .amt_t     (rpt_amt_t),
      .grp_amt_t (grp_amt_t),
      .acct_wr_t (acct_wr_t)
  ) u_expo (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .init_done_o     (expo_init_done),
      .acct_wr_valid_i (acct_wr_valid),
      .acct_wr_i       (acct_wr),
      .iss_valid_i     (iss_valid),
      .iss_i           (iss),
      .grp_iss_i       (grp_iss),
      .iss_lane_valid_i(iss_lane_valid),
      .iss_lane_i      (iss_lane),
      .grp_lane_i      (iss_grp_lane),
      .look_valid_i    (look_valid),
      .look_i          (look),
      .reason_o        (expo_reason),
      .commit_valid_i  (commit_valid),
      .commit_accept_i (commit_accept),
      .amt_valid_i     (amt_valid),
      .amt_i           (amt),
      .grp_amt_valid_i (grp_amt_valid),
      .grp_amt_i       (grp_amt)
  );

  // Share tables
  mrg_pos #(
      .CFG       (CFG),
      .iss_t     (ord_iss_t),
      .grp_iss_t (grp_iss_t),
      .pos_lane_t(pos_lane_t),
      .look_t    (oid_look_t),
      .amt_t     (pos_amt_t),
      .snap_req_t(pos_snap_req_t),
      .snap_rsp_t(pos_snap_rsp_t)
  ) u_pos (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .init_done_o    (pos_init_done),
      .iss_valid_i    (iss_valid),
      .iss_i          (iss),
      .grp_iss_i      (grp_iss),
      .pos_valid_i    (iss_pos_valid),
      .pos_i          (iss_pos),
      .look_valid_i   (look_valid),
      .look_i         (look),
      .reason_o       (pos_reason),
      .commit_valid_i (commit_valid),
      .commit_accept_i(commit_accept),
      .amt_valid_i    (pos_amt_valid),
      .amt_i          (pos_amt),
      .snap_valid_i   (snap_req_valid),
      .snap_i         (snap_req),
      .snap_valid_o   (snap_rsp_valid),
      .snap_o         (snap_rsp)
  );

  // Self-trade levels
  mrg_stp #(
      .CFG         (CFG),
      .iss_t       (ord_iss_t),
      .grp_iss_t   (grp_iss_t),
      .stp_lane_t  (stp_lane_t),
      .acct_wr_t   (acct_wr_t),
      .stp_commit_t(stp_commit_t),
      .stp_amt_t   (stp_amt_t),
      .snap_req_t  (stp_snap_req_t),
      .snap_rsp_t  (stp_snap_rsp_t)
  ) u_stp (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .init_done_o    (stp_init_done),
      .acct_wr_valid_i(acct_wr_valid),
      .acct_wr_i      (acct_wr),
      .iss_valid_i    (iss_valid),
      .iss_i          (iss),
      .grp_iss_i      (grp_iss),
      .stp_valid_i    (iss_pos_valid),
      .stp_i          (iss_stp),
      .reason_o       (stp_reason),
      .commit_o       (stp_commit),
      .commit_valid_i (commit_valid),
      .commit_accept_i(commit_accept),
      .rel_valid_i    (stp_rel_valid),
      .rel_i          (stp_rel),
      .snap_valid_i   (stp_snap_req_valid),
      .snap_i         (stp_snap_req),
      .snap_valid_o   (stp_snap_rsp_valid),
      .snap_o         (stp_snap_rsp)
  );

  // Volatility, band and plan
  logic       vol_res_valid;
  vol_res_t   vol_res;
  logic       luld_op_valid;
  luld_op_t   luld_op;
  class_rec_t luld_class;

  mrg_vol #(
      .CFG  (CFG),
      .res_t(vol_res_t),
      .op_t (luld_op_t)
  ) u_vol (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .init_done_i           (init_done),
      .init_done_o           (vol_init_done),
      .s_tvalid_i            (md_in_tvalid),
      .s_tready_o            (md_in_tready),
      .s_tdata_i             (md_in_tdata),
      .s_tkeep_i             (md_in_tkeep),
      .s_tlast_i             (md_in_tlast),
      .cls_rd_valid_o        (cls_rd_valid),
      .cls_rd_instrument_o   (cls_rd_instrument),
      .cls_rd_class_i        (cls_rd_class),
      .class_tab_i           (class_tab),
      .sweep_trigger_i       (sweep_trigger),
      .sweep_busy_o          (sweep_busy),
      .res_valid_o           (vol_res_valid),
      .res_o                 (vol_res),
      .luld_op_valid_o       (luld_op_valid),
      .luld_op_o             (luld_op),
      .luld_class_o          (luld_class),
      .cnt_applied_o         (cnt_ev.md_applied),
      .cnt_malformed_o       (cnt_ev.md_malformed[M-1:0]),
      .cnt_status_o          (cnt_ev.st_applied),
      .cnt_status_malformed_o(cnt_ev.st_malformed[M-1:0])
  );

  if (M < 2) begin : g_md_cnt_pad
    assign cnt_ev.md_malformed[1:M] = '0;
    assign cnt_ev.st_malformed[1:M] = '0;
  end

  mrg_band #(
      .CFG      (CFG),
      .res_t    (vol_res_t),
      .band_wr_t(band_wr_t)
  ) u_band (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .res_valid_i    (vol_res_valid),
      .res_i          (vol_res),
      .band_wr_valid_o(band_wr_valid),
      .band_wr_o      (band_wr)
  );

  mrg_luld #(
      .CFG      (CFG),
      .op_t     (luld_op_t),
      .class_t  (class_rec_t),
      .plan_wr_t(plan_wr_t)
  ) u_luld (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .init_done_o    (luld_init_done),
      .op_valid_i     (luld_op_valid),
      .op_i           (luld_op),
      .class_i        (luld_class),
      .plan_wr_valid_o(plan_wr_valid),
      .plan_wr_o      (plan_wr)
  );

  // Registers and counters
  mrg_cfg #(
      .CFG           (CFG),
      .ins_wr_t      (instr_wr_t),
      .acct_wr_t     (acct_wr_t),
      .sess_wr_t     (sess_wr_t),
      .class_t       (class_rec_t),
      .cnt_ev_t      (cnt_ev_t),
      .cnt_grp_ev_t  (cnt_grp_ev_t),
      .sec_wr_t      (sec_wr_t),
      .snap_req_t    (pos_snap_req_t),
      .snap_rsp_t    (pos_snap_rsp_t),
      .stp_snap_req_t(stp_snap_req_t),
      .stp_snap_rsp_t(stp_snap_rsp_t)
  ) u_cfg (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_awprot   (s_axil_awprot),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arprot   (s_axil_arprot),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .init_done_i     (init_done),
      .kill_state_i    (kill_state),
      .sweep_busy_i    (sweep_busy),
      .cnt_ev_i        (cnt_ev),
      .cnt_grp_ev_i    (cnt_grp_ev),
      .group_open_i    (group_open),
      .leg_free_i      (leg_free),
      .ins_wr_valid_o  (ins_wr_valid),
      .ins_wr_o        (ins_wr),
      .acct_wr_valid_o (acct_wr_valid),
      .acct_wr_o       (acct_wr),
      .sess_wr_valid_o (sess_wr_valid),
      .sess_wr_o       (sess_wr),
      .class_tab_o     (class_tab),
      .sweep_trigger_o (sweep_trigger),
      .kill_reg_o      (kill_reg),
      .leg_timeout_o   (leg_timeout),
      .sec_wr_valid_o  (sec_wr_valid),
      .sec_wr_o        (sec_wr),
      .snap_valid_o    (snap_req_valid),
      .snap_o          (snap_req),
      .snap_valid_i    (snap_rsp_valid),
      .snap_i          (snap_rsp),
      .stp_snap_valid_o(stp_snap_req_valid),
      .stp_snap_o      (stp_snap_req),
      .stp_snap_valid_i(stp_snap_rsp_valid),
      .stp_snap_i      (stp_snap_rsp)
  );

`ifndef SYNTHESIS
  // Only the requested lane answers the bank read, or the OR would mix two banks
  logic [L-1:0] bank_rsp_nonzero;

  for (genvar lane = 0; lane < L; lane++) begin : g_bank_rsp_nonzero
    assign bank_rsp_nonzero[lane] = lane_bank_rsp[lane] != '0;
  end

  a_bank_rsp_one_lane :
  assert property (@(posedge clk) disable iff (!rst_sync_n) $onehot0(bank_rsp_nonzero))
  else $error("mrg_top: bank read answered by lanes %b", bank_rsp_nonzero);

  // Count statuses in their merge cycle
  a_status_counted :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      cnt_ev.st_applied == (luld_op_valid && luld_op.status))
  else $error("mrg_top: status count out of step with the status operations");

  // Merge-cycle history of the operations, for the writes in U + MdVisible
  logic [ MdVisible-1:0] update_history_q;
  logic [ MdVisible-1:0] status_history_q;
  logic [InstrWidth-1:0] instrument_history_q[MdVisible];

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      update_history_q <= '0;
      status_history_q <= '0;
    end else begin
      update_history_q <= {update_history_q[MdVisible-2:0], luld_op_valid && !luld_op.status};
      status_history_q <= {status_history_q[MdVisible-2:0], luld_op_valid && luld_op.status};
    end
  end

  always_ff @(posedge clk) begin
    instrument_history_q[0] <= luld_op.instrument;
    for (int unsigned stage = 1; stage < MdVisible; stage++) begin
      instrument_history_q[stage] <= instrument_history_q[stage-1];
    end
  end

  // Every update writes its band and every status its plan entry, in the same cycle
  a_band_write_step :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      band_wr_valid == update_history_q[MdVisible-1])
  else $error("mrg_top: band write out of step with the updates");

  a_band_write_instrument :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      band_wr_valid |-> band_wr.instrument == instrument_history_q[MdVisible-1])
  else $error("mrg_top: band write for the wrong instrument %0d", band_wr.instrument);

  a_status_plan_write :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      status_history_q[MdVisible-1] |->
      plan_wr_valid && plan_wr.instrument == instrument_history_q[MdVisible-1])
  else $error("mrg_top: status without its plan write");

  a_band_plan_instrument :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      plan_wr_valid && band_wr_valid |-> plan_wr.instrument == band_wr.instrument)
  else
    $error("mrg_top: plan and band writes for %0d and %0d", plan_wr.instrument, band_wr.instrument);

  // Self-trade terms come with the share terms and mark the same legs
  for (genvar lane = 0; lane < L; lane++) begin : g_stp_lane_check
    a_stp_lane_legs :
    assert property (@(posedge clk) disable iff (!rst_sync_n)
        pos_lane_valid[lane] |-> stp_lane[lane].valid == pos_lane[lane].valid)
    else
      $error(
          "mrg_top: lane %0d self-trade legs %b, share legs %b",
          lane,
          stp_lane[lane].valid,
          pos_lane[lane].valid
      );
  end

  // A self-trade reason only in a commit, and only one of its own
  a_stp_reason_commit :
  assert property (@(posedge clk) disable iff (!rst_sync_n) stp_reason != RSN_NONE |-> commit_valid)
  else $error("mrg_top: self-trade reason %0d outside a commit", stp_reason);

  a_stp_reason_code :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      stp_reason inside {RSN_NONE, RSN_SELF_TRADE, RSN_STP_LEVELS})
  else $error("mrg_top: self-trade reason %0d", stp_reason);

  // A commit makes a reference only for a valid leg of its unit, and leg j of a group only in
  // bank j. The unit's legs left the decision unit in I + 2 and its group flag in I.
  localparam int unsigned StpCommitDelay = CommitOffset - PosIssueOffset;

  for (genvar leg_index = 0; leg_index < LegMax; leg_index++) begin : g_stp_commit_check
    a_stp_held_leg :
    assert property (@(posedge clk) disable iff (!rst_sync_n)
        commit_valid && stp_commit.legs[leg_index].held |->
        $past(
        iss_stp.valid[leg_index], StpCommitDelay
    ))
    else $error("mrg_top: reference made for leg %0d, which is not valid", leg_index);

    a_stp_held_bank :
    assert property (@(posedge clk) disable iff (!rst_sync_n)
        commit_valid && stp_commit.legs[leg_index].held && $past(
        grp_iss.group, CommitOffset
    ) |-> stp_commit.legs[leg_index].bank == StpBankWidth'(leg_index))
    else
      $error(
          "mrg_top: group leg %0d takes a slot of bank %0d",
          leg_index,
          stp_commit.legs[leg_index].bank
      );
  end

  // References are removed only by an applied report, and only where an amount is nonzero
  a_stp_rel_applied :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      stp_rel_valid |-> rpt_res_valid && rpt_res.outcome == RPT_OUT_APPLIED)
  else $error("mrg_top: references removed without an applied report");

  logic [StpBanks-1:0] stp_rel_banks;

  a_stp_rel_some :
  assert property (@(posedge clk) disable iff (!rst_sync_n) stp_rel_valid |-> stp_rel_banks != '0)
  else $error("mrg_top: report removes no reference");

  for (genvar bank = 0; bank < StpBanks; bank++) begin : g_stp_rel_check
    assign stp_rel_banks[bank] = stp_rel.banks[bank].valid;

    a_stp_rel_amount :
    assert property (@(posedge clk) disable iff (!rst_sync_n)
        stp_rel_valid && stp_rel.banks[bank].valid |-> stp_rel.banks[bank].amount != '0)
    else $error("mrg_top: bank %0d removes nothing from its row", bank);
  end
`endif

endmodule
