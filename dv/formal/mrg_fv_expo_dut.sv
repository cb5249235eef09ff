// Open-order table, exposure and report amounts under proof

module mrg_fv_expo_dut
  import mrg_pkg::*;
  import mrg_oid_pkg::*;
  import mrg_fv_pkg::*;
  import mrg_fv_oid_pkg::*;
#(
    localparam mrg_cfg_t CFG = FvExpoCfg,
    localparam int unsigned Accounts = CFG.accounts,
    localparam int unsigned Sets = CFG.oid_sets,
    localparam int unsigned Records = FvExpoLegRecords,
    localparam int unsigned Securities = CFG.securities
) (
    input logic clk,
    input logic rst_n,

    output logic oid_init_done_o,
    output logic expo_init_done_o,
    output logic leg_init_done_o,

    // Account limits
    input logic     acct_wr_valid_i,
    input acct_wr_t acct_wr_i,

    // Order stream, as the decision unit presents it
    input  logic                        iss_valid_i,
    input  ord_iss_t                    iss_i,
    input  grp_iss_t                    grp_iss_i,
    input  logic                        iss_lane_valid_i,
    input  lane_res_t                   iss_lane_i,
    input  grp_lane_t                   grp_lane_i,
    output logic      [ReasonWidth-1:0] oid_reason_o,
    output logic      [ReasonWidth-1:0] expo_reason_o,
    output logic      [ReasonWidth-1:0] leg_reason_o,
    input  logic                        commit_valid_i,
    input  logic                        commit_accept_i,

    // Held legs of the committing group, as the lane part returns them
    input leg_bank_rsp_t bank_rsp_i,

    // Merged execution reports
    input  logic                       rpt_valid_i,
    input  rpt_iss_t                   rpt_i,
    input  logic     [RptLegWidth-1:0] rpt_leg_i,
    output logic                       rpt_applied_o,

    // Exposure totals, order copy and report copy of the released totals
    output logic [Accounts-1:0][  TotalWidth-1:0] reserved_buy_o,
    output logic [Accounts-1:0][  TotalWidth-1:0] reserved_sell_o,
    output logic [Accounts-1:0][3*TotalWidth-1:0] released_o,
    output logic [Accounts-1:0][3*TotalWidth-1:0] released_own_o,

    // Open-order table
    output oid_order_t   [Sets-1:0][OidSlots-1:0] order_o,
    output oid_request_t [Sets-1:0][OidSlots-1:0] request_o,
    output oid_report_t  [Sets-1:0][OidSlots-1:0] report_o,

    // Leg records
    output leg_order_t  [Records-1:0] leg_order_o,
    output leg_report_t [Records-1:0] leg_report_o,

    // Table clear
    output logic oid_init_set_o,
    output logic expo_init_busy_o,
    output logic expo_init_account_o,

    // Report result and the valid bits of the release stages after it
    output logic         rpt_res_valid_o,
    output oid_rpt_res_t rpt_res_o,
    output grp_rpt_res_t grp_res_o,
    output logic [  5:0] release_valid_o,

    // Reserved total writes of an accepted order, buy side first
    output logic [1:0]                   reserve_side_o,
    output logic                         reserve_account_o,
    output logic [1:0][ TotalWidth-1:0] reserve_data_o,
    output logic [1:0][AmountWidth-1:0] reserve_amount_o,

    // Lookup pipelines and commit stage of the table
    output fv_oid_state_t oid_state_o,

    // Share terms of the issued unit in I + 2, and the share unit with its tables
    input  logic                        iss_pos_valid_i,
    input  pos_lane_t                   iss_pos_i,
    output logic                        pos_init_done_o,
    output logic      [ReasonWidth-1:0] pos_reason_o,
    output logic      [LegMax-1:0][1:0][Securities-1:0][ShareWidth-1:0] share_reserved_o,
    output logic      [LegMax-1:0][Securities-1:0][1:0][ShareWidth-1:0] share_released_o
);

  logic         look_valid;
  oid_look_t    look;
  logic         rpt_res_valid;
  oid_rpt_res_t rpt_res;
  logic         amt_valid;
  rpt_amt_t     amt;
  logic         pos_amt_valid;
  pos_amt_t     pos_amt;
  logic         grp_amt_valid;
  grp_amt_t     grp_amt;
  grp_rpt_res_t grp_res;
  logic [RptLegWidth-1:0] rpt_leg;
  grp_rpt_res_t grp_res_amt;

  // Leg table of the design
  leg_alloc_t     leg_alloc;
  leg_order_wr_t  leg_order;
  logic           leg_req_valid;
  leg_rpt_req_t   leg_req;
  leg_rpt_rsp_t   leg_rsp;
  leg_report_wr_t leg_wr;

