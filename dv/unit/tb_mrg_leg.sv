// Leg table and group entry testbench

`timescale 1ns / 1ps

module tb_mrg_leg
  import mrg_pkg::*;
  import mrg_oid_pkg::*;
  import tb_mrg_rng_pkg::*;
  import tb_mrg_oid_ref_pkg::colliding_ids;
#(
`ifdef MRG_TB_LARGE
    parameter bit LargeBuild = 1'b1
`else
    parameter bit LargeBuild = 1'b0
`endif
);

  localparam mrg_cfg_t CFG = LargeBuild ? CFG_LARGE : CFG_SMALL;
  localparam int Records = CFG.leg_records;
  localparam int IssueToCommit = CommitOffset;
  localparam int MergeToCommit = RptCommitOffset;
  localparam int MergeToResult = RptResultOffset;
  localparam int LaneOffset = LaneResultOffset;
  localparam int PosOffset = PosIssueOffset;
  localparam int CommitToFree = LegFreeVisible;
  localparam int MaxErrors = 10;
  localparam longint WatchdogCycles = 400000;
  localparam int Lanes = 4;
  localparam int RandomUnits = 3000;
  localparam int NoDirection = -1;
  localparam int SetBits = $clog2(CFG.oid_sets);
  localparam int Candidates = OidBanks * OidWays;

  // One leg as the lane part holds it
  typedef struct {
    bit                    sell;
    logic [TickWidth-1:0]  tick;
    logic [UnitWidth-1:0]  unit_notional;
    logic [QtyWidth-1:0]   qty;
    logic [SecWidth-1:0]   security;
    logic [InstrWidth-1:0] instrument;
    logic [PriceWidth-1:0] price;
  } leg_t;

  // Scheduled unit, with the reasons a directed step expects
  typedef struct {
    ord_iss_t    iss;
    grp_iss_t    grp;
    lane_res_t   lane;
    leg_t        legs[LegMax];
    stp_commit_t stp;
    int          expect_oid;
    int          expect_leg;
  } unit_t;

  // Scheduled report, with the outcome a directed step expects
  typedef struct {
    rpt_iss_t               rpt;
    logic [RptLegWidth-1:0] leg;
    int                     expect_outcome;
  } report_t;

  // Open entry of the model
  typedef struct {
    bit                  group;
    bit                  acked;
    bit                  cancel_pending;
    int                  count;
    leg_t                legs[LegMax];
    logic [QtyWidth-1:0] remaining[LegMax];
    bit                  done[LegMax];
    leg_stp_t            stp[LegMax];
  } entry_t;

  // Expected report result
  typedef struct {
    rpt_outcome_e         outcome;
    bit                   group;
    int                   count;
    bit                   is_fill;
    bit                   fill_sell;
    logic [TickWidth-1:0] fill_tick;
    logic [SecWidth-1:0]  security;
    logic [QtyWidth-1:0]  released[LegMax];
    leg_t                 legs[LegMax];
  } result_t;

  logic                                 clk;
  logic                                 rst_n;
  logic                                 oid_init_done;
  logic                                 leg_init_done;
  logic                                 iss_valid;
  ord_iss_t                             iss;
  grp_iss_t                             grp_iss;
  logic                                 iss_lane_valid;
  lane_res_t                            iss_lane;
  logic                                 iss_pos_valid;
  pos_lane_t                            iss_pos;
  logic                                 iss_stp_valid;
  stp_lane_t                            iss_stp;
  stp_commit_t                          stp_commit;
  // verilator lint_off UNUSEDSIGNAL
  logic                                 look_valid;
  oid_look_t                            look;
  // verilator lint_on UNUSEDSIGNAL
  logic           [    ReasonWidth-1:0] oid_reason;
  logic           [    ReasonWidth-1:0] leg_reason;
  logic                                 commit_valid;
  logic                                 commit_accept;
  logic                                 rpt_valid;
  rpt_iss_t                             rpt;
  logic           [    RptLegWidth-1:0] rpt_leg;
  logic                                 rpt_res_valid;
  oid_rpt_res_t                         rpt_res;
  grp_rpt_res_t                         grp_res;
  leg_bank_req_t                        bank_req;
  leg_bank_rsp_t                        bank_rsp;
  leg_alloc_t                           leg_alloc;
  leg_order_wr_t                        leg_order;
  logic                                 leg_req_valid;
  leg_rpt_req_t                         leg_req;
  leg_rpt_rsp_t                         leg_rsp;
  leg_report_wr_t                       leg_wr;
  logic           [LegRecordWidthMax:0] free_count;
  // verilator lint_off UNUSEDSIGNAL
  logic                                 stp_rel_valid;
  stp_amt_t                             stp_rel;
  // verilator lint_on UNUSEDSIGNAL

  mrg_leg #(
      .CFG(CFG)
  ) u_leg (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done_o    (leg_init_done),
      .iss_valid_i    (iss_valid),
      .iss_i          (iss),
      .grp_iss_i      (grp_iss),
      .iss_lane_i     (iss_lane),
      .iss_pos_valid_i(iss_pos_valid),
      .iss_pos_i      (iss_pos),
      .iss_stp_valid_i(iss_stp_valid),
      .iss_stp_i      (iss_stp),
      .bank_req_o     (bank_req),
      .bank_rsp_i     (bank_rsp),
      .alloc_o        (leg_alloc),
      .reason_o       (leg_reason),
      .order_wr_o     (leg_order),
      .commit_valid_i (commit_valid),
      .commit_accept_i(commit_accept),
      .stp_commit_i   (stp_commit),
      .rpt_req_valid_i(leg_req_valid),
      .rpt_req_i      (leg_req),
      .rpt_rsp_o      (leg_rsp),
      .report_wr_i    (leg_wr),
      .free_count_o   (free_count)
  );

  mrg_oid #(
      .CFG(CFG)
  ) u_oid (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done_o     (oid_init_done),
      .iss_valid_i     (iss_valid),
      .iss_i           (iss),
      .iss_lane_valid_i(iss_lane_valid),
      .iss_lane_i      (iss_lane),
      .iss_pos_valid_i (iss_pos_valid),
      .iss_pos_i       (iss_pos),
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
      .grp_res_o       (grp_res),
      .stp_commit_i    (stp_commit),
      .stp_rel_valid_o (stp_rel_valid),
      .stp_rel_o       (stp_rel)
  );

  // Clock, 2.56 ns
  initial begin
    clk = 1'b0;
    forever #1.28 clk = !clk;
  end

  tb_mrg_rng rng = new(0);
  tb_mrg_rng filler = new(1);

  // Schedules keyed by issue or merge cycle, and the model
  unit_t     planned         [longint];
  report_t   reports         [longint];
  result_t   expected        [longint];
  int        frees_due       [longint];
  entry_t    open            [logic     [IdWidth-1:0]];
  bit        bank_next       [Lanes];
  longint    cycle;
  longint    last_event;
  int        free_now;
  int        errors;
  bit        crafted         [logic     [IdWidth-1:0]];

  // Tallies
  int        oid_reason_seen [int];
  int        leg_reason_seen [int];
  int        outcome_seen    [string];
  int        groups_accepted;
  int        groups_freed;
  int        stp_seen        [string];

  function automatic void fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
    if (errors >= MaxErrors) $fatal(1, "too many errors");
  endfunction

  // Schedule steps
  function automatic leg_t random_leg();
    leg_t leg;
    leg.sell = rng.range(1);
    leg.tick = 16'(rng.range(1, 500));
    leg.unit_notional = {16'(rng.range(0, 3)), rng.next32()};
    leg.qty = rng.range(1, 1000);
    leg.security = SecWidth'(rng.range(0, CFG.securities - 1));
    leg.instrument = InstrWidth'(rng.range(0, CFG.instruments - 1));
    leg.price = rng.next32();
    return leg;
  endfunction

  // Level references that the self-trade unit would choose for a unit of count legs. A group
  // holds a level for every leg or for none, each in the bank of its leg, and no leg at or
  // past the count holds one. The bank and slot of a leg that holds none are noise.
  function automatic stp_commit_t random_stp(int count, bit group);
    stp_commit_t commit;
    bit held = rng.range(0, 3) != 0;
    commit = stp_commit_t'({rng.next64(), rng.next64()});
    for (int leg = 0; leg < LegMax; leg++) begin
      commit.legs[leg].held = held && (leg < count);
      if (group && commit.legs[leg].held) commit.legs[leg].bank = StpBankWidth'(leg);
    end
    return commit;
  endfunction

  function automatic logic [IdWidth-1:0] new_id();
    return rng.next64();
  endfunction

  function automatic void note(longint t);
    if (t > last_event) last_event = t;
  endfunction

  function automatic void add_group(longint t, logic [IdWidth-1:0] id, int count,
                                    int expect_oid = NoDirection, int expect_leg = NoDirection);
    unit_t u;
    int lane = int'(t % Lanes);
    if (planned.exists(t)) $fatal(1, "two planned issued in cycle %0d", t);
    for (int leg = 0; leg < LegMax; leg++) u.legs[leg] = random_leg();
    u.iss = '0;
    u.iss.kind = KIND_NEW;
    u.iss.lane = LaneWidth'(lane);
    u.iss.account = 16'(rng.range(0, 63));
    u.iss.id = id;
    u.iss.sell = u.legs[count-1].sell;
    u.iss.qty = u.legs[count-1].qty;
    u.iss.price = rng.next32();
    u.grp.group = 1'b1;
    u.grp.tokens = LegCountWidth'(count);
    u.grp.bank = bank_next[lane];
    bank_next[lane] = !bank_next[lane];
    u.lane = '0;
    u.lane.tick = u.legs[count-1].tick;
    u.lane.unit_notional = u.legs[count-1].unit_notional;
    u.stp = random_stp(count, 1'b1);
    u.expect_oid = expect_oid;
    u.expect_leg = expect_leg;
    planned[t] = u;
    note(t + IssueToCommit);
  endfunction

  function automatic void add_order(longint t, ord_kind_e kind, logic [IdWidth-1:0] id,
                                    int expect_oid = NoDirection);
    unit_t u;
    if (planned.exists(t)) $fatal(1, "two planned issued in cycle %0d", t);
    for (int leg = 0; leg < LegMax; leg++) u.legs[leg] = random_leg();
    u.iss = '0;
    u.iss.kind = kind;
    u.iss.lane = LaneWidth'(t % Lanes);
    u.iss.account = 16'(rng.range(0, 63));
    u.iss.id = id;
    u.iss.sell = u.legs[0].sell;
    u.iss.qty = u.legs[0].qty;
    u.iss.price = rng.next32();
    u.grp = '0;
    u.lane = '0;
    u.lane.tick = u.legs[0].tick;
    u.lane.unit_notional = u.legs[0].unit_notional;
    u.stp = random_stp((kind == KIND_CANCEL) ? 0 : 1, 1'b0);
    u.expect_oid = expect_oid;
    u.expect_leg = (expect_oid == NoDirection) ? NoDirection : RSN_NONE;
    planned[t] = u;
    note(t + IssueToCommit);
  endfunction

  function automatic void add_report(longint t, rpt_type_e rtype, logic [IdWidth-1:0] id,
                                     int leg = 0, int qty = 0, int expect_outcome = NoDirection,
                                     ord_kind_e rej_kind = KIND_NONE);
    report_t r;
    if (reports.exists(t)) $fatal(1, "two reports merged in cycle %0d", t);
    r.rpt = '0;
    r.rpt.rtype = rtype;
    r.rpt.rej_kind = rej_kind;
    r.rpt.id = id;
    if (rtype == RPT_PARTIAL || rtype == RPT_FILL) begin
      r.rpt.price = rng.range(1, 100000);
      r.rpt.qty   = qty;
    end
    r.leg = RptLegWidth'(leg);
    r.expect_outcome = expect_outcome;
    reports[t] = r;
    note(t + MergeToResult);
  endfunction

  // Apply a report at its commit, as the specification's report tables state
  function automatic result_t model_report(report_t r, longint t);
    result_t res;
    entry_t e;
    bit expected_state;
    bit closes;
    int j = int'(r.leg);

    res.outcome = RPT_OUT_UNKNOWN;
    res.group = 1'b0;
    res.count = 0;
    res.is_fill = 1'b0;
    res.fill_sell = 1'b0;
    res.fill_tick = '0;
    res.security = '0;
    for (int leg = 0; leg < LegMax; leg++) begin
      res.released[leg] = '0;
      res.legs[leg] = '{default: '0};
    end
    if (!open.exists(r.rpt.id)) return res;
    e = open[r.rpt.id];
    // Single orders only take the cancels of the drain here
    if (!e.group) begin
      if (r.rpt.rtype != RPT_CANCELLED) $fatal(1, "report other than a cancel for a single order");
      res.outcome  = RPT_OUT_APPLIED;
      res.security = e.legs[0].security;
      open.delete(r.rpt.id);
      return res;
    end

    res.group = 1'b1;
    res.count = e.count;
    for (int leg = 0; leg < LegMax; leg++) begin
      res.legs[leg] = e.legs[leg];
      if (leg >= e.count) res.legs[leg].security = '0;
    end
    expected_state = 1'b0;
    closes = 1'b0;
    case (r.rpt.rtype)
      RPT_ACK: begin
        expected_state = !e.acked;
        e.acked = 1'b1;
      end
      RPT_PARTIAL, RPT_FILL: begin
        expected_state = (j < e.count) && !e.done[j];
        if (expected_state) begin
          logic [QtyWidth-1:0] take;
          take = (r.rpt.rtype == RPT_FILL || r.rpt.qty > e.remaining[j]) ? e.remaining[j] :
              r.rpt.qty;
          res.released[j] = take;
          e.remaining[j] -= take;
          e.acked = 1'b1;
          res.is_fill = 1'b1;
          res.fill_sell = e.legs[j].sell;
          res.fill_tick = e.legs[j].tick;
          res.security = e.legs[j].security;
          if (r.rpt.rtype == RPT_FILL) begin
            e.done[j] = 1'b1;
            closes = 1'b1;
            for (int leg = 0; leg < e.count; leg++) closes &= e.done[leg];
          end
        end
      end
      RPT_CANCELLED: begin
        expected_state = 1'b1;
        closes = 1'b1;
      end
      RPT_REJECTED: begin
        if (r.rpt.rej_kind == KIND_NEW) begin
          expected_state = !e.acked;
          closes = 1'b1;
        end else if (r.rpt.rej_kind == KIND_CANCEL) begin
          expected_state   = e.cancel_pending;
          e.cancel_pending = 1'b0;
        end
      end
      default: expected_state = 1'b0;
    endcase

    if (!expected_state) begin
      res.outcome = RPT_OUT_UNEXPECTED;
      res.is_fill = 1'b0;
      for (int leg = 0; leg < LegMax; leg++) res.released[leg] = '0;
      return res;
    end
    res.outcome = RPT_OUT_APPLIED;
    if (closes) begin
      for (int leg = 0; leg < e.count; leg++) res.released[leg] += e.remaining[leg];
      open.delete(r.rpt.id);
      frees_due[t+CommitToFree]++;
      groups_freed++;
    end else begin
      open[r.rpt.id] = e;
    end
    return res;
  endfunction

  // Open entries among the IDs crafted to share every candidate set
  function automatic int open_crafted();
    int count = 0;
    foreach (crafted[id]) if (open.exists(id)) count++;
    return count;
  endfunction

  // Check an order at its commit and apply it when accepted
  task automatic model_order(unit_t u, longint t, output int oid_expect, output int leg_expect);
    bit hit = open.exists(u.iss.id);
    oid_expect = RSN_NONE;
    leg_expect = RSN_NONE;
    case (u.iss.kind)
      KIND_NEW: begin
        if (hit) oid_expect = RSN_DUPLICATE;
        else if (crafted.exists(u.iss.id) && open_crafted() == Candidates) begin
          oid_expect = RSN_TABLE_FULL;
        end
        if (u.grp.group && free_now == 0) leg_expect = RSN_GROUP_FULL;
      end
      KIND_CANCEL: begin
        if (!hit) oid_expect = RSN_UNKNOWN_ORDER;
        else if (open[u.iss.id].cancel_pending) oid_expect = RSN_PENDING;
      end
      KIND_REPLACE: begin
        if (!hit) oid_expect = RSN_UNKNOWN_ORDER;
        else if (open[u.iss.id].group) oid_expect = RSN_GROUP_REPLACE;
        else $fatal(1, "replace of a single order in the leg testbench");
      end
      default: $fatal(1, "unit without a kind");
    endcase
    if (oid_expect != RSN_NONE || leg_expect != RSN_NONE) return;

    case (u.iss.kind)
      KIND_NEW: begin
        entry_t e;
        e = '{default: '0};
        e.group = u.grp.group;
        e.count = u.grp.group ? int'(u.grp.tokens) : 1;
        for (int leg = 0; leg < LegMax; leg++) begin
          e.legs[leg] = u.legs[leg];
          e.remaining[leg] = (leg < e.count) ? u.legs[leg].qty : '0;
          e.stp[leg] = (u.grp.group && leg < e.count) ? stp_of_leg(u, leg) : '0;
        end
        open[u.iss.id] = e;
        if (u.grp.group) begin
          free_now--;
          groups_accepted++;
        end
      end
      KIND_CANCEL: open[u.iss.id].cancel_pending = 1'b1;
      default: ;
    endcase
  endtask

  // Compare a report result with the model
  function automatic void check_result(report_t r, result_t e);
    string name = $sformatf("report type %h leg %0d of ID %h", r.rpt.rtype, r.leg, r.rpt.id);
    outcome_seen[$sformatf("%h/%0d", r.rpt.rtype, e.outcome)]++;
    if (r.expect_outcome != NoDirection && int'(e.outcome) != r.expect_outcome) begin
      fail($sformatf("%s: model outcome %0d, directed %0d", name, e.outcome, r.expect_outcome));
    end
    if (!rpt_res_valid || rpt_res.outcome != e.outcome) begin
      fail($sformatf("%s: outcome %0d, expected %0d", name, rpt_res.outcome, e.outcome));
      return;
    end
    if (grp_res.group != e.group) begin
      fail($sformatf("%s: group flag %0d, expected %0d", name, grp_res.group, e.group));
    end
    if (e.outcome == RPT_OUT_UNKNOWN) return;
    if (rpt_res.is_fill != e.is_fill) begin
      fail($sformatf("%s: fill flag %0d, expected %0d", name, rpt_res.is_fill, e.is_fill));
    end
    if (e.is_fill && (rpt_res.sell != e.fill_sell || rpt_res.tick != e.fill_tick)) begin
      fail($sformatf(
           "%s: filled leg side %0d tick %0d, expected %0d %0d",
           name,
           rpt_res.sell,
           rpt_res.tick,
           e.fill_sell,
           e.fill_tick
           ));
    end
    // A group report on a leg at or past the count carries that leg's security, which is zero
    if ((e.is_fill || !e.group || (int'(r.leg) >= e.count && int'(r.leg) < LegMax)) &&
        rpt_res.security != e.security) begin
      fail($sformatf("%s: security %0d, expected %0d", name, rpt_res.security, e.security));
    end
    if (e.group && (rpt_res.live_before != '0 || rpt_res.live_after != '0 ||
                    rpt_res.pend_before != '0)) begin
      fail($sformatf("%s: single-order terms in a group result", name));
    end
    for (int leg = 0; leg < LegMax; leg++) begin
      if (grp_res.legs[leg].released_qty != e.released[leg]) begin
        fail($sformatf(
             "%s: leg %0d released %0d, expected %0d",
             name,
             leg,
             grp_res.legs[leg].released_qty,
             e.released[leg]
             ));
      end
      if (leg < e.count && (grp_res.legs[leg].sell != e.legs[leg].sell ||
                            grp_res.legs[leg].unit_notional != e.legs[leg].unit_notional)) begin
        fail($sformatf(
             "%s: leg %0d side %0d unit %0d, expected %0d %0d",
             name,
             leg,
             grp_res.legs[leg].sell,
             grp_res.legs[leg].unit_notional,
             e.legs[leg].sell,
             e.legs[leg].unit_notional
             ));
      end
      if (e.group && grp_res.legs[leg].security != e.legs[leg].security) begin
        fail($sformatf(
             "%s: leg %0d security %0d, expected %0d",
             name,
             leg,
             grp_res.legs[leg].security,
             e.legs[leg].security
             ));
      end
    end
  endfunction

  // Share terms of an issued unit as the serializer presents them: every leg of a group, leg 0
  // of a new order or replace and no leg of a cancel. The other fields carry filler.
  function automatic pos_lane_t pos_of(unit_t u);
    pos_lane_t pos;
    int count;
    count = u.grp.group ? int'(u.grp.tokens) : (u.iss.kind == KIND_CANCEL) ? 0 : 1;
    pos.valid = '0;
    for (int leg = 0; leg < LegMax; leg++) begin
      pos.legs[leg] = pos_leg_t'({filler.next64(), filler.next64(), filler.next64()});
      if (leg < count) begin
        pos.valid[leg] = 1'b1;
        pos.legs[leg].security = u.legs[leg].security;
      end
    end
    return pos;
  endfunction

  // Self-trade terms of an issued unit, on the legs that the share terms mark valid
  function automatic stp_lane_t stp_of(unit_t u, pos_lane_t pos);
    stp_lane_t stp;
    stp = stp_lane_t'({filler.next64(), filler.next64(), filler.next64(), filler.next64()});
    stp.valid = pos.valid;
    for (int leg = 0; leg < LegMax; leg++) begin
      if (pos.valid[leg]) begin
        stp.legs[leg].instrument = u.legs[leg].instrument;
        stp.legs[leg].sell = u.legs[leg].sell;
        stp.legs[leg].price = u.legs[leg].price;
      end
    end
    return stp;
  endfunction

  // Level that the leg record holds for leg j of a group: the reference chosen at the commit
  // and the leg's instrument
  function automatic leg_stp_t stp_of_leg(unit_t u, int j);
    leg_stp_t level;
    level.held = u.stp.legs[j].held;
    level.slot = u.stp.legs[j].slot;
    level.instrument = u.legs[j].instrument;
    return level;
  endfunction

  // Check the securities of a group's order half at its commit
  function automatic void check_order_write(unit_t u);
    logic [SecWidth-1:0] want;
    string tally;
    if (!leg_order.valid) begin
      fail($sformatf("group ID %h: no order write at its commit", u.iss.id));
      return;
    end
    for (int leg = 0; leg < LegMax; leg++) begin
      leg_stp_t level;
      want = (leg < int'(u.grp.tokens)) ? u.legs[leg].security : '0;
      if (leg_order.order.securities[leg] != want) begin
        fail($sformatf(
             "group ID %h: order write leg %0d security %0d, expected %0d",
             u.iss.id,
             leg,
             leg_order.order.securities[leg],
             want
             ));
      end
      level = (leg < int'(u.grp.tokens)) ? stp_of_leg(u, leg) : '0;
      if (leg_order.order.stp[leg] !== level) begin
        fail($sformatf(
             "group ID %h: order write leg %0d level %p, expected %p",
             u.iss.id,
             leg,
             leg_order.order.stp[leg],
             level
             ));
      end
    end
    tally = u.stp.legs[0].held ? "held" : "free";
    stp_seen[$sformatf("write_%0d_legs_%s", u.grp.tokens, tally)]++;
  endfunction

  // Check the levels of a group's record as the report sees it in R + 8, against the open
  // entry after every commit up to R + 7
  function automatic void check_record_levels(report_t r);
    entry_t e;
    if (!open.exists(r.rpt.id) || !open[r.rpt.id].group) return;
    e = open[r.rpt.id];
    for (int leg = 0; leg < LegMax; leg++) begin
      if (leg_rsp.order.stp[leg] !== e.stp[leg]) begin
        fail($sformatf(
             "report on ID %h: record leg %0d level %p, expected %p",
             r.rpt.id,
             leg,
             leg_rsp.order.stp[leg],
             e.stp[leg]
             ));
      end
    end
    stp_seen["record_read"]++;
  endfunction

  // Drive and check one cycle
  task automatic step();
    longint t = cycle;

    // Free records seen from this cycle
    if (frees_due.exists(t)) begin
      free_now += frees_due[t];
      frees_due.delete(t);
    end

    // Issue, lane result, report and bank response of this cycle
    iss_valid = planned.exists(t);
    iss = iss_valid ? planned[t].iss : ord_iss_t'(filler.next64());
    grp_iss = iss_valid ? planned[t].grp : '0;
    iss_lane_valid = planned.exists(t - LaneOffset);
    iss_lane = iss_lane_valid ? planned[t-LaneOffset].lane : lane_res_t'(filler.next64());
    iss_pos_valid = planned.exists(t - PosOffset);
    iss_pos = iss_pos_valid ? pos_of(planned[t-PosOffset]) : pos_lane_t'(filler.next64());
    iss_stp_valid = iss_pos_valid;
    iss_stp = iss_stp_valid ? stp_of(planned[t-PosOffset], iss_pos) :
        stp_lane_t'({filler.next64(), filler.next64()});
    rpt_valid = reports.exists(t);
    rpt = rpt_valid ? reports[t].rpt : rpt_iss_t'(filler.next64());
    rpt_leg = rpt_valid ? reports[t].leg : RptLegWidth'(filler.next32());
    for (int leg = 0; leg < LegMax - 1; leg++) begin
      bank_rsp.legs[leg] = leg_terms_t'(filler.next64());
    end
    if (planned.exists(t - IssueToCommit) && planned[t-IssueToCommit].grp.group) begin
      unit_t u = planned[t-IssueToCommit];
      for (int leg = 0; leg < LegMax - 1; leg++) begin
        bank_rsp.legs[leg].sell = u.legs[leg].sell;
        bank_rsp.legs[leg].tick = u.legs[leg].tick;
        bank_rsp.legs[leg].unit_notional = u.legs[leg].unit_notional;
        bank_rsp.legs[leg].qty = u.legs[leg].qty;
      end
    end
    commit_valid = planned.exists(t - IssueToCommit);
    commit_accept = filler.range(1);
    stp_commit = commit_valid ? planned[t-IssueToCommit].stp :
        stp_commit_t'({filler.next64(), filler.next64()});
    #0.1;

    // Bank request for the group that commits next cycle
    if (planned.exists(t - IssueToCommit + 1) && planned[t-IssueToCommit+1].grp.group) begin
      unit_t u = planned[t-IssueToCommit+1];
      if (!bank_req.valid || bank_req.lane != u.iss.lane || bank_req.bank != u.grp.bank) begin
        fail($sformatf(
             "bank request %p, expected lane %0d bank %0d", bank_req, u.iss.lane, u.grp.bank));
      end
    end else if (bank_req.valid) begin
      fail("bank request without a group");
    end

    // Free records as this cycle's group commit counts them
    if (int'(free_count) != free_now) begin
      fail($sformatf("LEG_FREE %0d, expected %0d", free_count, free_now));
    end

    // Levels of the record a report reads, a cycle before its commit
    if (reports.exists(t - MergeToCommit + 1)) check_record_levels(reports[t-MergeToCommit+1]);

    // The report commits first
    if (reports.exists(t - MergeToCommit)) begin
      expected[t-MergeToCommit] = model_report(reports[t-MergeToCommit], t);
    end

    // Then the order
    if (commit_valid) begin
      unit_t u = planned[t-IssueToCommit];
      int oid_expect;
      int leg_expect;
      if (u.grp.group) check_order_write(u);
      model_order(u, t, oid_expect, leg_expect);
      oid_reason_seen[oid_expect]++;
      leg_reason_seen[leg_expect]++;
      if (u.expect_oid != NoDirection &&
          (oid_expect != u.expect_oid || leg_expect != u.expect_leg)) begin
        fail($sformatf(
             "kind %0d ID %h: model reasons %0d %0d, directed %0d %0d",
             u.iss.kind,
             u.iss.id,
             oid_expect,
             leg_expect,
             u.expect_oid,
             u.expect_leg
             ));
      end
      if (oid_reason != ReasonWidth'(oid_expect) || leg_reason != ReasonWidth'(leg_expect)) begin
        fail($sformatf(
             "kind %0d group %0d ID %h: reasons %0d %0d, expected %0d %0d",
             u.iss.kind,
             u.grp.group,
             u.iss.id,
             oid_reason,
             leg_reason,
             oid_expect,
             leg_expect
             ));
      end
      commit_accept = (oid_expect == RSN_NONE) && (leg_expect == RSN_NONE);
      planned.delete(t - IssueToCommit);
    end else if (leg_reason != '0) begin
      fail($sformatf("leg reason %0d without a group commit", leg_reason));
    end

    // Report result
    if (reports.exists(t - MergeToResult)) begin
      check_result(reports[t-MergeToResult], expected[t-MergeToResult]);
      expected.delete(t - MergeToResult);
      reports.delete(t - MergeToResult);
    end else if (rpt_res_valid) begin
      fail("report result without a report");
    end

    @(posedge clk);
    #0.2;
    cycle++;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog");
  endtask

  task automatic run_to(longint t);
    while (cycle <= t) step();
  endtask

  task automatic settle();
    run_to(last_event + 2);
  endtask

  // Directed steps
  logic [IdWidth-1:0] group_id  [8];
  logic [IdWidth-1:0] single_id;

  task automatic inserts_and_duplicates();
    longint base = cycle + 2;
    $display("tb_mrg_leg: group inserts, duplicates and requests on groups");
    for (int k = 0; k < 8; k++) group_id[k] = new_id();
    single_id = new_id();

    // Four group commits in consecutive cycles
    add_group(base + 0, group_id[0], 2, RSN_NONE, RSN_NONE);
    add_group(base + 1, group_id[1], 3, RSN_NONE, RSN_NONE);
    add_group(base + 2, group_id[2], 4, RSN_NONE, RSN_NONE);
    add_group(base + 3, group_id[3], 2, RSN_NONE, RSN_NONE);
    add_order(base + 4, KIND_NEW, single_id, RSN_NONE);

    // Duplicates both ways, and a group against one committed the cycle before
    add_group(base + 5, group_id[0], 3, RSN_DUPLICATE, RSN_NONE);
    add_order(base + 6, KIND_NEW, group_id[1], RSN_DUPLICATE);
    add_group(base + 7, single_id, 2, RSN_DUPLICATE, RSN_NONE);
    add_group(base + 8, group_id[4], 4, RSN_NONE, RSN_NONE);
    add_group(base + 9, group_id[4], 2, RSN_DUPLICATE, RSN_NONE);

    // Replace and cancel of a group
    add_order(base + 10, KIND_REPLACE, group_id[2], RSN_GROUP_REPLACE);
    add_order(base + 11, KIND_CANCEL, group_id[3], RSN_NONE);
    add_order(base + 12, KIND_CANCEL, group_id[3], RSN_PENDING);
    add_order(base + 13, KIND_CANCEL, new_id(), RSN_UNKNOWN_ORDER);
    add_order(base + 14, KIND_REPLACE, new_id(), RSN_UNKNOWN_ORDER);

    // Reports for group 0 committing at every offset from its commit, the first in the
    // same cycle and so before it
    add_report(base + 0, RPT_ACK, group_id[0], 0, 0, RPT_OUT_UNKNOWN);
    for (int offset = 1; offset <= 8; offset++) begin
      add_report(base + offset, RPT_PARTIAL, group_id[0], offset % 2, 3, RPT_OUT_APPLIED);
    end

    // Group 4 commits while its reports are in flight
    add_report(base + 9, RPT_PARTIAL, group_id[4], 3, 5, RPT_OUT_APPLIED);
    add_report(base + 10, RPT_PARTIAL, group_id[4], 3, 5, RPT_OUT_APPLIED);
    add_report(base + 11, RPT_ACK, group_id[4], 0, 0, RPT_OUT_UNEXPECTED);
    settle();
  endtask

  task automatic fills_and_cancels();
    longint base = cycle + 2;
    int q0 = open[group_id[0]].remaining[0];
    int q1 = open[group_id[0]].remaining[1];
    $display("tb_mrg_leg: fills per leg, overfills, short full fills and cancels");

    // Group 0: overfill leg 1, short full fill of leg 0, then rejected steps and the close
    add_report(base + 0, RPT_ACK, group_id[0], 0, 0, RPT_OUT_UNEXPECTED);
    add_report(base + 1, RPT_PARTIAL, group_id[0], 1, q1 + 100, RPT_OUT_APPLIED);
    add_report(base + 2, RPT_FILL, group_id[0], 0, (q0 > 1) ? q0 / 2 : 1, RPT_OUT_APPLIED);
    add_report(base + 3, RPT_PARTIAL, group_id[0], 0, 1, RPT_OUT_UNEXPECTED);
    add_report(base + 4, RPT_FILL, group_id[0], 2, 1, RPT_OUT_UNEXPECTED);
    add_report(base + 5, RPT_FILL, group_id[0], 200, 1, RPT_OUT_UNEXPECTED);
    add_report(base + 6, RPT_REPLACED, group_id[0], 0, 0, RPT_OUT_UNEXPECTED);
    add_report(base + 7, RPT_REJECTED, group_id[0], 0, 0, RPT_OUT_UNEXPECTED, KIND_REPLACE);
    add_report(base + 8, RPT_FILL, group_id[0], 1, 7, RPT_OUT_APPLIED);
    add_report(base + 9, RPT_ACK, group_id[0], 0, 0, RPT_OUT_UNKNOWN);

    // Group 1: cancel after partial fills
    add_report(base + 10, RPT_PARTIAL, group_id[1], 2, 4, RPT_OUT_APPLIED);
    add_report(base + 11, RPT_PARTIAL, group_id[1], 0, 9, RPT_OUT_APPLIED);
    add_report(base + 12, RPT_CANCELLED, group_id[1], 3, 0, RPT_OUT_APPLIED);

    // Group 3 has a cancel pending
    add_report(base + 13, RPT_PARTIAL, group_id[3], 0, 2, RPT_OUT_APPLIED);
    add_report(base + 14, RPT_REJECTED, group_id[3], 0, 0, RPT_OUT_APPLIED, KIND_CANCEL);
    add_report(base + 15, RPT_REJECTED, group_id[3], 0, 0, RPT_OUT_UNEXPECTED, KIND_CANCEL);
    add_order(base + 16, KIND_CANCEL, group_id[3], RSN_NONE);
    add_report(base + 30, RPT_CANCELLED, group_id[3], 0, 0, RPT_OUT_APPLIED);

    // Group 2: rejected new request
    add_report(base + 16, RPT_REJECTED, group_id[2], 0, 0, RPT_OUT_APPLIED, KIND_NEW);

    // Group 4: fills back to back on one leg, then full fills of every leg
    add_report(base + 17, RPT_REJECTED, group_id[4], 0, 0, RPT_OUT_UNEXPECTED, KIND_NEW);
    add_report(base + 18, RPT_PARTIAL, group_id[4], 1, 1, RPT_OUT_APPLIED);
    add_report(base + 19, RPT_PARTIAL, group_id[4], 1, 2, RPT_OUT_APPLIED);
    add_report(base + 20, RPT_PARTIAL, group_id[4], 1, 3, RPT_OUT_APPLIED);
    add_report(base + 21, RPT_FILL, group_id[4], 1, 1, RPT_OUT_APPLIED);
    add_report(base + 22, RPT_FILL, group_id[4], 0, 1, RPT_OUT_APPLIED);
    add_report(base + 23, RPT_FILL, group_id[4], 3, 1, RPT_OUT_APPLIED);
    add_report(base + 24, RPT_FILL, group_id[4], 1, 1, RPT_OUT_UNEXPECTED);
    add_report(base + 25, RPT_FILL, group_id[4], 2, 1, RPT_OUT_APPLIED);
    add_report(base + 26, RPT_ACK, group_id[4], 0, 0, RPT_OUT_UNKNOWN);
    settle();
    if (open.exists(
            group_id[0]
        ) || open.exists(
            group_id[1]
        ) || open.exists(
            group_id[2]
        ) || open.exists(
            group_id[3]
        ) || open.exists(
            group_id[4]
        )) begin
      fail("model left a directed group open");
    end
  endtask

  // Take every free record, then free one and watch the R + 12 rule
  task automatic group_full();
    longint base = cycle + 2;
    int take = free_now;
    logic [IdWidth-1:0] taken[$];
    logic [IdWidth-1:0] late_id;
    longint merge;
    $display("tb_mrg_leg: taking all %0d free records", take);

    for (int k = 0; k < take; k++) begin
      logic [IdWidth-1:0] id = new_id();
      taken.push_back(id);
      add_group(base + k, id, 2 + (k % 3), RSN_NONE, RSN_NONE);
    end
    add_group(base + take, new_id(), 2, RSN_NONE, RSN_GROUP_FULL);
    settle();
    if (free_now != 0) fail($sformatf("model has %0d free records after the fill", free_now));

    // Fill part of the group whose record comes back, then cancel it
    $display("tb_mrg_leg: GROUP_FULL recovery at R + 12");
    base = cycle + 2;
    add_report(base, RPT_PARTIAL, taken[0], 0, 1, RPT_OUT_APPLIED);
    add_report(base + 1, RPT_PARTIAL, taken[0], 1, 2, RPT_OUT_APPLIED);
    merge = base + 2;
    add_report(merge, RPT_CANCELLED, taken[0], 0, 0, RPT_OUT_APPLIED);

    // Commits in R + 10 and R + 11 are full, R + 12 takes the record, R + 13 is full again
    add_group(merge + 10 - IssueToCommit, new_id(), 2, RSN_NONE, RSN_GROUP_FULL);
    add_group(merge + 11 - IssueToCommit, new_id(), 3, RSN_NONE, RSN_GROUP_FULL);
    late_id = new_id();
    add_group(merge + 12 - IssueToCommit, late_id, 4, RSN_NONE, RSN_NONE);
    add_group(merge + 13 - IssueToCommit, new_id(), 2, RSN_NONE, RSN_GROUP_FULL);

    // The new occupant's fills start from its own quantities
    add_report(merge + 4, RPT_PARTIAL, late_id, 0, 1, RPT_OUT_APPLIED);
    add_report(merge + 5, RPT_PARTIAL, late_id, 1, 2000, RPT_OUT_APPLIED);
    add_report(merge + 6, RPT_PARTIAL, late_id, 2, 5, RPT_OUT_APPLIED);
    settle();

    // Two records back in consecutive cycles feed two consecutive commits
    base = cycle + 2;
    add_report(base, RPT_FILL, taken[1], 0, 1, RPT_OUT_APPLIED);
    add_report(base + 1, RPT_FILL, taken[1], 1, 1);
    add_report(base + 2, RPT_CANCELLED, taken[2], 0, 0, RPT_OUT_APPLIED);
    add_report(base + 3, RPT_REJECTED, taken[3], 0, 0, RPT_OUT_APPLIED, KIND_NEW);
    add_group(base + 14 - IssueToCommit, new_id(), 2, RSN_NONE, RSN_NONE);
    add_group(base + 15 - IssueToCommit, new_id(), 3, RSN_NONE, RSN_NONE);
    add_group(base + 16 - IssueToCommit, new_id(), 4, RSN_NONE, RSN_GROUP_FULL);
    settle();
  endtask

  // Fill the sixteen candidate slots of one set of IDs with groups
  task automatic table_full();
    longint base = cycle + 2;
    logic [IdWidth-1:0] ids[$];
    longint merge;
    $display("tb_mrg_leg: TABLE_FULL for groups on IDs sharing every candidate set");
    colliding_ids(SetBits, rng.next64(), Candidates + 3, ids);
    foreach (ids[k]) crafted[ids[k]] = 1'b1;
    for (int k = 0; k < Candidates; k++)
      add_group(base + k, ids[k], 2 + (k % 3), RSN_NONE, RSN_NONE);
    add_group(base + Candidates, ids[Candidates], 3, RSN_TABLE_FULL, RSN_NONE);
    add_order(base + Candidates + 1, KIND_NEW, ids[Candidates+1], RSN_TABLE_FULL);
    add_group(base + Candidates + 2, ids[2], 2, RSN_DUPLICATE, RSN_NONE);

    // A group closed by a report frees its slot for a group that commits with the report
    // or later, and not for one that commits the cycle before
    merge = base + Candidates + 4;
    add_report(merge, RPT_CANCELLED, ids[5], 0, 0, RPT_OUT_APPLIED);
    add_group(merge + MergeToCommit - 1 - IssueToCommit, ids[Candidates], 4, RSN_TABLE_FULL,
              RSN_NONE);
    add_group(merge + MergeToCommit - IssueToCommit, ids[Candidates+2], 4, RSN_NONE, RSN_NONE);
    settle();
  endtask

  // Random traffic on groups, with every report type and every offset from a commit
  task automatic random_traffic();
    longint base = cycle + 2;
    logic [IdWidth-1:0] ids[$];
    $display("tb_mrg_leg: %0d random units with reports", RandomUnits);
    for (int k = 0; k < RandomUnits; k++) begin
      longint t = base + k;
      int pick = rng.range(0, 99);
      logic [IdWidth-1:0] id = (ids.size() > 0 && rng.range(
          0, 3
      ) != 0) ? ids[rng.range(
          0, ids.size()-1
      )] : new_id();
      if (pick < 40) begin
        add_group(t, id, rng.range(LegMin, LegMax));
        ids.push_back(id);
      end else if (pick < 50) begin
        add_order(t, KIND_CANCEL, id);
      end else if (pick < 55) begin
        add_order(t, KIND_REPLACE, id);
      end
      if (ids.size() > 0 && rng.range(0, 9) < 7) begin
        logic [IdWidth-1:0] target = ids[rng.range(0, ids.size()-1)];
        int kind = rng.range(0, 99);
        int leg = (rng.range(0, 9) == 0) ? rng.range(4, 255) : rng.range(0, 3);
        if (kind < 45) add_report(t, RPT_PARTIAL, target, leg, rng.range(1, 400));
        else if (kind < 75) add_report(t, RPT_FILL, target, leg, rng.range(1, 400));
        else if (kind < 82) add_report(t, RPT_ACK, target);
        else if (kind < 88) add_report(t, RPT_CANCELLED, target);
        else if (kind < 92) add_report(t, RPT_REJECTED, target, 0, 0, NoDirection, KIND_NEW);
        else if (kind < 96) add_report(t, RPT_REJECTED, target, 0, 0, NoDirection, KIND_CANCEL);
        else add_report(t, RPT_REPLACED, target);
      end
      if (ids.size() > 64) void'(ids.pop_front());
    end
    settle();
  endtask

  // Close every open group and see every record come back
  task automatic drain();
    longint t = cycle + 2;
    $display("tb_mrg_leg: cancelling the %0d open entries", open.size());
    foreach (open[id]) begin
      add_report(t, RPT_CANCELLED, id, 0, 0, RPT_OUT_APPLIED);
      t++;
    end
    settle();
    run_to(cycle + 4);
    if (free_now != Records || int'(free_count) != Records) begin
      fail($sformatf(
           "LEG_FREE %0d after the drain, model %0d, expected %0d", free_count, free_now, Records));
    end
  endtask

  initial begin
    cycle = 0;
    last_event = 0;
    errors = 0;
    free_now = 0;
    groups_accepted = 0;
    groups_freed = 0;
    for (int lane = 0; lane < Lanes; lane++) bank_next[lane] = 1'b0;
    iss_valid = 1'b0;
    rpt_valid = 1'b0;
    commit_valid = 1'b0;
    commit_accept = 1'b0;
    iss = '0;
    grp_iss = '0;
    iss_lane_valid = 1'b0;
    iss_lane = '0;
    iss_pos_valid = 1'b0;
    iss_pos = '0;
    iss_stp_valid = 1'b0;
    iss_stp = '0;
    stp_commit = '0;
    rpt = '0;
    rpt_leg = '0;
    bank_rsp = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #0.2 rst_n = 1'b1;

    $display("tb_mrg_leg: %0d leg records, waiting for the initialization", Records);
    while (!(oid_init_done && leg_init_done)) begin
      if (int'(free_count) != 0) fail("LEG_FREE before the initialization ends");
      @(posedge clk);
      #0.2;
    end
    free_now = Records;

    inserts_and_duplicates();
    fills_and_cancels();
    group_full();
    drain();
    table_full();
    drain();
    random_traffic();
    drain();

    $display("tb_mrg_leg: %0d groups accepted, %0d records freed", groups_accepted, groups_freed);
    foreach (oid_reason_seen[code]) begin
      $display("tb_mrg_leg: table reason %0d seen %0d times", code, oid_reason_seen[code]);
    end
    foreach (leg_reason_seen[code]) begin
      $display("tb_mrg_leg: leg reason %0d seen %0d times", code, leg_reason_seen[code]);
    end
    foreach (outcome_seen[name]) begin
      $display("tb_mrg_leg: report type/outcome %s seen %0d times", name, outcome_seen[name]);
    end
    foreach (stp_seen[name]) begin
      $display("tb_mrg_leg: levels %s seen %0d times", name, stp_seen[name]);
    end
    for (int count = LegMin; count <= LegMax; count++) begin
      string held;
      string free;
      held = $sformatf("write_%0d_legs_held", count);
      free = $sformatf("write_%0d_legs_free", count);
      if (stp_seen[held] < 10 || stp_seen[free] < 5) begin
        fail($sformatf("too few group writes of %0d legs with and without levels", count));
      end
    end
    if (stp_seen["record_read"] < 500) fail("too few reports read the levels of a record");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
