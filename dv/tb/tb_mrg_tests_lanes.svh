// Lane tests of the large build, included in tb_mrg

  localparam int BusyWindow = 8;
  localparam int BandDelay = 34;

  task automatic need_large();
    if (!Build) $fatal(1, "TEST %s FAILED (needs the large build)", test_name);
  endtask

  // Messages of one round, placed by lane and by the cycle of their last beat
  msg_t round_message[$];
  int round_lane[$];
  int round_offset[$];
  int round_beats[$];
  int round_reason[$];
  string round_what[$];

  function automatic void place(msg_t m, int lane, int offset, int reason, string what,
                                int nbeats = 4);
    round_message.push_back(m);
    round_lane.push_back(lane);
    round_offset.push_back(offset);
    round_beats.push_back(nbeats);
    round_reason.push_back(reason);
    round_what.push_back(what);
  endfunction

  function automatic longint arrival_of(mrg_tb_sent sent);
    for (int i = sent.log_from; i < outcome_log.size(); i++)
      if (outcome_log[i].lane == sent.lane && same_message(outcome_log[i].beats, sent.received))
        return outcome_log[i].arrival;
    return -1;
  endfunction

  // Check an outcome and that its last beat arrived in the intended cycle
  task automatic expect_at(mrg_tb_sent sent, int reason, longint arrival, string what);
    longint seen;
    expect_outcome(sent, reason, what);
    seen = arrival_of(sent);
    if (seen != arrival)
      fail("intent", $sformatf("%s: arrived in %0d, placed for %0d", what, seen, arrival));
  endtask

  // Submit the placed messages with their last beats in arrival + offset, then check each
  task automatic run_round(longint arrival = 0);
    mrg_tb_sent sent[$];
    int low = 0;
    int high = 0;
    if (arrival == 0) arrival = cycle + 12;
    foreach (round_offset[i]) begin
      if (round_offset[i] < low) low = round_offset[i];
      if (round_offset[i] > high) high = round_offset[i];
      sent.push_back(null);
    end
    if (arrival + low - 4 <= cycle)
      fail("intent", $sformatf("round for A = %0d placed in %0d, too late", arrival, cycle));

    // Queue each lane's frames in time order
    for (int offset = low; offset <= high; offset++)
      foreach (round_offset[i])
        if (round_offset[i] == offset)
          sent[i] = submit(round_message[i], arrival + offset - (round_beats[i] - 1),
                           round_lane[i], round_beats[i]);

    foreach (sent[i])
      expect_at(sent[i], round_reason[i], arrival + round_offset[i], $sformatf(
                "%s (lane %0d, A%s%0d)", round_what[i], round_lane[i],
                round_offset[i] < 0 ? "-" : "+", round_offset[i] < 0 ? -round_offset[i] :
                    round_offset[i]));
    round_message.delete();
    round_lane.delete();
    round_offset.delete();
    round_beats.delete();
    round_reason.delete();
    round_what.delete();
  endtask

  // same_id_large: one client order ID on several lanes, lane order picks the duplicate
  task automatic test_same_id_large();
    /*verilator no_inline_task*/
    int pairs[6][2] = '{'{0, 1}, '{0, 2}, '{0, 3}, '{1, 2}, '{1, 3}, '{2, 3}};
    int triples[4][3] = '{'{0, 1, 2}, '{0, 1, 3}, '{0, 2, 3}, '{1, 2, 3}};
    longint unsigned x;
    longint unsigned ids[4];
    longint unsigned shared[$];
    longint start;
    int t0;

    need_large();
    cycle_limit = 60000;
    exchange.enabled = 0;
    boot();
    setup_standard();
    pick_base();
    t0 = base_instrument;

    // Two lanes in one cycle, the higher lane placed first
    foreach (pairs[i]) begin
      x = new_id();
      place(plain_new(x, 1, 1, 20), pairs[i][1], 0, ReasonDuplicate, "pair, higher lane");
      place(plain_new(x), pairs[i][0], 0, 0, "pair, lower lane");
      run_round();
    end

    // Three and four lanes in one cycle
    foreach (triples[i]) begin
      x = new_id();
      for (int k = 2; k >= 0; k--)
        place(plain_new(x, k, k % 2, 10 + k), triples[i][k], 0, k == 0 ? 0 : ReasonDuplicate,
              $sformatf("triple, copy %0d", k));
      run_round();
    end
    x = new_id();
    for (int l = Lanes - 1; l >= 0; l--)
      place(plain_new(x, l, 0, 10 + l), l, 0, l == 0 ? 0 : ReasonDuplicate, "four lanes");
    run_round();

    // A rejected or malformed copy on the lowest lane leaves the ID to the next lane
    x = new_id();
    place(plain_new(x, 0, 0, 10, band_high[t0] + 1), 0, 0, ReasonPriceBand,
          "four lanes, lane 0 outside the band");
    for (int l = 1; l < Lanes; l++)
      place(plain_new(x, 0, 0, 10), l, 0, l == 1 ? 0 : ReasonDuplicate,
            "four lanes after a rejected copy");
    run_round();
    x = new_id();
    place(plain_new(x), 0, 0, ReasonMalformed, "three beats on lane 0", 3);
    place(plain_new(x), 1, 0, 0, "lane 1 after a malformed copy");
    place(plain_new(x), 2, 0, ReasonDuplicate, "lane 2 after a malformed copy");
    run_round();
    x = new_id();
    place(plain_new(x, 0, 0, 10, 0, -1, Sessions), 0, 0, ReasonField, "bad session on lane 0");
    place(plain_new(x), 3, 0, 0, "lane 3 after a FIELD copy");
    run_round();

    // Consecutive cycles across lanes, the earlier cycle wins whatever its lane
    x = new_id();
    for (int k = 0; k < Lanes; k++)
      place(plain_new(x, 0, 0, 10 + k), Lanes - 1 - k, k, k == 0 ? 0 : ReasonDuplicate,
            $sformatf("descending lanes, cycle %0d", k));
    run_round();
    x = new_id();
    place(plain_new(x), 3, 0, 0, "lane 3 one cycle ahead");
    place(plain_new(x), 0, 1, ReasonDuplicate, "lane 0 one cycle later");
    run_round();
    x = new_id();
    place(plain_new(x), 1, 1, ReasonDuplicate, "lane 1 one cycle later");
    place(plain_new(x), 2, 0, 0, "lane 2 one cycle ahead");
    place(plain_new(x), 0, 2, ReasonDuplicate, "lane 0 two cycles later");
    place(plain_new(x), 3, 3, ReasonDuplicate, "lane 3 three cycles later");
    run_round();

    // A cancel does not close the ID
    x = new_id();
    order_case(plain_new(x), 0, "X opens");
    place(order_of(TypeCancel, 0, 0, t0, 0, 0, x), 0, 0, 0, "cancel X on lane 0");
    place(plain_new(x), 1, 0, ReasonDuplicate, "new X on lane 1 beside its cancel");
    run_round();

    // Cancelled reports on four report lanes free four IDs, R = A + 2 + lane
    for (int delta = -1; delta <= 1; delta++) begin
      for (int k = 0; k < 4; k++) begin
        ids[k] = new_id();
        order_case(plain_new(ids[k]), 0, $sformatf("ID %0d opens", k));
      end
      start = cycle + 10;
      for (int p = 0; p < ReportLanes; p++) send_report(report_of(RptCancelled, ids[p]), start, p);
      for (int l = 0; l < Lanes; l++)
        place(plain_new(ids[l]), l, 0, delta < 0 ? ReasonDuplicate : 0, $sformatf(
              "reopen the ID of report lane %0d, order I - R = %0d", l, delta));
      run_round(start + 3 + delta);
    end

    // Crossed lanes: an order meets the report of a higher report lane before it
    for (int k = 0; k < 4; k++) begin
      ids[k] = new_id();
      order_case(plain_new(ids[k]), 0, $sformatf("crossed ID %0d opens", k));
    end
    start = cycle + 10;
    for (int p = 0; p < ReportLanes; p++) send_report(report_of(RptCancelled, ids[p]), start, p);
    for (int l = 0; l < Lanes; l++)
      place(plain_new(ids[Lanes-1-l]), l, 0, l < 2 ? ReasonDuplicate : 0, $sformatf(
            "reopen the ID of report lane %0d", Lanes - 1 - l));
    run_round(start + 3);

    // Sixteen IDs that share every candidate set, four lanes a cycle, fill their slots
    colliding_ids(new_id(), 18, shared);
    for (int r = 0; r < 4; r++)
      for (int l = 0; l < Lanes; l++)
        place(plain_new(shared[4*r+l], 0, 0, 1), l, 4 * r, 0, $sformatf(
              "colliding ID %0d", 4 * r + l));
    run_round();
    for (int r = 0; r < 4; r++)
      for (int l = 0; l < Lanes; l++)
        place(plain_new(shared[4*r+l], 1, 1, 2), Lanes - 1 - l, 4 * r, ReasonDuplicate, $sformatf(
              "colliding ID %0d again", 4 * r + l));
    run_round();

    // The full sets against a cancel and against the report that frees a slot
    place(plain_new(shared[16], 0, 0, 1), 0, 0, ReasonTableFull, "seventeenth colliding ID");
    place(order_of(TypeCancel, 0, 0, t0, 0, 0, shared[5]), 1, 0, 0, "cancel colliding ID 5");
    place(plain_new(shared[17], 0, 0, 1), 2, 0, ReasonTableFull, "a cancel frees no slot");
    place(plain_new(shared[9], 0, 0, 1), 3, 0, ReasonDuplicate, "DUPLICATE before TABLE_FULL");
    run_round();
    start = cycle + 10;
    send_report(report_of(RptCancelled, shared[5]), start, 2);
    place(plain_new(shared[16], 0, 0, 1), 0, 0, 0, "seventeenth ID as the report frees a slot");
    place(plain_new(shared[17], 0, 0, 1), 1, 0, ReasonTableFull, "eighteenth ID, full again");
    place(plain_new(shared[5], 0, 0, 1), 2, 0, ReasonTableFull, "closed ID 5, full again");
    place(plain_new(shared[16], 0, 0, 1), 3, 0, ReasonDuplicate, "seventeenth ID again");
    run_round(start + 3);

    // Same-ID traffic on every lane
    foreach (strategy[l]) strategy[l].pct_duplicate = 20;
    exchange.enabled = 1;
    start_traffic(plus_orders(2000), 100, 400, 30);
    wait_traffic();
  endtask

  // target_race_large: cancel and replace racing their target's new order across lanes
  task automatic test_target_race_large();
    /*verilator no_inline_task*/
    longint unsigned x;
    int t0;
    int unsigned p0;

    need_large();
    cycle_limit = 60000;
    exchange.enabled = 0;
    boot();
    setup_standard();
    pick_base();
    t0 = base_instrument;
    p0 = base_price;

    for (int d = -1; d <= BusyWindow + 2; d++) begin
      // Opened at C0, the replace commits at C0 + d, or C0 + 1 in the new order's cycle
      bit busy = d <= BusyWindow;

      // Cancel on lane 1 ahead of the replace on lane 2
      x = new_id();
      place(plain_new(x, 0, 0, 100), 0, 0, 0, "target on lane 0");
      place(order_of(TypeCancel, 0, 0, t0, 0, 0, x), 1, d, d < 0 ? ReasonUnknown : 0,
            "cancel on lane 1");
      place(order_of(TypeReplace, 0, 0, t0, p0, 50, x), 2, d, d < 0 ? ReasonUnknown :
                ReasonPending, "replace on lane 2 behind the cancel");
      run_round();

      // Replace on lane 2 alone
      x = new_id();
      place(plain_new(x, 0, 0, 100), 0, 0, 0, "target on lane 0");
      place(order_of(TypeReplace, 0, 0, t0, p0, 50, x), 2, d, d < 0 ? ReasonUnknown :
                busy ? ReasonBusy : 0, "replace on lane 2 alone");
      run_round();

      // Replace on lane 1 ahead of the cancel on lane 2
      x = new_id();
      place(plain_new(x, 0, 0, 100), 0, 0, 0, "target on lane 0");
      place(order_of(TypeReplace, 0, 0, t0, p0, 50, x), 1, d, d < 0 ? ReasonUnknown :
                busy ? ReasonBusy : 0, "replace on lane 1");
      place(order_of(TypeCancel, 0, 0, t0, 0, 0, x), 2, d, d < 0 ? ReasonUnknown : 0,
            "cancel on lane 2 behind the replace");
      run_round();
    end

    // The target on a higher lane than its cancel or replace in one cycle
    x = new_id();
    place(plain_new(x, 0, 0, 100), 3, 0, 0, "target on lane 3");
    place(order_of(TypeCancel, 0, 0, t0, 0, 0, x), 1, 0, ReasonUnknown, "cancel on lane 1");
    place(order_of(TypeReplace, 0, 0, t0, p0, 50, x), 2, 0, ReasonUnknown, "replace on lane 2");
    run_round();
    x = new_id();
    place(plain_new(x, 0, 0, 100), 2, 0, 0, "target on lane 2");
    place(order_of(TypeCancel, 0, 0, t0, 0, 0, x), 1, 0, ReasonUnknown, "cancel on lane 1");
    place(order_of(TypeReplace, 0, 0, t0, p0, 50, x), 3, 0, ReasonBusy, "replace on lane 3");
    run_round();
    x = new_id();
    place(plain_new(x, 0, 0, 100), 1, 0, 0, "target on lane 1");
    place(order_of(TypeCancel, 0, 0, t0, 0, 0, x), 0, 0, ReasonUnknown, "cancel on lane 0");
    place(order_of(TypeCancel, 0, 0, t0, 0, 0, x), 0, 4, 0, "cancel on lane 0 four cycles later");
    place(order_of(TypeReplace, 0, 0, t0, p0, 50, x), 2, 1, ReasonBusy, "replace on lane 2");
    place(order_of(TypeCancel, 0, 0, t0, 0, 0, x), 3, 5, ReasonPending, "second cancel on lane 3");
    run_round();

    // A malformed message or a field error on lane 0 keeps its place, so the replace beside it
    // commits nine cycles after its target
    for (int kind = 0; kind < 3; kind++) begin
      x = new_id();
      place(plain_new(x, 0, 0, 100), 0, 0, 0, "target on lane 0");
      case (kind)
        0: place(plain_new(new_id()), 0, BusyWindow, ReasonMalformed, "three beats on lane 0", 3);
        1: place(plain_new(new_id()), 0, BusyWindow, ReasonMalformed, "one beat on lane 0", 1);
        default:
        place(plain_new(new_id(), Accounts), 0, BusyWindow, ReasonField, "bad account on lane 0");
      endcase
      place(order_of(TypeReplace, 0, 0, t0, p0, 50, x), 1, BusyWindow, 0,
            "replace on lane 1 beside it");
      run_round();
    end

    // Cancels and replaces right behind their targets on every lane
    foreach (strategy[l]) begin
      strategy[l].pct_newest = 60;
      strategy[l].pct_cancel = 25;
      strategy[l].pct_replace = 25;
    end
    exchange.enabled = 1;
    start_traffic(plus_orders(2000), 100, 400, 30);
    wait_traffic();
  endtask

  // throttle_lanes_large: four lanes reach one bucket in one cycle
  task automatic test_throttle_lanes_large();
    /*verilator no_inline_task*/
    longint unsigned big = 64'd1 << 50;
    longint unsigned x;
    longint arrival;
    longint tat;
    int t0;
    int unsigned p0;

    need_large();
    cycle_limit = 60000;
    exchange.enabled = 0;
    boot();
    setup_standard();
    pick_base();
    t0 = base_instrument;
    p0 = base_price;

    // Account buckets: a tolerance of B = n * T lets n + 1 orders through at one time
    for (int n = 0; n < 3; n++) begin
      int account = 100 + n;
      config_account(account, big, big, big, big, 1_000_000, n * 1_000_000);
      for (int l = Lanes - 1; l >= 0; l--)
        place(plain_new(new_id(), account, l % 2), l, 0, l <= n ? 0 : ReasonThrAccount,
              $sformatf("account bucket with B = %0d T", n));
      run_round();
    end

    // Session bucket shared by four accounts
    config_session(40, 1_000_000, 2_000_000);
    for (int l = 0; l < Lanes; l++)
      place(plain_new(new_id(), l, 0, 10, 0, -1, 40), l, 0, l < 3 ? 0 : ReasonThrSession,
            "session bucket with B = 2 T");
    run_round();

    // Both buckets full on the fourth lane: the session's code is lower
    config_session(41, 1_000_000, 2_000_000);
    config_account(103, big, big, big, big, 1_000_000, 2_000_000);
    for (int l = 0; l < Lanes; l++)
      place(plain_new(new_id(), 103, 0, 10, 0, -1, 41), l, 0, l < 3 ? 0 : ReasonThrSession,
            "session and account buckets with B = 2 T");
    run_round();

    // A session rejection takes no time from the account, then the account is full
    config_session(42, 1_000_000, 0);
    config_account(104, big, big, big, big, 1_000_000, 1_000_000);
    place(plain_new(new_id(), 104, 0, 10, 0, -1, 42), 0, 0, 0, "session 42 first");
    place(plain_new(new_id(), 104, 0, 10, 0, -1, 42), 1, 0, ReasonThrSession, "session 42 full");
    place(plain_new(new_id(), 104), 2, 0, 0, "account 104 second");
    place(plain_new(new_id(), 104), 3, 0, ReasonThrAccount, "account 104 full");
    run_round();

    // A rejected order and a cancel take no time
    config_account(105, big, big, big, big, 1_000_000, 2_000_000);
    place(plain_new(new_id(), 105), 0, 0, 0, "account 105 first");
    place(plain_new(new_id(), 105, 0, 10, band_high[t0] + 1), 1, 0, ReasonPriceBand,
          "account 105 outside the band");
    place(plain_new(new_id(), 105), 2, 0, 0, "account 105 second");
    place(plain_new(new_id(), 105), 3, 0, 0, "account 105 third");
    run_round();
    config_account(106, big, big, big, big, 1_000_000, 2_000_000);
    x = new_id();
    order_case(plain_new(x), 0, "target of account 106's cancel");
    place(plain_new(new_id(), 106), 0, 0, 0, "account 106 first");
    place(order_of(TypeCancel, 0, 106, t0, 0, 0, x), 1, 0, 0, "cancel on account 106");
    place(plain_new(new_id(), 106), 2, 0, 0, "account 106 second");
    place(plain_new(new_id(), 106), 3, 0, 0, "account 106 third");
    run_round();

    // A replace takes time like a new order
    config_account(107, big, big, big, big, 1_000_000, 3_000_000);
    x = new_id();
    order_case(plain_new(x, 107), 0, "account 107 opens its target");
    wait_cycles(20);
    place(order_of(TypeReplace, 0, 107, t0, p0, 5, x), 0, 0, 0, "account 107 replace");
    place(plain_new(new_id(), 107), 1, 0, 0, "account 107 after the replace");
    place(plain_new(new_id(), 107), 2, 0, 0, "account 107 fourth");
    place(plain_new(new_id(), 107), 3, 0, ReasonThrAccount, "account 107 fifth");
    run_round();

    // Consecutive cycles, lane 3 first: the bucket refills with time_ns between arrivals
    for (int interval = 3; interval <= 5; interval++) begin
      int account = 108 + interval;
      int burst = interval == 5 ? 2 : 0;
      config_account(account, big, big, big, big, interval, burst);
      arrival = cycle + 12;
      tat = 0;
      for (int k = 0; k < Lanes; k++) begin
        longint t = time_at(arrival + k);
        int reason = 0;
        if (t + burst < tat) reason = ReasonThrAccount;
        else tat = (tat > t ? tat : t) + interval;
        place(plain_new(new_id(), account), Lanes - 1 - k, k, reason, $sformatf(
              "T = %0d B = %0d, time %0d", interval, burst, t));
      end
      run_round(arrival);
    end

    // Throttled accounts and sessions under full-rate traffic
    for (int n = 0; n < 3; n++) setup.account_list.push_back(100 + n);
    setup.session_list.push_back(40);
    setup.session_list.push_back(41);
    config_account(100, big, big, big, big, 2_000, 6_000);
    config_account(101, big, big, big, big, 1_000, 1_000);
    config_account(102, big, big, big, big, 500, 0);
    config_session(40, 300, 900);
    config_session(41, 200, 1_000);
    exchange.enabled = 1;
    start_traffic(plus_orders(4000), 100, 400, 30);
    while (orders_left > 0) begin
      wait_cycles(200 + rnd(200));
      time_offset += rnd(4000);
    end
    wait_traffic();
  endtask

  // Band writes of one instrument, from the model, in merge order
  int watch_instrument = -1;
  longint watch_seen;
  longint watch_at[$];
  bit watch_valid[$];
  int unsigned watch_low[$];
  int unsigned watch_high[$];

  always @(negedge clk) begin : band_watch
    if (watch_instrument >= 0 && band_cycle[watch_instrument] != watch_seen) begin
      watch_seen = band_cycle[watch_instrument];
      watch_at.push_back(band_cycle[watch_instrument]);
      watch_valid.push_back(band_valid[watch_instrument]);
      watch_low.push_back(band_low[watch_instrument]);
      watch_high.push_back(band_high[watch_instrument]);
    end
  end

  function automatic void watch(int instrument);
    watch_instrument = instrument;
    watch_seen = band_cycle[instrument];
    watch_at.delete();
    watch_valid.delete();
    watch_low.delete();
    watch_high.delete();
    watch_at.push_back(band_cycle[instrument]);
    watch_valid.push_back(band_valid[instrument]);
    watch_low.push_back(band_low[instrument]);
    watch_high.push_back(band_high[instrument]);
  endfunction

  function automatic int visible_band(longint arrival);
    int pick = -1;
    foreach (watch_at[i]) if (watch_at[i] <= arrival) pick = i;
    return pick;
  endfunction

  function automatic int band_reason(int pick, int unsigned price);
    if (pick < 0 || !watch_valid[pick] || price < watch_low[pick] || price > watch_high[pick])
      return ReasonPriceBand;
    return 0;
  endfunction

  // Merge cycle of the later of two updates, lane order first within a cycle
  function automatic longint later_merge(longint a_first, longint a_second);
    longint first = a_first + 2;
    longint second = a_second + 2;
    if (second < first + 1) second = first + 1;
    return second;
  endfunction

  // md_lanes_large: both market-data lanes on one instrument, orders around the visibility bound
  int unsigned md_price;

  function automatic msg_t md_update(int instrument, bit quote);
    int unsigned centre;
    md_price = uint_t'(longint'(md_price) + rnd_range(-40, 40));
    if (!quote) return md_msg(MdTrade, instrument, md_price, 1 + rnd(100));
    centre = uint_t'(longint'(md_price) + rnd_range(-15, 15));
    return md_msg(MdQuote, instrument, centre - 1 - rnd(20), centre + 1 + rnd(20));
  endfunction

  // Orders on every lane at one arrival, priced at band edges and scored by the visible band
  task automatic band_probes(int instrument, longint arrival, int first, int second, string what);
    int pick = visible_band(arrival);
    int unsigned prices[4];
    prices[0] = watch_low[first];
    prices[1] = watch_high[first];
    prices[2] = second == first ? watch_low[first] - 1 : watch_low[second];
    prices[3] = second == first ? watch_high[first] + 1 : watch_high[second];
    for (int l = 0; l < Lanes; l++)
      place(plain_new(new_id(), 0, l % 2, 1, prices[l], instrument), l, 0, band_reason(
            pick, prices[l]), $sformatf("%s, price %0d", what, prices[l]));
    run_round(arrival);
  endtask

  // Pairs of trades and quotes in one cycle and in the cycles after, probed at U + 33 and U + 34
  task automatic live_rounds(int live, string name);
    longint start;
    int count;
    int last;
    md_price = feed_price[live];
    watch(live);
    for (int gap = 0; gap <= 3; gap++) begin
      for (int first_lane = 0; first_lane < 2; first_lane++) begin
        for (int kind = 0; kind < 4; kind++) begin
          for (int after = 0; after < 2; after++) begin
            longint expected_last;
            start = cycle + 8;
            count = watch_at.size();
            send_md(md_update(live, kind[0]), start, first_lane);
            send_md(md_update(live, kind[1]), start + gap, 1 - first_lane);
            expected_last = gap == 0 ? start + 3 + 3 : later_merge(start + 3, start + 3 + gap);
            wait_until(start + gap + 8);
            last = watch_at.size() - 1;
            if (last != count + 1 || watch_at[last] != expected_last + BandDelay)
              fail("intent", $sformatf(
                   "%s band: %0d band writes, the last seen from %0d, expected 2 and %0d",
                   name, last + 1 - count, watch_at[last], expected_last + BandDelay));
            band_probes(live, after ? watch_at[last] : watch_at[last] - 1,
                        after ? last : last - 1, after ? last : last, $sformatf(
                        "%s band, gap %0d, lane %0d first, kinds %0d, %s", name, gap,
                        first_lane, kind, after ? "U + 34" : "U + 33"));
          end
        end
      end
    end

    // Both lanes at full rate on the instrument, then the last two bands
    for (int stagger = 0; stagger < 4; stagger++) begin
      for (int after = 0; after < 2; after++) begin
        start = cycle + 8;
        count = watch_at.size();
        for (int i = 0; i < 8; i++) begin
          send_md(md_update(live, i % 3 == 2), start + 4 * i, 0);
          send_md(md_update(live, i % 4 == 1), start + 4 * i + stagger, 1);
        end
        wait_until(start + 4 * 7 + stagger + 8);
        last = watch_at.size() - 1;
        if (last != count + 15)
          fail("intent", $sformatf("%s band at full rate: %0d band writes, expected 16", name,
                                   last + 1 - count));
        band_probes(live, after ? watch_at[last] : watch_at[last] - 1, after ? last : last - 1,
                    last, $sformatf("%s band after sixteen updates, stagger %0d, %s",
                                    name, stagger, after ? "U + 34" : "U + 33"));
      end
    end
    watch_instrument = -1;
    feed_price[live] = md_price;
  endtask

  task automatic test_md_lanes_large();
    /*verilator no_inline_task*/
    int fixed = scaled(63);
    int live = scaled(62);
    int warm = scaled(64);
    int unsigned price;
    int unsigned refs[2];
    int lanes[2];
    longint at[2];
    longint start;
    longint merge[2];
    longint w;
    int kinds[3][2] = '{'{0, 0}, '{1, 0}, '{0, 1}};

    need_large();
    cycle_limit = 140000;
    exchange.enabled = 0;
    boot();
    setup_standard();

    // Class 8 holds every band at 20 ticks, class 1 follows the variance
    config_class(8, 4, 'h100, 20, 20);
    config_instrument(fixed, 1, 0, 8, 1, 100000, 64'd1 << 50);
    config_instrument(live, 1, 0, 1, 1, 100000, 64'd1 << 50);
    config_instrument(warm, 1, 0, 2, 1, 100000, 64'd1 << 50);
    w = cycle;
    repeat (2) trade_and_wait(fixed, 10000);
    for (int i = 0; i < 4; i++) begin
      trade_and_wait(live, 20000 + 13 * i);
      trade_and_wait(warm, 30000 - 9 * i);
    end

    // Let the last re-band sweep finish, so that only market data writes these bands. With the
    // market data idle but for the warm-up trades, it takes one cycle per instrument.
    $display("cycle %0d: waiting for the re-band sweep", cycle);
    wait_until(w + Instruments + 200);

    // Fixed band: one update per lane, then orders on every lane that see the old band, the
    // earlier update's band or the later one's
    price = 10000;
    for (int gap = 0; gap <= 2; gap++) begin
      for (int first_lane = 0; first_lane < 2; first_lane++) begin
        foreach (kinds[kind]) begin
          for (int seen = 0; seen < 3; seen++) begin
            int unsigned visible = price;
            int unsigned offered[4];
            longint arrival;
            longint best = -1;
            start = cycle + 8;
            lanes[0] = first_lane;
            lanes[1] = 1 - first_lane;
            at[0] = start + 3;
            at[1] = start + 3 + gap;
            refs[0] = price + 100;
            refs[1] = price + 200;
            for (int u = 0; u < 2; u++)
              send_md(kinds[kind][u] ? md_msg(MdQuote, fixed, refs[u] - 5, refs[u] + 5) :
                          md_msg(MdTrade, fixed, refs[u], 1), at[u] - 3, lanes[u]);

            // In one cycle lane 0 merges first, whichever update was sent first
            if (gap == 0 && lanes[0] == 1) begin
              merge[1] = at[1] + 2;
              merge[0] = merge[1] + 1;
            end else begin
              merge[0] = at[0] + 2;
              merge[1] = later_merge(at[0], at[1]);
            end
            if (seen == 0) arrival = (merge[0] < merge[1] ? merge[0] : merge[1]) + BandDelay - 1;
            else if (seen == 1) arrival = (merge[0] < merge[1] ? merge[0] : merge[1]) + BandDelay;
            else arrival = (merge[0] > merge[1] ? merge[0] : merge[1]) + BandDelay;
            for (int u = 0; u < 2; u++)
              if (arrival >= merge[u] + BandDelay && merge[u] > best) begin
                best = merge[u];
                visible = refs[u];
              end

            offered = '{price, refs[0], refs[1], price + 150};
            for (int l = 0; l < Lanes; l++)
              place(plain_new(new_id(), 0, l % 2, 1, offered[l], fixed), l, 0,
                    offered[l] == visible ? 0 : ReasonPriceBand, $sformatf(
                    "fixed band, lane %0d %s then lane %0d %s %0d cycles later, band of %0d seen",
                    lanes[0], kinds[kind][0] ? "quote" : "trade", lanes[1],
                    kinds[kind][1] ? "quote" : "trade", gap, visible));
            run_round(arrival);
            price = merge[0] > merge[1] ? refs[0] : refs[1];
          end
        end
      end
    end

    // A malformed update on lane 0 takes no merge cycle, lane 1's merges at A + 2
    for (int bad = 0; bad < 3; bad++) begin
      for (int seen = 0; seen < 2; seen++) begin
        int unsigned offered[4];
        start = cycle + 8;
        case (bad)
          0: send_md(md_msg(MdQuote, fixed, price + 105, price + 95), start, 0);
          1: send_md(md_msg(MdTrade, fixed, price + 100, 1), start + 1, 0, 3);
          default: send_md(md_msg(MdTrade, fixed, price + 100, 1), start, 0, 4, 2);
        endcase
        send_md(md_msg(MdTrade, fixed, price + 200, 1), start, 1);
        offered = '{price, price + 100, price + 200, price + 150};
        for (int l = 0; l < Lanes; l++)
          place(plain_new(new_id(), 0, l % 2, 1, offered[l], fixed), l, 0,
                offered[l] == (seen ? price + 200 : price) ? 0 : ReasonPriceBand, $sformatf(
                "malformed update %0d on lane 0, lane 1's trade %s", bad, seen ?
                "seen from A + 36" : "not seen at A + 35"));
        run_round(start + 3 + 2 + BandDelay - 1 + seen);
        price += 200;
      end
    end

    // Variance bands, one instrument past its warm-up and one inside it
    live_rounds(live, "weighted");
    live_rounds(warm, "warm-up");

    // Orders and market data on the two instruments at full rate
    setup.traded.push_back(live);
    setup.traded.push_back(warm);
    setup.fed.push_back(live);
    setup.fed.push_back(warm);
    setup.fed.push_back(fixed);
    exchange.enabled = 1;
    start_traffic(plus_orders(2000), 100, 4000, 100);
    wait_traffic();
  endtask

  // report_lanes_large: four report lanes on one order, and on four orders of one account
  task automatic test_report_lanes_large();
    /*verilator no_inline_task*/
    int instrument = scaled(45);
    longint unsigned x;
    longint unsigned xs[4];
    longint unsigned shared[$];
    longint start;
    longint a;
    longint counts[8];

    need_large();
    cycle_limit = 60000;
    exchange.enabled = 0;
    boot();
    setup_standard();
    flat_instrument(instrument);

    // One order, acknowledged, part filled, filled and then cancelled too late
    config_account(120, 1_000_000, 1_000_000, 1_500_000, 64'd1 << 50);
    x = new_id();
    order_case(plain_new(x, 120, 0, 1000, 1000, instrument), 0, "X fills account 120");
    for (int i = 0; i < 8; i++) counts[i] = mrg_model_counter(i);
    start = cycle + 10;
    a = start + 3;
    send_report(report_of(RptAck, x), start, 0);
    send_report(report_of(RptPartial, x, 1000, 300), start, 1);
    send_report(report_of(RptFull, x, 1000, 700), start, 2);
    send_report(report_of(RptCancelled, x), start, 3);

    // Lane 2's release at R = A + 4 is seen from I = A + 20
    place(plain_new(new_id(), 120, 0, 301, 1000, instrument), 0, 0, ReasonOpenBuy,
          "I = R + 15 of the fill: 700,000 still open");
    place(plain_new(new_id(), 120, 0, 301, 1000, instrument), 1, 0, 0,
          "I = R + 16 of the fill: open buy released");
    place(plain_new(new_id(), 120, 0, 200, 1000, instrument), 2, 0, ReasonLong,
          "position of 1,000,000 one lot past max long");
    place(plain_new(new_id(), 120, 0, 199, 1000, instrument), 3, 0, 0, "max long exactly");
    run_round(a + 4 + 15 - 2);
    if (mrg_model_counter(CntRptApplied) - counts[CntRptApplied] != 3 ||
        mrg_model_counter(CntRptUnknown) - counts[CntRptUnknown] != 1)
      fail("intent", $sformatf("one order: applied +%0d (3), unknown +%0d (1)",
                               mrg_model_counter(CntRptApplied) - counts[CntRptApplied],
                               mrg_model_counter(CntRptUnknown) - counts[CntRptUnknown]));

    // Cancelled on lane 0 closes the order before the other three lanes
    config_account(121, 1_000_000, 1_000_000, 1_500_000, 64'd1 << 50);
    x = new_id();
    order_case(plain_new(x, 121, 0, 1000, 1000, instrument), 0, "Y fills account 121");
    for (int i = 0; i < 8; i++) counts[i] = mrg_model_counter(i);
    start = cycle + 10;
    a = start + 3;
    send_report(report_of(RptCancelled, x), start, 0);
    send_report(report_of(RptPartial, x, 1000, 300), start, 1);
    send_report(report_of(RptFull, x, 1000, 700), start, 2);
    send_report(report_of(RptAck, x), start, 3);
    place(plain_new(new_id(), 121, 0, 1, 1000, instrument), 0, 0, ReasonOpenBuy,
          "I = R + 15 of the cancel");
    place(plain_new(new_id(), 121, 0, 1000, 1000, instrument), 1, 0, 0,
          "I = R + 16 of the cancel, up to the limit");
    place(plain_new(new_id(), 121, 0, 1, 1000, instrument), 2, 0, ReasonOpenBuy,
          "one lot past the limit");
    place(plain_new(new_id(), 121, 1, 1000, 1000, instrument), 3, 0, 0, "no fill moved the position");
    run_round(a + 2 + 15 - 2);
    if (mrg_model_counter(CntRptApplied) - counts[CntRptApplied] != 1 ||
        mrg_model_counter(CntRptUnknown) - counts[CntRptUnknown] != 3)
      fail("intent", $sformatf("closed first: applied +%0d (1), unknown +%0d (3)",
                               mrg_model_counter(CntRptApplied) - counts[CntRptApplied],
                               mrg_model_counter(CntRptUnknown) - counts[CntRptUnknown]));

    // Four orders of account 122, one report each in one cycle
    // Their IDs share every candidate set of the open-order table
    config_account(122, 1_000_000, 1_000_000, 1_350_800, 64'd1 << 50);
    colliding_ids(new_id(), 4, shared);
    foreach (xs[k]) begin
      xs[k] = shared[k];
      order_case(plain_new(xs[k], 122, 0, 250, 1000, instrument), 0, $sformatf(
                 "order %0d of account 122", k));
    end
    start = cycle + 10;
    a = start + 3;
    send_report(report_of(RptFull, xs[0], 1004, 250), start, 0);
    send_report(report_of(RptPartial, xs[1], 998, 100), start, 1);
    send_report(report_of(RptCancelled, xs[2]), start, 2);
    send_report(report_of(RptRejected, xs[3], 0, 0, 1), start, 3);

    // Released 850,000, position 350,800, seen whole from I = A + 21
    place(plain_new(new_id(), 122, 0, 601, 1000, instrument), 0, 0, ReasonOpenBuy,
          "I = R + 15 of the last report: 400,000 open");
    place(plain_new(new_id(), 122, 0, 850, 1000, instrument), 1, 0, 0,
          "I = R + 16 of the last report: open buy and long limits exactly");
    place(plain_new(new_id(), 122, 0, 1, 1000, instrument), 2, 0, ReasonOpenBuy,
          "one lot past the limits");
    place(plain_new(new_id(), 122, 1, 1, 1000, instrument), 3, 0, 0, "a sell of account 122");
    run_round(a + 5 + 15 - 2);

    // A pending replace: part fills on both sides of the replaced report
    config_account(123, 2_000_000, 1_000_000, 2_500_000, 64'd1 << 50);
    x = new_id();
    order_case(plain_new(x, 123, 0, 1000, 1000, instrument), 0, "Z opens");
    wait_cycles(12);
    order_case(order_of(TypeReplace, 0, 123, instrument, 1000, 1500, x), 0, "replace Z up to 1500");
    start = cycle + 10;
    a = start + 3;
    send_report(report_of(RptAck, x), start, 0);
    send_report(report_of(RptPartial, x, 1000, 200), start, 1);
    send_report(report_of(RptReplaced, x), start, 2);
    send_report(report_of(RptPartial, x, 1000, 300), start, 3);

    // Reservation 1,500,000 to 1,300,000 to 1,300,000 to 1,000,000, position 500,000
    place(plain_new(new_id(), 123, 0, 701, 1000, instrument), 0, 0, ReasonOpenBuy,
          "I = R + 15 of the last fill: 1,300,000 open");
    place(plain_new(new_id(), 123, 0, 1000, 1000, instrument), 1, 0, 0,
          "I = R + 16 of the last fill: both limits exactly");
    place(plain_new(new_id(), 123, 0, 1, 1000, instrument), 2, 0, ReasonOpenBuy,
          "one lot past the limits");
    place(order_of(TypeReplace, 0, 123, instrument, 1000, 999, x), 3, 0, 0,
          "replace Z down with the account full");
    run_round(a + 5 + 15 - 2);

    // Malformed reports on lanes 0 to 2 take no merge cycle, so lane 3's merges at A + 2
    config_account(124, 1_000_000, 1_000_000, 64'd1 << 50, 64'd1 << 50);
    x = new_id();
    order_case(plain_new(x, 124, 0, 1000, 1000, instrument), 0, "W fills account 124");
    for (int i = 0; i < 8; i++) counts[i] = mrg_model_counter(i);
    start = cycle + 10;
    a = start + 3;
    send_report(report_of(RptAck, x), start + 1, 0, 3);
    send_report(report_of(8'h26, x), start, 1);
    send_report(report_of(RptPartial, x, 0, 500), start, 2);
    send_report(report_of(RptCancelled, x), start, 3);
    place(plain_new(new_id(), 124, 0, 1, 1000, instrument), 0, 0, ReasonOpenBuy,
          "I = R + 15 of the cancel behind three malformed reports");
    place(plain_new(new_id(), 124, 0, 1000, 1000, instrument), 1, 0, 0,
          "I = R + 16 of the cancel, up to the limit");
    place(plain_new(new_id(), 124, 0, 1, 1000, instrument), 2, 0, ReasonOpenBuy,
          "one lot past the limit");
    place(plain_new(new_id(), 124, 1, 1, 1000, instrument), 3, 0, 0, "a sell of account 124");
    run_round(a + 2 + 15 - 2);
    if (mrg_model_counter(CntRptApplied) - counts[CntRptApplied] != 1 ||
        mrg_model_counter(CntRptMalformed) - counts[CntRptMalformed] != 3)
      fail("intent", $sformatf("malformed first: applied +%0d (1), malformed +%0d (3)",
                               mrg_model_counter(CntRptApplied) - counts[CntRptApplied],
                               mrg_model_counter(CntRptMalformed) - counts[CntRptMalformed]));

    // Every report lane at full rate with the exposure limits close
    config_account(6, 64'd50_000_000, 64'd50_000_000, 64'd80_000_000, 64'd80_000_000);
    exchange.enabled = 1;
    exchange.pct_filler = 50;
    exchange.latency_min = 4;
    exchange.latency_max = 60;
    start_traffic(plus_orders(3000), 100, 400, 30);
    while (orders_left > 0) @(negedge clk);
    exchange.pct_filler = 0;
    wait_traffic();
  endtask

  // commits_rate_large: table commits during traffic at four orders per four cycles
  task automatic lane_commit(int kind);
    case (kind)
      0: begin
        int index = setup.traded[rnd(setup.traded.size())];
        config_instrument(index, 1, chance(5), rnd(5), 1 + rnd(100), 2000 + rnd(3000),
                          64'd1 << 40);
      end
      1: begin
        int index = setup.account_list[rnd(setup.account_list.size())];
        longint unsigned limit = chance(30) ? 64'd1 << (30 + rnd(8)) : 64'd1 << 50;
        config_account(index, limit, limit, limit, limit, chance(20) ? 200 + rnd(800) : 0,
                       rnd(5000));
      end
      2: config_class(rnd(5), rnd(16), 'h100 + rnd('h400), 1 + rnd(10), 50 + rnd(500));
      default:
      config_session(setup.session_list[rnd(setup.session_list.size())],
                     chance(30) ? 200 + rnd(800) : 0, rnd(4000));
    endcase
  endtask

  // Stage one record of each table, then commit them back to back
  task automatic commit_burst(ref longint spacing);
    int ins = setup.traded[rnd(setup.traded.size())];
    int account = setup.account_list[rnd(setup.account_list.size())];
    int session = setup.session_list[rnd(setup.session_list.size())];
    mrg_tb_instrument rec = new();
    mrg_tb_axil_op commits[$];

    rec.index = ins;
    rec.valid = 1;
    rec.cls = rnd(5);
    rec.tick = 1 + rnd(100);
    rec.max_qty = 2000 + rnd(3000);
    rec.max_notional = 64'd1 << 40;
    setup.instrument_records[ins] = rec;
    void'(reg_write_nb(RegInsIndex, ins));
    void'(reg_write_nb(RegInsFlags, {24'd0, 4'(rec.cls), 4'd1}));
    void'(reg_write_nb(RegInsTick, rec.tick));
    void'(reg_write_nb(RegInsMaxQty, rec.max_qty));
    write64(RegInsMaxNotionalLo, rec.max_notional);
    void'(reg_write_nb(RegAccIndex, account));
    write64(RegAccMaxOpenBuyLo, 64'd1 << 50);
    write64(RegAccMaxOpenSellLo, 64'd1 << 50);
    write64(RegAccMaxLongLo, 64'd1 << 50);
    write64(RegAccMaxShortLo, 64'd1 << 50);
    void'(reg_write_nb(RegAccThrInterval, chance(30) ? 100 + rnd(400) : 0));
    void'(reg_write_nb(RegAccThrBurst, rnd(3000)));
    void'(reg_write_nb(RegClsIndex, rnd(5)));
    void'(reg_write_nb(RegClsK, 4 + rnd(7)));
    void'(reg_write_nb(RegClsFactor, 'h100 + rnd('h400)));
    void'(reg_write_nb(RegClsMinWidth, 1 + rnd(10)));
    void'(reg_write_nb(RegClsMaxWidth, 50 + rnd(500)));
    void'(reg_write_nb(RegSesIndex, session));
    void'(reg_write_nb(RegSesThrInterval, chance(30) ? 200 + rnd(800) : 0));
    void'(reg_write_nb(RegSesThrBurst, rnd(4000)));
    commits.push_back(reg_write_nb(RegInsCommit, 1));
    commits.push_back(reg_write_nb(RegAccCommit, 1));
    commits.push_back(reg_write_nb(RegClsCommit, 1));
    commits.push_back(reg_write_nb(RegSesCommit, 1));
    commits.push_back(reg_write_nb(RegAccCommit, 1));
    commits.push_back(reg_write_nb(RegInsCommit, 1));
    wait_axil_idle();
    for (int i = 1; i < commits.size(); i++)
      if (commits[i].w_cycle - commits[i-1].w_cycle > spacing)
        spacing = commits[i].w_cycle - commits[i-1].w_cycle;
  endtask

  task automatic test_commits_rate_large();
    /*verilator no_inline_task*/
    longint orders = plus_orders(60000);
    longint first_cycle;
    longint arrivals_before;
    longint spacing = 0;
    int commits;
    int bursts;

    need_large();
    cycle_limit = 8 * orders / Lanes + 120000;
    log_outcomes = 0;
    boot();
    setup_standard();
    exchange.enabled = 1;
    exchange.pct_filler = 100;
    exchange.latency_min = 20;
    exchange.latency_max = 400;
    axil_pipeline = 1;
    first_cycle = cycle;
    arrivals_before = orders_in;
    start_traffic(orders, 100, 64'd1 << 40, 100);
    while (orders_left > 0) begin
      wait_cycles(150 + rnd(250));
      if (commits % 5 == 4) begin
        commit_burst(spacing);
        bursts++;
      end else begin
        lane_commit(commits % 5);
      end
      commits++;
    end
    md_left = 0;
    exchange.pct_filler = 0;
    wait_inputs_idle();
    $display(
        "cycle %0d: %0d commits (%0d bursts of six, at most %0d cycles apart), %0d orders in %0d cycles, %0.3f orders per cycle",
        cycle, commits + 5 * bursts, bursts, spacing, orders_in - arrivals_before,
        cycle - first_cycle, real'(orders_in - arrivals_before) / real'(cycle - first_cycle));
    if (bursts == 0 || spacing > 4)
      fail("intent", $sformatf("%0d bursts, commits up to %0d cycles apart", bursts, spacing));
  endtask

  // reset_lanes_large: reset in mid-traffic, then every port in the first cycle after initialization
  task automatic reset_mid_traffic(int round);
    mrg_tb_axil_op held_write;
    mrg_tb_axil_op held_read;
    int partial = 0;
    int waiting = 0;

    // An account commit and a counter read whose responses are held at the reset
    void'(reg_write_nb(RegAccIndex, 3));
    wait_axil_idle();
    bready_pct = 0;
    rready_pct = 0;
    held_write = reg_write_nb(RegAccCommit, 1);
    held_read = reg_read_nb(RegCounterBase);
    wait_cycles(6);
    if (!s_axil_bvalid || !s_axil_rvalid)
      fail("intent", $sformatf("reset %0d: bvalid %b rvalid %b, no response held", round,
                               s_axil_bvalid, s_axil_rvalid));
    for (int l = 0; l < Lanes; l++) partial += ord_nbeats[l] != 0;
    for (int p = 0; p < ReportLanes; p++) partial += rpt_nbeats[p] != 0;
    for (int m = 0; m < MdLanes; m++) partial += md_nbeats[m] != 0;
    for (int k = 0; k < Streams; k++) waiting += expected[k].size() + (out_beat[k] != 0);

    @(negedge clk);
    rst_n = 1'b0;
    orders_left = 0;
    md_left = 0;
    exchange.enabled = 0;
    exchange.pct_filler = 0;
    $display("cycle %0d: reset %0d with %0d partial messages in and %0d outputs in flight",
             cycle, round, partial, waiting);
    wait_cycles(2 + rnd(4));
    write_queue.delete();
    read_queue.delete();
    bready_pct = 100;
    rready_pct = 100;
    rst_n = 1'b1;
  endtask

  // Give up on a response that does not come, so that the master can go on
  task automatic wait_op_or_drop(mrg_tb_axil_op op, int cycles, string what);
    int waited = 0;
    while (!op.done && waited < cycles) begin
      @(negedge clk);
      waited++;
    end
    if (op.done) return;
    fail("axil", $sformatf("%s: accepted in %0d, no response %0d cycles later", what,
                           op.accept_cycle, cycles));
    op.aborted = 1;
    op.done = 1;
    for (int i = 0; i < write_wait.size(); i++)
      if (write_wait[i] == op) begin
        write_wait.delete(i);
        b_seen = 0;
        break;
      end
    for (int i = 0; i < read_wait.size(); i++)
      if (read_wait[i] == op) begin
        read_wait.delete(i);
        r_seen = 0;
        break;
      end
  endtask

  task automatic first_cycle_accesses(int round, longint init_cycles);
    int ins = scaled(60 + round);
    int other = scaled(61 + round);
    longint first;
    mrg_tb_axil_op early_read;
    mrg_tb_axil_op early_write;
    mrg_tb_axil_op commit;
    mrg_tb_axil_op status;
    mrg_tb_sent sent[4];
    int reasons[4] = '{ReasonPriceBand, ReasonField, ReasonUnknown, ReasonInstrument};
    string names[4] = '{"new order on the committed instrument", "account out of range",
                        "cancel of an unknown ID", "instrument never committed"};
    longint counts[8];

    // Accesses presented from the release of rst_n are taken in the second cycle out of reset
    early_read = reg_read_nb(RegStatus);
    early_write = reg_write_nb(RegClsIndex, 5);
    while (in_reset) @(negedge clk);
    first = leave_cycle + init_cycles;
    $display("cycle %0d: left reset in %0d, initialization expected to end in %0d", cycle,
             leave_cycle, first);

    wait_op_or_drop(early_read, 20, $sformatf("reset %0d: STATUS read out of reset", round));
    wait_op_or_drop(early_write, 20, $sformatf("reset %0d: CLS_INDEX write out of reset", round));
    if (early_read.accept_cycle != leave_cycle + 2 || early_write.accept_cycle != leave_cycle + 2)
      fail("axil", $sformatf(
           "reset %0d: left reset in %0d, first read accepted in %0d, first write in %0d", round,
           leave_cycle, early_read.accept_cycle, early_write.accept_cycle));
    if (early_read.rdata[0] != 0)
      fail("register", $sformatf("reset %0d: STATUS 0x%08h in the first cycle out of reset",
                                 round, early_read.rdata));

    // Stage an instrument during initialization, commit it in the first cycle after
    void'(reg_write_nb(RegInsIndex, ins));
    void'(reg_write_nb(RegInsFlags, 1));
    void'(reg_write_nb(RegInsTick, 1));
    void'(reg_write_nb(RegInsMaxQty, 1000));
    write64(RegInsMaxNotionalLo, 64'd1 << 30);
    commit = reg_write_nb(RegInsCommit, 1, first);
    status = reg_read_nb(RegStatus, first);
    wait_cycles(20);
    if (init_done) fail("intent", "initialization ended before the streams were queued");

    // Every stream lane holds its first beat until tready rises
    sent[0] = submit(plain_new(new_id(), 0, 0, 10, 5000, ins), 0, 0);
    sent[1] = submit(plain_new(new_id(), Accounts + 976, 0, 10, 5000, ins), 0, 1);
    sent[2] = submit(order_of(TypeCancel, 0, 0, ins, 0, 0, new_id()), 0, 2);
    sent[3] = submit(plain_new(new_id(), 0, 0, 10, 6000, other), 0, 3);
    for (int p = 0; p < ReportLanes; p++)
      send_report(p == 3 ? report_of(8'h26, new_id()) : report_of(RptAck, new_id()), 0, p);
    send_md(md_msg(MdTrade, ins, 5000, 1), 0, 0);
    send_md(md_msg(MdQuote, other, 6000, 6010), 0, 1);

    // Inputs held with tready low to the last cycle of initialization, then taken at once
    wait_until(first - 1);
    if (ord_in_tvalid != '1 || rpt_in_tvalid != '1 || md_in_tvalid != '1)
      fail("intent", "a stream lane is not presenting its first beat before initialization ends");
    if (ord_in_tready != 0 || rpt_in_tready != 0 || md_in_tready != 0)
      fail("ready", $sformatf(
           "reset %0d: tready ord %b rpt %b md %b in %0d, expected low until %0d",
           round, ord_in_tready, rpt_in_tready, md_in_tready, cycle, first));
    wait_until(first);
    if (ord_in_tready != '1 || rpt_in_tready != '1 || md_in_tready != '1)
      fail("ready", $sformatf(
           "reset %0d: tready ord %b rpt %b md %b in %0d, the cycle initialization ended at boot",
           round, ord_in_tready, rpt_in_tready, md_in_tready, cycle));
    if (!(s_axil_awvalid && s_axil_wvalid && s_axil_arvalid))
      fail("intent", "AXI4-Lite accesses not presented in the first cycle");
    wait_op(commit);
    wait_op(status);
    if (init_done_cycle != first)
      fail("intent", $sformatf(
           "reset %0d: initialization took %0d cycles, %0d at boot, so the accesses missed its end",
           round, init_done_cycle - leave_cycle, init_cycles));
    if (commit.accept_cycle != first || status.accept_cycle != first)
      fail("axil", $sformatf(
           "reset %0d: commit accepted in %0d, read in %0d, expected %0d", round,
           commit.accept_cycle, status.accept_cycle, first));
    if (commit.response_cycle != commit.accept_cycle + 1)
      fail("axil", $sformatf(
           "reset %0d: commit accepted in %0d after initialization answered in %0d", round,
           commit.accept_cycle, commit.response_cycle));
    if (status.rdata[0] != 1)
      fail("register", $sformatf(
           "reset %0d: STATUS 0x%08h read in the first cycle after initialization", round,
           status.rdata));

    // Orders of the first cycle: the commit in W = A - 3 is seen, no band yet
    foreach (sent[l])
      expect_at(sent[l], reasons[l], first + 3, $sformatf(
                "reset %0d, first cycle, lane %0d: %s", round, l, names[l]));
    wait_cycles(10);
    for (int i = 0; i < 8; i++) counts[i] = mrg_model_counter(i);
    if (counts[CntRptUnknown] != 3 || counts[CntRptMalformed] != 1 || counts[CntMdApplied] != 2)
      fail("intent", $sformatf(
           "reset %0d: reports unknown %0d (3) malformed %0d (1), market data applied %0d (2)",
           round, counts[CntRptUnknown], counts[CntRptMalformed], counts[CntMdApplied]));

    // The first trade's band, 0 ticks wide under the reset class, from U + 34 = A + 36
    place(plain_new(new_id(), 0, 0, 10, 5000, ins), 0, 0, ReasonPriceBand,
          "one cycle before the first band");
    place(plain_new(new_id(), 0, 0, 10, 5000, ins), 1, 1, ReasonOpenBuy,
          "first band, zero account limits");
    place(plain_new(new_id(), 0, 1, 10, 5000, ins), 2, 1, ReasonOpenSell,
          "first band, zero account limits");
    place(plain_new(new_id(), 0, 0, 10, 5001, ins), 3, 1, ReasonPriceBand,
          "one tick above a zero-width band");
    run_round(first + 3 + 2 + BandDelay - 1);
  endtask

  task automatic test_reset_lanes_large();
    /*verilator no_inline_task*/
    longint init_cycles;

    need_large();
    cycle_limit = 200000;
    boot();
    init_cycles = init_done_cycle - leave_cycle;
    setup_standard();
    for (int round = 0; round < 2; round++) begin
      exchange.enabled = 1;
      exchange.pct_filler = 100;
      start_traffic(100000, 100, 100000, 100);
      wait_cycles(300 + rnd(700));
      reset_mid_traffic(round);
      first_cycle_accesses(round, init_cycles);
      setup_standard();
    end
    exchange.enabled = 1;
    start_traffic(plus_orders(2000), 100, 1000, 50);
    wait_traffic();
  endtask

  function automatic bit known_lanes_test(string name);
    string names[] = '{
        "same_id_large", "target_race_large", "throttle_lanes_large", "md_lanes_large",
        "report_lanes_large", "commits_rate_large", "reset_lanes_large"
    };
    foreach (names[i]) if (names[i] == name) return 1;
    return 0;
  endfunction

  initial begin : run_same_id_large
    wait (test_started);
    if (test_name == "same_id_large") begin
      test_same_id_large();
      test_done = 1;
    end
  end

  initial begin : run_target_race_large
    wait (test_started);
    if (test_name == "target_race_large") begin
      test_target_race_large();
      test_done = 1;
    end
  end

  initial begin : run_throttle_lanes_large
    wait (test_started);
    if (test_name == "throttle_lanes_large") begin
      test_throttle_lanes_large();
      test_done = 1;
    end
  end

  initial begin : run_md_lanes_large
    wait (test_started);
    if (test_name == "md_lanes_large") begin
      test_md_lanes_large();
      test_done = 1;
    end
  end

  initial begin : run_report_lanes_large
    wait (test_started);
    if (test_name == "report_lanes_large") begin
      test_report_lanes_large();
      test_done = 1;
    end
  end

  initial begin : run_commits_rate_large
    wait (test_started);
    if (test_name == "commits_rate_large") begin
      test_commits_rate_large();
      test_done = 1;
    end
  end

  initial begin : run_reset_lanes_large
    wait (test_started);
    if (test_name == "reset_lanes_large") begin
      test_reset_lanes_large();
      test_done = 1;
    end
  end