`ifdef MRG_FV_EXPO_GROUPS
  // verilator lint_off UNUSEDSIGNAL
  leg_bank_req_t                         bank_req;
  logic          [LegRecordWidthMax:0]   leg_free;
  // verilator lint_on UNUSEDSIGNAL

  mrg_leg #(
      .CFG        (fv_expo_leg_cfg(CFG, Records)),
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
      .rst_n          (rst_n),
      .init_done_o    (leg_init_done_o),
      .iss_valid_i    (iss_valid_i),
      .iss_i          (iss_i),
      .grp_iss_i      (grp_iss_i),
      .iss_lane_i     (iss_lane_i),
      .iss_pos_valid_i(iss_pos_valid_i),
      .iss_pos_i      (iss_pos_i),
      .iss_stp_valid_i(iss_pos_valid_i),
      .iss_stp_i      ('0),
      .stp_commit_i   ('0),
      .bank_req_o     (bank_req),
      .bank_rsp_i     (bank_rsp_i),
      .alloc_o        (leg_alloc),
      .reason_o       (leg_reason_o),
      .order_wr_o     (leg_order),
      .commit_valid_i (commit_valid_i),
      .commit_accept_i(commit_accept_i),
      .rpt_req_valid_i(leg_req_valid),
      .rpt_req_i      (leg_req),
      .rpt_rsp_o      (leg_rsp),
      .report_wr_i    (leg_wr),
      .free_count_o   (leg_free)
  );

  // Bring out the leg records
  for (genvar record = 0; record < Records; record++) begin : g_record
    assign leg_order_o[record] = u_leg.order_unpack(u_leg.u_order.g_flops.words[record]);
    assign leg_report_o[record] = u_leg.u_report.g_flops.words[record];
  end

  assign rpt_leg = rpt_leg_i;
  assign grp_res_amt = grp_res;
`else
  // Single orders only, the leg table is left out
  // verilator lint_off UNUSEDSIGNAL
  leg_bank_rsp_t bank_unused;
  logic [RptLegWidth-1:0] rpt_leg_unused;
  logic leg_req_unused;
  leg_rpt_req_t leg_req_unused_data;
  leg_report_wr_t leg_wr_unused;
  // verilator lint_on UNUSEDSIGNAL

  assign bank_unused = bank_rsp_i;
  assign rpt_leg_unused = rpt_leg_i;
  assign leg_req_unused = leg_req_valid;
  assign leg_req_unused_data = leg_req;
  assign leg_wr_unused = leg_wr;
  assign rpt_leg = '0;
  assign grp_res_amt = '0;
  assign leg_init_done_o = 1'b1;
  assign leg_reason_o = '0;
  assign leg_alloc = '0;
  assign leg_order = '0;
  assign leg_rsp = '0;
  assign leg_order_o = '0;
  assign leg_report_o = '0;
