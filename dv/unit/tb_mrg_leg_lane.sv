// Lane part of mrg_leg: unit testbench
//
// Drives one lane part with arrivals as mrg_ord_rx presents them (msg and leg in A + 1,
// timeout strobes in E + 1) and collar results in A + 6, and checks every output against a
// model written from the lane sequence, units and timing of the interface specification:
// the unit strobe and its k in A + 1, pace in A + 2, the lane result of each unit in A + 6
// (lowest leg reason of a group, LEG_SEQUENCE for broken and timeout units), the exact
// 65-bit held totals and sides of a group, the held legs read back through the bank
// port at a commit between A + 11 and A + 14, requested in the cycle before, the share
// terms of each unit in A + 4 from the security given in A + 2 and its limits in A + 3, and
// the self-trade terms and crossing flag of each unit in A + 4.

`timescale 1ns / 1ps

module tb_mrg_leg_lane;
  import mrg_pkg::*;
  import tb_mrg_rng_pkg::*;

  localparam int unsigned Scenarios = 6000;
  localparam int unsigned MaxCycles = 400000;
  localparam int unsigned ResDelay = CollarResultOffset - 1;  // A + 1 to A + 6

  tb_mrg_rng rng = new(0);

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = !clk;

  // DUT ports
  logic          msg_valid;
  ord_msg_t      msg;
  ord_leg_t      leg;
  logic          timeout;
  logic          unit_valid;
  leg_unit_t     unit;
  logic          unit_bank;
  logic          pace_valid;
  leg_pace_t     pace;
  logic          open;
  logic          res_valid_in;
  lane_res_t     res_in;
  logic          res_valid;
  lane_res_t     res;
  grp_lane_t     grp;
  leg_bank_req_t bank_req;
  leg_bank_rsp_t bank_rsp;
  logic [SecWidth-1:0] security;
  sec_lim_t      sec_rsp;
  logic          pos_valid;
  pos_lane_t     pos;
  stp_lane_t     stp;

  mrg_leg_lane #(
      .LANE(0)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .msg_valid_i    (msg_valid),
      .msg_i          (msg),
      .leg_i          (leg),
      .timeout_i      (timeout),
      .unit_valid_o   (unit_valid),
      .unit_o         (unit),
      .unit_bank_o    (unit_bank),
      .pace_valid_o   (pace_valid),
      .pace_o         (pace),
      .open_o         (open),
      .res_valid_i    (res_valid_in),
      .res_i          (res_in),
      .res_valid_o    (res_valid),
      .res_o          (res),
      .grp_o          (grp),
      .bank_req_i     (bank_req),
      .bank_rsp_o     (bank_rsp),
      .security_i     (security),
      .sec_rsp_i      (sec_rsp),
      .pos_valid_o    (pos_valid),
      .pos_o          (pos),
      .stp_o          (stp)
  );

  // ---------------------------------------------------------------------------------------
  // Stimulus events
  typedef struct {
    bit          is_timeout;
    logic [7:0]  mtype;
    int unsigned index;
    int unsigned count;
    logic [SessWidth-1:0] session;
    logic [AcctWidth-1:0] account;
    logic [IdWidth-1:0] id;
    bit          sell;
    logic [QtyWidth-1:0] qty;
    logic [InstrWidth-1:0] instrument;
    logic [PriceWidth-1:0] price;
    bit          fault;  // a receive reason: kind none
  } event_t;

  // Security of the message's instrument and its limits, as mrg_ref would read them
  typedef struct {
    logic [SecWidth-1:0] security;
    sec_lim_t            limits;
  } share_in_t;

  // Collar result of one message, as mrg_collar would give it
  typedef struct {
    logic [ReasonWidth-1:0] reason;
    logic [AmountWidth-1:0] notional;
    logic [UnitWidth-1:0]   unit_notional;
    logic [TickWidth-1:0]   tick;
  } cres_t;

  typedef struct {
    event_t    ev;
    cres_t     res;
    share_in_t sh;
  } held_leg_t;

  // Expected outputs, by cycle
  typedef struct {
    bit          group;
    bit          broken;
    bit          timeout;
    int unsigned k;
  } exp_unit_t;

  typedef struct {
    bit                     timeout;
    bit                     forced;
    bit                     group;
    logic [ReasonWidth-1:0] reason;
    cres_t                  own;
    bit                     buy_legs;
    bit                     sell_legs;
    logic [127:0]           buy_held;
    logic [127:0]           sell_held;
  } exp_res_t;

  typedef struct {
    bit          open;
    int unsigned k;
  } exp_pace_t;

  typedef struct {
    bit          bank;
    held_leg_t   legs[$];
  } exp_bank_t;

  exp_res_t  exp_res[int unsigned];
  cres_t     drive_res[int unsigned];
  exp_pace_t exp_pace[int unsigned];
  exp_bank_t exp_bank_rd[int unsigned];
  pos_lane_t exp_pos[int unsigned];
  stp_lane_t exp_stp[int unsigned];
  logic [SecWidth-1:0] drive_sec[int unsigned];
  sec_lim_t  drive_lim[int unsigned];

  // Model of the lane, from the specification
  bit          m_open;
  int unsigned m_n;
  held_leg_t   m_held[$];
  logic [SessWidth-1:0] m_session;
  logic [AcctWidth-1:0] m_account;
  logic [IdWidth-1:0]   m_id;

  int unsigned errors;
  int unsigned units_seen[string];

  // Pair patterns that the self-trade terms must have met, each of the six leg pairs crossing
  // on its own among them
  string stp_patterns[] = '{
      "stp_other_instrument", "stp_same_side", "stp_same_side_equal", "stp_cross_above",
      "stp_cross_equal", "stp_apart", "stp_cross_buy_first", "stp_cross_sell_first",
      "stp_group_cross", "stp_group_clear", "stp_only_pair_01", "stp_only_pair_02",
      "stp_only_pair_03", "stp_only_pair_12", "stp_only_pair_13", "stp_only_pair_23"
  };
  int unsigned cycle;

  function automatic logic [ReasonWidth-1:0] lowest(input logic [ReasonWidth-1:0] a,
                                                    input logic [ReasonWidth-1:0] b);
    if (a == 0) return b;
    if (b == 0) return a;
    return a < b ? a : b;
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, what);
  endtask

  // Random collar result: mostly passing, large notionals often to exercise the totals
  function automatic cres_t random_res();
    cres_t r;
    int unsigned pick;
    logic [ReasonWidth-1:0] codes[11] = '{1, 2, 3, 4, 5, 11, 12, 13, 26, 27, 28};
    pick = rng.range(99);
    r.reason = (pick < 80) ? '0 : codes[rng.range(10)];
    pick = rng.range(99);
    if (pick < 30) r.notional = {1'b0, 62'h3FFF_FFFF_FFFF_FFFF} - AmountWidth'(rng.range(1000));
    else if (pick < 40) r.notional = '0;
    else r.notional = AmountWidth'(rng.next64());
    r.unit_notional = UnitWidth'(rng.next64());
    r.tick = TickWidth'(rng.next32());
    return r;
  endfunction

  // Random security and limits: few securities, so legs of a group often share one
  function automatic share_in_t random_share();
    share_in_t sh;
    sh.security = (rng.range(4) == 0) ? SecWidth'(rng.next32()) : SecWidth'(rng.range(2));
    sh.limits.enable = rng.range(3) != 0;
    sh.limits.max_long = ShareLimitWidth'(rng.next64());
    sh.limits.max_short = ShareLimitWidth'(rng.next64());
    return sh;
  endfunction

  // Message kind as the receiver decodes it
  function automatic ord_kind_e kind_of(input event_t ev);
    if (ev.fault) return KIND_NONE;
    case (ev.mtype)
      8'h01: return KIND_NEW;
      8'h02: return KIND_CANCEL;
      8'h03: return KIND_REPLACE;
      8'h04: return (ev.index == 0 && (ev.count < 2 || ev.count > 4)) ? KIND_NONE : KIND_NEW;
      default: return KIND_NONE;
    endcase
  endfunction

  // Share terms of a unit whose legs are all checked. Each leg's total is the sum of the
  // quantities of every leg on its security and side, its own included.
  function automatic pos_lane_t share_terms(input held_leg_t legs[$]);
    pos_lane_t p = '0;
    foreach (legs[j]) begin
      longint unsigned total = 0;
      foreach (legs[i]) begin
        if (legs[i].sh.security == legs[j].sh.security && legs[i].ev.sell == legs[j].ev.sell)
          total += longint'(legs[i].ev.qty);
      end
      p.valid[j] = 1'b1;
      p.legs[j].check = legs[j].sh.limits.enable;
      p.legs[j].security = legs[j].sh.security;
      p.legs[j].sell = legs[j].ev.sell;
      p.legs[j].qty = legs[j].ev.qty;
      p.legs[j].total = ShareSumWidth'(total);
      p.legs[j].limit = legs[j].ev.sell ? legs[j].sh.limits.max_short :
          legs[j].sh.limits.max_long;
    end
    return p;
  endfunction

  // Self-trade terms of a unit whose legs are all checked. Two legs cross when they are on
  // one instrument and opposite sides and the buy leg's price is at or above the sell leg's.
  function automatic stp_lane_t stp_terms(input held_leg_t legs[$]);
    stp_lane_t t = '0;
    int unsigned crossing_pairs = 0;
    string last_pair;
    foreach (legs[j]) begin
      t.valid[j] = 1'b1;
      t.legs[j].instrument = legs[j].ev.instrument;
      t.legs[j].sell = legs[j].ev.sell;
      t.legs[j].price = legs[j].ev.price;
    end
    foreach (legs[j]) begin
      foreach (legs[i]) begin
        if (i > j) begin
          event_t buy;
          event_t sell;
          string pattern;
          buy = legs[j].ev.sell ? legs[i].ev : legs[j].ev;
          sell = legs[j].ev.sell ? legs[j].ev : legs[i].ev;
          if (legs[i].ev.instrument != legs[j].ev.instrument) pattern = "other_instrument";
          else if (legs[i].ev.sell == legs[j].ev.sell)
            pattern = (legs[i].ev.price == legs[j].ev.price) ? "same_side_equal" : "same_side";
          else if (buy.price > sell.price) pattern = "cross_above";
          else if (buy.price == sell.price) pattern = "cross_equal";
          else pattern = "apart";
          if (pattern == "cross_above" || pattern == "cross_equal") begin
            t.crossed = 1'b1;
            crossing_pairs++;
            last_pair = $sformatf("stp_only_pair_%0d%0d", j, i);
            units_seen[legs[j].ev.sell ? "stp_cross_sell_first" : "stp_cross_buy_first"]++;
          end
          units_seen[{"stp_", pattern}]++;
        end
      end
    end
    if (crossing_pairs == 1) units_seen[last_pair]++;
    if (legs.size() > 1) units_seen[t.crossed ? "stp_group_cross" : "stp_group_clear"]++;
    return t;
  endfunction

  // Apply one arrival to the model and record what the DUT must do. c is A + 1.
  task automatic model_arrival(input event_t ev, input cres_t r, input share_in_t sh,
                               input int unsigned c, output bit is_unit, output exp_unit_t u);
    bit is_leg;
    bit count_ok;
    bit fits;
    exp_res_t er;
    exp_pace_t ep;
    pos_lane_t epos;
    stp_lane_t estp;
    ord_kind_e kind;

    is_unit = 1'b1;
    u = '{group: 0, broken: 0, timeout: 0, k: 1};
    er = '{timeout: 0, forced: 0, group: 0, reason: 0, own: r, buy_legs: 0, sell_legs: 0,
           buy_held: 0, sell_held: 0};
    ep = '{open: 0, k: 1};
    epos = '0;
    estp = '0;
    kind = kind_of(ev);

    if (ev.is_timeout) begin
      // Unit of the held legs
      u.timeout = 1;
      u.k = m_held.size();
      er.timeout = 1;
      er.reason = RSN_LEG_SEQUENCE;
      m_open = 0;
      m_held.delete();
    end else begin
      is_leg = ev.mtype == 8'h04;
      count_ok = ev.count >= 2 && ev.count <= 4;
      if (!m_open) begin
        if (is_leg && ev.index == 0 && count_ok) begin
          m_open = 1;
          m_n = ev.count;
          m_session = ev.session;
          m_account = ev.account;
          m_id = ev.id;
          m_held.push_back('{ev: ev, res: r, sh: sh});
          is_unit = 0;
        end else if (is_leg && ev.index != 0) begin
          u.broken = 1;
          er.forced = 1;
          er.reason = RSN_LEG_SEQUENCE;
        end else begin
          er.reason = r.reason;
          // A new order or replace is leg 0 of its own unit
          if (kind == KIND_NEW || kind == KIND_REPLACE) begin
            held_leg_t single[$];
            single.push_back('{ev: ev, res: r, sh: sh});
            epos = share_terms(single);
            estp = stp_terms(single);
            units_seen["pos_single"]++;
          end
        end
      end else begin
        fits = is_leg && ev.index == m_held.size() && ev.count == m_n &&
            ev.session == m_session && ev.account == m_account && ev.id == m_id;
        if (fits && m_held.size() < m_n - 1) begin
          m_held.push_back('{ev: ev, res: r, sh: sh});
          is_unit = 0;
        end else if (fits) begin
          exp_bank_t eb;
          int unsigned plan_legs = 0;
          u.group = 1;
          u.k = m_n;
          er.group = 1;
          er.reason = r.reason;
          foreach (m_held[j]) begin
            if (m_held[j].res.reason >= RSN_HALTED) plan_legs++;
            er.reason = lowest(er.reason, m_held[j].res.reason);
            if (m_held[j].ev.sell) begin
              er.sell_legs = 1;
              er.sell_held += 128'(m_held[j].res.notional);
            end else begin
              er.buy_legs = 1;
              er.buy_held += 128'(m_held[j].res.notional);
            end
          end
          // Count plan reasons of held legs that win the group, or lose to a lower code
          if (plan_legs != 0 && er.reason >= RSN_HALTED && er.reason != r.reason)
            units_seen["plan_reason_held"]++;
          if ((plan_legs != 0 || r.reason >= RSN_HALTED) && er.reason != '0 &&
              er.reason < RSN_HALTED)
            units_seen["plan_reason_outranked"]++;
          // Read the bank back at a commit cycle C between A + 11 and A + 14. A group whose
          // last leg has a receive reason issues with kind none and is never read.
          eb.bank = unit_bank;
          eb.legs = m_held;
          if (!ev.fault) exp_bank_rd[c + 10 + rng.range(3)] = eb;
          // Share terms of every leg, with the totals per security and side
          if (kind == KIND_NEW) begin
            held_leg_t legs[$] = m_held;
            legs.push_back('{ev: ev, res: r, sh: sh});
            epos = share_terms(legs);
            estp = stp_terms(legs);
            units_seen["pos_group"]++;
            foreach (legs[j]) begin
              foreach (legs[i]) begin
                if (i > j && legs[i].sh.security == legs[j].sh.security) begin
                  if (legs[i].ev.sell == legs[j].ev.sell) units_seen["pos_same_side"]++;
                  else units_seen["pos_both_sides"]++;
                end
              end
            end
          end
          m_open = 0;
          m_held.delete();
        end else begin
          u.broken = 1;
          u.k = m_held.size() + 1;
          er.forced = 1;
          er.reason = RSN_LEG_SEQUENCE;
          m_open = 0;
          m_held.delete();
        end
      end
    end

    ep.open = !is_unit;
    ep.k = is_unit ? u.k : 1;
    exp_pace[c+1] = ep;
    if (is_unit) exp_res[c+ResDelay] = er;
    if (!ev.is_timeout) drive_res[c+ResDelay] = r;

    // Security in A + 2, limits in A + 3 and the unit's share terms in A + 4
    if (!ev.is_timeout) begin
      drive_sec[c+1] = sh.security;
      drive_lim[c+2] = sh.limits;
    end
    if (is_unit) begin
      exp_pos[c+3] = epos;
      exp_stp[c+3] = estp;
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Scenario generator

  event_t plan[$];

  // Few instruments and prices, so that legs of a group often meet, and the edges of the range
  function automatic logic [InstrWidth-1:0] random_instrument();
    int unsigned pick = rng.range(9);
    if (pick < 7) return InstrWidth'(rng.range(1));
    if (pick == 7) return '1;
    return InstrWidth'(rng.next32());
  endfunction

  function automatic logic [PriceWidth-1:0] random_price();
    int unsigned pick = rng.range(9);
    if (pick < 6) return PriceWidth'(1000 + rng.range(2));
    if (pick == 6) return 32'h7FFF_FFFF + PriceWidth'(rng.range(1));
    if (pick == 7) return 32'hFFFF_FFFF - PriceWidth'(rng.range(1));
    return PriceWidth'(rng.next32());
  endfunction

  function automatic event_t base_leg(input int unsigned index, input int unsigned count,
                                      input logic [SessWidth-1:0] session,
                                      input logic [AcctWidth-1:0] account,
                                      input logic [IdWidth-1:0] id);
    event_t ev;
    ev.is_timeout = 0;
    ev.mtype = 8'h04;
    ev.index = index;
    ev.count = count;
    ev.session = session;
    ev.account = account;
    ev.id = id;
    ev.sell = rng.range(1);
    ev.qty = QtyWidth'(rng.next32());
    ev.instrument = random_instrument();
    ev.price = random_price();
    ev.fault = rng.range(29) == 0;
    return ev;
  endfunction

  function automatic event_t other_message();
    event_t ev;
    logic [7:0] types[5] = '{8'h01, 8'h02, 8'h03, 8'h00, 8'h55};
    ev = base_leg(0, 0, SessWidth'(rng.range(3)), AcctWidth'(rng.range(3)), IdWidth'(rng.range(7)));
    ev.mtype = types[rng.range(4)];
    ev.index = rng.range(3);
    ev.count = rng.range(7);
    return ev;
  endfunction

  // Break a leg in one of the ways the lane sequence tells apart
  function automatic event_t perturb(input event_t ev);
    event_t bad = ev;
    case (rng.range(7))
      0: bad.index = (ev.index + 1 + rng.range(2)) % 4;
      1: bad.count = (ev.count + 1 + rng.range(5)) % 8;
      2: bad.session = ev.session ^ SessWidth'(1 << rng.range(SessWidth - 1));
      3: bad.account = ev.account ^ AcctWidth'(1 << rng.range(AcctWidth - 1));
      4: bad.id = ev.id ^ (64'd1 << rng.range(63));
      5: bad = other_message();
      6: begin
        bad.index = 0;  // leg 0 of another group
        bad.count = 2 + rng.range(2);
      end
      default: bad.mtype = 8'h01;
    endcase
    return bad;
  endfunction

  function automatic void add_scenario();
    int unsigned pick = rng.range(99);
    if (pick < 20) begin
      plan.push_back(other_message());
    end else if (pick < 27) begin
      // A stray leg, or leg 0 with a count outside 2 to 4
      event_t ev = base_leg(1 + rng.range(2), 2 + rng.range(2), 0, 0, 1);
      if (rng.range(1) == 0) begin
        ev.index = 0;
        ev.count = (rng.range(1) == 0) ? rng.range(1) : 5 + rng.range(2);
      end
      plan.push_back(ev);
    end else begin
      int unsigned n = 2 + rng.range(2);
      logic [SessWidth-1:0] session = SessWidth'(rng.range(3));
      logic [AcctWidth-1:0] account = AcctWidth'(rng.range(3));
      logic [IdWidth-1:0] id = (rng.range(3) == 0) ? IdWidth'(rng.range(3)) : rng.next64();
      for (int unsigned j = 0; j < n; j++) begin
        int unsigned fault = rng.range(99);
        event_t ev = base_leg(j, n, session, account, id);
        if (j > 0 && fault < 6) begin
          plan.push_back(perturb(ev));
        end else if (j > 0 && fault < 10) begin
          event_t to;
          to.is_timeout = 1;
          plan.push_back(to);
        end else begin
          plan.push_back(ev);
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Cycle process: drive at the falling edge, check after the inputs settle

  int unsigned next_arrival;
  bit          open_before;
  int unsigned scenarios_done;
  int unsigned bank_reads;
  int unsigned groups;
  bit          pending_bank[int unsigned];

  // Security and limits carry noise outside their cycles, as a RAM output would
  task automatic drive_idle();
    msg_valid = 0;
    msg = '0;
    leg = '0;
    timeout = 0;
    res_valid_in = 0;
    res_in = '0;
    bank_req = '0;
    security = SecWidth'(rng.next32());
    sec_rsp = sec_lim_t'({rng.next64(), rng.next64()});
  endtask

  task automatic check_cycle(input bit arrived, input bit is_unit, input exp_unit_t u);
    // Unit strobe in A + 1
    if (unit_valid !== (arrived && is_unit)) fail($sformatf("unit_valid %0b, expected %0b",
                                                             unit_valid, arrived && is_unit));
    else if (unit_valid) begin
      if (unit.group !== u.group || unit.broken !== u.broken || unit.timeout !== u.timeout ||
          32'(unit.outcomes) != u.k)
        fail($sformatf("unit %p, expected %p", unit, u));
      if (u.group) units_seen["group"]++;
      else if (u.timeout) units_seen["timeout"]++;
      else if (u.broken) units_seen["broken"]++;
      else units_seen["single"]++;
    end

    // Pace in A + 2
    if (exp_pace.exists(cycle)) begin
      if (!pace_valid || pace.open !== exp_pace[cycle].open ||
          32'(pace.outcomes) != exp_pace[cycle].k)
        fail($sformatf("pace %0b %p, expected open %0b k %0d", pace_valid, pace,
                       exp_pace[cycle].open, exp_pace[cycle].k));
      exp_pace.delete(cycle);
    end else if (pace_valid) fail("pace without an arrival two cycles earlier");

    // Lane result of a unit in A + 6
    if (exp_res.exists(cycle)) begin
      exp_res_t er = exp_res[cycle];
      if (!res_valid) fail("unit lane result missing");
      else begin
        if (res.reason !== er.reason)
          fail($sformatf("unit reason %0d, expected %0d", res.reason, er.reason));
        if (!er.timeout && !er.forced && (res.notional !== er.own.notional ||
            res.unit_notional !== er.own.unit_notional || res.tick !== er.own.tick))
          fail("lane result amounts not those of the unit's last message");
        if (er.timeout && (res.notional !== '0 || res.tick !== '0))
          fail("timeout lane result not zero");
        if (er.group) begin
          if (grp.buy_legs !== er.buy_legs || grp.sell_legs !== er.sell_legs ||
              128'(grp.buy_held) !== er.buy_held || 128'(grp.sell_held) !== er.sell_held)
            fail($sformatf("group totals %p, expected buy %0b %0h sell %0b %0h", grp,
                           er.buy_legs, er.buy_held, er.sell_legs, er.sell_held));
          if (er.buy_held >= (128'(1) << 63) || er.sell_held >= (128'(1) << 63))
            units_seen["total_over_2^63"]++;
        end else if (grp !== '0) fail("group part of a non-group result not zero");
      end
      exp_res.delete(cycle);
    end else if (res_valid) fail("lane result passed for a held leg or no message");

    // Bank read at the group commit
    if (exp_bank_rd.exists(cycle)) begin
      exp_bank_t eb = exp_bank_rd[cycle];
      for (int unsigned j = 0; j < eb.legs.size(); j++) begin
        if (bank_rsp.legs[j].sell !== eb.legs[j].ev.sell ||
            bank_rsp.legs[j].qty !== eb.legs[j].ev.qty ||
            bank_rsp.legs[j].tick !== eb.legs[j].res.tick ||
            bank_rsp.legs[j].unit_notional !== eb.legs[j].res.unit_notional)
          fail($sformatf("bank %0d leg %0d read %p", eb.bank, j, bank_rsp.legs[j]));
      end
      bank_reads++;
      exp_bank_rd.delete(cycle);
    end else if (bank_rsp !== '0) fail("bank response without a request for this lane");

    // Share terms of a unit in A + 4, every leg compared while valid
    if (exp_pos.exists(cycle)) begin
      pos_lane_t ep = exp_pos[cycle];
      if (!pos_valid) fail("share terms missing");
      else if (pos.valid !== ep.valid) fail($sformatf("share legs %b, expected %b", pos.valid,
                                                      ep.valid));
      else begin
        for (int unsigned j = 0; j < LegMax; j++) begin
          if (ep.valid[j] && pos.legs[j] !== ep.legs[j])
            fail($sformatf("share leg %0d %p, expected %p", j, pos.legs[j], ep.legs[j]));
        end
      end
      exp_pos.delete(cycle);
    end else if (pos_valid) fail("share terms without a unit three cycles earlier");

    // Self-trade terms of a unit in A + 4, beside its share terms
    if (exp_stp.exists(cycle)) begin
      stp_lane_t es = exp_stp[cycle];
      if (pos_valid) begin
        if (stp.valid !== es.valid)
          fail($sformatf("self-trade legs %b, expected %b", stp.valid, es.valid));
        if (stp.crossed !== es.crossed)
          fail($sformatf("crossing flag %b, expected %b for %p", stp.crossed, es.crossed, es));
        for (int unsigned j = 0; j < LegMax; j++) begin
          if (es.valid[j] && stp.legs[j] !== es.legs[j])
            fail($sformatf("self-trade leg %0d %p, expected %p", j, stp.legs[j], es.legs[j]));
        end
      end
      exp_stp.delete(cycle);
    end

    // A group is open from A + 1 of its leg 0 up to and including the arrival A of its unit.
    // This cycle is A + 1 of the event driven in it, which the model has already applied.
    if (open !== (arrived ? m_open : open_before))
      fail($sformatf("open %0b, expected %0b", open, arrived ? m_open : open_before));
  endtask

  initial begin
    bit arrived;
    bit is_unit;
    exp_unit_t u;
    int unsigned gap_k;
    event_t ev;
    cres_t r;

    errors = 0;
    cycle = 0;
    bank_reads = 0;
    m_open = 0;
    drive_idle();
    #0.5 rst_n = 0;
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1;
    next_arrival = 5;
    scenarios_done = 0;

    while (cycle < MaxCycles && (scenarios_done < Scenarios || plan.size() != 0 ||
                                 exp_res.size() != 0 || exp_bank_rd.size() != 0 ||
                                 exp_pos.size() != 0 || exp_stp.size() != 0)) begin
      @(negedge clk);
      cycle++;
      drive_idle();
      arrived = 0;
      is_unit = 0;
      open_before = m_open;

      // Collar result of a message that arrived five cycles ago
      if (drive_res.exists(cycle)) begin
        res_valid_in = 1;
        res_in.reason = drive_res[cycle].reason;
        res_in.notional = drive_res[cycle].notional;
        res_in.unit_notional = drive_res[cycle].unit_notional;
        res_in.tick = drive_res[cycle].tick;
        drive_res.delete(cycle);
      end

      // Security in A + 2 and its limits in A + 3
      if (drive_sec.exists(cycle)) begin
        security = drive_sec[cycle];
        drive_sec.delete(cycle);
      end
      if (drive_lim.exists(cycle)) begin
        sec_rsp = drive_lim[cycle];
        drive_lim.delete(cycle);
      end

      // Bank read request in the cycle before a group commit, sometimes for another lane
      if (exp_bank_rd.exists(cycle + 1)) begin
        bank_req.valid = 1;
        bank_req.bank = exp_bank_rd[cycle+1].bank;
      end else if (rng.range(7) == 0) begin
        bank_req.valid = 1;
        bank_req.lane = LaneWidth'(1);
        bank_req.bank = 1'(rng.range(1));
      end

      if (cycle == next_arrival) begin
        if (plan.size() == 0 && scenarios_done < Scenarios) begin
          add_scenario();
          scenarios_done++;
        end
        // Assign rather than initialize these, because an initializer in an initial block is
        // static and runs once at time zero (Verilator does so, other simulators may not)
        if (plan.size() != 0) begin
          ev = plan.pop_front();
          r = random_res();
          // A timeout needs an open group, otherwise it is dropped from the plan
          if (ev.is_timeout && !m_open) begin
            next_arrival = cycle + 1;
          end else begin
            arrived = 1;
            if (ev.is_timeout) begin
              timeout = 1;
            end else begin
              msg_valid = 1;
              msg = '0;
              msg.kind = kind_of(ev);
              msg.reason = (msg.kind == KIND_NONE) ? RSN_FIELD : RSN_NONE;
              msg.sell = ev.sell;
              msg.session = ev.session;
              msg.account = ev.account;
              msg.id = ev.id;
              msg.qty = ev.qty;
              msg.instrument = ev.instrument;
              msg.price = ev.price;
              msg.raw = {rng.next64(), rng.next64(), rng.next64(), rng.next64()};
              leg.leg = ev.mtype == 8'h04;
              leg.index = LegIndexWidth'(ev.index);
              leg.count = LegCountWidth'(ev.count);
            end
            #0.1;
            model_arrival(ev, r, random_share(), cycle, is_unit, u);
            // Next arrival no earlier than A + 4k, sometimes much later
            gap_k = is_unit ? u.k : 1;
            next_arrival = cycle + 4 * gap_k + ((rng.range(9) == 0) ? rng.range(40) : rng.range(2));
          end
        end else begin
          next_arrival = cycle + 1;
        end
      end

      #0.2;
      check_cycle(arrived, is_unit, u);
    end

    $display("units: %p, bank reads %0d, cycles %0d", units_seen, bank_reads, cycle);
    if (cycle >= MaxCycles) fail("ran out of cycles");
    if (units_seen["group"] < 100 || units_seen["timeout"] < 20 || units_seen["broken"] < 50 ||
        units_seen["total_over_2^63"] < 10 || units_seen["pos_single"] < 100 ||
        units_seen["pos_group"] < 100 || units_seen["pos_same_side"] < 50 ||
        units_seen["pos_both_sides"] < 50 || units_seen["plan_reason_held"] < 10 ||
        units_seen["plan_reason_outranked"] < 10)
      fail("too few units of some kind");
    foreach (stp_patterns[k]) begin
      if (units_seen[stp_patterns[k]] < 20) begin
        fail($sformatf("only %0d units of self-trade pattern %s", units_seen[stp_patterns[k]],
                       stp_patterns[k]));
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
