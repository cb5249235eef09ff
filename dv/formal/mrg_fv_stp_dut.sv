// Self-trade unit, open-order table and leg table under proof

module mrg_fv_stp_dut
  import mrg_pkg::*;
  import mrg_oid_pkg::*;
  import mrg_fv_stp_pkg::*;
#(
    localparam mrg_cfg_t CFG = FvStpCfg,
    localparam int unsigned Instruments = CFG.instruments,
    localparam int unsigned Accounts = CFG.accounts,
    localparam int unsigned Sets = CFG.oid_sets,
    localparam int unsigned Records = CFG.leg_records
) (
    input logic clk,
    input logic rst_n,

    output logic stp_init_done_o,
    output logic oid_init_done_o,
    output logic leg_init_done_o,

    // Account groups
    input logic     acct_wr_valid_i,
    input acct_wr_t acct_wr_i,

    // Order stream, as the decision unit presents it
    input  logic                          iss_valid_i,
    input  ord_iss_t                      iss_i,
    input  grp_iss_t                      grp_iss_i,
    input  logic                          iss_lane_valid_i,
    input  lane_res_t                     iss_lane_i,
    input  logic                          iss_pos_valid_i,
    input  pos_lane_t                     iss_pos_i,
    input  logic                          iss_stp_valid_i,
    input  stp_lane_t                     iss_stp_i,
    output logic        [ReasonWidth-1:0] stp_reason_o,
    output stp_commit_t                   stp_commit_o,
    output logic        [ReasonWidth-1:0] oid_reason_o,
    output logic        [ReasonWidth-1:0] leg_reason_o,
    input  logic                          commit_valid_i,
    input  logic                          commit_accept_i,

    // Held legs of the committing group, as the lane part returns them
    input leg_bank_rsp_t bank_rsp_i,

    // Merged execution reports
    input logic                       rpt_valid_i,
    input rpt_iss_t                   rpt_i,
    input logic     [RptLegWidth-1:0] rpt_leg_i,

    // Report result and the references it removes. Without the table, the removals are
    // taken from the wrapper.
    output logic         rpt_res_valid_o,
    output oid_rpt_res_t rpt_res_o,
    input  logic         rel_valid_i,
    input  stp_amt_t     rel_i,
    output logic         rel_valid_o,
    output stp_amt_t     rel_o,

    // Staged level read
    input  logic          snap_valid_i,
    input  stp_snap_req_t snap_i,
    output logic          snap_valid_o,
    output stp_snap_rsp_t snap_o,

    // Level table as the order stream sees it, the groups of each account, and the
    // open-order and leg tables
    output stp_level_t   [Instruments-1:0][          StpSlots-1:0] level_o,
    output logic         [   Accounts-1:0][2*StpGroupWidthMax-1:0] groups_o,
    output oid_order_t   [       Sets-1:0][          OidSlots-1:0] order_o,
    output oid_request_t [       Sets-1:0][          OidSlots-1:0] request_o,
    output oid_report_t  [       Sets-1:0][          OidSlots-1:0] report_o,
    output leg_order_t   [    Records-1:0]                         leg_order_o,
    output leg_report_t  [    Records-1:0]                         leg_report_o
);

  // The level proof takes the self-trade unit alone, with the report removals from the
  // wrapper
`ifdef MRG_FV_STP_UNIT
  localparam bit Table = 1'b0;
`else
  localparam bit Table = 1'b1;
