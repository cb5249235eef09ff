// Open-order table testbench

`timescale 1ns / 1ps

module tb_mrg_oid
  import mrg_pkg::*;
  import tb_mrg_oid_ref_pkg::*;
  import tb_mrg_rng_pkg::*;
#(
    parameter bit LargeBuild = 1'b0
);

  localparam mrg_cfg_t CFG = LargeBuild ? CFG_LARGE : CFG_SMALL;

  // Stimulus, and the values the cycle process draws
  tb_mrg_rng rng = new(0);
  tb_mrg_rng filler = new(1);
  localparam int SetBits = $clog2(CFG.oid_sets);
  localparam longint WatchdogCycles = 500000;
  localparam int MaxErrors = 10;
  localparam int IssueToCommit = CommitOffset;
  localparam int MergeToCommit = RptCommitOffset;
  localparam int MergeToResult = RptResultOffset;
  localparam int LaneOffset = LaneResultOffset;
  localparam int LookOffset = OidLookupOffset;
  localparam int PosOffset = PosIssueOffset;
  localparam int Securities = CFG.securities;
  localparam int Lead = 12;
  localparam int CollidingIds = 20;
  localparam int FillOrders = CFG.open_orders;
  localparam int RandomCycles = 12000;
  localparam int Records = CFG.leg_records;
  localparam int HeldPercent = 75;
  localparam int GroupPercent = 15;

  // Scheduled order with its lane result, its level reference and, for a group, the order
  // half of its leg record
  typedef struct {
    ord_iss_t            iss;
    lane_res_t           lane;
    logic [SecWidth-1:0] security;
    bit                  veto;
    int                  directed;
    stp_ref_t            reference;
    bit                  group;
    leg_order_t          record;
  } order_t;

  logic                             clk;
  logic                             rst_n;
  logic                             init_done;
  logic                             iss_valid;
  ord_iss_t                         iss;
  logic                             iss_lane_valid;
  lane_res_t                        iss_lane;
  logic                             iss_pos_valid;
  pos_lane_t                        iss_pos;
  logic                             look_valid;
  oid_look_t                        look;
  logic           [ReasonWidth-1:0] reason;
  logic                             commit_valid;
  logic                             commit_accept;
  logic                             rpt_valid;
  rpt_iss_t                         rpt;
  logic                             rpt_res_valid;
  oid_rpt_res_t                     rpt_res;
  stp_commit_t                      stp_commit;
  logic                             stp_rel_valid;
  stp_amt_t                         stp_rel;

  // Group ports, driven as the leg table would
  grp_iss_t                         grp_iss;
  leg_alloc_t                       leg_alloc;
  leg_order_wr_t                    leg_order;
  logic           [RptLegWidth-1:0] rpt_leg;
  leg_rpt_rsp_t                     leg_rsp;
  // verilator lint_off UNUSEDSIGNAL
  logic                             leg_req_valid;
  leg_rpt_req_t                     leg_req;
  leg_report_wr_t                   leg_wr;
  // verilator lint_on UNUSEDSIGNAL
  grp_rpt_res_t                     grp_res;

  mrg_oid #(
      .CFG      (CFG),
      .iss_t    (ord_iss_t),
      .lane_t   (lane_res_t),
      .look_t   (oid_look_t),
      .rpt_t    (rpt_iss_t),
      .rpt_res_t(oid_rpt_res_t)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done_o     (init_done),
      .iss_valid_i     (iss_valid),
      .iss_i           (iss),
      .iss_lane_valid_i(iss_lane_valid),
      .iss_lane_i      (iss_lane),
      .iss_pos_valid_i (iss_pos_valid),
      .iss_pos_i       (iss_pos),
      .look_valid_o    (look_valid),
      .look_o          (look),
      .reason_o        (reason),
      .commit_valid_i  (commit_valid),
      .commit_accept_i (commit_accept),
      .stp_commit_i    (stp_commit),
      .rpt_valid_i     (rpt_valid),
      .rpt_i           (rpt),
      .rpt_res_valid_o (rpt_res_valid),
      .rpt_res_o       (rpt_res),
      .stp_rel_valid_o (stp_rel_valid),
      .stp_rel_o       (stp_rel),
      .grp_iss_i       (grp_iss),
      .leg_alloc_i     (leg_alloc),
      .leg_order_i     (leg_order),
      .rpt_leg_i       (rpt_leg),
      .leg_req_valid_o (leg_req_valid),
      .leg_req_o       (leg_req),
      .leg_rsp_i       (leg_rsp),
      .leg_wr_o        (leg_wr),
      .grp_res_o       (grp_res)
  );

  // Clock, 2.56 ns
  initial begin
    clk = 1'b0;
    forever #1.28 clk = !clk;
  end

  // Schedules keyed by issue or merge cycle
  order_t                         orders             [longint];
  rpt_iss_t                       reports            [longint];
  logic         [RptLegWidth-1:0] report_legs        [longint];
  int                             removes_directed   [longint];
  look_t                          look_expected      [longint];
  oid_rpt_res_t                   rpt_expected       [longint];
  bit                             group_expected     [longint];
  grp_rpt_res_t                   grp_expected       [longint];
  stp_amt_t                       stp_expected       [longint];
  int                             count_expected     [longint];

  // Leg records, handed out from the front and returned to the back
  int                             free_records       [               $];
  bit                             record_generation  [int];
  longint                         cycle;
  longint                         last_event;
  bit                             running;
  int                             errors;
  oid_ref                         model;

  // Coverage tallies
  int                             reason_seen        [GroupReasonCount];
  int                             outcome_seen       [string];
  int                             accepted;
  int                             security_mismatch;
  int                             table_full_in_fill;
  bit                             in_fill;
  int                             stp_seen           [string];

  // Report an error and stop after too many
  function automatic void fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
    if (errors >= MaxErrors) $fatal(1, "too many errors");
  endfunction

  // Tally a report by type and outcome
  function automatic string report_name(rpt_iss_t r);
    string name;
    case (r.rtype)
      RPT_ACK: name = "ack";
      RPT_PARTIAL: name = "partial";
      RPT_FILL: name = "fill";
      RPT_CANCELLED: name = "cancelled";
      RPT_REPLACED: name = "replaced";
      RPT_REJECTED: name = $sformatf("reject%0d", r.rej_kind);
      default: name = "other";
    endcase
    return name;
  endfunction

  // Share terms of an issued order as the serializer presents them, leg 0 for a new order or
  // replace, every leg for a group and no leg for the rest. The other fields carry filler.
  function automatic pos_lane_t pos_of(order_t o);
    pos_lane_t pos;
    pos.valid = '0;
    for (int leg = 0; leg < LegMax; leg++) begin
      pos.legs[leg] = pos_leg_t'({filler.next64(), filler.next64(), filler.next64()});
    end
    if (o.group) begin
      for (int leg = 0; leg < int'(o.record.count); leg++) begin
        pos.valid[leg] = 1'b1;
        pos.legs[leg].security = o.record.securities[leg];
      end
    end else if (o.iss.kind == KIND_NEW || o.iss.kind == KIND_REPLACE) begin
      pos.valid[0] = 1'b1;
      pos.legs[0].security = o.security;
    end
    return pos;
  endfunction

  // Filler for the wide records
  function automatic logic [1023:0] filler_bits();
    logic [1023:0] bits;
    for (int word = 0; word < 16; word++) bits[word*64+:64] = filler.next64();
    return bits;
  endfunction

  // References of a commit as the level table presents them: leg 0 for a new order or
  // replace, leg j in bank j for a group, and none held for the rest
  function automatic stp_commit_t stp_commit_of(order_t o);
    stp_commit_t commit = stp_commit_t'(filler.next64());
    for (int leg = 0; leg < LegMax; leg++) commit.legs[leg].held = 1'b0;
    if (o.group) begin
      for (int leg = 0; leg < int'(o.record.count); leg++) begin
        commit.legs[leg].held = o.record.stp[leg].held;
        commit.legs[leg].bank = StpBankWidth'(leg);
        commit.legs[leg].slot = o.record.stp[leg].slot;
      end
    end else if (o.iss.kind == KIND_NEW || o.iss.kind == KIND_REPLACE) begin
      commit.legs[0] = o.reference;
    end
    return commit;
  endfunction

  // Number of references a removal takes away
  function automatic int removal_total(stp_amt_t removal);
    int total = 0;
    for (int bank = 0; bank < StpBanks; bank++) begin
      for (int slot = 0; slot < StpBankSlots; slot++)
      total += int'(removal.banks[bank].amount[slot]);
    end
    return total;
  endfunction

  // A replace whose target differs from it only in the security
  function automatic bit security_alone(order_t o);
    entry_t e = model.open[o.iss.id];
    return e.sell == o.iss.sell && e.account == o.iss.account &&
        e.instrument == o.iss.instrument && e.security != o.security;
  endfunction

  // Probe the insert write against the model's choice of bank, set and way
  task automatic check_insert(logic [IdWidth-1:0] id);
    entry_t e = model.open[id];
    int slot = e.bank * Ways + e.way;
    #0.1;
    if (!u_dut.order_wr.valid || !u_dut.order_wr.insert || u_dut.order_wr.slot != slot ||
        u_dut.order_wr.set != e.set) begin
      fail($sformatf(
           "insert of ID %h into slot %0d set %0d, expected slot %0d set %0d",
           id,
           u_dut.order_wr.slot,
           u_dut.order_wr.set,
           slot,
           e.set
           ));
    end
  endtask

  // Compare a group's report result with the fields that the group rules define
  function automatic void check_group_result(rpt_iss_t r, oid_rpt_res_t e, grp_rpt_res_t g,
                                             int count);
    bit ok = rpt_res_valid && grp_res.group && rpt_res.outcome == e.outcome &&
        rpt_res.account == e.account && rpt_res.fill_price == e.fill_price &&
        rpt_res.fill_qty == e.fill_qty && rpt_res.is_fill == e.is_fill;
    if (e.is_fill) begin
      ok &= rpt_res.sell == e.sell && rpt_res.tick == e.tick && rpt_res.security == e.security;
    end
    for (int leg = 0; leg < LegMax; leg++) begin
      ok &= grp_res.legs[leg].released_qty == g.legs[leg].released_qty;
      if (leg < count) begin
        ok &= grp_res.legs[leg].sell == g.legs[leg].sell &&
            grp_res.legs[leg].unit_notional == g.legs[leg].unit_notional &&
            grp_res.legs[leg].security == g.legs[leg].security;
      end
    end
    if (!ok) begin
      fail($sformatf(
           "group %s report of ID %h: valid %0d result %p group %p, expected %p group %p",
           report_name(
               r
           ),
           r.id,
           rpt_res_valid,
           rpt_res,
           grp_res,
           e,
           g
           ));
    end
  endfunction

  // Compare the removed references bank by bank and tally the cases
  function automatic void check_removal(rpt_iss_t r, stp_amt_t e, bit group, rpt_outcome_e outcome);
    bit ok = 1;
    int banks = 0;
    int total = removal_total(e);
    for (int bank = 0; bank < StpBanks; bank++) begin
      ok &= stp_rel.banks[bank].valid == e.banks[bank].valid;
      if (e.banks[bank].valid) begin
        banks++;
        ok &= stp_rel.banks[bank].instrument == e.banks[bank].instrument &&
            stp_rel.banks[bank].amount == e.banks[bank].amount;
        for (int slot = 0; slot < StpBankSlots; slot++) begin
          if (e.banks[bank].amount[slot] == 2) stp_seen["two from one slot"]++;
        end
      end
    end
    ok &= stp_rel_valid == (banks != 0);
    if (!ok) begin
      fail($sformatf(
           "%s report of ID %h: removal valid %0d %p, expected %p",
           report_name(
               r
           ),
           r.id,
           stp_rel_valid,
           stp_rel,
           e
           ));
    end
    if (outcome == RPT_OUT_APPLIED && total == 0) stp_seen["applied, none removed"]++;
    if (outcome != RPT_OUT_APPLIED) stp_seen["dropped"]++;
    if (!group && total == 1) stp_seen["one term"]++;
    if (!group && total == 2) stp_seen["both terms"]++;
    if (!group && total != 0 && r.rtype == RPT_REPLACED) stp_seen["replaced, old live term"]++;
    if (!group && total != 0 && r.rtype == RPT_REJECTED && r.rej_kind == KIND_REPLACE) begin
      stp_seen["replace reject, pending term"]++;
    end
    if (group && total != 0 && r.rtype == RPT_FILL) stp_seen["group fill, one leg"]++;
    if (group && banks >= 2) stp_seen["group, several banks"]++;
  endfunction

  // Drive and check one cycle
  task automatic step();
    longint t = cycle;
    longint last_stage = t - (MergeToCommit - 1);

    // Inputs of this cycle
    iss_valid = orders.exists(t);
    iss = iss_valid ? orders[t].iss : ord_iss_t'(filler.next32());
    grp_iss = grp_iss_t'(filler.next32());
    if (iss_valid) begin
      grp_iss.group  = orders[t].group;
      grp_iss.tokens = orders[t].group ? orders[t].record.count : LegCountWidth'(1);
    end
    iss_lane_valid = orders.exists(t - LaneOffset);
    iss_lane = iss_lane_valid ? orders[t-LaneOffset].lane : lane_res_t'(filler.next32());
    iss_pos_valid = orders.exists(t - PosOffset);
    iss_pos = iss_pos_valid ? pos_of(orders[t-PosOffset]) : pos_lane_t'(filler.next64());
    rpt_valid = reports.exists(t);
    rpt = rpt_valid ? reports[t] : rpt_iss_t'(filler.next32());
    rpt_leg = rpt_valid ? report_legs[t] : RptLegWidth'(filler.next32());

    // The leg record of a report in its last stage, after every commit before this cycle
    leg_rsp = leg_rpt_rsp_t'(filler_bits());
    if (reports.exists(last_stage) && model.open.exists(reports[last_stage].id)) begin
      if (model.open[reports[last_stage].id].group) begin
        leg_rsp = model.record_of(reports[last_stage].id, report_legs[last_stage]);
      end
    end

    // The lookup reads in the cycle after issue
    if (orders.exists(t - 1)) look_expected[t-1] = model.look(orders[t-1].iss.id);

    // The report commits first
    if (reports.exists(t - MergeToCommit)) begin
      longint merge = t - MergeToCommit;
      rpt_expected[merge]   = model.report(reports[merge], t, report_legs[merge]);
      group_expected[merge] = model.last_group;
      grp_expected[merge]   = model.last_grp;
      stp_expected[merge]   = model.last_removal;
      count_expected[merge] = model.last_count;
      if (model.last_freed >= 0) free_records.push_back(model.last_freed);
      if (removes_directed.exists(
              merge
          ) && removal_total(
              stp_expected[merge]
          ) != removes_directed[merge]) begin
        fail($sformatf(
             "%s report of ID %h: model removes %0d, directed %0d",
             report_name(
                 reports[merge]
             ),
             reports[merge].id,
             removal_total(
                 stp_expected[merge]
             ),
             removes_directed[merge]
             ));
      end
    end

    // Then the order, with the level references and the free leg record of its commit
    commit_valid = orders.exists(t - IssueToCommit);
    commit_accept = filler.range(1);
    stp_commit = stp_commit_t'(filler.next64());
    leg_alloc = leg_alloc_t'(filler.next32());
    leg_order = leg_order_wr_t'(filler_bits());
    if (commit_valid) begin
      order_t o = orders[t-IssueToCommit];
      int expected = model.check(
          o.iss.kind, o.iss.id, o.iss.sell, o.iss.account, o.iss.instrument, o.security, t
      );
      int record = 0;
      bit generation = 0;
      stp_commit = stp_commit_of(o);
      if (o.group) begin
        if (free_records.size() == 0) $fatal(1, "testbench: no free leg record");
        record = free_records[0];
        generation = record_generation.exists(record) ? !record_generation[record] : 1'b1;
        leg_alloc.valid = 1'b1;
        leg_alloc.head.index = LegRecordWidthMax'(record);
        leg_alloc.head.generation = generation;
        leg_order.valid = 1'b1;
        leg_order.index = LegRecordWidthMax'(record);
        leg_order.order = o.record;
        leg_order.order.generation = generation;
      end
      reason_seen[expected]++;
      if (o.directed >= 0 && expected != o.directed) begin
        fail($sformatf(
             "kind %0d ID %h: model reason %0d, directed %0d",
             o.iss.kind,
             o.iss.id,
             expected,
             o.directed
             ));
      end
      if (in_fill && expected == RSN_TABLE_FULL) table_full_in_fill++;
      if (expected == RSN_MISMATCH && security_alone(o)) security_mismatch++;
      if (reason != ReasonWidth'(expected)) begin
        fail($sformatf(
             "kind %0d ID %h: reason %0d, expected %0d", o.iss.kind, o.iss.id, reason, expected));
      end
      commit_accept = (expected == RSN_NONE) && !o.veto;
      if (commit_accept) begin
        accepted++;
        if (o.group) begin
          void'(free_records.pop_front());
          record_generation[record] = generation;
        end
        model.commit(o.iss.kind, o.iss.id, o.iss.sell, o.iss.account, o.iss.instrument, o.security,
                     o.iss.qty, o.lane.unit_notional, o.lane.tick, t, o.reference, o.group,
                     leg_order.order, record);
        if (o.iss.kind == KIND_NEW) check_insert(o.iss.id);
      end
    end else if (reason != '0) begin
      fail($sformatf("reason %0d without a commit", reason));
    end

    // Lookup result, the live terms only for a single order
    if (orders.exists(t - LookOffset)) begin
      look_t e = look_expected[t-LookOffset];
      if (!look_valid || look.hit != e.hit ||
          (e.hit && !e.group && (look.live_qty != e.live_qty || look.live_unit != e.live_unit))) begin
        fail($sformatf(
             "lookup of ID %h: valid %0d hit %0d %0d x %0d, expected hit %0d %0d x %0d",
             orders[t-LookOffset].iss.id,
             look_valid,
             look.hit,
             look.live_qty,
             look.live_unit,
             e.hit,
             e.live_qty,
             e.live_unit
             ));
      end
      look_expected.delete(t - LookOffset);
    end else if (look_valid) begin
      fail("lookup result without an issue");
    end

    // Report result and the references it removes
    if (reports.exists(t - MergeToResult)) begin
      longint merge = t - MergeToResult;
      oid_rpt_res_t e = rpt_expected[merge];
      rpt_iss_t r = reports[merge];
      bit group = group_expected[merge];
      string name = report_name(r);
      if (group) name = {"group ", name};
      outcome_seen[$sformatf("%s/%0d", name, e.outcome)]++;
      if (group) begin
        check_group_result(r, e, grp_expected[merge], count_expected[merge]);
      end else begin
        if (!rpt_res_valid || rpt_res !== e) begin
          fail($sformatf(
               "%s report of ID %h: valid %0d result %p, expected %p",
               report_name(
                   r
               ),
               r.id,
               rpt_res_valid,
               rpt_res,
               e
               ));
        end
        if (grp_res.group)
          fail($sformatf("report of ID %h: group result for a single order", r.id));
      end
      check_removal(r, stp_expected[merge], group, e.outcome);
      rpt_expected.delete(merge);
      group_expected.delete(merge);
      grp_expected.delete(merge);
      stp_expected.delete(merge);
      count_expected.delete(merge);
      removes_directed.delete(merge);
      report_legs.delete(merge);
      reports.delete(merge);
    end else begin
      if (rpt_res_valid) fail("report result without a report");
      if (stp_rel_valid) fail("removal without a report");
    end

    orders.delete(t - IssueToCommit - 1);
  endtask

  // Cycle driver
  initial begin
    cycle = 0;
    running = 0;
    iss_valid = 0;
    iss_lane_valid = 0;
    iss_pos_valid = 0;
    rpt_valid = 0;
    commit_valid = 0;
    commit_accept = 0;
    stp_commit = '0;
    grp_iss = '0;
    leg_alloc = '0;
    leg_order = '0;
    rpt_leg = '0;
    leg_rsp = '0;
    forever begin
      @(posedge clk);
      #0.2;
      cycle++;
      if (running) begin
        step();
      end else begin
        iss_valid = 0;
        iss_lane_valid = 0;
        iss_pos_valid = 0;
        rpt_valid = 0;
        commit_valid = 0;
        commit_accept = 0;
        stp_commit = '0;
      end
    end
  end

  // Watchdog
  initial begin
    wait (cycle >= WatchdogCycles);
    $fatal(1, "watchdog: test still running after %0d cycles", WatchdogCycles);
  end

  // Wait until a given cycle has been driven
  task automatic wait_cycle(longint target);
    while (cycle < target) @(posedge clk);
    #0.5;
  endtask

  // Wait for every scheduled result
  task automatic drain();
    wait_cycle(last_event + 1);
  endtask

  // Security of an instrument before any remap
  function automatic int security_of(int instrument);
    return (instrument * 3 + 1) % Securities;
  endfunction

  // Schedule an order that commits in a given cycle. The security defaults to the instrument's.
  function automatic void order_at(longint commit, ord_kind_e kind, logic [IdWidth-1:0] id,
                                   bit sell = 0, int account = 1, int instrument = 2, int qty = 100,
                                   longint unit = 1000, int tick = 5, bit veto = 0,
                                   int directed = -1, int security = -1, int reference = -1);
    order_t o;
    longint at = commit - IssueToCommit;
    if (at <= cycle || orders.exists(at)) begin
      $fatal(1, "order issue cycle %0d is taken or past (cycle %0d)", at, cycle);
    end
    o.iss = '0;
    o.iss.kind = kind;
    o.iss.sell = sell;
    o.iss.session = SessWidth'(rng.next32());
    o.iss.account = AcctWidth'(account);
    o.iss.instrument = InstrWidth'(instrument);
    o.iss.price = rng.next32();
    o.iss.qty = QtyWidth'(qty);
    o.iss.id = id;
    o.iss.time_ns = rng.next64();
    o.lane = '0;
    o.lane.notional = rng.next64();
    o.lane.unit_notional = UnitWidth'(unit);
    o.lane.tick = TickWidth'(tick);
    o.security = SecWidth'((security < 0) ? security_of(instrument) : security);
    o.veto = veto;
    o.directed = directed;
    o.reference = (reference < 0) ? random_level() : stp_ref_t'(reference);
    o.group = 0;
    o.record = '0;
    orders[at] = o;
    if (at + IssueToCommit + 1 > last_event) last_event = at + IssueToCommit + 1;
  endfunction

  // Level reference of a term, as a code for order_at
  function automatic int level(bit held, int bank, int slot);
    stp_ref_t reference;
    reference.held = held;
    reference.bank = StpBankWidth'(bank);
    reference.slot = StpSlotWidth'(slot);
    return int'(reference);
  endfunction

  function automatic stp_ref_t random_level();
    stp_ref_t reference;
    reference.held = rng.range(99) < HeldPercent;
    reference.bank = StpBankWidth'(rng.range(StpBanks - 1));
    reference.slot = StpSlotWidth'(rng.range(StpBankSlots - 1));
    return reference;
  endfunction

  // Schedule a group of count legs that commits in a given cycle. Bit j of held says whether
  // leg j makes a reference, random when held is negative. Legs past the count carry filler.
  function automatic void group_at(longint commit, logic [IdWidth-1:0] id, int count,
                                   int account = 1, int held = -1, bit veto = 0, int directed = -1);
    order_t o;
    longint at = commit - IssueToCommit;
    if (at <= cycle || orders.exists(at)) begin
      $fatal(1, "group issue cycle %0d is taken or past (cycle %0d)", at, cycle);
    end
    o.iss = '0;
    o.iss.kind = KIND_NEW;
    o.iss.session = SessWidth'(rng.next32());
    o.iss.account = AcctWidth'(account);
    o.iss.instrument = InstrWidth'(rng.range(CFG.instruments - 1));
    o.iss.price = rng.next32();
    o.iss.qty = QtyWidth'(rng.range(1, 1000));
    o.iss.id = id;
    o.iss.time_ns = rng.next64();
    o.lane = lane_res_t'({rng.next64(), rng.next64(), rng.next64()});
    o.security = '0;
    o.veto = veto;
    o.directed = directed;
    o.reference = '0;
    o.group = 1;
    o.record = '0;
    o.record.count = LegCountWidth'(count);
    for (int leg = 0; leg < LegMax; leg++) begin
      o.record.legs[leg].sell = rng.range(1);
      o.record.legs[leg].tick = TickWidth'(rng.range(1, 500));
      o.record.legs[leg].unit_notional = {16'(rng.range(3)), rng.next32()};
      o.record.legs[leg].qty = QtyWidth'(rng.range(1, 1000));
      o.record.securities[leg] = SecWidth'(rng.range(Securities - 1));
      o.record.stp[leg].held = (held < 0) ? rng.range(99) < HeldPercent : held[leg];
      o.record.stp[leg].slot = StpSlotWidth'(rng.range(StpBankSlots - 1));
      o.record.stp[leg].instrument = InstrWidth'(rng.range(CFG.instruments - 1));
    end
    orders[at] = o;
    if (at + IssueToCommit + 1 > last_event) last_event = at + IssueToCommit + 1;
  endfunction

  // Schedule a report that commits in a given cycle
  function automatic void report_at(longint commit, rpt_type_e rtype, logic [IdWidth-1:0] id,
                                    int qty = 10, ord_kind_e rej_kind = KIND_NONE, int leg = -1,
                                    int removes = -1);
    rpt_iss_t r;
    longint   at = commit - MergeToCommit;
    if (at <= cycle || reports.exists(at)) begin
      $fatal(1, "report merge cycle %0d is taken or past (cycle %0d)", at, cycle);
    end
    r.rtype = rtype;
    r.rej_kind = rej_kind;
    r.price = rng.range(1, 100000);
    r.qty = QtyWidth'(qty);
    r.id = id;
    reports[at] = r;
    report_legs[at] = RptLegWidth'((leg < 0) ? rng.range(LegMax) : leg);
    if (removes >= 0) removes_directed[at] = removes;
    if (at + MergeToResult > last_event) last_event = at + MergeToResult;
  endfunction

  // First commit cycle far enough ahead for a new schedule
  function automatic longint ahead();
    return cycle + Lead;
  endfunction

  // Reset and wait for the table to be cleared
  task automatic reset_and_init();
    longint start;
    running = 0;
    rst_n   = 0;
    repeat (3) @(posedge clk);
    #0.3 rst_n = 1;
    orders.delete();
    reports.delete();
    report_legs.delete();
    removes_directed.delete();
    look_expected.delete();
    rpt_expected.delete();
    group_expected.delete();
    grp_expected.delete();
    stp_expected.delete();
    count_expected.delete();
    model.clear();
    free_records.delete();
    for (int record = 0; record < Records; record++) free_records.push_back(record);
    record_generation.delete();
    start = cycle;
    while (!init_done) begin
      @(posedge clk);
      if (cycle - start > CFG.oid_sets + 8) $fatal(1, "initialization did not end");
    end
    $display("init: table cleared in %0d cycles", cycle - start);

    // Issue and merge in the first cycle after the initialization
    last_event = cycle;
    running = 1;
    order_at(cycle + 1 + IssueToCommit, KIND_NEW, 64'h6000_0000_0000_0001);
    report_at(cycle + 1 + MergeToCommit, RPT_ACK, 64'h6000_0000_0000_0001);
    #0.5;
  endtask

  // Lifecycle of single orders, every report in expected and unexpected states
  task automatic test_lifecycle();
    longint c = ahead();
    logic [IdWidth-1:0] a = 64'h1000_0000_0000_0001;
    logic [IdWidth-1:0] b = 64'h1000_0000_0000_0002;
    logic [IdWidth-1:0] d = 64'h1000_0000_0000_0003;
    logic [IdWidth-1:0] e = 64'h1000_0000_0000_0004;
    logic [IdWidth-1:0] f = 64'h1000_0000_0000_0005;
    logic [IdWidth-1:0] g = 64'h1000_0000_0000_0006;
    $display("lifecycle: every report kind in expected and unexpected states");

    // Acknowledge, fill and close
    order_at(c, KIND_NEW, a, 0, 3, 4, 100, 7000);
    report_at(c + 12, RPT_ACK, a);
    report_at(c + 24, RPT_ACK, a);
    report_at(c + 36, RPT_PARTIAL, a, 30);
    report_at(c + 48, RPT_FILL, a, 70);
    report_at(c + 60, RPT_PARTIAL, a, 5);
    report_at(c + 61, RPT_ACK, a);

    // Reject of a new order
    order_at(c + 1, KIND_NEW, b, 1, 4, 5, 50, 900);
    report_at(c + 13, RPT_REJECTED, b, 0, KIND_NEW);
    report_at(c + 25, RPT_REJECTED, b, 0, KIND_NEW);

    // Unexpected reports on a live order, then a replace and a cancel
    order_at(c + 2, KIND_NEW, d, 0, 5, 6, 200, 1234);
    report_at(c + 14, RPT_ACK, d);
    report_at(c + 26, RPT_REJECTED, d, 0, KIND_NEW);
    report_at(c + 38, RPT_REPLACED, d);
    report_at(c + 50, RPT_REJECTED, d, 0, KIND_CANCEL);
    report_at(c + 62, RPT_REJECTED, d, 0, KIND_REPLACE);
    report_at(c + 63, RPT_REJECTED, d, 0, KIND_NONE);
    order_at(c + 80, KIND_REPLACE, d, 0, 5, 6, 150, 2000);
    report_at(c + 92, RPT_PARTIAL, d, 20);
    order_at(c + 104, KIND_REPLACE, d, 0, 5, 6, 120, 2100);
    order_at(c + 105, KIND_CANCEL, d);
    order_at(c + 106, KIND_CANCEL, d);
    report_at(c + 118, RPT_REJECTED, d, 0, KIND_CANCEL);
    report_at(c + 130, RPT_REPLACED, d);
    report_at(c + 142, RPT_REJECTED, d, 0, KIND_REPLACE);
    report_at(c + 143, RPT_REPLACED, d);
    report_at(c + 154, RPT_PARTIAL, d, 1000);
    order_at(c + 166, KIND_CANCEL, d);
    report_at(c + 178, RPT_CANCELLED, d);
    report_at(c + 190, RPT_CANCELLED, d);

    // A fill moves a pending new order to live
    order_at(c + 3, KIND_NEW, e, 1, 6, 7, 80, 300);
    report_at(c + 15, RPT_PARTIAL, e, 10);
    report_at(c + 27, RPT_ACK, e);
    report_at(c + 39, RPT_REJECTED, e, 0, KIND_NEW);

    // Mismatch, pending and unknown targets
    order_at(c + 4, KIND_NEW, f, 0, 7, 8, 60, 500);
    order_at(c + 20, KIND_REPLACE, f, 1, 7, 8, 60, 500);
    order_at(c + 21, KIND_REPLACE, f, 0, 9, 8, 60, 500);
    order_at(c + 22, KIND_REPLACE, f, 0, 7, 9, 60, 500);
    order_at(c + 23, KIND_CANCEL, f, 1, 9, 9);
    order_at(c + 24, KIND_REPLACE, f, 0, 7, 8, 60, 500);
    order_at(c + 25, KIND_CANCEL, g);
    order_at(c + 26, KIND_REPLACE, g);
    order_at(c + 27, KIND_NONE, g, .veto(1));
    order_at(c + 28, KIND_NONE, f);

    // Replace with fills on both terms, saturating, then a dropped replace
    order_at(c + 5, KIND_NEW, g, 1, 8, 9, 40, 100);
    report_at(c + 40, RPT_ACK, g);
    order_at(c + 60, KIND_REPLACE, g, 1, 8, 9, 25, 300);
    report_at(c + 72, RPT_PARTIAL, g, 30);
    report_at(c + 84, RPT_REJECTED, g, 0, KIND_REPLACE);
    order_at(c + 96, KIND_REPLACE, g, 1, 8, 9, 500, 50);
    report_at(c + 108, RPT_PARTIAL, g, 20);
    report_at(c + 120, RPT_REPLACED, g);
    report_at(c + 132, RPT_FILL, g, 480);
    drain();
  endtask

  // Same ID on consecutive new orders, and a new order after its close
  task automatic test_duplicates();
    longint c = ahead();
    $display("duplicates: same ID on consecutive orders");
    for (int gap = 1; gap <= 10; gap++) begin
      logic [IdWidth-1:0] id = 64'h2000_0000_0000_0000 | gap;
      longint base = c + 12 * gap;
      order_at(base, KIND_NEW, id, .veto(gap == 3));
      order_at(base + gap, KIND_NEW, id);
      if (gap < 10) order_at(base + gap + 1, KIND_NEW, id);
    end
    drain();

    // Close and open again in the same cycle and the cycles around it
    c = ahead();
    for (int offset = -1; offset <= 1; offset++) begin
      logic [IdWidth-1:0] id = 64'h2100_0000_0000_0000 | (offset + 2);
      longint base = c + 20 * (offset + 1);
      order_at(base, KIND_NEW, id);
      report_at(base + 12, RPT_CANCELLED, id);
      order_at(base + 12 + offset, KIND_NEW, id, .qty(7), .unit(77),
               .directed(offset < 0 ? RSN_DUPLICATE : RSN_NONE));
      report_at(base + 14, RPT_ACK, id);
      order_at(base + 16, KIND_CANCEL, id);
    end
    drain();
  endtask

  // Orders and reports meeting on one entry
  task automatic test_forwarding();
    longint c;
    logic [IdWidth-1:0] id;
    $display("forwarding: back-to-back commits and same-cycle reports");

    // Order commits back to back on one entry
    c  = ahead();
    id = 64'h3000_0000_0000_0001;
    order_at(c, KIND_NEW, id);
    order_at(c + 1, KIND_CANCEL, id);
    order_at(c + 2, KIND_REPLACE, id);
    order_at(c + 3, KIND_CANCEL, id);
    id = 64'h3000_0000_0000_0002;
    order_at(c + 4, KIND_NEW, id);
    order_at(c + 5, KIND_REPLACE, id, .qty(300));
    order_at(c + 6, KIND_CANCEL, id);
    order_at(c + 7, KIND_REPLACE, id);
    id = 64'h3000_0000_0000_0003;
    order_at(c + 8, KIND_NEW, id, .veto(1));
    order_at(c + 9, KIND_CANCEL, id);
    order_at(c + 10, KIND_NEW, id);
    order_at(c + 11, KIND_REPLACE, id, .veto(1));
    order_at(c + 12, KIND_REPLACE, id);
    drain();

    // Report and order on one entry in the same cycle, the report first
    c  = ahead();
    id = 64'h3100_0000_0000_0001;
    order_at(c, KIND_NEW, id);
    report_at(c, RPT_ACK, id);
    report_at(c + 1, RPT_ACK, id);
    order_at(c + 12, KIND_CANCEL, id, .directed(RSN_NONE));
    report_at(c + 12, RPT_REJECTED, id, 0, KIND_CANCEL);
    report_at(c + 13, RPT_REJECTED, id, 0, KIND_CANCEL);
    order_at(c + 14, KIND_CANCEL, id, .directed(RSN_NONE));
    order_at(c + 26, KIND_REPLACE, id, .qty(40));
    report_at(c + 26, RPT_REPLACED, id);
    report_at(c + 27, RPT_PARTIAL, id, 15);
    report_at(c + 28, RPT_REPLACED, id);
    order_at(c + 29, KIND_REPLACE, id);
    report_at(c + 40, RPT_CANCELLED, id);
    order_at(c + 40, KIND_CANCEL, id, .directed(RSN_UNKNOWN_ORDER));
    order_at(c + 41, KIND_NEW, id, .directed(RSN_NONE));
    report_at(c + 41, RPT_ACK, id);

    // Reports back to back on one entry
    id = 64'h3100_0000_0000_0002;
    order_at(c + 1, KIND_NEW, id, .qty(1000));
    order_at(c + 20, KIND_REPLACE, id, .qty(900), .unit(5));
    for (int k = 0; k < 6; k++) report_at(c + 50 + k, RPT_PARTIAL, id, 100 + k);
    report_at(c + 56, RPT_REPLACED, id);
    report_at(c + 57, RPT_PARTIAL, id, 7);
    report_at(c + 58, RPT_FILL, id, 7);
    report_at(c + 59, RPT_PARTIAL, id, 7);
    drain();
  endtask

  // A report in each cycle around a replace's commit
  task automatic test_busy();
    longint c = ahead();
    $display("busy: reports around the replace window");
    for (int offset = -11; offset <= 2; offset++) begin
      logic [IdWidth-1:0] id = 64'h4000_0000_0000_0000 | (offset + 20);
      longint base = c + 40 * (offset + 11);
      order_at(base, KIND_NEW, id, .qty(500));
      report_at(base + 2, RPT_ACK, id);
      order_at(base + 30, KIND_REPLACE, id, .qty(400),
               .directed(offset >= -int'(BusyWindow) && offset <= 0 ? RSN_BUSY : RSN_NONE));
      report_at(base + 30 + offset, RPT_PARTIAL, id, 3);
    end
    drain();

    // Every cycle of the window, and only the cycles just outside it
    c = ahead();
    for (int pass = 0; pass < 2; pass++) begin
      logic [IdWidth-1:0] id = 64'h4100_0000_0000_0000 | pass;
      longint base = c + 60 * pass;
      order_at(base, KIND_NEW, id, .qty(500));
      order_at(base + 30, KIND_REPLACE, id, .qty(400), .directed(pass == 0 ? RSN_BUSY : RSN_NONE));
      for (int offset = -12; offset <= 1; offset++) begin
        bit in_window = offset >= -int'(BusyWindow) && offset <= 0;
        if (in_window == (pass == 0)) report_at(base + 30 + offset, RPT_PARTIAL, id, 1);
      end
    end
    drain();
  endtask

  // Recorded securities: remaps, replaces committed right after their target, and the widest
  // security of the build
  task automatic test_security();
    longint c = ahead();
    logic [IdWidth-1:0] a = 64'h5000_0000_0000_0001;
    logic [IdWidth-1:0] b = 64'h5000_0000_0000_0002;
    int top = Securities - 1;
    $display("security: remaps, forwarded targets and security %0d", top);

    // A remap of the instrument fails the replace, a cancel still passes
    order_at(c, KIND_NEW, a, 0, 3, 4, 100, 700, .security(top));
    report_at(c + 12, RPT_ACK, a);
    order_at(c + 20, KIND_REPLACE, a, 0, 3, 4, 90, 700, .directed(RSN_MISMATCH), .security(0));
    order_at(c + 21, KIND_REPLACE, a, 0, 3, 4, 80, 700, .directed(RSN_NONE), .security(top));
    report_at(c + 30, RPT_PARTIAL, a, 10);
    report_at(c + 31, RPT_REPLACED, a);
    order_at(c + 40, KIND_REPLACE, a, 0, 3, 4, 60, 700, .directed(RSN_MISMATCH),
             .security(top ^ 1));
    order_at(c + 41, KIND_CANCEL, a, .directed(RSN_NONE), .security(top ^ 1));
    report_at(c + 50, RPT_PARTIAL, a, 5);
    report_at(c + 51, RPT_CANCELLED, a);

    // A second order whose instrument moves between its fill and its replace
    order_at(c + 1, KIND_NEW, b, 1, 5, 6, 40, 300, .security(1));
    report_at(c + 13, RPT_PARTIAL, b, 1);
    order_at(c + 22, KIND_REPLACE, b, 1, 5, 6, 40, 300, .directed(RSN_MISMATCH), .security(2));
    report_at(c + 32, RPT_FILL, b, 39);
    drain();

    // A replace and a report in each cycle after their target's commit, the first eight forwarded
    c = ahead();
    for (int gap = 1; gap <= IssueToCommit; gap++) begin
      logic [IdWidth-1:0] id = 64'h5100_0000_0000_0000 | gap;
      longint base = c + 12 * gap;
      int security = (gap * 5) % Securities;
      order_at(base, KIND_NEW, id, 0, 2, 3, 100, 50, .security(security));
      order_at(base + gap, KIND_REPLACE, id, 0, 2, 3, 90, 50, .directed(RSN_MISMATCH),
               .security(security ^ 1));
      report_at(base + gap, RPT_PARTIAL, id, 1);
    end
    drain();

    // The same with a matching security, which leaves the busy rule to decide
    c = ahead();
    for (int gap = 1; gap <= IssueToCommit; gap++) begin
      logic [IdWidth-1:0] id = 64'h5300_0000_0000_0000 | gap;
      longint base = c + 12 * gap;
      int security = (gap * 7) % Securities;
      order_at(base, KIND_NEW, id, 1, 2, 3, 100, 50, .security(security));
      order_at(base + gap, KIND_REPLACE, id, 1, 2, 3, 90, 50, .security(security));
    end
    drain();
  endtask

  // Seventeen and more IDs with one set in every bank
  task automatic test_collisions();
    logic [IdWidth-1:0] ids[$];
    longint c;
    $display("collisions: %0d IDs crafted to share every bank's set", CollidingIds);
    colliding_ids(SetBits, rng.next64(), CollidingIds, ids);
    foreach (ids[i]) begin
      for (int bank = 0; bank < Banks; bank++) begin
        if (model.set_of(bank, ids[i]) != model.set_of(bank, ids[0])) begin
          $fatal(1, "crafted ID %h does not collide in bank %0d", ids[i], bank);
        end
      end
    end

    // Sixteen fit, the seventeenth is refused, a duplicate still reads as one
    c = ahead();
    for (int i = 0; i < 17; i++) begin
      order_at(c + i, KIND_NEW, ids[i], .qty(i + 1), .directed(i < 16 ? RSN_NONE : RSN_TABLE_FULL));
    end
    order_at(c + 17, KIND_NEW, ids[4], .directed(RSN_DUPLICATE));
    order_at(c + 18, KIND_NEW, ids[18], .directed(RSN_TABLE_FULL));
    drain();

    // A close lets a new order in from its own commit cycle on
    c = ahead();
    report_at(c, RPT_CANCELLED, ids[5]);
    order_at(c - 1, KIND_NEW, ids[17], .directed(RSN_TABLE_FULL));
    order_at(c, KIND_NEW, ids[16], .directed(RSN_NONE));
    order_at(c + 1, KIND_NEW, ids[17], .directed(RSN_TABLE_FULL));
    report_at(c + 3, RPT_REJECTED, ids[9], 0, KIND_NEW);
    report_at(c + 4, RPT_FILL, ids[10], 1);
    report_at(c + 5, RPT_CANCELLED, ids[11]);
    order_at(c + 5, KIND_NEW, ids[18]);
    order_at(c + 6, KIND_NEW, ids[19]);
    order_at(c + 7, KIND_NEW, ids[17]);
    order_at(c + 8, KIND_NEW, ids[5]);
    order_at(c + 9, KIND_NEW, ids[10]);
    drain();
  endtask

  // References of single orders removed by every kind of report
  task automatic test_stp_single();
    longint c = ahead();
    logic [IdWidth-1:0] a = 64'h7000_0000_0000_0001;
    logic [IdWidth-1:0] b = 64'h7000_0000_0000_0002;
    logic [IdWidth-1:0] d = 64'h7000_0000_0000_0003;
    logic [IdWidth-1:0] e = 64'h7000_0000_0000_0004;
    logic [IdWidth-1:0] f = 64'h7000_0000_0000_0005;
    logic [IdWidth-1:0] g = 64'h7000_0000_0000_0006;
    logic [IdWidth-1:0] h = 64'h7000_0000_0000_0007;
    logic [IdWidth-1:0] i = 64'h7000_0000_0000_0008;
    logic [IdWidth-1:0] j = 64'h7000_0000_0000_0009;
    logic [IdWidth-1:0] k = 64'h7000_0000_0000_000A;
    $display("stp single: references of live and pending terms");

    // A replace at an unchanged price joins its own slot, so a full fill removes two
    order_at(c, KIND_NEW, a, 0, 3, 4, 100, 700, .reference(level(1, 2, 1)));
    report_at(c + 12, RPT_ACK, a, .removes(0));
    order_at(c + 24, KIND_REPLACE, a, 0, 3, 4, 80, 700, .directed(RSN_NONE),
             .reference(level(1, 2, 1)));
    report_at(c + 36, RPT_FILL, a, 100, .removes(2));
    report_at(c + 48, RPT_REPLACED, a, .removes(0));

    // The same with a cancel before the replaced report
    order_at(c + 1, KIND_NEW, b, 1, 3, 4, 100, 700, .reference(level(1, 0, 0)));
    order_at(c + 25, KIND_REPLACE, b, 1, 3, 4, 90, 700, .directed(RSN_NONE),
             .reference(level(1, 0, 0)));
    report_at(c + 37, RPT_PARTIAL, b, 5, .removes(0));
    report_at(c + 38, RPT_CANCELLED, b, .removes(2));

    // A cancel reject removes nothing, a replace reject only the pending term's
    order_at(c + 2, KIND_NEW, d, 0, 5, 6, 200, 900, .reference(level(1, 3, 0)));
    order_at(c + 26, KIND_CANCEL, d, .directed(RSN_NONE));
    report_at(c + 39, RPT_REJECTED, d, 0, KIND_CANCEL, .removes(0));
    order_at(c + 50, KIND_REPLACE, d, 0, 5, 6, 150, 900, .directed(RSN_NONE),
             .reference(level(1, 0, 1)));
    report_at(c + 62, RPT_REJECTED, d, 0, KIND_REPLACE, .removes(1));
    order_at(c + 74, KIND_REPLACE, d, 0, 5, 6, 140, 900, .directed(RSN_NONE),
             .reference(level(1, 3, 0)));
    report_at(c + 86, RPT_REJECTED, d, 0, KIND_REPLACE, .removes(1));
    report_at(c + 98, RPT_FILL, d, 200, .removes(1));

    // A term made with the flag clear holds nothing, whichever term it is
    order_at(c + 3, KIND_NEW, e, 1, 5, 6, 50, 300, .reference(level(0, 1, 1)));
    order_at(c + 27, KIND_REPLACE, e, 1, 5, 6, 60, 300, .directed(RSN_NONE),
             .reference(level(1, 2, 0)));
    report_at(c + 40, RPT_REPLACED, e, .removes(0));
    report_at(c + 52, RPT_FILL, e, 60, .removes(1));
    order_at(c + 4, KIND_NEW, f, 0, 5, 6, 50, 300, .reference(level(1, 3, 1)));
    order_at(c + 28, KIND_REPLACE, f, 0, 5, 6, 60, 300, .directed(RSN_NONE),
             .reference(level(0, 2, 0)));
    report_at(c + 41, RPT_REPLACED, f, .removes(1));
    report_at(c + 53, RPT_FILL, f, 60, .removes(0));
    order_at(c + 5, KIND_NEW, g, 0, 5, 6, 50, 300, .reference(level(0, 0, 0)));
    report_at(c + 42, RPT_CANCELLED, g, .removes(0));

    // A replaced report removes the old live term's, a reject of the new order both terms
    order_at(c + 6, KIND_NEW, h, 1, 2, 3, 70, 200, .reference(level(1, 0, 0)));
    order_at(c + 29, KIND_REPLACE, h, 1, 2, 3, 75, 200, .directed(RSN_NONE),
             .reference(level(1, 1, 1)));
    report_at(c + 43, RPT_PARTIAL, h, 5, .removes(0));
    report_at(c + 44, RPT_REPLACED, h, .removes(1));
    report_at(c + 45, RPT_CANCELLED, h, .removes(1));
    order_at(c + 7, KIND_NEW, i, 1, 2, 3, 70, 200, .reference(level(1, 3, 0)));
    order_at(c + 30, KIND_REPLACE, i, 1, 2, 3, 75, 200, .directed(RSN_NONE),
             .reference(level(1, 3, 1)));
    report_at(c + 46, RPT_REJECTED, i, 0, KIND_NEW, .removes(2));

    // Unexpected and unknown reports remove nothing
    order_at(c + 8, KIND_NEW, j, 0, 2, 3, 70, 200, .reference(level(1, 1, 0)));
    report_at(c + 20, RPT_ACK, j, .removes(0));
    report_at(c + 21, RPT_ACK, j, .removes(0));
    report_at(c + 22, RPT_REPLACED, j, .removes(0));
    report_at(c + 23, RPT_REJECTED, j, 0, KIND_REPLACE, .removes(0));
    report_at(c + 24, RPT_FILL, k, 5, .removes(0));
    drain();

    // Forwarded entries: a report right after the commit of the order or of its replace
    c = ahead();
    order_at(c, KIND_NEW, a, 0, 3, 4, 100, 700, .reference(level(1, 1, 1)));
    report_at(c + 1, RPT_FILL, a, 100, .removes(1));
    order_at(c + 2, KIND_NEW, b, 0, 3, 4, 100, 700, .reference(level(1, 2, 0)));
    order_at(c + 20, KIND_REPLACE, b, 0, 3, 4, 90, 700, .directed(RSN_NONE),
             .reference(level(1, 0, 1)));
    report_at(c + 21, RPT_REPLACED, b, .removes(1));
    report_at(c + 22, RPT_FILL, b, 90, .removes(1));
    order_at(c + 3, KIND_NEW, d, 0, 3, 4, 100, 700, .reference(level(1, 3, 1)));
    order_at(c + 23, KIND_REPLACE, d, 0, 3, 4, 90, 700, .directed(RSN_BUSY),
             .reference(level(1, 3, 1)));
    report_at(c + 23, RPT_PARTIAL, d, 1, .removes(0));
    order_at(c + 35, KIND_REPLACE, d, 0, 3, 4, 90, 700, .directed(RSN_NONE),
             .reference(level(1, 3, 1)));
    report_at(c + 36, RPT_CANCELLED, d, .removes(2));
    drain();
  endtask

  // References of groups, one per leg not done
  task automatic test_stp_group();
    longint c = ahead();
    logic [IdWidth-1:0] a = 64'h7100_0000_0000_0001;
    logic [IdWidth-1:0] b = 64'h7100_0000_0000_0002;
    logic [IdWidth-1:0] d = 64'h7100_0000_0000_0003;
    logic [IdWidth-1:0] e = 64'h7100_0000_0000_0004;
    logic [IdWidth-1:0] f = 64'h7100_0000_0000_0005;
    logic [IdWidth-1:0] g = 64'h7100_0000_0000_0006;
    logic [IdWidth-1:0] h = 64'h7100_0000_0000_0007;
    $display("stp group: references of legs");

    // A fill that completes a leg removes that leg's only, a cancel every leg not done
    group_at(c, a, 3, .held('b011));
    report_at(c + 12, RPT_ACK, a, .removes(0));
    report_at(c + 13, RPT_PARTIAL, a, 5, .leg(0), .removes(0));
    report_at(c + 14, RPT_FILL, a, 5, .leg(1), .removes(1));
    report_at(c + 15, RPT_FILL, a, 5, .leg(1), .removes(0));
    report_at(c + 16, RPT_FILL, a, 5, .leg(5), .removes(0));
    order_at(c + 17, KIND_REPLACE, a, .directed(RSN_GROUP_REPLACE));
    report_at(c + 18, RPT_REPLACED, a, .removes(0));
    report_at(c + 19, RPT_CANCELLED, a, .removes(1));

    // A cancel reject keeps every leg, the cancel then removes the three not done
    group_at(c + 1, b, 4, .held('b1111));
    report_at(c + 20, RPT_FILL, b, 5, .leg(2), .removes(1));
    order_at(c + 21, KIND_CANCEL, b, .directed(RSN_NONE));
    report_at(c + 27, RPT_REJECTED, b, 0, KIND_REPLACE, .removes(0));
    report_at(c + 33, RPT_REJECTED, b, 0, KIND_CANCEL, .removes(0));
    report_at(c + 34, RPT_CANCELLED, b, .removes(3));

    // The fill of the last leg closes the group and still removes only its own
    group_at(c + 2, d, 2, .held('b11));
    report_at(c + 22, RPT_FILL, d, 5, .leg(0), .removes(1));
    report_at(c + 23, RPT_FILL, d, 5, .leg(1), .removes(1));
    report_at(c + 24, RPT_CANCELLED, d, .removes(0));

    // A reject of the new group removes every leg, legs made with the flag clear hold none
    group_at(c + 3, e, 4, .held('b1111));
    report_at(c + 25, RPT_REJECTED, e, 0, KIND_NEW, .removes(4));
    group_at(c + 4, f, 4, .held('b0000));
    report_at(c + 26, RPT_CANCELLED, f, .removes(0));

    // The report that commits with the group finds nothing, the next one its record
    group_at(c + 40, g, 2, .held('b11));
    report_at(c + 40, RPT_ACK, g, .removes(0));
    report_at(c + 41, RPT_CANCELLED, g, .removes(2));
    group_at(c + 42, h, 3, .held('b111));
    report_at(c + 43, RPT_FILL, h, 5, .leg(2), .removes(1));
    report_at(c + 44, RPT_FILL, h, 5, .leg(0), .removes(1));
    report_at(c + 45, RPT_CANCELLED, h, .removes(1));
    drain();
  endtask

  // Random traffic over a small pool of IDs
  task automatic test_random(int cycles, bit colliding, bit wait_results = 1);
    logic [IdWidth-1:0] pool[$];
    rpt_type_e types[6] = '{
        RPT_ACK,
        RPT_PARTIAL,
        RPT_FILL,
        RPT_CANCELLED,
        RPT_REPLACED,
        RPT_REJECTED
    };
    $display("random: %0d cycles over %s IDs", cycles, colliding ? "colliding" : "random");
    if (colliding) begin
      colliding_ids(SetBits, rng.next64(), 24, pool);
    end else begin
      for (int i = 0; i < 24; i++) pool.push_back(rng.next64());
    end

    for (int n = 0; n < cycles; n++) begin
      longint c = cycle + Lead;
      logic [IdWidth-1:0] id = pool[rng.range(pool.size()-1)];
      if (rng.range(99) < 85) begin
        ord_kind_e kind;
        int pick = rng.range(99);
        bit flip = rng.range(19) == 0;
        int qty = rng.range(1, 300);
        longint unit = rng.range(1, 5000);
        int tick = rng.range(1, 20);
        bit veto = rng.range(99) < 10;
        int instrument = 2 + id[5:4];
        int security = security_of(instrument) ^ int'(rng.range(19) == 0);
        kind = pick < 40 ? KIND_NEW : pick < 65 ? KIND_CANCEL : pick < 95 ? KIND_REPLACE :
            KIND_NONE;
        if (kind == KIND_NEW && rng.range(99) < GroupPercent) begin
          group_at(c, id, rng.range(LegMin, LegMax), 1 + id[3:1], -1, veto);
        end else begin
          order_at(c, kind, id, id[0] ^ flip, 1 + id[3:1], instrument, qty, unit, tick, veto, -1,
                   security % Securities);
        end
      end
      if (rng.range(99) < 85) begin
        rpt_type_e rtype = types[rng.range(5)];
        ord_kind_e rej_kind = ord_kind_e'(rng.range(1, 3));
        if (rng.range(49) == 0) rej_kind = KIND_NONE;
        report_at(c, rtype, id, rng.range(1, 120), rej_kind);
      end
      wait_cycle(cycle + 1);
      if (n % 4000 == 3999) $display("random: %0d cycles, %0d open", n + 1, model.open_count());
    end
    if (wait_results) drain();
  endtask

  // Fill to the committed number of open orders with random IDs
  task automatic test_fill();
    $display("fill: %0d new orders with random IDs", FillOrders);
    in_fill = 1;
    for (int n = 0; n < FillOrders; n++) begin
      logic [IdWidth-1:0] id = rng.next64();
      bit sell = rng.range(1) != 0;
      int qty = rng.range(1, 1000);
      longint unit = rng.range(1, 100000);
      int tick = rng.range(1, 50);
      order_at(cycle + Lead, KIND_NEW, id, sell, 1, 2, qty, unit, tick);
      wait_cycle(cycle + 1);
      if (n % 2048 == 2047) $display("fill: %0d orders, %0d open", n + 1, model.open_count());
    end
    drain();
    in_fill = 0;
    if (table_full_in_fill != 0)
      fail($sformatf("%0d TABLE_FULL rejects in the fill", table_full_in_fill));
    if (model.open_count() < FillOrders)
      fail($sformatf("only %0d open after the fill", model.open_count()));
    $display("fill: %0d open, no TABLE_FULL", model.open_count());
  endtask

  // Every reason and every report outcome must have been exercised
  localparam string CoverNames[20] = '{
      "ack/0",
      "ack/3",
      "ack/2",
      "partial/0",
      "partial/2",
      "fill/0",
      "fill/2",
      "cancelled/0",
      "cancelled/2",
      "replaced/0",
      "replaced/3",
      "reject1/0",
      "reject1/3",
      "reject2/0",
      "reject2/3",
      "reject3/0",
      "reject3/3",
      "reject0/3",
      "reject1/2",
      "replaced/2"
  };

  localparam string GroupCoverNames[9] = '{
      "group ack/0",
      "group partial/0",
      "group fill/0",
      "group fill/3",
      "group cancelled/0",
      "group replaced/3",
      "group reject1/0",
      "group reject2/0",
      "group reject3/3"
  };

  localparam string StpCoverNames[9] = '{
      "two from one slot",
      "applied, none removed",
      "dropped",
      "one term",
      "both terms",
      "replaced, old live term",
      "replace reject, pending term",
      "group fill, one leg",
      "group, several banks"
  };

  task automatic check_coverage();
    $display("coverage: MISMATCH on the security alone seen %0d times", security_mismatch);
    if (security_mismatch == 0) fail("MISMATCH on the security alone never seen");
    rsn_check(RSN_NONE);
    rsn_check(RSN_DUPLICATE);
    rsn_check(RSN_UNKNOWN_ORDER);
    rsn_check(RSN_MISMATCH);
    rsn_check(RSN_PENDING);
    rsn_check(RSN_BUSY);
    rsn_check(RSN_TABLE_FULL);
    rsn_check(RSN_GROUP_REPLACE);
    foreach (outcome_seen[name])
      $display("coverage: report %s seen %0d times", name, outcome_seen[name]);
    foreach (CoverNames[i]) begin
      if (!outcome_seen.exists(CoverNames[i]))
        fail($sformatf("report %s never seen", CoverNames[i]));
    end
    foreach (GroupCoverNames[i]) begin
      if (!outcome_seen.exists(GroupCoverNames[i]))
        fail($sformatf("report %s never seen", GroupCoverNames[i]));
    end
    foreach (stp_seen[name]) $display("coverage: removal %s seen %0d times", name, stp_seen[name]);
    foreach (StpCoverNames[i]) begin
      if (!stp_seen.exists(StpCoverNames[i]))
        fail($sformatf("removal %s never seen", StpCoverNames[i]));
    end
  endtask

  function automatic void rsn_check(reason_e code);
    $display("coverage: reason %0d seen %0d times", code, reason_seen[code]);
    if (reason_seen[code] == 0) fail($sformatf("reason %0d never seen", code));
  endfunction

  // Test sequence
  initial begin
    $display("tb_mrg_oid: seed %0d", plusarg_seed());
    model = new(SetBits);
    errors = 0;
    accepted = 0;
    security_mismatch = 0;
    in_fill = 0;
    table_full_in_fill = 0;
    last_event = 0;
    $display("tb_mrg_oid: %0d sets per bank", CFG.oid_sets);

    reset_and_init();
    test_lifecycle();
    test_duplicates();
    test_forwarding();
    test_busy();
    test_security();
    test_collisions();
    test_stp_single();
    test_stp_group();
    test_random(RandomCycles, 1);
    test_random(RandomCycles, 0);

    // Reset in mid-traffic, then fill a clean table
    test_random(100, 1, 0);
    $display("reset: in mid-traffic");
    reset_and_init();
    test_fill();
    test_random(RandomCycles / 4, 0);
    check_coverage();

    $display("tb_mrg_oid: %0d orders accepted, %0d errors", accepted, errors);
    if (errors != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
