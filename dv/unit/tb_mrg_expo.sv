// Exposure unit testbench

`timescale 1ns / 1ps

module tb_mrg_expo;
  import mrg_pkg::*;
  import tb_mrg_rng_pkg::*;

  // Stimulus, and filler for idle inputs driven from the cycle process
  tb_mrg_rng rng = new(0);
  tb_mrg_rng filler = new(1);

  localparam mrg_cfg_t CFG = CFG_SMALL;
  localparam int unsigned Accounts = CFG.accounts;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned SmallOrders = 3000;
  localparam int unsigned WideOrders = 1500;
  localparam int unsigned AfterResetOrders = 1500;
  localparam int unsigned WrapRounds = 24;
  localparam int unsigned LaneOffset = LaneResultOffset;
  localparam int unsigned AmountOffset = RptAmountOffset;
  localparam int unsigned WriteOffset = 1;
  localparam int unsigned Margin = 4;
  localparam int DontCare = -1;
  localparam int Pass = int'(RSN_NONE);
  localparam int OpenBuy = int'(RSN_OPEN_BUY);
  localparam int OpenSell = int'(RSN_OPEN_SELL);
  localparam int Long = int'(RSN_LONG);
  localparam int Short = int'(RSN_SHORT);
  localparam int MaxNotional = int'(RSN_MAX_NOTIONAL);
  localparam int unsigned GroupOrders = 2000;
  localparam int unsigned AmountReports = 3000;
  localparam int unsigned AmountStages = RptAmountOffset - RptResultOffset;

  typedef logic signed [127:0] big_t;

  localparam big_t AmountMax = (big_t'(1) <<< AmountWidth) - 1;
  localparam big_t Unit56 = big_t'(1) <<< 56;
  localparam big_t Quarter = big_t'(1) <<< 62;

  // Group legs are given as signed notionals, negative for a sell. This one is a
  // sell leg of notional zero, which a leg with a tick size of zero can have.
  localparam big_t SellZero = -(big_t'(1) <<< AmountWidth + 1);

  // Scheduled stimulus
  typedef struct {
    int unsigned issue;
    ord_kind_e kind;
    int unsigned account;
    bit sell;
    logic [QtyWidth-1:0] qty;
    logic [AmountWidth-1:0] notional;
    logic [UnitWidth-1:0] unit;
    bit hit;
    logic [QtyWidth-1:0] live_qty;
    logic [UnitWidth-1:0] live_unit;
    bit other_reject;
    int expected;
    bit group;
    int unsigned legs;
    bit leg_sell[LegMax];
    logic [AmountWidth-1:0] leg_notional[LegMax];
  } order_t;

  typedef struct {
    int unsigned merge;
    int unsigned account;
    bit sell;
    bit auto_release;
    logic [AmountWidth-1:0] released;
    bit pos_valid;
    logic [AmountWidth-1:0] pos_delta;
    bit group;
    logic [AmountWidth-1:0] buy_released;
    logic [AmountWidth-1:0] sell_released;
  } report_t;

  typedef struct {
    int unsigned write;
    int unsigned account;
    acct_lim_t   limits;
  } limit_wr_t;

  logic clk;
  logic rst_n;
  logic init_done;
  logic acct_wr_valid;
  acct_wr_t acct_wr;
  logic iss_valid;
  ord_iss_t iss;
  logic iss_lane_valid;
  lane_res_t iss_lane;
  logic look_valid;
  oid_look_t look;
  logic [ReasonWidth-1:0] reason;
  logic commit_valid;
  logic commit_accept;
  logic amt_valid;
  rpt_amt_t amt;
  grp_iss_t grp_iss;
  grp_lane_t grp_lane;
  logic grp_amt_valid;
  grp_amt_t grp_amt;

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
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done_o     (init_done),
      .acct_wr_valid_i (acct_wr_valid),
      .acct_wr_i       (acct_wr),
      .iss_valid_i     (iss_valid),
      .iss_i           (iss),
      .grp_iss_i       (grp_iss),
      .iss_lane_valid_i(iss_lane_valid),
      .iss_lane_i      (iss_lane),
      .grp_lane_i      (grp_lane),
      .look_valid_i    (look_valid),
      .look_i          (look),
      .reason_o        (reason),
      .commit_valid_i  (commit_valid),
      .commit_accept_i (commit_accept),
      .amt_valid_i     (amt_valid),
      .amt_i           (amt),
      .grp_amt_valid_i (grp_amt_valid),
      .grp_amt_i       (grp_amt)
  );

  // Report amounts, checked on their own with per-leg results
  logic amt_res_valid;
  oid_rpt_res_t amt_res;
  grp_rpt_res_t amt_grp_res;
  logic amt_out_valid;
  rpt_amt_t amt_out;
  logic amt_grp_out_valid;
  grp_amt_t amt_grp_out;

  mrg_exec_amt #(
      .rpt_res_t(oid_rpt_res_t),
      .grp_res_t(grp_rpt_res_t),
      .amt_t    (rpt_amt_t),
      .grp_amt_t(grp_amt_t)
  ) amt_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .res_valid_i    (amt_res_valid),
      .res_i          (amt_res),
      .res_leg_i      ('0),
      .grp_res_i      (amt_grp_res),
      .amt_valid_o    (amt_out_valid),
      .amt_o          (amt_out),
      .grp_amt_valid_o(amt_grp_out_valid),
      .grp_amt_o      (amt_grp_out),
      .pos_amt_valid_o(),
      .pos_amt_o      ()
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #1.28 clk = ~clk;
  end

  int unsigned cycle;
  int unsigned last_event;
  int unsigned checks;
  int unsigned errors;
  int unsigned reason_count[ReasonCount];
  int unsigned forwarded_commits;
  int unsigned group_commits;
  int unsigned group_forwarded;

  order_t orders[$];
  report_t reports[$];
  limit_wr_t limit_wrs[$];
  int iss_at[int unsigned];
  int lane_at[int unsigned];
  int commit_at[int unsigned];
  int amt_at[int unsigned];
  int wr_at[int unsigned];

  // Reference state as seen by the next order to commit
  big_t model_reserved[Accounts][2];
  big_t model_released[Accounts][2];
  big_t model_position[Accounts];
  acct_lim_t model_limits[Accounts];
  big_t driven_released[Accounts][2];
  int unsigned report_next;
  int unsigned limit_next;
  int unsigned last_merge;
  int unsigned last_write;
  bit commit_seen_last;
  bit commit_group_last;
  int unsigned commit_key_last;

  // Random filler for fields and idle inputs
  function automatic logic [511:0] random_bits(tb_mrg_rng source);
    logic [511:0] bits;
    for (int word = 0; word < 16; word++) bits[word*32+:32] = source.next32();
    return bits;
  endfunction

  // Random 63-bit amount at or below a bound
  function automatic big_t random_amount(input big_t bound);
    big_t value;
    longint unsigned low;
    if (bound <= 0) return 0;
    low   = rng.next64();
    value = big_t'({rng.next32(), low}) & AmountMax;
    if (bound < AmountMax) value = value % (bound + 1);
    return value;
  endfunction

  function automatic big_t saturate_amount(input big_t value);
    return (value > AmountMax) ? AmountMax : value;
  endfunction

  function automatic big_t saturate_position(input big_t value);
    if (value > AmountMax) return AmountMax;
    if (value < -AmountMax) return -AmountMax;
    return value;
  endfunction

  function automatic big_t larger(input big_t a, input big_t b);
    return (a > b) ? a : b;
  endfunction

  // Clear the reference and the schedule
  function automatic void model_reset();
    for (int account = 0; account < Accounts; account++) begin
      for (int side = 0; side < 2; side++) begin
        model_reserved[account][side]  = 0;
        model_released[account][side]  = 0;
        driven_released[account][side] = 0;
      end
      model_position[account] = 0;
      model_limits[account]   = '0;
    end
    orders.delete();
    reports.delete();
    limit_wrs.delete();
    iss_at.delete();
    lane_at.delete();
    commit_at.delete();
    amt_at.delete();
    wr_at.delete();
    report_next = 0;
    limit_next = 0;
    last_merge = 0;
    last_write = 0;
    commit_seen_last = 1'b0;
  endfunction

  // Apply reports and limit commits that the order issued in cycle issue sees
  function automatic void model_catch_up(input int unsigned issue);
    while (report_next < reports.size() && reports[report_next].merge + RptVisible <= issue) begin
      report_t r = reports[report_next];
      if (r.group) begin
        model_released[r.account][0] += big_t'(r.buy_released);
        model_released[r.account][1] += big_t'(r.sell_released);
      end else begin
        model_released[r.account][r.sell] += big_t'(r.released);
      end
      if (r.pos_valid) begin
        model_position[r.account] = saturate_position(
            model_position[r.account] + (r.sell ? -big_t'(r.pos_delta) : big_t'(r.pos_delta)));
      end
      report_next++;
    end
    while (limit_next < limit_wrs.size() && limit_wrs[limit_next].write + CfgVisible <= issue) begin
      model_limits[limit_wrs[limit_next].account] = limit_wrs[limit_next].limits;
      limit_next++;
    end
  endfunction

  // Buy and sell totals of a group, and whether each side has a leg
  function automatic void group_totals(input order_t o, output big_t total[2],
                                       output bit present[2]);
    total[0]   = 0;
    total[1]   = 0;
    present[0] = 1'b0;
    present[1] = 1'b0;
    for (int unsigned leg = 0; leg < o.legs; leg++) begin
      total[o.leg_sell[leg]] += big_t'(o.leg_notional[leg]);
      present[o.leg_sell[leg]] = 1'b1;
    end
  endfunction

  // Expected reason of a group: both sides checked at once, lowest code first
  function automatic int model_group_reason(input order_t o, output big_t total[2]);
    bit present[2];
    big_t open[2];
    big_t position;
    acct_lim_t limits;
    group_totals(o, total, present);
    if (total[0] > AmountMax || total[1] > AmountMax) return MaxNotional;
    open[0]  = model_reserved[o.account][0] - model_released[o.account][0];
    open[1]  = model_reserved[o.account][1] - model_released[o.account][1];
    position = model_position[o.account];
    limits   = model_limits[o.account];
    if (present[0] && open[0] + total[0] > big_t'(limits.max_open_buy)) return OpenBuy;
    if (present[1] && open[1] + total[1] > big_t'(limits.max_open_sell)) return OpenSell;
    if (present[0] && position + open[0] + total[0] > big_t'(limits.max_long)) return Long;
    if (present[1] && open[1] - position + total[1] > big_t'(limits.max_short)) return Short;
    return Pass;
  endfunction

  // Expected reason, with the amount to reserve on accept
  function automatic int model_reason(input order_t o, output big_t amount, output bit update);
    big_t old_reservation;
    big_t new_reservation;
    big_t open;
    big_t position;
    acct_lim_t limits;
    amount = 0;
    update = 1'b0;
    if (o.kind == KIND_NEW) begin
      amount = big_t'(o.notional);
      update = 1'b1;
    end else if (o.kind == KIND_REPLACE && o.hit) begin
      old_reservation = saturate_amount(big_t'(o.live_qty) * big_t'(o.live_unit));
      new_reservation = saturate_amount(
          larger(big_t'(o.live_qty), big_t'(o.qty)) * larger(big_t'(o.live_unit), big_t'(o.unit)));
      if (new_reservation > old_reservation) begin
        amount = new_reservation - old_reservation;
        update = 1'b1;
      end
    end
    if (!update) return Pass;
    open = model_reserved[o.account][o.sell] - model_released[o.account][o.sell];
    position = model_position[o.account];
    limits = model_limits[o.account];
    if (!o.sell) begin
      if (open + amount > big_t'(limits.max_open_buy)) return OpenBuy;
      if (position + open + amount > big_t'(limits.max_long)) return Long;
    end else begin
      if (open + amount > big_t'(limits.max_open_sell)) return OpenSell;
      if (open - position + amount > big_t'(limits.max_short)) return Short;
    end
    return Pass;
  endfunction

  // Schedule helpers
  function automatic void note_event(input int unsigned at);
    if (at > last_event) last_event = at;
  endfunction

  function automatic void add_order(input order_t o);
    if (o.issue <= cycle + 1 || iss_at.exists(o.issue)) begin
      $fatal(1, "order issue cycle %0d is taken or past (cycle %0d)", o.issue, cycle);
    end
    orders.push_back(o);
    iss_at[o.issue] = orders.size() - 1;
    lane_at[o.issue+LaneOffset] = orders.size() - 1;
    commit_at[o.issue+CommitOffset] = orders.size() - 1;
    note_event(o.issue + CommitOffset);
  endfunction

  function automatic order_t blank_order(input int unsigned issue, input int unsigned account,
                                         input bit sell);
    order_t o;
    o.issue = issue;
    o.kind = KIND_NEW;
    o.account = account;
    o.sell = sell;
    o.qty = QtyWidth'(random_bits(rng));
    o.notional = AmountWidth'(random_bits(rng));
    o.unit = UnitWidth'(random_bits(rng));
    o.hit = rng.range(0, 1) != 0;
    o.live_qty = QtyWidth'(random_bits(rng));
    o.live_unit = UnitWidth'(random_bits(rng));
    o.other_reject = 1'b0;
    o.expected = DontCare;
    o.group = 1'b0;
    o.legs = 1;
    foreach (o.leg_sell[leg]) begin
      o.leg_sell[leg] = rng.range(0, 1) != 0;
      o.leg_notional[leg] = AmountWidth'(random_bits(rng));
    end
    return o;
  endfunction

  // Group of legs given as signed notionals, negative for a sell. The last leg
  // travels in the issue and lane result, the others in the held totals.
  function automatic order_t group_order(input int unsigned issue, input int unsigned account,
                                         input big_t legs[$]);
    order_t o = blank_order(issue, account, 1'b0);
    if (legs.size() < LegMin || legs.size() > LegMax) $fatal(1, "group of %0d legs", legs.size());
    o.group = 1'b1;
    o.legs  = legs.size();
    foreach (legs[leg]) begin
      o.leg_sell[leg] = legs[leg] < 0;
      o.leg_notional[leg] = AmountWidth'((legs[leg] < 0) ? -legs[leg] : legs[leg]);
    end
    o.sell = o.leg_sell[o.legs-1];
    o.notional = o.leg_notional[o.legs-1];
    return o;
  endfunction

  function automatic void add_group(input int unsigned issue, input int unsigned account,
                                    input big_t legs[$], input int expected);
    order_t o = group_order(issue, account, legs);
    o.expected = expected;
    add_order(o);
  endfunction

  function automatic void add_new(input int unsigned issue, input int unsigned account,
                                  input bit sell, input big_t notional, input int expected);
    order_t o = blank_order(issue, account, sell);
    o.notional = AmountWidth'(notional);
    o.expected = expected;
    add_order(o);
  endfunction

  function automatic void add_replace(input int unsigned issue, input int unsigned account,
                                      input bit sell, input longint unsigned live_qty,
                                      input longint unsigned live_unit, input longint unsigned qty,
                                      input longint unsigned unit, input int expected);
    order_t o = blank_order(issue, account, sell);
    o.kind = KIND_REPLACE;
    o.hit = 1'b1;
    o.live_qty = QtyWidth'(live_qty);
    o.live_unit = UnitWidth'(live_unit);
    o.qty = QtyWidth'(qty);
    o.unit = UnitWidth'(unit);
    o.expected = expected;
    add_order(o);
  endfunction

  // Four random limits, drawn in order
  function automatic void add_random_limits(input int unsigned write, input int unsigned account,
                                            input big_t scale);
    big_t limits[4];
    foreach (limits[i]) limits[i] = random_amount(scale);
    add_limits(write, account, limits[0], limits[1], limits[2], limits[3]);
  endfunction

  function automatic void add_limits(input int unsigned write, input int unsigned account,
                                     input big_t max_open_buy, input big_t max_open_sell,
                                     input big_t max_long, input big_t max_short);
    limit_wr_t w;
    if (write <= cycle || write <= last_write || wr_at.exists(write + WriteOffset)) begin
      $fatal(1, "limit write cycle %0d is taken or out of order", write);
    end
    w.write = write;
    w.account = account;
    w.limits.max_open_buy = AmountWidth'(max_open_buy);
    w.limits.max_open_sell = AmountWidth'(max_open_sell);
    w.limits.max_long = AmountWidth'(max_long);
    w.limits.max_short = AmountWidth'(max_short);
    limit_wrs.push_back(w);
    wr_at[write+WriteOffset] = limit_wrs.size() - 1;
    last_write = write;
    note_event(write + WriteOffset);
  endfunction

  function automatic void add_report(input int unsigned merge, input int unsigned account,
                                     input bit sell, input big_t released, input bit pos_valid,
                                     input big_t pos_delta);
    report_t r;
    if (merge + AmountOffset <= cycle || (reports.size() > 0 && merge <= last_merge)) begin
      $fatal(1, "report merge cycle %0d is past or out of order", merge);
    end
    r.merge = merge;
    r.account = account;
    r.sell = sell;
    r.auto_release = released < 0;
    r.released = (released < 0) ? '0 : AmountWidth'(released);
    r.pos_valid = pos_valid;
    r.pos_delta = AmountWidth'(pos_delta);
    r.group = 1'b0;
    r.buy_released = '0;
    r.sell_released = '0;
    reports.push_back(r);
    amt_at[merge+AmountOffset] = reports.size() - 1;
    last_merge = merge;
    note_event(merge + AmountOffset);
  endfunction

  // Report of a group: each leg's release as a signed amount, negative for a
  // sell leg, summed per side as the report amounts deliver them. An empty list
  // draws random releases on both sides when the report is driven.
  function automatic void add_group_report(input int unsigned merge, input int unsigned account,
                                           input big_t leg_released[$], input bit pos_valid,
                                           input bit pos_sell, input big_t pos_delta);
    big_t side_sum[2] = '{0, 0};
    add_report(merge, account, pos_sell, (leg_released.size() == 0) ? -1 : 0, pos_valid, pos_delta);
    foreach (leg_released[leg]) begin
      if (leg_released[leg] < 0) side_sum[1] += -leg_released[leg];
      else side_sum[0] += leg_released[leg];
    end
    reports[$].group = 1'b1;
    reports[$].buy_released = AmountWidth'(side_sum[0]);
    reports[$].sell_released = AmountWidth'(side_sum[1]);
  endfunction

  // Drive the inputs of the current cycle
  task automatic drive_cycle();
    iss_valid = 1'b0;
    iss = $bits(iss)'(random_bits(filler));
    iss_lane_valid = 1'b0;
    iss_lane = $bits(iss_lane)'(random_bits(filler));
    look_valid = 1'b0;
    look = $bits(look)'(random_bits(filler));
    amt_valid = 1'b0;
    amt = $bits(amt)'(random_bits(filler));
    grp_iss = $bits(grp_iss)'(random_bits(filler));
    grp_lane = $bits(grp_lane)'(random_bits(filler));
    grp_amt_valid = 1'b0;
    grp_amt = $bits(grp_amt)'(random_bits(filler));
    acct_wr_valid = 1'b0;
    acct_wr = $bits(acct_wr)'(random_bits(filler));
    commit_valid = 1'b0;
    commit_accept = 1'b0;

    if (iss_at.exists(cycle)) begin
      order_t o = orders[iss_at[cycle]];
      iss_valid = 1'b1;
      iss.kind = o.kind;
      iss.sell = o.sell;
      iss.account = (o.kind == KIND_NONE) ? AcctWidth'(filler.next32()) : AcctWidth'(o.account);
      iss.qty = o.qty;
      grp_iss.group = o.group;
      grp_iss.tokens = LegCountWidth'(o.legs);
    end

    if (lane_at.exists(cycle)) begin
      order_t o = orders[lane_at[cycle]];
      iss_lane_valid = 1'b1;
      iss_lane.reason = '0;
      iss_lane.notional = o.notional;
      iss_lane.unit_notional = o.unit;
      look_valid = 1'b1;
      look.hit = o.hit;
      look.live_qty = o.live_qty;
      look.live_unit = o.live_unit;
      if (o.group) begin
        grp_lane = '0;
        for (int unsigned leg = 0; leg + 1 < o.legs; leg++) begin
          if (o.leg_sell[leg]) begin
            grp_lane.sell_legs = 1'b1;
            grp_lane.sell_held += GroupTotalWidth'(o.leg_notional[leg]);
          end else begin
            grp_lane.buy_legs = 1'b1;
            grp_lane.buy_held += GroupTotalWidth'(o.leg_notional[leg]);
          end
        end
      end
    end

    if (amt_at.exists(cycle)) begin
      int index = amt_at[cycle];
      report_t r = reports[index];
      if (r.group) begin
        if (r.auto_release) begin
          for (int side = 0; side < 2; side++) begin
            big_t room = model_reserved[r.account][side] - driven_released[r.account][side];
            big_t drawn = random_amount(saturate_amount(room));
            if (side == 0) r.buy_released = AmountWidth'(drawn);
            else r.sell_released = AmountWidth'(drawn);
          end
          reports[index] = r;
        end
        driven_released[r.account][0] += big_t'(r.buy_released);
        driven_released[r.account][1] += big_t'(r.sell_released);
        grp_amt_valid = 1'b1;
        grp_amt.account = AcctWidth'(r.account);
        grp_amt.buy_released = r.buy_released;
        grp_amt.sell_released = r.sell_released;
        grp_amt.pos_valid = r.pos_valid;
        grp_amt.pos_delta = r.pos_delta;
        grp_amt.pos_sell = r.sell;
      end else if (r.auto_release) begin
        big_t room = model_reserved[r.account][r.sell] - driven_released[r.account][r.sell];
        r.released = AmountWidth'(random_amount(saturate_amount(room)));
        reports[index].released = r.released;
      end
      if (!r.group) begin
        driven_released[r.account][r.sell] += big_t'(r.released);
        amt_valid = 1'b1;
      end
      amt.account = AcctWidth'(r.account);
      amt.sell = r.sell;
      amt.released = r.released;
      amt.pos_valid = r.pos_valid;
      amt.pos_delta = r.pos_delta;
    end

    if (wr_at.exists(cycle)) begin
      limit_wr_t w = limit_wrs[wr_at[cycle]];
      acct_wr_valid = 1'b1;
      acct_wr.account = AcctWidth'(w.account);
      acct_wr.limits = w.limits;
      acct_wr.thr = '0;
    end

    commit_valid = commit_at.exists(cycle);
  endtask

  // Score the commit of the current cycle and answer it
  task automatic commit_cycle();
    order_t o;
    big_t amount;
    bit update;
    int expected;
    bit accept;
    bit free;
    int unsigned key;
    big_t total[2];
    if (!commit_at.exists(cycle)) begin
      commit_seen_last = 1'b0;
      return;
    end
    o = orders[commit_at[cycle]];
    model_catch_up(o.issue);
    if (o.group) begin
      expected = model_group_reason(o, total);
      update   = 1'b1;
    end else begin
      expected = model_reason(o, amount, update);
    end
    checks++;
    // Another unit rejects a replace without a target, so its reason here is free
    free = o.kind == KIND_REPLACE && !o.hit;
    if (!free && int'(reason) != expected) begin
      errors++;
      $error("cycle %0d: order issued in %0d on account %0d side %0d: reason %0d, expected %0d",
             cycle, o.issue, o.account, o.sell, reason, expected);
    end
    if (o.expected != DontCare && int'(reason) != o.expected) begin
      errors++;
      $error("cycle %0d: order issued in %0d on account %0d: reason %0d, directed %0d", cycle,
             o.issue, o.account, reason, o.expected);
    end
    if (int'(reason) < ReasonCount) reason_count[int'(reason)]++;
    accept = reason == RSN_NONE && !o.other_reject;
    commit_accept = accept;
    key = o.account * 2 + int'(o.sell);
    if (accept && o.group) begin
      group_commits++;
      if (commit_seen_last && commit_key_last / 2 == o.account) group_forwarded++;
      model_reserved[o.account][0] += total[0];
      model_reserved[o.account][1] += total[1];
    end else if (accept && update) begin
      if (commit_seen_last && commit_key_last == key) forwarded_commits++;
      if (commit_seen_last && commit_key_last / 2 == o.account && commit_group_last) begin
        group_forwarded++;
      end
      model_reserved[o.account][o.sell] += amount;
    end
    commit_seen_last  = accept && update;
    commit_group_last = o.group;
    commit_key_last   = key;
  endtask

  initial begin : driver
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      #0.2;
      drive_cycle();
      #0.4;
      commit_cycle();
    end
  end

  // Wait for every scheduled event to pass
  task automatic drain();
    while (cycle < last_event + Margin) @(posedge clk);
  endtask

  // Reset in the middle of whatever runs and wait for the clear
  task automatic reset_and_init();
    int unsigned start;
    #0.7;
    rst_n = 1'b0;
    model_reset();
    repeat (3) @(posedge clk);
    #0.5;
    rst_n = 1'b1;
    start = cycle;
    while (!init_done) begin
      @(posedge clk);
      #0.1;
      if (cycle - start > Accounts + 4) begin
        $fatal(1, "initialization did not end within %0d cycles", Accounts + 4);
      end
    end
    checks++;
    if (cycle - start != Accounts) begin
      errors++;
      $error("initialization took %0d cycles, expected %0d", cycle - start, Accounts);
    end
    last_event = cycle;
  endtask

  // Each of the four limits accepted and rejected
  task automatic test_limits();
    int unsigned base = cycle + 4;
    int unsigned first = base + 20;
    $display("[%0d] limits: open buy, open sell, long, short", cycle);
    add_limits(base, 1, 1000, 0, 1000, 0);
    add_limits(base + 2, 2, 0, 1000, 0, 500);
    add_report(base, 1, 0, 0, 1, 300);
    add_new(first, 1, 0, 700, Pass);
    add_new(first + 1, 1, 0, 1, Long);
    add_new(first + 2, 1, 0, 301, OpenBuy);
    add_new(first + 3, 1, 0, 0, Pass);
    add_new(first + 4, 2, 1, 500, Pass);
    add_new(first + 5, 2, 1, 1, Short);
    add_report(first + 6, 2, 0, 0, 1, 200);
    add_report(first + 7, 1, 0, 700, 0, 0);
    add_new(first + 22, 2, 1, 200, Pass);
    add_new(first + 23, 2, 1, 301, OpenSell);
    add_new(first + 24, 2, 1, 300, Short);
    add_new(first + 25, 1, 0, 300, Pass);
    add_new(first + 26, 1, 0, 701, OpenBuy);
    add_new(first + 27, 1, 0, 400, Pass);
    add_new(first + 28, 1, 1, 1, OpenSell);
    add_new(first + 29, 15, 0, 1, OpenBuy);
    add_new(first + 30, 15, 0, 0, Pass);
    add_new(first + 31, 15, 1, 0, Pass);
    add_new(first + 32, 15, 1, 1, OpenSell);
    drain();
  endtask

  // Limit commits seen from issue W + 3
  task automatic test_limit_visibility();
    int unsigned write = cycle + 4;
    $display("[%0d] limits: commit visibility at issue W + 3", cycle);
    add_limits(write, 4, 100, 0, 100, 0);
    add_new(write + 2, 4, 0, 50, OpenBuy);
    add_new(write + 3, 4, 0, 50, Pass);
    add_limits(write + 10, 4, 0, 0, 100, 0);
    add_new(write + 12, 4, 0, 10, Pass);
    add_new(write + 13, 4, 0, 10, OpenBuy);
    add_limits(write + 20, 4, 1000, 0, 1000, 0);
    add_new(write + 22, 4, 0, 1, OpenBuy);
    add_new(write + 23, 4, 0, 1, Pass);
    drain();
  endtask

  // Limit lowered below current exposure
  task automatic test_lowered_limit();
    int unsigned base = cycle + 4;
    order_t o;
    $display("[%0d] limits: lowered below current exposure", cycle);
    add_limits(base, 3, 10000, 10000, 10000, 10000);
    add_new(base + 3, 3, 0, 8000, Pass);
    add_new(base + 4, 3, 1, 8000, Pass);
    add_limits(base + 5, 3, 5000, 5000, 10000, 10000);
    add_new(base + 8, 3, 0, 1, OpenBuy);
    add_replace(base + 9, 3, 0, 80, 100, 50, 100, Pass);
    add_replace(base + 10, 3, 0, 80, 100, 81, 100, OpenBuy);
    add_replace(base + 11, 3, 0, 80, 100, 10, 200, OpenBuy);
    add_replace(base + 12, 3, 0, 80, 100, 80, 100, Pass);
    add_replace(base + 13, 3, 1, 80, 100, 1, 1, Pass);
    add_replace(base + 14, 3, 1, 80, 100, 80, 101, OpenSell);
    o = blank_order(base + 15, 3, 0);
    o.kind = KIND_CANCEL;
    o.expected = Pass;
    add_order(o);
    o = blank_order(base + 16, 3, 0);
    o.kind = KIND_REPLACE;
    o.hit = 1'b0;
    o.other_reject = 1'b1;
    add_order(o);
    o = blank_order(base + 17, 3, 0);
    o.kind = KIND_NONE;
    o.expected = Pass;
    add_order(o);
    add_limits(base + 18, 3, 8001, 8000, 10000, 8000);
    add_new(base + 21, 3, 0, 1, Pass);
    add_new(base + 22, 3, 0, 1, OpenBuy);
    add_new(base + 23, 3, 1, 1, OpenSell);
    add_replace(base + 24, 3, 0, 1, 1, 1, 1, Pass);
    add_limits(base + 25, 3, 9000, 9000, 10000, 8600);
    add_replace(base + 28, 3, 0, 80, 100, 90, 100, OpenBuy);
    add_replace(base + 29, 3, 0, 80, 100, 89, 100, Pass);
    add_new(base + 30, 3, 0, 99, Pass);
    add_new(base + 31, 3, 0, 1, OpenBuy);
    add_replace(base + 32, 3, 1, 80, 100, 80, 200, OpenSell);
    add_replace(base + 33, 3, 1, 100, 80, 100, 85, Pass);
    add_replace(base + 34, 3, 1, 100, 80, 100, 82, Short);
    drain();
  endtask

  // Orders on one account in consecutive cycles
  task automatic test_burst();
    int unsigned base = cycle + 4;
    int unsigned first = base + 12;
    order_t o;
    $display("[%0d] burst: four orders on one account in four cycles", cycle);
    add_limits(base, 5, 1000, 1000, 1000, 1000);
    add_limits(base + 1, 6, 1000, 1000, 1000, 1000);
    add_limits(base + 2, 16, 1000, 1000, 1000, 1000);
    add_limits(base + 3, 17, 1000, 1000, 1000, 1000);
    add_limits(base + 4, 18, 1000, 1000, 1000, 1000);
    add_limits(base + 5, 19, 100000, 100000, 100000, 100000);
    add_new(first, 5, 0, 300, Pass);
    add_new(first + 1, 5, 0, 300, Pass);
    add_new(first + 2, 5, 0, 300, Pass);
    add_new(first + 3, 5, 0, 300, OpenBuy);
    add_new(first + 4, 6, 1, 400, Pass);
    add_new(first + 5, 6, 1, 400, Pass);
    add_new(first + 6, 6, 1, 300, OpenSell);
    add_new(first + 7, 6, 1, 200, Pass);
    o = blank_order(first + 8, 16, 0);
    o.notional = 400;
    o.other_reject = 1'b1;
    o.expected = Pass;
    add_order(o);
    add_new(first + 9, 16, 0, 400, Pass);
    add_new(first + 10, 16, 0, 300, Pass);
    add_new(first + 11, 16, 0, 300, Pass);
    add_new(first + 12, 17, 0, 600, Pass);
    add_new(first + 13, 17, 1, 600, Pass);
    add_new(first + 14, 18, 0, 600, Pass);
    add_new(first + 15, 17, 0, 600, OpenBuy);
    add_new(first + 16, 17, 1, 400, Pass);
    add_new(first + 17, 18, 0, 400, Pass);
    add_new(first + 18, 18, 0, 1, OpenBuy);
    add_new(first + 19, 17, 0, 400, Pass);
    add_new(first + 20, 17, 0, 1, OpenBuy);
    add_replace(first + 21, 19, 0, 100, 100, 300, 100, Pass);
    add_replace(first + 22, 19, 0, 100, 100, 500, 100, Pass);
    add_replace(first + 23, 19, 0, 100, 100, 100, 400, Pass);
    add_replace(first + 24, 19, 0, 200, 100, 200, 301, OpenBuy);
    add_replace(first + 25, 19, 0, 200, 100, 200, 150, Pass);
    add_new(first + 26, 19, 0, 1, OpenBuy);
    drain();
  endtask

  // Report effects seen from issue R + 16
  task automatic test_report_visibility();
    int unsigned base = cycle + 4;
    int unsigned merge = base + 14;
    int unsigned second = merge + 24;
    int unsigned third = second + 24;
    $display("[%0d] reports: release and position visible at issue R + 16", cycle);
    add_limits(base, 7, 1000, 1000, 1000, 1000);
    add_limits(base + 1, 8, 1000000, 1000000, 1000, 1000);
    add_new(base + 4, 7, 0, 1000, Pass);
    add_report(merge, 7, 0, 1000, 0, 0);
    add_new(merge + 15, 7, 0, 1, OpenBuy);
    add_new(merge + 16, 7, 0, 1, Pass);
    add_new(merge + 17, 7, 0, 999, Pass);
    add_new(merge + 18, 7, 0, 1, OpenBuy);
    add_report(second, 8, 0, 0, 1, 500);
    add_new(second + 15, 8, 0, 600, Pass);
    add_new(second + 16, 8, 0, 1, Long);
    add_report(second + 17, 8, 0, 0, 1, 100);
    add_report(second + 18, 8, 1, 0, 1, 100);
    add_new(second + 33, 8, 0, 1, Long);
    add_new(second + 34, 8, 1, 1, Pass);
    // Back-to-back reports on one account forward through the update
    add_report(third, 7, 0, 100, 1, 10);
    add_report(third + 1, 7, 0, 200, 1, 20);
    add_report(third + 2, 7, 1, 0, 1, 5);
    add_report(third + 3, 7, 0, 300, 0, 0);
    add_report(third + 4, 8, 0, 0, 1, 7);
    add_report(third + 5, 7, 0, 50, 1, 1);
    add_report(third + 7, 7, 1, 0, 1, 40);
    add_new(third + 23, 7, 0, 650, Pass);
    add_new(third + 24, 7, 0, 1, OpenBuy);
    add_new(third + 25, 8, 1, 0, Pass);
    drain();
  endtask

  // Reserve and release until the cumulative totals pass 2^64 twice. Each round
  // checks the limit once through the forwarding window and once through the
  // table after the reservation has been written.
  task automatic test_wrap();
    int unsigned base = cycle + 4;
    int unsigned issue = base + 4;
    $display("[%0d] wrap: %0d rounds of 50u reserved and released, u = 2^56", cycle, WrapRounds);
    add_limits(base, 9, 50 * Unit56, 50 * Unit56, AmountMax, AmountMax);
    for (int unsigned round = 0; round < WrapRounds; round++) begin
      bit sell = round % 2 != 0;
      int reject = sell ? OpenSell : OpenBuy;
      add_new(issue, 9, sell, 30 * Unit56, Pass);
      add_new(issue + 1, 9, sell, 30 * Unit56, reject);
      add_new(issue + CommitOffset + 3, 9, sell, 30 * Unit56, reject);
      add_new(issue + CommitOffset + 4, 9, sell, 20 * Unit56, Pass);
      add_new(issue + CommitOffset + 5, 9, sell, 1, reject);
      add_new(issue + 2 * CommitOffset + 8, 9, sell, 1, reject);
      add_report(issue + 2 * CommitOffset + 9, 9, sell, 50 * Unit56, 0, 0);
      issue += 2 * CommitOffset + 9 + RptVisible;
    end
    drain();
  endtask

  // Headroom and forwarded sums at the edges of their ranges
  task automatic test_extremes();
    int unsigned base = cycle + 4;
    int unsigned merge = base + 14;
    int unsigned first = merge + 4 + RptVisible;
    $display("[%0d] extremes: saturated positions with large replaces, sums near 2^63", cycle);
    add_limits(base, 14, AmountMax, AmountMax, AmountMax, AmountMax);
    add_limits(base + 1, 32, AmountMax, AmountMax, AmountMax, AmountMax);
    add_limits(base + 2, 33, AmountMax, AmountMax, AmountMax, AmountMax);
    add_new(base + 6, 33, 0, AmountMax - 1, Pass);
    add_report(merge, 14, 1, 0, 1, AmountMax);
    add_report(merge + 1, 14, 1, 0, 1, AmountMax);
    add_report(merge + 2, 32, 0, 0, 1, AmountMax);
    add_report(merge + 3, 32, 0, 0, 1, AmountMax);
    add_report(merge + 4, 33, 0, AmountMax - 1, 0, 0);
    add_replace(first, 14, 0, 1 << 30, 1 << 32, 1 << 30, (1 << 32) + 1000, Pass);
    add_replace(first + 1, 32, 1, 1 << 30, 1 << 32, 1 << 30, (1 << 32) + 1000, Pass);
    add_replace(first + 2, 14, 0, 1 << 31, (1 << 47) - 1, 1 << 31, (1 << 48) - 1, Pass);
    add_new(first + 3, 33, 0, 1, Pass);
    add_new(first + 4, 33, 0, AmountMax - 1, Pass);
    add_new(first + 5, 33, 0, 1, OpenBuy);
    add_new(first + 6, 33, 0, 0, Pass);
    drain();
  endtask

  // Position saturation at both bounds
  task automatic test_saturation();
    int unsigned base = cycle + 4;
    int unsigned merge = base + 8;
    int unsigned first = merge + 12 + RptVisible;
    $display("[%0d] position: saturation at +-(2^63 - 1)", cycle);
    add_limits(base, 10, AmountMax, AmountMax, Quarter - 1 + 100, AmountMax);
    add_limits(base + 1, 11, AmountMax, AmountMax, AmountMax, Quarter - 1 + 100);
    add_limits(base + 2, 12, AmountMax, AmountMax, AmountMax, 0);
    add_limits(base + 3, 13, AmountMax, AmountMax, 0, AmountMax);
    for (int unsigned k = 0; k < 3; k++) begin
      add_report(merge + k, 10, 0, 0, 1, Quarter);
    end
    for (int unsigned k = 0; k < 3; k++) begin
      add_report(merge + 3 + k, 11, 1, 0, 1, Quarter);
    end
    add_report(merge + 6, 10, 1, 0, 1, Quarter);
    add_report(merge + 7, 11, 0, 0, 1, Quarter);
    add_report(merge + 8, 12, 0, 0, 1, AmountMax);
    add_report(merge + 9, 12, 0, 0, 1, AmountMax);
    add_report(merge + 10, 13, 1, 0, 1, AmountMax);
    add_report(merge + 11, 13, 1, 0, 1, AmountMax);
    add_new(first, 10, 0, 100, Pass);
    add_new(first + 1, 10, 0, 1, Long);
    add_new(first + 2, 11, 1, 100, Pass);
    add_new(first + 3, 11, 1, 1, Short);
    add_new(first + 4, 12, 1, AmountMax, Pass);
    add_new(first + 5, 12, 1, 1, OpenSell);
    add_new(first + 6, 12, 0, 1, Long);
    add_new(first + 7, 13, 0, AmountMax, Pass);
    add_new(first + 8, 13, 0, 1, OpenBuy);
    add_new(first + 9, 13, 1, 1, Short);
    drain();
  endtask

  // Groups checked on both sides in one commit, next to single orders
  task automatic test_groups();
    int unsigned base = cycle + 4;
    int unsigned first = base + 12;
    int unsigned second;
    order_t o;
    $display("[%0d] groups: both sides, a side with no leg, limits met and exceeded by one", cycle);
    add_limits(base, 40, 1000, 1000, 1000, 1000);
    add_limits(base + 1, 41, 10000, 10000, 500, 700);
    add_limits(base + 2, 42, AmountMax, AmountMax, AmountMax, AmountMax);
    add_report(base, 41, 0, 0, 1, 200);

    // One account, commits in consecutive cycles
    add_group(first, 40, '{300, -200, 100}, Pass);
    add_new(first + 1, 40, 0, 600, Pass);
    add_group(first + 2, 40, '{-300, -500}, Pass);
    add_group(first + 3, 40, '{1, -1}, OpenBuy);
    add_group(first + 4, 40, '{-1, 0}, OpenSell);
    add_new(first + 5, 40, 1, 1, OpenSell);
    add_new(first + 6, 40, 0, 1, OpenBuy);
    add_group(first + 7, 40, '{0, SellZero, 0, SellZero}, Pass);

    // Long and short against a position of 200
    add_group(first + 8, 41, '{300, -100}, Pass);
    add_group(first + 9, 41, '{1, -1000}, Long);
    add_group(first + 10, 41, '{-800, SellZero}, Pass);
    add_group(first + 11, 41, '{-1, SellZero}, Short);
    add_new(first + 12, 41, 1, 1, Short);
    add_new(first + 13, 41, 0, 1, Long);

    // Totals at and past 2^63
    add_group(first + 14, 42, '{Quarter * 2 - 1, 1}, MaxNotional);
    add_group(first + 15, 42, '{AmountMax, -AmountMax, -AmountMax, -AmountMax}, MaxNotional);
    add_group(first + 16, 42, '{Quarter, Quarter - 1, -Quarter}, Pass);
    add_new(first + 17, 42, 0, 1, OpenBuy);
    add_new(first + 18, 42, 1, Quarter - 1, Pass);
    add_group(first + 19, 42, '{0, -1}, OpenSell);

    // A rejected group reserves nothing, and a side with no leg passes over its limit
    add_limits(first + 20, 40, 500, 1000, 1000, 1000);
    o = group_order(first + 24, 40, '{-100, -100});
    o.other_reject = 1'b1;
    o.expected = OpenSell;
    add_order(o);
    add_group(first + 25, 40, '{SellZero, 0}, OpenBuy);
    add_group(first + 26, 40, '{SellZero, SellZero}, Pass);

    // Group reports release both sides, visible from issue R + 16
    second = first + 30;
    add_group_report(second, 40, '{3 * 100, -2 * 50, 1 * 100, -4 * 25}, 1, 1, 30);
    add_group(second + 15, 40, '{-170, SellZero}, OpenSell);
    add_group(second + 16, 40, '{-170, SellZero}, Pass);
    add_new(second + 17, 40, 1, 1, Short);
    add_limits(second + 17, 40, 1000, 1000, 1000, 1000);
    add_new(second + 20, 40, 0, 400, Pass);
    add_new(second + 21, 40, 0, 1, OpenBuy);
    add_group_report(second + 22, 41, '{-800, 300}, 1, 0, 100);
    add_group(second + 22 + RptVisible, 41, '{1, -1}, Pass);
    add_group(second + 23 + RptVisible, 41, '{200, -799}, Long);
    drain();
  endtask

  // Per-leg releases summed by side, and the position change of the filled leg. The expected
  // result type is declared here because Verilator cannot emit a typedef local to a task.
  typedef struct {
    bit valid;
    bit group;
    int unsigned account;
    big_t buy;
    big_t sell;
    big_t released;
    bit pos_valid;
    bit pos_sell;
    big_t pos_delta;
  } amt_expect_t;

  task automatic test_report_amounts(input int unsigned count);
    amt_expect_t expect_q[$];
    int unsigned group_count = 0;
    $display("[%0d] report amounts: %0d results, one multiplier per leg", cycle, count);
    for (int unsigned k = 0; k < count + AmountStages; k++) begin
      amt_expect_t e;
      @(posedge clk);
      #0.2;
      amt_res_valid = 1'b0;
      amt_res = $bits(amt_res)'(random_bits(filler));
      amt_grp_res = $bits(amt_grp_res)'(random_bits(filler));
      e.valid = 1'b0;
      if (k < count && rng.range(0, 9) < 8) begin
        big_t live_before;
        big_t live_after;
        amt_res_valid = 1'b1;
        amt_res.outcome = (rng.range(0, 9) < 8) ? RPT_OUT_APPLIED : RPT_OUT_UNKNOWN;
        amt_res.account = AcctWidth'(rng.range(0, Accounts - 1));
        amt_res.sell = rng.range(0, 1) != 0;
        amt_res.is_fill = rng.range(0, 1) != 0;
        amt_res.tick = TickWidth'(rng.next32());
        amt_res.fill_price = (rng.range(0, 3) == 0) ? PriceWidth'(rng.next32()) :
            PriceWidth'(rng.range(1, 1000));
        amt_res.fill_qty = (rng.range(0, 3) == 0) ? QtyWidth'(rng.next32()) :
            QtyWidth'(rng.range(1, 1000));
        amt_res.pending_before = 1'b0;
        amt_res.pending_after = 1'b0;
        amt_res.live_before.qty = QtyWidth'(rng.range(0, 100000));
        amt_res.live_before.unit_notional = UnitWidth'(rng.range(0, 100000));
        amt_res.live_after.qty = QtyWidth'(rng.range(0, amt_res.live_before.qty));
        amt_res.live_after.unit_notional = amt_res.live_before.unit_notional;
        amt_grp_res.group = rng.range(0, 1) != 0;
        e.valid = amt_res.outcome == RPT_OUT_APPLIED;
        e.group = amt_grp_res.group;
        e.account = amt_res.account;
        e.buy = 0;
        e.sell = 0;
        for (int leg = 0; leg < LegMax; leg++) begin
          big_t product;
          amt_grp_res.legs[leg].sell = rng.range(0, 1) != 0;
          // Products stay below 2^61, so four legs of a side sum below 2^63
          if (rng.range(0, 1) != 0) begin
            amt_grp_res.legs[leg].released_qty  = QtyWidth'(rng.next32() >> 1);
            amt_grp_res.legs[leg].unit_notional = UnitWidth'(rng.next32() >> 2);
          end else begin
            amt_grp_res.legs[leg].released_qty  = QtyWidth'(rng.next32() >> 19);
            amt_grp_res.legs[leg].unit_notional = UnitWidth'({rng.next32(), rng.next32()} >> 16);
          end
          if (rng.range(0, 2) == 0) amt_grp_res.legs[leg].released_qty = '0;
          product = big_t'(amt_grp_res.legs[leg].released_qty) *
              big_t'(amt_grp_res.legs[leg].unit_notional);
          if (amt_grp_res.legs[leg].sell) e.sell += product;
          else e.buy += product;
        end
        live_before = big_t'(amt_res.live_before.qty) * big_t'(amt_res.live_before.unit_notional);
        live_after = big_t'(amt_res.live_after.qty) * big_t'(amt_res.live_after.unit_notional);
        e.released = live_before - live_after;
        e.pos_valid = amt_res.is_fill;
        e.pos_sell = amt_res.sell;
        e.pos_delta = saturate_amount(
            big_t'(amt_res.fill_qty) * big_t'(amt_res.fill_price) * big_t'(amt_res.tick));
      end
      expect_q.push_back(e);
      #0.4;
      if (expect_q.size() > AmountStages) begin
        e = expect_q.pop_front();
        checks++;
        if (amt_out_valid !== (e.valid && !e.group) || amt_grp_out_valid !== (e.valid && e.group))
        begin
          errors++;
          $error("cycle %0d: amount strobes single %0b group %0b, expected %0b %0b", cycle,
                 amt_out_valid, amt_grp_out_valid, e.valid && !e.group, e.valid && e.group);
        end else if (e.valid && e.group) begin
          group_count++;
          if (int'(amt_grp_out.account) != e.account ||
              big_t'(amt_grp_out.buy_released) != e.buy ||
              big_t'(amt_grp_out.sell_released) != e.sell ||
              amt_grp_out.pos_valid != e.pos_valid || amt_grp_out.pos_sell != e.pos_sell ||
              (e.pos_valid && big_t'(amt_grp_out.pos_delta) != e.pos_delta)) begin
            errors++;
            $error("cycle %0d: group amounts buy %0d sell %0d position %0d, expected %0d %0d %0d",
                   cycle, amt_grp_out.buy_released, amt_grp_out.sell_released,
                   amt_grp_out.pos_delta, e.buy, e.sell, e.pos_delta);
          end
        end else if (e.valid) begin
          if (int'(amt_out.account) != e.account || big_t'(amt_out.released) != e.released ||
              amt_out.sell != e.pos_sell || amt_out.pos_valid != e.pos_valid ||
              (e.pos_valid && big_t'(amt_out.pos_delta) != e.pos_delta)) begin
            errors++;
            $error("cycle %0d: single amounts released %0d position %0d, expected %0d %0d", cycle,
                   amt_out.released, amt_out.pos_delta, e.released, e.pos_delta);
          end
        end
      end
    end
    amt_res_valid = 1'b0;
    $display("[%0d] report amounts: %0d group results checked", cycle, group_count);
  endtask

  // Groups and single orders at random on a few accounts
  task automatic test_random_groups(input int unsigned count, input int unsigned first_account,
                                    input int unsigned accounts, input int unsigned wide_percent);
    int unsigned base = cycle + 4;
    int unsigned issue;
    int unsigned merge;
    int unsigned write;
    big_t scale;
    $display("[%0d] random groups: %0d units on accounts %0d to %0d, %0d%% wide", cycle, count,
             first_account, first_account + accounts - 1, wide_percent);
    write = base;
    for (int unsigned k = 0; k < accounts; k++) begin
      scale = (rng.range(0, 99) < wide_percent) ? AmountMax : big_t'(1) <<< 20;
      add_random_limits(write, first_account + k, scale);
      write += 2;
    end
    issue = write + 2;
    merge = base;
    for (int unsigned k = 0; k < count; k++) begin
      order_t o;
      int unsigned account = first_account + rng.range(0, accounts - 1);
      bit wide = rng.range(0, 99) < wide_percent;
      issue += (rng.range(0, 9) < 7) ? 1 : rng.range(2, 6);
      scale = wide ? AmountMax : big_t'(1) <<< 18;
      if (rng.range(0, 99) < 60) begin
        big_t legs[$];
        int unsigned count_legs = rng.range(LegMin, LegMax);
        for (int unsigned leg = 0; leg < count_legs; leg++) begin
          big_t notional = random_amount(scale);
          if (rng.range(0, 1) != 0) legs.push_back(notional);
          else if (notional == 0) legs.push_back(SellZero);
          else legs.push_back(-notional);
        end
        o = group_order(issue, account, legs);
      end else begin
        o = blank_order(issue, account, rng.range(0, 1) != 0);
        o.notional = AmountWidth'(random_amount(scale));
      end
      if (rng.range(0, 9) == 0) o.other_reject = 1'b1;
      add_order(o);

      // Group and single reports
      while (merge + AmountOffset < issue + 10) begin
        merge += (rng.range(0, 9) < 6) ? 1 : rng.range(2, 5);
        if (merge + AmountOffset > cycle && rng.range(0, 99) < 50) begin
          int unsigned report_account = first_account + rng.range(0, accounts - 1);
          big_t delta_scale = (rng.range(0, 99) < wide_percent) ? AmountMax : big_t'(1) <<< 16;
          big_t none[$];
          if (rng.range(0, 1) != 0) begin
            add_group_report(merge, report_account, none, rng.range(0, 1) != 0, rng.range(0, 1
                             ) != 0, random_amount(delta_scale));
          end else begin
            add_report(merge, report_account, rng.range(0, 1) != 0, -1, rng.range(0, 1) != 0,
                       random_amount(delta_scale));
          end
        end
      end

      if (issue > cycle + 64) begin
        while (issue > cycle + 32) @(posedge clk);
      end
    end
    drain();
  endtask

  // Random traffic on a few accounts
  task automatic test_random(input int unsigned count, input int unsigned first_account,
                             input int unsigned accounts, input int unsigned wide_percent,
                             input bit reset_midway);
    int unsigned base = cycle + 4;
    int unsigned issue;
    int unsigned merge;
    int unsigned write;
    int unsigned reset_at;
    big_t scale;
    $display("[%0d] random: %0d orders on accounts %0d to %0d, %0d%% wide%s", cycle, count,
             first_account, first_account + accounts - 1, wide_percent,
             reset_midway ? ", reset midway" : "");
    write = base;
    for (int unsigned k = 0; k < accounts; k++) begin
      scale = (rng.range(0, 99) < wide_percent) ? AmountMax : big_t'(1) <<< 20;
      add_random_limits(write, first_account + k, scale);
      write += 2;
    end
    issue = write + 2;
    merge = base;
    reset_at = 0;
    for (int unsigned k = 0; k < count; k++) begin
      order_t o;
      int unsigned account = first_account + rng.range(0, accounts - 1);
      bit wide = rng.range(0, 99) < wide_percent;
      int unsigned pick = rng.range(0, 99);
      issue += (rng.range(0, 9) < 7) ? 1 : rng.range(2, 6);
      o = blank_order(issue, account, rng.range(0, 1) != 0);
      scale = wide ? AmountMax : big_t'(1) <<< 18;
      if (pick < 50) begin
        o.kind = KIND_NEW;
        o.notional = AmountWidth'(random_amount(scale));
      end else if (pick < 80) begin
        o.kind = KIND_REPLACE;
        o.hit = rng.range(0, 19) != 0;
        o.other_reject = !o.hit;
        if (!wide) begin
          o.live_qty = QtyWidth'(rng.range(0, 600));
          o.live_unit = UnitWidth'(rng.range(0, 600));
          o.qty = QtyWidth'(rng.range(1, 600));
          o.unit = UnitWidth'(rng.range(0, 600));
        end
      end else if (pick < 90) begin
        o.kind = KIND_CANCEL;
      end else begin
        o.kind = KIND_NONE;
      end
      if (rng.range(0, 9) == 0) o.other_reject = 1'b1;
      add_order(o);

      // Reports
      while (merge + AmountOffset < issue + 10) begin
        merge += (rng.range(0, 9) < 6) ? 1 : rng.range(2, 5);
        if (merge + AmountOffset > cycle && rng.range(0, 99) < 60) begin
          int unsigned report_account = first_account + rng.range(0, accounts - 1);
          big_t delta_scale = (rng.range(0, 99) < wide_percent) ? AmountMax : big_t'(1) <<< 16;
          bit report_sell = rng.range(0, 1) != 0;
          bit report_fill = rng.range(0, 1) != 0;
          add_report(merge, report_account, report_sell, -1, report_fill, random_amount(delta_scale
                     ));
        end
      end

      // Limit commits now and then
      if (rng.range(0, 149) == 0 && issue > write + 1) begin
        scale = (rng.range(0, 99) < wide_percent) ? AmountMax : big_t'(1) <<< 20;
        write = issue - 1;
        add_random_limits(write, first_account + rng.range(0, accounts - 1), scale);
      end

      if (reset_midway && k == count / 2) reset_at = issue;

      // Keep the schedule a short way ahead of the clock
      if (issue > cycle + 64) begin
        while (issue > cycle + 32) begin
          @(posedge clk);
          if (reset_at != 0 && cycle >= reset_at) break;
        end
      end
      if (reset_at != 0 && cycle >= reset_at) begin
        $display("[%0d] random: reset in mid-traffic", cycle);
        reset_and_init();
        return;
      end
    end
    drain();
  endtask

  // Watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog expired after %0d cycles", WatchdogCycles);
  end

  initial begin : main
    $display("tb_mrg_expo: seed %0d, %0d accounts", plusarg_seed(), Accounts);
    checks = 0;
    errors = 0;
    forwarded_commits = 0;
    group_commits = 0;
    group_forwarded = 0;
    last_event = 0;
    for (int code = 0; code < ReasonCount; code++) reason_count[code] = 0;
    rst_n = 1'b0;
    amt_res_valid = 1'b0;
    model_reset();
    drive_cycle();
    repeat (2) @(posedge clk);
    reset_and_init();
    $display("[%0d] initialization done", cycle);

    test_limits();
    test_limit_visibility();
    test_lowered_limit();
    test_burst();
    test_report_visibility();
    test_wrap();
    test_saturation();
    test_extremes();
    test_groups();
    test_report_amounts(AmountReports);
    test_random(SmallOrders, 20, 4, 0, 1'b0);
    test_random(WideOrders, 24, 4, 30, 1'b0);
    test_random(SmallOrders, 28, 3, 10, 1'b1);
    test_random(AfterResetOrders, 28, 3, 10, 1'b0);
    test_random_groups(GroupOrders, 34, 2, 0);
    test_random_groups(GroupOrders, 36, 3, 30);

    $display(
        "tb_mrg_expo: reasons seen: none %0d, open buy %0d, open sell %0d, long %0d, short %0d",
        reason_count[Pass], reason_count[OpenBuy], reason_count[OpenSell], reason_count[Long],
        reason_count[Short]);
    $display("tb_mrg_expo: %0d accepted commits followed a commit of the same key",
             forwarded_commits);
    $display("tb_mrg_expo: %0d groups accepted, %0d commits next to a group on one account",
             group_commits, group_forwarded);
    $display("tb_mrg_expo: %0d checks, %0d errors", checks, errors);
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
