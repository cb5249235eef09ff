// Self-trade reference count proof

module mrg_fv_stp
  import mrg_pkg::*;
  import mrg_oid_pkg::*;
  import mrg_fv_stp_pkg::*;
#(
    localparam mrg_cfg_t CFG = FvStpCfg,
    localparam int unsigned Instruments = CFG.instruments,
    localparam int unsigned Accounts = CFG.accounts,
    localparam int unsigned Sets = CFG.oid_sets,
    localparam int unsigned Records = CFG.leg_records,
    localparam int unsigned InstrumentBits = $clog2(Instruments),
    localparam int unsigned AccountBits = $clog2(Accounts),
    localparam int unsigned RecordBits = $clog2(Records),
    localparam int unsigned GroupBits = FvStpGroupBits,
    localparam int unsigned PriceBits = FvStpPriceBits,
    localparam int unsigned IdBits = 1,
    localparam int unsigned QtyBits = 2,
    localparam int unsigned CountBits = 6,
    localparam int unsigned SlotBits = $clog2(StpSlots),
    localparam int unsigned MaxOrders = 3,
    localparam int unsigned MaxReports = 3
) (
    input logic clk,
    input logic rst_n,

    // Order issue, one per cycle, and its lane result
    input logic                           iss_valid_i,
    input ord_kind_e                      kind_i,
    input logic                           sell_i,
    input logic      [   AccountBits-1:0] account_i,
    input logic      [InstrumentBits-1:0] instrument_i,
    input logic      [        IdBits-1:0] id_i,
    input logic      [       QtyBits-1:0] qty_i,
    input logic      [     PriceBits-1:0] price_i,
    input logic                           lane_fail_i,

    // The issue is a two-leg group, and the terms of its held leg 0. The issue's own
    // terms are those of its last leg.
    input logic                      group_i,
    input logic                      leg_sell_i,
    input logic [InstrumentBits-1:0] leg_instrument_i,
    input logic [       QtyBits-1:0] leg_qty_i,
    input logic [     PriceBits-1:0] leg_price_i,

    // Outcome of the throttles, the exposure and the share check in the commit cycle
    input logic other_fail_i,

    // Account groups as the register block writes them, in W + 1
    input logic                        acct_wr_valid_i,
    input logic [     AccountBits-1:0] acct_wr_account_i,
    input logic [StpGroupWidthMax-1:0] acct_wr_group_i,
    input logic [StpGroupWidthMax-1:0] acct_wr_previous_i,

    // Merged reports, one per cycle
    input logic                    rpt_valid_i,
    input rpt_type_e               rpt_type_i,
    input ord_kind_e               rpt_request_i,
    input logic      [QtyBits-1:0] rpt_price_i,
    input logic      [QtyBits-1:0] rpt_qty_i,
    input logic      [ IdBits-1:0] rpt_id_i,
    input logic      [        1:0] rpt_leg_i
);

  // Groups are sent only by the group tasks
`ifdef MRG_FV_STP_GROUPS
  localparam bit Groups = 1'b1;
`else
  localparam bit Groups = 1'b0;
