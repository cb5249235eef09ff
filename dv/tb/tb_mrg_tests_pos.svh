// Share limit tests, included in tb_mrg

  localparam int unsigned SharePrice = 1000;
  localparam longint unsigned Wide = 64'd1 << 40;
  localparam longint unsigned Word = 64'hFFFF_FFFF;

  task automatic pos_boot(longint limit);
    cycle_limit = limit;
    exchange.enabled = 0;
    group_counters = 1;
    boot();
    setup_standard();
    pick_base();
  endtask

  // Listing of a security with tick 1 and a band of 990 to 1010
  task automatic venue(int index, int security);
    config_instrument(index, 1, 0, 2, 1, 100000, 64'd1 << 50, security);
    repeat (3) trade_and_wait(index, SharePrice);
  endtask

  function automatic msg_t share_order(longint unsigned id, bit sell, int instrument,
                                       int unsigned qty, int account = 0);
    return plain_new(id, account, sell, qty, SharePrice, instrument);
  endfunction

  function automatic msg_t cancel_of(longint unsigned id, int instrument, int account = 0);
    return order_of(TypeCancel, 0, account, instrument, 0, 0, id);
  endfunction

  function automatic msg_t replace_of(longint unsigned id, bit sell, int instrument,
                                      int unsigned qty, int account = 0,
                                      int unsigned price = SharePrice);
    return order_of(TypeReplace, sell, account, instrument, price, qty, id);
  endfunction

  // A group whose legs j have the given sides, instruments and quantities
  function automatic mrg_tb_group share_group(int count, bit sells[$], int instruments[$],
                                              int unsigned qtys[$], int account = 0);
    mrg_tb_group g = group_of(new_id(), count, account);
    for (int j = 0; j < count; j++) set_leg(g, j, sells[j], instruments[j], SharePrice, qtys[j]);
    return g;
  endfunction

  task automatic group_case(mrg_tb_group g, int reason, string what);
    send_group(g);
    expect_group(g, reason, what);
  endtask

  task automatic outside_and_settle(bit sell, int account, int instrument, int unsigned price,
                                    int unsigned qty);
    send_outside_fill(sell, account, instrument, price, qty);
    wait_inputs_idle();
    wait_cycles(20);
  endtask

  task automatic leg_report_and_settle(bit [7:0] kind, longint unsigned id, int leg = 0,
                                       int unsigned qty = 0);
    leg_report(kind, id, leg, SharePrice, qty);
    wait_inputs_idle();
    wait_cycles(20);
  endtask

  // pos_venues: one security on two venues against its maximum long and short, and a security
  // whose check is off
  task automatic test_pos_venues();
    /*verilator no_inline_task*/
    int security = 5;
    int unchecked = 6;
    int north = scaled(300);
    int south = scaled(301);
    int quiet = scaled(302);
    int third = scaled(303);
    longint unsigned first_buy = new_id();
    longint unsigned second_buy = new_id();

    pos_boot(80000);
    venue(north, security);
    venue(south, security);
    venue(quiet, unchecked);
    venue(third, Securities + security);
    config_sec_limits(security, 1, 1000, 600);
    reg_expect(RegInsSecurity, Securities + security, "INS_SECURITY as staged");

    // Buys on both venues are summed against the maximum long
    order_case(share_order(first_buy, 0, north, 400), 0, "buy 400 on venue 1");
    order_case(share_order(second_buy, 0, south, 500, 1), 0, "buy 500 on venue 2 for another account");
    order_case(share_order(new_id(), 0, north, 101, 2), ReasonPositionLong,
               "buy 101 on venue 1, one share past the maximum long");
    order_case(share_order(new_id(), 0, north, 100, 2), 0,
               "buy 100 on venue 1 reaches the maximum long exactly");
    order_case(share_order(new_id(), 0, south, 1), ReasonPositionLong,
               "buy 1 on venue 2 past the maximum long");
    share_check(security, 0, 1000, 0, "buys on two venues");

    // Sells on both venues against the maximum short
    order_case(share_order(new_id(), 1, north, 300), 0, "sell 300 on venue 1");
    order_case(share_order(new_id(), 1, south, 301, 3), ReasonPositionShort,
               "sell 301 on venue 2, one share past the maximum short");
    order_case(share_order(new_id(), 1, south, 300, 3), 0,
               "sell 300 on venue 2 reaches the maximum short exactly");
    order_case(share_order(new_id(), 1, north, 1), ReasonPositionShort,
               "sell 1 past the maximum short");
    share_check(security, 0, 1000, 600, "sells on two venues");

    // A fill of 400 moves the position: no buy room, and 400 more sell room
    report_and_settle(report_of(RptFull, first_buy, SharePrice, 400));
    share_check(security, 400, 600, 600, "buy of 400 filled");
    order_case(share_order(new_id(), 0, south, 1), ReasonPositionLong,
               "buy 1 with the position counted");
    order_case(share_order(new_id(), 1, south, 401), ReasonPositionShort,
               "sell 401 past the room of the long position");
    order_case(share_order(new_id(), 1, north, 400), 0, "sell 400 into the room of the long position");

    // An outside sell of 200 on venue 2 leaves 200 shares of buy room
    outside_and_settle(1, 4, south, SharePrice, 200);
    share_check(security, 200, 600, 1000, "outside sell of 200 on venue 2");
    order_case(share_order(new_id(), 0, north, 201), ReasonPositionLong,
               "buy 201 after the outside sell");
    order_case(share_order(new_id(), 0, north, 200), 0, "buy 200 into the room of the outside sell");

    // A cancelled buy releases its 500 shares
    order_case(cancel_of(second_buy, south, 1), 0, "cancel the buy of 500");
    report_and_settle(report_of(RptCancelled, second_buy));
    share_check(security, 200, 300, 1000, "buy of 500 cancelled");

    // INS_SECURITY keeps its low bits only, so the third listing is the same security
    order_case(share_order(new_id(), 0, third, 499), 0,
               "buy 499 on a listing written as security + SECURITIES");
    order_case(share_order(new_id(), 0, south, 2), ReasonPositionLong,
               "buy 2 with one share of room");
    order_case(share_order(new_id(), 1, third, 1), ReasonPositionShort,
               "sell 1 on the third listing at the maximum short");
    order_case(share_order(new_id(), 0, north, 1), 0, "buy the last share");
    share_check(security, 200, 800, 1000, "three listings of one security");

    // A security whose check is off keeps its totals exactly
    config_sec_limits(unchecked, 0, 10, 10);
    order_case(share_order(new_id(), 0, quiet, 1000), 0, "buy 1000 with the check off");
    order_case(share_order(new_id(), 1, quiet, 50), 0, "sell 50 with the check off");
    outside_and_settle(0, 4, quiet, SharePrice, 77);
    share_check(unchecked, 77, 1000, 50, "security with its check off");

    // Enabled, the same limits apply to the totals kept so far
    config_sec_limits(unchecked, 1, 10, 10);
    wait_cycles(4);
    order_case(share_order(new_id(), 0, quiet, 1), ReasonPositionLong, "buy 1 once the check is on");
    order_case(share_order(new_id(), 1, quiet, 36), 0,
               "sell 36 once the check is on, up to 9 shares short");
    order_case(share_order(new_id(), 1, quiet, 2), ReasonPositionShort, "sell 2 more");
    order_case(share_order(new_id(), 1, quiet, 1), 0, "sell 1 reaches the maximum short");
    share_check(unchecked, 77, 1000, 87, "security checked from now on");
    share_check(security, 200, 800, 1000, "the other security unchanged");
  endtask

  // pos_groups: legs of one group on one security, and a four-leg group on four securities
  task automatic test_pos_groups();
    /*verilator no_inline_task*/
    int security = 7;
    int east = scaled(304);
    int west = scaled(305);
    int four[4];
    int unsigned four_qty[4] = '{100, 200, 300, 400};
    int unsigned fills[4] = '{40, 150, 100, 50};
    longint open_qty[4];
    longint position[4];
    mrg_tb_group g;
    mrg_tb_group buys;
    mrg_tb_group mixed;
    mrg_tb_group big;

    pos_boot(100000);
    venue(east, security);
    venue(west, security);
    config_sec_limits(security, 1, 300, 200);

    // Two buy legs on one security count together
    g = share_group(2, '{0, 0}, '{east, west}, '{150, 151});
    group_case(g, ReasonPositionLong, "buy legs of 150 and 151 on two venues, 301 shares");
    buys = share_group(2, '{0, 0}, '{east, west}, '{150, 150});
    group_case(buys, 0, "buy legs of 150 and 150 reach the maximum long exactly");
    g = share_group(3, '{1, 1, 1}, '{east, west, east}, '{100, 50, 51});
    group_case(g, ReasonPositionShort, "three sell legs of 201 shares");
    share_check(security, 0, 300, 0, "two buy legs");

    // A buy on one venue and a sell on another are each checked on their own side
    config_sec_limits(security, 1, 600, 200);
    wait_cycles(4);
    mixed = share_group(2, '{0, 1}, '{east, west}, '{300, 200});
    group_case(mixed, 0, "buy 300 on venue 1 and sell 200 on venue 2, each side at its limit");
    share_check(security, 0, 600, 200, "group with a buy and a sell on one security");
    g = share_group(2, '{1, 0}, '{east, west}, '{1, 1});
    group_case(g, ReasonPositionLong, "both sides one share over: the buy leg decides");

    // The cancel of the group of two buys releases both legs in one report
    order_case(cancel_of(buys.id, east), 0, "cancel the group of two buys");
    leg_report_and_settle(RptCancelled, buys.id);
    share_check(security, 0, 300, 200, "group of two buys cancelled");
    g = share_group(2, '{0, 1}, '{west, east}, '{300, 1});
    group_case(g, ReasonPositionShort, "buy to the maximum long beside a sell one share over");

    // A full fill of the sell leg
    leg_report_and_settle(RptFull, mixed.id, 1, 200);
    share_check(security, -200, 300, 0, "sell leg filled");
    g = share_group(2, '{0, 0}, '{east, west}, '{250, 251});
    group_case(g, ReasonPositionLong, "buy legs one share past the room of the short position");
    g = share_group(2, '{0, 0}, '{east, west}, '{250, 250});
    group_case(g, 0, "buy legs into the room of the short position");
    share_check(security, -200, 800, 0, "short position and two buy groups");

    // Four legs on four securities, each at its own limit
    foreach (four[j]) begin
      four[j] = scaled(306 + j);
      venue(four[j], 8 + j);
    end
    config_sec_limits(8, 1, 100, Wide);
    config_sec_limits(9, 1, Wide, 200);
    config_sec_limits(10, 1, 300, Wide);
    config_sec_limits(11, 1, Wide, 400);
    g = share_group(4, '{0, 1, 0, 1}, '{four[0], four[1], four[2], four[3]}, '{100, 200, 300, 401});
    group_case(g, ReasonPositionShort, "four securities, the last sell leg one share over");
    g = share_group(4, '{0, 1, 0, 1}, '{four[0], four[1], four[2], four[3]}, '{100, 200, 301, 401});
    group_case(g, ReasonPositionLong, "four securities, a buy and a sell leg one share over");
    big = share_group(4, '{0, 1, 0, 1}, '{four[0], four[1], four[2], four[3]}, '{four_qty[0], four_qty[1], four_qty[2], four_qty[3]});
    group_case(big, 0, "four securities, every leg at its limit");
    foreach (four[j]) begin
      open_qty[j] = four_qty[j];
      position[j] = 0;
      share_check(8 + j, 0, j % 2 ? 0 : open_qty[j], j % 2 ? open_qty[j] : 0, $sformatf(
                  "four-leg group, security of leg %0d", j));
    end

    // Fills of each leg, with every security read after each
    for (int k = 0; k < 4; k++) begin
      leg_report_and_settle(RptPartial, big.id, k, fills[k]);
      open_qty[k] -= fills[k];
      position[k] += k % 2 ? -longint'(fills[k]) : longint'(fills[k]);
      foreach (four[j])
        share_check(8 + j, position[j], j % 2 ? 0 : open_qty[j], j % 2 ? open_qty[j] : 0,
                    $sformatf("after the fill of leg %0d, security of leg %0d", k, j));
    end

    // One cancelled report releases the remainder of all four legs
    order_case(cancel_of(big.id, four[0]), 0, "cancel the four-leg group");
    leg_report_and_settle(RptCancelled, big.id);
    foreach (four[j])
      share_check(8 + j, position[j], 0, 0, $sformatf(
                  "four-leg group cancelled, security of leg %0d", j));

    // The room each security has left
    order_case(share_order(new_id(), 0, four[0], 61), ReasonPositionLong,
               "buy one share past the room of leg 0's security");
    order_case(share_order(new_id(), 0, four[0], 60), 0, "buy the room of leg 0's security");
    order_case(share_order(new_id(), 1, four[1], 51), ReasonPositionShort,
               "sell one share past the room of leg 1's security");
    order_case(share_order(new_id(), 1, four[3], 350), 0, "sell the room of leg 3's security");
  endtask

  // pos_lanes_large: four lanes take the last shares of one security in one cycle
  task automatic test_pos_lanes_large();
    /*verilator no_inline_task*/
    int security = 12;
    int left = scaled(310);
    int right = scaled(311);
    mrg_tb_group g[4];
    longint start;
    longint lanes_hit;

    need_large();
    pos_boot(80000);
    venue(left, security);
    venue(right, security);
    config_sec_limits(security, 1, 1000, 1000);
    order_case(share_order(new_id(), 0, left, 700), 0, "buy 700 leaves 300 shares");
    lanes_hit = cover_count("cp_pos_lanes_security");

    // Buys in serial lane order: three take the last 300, the fourth finds none
    place(share_order(new_id(), 0, left, 100), 0, 0, 0, "lane 0 buys 100 of the last 300");
    place(share_order(new_id(), 0, right, 100, 1), 1, 0, 0, "lane 1 buys 100 on the other venue");
    place(share_order(new_id(), 0, left, 100, 2), 2, 0, 0, "lane 2 buys the last 100");
    place(share_order(new_id(), 0, right, 1, 3), 3, 0, ReasonPositionLong,
          "lane 3 finds the security at its maximum long");
    run_round();
    share_check(security, 0, 1000, 0, "four buys in one cycle");
    cover_expect("cp_pos_lanes_security", lanes_hit, "four lanes on one security");

    // Sells: a rejected lane takes nothing, so the lane behind it still fits
    place(share_order(new_id(), 1, right, 400), 0, 0, 0, "lane 0 sells 400");
    place(share_order(new_id(), 1, left, 400, 1), 1, 0, 0, "lane 1 sells 400");
    place(share_order(new_id(), 1, right, 201, 2), 2, 0, ReasonPositionShort,
          "lane 2 sells 201, one share past the maximum short");
    place(share_order(new_id(), 1, left, 200, 3), 3, 0, 0,
          "lane 3 sells the last 200 behind the rejected lane");
    run_round();
    share_check(security, 0, 1000, 1000, "four sells in one cycle");

    // Groups of two buy legs complete on every lane in one cycle
    config_sec_limits(security, 1, 1500, 1000);
    wait_cycles(4);
    start = cycle + 24;
    for (int l = 0; l < Lanes; l++) begin
      g[l] = share_group(2, '{0, 0}, '{left, right}, '{100, l == 2 ? 101 : 100}, l);
      send_group(g[l], start - 4, l);
    end
    expect_group(g[0], 0, "lane 0 group of 200", start + 3);
    expect_group(g[1], 0, "lane 1 group of 200", start + 3);
    expect_group(g[2], ReasonPositionLong, "lane 2 group of 201 with 100 shares left", start + 3);
    expect_group(g[3], ReasonPositionLong, "lane 3 group of 200 with 100 shares left", start + 3);
    share_check(security, 0, 1400, 1000, "groups on four lanes in one cycle");

    // A group on lane 0 and single orders behind it in the same cycle
    start = cycle + 24;
    g[0] = share_group(2, '{0, 1}, '{left, right}, '{60, 1});
    send_group(g[0], start - 4, 0);
    place(share_order(new_id(), 0, right, 100, 1), 1, 0, 0,
          "lane 1 buys the last 100, which the rejected group left");
    place(share_order(new_id(), 1, left, 1, 2), 2, 0, ReasonPositionShort,
          "lane 2 sells 1 at the maximum short");
    place(share_order(new_id(), 0, left, 1, 3), 3, 0, ReasonPositionLong,
          "lane 3 buys 1 with none left");
    run_round(start + 3);
    expect_group(g[0], ReasonPositionShort,
                 "lane 0 group buying 60 and selling 1 at the maximum short", start + 3);
    share_check(security, 0, 1500, 1000, "a group and single orders in one cycle");
  endtask

  // pos_race: fills for orders in the pipeline, outside fills beside orders, and the R + 16 rule
  task automatic test_pos_race();
    /*verilator no_inline_task*/
    int piped = scaled(312);
    int beside = scaled(313);
    int first = scaled(314);
    int second = scaled(315);
    int sell_a = scaled(316);
    int sell_b = scaled(317);
    longint position = 0;
    longint unsigned x;
    longint start;
    longint beside_hits;
    mrg_tb_group g;

    pos_boot(120000);
    venue(piped, 13);
    venue(beside, 14);
    venue(first, 15);
    venue(second, 15);
    venue(sell_a, 16);
    venue(sell_b, 16);
    config_sec_limits(13, 1, Wide, Wide);

    // A fill of 40 for an order of 100 still in the check pipeline: dropped if it commits by the
    // order's commit, applied after it
    for (int offset = -3; offset <= 12; offset++) begin
      longint unknown = mrg_model_counter(CntRptUnknown);
      bit applied = offset > 0;
      x = new_id();
      start = cycle + 10;
      send_report(report_of(RptPartial, x, SharePrice, 40), start + offset);
      order_case(share_order(x, 0, piped, 100), 0, $sformatf(
                 "buy 100 with a fill of 40 %0d cycles later", offset), start);
      wait_cycles(30);
      counter_delta_expect(CntRptUnknown, unknown, applied ? 0 : 1, $sformatf(
                           "fill %0d cycles after its order", offset));
      if (applied) position += 40;
      order_case(cancel_of(x, piped), 0, "cancel the order");
      report_and_settle(report_of(RptCancelled, x));
    end
    share_check(13, position, 0, 0, "fills around the commit of their orders");

    // An outside fill and an order on one security in one cycle: the order does not see it
    config_sec_limits(14, 1, 1000, 1000);
    beside_hits = cover_count("cp_outside_order_same_cycle");
    start = cycle + 10;
    send_outside_fill(0, 4, beside, SharePrice, 1, start);
    order_case(share_order(new_id(), 0, beside, 1000), 0,
               "buy 1000 in the cycle of an outside buy of 1", start);
    wait_cycles(20);
    order_case(share_order(new_id(), 0, beside, 1), ReasonPositionLong,
               "buy 1 once the outside buy is seen");
    share_check(14, 1, 1000, 0, "outside buy beside an order");
    start = cycle + 10;
    send_outside_fill(1, 4, beside, SharePrice, 501, start);
    order_case(share_order(new_id(), 0, beside, 500), ReasonPositionLong,
               "buy 500 in the cycle of the outside sell that makes its room", start);
    wait_cycles(20);
    order_case(share_order(new_id(), 0, beside, 500), 0, "buy 500 once the outside sell is seen");
    share_check(14, -500, 1500, 0, "outside sell beside an order");
    cover_expect("cp_outside_order_same_cycle", beside_hits, "outside fill beside an order");

    // A cancelled report: the order with I = R + 15 does not see the release, R + 16 does
    config_sec_limits(15, 1, 1000, 1000);
    for (int offset = 15; offset <= 16; offset++) begin
      longint unsigned probe = new_id();
      x = new_id();
      order_case(share_order(x, 0, first, 1000), 0, "buy 1000 at the maximum long");
      order_case(cancel_of(x, first), 0, "cancel it");
      start = cycle + 10;
      send_report(report_of(RptCancelled, x), start);
      order_case(share_order(probe, 0, second, 1000), offset == 15 ? ReasonPositionLong : 0,
                 $sformatf("buy 1000 on the other venue with I = R + %0d of the cancelled report",
                           offset), start + offset);
      wait_cycles(20);
      if (offset == 16) begin
        order_case(cancel_of(probe, second), 0, "cancel the probe");
        report_and_settle(report_of(RptCancelled, probe));
      end
    end
    share_check(15, 0, 0, 0, "cancelled reports around R + 16");

    // Outside sells make buy room from R + 16
    order_case(share_order(new_id(), 0, first, 1000), 0, "buy 1000 at the maximum long again");
    for (int offset = 15; offset <= 16; offset++) begin
      start = cycle + 10;
      send_outside_fill(1, 4, second, SharePrice, 100, start);
      order_case(share_order(new_id(), 0, first, 100 * (offset - 14)), offset == 15 ?
                 ReasonPositionLong : 0, $sformatf(
                 "buy %0d with I = R + %0d of an outside sell of 100", 100 * (offset - 14), offset),
                 start + offset);
      wait_cycles(20);
    end
    share_check(15, -200, 1200, 0, "outside sells around R + 16");

    // A cancelled group releases both sell legs from R + 16
    config_sec_limits(16, 1, 1000, 500);
    for (int offset = 15; offset <= 16; offset++) begin
      longint unsigned probe = new_id();
      g = share_group(2, '{1, 1}, '{sell_a, sell_b}, '{200, 300});
      group_case(g, 0, "sell legs of 200 and 300 at the maximum short");
      order_case(cancel_of(g.id, sell_a), 0, "cancel the group");
      start = cycle + 10;
      leg_report(RptCancelled, g.id, 0, 0, 0, 0, start);
      order_case(share_order(probe, 1, sell_a, 500), offset == 15 ? ReasonPositionShort : 0,
                 $sformatf("sell 500 with I = R + %0d of the group's cancelled report", offset),
                 start + offset);
      wait_cycles(20);
      if (offset == 16) begin
        order_case(cancel_of(probe, sell_a), 0, "cancel the probe");
        report_and_settle(report_of(RptCancelled, probe));
      end
    end
    share_check(16, 0, 0, 0, "group cancelled around R + 16");

    // Four lanes: orders with I = R + 15 and R + 16 of one report in one cycle
    if (Lanes == 4) begin
      x = new_id();
      order_case(share_order(x, 1, sell_a, 500), 0, "sell 500 at the maximum short");
      order_case(cancel_of(x, sell_a), 0, "cancel it");
      start = cycle + 10;
      send_report(report_of(RptCancelled, x), start, 2);
      place(share_order(new_id(), 1, sell_b, 500), 0, 0, ReasonPositionShort,
            "lane 0 sells 500 with I = R + 15");
      place(share_order(new_id(), 1, sell_b, 500, 1), 1, 0, 0, "lane 1 sells 500 with I = R + 16");
      place(share_order(new_id(), 0, sell_a, 1000, 2), 2, 0, 0,
            "lane 2 buys 1000 beside them");
      run_round(start + 3 + 2 + 15 - 2);
      share_check(16, 0, 1000, 500, "one report and four lanes around R + 16");

      // Outside fills on the four report lanes in one cycle merge in lane order, so an order
      // with I = R + 16 of the second sees the two sells and neither buy
      start = cycle + 10;
      for (int p = 0; p < ReportLanes; p++)
        send_outside_fill(p < 2, 4, sell_b, SharePrice, 10, start, p);
      place(share_order(new_id(), 0, sell_a, 1), 0, 0, ReasonPositionLong,
            "lane 0 buys 1 in the cycle of four outside fills");
      place(share_order(new_id(), 0, sell_a, 20), 0, 17, 0,
            "lane 0 buys 20 with I = R + 16 of the second outside sell");
      place(share_order(new_id(), 1, sell_a, 1, 1), 1, 17, ReasonPositionShort,
            "lane 1 sells 1 at the maximum short");
      run_round(start + 3);
      share_check(16, 0, 1020, 500, "outside fills on four report lanes");
    end
  endtask

  // pos_limit_lowered: limits committed below the exposure, then below the position, reject
  // increases only
  task automatic test_pos_limit_lowered();
    /*verilator no_inline_task*/
    int security = 17;
    int upper = scaled(318);
    int lower = scaled(319);
    longint unsigned x = new_id();
    longint unsigned y = new_id();
    longint unsigned held_buy = new_id();
    longint unsigned held_sell = new_id();
    longint lowered;

    pos_boot(Build ? 100000 : 80000);
    venue(upper, security);
    venue(lower, security);
    config_sec_limits(security, 1, 2000, 2000);
    order_case(share_order(x, 0, upper, 1500), 0, "buy 1500");
    outside_and_settle(0, 4, lower, SharePrice, 300);
    order_case(share_order(y, 1, lower, 500), 0, "sell 500");
    share_check(security, 300, 1500, 500, "long 300 with 1500 bought and 500 sold");

    // Maximum long lowered to 1000 under a long exposure of 1800
    lowered = cover_count("cp_pos_limit_lowered");
    config_sec_limits(security, 1, 1000, 2000);
    wait_cycles(4);
    order_case(share_order(new_id(), 0, lower, 1), ReasonPositionLong,
               "buy 1 under the lowered maximum long");
    order_case(replace_of(x, 0, upper, 1501), ReasonPositionLong, "replace up one share");
    order_case(replace_of(x, 0, upper, 1500, 0, 999), 0,
               "replace at a lower price with the quantity unchanged");
    report_and_settle(report_of(RptReplaced, x));
    order_case(replace_of(x, 0, upper, 1200), 0, "replace down to 1200");
    share_check(security, 300, 1500, 500, "replace down pending");
    report_and_settle(report_of(RptReplaced, x));
    order_case(share_order(new_id(), 1, upper, 700), 0, "sell 700 reduces the long position");
    order_case(cancel_of(x, upper), 0, "cancel under the lowered maximum long");
    report_and_settle(report_of(RptCancelled, x));
    share_check(security, 300, 0, 1200, "buys cancelled under the lowered maximum long");
    cover_expect("cp_pos_limit_lowered", lowered, "share reject under a lowered limit");

    // Maximum short lowered to 500 under a short exposure of 900
    config_sec_limits(security, 1, 1000, 500);
    wait_cycles(4);
    order_case(share_order(new_id(), 1, upper, 1), ReasonPositionShort,
               "sell 1 under the lowered maximum short");
    order_case(replace_of(y, 1, lower, 501), ReasonPositionShort, "replace the sell up one share");
    order_case(share_order(held_buy, 0, upper, 700), 0, "buy 700 to the maximum long exactly");
    order_case(share_order(new_id(), 0, upper, 1), ReasonPositionLong, "buy 1 past it");
    order_case(replace_of(y, 1, lower, 100), 0, "replace the sell down to 100");
    report_and_settle(report_of(RptReplaced, y));
    order_case(cancel_of(y, lower), 0, "cancel under the lowered maximum short");
    report_and_settle(report_of(RptCancelled, y));
    share_check(security, 300, 700, 700, "sell of 500 replaced down and cancelled");
    order_case(share_order(new_id(), 1, lower, 101), ReasonPositionShort,
               "sell 101, one share past the room the cancel left");
    order_case(share_order(held_sell, 1, lower, 100), 0, "sell 100 to the maximum short exactly");
    share_check(security, 300, 700, 800, "long 300 with 700 bought and 800 sold");

    // Maximum long lowered to 200 under the long position of 300 itself
    config_sec_limits(security, 1, 200, 2000);
    wait_cycles(4);
    if (mrg_model_sec_position(security) <= 200)
      fail("intent", "the maximum long is not below the position");
    order_case(share_order(new_id(), 0, lower, 1), ReasonPositionLong,
               "buy 1 with the maximum long below the position");
    order_case(replace_of(held_buy, 0, upper, 701), ReasonPositionLong,
               "replace the buy up one share below the position");
    order_case(replace_of(held_buy, 0, upper, 600), 0, "replace the buy down to 600");
    report_and_settle(report_of(RptReplaced, held_buy));
    order_case(share_order(new_id(), 1, upper, 200), 0, "sell 200 reduces the long position");
    order_case(cancel_of(held_buy, upper), 0, "cancel the buy below the position");
    report_and_settle(report_of(RptCancelled, held_buy));
    share_check(security, 300, 0, 1000, "buys cancelled with the maximum long below the position");

    // A short position of 700 with the maximum short lowered to 500 below it
    outside_and_settle(1, 4, lower, SharePrice, 1000);
    config_sec_limits(security, 1, 2000, 500);
    wait_cycles(4);
    if (-mrg_model_sec_position(security) <= 500)
      fail("intent", "the maximum short is not below the short position");
    order_case(share_order(new_id(), 1, lower, 1), ReasonPositionShort,
               "sell 1 with the maximum short below the short position");
    order_case(replace_of(held_sell, 1, lower, 101), ReasonPositionShort,
               "replace the sell up one share below the short position");
    order_case(replace_of(held_sell, 1, lower, 40), 0, "replace the sell down to 40");
    report_and_settle(report_of(RptReplaced, held_sell));
    order_case(share_order(new_id(), 0, upper, 500), 0, "buy 500 reduces the short position");
    order_case(cancel_of(held_sell, lower), 0, "cancel the sell below the short position");
    report_and_settle(report_of(RptCancelled, held_sell));
    share_check(security, -700, 500, 900,
                "sells cancelled with the maximum short below the position");
  endtask

  // P1: every report releases the share reservation before minus after
  task automatic review_releases(int security, int instrument);
    longint unsigned x = new_id();
    longint unsigned y = new_id();
    $display("cycle %0d: P1: releases of fills racing a replace", cycle);
    config_sec_limits(security, 1, 1000, Wide);
    order_case(share_order(x, 0, instrument, 100), 0, "P1: buy 100");
    wait_cycles(10);
    order_case(replace_of(x, 0, instrument, 500), 0, "P1: replace to 500");
    share_check(security, 0, 500, 0, "P1: replace to 500 pending");
    report_and_settle(report_of(RptPartial, x, SharePrice, 200));
    share_check(security, 200, 300, 0, "P1: partial fill of 200 before the replaced report");
    report_and_settle(report_of(RptReplaced, x));
    share_check(security, 200, 300, 0, "P1: replaced report");
    report_and_settle(report_of(RptFull, x, SharePrice, 300));
    share_check(security, 500, 0, 0, "P1: full fill, nothing left reserved");

    order_case(share_order(y, 0, instrument, 100), 0, "P1: buy 100");
    wait_cycles(10);
    order_case(replace_of(y, 0, instrument, 50), 0, "P1: replace to 50");
    share_check(security, 500, 100, 0, "P1: replace to 50 pending");
    report_and_settle(report_of(RptPartial, y, SharePrice, 30));
    share_check(security, 530, 70, 0, "P1: partial fill of 30");
    report_and_settle(report_of(RptFull, y, SharePrice, 20));
    share_check(security, 550, 0, 0, "P1: full fill of 20 with the replace pending");
    order_case(share_order(new_id(), 0, instrument, 451), ReasonPositionLong,
               "P1: buy one share past the room");
    order_case(share_order(new_id(), 0, instrument, 450), 0, "P1: buy the room exactly");
  endtask

  // P2: an instrument moved to another security with an order open on the first
  task automatic review_remap(int first, int second, int instrument);
    longint unsigned z = new_id();
    longint unsigned w = new_id();
    longint mismatch = cover_count("cp_replace_security_mismatch");
    $display("cycle %0d: P2: instrument moved between securities with orders open", cycle);
    config_sec_limits(first, 1, 1000, Wide);
    config_sec_limits(second, 1, 500, Wide);
    order_case(share_order(z, 0, instrument, 1000), 0, "P2: buy 1000 on the first security");
    config_security(instrument, second);
    wait_cycles(4);
    order_case(replace_of(z, 0, instrument, 1500), ReasonMismatch,
               "P2: replace up after the move");
    order_case(replace_of(z, 0, instrument, 500), ReasonMismatch, "P2: replace down after the move");
    order_case(share_order(new_id(), 0, instrument, 501), ReasonPositionLong,
               "P2: buy 501 against the second security");
    order_case(share_order(w, 0, instrument, 500), 0, "P2: buy 500 on the second security");
    report_and_settle(report_of(RptPartial, z, SharePrice, 400));
    share_check(first, 400, 600, 0, "P2: fill of the order on the first security");
    share_check(second, 0, 500, 0, "P2: second security untouched by the fill");
    order_case(cancel_of(z, instrument), 0, "P2: cancel after the move");
    report_and_settle(report_of(RptCancelled, z));
    share_check(first, 400, 0, 0, "P2: cancelled on the first security");
    outside_and_settle(0, 4, instrument, SharePrice, 100);
    share_check(second, 100, 500, 0, "P2: outside fill after the move");
    order_case(share_order(new_id(), 0, instrument, 1), ReasonPositionLong,
               "P2: buy 1 past the second security's maximum long");

    // Moved back, the order opened on the second security cannot be replaced either
    config_security(instrument, first);
    wait_cycles(4);
    order_case(replace_of(w, 0, instrument, 400), ReasonMismatch, "P2: replace after the move back");
    order_case(cancel_of(w, instrument), 0, "P2: cancel after the move back");
    report_and_settle(report_of(RptCancelled, w));
    share_check(second, 100, 0, 0, "P2: cancelled on the second security");
    order_case(share_order(new_id(), 0, instrument, 600), 0,
               "P2: buy 600 to the first security's maximum long");
    share_check(first, 400, 600, 0, "P2: totals after the move back");
    cover_expect("cp_replace_security_mismatch", mismatch, "P2: replace MISMATCH on the security");
  endtask

  // P3: an outside fill on a not valid instrument keeps its merge slot
  task automatic review_dropped(int security, int instrument, int not_valid);
    longint unsigned bought = new_id();
    longint dropped = mrg_model_counter(CntOutDropped);
    longint applied = mrg_model_counter(CntOutApplied);
    longint malformed = mrg_model_counter(CntRptMalformed);
    longint start;
    $display("cycle %0d: P3: outside fill on a not valid instrument beside a fill", cycle);
    config_sec_limits(security, 1, 1000, 100);
    order_case(share_order(bought, 0, instrument, 1000), 0, "P3: buy 1000");
    order_case(share_order(new_id(), 1, instrument, 1100), ReasonPositionShort,
               "P3: sell 1100 before the fill");
    start = cycle + 10;
    if (ReportLanes > 1) begin
      // Merged in A + 2 and A + 3, so the fill's release is seen from I = A + 19
      send_outside_fill(0, 4, not_valid, SharePrice, 500, start, 0);
      send_report(report_of(RptFull, bought, SharePrice, 1000), start, 1);
      place(share_order(new_id(), 1, instrument, 1100), 0, 0, ReasonPositionShort,
            "P3: lane 0 sells 1100 with I = R + 15 of the fill");
      place(share_order(new_id(), 1, instrument, 1100, 1), 1, 0, 0,
            "P3: lane 1 sells 1100 with I = R + 16 of the fill");
      run_round(start + 3 + 3 + 15 - 2);
    end else begin
      send_outside_fill(0, 4, not_valid, SharePrice, 500, start);
      send_report(report_of(RptFull, bought, SharePrice, 1000), start + 4);
      order_case(share_order(new_id(), 1, instrument, 1100), 0,
                 "P3: sell 1100 with I = R + 16 of the fill behind the dropped outside fill",
                 start + 4 + 16);
    end
    wait_cycles(20);
    counter_delta_expect(CntOutDropped, dropped, 1, "P3: outside fill on a not valid instrument");
    counter_delta_expect(CntOutApplied, applied, 0, "P3: outside fill on a not valid instrument");
    counter_delta_expect(CntRptMalformed, malformed, 0,
                         "P3: outside fill on a not valid instrument");
    counter_read_expect(CntOutDropped, "P3: dropped outside fill");
    counter_read_expect(CntOutApplied, "P3: dropped outside fill");
    counter_read_expect(CntRptMalformed, "P3: dropped outside fill");
    share_check(security, 1000, 0, 1100, "P3: fill applied, outside fill dropped");
  endtask

  // P5: share reads right after their response while every lane sends four-leg groups
  task automatic review_reads_under_groups(int base_security, int instruments[4]);
    int groups = 40;
    int reads = 0;
    bit busy = 1;
    longint reads_during = cover_count("cp_sec_read_groups");
    $display("cycle %0d: P5: share reads during four-leg groups on %0d lanes", cycle, Lanes);
    for (int j = 0; j < 4; j++) config_sec_limits(base_security + j, 1, 4000, 4000);
    exchange.enabled = 1;
    exchange.latency_min = 4;
    exchange.latency_max = 80;
    for (int l = 0; l < Lanes; l++)
      for (int k = 0; k < groups; k++) begin
        mrg_tb_group g = group_of(new_id(), 4, l);
        for (int j = 0; j < 4; j++)
          set_leg(g, j, (j + k) % 2, instruments[(j + k + l) % 4], SharePrice, 1 + rnd(150));
        send_group(g, 0, l);
      end
    while (busy) begin
      sec_snapshot(base_security + reads % 4, $sformatf("P5: share read %0d", reads));
      reads++;
      busy = 0;
      for (int l = 0; l < Lanes; l++) busy |= ord_src[l].busy();
    end
    exchange.enabled = 0;
    while (!exchange.idle()) @(negedge clk);
    wait_cycles(40);
    for (int j = 0; j < 4; j++) sec_snapshot(base_security + j, "P5: after the groups");
    if (reads < 10) fail("intent", $sformatf("P5: only %0d share reads during the groups", reads));
    cover_expect("cp_sec_read_groups", reads_during, "P5: share read during four-leg groups");
  endtask

  // P4: the share reasons come last, and a replace of a group gets no share check
  task automatic review_reasons(int security, int moved_from);
    int flat = scaled(340);
    int restricted = scaled(341);
    int not_valid = scaled(342);
    int notional = scaled(343);
    int unbanded = scaled(344);
    int moved = scaled(345);
    longint unsigned pending = new_id();
    longint unsigned busy = new_id();
    longint unsigned shifted = new_id();
    longint unsigned ids[$];
    longint start;
    mrg_tb_group grp;
    mrg_tb_group g;

    $display("cycle %0d: P4: share limits against every other reason", cycle);
    venue(flat, security);
    config_instrument(restricted, 1, 1, 2, 1, 100000, 64'd1 << 50, security);
    config_instrument(not_valid, 0, 0, 2, 1, 100000, 64'd1 << 50, security);
    config_instrument(notional, 1, 0, 2, 100, 1_000_000, 1_000_000, security);
    repeat (3) trade_and_wait(notional, 10000);
    config_instrument(unbanded, 1, 0, 2, 1, 100000, 64'd1 << 50, security);
    venue(moved, moved_from);
    config_sec_limits(security, 1, Wide, Wide);
    config_sec_limits(moved_from, 1, Wide, Wide);
    config_session(5, 1_000_000, 0);
    config_account(9, 64'd1 << 50, 64'd1 << 50, 64'd1 << 50, 64'd1 << 50, 1_000_000, 0);
    config_account(10, 1000, 1000, 64'd1 << 50, 64'd1 << 50);
    config_account(11, 64'd1 << 50, 64'd1 << 50, 1000, 1000);

    // Targets opened while the limits are wide
    order_case(share_order(pending, 0, flat, 100), 0, "P4: target for PENDING");
    wait_cycles(10);
    order_case(replace_of(pending, 0, flat, 200), 0, "P4: its replace to 200");
    order_case(share_order(busy, 0, flat, 100), 0, "P4: target for BUSY");
    grp = share_group(2, '{0, 0}, '{flat, flat}, '{100, 100});
    group_case(grp, 0, "P4: group of two buys");
    order_case(share_order(shifted, 0, moved, 100), 0, "P4: target for MISMATCH");
    config_security(moved, security);

    // A replace of a group on a security at its maximum long
    config_sec_limits(security, 1, 500, Wide);
    wait_cycles(4);
    share_check(security, 0, 500, 0, "P4: security at its maximum long");
    order_case(replace_of(grp.id, 0, flat, 300), ReasonGroupReplace,
               "P4: replace of the group up to 300");
    order_case(replace_of(grp.id, 0, flat, 1), ReasonGroupReplace,
               "P4: replace of the group down to 1");
    order_case(share_order(new_id(), 0, flat, 1), ReasonPositionLong, "P4: buy 1 at the limit");

    // With both limits zero every order below also fails its share check
    config_sec_limits(security, 1, 0, 0);
    wait_cycles(4);
    order_case(share_order(new_id(), 0, flat, 10), ReasonMalformed, "P4: MALFORMED", 0, 3);
    order_case(order_of(TypeNew, 0, 0, flat, 0, 10, new_id()), ReasonField, "P4: FIELD price zero");
    start = cycle + 6;
    kill_pulse[start+3] = 1;
    order_case(share_order(new_id(), 0, flat, 10), ReasonKill, "P4: KILL", start);
    order_case(share_order(new_id(), 0, not_valid, 10), ReasonInstrument, "P4: INSTRUMENT");
    order_case(share_order(new_id(), 1, restricted, 10), ReasonRestricted, "P4: RESTRICTED");
    order_case(share_order(busy, 0, flat, 10), ReasonDuplicate, "P4: DUPLICATE");
    order_case(replace_of(new_id(), 0, flat, 500), ReasonUnknown, "P4: UNKNOWN_ORDER");
    order_case(replace_of(shifted, 0, moved, 200), ReasonMismatch,
               "P4: MISMATCH on the security");
    order_case(replace_of(pending, 0, flat, 300), ReasonPending, "P4: PENDING");
    start = cycle + 10;
    send_report(report_of(RptAck, busy), start - 4);
    order_case(replace_of(busy, 0, flat, 300), ReasonBusy, "P4: BUSY", start);
    order_case(order_of(TypeNew, 0, 0, flat, 2000, 10, new_id()), ReasonPriceBand,
               "P4: PRICE_BAND above the band");
    order_case(share_order(new_id(), 1, unbanded, 10), ReasonPriceBand, "P4: PRICE_BAND without a band");
    order_case(share_order(new_id(), 0, flat, 100001), ReasonMaxQty, "P4: MAX_QTY");
    order_case(order_of(TypeNew, 0, 0, notional, 10000, 2, new_id()), ReasonMaxNotional,
               "P4: MAX_NOTIONAL");
    order_case(plain_new(new_id(), 0, 0, 10, base_price, base_instrument, 5), 0,
               "P4: first order of session 5, on security 0");
    order_case(plain_new(new_id(), 0, 0, 10, SharePrice, flat, 5), ReasonThrSession,
               "P4: THR_SESSION");
    order_case(plain_new(new_id(), 9, 0, 10, base_price, base_instrument), 0,
               "P4: first order of account 9, on security 0");
    order_case(share_order(new_id(), 0, flat, 10, 9), ReasonThrAccount, "P4: THR_ACCOUNT");
    order_case(share_order(new_id(), 0, flat, 10, 10), ReasonOpenBuy, "P4: OPEN_BUY");
    order_case(share_order(new_id(), 1, flat, 10, 10), ReasonOpenSell, "P4: OPEN_SELL");
    order_case(share_order(new_id(), 0, flat, 10, 11), ReasonLong, "P4: LONG");
    order_case(share_order(new_id(), 1, flat, 10, 11), ReasonShort, "P4: SHORT");
    colliding_ids(new_id(), 17, ids);
    for (int i = 0; i < 16; i++)
      order_case(plain_new(ids[i], 0, 0, 1, base_price, base_instrument), 0, $sformatf(
                 "P4: colliding ID %0d on security 0", i));
    order_case(share_order(ids[16], 0, flat, 10), ReasonTableFull, "P4: TABLE_FULL");
    g = share_group(2, '{0, 0}, '{flat, flat}, '{10, 10});
    g.legs[1][23:16] = 1;
    group_case(g, ReasonLegSequence, "P4: LEG_SEQUENCE");
    order_case(replace_of(grp.id, 0, flat, 300), ReasonGroupReplace,
               "P4: GROUP_REPLACE with both limits zero");
    g = share_group(2, '{0, 0}, '{flat, flat}, '{10, 10});
    set_leg(g, 0, 0, flat, 2000, 10);
    group_case(g, ReasonPriceBand, "P4: group with a leg out of its band");

    // The share reasons alone, and in their own order
    order_case(share_order(new_id(), 0, flat, 1), ReasonPositionLong, "P4: POSITION_LONG");
    order_case(share_order(new_id(), 1, flat, 1), ReasonPositionShort, "P4: POSITION_SHORT");
    g = share_group(2, '{1, 0}, '{flat, flat}, '{1, 1});
    group_case(g, ReasonPositionLong, "P4: group failing both share limits");
    g = share_group(2, '{0, 1}, '{base_instrument, flat}, '{1, 1});
    g.legs[0] = leg_msg(0, 2, 0, 0, 0, base_instrument, base_price, 1, g.id, new_tag());
    group_case(g, ReasonPositionShort, "P4: group failing the maximum short only");
    wait_cycles(10);
    order_case(replace_of(busy, 0, flat, 50), 0, "P4: replace down passes whatever the limits");
    counter_read_expect(CntRejectBase + ReasonPositionLong, "P4");
    counter_read_expect(CntRejectBase + ReasonPositionShort, "P4");
    counter_read_expect(CntRejectBase + ReasonGroupReplace, "P4");

    // GROUP_FULL with every leg record taken
    fill_records(mrg_model_leg_free(cycle), 1);
    g = share_group(2, '{0, 1}, '{flat, flat}, '{10, 10});
    group_case(g, ReasonGroupFull, "P4: GROUP_FULL");
    counter_read_expect(CntRejectBase + ReasonGroupFull, "P4");
  endtask

  // pos_review: the five findings of the review of the share limits
  task automatic test_pos_review();
    /*verilator no_inline_task*/
    int reads[4];
    int p1 = scaled(320);
    int p2 = scaled(321);
    int p3 = scaled(322);
    int p3_not_valid = scaled(323);

    pos_boot(Build ? 160000 : 100000);
    venue(p1, 21);
    venue(p2, 18);
    venue(p3, 20);
    config_instrument(p3_not_valid, 0, 0, 2, 1, 100000, 64'd1 << 50, 20);
    foreach (reads[j]) begin
      reads[j] = scaled(330 + j);
      venue(reads[j], 40 + j);
    end
    review_releases(21, p1);
    review_remap(18, 19, p2);
    review_dropped(20, p3, p3_not_valid);
    review_reads_under_groups(40, reads);
    review_reasons(31, 32);
  endtask

  // pos_saturation: positions past 32 bits and saturated by outside fills, and start-of-day
  // positions loaded before trading
  task automatic test_pos_saturation();
    /*verilator no_inline_task*/
    int costly = scaled(350);
    int unit = scaled(351);
    int morning_a = scaled(352);
    int morning_b = scaled(353);
    int morning_c = scaled(354);
    int account = 30;
    longint words = 4 * longint'(Word);
    longint applied;

    pos_boot(Build ? 160000 : 80000);
    config_instrument(costly, 1, 0, 2, 65535, 32'hFFFF_FFFF, Max63, 50);
    venue(unit, 51);
    config_account(account, 64'd1 << 50, 64'd1 << 50, Max63, Max63);
    config_account(31, 64'd1 << 50, 64'd1 << 50, Max63, Max63);

    // One outside buy of (2^32 - 1) x (2^32 - 1) at tick 65535 saturates the account's position
    outside_and_settle(0, account, costly, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
    exposure_expect(account, 0, 0, longint'(Max63), "outside buy saturates the position");
    order_case(share_order(new_id(), 0, unit, 1, account), ReasonLong,
               "buy 1 with the position at 2^63 - 1");
    order_case(share_order(new_id(), 1, unit, 1, account), 0, "sell 1 with the position at 2^63 - 1");
    outside_and_settle(1, account, costly, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
    exposure_expect(account, 0, 1000, -longint'(Max63), "outside sell saturates it the other way");
    outside_and_settle(1, account, costly, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
    exposure_expect(account, 0, 1000, -longint'(Max63), "and stays saturated");
    order_case(share_order(new_id(), 1, unit, 1, account), ReasonShort,
               "sell 1 with the position at -(2^63 - 1)");
    order_case(share_order(new_id(), 0, unit, 1, account), 0, "buy 1 with the position at -(2^63 - 1)");
    share_check(50, -longint'(Word), 0, 0, "shares of the saturating outside fills");

    // Share positions past 32 bits in both directions
    repeat (4) outside_and_settle(0, 31, unit, 1, 32'hFFFF_FFFF);
    share_check(51, words, 1, 1, "four outside buys of 2^32 - 1");
    config_sec_limits(51, 1, words + 11, Max63);
    wait_cycles(4);
    order_case(share_order(new_id(), 0, unit, 11, 31), ReasonPositionLong,
               "buy 11 with 2^34 - 4 shares long and 1 open");
    order_case(share_order(new_id(), 0, unit, 10, 31), 0, "buy 10 to the maximum long exactly");
    repeat (8) outside_and_settle(1, 31, unit, 1, 32'hFFFF_FFFF);
    share_check(51, -words, 11, 1, "eight outside sells of 2^32 - 1");
    config_sec_limits(51, 1, Max63, words + 6);
    wait_cycles(4);
    order_case(share_order(new_id(), 1, unit, 6, 31), ReasonPositionShort,
               "sell 6 with 2^34 - 4 shares short and 1 open");
    order_case(share_order(new_id(), 1, unit, 5, 31), 0, "sell 5 to the maximum short exactly");
    config_sec_limits(51, 1, Max63, Max63);
    wait_cycles(4);
    order_case(share_order(new_id(), 0, unit, 100000, 31), 0, "buy under a maximum long of 2^63 - 1");
    order_case(share_order(new_id(), 1, unit, 100000, 31), 0, "sell under a maximum short of 2^63 - 1");
    share_check(51, -words, 100011, 100006, "limits of 2^63 - 1");

    // Start of day: after a reset the positions come in as outside fills before any order
    $display("cycle %0d: start of day", cycle);
    boot();
    setup_standard();
    pick_base();
    venue(morning_a, 53);
    venue(morning_b, 53);
    venue(morning_c, 54);
    applied = mrg_model_counter(CntOutApplied);
    send_outside_fill(0, 1, morning_a, 1000, 5000);
    send_outside_fill(1, 2, morning_b, 1000, 1500);
    send_outside_fill(1, 1, morning_c, 1000, 3000);
    wait_inputs_idle();
    wait_cycles(20);
    counter_delta_expect(CntOutApplied, applied, 3, "start-of-day positions");
    counter_read_expect(CntOutApplied, "start-of-day positions");
    share_check(53, 3500, 0, 0, "start-of-day position on two venues");
    share_check(54, -3000, 0, 0, "start-of-day short position");
    config_sec_limits(53, 1, 4000, 1000);
    config_sec_limits(54, 1, 1000, 3500);
    order_case(share_order(new_id(), 0, morning_a, 501), ReasonPositionLong,
               "first buy one share past the room of the long position");
    order_case(share_order(new_id(), 0, morning_b, 500), 0, "first buy into the room");
    order_case(share_order(new_id(), 1, morning_a, 4501), ReasonPositionShort,
               "sell one share past the room of the long position");
    order_case(share_order(new_id(), 1, morning_b, 4500), 0, "sell into the room");
    order_case(share_order(new_id(), 1, morning_c, 501), ReasonPositionShort,
               "sell one share past the room of the short position");
    order_case(share_order(new_id(), 1, morning_c, 500), 0, "sell into the room");
    order_case(share_order(new_id(), 0, morning_c, 4001), ReasonPositionLong,
               "buy one share past the room of the short position");
    order_case(share_order(new_id(), 0, morning_c, 4000), 0, "buy into the room");
  endtask

  // Traded instruments listed on securities 1 to 4, the not valid one on security 2, and
  // limits that keep some securities close to their totals
  task automatic spread_securities();
    foreach (setup.traded[i]) config_security(setup.traded[i], 1 + i % 4);
    config_security(scaled(41), 2);
    config_sec_limits(1, 1, 3000, 3000);
    config_sec_limits(2, 1, 2000, 5000);
    config_sec_limits(3, 1, Wide, Wide);
    config_sec_limits(5, 1, 1500, 1500);
    exchange.outside_instruments.delete();
    foreach (setup.traded[i]) exchange.outside_instruments.push_back(setup.traded[i]);
    exchange.outside_instruments.push_back(scaled(41));
    exchange.outside_accounts = setup.account_list;
  endtask

  // Limits of a security set close to its totals in the model
  task automatic limits_near(int security);
    longint long_side = mrg_model_sec_position(security) + mrg_model_sec_open_buy(security) +
        rnd_range(-200, 1500);
    longint short_side = mrg_model_sec_open_sell(security) - mrg_model_sec_position(security) +
        rnd_range(-200, 1500);
    config_sec_limits(security, 1, long_side < 0 ? 0 : long_side, short_side < 0 ? 0 : short_side);
  endtask

  // pos_reset: reset with positions open, then an access in the first cycle after it
  task automatic test_pos_reset();
    /*verilator no_inline_task*/
    int listed;
    longint release_cycle;
    mrg_tb_axil_op first_read;
    mrg_tb_axil_op first_write;
    mrg_tb_axil_op commit;
    mrg_tb_axil_op reads[6];
    longint first_reports;

    cycle_limit = Build ? 220000 : 150000;
    log_outcomes = 0;
    group_counters = 1;
    boot();
    setup_standard();
    spread_securities();
    foreach (strategy[l]) strategy[l].pct_group = 10;
    exchange.per_mille_outside = 40;
    exchange.pct_race = 30;
    start_traffic(100000, 70, 100000, 50);
    wait_cycles(3000 + rnd(1000));
    for (int s = 1; s <= 4; s++) sec_snapshot(s, "under traffic before the reset");
    if (mrg_model_sec_open_buy(1) == 0 && mrg_model_sec_open_buy(2) == 0)
      fail("intent", "no shares open before the reset");

    // Reset under traffic, with the TCP engine stopped so that no outside fill follows it
    wait_cycles(rnd(200));
    orders_left = 0;
    md_left = 0;
    exchange.enabled = 0;
    @(negedge clk);
    rst_n = 1'b0;
    $display("cycle %0d: reset with positions open", cycle);
    wait_cycles(1 + rnd(6));
    write_queue.delete();
    read_queue.delete();
    rst_n = 1'b1;
    release_cycle = cycle;

    // Outside fills held on every report lane for the first cycle after the initialization,
    // on an instrument not valid yet (lane 0) or out of range (other lanes)
    first_reports = cover_count("cp_first_cycle_rpt_in");
    for (int p = 0; p < ReportLanes; p++)
      send_outside_fill(0, 1, p == 0 ? setup.traded[0] : Instruments, 1000, 500, 0, p);

    // Presented in the first cycle after the reset, taken in the second, and the share read
    // answered once the initialization is over
    first_read = reg_read_nb(RegSecPositionLo, release_cycle + 2);
    first_write = reg_write_nb(RegSecRead, 1, release_cycle + 2);
    void'(reg_write_nb(RegSecIndex, 3));
    void'(reg_write_nb(RegSecFlags, 1));
    write64(RegSecMaxLongLo, 500);
    write64(RegSecMaxShortLo, 400);
    commit = reg_write_nb(RegSecCommit, 1);
    wait_op(first_write);
    foreach (reads[i]) reads[i] = reg_read_nb(RegSecPositionLo + 4 * i);
    foreach (reads[i]) wait_op(reads[i]);
    wait_init();
    wait_axil_idle();
    if (first_write.accept_cycle != release_cycle + 3 || first_read.accept_cycle != release_cycle + 3)
      fail("axil", $sformatf(
           "rst_n rose in %0d: SEC_READ accepted in %0d, snapshot read in %0d, expected %0d",
           release_cycle, first_write.accept_cycle, first_read.accept_cycle, release_cycle + 3));
    if (first_read.rdata != 0)
      fail("register", $sformatf("SEC_POSITION_LO 0x%08h in the first cycle after reset",
                                 first_read.rdata));
    if (first_write.response_cycle < init_done_cycle - 2)
      fail("axil", $sformatf("SEC_READ answered in %0d, initialization ended in %0d",
                             first_write.response_cycle, init_done_cycle));
    foreach (reads[i])
      if (reads[i].rdata != 0 || mrg_model_sec_snapshot(i / 2) != 0)
        fail("register", $sformatf(
             "snapshot register 0x%04h reads 0x%08h after the share read taken in reset, model %0d",
             RegSecPositionLo + 4 * i, reads[i].rdata, mrg_model_sec_snapshot(i / 2)));
    $display("cycle %0d: SEC_READ accepted in %0d, answered in %0d, initialization ended in %0d",
             cycle, first_write.accept_cycle, first_write.response_cycle, init_done_cycle);

    // The outside fills of the first cycle are dropped or malformed
    wait_cycles(30);
    counter_delta_expect(CntOutDropped, 0, 1, "outside fill in the first cycle");
    counter_delta_expect(CntOutApplied, 0, 0, "outside fill in the first cycle");
    counter_delta_expect(CntRptMalformed, 0, ReportLanes - 1, "outside fills in the first cycle");
    counter_read_expect(CntOutDropped, "outside fills in the first cycle");
    counter_read_expect(CntRptMalformed, "outside fills in the first cycle");
    cover_expect("cp_first_cycle_rpt_in", first_reports, "outside fills in the first cycle");

    // Everything reads zero
    for (int s = 0; s <= 5; s++) share_check(s, 0, 0, 0, "after the reset");
    counter_read_expect(CntOutApplied, "after the reset");
    counter_read_expect(CntRejectBase + ReasonPositionLong, "after the reset");

    // The limits committed right after the reset hold for security 3
    log_outcomes = 1;
    setup_standard();
    pick_base();
    listed = setup.traded[2];
    config_security(listed, 3);
    wait_cycles(4);
    order_case(plain_new(new_id(), 0, 0, 501, mid_price(listed), listed), ReasonPositionLong,
               "buy 501 against the limits committed after the reset");
    order_case(plain_new(new_id(), 0, 0, 500, mid_price(listed), listed), 0,
               "buy 500 to the maximum long exactly");
    order_case(plain_new(new_id(), 0, 1, 401, mid_price(listed), listed), ReasonPositionShort,
               "sell 401 past the maximum short");
    share_check(3, 0, 500, 0, "first orders after the reset");

    // Traffic again from zero
    spread_securities();
    exchange.enabled = 1;
    start_traffic(plus_orders(800), 70, 800, 50);
    wait_traffic();
  endtask

  // pos_random: share limits close to the totals, outside fills, groups, replaces racing fills
  // and instruments moved between securities
  task automatic test_pos_random();
    /*verilator no_inline_task*/
    longint orders = plus_orders(5000);
    int moves = 0;
    int tightened = 0;
    longint races = cover_count("cp_pos_fill_races_replaced");
    cycle_limit = 100 * orders + 100000;
    strict_latency = 0;
    expect_credit_lows = 1;
    log_outcomes = 0;
    group_counters = 1;
    boot();
    setup_standard();
    spread_securities();
    write_leg_timeout(8 + rnd(40));
    foreach (strategy[l]) begin
      strategy[l].pct_group = 12;
      strategy[l].pct_group_break = 5;
      strategy[l].pct_field = 1;
      strategy[l].pct_malformed = 1;
      strategy[l].pct_other_instrument = 3;
      strategy[l].pct_outside = 10;
    end
    foreach (feed[m]) feed[m].pct_malformed = 1;
    exchange.per_mille_unknown = 10;
    exchange.per_mille_unexpected = 10;
    exchange.per_mille_malformed = 5;
    exchange.per_mille_outside = 30;
    exchange.pct_race = 40;
    exchange.latency_min = 1 + rnd(20);
    exchange.latency_max = exchange.latency_min + rnd(300);
    start_traffic(orders, 50 + rnd(50), orders, 30 + rnd(50));
    while (orders_left > 0) begin
      wait_cycles(100 + rnd(300));
      case (rnd(9))
        0, 1: begin
          limits_near(chance(50) ? 1 : (chance(50) ? 2 : 5));
          tightened++;
        end
        2: begin
          config_security(setup.traded[rnd(setup.traded.size())], 1 + rnd(5));
          moves++;
        end
        3: sec_snapshot(rnd(6), "share read under traffic");
        4:
        foreach (ord_ready[l]) begin
          ord_ready[l].ready_pct = chance(40) ? 100 : 20 + rnd(80);
          rej_ready[l].ready_pct = chance(40) ? 100 : 20 + rnd(80);
        end
        5: config_sec_limits(4, chance(50), rnd(5000), rnd(5000));
        6: time_offset += rnd(20000);
        7: for (int i = 0; i < 3; i++) kill_pulse[cycle+2+rnd(30)] = 1;
        default: order_rate_pct = 40 + rnd(61);
      endcase
    end
    wait_traffic();
    settle();
    for (int s = 0; s <= 5; s++) sec_snapshot(s, "share read after the traffic");
    $display("cycle %0d: %0d instrument moves, %0d limits set near the totals, %0d outside fills applied, %0d dropped",
             cycle, moves, tightened, mrg_model_counter(CntOutApplied), mrg_model_counter(CntOutDropped));
    if (mrg_model_counter(CntOutApplied) == 0 || mrg_model_counter(CntOutDropped) == 0 ||
        mrg_model_counter(CntRejectBase + ReasonPositionLong) == 0 ||
        mrg_model_counter(CntRejectBase + ReasonPositionShort) == 0 ||
        mrg_model_counter(CntGrpAccepted) == 0 || moves == 0)
      fail("intent", "the random traffic missed outside fills, share rejects, groups or moves");
    if (ReportLanes > 1)
      cover_expect("cp_pos_fill_races_replaced", races, "fill beside a replaced report");
  endtask

  // pos_throughput_large: every lane at one order per four cycles with every security checked
  task automatic test_pos_throughput_large();
    /*verilator no_inline_task*/
    longint orders = plus_orders(40000);
    longint first_cycle;
    longint arrivals_before;
    longint credit_before;
    longint pacing_before;
    int instrument;
    int unsigned qty;
    mrg_tb_sent burst[Lanes];
    longint start;

    need_large();
    cycle_limit = 8 * orders / Lanes + 150000;
    group_counters = 1;
    log_outcomes = 1;
    boot();
    setup_standard();
    foreach (setup.traded[i]) config_security(setup.traded[i], 1 + i);
    for (int s = 0; s <= setup.traded.size(); s++) config_sec_limits(s, 1, 500_000, 500_000);

    // Four lanes take the last shares of security 1 in one cycle
    instrument = setup.traded[0];
    qty = setup.instrument_records[instrument].max_qty;
    config_sec_limits(1, 1, 2 * longint'(qty), 500_000);
    wait_cycles(4);
    start = cycle + 8;
    for (int l = 0; l < Lanes; l++)
      burst[l] = submit(plain_new(new_id(), l, 0, qty, mid_price(instrument), instrument), start, l);
    for (int l = 0; l < Lanes; l++)
      expect_outcome(burst[l], l < 2 ? 0 : ReasonPositionLong, $sformatf(
                     "lane %0d of four on the last shares of security 1", l));
    config_sec_limits(1, 1, 500_000, 500_000);
    log_outcomes = 0;
    outcome_log.delete();

    exchange.enabled = 1;
    exchange.pct_filler = 100;
    exchange.per_mille_outside = 100;
    exchange.outside_instruments = setup.traded;
    exchange.outside_accounts = setup.account_list;
    exchange.latency_min = 20;
    exchange.latency_max = 400;
    first_cycle = cycle;
    arrivals_before = orders_in;
    credit_before = ready_low_credit;
    pacing_before = ready_low_hold();
    start_traffic(orders, 100, 64'd1 << 40, 100);
    while (orders_left > 0) @(negedge clk);
    md_left = 0;
    exchange.pct_filler = 0;
    wait_inputs_idle();
    $display("cycle %0d: %0d orders in %0d cycles, %0.3f orders per cycle", cycle,
             orders_in - arrivals_before, cycle - first_cycle,
             real'(orders_in - arrivals_before) / real'(cycle - first_cycle));
    require_no_ingress_lows(credit_before, pacing_before);
    if (latency_hist.size() != 1 || !latency_hist.exists(PassLatency))
      fail("intent", "pass latency other than 20 cycles");
    if (mrg_model_counter(CntRejectBase + ReasonPositionLong) +
        mrg_model_counter(CntRejectBase + ReasonPositionShort) < 2)
      fail("intent", "no share reject in the throughput run");
  endtask

  // pos_read: share reads around their W, with an order committing and an outside fill merging
  // on each side of the edges C <= W - 4 and R <= W - 21, and indexes out of range
  task automatic test_pos_read();
    /*verilator no_inline_task*/
    int security = 60;
    int listed = scaled(360);
    int order_edge[2] = '{0, 0};
    int report_edge[2] = '{0, 0};

    pos_boot(Build ? 100000 : 60000);
    venue(listed, security);
    outside_and_settle(0, 4, listed, SharePrice, 1000);
    for (int i = 0; i < 20; i++) begin
      longint start = cycle + 60;
      longint position = mrg_model_sec_position(security);
      longint open_buy = mrg_model_sec_open_buy(security);
      longint fill_arrival = start + i - 22 - 2;
      longint order_arrival;
      longint commit;
      longint merge;
      longint expected[3];
      int reason;
      mrg_tb_sent sent;

      // Order committing at T + i - 6 and outside fill merging at T + i - 22, with T planned
      sent = submit(share_order(new_id(), 0, listed, 1 + i), start + i - 6 - 11 - 3);
      send_outside_fill(0, 4, listed, SharePrice, 100 + i, fill_arrival - 3);
      sec_snapshot(security, $sformatf("read %0d beside an order and an outside fill", i), start);
      outcome_of(sent, reason, order_arrival);
      if (reason != 0) fail("intent", $sformatf("read %0d: the order was not accepted", i));

      // An idle pipeline issues and merges two cycles after arrival
      commit = order_arrival + 2 + 9;
      merge = fill_arrival + 2;
      expected[0] = position + (merge <= snap_w - 21 ? 100 + i : 0);
      expected[1] = open_buy + (commit <= snap_w - 4 ? 1 + i : 0);
      expected[2] = 0;
      for (int f = 0; f < 3; f++)
        if (mrg_model_sec_snapshot(f) != expected[f])
          fail("intent", $sformatf(
               "read %0d (T=%0d, W=%0d, C=%0d, R=%0d): model field %0d is %0d, the case needs %0d",
               i, snap_accept, snap_w, commit, merge, f, mrg_model_sec_snapshot(f), expected[f]));
      if (commit == snap_w - 4) order_edge[0]++;
      if (commit == snap_w - 3) order_edge[1]++;
      if (merge == snap_w - 21) report_edge[0]++;
      if (merge == snap_w - 20) report_edge[1]++;
      wait_cycles(30);
    end
    $display("cycle %0d: commits at W - 4 %0d, at W - 3 %0d, merges at W - 21 %0d, at W - 20 %0d",
             cycle, order_edge[0], order_edge[1], report_edge[0], report_edge[1]);
    if (order_edge[0] == 0 || order_edge[1] == 0 || report_edge[0] == 0 || report_edge[1] == 0)
      fail("intent", "share reads missed an edge of the snapshot");
    share_check(security, mrg_model_sec_position(security), mrg_model_sec_open_buy(security), 0,
                "after the reads");

    // Indexes at and above the build's count load zero
    sec_snapshot(Securities, "index at the build's count");
    sec_snapshot(16'hFFFF, "index 0xFFFF");
    for (int f = 0; f < 3; f++)
      if (mrg_model_sec_snapshot(f) != 0)
        fail("intent", "model snapshot of an index out of range is not zero");
    share_check(security, mrg_model_sec_position(security), mrg_model_sec_open_buy(security), 0,
                "read again in range");
  endtask

  // Stage an instrument's valid flag and commit it in cycle start at the earliest
  function automatic mrg_tb_axil_op commit_valid(bit valid, longint start);
    void'(reg_write_nb(RegInsFlags, {24'd0, 4'd2, 2'd0, 1'b0, valid}));
    return reg_write_nb(RegInsCommit, 1, start);
  endfunction

  // pos_outside: malformed outside fills, a malformed one beside a fill on another report lane,
  // and outside fills around an instrument commit (seen from W <= R - 3)
  task automatic test_pos_outside();
    /*verilator no_inline_task*/
    int security = 61;
    int listed = scaled(361);
    int flip = scaled(362);
    longint position = 0;
    longint malformed = mrg_model_counter(CntRptMalformed);
    longint applied;
    longint dropped;
    longint hits = cover_count("cp_outside_malformed");
    int edge_seen[2] = '{0, 0};
    msg_t m;

    pos_boot(Build ? 100000 : 60000);
    venue(listed, security);
    config_instrument(flip, 0, 0, 2, 1, 100000, 64'd1 << 50, security);
    outside_and_settle(0, 4, listed, SharePrice, 50);
    position = 50;

    // Malformed outside fills: counted at tlast, no merge slot, nothing moved
    applied = mrg_model_counter(CntOutApplied);
    dropped = mrg_model_counter(CntOutDropped);
    outside_and_settle(0, 4, listed, 0, 10);
    outside_and_settle(0, 4, listed, SharePrice, 0);
    outside_and_settle(0, Accounts, listed, SharePrice, 10);
    outside_and_settle(1, 4, Instruments, SharePrice, 10);
    outside_and_settle(1, 4, 16'hFFFF, SharePrice, 10);
    m = outside_fill_msg(0, 4, listed, SharePrice, 10);
    send_report(m, 0, 0, 3);
    send_report(m, 0, 0, 5);
    send_report(m, 0, 0, 4, 2);
    wait_inputs_idle();
    wait_cycles(20);
    counter_delta_expect(CntRptMalformed, malformed, 8, "malformed outside fills");
    counter_delta_expect(CntOutApplied, applied, 0, "malformed outside fills");
    counter_delta_expect(CntOutDropped, dropped, 0, "malformed outside fills");
    counter_read_expect(CntRptMalformed, "malformed outside fills");
    counter_read_expect(CntOutApplied, "malformed outside fills");
    counter_read_expect(CntOutDropped, "malformed outside fills");
    share_check(security, position, 0, 0, "malformed outside fills");
    cover_expect("cp_outside_malformed", hits, "malformed outside fills");

    // A malformed outside fill takes no merge slot, so the fill beside it merges at A + 2
    if (ReportLanes > 1) begin
      longint unsigned bought = new_id();
      longint start;
      config_sec_limits(security, 1, 2000, 100);
      order_case(share_order(bought, 0, listed, 1000), 0, "buy 1000");
      order_case(share_order(new_id(), 1, listed, 1150), ReasonPositionShort,
                 "sell 1150 before the fill");
      start = cycle + 10;
      send_report(outside_fill_msg(0, 4, listed, SharePrice, 0), start, 0);
      send_report(report_of(RptFull, bought, SharePrice, 1000), start, 1);
      place(share_order(new_id(), 1, listed, 1150), 0, 0, ReasonPositionShort,
            "lane 0 sells 1150 with I = R + 15 of the fill");
      place(share_order(new_id(), 1, listed, 1150, 1), 1, 0, 0,
            "lane 1 sells 1150 with I = R + 16 of the fill");
      run_round(start + 3 + 2 + 15 - 2);
      position += 1000;
      share_check(security, position, 0, 1150, "fill beside a malformed outside fill");
      config_sec_limits(security, 0, 0, 0);
    end

    // Outside fills merging around the commit that makes the instrument valid, then not valid
    for (int d = 0; d <= 6; d++) begin
      for (int valid = 1; valid >= 0; valid--) begin
        longint start = cycle + 30;
        longint fill_start = start + d - 5;
        mrg_tb_axil_op commit;
        bit seen;
        applied = mrg_model_counter(CntOutApplied);
        dropped = mrg_model_counter(CntOutDropped);
        commit = commit_valid(valid, start);
        send_outside_fill(0, 4, flip, SharePrice, 10 + d, fill_start);
        wait_op(commit);
        wait_inputs_idle();
        wait_cycles(20);

        // Merged at A + 2 with A three cycles after the first beat
        seen = commit.w_cycle <= fill_start + 3 + 2 - 3;
        if (fill_start + 5 - commit.w_cycle == 3) edge_seen[1]++;
        if (fill_start + 5 - commit.w_cycle == 2) edge_seen[0]++;
        counter_delta_expect(CntOutApplied, applied, seen == valid, $sformatf(
                             "outside fill R - W = %0d after the commit of valid %0d",
                             fill_start + 5 - commit.w_cycle, valid));
        counter_delta_expect(CntOutDropped, dropped, seen != valid, $sformatf(
                             "outside fill R - W = %0d after the commit of valid %0d",
                             fill_start + 5 - commit.w_cycle, valid));
        counter_read_expect(CntOutApplied, "outside fills around an instrument commit");
        if (seen == valid) position += 10 + d;
      end
    end
    if (edge_seen[0] == 0 || edge_seen[1] == 0)
      fail("intent", "no outside fill merged at W + 2 or W + 3 of an instrument commit");
    counter_read_expect(CntOutDropped, "outside fills around an instrument commit");
    share_check(security, position, 0, ReportLanes > 1 ? 1150 : 0,
                "outside fills around an instrument commit");
  endtask

  function automatic bit known_pos_test(string name);
    string both[] = '{
        "pos_venues", "pos_groups", "pos_race", "pos_review", "pos_random", "pos_limit_lowered",
        "pos_saturation", "pos_reset", "pos_read", "pos_outside"
    };
    string large_only[] = '{"pos_lanes_large", "pos_throughput_large"};
    string base = base_name(name);
    foreach (large_only[i]) if (large_only[i] == name) return Build == 1;
    if (base != name && !Build) return 0;
    foreach (both[i]) if (both[i] == base) return 1;
    return 0;
  endfunction

  initial begin : run_pos
    wait (test_started);
    if (known_pos_test(test_name)) begin
      case (base_test)
        "pos_venues": test_pos_venues();
        "pos_groups": test_pos_groups();
        "pos_race": test_pos_race();
        "pos_review": test_pos_review();
        "pos_random": test_pos_random();
        "pos_limit_lowered": test_pos_limit_lowered();
        "pos_saturation": test_pos_saturation();
        "pos_reset": test_pos_reset();
        "pos_read": test_pos_read();
        "pos_outside": test_pos_outside();
        default:
        case (test_name)
          "pos_lanes_large": test_pos_lanes_large();
          "pos_throughput_large": test_pos_throughput_large();
          default: ;
        endcase
      endcase
      test_done = 1;
    end
  end