`endif

  logic     stp_rel_valid;
  stp_amt_t stp_rel;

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
      .rst_n          (rst_n),
      .init_done_o    (stp_init_done_o),
      .acct_wr_valid_i(acct_wr_valid_i),
      .acct_wr_i      (acct_wr_i),
      .iss_valid_i    (iss_valid_i),
      .iss_i          (iss_i),
      .grp_iss_i      (grp_iss_i),
      .stp_valid_i    (iss_stp_valid_i),
      .stp_i          (iss_stp_i),
      .reason_o       (stp_reason_o),
      .commit_o       (stp_commit_o),
      .commit_valid_i (commit_valid_i),
      .commit_accept_i(commit_accept_i),
      .rel_valid_i    (stp_rel_valid),
      .rel_i          (stp_rel),
      .snap_valid_i   (snap_valid_i),
      .snap_i         (snap_i),
      .snap_valid_o   (snap_valid_o),
      .snap_o         (snap_o)
  );

  if (Table) begin : g_table
    // Leg table of the design
    leg_alloc_t                           leg_alloc;
    leg_order_wr_t                        leg_order;
    logic                                 leg_req_valid;
    leg_rpt_req_t                         leg_req;
    leg_rpt_rsp_t                         leg_rsp;
    leg_report_wr_t                       leg_wr;
    grp_rpt_res_t                         grp_res;
    logic                                 look_valid;
    // verilator lint_off UNUSEDSIGNAL
    oid_look_t                            look;
    leg_bank_req_t                        bank_req;
    logic           [LegRecordWidthMax:0] leg_free;
    // verilator lint_on UNUSEDSIGNAL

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
        .stp_lane_t  (stp_lane_t),
        .stp_commit_t(stp_commit_t)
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
        .iss_stp_valid_i(iss_stp_valid_i),
        .iss_stp_i      (iss_stp_i),
        .stp_commit_i   (stp_commit_o),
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

    mrg_oid #(
        .CFG         (CFG),
        .iss_t       (ord_iss_t),
        .lane_t      (lane_res_t),
        .look_t      (oid_look_t),
        .rpt_t       (rpt_iss_t),
        .rpt_res_t   (oid_rpt_res_t),
        .stp_commit_t(stp_commit_t),
        .stp_amt_t   (stp_amt_t)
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
        .stp_commit_i    (stp_commit_o),
        .rpt_valid_i     (rpt_valid_i),
        .rpt_i           (rpt_i),
        .rpt_res_valid_o (rpt_res_valid_o),
        .rpt_res_o       (rpt_res_o),
        .stp_rel_valid_o (stp_rel_valid),
        .stp_rel_o       (stp_rel),
        .grp_iss_i       (grp_iss_i),
        .leg_alloc_i     (leg_alloc),
        .leg_order_i     (leg_order),
        .rpt_leg_i       (rpt_leg_i),
        .leg_req_valid_o (leg_req_valid),
        .leg_req_o       (leg_req),
        .leg_rsp_i       (leg_rsp),
        .leg_wr_o        (leg_wr),
        .grp_res_o       (grp_res)
    );

    // Bring out the leg records and the table
    for (genvar record = 0; record < Records; record++) begin : g_record
      assign leg_order_o[record]  = u_leg.order_unpack(u_leg.u_order.g_flops.words[record]);
      assign leg_report_o[record] = u_leg.u_report.g_flops.words[record];
    end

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

    assign rel_valid_o = stp_rel_valid;
    assign rel_o = stp_rel;
  end else begin : g_unit
    // verilator lint_off UNUSEDSIGNAL
    logic unused;
    // verilator lint_on UNUSEDSIGNAL

    assign unused = iss_lane_valid_i ^ (|iss_lane_i) ^ iss_pos_valid_i ^ (|iss_pos_i) ^
        (|bank_rsp_i) ^ rpt_valid_i ^ (|rpt_i) ^ (|rpt_leg_i);
    assign stp_rel_valid = rel_valid_i;
    assign stp_rel = rel_i;
    assign oid_init_done_o = 1'b1;
    assign leg_init_done_o = 1'b1;
    assign oid_reason_o = '0;
    assign leg_reason_o = '0;
    assign rpt_res_valid_o = 1'b0;
    assign rpt_res_o = '0;
    assign rel_valid_o = 1'b0;
    assign rel_o = '0;
    assign order_o = '0;
    assign request_o = '0;
    assign report_o = '0;
    assign leg_order_o = '0;
    assign leg_report_o = '0;
  end

  // Bring out the level table: tag and added count from the order half, removed count
  // from the report half
  localparam int unsigned GroupWidth = $clog2(CFG.stp_groups);
  localparam int unsigned LiveWidth = $clog2(Sets * OidSlots) + 2;

  typedef struct packed {
    logic [GroupWidth-1:0] group;
    logic                  sell;
    logic [PriceWidth-1:0] price;
    logic [LiveWidth-1:0]  added;
  } word_t;

  for (genvar instrument = 0; instrument < Instruments; instrument++) begin : g_level
    for (genvar bank = 0; bank < StpBanks; bank++) begin : g_bank
      for (genvar slot = 0; slot < StpBankSlots; slot++) begin : g_slot
        word_t word;
        logic [LiveWidth-1:0] removed;

        assign word = u_stp.g_order_bank[bank].g_order_slot[slot].u_ram.g_flops.words[instrument];
        assign removed =
            u_stp.g_report_bank[bank].u_ram.g_flops.words[instrument][slot*LiveWidth+:LiveWidth];
        assign level_o[instrument][bank*StpBankSlots+slot].group = StpGroupWidthMax'(word.group);
        assign level_o[instrument][bank*StpBankSlots+slot].sell = word.sell;
        assign level_o[instrument][bank*StpBankSlots+slot].price = word.price;
        assign level_o[instrument][bank*StpBankSlots+slot].live =
            StpCountWidthMax'(LiveWidth'(word.added - removed));
      end
    end
  end

  // Groups of each account as the account table holds them, group above previous
  for (genvar account = 0; account < Accounts; account++) begin : g_groups
    logic [2*GroupWidth-1:0] word;

    assign word = u_stp.u_groups.g_flops.words[account];
    assign groups_o[account] = {
      StpGroupWidthMax'(word[2*GroupWidth-1-:GroupWidth]), StpGroupWidthMax'(word[GroupWidth-1:0])
    };
  end

endmodule
