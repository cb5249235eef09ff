// Exposure invariant proof

module mrg_fv_expo
  import mrg_pkg::*;
  import mrg_oid_pkg::*;
  import mrg_fv_pkg::*;
  import mrg_fv_oid_pkg::*;
#(
    localparam mrg_cfg_t CFG = FvExpoCfg,
    localparam int unsigned Accounts = CFG.accounts,
    localparam int unsigned Sets = CFG.oid_sets,
    localparam int unsigned Records = FvExpoLegRecords,
    localparam int unsigned AccountBits = $clog2(Accounts),
    localparam int unsigned IdBits = 1,
    localparam int unsigned TermBits = 2,
    localparam int unsigned LimitBits = 10,
    localparam int unsigned MaxOrders = 4,
`ifdef MRG_FV_EXPO_LIFECYCLE
    localparam int unsigned MaxReports = 4
`else
    localparam int unsigned MaxReports = 3
`endif
) (
    input logic clk,
    input logic rst_n,

    // Order issue, one per cycle, and its lane result
    input logic                        iss_valid_i,
    input ord_kind_e                   kind_i,
    input logic                        sell_i,
    input logic      [AccountBits-1:0] account_i,
    input logic                        instrument_i,
    input logic      [     IdBits-1:0] id_i,
    input logic      [   TermBits-1:0] qty_i,
    input logic      [   TermBits-1:0] unit_i,
    input logic      [   TermBits-1:0] tick_i,
    input logic                        lane_fail_i,

    // The issue is a two-leg group, and the terms of its held leg 0. The issue's own
    // side, quantity, unit notional and tick size are those of its last leg.
    input logic                group_i,
    input logic                leg_sell_i,
    input logic [TermBits-1:0] leg_qty_i,
    input logic [TermBits-1:0] leg_unit_i,
    input logic [TermBits-1:0] leg_tick_i,

    // Throttle outcome in the commit cycle
    input logic thr_fail_i,

    // Account limits
    input logic                   acct_wr_valid_i,
    input logic [AccountBits-1:0] acct_wr_account_i,
    input logic [  LimitBits-1:0] acct_wr_max_open_buy_i,
    input logic [  LimitBits-1:0] acct_wr_max_open_sell_i,
    input logic [  LimitBits-1:0] acct_wr_max_long_i,
    input logic [  LimitBits-1:0] acct_wr_max_short_i,

    // Merged reports, one per cycle
    input logic                     rpt_valid_i,
    input rpt_type_e                rpt_type_i,
    input ord_kind_e                rpt_request_i,
    input logic      [TermBits-1:0] rpt_price_i,
    input logic      [TermBits-1:0] rpt_qty_i,
    input logic      [  IdBits-1:0] rpt_id_i,
    input logic      [         1:0] rpt_leg_i,

    // The issue is the second order of the lifecycle task
    input logic second_i
);

  // Groups are sent only by the group tasks
`ifdef MRG_FV_EXPO_GROUPS
  localparam bit Groups = 1'b1;