`endif

  // Cycles in which a removal is not yet seen by a commit, as in the level proof
  localparam int unsigned Hidden = RptVisible + CommitOffset - RptResultOffset - 1;
  localparam int unsigned Slots = Sets * OidSlots;

  typedef logic [CountBits-1:0] count_t;
  typedef count_t [Instruments-1:0][StpSlots-1:0] counts_t;

  // Start in reset, then run without another
  logic init_q = 1'b0;

  always_ff @(posedge clk) init_q <= 1'b1;

  always_comb begin
    assume (rst_n == init_q);
  end

  // Design
  logic stp_init_done;
  logic oid_init_done;
  logic leg_init_done;
  logic init_done;
  acct_wr_t acct_wr;
  ord_iss_t iss;
  grp_iss_t grp_iss;
  logic iss_lane_valid;
  lane_res_t iss_lane;
  logic iss_pos_valid;
  pos_lane_t iss_pos;
  logic stp_valid;
  stp_lane_t stp;
  logic [ReasonWidth-1:0] stp_reason;
  stp_commit_t stp_commit;
  logic [ReasonWidth-1:0] oid_reason;
  logic [ReasonWidth-1:0] leg_reason;
  logic commit_valid;
  logic commit_accept;
  leg_bank_rsp_t bank_rsp;
  rpt_iss_t rpt;
  logic rpt_res_valid;
  oid_rpt_res_t rpt_res;
  logic rel_valid;
  stp_amt_t rel;
  stp_level_t [Instruments-1:0][StpSlots-1:0] level;
  oid_order_t [Sets-1:0][OidSlots-1:0] order;
  oid_request_t [Sets-1:0][OidSlots-1:0] request;
  oid_report_t [Sets-1:0][OidSlots-1:0] report;
  leg_order_t [Records-1:0] leg_order;
  leg_report_t [Records-1:0] leg_report;
  logic group;

  // verilator lint_off UNUSEDSIGNAL
  logic snap_valid;
  stp_snap_rsp_t snap;
  // verilator lint_on UNUSEDSIGNAL

  assign init_done = stp_init_done && oid_init_done && leg_init_done;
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

    acct_wr = '0;
    acct_wr.account = AcctWidth'(acct_wr_account_i);
    acct_wr.stp.group = acct_wr_group_i;
    acct_wr.stp.previous = acct_wr_previous_i;
  end

  mrg_fv_stp_dut u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .stp_init_done_o (stp_init_done),
      .oid_init_done_o (oid_init_done),
      .leg_init_done_o (leg_init_done),
      .acct_wr_valid_i (acct_wr_valid_i),
      .acct_wr_i       (acct_wr),
      .iss_valid_i     (iss_valid_i),
      .iss_i           (iss),
      .grp_iss_i       (grp_iss),
      .iss_lane_valid_i(iss_lane_valid),
      .iss_lane_i      (iss_lane),
      .iss_pos_valid_i (iss_pos_valid),
      .iss_pos_i       (iss_pos),
      .iss_stp_valid_i (stp_valid),
      .iss_stp_i       (stp),
      .stp_reason_o    (stp_reason),
      .stp_commit_o    (stp_commit),
      .oid_reason_o    (oid_reason),
      .leg_reason_o    (leg_reason),
      .commit_valid_i  (commit_valid),
      .commit_accept_i (commit_accept),
      .bank_rsp_i      (bank_rsp),
      .rpt_valid_i     (rpt_valid_i),
      .rpt_i           (rpt),
      .rpt_leg_i       (RptLegWidth'(rpt_leg_i)),
      .rpt_res_valid_o (rpt_res_valid),
      .rpt_res_o       (rpt_res),
      .rel_valid_i     (1'b0),
      .rel_i           ('0),
      .rel_valid_o     (rel_valid),
      .rel_o           (rel),
      .snap_valid_i    (1'b0),
      .snap_i          ('0),
      .snap_valid_o    (snap_valid),
      .snap_o          (snap),
      .level_o         (level),
      .groups_o        (),
      .order_o         (order),
      .request_o       (request),
      .report_o        (report),
      .leg_order_o     (leg_order),
      .leg_report_o    (leg_report)
  );

  // Traffic and register writes wait for the table clear. A message with a receive reason
  // has no kind, and the lane rejects a new order, replace or leg of zero quantity, which
  // keeps a single order apart from a group entry in the table.
  m_traffic :
  assume property (@(posedge clk) init_done || (!iss_valid_i && !rpt_valid_i && !acct_wr_valid_i));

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

  // Group of each account in force at issue: an account write in W + 1 governs units from
  // W + 3
  logic [Accounts-1:0][GroupBits-1:0] group_q;
  logic [Accounts-1:0][GroupBits-1:0] group_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_q <= '0;
      group_seen_q <= '0;
    end else begin
      if (acct_wr_valid_i) group_q[acct_wr_account_i] <= acct_wr_group_i[GroupBits-1:0];
      group_seen_q <= group_q;
    end
  end

  // Order pipeline as the decision unit runs it

  // The share and self-trade terms are presented in I + 2, the lane result in I + 4 and
  // the commit made in I + 9, accepted only when the lane, the table, the leg table, the
  // self-trade check and the other units all pass.
  typedef struct packed {
    logic                      lane_fail;
    ord_kind_e                 kind;
    logic                      sell;
    logic [InstrumentBits-1:0] instrument;
    logic [QtyBits-1:0]        qty;
    logic [PriceBits-1:0]      price;
    logic                      group;
    logic                      leg_sell;
    logic [InstrumentBits-1:0] leg_instrument;
    logic [QtyBits-1:0]        leg_qty;
    logic [PriceBits-1:0]      leg_price;
    logic [GroupBits-1:0]      group_number;
  } stage_t;

  logic [CommitOffset:1] stage_valid_q;
  stage_t stage_q[1:CommitOffset];
  stage_t issue_stage;
  stage_t term_stage;
  stage_t look_stage;
  stage_t commit_stage;

  assign issue_stage.lane_fail = lane_fail_i;
  assign issue_stage.kind = kind_i;
  assign issue_stage.sell = sell_i;
  assign issue_stage.instrument = instrument_i;
  assign issue_stage.qty = qty_i;
  assign issue_stage.price = price_i;
  assign issue_stage.group = group;
  assign issue_stage.leg_sell = leg_sell_i;
  assign issue_stage.leg_instrument = leg_instrument_i;
  assign issue_stage.leg_qty = leg_qty_i;
  assign issue_stage.leg_price = leg_price_i;
  assign issue_stage.group_number = group_seen_q[account_i];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stage_valid_q <= '0;
    else stage_valid_q <= {stage_valid_q[CommitOffset-1:1], iss_valid_i};
  end

  always_ff @(posedge clk) begin
    stage_q[1] <= issue_stage;
    for (int stage = 2; stage <= CommitOffset; stage++) stage_q[stage] <= stage_q[stage-1];
  end

  // Share and self-trade terms. The held leg of a group is leg 0 and its last leg is leg
  // 1, and a new order or replace is leg 0. Every security is zero.
  assign term_stage = stage_q[PosIssueOffset];
  assign iss_pos_valid = stage_valid_q[PosIssueOffset];
  assign stp_valid = stage_valid_q[PosIssueOffset];

  always_comb begin
    iss_pos = '0;
    stp = '0;
    if (term_stage.group) begin
      iss_pos.valid[1:0] = 2'b11;
      iss_pos.legs[0].sell = term_stage.leg_sell;
      iss_pos.legs[0].qty = QtyWidth'(term_stage.leg_qty);
      iss_pos.legs[1].sell = term_stage.sell;
      iss_pos.legs[1].qty = QtyWidth'(term_stage.qty);
      stp.valid[1:0] = 2'b11;
      stp.legs[0].instrument = InstrWidth'(term_stage.leg_instrument);
      stp.legs[0].sell = term_stage.leg_sell;
      stp.legs[0].price = PriceWidth'(term_stage.leg_price);
      stp.legs[1].instrument = InstrWidth'(term_stage.instrument);
      stp.legs[1].sell = term_stage.sell;
      stp.legs[1].price = PriceWidth'(term_stage.price);
      stp.crossed = fv_stp_legs_cross(stp);
    end else if (term_stage.kind == KIND_NEW || term_stage.kind == KIND_REPLACE) begin
      iss_pos.valid[0] = 1'b1;
      iss_pos.legs[0].sell = term_stage.sell;
      iss_pos.legs[0].qty = QtyWidth'(term_stage.qty);
      stp.valid[0] = 1'b1;
      stp.legs[0].instrument = InstrWidth'(term_stage.instrument);
      stp.legs[0].sell = term_stage.sell;
      stp.legs[0].price = PriceWidth'(term_stage.price);
    end
  end

  // Lane result, with the price as the unit notional at a tick size of one
  assign look_stage = stage_q[LaneResultOffset];
  assign iss_lane_valid = stage_valid_q[LaneResultOffset];

  always_comb begin
    iss_lane = '0;
    iss_lane.reason = look_stage.lane_fail ? RSN_PRICE_BAND : RSN_NONE;
    iss_lane.notional = AmountWidth'(look_stage.qty * look_stage.price);
    iss_lane.unit_notional = UnitWidth'(look_stage.price);
    iss_lane.tick = TickWidth'(1);
  end

  // Held leg 0 from the lane's bank, registered into the commit cycle of its group
  assign commit_stage = stage_q[CommitOffset];
  assign commit_valid = stage_valid_q[CommitOffset];

  always_comb begin
    bank_rsp = '0;
    if (commit_valid && commit_stage.group) begin
      bank_rsp.legs[0].sell = commit_stage.leg_sell;
      bank_rsp.legs[0].tick = TickWidth'(1);
      bank_rsp.legs[0].unit_notional = UnitWidth'(commit_stage.leg_price);
      bank_rsp.legs[0].qty = QtyWidth'(commit_stage.leg_qty);
    end
  end

  assign commit_accept = commit_valid && !commit_stage.lane_fail && !other_fail_i &&
      oid_reason == RSN_NONE && leg_reason == RSN_NONE && stp_reason == RSN_NONE;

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

  // References held by the open entries, by the instrument of the entry or leg and the
  // recorded bank and slot
  function automatic int unsigned ref_slot(input stp_ref_t reference);
    return fv_stp_slot(reference.bank, reference.slot);
  endfunction

  counts_t held;

  always_comb begin
    held = '0;
    for (int set = 0; set < Sets; set++) begin
      for (int slot = 0; slot < OidSlots; slot++) begin
        oid_entry_t entry;
        logic open;
        logic [InstrumentBits-1:0] instrument;
        entry = oid_entry(order[set][slot], request[set][slot], report[set][slot]);
        open = !(report[set][slot].generation == order[set][slot].generation &&
            report[set][slot].closed);
        instrument = order[set][slot].instrument[InstrumentBits-1:0];
        if (open && Groups && oid_is_group(order[set][slot])) begin
          leg_ref_t record;
          logic claimed;
          record = oid_group_ref(order[set][slot]);
          claimed = leg_report[record.index[RecordBits-1:0]].generation ==
              leg_order[record.index[RecordBits-1:0]].generation;
          for (int leg = 0; leg < LegMax; leg++) begin
            leg_stp_t level_ref;
            level_ref = leg_order[record.index[RecordBits-1:0]].stp[leg];
            if (leg < int'(leg_order[record.index[RecordBits-1:0]].count) && level_ref.held &&
                !(claimed && leg_report[record.index[RecordBits-1:0]].legs[leg].done)) begin
              held[level_ref.instrument[InstrumentBits-1:0]]
                  [leg*StpBankSlots+int'(level_ref.slot)] += 1'b1;
            end
          end
        end else if (open) begin
          stp_ref_t live_ref;
          stp_ref_t pend_ref;
          live_ref = oid_live_stp(order[set][slot], report[set][slot]);
          pend_ref = request[set][slot].pend_stp;
          if (live_ref.held) held[instrument][ref_slot(live_ref)] += 1'b1;
          if (entry.replace_pending && pend_ref.held) held[instrument][ref_slot(pend_ref)] += 1'b1;
        end
      end
    end
  end

  // Reference pool: accepted commits add, report removals take away
  counts_t pool_q;
  counts_t added;
  counts_t removed;
  fv_stp_tag_t [Instruments-1:0][StpSlots-1:0] tag_q;
  fv_stp_tag_t [LegMax-1:0] leg_tag;
  logic [LegMax-1:0][InstrumentBits-1:0] leg_instrument;
  logic [LegMax-1:0][SlotBits-1:0] leg_slot;
  logic [LegMax-1:0] leg_made;

  always_comb begin
    added = '0;
    for (int leg = 0; leg < LegMax; leg++) begin
      leg_tag[leg].group = commit_stage.group_number;
      leg_tag[leg].sell = (commit_stage.group && leg == 0) ? commit_stage.leg_sell :
          commit_stage.sell;
      leg_tag[leg].price = (commit_stage.group && leg == 0) ? commit_stage.leg_price :
          commit_stage.price;
      leg_instrument[leg] = (commit_stage.group && leg == 0) ? commit_stage.leg_instrument :
          commit_stage.instrument;
      leg_slot[leg] = SlotBits'(fv_stp_slot(stp_commit.legs[leg].bank, stp_commit.legs[leg].slot));
      leg_made[leg] = commit_accept && stp_commit.legs[leg].held;
      if (leg_made[leg]) added[leg_instrument[leg]][leg_slot[leg]] += 1'b1;
    end

    removed = '0;
    for (int bank = 0; bank < StpBanks; bank++) begin
      for (int slot = 0; slot < StpBankSlots; slot++) begin
        if (rel_valid && rel.banks[bank].valid) begin
          removed[rel.banks[bank].instrument[InstrumentBits-1:0]][bank*StpBankSlots+slot] =
              count_t'(rel.banks[bank].amount[slot]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_q <= '0;
      tag_q  <= '0;
    end else begin
      for (int instrument = 0; instrument < Instruments; instrument++) begin
        for (int slot = 0; slot < StpSlots; slot++) begin
          pool_q[instrument][slot] <= pool_q[instrument][slot] + added[instrument][slot] -
              removed[instrument][slot];
        end
      end
      for (int leg = 0; leg < LegMax; leg++) begin
        if (leg_made[leg]) tag_q[leg_instrument[leg]][leg_slot[leg]] <= leg_tag[leg];
      end
    end
  end

  // Removals that a commit does not see yet, and those not yet written to the table
  counts_t removed_q[1:Hidden];
  counts_t view;
  counts_t stored;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int age = 1; age <= Hidden; age++) removed_q[age] <= '0;
    end else begin
      removed_q[1] <= removed;
      for (int age = 2; age <= Hidden; age++) removed_q[age] <= removed_q[age-1];
    end
  end

  always_comb begin
    view   = pool_q;
    stored = pool_q;
    for (int age = 1; age <= Hidden; age++) begin
      for (int instrument = 0; instrument < Instruments; instrument++) begin
        for (int slot = 0; slot < StpSlots; slot++) begin
          view[instrument][slot] += removed_q[age][instrument][slot];
          if (age <= FvStpStoreLag) stored[instrument][slot] += removed_q[age][instrument][slot];
        end
      end
    end
  end

  stp_level_t [Instruments-1:0][StpSlots-1:0] pool_level;

  always_comb begin
    for (int instrument = 0; instrument < Instruments; instrument++) begin
      for (int slot = 0; slot < StpSlots; slot++) begin
        pool_level[instrument][slot].group = StpGroupWidthMax'(tag_q[instrument][slot].group);
        pool_level[instrument][slot].sell  = tag_q[instrument][slot].sell;
        pool_level[instrument][slot].price = PriceWidth'(tag_q[instrument][slot].price);
        pool_level[instrument][slot].live  = StpCountWidthMax'(pool_q[instrument][slot]);
      end
    end
  end

  // Properties

  for (genvar instrument = 0; instrument < Instruments; instrument++) begin : g_instrument
    // No two live levels of one group on the instrument cross
    a_level_cross :
    assert property (@(posedge clk) disable iff (!rst_n) !init_done || !fv_stp_row_cross(
        level[instrument]
    ));

    a_pool_cross :
    assert property (@(posedge clk) disable iff (!rst_n) !fv_stp_row_cross(pool_level[instrument]));

    for (genvar slot = 0; slot < StpSlots; slot++) begin : g_slot
      // The references of the open entries are those the commits made less those the
      // reports removed, and the live count adds the removals the table does not show yet
      a_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          !init_done ||
          held[instrument][slot] == pool_q[instrument][slot] - removed[instrument][slot]);

      a_live :
      assert property (@(posedge clk) disable iff (!rst_n)
          !init_done ||
          level[instrument][slot].live == StpCountWidthMax'(stored[instrument][slot]));
    end
  end

  // Reachability: a join, a claim, a freed slot and a self-trade reject
  logic joined;
  logic claimed;
  logic freed;

  always_comb begin
    joined  = 1'b0;
    claimed = 1'b0;
    for (int leg = 0; leg < LegMax; leg++) begin
      joined |= leg_made[leg] && view[leg_instrument[leg]][leg_slot[leg]] != '0;
      claimed |= leg_made[leg] && view[leg_instrument[leg]][leg_slot[leg]] == '0;
    end
    freed = 1'b0;
    for (int instrument = 0; instrument < Instruments; instrument++) begin
      for (int slot = 0; slot < StpSlots; slot++) begin
        freed |= removed[instrument][slot] != '0 &&
            pool_q[instrument][slot] == removed[instrument][slot];
      end
    end
  end

  c_join :
  cover property (@(posedge clk) disable iff (!rst_n) joined);

  c_claim :
  cover property (@(posedge clk) disable iff (!rst_n) claimed);

  c_free :
  cover property (@(posedge clk) disable iff (!rst_n) freed);

  c_self_trade :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_valid && stp_reason == RSN_SELF_TRADE && oid_reason == RSN_NONE);

`ifdef MRG_FV_STP_GROUPS
  c_group_claim :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_accept && commit_stage.group && leg_made[0] && leg_made[1]);
`endif

endmodule
