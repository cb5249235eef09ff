// Limit-up and limit-down tests, included in tb_mrg

  localparam int PlanDelay = 34;
  localparam int unsigned WideBand = 16_000_000;

  // Classes of the plan tests. Those with a band as wide as the registers allow leave every
  // decision near the plan's edges to the plan.
  localparam int ClassCollar = 9;
  localparam int ClassHalf = 10;
  localparam int ClassSaturate = 11;
  localparam int ClassMinimum = 12;
  localparam int ClassTop = 13;
  localparam int ClassNarrow = 14;
  localparam int ClassGap = 15;

  int unsigned auc_fraction_of[16];
  int unsigned auc_step_of[16];
  int unsigned auc_min_of[16];
  int race_turn;

  // Class with its auction parameters, kept for the collars the tests intend
  task automatic plan_class(int index, int k, int factor, int min_width, int max_width,
                            int unsigned fraction, int unsigned step, int unsigned minimum);
    config_class(index, k, factor, min_width, max_width, fraction, step, minimum);
    auc_fraction_of[index] = fraction;
    auc_step_of[index] = step;
    auc_min_of[index] = minimum;
  endtask

  task automatic plan_classes();
    plan_class(ClassCollar, 4, 'h100, WideBand, WideBand, 'h0CCD, 'h0290, 1);
    plan_class(ClassHalf, 4, 'h100, WideBand, WideBand, 'h8000, 'h0800, 0);
    plan_class(ClassSaturate, 4, 'h100, WideBand, WideBand, 'hF000, 'h1000, 0);
    plan_class(ClassMinimum, 4, 'h100, WideBand, WideBand, 'h0010, 'h0008, 50);
    plan_class(ClassTop, 4, 'h100, WideBand, WideBand, 'h0080, 'h0080, 1);
    plan_class(ClassNarrow, 10, 'h400, 10, 1000, 'h199A, 'h0100, 0);
    plan_class(ClassGap, 4, 'h200, 2, 100, 'h8000, 0, 0);
  endtask

  // Cover points that a test must hit, counted from the end of its set-up
  longint cover_from[string];

  task automatic cover_mark(string labels[$]);
    foreach (labels[i]) cover_from[labels[i]] = cover_count(labels[i]);
  endtask

  task automatic cover_require(string what);
    foreach (cover_from[label]) cover_expect(label, cover_from[label], what);
  endtask

  task automatic luld_boot(longint limit);
    cycle_limit = limit;
    exchange.enabled = 0;
    group_counters = 1;
    boot();
    setup_standard();
    pick_base();
    plan_classes();
  endtask

  // Listing with tick 1 and a band around its price
  task automatic plan_instrument(int index, int cls, int unsigned price, bit required = 0);
    config_instrument(index, 1, 0, cls, 1, 100000, 64'd1 << 50, 0, required);
    repeat (3) trade_and_wait(index, price);
  endtask

  function automatic int written_of(int instrument);
    return status_written.exists(instrument) ? status_written[instrument] : 0;
  endfunction

  function automatic int class_of_instrument(int instrument);
    return setup.instrument_records.exists(instrument) ?
        setup.instrument_records[instrument].cls : 0;
  endfunction

  // Plan entry a status writes, by the specification
  function automatic void intended_plan(int instrument, msg_t status, output int state,
                                        output int unsigned low, output int unsigned high);
    int cls = class_of_instrument(instrument);
    state = int'(status[11:8]);
    low = 0;
    high = 0;
    if (state == PlanContinuous) begin
      low  = status[95:64];
      high = status[127:96];
    end else if (state == PlanAuction) begin
      collar_edges(status[47:16], int'(status[15:12]), auc_fraction_of[cls], auc_step_of[cls],
                   auc_min_of[cls], low, high);
    end
  endfunction

  // Reason of a new order against the latest band and a given plan entry, all else passing
  function automatic int plan_reason(int instrument, bit sell, int unsigned price, int state,
                                     int unsigned low, int unsigned high);
    if (!band_valid[instrument] || price < band_low[instrument] || price > band_high[instrument])
      return ReasonPriceBand;
    if (state == PlanHalted || (state == PlanUnknown && plan_required_of(instrument)))
      return ReasonHalted;
    if (state == PlanContinuous || state == PlanAuction) begin
      if (!sell && price > high) return ReasonLimitUp;
      if (sell && price < low) return ReasonLimitDown;
    end
    return 0;
  endfunction

  function automatic int latest_reason(int instrument, bit sell, int unsigned price);
    return plan_reason(instrument, sell, price, plan_state[instrument], plan_low[instrument],
                       plan_high[instrument]);
  endfunction

  function automatic void send_status(int state, int instrument, int extensions,
                                      int unsigned auction_price, int unsigned low,
                                      int unsigned high, longint start = 0, int lane = 0,
                                      int nbeats = 4, int bad_keep = -1);
    send_md(status_msg(state, instrument, extensions, auction_price, low, high), start, lane,
            nbeats, bad_keep);
  endfunction

  // Wait until the plan write of the next status on the instrument is in force
  task automatic wait_status_plan(int instrument, int writes_before);
    int waited = 0;
    while (written_of(instrument) <= writes_before || cycle < plan_cycle[instrument]) begin
      @(negedge clk);
      if (++waited > 4000) begin
        fail("intent", $sformatf("no plan write for instrument %0d", instrument));
        return;
      end
    end
  endtask

  // Send a status, wait for its entry and hold the model's write against the intended one
  task automatic status_case(int instrument, int state, int extensions, int unsigned auction_price,
                             int unsigned low, int unsigned high, string what, int lane = 0);
    msg_t m = status_msg(state, instrument, extensions, auction_price, low, high);
    int writes_before = written_of(instrument);
    int want_state;
    int unsigned want_low;
    int unsigned want_high;
    intended_plan(instrument, m, want_state, want_low, want_high);
    send_md(m, 0, lane % MdLanes);
    wait_status_plan(instrument, writes_before);
    if (plan_state[instrument] != want_state || plan_low[instrument] != want_low ||
        plan_high[instrument] != want_high)
      fail("intent", $sformatf(
           "%s: model writes %s [%0d, %0d] for instrument %0d, the case needs %s [%0d, %0d]",
           what, plan_state_name(plan_state[instrument]), plan_low[instrument],
           plan_high[instrument], instrument, plan_state_name(want_state), want_low, want_high));
    else
      $display("cycle %0d: %s: %s [%0d, %0d] in force from %0d", cycle, what,
               plan_state_name(want_state), want_low, want_high, plan_cycle[instrument]);
  endtask

  task automatic plan_order(int instrument, bit sell, int unsigned price, string what,
                            int account = 0);
    order_case(plain_new(new_id(), account, sell, 1, price, instrument),
               latest_reason(instrument, sell, price), $sformatf(
               "%s, %s at %0d", what, sell ? "sell" : "buy", price));
  endtask

  // Orders at each edge of the entry in force and one tick beyond, on both sides
  task automatic probe_plan(int instrument, string what);
    int state = plan_state[instrument];
    int unsigned low = plan_low[instrument];
    int unsigned high = plan_high[instrument];
    if (state != PlanContinuous && state != PlanAuction) begin
      int unsigned price = mid_price(instrument);
      plan_order(instrument, 0, price, what);
      plan_order(instrument, 1, price, what);
      return;
    end
    plan_order(instrument, 0, high, {what, ": high edge"});
    if (high != 32'hFFFF_FFFF) begin
      plan_order(instrument, 0, high + 1, {what, ": above the high edge"});
      plan_order(instrument, 1, high + 1, {what, ": sell above the high edge"});
    end
    plan_order(instrument, 1, low == 0 ? 1 : low, {what, ": low edge"});
    if (low > 1) begin
      plan_order(instrument, 1, low - 1, {what, ": below the low edge"});
      plan_order(instrument, 0, low - 1, {what, ": buy below the low edge"});
    end
    plan_order(instrument, 1, high, {what, ": sell at the high edge"});
  endtask

  // Price for a probe variant: buy at the high edge or one above, sell at the low edge or one
  // below, taken from the first entry that has edges
  function automatic void race_price(int variant, int states[2], int unsigned lows[2],
                                     int unsigned highs[2], output bit sell,
                                     output int unsigned price);
    int pick = (states[1] == PlanContinuous || states[1] == PlanAuction) ? 1 :
        ((states[0] == PlanContinuous || states[0] == PlanAuction) ? 0 : -1);
    sell = variant >= 2;
    if (pick < 0) begin
      price = 1000;
      return;
    end
    case (variant)
      0: price = highs[pick];
      1: price = clamp_price(longint'(highs[pick]) + 1);
      2: price = clamp_price(lows[pick]);
      default: price = clamp_price(longint'(lows[pick]) - 1);
    endcase
  endfunction

  // A status on market-data lane 0 and orders on every lane in the status's own cycle (probe 0)
  // or at U + probe
  task automatic race_round(int instrument, msg_t status, int probe, string what);
    longint start = cycle + 10;
    longint status_arrival = start + 3;
    longint merge = status_arrival + 2;
    longint arrival = probe == 0 ? status_arrival : merge + probe;
    bit seen_new = arrival >= merge + PlanDelay;
    int states[2];
    int unsigned lows[2];
    int unsigned highs[2];
    int writes_before = written_of(instrument);
    states[0] = plan_state[instrument];
    lows[0] = plan_low[instrument];
    highs[0] = plan_high[instrument];
    intended_plan(instrument, status, states[1], lows[1], highs[1]);
    send_md(status, start, 0);
    for (int l = 0; l < Lanes; l++) begin
      bit sell;
      int unsigned price;
      int seen = seen_new ? 1 : 0;
      race_price((l + race_turn) % 4, states, lows, highs, sell, price);
      place(plain_new(new_id(), 0, sell, 1, price, instrument), l, 0, plan_reason(
            instrument, sell, price, states[seen], lows[seen], highs[seen]), $sformatf(
            "%s, %s at %0d, %s seen", what, sell ? "sell" : "buy", price,
            plan_state_name(states[seen])));
    end
    run_round(arrival);
    wait_status_plan(instrument, writes_before);
    if (status_plan_cycle[instrument] != merge + PlanDelay)
      fail("intent", $sformatf("%s: status in %0d gives a plan entry from %0d, expected %0d", what,
                               status_arrival, status_plan_cycle[instrument], merge + PlanDelay));
    race_turn++;
  endtask

  // Two statuses in one cycle on both market-data lanes: lane 0 merges first
  task automatic race_pair(int instrument, msg_t first, msg_t second, int probe, string what);
    longint start = cycle + 10;
    longint merge = start + 3 + 2;
    longint arrival = merge + probe;
    int states[3];
    int unsigned lows[3];
    int unsigned highs[3];
    int seen = 0;
    int writes_before = written_of(instrument);
    states[0] = plan_state[instrument];
    lows[0] = plan_low[instrument];
    highs[0] = plan_high[instrument];
    intended_plan(instrument, first, states[1], lows[1], highs[1]);
    intended_plan(instrument, second, states[2], lows[2], highs[2]);
    if (arrival >= merge + PlanDelay) seen = 1;
    if (arrival >= merge + 1 + PlanDelay) seen = 2;
    send_md(first, start, 0);
    send_md(second, start, 1);
    for (int l = 0; l < Lanes; l++) begin
      bit sell = l >= 2;
      int unsigned price = l == 0 ? highs[1] : (l == 1 ? highs[2] : (l == 2 ? lows[1] : lows[2]));
      price = clamp_price(price);
      place(plain_new(new_id(), 0, sell, 1, price, instrument), l, 0, plan_reason(
            instrument, sell, price, states[seen], lows[seen], highs[seen]), $sformatf(
            "%s, %s at %0d, U + %0d", what, sell ? "sell" : "buy", price, probe));
    end
    run_round(arrival);
    wait_status_plan(instrument, writes_before + 1);
  endtask

  // luld_edges: published edges, and collars for every extension count, rounding and saturation
  task automatic test_luld_edges();
    /*verilator no_inline_task*/
    int collar = scaled(520);
    int half = scaled(521);
    int saturate = scaled(522);
    int minimum = scaled(523);
    int top = scaled(524);
    int unsigned low;
    int unsigned high;

    luld_boot(200000);
    plan_instrument(collar, ClassCollar, 1019);
    plan_instrument(half, ClassHalf, 1000);
    plan_instrument(saturate, ClassSaturate, 100000);
    plan_instrument(minimum, ClassMinimum, 1000);
    plan_instrument(top, ClassTop, 32'hFFFF_FF00);
    cover_mark('{"cp_reject_limit_up", "cp_reject_limit_down", "cp_reject_halted",
                 "cp_plan_continuous_check", "cp_plan_auction_check", "cp_plan_none_check"});

    // The specification's example
    collar_edges(1000, 2, 'h0CCD, 'h0290, 0, low, high);
    if (low != 930 || high != 1070)
      fail("intent", $sformatf("collar of the example is [%0d, %0d], not [930, 1070]", low, high));

    // Published edges as they are: 5% of 1019 computed would give [969, 1069]
    status_case(collar, PlanContinuous, 0, 0, 968, 1070, "published band of 1019 at 5%");
    probe_plan(collar, "published [968, 1070]");
    status_case(collar, PlanContinuous, 5, 77, 1000, 1000, "published band of one price");
    probe_plan(collar, "published [1000, 1000]");
    status_case(collar, PlanContinuous, 0, 0, 0, 5, "published band from 0");
    probe_plan(collar, "published [0, 5]");
    status_case(collar, PlanContinuous, 0, 0, 900, 32'hFFFF_FFFF, "published band to the top");
    plan_order(collar, 0, 32'hFFFF_FFFF, "buy at the top, outside the volatility band");
    probe_plan(collar, "published [900, 2^32 - 1]");

    // Every extension count on the 5% class
    for (int e = 0; e <= 7; e++) begin
      status_case(collar, PlanAuction, e, 1000, 0, 0, $sformatf("auction of 1000, %0d extensions", e));
      probe_plan(collar, $sformatf("collar of 1000 with %0d extensions", e));
    end

    // Exactly one half rounds up, just above a whole tick rounds down
    status_case(half, PlanAuction, 0, 1001, 0, 0, "50% of 1001 is 500.5");
    probe_plan(half, "collar [500, 1502]");
    status_case(half, PlanAuction, 1, 1008, 0, 0, "53.125% of 1008 is 535.5");
    probe_plan(half, "collar [472, 1544]");
    status_case(half, PlanAuction, 0, 999, 0, 0, "50% of 999 is 499.5");
    probe_plan(half, "collar [499, 1499]");
    status_case(half, PlanAuction, 0, 1000, 0, 0, "50% of 1000 is exactly 500");
    probe_plan(half, "collar [500, 1500]");
    status_case(half, PlanAuction, 7, 1000, 0, 0, "71.875% of 1000");
    probe_plan(half, "collar of 7 extensions");

    // a + e * s saturates at 2^16 - 1, not at 2^16 and not wrapped
    for (int e = 0; e <= 7; e++) begin
      status_case(saturate, PlanAuction, e, 100000, 0, 0, $sformatf(
                  "auction of 100000, fraction 0xF000 + %0d * 0x1000", e));
      probe_plan(saturate, $sformatf("saturated collar, %0d extensions", e));
    end

    // The minimum width, and a price below the width
    status_case(minimum, PlanAuction, 0, 1000, 0, 0, "collar under the minimum of 50");
    probe_plan(minimum, "collar [950, 1050]");
    status_case(minimum, PlanAuction, 3, 1000000, 0, 0, "collar above the minimum");
    probe_plan(minimum, "collar of 610 ticks");
    status_case(minimum, PlanAuction, 7, 10, 0, 0, "price 10 below the width of 50");
    probe_plan(minimum, "collar [0, 60]");
    status_case(minimum, PlanAuction, 0, 1, 0, 0, "price 1");
    probe_plan(minimum, "collar [0, 51]");

    // Near the top of the price range
    status_case(top, PlanAuction, 0, 32'hFFFF_FF00, 0, 0, "auction near 2^32 - 1");
    probe_plan(top, "collar to 2^32 - 1");
    status_case(top, PlanAuction, 1, 32'hFFFF_FF00, 0, 0, "auction near 2^32 - 1, one extension");
    probe_plan(top, "collar past the volatility band");
    status_case(top, PlanAuction, 0, 32'hFFFF_FFFF, 0, 0, "auction at 2^32 - 1");
    probe_plan(top, "collar at 2^32 - 1");
    status_case(top, PlanContinuous, 0, 0, 32'hFFFF_FFFE, 32'hFFFF_FFFF, "published top two prices");
    probe_plan(top, "published [2^32 - 2, 2^32 - 1]");

    // No plan band, then halted
    status_case(collar, PlanNone, 3, 5000, 10, 20, "no plan band");
    plan_order(collar, 0, 1_000_000, "no plan band, far above");
    plan_order(collar, 1, 1, "no plan band, far below");
    status_case(collar, PlanHalted, 0, 1000, 900, 1100, "halted");
    probe_plan(collar, "halted");
    cover_require("luld_edges");
  endtask

  // luld_race: orders in the cycle of a status and at U + 33 and U + 34
  task automatic test_luld_race();
    /*verilator no_inline_task*/
    int instrument = scaled(530);
    msg_t statuses[$];
    string names[3] = '{"same cycle", "U + 33", "U + 34"};
    int probes[3] = '{0, 33, 34};

    luld_boot(200000);
    plan_instrument(instrument, ClassCollar, 1000);
    status_case(instrument, PlanContinuous, 0, 0, 900, 1100, "starting band");

    statuses.push_back(status_msg(PlanHalted, instrument, 0, 0, 0, 0));
    statuses.push_back(status_msg(PlanContinuous, instrument, 0, 0, 950, 1050));
    statuses.push_back(status_msg(PlanAuction, instrument, 0, 1010, 0, 0));
    statuses.push_back(status_msg(PlanAuction, instrument, 3, 1010, 0, 0));
    statuses.push_back(status_msg(PlanNone, instrument, 0, 0, 0, 0));
    statuses.push_back(status_msg(PlanContinuous, instrument, 0, 0, 980, 1020));
    statuses.push_back(status_msg(PlanAuction, instrument, 1, 990, 0, 0));
    statuses.push_back(status_msg(PlanContinuous, instrument, 0, 0, 900, 1100));
    foreach (probes[p]) begin
      foreach (statuses[i])
        race_round(instrument, statuses[i], probes[p], $sformatf(
                   "%s after %s", names[p], plan_state_name(int'(statuses[i][11:8]))));
    end

    // Two statuses in one cycle on the two market-data lanes
    if (MdLanes > 1) begin
      for (int probe = 33; probe <= 35; probe++) begin
        race_pair(instrument, status_msg(PlanContinuous, instrument, 0, 0, 960, 1040),
                  status_msg(PlanAuction, instrument, 2, 1005, 0, 0), probe,
                  "band on lane 0, auction on lane 1");
        race_pair(instrument, status_msg(PlanHalted, instrument, 0, 0, 0, 0),
                  status_msg(PlanContinuous, instrument, 0, 0, 970, 1030), probe,
                  "halt on lane 0, band on lane 1");
      end
    end
  endtask

  // Order on the instrument, accepted, to be replaced or cancelled later
  task automatic open_order(int instrument, bit sell, int unsigned price, output longint unsigned id);
    id = new_id();
    order_case(plain_new(id, 0, sell, 1, price, instrument), 0, $sformatf(
               "open a %s at %0d to replace or cancel", sell ? "sell" : "buy", price));
  endtask

  function automatic int min_reason(int first, int second);
    if (first == 0) return second;
    if (second == 0) return first;
    return first < second ? first : second;
  endfunction

  longint unsigned replace_targets[$];

  // New orders, replaces, cancels and groups in the state in force
  task automatic state_round(int instrument, int other, string what);
    longint unsigned id;
    mrg_tb_group g;
    int unsigned low = plan_low[instrument];
    int unsigned high = plan_high[instrument];
    bit edged = plan_state[instrument] == PlanContinuous || plan_state[instrument] == PlanAuction;
    int unsigned above = edged ? high + 1 : 1500;
    int unsigned below = edged ? (low > 1 ? low - 1 : 1) : 500;
    int unsigned middle = 1000;

    probe_plan(instrument, what);

    // Replaces of orders opened under NONE
    id = replace_targets.pop_front();
    order_case(replace_of(id, 0, instrument, 2, 0, above), latest_reason(instrument, 0, above),
               $sformatf("%s: replace a buy to %0d", what, above));
    id = replace_targets.pop_front();
    order_case(replace_of(id, 0, instrument, 2, 0, middle), latest_reason(instrument, 0, middle),
               $sformatf("%s: replace a buy to %0d", what, middle));
    id = replace_targets.pop_front();
    order_case(replace_of(id, 1, instrument, 2, 0, below), latest_reason(instrument, 1, below),
               $sformatf("%s: replace a sell to %0d", what, below));

    // Cancels are never checked for the plan
    id = replace_targets.pop_front();
    order_case(cancel_of(id, instrument), 0, $sformatf("%s: cancel", what));

    // Groups: the lowest reason over the legs
    g = group_of(new_id(), 2);
    set_leg(g, 0, 0, instrument, above, 1);
    set_leg(g, 1, 0, other, 1000, 1);
    group_case(g, min_reason(latest_reason(instrument, 0, above), latest_reason(other, 0, 1000)),
               $sformatf("%s: group buying %0d and on another instrument", what, above));
    g = group_of(new_id(), 2);
    set_leg(g, 0, 1, instrument, below, 1);
    set_leg(g, 1, 0, instrument, above, 1);
    group_case(g, min_reason(latest_reason(instrument, 1, below),
                             latest_reason(instrument, 0, above)), $sformatf(
               "%s: group selling %0d and buying %0d", what, below, above));
    g = group_of(new_id(), 3);
    set_leg(g, 0, 0, other, 1000, 1);
    set_leg(g, 1, 1, instrument, middle, 1);
    set_leg(g, 2, 0, instrument, middle, 1);
    group_case(g, min_reason(latest_reason(other, 0, 1000), latest_reason(instrument, 1, middle)),
               $sformatf("%s: group inside the edges", what));
  endtask

  // luld_states: NONE, CONTINUOUS, AUCTION with extensions, HALTED and back
  task automatic test_luld_states();
    /*verilator no_inline_task*/
    int instrument = scaled(531);
    int other = scaled(532);
    int lower = scaled(534);
    longint unsigned open_id;
    mrg_tb_group g;

    luld_boot(200000);
    plan_instrument(instrument, ClassCollar, 1000);
    plan_instrument(other, ClassCollar, 1000);
    for (int i = 0; i < 32; i++) begin
      longint unsigned id;
      open_order(instrument, i % 4 == 2, 1000, id);
      replace_targets.push_back(id);
    end
    open_order(other, 0, 1000, open_id);
    cover_mark('{"cp_plan_unknown_check", "cp_plan_none_check", "cp_plan_continuous_check",
                 "cp_plan_auction_check", "cp_plan_halted_check", "cp_reject_halted",
                 "cp_reject_limit_up", "cp_reject_limit_down"});

    state_round(instrument, other, "UNKNOWN without the flag");
    status_case(instrument, PlanNone, 0, 0, 0, 0, "no plan band");
    state_round(instrument, other, "NONE");
    status_case(instrument, PlanContinuous, 0, 0, 990, 1010, "continuous");
    state_round(instrument, other, "CONTINUOUS [990, 1010]");
    for (int e = 0; e <= 2; e++) begin
      status_case(instrument, PlanAuction, e, 1000, 0, 0, $sformatf("auction, %0d extensions", e));
      state_round(instrument, other, $sformatf("AUCTION of 1000, %0d extensions", e));
    end
    status_case(instrument, PlanHalted, 0, 0, 0, 0, "halted");
    state_round(instrument, other, "HALTED");

    // A leg on the halted instrument and one outside a collar: HALTED is the lower code
    status_case(other, PlanAuction, 0, 1000, 0, 0, "other instrument in auction");
    g = group_of(new_id(), 2);
    set_leg(g, 0, 0, other, 1051, 1);
    set_leg(g, 1, 0, instrument, 1000, 1);
    group_case(g, ReasonHalted, "leg above the other's collar and a leg on the halted instrument");
    g = group_of(new_id(), 2);
    set_leg(g, 0, 1, other, 949, 1);
    set_leg(g, 1, 1, other, 1051, 1);
    group_case(g, ReasonLimitDown, "two legs on the collar, one below it");
    g = group_of(new_id(), 2);
    set_leg(g, 0, 0, other, 1051, 1);
    set_leg(g, 1, 1, other, 949, 1);
    group_case(g, ReasonLimitUp, "leg above and leg below the collar");
    g = group_of(new_id(), 2);
    set_leg(g, 0, 0, instrument, 1000, 1);
    set_leg(g, 1, 0, other, 17_000_000, 1);
    group_case(g, ReasonPriceBand, "leg on the halted instrument and a leg outside the band");

    status_case(instrument, PlanContinuous, 0, 0, 995, 1005, "continuous again");
    state_round(instrument, other, "CONTINUOUS [995, 1005] after the halt");

    // Lower codes win over the plan reasons
    config_instrument(lower, 0, 0, ClassCollar, 1, 100000, 64'd1 << 50, 0, 1);
    wait_cycles(4);
    order_case(plain_new(new_id(), 0, 0, 1, 1000, lower), ReasonInstrument,
               "not valid and UNKNOWN with PLAN_REQUIRED");
    plan_instrument(lower, ClassCollar, 1000, 1);
    status_case(lower, PlanHalted, 0, 0, 0, 0, "halted");
    config_instrument(lower, 1, 1, ClassCollar, 1, 100000, 64'd1 << 50, 0, 1);
    wait_cycles(4);
    order_case(plain_new(new_id(), 0, 0, 1, 1000, lower), ReasonRestricted, "restricted and halted");
    config_instrument(lower, 1, 0, ClassCollar, 1, 100, 64'd1 << 50, 0, 1);
    wait_cycles(4);
    order_case(plain_new(new_id(), 0, 0, 101, 1000, lower), ReasonMaxQty,
               "above the maximum quantity and halted");
    order_case(plain_new(open_id, 0, 0, 1, 1000, lower), ReasonDuplicate,
               "open ID on a halted instrument");
    status_case(lower, PlanContinuous, 0, 0, 990, 1010, "band on the instrument with 100 at most");
    order_case(plain_new(new_id(), 0, 0, 101, 1011, lower), ReasonMaxQty,
               "above the maximum quantity and the high edge");
    order_case(plain_new(new_id(), 0, 1, 1, 989, lower), ReasonLimitDown, "below the low edge");
    set_kill_reg(1);
    wait_cycles(4);
    order_case(plain_new(new_id(), 0, 0, 1, 1011, lower), ReasonKill, "killed, above the high edge");
    set_kill_reg(0);
    wait_cycles(4);
    order_case(plain_new(new_id(), 0, 0, 1, 1011, lower), ReasonLimitUp, "above the high edge");
    cover_require("luld_states");
  endtask

  // luld_band: the volatility band applies in an auction
  task automatic test_luld_band();
    /*verilator no_inline_task*/
    int instrument = scaled(533);
    mrg_tb_group g;

    luld_boot(100000);
    plan_instrument(instrument, ClassNarrow, 1000);
    if (!band_valid[instrument] || band_low[instrument] != 990 || band_high[instrument] != 1010)
      fail("intent", $sformatf("band [%0d, %0d], the case needs [990, 1010]",
                               band_low[instrument], band_high[instrument]));

    status_case(instrument, PlanAuction, 0, 1000, 0, 0, "auction of 1000 at 10%");
    order_case(plain_new(new_id(), 0, 0, 1, 1050, instrument), ReasonPriceBand,
               "buy at 1050 inside the collar and outside the band");
    order_case(plain_new(new_id(), 0, 1, 1, 950, instrument), ReasonPriceBand,
               "sell at 950 inside the collar and outside the band");
    order_case(plain_new(new_id(), 0, 0, 1, 1150, instrument), ReasonPriceBand,
               "buy at 1150 outside both");
    order_case(plain_new(new_id(), 0, 1, 1, 850, instrument), ReasonPriceBand,
               "sell at 850 outside both");
    order_case(plain_new(new_id(), 0, 0, 1, 1010, instrument), 0, "buy at the band's high edge");
    order_case(plain_new(new_id(), 0, 1, 1, 990, instrument), 0, "sell at the band's low edge");
    g = group_of(new_id(), 2);
    set_leg(g, 0, 0, instrument, 1000, 1);
    set_leg(g, 1, 0, instrument, 1050, 1);
    group_case(g, ReasonPriceBand, "group with a leg inside the collar and outside the band");

    status_case(instrument, PlanContinuous, 0, 0, 995, 1005, "published band inside the band");
    order_case(plain_new(new_id(), 0, 0, 1, 1007, instrument), ReasonLimitUp,
               "buy at 1007 inside the band, above the plan");
    order_case(plain_new(new_id(), 0, 1, 1, 993, instrument), ReasonLimitDown,
               "sell at 993 inside the band, below the plan");
    order_case(plain_new(new_id(), 0, 0, 1, 1011, instrument), ReasonPriceBand,
               "buy at 1011 outside both");

    status_case(instrument, PlanHalted, 0, 0, 0, 0, "halted");
    order_case(plain_new(new_id(), 0, 0, 1, 1011, instrument), ReasonPriceBand,
               "halted, outside the band");
    order_case(plain_new(new_id(), 0, 0, 1, 1000, instrument), ReasonHalted,
               "halted, inside the band");
  endtask

  // Orders at one arrival on every lane, before or from the first status's entry
  task automatic first_status_round(int instrument, msg_t status, int probe, string what);
    longint start = cycle + 10;
    longint merge = start + 3 + 2;
    longint arrival = merge + probe;
    int state;
    int unsigned low;
    int unsigned high;
    int writes_before = written_of(instrument);
    intended_plan(instrument, status, state, low, high);
    send_md(status, start, 0);
    for (int l = 0; l < Lanes; l++) begin
      bit sell = l % 2;
      int unsigned price = sell ? low : high;
      if (probe < PlanDelay)
        place(plain_new(new_id(), 0, sell, 1, price, instrument), l, 0, plan_reason(
              instrument, sell, price, plan_state[instrument], plan_low[instrument],
              plan_high[instrument]), $sformatf("%s, U + %0d", what, probe));
      else
        place(plain_new(new_id(), 0, sell, 1, price, instrument), l, 0, plan_reason(
              instrument, sell, price, state, low, high), $sformatf("%s, U + %0d", what, probe));
    end
    run_round(arrival);
    wait_status_plan(instrument, writes_before);
  endtask

  task automatic reset_with_plan(int round, ref mrg_tb_axil_op first_write,
                                 ref mrg_tb_axil_op first_read, output longint release_cycle);
    wait_cycles(300 + rnd(800));
    orders_left = 0;
    md_left = 0;
    @(negedge clk);
    rst_n = 1'b0;
    $display("cycle %0d: reset %0d with instruments halted and in auction", cycle, round);
    wait_cycles(1 + rnd(4));
    write_queue.delete();
    read_queue.delete();
    rst_n = 1'b1;
    release_cycle = cycle;

    // Presented in the first cycle after the block leaves reset, taken in the second
    first_write = reg_write_nb(RegClsAucFraction, 'h1234 + round, release_cycle + 2);
    first_read = reg_read_nb(RegClsAucMin, release_cycle + 2);
    wait_init();
    wait_axil_idle();
    if (first_write.accept_cycle != release_cycle + 3 || first_read.accept_cycle != release_cycle + 3)
      fail("axil", $sformatf(
           "rst_n rose in %0d: first write accepted in %0d, first read in %0d, expected %0d",
           release_cycle, first_write.accept_cycle, first_read.accept_cycle, release_cycle + 3));
    if (first_read.rdata != 0)
      fail("register", $sformatf("CLS_AUC_MIN 0x%08h in the first cycle after reset",
                                 first_read.rdata));
    reg_expect(RegClsAucFraction, 'h1234 + round, "CLS_AUC_FRACTION written in the first cycle");
  endtask

  // luld_reset: reset with instruments halted and in auction, UNKNOWN with and without the flag
  task automatic test_luld_reset();
    /*verilator no_inline_task*/
    int required = scaled(540);
    int auction = scaled(541);
    int free = scaled(542);
    int never = scaled(543);
    mrg_tb_axil_op first_write;
    mrg_tb_axil_op first_read;
    longint release_cycle;

    luld_boot(300000);
    log_outcomes = 1;
    cover_mark('{"cp_plan_unknown_check", "cp_plan_unknown_required", "cp_reject_halted",
                 "cp_reset_mid_traffic"});
    for (int round = 0; round < 2; round++) begin
      plan_instrument(required, ClassCollar, 1000, 1);
      plan_instrument(auction, ClassCollar, 1000, 1);
      plan_instrument(free, ClassCollar, 1000, 0);
      plan_instrument(never, ClassCollar, 1000, 1);

      // Orders before any status: the flag fails closed, no flag acts as NONE
      order_case(plain_new(new_id(), 0, 0, 1, 1000, required), ReasonHalted,
                 "UNKNOWN with PLAN_REQUIRED");
      order_case(plain_new(new_id(), 0, 1, 1, 1000, never), ReasonHalted,
                 "UNKNOWN with PLAN_REQUIRED, sell");
      order_case(plain_new(new_id(), 0, 0, 1, 9000, free), 0, "UNKNOWN without the flag, far above");
      order_case(plain_new(new_id(), 0, 1, 1, 1, free), 0, "UNKNOWN without the flag, far below");

      // The flag follows instrument commits, the state does not
      config_instrument(free, 1, 0, ClassCollar, 1, 100000, 64'd1 << 50, 0, 1);
      wait_cycles(4);
      order_case(plain_new(new_id(), 0, 0, 1, 1000, free), ReasonHalted, "flag set while UNKNOWN");
      config_instrument(required, 1, 0, ClassCollar, 1, 100000, 64'd1 << 50, 0, 0);
      wait_cycles(4);
      order_case(plain_new(new_id(), 0, 0, 1, 9000, required), 0, "flag cleared while UNKNOWN");
      config_instrument(required, 1, 0, ClassCollar, 1, 100000, 64'd1 << 50, 0, 1);
      config_instrument(free, 1, 0, ClassCollar, 1, 100000, 64'd1 << 50, 0, 0);
      wait_cycles(4);

      // First status: HALTED before its entry, its edges from U + 34
      first_status_round(required, status_msg(PlanContinuous, required, 0, 0, 990, 1010), 33,
                         "first status, not yet in force");
      status_case(required, PlanHalted, 0, 0, 0, 0, "halt");
      first_status_round(required, status_msg(PlanContinuous, required, 0, 0, 990, 1010), 34,
                         "band after the halt");
      first_status_round(auction, status_msg(PlanAuction, auction, 1, 1000, 0, 0), 34,
                         "first status an auction");
      probe_plan(auction, "auction after the first status");
      probe_plan(required, "band after the first status");
      order_case(plain_new(new_id(), 0, 0, 1, 1000, never), ReasonHalted,
                 "no status yet on another instrument");
      status_case(required, PlanHalted, 0, 0, 0, 0, "halted before the reset");

      // Traffic on the plan instruments, with statuses on the others, then reset
      setup.traded.push_back(required);
      setup.traded.push_back(auction);
      setup.traded.push_back(free);
      foreach (feed[m]) feed[m].per_mille_status = 60;
      log_outcomes = 0;
      exchange.enabled = 1;
      start_traffic(100000, 70, 100000, 60);
      reset_with_plan(round, first_write, first_read, release_cycle);
      log_outcomes = 1;
      exchange.enabled = 0;
      foreach (feed[m]) feed[m].per_mille_status = 0;
      setup_standard();
      pick_base();
      plan_classes();
    end

    // Statuses and orders mixed after the last reset
    plan_instrument(required, ClassCollar, 1000, 1);
    plan_instrument(free, ClassCollar, 1000, 0);
    order_case(plain_new(new_id(), 0, 0, 1, 1000, required), ReasonHalted,
               "UNKNOWN with PLAN_REQUIRED after the last reset");
    status_case(required, PlanAuction, 0, 1000, 0, 0, "auction after the last reset");
    probe_plan(required, "auction after the last reset");
    setup.traded.push_back(required);
    setup.traded.push_back(free);
    setup.fed.push_back(required);
    setup.fed.push_back(free);
    foreach (feed[m]) feed[m].per_mille_status = 100;
    exchange.enabled = 1;
    start_traffic(plus_orders(600), 50, 600, 40);
    wait_traffic();
    cover_require("luld_reset");
  endtask

  // Band half-width of the latest write, which stays put while trades leave the variance alone
  function automatic int unsigned half_width(int instrument);
    return (band_high[instrument] - band_low[instrument]) / 2;
  endfunction

  task automatic gap_expect(int instrument, bit gap, string what);
    if ((mrg_model_vol_gap(instrument) != 0) != gap)
      fail("intent", $sformatf("%s: model gap flag %0d, the case needs %0d", what,
                               mrg_model_vol_gap(instrument), gap));
  endtask

  task automatic width_expect(int instrument, int unsigned width, int unsigned centre, string what);
    if (half_width(instrument) != width ||
        longint'(band_low[instrument]) + width != longint'(centre))
      fail("intent", $sformatf(
           "%s: band [%0d, %0d], the case needs half-width %0d around %0d", what,
           band_low[instrument], band_high[instrument], width, centre));
    else $display("cycle %0d: %s: band [%0d, %0d]", cycle, what, band_low[instrument],
                  band_high[instrument]);
  endtask

  // Market data on one lane or two, then the band and the orders that reveal it
  task automatic gap_trade(int instrument, int unsigned price, int lane, string what);
    longint previous = band_cycle[instrument];
    send_md(md_msg(MdTrade, instrument, price, 100), 0, lane % MdLanes);
    wait_band(instrument, previous);
    wait_until(band_cycle[instrument]);
    probe_band_plan(instrument, what);
  endtask

  // Orders at the edges of the latest band and one tick beyond, scored with the plan in force
  task automatic probe_band_plan(int instrument, string what);
    int unsigned low = band_low[instrument];
    int unsigned high = band_high[instrument];
    wait_until(band_cycle[instrument]);
    plan_order(instrument, 0, low == 0 ? 1 : low, {what, ": band low"});
    plan_order(instrument, 1, high, {what, ": band high"});
    if (low > 1) plan_order(instrument, 0, low - 1, {what, ": below the band"});
    if (high != 32'hFFFF_FFFF) plan_order(instrument, 1, high + 1, {what, ": above the band"});
  endtask

  // luld_gap: late prints, statuses beside trades and the reopening print leave the variance
  task automatic test_luld_gap();
    /*verilator no_inline_task*/
    int instrument = scaled(550);
    int unsigned width;
    int unsigned price = 20000;
    longint start;
    longint previous;

    luld_boot(200000);
    config_instrument(instrument, 1, 0, ClassGap, 1, 100000, 64'd1 << 50);
    for (int i = 0; i < 24; i++) begin
      price = uint_t'(longint'(price) + rnd_range(-4, 4));
      trade_and_wait(instrument, price, i % MdLanes);
    end
    width = half_width(instrument);
    $display("cycle %0d: band [%0d, %0d] after the warm-up", cycle, band_low[instrument],
             band_high[instrument]);
    probe_band_plan(instrument, "before the auction");
    cover_mark('{"cp_gap_trade", "cp_gap_clear"});
    if (MdLanes > 1) cover_mark('{"cp_status_trade_same_cycle"});

    // Late prints during an auction, on every market-data lane
    status_case(instrument, PlanAuction, 0, price, 0, 0, "auction");
    gap_expect(instrument, 1, "auction");
    foreach (feed[m]) begin
      gap_trade(instrument, price + 200, m, $sformatf("late print on lane %0d", m));
      width_expect(instrument, width, price + 200, "late print");
      gap_trade(instrument, price - 150, m + 1, $sformatf("late print on lane %0d", (m + 1) % MdLanes));
      width_expect(instrument, width, price - 150, "second late print");
    end

    // A halt and a trade in one cycle: lane 0 merges first
    start = cycle + 8;
    previous = band_cycle[instrument];
    send_status(PlanHalted, instrument, 0, 0, 0, 0, start, 0);
    send_md(md_msg(MdTrade, instrument, price + 300, 100), MdLanes > 1 ? start : start + 4,
            MdLanes > 1 ? 1 : 0);
    wait_band(instrument, previous);
    wait_until(band_cycle[instrument]);
    gap_expect(instrument, 1, "halt beside a trade");
    width_expect(instrument, width, price + 300, "trade beside the halt");
    probe_band_plan(instrument, "trade beside the halt");

    // The reopening status and a trade in one cycle, the trade on lane 0, then the reopening print
    start = cycle + 8;
    previous = band_cycle[instrument];
    send_md(md_msg(MdTrade, instrument, price + 250, 100), start, 0);
    send_status(PlanContinuous, instrument, 0, 0, 1, 32'hFFFF_FFFF, MdLanes > 1 ? start : start + 4,
                MdLanes > 1 ? 1 : 0);
    wait_band(instrument, previous);
    wait_cycles(8);
    gap_expect(instrument, 0, "reopened");
    width_expect(instrument, width, price + 250, "late print before the reopening");
    gap_trade(instrument, price + 200, 0, "reopening print");
    width_expect(instrument, width, price + 200, "reopening print");
    gap_trade(instrument, price + 203, 1, "first trade after the reopening");
    gap_trade(instrument, price + 199, 0, "second trade after the reopening");

    // A trade and an auction in one cycle, the trade on lane 0: the trade enters the variance
    start = cycle + 8;
    send_md(md_msg(MdTrade, instrument, price + 205, 100), start, 0);
    send_status(PlanAuction, instrument, 2, price + 205, 0, 0, MdLanes > 1 ? start : start + 4,
                MdLanes > 1 ? 1 : 0);
    wait_cycles(60);
    gap_expect(instrument, 1, "auction beside a trade");
    width = half_width(instrument);
    gap_trade(instrument, price - 100, 1, "late print after the auction beside a trade");
    width_expect(instrument, width, price - 100, "late print after the auction beside a trade");

    // Quotes move the reference only, NONE clears the gap, statuses and trades back to back
    send_md(md_msg(MdQuote, instrument, price - 10, price + 10), 0, 0);
    wait_cycles(50);
    width_expect(instrument, width, price, "quote during the auction");
    status_case(instrument, PlanNone, 0, 0, 0, 0, "no plan band");
    gap_expect(instrument, 0, "NONE");
    gap_trade(instrument, price + 2, 0, "first trade after NONE");
    width_expect(instrument, width, price + 2, "first trade after NONE");
    for (int i = 0; i < 6; i++) begin
      start = cycle + 8;
      send_status(i % 2 ? PlanContinuous : PlanAuction, instrument, 0, price, price - 500,
                  price + 500, start, 0);
      send_md(md_msg(MdTrade, instrument, price + 3 * i, 100), start + 4, 0);
      send_md(md_msg(MdTrade, instrument, price - 2 * i, 100), start + (MdLanes > 1 ? 0 : 8),
              MdLanes > 1 ? 1 : 0);
      wait_cycles(60);
      probe_band_plan(instrument, $sformatf("statuses and trades back to back, round %0d", i));
    end
    cover_require("luld_gap");
  endtask

  // luld_class: a class commit re-collars instruments in auction under full-rate statuses
  task automatic test_luld_class();
    /*verilator no_inline_task*/
    int held[32];
    int churn[8];
    int probed[4] = '{0, 11, 22, 31};
    longint latest;
    mrg_tb_axil_op op;
    longint w;
    longint start;
    int unsigned fractions[2] = '{'h1000, 'h0400};
    int unsigned steps[2] = '{'h0400, 'h0100};
    int unsigned minimums[2] = '{30, 200};

    luld_boot(80000 + 3 * SweepBound);
    // Spread over the instruments, so that one of them comes late in the sweep
    foreach (held[k]) begin
      held[k] = k * (Instruments / 32) + 5;
      plan_instrument(held[k], ClassCollar, 1000 + 100 * k);
    end
    foreach (churn[k]) begin
      churn[k] = scaled(570 + k);
      plan_instrument(churn[k], ClassCollar, 2000);
    end
    foreach (held[k])
      status_case(held[k], PlanAuction, k % 8, 1000 + 100 * k, 0, 0, $sformatf("auction %0d", k));
    probe_plan(held[1], "collar before the commit");
    wait_until(cycle + SweepBound);
    cover_mark('{"cp_reband_auction"});

    for (int round = 0; round < 2; round++) begin
      // Statuses on every market-data lane, one per four cycles, from before the commit to past
      // the bound
      start = cycle + 8;
      for (int i = 0; i < (SweepBound + 400) / 4; i++)
        for (int m = 0; m < MdLanes; m++) begin
          int index = churn[(2 * i + m) % 8];
          int state = 1 + rnd(4);
          send_status(state, index, rnd(8), 1900 + rnd(200), 1900 - rnd(50), 2100 + rnd(50),
                      start + 4 * i, m);
        end
      wait_until(start + 100);
      void'(reg_write_nb(RegClsIndex, ClassCollar));
      void'(reg_write_nb(RegClsAucFraction, fractions[round]));
      void'(reg_write_nb(RegClsAucStep, steps[round]));
      void'(reg_write_nb(RegClsAucMin, minimums[round]));
      op = reg_write_nb(RegClsCommit, 1);
      wait_op(op);
      w = op.w_cycle;
      auc_fraction_of[ClassCollar] = fractions[round];
      auc_step_of[ClassCollar] = steps[round];
      auc_min_of[ClassCollar] = minimums[round];
      $display("cycle %0d: class commit in %0d, collars due by %0d", cycle, w, w + SweepBound);
      wait_until(w + SweepBound);

      // Every instrument in auction has its new collar within the bound
      latest = 0;
      foreach (held[k]) begin
        int unsigned low;
        int unsigned high;
        collar_edges(1000 + 100 * k, k % 8, fractions[round], steps[round], minimums[round], low,
                     high);
        if (plan_cycle[held[k]] <= w || plan_cycle[held[k]] > w + SweepBound ||
            plan_state[held[k]] != PlanAuction || plan_low[held[k]] != low ||
            plan_high[held[k]] != high)
          fail("intent", $sformatf(
               "round %0d: instrument %0d has %s [%0d, %0d] from %0d, the case needs AUCTION [%0d, %0d] after %0d by %0d",
               round, held[k], plan_state_name(plan_state[held[k]]), plan_low[held[k]],
               plan_high[held[k]], plan_cycle[held[k]], low, high, w, w + SweepBound));
        if (plan_cycle[held[k]] - w > latest) latest = plan_cycle[held[k]] - w;
      end
      $display("cycle %0d: round %0d: the last of %0d auctions re-collared from W + %0d, bound %0d",
               cycle, round, $size(held), latest, SweepBound);
      foreach (probed[i])
        probe_plan(held[probed[i]], $sformatf("round %0d, new collar of auction %0d", round,
                                              probed[i]));
      wait_inputs_idle();
      wait_cycles(50);
      foreach (churn[k]) probe_plan(churn[k], $sformatf("round %0d, status traffic", round));
    end

    // An instrument commit that moves an instrument in auction to another class re-collars it too
    begin
      int unsigned low;
      int unsigned high;
      config_instrument(held[2], 1, 0, ClassHalf, 1, 100000, 64'd1 << 50);
      w = cycle;
      wait_until(w + SweepBound);
      collar_edges(1200, 2, auc_fraction_of[ClassHalf], auc_step_of[ClassHalf], auc_min_of[ClassHalf],
                   low, high);
      if (plan_cycle[held[2]] <= w || plan_state[held[2]] != PlanAuction ||
          plan_low[held[2]] != low || plan_high[held[2]] != high)
        fail("intent", $sformatf(
             "instrument %0d moved to class %0d has %s [%0d, %0d] from %0d, the case needs AUCTION [%0d, %0d]",
             held[2], ClassHalf, plan_state_name(plan_state[held[2]]), plan_low[held[2]],
             plan_high[held[2]], plan_cycle[held[2]], low, high));
      probe_plan(held[2], "auction moved to another class");
    end
    cover_require("luld_class");
  endtask

  // Malformed status, with the counter moves the case needs
  task automatic malformed_status(int instrument, msg_t m, string what, int nbeats = 4,
                                  int bad_keep = -1, int lane = 0, bit applied = 0);
    longint md_bad = mrg_model_counter(CntMdMalformed);
    longint st_bad = mrg_model_counter(CntStMalformed);
    longint md_good = mrg_model_counter(CntMdApplied);
    longint st_good = mrg_model_counter(CntStApplied);
    bit status_type = m[7:0] == MdStatus;
    send_md(m, 0, lane % MdLanes, nbeats, bad_keep);
    wait_inputs_idle();
    wait_cycles(applied ? 45 : 12);
    counter_delta_expect(CntMdMalformed, md_bad, applied ? 0 : 1, what);
    counter_delta_expect(CntStMalformed, st_bad, applied || !status_type ? 0 : 1, what);
    counter_delta_expect(CntMdApplied, md_good, applied ? 1 : 0, what);
    counter_delta_expect(CntStApplied, st_good, applied ? 1 : 0, what);
    $display("cycle %0d: %s: %s", cycle, what, applied ? "applied" : "dropped");
  endtask

  // luld_malformed: every malformed status, dropped and counted, the plan left as it was
  task automatic test_luld_malformed();
    /*verilator no_inline_task*/
    int instrument = scaled(580);
    longint expected;
    msg_t m;

    luld_boot(150000);
    plan_instrument(instrument, ClassCollar, 1000);
    status_case(instrument, PlanContinuous, 0, 0, 900, 1100, "band before the malformed statuses");
    cover_mark('{"cp_status_malformed", "cp_md_status"});

    // Framing
    for (int n = 1; n <= 6; n++)
      if (n != 4)
        malformed_status(instrument, status_msg(PlanHalted, instrument, 0, 0, 0, 0),
                         $sformatf("halt in %0d beats", n), n, -1, n);
    for (int b = 0; b < 4; b++)
      malformed_status(instrument, status_msg(PlanHalted, instrument, 0, 0, 0, 0),
                       $sformatf("halt with tkeep broken on beat %0d", b), 4, b, b);

    // Instrument out of range, state out of range, count above 7
    malformed_status(instrument, status_msg(PlanHalted, Instruments, 0, 0, 0, 0),
                     "instrument at the count");
    malformed_status(instrument, status_msg(PlanHalted, 16'hFFFF, 0, 0, 0, 0),
                     "instrument 65535", 4, -1, 1);
    for (int state = 0; state < 16; state++)
      if (state < PlanNone || state > PlanHalted)
        malformed_status(instrument, status_msg(state, instrument, 0, 1000, 900, 1100),
                         $sformatf("state %0d", state), 4, -1, state);
    for (int e = 8; e < 16; e++)
      malformed_status(instrument, status_msg(PlanAuction, instrument, e, 1000, 0, 0),
                       $sformatf("auction with count %0d", e), 4, -1, e);
    malformed_status(instrument, status_msg(PlanHalted, instrument, 8, 0, 0, 0), "halt with count 8");
    malformed_status(instrument, status_msg(PlanContinuous, instrument, 15, 0, 950, 1050),
                     "band with count 15", 4, -1, 1);

    // Fields of the state
    malformed_status(instrument, status_msg(PlanAuction, instrument, 0, 0, 950, 1050),
                     "auction with P = 0");
    malformed_status(instrument, status_msg(PlanContinuous, instrument, 0, 1000, 0, 0),
                     "band with both edges zero", 4, -1, 1);
    malformed_status(instrument, status_msg(PlanContinuous, instrument, 0, 1000, 5, 0),
                     "band with a zero high edge");
    malformed_status(instrument, status_msg(PlanContinuous, instrument, 0, 1000, 1051, 1050),
                     "band with its low edge above its high", 4, -1, 1);
    malformed_status(instrument, status_msg(PlanContinuous, instrument, 0, 1000, 32'hFFFF_FFFF, 1),
                     "band with edges swapped");
    m = status_msg(PlanHalted, instrument, 0, 0, 0, 0);
    m[7:0] = 8'h33;
    malformed_status(instrument, m, "type 0x33");

    // The band in force is untouched
    probe_plan(instrument, "after the malformed statuses");
    score_counter(CntMdMalformed, "malformed statuses", expected);
    score_counter(CntStMalformed, "malformed statuses", expected);
    score_counter(CntStApplied, "malformed statuses", expected);

    // Fields that the state does not use are ignored
    malformed_status(instrument, status_msg(PlanContinuous, instrument, 7, 0, 950, 950),
                     "band of one price, P = 0", 4, -1, 0, 1);
    probe_plan(instrument, "band of one price");
    malformed_status(instrument, status_msg(PlanAuction, instrument, 7, 1000, 1100, 0),
                     "auction with edges swapped and zero", 4, -1, 1, 1);
    probe_plan(instrument, "auction with unused edges");
    malformed_status(instrument, status_msg(PlanNone, instrument, 0, 0, 20, 10),
                     "NONE with edges swapped", 4, -1, 0, 1);
    malformed_status(instrument, status_msg(PlanHalted, instrument, 0, 0, 0, 0),
                     "halt with zero fields", 4, -1, 1, 1);
    wait_cycles(40);
    probe_plan(instrument, "halted after the well-formed statuses");
    score_counter(CntMdApplied, "well-formed statuses", expected);
    score_counter(CntStApplied, "well-formed statuses", expected);
    score_counter(CntMdMalformed, "well-formed statuses", expected);

    // Malformed statuses mixed into market data at full rate
    foreach (feed[m]) begin
      feed[m].per_mille_status = 300;
      feed[m].pct_status_malformed = 40;
      feed[m].pct_malformed = 10;
    end
    exchange.enabled = 1;
    start_traffic(plus_orders(400), 40, 3000, 100);
    wait_traffic();
    cover_require("luld_malformed");
  endtask

  // Plan flags and auction parameters on the standard set-up
  task automatic plan_standard();
    config_class(0, 6, 'h300, 4, 400, 'h0CCD, 'h0290, 1);
    config_class(1, 4, 'h200, 2, 100, 'h0800, 'h0100, 5);
    config_class(2, 10, 'h400, 10, 1000, 'h199A, 'h0800, 0);
    config_class(3, 0, 'h180, 1, 50, 'h0400, 'h0040, 3);
    config_class(4, 15, 'h280, 3, 300, 'h1000, 'h4000, 20);
    foreach (setup.traded[i])
      if (i % 3 == 1) begin
        mrg_tb_instrument rec = setup.instrument_records[setup.traded[i]];
        config_instrument(rec.index, rec.valid, rec.restricted, rec.cls, rec.tick, rec.max_qty,
                          rec.max_notional, rec.security, 1);
      end
  endtask

  // luld_random: orders, groups, reports, market data and statuses at random
  task automatic test_luld_random();
    /*verilator no_inline_task*/
    longint orders = plus_orders(5000);
    cycle_limit = 60 * orders + 80000;
    strict_latency = 0;
    log_outcomes = 0;
    group_counters = 1;
    boot();
    setup_standard();
    plan_standard();
    foreach (strategy[l]) begin
      strategy[l].pct_field = 2;
      strategy[l].pct_malformed = 2;
      strategy[l].pct_other_instrument = 5;
      strategy[l].pct_outside = 10;
      strategy[l].pct_plan_edge = 25;
      strategy[l].pct_group = 8;
      strategy[l].pct_group_break = 5;
    end
    foreach (feed[m]) begin
      feed[m].pct_malformed = 2;
      feed[m].per_mille_status = 80;
      feed[m].pct_status_malformed = 10;
      feed[m].per_mille_jump = 20;
    end
    exchange.per_mille_unknown = 10;
    exchange.per_mille_unexpected = 10;
    exchange.latency_min = 1 + rnd(20);
    exchange.latency_max = exchange.latency_min + rnd(300);
    bready_pct = 80;
    rready_pct = 80;
    start_traffic(orders, 50 + rnd(50), 2 * orders, 40 + rnd(60));
    while (orders_left > 0) begin
      longint unsigned value;
      wait_cycles(200 + rnd(600));
      case (rnd(6))
        0: random_commit();
        1: begin
          int cls = rnd(5);
          config_class(cls, 4 + rnd(7), 'h100 + rnd('h400), rnd(10), 50 + rnd(500), rnd(65536),
                       rnd(16384), rnd(100));
        end
        2: begin
          int index = setup.traded[rnd(setup.traded.size())];
          mrg_tb_instrument rec = setup.instrument_records[index];
          config_instrument(index, rec.valid, rec.restricted, rec.cls, rec.tick, rec.max_qty,
                            rec.max_notional, rec.security, !rec.plan_required);
        end
        3:
        foreach (ord_ready[l]) begin
          ord_ready[l].ready_pct = chance(50) ? 100 : 30 + rnd(70);
          rej_ready[l].ready_pct = chance(50) ? 100 : 30 + rnd(70);
        end
        4: read_counter(CntStApplied + rnd(2), value);
        default: order_rate_pct = 30 + rnd(71);
      endcase
    end
    wait_traffic();

    // The mix must have reached every plan reason and re-collared an auction
    for (int reason = ReasonHalted; reason <= ReasonLimitDown; reason++)
      if (mrg_model_counter(CntRejectBase + reason) == 0)
        fail("intent", $sformatf("no %s reject in the random run", reason_name(reason)));
    if (reband_plan_writes == 0) fail("intent", "no re-band write of an instrument in auction");
    if (mrg_model_counter(CntStMalformed) == 0) fail("intent", "no malformed status");
  endtask

  // luld_throughput_large: the throughput run with statuses in the market data
  task automatic test_luld_throughput_large();
    /*verilator no_inline_task*/
    longint orders = plus_orders(40000);
    longint first_cycle;
    longint arrivals_before;
    longint credit_before;
    longint pacing_before;
    string line = "";

    need_large();
    cycle_limit = 8 * orders / Lanes + 120000;
    log_outcomes = 0;
    group_counters = 1;
    boot();
    setup_standard();
    plan_standard();
    foreach (feed[m]) begin
      feed[m].per_mille_status = 100;
      feed[m].pct_halted = 5;
    end
    foreach (strategy[l]) strategy[l].pct_plan_edge = 10;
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
    if (mrg_model_counter(CntRejectBase + ReasonHalted) == 0 ||
        mrg_model_counter(CntRejectBase + ReasonLimitUp) == 0 ||
        mrg_model_counter(CntRejectBase + ReasonLimitDown) == 0)
      fail("intent", "a plan reason never rejected in the throughput run");

    // Every status is in force for orders 37 cycles after its last beat
    foreach (status_visible_hist[d]) line = {line, $sformatf(" %0d:%0d", d, status_visible_hist[d])};
    $display("Statuses by cycles from last beat to plan entry (cycles:statuses):%s", line);
    if (status_visible_max > 37)
      fail("visibility", $sformatf("a status took %0d cycles to its plan entry, bound 37",
                                   status_visible_max));
    if (feed[0].statuses == 0) fail("intent", "no status in the market data");
  endtask

  function automatic bit known_luld_test(string name);
    string both[] = '{
        "luld_edges", "luld_race", "luld_states", "luld_band", "luld_reset", "luld_gap",
        "luld_class", "luld_malformed", "luld_random"
    };
    string base = base_name(name);
    if (name == "luld_throughput_large") return Build == 1;
    if (base != name && !Build) return 0;
    foreach (both[i]) if (both[i] == base) return 1;
    return 0;
  endfunction

  initial begin : run_luld
    wait (test_started);
    if (known_luld_test(test_name)) begin
      case (base_test)
        "luld_edges": test_luld_edges();
        "luld_race": test_luld_race();
        "luld_states": test_luld_states();
        "luld_band": test_luld_band();
        "luld_reset": test_luld_reset();
        "luld_gap": test_luld_gap();
        "luld_class": test_luld_class();
        "luld_malformed": test_luld_malformed();
        "luld_random": test_luld_random();
        default: if (test_name == "luld_throughput_large") test_luld_throughput_large();
      endcase
      test_done = 1;
    end
  end
