// Share reservation proof

module mrg_fv_share
  import mrg_pkg::*;
  import mrg_oid_pkg::*;
  import mrg_fv_pkg::*;
  import mrg_fv_oid_pkg::*;
#(
    localparam mrg_cfg_t CFG = FvExpoCfg,
    localparam int unsigned Accounts = CFG.accounts,
    localparam int unsigned Sets = CFG.oid_sets,
    localparam int unsigned Records = FvExpoLegRecords,
    localparam int unsigned Securities = CFG.securities,
    localparam int unsigned AccountBits = $clog2(Accounts),
    localparam int unsigned SecurityBits = $clog2(Securities),
    localparam int unsigned IdBits = 1,
    localparam int unsigned TermBits = 2,
    localparam int unsigned MaxOrders = 3,
    localparam int unsigned MaxReports = 2
) (
    input logic clk,
    input logic rst_n,

    // Order issue, one per cycle, and its lane result
    input logic                         iss_valid_i,
    input ord_kind_e                    kind_i,
    input logic                         sell_i,
    input logic      [ AccountBits-1:0] account_i,
    input logic                         instrument_i,
    input logic      [      IdBits-1:0] id_i,
    input logic      [    TermBits-1:0] qty_i,
    input logic      [    TermBits-1:0] unit_i,
    input logic      [    TermBits-1:0] tick_i,
    input logic                         lane_fail_i,

    // Share terms of the order as the lane part forms them: the security of its
    // instrument, the security's enable and the limit on the order's side
    input logic [SecurityBits-1:0] security_i,
    input logic                    check_i,
    input logic [    TermBits-1:0] limit_i,

    // The issue is a two-leg group, and the terms of its held leg 0. The issue's own
    // terms are those of its last leg.
    input logic                    group_i,
    input logic                    leg_sell_i,
    input logic [    TermBits-1:0] leg_qty_i,
    input logic [    TermBits-1:0] leg_unit_i,
    input logic [    TermBits-1:0] leg_tick_i,
    input logic [SecurityBits-1:0] leg_security_i,
    input logic                    leg_check_i,
    input logic [    TermBits-1:0] leg_limit_i,

    // Throttle and exposure outcomes in the commit cycle
    input logic thr_fail_i,
    input logic expo_fail_i,

    // Merged reports, one per cycle
    input logic                     rpt_valid_i,
    input rpt_type_e                rpt_type_i,
    input ord_kind_e                rpt_request_i,
    input logic      [TermBits-1:0] rpt_price_i,
    input logic      [TermBits-1:0] rpt_qty_i,
    input logic      [  IdBits-1:0] rpt_id_i,
    input logic      [         1:0] rpt_leg_i
);

  // Groups are sent only by the group tasks
`ifdef MRG_FV_EXPO_GROUPS
  localparam bit Groups = 1'b1;
`else
  localparam bit Groups = 1'b0;
`endif

  // The bounded check holds every security's enable clear, so that the share check and
  // the headroom it reads drop out of the model. The free throttle and exposure outcomes
  // still reject any order.
`ifdef MRG_FV_SHARE_UNCHECKED
  localparam bit Checked = 1'b0;
