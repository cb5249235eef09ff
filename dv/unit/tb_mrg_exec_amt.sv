// Report amounts testbench

`timescale 1ns / 1ps

module tb_mrg_exec_amt;
  import mrg_pkg::*;
  import tb_mrg_rng_pkg::*;

  // Stimulus, filler for ignored fields and the pacing of the driver
  tb_mrg_rng rng = new(0);
  tb_mrg_rng filler = new(1);
  tb_mrg_rng pacing = new(2);

  localparam int unsigned Stages = RptAmountOffset - RptResultOffset;
  localparam int unsigned RandomReports = 20000;
  localparam int unsigned RandomSingles = 6;
  localparam int unsigned RandomGroups = 4;
  localparam int unsigned WatchdogCycles = 100000;
  localparam int unsigned Securities = CFG_SMALL.securities;

  typedef logic signed [127:0] big_t;

  localparam big_t AmountMax = (big_t'(1) <<< AmountWidth) - 1;

  // Open single order, as the open-order entry holds it
  typedef struct {
    bit              open;
    bit              sell;
    int unsigned     security;
    longint unsigned live_qty;
    longint unsigned live_unit;
    bit              pending;
    longint unsigned pend_qty;
    longint unsigned pend_unit;
    bit              acked;
    bit              cancel_pending;
  } single_t;

  // Open multi-leg order, as its entry and leg record hold it
  typedef struct {
    bit              open;
    int unsigned     count;
    bit              acked;
    bit              cancel_pending;
    bit              sell[LegMax];
    int unsigned     security[LegMax];
    longint unsigned unit[LegMax];
    longint unsigned remaining[LegMax];
    bit              done[LegMax];
  } group_t;

  // One report result at the input, and what the unit must present for it
  typedef struct {
    oid_rpt_res_t             res;
    logic [LegIndexWidth-1:0] leg;
    grp_rpt_res_t             grp;
    string                    label;
    bit                       applied;
    bit                       group;
    big_t                     released;
    bit                       change;
    bit                       leg_valid[LegMax];
    int unsigned              leg_security[LegMax];
    bit                       leg_sell[LegMax];
    longint unsigned          leg_shares[LegMax];
    bit                       pos_valid;
    int unsigned              pos_security;
    bit                       pos_sell;
    longint unsigned          pos_qty;
  } case_t;

  logic clk;
  logic rst_n;
  logic res_valid;
  oid_rpt_res_t res;
  logic [LegIndexWidth-1:0] res_leg;
  grp_rpt_res_t grp_res;
  logic amt_valid;
  rpt_amt_t amt;
  logic grp_amt_valid;
  grp_amt_t grp_amt;
  logic pos_amt_valid;
  pos_amt_t pos_amt;

  mrg_exec_amt #(
      .rpt_res_t(oid_rpt_res_t),
      .grp_res_t(grp_rpt_res_t),
      .amt_t    (rpt_amt_t),
      .grp_amt_t(grp_amt_t),
      .pos_amt_t(pos_amt_t)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .res_valid_i    (res_valid),
      .res_i          (res),
      .res_leg_i      (res_leg),
      .grp_res_i      (grp_res),
      .amt_valid_o    (amt_valid),
      .amt_o          (amt),
      .grp_amt_valid_o(grp_amt_valid),
      .grp_amt_o      (grp_amt),
      .pos_amt_valid_o(pos_amt_valid),
      .pos_amt_o      (pos_amt)
  );

  initial begin
    clk = 1'b0;
    forever #1.28 clk = ~clk;
  end

  int unsigned cycle;
  int unsigned checks;
  int unsigned errors;
  int unsigned seen_leg_releases;
  int unsigned seen_group_releases;
  int unsigned seen_positions;

  case_t pending_cases[$];
  case_t expect_q[$];

  // Random filler for fields that the unit must ignore
  function automatic logic [1023:0] random_bits();
    logic [1023:0] bits;
    for (int word = 0; word < 32; word++) bits[word*32+:32] = filler.next32();
    return bits;
  endfunction

  function automatic longint unsigned larger(input longint unsigned a, input longint unsigned b);
    return (a > b) ? a : b;
  endfunction

  function automatic longint unsigned floor_sub(input longint unsigned a, input longint unsigned b);
    return (a > b) ? a - b : 0;
  endfunction

  // Shares an open single order reserves
  function automatic longint unsigned single_shares(input single_t e);
    if (!e.open) return 0;
    return e.pending ? larger(e.live_qty, e.pend_qty) : e.live_qty;
  endfunction

  // Currency an open single order reserves, saturating
  function automatic big_t single_reservation(input single_t e);
    big_t value;
    if (!e.open) return 0;
    if (e.pending) begin
      value = big_t'(larger(e.live_qty, e.pend_qty)) * big_t'(larger(e.live_unit, e.pend_unit));
    end else begin
      value = big_t'(e.live_qty) * big_t'(e.live_unit);
    end
    return (value > AmountMax) ? AmountMax : value;
  endfunction

  function automatic case_t blank_case(input string label);
    case_t c;
    c.res = $bits(oid_rpt_res_t)'(random_bits());
    c.grp = $bits(grp_rpt_res_t)'(random_bits());
    c.leg = LegIndexWidth'(filler.next32());
    c.label = label;
    c.applied = 1'b0;
    c.group = 1'b0;
    c.released = 0;
    c.change = 1'b0;
    for (int leg = 0; leg < LegMax; leg++) begin
      c.leg_valid[leg] = 1'b0;
      c.leg_security[leg] = 0;
      c.leg_sell[leg] = 1'b0;
      c.leg_shares[leg] = 0;
    end
    c.pos_valid = 1'b0;
    c.pos_security = 0;
    c.pos_sell = 1'b0;
    c.pos_qty = 0;
    return c;
  endfunction

  // Apply a report to a single order by the table of the specification, and present
  // the result as the open-order table does, with no terms after a close
  function automatic case_t single_case(input string label, inout single_t e,
                                        input rpt_type_e rtype, input ord_kind_e rej_kind,
                                        input longint unsigned q);
    case_t c = blank_case(label);
    single_t after = e;
    bit expected = 1'b0;
    bit closes = 1'b0;
    bit fill = 1'b0;
    longint unsigned shares;

    unique case (rtype)
      RPT_ACK: begin
        expected = !e.acked;
        after.acked = 1'b1;
      end
      RPT_PARTIAL: begin
        expected = 1'b1;
        fill = 1'b1;
        after.acked = 1'b1;
        after.live_qty = floor_sub(e.live_qty, q);
        if (e.pending) after.pend_qty = floor_sub(e.pend_qty, q);
      end
      RPT_FILL: begin
        expected = 1'b1;
        fill = 1'b1;
        closes = 1'b1;
      end
      RPT_CANCELLED: begin
        expected = 1'b1;
        closes   = 1'b1;
      end
      RPT_REPLACED: begin
        expected = e.pending;
        after.acked = 1'b1;
        after.live_qty = e.pend_qty;
        after.live_unit = e.pend_unit;
        after.pending = 1'b0;
      end
      RPT_REJECTED: begin
        unique case (rej_kind)
          KIND_NEW: begin
            expected = !e.acked;
            closes   = 1'b1;
          end
          KIND_CANCEL: begin
            expected = e.cancel_pending;
            after.cancel_pending = 1'b0;
          end
          default: begin
            expected = e.pending;
            after.pending = 1'b0;
          end
        endcase
      end
      default: expected = 1'b0;
    endcase
    if (closes) after.open = 1'b0;

    // Result of the table
    c.res.outcome = expected ? RPT_OUT_APPLIED : RPT_OUT_UNEXPECTED;
    c.res.account = AcctWidth'(rng.range(0, 63));
    c.res.sell = e.sell;
    c.res.tick = TickWidth'(rng.range(1, 100));
    c.res.security = SecWidth'(e.security);
    c.res.fill_price = PriceWidth'(rng.range(1, 5000));
    c.res.fill_qty = QtyWidth'(q);
    c.res.is_fill = expected && fill;
    c.res.live_before.qty = QtyWidth'(e.live_qty);
    c.res.live_before.unit_notional = UnitWidth'(e.live_unit);
    c.res.pending_before = e.pending;
    c.res.pend_before.qty = e.pending ? QtyWidth'(e.pend_qty) : '0;
    c.res.pend_before.unit_notional = e.pending ? UnitWidth'(e.pend_unit) : '0;
    if (!expected) begin
      c.res.live_after = c.res.live_before;
      c.res.pending_after = c.res.pending_before;
      c.res.pend_after = c.res.pend_before;
    end else if (closes) begin
      c.res.live_after = '0;
      c.res.pending_after = 1'b0;
      c.res.pend_after = '0;
    end else begin
      c.res.live_after.qty = QtyWidth'(after.live_qty);
      c.res.live_after.unit_notional = UnitWidth'(after.live_unit);
      c.res.pending_after = after.pending;
      c.res.pend_after.qty = after.pending ? QtyWidth'(after.pend_qty) : '0;
      c.res.pend_after.unit_notional = after.pending ? UnitWidth'(after.pend_unit) : '0;
    end
    c.grp.group = 1'b0;

    // Release before minus after, and the position of a fill
    if (expected) begin
      shares = single_shares(e) - single_shares(after);
      c.applied = 1'b1;
      c.released = single_reservation(e) - single_reservation(after);
      c.leg_valid[0] = shares != 0;
      c.leg_security[0] = e.security;
      c.leg_sell[0] = e.sell;
      c.leg_shares[0] = shares;
      c.pos_valid = fill;
      c.pos_security = e.security;
      c.pos_sell = e.sell;
      c.pos_qty = q;
      c.change = (shares != 0) || fill;
      e = after;
    end
    return c;
  endfunction

  // Apply a report to a multi-leg order by the table of the specification
  function automatic case_t group_case(input string label, inout group_t g, input rpt_type_e rtype,
                                       input ord_kind_e rej_kind, input int unsigned leg,
                                       input longint unsigned q);
    case_t c = blank_case(label);
    group_t after = g;
    bit leg_open = (leg < g.count) && !g.done[leg%LegMax];
    bit all_done = 1'b1;
    bit expected = 1'b0;
    bit closes = 1'b0;
    bit fill = 1'b0;
    int unsigned filled = leg % LegMax;

    for (int other = 0; other < int'(g.count); other++) begin
      if (other != int'(filled)) all_done &= g.done[other];
    end

    unique case (rtype)
      RPT_ACK: begin
        expected = !g.acked;
        after.acked = 1'b1;
      end
      RPT_PARTIAL: begin
        expected = leg_open;
        fill = 1'b1;
        after.acked = 1'b1;
        after.remaining[filled] = floor_sub(g.remaining[filled], q);
      end
      RPT_FILL: begin
        expected = leg_open;
        fill = 1'b1;
        after.acked = 1'b1;
        after.remaining[filled] = 0;
        after.done[filled] = 1'b1;
        closes = all_done;
      end
      RPT_CANCELLED: begin
        expected = 1'b1;
        closes   = 1'b1;
      end
      RPT_REJECTED: begin
        unique case (rej_kind)
          KIND_NEW: begin
            expected = !g.acked;
            closes   = 1'b1;
          end
          KIND_CANCEL: begin
            expected = g.cancel_pending;
            after.cancel_pending = 1'b0;
          end
          default: expected = 1'b0;
        endcase
      end
      default: expected = 1'b0;
    endcase
    if (closes) begin
      after.open = 1'b0;
      for (int other = 0; other < LegMax; other++) after.remaining[other] = 0;
    end

    // Result of the table, whose single-order fields carry the filled leg
    c.res = '0;
    c.res.outcome = expected ? RPT_OUT_APPLIED : RPT_OUT_UNEXPECTED;
    c.res.account = AcctWidth'(rng.range(0, 63));
    c.res.sell = g.sell[filled];
    c.res.tick = TickWidth'(rng.range(1, 100));
    c.res.fill_price = PriceWidth'(rng.range(1, 5000));
    c.res.fill_qty = QtyWidth'(q);
    c.res.is_fill = expected && fill;
    c.leg = LegIndexWidth'(filled);
    c.grp.group = 1'b1;
    for (int other = 0; other < LegMax; other++) begin
      c.grp.legs[other].sell = g.sell[other];
      c.grp.legs[other].unit_notional = UnitWidth'(g.unit[other]);
      c.grp.legs[other].security = SecWidth'(g.security[other]);
      c.grp.legs[other].released_qty = '0;
      if (expected && (other < int'(g.count))) begin
        c.grp.legs[other].released_qty = QtyWidth'(g.remaining[other] - after.remaining[other]);
      end
    end

    // Release of every leg on its own security and side, and the filled leg's position
    if (expected) begin
      c.applied = 1'b1;
      c.group   = 1'b1;
      for (int other = 0; other < int'(g.count); other++) begin
        c.leg_shares[other] = g.remaining[other] - after.remaining[other];
        c.leg_valid[other] = c.leg_shares[other] != 0;
        c.leg_security[other] = g.security[other];
        c.leg_sell[other] = g.sell[other];
        c.change |= c.leg_valid[other];
      end
      c.pos_valid = fill;
      c.pos_security = g.security[filled];
      c.pos_sell = g.sell[filled];
      c.pos_qty = q;
      c.change |= fill;
      g = after;
    end
    return c;
  endfunction

  // An outside fill as the report path forms it, with no terms
  function automatic case_t outside_case(input string label, input bit valid,
                                         input int unsigned security, input bit sell,
                                         input longint unsigned q);
    case_t c = blank_case(label);
    c.res = '0;
    c.res.outcome = valid ? RPT_OUT_APPLIED : RPT_OUT_UNKNOWN;
    c.res.account = AcctWidth'(rng.range(0, 63));
    c.res.sell = sell;
    c.res.tick = TickWidth'(rng.range(0, 100));
    c.res.security = SecWidth'(security);
    c.res.fill_price = PriceWidth'(rng.range(1, 5000));
    c.res.fill_qty = QtyWidth'(q);
    c.res.is_fill = valid;
    c.grp.group = 1'b0;
    if (valid) begin
      c.applied = 1'b1;
      c.released = 0;
      c.pos_valid = 1'b1;
      c.pos_security = security;
      c.pos_sell = sell;
      c.pos_qty = q;
      c.change = 1'b1;
    end
    return c;
  endfunction

  function automatic single_t new_single(input longint unsigned qty, input bit pending,
                                         input longint unsigned pend_qty);
    single_t e;
    e.open = 1'b1;
    e.sell = rng.range(0, 1) != 0;
    e.security = rng.range(0, Securities - 1);
    e.live_qty = qty;
    e.live_unit = rng.range(1, 1 << 20);
    e.pending = pending;
    e.pend_qty = pending ? pend_qty : 0;
    e.pend_unit = pending ? longint'(rng.range(1, 1 << 20)) : 0;
    e.acked = 1'b1;
    e.cancel_pending = 1'b0;
    return e;
  endfunction

  function automatic group_t new_group(input int unsigned count);
    group_t g;
    g.open = 1'b1;
    g.count = count;
    g.acked = rng.range(0, 1) != 0;
    g.cancel_pending = rng.range(0, 3) == 0;
    for (int leg = 0; leg < LegMax; leg++) begin
      g.sell[leg] = rng.range(0, 1) != 0;
      g.security[leg] = rng.range(0, Securities - 1);
      g.unit[leg] = rng.range(1, 1 << 20);
      g.remaining[leg] = (leg < int'(count)) ? longint'(rng.range(1, 100000)) : 0;
      g.done[leg] = 1'b0;
    end
    return g;
  endfunction

  // Compare the outputs with a case presented four cycles earlier
  task automatic check_case(input case_t c);
    checks++;
    if (amt_valid !== (c.applied && !c.group) || grp_amt_valid !== (c.applied && c.group) ||
        pos_amt_valid !== c.change) begin
      errors++;
      $error("[%0d] %s: strobes amount %0b group %0b share %0b, expected %0b %0b %0b", cycle,
             c.label, amt_valid, grp_amt_valid, pos_amt_valid, c.applied && !c.group,
             c.applied && c.group, c.change);
      return;
    end
    if (c.applied && !c.group && big_t'(amt.released) != c.released) begin
      errors++;
      $error("[%0d] %s: currency release %0d, expected %0d", cycle, c.label, amt.released,
             c.released);
    end
    if (!c.change) return;

    if (c.leg_valid[0]) seen_leg_releases++;
    if (c.group && c.leg_valid[LegMax-1]) seen_group_releases++;
    if (c.pos_valid) seen_positions++;
    for (int leg = 0; leg < LegMax; leg++) begin
      if (pos_amt.legs[leg].valid !== c.leg_valid[leg]) begin
        errors++;
        $error("[%0d] %s: leg %0d valid %0b, expected %0b", cycle, c.label, leg,
               pos_amt.legs[leg].valid, c.leg_valid[leg]);
      end else if (c.leg_valid[leg] && (int'(pos_amt.legs[leg].security) != c.leg_security[leg] ||
                                        pos_amt.legs[leg].sell !== c.leg_sell[leg] ||
                                        longint'(pos_amt.legs[leg].shares) != c.leg_shares[leg]))
      begin
        errors++;
        $error("[%0d] %s: leg %0d security %0d sell %0b shares %0d, expected %0d %0b %0d", cycle,
               c.label, leg, pos_amt.legs[leg].security, pos_amt.legs[leg].sell,
               pos_amt.legs[leg].shares, c.leg_security[leg], c.leg_sell[leg], c.leg_shares[leg]);
      end
    end
    if (pos_amt.pos_valid !== c.pos_valid) begin
      errors++;
      $error("[%0d] %s: position valid %0b, expected %0b", cycle, c.label, pos_amt.pos_valid,
             c.pos_valid);
    end else if (c.pos_valid && (int'(pos_amt.pos_security) != c.pos_security ||
                                 pos_amt.pos_sell !== c.pos_sell ||
                                 longint'(pos_amt.pos_qty) != c.pos_qty)) begin
      errors++;
      $error("[%0d] %s: position security %0d sell %0b qty %0d, expected %0d %0b %0d", cycle,
             c.label, pos_amt.pos_security, pos_amt.pos_sell, pos_amt.pos_qty, c.pos_security,
             c.pos_sell, c.pos_qty);
    end
  endtask

  // Present one case or an idle cycle per clock, and check each result four cycles later
  initial begin : driver
    cycle = 0;
    forever begin
      case_t c;
      @(posedge clk);
      cycle++;
      #0.2;
      c = blank_case("idle");
      res_valid = 1'b0;
      res = c.res;
      grp_res = c.grp;
      res_leg = c.leg;
      if (rst_n && pending_cases.size() != 0 && pacing.range(0, 4) != 0) begin
        c = pending_cases.pop_front();
        res_valid = 1'b1;
        res = c.res;
        grp_res = c.grp;
        res_leg = c.leg;
      end
      expect_q.push_back(c);
      #0.4;
      if (expect_q.size() > Stages) check_case(expect_q.pop_front());
    end
  end

  // Wait until every case has been presented and checked
  task automatic run_cases();
    while (pending_cases.size() != 0) @(posedge clk);
    repeat (Stages + 1) @(posedge clk);
  endtask

  // Single-order releases, with the cases of a fill meeting a pending replace
  task automatic test_single_releases();
    single_t e;
    $display("[%0d] single orders: fills meeting a pending replace, replaced and rejected", cycle);

    // Replace to 500 pending, then a fill of 200 leaves Ql = 0 and Qp = 300
    e = new_single(100, 1'b1, 500);
    pending_cases.push_back(single_case(
                            "fill of 200 under a replace up", e, RPT_PARTIAL, KIND_NONE, 200));
    pending_cases.push_back(single_case("replaced after the fill", e, RPT_REPLACED, KIND_NONE, 0));
    pending_cases.push_back(single_case("full fill of the rest", e, RPT_FILL, KIND_NONE, 300));

    // Replace down to 50 pending, a fill of 30, then a full fill closes with 70 held
    e = new_single(100, 1'b1, 50);
    pending_cases.push_back(single_case(
                            "fill of 30 under a replace down", e, RPT_PARTIAL, KIND_NONE, 30));
    pending_cases.push_back(single_case(
                            "full fill with a replace down pending", e, RPT_FILL, KIND_NONE, 20));

    // Replaced down and up, rejected replace down and up
    e = new_single(100, 1'b1, 50);
    pending_cases.push_back(single_case("replaced down", e, RPT_REPLACED, KIND_NONE, 0));
    e = new_single(100, 1'b1, 150);
    pending_cases.push_back(single_case("replaced up", e, RPT_REPLACED, KIND_NONE, 0));
    e = new_single(100, 1'b1, 150);
    pending_cases.push_back(single_case("rejected replace up", e, RPT_REJECTED, KIND_REPLACE, 0));
    e = new_single(100, 1'b1, 50);
    pending_cases.push_back(single_case("rejected replace down", e, RPT_REJECTED, KIND_REPLACE, 0));

    // Cancelled with a replace pending, rejected new, acknowledged, overfilled, unexpected
    e = new_single(100, 1'b1, 150);
    pending_cases.push_back(single_case(
                            "cancelled under a replace up", e, RPT_CANCELLED, KIND_NONE, 0));
    e = new_single(80, 1'b0, 0);
    e.acked = 1'b0;
    pending_cases.push_back(single_case("acknowledged", e, RPT_ACK, KIND_NONE, 0));
    e.acked = 1'b0;
    pending_cases.push_back(single_case("rejected new", e, RPT_REJECTED, KIND_NEW, 0));
    e = new_single(40, 1'b0, 0);
    pending_cases.push_back(single_case(
                            "partial fill past the open quantity", e, RPT_PARTIAL, KIND_NONE, 100));
    pending_cases.push_back(single_case(
                            "partial fill of an empty order", e, RPT_PARTIAL, KIND_NONE, 7));
    e = new_single(40, 1'b0, 0);
    pending_cases.push_back(single_case("replaced with none pending", e, RPT_REPLACED, KIND_NONE, 0
                            ));
    e = new_single(32'hFFFF_FFF0, 1'b1, 32'hFFFF_FFFF);
    pending_cases.push_back(
        single_case("wide fill under a replace up", e, RPT_PARTIAL, KIND_NONE, 32'hFFFF_0000));
    run_cases();
  endtask

  // Group releases per leg, on each leg's own security and side
  task automatic test_group_releases();
    group_t g;
    $display("[%0d] groups: cancel, partial and full fills per leg", cycle);
    g = new_group(4);
    pending_cases.push_back(group_case("cancel of four legs", g, RPT_CANCELLED, KIND_NONE, 0, 0));

    g = new_group(3);
    g.acked = 1'b1;
    pending_cases.push_back(
        group_case("partial fill of leg 2", g, RPT_PARTIAL, KIND_NONE, 2, g.remaining[2] / 2 + 1));
    pending_cases.push_back(group_case(
                            "full fill of leg 1", g, RPT_FILL, KIND_NONE, 1, g.remaining[1]));
    pending_cases.push_back(group_case("fill of a done leg", g, RPT_PARTIAL, KIND_NONE, 1, 5));
    pending_cases.push_back(group_case("fill past the count", g, RPT_PARTIAL, KIND_NONE, 3, 5));
    pending_cases.push_back(group_case(
                            "full fill of leg 0", g, RPT_FILL, KIND_NONE, 0, g.remaining[0] + 9));
    pending_cases.push_back(group_case("full fill that closes", g, RPT_FILL, KIND_NONE, 2, 1));

    g = new_group(2);
    g.acked = 1'b0;
    pending_cases.push_back(group_case("rejected new group", g, RPT_REJECTED, KIND_NEW, 0, 0));
    run_cases();
  endtask

  // Outside fills move a position and release nothing
  task automatic test_outside_fills();
    $display("[%0d] outside fills: applied and dropped", cycle);
    pending_cases.push_back(outside_case("outside buy", 1'b1, 17, 1'b0, 250));
    pending_cases.push_back(outside_case("outside sell", 1'b1, Securities - 1, 1'b1, 32'hFFFF_FFFF
                            ));
    pending_cases.push_back(outside_case("outside fill dropped", 1'b0, 3, 1'b0, 10));
    run_cases();
  endtask

  // A random mix of reports on a few orders that change between reports
  task automatic test_random(input int unsigned count);
    single_t singles[RandomSingles];
    group_t groups[RandomGroups];
    rpt_type_e types[6] = '{
        RPT_ACK,
        RPT_PARTIAL,
        RPT_FILL,
        RPT_CANCELLED,
        RPT_REPLACED,
        RPT_REJECTED
    };
    ord_kind_e kinds[3] = '{KIND_NEW, KIND_CANCEL, KIND_REPLACE};
    $display("[%0d] random: %0d reports", cycle, count);
    for (int k = 0; k < RandomSingles; k++) singles[k].open = 1'b0;
    for (int k = 0; k < RandomGroups; k++) groups[k].open = 1'b0;

    for (int unsigned n = 0; n < count; n++) begin
      int unsigned pick = rng.range(0, 9);
      rpt_type_e rtype = types[rng.range(0, 5)];
      ord_kind_e kind = kinds[rng.range(0, 2)];
      longint unsigned q = (rng.range(
          0, 7
      ) == 0) ? longint'(rng.range(
          1, 32'hFFFF_FFFF
      )) : longint'(rng.range(
          1, 2000
      ));
      if (pick < 5) begin
        int unsigned slot = rng.range(0, RandomSingles - 1);
        if (!singles[slot].open) begin
          singles[slot] = new_single(rng.range(1, 3000), 1'b0, 0);
          singles[slot].acked = rng.range(0, 1) != 0;
        end

        // Accept a replace or a cancel in between, as an order commit would
        if (rng.range(0, 3) == 0 && !singles[slot].pending) begin
          singles[slot].pending   = 1'b1;
          singles[slot].pend_qty  = rng.range(1, 4000);
          singles[slot].pend_unit = rng.range(1, 1 << 20);
        end
        if (rng.range(0, 5) == 0) singles[slot].cancel_pending = 1'b1;
        pending_cases.push_back(single_case("random single", singles[slot], rtype, kind, q));
      end else if (pick < 9) begin
        int unsigned slot = rng.range(0, RandomGroups - 1);
        int unsigned leg;
        if (!groups[slot].open) groups[slot] = new_group(rng.range(LegMin, LegMax));
        leg = rng.range(0, 4);
        if (rtype == RPT_FILL && rng.range(0, 1) != 0 && leg < LegMax) begin
          q = groups[slot].remaining[leg] + 1;
        end
        pending_cases.push_back(group_case("random group", groups[slot], rtype, kind, leg, q));
      end else begin
        pending_cases.push_back(outside_case(
                                "random outside fill",
                                rng.range(
                                    0, 3
                                ) != 0,
                                rng.range(
                                    0, Securities - 1
                                ),
                                rng.range(
                                    0, 1
                                ) != 0,
                                q
                                ));
      end
      if (pending_cases.size() >= 64) run_cases();
    end
    run_cases();
  endtask

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog expired after %0d cycles", WatchdogCycles);
  end

  initial begin : main
    $display("tb_mrg_exec_amt: seed %0d", plusarg_seed());
    checks = 0;
    errors = 0;
    seen_leg_releases = 0;
    seen_group_releases = 0;
    seen_positions = 0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.5;
    rst_n = 1'b1;

    test_single_releases();
    test_group_releases();
    test_outside_fills();
    test_random(RandomReports);

    $display("tb_mrg_exec_amt: %0d order releases, %0d four-leg releases, %0d positions",
             seen_leg_releases, seen_group_releases, seen_positions);
    checks++;
    if (seen_leg_releases == 0 || seen_group_releases == 0 || seen_positions == 0) begin
      errors++;
      $error("a kind of share amount was never presented");
    end
    $display("tb_mrg_exec_amt: %0d checks, %0d errors", checks, errors);
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