`endif

  mrg_oid #(
      .CFG      (CFG),
      .iss_t    (ord_iss_t),
      .lane_t   (lane_res_t),
      .look_t   (oid_look_t),
      .rpt_t    (rpt_iss_t),
      .rpt_res_t(oid_rpt_res_t)
  ) u_oid (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done_o     (oid_init_done_o),
      .iss_valid_i     (iss_valid_i),
      .iss_i           (iss_i),
      .iss_lane_valid_i(iss_lane_valid_i),
      .iss_lane_i      (iss_lane_i),
      .iss_pos_valid_i (iss_pos_valid_i),
      .iss_pos_i       (iss_pos_i),
      .look_valid_o    (look_valid),
      .look_o          (look),
      .reason_o        (oid_reason_o),
      .commit_valid_i  (commit_valid_i),
      .commit_accept_i (commit_accept_i),
      .rpt_valid_i     (rpt_valid_i),
      .rpt_i           (rpt_i),
      .rpt_res_valid_o (rpt_res_valid),
      .rpt_res_o       (rpt_res),
      .grp_iss_i       (grp_iss_i),
      .leg_alloc_i     (leg_alloc),
      .leg_order_i     (leg_order),
      .rpt_leg_i       (rpt_leg),
      .leg_req_valid_o (leg_req_valid),
      .leg_req_o       (leg_req),
      .leg_rsp_i       (leg_rsp),
      .leg_wr_o        (leg_wr),
      .grp_res_o       (grp_res),
      .stp_commit_i    ('0),
      .stp_rel_valid_o (),
      .stp_rel_o       ()
  );

  // Report amounts, behind the lane receivers and merge of the report path
  mrg_exec_amt #(
      .rpt_res_t(oid_rpt_res_t),
      .grp_res_t(grp_rpt_res_t),
      .amt_t    (rpt_amt_t),
      .grp_amt_t(grp_amt_t)
  ) u_amt (
      .clk            (clk),
      .rst_n          (rst_n),
      .res_valid_i    (rpt_res_valid),
      .res_i          (rpt_res),
      .res_leg_i      ('0),
      .grp_res_i      (grp_res_amt),
      .amt_valid_o    (amt_valid),
      .amt_o          (amt),
      .grp_amt_valid_o(grp_amt_valid),
      .grp_amt_o      (grp_amt),
      .pos_amt_valid_o(pos_amt_valid),
      .pos_amt_o      (pos_amt)
  );

`ifdef MRG_FV_EXPO_SHARES
  // Share unit, with the exposure unit left out and its outcome given by the wrapper
  // verilator lint_off UNUSEDSIGNAL
  logic          snap_valid;
  pos_snap_rsp_t snap;
  logic          expo_unused;
  // verilator lint_on UNUSEDSIGNAL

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
      .rst_n          (rst_n),
      .init_done_o    (pos_init_done_o),
      .iss_valid_i    (iss_valid_i),
      .iss_i          (iss_i),
      .grp_iss_i      (grp_iss_i),
      .pos_valid_i    (iss_pos_valid_i),
      .pos_i          (iss_pos_i),
      .look_valid_i   (look_valid),
      .look_i         (look),
      .reason_o       (pos_reason_o),
      .commit_valid_i (commit_valid_i),
      .commit_accept_i(commit_accept_i),
      .amt_valid_i    (pos_amt_valid),
      .amt_i          (pos_amt),
      .snap_valid_i   (1'b0),
      .snap_i         ('0),
      .snap_valid_o   (snap_valid),
      .snap_o         (snap)
  );

  // Bring out each reserved and released table
  for (genvar table_j = 0; table_j < LegMax; table_j++) begin : g_share_table
    for (genvar security = 0; security < Securities; security++) begin : g_security
      for (genvar side = 0; side < 2; side++) begin : g_side
        assign share_reserved_o[table_j][side][security] =
            u_pos.g_reserved_side[side].g_reserved_table[table_j].u_ram.g_flops.words[security];
      end
      assign share_released_o[table_j][security] =
          u_pos.g_released_table[table_j].u_ram.g_flops.words[security];
    end
  end

  assign expo_unused = acct_wr_valid_i ^ (|acct_wr_i) ^ (|grp_lane_i) ^ amt_valid ^ (|amt) ^
      grp_amt_valid ^ (|grp_amt);
  assign expo_init_done_o = 1'b1;
  assign expo_reason_o = RSN_NONE;
  assign reserved_buy_o = '0;
  assign reserved_sell_o = '0;
  assign released_o = '0;
  assign released_own_o = '0;
  assign expo_init_busy_o = 1'b0;
  assign expo_init_account_o = 1'b0;
  assign release_valid_o = '0;
  assign reserve_account_o = 1'b0;
  assign reserve_side_o = '0;
  assign reserve_data_o = '0;
  assign reserve_amount_o = '0;
`else
  // verilator lint_off UNUSEDSIGNAL
  logic pos_unused;
  // verilator lint_on UNUSEDSIGNAL

  assign pos_unused = pos_amt_valid ^ (|pos_amt);
  assign pos_init_done_o = 1'b1;
  assign pos_reason_o = RSN_NONE;
  assign share_reserved_o = '0;
  assign share_released_o = '0;

  mrg_expo #(
      .CFG      (CFG),
      .iss_t    (ord_iss_t),
      .lane_t   (lane_res_t),
      .look_t   (oid_look_t),
      .amt_t    (rpt_amt_t),
      .acct_wr_t(acct_wr_t)
  ) u_expo (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done_o     (expo_init_done_o),
      .acct_wr_valid_i (acct_wr_valid_i),
      .acct_wr_i       (acct_wr_i),
      .iss_valid_i     (iss_valid_i),
      .iss_i           (iss_i),
      .grp_iss_i       (grp_iss_i),
      .iss_lane_valid_i(iss_lane_valid_i),
      .iss_lane_i      (iss_lane_i),
      .grp_lane_i      (grp_lane_i),
      .look_valid_i    (look_valid),
      .look_i          (look),
      .reason_o        (expo_reason_o),
      .commit_valid_i  (commit_valid_i),
      .commit_accept_i (commit_accept_i),
      .amt_valid_i     (amt_valid),
      .amt_i           (amt),
      .grp_amt_valid_i (grp_amt_valid),
      .grp_amt_i       (grp_amt)
  );

  // Bring out the totals
  for (genvar account = 0; account < Accounts; account++) begin : g_account
    assign reserved_buy_o[account] = u_expo.u_ord.u_reserved_buy.g_flops.words[account];
    assign reserved_sell_o[account] = u_expo.u_ord.u_reserved_sell.g_flops.words[account];
    assign released_o[account] = u_expo.u_rpt.u_ord.g_flops.words[account];
    assign released_own_o[account] = u_expo.u_rpt.u_own.g_flops.words[account];
  end

  // Bring out the clear of the totals, the release stages and the reserved total writes
  assign expo_init_busy_o = u_expo.init_busy_q;
  assign expo_init_account_o = u_expo.init_addr_q;
  assign release_valid_o = {u_expo.u_rpt.wr_valid_q, u_expo.u_rpt.valid_q, u_amt.valid_q};
  assign reserve_account_o = u_expo.u_ord.acct_q[CommitOffset];

  for (genvar side = 0; side < 2; side++) begin : g_reserve
    assign reserve_side_o[side] = u_expo.u_ord.commit_side[side];
    assign reserve_data_o[side] = u_expo.u_ord.reserved_wr_data[side];
    assign reserve_amount_o[side] = u_expo.u_ord.amount[side];
  end
`endif

  assign rpt_applied_o = rpt_res_valid && rpt_res.outcome == RPT_OUT_APPLIED;

  // Bring out the table
  for (genvar slot = 0; slot < OidSlots; slot++) begin : g_slot
    for (genvar set = 0; set < Sets; set++) begin : g_set
      assign order_o[set][slot] = u_oid.u_table.order_unpack(
          u_oid.u_table.g_slot[slot].u_order.g_flops.words[set]
      );
      assign request_o[set][slot] = u_oid.u_table.request_unpack(
          u_oid.u_table.g_slot[slot].u_request.g_flops.words[set]
      );
      assign report_o[set][slot] = u_oid.u_table.g_slot[slot].u_report.g_flops.words[set];
    end
  end

  // Bring out the clear of the table and the report result
  assign oid_init_set_o = u_oid.u_table.init_set_q;
  assign rpt_res_valid_o = rpt_res_valid;
  assign rpt_res_o = rpt_res;
  assign grp_res_o = grp_res;

`include "mrg_fv_oid_probe.svh"

endmodule
