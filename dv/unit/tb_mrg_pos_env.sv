// Share limits test environment

`timescale 1ns / 1ps

module tb_mrg_pos_env
  import mrg_pkg::*;
  import tb_mrg_rng_pkg::*;
#(
    parameter mrg_cfg_t CFG = CFG_SMALL,
    parameter type lane_t = pos_lane_t,
    parameter type look_t = oid_look_t,
    parameter type amt_t = pos_amt_t,
    // Stream of this environment's generators, and whether its types carry
    // quantities wide enough to wrap the totals and saturate positions
    parameter int STREAM = 0,
    parameter bit WIDE = 1'b0,
    parameter string NAME = "small"
) (
    input  logic        clk,
    input  logic        start,
    output logic        done,
    output int unsigned errors,
    output int unsigned checks
);

  // Each environment draws from its own streams: stimulus, and filler for idle inputs
  tb_mrg_rng rng = new(2 * STREAM);
  tb_mrg_rng filler = new(2 * STREAM + 1);

  typedef logic signed [127:0] big_t;

  // Timing from the specification: commit in I + 9, share terms in I + 2,
  // lookup in I + 4, amounts in R + 14, a report seen by orders with
  // I >= R + 16, and a share read with W = X + 3 that counts the commits with
  // C <= W - 4 and the reports with R <= W - 21
  localparam int unsigned Securities = CFG.securities;
  localparam int unsigned CommitAt = 9;
  localparam int unsigned PosAt = PosIssueOffset;
  localparam int unsigned LookAt = OidLookupOffset;
  localparam int unsigned AmountAt = PosAmountOffset;
  localparam int unsigned ReportSeen = 16;
  localparam int unsigned SnapRequestAt = 1;
  localparam int unsigned SnapFirstRead = 2;
  localparam int unsigned SnapRsp = 3;
  localparam int unsigned SnapCommitBefore = 4;
  localparam int unsigned SnapReportBefore = 21;
  localparam int unsigned SnapWMax = 10;
  localparam int unsigned GroupRateCycles = 16;
  localparam int unsigned GroupRateCount = 4;
  localparam int unsigned Lookahead = 20;
  localparam int unsigned Margin = 8;
  localparam int unsigned WatchdogCycles = 2000000;
  localparam int DontCare = -1;
  localparam int Pass = int'(RSN_NONE);
  localparam int Long = int'(RSN_POSITION_LONG);
  localparam int Short = int'(RSN_POSITION_SHORT);
  localparam int unsigned Buy = 0;
  localparam int unsigned Sell = 1;

  // Device under test
  logic rst_n;
  logic init_done;
  logic iss_valid;
  ord_iss_t iss;
  grp_iss_t grp_iss;
  logic pos_valid;
  lane_t pos;
  logic look_valid;
  look_t look;
  logic [ReasonWidth-1:0] reason;
  logic commit_valid;
  logic commit_accept;
  logic amt_valid;
  amt_t amt;
  logic snap_valid;
  pos_snap_req_t snap_req;
  logic snap_rsp_valid;
  pos_snap_rsp_t snap_rsp;

  mrg_pos #(
      .CFG       (CFG),
      .iss_t     (ord_iss_t),
      .grp_iss_t (grp_iss_t),
      .pos_lane_t(lane_t),
      .look_t    (look_t),
      .amt_t     (amt_t),
      .snap_req_t(pos_snap_req_t),
      .snap_rsp_t(pos_snap_rsp_t)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done_o    (init_done),
      .iss_valid_i    (iss_valid),
      .iss_i          (iss),
      .grp_iss_i      (grp_iss),
      .pos_valid_i    (pos_valid),
      .pos_i          (pos),
      .look_valid_i   (look_valid),
      .look_i         (look),
      .reason_o       (reason),
      .commit_valid_i (commit_valid),
      .commit_accept_i(commit_accept),
      .amt_valid_i    (amt_valid),
      .amt_i          (amt),
      .snap_valid_i   (snap_valid),
      .snap_i         (snap_req),
      .snap_valid_o   (snap_rsp_valid),
      .snap_o         (snap_rsp)
  );

  // Field widths of the types under test
  localparam int unsigned QtyBits = $bits(pos.legs[0].qty);
  localparam int unsigned TotalBits = $bits(pos.legs[0].total);
  localparam int unsigned LimitBits = $bits(pos.legs[0].limit);
  localparam int unsigned SecBits = $bits(pos.legs[0].security);
  localparam int unsigned LiveBits = $bits(look.live_qty);
  localparam int unsigned SharesBits = $bits(amt.legs[0].shares);
  localparam int unsigned PosQtyBits = $bits(amt.pos_qty);

  localparam big_t LimitMax = (big_t'(1) <<< LimitBits) - 1;
  localparam big_t PositionMax = (big_t'(1) <<< 63) - 1;
  localparam big_t QtyMax = (big_t'(1) <<< QtyBits) - 1;
  localparam big_t PosQtyMax = (big_t'(1) <<< PosQtyBits) - 1;
  localparam big_t SharesMax = (big_t'(1) <<< SharesBits) - 1;
  localparam big_t Mod64 = big_t'(1) <<< 64;

  // Wide random quantities stay below 2^50, so that open totals stay far
  // below 2^62 whatever the releases
  localparam big_t WideQty = big_t'(1) <<< 50;

  // Scheduled stimulus. Legs beyond legs are not valid.
  typedef struct {
    int unsigned issue;
    ord_kind_e kind;
    bit group;
    int unsigned legs;
    bit pos_valid;
    int unsigned sec[LegMax];
    bit sell[LegMax];
    big_t qty[LegMax];
    big_t total[LegMax];
    bit check[LegMax];
    big_t limit[LegMax];
    bit near[LegMax];
    big_t near_offset[LegMax];
    bit look_valid;
    bit hit;
    big_t live_qty;
    bit other_reject;
    int expected;
  } unit_t;

  // Releases per leg table and the position change. A negative release is the
  // whole room of its table, security and side when the amounts are driven,
  // and auto_release draws the releases then.
  typedef struct {
    int unsigned merge;
    bit auto_release;
    bit leg_valid[LegMax];
    int unsigned leg_sec[LegMax];
    bit leg_sell[LegMax];
    big_t leg_shares[LegMax];
    bit pos_valid;
    int unsigned pos_sec;
    bit pos_sell;
    big_t pos_qty;
  } report_t;

  typedef struct {
    int unsigned request;
    int unsigned read;
    int unsigned sec;
    big_t position;
    big_t open_buy;
    big_t open_sell;
  } snap_t;

  int unsigned cycle;
  int unsigned last_event;
  int unsigned commits_seen;
  int unsigned reason_count[3];
  int unsigned accepted;
  int unsigned next_to_same;
  int unsigned four_leg_units;
  int unsigned snaps_checked;
  int unsigned snaps_delayed;
  int unsigned reports_driven;
  int unsigned back_to_back;
  int unsigned saturated;

  unit_t sched[$];
  report_t reports[$];
  int iss_at[int unsigned];
  int pos_at[int unsigned];
  int look_at[int unsigned];
  int commit_at[int unsigned];
  int amt_at[int unsigned];
  int unsigned four_leg_issues[$];
  int unsigned last_merge;
  bit report_any;

  // Share read: the request, the read once its cycle is known, the expected response
  bit snap_busy;
  bit snap_waiting;
  snap_t snap_now;
  snap_t snap_expect[int unsigned];

  // Reference state. Reserved totals change at each accepted commit. The
  // releases and positions are kept twice: as the next commit sees them (the
  // reports with R + 16 <= I), and as a share read sees them by its cycle.
  big_t res_m[LegMax][Securities][2];
  big_t rel_commit[LegMax][Securities][2];
  big_t pos_commit[Securities];
  big_t rel_read[LegMax][Securities][2];
  big_t pos_read[Securities];
  big_t driven_rel[LegMax][Securities][2];
  int unsigned commit_next;
  int unsigned read_next;
  bit last_commit_seen;
  int unsigned last_commit_secs[$];

  // Securities that random traffic uses, so that they collide, and a few that
  // only the directed tests of saturation and wrapping use
  int unsigned pool[$];
  int unsigned spares[$];

  // Random helpers
  function automatic logic [511:0] random_bits(tb_mrg_rng source);
    logic [511:0] bits;
    for (int word = 0; word < 16; word++) bits[word*32+:32] = source.next32();
    return bits;
  endfunction

  function automatic big_t random_upto(input big_t bound);
    big_t value;
    if (bound <= 0) return 0;
    value = big_t'({rng.next64(), rng.next64()}) & ((big_t'(1) <<< 125) - 1);
    return value % (bound + 1);
  endfunction

  function automatic big_t random_between(input big_t low, input big_t high);
    if (high <= low) return low;
    return low + random_upto(high - low);
  endfunction

  function automatic big_t clamp(input big_t value, input big_t low, input big_t high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function automatic big_t saturate_position(input big_t value);
    return clamp(value, -PositionMax, PositionMax);
  endfunction

  // Mostly a security of the pool, now and then any but the spares
  function automatic int unsigned pool_security();
    int unsigned s;
    if (rng.range(0, 99) < 4) begin
      do s = rng.range(0, Securities - 1); while (s inside {spares});
      return s;
    end
    return pool[rng.range(0, pool.size()-1)];
  endfunction

  // A quantity: mostly small, sometimes as wide as the type allows
  function automatic big_t random_qty(input int unsigned wide_percent);
    if (rng.range(0, 99) < wide_percent)
      return random_between(1, (QtyBits > 50) ? WideQty : QtyMax);
    return random_between(1, (rng.range(0, 3) == 0) ? 20 : 1000);
  endfunction

  // Clear the reference and the schedule
  function automatic void model_reset();
    for (int unsigned s = 0; s < Securities; s++) begin
      for (int side = 0; side < 2; side++) begin
        for (int j = 0; j < LegMax; j++) begin
          res_m[j][s][side] = 0;
          rel_commit[j][s][side] = 0;
          rel_read[j][s][side] = 0;
          driven_rel[j][s][side] = 0;
        end
      end
      pos_commit[s] = 0;
      pos_read[s]   = 0;
    end
    sched.delete();
    reports.delete();
    iss_at.delete();
    pos_at.delete();
    look_at.delete();
    commit_at.delete();
    amt_at.delete();
    four_leg_issues.delete();
    snap_expect.delete();
    commit_next = 0;
    read_next = 0;
    last_merge = 0;
    report_any = 1'b0;
    snap_busy = 1'b0;
    snap_waiting = 1'b0;
    last_commit_seen = 1'b0;
  endfunction

  function automatic void apply_report(input report_t r, input bit for_commit);
    for (int j = 0; j < LegMax; j++) begin
      if (r.leg_valid[j]) begin
        if (for_commit) rel_commit[j][r.leg_sec[j]][r.leg_sell[j]] += r.leg_shares[j];
        else rel_read[j][r.leg_sec[j]][r.leg_sell[j]] += r.leg_shares[j];
      end
    end
    if (r.pos_valid) begin
      big_t delta = r.pos_sell ? -r.pos_qty : r.pos_qty;
      if (for_commit) begin
        pos_commit[r.pos_sec] = saturate_position(pos_commit[r.pos_sec] + delta);
      end else begin
        pos_read[r.pos_sec] = saturate_position(pos_read[r.pos_sec] + delta);
      end
    end
  endfunction

  // Reports that a unit issued in cycle issue sees
  function automatic void catch_up_commit(input int unsigned issue);
    while (commit_next < reports.size() && reports[commit_next].merge + ReportSeen <= issue) begin
      apply_report(reports[commit_next], 1'b1);
      commit_next++;
    end
  endfunction

  // Reports that a share read with response cycle w sees
  function automatic void catch_up_read(input int unsigned w);
    while (read_next < reports.size() && reports[read_next].merge + SnapReportBefore <= w) begin
      apply_report(reports[read_next], 1'b0);
      read_next++;
    end
  endfunction

  function automatic big_t open_commit(input int unsigned s, input int side);
    big_t open = 0;
    for (int j = 0; j < LegMax; j++) open += res_m[j][s][side] - rel_commit[j][s][side];
    return open;
  endfunction

  function automatic big_t open_read(input int unsigned s, input int side);
    big_t open = 0;
    for (int j = 0; j < LegMax; j++) open += res_m[j][s][side] - rel_read[j][s][side];
    return open;
  endfunction

  // Share amount of leg k by the specification: the unit's quantity on the
  // leg's security and side, or the increase of a replace
  function automatic big_t share_amount(input unit_t u, input int k);
    big_t d = 0;
    if (u.kind == KIND_REPLACE) return u.qty[0] - u.live_qty;
    for (int j = 0; j < u.legs; j++) begin
      if (u.sec[j] == u.sec[k] && u.sell[j] == u.sell[k]) d += u.qty[j];
    end
    return d;
  endfunction

  // Expected reason, with the amount each leg reserves on accept
  function automatic int model_reason(input unit_t u, output big_t amount[LegMax],
                                      output bit update);
    bit long_fail = 1'b0;
    bit short_fail = 1'b0;
    foreach (amount[k]) amount[k] = 0;
    update = 1'b0;
    if (u.kind == KIND_NEW && u.legs > 0) begin
      update = 1'b1;
      for (int k = 0; k < u.legs; k++) amount[k] = u.qty[k];
    end else if (u.kind == KIND_REPLACE && u.legs > 0 && u.hit && u.qty[0] > u.live_qty) begin
      update = 1'b1;
      amount[0] = u.qty[0] - u.live_qty;
    end
    if (!update) return Pass;
    for (int k = 0; k < u.legs; k++) begin
      big_t open = open_commit(u.sec[k], u.sell[k]);
      big_t position = pos_commit[u.sec[k]];
      big_t d = share_amount(u, k);
      if (!u.check[k]) continue;
      if (!u.sell[k] && position + open + d > u.limit[k]) long_fail = 1'b1;
      if (u.sell[k] && open - position + d > u.limit[k]) short_fail = 1'b1;
    end
    if (long_fail) return Long;
    if (short_fail) return Short;
    return Pass;
  endfunction

  // Schedule helpers
  function automatic void note_event(input int unsigned at);
    if (at > last_event) last_event = at;
  endfunction

  function automatic bit four_leg_allowed(input int unsigned issue);
    int unsigned recent = 0;
    foreach (four_leg_issues[i]) begin
      if (four_leg_issues[i] + GroupRateCycles > issue) recent++;
    end
    return recent < GroupRateCount;
  endfunction

  function automatic void add_unit(input unit_t u);
    if (u.issue <= cycle + 1 || iss_at.exists(u.issue)) begin
      $fatal(1, "%s: unit issue cycle %0d is taken or past (cycle %0d)", NAME, u.issue, cycle);
    end
    if (u.legs == LegMax) begin
      if (!four_leg_allowed(u.issue)) $fatal(1, "%s: four-leg units too dense", NAME);
      four_leg_issues.push_back(u.issue);
      while (four_leg_issues.size() > GroupRateCount) void'(four_leg_issues.pop_front());
    end
    sched.push_back(u);
    iss_at[u.issue] = sched.size() - 1;
    pos_at[u.issue+PosAt] = sched.size() - 1;
    look_at[u.issue+LookAt] = sched.size() - 1;
    commit_at[u.issue+CommitAt] = sched.size() - 1;
    note_event(u.issue + CommitAt);
  endfunction

  // Unit with random fields and no leg
  function automatic unit_t blank_unit(input int unsigned issue, input ord_kind_e kind);
    unit_t u;
    u.issue = issue;
    u.kind = kind;
    u.group = 1'b0;
    u.legs = 0;
    u.pos_valid = kind == KIND_NEW || kind == KIND_REPLACE || rng.range(0, 1) != 0;
    for (int k = 0; k < LegMax; k++) begin
      u.sec[k] = rng.range(0, Securities - 1);
      u.sell[k] = rng.range(0, 1) != 0;
      u.qty[k] = random_between(1, QtyMax);
      u.total[k] = 0;
      u.check[k] = 1'b1;
      u.limit[k] = random_upto(LimitMax);
      u.near[k] = 1'b0;
      u.near_offset[k] = 0;
    end
    u.look_valid = rng.range(0, 1) != 0;
    u.hit = rng.range(0, 1) != 0;
    u.live_qty = random_upto((big_t'(1) <<< LiveBits) - 1);
    u.other_reject = 1'b0;
    u.expected = DontCare;
    return u;
  endfunction

  // Leg totals as the lane sums them
  function automatic void finish_totals(inout unit_t u);
    for (int k = 0; k < u.legs; k++) begin
      u.total[k] = 0;
      if (u.kind == KIND_REPLACE) u.total[k] = u.qty[k];
      else begin
        for (int j = 0; j < u.legs; j++) begin
          if (u.sec[j] == u.sec[k] && u.sell[j] == u.sell[k]) u.total[k] += u.qty[j];
        end
      end
    end
  endfunction

  // Single order or group with legs given as signed quantities, negative for a sell
  function automatic unit_t order_unit(input int unsigned issue, input int unsigned secs[$],
                                       input big_t qtys[$], input big_t limits[$]);
    unit_t u = blank_unit(issue, KIND_NEW);
    u.legs  = secs.size();
    u.group = u.legs > 1;
    for (int k = 0; k < u.legs; k++) begin
      u.sec[k]   = secs[k];
      u.sell[k]  = qtys[k] < 0;
      u.qty[k]   = (qtys[k] < 0) ? -qtys[k] : qtys[k];
      u.limit[k] = limits[k];
    end
    finish_totals(u);
    return u;
  endfunction

  function automatic void add_order(input int unsigned issue, input int unsigned secs[$],
                                    input big_t qtys[$], input big_t limits[$], input int expected);
    unit_t u = order_unit(issue, secs, qtys, limits);
    u.expected = expected;
    add_unit(u);
  endfunction

  function automatic void add_replace(input int unsigned issue, input int unsigned sec,
                                      input bit sell, input big_t qty, input bit hit,
                                      input big_t live_qty, input big_t limit, input int expected);
    unit_t u = blank_unit(issue, KIND_REPLACE);
    u.legs = 1;
    u.sec[0] = sec;
    u.sell[0] = sell;
    u.qty[0] = qty;
    u.limit[0] = limit;
    u.look_valid = 1'b1;
    u.hit = hit;
    u.live_qty = live_qty;
    u.expected = expected;
    finish_totals(u);
    add_unit(u);
  endfunction

  function automatic report_t blank_report(input int unsigned merge);
    report_t r;
    r.merge = merge;
    r.auto_release = 1'b0;
    for (int j = 0; j < LegMax; j++) begin
      r.leg_valid[j] = 1'b0;
      r.leg_sec[j] = 0;
      r.leg_sell[j] = 1'b0;
      r.leg_shares[j] = 0;
    end
    r.pos_valid = 1'b0;
    r.pos_sec   = 0;
    r.pos_sell  = 1'b0;
    r.pos_qty   = 0;
    return r;
  endfunction

  function automatic void add_report(input report_t r);
    if (r.merge + AmountAt <= cycle + 1 || (report_any && r.merge <= last_merge)) begin
      $fatal(1, "%s: report merge cycle %0d is past or out of order", NAME, r.merge);
    end
    reports.push_back(r);
    amt_at[r.merge+AmountAt] = reports.size() - 1;
    last_merge = r.merge;
    report_any = 1'b1;
    note_event(r.merge + AmountAt + 4);
  endfunction

  // Report that moves one position and releases on one table (a negative
  // release takes the table's whole room)
  function automatic void add_fill(input int unsigned merge, input int unsigned sec, input bit sell,
                                   input big_t pos_qty, input int table_j, input big_t shares);
    report_t r = blank_report(merge);
    r.pos_valid = pos_qty != 0;
    r.pos_sec   = sec;
    r.pos_sell  = sell;
    r.pos_qty   = pos_qty;
    if (table_j >= 0) begin
      r.leg_valid[table_j] = 1'b1;
      r.leg_sec[table_j] = sec;
      r.leg_sell[table_j] = sell;
      r.leg_shares[table_j] = shares;
    end
    add_report(r);
  endfunction

  // Random report: releases drawn when driven, and a position change
  function automatic void add_random_report(input int unsigned merge,
                                            input int unsigned percent_big);
    report_t r = blank_report(merge);
    r.auto_release = 1'b1;
    r.pos_valid = rng.range(0, 99) < 60;
    r.pos_sec = pool_security();
    r.pos_sell = rng.range(0, 1) != 0;
    r.pos_qty = (rng.range(0, 99) < percent_big) ? random_between(1, PosQtyMax) :
        random_between(1, 1000);
    add_report(r);
  endfunction

  function automatic void add_snapshot(input int unsigned request, input int unsigned sec);
    if (snap_busy || request <= cycle + 1) begin
      $fatal(1, "%s: share read at %0d while one is in flight or past", NAME, request);
    end
    snap_busy = 1'b1;
    snap_now.request = request;
    snap_now.sec = sec;
    note_event(request - SnapRequestAt + SnapWMax + 1);
  endfunction

  // Open total and position of a security as a unit issued in cycle issue
  // reads them in I + 2: every commit up to I + 1 and the reports with
  // R + 16 <= I
  function automatic void view_at(input int unsigned issue, input int unsigned s, input int side,
                                  output big_t open, output big_t position);
    open = open_commit(s, side);
    position = pos_commit[s];
    for (int unsigned i = commit_next; i < reports.size(); i++) begin
      report_t r = reports[i];
      if (r.merge + ReportSeen > issue) break;
      for (int j = 0; j < LegMax; j++) begin
        if (r.leg_valid[j] && r.leg_sec[j] == s && r.leg_sell[j] == side) open -= r.leg_shares[j];
      end
      if (r.pos_valid && r.pos_sec == s) begin
        position = saturate_position(position + (r.pos_sell ? -r.pos_qty : r.pos_qty));
      end
    end
  endfunction

  // Limit of a leg at its need as read, plus an offset that the commits in
  // flight between the read and the commit decide
  function automatic big_t near_limit(input unit_t u, input int k);
    big_t open;
    big_t position;
    big_t d = share_amount(u, k);
    view_at(u.issue, u.sec[k], u.sell[k], open, position);
    if (u.kind == KIND_REPLACE && !(u.hit && u.qty[0] > u.live_qty)) d = u.qty[0];
    return clamp(
        (u.sell[k] ? open - position : position + open) + d + u.near_offset[k], 0, LimitMax
    );
  endfunction

  function automatic void pick_limits(inout unit_t u);
    for (int k = 0; k < u.legs; k++) begin
      int unsigned pick = rng.range(0, 99);
      big_t d = (u.kind == KIND_REPLACE) ? u.qty[0] : u.total[k];
      big_t spread = (d < 16) ? 16 : ((d > 4000) ? 4000 : d);
      u.near[k] = 1'b0;
      if (pick < 6) u.limit[k] = 0;
      else if (pick < 12) u.limit[k] = LimitMax;
      else if (pick < 15) u.limit[k] = random_upto(LimitMax);
      else begin
        u.near[k] = 1'b1;
        u.near_offset[k] = (rng.range(0, 9) == 0) ? 0 : random_between(-spread / 2, 3 * spread);
      end
      u.check[k] = rng.range(0, 99) < 88;
    end
  endfunction

  // Drive the inputs of the current cycle
  task automatic drive_cycle();
    bit leg3_reads = 1'b0;
    iss_valid = 1'b0;
    iss = $bits(iss)'(random_bits(filler));
    grp_iss = $bits(grp_iss)'(random_bits(filler));
    pos_valid = 1'b0;
    pos = $bits(pos)'(random_bits(filler));
    look_valid = 1'b0;
    look = $bits(look)'(random_bits(filler));
    amt_valid = 1'b0;
    amt = $bits(amt)'(random_bits(filler));
    snap_valid = 1'b0;
    snap_req = $bits(snap_req)'(random_bits(filler));
    commit_valid = 1'b0;
    commit_accept = 1'b0;

    if (iss_at.exists(cycle)) begin
      unit_t u = sched[iss_at[cycle]];
      iss_valid = 1'b1;
      iss.kind = u.kind;
      grp_iss.group = u.group;
      grp_iss.tokens = LegCountWidth'(u.group ? u.legs : 1);
    end

    if (pos_at.exists(cycle)) begin
      unit_t u = sched[pos_at[cycle]];
      for (int k = 0; k < u.legs; k++) begin
        if (u.near[k]) u.limit[k] = near_limit(u, k);
      end
      sched[pos_at[cycle]] = u;
      pos_valid = u.pos_valid;
      pos.valid = '0;
      for (int k = 0; k < u.legs; k++) begin
        pos.valid[k] = 1'b1;
        pos.legs[k].check = u.check[k];
        pos.legs[k].security = SecBits'(u.sec[k]);
        pos.legs[k].sell = u.sell[k];
        pos.legs[k].qty = QtyBits'(u.qty[k]);
        pos.legs[k].total = TotalBits'(u.total[k]);
        pos.legs[k].limit = LimitBits'(u.limit[k]);
      end
      leg3_reads = u.legs == LegMax;
    end

    if (look_at.exists(cycle)) begin
      unit_t u = sched[look_at[cycle]];
      look_valid = u.look_valid;
      look.hit = u.hit;
      look.live_qty = LiveBits'(u.live_qty);
    end

    if (amt_at.exists(cycle)) begin
      int index = amt_at[cycle];
      report_t r = reports[index];
      if (r.auto_release) begin
        for (int j = 0; j < LegMax; j++) begin
          if (rng.range(0, 99) < 65) begin
            int unsigned tries = 0;
            r.leg_sec[j]  = pool_security();
            r.leg_sell[j] = rng.range(0, 1) != 0;
            while (res_m[j][r.leg_sec[j]][r.leg_sell[j]] ==
                   driven_rel[j][r.leg_sec[j]][r.leg_sell[j]] && tries < 8) begin
              r.leg_sec[j]  = pool_security();
              r.leg_sell[j] = rng.range(0, 1) != 0;
              tries++;
            end
            r.leg_valid[j]  = 1'b1;
            r.leg_shares[j] = (rng.range(0, 3) == 0) ? -1 : 0;
            if (r.leg_shares[j] == 0) begin
              r.leg_shares[j] = random_upto(res_m[j][r.leg_sec[j]][r.leg_sell[j]] -
                                            driven_rel[j][r.leg_sec[j]][r.leg_sell[j]]);
            end
          end
        end
      end
      // A release is at most one order's quantity, so one of the whole room
      // takes at most the widest the field holds
      for (int j = 0; j < LegMax; j++) begin
        if (r.leg_valid[j] && r.leg_shares[j] < 0) begin
          r.leg_shares[j] = res_m[j][r.leg_sec[j]][r.leg_sell[j]] -
              driven_rel[j][r.leg_sec[j]][r.leg_sell[j]];
        end
        if (r.leg_valid[j] && r.leg_shares[j] > SharesMax) r.leg_shares[j] = SharesMax;
        if (r.leg_valid[j]) begin
          if (r.leg_shares[j] > res_m[j][r.leg_sec[j]][r.leg_sell[j]] -
              driven_rel[j][r.leg_sec[j]][r.leg_sell[j]]) begin
            $fatal(1, "%s: report at merge %0d releases more than table %0d holds", NAME, r.merge,
                   j);
          end
          driven_rel[j][r.leg_sec[j]][r.leg_sell[j]] += r.leg_shares[j];
        end
      end
      reports[index] = r;
      reports_driven++;
      // Count reports that meet the one merged in the cycle before on a row
      if (index > 0 && reports[index-1].merge + 1 == r.merge) begin
        report_t p = reports[index-1];
        bit same = p.pos_valid && r.pos_valid && p.pos_sec == r.pos_sec;
        for (int j = 0; j < LegMax; j++) begin
          if (p.leg_valid[j] && r.leg_valid[j] && p.leg_sec[j] == r.leg_sec[j]) same = 1'b1;
        end
        if (same) back_to_back++;
      end
      amt_valid = 1'b1;
      for (int j = 0; j < LegMax; j++) begin
        amt.legs[j].valid = r.leg_valid[j];
        if (r.leg_valid[j]) begin
          amt.legs[j].security = SecBits'(r.leg_sec[j]);
          amt.legs[j].sell = r.leg_sell[j];
          amt.legs[j].shares = SharesBits'(r.leg_shares[j]);
        end
      end
      amt.pos_valid = r.pos_valid;
      amt.pos_security = SecBits'(r.pos_sec);
      amt.pos_sell = r.pos_sell;
      amt.pos_qty = PosQtyBits'(r.pos_qty);
    end

    // A share read waits for the first cycle from T + 2 in which the unit at
    // I + 2 has no leg 3, and takes the state of the cycle before
    if (snap_waiting && cycle >= snap_now.request - SnapRequestAt + SnapFirstRead &&
        !leg3_reads) begin
      int unsigned w = cycle + SnapRsp;
      catch_up_read(w);
      snap_now.read = cycle;
      snap_now.position = pos_read[snap_now.sec];
      snap_now.open_buy = open_read(snap_now.sec, Buy);
      snap_now.open_sell = open_read(snap_now.sec, Sell);
      if (cycle > snap_now.request - SnapRequestAt + SnapFirstRead) snaps_delayed++;
      if (w > snap_now.request - SnapRequestAt + SnapWMax) begin
        errors++;
        $error("%s: cycle %0d: share read of %0d would answer past its bound", NAME, cycle,
               snap_now.request - SnapRequestAt);
      end
      snap_expect[w] = snap_now;
      snap_waiting   = 1'b0;
    end

    if (snap_busy && !snap_waiting && snap_now.request == cycle) begin
      snap_valid = 1'b1;
      snap_req.security = SecWidth'(snap_now.sec);
      snap_waiting = 1'b1;
    end

    commit_valid = commit_at.exists(cycle);
  endtask

  // Score the share read response of the current cycle
  task automatic check_snapshot();
    if (!snap_expect.exists(cycle)) begin
      if (snap_rsp_valid !== 1'b0) begin
        errors++;
        $error("%s: cycle %0d: share read response without a read", NAME, cycle);
      end
      return;
    end
    begin
      snap_t e = snap_expect[cycle];
      checks++;
      snaps_checked++;
      if (snap_rsp_valid !== 1'b1 || big_t'(snap_rsp.position) != (e.position & (Mod64 - 1)) ||
          big_t'(snap_rsp.open_buy) != (e.open_buy & (Mod64 - 1)) ||
          big_t'(snap_rsp.open_sell) != (e.open_sell & (Mod64 - 1))) begin
        errors++;
        $error(
            "%s: cycle %0d: read of %0d from %0d: valid %0b, got %0d %0d %0d, expected %0d %0d %0d",
            NAME, cycle, e.sec, e.request, snap_rsp_valid, $signed(snap_rsp.position),
            snap_rsp.open_buy, snap_rsp.open_sell, e.position, e.open_buy, e.open_sell);
      end
      snap_expect.delete(cycle);
      snap_busy = 1'b0;
    end
  endtask

  // Score the commit of the current cycle and answer it
  task automatic commit_cycle();
    unit_t u;
    big_t amount[LegMax];
    bit update;
    int expected;
    bit accept;
    bit follows;
    if (!commit_at.exists(cycle)) begin
      if (reason !== RSN_NONE) begin
        errors++;
        $error("%s: cycle %0d: reason %0d without a commit", NAME, cycle, reason);
      end
      last_commit_seen = 1'b0;
      return;
    end
    u = sched[commit_at[cycle]];
    catch_up_commit(u.issue);
    expected = model_reason(u, amount, update);
    checks++;
    commits_seen++;
    if (int'(reason) != expected) begin
      errors++;
      $error({"%s: cycle %0d: unit issued in %0d (kind %0d, %0d legs, security %0d): ",
              "reason %0d, expected %0d"}, NAME, cycle, u.issue, u.kind, u.legs, u.sec[0], reason,
               expected);
    end
    if (u.expected != DontCare && int'(reason) != u.expected) begin
      errors++;
      $error("%s: cycle %0d: unit issued in %0d: reason %0d, directed %0d", NAME, cycle, u.issue,
             reason, u.expected);
    end
    if (int'(reason) == Pass) reason_count[0]++;
    else if (int'(reason) == Long) reason_count[1]++;
    else if (int'(reason) == Short) reason_count[2]++;
    accept = reason == RSN_NONE && !u.other_reject;
    commit_accept = accept;
    follows = 1'b0;
    if (accept && update) begin
      accepted++;
      for (int k = 0; k < u.legs; k++) begin
        if (last_commit_seen) begin
          foreach (last_commit_secs[i]) if (last_commit_secs[i] == u.sec[k]) follows = 1'b1;
        end
        res_m[k][u.sec[k]][u.sell[k]] += amount[k];
      end
      if (follows) next_to_same++;
      if (u.legs == LegMax) four_leg_units++;
      last_commit_secs.delete();
      for (int k = 0; k < u.legs; k++) last_commit_secs.push_back(u.sec[k]);
    end
    last_commit_seen = accept && update;
  endtask

  // Cycle process: drive after the edge, then score and answer the commit
  initial begin : driver
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      #0.2;
      if (rst_n) begin
        drive_cycle();
        check_snapshot();
        #0.4;
        commit_cycle();
      end
    end
  end

  // Wait for every scheduled event to pass
  task automatic drain();
    while (cycle < last_event + Margin || snap_busy) @(posedge clk);
  endtask

  // Drain and bring both views of the reports up to date, so that the
  // reference state is the one that every later unit and read starts from
  task automatic settle();
    drain();
    catch_up_commit(cycle + ReportSeen);
    catch_up_read(cycle + SnapReportBefore);
  endtask

  // Security that no other test touches
  function automatic int unsigned spare_security(input int unsigned n);
    if (n >= spares.size()) $fatal(1, "%s: no spare security %0d", NAME, n);
    return spares[n];
  endfunction

  // Near-limit leg of a unit added with add_order: the offset from the need as read
  function automatic void set_near(inout unit_t u, input int k, input big_t offset);
    u.near[k] = 1'b1;
    u.near_offset[k] = offset;
  endfunction

  // Reset in the middle of whatever runs and wait for the clear
  task automatic reset_and_init();
    int unsigned first;
    #0.7;
    rst_n = 1'b0;
    iss_valid = 1'b0;
    pos_valid = 1'b0;
    look_valid = 1'b0;
    commit_valid = 1'b0;
    commit_accept = 1'b0;
    amt_valid = 1'b0;
    snap_valid = 1'b0;
    model_reset();
    repeat (3) @(posedge clk);
    #0.5;
    rst_n = 1'b1;
    first = cycle;
    while (!init_done) begin
      @(posedge clk);
      #0.1;
      if (cycle - first > CFG.instruments + 64) begin
        $fatal(1, "%s: initialization did not end within %0d cycles", NAME, CFG.instruments + 64);
      end
    end
    checks++;
    if (cycle - first != Securities) begin
      errors++;
      $error("%s: initialization took %0d cycles, expected %0d", NAME, cycle - first, Securities);
    end
    last_event = cycle;
  endtask

  // Boundaries of both checks, the check flag, replaces and groups, each from
  // a quiet start so that the expected reasons are fixed here
  task automatic test_directed();
    int unsigned base;
    int unsigned s0 = pool[0];
    int unsigned s1 = pool[1];
    int unsigned s2 = pool[2];
    $display("[%0d] %s: directed checks", cycle, NAME);
    drain();
    base = cycle + 4;

    // Buy: position + open buy + d <= max long, from zero
    add_order(base, '{s0}, '{100}, '{99}, Long);
    add_order(base + 1, '{s0}, '{100}, '{100}, Pass);
    add_order(base + 2, '{s0}, '{50}, '{149}, Long);
    add_order(base + 3, '{s0}, '{50}, '{150}, Pass);
    // Sell: open sell - position + d <= max short, and the other side is not counted
    add_order(base + 4, '{s0}, '{-70}, '{69}, Short);
    add_order(base + 5, '{s0}, '{-70}, '{70}, Pass);
    add_order(base + 6, '{s0}, '{-1}, '{70}, Short);
    // A leg with its check clear passes over its limit and still reserves
    begin
      unit_t u = order_unit(base + 7, '{s0}, '{5}, '{0});
      u.check[0] = 1'b0;
      u.expected = Pass;
      add_unit(u);
    end
    add_order(base + 8, '{s0}, '{1}, '{155}, Long);
    add_order(base + 9, '{s0}, '{1}, '{156}, Pass);
    // A rejected unit reserves nothing
    begin
      unit_t u = order_unit(base + 10, '{s0}, '{10}, '{LimitMax});
      u.other_reject = 1'b1;
      u.expected = Pass;
      add_unit(u);
    end
    add_order(base + 11, '{s0}, '{10}, '{166}, Pass);

    // Replaces: Qp <= Ql or no target passes whatever the limits, an increase is checked
    add_replace(base + 12, s0, 0, 500, 1, 500, 0, Pass);
    add_replace(base + 13, s0, 0, 500, 0, 1, 0, Pass);
    add_replace(base + 14, s0, 0, 505, 1, 500, 170, Long);
    add_replace(base + 15, s0, 0, 505, 1, 500, 171, Pass);
    add_replace(base + 16, s0, 1, 505, 1, 495, 80, Pass);
    add_replace(base + 17, s0, 1, 505, 1, 495, 89, Short);

    // Groups: legs of one security and side are checked with their sum, and a
    // buy and a sell of one security each on its own side
    add_order(base + 20, '{s1, s1, s2, s1}, '{30, 40, 5, -25}, '{69, LimitMax, LimitMax, LimitMax},
              Long);
    add_order(base + 21, '{s1, s1, s2, s1}, '{30, 40, 5, -25}, '{70, 70, 5, 24}, Short);
    add_order(base + 22, '{s1, s1, s2, s1}, '{30, 40, 5, -25}, '{70, 70, 5, 25}, Pass);
    add_order(base + 38, '{s1, s2}, '{1, 1}, '{71, 5}, Long);
    add_order(base + 39, '{s1, s2}, '{-1, 1}, '{26, 6}, Pass);
    add_order(base + 40, '{s2, s2, s2}, '{-1, -2, -3}, '{6, 6, 5}, Short);
    drain();
  endtask

  // Two units on one security at every spacing up to the commit distance,
  // with the first on any of its legs and the second reading on any leg
  task automatic test_forward();
    $display("[%0d] %s: forwarding at every spacing", cycle, NAME);
    for (int unsigned gap = 1; gap <= CommitAt + 1; gap++) begin
      for (int unsigned variant = 0; variant < 8; variant++) begin
        int unsigned base;
        int unsigned s = pool[variant%pool.size()];
        int unsigned other = pool[(variant+1)%pool.size()];
        int unsigned third = pool[(variant+2)%pool.size()];
        bit sell = variant[0];
        bit reject_first = variant == 5;
        int unsigned first_leg = (variant + gap) % LegMax;
        int unsigned second_leg = (variant / 2 + gap) % LegMax;
        big_t need;
        big_t open;
        big_t position;
        big_t q1 = random_between(1, 60);
        unit_t a;
        unit_t b;
        settle();
        base = cycle + 4;
        if (!four_leg_allowed(base + GroupRateCycles)) base += GroupRateCycles;
        a = blank_unit(base, KIND_NEW);
        a.legs = first_leg + 1;
        a.group = a.legs > 1;
        for (int k = 0; k < a.legs; k++) begin
          a.sec[k]   = (k == first_leg) ? s : other;
          a.sell[k]  = (k == first_leg) ? sell : !sell;
          a.qty[k]   = (k == first_leg) ? q1 : random_between(1, 60);
          a.check[k] = 1'b1;
          a.limit[k] = LimitMax;
        end
        a.other_reject = reject_first;
        finish_totals(a);
        add_unit(a);
        b = blank_unit(base + gap, KIND_NEW);
        b.legs = second_leg + 1;
        if (b.legs == LegMax && !four_leg_allowed(b.issue)) begin
          b.legs = 1;
          second_leg = 0;
        end
        b.group = b.legs > 1;
        for (int k = 0; k < b.legs; k++) begin
          b.sec[k]   = (k == second_leg) ? s : third;
          b.sell[k]  = sell;
          b.qty[k]   = random_between(1, 60);
          b.check[k] = k == second_leg;
          b.limit[k] = LimitMax;
        end
        finish_totals(b);
        // The second passes exactly at its need with the first counted
        view_at(b.issue, s, sell, open, position);
        need = (sell ? open - position : open + position) + b.total[second_leg] +
            (reject_first ? 0 : q1);
        b.limit[second_leg] = clamp(need - big_t'(variant[1]), 0, LimitMax);
        b.expected = (variant[1] && need > 0) ? (sell ? Short : Long) : Pass;
        add_unit(b);
      end
    end
    drain();
  endtask

  // A report is seen by units with I >= R + 16 and not before. The limits are
  // set at the need as each unit reads it, with the report counted by the rule.
  task automatic test_report_visibility();
    int unsigned base;
    int unsigned s = pool[3%pool.size()];
    unit_t u;
    $display("[%0d] %s: report visibility", cycle, NAME);
    settle();
    base = cycle + 4;
    add_order(base, '{s}, '{100}, '{LimitMax}, Pass);
    add_order(base + 1, '{s}, '{-40}, '{LimitMax}, Pass);
    settle();
    base = cycle + 4;
    // Release the buy of 100 on table 0 and fill 50 bought: the need of a buy
    // falls by 50, so a limit 1 below the need as read fails before the
    // report and passes from R + 16
    add_fill(base, s, 0, 50, 0, 100);
    for (int unsigned issue = base + ReportSeen - 2; issue <= base + ReportSeen; issue++) begin
      u = order_unit(issue, '{s}, '{10}, '{0});
      set_near(u, 0, (issue >= base + ReportSeen) ? 0 : -1);
      u.expected = (issue >= base + ReportSeen) ? Pass : Long;
      add_unit(u);
    end
    settle();
    base = cycle + 4;
    // Fill 10 sold: the need of a sell rises by 10. The unit of R + 15 passes
    // at its need and reserves 10, which the unit of R + 16 sees in flight.
    add_fill(base, s, 1, 10, -1, 0);
    u = order_unit(base + ReportSeen - 1, '{s}, '{-10}, '{0});
    set_near(u, 0, 0);
    u.expected = Pass;
    add_unit(u);
    u = order_unit(base + ReportSeen, '{s}, '{-10}, '{0});
    set_near(u, 0, 9);
    u.expected = Short;
    add_unit(u);
    drain();
  endtask

  // Reports back to back on one row, and at every spacing up to four
  task automatic test_back_to_back();
    int unsigned base;
    int unsigned s = pool[0];
    int unsigned t = pool[1];
    unit_t u;
    $display("[%0d] %s: reports back to back on one security", cycle, NAME);
    settle();
    base = cycle + 4;
    for (int unsigned k = 0; k < 3; k++) begin
      add_order(base + k * (GroupRateCycles / GroupRateCount), '{s, t, s, s}, '{50, 50, -50, 50},
                '{LimitMax, LimitMax, LimitMax, LimitMax}, Pass);
    end
    for (int unsigned spacing = 1; spacing <= 4; spacing++) begin
      int unsigned last;
      settle();
      base = cycle + 4;
      for (int unsigned k = 0; k < 8; k++) begin
        report_t r = blank_report(base + k * spacing);
        for (int j = 0; j < LegMax; j++) begin
          r.leg_valid[j] = 1'b1;
          r.leg_sec[j] = (j == 1) ? t : s;
          r.leg_sell[j] = j == 2;
          r.leg_shares[j] = 1 + j;
        end
        r.pos_valid = 1'b1;
        r.pos_sec   = s;
        r.pos_sell  = k[0];
        r.pos_qty   = 3 * k + 1;
        add_report(r);
      end
      // Units at the need as read around the visibility edge of the last two reports
      last = base + 7 * spacing;
      for (
          int unsigned issue = last + ReportSeen - spacing - 1; issue <= last + ReportSeen; issue++
      ) begin
        u = order_unit(issue, '{s, s}, '{1, -1}, '{0, 0});
        set_near(u, 0, 0);
        set_near(u, 1, 0);
        u.other_reject = 1'b1;
        u.expected = Pass;
        add_unit(u);
      end
    end
    drain();
  endtask

  // Share reads under four-leg traffic, with commits and reports at the edges
  // of what they count. With T the cycle before the request, single units
  // issue from T - 12 to T - 3 and commit around the read, four-leg units from
  // T or T + 1 hold leg 3 of the read stage, and reports merge from T - 20 to
  // T - 9.
  task automatic test_snapshots(input int unsigned count);
    int unsigned write;
    $display("[%0d] %s: share reads during four-leg traffic", cycle, NAME);
    for (int unsigned k = 0; k < count; k++) begin
      int unsigned s = pool_security();
      int unsigned run = rng.range(0, GroupRateCount);
      int unsigned first = rng.range(0, 1);
      drain();
      write = cycle + 4 + 20;
      for (int unsigned i = 12; i >= 3; i--) begin
        if (rng.range(0, 2) != 0) begin
          add_order(write - i, '{s}, '{(rng.range(0, 1) != 0) ? random_qty(0) : -random_qty(0)},
                    '{LimitMax}, DontCare);
        end
      end
      for (int unsigned i = 0; i < run; i++) begin
        big_t qtys[$];
        int unsigned secs[$];
        big_t limits[$];
        for (int leg = 0; leg < LegMax; leg++) begin
          secs.push_back((rng.range(0, 1) != 0) ? s : pool_security());
          qtys.push_back((rng.range(0, 1) != 0) ? random_qty(0) : -random_qty(0));
          limits.push_back(LimitMax);
        end
        add_order(write + first + i, secs, qtys, limits, DontCare);
      end
      for (int unsigned i = 20; i >= 9; i--) begin
        if ((!report_any || write - i > last_merge) && rng.range(0, 1) != 0) begin
          add_fill(write - i, s, rng.range(0, 1) != 0, random_qty(0), rng.range(0, LegMax - 1), -1);
        end
      end
      add_snapshot(write + SnapRequestAt, s);
    end
    drain();
  endtask

  // Units back to back with every leg at the widest quantity on one security
  // and side, so that the forwarded sums and windows reach their widths. Every
  // fourth unit is a probe with its limit at its need with the whole burst
  // before it counted, or one below.
  task automatic test_burst(input int unsigned rounds);
    int unsigned issue;
    big_t top = (QtyBits > 56) ? (big_t'(1) <<< 56) - 1 : QtyMax;
    $display("[%0d] %s: bursts of the widest quantities on one security", cycle, NAME);
    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned s = pool[round%pool.size()];
      bit sell = round[0];
      big_t open;
      big_t position;
      big_t need;
      settle();
      issue = cycle + 4 + GroupRateCycles;
      view_at(issue, s, sell, open, position);
      need = sell ? open - position : open + position;
      for (int unsigned k = 0; k < CommitAt + 3; k++) begin
        unit_t u = blank_unit(issue + k, KIND_NEW);
        bit probe = k % 4 == 3;
        bit fails = probe && k % 8 == 3;
        u.legs  = (four_leg_allowed(issue + k) && k % 3 == 0) ? LegMax : LegMax - 1;
        u.group = 1'b1;
        for (int leg = 0; leg < u.legs; leg++) begin
          u.sec[leg]   = s;
          u.sell[leg]  = sell;
          u.qty[leg]   = top - big_t'(rng.range(0, 3));
          u.check[leg] = 1'b1;
        end
        finish_totals(u);
        need += u.total[0];
        for (int leg = 0; leg < u.legs; leg++) begin
          u.limit[leg] = probe ? need - big_t'(fails) : LimitMax;
        end
        u.expected = fails ? (sell ? Short : Long) : Pass;
        if (fails) need -= u.total[0];
        add_unit(u);
      end
      // Release what the burst reserved, one widest share each report
      for (int unsigned k = 0; k < 3 * (CommitAt + 3); k++) begin
        report_t r = blank_report(issue + CommitAt + 4 + k);
        for (int j = 0; j < LegMax; j++) begin
          r.leg_valid[j] = 1'b1;
          r.leg_sec[j] = s;
          r.leg_sell[j] = sell;
          r.leg_shares[j] = -1;
        end
        add_report(r);
      end
    end
    drain();
  endtask

  // Positions driven to both saturation bounds, and checks there, on a
  // security with nothing reserved
  task automatic test_saturation();
    int unsigned base;
    int unsigned s = spare_security(0);
    $display("[%0d] %s: positions at saturation", cycle, NAME);
    settle();
    base = cycle + 4;
    add_fill(base, s, 0, PosQtyMax, -1, 0);
    add_fill(base + 1, s, 0, PosQtyMax, -1, 0);
    add_fill(base + 2, s, 0, 5, -1, 0);
    add_order(base + 2 + ReportSeen, '{s}, '{1}, '{LimitMax}, Long);
    add_order(base + 3 + ReportSeen, '{s}, '{-1}, '{0}, Pass);
    add_order(base + 4 + ReportSeen, '{s}, '{1}, '{0}, Long);
    add_snapshot(base + 5 + ReportSeen, s);
    settle();
    base = cycle + 4;
    add_fill(base, s, 1, 7, -1, 0);
    add_order(base + ReportSeen, '{s}, '{7}, '{LimitMax}, Pass);
    add_order(base + ReportSeen + 1, '{s}, '{1}, '{LimitMax}, Long);
    settle();
    base = cycle + 4;
    add_fill(base, s, 1, PosQtyMax, -1, 0);
    add_fill(base + 1, s, 1, PosQtyMax, -1, 0);
    add_fill(base + 2, s, 1, PosQtyMax, -1, 0);
    add_fill(base + 3, s, 0, 3, -1, 0);
    add_fill(base + 4, s, 1, 3, -1, 0);
    add_fill(base + 5, s, 1, 1, -1, 0);
    add_order(base + 5 + ReportSeen, '{s}, '{-1}, '{LimitMax}, Short);
    add_order(base + 6 + ReportSeen, '{s}, '{1}, '{0}, Pass);
    add_order(base + 7 + ReportSeen, '{s}, '{QtyMax}, '{0}, Pass);
    add_snapshot(base + 8 + ReportSeen, s);
    drain();
    saturated++;
  endtask

  // Reserved and released totals carried past 2^64 on every table and side,
  // with a check at its limit in each round
  task automatic test_wrap(input int unsigned rounds);
    int unsigned base;
    int unsigned s = spare_security(1);
    int unsigned t = spare_security(2);
    big_t big = QtyMax - 12345;
    $display("[%0d] %s: totals wrapping past 2^64, %0d rounds", cycle, NAME, rounds);
    for (int unsigned round = 0; round < rounds; round++) begin
      report_t r;
      bit sell = round[0];
      bit at_limit = round[1];
      settle();
      base = cycle + 4;
      // s holds 2 big on its reserved side, which the next unit sees in flight
      begin
        big_t sign = sell ? 1 : -1;
        add_order(base, '{s, t, s, t}, '{sign * big, -sign * big, sign * big, -sign * big},
                  '{LimitMax, LimitMax, LimitMax, LimitMax}, Pass);
      end
      add_order(base + 1, '{s}, '{sell ? 1 : -1}, '{2 * big + (at_limit ? 1 : 0)},
                at_limit ? Pass : (sell ? Long : Short));
      // Read again once the group is in the tables, with the reserved totals
      // past a multiple of 2^64 that the released totals have not reached yet
      begin
        unit_t u = order_unit(base + CommitAt + 3, '{s}, '{sell ? 1 : -1}, '{0});
        set_near(u, 0, round[2] ? 0 : -1);
        u.expected = round[2] ? Pass : (sell ? Long : Short);
        add_unit(u);
      end
      add_snapshot(base + CommitAt + 2, s);
      settle();
      base = cycle + 4;
      r = blank_report(base);
      for (int j = 0; j < LegMax; j++) begin
        r.leg_valid[j] = 1'b1;
        r.leg_sec[j] = (j % 2 == 0) ? s : t;
        r.leg_sell[j] = sell ? j % 2 == 1 : j % 2 == 0;
        r.leg_shares[j] = -1;
      end
      add_report(r);
      add_snapshot(base + 12 + round % 8, (round % 3 == 0) ? t : s);
      drain();
    end
  endtask

  // Random traffic: units of one to four legs on the pool's securities,
  // replaces, cancels, reports and share reads
  task automatic test_random(input int unsigned count, input int unsigned wide_percent,
                             input int unsigned pos_big_percent, input bit reset_midway);
    int unsigned issue;
    int unsigned merge;
    int unsigned reset_at = 0;
    $display("[%0d] %s: random, %0d units, %0d%% wide quantities%s", cycle, NAME, count,
             wide_percent, reset_midway ? ", reset midway" : "");
    drain();
    issue = cycle + 4;
    merge = cycle + 2 - AmountAt + 4;
    if (report_any && merge <= last_merge) merge = last_merge + 1;
    for (int unsigned k = 0; k < count; k++) begin
      unit_t u;
      int unsigned pick = rng.range(0, 99);
      issue += (rng.range(0, 9) < 7) ? 1 : rng.range(2, 5);
      if (pick < 35) begin
        u = blank_unit(issue, KIND_NEW);
        u.legs = 1;
        u.sec[0] = pool_security();
        u.qty[0] = random_qty(wide_percent);
      end else if (pick < 70) begin
        u = blank_unit(issue, KIND_NEW);
        u.legs = rng.range(2, LegMax);
        if (u.legs == LegMax && !four_leg_allowed(issue)) u.legs = LegMax - 1;
        u.group = 1'b1;
        for (int leg = 0; leg < u.legs; leg++) begin
          u.sec[leg] = (leg > 0 && rng.range(0, 2) == 0) ? u.sec[rng.range(0, leg-1)] :
              pool_security();
          u.qty[leg] = random_qty(wide_percent);
        end
      end else if (pick < 88) begin
        u = blank_unit(issue, KIND_REPLACE);
        u.legs = 1;
        u.sec[0] = pool_security();
        u.qty[0] = random_qty(wide_percent);
        u.look_valid = 1'b1;
        u.hit = rng.range(0, 9) != 0;
        u.live_qty = (rng.range(0, 1) != 0) ? random_between(0, u.qty[0]) :
            random_between(u.qty[0], u.qty[0] + 50);
        if (u.live_qty >= (big_t'(1) <<< LiveBits)) u.live_qty = u.qty[0];
      end else if (pick < 96) begin
        u = blank_unit(issue, KIND_CANCEL);
      end else begin
        u = blank_unit(issue, KIND_NONE);
      end
      finish_totals(u);
      pick_limits(u);
      if (rng.range(0, 99) < 12) u.other_reject = 1'b1;
      add_unit(u);

      // Reports in about half the merge slots
      while (merge + AmountAt < issue + 6) begin
        merge += (rng.range(0, 9) < 6) ? 1 : rng.range(2, 4);
        if (merge + AmountAt > cycle + 2 && rng.range(0, 99) < 55) begin
          add_random_report(merge, pos_big_percent);
        end
      end

      // A share read now and then
      if (!snap_busy && rng.range(0, 99) < 8 && issue > cycle + 3) begin
        add_snapshot(issue, pool_security());
      end

      if (reset_midway && k == count / 2) reset_at = issue;

      // Keep the schedule a short way ahead of the clock, so limits drawn near
      // the reference state stay near it
      while (issue > cycle + Lookahead) begin
        @(posedge clk);
        if (reset_at != 0 && cycle >= reset_at) break;
      end
      if (reset_at != 0 && cycle >= reset_at) begin
        $display("[%0d] %s: reset in mid-traffic", cycle, NAME);
        reset_and_init();
        return;
      end
      if (k % 2000 == 1999) $display("[%0d] %s: %0d units scheduled", cycle, NAME, k + 1);
    end
    drain();
  endtask

  // Read every security at the end and compare with the reference totals
  task automatic test_totals();
    int unsigned request;
    $display("[%0d] %s: totals of all %0d securities", cycle, NAME, Securities);
    drain();
    for (int unsigned s = 0; s < Securities; s++) begin
      request = cycle + 3;
      add_snapshot(request, s);
      while (snap_busy) @(posedge clk);
    end
  endtask

  // Watchdog
  initial begin
    wait (start);
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "%s: watchdog expired after %0d cycles", NAME, WatchdogCycles);
  end

  initial begin : main
    done = 1'b0;
    errors = 0;
    checks = 0;
    commits_seen = 0;
    accepted = 0;
    next_to_same = 0;
    four_leg_units = 0;
    snaps_checked = 0;
    snaps_delayed = 0;
    reports_driven = 0;
    back_to_back = 0;
    saturated = 0;
    last_event = 0;
    foreach (reason_count[i]) reason_count[i] = 0;
    rst_n = 1'b0;
    model_reset();
    wait (start);

    // A few securities that collide, the last one among them
    pool.delete();
    pool.push_back(Securities - 1);
    for (int unsigned k = 1; k < ((Securities < 8) ? Securities : 8); k++) begin
      int unsigned s;
      do s = rng.range(0, Securities - 2); while (s inside {pool});
      pool.push_back(s);
    end
    spares.delete();
    for (int unsigned s = 0; s < Securities && spares.size() < 3; s++) begin
      if (!(s inside {pool})) spares.push_back(s);
    end
    if (pool.size() < 5) begin
      for (int unsigned k = pool.size(); k < 5; k++) pool.push_back(pool[k%Securities]);
    end

    $display("%s: seed %0d, %0d securities, quantities of %0d bits, positions moved by %0d bits",
             NAME, plusarg_seed(), Securities, QtyBits, PosQtyBits);
    repeat (2) @(posedge clk);
    reset_and_init();
    $display("[%0d] %s: initialization done", cycle, NAME);

    test_directed();
    test_forward();
    test_report_visibility();
    test_back_to_back();
    test_snapshots(40);
    test_burst(8);
    if (WIDE) begin
      test_saturation();
      test_wrap(20);
      test_random(3000, 30, 40, 1'b0);
    end else begin
      test_random(6000, 5, 5, 1'b0);
      test_random(3000, 5, 5, 1'b1);
      test_random(3000, 20, 5, 1'b0);
    end
    test_totals();

    $display("%s: reasons: none %0d, position long %0d, position short %0d", NAME, reason_count[0],
             reason_count[1], reason_count[2]);
    $display(
        "%s: %0d units accepted, %0d on a security of the commit just before, %0d of four legs",
        NAME, accepted, next_to_same, four_leg_units);
    $display("%s: %0d reports, %0d back to back on one row, %0d share reads (%0d delayed by leg 3)",
             NAME, reports_driven, back_to_back, snaps_checked, snaps_delayed);
    $display("%s: %0d checks, %0d errors", NAME, checks, errors);
    done = 1'b1;
  end

endmodule