`else
  localparam bit Groups = 1'b0;
`endif

  // Cycles from issue to the commit write, and from merge to the released total write
  localparam int unsigned OrderSettle = CommitOffset + 1;
  localparam int unsigned ReportSettle = RptVisible + 1;
  localparam int unsigned Stages = CommitOffset;
  localparam int unsigned Slots = Sets * OidSlots;
  localparam int unsigned ProductBits = 2 * TermBits;
  localparam int unsigned SumBits = ProductBits + $clog2((Groups ? LegMax : 1) * Slots + 1);

  // Cycles from a report's table write to its released total write, the result first
  localparam int unsigned ReleaseStages = RptVisible - RptCommitOffset;

  // Start in reset, then run without another
  logic init_q = 1'b0;

  always_ff @(posedge clk) init_q <= 1'b1;

  always_comb begin
    assume (rst_n == init_q);
  end

  // Design
  logic oid_init_done;
  logic expo_init_done;
  logic leg_init_done;
  logic init_done;
  acct_wr_t acct_wr;
  ord_iss_t iss;
  grp_iss_t grp_iss;
  logic iss_lane_valid;
  lane_res_t iss_lane;
  grp_lane_t iss_grp_lane;
  logic [ReasonWidth-1:0] oid_reason;
  logic [ReasonWidth-1:0] expo_reason;
  logic [ReasonWidth-1:0] leg_reason;
  logic commit_valid;
  logic commit_accept;
  leg_bank_rsp_t bank_rsp;
  rpt_iss_t rpt;
  logic rpt_applied;
  logic [Accounts-1:0][TotalWidth-1:0] reserved_buy;
  logic [Accounts-1:0][TotalWidth-1:0] reserved_sell;
  logic [Accounts-1:0][3*TotalWidth-1:0] released;
  logic [Accounts-1:0][3*TotalWidth-1:0] released_own;
  oid_order_t [Sets-1:0][OidSlots-1:0] order;
  oid_request_t [Sets-1:0][OidSlots-1:0] request;
  oid_report_t [Sets-1:0][OidSlots-1:0] report;
  leg_order_t [Records-1:0] leg_order;
  leg_report_t [Records-1:0] leg_report;
  logic oid_init_set;
  logic expo_init_busy;
  logic expo_init_account;
  logic rpt_res_valid;
  oid_rpt_res_t rpt_res;
  grp_rpt_res_t grp_res;
  logic [ReleaseStages-2:0] release_valid;
  logic [1:0] reserve_side;
  logic reserve_account;
  logic [1:0][TotalWidth-1:0] reserve_data;
  logic [1:0][AmountWidth-1:0] reserve_amount;
  fv_oid_state_t oid_state;
  logic group;

  assign init_done = oid_init_done && expo_init_done && leg_init_done;
  assign group = Groups && group_i;

  always_comb begin
    acct_wr = '0;
    acct_wr.account = AcctWidth'(acct_wr_account_i);
    acct_wr.limits.max_open_buy = AmountWidth'(acct_wr_max_open_buy_i);
    acct_wr.limits.max_open_sell = AmountWidth'(acct_wr_max_open_sell_i);
    acct_wr.limits.max_long = AmountWidth'(acct_wr_max_long_i);
    acct_wr.limits.max_short = AmountWidth'(acct_wr_max_short_i);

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
      .clk             (clk),
      .rst_n           (rst_n),
      .oid_init_done_o (oid_init_done),
      .expo_init_done_o(expo_init_done),
      .leg_init_done_o (leg_init_done),
      .acct_wr_valid_i (acct_wr_valid_i),
      .acct_wr_i       (acct_wr),
      .iss_valid_i     (iss_valid_i),
      .iss_i           (iss),
      .grp_iss_i       (grp_iss),
      .iss_lane_valid_i(iss_lane_valid),
      .iss_lane_i      (iss_lane),
      .grp_lane_i      (iss_grp_lane),
      .oid_reason_o    (oid_reason),
      .expo_reason_o   (expo_reason),
      .leg_reason_o    (leg_reason),
      .commit_valid_i  (commit_valid),
      .commit_accept_i (commit_accept),
      .bank_rsp_i      (bank_rsp),
      .rpt_valid_i     (rpt_valid_i),
      .rpt_i           (rpt),
      .rpt_leg_i       (RptLegWidth'(rpt_leg_i)),
      .rpt_applied_o   (rpt_applied),
      .reserved_buy_o  (reserved_buy),
      .reserved_sell_o (reserved_sell),
      .released_o      (released),
      .released_own_o  (released_own),
      .order_o         (order),
      .request_o       (request),
      .report_o        (report),
      .leg_order_o     (leg_order),
      .leg_report_o    (leg_report),
      .oid_init_set_o  (oid_init_set),
      .expo_init_busy_o(expo_init_busy),
      .expo_init_account_o(expo_init_account),
      .rpt_res_valid_o (rpt_res_valid),
      .rpt_res_o       (rpt_res),
      .grp_res_o       (grp_res),
      .release_valid_o (release_valid),
      .reserve_side_o  (reserve_side),
      .reserve_account_o(reserve_account),
      .reserve_data_o  (reserve_data),
      .reserve_amount_o(reserve_amount),
      .oid_state_o     (oid_state),
      .iss_pos_valid_i (1'b0),
      .iss_pos_i       ('0),
      .pos_init_done_o (),
      .pos_reason_o    (),
      .share_reserved_o(),
      .share_released_o()
  );

  // Traffic waits for the table clear. A message with a receive reason has no kind.
  m_traffic :
  assume property (@(posedge clk) init_done || (!iss_valid_i && !acct_wr_valid_i && !rpt_valid_i));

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

  m_kind :
  assume property (@(posedge clk) kind_i != KIND_NONE || lane_fail_i);

  // A group issues as a new order. The lane rejects a new order, replace or leg of zero
  // quantity, which keeps a single order apart from a group entry in the table.
  m_group :
  assume property (@(posedge clk)
      !group || (kind_i == KIND_NEW && (leg_qty_i != '0 || lane_fail_i)));

  m_quantity :
  assume property (@(posedge clk)
      !Groups || kind_i == KIND_CANCEL || kind_i == KIND_NONE || qty_i != '0 || lane_fail_i);

  // Order pipeline as the decision unit runs it

  // The lane result is presented in I + 4 and the commit made in I + 9, accepted only when
  // the lane, the throttles, the table and the exposure all pass.
  typedef struct packed {
    logic                lane_fail;
    logic [TermBits-1:0] qty;
    logic [TermBits-1:0] unit;
    logic [TermBits-1:0] tick;
    logic                group;
    logic                leg_sell;
    logic [TermBits-1:0] leg_qty;
    logic [TermBits-1:0] leg_unit;
    logic [TermBits-1:0] leg_tick;
    ord_kind_e           kind;
    logic [IdBits-1:0]   id;
  } stage_t;

  logic [Stages:1] stage_valid_q;
  stage_t stage_q[1:Stages];
  stage_t issue_stage;
  stage_t look_stage;

  assign issue_stage.lane_fail = lane_fail_i;
  assign issue_stage.qty = qty_i;
  assign issue_stage.unit = unit_i;
  assign issue_stage.tick = tick_i;
  assign issue_stage.group = group;
  assign issue_stage.leg_sell = leg_sell_i;
  assign issue_stage.leg_qty = leg_qty_i;
  assign issue_stage.leg_unit = leg_unit_i;
  assign issue_stage.leg_tick = leg_tick_i;
  assign issue_stage.kind = kind_i;
  assign issue_stage.id = id_i;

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

  assign look_stage = stage_q[LaneResultOffset];
  assign iss_lane_valid = stage_valid_q[LaneResultOffset];

  always_comb begin
    iss_lane = '0;
    iss_lane.reason = look_stage.lane_fail ? RSN_PRICE_BAND : RSN_NONE;
    iss_lane.notional = AmountWidth'(look_stage.qty * look_stage.unit);
    iss_lane.unit_notional = UnitWidth'(look_stage.unit);
    iss_lane.tick = TickWidth'(look_stage.tick);
  end

  // Sides and totals of the held leg, beside the lane result of the last leg
  always_comb begin
    iss_grp_lane = '0;
    if (look_stage.group) begin
      iss_grp_lane.buy_legs = !look_stage.leg_sell;
      iss_grp_lane.sell_legs = look_stage.leg_sell;
      if (look_stage.leg_sell) begin
        iss_grp_lane.sell_held = GroupTotalWidth'(look_stage.leg_qty * look_stage.leg_unit);
      end else begin
        iss_grp_lane.buy_held = GroupTotalWidth'(look_stage.leg_qty * look_stage.leg_unit);
      end
    end
  end

  // Held leg 0 from the lane's bank, registered into the commit cycle of its group
  stage_t commit_stage;

  assign commit_stage = stage_q[CommitOffset];

  always_comb begin
    bank_rsp = '0;
    if (stage_valid_q[CommitOffset] && commit_stage.group) begin
      bank_rsp.legs[0].sell = commit_stage.leg_sell;
      bank_rsp.legs[0].tick = TickWidth'(commit_stage.leg_tick);
      bank_rsp.legs[0].unit_notional = UnitWidth'(commit_stage.leg_unit);
      bank_rsp.legs[0].qty = QtyWidth'(commit_stage.leg_qty);
    end
  end

  assign commit_valid = stage_valid_q[CommitOffset];
  assign commit_accept = commit_valid && !commit_stage.lane_fail && !thr_fail_i &&
      oid_reason == RSN_NONE && expo_reason == RSN_NONE && leg_reason == RSN_NONE;

  // Reports as the lane receivers pass them on: a known type, a request type for a
  // rejected report, and a nonzero price and quantity only on fills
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

  // Quiescence: every accepted order and applied report has reached both the table and
  // the totals
  logic [OrderSettle-1:0] iss_hist_q;
  logic [ReportSettle-1:0] rpt_hist_q;
  logic quiet;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_hist_q <= '0;
      rpt_hist_q <= '0;
    end else begin
      iss_hist_q <= {iss_hist_q[OrderSettle-2:0], iss_valid_i};
      rpt_hist_q <= {rpt_hist_q[ReportSettle-2:0], rpt_valid_i};
    end
  end

  assign quiet = init_done && iss_hist_q == '0 && rpt_hist_q == '0;

  // Sum of R over the open entries of each account and side

  // Terms are at most three at this size, which a_narrow checks, so the products and sums
  // are formed on the low bits only.
  typedef logic [ProductBits-1:0] product_t;
  typedef logic [SumBits-1:0] sum_t;

  function automatic logic [TermBits-1:0] larger(input logic [TermBits-1:0] a,
                                                 input logic [TermBits-1:0] b);
    return (a > b) ? a : b;
  endfunction

  // Rb and Rs of each leg record, over the legs not done, with the fill state of the
  // record's report half once a report of its own group has written it
  sum_t [Records-1:0][1:0] record_reserve;
  logic [Records-1:0] record_narrow;

  always_comb begin
    for (int record = 0; record < Records; record++) begin
      logic claimed;
      claimed = leg_report[record].generation == leg_order[record].generation;
      record_reserve[record] = '0;
      record_narrow[record] = 32'(leg_order[record].count) <= LegMin;
      for (int leg = 0; leg < LegMax; leg++) begin
        leg_terms_t terms;
        leg_fill_t fill;
        logic [QtyWidth-1:0] qty;
        terms = leg_order[record].legs[leg];
        fill = leg_report[record].legs[leg];
        qty = claimed ? fill.remaining : terms.qty;
        if (32'(leg) < 32'(leg_order[record].count) && !(claimed && fill.done)) begin
          record_narrow[record] &= qty < (1 << TermBits) &&
              32'(terms.unit_notional) < (1 << TermBits);
          record_reserve[record][terms.sell] += sum_t'(product_t'(qty[TermBits-1:0]) *
              product_t'(terms.unit_notional[TermBits-1:0]));
        end
      end
    end
  end

  logic [Slots-1:0] slot_open;
  logic [Slots-1:0] slot_narrow;
  logic [AccountBits-1:0] slot_account[Slots];
  sum_t [1:0] slot_reserve[Slots];
  sum_t [Accounts-1:0] open_buy;
  sum_t [Accounts-1:0] open_sell;

  always_comb begin
    for (int set = 0; set < Sets; set++) begin
      for (int slot = 0; slot < OidSlots; slot++) begin
        oid_entry_t entry;
        leg_ref_t record;
        logic [TermBits-1:0] live_qty;
        logic [TermBits-1:0] live_unit;
        logic [TermBits-1:0] pend_qty;
        logic [TermBits-1:0] pend_unit;
        product_t reserve;
        int unsigned index;

        index = set * OidSlots + slot;
        entry = oid_entry(order[set][slot], request[set][slot], report[set][slot]);
        record = oid_group_ref(order[set][slot]);
        slot_open[index] = !(report[set][slot].generation == order[set][slot].generation &&
            report[set][slot].closed);
        slot_account[index] = order[set][slot].account[AccountBits-1:0];

        live_qty = entry.live.qty[TermBits-1:0];
        live_unit = entry.live.unit_notional[TermBits-1:0];
        pend_qty = entry.pend.qty[TermBits-1:0];
        pend_unit = entry.pend.unit_notional[TermBits-1:0];
        if (entry.replace_pending) begin
          reserve = product_t'(larger(live_qty, pend_qty)) *
              product_t'(larger(live_unit, pend_unit));
        end else begin
          reserve = product_t'(live_qty) * product_t'(live_unit);
        end

        // A group entry reserves Rb and Rs from its own leg record
        slot_reserve[index] = '0;
        if (Groups && oid_is_group(order[set][slot])) begin
          slot_narrow[index] = 32'(order[set][slot].account) < Accounts &&
              32'(record.index) < Records &&
              leg_order[record.index[$clog2(Records)-1:0]].generation == record.generation &&
              record_narrow[record.index[$clog2(Records)-1:0]];
          slot_reserve[index] = record_reserve[record.index[$clog2(Records)-1:0]];
        end else begin
          slot_narrow[index] = 32'(order[set][slot].account) < Accounts &&
              entry.live.qty < (1 << TermBits) &&
              32'(entry.live.unit_notional) < (1 << TermBits) &&
              (!entry.replace_pending || (entry.pend.qty < (1 << TermBits) &&
              32'(entry.pend.unit_notional) < (1 << TermBits)));
          slot_reserve[index][order[set][slot].sell] = sum_t'(reserve);
        end
      end
    end

    for (int account = 0; account < Accounts; account++) begin
      open_buy[account]  = '0;
      open_sell[account] = '0;
      for (int index = 0; index < Slots; index++) begin
        if (slot_open[index] && 32'(slot_account[index]) == account) begin
          open_buy[account] += slot_reserve[index][0];
          open_sell[account] += slot_reserve[index][1];
        end
      end
    end
  end

  // Properties

  for (genvar account = 0; account < Accounts; account++) begin : g_account
    logic [TotalWidth-1:0] released_buy;
    logic [TotalWidth-1:0] released_sell;

    assign released_buy  = released[account][3*TotalWidth-1-:TotalWidth];
    assign released_sell = released[account][2*TotalWidth-1-:TotalWidth];

    // Reserved less released equals the sum of R over the account's open orders
    a_open_buy :
    assert property (@(posedge clk) disable iff (!rst_n)
        !quiet || reserved_buy[account] - released_buy == TotalWidth'(open_buy[account]));

    a_open_sell :
    assert property (@(posedge clk) disable iff (!rst_n)
        !quiet || reserved_sell[account] - released_sell == TotalWidth'(open_sell[account]));

    // Both copies of the released totals agree
    a_copies :
    assert property (@(posedge clk) disable iff (!rst_n)
        !init_done || released[account] == released_own[account]);
  end

  // Open entries keep the terms they were given
  a_narrow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done || (slot_narrow | ~slot_open) == '1);

`ifdef MRG_FV_EXPO_INVARIANTS
  // Invariants for the induction. Only the invariants and prove tasks read them, which
  // keeps the deep bounded run short.

  // R of a set of terms, on the low bits that a_narrow and a_release_narrow keep
  function automatic product_t reserve_of(input terms_t live, input logic pending,
                                          input terms_t pend);
    logic [TermBits-1:0] qty;
    logic [TermBits-1:0] unit;
    qty  = live.qty[TermBits-1:0];
    unit = live.unit_notional[TermBits-1:0];
    if (pending) begin
      qty  = larger(qty, pend.qty[TermBits-1:0]);
      unit = larger(unit, pend.unit_notional[TermBits-1:0]);
    end
    return product_t'(qty) * product_t'(unit);
  endfunction

  function automatic logic terms_narrow(input terms_t terms);
    return terms.qty < (1 << TermBits) && 32'(terms.unit_notional) < (1 << TermBits);
  endfunction

  // Releases between the report's table write and its released total write, buy side
  // first
  typedef struct packed {
    logic                       valid;
    logic [AccountBits-1:0]     account;
    logic [1:0][TotalWidth-1:0] amount;
  } release_t;

  release_t release_now;
  release_t release_q[2:ReleaseStages];
  logic [ReleaseStages:2] release_valid_q;
  release_t release_data_q[2:ReleaseStages];

  // A group releases the change of every leg on that leg's side
  logic release_group;

  assign release_group = Groups && grp_res.group;

  always_comb begin
    release_now.valid = rpt_res_valid && rpt_res.outcome == RPT_OUT_APPLIED;
    release_now.account = rpt_res.account[AccountBits-1:0];
    release_now.amount = '0;
    if (release_group) begin
      for (int leg = 0; leg < LegMax; leg++) begin
        release_now.amount[grp_res.legs[leg].sell] += TotalWidth'(
            product_t'(grp_res.legs[leg].released_qty[TermBits-1:0]) *
            product_t'(grp_res.legs[leg].unit_notional[TermBits-1:0]));
      end
    end else begin
      release_now.amount[rpt_res.sell] = TotalWidth'(reserve_of(
          rpt_res.live_before, rpt_res.pending_before, rpt_res.pend_before)) -
          TotalWidth'(reserve_of(rpt_res.live_after, rpt_res.pending_after, rpt_res.pend_after));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) release_valid_q <= '0;
    else release_valid_q <= {release_valid_q[ReleaseStages-1:2], release_now.valid};
  end

  always_ff @(posedge clk) begin
    release_data_q[2] <= release_now;
    for (int stage = 3; stage <= ReleaseStages; stage++) begin
      release_data_q[stage] <= release_data_q[stage-1];
    end
  end

  always_comb begin
    for (int stage = 2; stage <= ReleaseStages; stage++) begin
      release_q[stage] = release_data_q[stage];
      release_q[stage].valid = release_valid_q[stage];
    end
  end

  // Releases in flight per account and side
  logic [Accounts-1:0][1:0][TotalWidth-1:0] flight;

  always_comb begin
    for (int account = 0; account < Accounts; account++) begin
      for (int side = 0; side < 2; side++) begin
        flight[account][side] = '0;
        if (release_now.valid && 32'(release_now.account) == account) begin
          flight[account][side] += release_now.amount[side];
        end
        for (int stage = 2; stage <= ReleaseStages; stage++) begin
          if (release_q[stage].valid && 32'(release_q[stage].account) == account) begin
            flight[account][side] += release_q[stage].amount[side];
          end
        end
      end
    end
  end

  for (genvar account = 0; account < Accounts; account++) begin : g_flight
    logic [TotalWidth-1:0] released_buy;
    logic [TotalWidth-1:0] released_sell;

    assign released_buy  = released[account][3*TotalWidth-1-:TotalWidth];
    assign released_sell = released[account][2*TotalWidth-1-:TotalWidth];

    // In every cycle, reserved less released less the releases in flight equals the sum
    a_flight_buy :
    assert property (@(posedge clk) disable iff (!rst_n)
        !init_done ||
        reserved_buy[account] - released_buy - flight[account][0] == TotalWidth'(open_buy[account]));

    a_flight_sell :
    assert property (@(posedge clk) disable iff (!rst_n)
        !init_done ||
        reserved_sell[account] - released_sell - flight[account][1] ==
        TotalWidth'(open_sell[account]));
  end

  // The release stages run in step with the report amounts and the released total write
  a_release_valid :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid == release_valid_q);

  // An accepted order writes each total it changes as stored plus its amount, so the
  // amount that the next orders take by forwarding is the change of the stored total. A
  // group writes both sides.
  a_reserve_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!reserve_side[0] ||
      reserve_data[0] == reserved_buy[reserve_account] + TotalWidth'(reserve_amount[0])) &&
      (!reserve_side[1] ||
      reserve_data[1] == reserved_sell[reserve_account] + TotalWidth'(reserve_amount[1])));

  // An applied report carries terms in range and the account of its entry
  logic release_legs_narrow;

  always_comb begin
    release_legs_narrow = 1'b1;
    for (int leg = 0; leg < LegMax; leg++) begin
      release_legs_narrow &= grp_res.legs[leg].released_qty < (1 << TermBits) &&
          32'(grp_res.legs[leg].unit_notional) < (1 << TermBits);
    end
  end

  a_release_narrow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !release_now.valid || (32'(rpt_res.account) < Accounts && terms_narrow(rpt_res.live_before) &&
      terms_narrow(rpt_res.pend_before) && terms_narrow(rpt_res.live_after) &&
      terms_narrow(rpt_res.pend_after) && (!release_group || release_legs_narrow)));

  // An open entry has an ID the environment uses, sits in a candidate set of it, and is
  // the only open entry with that ID
  logic [Slots-1:0] slot_placed;
  logic [1:0][Slots-1:0] slot_id;

  always_comb begin
    for (int set = 0; set < Sets; set++) begin
      for (int slot = 0; slot < OidSlots; slot++) begin
        int unsigned index;
        logic [IdWidth-1:0] id;
        logic [OidSetWidthMax-1:0] placed_set;
        index = set * OidSlots + slot;
        id = order[set][slot].id;
        placed_set = oid_hash(slot / OidWays, id);
        slot_placed[index] = id < (1 << IdBits) && placed_set[0] == 1'(set);
        for (int value = 0; value < (1 << IdBits); value++) begin
          slot_id[value][index] = slot_open[index] && id == IdWidth'(value);
        end
      end
    end
  end

  a_placed :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done || (slot_placed | ~slot_open) == '1);

  for (genvar value = 0; value < (1 << IdBits); value++) begin : g_id
    a_unique :
    assert property (@(posedge clk) disable iff (!rst_n)
        !init_done || (slot_id[value] & (slot_id[value] - 1'b1)) == '0);
  end

  // Both units clear their tables together, sets and accounts from zero up
  logic set_zero_clear;

  always_comb begin
    set_zero_clear = 1'b1;
    for (int slot = 0; slot < OidSlots; slot++) begin
      set_zero_clear &= order[0][slot] == '0 && request[0][slot] == '0 &&
          report[0][slot] == OidReportCleared;
    end
  end

  a_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      oid_init_done == expo_init_done && (!Groups || oid_init_done == leg_init_done) &&
      expo_init_busy == !expo_init_done &&
      (expo_init_done || (oid_init_set == expo_init_account &&
      (!oid_init_set || (set_zero_clear && reserved_buy[0] == '0 && reserved_sell[0] == '0 &&
      released[0] == '0 && released_own[0] == '0)))));

`endif

`ifdef MRG_FV_EXPO_LEMMA
  // Lookup lemma of the oid job, taken as an assumption
  mrg_fv_oid_lemma #(
      .Sets       (Sets),
      .Accounts   (Accounts),
      .Instruments(CFG.instruments)
  ) u_lemma (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (oid_init_done),
      .order_i       (order),
      .request_i     (request),
      .report_i      (report),
      .state_i       (oid_state)
  );

  // The order stages of this wrapper run in step with the lookup pipeline
  for (genvar stage = 1; stage < Stages; stage++) begin : g_stage
    stage_t held;

    assign held = stage_q[stage];

    a_stage :
    assert property (@(posedge clk) disable iff (!rst_n)
        stage_valid_q[stage] == oid_state.ord.valid[stage] &&
        QtyWidth'(held.qty) == oid_state.ord_data[stage].qty);
  end

  stage_t last_stage;

  assign last_stage = stage_q[Stages-1];

  a_stage_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid_q[Stages] == oid_state.ord_commit_valid &&
      oid_state.unit == UnitWidth'(last_stage.unit) &&
      oid_state.tick == TickWidth'(last_stage.tick));
`endif

`ifdef MRG_FV_EXPO_LIFECYCLE
  // Lifecycle of one entry

  // The messages of one entry come in a fixed order: new, acknowledged, partial fill,
  // replace, replaced, cancel and cancelled. A second new order on the same account may
  // come at any point after the first, and limits are written before the first. Timing,
  // values and sides stay free.
  typedef enum logic [2:0] {
    LIFE_NEW,
    LIFE_ACK,
    LIFE_PARTIAL,
    LIFE_REPLACE,
    LIFE_REPLACED,
    LIFE_CANCEL,
    LIFE_CANCELLED,
    LIFE_DONE
  } life_step_e;

  life_step_e life_step_q;
  logic second_seen_q;
  logic [AccountBits-1:0] life_account_q;
  logic [IdBits-1:0] life_id_q;
  logic life_order;
  logic life_report;
  ord_kind_e life_kind;
  rpt_type_e life_type;

  always_comb begin
    life_order = 1'b0;
    life_report = 1'b0;
    life_kind = KIND_NEW;
    life_type = RPT_ACK;
    case (life_step_q)
      LIFE_NEW: life_order = 1'b1;
      LIFE_ACK: life_report = 1'b1;
      LIFE_PARTIAL: begin
        life_report = 1'b1;
        life_type = RPT_PARTIAL;
      end
      LIFE_REPLACE: begin
        life_order = 1'b1;
        life_kind = KIND_REPLACE;
      end
      LIFE_REPLACED: begin
        life_report = 1'b1;
        life_type = RPT_REPLACED;
      end
      LIFE_CANCEL: begin
        life_order = 1'b1;
        life_kind = KIND_CANCEL;
      end
      LIFE_CANCELLED: begin
        life_report = 1'b1;
        life_type = RPT_CANCELLED;
      end
      default: ;
    endcase
  end

  // Take the account and ID from the first order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      life_step_q <= LIFE_NEW;
      second_seen_q <= 1'b0;
    end else begin
      if ((iss_valid_i && !second_i) || rpt_valid_i) life_step_q <= life_step_e'(life_step_q + 1'b1);
      if (iss_valid_i && second_i) second_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (iss_valid_i && life_step_q == LIFE_NEW) begin
      life_account_q <= account_i;
      life_id_q <= id_i;
    end
  end

  m_life_order :
  assume property (@(posedge clk)
      !iss_valid_i || second_i || (life_order && kind_i == life_kind &&
      (life_step_q == LIFE_NEW || (account_i == life_account_q && id_i == life_id_q))));

  m_life_second :
  assume property (@(posedge clk)
      !iss_valid_i || !second_i || (!second_seen_q && life_step_q != LIFE_NEW &&
      kind_i == KIND_NEW && account_i == life_account_q));

  m_life_report :
  assume property (@(posedge clk)
      !rpt_valid_i || (life_report && rpt_type_i == life_type && rpt_id_i == life_id_q &&
      !(iss_valid_i && !second_i)));

  // Account limits are written before the first order only, and every order passes the
  // lane and throttle checks
  m_life_limits :
  assume property (@(posedge clk) !acct_wr_valid_i || life_step_q == LIFE_NEW);

  m_life_pass :
  assume property (@(posedge clk) !lane_fail_i && !thr_fail_i);

  // Count the orders accepted and the reports applied
  logic [2:0] accepted_q;
  logic [2:0] applied_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_q <= '0;
      applied_q  <= '0;
    end else begin
      if (commit_accept) accepted_q <= accepted_q + 1'b1;
      if (rpt_applied) applied_q <= applied_q + 1'b1;
    end
  end

  // The whole lifecycle, every order accepted and every report applied
  c_lifecycle :
  cover property (@(posedge clk) disable iff (!rst_n)
      life_step_q == LIFE_DONE && second_seen_q && accepted_q == 3'd4 && applied_q == 3'd4);
`elsif MRG_FV_EXPO_GROUPS

  // Reachability of groups: an accepted group that reserves on both sides, a fill of one
  // of its legs, and a cancel request of the group followed by its cancelled report while
  // a leg is partly filled, each followed by a quiescent cycle. Every step moves a
  // nonzero amount.
  logic group_accept;
  logic group_both_sides;
  logic cancel_accept;

  assign group_accept = commit_accept && commit_stage.group;
  assign group_both_sides = group_accept && reserve_amount[0] != '0 && reserve_amount[1] != '0;
  assign cancel_accept = commit_accept && commit_stage.kind == KIND_CANCEL;

  // Leg quantities of each accepted group by ID, and its accepted cancel requests
  logic [(1 << IdBits)-1:0] group_open_q;
  logic [(1 << IdBits)-1:0] cancel_asked_q;
  logic [TermBits-1:0] group_qty_q[1 << IdBits][LegMin];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_open_q <= '0;
      cancel_asked_q <= '0;
    end else begin
      if (group_accept) group_open_q[commit_stage.id] <= 1'b1;
      if (cancel_accept && group_open_q[commit_stage.id]) begin
        cancel_asked_q[commit_stage.id] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (group_accept) begin
      group_qty_q[commit_stage.id][0] <= commit_stage.leg_qty;
      group_qty_q[commit_stage.id][1] <= commit_stage.qty;
    end
  end

  // Carry the type and ID of each report to its result
  logic [RptResultOffset:1] cancelled_q;
  logic [IdBits-1:0] report_id_q[1:RptResultOffset];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancelled_q <= '0;
    end else begin
      cancelled_q <= {cancelled_q[RptResultOffset-1:1], rpt_valid_i && rpt_type_i == RPT_CANCELLED};
    end
  end

  always_ff @(posedge clk) begin
    report_id_q[1] <= rpt_id_i;
    for (int stage = 2; stage <= RptResultOffset; stage++) begin
      report_id_q[stage] <= report_id_q[stage-1];
    end
  end

  // Results applied to a group
  logic [IdBits-1:0] result_id;
  logic group_applied;
  logic group_releases;
  logic group_fill;
  logic partly_filled;
  logic group_cancel;

  assign result_id = report_id_q[RptResultOffset];
  assign group_applied = rpt_applied && grp_res.group;
  assign group_fill = group_applied && group_releases && rpt_res.is_fill;

  always_comb begin
    group_releases = 1'b0;
    partly_filled = 1'b0;
    for (int leg = 0; leg < LegMin; leg++) begin
      group_releases |= grp_res.legs[leg].released_qty != '0 &&
          grp_res.legs[leg].unit_notional != '0;
      partly_filled |= grp_res.legs[leg].released_qty != '0 &&
          grp_res.legs[leg].unit_notional != '0 &&
          grp_res.legs[leg].released_qty < QtyWidth'(group_qty_q[result_id][leg]);
    end
  end

  assign group_cancel = group_applied && cancelled_q[RptResultOffset] &&
      cancel_asked_q[result_id] && partly_filled;

  logic group_accept_seen_q;
  logic group_fill_seen_q;
  logic group_cancel_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_accept_seen_q <= 1'b0;
      group_fill_seen_q <= 1'b0;
      group_cancel_seen_q <= 1'b0;
    end else begin
      if (group_both_sides) group_accept_seen_q <= 1'b1;
      if (group_fill) group_fill_seen_q <= 1'b1;
      if (group_cancel) group_cancel_seen_q <= 1'b1;
    end
  end

  c_group_accept :
  cover property (@(posedge clk) disable iff (!rst_n) group_both_sides);

  c_quiet_after_group :
  cover property (@(posedge clk) disable iff (!rst_n) quiet && group_accept_seen_q);

  c_group_fill :
  cover property (@(posedge clk) disable iff (!rst_n) group_fill);

  c_quiet_after_fill :
  cover property (@(posedge clk) disable iff (!rst_n) quiet && group_fill_seen_q);

  c_group_cancel :
  cover property (@(posedge clk) disable iff (!rst_n) group_cancel);

  c_quiet_after_cancel :
  cover property (@(posedge clk) disable iff (!rst_n) quiet && group_cancel_seen_q);
`else

  // Reachability: a replace refused because a report was just applied to its target, then
  // a quiescent point after it
  logic [BusyWindow+1:0] applied_hist_q;
  logic collide_seen_q;
  logic collide;

  assign collide = commit_valid && oid_reason == RSN_BUSY && applied_hist_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      applied_hist_q <= '0;
      collide_seen_q <= 1'b0;
    end else begin
      applied_hist_q <= {applied_hist_q[BusyWindow:0], rpt_applied};
      if (collide) collide_seen_q <= 1'b1;
    end
  end

  c_collide :
  cover property (@(posedge clk) disable iff (!rst_n) collide);

  c_quiet_after_collide :
  cover property (@(posedge clk) disable iff (!rst_n) quiet && collide_seen_q);

  c_released :
  cover property (@(posedge clk) disable iff (!rst_n) quiet && released != '0);
`endif

endmodule