`else
  localparam bit Checked = 1'b1;
`endif

  // Cycles from issue to the commit write. A report's release is in flight from its result
  // in R + 10 to its released share write at the end of R + 17, and all of it has reached
  // the tables when no report has merged for 18 cycles.
  localparam int unsigned OrderSettle = CommitOffset + 1;
  localparam int unsigned ShareFlight = PosAmountOffset + 4 - RptResultOffset;
  localparam int unsigned ShareSettle = PosAmountOffset + 4;
  localparam int unsigned Stages = CommitOffset;
  localparam int unsigned Slots = Sets * OidSlots;
  localparam int unsigned SumBits = TermBits + $clog2((Groups ? LegMin : 1) * Slots + 1);
  localparam int unsigned RecordBits = $clog2(Records);

  // Start in reset, then run without another
  logic init_q = 1'b0;

  always_ff @(posedge clk) init_q <= 1'b1;

  always_comb begin
    assume (rst_n == init_q);
  end

  // Design
  logic oid_init_done;
  logic pos_init_done;
  logic init_done;
  ord_iss_t iss;
  lane_res_t iss_lane;
  logic iss_lane_valid;
  logic iss_pos_valid;
  pos_lane_t iss_pos;
  logic [ReasonWidth-1:0] oid_reason;
  logic [ReasonWidth-1:0] pos_reason;
  logic commit_valid;
  logic commit_accept;
  rpt_iss_t rpt;
  logic rpt_applied;
  oid_order_t [Sets-1:0][OidSlots-1:0] order;
  oid_request_t [Sets-1:0][OidSlots-1:0] request;
  oid_report_t [Sets-1:0][OidSlots-1:0] report;
  logic rpt_res_valid;
  oid_rpt_res_t rpt_res;
  logic [LegMax-1:0][1:0][Securities-1:0][ShareWidth-1:0] share_reserved;
  logic [LegMax-1:0][Securities-1:0][1:0][ShareWidth-1:0] share_released;
  logic leg_init_done;
  logic [ReasonWidth-1:0] leg_reason;
  grp_iss_t grp_iss;
  leg_bank_rsp_t bank_rsp;
  leg_order_t [Records-1:0] leg_order;
  leg_report_t [Records-1:0] leg_report;
  grp_rpt_res_t grp_res;
  logic group;

  // verilator lint_off UNUSEDSIGNAL
  logic expo_init_done;
  logic [ReasonWidth-1:0] expo_reason;
  fv_oid_state_t oid_state;
  // verilator lint_on UNUSEDSIGNAL

  assign init_done = oid_init_done && pos_init_done && leg_init_done;
  assign group = Groups && group_i;

  always_comb begin
    iss = '0;
    iss.kind = kind_i;
    iss.sell = sell_i;
    iss.account = AcctWidth'(account_i);
    iss.instrument = InstrWidth'(instrument_i);
    iss.qty = QtyWidth'(qty_i);
    iss.id = IdWidth'(id_i);

    grp_iss = '0;
    grp_iss.group = group;
    grp_iss.tokens = group ? LegCountWidth'(LegMin) : LegCountWidth'(1);
  end

  mrg_fv_expo_dut u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .oid_init_done_o    (oid_init_done),
      .expo_init_done_o   (expo_init_done),
      .leg_init_done_o    (leg_init_done),
      .acct_wr_valid_i    (1'b0),
      .acct_wr_i          ('0),
      .iss_valid_i        (iss_valid_i),
      .iss_i              (iss),
      .grp_iss_i          (grp_iss),
      .iss_lane_valid_i   (iss_lane_valid),
      .iss_lane_i         (iss_lane),
      .grp_lane_i         ('0),
      .oid_reason_o       (oid_reason),
      .expo_reason_o      (expo_reason),
      .leg_reason_o       (leg_reason),
      .commit_valid_i     (commit_valid),
      .commit_accept_i    (commit_accept),
      .bank_rsp_i         (bank_rsp),
      .rpt_valid_i        (rpt_valid_i),
      .rpt_i              (rpt),
      .rpt_leg_i          (RptLegWidth'(rpt_leg_i)),
      .rpt_applied_o      (rpt_applied),
      .reserved_buy_o     (),
      .reserved_sell_o    (),
      .released_o         (),
      .released_own_o     (),
      .order_o            (order),
      .request_o          (request),
      .report_o           (report),
      .leg_order_o        (leg_order),
      .leg_report_o       (leg_report),
      .oid_init_set_o     (),
      .expo_init_busy_o   (),
      .expo_init_account_o(),
      .rpt_res_valid_o    (rpt_res_valid),
      .rpt_res_o          (rpt_res),
      .grp_res_o          (grp_res),
      .release_valid_o    (),
      .reserve_side_o     (),
      .reserve_account_o  (),
      .reserve_data_o     (),
      .reserve_amount_o   (),
      .oid_state_o        (oid_state),
      .iss_pos_valid_i    (iss_pos_valid),
      .iss_pos_i          (iss_pos),
      .pos_init_done_o    (pos_init_done),
      .pos_reason_o       (pos_reason),
      .share_reserved_o   (share_reserved),
      .share_released_o   (share_released)
  );

  // Traffic waits for the table clear. A message with a receive reason has no kind, and
  // the lane rejects a new order or replace of zero quantity.
  m_traffic :
  assume property (@(posedge clk) init_done || (!iss_valid_i && !rpt_valid_i));

  m_kind :
  assume property (@(posedge clk) kind_i != KIND_NONE || lane_fail_i);

  m_quantity :
  assume property (@(posedge clk)
      kind_i == KIND_CANCEL || kind_i == KIND_NONE || qty_i != '0 || lane_fail_i);

  // A group issues as a new order, and its held leg has a quantity too
  m_group :
  assume property (@(posedge clk)
      !group || (kind_i == KIND_NEW && (leg_qty_i != '0 || lane_fail_i)));

  // Bound the traffic of one run, which keeps the search within the stated depth
  logic [ $clog2(MaxOrders+1)-1:0] orders_q;
  logic [$clog2(MaxReports+1)-1:0] reports_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      orders_q  <= '0;
      reports_q <= '0;
    end else begin
      if (iss_valid_i) orders_q <= orders_q + 1'b1;
      if (rpt_valid_i) reports_q <= reports_q + 1'b1;
    end
  end

  m_count :
  assume property (@(posedge clk)
      (!iss_valid_i || 32'(orders_q) < MaxOrders) &&
      (!rpt_valid_i || 32'(reports_q) < MaxReports));

  // Order pipeline as the decision unit runs it

  // The share terms are presented in I + 2, the lane result in I + 4 and the commit made
  // in I + 9, accepted only when the lane, the throttles, the table, the exposure and the
  // share check all pass.
  typedef struct packed {
    logic                    lane_fail;
    ord_kind_e               kind;
    logic                    sell;
    logic [TermBits-1:0]     qty;
    logic [TermBits-1:0]     unit;
    logic [TermBits-1:0]     tick;
    logic [SecurityBits-1:0] security;
    logic                    check;
    logic [TermBits-1:0]     limit;
    logic                    group;
    logic                    leg_sell;
    logic [TermBits-1:0]     leg_qty;
    logic [TermBits-1:0]     leg_unit;
    logic [TermBits-1:0]     leg_tick;
    logic [SecurityBits-1:0] leg_security;
    logic                    leg_check;
    logic [TermBits-1:0]     leg_limit;
  } stage_t;

  logic [Stages:1] stage_valid_q;
  stage_t stage_q[1:Stages];
  stage_t issue_stage;
  stage_t pos_stage;
  stage_t look_stage;
  stage_t commit_stage;

  assign issue_stage.lane_fail = lane_fail_i;
  assign issue_stage.kind = kind_i;
  assign issue_stage.sell = sell_i;
  assign issue_stage.qty = qty_i;
  assign issue_stage.unit = unit_i;
  assign issue_stage.tick = tick_i;
  assign issue_stage.security = security_i;
  assign issue_stage.check = check_i;
  assign issue_stage.limit = limit_i;
  assign issue_stage.group = group;
  assign issue_stage.leg_sell = leg_sell_i;
  assign issue_stage.leg_qty = leg_qty_i;
  assign issue_stage.leg_unit = leg_unit_i;
  assign issue_stage.leg_tick = leg_tick_i;
  assign issue_stage.leg_security = leg_security_i;
  assign issue_stage.leg_check = leg_check_i;
  assign issue_stage.leg_limit = leg_limit_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stage_valid_q <= '0;
    else stage_valid_q <= {stage_valid_q[Stages-1:1], iss_valid_i};
  end

  always_ff @(posedge clk) begin
    stage_q[1] <= issue_stage;
    for (int stage = 2; stage <= Stages; stage++) begin
      stage_q[stage] <= stage_q[stage-1];
    end
  end

  // A new order or replace is leg 0 of its unit, with the total equal to its quantity. The
  // held leg of a group is leg 0 and its last leg is leg 1, and the total of each is the
  // group's quantity on that leg's security and side.
  assign pos_stage = stage_q[PosIssueOffset];
  assign iss_pos_valid = stage_valid_q[PosIssueOffset];

  always_comb begin
    logic same;
    iss_pos = '0;
    same = pos_stage.leg_security == pos_stage.security && pos_stage.leg_sell == pos_stage.sell;
    if (pos_stage.group) begin
      iss_pos.valid[1:0] = 2'b11;
      iss_pos.legs[0].check = Checked && pos_stage.leg_check;
      iss_pos.legs[0].security = SecWidth'(pos_stage.leg_security);
      iss_pos.legs[0].sell = pos_stage.leg_sell;
      iss_pos.legs[0].qty = QtyWidth'(pos_stage.leg_qty);
      iss_pos.legs[0].total = ShareSumWidth'(pos_stage.leg_qty) +
          (same ? ShareSumWidth'(pos_stage.qty) : '0);
      iss_pos.legs[0].limit = ShareLimitWidth'(pos_stage.leg_limit);
      iss_pos.legs[1].check = Checked && pos_stage.check;
      iss_pos.legs[1].security = SecWidth'(pos_stage.security);
      iss_pos.legs[1].sell = pos_stage.sell;
      iss_pos.legs[1].qty = QtyWidth'(pos_stage.qty);
      iss_pos.legs[1].total = ShareSumWidth'(pos_stage.qty) +
          (same ? ShareSumWidth'(pos_stage.leg_qty) : '0);
      iss_pos.legs[1].limit = ShareLimitWidth'(pos_stage.limit);
    end else if (pos_stage.kind == KIND_NEW || pos_stage.kind == KIND_REPLACE) begin
      iss_pos.valid[0] = 1'b1;
      iss_pos.legs[0].check = Checked && pos_stage.check;
      iss_pos.legs[0].security = SecWidth'(pos_stage.security);
      iss_pos.legs[0].sell = pos_stage.sell;
      iss_pos.legs[0].qty = QtyWidth'(pos_stage.qty);
      iss_pos.legs[0].total = ShareSumWidth'(pos_stage.qty);
      iss_pos.legs[0].limit = ShareLimitWidth'(pos_stage.limit);
    end
  end

  assign look_stage = stage_q[LaneResultOffset];
  assign iss_lane_valid = stage_valid_q[LaneResultOffset];

  always_comb begin
    iss_lane = '0;
    iss_lane.reason = look_stage.lane_fail ? RSN_PRICE_BAND : RSN_NONE;
    iss_lane.notional = AmountWidth'(look_stage.qty * look_stage.unit);
    iss_lane.unit_notional = UnitWidth'(look_stage.unit);
    iss_lane.tick = TickWidth'(look_stage.tick);
  end

  // Held leg 0 from the lane's bank, registered into the commit cycle of its group
  assign commit_stage = stage_q[CommitOffset];
  assign commit_valid = stage_valid_q[CommitOffset];

  always_comb begin
    bank_rsp = '0;
    if (commit_valid && commit_stage.group) begin
      bank_rsp.legs[0].sell = commit_stage.leg_sell;
      bank_rsp.legs[0].tick = TickWidth'(commit_stage.leg_tick);
      bank_rsp.legs[0].unit_notional = UnitWidth'(commit_stage.leg_unit);
      bank_rsp.legs[0].qty = QtyWidth'(commit_stage.leg_qty);
    end
  end

  assign commit_accept = commit_valid && !commit_stage.lane_fail && !thr_fail_i &&
      !expo_fail_i && oid_reason == RSN_NONE && pos_reason == RSN_NONE &&
      leg_reason == RSN_NONE;

  // Reports as the lane receivers pass them on: a known type other than an outside fill,
  // a request type for a rejected report, and a nonzero price and quantity only on fills
  always_comb begin
    rpt = '0;
    rpt.rtype = rpt_type_i;
    rpt.id = IdWidth'(rpt_id_i);
    if (rpt_type_i == RPT_REJECTED) rpt.rej_kind = rpt_request_i;
    if (rpt_type_i == RPT_PARTIAL || rpt_type_i == RPT_FILL) begin
      rpt.price = PriceWidth'(rpt_price_i);
      rpt.qty   = QtyWidth'(rpt_qty_i);
    end
  end

  m_report :
  assume property (@(posedge clk)
      !rpt_valid_i || (rpt_type_i >= RPT_ACK && rpt_type_i <= RPT_REJECTED &&
      (rpt_type_i != RPT_REJECTED || rpt_request_i != KIND_NONE) &&
      (!(rpt_type_i == RPT_PARTIAL || rpt_type_i == RPT_FILL) ||
      (rpt_price_i != '0 && rpt_qty_i != '0))));

  // Quiescence: every accepted order and applied report has reached the share tables
  logic [OrderSettle-1:0] iss_hist_q;
  logic [ShareSettle-1:0] rpt_hist_q;
  logic quiet;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_hist_q <= '0;
      rpt_hist_q <= '0;
    end else begin
      iss_hist_q <= {iss_hist_q[OrderSettle-2:0], iss_valid_i};
      rpt_hist_q <= {rpt_hist_q[ShareSettle-2:0], rpt_valid_i};
    end
  end

  assign quiet = init_done && iss_hist_q == '0 && rpt_hist_q == '0;

  // Share reservation of a single order: Ql, or the larger of Ql and Qp while a replace
  // is pending
  function automatic logic [QtyWidth-1:0] shares_of(input terms_t live, input logic pending,
                                                    input terms_t pend);
    return (pending && pend.qty > live.qty) ? pend.qty : live.qty;
  endfunction

  // Sum of the share reservations of the open entries per security and side. Quantities
  // are at most three at this size, which a_share_narrow checks, so the sums are formed
  // on the low bits only.
  typedef logic [SumBits-1:0] sum_t;

  // Reservation of each leg record: every leg below the count that is not done reserves
  // its remaining quantity once a report of its own group has written the record, and its
  // quantity before
  sum_t [Records-1:0][Securities-1:0][1:0] record_shares;
  logic [Records-1:0] record_narrow;

  always_comb begin
    record_shares = '0;
    for (int record = 0; record < Records; record++) begin
      logic claimed;
      claimed = leg_report[record].generation == leg_order[record].generation;
      record_narrow[record] = 32'(leg_order[record].count) <= LegMin;
      for (int leg = 0; leg < LegMax; leg++) begin
        logic [QtyWidth-1:0] qty;
        qty = claimed ? leg_report[record].legs[leg].remaining : leg_order[record].legs[leg].qty;
        if (32'(leg) < 32'(leg_order[record].count) &&
            !(claimed && leg_report[record].legs[leg].done)) begin
          record_narrow[record] &= qty < (1 << TermBits) &&
              32'(leg_order[record].securities[leg]) < Securities;
          record_shares[record][leg_order[record].securities[leg][SecurityBits-1:0]]
              [leg_order[record].legs[leg].sell] += sum_t'(qty[TermBits-1:0]);
        end
      end
    end
  end

  logic [Slots-1:0] slot_open;
  logic [Slots-1:0] slot_narrow;
  sum_t [Securities-1:0][1:0] open_shares;

  always_comb begin
    open_shares = '0;
    for (int set = 0; set < Sets; set++) begin
      for (int slot = 0; slot < OidSlots; slot++) begin
        oid_entry_t entry;
        leg_ref_t record;
        logic [QtyWidth-1:0] shares;
        int unsigned index;
        index = set * OidSlots + slot;
        entry = oid_entry(order[set][slot], request[set][slot], report[set][slot]);
        record = oid_group_ref(order[set][slot]);
        shares = shares_of(entry.live, entry.replace_pending, entry.pend);
        slot_open[index] = !(report[set][slot].generation == order[set][slot].generation &&
            report[set][slot].closed);
        if (Groups && oid_is_group(order[set][slot])) begin
          slot_narrow[index] = 32'(record.index) < Records &&
              leg_order[record.index[RecordBits-1:0]].generation == record.generation &&
              record_narrow[record.index[RecordBits-1:0]];
          for (int security = 0; security < Securities; security++) begin
            for (int side = 0; side < 2; side++) begin
              if (slot_open[index]) begin
                open_shares[security][side] +=
                    record_shares[record.index[RecordBits-1:0]][security][side];
              end
            end
          end
        end else begin
          slot_narrow[index] = shares < (1 << TermBits) &&
              32'(request[set][slot].security) < Securities;
          if (slot_open[index]) begin
            open_shares[request[set][slot].security[SecurityBits-1:0]][order[set][slot].sell] +=
                sum_t'(shares[TermBits-1:0]);
          end
        end
      end
    end
  end

  // Releases from the report result to the released share write, as the share reservation
  // before the report less the one after it. A group releases each leg's change on that
  // leg's security and side.
  localparam int unsigned FlightLegs = Groups ? LegMin : 1;

  typedef struct packed {
    logic [SecurityBits-1:0] security;
    logic                    sell;
    logic [QtyWidth-1:0]     shares;
  } release_leg_t;

  typedef release_leg_t [FlightLegs-1:0] release_t;

  release_t release_now;
  logic [ShareFlight:2] release_valid_q;
  release_t release_data_q[2:ShareFlight];
  logic release_group;

  assign release_group = Groups && grp_res.group;

  always_comb begin
    release_now = '0;
    if (release_group) begin
      for (int leg = 0; leg < FlightLegs; leg++) begin
        release_now[leg].security = grp_res.legs[leg].security[SecurityBits-1:0];
        release_now[leg].sell = grp_res.legs[leg].sell;
        release_now[leg].shares = grp_res.legs[leg].released_qty;
      end
    end else begin
      release_now[0].security = rpt_res.security[SecurityBits-1:0];
      release_now[0].sell = rpt_res.sell;
      release_now[0].shares = shares_of(rpt_res.live_before, rpt_res.pending_before,
                                        rpt_res.pend_before) -
          shares_of(rpt_res.live_after, rpt_res.pending_after, rpt_res.pend_after);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) release_valid_q <= '0;
    else release_valid_q <= {release_valid_q[ShareFlight-1:2], rpt_applied};
  end

  always_ff @(posedge clk) begin
    release_data_q[2] <= release_now;
    for (int stage = 3; stage <= ShareFlight; stage++) begin
      release_data_q[stage] <= release_data_q[stage-1];
    end
  end

  // Reserved less released over the leg tables, and the releases in flight
  logic [Securities-1:0][1:0][ShareWidth-1:0] table_open;
  logic [Securities-1:0][1:0][ShareWidth-1:0] flight;

  always_comb begin
    for (int security = 0; security < Securities; security++) begin
      for (int side = 0; side < 2; side++) begin
        table_open[security][side] = '0;
        for (int table_j = 0; table_j < LegMax; table_j++) begin
          table_open[security][side] += share_reserved[table_j][side][security] -
              share_released[table_j][security][side];
        end
        flight[security][side] = '0;
        for (int leg = 0; leg < FlightLegs; leg++) begin
          if (rpt_applied && 32'(release_now[leg].security) == security &&
              32'(release_now[leg].sell) == side) begin
            flight[security][side] += ShareWidth'(release_now[leg].shares);
          end
          for (int stage = 2; stage <= ShareFlight; stage++) begin
            if (release_valid_q[stage] && 32'(release_data_q[stage][leg].security) == security &&
                32'(release_data_q[stage][leg].sell) == side) begin
              flight[security][side] += ShareWidth'(release_data_q[stage][leg].shares);
            end
          end
        end
      end
    end
  end

  // Properties

  for (genvar security = 0; security < Securities; security++) begin : g_security
    for (genvar side = 0; side < 2; side++) begin : g_side
      // Reserved less released equals the sum of the share reservations of the open
      // orders of the security and side, when quiescent and less the releases in flight
      a_share_open :
      assert property (@(posedge clk) disable iff (!rst_n)
          !quiet || table_open[security][side] == ShareWidth'(open_shares[security][side]));

      a_share_flight :
      assert property (@(posedge clk) disable iff (!rst_n)
          !init_done || table_open[security][side] - flight[security][side] ==
          ShareWidth'(open_shares[security][side]));
    end
  end

  // Open entries keep the quantities and securities they were given
  a_share_narrow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done || (slot_narrow | ~slot_open) == '1);

  // Reachability: an accepted order reserving shares, a share reject, a fill and a cancel
  // each releasing shares, and a quiescent cycle after the release has reached the tables
  logic [RptResultOffset:1] cancelled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancelled_q <= '0;
    end else begin
      cancelled_q <= {cancelled_q[RptResultOffset-1:1], rpt_valid_i && rpt_type_i == RPT_CANCELLED};
    end
  end

  logic releases;
  logic share_fill;
  logic share_cancel;
  logic fill_seen_q;

  always_comb begin
    releases = 1'b0;
    for (int leg = 0; leg < FlightLegs; leg++) releases |= release_now[leg].shares != '0;
    releases &= rpt_applied;
  end

  assign share_fill = releases && rpt_res.is_fill;
  assign share_cancel = releases && cancelled_q[RptResultOffset];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fill_seen_q <= 1'b0;
    else if (share_fill) fill_seen_q <= 1'b1;
  end

  c_share_reserve :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_accept && commit_stage.kind == KIND_NEW);

  c_share_reject :
  cover property (@(posedge clk) disable iff (!rst_n) commit_valid && pos_reason != RSN_NONE);

  c_share_fill :
  cover property (@(posedge clk) disable iff (!rst_n) share_fill);

  c_share_cancel :
  cover property (@(posedge clk) disable iff (!rst_n) share_cancel);

  c_quiet_after_fill :
  cover property (@(posedge clk) disable iff (!rst_n) quiet && fill_seen_q);

`ifdef MRG_FV_EXPO_GROUPS
  // A group accepted with its legs on two securities, and a fill of one of its legs
  // releasing shares
  c_group_reserve :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_accept && commit_stage.group && commit_stage.leg_security != commit_stage.security);

  c_group_fill :
  cover property (@(posedge clk) disable iff (!rst_n) share_fill && release_group);
`endif

endmodule
