// Self-trade prevention tests, included in tb_mrg

  localparam int StpGroups = Build ? 64 : 16;

  // Outcomes that the directed cases intend, by reason
  longint stp_intended[int];

  // Groups of the standard accounts 0 to 7, as the tests last committed them
  int stp_group_of[8];
  int stp_previous_of[8];
  longint stp_moves;

  task automatic stp_boot(longint limit);
    cycle_limit = limit;
    exchange.enabled = 0;
    group_counters = 1;
    boot();
    setup_standard();
    pick_base();
  endtask

  function automatic string stp_reason_text(int reason);
    if (reason == ReasonSelfTrade) return "SELF_TRADE";
    if (reason == ReasonStpLevels) return "STP_LEVELS";
    return reason_name(reason);
  endfunction

  // Directed account with wide limits in the given groups
  task automatic stp_account(int index, int group, int previous = 0);
    config_account_stp(index, group, previous);
    $display("cycle %0d: account %0d in group %0d, previous group %0d", cycle, index, group,
             previous);
  endtask

  // Standard account with its standard limits and the given groups
  task automatic standard_account(int index, int group, int previous);
    if (index == 6)
      config_account_stp(index, group, previous, 64'd2_000_000_000, 64'd2_000_000_000,
                         64'd3_000_000_000, 64'd3_000_000_000);
    else if (index == 7)
      config_account_stp(index, group, previous, 64'd1 << 50, 64'd1 << 50, 64'd1 << 50,
                         64'd1 << 50, 1000, 4000);
    else config_account_stp(index, group, previous);
    stp_group_of[index] = group;
    stp_previous_of[index] = previous;
  endtask

  // Groups on most standard accounts: two accounts share each of groups 1 and 2, account 4 is
  // in the highest group with group 1 as its previous one, and accounts 5 and 7 have no group
  task automatic stp_standard_groups();
    int groups[8] = '{1, 1, 2, 2, StpGroups - 1, 0, 1, 0};
    int previous[8] = '{0, 0, 0, 0, 1, 0, 0, 2};
    foreach (groups[a]) standard_account(a, groups[a], previous[a]);
    $display("cycle %0d: groups of accounts 0 to 7: %p, previous groups %p", cycle, groups,
             previous);
  endtask

  // Move a standard account to another group, or clear its previous group
  task automatic stp_random_move();
    int account = rnd(8);
    int choices[4] = '{1, 2, 3, StpGroups - 1};
    if (stp_previous_of[account] != 0 && chance(60)) begin
      standard_account(account, stp_group_of[account], 0);
    end else begin
      int group = chance(25) ? 0 : choices[rnd(4)];
      standard_account(account, group, stp_group_of[account]);
    end
    stp_moves++;
    $display("cycle %0d: account %0d now in group %0d, previous group %0d", cycle, account,
             stp_group_of[account], stp_previous_of[account]);
  endtask

  function automatic void stp_note(int reason, int count);
    if (stp_intended.exists(reason)) stp_intended[reason] += count;
    else stp_intended[reason] = count;
  endfunction

  function automatic msg_t level_order(longint unsigned id, int account, bit sell,
                                       int unsigned price, int instrument,
                                       int unsigned qty = 10);
    return plain_new(id, account, sell, qty, price, instrument);
  endfunction

  // A group of one account with leg j on instruments[j] at prices[j], ten of each
  function automatic mrg_tb_group level_group(int account, bit sells[$], int instruments[$],
                                              int unsigned prices[$], longint unsigned id = 0);
    mrg_tb_group g = group_of(id == 0 ? new_id() : id, sells.size(), account);
    foreach (sells[j]) set_leg(g, j, sells[j], instruments[j], prices[j], 10);
    return g;
  endfunction

  // A replace waits until its commit falls more than eight cycles after its target's opening,
  // which would otherwise fail BUSY, because a case returns as soon as the model has its outcome
  task automatic stp_case(msg_t m, int reason, string what, longint start = 0);
    if (msg_kind(m) == TypeReplace) wait_cycles(12);
    order_case(m, reason, what, start);
    stp_note(reason, 1);
  endtask

  task automatic stp_group_case(mrg_tb_group g, int reason, string what);
    group_case(g, reason, what);
    stp_note(reason, g.count);
  endtask

  function automatic void stp_place(msg_t m, int lane, int offset, int reason, string what);
    place(m, lane, offset, reason, what);
    stp_note(reason, 1);
  endfunction

  task automatic stp_expect_group(mrg_tb_group g, int reason, string what, longint arrival);
    expect_group(g, reason, what, arrival);
    stp_note(reason, g.count);
  endtask

  // Full fills of single orders of ten, applied before the next case
  task automatic fill_and_settle(longint unsigned ids[$]);
    foreach (ids[i]) send_report(report_of(RptFull, ids[i], 1000, 10));
    wait_inputs_idle();
    wait_cycles(20);
  endtask

  // The model's level row against the case's, then the design's staged read against the model
  // and the read's registers against the case
  task automatic row_check(int instrument, mrg_tb_level_row row, string what);
    bit intended = 1;
    wait_cycles(30);
    for (int k = 0; k < LevelSlots; k++) begin
      int live = mrg_model_stp_live(instrument, k);
      int group = live != 0 ? mrg_model_stp_tag(instrument, k, 0) : 0;
      bit sell = live != 0 ? mrg_model_stp_tag(instrument, k, 1) != 0 : 0;
      int unsigned price = live != 0 ? mrg_model_stp_tag(instrument, k, 2) : 0;
      if (live != row.live[k] || (live != 0 && (group != row.group[k] || sell != row.sell[k] ||
                                                price != row.price[k]))) begin
        intended = 0;
        fail("intent", $sformatf("%s: model slot %0d of instrument %0d holds %s, the case needs %s",
                                 what, k, instrument, level_text(group, sell, price, live),
                                 level_text(row.group[k], row.sell[k], row.price[k], row.live[k])));
      end
    end
    if (intended)
      $display("cycle %0d: %s: instrument %0d as intended:%s", cycle, what, instrument, row.text());
    level_snapshot(instrument, what);
    for (int k = 0; k < LevelSlots; k++) begin
      int unsigned price = uint_t'(mrg_model_stp_snapshot(k, 0));
      int unsigned level = uint_t'(mrg_model_stp_snapshot(k, 1));
      if (price != row.price_word(k) || level != row.level_word(k))
        fail("intent", $sformatf(
             "%s: model snapshot of slot %0d is 0x%08h 0x%08h, the case needs 0x%08h 0x%08h", what,
             k, price, level, row.price_word(k), row.level_word(k)));
    end
  endtask

  // The self-trade outcomes that the cases intend against those the model gave, then the
  // design's reject counters of both reasons
  task automatic stp_finish(string what, bit exact = 1);
    int reasons[2] = '{ReasonSelfTrade, ReasonStpLevels};
    foreach (reasons[i]) begin
      longint given = expected_reason.exists(reasons[i]) ? expected_reason[reasons[i]] : 0;
      longint intended = stp_intended.exists(reasons[i]) ? stp_intended[reasons[i]] : 0;
      if (exact ? given != intended : given < intended)
        fail("intent", $sformatf("%s: the model gave %0d %s outcomes, the cases intend %s%0d", what,
                                 given, stp_reason_text(reasons[i]), exact ? "" : "at least ",
                                 intended));
      else
        $display("cycle %0d: %s: %0d %s outcomes, %0d intended", cycle, what, given,
                 stp_reason_text(reasons[i]), intended);
      counter_read_expect(CntRejectBase + reasons[i], what);
    end
  endtask

  // Random runs must reach both reasons
  task automatic stp_require_both(string what);
    if (!expected_reason.exists(ReasonSelfTrade) || !expected_reason.exists(ReasonStpLevels))
      fail("intent", $sformatf("%s: SELF_TRADE %0d and STP_LEVELS %0d outcomes, both are needed",
                               what, expected_reason.exists(ReasonSelfTrade) ?
                                   expected_reason[ReasonSelfTrade] : 0,
                               expected_reason.exists(ReasonStpLevels) ?
                                   expected_reason[ReasonStpLevels] : 0));
  endtask

  // stp_cross: crossings at the resting price and one tick away on both sides, and accounts of
  // other groups and of no group
  task automatic test_stp_cross();
    /*verilator no_inline_task*/
    int x = scaled(700);
    int y = scaled(701);
    longint unsigned resting = new_id();
    mrg_tb_level_row row_x = new();
    mrg_tb_level_row row_y = new();

    stp_boot(Build ? 150000 : 80000);
    flat_instrument(x);
    flat_instrument(y);
    stp_account(8, 1);
    stp_account(9, 1);
    stp_account(10, 2);
    stp_account(11, 0);
    stp_account(12, 1 + StpGroups);

    // Check the fields of ACC_STP
    reg_write(RegAccStp, 32'hFFFF_FFFF);
    reg_expect(RegAccStp, 32'h0000_3F3F, "ACC_STP written with ones");
    reg_write(RegAccStp, acc_stp_value(1 + StpGroups, 3));
    reg_expect(RegAccStp, acc_stp_value(1 + StpGroups, 3), "ACC_STP as staged");
    reg_write(RegAccStp, 0);

    // Cross a sell of the group at or below the buy's price
    stp_case(level_order(resting, 8, 1, 1000, x), 0, "account 8 of group 1 sells at 1000");
    row_x.put(6, 1, 1, 1000);
    stp_case(level_order(new_id(), 9, 0, 1000, x), ReasonSelfTrade,
             "account 9 of group 1 buys at the sell's price");
    stp_case(level_order(new_id(), 9, 0, 1001, x), ReasonSelfTrade, "buy one tick above the sell");
    stp_case(level_order(new_id(), 9, 0, 999, x), 0, "buy one tick below the sell");
    row_x.put(4, 1, 0, 999);

    // Cross a buy of the group at or above the sell's price
    stp_case(level_order(new_id(), 8, 1, 999, x), ReasonSelfTrade, "sell at the buy's price");
    stp_case(level_order(new_id(), 8, 1, 998, x), ReasonSelfTrade, "sell one tick below the buy");
    stp_case(level_order(new_id(), 8, 1, 1000, x), 0,
             "sell one tick above the buy joins the level at 1000");
    row_x.add(6);
    row_check(x, row_x, "group 1 on both sides");

    // Leave other groups and accounts of no group unblocked
    stp_case(level_order(new_id(), 10, 0, 1005, x), 0,
             "account 10 of group 2 buys above group 1's sell");
    row_x.put(2, 2, 0, 1005);
    stp_case(level_order(new_id(), 11, 0, 1010, x), 0, "account 11 of no group buys at 1010");
    stp_case(level_order(new_id(), 11, 1, 990, x), 0, "account 11 sells at 990, below its own buy");
    stp_case(level_order(new_id(), 9, 1, 1002, x), 0,
             "group 1 sells below the buys of group 2 and of no group");
    row_x.put(0, 1, 1, 1002);
    stp_case(level_order(new_id(), 10, 1, 1005, x), ReasonSelfTrade,
             "account 10 sells into its own buy of group 2");
    stp_case(cancel_of(resting, x, 8), 0, "cancel of a resting sell");

    // Reduce a group written past the build's count to its low bits
    stp_case(level_order(new_id(), 12, 0, 1000, x), ReasonSelfTrade,
             "account 12, written as group 1 + G, buys at group 1's sell");
    stp_case(level_order(new_id(), 12, 0, 995, x), 0, "account 12 buys below every sell");
    row_x.put(7, 1, 0, 995);
    row_check(x, row_x, "three groups and no group on one instrument");

    // Keep the levels of one instrument apart from another's
    stp_case(level_order(new_id(), 9, 0, 1000, y), 0,
             "group 1 buys at 1000 on a second instrument");
    row_y.put(6, 1, 0, 1000);
    stp_case(level_order(new_id(), 8, 1, 1001, y), 0, "group 1 sells one tick above it");
    row_y.put(4, 1, 1, 1001);
    stp_case(level_order(new_id(), 8, 1, 1000, y), ReasonSelfTrade, "group 1 sells at its buy");
    row_check(y, row_y, "second instrument");
    stp_finish("stp_cross");
  endtask

  // stp_replace: replaces through the opposite side, a pending replace that blocks at its old
  // price, a replace reject after a partial fill and a full fill with a replace pending
  task automatic test_stp_replace();
    /*verilator no_inline_task*/
    int moved = scaled(702);
    int partial = scaled(703);
    int filled = scaled(704);
    longint unsigned seller = new_id();
    longint unsigned buyer = new_id();
    longint unsigned part = new_id();
    longint unsigned full = new_id();
    longint unknown;
    mrg_tb_level_row row_m = new();
    mrg_tb_level_row row_p = new();
    mrg_tb_level_row row_f = new();

    stp_boot(Build ? 150000 : 80000);
    flat_instrument(moved);
    flat_instrument(partial);
    flat_instrument(filled);
    stp_account(8, 1);
    stp_account(9, 1);

    // Move a buy up through the sell of its group
    stp_case(level_order(seller, 8, 1, 1005, moved), 0, "group 1 sells at 1005");
    row_m.put(6, 1, 1, 1005);
    stp_case(level_order(buyer, 9, 0, 1000, moved), 0, "group 1 buys at 1000");
    row_m.put(4, 1, 0, 1000);
    stp_case(replace_of(buyer, 0, moved, 10, 9, 1006), ReasonSelfTrade,
             "replace the buy up through the sell, to 1006");
    stp_case(replace_of(buyer, 0, moved, 10, 9, 1005), ReasonSelfTrade,
             "replace the buy to the sell's price");

    // Keep the old price blocking until the replaced report
    stp_case(replace_of(buyer, 0, moved, 10, 9, 992), 0, "replace the buy down to 992");
    row_m.put(2, 1, 0, 992);
    row_check(moved, row_m, "replace pending");
    stp_case(level_order(new_id(), 8, 1, 996, moved), ReasonSelfTrade,
             "sell at 996 against the old price of the pending replace");
    stp_case(level_order(new_id(), 8, 1, 993, moved), ReasonSelfTrade,
             "sell at 993 against the old price");
    report_and_settle(report_of(RptReplaced, buyer));
    row_m.free(4);
    row_check(moved, row_m, "replaced report");
    stp_case(level_order(new_id(), 8, 1, 996, moved), 0, "sell at 996 after the replaced report");
    row_m.put(4, 1, 1, 996);
    stp_case(level_order(new_id(), 8, 1, 992, moved), ReasonSelfTrade, "sell at the new price");
    stp_case(replace_of(buyer, 0, moved, 10, 9, 997), ReasonSelfTrade,
             "replace the buy up through the sell at 996");
    row_check(moved, row_m, "after the replaces");

    // Reject a replace after a partial fill
    stp_case(level_order(part, 9, 0, 1000, partial), 0, "group 1 buys at 1000");
    row_p.put(6, 1, 0, 1000);
    stp_case(replace_of(part, 0, partial, 10, 9, 1004), 0, "replace it up to 1004");
    row_p.put(4, 1, 0, 1004);
    stp_case(level_order(new_id(), 8, 1, 1002, partial), ReasonSelfTrade,
             "sell at 1002 against the pending price");
    report_and_settle(report_of(RptPartial, part, 1000, 3));
    row_check(partial, row_p, "partial fill with a replace pending");
    stp_case(level_order(new_id(), 8, 1, 1002, partial), ReasonSelfTrade,
             "sell at 1002 after the partial fill");
    report_and_settle(report_of(RptRejected, part, 0, 0, 3));
    row_p.free(4);
    row_check(partial, row_p, "replace rejected after the partial fill");
    stp_case(level_order(new_id(), 8, 1, 1002, partial), 0,
             "sell at 1002 after the replace reject");
    row_p.put(4, 1, 1, 1002);
    stp_case(level_order(new_id(), 8, 1, 1000, partial), ReasonSelfTrade, "sell at the live price");
    row_check(partial, row_p, "after the replace reject");

    // Fill an order in full while its replace is pending
    stp_case(level_order(full, 9, 0, 1000, filled), 0, "group 1 buys at 1000");
    row_f.put(6, 1, 0, 1000);
    stp_case(replace_of(full, 0, filled, 10, 9, 1003), 0, "replace it up to 1003");
    row_f.put(4, 1, 0, 1003);
    row_check(filled, row_f, "replace pending");
    report_and_settle(report_of(RptFull, full, 1000, 10));
    row_f.free(6);
    row_f.free(4);
    row_check(filled, row_f, "full fill with the replace pending");
    stp_case(level_order(new_id(), 8, 1, 1000, filled), 0, "sell at 1000 claims a freed slot");
    row_f.put(6, 1, 1, 1000);
    unknown = mrg_model_counter(CntRptUnknown);
    report_and_settle(report_of(RptReplaced, full));
    counter_delta_expect(CntRptUnknown, unknown, 1, "replaced report after the full fill");
    stp_case(level_order(new_id(), 9, 0, 1003, filled), ReasonSelfTrade,
             "buy at 1003 into the new sell");
    row_check(filled, row_f, "late replaced report dropped");
    stp_finish("stp_replace");
  endtask

  // stp_same_price: a replace at an unchanged price joins its own level, and a full fill, a
  // cancel or the replace's own reports then remove what it held
  task automatic test_stp_same_price();
    /*verilator no_inline_task*/
    int first = scaled(705);
    int second = scaled(706);
    int third = scaled(707);
    longint unsigned filled = new_id();
    longint unsigned cancelled = new_id();
    longint unsigned rejected = new_id();
    longint unknown;
    mrg_tb_level_row row_1 = new();
    mrg_tb_level_row row_2 = new();
    mrg_tb_level_row row_3 = new();

    stp_boot(Build ? 150000 : 80000);
    flat_instrument(first);
    flat_instrument(second);
    flat_instrument(third);
    stp_account(8, 1);
    stp_account(9, 1);
    $display("cycle %0d: S2: replaces at an unchanged price", cycle);

    // Fill in full before the replaced report
    stp_case(level_order(filled, 9, 0, 1000, first), 0, "group 1 buys 10 at 1000");
    row_1.put(6, 1, 0, 1000);
    stp_case(replace_of(filled, 0, first, 20, 9, 1000), 0,
             "replace to 20 at the same price joins its own level");
    row_1.add(6);
    row_check(first, row_1, "replace at an unchanged price");
    stp_case(level_order(new_id(), 8, 1, 1000, first), ReasonSelfTrade, "sell at 1000");
    report_and_settle(report_of(RptFull, filled, 1000, 10));
    row_1.free(6);
    row_check(first, row_1, "full fill before the replaced report removes both references");
    stp_case(level_order(new_id(), 8, 1, 1000, first), 0, "sell at 1000 claims the freed slot");
    row_1.put(6, 1, 1, 1000);
    unknown = mrg_model_counter(CntRptUnknown);
    report_and_settle(report_of(RptReplaced, filled));
    counter_delta_expect(CntRptUnknown, unknown, 1, "replaced report after the full fill");
    stp_case(level_order(new_id(), 9, 0, 1000, first), ReasonSelfTrade, "buy at the new sell");
    row_check(first, row_1, "slot claimed again");

    // Cancel before the replaced report
    stp_case(level_order(cancelled, 9, 0, 1000, second), 0, "group 1 buys 10 at 1000");
    row_2.put(6, 1, 0, 1000);
    stp_case(replace_of(cancelled, 0, second, 25, 9, 1000), 0, "replace to 25 at the same price");
    row_2.add(6);
    stp_case(cancel_of(cancelled, second, 9), 0, "cancel with the replace pending");
    report_and_settle(report_of(RptCancelled, cancelled));
    row_2.free(6);
    row_check(second, row_2, "cancelled report before the replaced report");
    stp_case(level_order(new_id(), 8, 1, 1000, second), 0, "sell at 1000 claims the freed slot");
    row_2.put(6, 1, 1, 1000);
    unknown = mrg_model_counter(CntRptUnknown);
    report_and_settle(report_of(RptReplaced, cancelled));
    counter_delta_expect(CntRptUnknown, unknown, 1, "replaced report after the cancel");
    row_check(second, row_2, "slot claimed again");

    // Reject and complete replaces at the same price
    stp_case(level_order(rejected, 9, 0, 1000, third), 0, "group 1 buys 10 at 1000");
    row_3.put(6, 1, 0, 1000);
    stp_case(replace_of(rejected, 0, third, 15, 9, 1000), 0, "replace to 15 at the same price");
    row_3.add(6);
    report_and_settle(report_of(RptRejected, rejected, 0, 0, 3));
    row_3.drop(6);
    row_check(third, row_3, "replace reject removes one reference");
    stp_case(level_order(new_id(), 8, 1, 1000, third), ReasonSelfTrade,
             "sell at 1000 against the live term");
    stp_case(replace_of(rejected, 0, third, 30, 9, 1000), 0, "replace to 30 at the same price");
    row_3.add(6);
    report_and_settle(report_of(RptReplaced, rejected));
    row_3.drop(6);
    row_check(third, row_3, "replaced report removes the old term's reference");
    report_and_settle(report_of(RptFull, rejected, 1000, 30));
    row_3.free(6);
    row_check(third, row_3, "full fill of the replaced order");
    stp_case(level_order(new_id(), 8, 1, 1000, third), 0, "sell at 1000 claims the freed slot");
    row_3.put(6, 1, 1, 1000);
    row_check(third, row_3, "slot claimed again");
    stp_finish("stp_same_price");
  endtask

  // stp_removal: a cancel reject and a partial fill remove nothing, and a fill that completes
  // one leg removes that leg's reference only
  task automatic test_stp_removal();
    /*verilator no_inline_task*/
    int single = scaled(708);
    int bought = scaled(709);
    int sold = scaled(710);
    longint unsigned resting = new_id();
    longint unexpected;
    mrg_tb_group g;
    mrg_tb_level_row row_s = new();
    mrg_tb_level_row row_n = new();
    mrg_tb_level_row row_f = new();

    stp_boot(Build ? 150000 : 80000);
    flat_instrument(single);
    flat_instrument(bought);
    flat_instrument(sold);
    stp_account(8, 1);
    stp_account(9, 1);
    $display("cycle %0d: S3: reports that remove part of an entry's references", cycle);

    // Reject a cancel, then cross the order it left live
    stp_case(level_order(resting, 9, 0, 1000, single), 0, "group 1 buys at 1000");
    row_s.put(6, 1, 0, 1000);
    stp_case(cancel_of(resting, single, 9), 0, "cancel it");
    report_and_settle(report_of(RptRejected, resting, 0, 0, 2));
    row_check(single, row_s, "cancel rejected");
    stp_case(level_order(new_id(), 8, 1, 1000, single), ReasonSelfTrade,
             "sell at 1000 after the cancel reject");
    report_and_settle(report_of(RptPartial, resting, 1000, 4));
    row_check(single, row_s, "partial fill");
    stp_case(level_order(new_id(), 8, 1, 999, single), ReasonSelfTrade,
             "sell at 999 after the partial fill");
    stp_case(cancel_of(resting, single, 9), 0, "cancel it again");
    report_and_settle(report_of(RptCancelled, resting));
    row_s.free(6);
    row_check(single, row_s, "cancelled");
    stp_case(level_order(new_id(), 8, 1, 1000, single), 0, "sell at 1000 once the buy has closed");
    row_s.put(6, 1, 1, 1000);

    // Fill one leg in full while the other rests
    g = level_group(9, '{0, 1}, '{bought, sold}, '{1000, 1005});
    stp_group_case(g, 0, "group 1 buys at 1000 on one instrument and sells at 1005 on another");
    row_n.put(0, 1, 0, 1000);
    row_f.put(2, 1, 1, 1005);
    row_check(bought, row_n, "leg 0 in bank 0");
    row_check(sold, row_f, "leg 1 in bank 1");
    stp_case(level_order(new_id(), 8, 1, 1000, bought), ReasonSelfTrade, "sell at leg 0's price");
    stp_case(level_order(new_id(), 8, 0, 1005, sold), ReasonSelfTrade, "buy at leg 1's price");
    leg_report_and_settle(RptFull, g.id, 0, 10);
    row_n.free(0);
    row_check(bought, row_n, "leg 0 filled");
    row_check(sold, row_f, "leg 1 still resting");
    stp_case(level_order(new_id(), 8, 0, 1006, sold), ReasonSelfTrade,
             "buy into leg 1's level after leg 0 filled");
    stp_case(level_order(new_id(), 8, 1, 1000, bought), 0, "sell at leg 0's price once it filled");
    row_n.put(6, 1, 1, 1000);
    leg_report_and_settle(RptPartial, g.id, 1, 4);
    stp_case(level_order(new_id(), 8, 0, 1005, sold), ReasonSelfTrade,
             "buy into leg 1's level after its partial fill");
    unexpected = mrg_model_counter(CntRptUnexpected);
    leg_report_and_settle(RptFull, g.id, 0, 10);
    counter_delta_expect(CntRptUnexpected, unexpected, 1, "fill of a leg already done");
    row_check(sold, row_f, "fill of a done leg");

    // Reject the group's cancel, then complete the last leg
    stp_case(cancel_of(g.id, bought, 9), 0, "cancel the group");
    report_and_settle(report_of(RptRejected, g.id, 0, 0, 2));
    row_check(sold, row_f, "group cancel rejected");
    stp_case(level_order(new_id(), 8, 0, 1005, sold), ReasonSelfTrade,
             "buy into leg 1's level after the cancel reject");
    leg_report_and_settle(RptFull, g.id, 1, 6);
    row_f.free(2);
    row_check(sold, row_f, "leg 1 filled, group closed");
    stp_case(level_order(new_id(), 8, 0, 1005, sold), 0, "buy at 1005 once the group has closed");
    row_f.put(6, 1, 0, 1005);
    row_check(sold, row_f, "after the group");
    row_check(bought, row_n, "after the group");
    stp_finish("stp_removal");
  endtask

  // stp_levels: the ninth level of an instrument, a freed level claimed again, groups after
  // single orders have filled most of a row, and a leg whose own bank is full
  task automatic test_stp_levels();
    /*verilator no_inline_task*/
    int full = scaled(711);
    int mostly = scaled(712);
    int banked = scaled(713);
    int other = scaled(714);
    longint unsigned ids[8];
    int unsigned prices[8] = '{990, 991, 1010, 1009, 1000, 1001, 995, 996};
    bit sells[8] = '{0, 0, 1, 1, 0, 0, 1, 1};
    int accounts[8] = '{8, 8, 8, 8, 10, 10, 13, 13};
    int groups[8] = '{1, 1, 1, 1, 2, 2, 3, 3};
    int claimed[8] = '{6, 4, 2, 0, 7, 5, 3, 1};
    mrg_tb_group g;
    mrg_tb_level_row row_full = new();
    mrg_tb_level_row row_mostly = new();
    mrg_tb_level_row row_banked = new();
    mrg_tb_level_row row_other = new();

    stp_boot(Build ? 150000 : 100000);
    flat_instrument(full);
    flat_instrument(mostly);
    flat_instrument(banked);
    flat_instrument(other);
    stp_account(8, 1);
    stp_account(9, 1);
    stp_account(10, 2);
    stp_account(11, 0);
    stp_account(13, 3);
    $display("cycle %0d: S1: level slots of single orders and of legs", cycle);

    // Fill the row with eight levels of three groups, high banks first
    foreach (ids[i]) begin
      ids[i] = new_id();
      stp_case(level_order(ids[i], accounts[i], sells[i], prices[i], full), 0, $sformatf(
               "level %0d: group %0d %s at %0d", i, groups[i], sells[i] ? "sells" : "buys",
               prices[i]));
      row_full.put(claimed[i], groups[i], sells[i], prices[i]);
    end
    stp_case(level_order(new_id(), 9, 0, 992, full), ReasonStpLevels,
             "ninth level, a buy of group 1 at 992");
    stp_case(level_order(new_id(), 10, 1, 1005, full), ReasonStpLevels,
             "ninth level, a sell of group 2 at 1005");
    stp_case(level_order(new_id(), 9, 0, 991, full), 0, "group 1 buys at 991 and joins its level");
    row_full.add(4);
    stp_case(level_order(new_id(), 11, 0, 992, full), 0, "an account of no group needs no slot");
    stp_case(level_order(new_id(), 9, 1, 991, full), ReasonSelfTrade,
             "a sell that crosses group 1 and finds no slot");
    stp_case(level_order(new_id(), 13, 1, 995, full), 0, "group 3 joins its sell at 995");
    row_full.add(3);
    row_check(full, row_full, "full row");

    // Free a level with a cancel and claim it again
    stp_case(cancel_of(ids[0], full, 8), 0, "cancel the buy at 990");
    report_and_settle(report_of(RptCancelled, ids[0]));
    row_full.free(6);
    row_check(full, row_full, "one level freed");
    stp_case(level_order(new_id(), 9, 0, 992, full), 0, "group 1 buys at 992 in the freed slot");
    row_full.put(6, 1, 0, 992);
    stp_case(level_order(new_id(), 10, 1, 1005, full), ReasonStpLevels, "the row is full again");
    row_check(full, row_full, "freed slot claimed again");

    // Fill six slots with single orders, which leaves one slot in each of banks 0 and 1
    for (int i = 0; i < 6; i++) begin
      int slots[6] = '{6, 4, 2, 0, 7, 5};
      stp_case(level_order(new_id(), 8, 0, 990 + i, mostly), 0, $sformatf(
               "single buy at %0d", 990 + i));
      row_mostly.put(slots[i], 1, 0, 990 + i);
    end
    g = level_group(9, '{0, 0}, '{mostly, mostly}, '{996, 997});
    stp_group_case(g, 0, "two legs take the last slots of banks 0 and 1");
    row_mostly.put(1, 1, 0, 996);
    row_mostly.put(3, 1, 0, 997);
    row_check(mostly, row_mostly, "row of single orders and a group");
    g = level_group(9, '{0, 0}, '{mostly, other}, '{998, 990});
    stp_group_case(g, ReasonStpLevels, "leg 0 at a new level finds bank 0 full");
    g = level_group(9, '{0, 0}, '{mostly, other}, '{996, 990});
    stp_group_case(g, 0, "leg 0 joins its level in bank 0");
    row_mostly.add(1);
    row_other.put(2, 1, 0, 990);
    row_check(mostly, row_mostly, "leg 0 joined a full bank");
    row_check(other, row_other, "leg 1 in bank 1");

    // Fill bank 0 with legs while the other banks stay free
    g = level_group(9, '{0, 0}, '{banked, other}, '{990, 990});
    stp_group_case(g, 0, "leg 0 at 990");
    row_banked.put(0, 1, 0, 990);
    row_other.add(2);
    g = level_group(9, '{0, 0}, '{banked, other}, '{991, 990});
    stp_group_case(g, 0, "leg 0 at 991 fills bank 0");
    row_banked.put(1, 1, 0, 991);
    row_other.add(2);
    g = level_group(9, '{0, 0}, '{banked, other}, '{992, 990});
    stp_group_case(g, ReasonStpLevels, "leg 0 at 992 with bank 0 full and six slots free");
    row_check(banked, row_banked, "bank 0 full");

    // Take the same tag in two banks, then single orders beside the legs
    g = level_group(9, '{0, 0}, '{other, banked}, '{990, 992});
    stp_group_case(g, 0, "leg 0 takes a second slot with leg 1's tag, leg 1 at 992 in bank 1");
    row_other.put(0, 1, 0, 990);
    row_banked.put(2, 1, 0, 992);
    stp_case(level_order(new_id(), 8, 0, 993, banked), 0, "single buy at 993 goes to bank 3");
    row_banked.put(6, 1, 0, 993);
    stp_case(level_order(new_id(), 8, 0, 990, banked), 0, "single buy at 990 joins leg 0's level");
    row_banked.add(0);
    stp_case(level_order(new_id(), 8, 0, 990, other), 0,
             "single buy at 990 joins the lower of two slots with its tag");
    row_other.add(0);
    row_check(banked, row_banked, "legs and single orders");
    row_check(other, row_other, "one tag in two slots");

    // Fill bank 3 with single orders while banks 1 and 2 keep a slot each
    stp_case(level_order(new_id(), 8, 0, 994, banked), 0, "single buy at 994 goes to bank 2");
    row_banked.put(4, 1, 0, 994);
    stp_case(level_order(new_id(), 8, 0, 995, banked), 0, "single buy at 995 fills bank 3");
    row_banked.put(7, 1, 0, 995);
    g = level_group(9, '{0, 0, 0, 0}, '{banked, other, other, banked}, '{990, 990, 990, 997});
    stp_group_case(g, ReasonStpLevels, "leg 3 at a new level finds bank 3 full");
    row_check(banked, row_banked, "bank 3 full");
    stp_case(level_order(new_id(), 8, 0, 997, banked), 0, "single buy at 997 goes to bank 2");
    row_banked.put(5, 1, 0, 997);
    row_check(banked, row_banked, "single order beside full banks");
    row_check(other, row_other, "rejected group left no reference");
    stp_finish("stp_levels");
  endtask

  // stp_groups: legs crossing a resting order and each other, groups rejected by other checks
  // and a group cancel that frees every leg
  task automatic test_stp_groups();
    /*verilator no_inline_task*/
    int one = scaled(715);
    int two = scaled(716);
    int three = scaled(717);
    int four = scaled(718);
    int five = scaled(719);
    int six = scaled(720);
    mrg_tb_group g;
    mrg_tb_group resting;
    mrg_tb_level_row row_1 = new();
    mrg_tb_level_row row_2 = new();
    mrg_tb_level_row row_3 = new();
    mrg_tb_level_row row_4 = new();
    mrg_tb_level_row row_5 = new();
    mrg_tb_level_row row_6 = new();

    stp_boot(Build ? 160000 : 100000);
    flat_instrument(one);
    flat_instrument(two);
    flat_instrument(three);
    flat_instrument(four);
    flat_instrument(five);
    flat_instrument(six);
    stp_account(8, 1);
    stp_account(9, 1);
    stp_account(10, 2);
    stp_account(11, 0);

    // Cross a resting order of the group with either leg
    stp_case(level_order(new_id(), 8, 1, 1000, one), 0, "group 1 sells at 1000");
    row_1.put(6, 1, 1, 1000);
    g = level_group(9, '{0, 0}, '{two, one}, '{1000, 1001});
    stp_group_case(g, ReasonSelfTrade, "leg 1 buys above the resting sell");
    g = level_group(9, '{0, 0}, '{one, two}, '{1000, 1000});
    stp_group_case(g, ReasonSelfTrade, "leg 0 buys at the resting sell");
    resting = level_group(9, '{0, 0}, '{one, two}, '{999, 1000});
    stp_group_case(resting, 0, "leg 0 buys one tick below the resting sell");
    row_1.put(0, 1, 0, 999);
    row_2.put(2, 1, 0, 1000);
    g = level_group(10, '{0, 1}, '{one, two}, '{1005, 990});
    stp_group_case(g, 0, "group 2 legs across group 1's levels");
    row_1.put(1, 2, 0, 1005);
    row_2.put(3, 2, 1, 990);
    row_check(one, row_1, "legs of two groups and a single order");
    row_check(two, row_2, "legs of two groups");
    stp_case(replace_of(resting.id, 0, one, 10, 9, 1000), ReasonGroupReplace,
             "replace of the group at a crossing price");

    // Cross two legs of one group on one instrument
    g = level_group(9, '{0, 1}, '{three, three}, '{1000, 1000});
    stp_group_case(g, ReasonSelfTrade, "buy and sell legs at one price");
    g = level_group(9, '{1, 0}, '{three, three}, '{1000, 1002});
    stp_group_case(g, ReasonSelfTrade, "buy leg above the sell leg");
    g = level_group(9, '{0, 1}, '{three, three}, '{999, 1000});
    stp_group_case(g, 0, "buy leg one tick below the sell leg");
    row_3.put(0, 1, 0, 999);
    row_3.put(2, 1, 1, 1000);
    g = level_group(9, '{0, 0, 1, 1}, '{five, six, five, six}, '{990, 995, 1005, 995});
    stp_group_case(g, ReasonSelfTrade, "legs 1 and 3 of four cross each other");
    g = level_group(11, '{0, 1}, '{four, four}, '{1000, 1000});
    stp_group_case(g, 0, "crossing legs of an account of no group");
    g = level_group(9, '{0, 0}, '{four, four}, '{1000, 1000});
    stp_group_case(g, 0, "two buy legs at one price take a slot each");
    row_4.put(0, 1, 0, 1000);
    row_4.put(2, 1, 0, 1000);
    stp_case(level_order(new_id(), 8, 1, 1000, four), ReasonSelfTrade,
             "sell at the level of both legs");
    row_check(three, row_3, "legs on both sides of one instrument");
    row_check(four, row_4, "one tag in the slots of two legs");

    // Leave no reference after a group or order rejected for another reason
    g = level_group(9, '{0, 0}, '{five, two}, '{1000, 1011});
    stp_group_case(g, ReasonPriceBand, "leg 1 outside the band");
    stp_case(level_order(new_id(), 8, 1, 1000, five), 0,
             "sell at 1000 finds no reference of the rejected group");
    row_5.put(6, 1, 1, 1000);
    g = level_group(9, '{0, 0}, '{five, two}, '{1001, 1000}, resting.id);
    stp_group_case(g, ReasonDuplicate, "crossing group with the ID of an open group");
    stp_case(level_order(new_id(), 9, 0, 998, five, 100001), ReasonMaxQty,
             "buy above the maximum quantity");
    row_check(five, row_5, "rejected units");
    row_check(two, row_2, "rejected units");

    // Cancel a group of three legs
    g = level_group(9, '{0, 1, 0}, '{six, six, five}, '{995, 1005, 990});
    stp_group_case(g, 0, "three legs on two instruments");
    row_6.put(0, 1, 0, 995);
    row_6.put(2, 1, 1, 1005);
    row_5.put(4, 1, 0, 990);
    row_check(six, row_6, "three legs");
    row_check(five, row_5, "three legs");
    stp_case(cancel_of(g.id, six, 9), 0, "cancel the group");
    leg_report_and_settle(RptCancelled, g.id);
    row_6.free(0);
    row_6.free(2);
    row_5.free(4);
    row_check(six, row_6, "group cancelled");
    row_check(five, row_5, "group cancelled");
    stp_case(level_order(new_id(), 8, 1, 995, six), 0, "sell at leg 0's price after the cancel");
    row_6.put(6, 1, 1, 995);
    stp_case(level_order(new_id(), 8, 1, 990, five), 0, "sell at leg 2's price after the cancel");
    row_5.put(4, 1, 1, 990);
    row_check(six, row_6, "after the cancel");
    row_check(five, row_5, "after the cancel");
    stp_finish("stp_groups");
  endtask

  // stp_lanes_large: four lanes in one cycle on one instrument, in lane order
  task automatic test_stp_lanes_large();
    /*verilator no_inline_task*/
    int single = scaled(721);
    int legs = scaled(722);
    longint start;
    mrg_tb_group g[4];
    mrg_tb_level_row row_s = new();
    mrg_tb_level_row row_l = new();

    need_large();
    stp_boot(150000);
    flat_instrument(single);
    flat_instrument(legs);
    stp_account(8, 1);
    stp_account(9, 1);
    stp_account(10, 2);

    // Cross the orders of lower lanes in the same cycle
    stp_place(level_order(new_id(), 8, 0, 1000, single), 0, 0, 0, "lane 0 buys at 1000");
    stp_place(level_order(new_id(), 9, 1, 1000, single), 1, 0, ReasonSelfTrade,
              "lane 1 sells into lane 0's buy");
    stp_place(level_order(new_id(), 9, 1, 1001, single), 2, 0, 0, "lane 2 sells one tick above it");
    stp_place(level_order(new_id(), 8, 0, 1001, single), 3, 0, ReasonSelfTrade,
              "lane 3 buys into lane 2's sell");
    run_round();
    row_s.put(6, 1, 0, 1000);
    row_s.put(4, 1, 1, 1001);
    row_check(single, row_s, "four lanes of group 1");

    // Leave no level from a rejected lane
    stp_place(level_order(new_id(), 10, 0, 1005, single, 100001), 0, 0, ReasonMaxQty,
              "lane 0 of group 2 buys above the maximum quantity");
    stp_place(level_order(new_id(), 10, 1, 1003, single), 1, 0, 0,
              "lane 1 of group 2 sells below lane 0's rejected buy");
    stp_place(level_order(new_id(), 10, 0, 1003, single), 2, 0, ReasonSelfTrade,
              "lane 2 of group 2 buys into lane 1's sell");
    stp_place(level_order(new_id(), 8, 1, 1000, single), 3, 0, ReasonSelfTrade,
              "lane 3 of group 1 sells into the buy of the first round");
    run_round();
    row_s.put(2, 2, 1, 1003);
    row_check(single, row_s, "a rejected lane");

    // Claim the last two slots from four lanes in one cycle
    stp_case(level_order(new_id(), 8, 0, 990, single), 0, "buy at 990");
    row_s.put(0, 1, 0, 990);
    stp_case(level_order(new_id(), 8, 0, 991, single), 0, "buy at 991");
    row_s.put(7, 1, 0, 991);
    stp_case(level_order(new_id(), 8, 0, 992, single), 0, "buy at 992");
    row_s.put(5, 1, 0, 992);
    stp_place(level_order(new_id(), 8, 0, 993, single), 0, 0, 0, "lane 0 claims a slot in bank 1");
    stp_place(level_order(new_id(), 10, 1, 1005, single), 1, 0, 0, "lane 1 claims the last slot");
    stp_place(level_order(new_id(), 8, 0, 994, single), 2, 0, ReasonStpLevels,
              "lane 2 finds no slot");
    stp_place(level_order(new_id(), 8, 0, 993, single), 3, 0, 0, "lane 3 joins lane 0's level");
    run_round();
    row_s.put(3, 1, 0, 993, 2);
    row_s.put(1, 2, 1, 1005);
    row_check(single, row_s, "last slots claimed in one cycle");

    // Complete groups on four lanes in one cycle, all with leg 0 on one instrument
    start = cycle + 24;
    g[0] = level_group(8, '{0, 0}, '{legs, legs}, '{990, 991});
    g[1] = level_group(9, '{0, 0}, '{legs, legs}, '{992, 991});
    g[2] = level_group(9, '{0, 0}, '{legs, legs}, '{993, 994});
    g[3] = level_group(8, '{1, 1}, '{legs, legs}, '{992, 1010});
    for (int l = 0; l < Lanes; l++) send_group(g[l], start - 4, l);
    stp_expect_group(g[0], 0, "lane 0 group claims in banks 0 and 1", start + 3);
    stp_expect_group(g[1], 0, "lane 1 group claims in bank 0 and joins in bank 1", start + 3);
    stp_expect_group(g[2], ReasonStpLevels, "lane 2 group finds bank 0 full", start + 3);
    stp_expect_group(g[3], ReasonSelfTrade, "lane 3 group sells into lane 1's leg 0", start + 3);
    row_l.put(0, 1, 0, 990);
    row_l.put(1, 1, 0, 992);
    row_l.put(2, 1, 0, 991, 2);
    row_check(legs, row_l, "groups on four lanes in one cycle");
    stp_finish("stp_lanes_large");
  endtask

  // stp_distance: two commits on one instrument at every distance, crossing, claiming and
  // joining, and on the large build groups on two lanes
  task automatic test_stp_distance();
    /*verilator no_inline_task*/
    int ins = scaled(723);
    int second = scaled(724);
    int lane = Lanes > 1 ? 1 : 0;
    int nearest = Lanes > 1 ? 0 : 4;
    mrg_tb_level_row row = new();
    mrg_tb_level_row row_2 = new();

    stp_boot(Build ? 200000 : 120000);
    flat_instrument(ins);
    flat_instrument(second);
    stp_account(8, 1);
    stp_account(9, 1);

    for (int d = nearest; d <= 12; d++) begin
      longint unsigned first = new_id();
      longint unsigned later = new_id();

      // Cross the order d cycles ahead
      stp_place(level_order(first, 8, 0, 1000, ins), 0, 0, 0, "buy at 1000");
      stp_place(level_order(later, 9, 1, 1000, ins), lane, d, ReasonSelfTrade, $sformatf(
                "sell at 1000 %0d cycles later", d));
      run_round();
      fill_and_settle('{first});

      // Claim the next slot
      first = new_id();
      later = new_id();
      stp_place(level_order(first, 8, 0, 1000, ins), 0, 0, 0, "buy at 1000");
      stp_place(level_order(later, 9, 0, 998, ins), lane, d, 0, $sformatf(
                "buy at 998 %0d cycles later", d));
      run_round();
      row.put(6, 1, 0, 1000);
      row.put(4, 1, 0, 998);
      row_check(ins, row, $sformatf("claims %0d cycles apart", d));
      fill_and_settle('{first, later});
      row.free(6);
      row.free(4);

      // Join the level claimed d cycles ahead
      first = new_id();
      later = new_id();
      stp_place(level_order(first, 8, 0, 1000, ins), 0, 0, 0, "buy at 1000");
      stp_place(level_order(later, 9, 0, 1000, ins), lane, d, 0, $sformatf(
                "buy at 1000 %0d cycles later", d));
      run_round();
      row.put(6, 1, 0, 1000, 2);
      row_check(ins, row, $sformatf("join %0d cycles apart", d));
      fill_and_settle('{first, later});
      row.free(6);
    end

    // Groups on two lanes: leg 0 claims behind the other group's leg 0, leg 1 joins
    if (Lanes > 1) begin
      for (int d = 0; d <= 12; d++) begin
        longint arrival = cycle + 24;
        mrg_tb_group early = level_group(8, '{0, 0}, '{ins, second}, '{990, 990});
        mrg_tb_group late = level_group(9, '{0, 0}, '{ins, second}, '{991, 990});
        send_group(early, arrival - 7, 0);
        send_group(late, arrival + d - 7, 1);
        stp_expect_group(early, 0, "group on lane 0", arrival);
        stp_expect_group(late, 0, $sformatf("group on lane 1, %0d cycles later", d), arrival + d);
        row.put(0, 1, 0, 990);
        row.put(1, 1, 0, 991);
        row_2.put(2, 1, 0, 990, 2);
        row_check(ins, row, $sformatf("legs 0 of groups %0d cycles apart", d));
        row_check(second, row_2, $sformatf("legs 1 of groups %0d cycles apart", d));
        foreach (early.legs[j]) begin
          leg_report(RptFull, early.id, j, 1000, 10);
          leg_report(RptFull, late.id, j, 1000, 10);
        end
        wait_inputs_idle();
        wait_cycles(20);
        row.free(0);
        row.free(1);
        row_2.free(2);
      end
      row_check(ins, row, "after the groups");
      row_check(second, row_2, "after the groups");
    end
    stp_finish("stp_distance");
  endtask

  // Resting order of a race case, and the report that removes its only crossing level
  task automatic race_setup(int kind, int ins, int other, longint unsigned id, output msg_t report,
                            output int unsigned probe_price, output mrg_tb_group g);
    probe_price = 1000;
    g = null;
    case (kind)
      0: begin
        stp_case(level_order(id, 8, 0, 1000, ins), 0, "buy at 1000");
        stp_case(cancel_of(id, ins, 8), 0, "cancel it");
        report = report_of(RptCancelled, id);
      end
      1: begin
        stp_case(level_order(id, 8, 0, 1000, ins), 0, "buy at 1000");
        report = report_of(RptFull, id, 1000, 10);
      end
      2: begin
        stp_case(level_order(id, 8, 0, 1000, ins), 0, "buy at 1000");
        stp_case(replace_of(id, 0, ins, 10, 8, 990), 0, "replace it down to 990");
        report = report_of(RptReplaced, id);
        probe_price = 995;
      end
      3: begin
        stp_case(level_order(id, 8, 0, 990, ins), 0, "buy at 990");
        stp_case(replace_of(id, 0, ins, 10, 8, 1000), 0, "replace it up to 1000");
        report = report_of(RptRejected, id, 0, 0, 3);
        probe_price = 995;
      end
      4: begin
        stp_case(level_order(id, 8, 0, 1000, ins), 0, "buy at 1000");
        report = report_of(RptRejected, id, 0, 0, 1);
      end
      default: begin
        g = level_group(8, '{0, 0}, '{ins, other}, '{1000, 990});
        stp_group_case(g, 0, "group buying at 1000 and at 990 on another instrument");
        report = report_of(RptFull, g.id, 1000, 10);
        report[23:16] = 8'd0;
      end
    endcase
  endtask

  // stp_race: a report that frees the only crossing level, with the order at I = R + 15 and
  // I = R + 16, on every lane
  task automatic test_stp_race();
    /*verilator no_inline_task*/
    string kinds[6] = '{
        "cancelled report", "full fill", "replaced report", "replace reject",
        "reject of the new order", "full fill of leg 0"
    };
    int ins = scaled(725);
    int other = scaled(726);
    longint start;
    mrg_tb_level_row empty = new();

    stp_boot(Build ? 200000 : 120000);
    flat_instrument(ins);
    flat_instrument(other);
    stp_account(8, 1);
    stp_account(9, 1);

    // An idle gate issues in A + 2 and merges in A + 2, so A = R + offset - 2 gives I = R + offset
    for (int kind = 0; kind < 6; kind++) begin
      for (int offset = 15; offset <= 16; offset++) begin
        int lane = (kind + offset) % Lanes;
        int report_lane = kind % ReportLanes;
        longint unsigned id = new_id();
        longint unsigned probe = new_id();
        int unsigned price;
        msg_t report;
        mrg_tb_group g;
        longint unsigned filled[$];
        filled.delete();
        race_setup(kind, ins, other, id, report, price, g);
        start = cycle + 10;
        send_report(report, start, report_lane);
        stp_place(level_order(probe, 9, 1, price, ins), lane, 0,
                  offset == 15 ? ReasonSelfTrade : 0, $sformatf(
                  "sell at %0d with I = R + %0d of the %s on report lane %0d", price, offset,
                  kinds[kind], report_lane));
        run_round(start + 3 + 2 + offset - 2);
        wait_cycles(20);

        // Close what is left open
        if (offset == 16) filled.push_back(probe);
        if (kind == 2 || kind == 3) filled.push_back(id);
        fill_and_settle(filled);
        if (g != null) leg_report_and_settle(RptFull, g.id, 1, 10);
        row_check(ins, empty, $sformatf("after the %s at R + %0d", kinds[kind], offset));
      end
    end

    // Four lanes in one cycle around R + 16 of a cancelled report
    if (Lanes == 4) begin
      longint unsigned id = new_id();
      mrg_tb_level_row row = new();
      stp_case(level_order(id, 8, 0, 1000, ins), 0, "buy at 1000");
      stp_case(cancel_of(id, ins, 8), 0, "cancel it");
      start = cycle + 10;
      send_report(report_of(RptCancelled, id), start, 3);
      stp_place(level_order(new_id(), 9, 1, 1000, ins), 0, 0, ReasonSelfTrade,
                "lane 0 sells at 1000 with I = R + 15");
      stp_place(level_order(new_id(), 9, 1, 1000, ins), 1, 0, 0,
                "lane 1 sells at 1000 with I = R + 16");
      stp_place(level_order(new_id(), 8, 1, 1000, ins), 2, 0, 0, "lane 2 joins lane 1's sell");
      stp_place(level_order(new_id(), 9, 0, 1000, ins), 3, 0, ReasonSelfTrade,
                "lane 3 buys into lane 1's sell");
      run_round(start + 3 + 2 + 15 - 2);
      row.put(6, 1, 1, 1000, 2);
      row_check(ins, row, "one report and four lanes");
    end
    stp_finish("stp_race");
  endtask

  // stp_move: accounts moved to another group and out of every group with orders open, and
  // moved into a group before a replace and its replaced report
  task automatic test_stp_move();
    /*verilator no_inline_task*/
    int moved = scaled(727);
    int left = scaled(728);
    int joined = scaled(729);
    longint unsigned old_buy = new_id();
    longint unsigned out_buy = new_id();
    longint unsigned plain_buy = new_id();
    mrg_tb_level_row row_m = new();
    mrg_tb_level_row row_l = new();
    mrg_tb_level_row row_j = new();

    stp_boot(Build ? 150000 : 100000);
    flat_instrument(moved);
    flat_instrument(left);
    flat_instrument(joined);
    $display("cycle %0d: S4: accounts moved between groups with orders open", cycle);

    // Move account 14 from group 1 to group 2 with its buy open
    stp_account(14, 1);
    stp_account(15, 1);
    stp_account(16, 2);
    stp_case(level_order(old_buy, 14, 0, 1000, moved), 0, "account 14 of group 1 buys at 1000");
    row_m.put(6, 1, 0, 1000);
    stp_account(14, 2, 1);
    stp_case(level_order(new_id(), 14, 1, 1000, moved), ReasonSelfTrade,
             "account 14, moved to group 2, sells into its own buy of group 1");
    stp_case(level_order(new_id(), 15, 1, 1000, moved), ReasonSelfTrade,
             "account 15 of group 1 sells into that buy");
    stp_case(level_order(new_id(), 16, 1, 1000, moved), 0, "account 16 of group 2 sells at 1000");
    row_m.put(4, 2, 1, 1000);
    stp_case(level_order(new_id(), 14, 0, 1000, moved), ReasonSelfTrade,
             "account 14 buys into group 2's sell");
    stp_case(level_order(new_id(), 14, 0, 995, moved), 0, "account 14 buys at 995 in group 2");
    row_m.put(2, 2, 0, 995);
    row_check(moved, row_m, "account moved with an order open");
    stp_case(cancel_of(old_buy, moved, 14), 0, "cancel the buy of group 1");
    report_and_settle(report_of(RptCancelled, old_buy));
    row_m.free(6);
    stp_case(level_order(new_id(), 14, 1, 1000, moved), 0,
             "account 14 sells at 1000 once its order of group 1 has closed");
    row_m.add(4);
    stp_account(14, 2, 0);
    stp_case(level_order(new_id(), 15, 1, 990, moved), 0, "account 15 of group 1 sells at 990");
    row_m.put(6, 1, 1, 990);
    stp_case(level_order(new_id(), 14, 0, 990, moved), 0,
             "account 14, its previous group cleared, buys at group 1's sell");
    row_m.put(0, 2, 0, 990);
    row_check(moved, row_m, "previous group cleared");

    // Take account 17 out of group 3 with its buy open
    stp_account(17, 3);
    stp_account(18, 3);
    stp_case(level_order(out_buy, 17, 0, 1000, left), 0, "account 17 of group 3 buys at 1000");
    row_l.put(6, 3, 0, 1000);
    stp_account(17, 0, 3);
    stp_case(level_order(new_id(), 17, 1, 1000, left), ReasonSelfTrade,
             "account 17, out of its group, sells into its own buy");
    stp_case(level_order(new_id(), 17, 1, 1005, left), 0,
             "account 17 sells at 1005 and holds no level");
    stp_case(level_order(new_id(), 18, 1, 1000, left), ReasonSelfTrade,
             "account 18 of group 3 sells into account 17's buy");
    stp_case(level_order(new_id(), 18, 0, 1010, left), 0,
             "account 18 buys above account 17's sell, which holds no level");
    row_l.put(4, 3, 0, 1010);
    row_check(left, row_l, "account out of its group with an order open");
    report_and_settle(report_of(RptFull, out_buy, 1000, 10));
    row_l.free(6);
    stp_account(17, 0, 0);
    stp_case(level_order(new_id(), 17, 1, 990, left), 0,
             "account 17 of no group sells below group 3's buy");
    row_check(left, row_l, "account of no group");

    // Move account 19 into group 4 with a buy open, then replace it
    stp_account(19, 0);
    stp_account(20, 4);
    stp_case(level_order(plain_buy, 19, 0, 1000, joined), 0, "account 19 of no group buys at 1000");
    stp_account(19, 4);
    stp_case(level_order(new_id(), 20, 1, 1000, joined), 0,
             "account 20 of group 4 sells at the buy that account 19 made with no group");
    row_j.put(6, 4, 1, 1000);
    stp_case(replace_of(plain_buy, 0, joined, 10, 19, 998), 0,
             "account 19 replaces its buy down to 998 in group 4");
    row_j.put(4, 4, 0, 998);
    stp_case(level_order(new_id(), 20, 1, 998, joined), ReasonSelfTrade,
             "sell at the pending price");
    stp_case(level_order(new_id(), 20, 1, 999, joined), 0, "sell one tick above the pending price");
    row_j.put(2, 4, 1, 999);
    row_check(joined, row_j, "pending term of an order made with no group");
    report_and_settle(report_of(RptReplaced, plain_buy));
    row_check(joined, row_j, "replaced report removes nothing for the old term");
    stp_case(level_order(new_id(), 20, 1, 998, joined), ReasonSelfTrade,
             "sell at the new live price");
    report_and_settle(report_of(RptFull, plain_buy, 998, 10));
    row_j.free(4);
    row_check(joined, row_j, "full fill of the replaced order");
    stp_case(level_order(new_id(), 20, 1, 998, joined), 0, "sell at 998 after the fill");
    row_j.put(4, 4, 1, 998);
    row_check(joined, row_j, "after the fill");
    stp_finish("stp_move");
  endtask

  // Number of live slots over the traded instruments, in the model
  function automatic int live_levels();
    int count = 0;
    foreach (setup.traded[i])
      for (int k = 0; k < LevelSlots; k++) if (mrg_model_stp_live(setup.traded[i], k) != 0) count++;
    return count;
  endfunction

  // stp_reset: reset under traffic with levels live, a level read and an account commit in the
  // first cycles after it, and the table empty for the first orders
  task automatic test_stp_reset();
    /*verilator no_inline_task*/
    int ins = scaled(730);
    int live;
    longint release_cycle;
    mrg_tb_axil_op first_read;
    mrg_tb_axil_op first_write;
    mrg_tb_axil_op commit;
    mrg_tb_axil_op reads[2*LevelSlots];
    mrg_tb_level_row row = new();

    cycle_limit = Build ? 240000 : 150000;
    group_counters = 1;
    exchange.enabled = 0;
    boot();
    setup_standard();
    pick_base();
    stp_standard_groups();
    flat_instrument(ins);
    stp_case(level_order(new_id(), 0, 0, 1000, ins), 0, "account 0 of group 1 buys at 1000");
    stp_case(level_order(new_id(), 1, 1, 1000, ins), ReasonSelfTrade,
             "account 1 of group 1 sells into it");

    // Traffic with groups until levels are live across the traded instruments
    log_outcomes = 0;
    exchange.enabled = 1;
    foreach (strategy[l]) strategy[l].pct_group = 10;
    start_traffic(100000, 70, 100000, 50);
    wait_cycles(3000 + rnd(1000));
    for (int i = 0; i < 3; i++) level_snapshot(setup.traded[i], "under traffic before the reset");
    live = live_levels();
    $display("cycle %0d: %0d level slots live on the traded instruments", cycle, live);
    if (live == 0) fail("intent", "no level live before the reset");

    // Reset under traffic, with the TCP engine stopped
    wait_cycles(rnd(200));
    orders_left = 0;
    md_left = 0;
    exchange.enabled = 0;
    @(negedge clk);
    rst_n = 1'b0;
    $display("cycle %0d: reset with levels live", cycle);
    wait_cycles(1 + rnd(6));
    write_queue.delete();
    read_queue.delete();
    rst_n = 1'b1;
    release_cycle = cycle;

    // Present a level read in the first cycle after the reset, then commit an account with its
    // groups during the initialization
    first_read = reg_read_nb(RegStpLevel0, release_cycle + 2);
    first_write = reg_write_nb(RegStpRead, 1, release_cycle + 2);
    void'(reg_write_nb(RegAccIndex, 8));
    write64(RegAccMaxOpenBuyLo, 64'd1 << 50);
    write64(RegAccMaxOpenSellLo, 64'd1 << 50);
    write64(RegAccMaxLongLo, 64'd1 << 50);
    write64(RegAccMaxShortLo, 64'd1 << 50);
    void'(reg_write_nb(RegAccStp, acc_stp_value(2, 1)));
    commit = reg_write_nb(RegAccCommit, 1);
    void'(reg_write_nb(RegAccStp, 0));
    wait_op(first_write);
    foreach (reads[i]) reads[i] = reg_read_nb(RegStpPrice0 + 4 * i);
    foreach (reads[i]) wait_op(reads[i]);
    wait_init();
    wait_axil_idle();
    if (first_write.accept_cycle != release_cycle + 3 ||
        first_read.accept_cycle != release_cycle + 3)
      fail("axil", $sformatf(
           "rst_n rose in %0d: STP_READ accepted in %0d, STP_LEVEL_0 read in %0d, expected %0d",
           release_cycle, first_write.accept_cycle, first_read.accept_cycle, release_cycle + 3));
    if (first_read.rdata != 0)
      fail("register", $sformatf("STP_LEVEL_0 0x%08h in the first cycle after reset",
                                 first_read.rdata));
    if (first_write.response_cycle < init_done_cycle - 2)
      fail("axil", $sformatf("STP_READ answered in %0d, initialization ended in %0d",
                             first_write.response_cycle, init_done_cycle));
    if (commit.response_cycle < init_done_cycle - 2)
      fail("axil", $sformatf("ACC_COMMIT answered in %0d, initialization ended in %0d",
                             commit.response_cycle, init_done_cycle));
    foreach (reads[i])
      if (reads[i].rdata != 0 || mrg_model_stp_snapshot(i / 2, i % 2) != 0)
        fail("register", $sformatf(
             "snapshot register 0x%04h reads 0x%08h after the level read taken in reset, model %0d",
             RegStpPrice0 + 4 * i, reads[i].rdata, mrg_model_stp_snapshot(i / 2, i % 2)));
    $display("cycle %0d: STP_READ accepted in %0d, answered in %0d, initialization ended in %0d",
             cycle, first_write.accept_cycle, first_write.response_cycle, init_done_cycle);

    // Read every traded row empty
    foreach (setup.traded[i]) level_snapshot(setup.traded[i], "after the reset");
    if (live_levels() != 0) fail("intent", "model levels live after the reset");

    // Find no level of before the reset, and the groups committed during it in force
    log_outcomes = 1;
    setup_standard();
    pick_base();
    stp_standard_groups();
    flat_instrument(ins);
    stp_case(level_order(new_id(), 1, 1, 1000, ins), 0,
             "account 1 of group 1 sells at 1000, no level kept through the reset");
    row.put(6, 1, 1, 1000);
    stp_case(level_order(new_id(), 0, 0, 1000, ins), ReasonSelfTrade, "account 0 buys into it");
    stp_case(level_order(new_id(), 8, 0, 1000, ins), ReasonSelfTrade,
             "account 8, committed in the initialization in group 2 after group 1, buys into it");
    stp_case(level_order(new_id(), 8, 0, 995, ins), 0, "account 8 buys at 995 in group 2");
    row.put(4, 2, 0, 995);
    row_check(ins, row, "first orders after the reset");

    // Run traffic again from an empty table
    log_outcomes = 0;
    exchange.enabled = 1;
    start_traffic(plus_orders(800), 70, 800, 50);
    wait_traffic();
    stp_finish("stp_reset", 0);
  endtask

  // stp_read: the staged read of a full row, of freed slots and of indexes out of range, and
  // its snapshot against commits and reports at the edges of what it counts
  task automatic test_stp_read();
    /*verilator no_inline_task*/
    int full = scaled(731);
    int edge_ins = scaled(732);
    int unused = scaled(733);
    longint unsigned ids[8];
    longint unsigned joined[20];
    int unsigned prices[8] = '{990, 1010, 1001, 995, 991, 1009, 1002, 996};
    bit sells[8] = '{0, 1, 0, 1, 0, 1, 0, 1};
    int accounts[8] = '{8, 9, 10, 13, 8, 9, 10, 13};
    int groups[8] = '{1, StpGroups - 1, 2, 3, 1, StpGroups - 1, 2, 3};
    int claimed[8] = '{6, 4, 2, 0, 7, 5, 3, 1};
    int order_edge[2] = '{0, 0};
    int report_edge[2] = '{0, 0};
    mrg_tb_axil_op reads[2*LevelSlots];
    mrg_tb_level_row row = new();
    mrg_tb_level_row row_edge = new();
    mrg_tb_level_row empty = new();

    stp_boot(Build ? 200000 : 120000);
    flat_instrument(full);
    flat_instrument(edge_ins);
    flat_instrument(unused);
    stp_account(8, 1);
    stp_account(9, StpGroups - 1);
    stp_account(10, 2);
    stp_account(13, 3);

    // Read the snapshot registers before any level read
    foreach (reads[i]) reads[i] = reg_read_nb(RegStpPrice0 + 4 * i);
    foreach (reads[i]) begin
      wait_op(reads[i]);
      if (reads[i].rdata != 0)
        fail("register", $sformatf("snapshot register 0x%04h reads 0x%08h after reset",
                                   RegStpPrice0 + 4 * i, reads[i].rdata));
    end
    level_snapshot(unused, "instrument with no level");
    row_check(unused, empty, "instrument with no level");

    // Fill every slot, two of them with more than one reference
    foreach (ids[i]) begin
      ids[i] = new_id();
      stp_case(level_order(ids[i], accounts[i], sells[i], prices[i], full), 0, $sformatf(
               "level %0d: group %0d %s at %0d", i, groups[i], sells[i] ? "sells" : "buys",
               prices[i]));
      row.put(claimed[i], groups[i], sells[i], prices[i]);
    end
    for (int i = 0; i < 2; i++) begin
      stp_case(level_order(new_id(), 8, 0, 990, full), 0, "join the buy at 990");
      row.add(6);
    end
    stp_case(level_order(new_id(), 9, 1, 1009, full), 0, "join the sell at 1009");
    row.add(5);
    row_check(full, row, "every slot of a full row");

    // Keep the snapshot until the next level read
    stp_case(level_order(new_id(), 8, 0, 990, full), 0, "join the buy at 990 after the read");
    row.add(6);
    foreach (reads[i]) reads[i] = reg_read_nb(RegStpPrice0 + 4 * i);
    foreach (reads[i]) begin
      wait_op(reads[i]);
      if (reads[i].rdata != (i % 2 ? level_word_seen[i/2] : level_price_seen[i/2]))
        fail("register", $sformatf(
             "snapshot register 0x%04h reads 0x%08h with no level read since it read 0x%08h",
             RegStpPrice0 + 4 * i, reads[i].rdata,
             i % 2 ? level_word_seen[i/2] : level_price_seen[i/2]));
    end

    // Free two slots, which then read zero in every field
    stp_case(cancel_of(ids[1], full, 9), 0, "cancel the sell at 1010");
    stp_case(cancel_of(ids[6], full, 10), 0, "cancel the buy at 1002");
    send_report(report_of(RptCancelled, ids[1]));
    send_report(report_of(RptCancelled, ids[6]));
    wait_inputs_idle();
    wait_cycles(20);
    row.free(4);
    row.free(3);
    row_check(full, row, "two slots freed");

    // Load zero for an index at the build's count and past it
    level_snapshot(Instruments, "index at the build's count");
    for (int i = 0; i < 2 * LevelSlots; i++)
      if (mrg_model_stp_snapshot(i / 2, i % 2) != 0)
        fail("intent", "model level snapshot of an index at the count is not zero");
    level_snapshot(16'hFFFF, "index 0xFFFF");
    for (int i = 0; i < 2 * LevelSlots; i++)
      if (mrg_model_stp_snapshot(i / 2, i % 2) != 0)
        fail("intent", "model level snapshot of index 0xFFFF is not zero");
    row_check(full, row, "read again in range");

    // Join and fill one level around the read: a commit counts with C <= W - 4 and a report
    // with R <= W - 21
    stp_case(level_order(new_id(), 8, 0, 1000, edge_ins), 0, "buy at 1000");
    foreach (joined[i]) begin
      joined[i] = new_id();
      stp_case(level_order(joined[i], 8, 0, 1000, edge_ins), 0, $sformatf("join %0d", i));
    end
    row_edge.put(6, 1, 0, 1000, 21);
    row_check(edge_ins, row_edge, "level of 21 references");
    for (int i = 0; i < 20; i++) begin
      longint start = cycle + 60;
      int live_before = mrg_model_stp_live(edge_ins, 6);
      longint fill_arrival = start + i - 22 - 2;
      longint order_arrival;
      longint commit;
      longint merge;
      int expected;
      int seen;
      int reason;
      mrg_tb_sent sent;

      // Plan the order's commit at T + i - 6 and the fill's merge at T + i - 22
      sent = submit(level_order(new_id(), 8, 0, 1000, edge_ins), start + i - 6 - 11 - 3);
      send_report(report_of(RptFull, joined[i], 1000, 10), fill_arrival - 3);
      level_snapshot(edge_ins, $sformatf("read %0d beside a join and a fill", i), start);
      outcome_of(sent, reason, order_arrival);
      if (reason != 0) fail("intent", $sformatf("read %0d: the join was not accepted", i));
      stp_note(reason, 1);

      // An idle gate issues and merges two cycles after the arrival
      commit = order_arrival + 2 + 9;
      merge = fill_arrival + 2;
      expected = live_before + (commit <= level_w - 4 ? 1 : 0) - (merge <= level_w - 21 ? 1 : 0);
      seen = int'(mrg_model_stp_snapshot(6, 1) & 'h7FFFF);
      if (seen != expected)
        fail("intent", $sformatf(
             "read %0d (T=%0d, W=%0d, C=%0d, R=%0d): model snapshot counts %0d, the case needs %0d",
             i, level_accept, level_w, commit, merge, seen, expected));
      if (commit == level_w - 4) order_edge[0]++;
      if (commit == level_w - 3) order_edge[1]++;
      if (merge == level_w - 21) report_edge[0]++;
      if (merge == level_w - 20) report_edge[1]++;
      wait_cycles(30);
    end
    $display("cycle %0d: commits at W - 4 %0d, at W - 3 %0d, merges at W - 21 %0d, at W - 20 %0d",
             cycle, order_edge[0], order_edge[1], report_edge[0], report_edge[1]);
    if (order_edge[0] == 0 || order_edge[1] == 0 || report_edge[0] == 0 || report_edge[1] == 0)
      fail("intent", "level reads missed an edge of the snapshot");
    row_check(edge_ins, row_edge, "after the reads at the edges");
    stp_finish("stp_read");
  endtask

  // stp_random: groups on most accounts, moves between groups, level reads, groups of legs,
  // replaces racing fills, kills and output backpressure
  task automatic test_stp_random();
    /*verilator no_inline_task*/
    longint orders = plus_orders(5000);
    cycle_limit = 100 * orders + 120000;
    strict_latency = 0;
    expect_credit_lows = 1;
    log_outcomes = 0;
    group_counters = 1;
    boot();
    setup_standard();
    stp_standard_groups();
    write_leg_timeout(8 + rnd(40));
    foreach (strategy[l]) begin
      strategy[l].pct_group = 12;
      strategy[l].pct_group_break = 3;
      strategy[l].pct_field = 1;
      strategy[l].pct_malformed = 1;
      strategy[l].pct_other_instrument = 3;
      strategy[l].pct_outside = 10;
    end
    foreach (feed[m]) feed[m].pct_malformed = 1;
    exchange.per_mille_unknown = 10;
    exchange.per_mille_unexpected = 10;
    exchange.per_mille_malformed = 5;
    exchange.pct_race = 30;
    exchange.latency_min = 1 + rnd(20);
    exchange.latency_max = exchange.latency_min + rnd(300);
    start_traffic(orders, 50 + rnd(50), orders, 30 + rnd(50));
    while (orders_left > 0) begin
      wait_cycles(100 + rnd(300));
      case (rnd(8))
        0, 1: stp_random_move();
        2, 3: level_snapshot(setup.traded[rnd(setup.traded.size())], "level read under traffic");
        4:
        foreach (ord_ready[l]) begin
          ord_ready[l].ready_pct = chance(40) ? 100 : 20 + rnd(80);
          rej_ready[l].ready_pct = chance(40) ? 100 : 20 + rnd(80);
        end
        5: for (int i = 0; i < 3; i++) kill_pulse[cycle+2+rnd(30)] = 1;
        6: time_offset += rnd(20000);
        default: order_rate_pct = 40 + rnd(61);
      endcase
    end
    wait_traffic();
    settle();
    foreach (setup.traded[i]) level_snapshot(setup.traded[i], "level read after the traffic");
    $display("cycle %0d: %0d moves between groups, %0d level reads, %0d live slots at the end",
             cycle, stp_moves, level_reads, live_levels());
    stp_require_both("stp_random");
    if (mrg_model_counter(CntGrpAccepted) == 0 || stp_moves == 0)
      fail("intent", "the random traffic accepted no group or moved no account");
    stp_finish("stp_random", 0);
  endtask

  // stp_throughput_large: every lane at one order per four cycles with groups on the accounts
  task automatic test_stp_throughput_large();
    /*verilator no_inline_task*/
    longint orders = plus_orders(40000);
    longint first_cycle;
    longint arrivals_before;
    longint credit_before;
    longint pacing_before;

    need_large();
    cycle_limit = 8 * orders / Lanes + 150000;
    log_outcomes = 0;
    group_counters = 1;
    boot();
    setup_standard();
    stp_standard_groups();
    exchange.enabled = 1;
    exchange.pct_filler = 100;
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
    stp_require_both("stp_throughput_large");
    stp_finish("stp_throughput_large", 0);
  endtask

  // stp_stress: most accounts in three groups on three instruments seven ticks wide, with
  // replaces, cancels, groups of legs, fast racing reports and group moves under traffic
  int stress_instruments[$];
  int stress_live[int];
  int stress_tag[int];
  longint stress_joins;
  int stress_deepest;

  // Count references added to a slot that was already live, as the model's row shows them
  function automatic void stress_sample();
    foreach (stress_instruments[i])
      for (int k = 0; k < LevelSlots; k++) begin
        int ins = stress_instruments[i];
        int key = ins * LevelSlots + k;
        int live = mrg_model_stp_live(ins, k);
        int tag = live == 0 ? 0 : (mrg_model_stp_tag(ins, k, 0) << 25) ^
            ((mrg_model_stp_tag(ins, k, 1) != 0 ? 1 : 0) << 24) ^
            (mrg_model_stp_tag(ins, k, 2) & 'hFF_FFFF);
        int seen = stress_live.exists(key) ? stress_live[key] : 0;
        bit same = seen != 0 && stress_tag[key] == tag;
        if (same && live > seen) stress_joins += live - seen;
        else if (!same && live > 1) stress_joins += live - 1;
        if (live > stress_deepest) stress_deepest = live;
        stress_live[key] = live;
        stress_tag[key]  = tag;
      end
  endfunction

  task automatic stress_wait(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      stress_sample();
    end
  endtask

  // Take an account out of its group to group 0, or bring one in group 0 back to the group
  // it left
  task automatic stress_zero_move();
    int account = rnd(8);
    if (stp_group_of[account] == 0 && stp_previous_of[account] != 0)
      standard_account(account, stp_previous_of[account], 0);
    else if (stp_group_of[account] != 0)
      standard_account(account, 0, stp_group_of[account]);
    else
      standard_account(account, 1 + rnd(3), 0);
    stp_moves++;
    $display("cycle %0d: account %0d now in group %0d, previous group %0d", cycle, account,
             stp_group_of[account], stp_previous_of[account]);
  endtask

  task automatic test_stp_stress();
    /*verilator no_inline_task*/
    longint orders = plus_orders(20000);
    int groups[8] = '{1, 1, 2, 2, 1, 3, 2, 3};
    int narrow = 5;

    cycle_limit = 100 * orders + 150000;
    strict_latency = 0;
    expect_credit_lows = 1;
    log_outcomes = 0;
    group_counters = 1;
    boot();
    setup_standard();

    // Bands of 997 to 1003 on three instruments of their own
    config_class(narrow, 10, 'h400, 3, 3);
    for (int i = 0; i < 3; i++) begin
      stress_instruments.push_back(scaled(740 + i));
      flat_instrument(stress_instruments[i], narrow);
    end
    setup.traded = stress_instruments;
    setup.session_list = '{0, 1, 2};
    pick_base();
    foreach (groups[a]) standard_account(a, groups[a], 0);
    $display("cycle %0d: groups of accounts 0 to 7: %p, instruments %p", cycle, groups,
             stress_instruments);
    write_leg_timeout(8 + rnd(40));

    // Crowd the levels
    foreach (strategy[l]) begin
      strategy[l].own_limit = 24;
      strategy[l].pct_cancel = 20;
      strategy[l].pct_replace = 30;
      strategy[l].pct_newest = 30;
      strategy[l].pct_group = 12;
      strategy[l].pct_group_break = 2;
      strategy[l].pct_outside = 2;
      strategy[l].pct_big_qty = 1;
    end
    exchange.enabled = 1;
    exchange.pct_reject_new = 8;
    exchange.pct_fill = 75;
    exchange.pct_second_fill = 50;
    exchange.pct_reject_cancel = 15;
    exchange.pct_reject_replace = 20;
    exchange.pct_race = 40;
    exchange.pct_short_full = 20;
    exchange.per_mille_unknown = 5;
    exchange.per_mille_unexpected = 5;
    exchange.latency_min = 1 + rnd(4);
    exchange.latency_max = exchange.latency_min + 8 + rnd(40);
    $display("cycle %0d: exchange latency %0d to %0d cycles", cycle, exchange.latency_min,
             exchange.latency_max);

    start_traffic(orders, 60 + rnd(40), orders / 4, 20);
    while (orders_left > 0) begin
      stress_wait(40 + rnd(160));
      case (rnd(10))
        0, 1: stp_random_move();
        2, 3: stress_zero_move();
        4, 5: level_snapshot(stress_instruments[rnd(3)], "level read under traffic");
        6:
        foreach (ord_ready[l]) begin
          ord_ready[l].ready_pct = chance(60) ? 100 : 40 + rnd(60);
          rej_ready[l].ready_pct = chance(60) ? 100 : 40 + rnd(60);
        end
        7: begin
          exchange.latency_min = 1 + rnd(4);
          exchange.latency_max = exchange.latency_min + 8 + rnd(40);
        end
        default: order_rate_pct = 50 + rnd(51);
      endcase
    end

    // Drain, then read every row
    settle();
    stress_sample();
    foreach (stress_instruments[i])
      level_snapshot(stress_instruments[i], "level read after the traffic");
    $display("cycle %0d: %0d moves, %0d level reads, %0d references joined a live slot, %0d at most in one slot, %0d live slots at the end",
             cycle, stp_moves, level_reads, stress_joins, stress_deepest, live_levels());
    $display("cycle %0d: model outcomes SELF_TRADE %0d, STP_LEVELS %0d, orders accepted %0d, groups accepted %0d",
             cycle, expected_reason.exists(ReasonSelfTrade) ? expected_reason[ReasonSelfTrade] : 0,
             expected_reason.exists(ReasonStpLevels) ? expected_reason[ReasonStpLevels] : 0,
             mrg_model_counter(CntOrdAccepted), mrg_model_counter(CntGrpAccepted));
    stp_require_both("stp_stress");
    if (stress_joins == 0 || stress_deepest < 2)
      fail("intent", "no accepted order joined a live level");
    if (mrg_model_counter(CntGrpAccepted) == 0 || stp_moves == 0)
      fail("intent", "the traffic accepted no group or moved no account");
    stp_finish("stp_stress", 0);
  endtask

  function automatic bit known_stp_test(string name);
    string both[] = '{
        "stp_cross", "stp_replace", "stp_same_price", "stp_removal", "stp_levels", "stp_groups",
        "stp_distance", "stp_race", "stp_move", "stp_reset", "stp_read", "stp_random",
        "stp_stress"
    };
    string large_only[] = '{"stp_lanes_large", "stp_throughput_large"};
    string base = base_name(name);
    foreach (large_only[i]) if (large_only[i] == name) return Build == 1;
    if (base != name && !Build) return 0;
    foreach (both[i]) if (both[i] == base) return 1;
    return 0;
  endfunction

  initial begin : run_stp
    wait (test_started);
    if (known_stp_test(test_name)) begin
      case (base_test)
        "stp_cross": test_stp_cross();
        "stp_replace": test_stp_replace();
        "stp_same_price": test_stp_same_price();
        "stp_removal": test_stp_removal();
        "stp_levels": test_stp_levels();
        "stp_groups": test_stp_groups();
        "stp_distance": test_stp_distance();
        "stp_race": test_stp_race();
        "stp_move": test_stp_move();
        "stp_reset": test_stp_reset();
        "stp_read": test_stp_read();
        "stp_random": test_stp_random();
        "stp_stress": test_stp_stress();
        default:
        case (test_name)
          "stp_lanes_large": test_stp_lanes_large();
          "stp_throughput_large": test_stp_throughput_large();
          default: ;
        endcase
      endcase
      test_done = 1;
    end
  end
