// Multi-leg order tests, included in tb_mrg

  localparam int LegRecords = Build ? 8192 : 1024;

  // Group stimulus
  function automatic mrg_tb_group group_of(longint unsigned id, int count, int account = 0,
                                           int session = 0, int unsigned qty = 10);
    mrg_tb_group g = new();
    g.id = id;
    g.count = count;
    g.account = account;
    g.session = session;
    for (int j = 0; j < count; j++) begin
      g.legs.push_back(leg_msg(j, count, 0, session, account, base_instrument, base_price, qty, id,
                               new_tag()));
      g.nbeats.push_back(4);
      g.bad_keep.push_back(-1);
    end
    return g;
  endfunction

  function automatic void set_leg(mrg_tb_group g, int j, bit sell, int instrument,
                                  int unsigned price = 0, int unsigned qty = 10);
    if (price == 0) price = mid_price(instrument);
    g.legs[j] = leg_msg(j, g.count, sell, g.session, g.account, instrument, price, qty, g.id,
                        new_tag());
  endfunction

  // Put another message among the legs, to break the sequence or follow the group
  function automatic void add_message(mrg_tb_group g, msg_t m, int at, int nbeats = 4,
                                      int bad_keep = -1);
    g.legs.insert(at, m);
    g.nbeats.insert(at, nbeats);
    g.bad_keep.insert(at, bad_keep);
  endfunction

  // Send the messages of a group back to back on a lane. With a start, message j starts gap idle
  // cycles after the last beat of message j - 1, so a four-beat leg j ends in
  // start + j * (4 + gap) + 3 whenever the lane takes it at once.
  function automatic void send_group(mrg_tb_group g, longint start = 0, int lane = 0, int gap = 0);
    longint at = start;
    if (gap != 0 && start == 0) at = cycle + 2;
    g.sent.delete();
    foreach (g.legs[j]) begin
      g.sent.push_back(submit(g.legs[j], at, lane, g.nbeats[j], g.bad_keep[j]));
      if (at != 0) at += g.nbeats[j] + gap;
    end
  endfunction

  // Report on a group, the leg index in beat 0
  function automatic void leg_report(bit [7:0] kind, longint unsigned id, int leg = 0,
                                     int unsigned price = 0, int unsigned qty = 0,
                                     bit [7:0] request = 0, longint start = 0, int lane = 0);
    msg_t m = report_of(kind, id, price, qty, request);
    m[23:16] = leg[7:0];
    send_report(m, start, lane);
  endfunction

  // Outcome of a sent message as the model gave it, null if none yet
  function automatic mrg_tb_outcome outcome_rec(mrg_tb_sent sent);
    for (int i = sent.log_from; i < outcome_log.size(); i++)
      if (outcome_log[i].lane == sent.lane && same_message(outcome_log[i].beats, sent.received))
        return outcome_log[i];
    return null;
  endfunction

  // The messages of one unit leave on one output as outcomes 0 to k - 1, outcome i due from
  // A + 20 + 4i, with A the unit's arrival when the test knows it
  function automatic void check_unit(mrg_tb_sent sent[$], string what, longint arrival = -1);
    mrg_tb_outcome first;
    if (sent.size() == 0) return;
    first = outcome_rec(sent[0]);
    if (first == null) return;
    if (arrival >= 0 && first.unit_arrival != arrival)
      fail("intent", $sformatf("%s: unit arrival %0d, planned %0d", what, first.unit_arrival,
                               arrival));
    foreach (sent[j]) begin
      mrg_tb_outcome o = outcome_rec(sent[j]);
      if (o == null) continue;
      if (o.stream != first.stream || o.index != j || o.outcomes != sent.size() ||
          o.unit_arrival != first.unit_arrival || o.arrival != o.unit_arrival + 4 * j)
        fail("intent", $sformatf(
             "%s: message %0d is outcome %0d of %0d of a unit with A=%0d on %s, due %0d; expected outcome %0d of %0d of A=%0d on %s",
             what, j, o.index, o.outcomes, o.unit_arrival, o.stream ? "rej_out" : "ord_out",
             o.arrival, j, sent.size(), first.unit_arrival, first.stream ? "rej_out" : "ord_out"));
    end
  endfunction

  task automatic expect_unit(mrg_tb_sent sent[$], int reason, string what, longint arrival = -1);
    foreach (sent[j]) expect_outcome(sent[j], reason, $sformatf("%s, message %0d", what, j));
    check_unit(sent, what, arrival);
  endtask

  task automatic expect_group(mrg_tb_group g, int reason, string what, longint arrival = -1);
    expect_unit(g.sent, reason, what, arrival);
  endtask

  // Type byte of a reject, for the readings that fix it
  task automatic expect_type_byte(mrg_tb_sent sent, bit [7:0] value, string what);
    mrg_tb_outcome o = outcome_rec(sent);
    if (o == null) return;
    if (o.beats[7:0] != value)
      fail("intent", $sformatf("%s: type byte 0x%02h, expected 0x%02h", what, o.beats[7:0], value));
  endtask

  function automatic longint arrival_own(mrg_tb_sent sent);
    mrg_tb_outcome o = outcome_rec(sent);
    return o == null ? -1 : o.message_arrival;
  endfunction

  // Read a register from a planned cycle, and check it against the model's value
  task automatic read_at(int addr, longint at, output mrg_tb_axil_op op);
    op = reg_read_nb(addr, at);
    wait_op(op);
  endtask

  // Check a finished LEG_FREE read against the model, and give the model's value
  function automatic int leg_free_check(mrg_tb_axil_op op, string what);
    int model = mrg_model_leg_free(op.accept_cycle);
    if (op.rdata != uint_t'(model))
      fail("register", $sformatf("%s: LEG_FREE read %0d in %0d, model %0d", what, op.rdata,
                                 op.accept_cycle, model));
    return model;
  endfunction

  task automatic leg_free_expect(longint at, int expected, string what);
    mrg_tb_axil_op op;
    int model;
    read_at(RegLegFree, at, op);
    model = leg_free_check(op, what);
    if (expected >= 0 && model != expected)
      fail("intent", $sformatf("%s: model gives LEG_FREE %0d in %0d, the case needs %0d", what,
                               model, op.accept_cycle, expected));
    else
      $display("cycle %0d: %s: LEG_FREE %0d in %0d", cycle, what, op.rdata, op.accept_cycle);
  endtask

  // First cycle after the commits of groups that arrived in one cycle, at most one on each lane, on
  // an otherwise idle gate. Their issues follow in lane order from A + 2, so the last commit is at
  // most A + 10 + Lanes.
  function automatic longint after_commits(mrg_tb_group g);
    mrg_tb_outcome o = outcome_rec(g.sent[0]);
    if (o == null) return 0;
    return o.unit_arrival + 11 + Lanes;
  endfunction

  task automatic group_open_expect(longint at, longint opened, longint closed, string what);
    mrg_tb_axil_op op;
    bit model;
    bit wanted;
    read_at(RegStatus, at, op);
    model = mrg_model_group_open(op.accept_cycle) != 0;
    wanted = op.accept_cycle > opened && op.accept_cycle <= closed;
    if (op.rdata[3] != model)
      fail("register", $sformatf("%s: STATUS 0x%08h in %0d, model GROUP_OPEN %0d", what, op.rdata,
                                 op.accept_cycle, model));
    if (model != wanted)
      fail("intent", $sformatf("%s: model GROUP_OPEN %0d in %0d, group open after %0d to %0d",
                               what, model, op.accept_cycle, opened, closed));
    else
      $display("cycle %0d: %s: GROUP_OPEN %0d in %0d", cycle, what, op.rdata[3], op.accept_cycle);
  endtask

  // Open buy, open sell and position of an account against the specification's arithmetic
  task automatic exposure_expect(int account, longint open_buy, longint open_sell,
                                 longint position, string what);
    wait_cycles(30);
    if (mrg_model_open_buy(account) != open_buy || mrg_model_open_sell(account) != open_sell ||
        mrg_model_position(account) != position)
      fail("intent", $sformatf(
           "%s: model open buy %0d, open sell %0d, position %0d; the case needs %0d, %0d, %0d",
           what, mrg_model_open_buy(account), mrg_model_open_sell(account),
           mrg_model_position(account), open_buy, open_sell, position));
    else
      $display("cycle %0d: %s: open buy %0d, open sell %0d, position %0d as intended", cycle, what,
               open_buy, open_sell, position);
  endtask

  task automatic counter_delta_expect(int index, longint previous, longint delta, string what);
    if (mrg_model_counter(index) - previous != delta)
      fail("intent", $sformatf("%s: %s moved by %0d, the case needs %0d", what,
                               counter_name(index), mrg_model_counter(index) - previous, delta));
  endtask

  task automatic write_leg_timeout(int value);
    reg_write(RegLegTimeout, value);
    wait_cycles(4);
  endtask

  // First cycle at or after which time_ns reaches t
  function automatic longint cycle_at_time(longint t);
    longint n = (t - time_offset) * 100 / 256 - 2;
    if (n < 0) n = 0;
    while (time_at(n) < t) n++;
    return n;
  endfunction

  task automatic legs_boot(longint limit);
    cycle_limit = limit;
    exchange.enabled = 0;
    group_counters = 1;
    boot();
    setup_standard();
    pick_base();
  endtask

  // legs_registers: VERSION, LEG_RECORDS, LEG_TIMEOUT, LEG_FREE and STATUS.GROUP_OPEN
  task automatic test_legs_registers();
    /*verilator no_inline_task*/
    mrg_tb_group g;
    longint start;
    longint opened;
    longint closed;
    longint rpt;

    legs_boot(60000);
    $display("cycle %0d: leg registers", cycle);
    reg_expect(RegVersion, VersionValue, "VERSION");
    reg_expect(RegLegRecords, LegRecords, "LEG_RECORDS");
    reg_expect(RegLegTimeout, LegTimeoutReset, "LEG_TIMEOUT after reset");
    status_expect(8, 0, "STATUS.GROUP_OPEN after reset");
    leg_free_expect(0, LegRecords, "after the initialization");
    reg_write(RegLegTimeout, 32'hFFFF_FFFF);
    reg_expect(RegLegTimeout, 32'hFFFF, "LEG_TIMEOUT written with ones");
    reg_write(RegLegTimeout, 0);
    reg_expect(RegLegTimeout, 0, "LEG_TIMEOUT written with zero");
    reg_write(RegLegRecords, 32'h1234);
    reg_write(RegLegFree, 32'h1234);
    reg_expect(RegLegRecords, LegRecords, "LEG_RECORDS after a write");
    write_leg_timeout(200);

    // Open from the cycle after leg 0 up to the arrival of the last leg
    g = group_of(new_id(), 3);
    start = cycle + 10;
    opened = start + 3;
    closed = start + 3 + 2 * 24;
    send_group(g, start, 0, 20);
    group_open_expect(opened, opened, closed, "in the arrival of leg 0");
    group_open_expect(opened + 3, opened, closed, "after leg 0");
    group_open_expect(closed - 3, opened, closed, "before the last leg");
    group_open_expect(closed, opened, closed, "in the arrival of the last leg");
    group_open_expect(closed + 3, opened, closed, "after the last leg");

    // A group counts in LEG_FREE from the cycle after its commit
    leg_free_expect(closed + 11, LegRecords, "in the commit cycle");
    leg_free_expect(closed + 13, LegRecords - 1, "after the commit");
    expect_group(g, 0, "three legs with gaps", closed);

    // A cancelled report frees the record for groups committing from R + 12
    rpt = cycle + 10;
    leg_report(RptCancelled, g.id, 0, 0, 0, 0, rpt);
    leg_free_expect(rpt + 3 + 2 + 11, LegRecords - 1, "R + 11 after the cancelled report");
    leg_free_expect(rpt + 3 + 2 + 13, LegRecords, "R + 13 after the cancelled report");

    // The default timeout: a lone leg 0 times out 1,024 cycles after its arrival
    write_leg_timeout(LegTimeoutReset);
    g = group_of(new_id(), 2);
    g.legs.pop_back();
    g.nbeats.pop_back();
    g.bad_keep.pop_back();
    start = cycle + 10;
    send_group(g, start);
    wait_cycles(LegTimeoutReset);
    expect_group(g, ReasonLegSequence, "lone leg 0 at the reset timeout", start + 3 +
                 LegTimeoutReset);
    status_expect(8, 0, "STATUS.GROUP_OPEN after the timeout");
  endtask

  // legs_band: one leg out of band rejects the whole group
  task automatic test_legs_band();
    /*verilator no_inline_task*/
    int ins[4];
    mrg_tb_group g;

    legs_boot(60000);
    for (int j = 0; j < 4; j++) ins[j] = setup.traded[j];

    for (int n = 2; n <= 4; n++) begin
      g = group_of(new_id(), n);
      for (int j = 0; j < n; j++) set_leg(g, j, j % 2, ins[j], 0, 5 + j);
      send_group(g);
      expect_group(g, 0, $sformatf("%0d legs in band", n));
    end
    for (int bad = 0; bad < 4; bad++) begin
      g = group_of(new_id(), 4);
      for (int j = 0; j < 4; j++)
        set_leg(g, j, j % 2, ins[j], j == bad ? band_high[ins[j]] + 1 : 0, 7);
      send_group(g);
      expect_group(g, ReasonPriceBand, $sformatf(
                   "three legs in band, leg %0d above its band", bad));
    end
    g = group_of(new_id(), 4);
    for (int j = 0; j < 4; j++) set_leg(g, j, 1, ins[j], j == 3 ? band_low[ins[j]] - 1 : 0, 7);
    send_group(g);
    expect_group(g, ReasonPriceBand, "three legs in band, the last below its band");

    // Two legs on one instrument, each at an edge of its band
    g = group_of(new_id(), 2);
    set_leg(g, 0, 0, ins[0], band_low[ins[0]]);
    set_leg(g, 1, 1, ins[0], band_high[ins[0]]);
    send_group(g);
    expect_group(g, 0, "two legs on one instrument at the band edges");
  endtask

  // legs_reasons: every check on one leg alone, the group checks and the reason order
  task automatic test_legs_reasons();
    /*verilator no_inline_task*/
    int notional_ins = scaled(43);
    int overflow_ins = scaled(44);
    int t0;
    int t1;
    mrg_tb_group g;
    mrg_tb_sent sent;
    longint unsigned x;
    longint unsigned shared[$];
    int unsigned big_price = 8_388_608;
    int bad_counts[] = '{0, 1, 5, 7};

    legs_boot(120000);
    config_session(5, 1_000_000, 0);
    config_account(9, 64'd1 << 50, 64'd1 << 50, 64'd1 << 50, 64'd1 << 50, 1_000_000, 0);
    config_account(13, Max63, Max63, Max63, Max63);
    config_account(14, 1000, 64'd1 << 50, 64'd1 << 50, 64'd1 << 50);
    config_account(15, 64'd1 << 50, 1000, 64'd1 << 50, 64'd1 << 50);
    config_account(16, 64'd1 << 50, 64'd1 << 50, 1000, 64'd1 << 50);
    config_account(17, 64'd1 << 50, 64'd1 << 50, 64'd1 << 50, 1000);
    config_instrument(notional_ins, 1, 0, 2, 100, 1_000_000, 1_000_000);
    config_instrument(overflow_ins, 1, 0, 2, 65535, 32'hFFFF_FFFF, Max63);
    trade_and_wait(notional_ins, 10000);
    trade_and_wait(overflow_ins, big_price);
    t0 = base_instrument;
    t1 = setup.traded[1];

    // Lane checks on one leg, the middle one of three
    for (int check = 0; check < 9; check++) begin
      int reason;
      string what;
      g = group_of(new_id(), 3);
      set_leg(g, 0, 0, t0);
      set_leg(g, 2, 1, t1);
      case (check)
        0: begin
          set_leg(g, 1, 0, scaled(41), 6000);
          reason = ReasonInstrument;
          what = "INSTRUMENT";
        end
        1: begin
          set_leg(g, 1, 0, scaled(40));
          reason = ReasonRestricted;
          what = "RESTRICTED";
        end
        2: begin
          set_leg(g, 1, 1, t1, band_high[t1] + 1);
          reason = ReasonPriceBand;
          what = "PRICE_BAND";
        end
        3: begin
          set_leg(g, 1, 0, t0, 0, setup.instrument_records[t0].max_qty + 1);
          reason = ReasonMaxQty;
          what = "MAX_QTY";
        end
        4: begin
          set_leg(g, 1, 0, notional_ins, 0, 2);
          reason = ReasonMaxNotional;
          what = "MAX_NOTIONAL";
        end
        5: begin
          set_leg(g, 1, 0, Instruments, 1000);
          reason = ReasonField;
          what = "FIELD instrument";
        end
        6: begin
          set_leg(g, 1, 0, t0, 0, 0);
          reason = ReasonField;
          what = "FIELD quantity zero";
        end
        7: begin
          g.legs[1][95:64] = 0;
          reason = ReasonField;
          what = "FIELD price zero";
        end
        default: begin
          g.bad_keep[1] = 2;
          reason = ReasonMalformed;
          what = "MALFORMED tkeep";
        end
      endcase
      send_group(g);
      expect_group(g, reason, {what, " on leg 1 alone"});
    end

    // Framing faults that keep the fields of the sequence
    g = group_of(new_id(), 3);
    g.nbeats[2] = 6;
    send_group(g);
    expect_group(g, ReasonMalformed, "MALFORMED six beats on the last leg");
    g = group_of(new_id(), 2);
    g.nbeats[0] = 3;
    send_group(g);
    expect_group(g, ReasonMalformed, "MALFORMED three beats on leg 0");
    g = group_of(new_id(), 2, 0, Sessions);
    send_group(g);
    expect_group(g, ReasonField, "FIELD session on every leg");

    // Lowest reason among the legs and the group checks
    g = group_of(new_id(), 3, 14);
    set_leg(g, 0, 0, t0, band_high[t0] + 1);
    set_leg(g, 1, 0, t0, 0, setup.instrument_records[t0].max_qty + 1);
    send_group(g);
    expect_group(g, ReasonPriceBand, "PRICE_BAND before MAX_QTY and OPEN_BUY");
    g = group_of(new_id(), 2);
    set_leg(g, 1, 0, scaled(40));
    g.bad_keep[0] = 1;
    send_group(g);
    expect_group(g, ReasonMalformed, "MALFORMED on leg 0 before RESTRICTED on leg 1");

    // DUPLICATE against single orders and groups
    x = new_id();
    order_case(plain_new(x), 0, "single order X");
    g = group_of(x, 2);
    send_group(g);
    expect_group(g, ReasonDuplicate, "group with the ID of an open order");
    x = new_id();
    g = group_of(x, 2);
    send_group(g);
    expect_group(g, 0, "group Y");
    order_case(plain_new(x), ReasonDuplicate, "single order with the ID of an open group");
    g = group_of(x, 3);
    send_group(g);
    expect_group(g, ReasonDuplicate, "group with the ID of an open group");
    g = group_of(x, 2);
    set_leg(g, 1, 0, t0, 0, setup.instrument_records[t0].max_qty + 1);
    send_group(g);
    expect_group(g, ReasonDuplicate, "DUPLICATE before MAX_QTY");

    // GROUP_REPLACE, below the lane checks
    order_case(order_of(TypeReplace, 0, 0, t0, base_price, 10, x), ReasonGroupReplace,
               "replace of a group");
    order_case(order_of(TypeReplace, 0, 0, t0, band_high[t0] + 1, 10, x), ReasonPriceBand,
               "replace of a group outside the band");
    order_case(order_of(TypeReplace, 1, 5, t0, base_price, 10, x), ReasonGroupReplace,
               "replace of a group, other side and account");

    // Totals: each side must stay below 2^63
    g = group_of(new_id(), 2, 13);
    set_leg(g, 0, 0, overflow_ins, big_price, 12_000_000);
    set_leg(g, 1, 0, overflow_ins, big_price, 12_000_000);
    send_group(g);
    expect_group(g, ReasonMaxNotional, "buy total above 2^63, each leg below");
    g = group_of(new_id(), 2, 13);
    set_leg(g, 0, 0, overflow_ins, big_price, 12_000_000);
    set_leg(g, 1, 1, overflow_ins, big_price, 12_000_000);
    send_group(g);
    expect_group(g, 0, "one buy and one sell leg each near 2^63");

    // Throttles with n tokens: a fresh bucket with burst 0 takes one token, not two
    g = group_of(new_id(), 2, 0, 5);
    send_group(g);
    expect_group(g, ReasonThrSession, "THR_SESSION, two tokens from an empty burst");
    order_case(plain_new(new_id(), 0, 0, 10, 0, -1, 5), 0, "one token from the same session");
    g = group_of(new_id(), 2, 9);
    send_group(g);
    expect_group(g, ReasonThrAccount, "THR_ACCOUNT, two tokens from an empty burst");

    // Exposure on each side, a side without legs not checked
    g = group_of(new_id(), 2, 14);
    set_leg(g, 0, 1, t0);
    set_leg(g, 1, 1, t1);
    send_group(g);
    expect_group(g, 0, "sell legs on an account with a small open-buy limit");
    g = group_of(new_id(), 2, 14);
    set_leg(g, 1, 1, t1);
    send_group(g);
    expect_group(g, ReasonOpenBuy, "OPEN_BUY from the buy leg");
    g = group_of(new_id(), 2, 15);
    set_leg(g, 1, 1, t1);
    send_group(g);
    expect_group(g, ReasonOpenSell, "OPEN_SELL from the sell leg");
    g = group_of(new_id(), 2, 16);
    set_leg(g, 0, 1, t0);
    send_group(g);
    expect_group(g, ReasonLong, "LONG from the buy leg");
    g = group_of(new_id(), 2, 17);
    set_leg(g, 1, 1, t1);
    send_group(g);
    expect_group(g, ReasonShort, "SHORT from the sell leg");
    g = group_of(new_id(), 2, 17);
    send_group(g);
    expect_group(g, 0, "buy legs on an account with a small short limit");

    // A lone leg 0 with a count out of range is a single FIELD reject
    foreach (bad_counts[i]) begin
      sent = submit(leg_msg(0, bad_counts[i], 0, 0, 0, t0, base_price, 10, new_id(), new_tag()));
      expect_outcome(sent, ReasonField, $sformatf("leg 0 with count %0d", bad_counts[i]));
      expect_type_byte(sent, 8'h84, $sformatf("leg 0 with count %0d", bad_counts[i]));
    end
    sent = submit(leg_msg(1, 2, 0, 0, 0, t0, base_price, 10, new_id(), new_tag()));
    expect_outcome(sent, ReasonLegSequence, "stray leg 1 on an idle lane");
    expect_type_byte(sent, 8'h84, "stray leg 1");

    // TABLE_FULL for a group whose ID shares its candidate sets with sixteen open orders
    colliding_ids(new_id(), 17, shared);
    for (int i = 0; i < 16; i++)
      order_case(plain_new(shared[i], 0, 0, 1), 0, $sformatf("colliding ID %0d", i));
    g = group_of(shared[16], 2);
    send_group(g);
    expect_group(g, ReasonTableFull, "TABLE_FULL for a group");
  endtask

  // legs_release: fills of single legs, overfills and short full fills, releases and position
  task automatic test_legs_release();
    /*verilator no_inline_task*/
    int f = scaled(45);
    int h = scaled(46);
    int account = 18;
    mrg_tb_group g;
    longint previous;
    longint unsigned id;
    longint open_buy;
    longint open_sell;
    longint position;

    legs_boot(80000);
    flat_instrument(f);
    config_instrument(h, 1, 0, 2, 2, 100000, 64'd1 << 50);
    repeat (3) trade_and_wait(h, 1000);
    config_account(account, 185_000, 100_000, 64'd1 << 50, 64'd1 << 50);

    // Buy 100 of f (u = 1,000), sell 50 of h (u = 2,000), buy 40 of h
    id = new_id();
    g = group_of(id, 3, account);
    set_leg(g, 0, 0, f, 1000, 100);
    set_leg(g, 1, 1, h, 1000, 50);
    set_leg(g, 2, 0, h, 1000, 40);
    send_group(g);
    expect_group(g, 0, "three legs on two sides");
    open_buy = 180_000;
    open_sell = 100_000;
    position = 0;
    exposure_expect(account, open_buy, open_sell, position, "group accepted");

    previous = mrg_model_counter(CntRptUnexpected);
    leg_report(RptPartial, id, 0, 1001, 80);
    open_buy -= 80_000;
    position += 80 * 1001;
    exposure_expect(account, open_buy, open_sell, position, "partial fill of 80 of 100 on leg 0");
    leg_report(RptPartial, id, 0, 999, 30);
    open_buy -= 20_000;
    position += 30 * 999;
    exposure_expect(account, open_buy, open_sell, position, "overfill of 30 of 20 on leg 0");
    leg_report(RptFull, id, 0, 1000, 5);
    position += 5 * 1000;
    exposure_expect(account, open_buy, open_sell, position, "full fill of 5 on leg 0 at zero");
    leg_report(RptPartial, id, 0, 1000, 1);
    exposure_expect(account, open_buy, open_sell, position, "fill on done leg 0");
    leg_report(RptFull, id, 1, 1000, 30);
    open_sell -= 100_000;
    position -= 30 * 1000 * 2;
    exposure_expect(account, open_buy, open_sell, position, "short full fill of 30 of 50 on leg 1");
    leg_report(RptPartial, id, 3, 1000, 1);
    leg_report(RptFull, id, 4, 1000, 1);
    exposure_expect(account, open_buy, open_sell, position, "fills on legs 3 and 4 of three");
    leg_report(RptPartial, id, 2, 1002, 10);
    open_buy -= 20_000;
    position += 10 * 1002 * 2;
    exposure_expect(account, open_buy, open_sell, position, "partial fill of 10 of 40 on leg 2");
    counter_delta_expect(CntRptUnexpected, previous, 3, "fills on done or missing legs");

    // Orders at the limits that the releases left
    order_case(plain_new(new_id(), account, 0, uint_t'((185_000 - open_buy) / 1000), 1000, f), 0,
               "buy up to the open-buy limit");
    order_case(plain_new(new_id(), account, 0, 1, 1000, f), ReasonOpenBuy,
               "one more buy over the limit");
    order_case(plain_new(new_id(), account, 1, 100, 1000, f), 0, "sell up to the open-sell limit");
    order_case(plain_new(new_id(), account, 1, 1, 1000, f), ReasonOpenSell,
               "one more sell over the limit");
    open_buy = 185_000;
    open_sell = 100_000;

    // Full fill of leg 2 closes the group; later reports find nothing
    previous = mrg_model_counter(CntRptUnknown);
    leg_report(RptFull, id, 2, 1000, 30);
    open_buy -= 60_000;
    position += 30 * 1000 * 2;
    exposure_expect(account, open_buy, open_sell, position, "last leg done, group closed");
    leg_report(RptCancelled, id);
    leg_report(RptPartial, id, 2, 1000, 1);
    wait_cycles(20);
    counter_delta_expect(CntRptUnknown, previous, 2, "reports after the group closed");
    order_case(plain_new(id, account, 0, 1, 1000, f), 0, "the closed group's ID opens again");
  endtask

  // legs_reports: cancel, replace and reports of a group, also before its commit
  task automatic test_legs_reports();
    /*verilator no_inline_task*/
    int f = scaled(45);
    int account = 18;
    mrg_tb_group g;
    mrg_tb_sent sent;
    longint unknown_start;
    longint applied_start;
    longint start;
    longint unsigned id;
    longint open_buy;

    legs_boot(80000);
    flat_instrument(f);
    config_account(account, 64'd1 << 50, 64'd1 << 50, 64'd1 << 50, 64'd1 << 50);

    // Cancel of a group with a leg partly filled releases every leg's remainder at once
    id = new_id();
    g = group_of(id, 2, account);
    set_leg(g, 0, 0, f, 1000, 100);
    set_leg(g, 1, 0, f, 1000, 60);
    send_group(g);
    expect_group(g, 0, "group to cancel");
    leg_report(RptAck, id);
    leg_report(RptPartial, id, 1, 1000, 20);
    exposure_expect(account, 140_000, 0, 20_000, "leg 1 partly filled");
    order_case(order_of(TypeCancel, 0, account, f, 0, 0, id), 0, "cancel of the group");
    order_case(order_of(TypeCancel, 0, account, f, 0, 0, id), ReasonPending,
               "second cancel of the group");
    order_case(order_of(TypeReplace, 0, account, f, 1000, 10, id), ReasonGroupReplace,
               "replace of a group with a cancel pending");
    leg_report(RptRejected, id, 0, 0, 0, 8'd2);
    wait_cycles(30);
    order_case(order_of(TypeCancel, 0, account, f, 0, 0, id), 0,
               "cancel again after the rejected cancel");
    leg_report(RptPartial, id, 0, 1000, 30);
    exposure_expect(account, 110_000, 0, 50_000, "fill racing the cancel");
    leg_report(RptCancelled, id);
    exposure_expect(account, 0, 0, 50_000, "group cancelled, both legs released");

    // Rejected new request closes the group
    id = new_id();
    g = group_of(id, 3, account);
    for (int j = 0; j < 3; j++) set_leg(g, j, j == 1, f, 1000, 10);
    send_group(g);
    expect_group(g, 0, "group rejected by the exchange");
    exposure_expect(account, 20_000, 10_000, 50_000, "three legs open");
    leg_report(RptRejected, id, 0, 0, 0, 8'd1);
    exposure_expect(account, 0, 0, 50_000, "rejected new request, both sides released");

    // Reports that commit before the group find nothing, from the cycle after it they apply
    id = new_id();
    g = group_of(id, 2, account);
    start = cycle + 10;
    send_group(g, start);
    unknown_start = mrg_model_counter(CntRptUnknown);
    applied_start = mrg_model_counter(CntRptApplied);
    leg_report(RptAck, id, 0, 0, 0, 0, start + 4);
    leg_report(RptAck, id, 0, 0, 0, 0, start + 5);
    expect_group(g, 0, "group with reports around its commit", start + 7);
    wait_cycles(30);
    counter_delta_expect(CntRptUnknown, unknown_start, 1, "acknowledged in the commit cycle");
    counter_delta_expect(CntRptApplied, applied_start, 1, "acknowledged one cycle later");
    id = new_id();
    g = group_of(id, 4, account);
    start = cycle + 10;
    send_group(g, start);
    unknown_start = mrg_model_counter(CntRptUnknown);
    leg_report(RptPartial, id, 0, 1000, 1, 0, start + 3);
    leg_report(RptCancelled, id, 0, 0, 0, 0, start + 9);
    expect_group(g, 0, "group with reports between its legs", start + 15);
    wait_cycles(30);
    counter_delta_expect(CntRptUnknown, unknown_start, 2, "reports between the legs");

    // A cancel that commits before the group finds no order, one after it finds the group
    if (Lanes > 1) begin
      id = new_id();
      g = group_of(id, 2, account);
      start = cycle + 10;
      send_group(g, start);
      sent = submit(order_of(TypeCancel, 0, account, base_instrument, 0, 0, id), start + 3, 1);
      expect_group(g, 0, "group behind its cancel on lane 1");
      expect_outcome(sent, ReasonUnknown, "cancel a cycle before the group's last leg");
      open_buy = mrg_model_open_buy(account);
      leg_report(RptCancelled, id);
      exposure_expect(account, open_buy - 20 * base_price *
                      setup.instrument_records[base_instrument].tick, 0, 50_000,
                      "group cancelled by the exchange");
    end
    id = new_id();
    g = group_of(id, 2, account);
    start = cycle + 10;
    send_group(g, start);
    sent = submit(order_of(TypeCancel, 0, account, base_instrument, 0, 0, id), start + 12, 0);
    expect_group(g, 0, "group ahead of its cancel");
    expect_outcome(sent, 0, "cancel right after the group");
    open_buy = mrg_model_open_buy(account);
    leg_report(RptCancelled, id);
    exposure_expect(account, open_buy - 20 * base_price * setup.instrument_records[base_instrument].tick,
                    0, 50_000, "group cancelled");
  endtask

  // Legs and messages that break a three-leg sequence at message at
  task automatic sequence_case(int kind, int at, string what);
    mrg_tb_group g = group_of(new_id(), 3, 1, 1);
    mrg_tb_sent unit[$];
    mrg_tb_sent strays[$];
    msg_t breaker = g.legs[at];
    int nbeats = 4;
    case (kind)
      0: breaker[10:9] = 2'(at + 1);
      1: breaker[13:11] = 4;
      2: breaker[23:16] = 2;
      3: breaker[47:32] = 2;
      4: breaker[191:128] = breaker[191:128] + 1;
      5: breaker = plain_new(new_id(), 1, 0, 10, 0, -1, 1);
      6: breaker = order_of(TypeCancel, 0, 1, base_instrument, 0, 0, g.id, 1);
      7: breaker = order_of(TypeReplace, 0, 1, base_instrument, base_price, 5, g.id, 1);
      8: breaker = leg_msg(0, 2, 0, 1, 1, base_instrument, base_price, 10, new_id(), new_tag());
      9: nbeats = 2;
      10: breaker[13:11] = 5;
      default: breaker[7:0] = 8'h05;
    endcase
    g.legs[at] = breaker;
    g.nbeats[at] = nbeats;
    send_group(g);
    for (int j = 0; j <= at; j++) unit.push_back(g.sent[j]);
    expect_unit(unit, ReasonLegSequence, what);
    for (int j = at + 1; j < 3; j++) begin
      strays.delete();
      strays.push_back(g.sent[j]);
      expect_unit(strays, ReasonLegSequence, $sformatf("%s, leg %0d left over", what, j));
    end
  endtask

  // legs_sequence: every way to break a sequence, and what follows a broken one
  task automatic test_legs_sequence();
    /*verilator no_inline_task*/
    string kinds[] = '{
        "leg index skipped", "other count", "other session", "other account", "other ID",
        "new order", "cancel of the group", "replace of the group", "leg 0 of another group",
        "runt", "count out of range", "unknown type"
    };
    mrg_tb_group g;
    longint previous;

    legs_boot(80000);
    previous = mrg_model_counter(CntGrpBroken);
    for (int at = 1; at <= 2; at++)
      foreach (kinds[k])
        sequence_case(k, at, $sformatf("%s in place of leg %0d", kinds[k], at));
    counter_delta_expect(CntGrpBroken, previous, 2 * kinds.size() + kinds.size(),
                         "broken units and strays");

    // A group right after a broken one, and two groups back to back
    g = group_of(new_id(), 2, 1, 1);
    add_message(g, leg_msg(0, 2, 0, 1, 1, base_instrument, base_price, 10, g.id, new_tag()), 1);
    send_group(g);
    begin
      mrg_tb_sent unit[$];
      mrg_tb_sent second[$];
      unit.push_back(g.sent[0]);
      unit.push_back(g.sent[1]);
      second.push_back(g.sent[2]);
      expect_unit(unit, ReasonLegSequence, "leg 0 twice");
      expect_unit(second, ReasonLegSequence, "leg 1 after the break");
    end
    for (int n = 2; n <= 4; n++) begin
      mrg_tb_group a = group_of(new_id(), n, 1, 1);
      mrg_tb_group b = group_of(new_id(), 6 - n, 1, 1);
      send_group(a);
      send_group(b);
      expect_group(a, 0, $sformatf("%0d legs", n));
      expect_group(b, 0, $sformatf("%0d legs right behind", 6 - n));
    end
  endtask

  // legs_timeout_backpressure: the timeout at its threshold, and under output backpressure
  task automatic test_legs_timeout_backpressure();
    /*verilator no_inline_task*/
    int timeout = 24;
    int values[] = '{0, 2, 4};
    mrg_tb_group g;
    mrg_tb_sent unit[$];
    longint start;
    longint low_before;
    longint arrival;
    mrg_tb_axil_op write;

    legs_boot(120000);
    strict_latency = 0;
    write_leg_timeout(timeout);

    // A lone leg 0 times out LEG_TIMEOUT cycles after its arrival
    g = group_of(new_id(), 2);
    g.legs.pop_back();
    g.nbeats.pop_back();
    g.bad_keep.pop_back();
    start = cycle + 10;
    send_group(g, start);
    expect_group(g, ReasonLegSequence, "lone leg 0", start + 3 + timeout);

    // Leg 1 one cycle before the expiry, in the expiry cycle, one cycle after it
    for (int late = -1; late <= 1; late++) begin
      g = group_of(new_id(), 2);
      start = cycle + 10;
      send_group(g, start, 0, timeout - 4 + late);
      if (late <= 0) begin
        expect_group(g, 0, $sformatf("leg 1 at Ah + LEG_TIMEOUT %s", late < 0 ? "- 1" : ""),
                     start + 3 + timeout + late);
      end else begin
        unit.delete();
        unit.push_back(g.sent[0]);
        expect_unit(unit, ReasonLegSequence, "leg 0 timed out before leg 1",
                    start + 3 + timeout);
        unit.delete();
        unit.push_back(g.sent[1]);
        expect_unit(unit, ReasonLegSequence, "leg 1 a cycle after the expiry, held",
                    start + 3 + timeout + 4);
      end
    end

    // The count restarts at every held leg
    g = group_of(new_id(), 4);
    start = cycle + 10;
    send_group(g, start, 0, timeout - 5);
    expect_group(g, 0, "four legs each a cycle short of the timeout",
                 start + 3 + 3 * (timeout - 1));

    // Values below four act as four
    foreach (values[i]) begin
      write_leg_timeout(values[i]);
      g = group_of(new_id(), 2);
      start = cycle + 10;
      send_group(g, start);
      expect_group(g, 0, $sformatf("LEG_TIMEOUT %0d, legs back to back", values[i]),
                   start + 7);
      g = group_of(new_id(), 2);
      start = cycle + 10;
      send_group(g, start, 0, 1);
      unit.delete();
      unit.push_back(g.sent[0]);
      expect_unit(unit, ReasonLegSequence, $sformatf("LEG_TIMEOUT %0d, one idle cycle",
                                                      values[i]), start + 7);
    end

    // A write while the group is open moves the threshold, the count goes on
    write_leg_timeout(1000);
    g = group_of(new_id(), 2);
    g.legs.pop_back();
    g.nbeats.pop_back();
    g.bad_keep.pop_back();
    start = cycle + 10;
    send_group(g, start);
    write = reg_write_nb(RegLegTimeout, 40, start + 8);
    wait_op(write);
    arrival = start + 3 + 40;
    if (write.w_cycle + 3 > arrival) arrival = write.w_cycle + 3;
    expect_group(g, ReasonLegSequence, "LEG_TIMEOUT lowered while the group is open", arrival);
    write_leg_timeout(timeout);

    // ord_out held low until ord_in_tready drops between legs: the group does not time out
    low_before = ready_low_credit;
    ord_ready[0].ready_pct = 0;
    for (int i = 0; i < 6; i++) void'(submit(plain_new(new_id(), 0, 0, 1)));
    g = group_of(new_id(), 3);
    send_group(g);
    wait_cycles(12 * timeout);
    if (ready_low_credit - low_before < 3 * timeout)
      fail("intent", $sformatf("ord_in_tready low for egress room in %0d cycles only",
                               ready_low_credit - low_before));
    ord_ready[0].ready_pct = 100;
    expect_group(g, 0, "three legs sent into a full egress buffer");
    begin
      mrg_tb_outcome first = outcome_rec(g.sent[0]);
      mrg_tb_outcome last = outcome_rec(g.sent[2]);
      if (first != null && last != null && last.message_arrival - first.message_arrival <=
          2 * timeout)
        fail("intent", $sformatf("legs arrived in %0d and %0d, within the timeout",
                                 first.message_arrival, last.message_arrival));
    end

    // A timeout whose reject waits for rej_out
    rej_ready[0].ready_pct = 0;
    g = group_of(new_id(), 3);
    g.legs.pop_back();
    g.nbeats.pop_back();
    g.bad_keep.pop_back();
    start = cycle + 10;
    send_group(g, start);
    wait_cycles(6 * timeout);
    rej_ready[0].ready_pct = 100;
    expect_group(g, ReasonLegSequence, "two legs timed out, rej_out held", start + 7 + timeout);
    g = group_of(new_id(), 2);
    send_group(g);
    expect_group(g, 0, "group after the held timeout");
  endtask

  // Messages sent right behind a unit of k outcomes arrive at A + 4k
  // A message longer than four beats waits at its fourth beat, so its tlast comes beats - 4
  // cycles after the end of the hold
  task automatic expect_paced(mrg_tb_sent unit_last, mrg_tb_sent behind, int k, string what,
                              int beats = 4);
    mrg_tb_outcome o;
    longint seen;
    int due = 4 * k + (beats > 4 ? beats - 4 : 0);
    wait_cycles(30);
    o = outcome_rec(unit_last);
    seen = arrival_own(behind);
    if (o == null || seen < 0) begin
      fail("intent", $sformatf("%s: no outcome to place", what));
      return;
    end
    if (seen != o.unit_arrival + due)
      fail("intent", $sformatf("%s: arrived in %0d, the unit of %0d outcomes in %0d, due A + %0d",
                               what, seen, k, o.unit_arrival, due));
    else $display("cycle %0d: %s: arrived at A + %0d as intended", cycle, what, due);
  endtask

  // A four-beat message right behind a unit arrives with its own tlast at the port, in A + 4k
  task automatic expect_next(mrg_tb_sent unit_last, mrg_tb_sent next, int k, string what);
    mrg_tb_outcome o;
    expect_outcome(next, 0, what);
    expect_paced(unit_last, next, k, what);
    o = outcome_rec(next);
    if (o == null) return;
    if (o.port_tlast != o.message_arrival)
      fail("port latency", $sformatf(
           "%s: tlast taken at the port in %0d and arrived in %0d, so it leaves %0d cycles after it",
           what, o.port_tlast, o.message_arrival,
           o.message_arrival + PassLatency - o.port_tlast));
    else
      $display("cycle %0d: %s: tlast taken in %0d, first beat due %0d cycles later", cycle, what,
               o.port_tlast, PassLatency);
  endtask

  // legs_pacing: runts and short messages right behind groups, broken units and timeouts
  task automatic test_legs_pacing();
    /*verilator no_inline_task*/
    int timeout = 16;
    mrg_tb_group g[Lanes];
    mrg_tb_sent behind[Lanes];
    longint start;

    legs_boot(120000);
    write_leg_timeout(timeout);

    // Runts of one to three beats, then a long message, behind groups of every size
    for (int n = 2; n <= 4; n++) begin
      for (int beats = 1; beats <= 5; beats++) begin
        if (beats == 4) continue;
        start = cycle + 10;
        for (int l = 0; l < Lanes; l++) begin
          int count = 2 + (n - 2 + l) % 3;
          g[l] = group_of(new_id(), count, l % 4, 0);
          send_group(g[l], start, l);
          behind[l] = submit(plain_new(new_id(), l % 4), 0, l, beats);
        end
        for (int l = 0; l < Lanes; l++) begin
          int count = 2 + (n - 2 + l) % 3;
          expect_group(g[l], 0, $sformatf("lane %0d, %0d legs", l, count));
          expect_outcome(behind[l], ReasonMalformed, $sformatf(
                         "lane %0d, %0d beats behind %0d legs", l, beats, count));
          expect_paced(g[l].sent[count-1], behind[l], count, $sformatf(
                       "lane %0d, %0d beats behind %0d legs", l, beats, count), beats);
        end
      end
    end

    // Behind broken units of two and three outcomes
    for (int held = 1; held <= 2; held++) begin
      start = cycle + 10;
      for (int l = 0; l < Lanes; l++) begin
        g[l] = group_of(new_id(), 3, l % 4, 0);
        g[l].legs[held] = plain_new(new_id(), l % 4);
        while (g[l].legs.size() > held + 1) begin
          void'(g[l].legs.pop_back());
          void'(g[l].nbeats.pop_back());
          void'(g[l].bad_keep.pop_back());
        end
        send_group(g[l], start, l);
        behind[l] = submit(plain_new(new_id(), l % 4), 0, l, 1 + l % 3);
      end
      for (int l = 0; l < Lanes; l++) begin
        expect_group(g[l], ReasonLegSequence, $sformatf("lane %0d, broken after %0d legs", l,
                                                         held));
        expect_outcome(behind[l], ReasonMalformed, $sformatf("lane %0d, runt behind the break",
                                                             l));
        expect_paced(g[l].sent[held], behind[l], held + 1, $sformatf(
                     "lane %0d, runt behind a broken unit of %0d", l, held + 1));
      end
    end

    // Behind timeouts of one to three held legs, the runt's beat in the expiry cycle + 1
    for (int held = 1; held <= 3; held++) begin
      longint expiry;
      start = cycle + 10;
      expiry = start + 3 + 4 * (held - 1) + timeout;
      for (int l = 0; l < Lanes; l++) begin
        g[l] = group_of(new_id(), 4, l % 4, 0);
        while (g[l].legs.size() > held) begin
          void'(g[l].legs.pop_back());
          void'(g[l].nbeats.pop_back());
          void'(g[l].bad_keep.pop_back());
        end
        send_group(g[l], start, l);
        behind[l] = submit(plain_new(new_id(), l % 4), expiry + 1 - l % 3, l, 1 + l % 3);
      end
      for (int l = 0; l < Lanes; l++) begin
        expect_group(g[l], ReasonLegSequence, $sformatf("lane %0d, %0d legs timed out", l, held),
                     expiry);
        expect_outcome(behind[l], ReasonMalformed, $sformatf("lane %0d, runt behind the timeout",
                                                             l));
        expect_paced(g[l].sent[held-1], behind[l], held, $sformatf(
                     "lane %0d, runt behind a timeout of %0d", l, held));
      end
    end
  endtask

  // legs_next_latency: a four-beat new order sent at once behind groups, a broken sequence and
  // timeouts leaves 20 cycles after its own tlast at the port
  task automatic test_legs_next_latency();
    /*verilator no_inline_task*/
    int timeout = 5;
    mrg_tb_group g[Lanes];
    mrg_tb_sent next[Lanes];
    longint start;
    longint checked_before;
    longint fourth_before;
    int outcomes = 0;
    int waits = 0;

    legs_boot(20000);
    write_leg_timeout(timeout);
    checked_before = port_checked;
    fourth_before = ready_low_fourth;

    // Groups of two, three and four legs, each size on some lane in every round
    for (int round = 0; round < 3; round++) begin
      start = cycle + 10;
      for (int l = 0; l < Lanes; l++) begin
        int count = 2 + (round + l) % 3;
        g[l] = group_of(new_id(), count, l % 4, 0);
        send_group(g[l], start, l);
        next[l] = submit(plain_new(new_id(), l % 4), 0, l);
        outcomes += count + 1;
        waits += 4 * (count - 1);
      end
      for (int l = 0; l < Lanes; l++) begin
        int count = 2 + (round + l) % 3;
        expect_group(g[l], 0, $sformatf("lane %0d, %0d legs", l, count));
        expect_next(g[l].sent[count-1], next[l], count, $sformatf(
                    "lane %0d, new order behind %0d legs", l, count));
      end
    end

    // Broken sequence: legs 0 and 1 of three, then a new order
    start = cycle + 10;
    for (int l = 0; l < Lanes; l++) begin
      g[l] = group_of(new_id(), 3, l % 4, 0);
      g[l].legs[2] = plain_new(new_id(), l % 4);
      send_group(g[l], start, l);
      next[l] = submit(plain_new(new_id(), l % 4), 0, l);
      outcomes += 4;
      waits += 8;
    end
    for (int l = 0; l < Lanes; l++) begin
      expect_group(g[l], ReasonLegSequence, $sformatf("lane %0d, broken after 2 legs", l));
      expect_next(g[l].sent[2], next[l], 3, $sformatf(
                  "lane %0d, new order behind a broken unit of 3", l));
    end

    // Timeouts of one and of three held legs, the new order's first beat in the expiry cycle + 1
    for (int held = 1; held <= 3; held += 2) begin
      longint expiry;
      start = cycle + 10;
      expiry = start + 3 + 4 * (held - 1) + timeout;
      for (int l = 0; l < Lanes; l++) begin
        g[l] = group_of(new_id(), 4, l % 4, 0);
        while (g[l].legs.size() > held) begin
          void'(g[l].legs.pop_back());
          void'(g[l].nbeats.pop_back());
          void'(g[l].bad_keep.pop_back());
        end
        send_group(g[l], start, l);
        next[l] = submit(plain_new(new_id(), l % 4), expiry + 1, l);
        outcomes += held + 1;
        waits += 4 * (held - 1);
      end
      for (int l = 0; l < Lanes; l++) begin
        expect_group(g[l], ReasonLegSequence, $sformatf("lane %0d, %0d legs timed out", l, held),
                     expiry);
        expect_next(g[l].sent[held-1], next[l], held, $sformatf(
                    "lane %0d, new order behind a timeout of %0d", l, held));
      end
    end

    // Every outcome was measured from the port, and the lanes waited at the fourth beats
    wait_cycles(60);
    $display("cycle %0d: port latency checked on %0d outcomes, %0d lane cycles before a fourth beat",
             cycle, port_checked - checked_before, ready_low_fourth - fourth_before);
    if (port_checked - checked_before != outcomes)
      fail("intent", $sformatf("port latency checked on %0d outcomes, the cases have %0d",
                               port_checked - checked_before, outcomes));
    if (ready_low_fourth - fourth_before != waits)
      fail("intent", $sformatf("%0d lane cycles predicted low before a fourth beat, the cases need %0d",
                               ready_low_fourth - fourth_before, waits));
  endtask

  // Groups of two legs, pushed straight into the lanes' sources
  task automatic fill_records(int groups, int account);
    longint accepted = mrg_model_counter(CntGrpAccepted);
    int lane = 0;
    log_outcomes = 0;
    $display("cycle %0d: %0d groups to take the leg records", cycle, groups);
    for (int i = 0; i < groups; i++) begin
      longint unsigned id = new_id();
      for (int j = 0; j < 2; j++)
        ord_src[lane].push(make_frame(leg_msg(j, 2, 0, 0, account, base_instrument, base_price, 1,
                                              id, new_tag())));
      lane = (lane + 1) % Lanes;
    end
    wait_inputs_idle();
    wait_cycles(40);
    log_outcomes = 1;
    counter_delta_expect(CntGrpAccepted, accepted, groups, "groups taking leg records");
  endtask

  // legs_free_list: every leg record taken, GROUP_FULL, and records freed around a commit
  task automatic test_legs_free_list();
    /*verilator no_inline_task*/
    mrg_tb_group g[Lanes];
    mrg_tb_group held[$];
    longint start;
    longint report;

    legs_boot(Build ? 120000 : 60000);

    // Four lanes complete groups in one cycle with records to spare
    start = cycle + 10;
    for (int l = 0; l < Lanes; l++) begin
      g[l] = group_of(new_id(), 2 + l % 3, 0);
      send_group(g[l], start + 4 * (l % 3 == 0 ? 2 : l % 3 == 1 ? 1 : 0), l);
    end
    for (int l = 0; l < Lanes; l++)
      expect_group(g[l], 0, $sformatf("lane %0d completes with the others", l), start + 15);
    for (int l = 0; l < Lanes; l++) held.push_back(g[l]);

    // Take every record but two
    fill_records(LegRecords - Lanes - 2, 0);
    leg_free_expect(0, 2, "two records left");

    // Groups completing on every lane in one cycle: two take the last records
    start = cycle + 10;
    for (int l = 0; l < Lanes; l++) begin
      g[l] = group_of(new_id(), 2, 0);
      send_group(g[l], start, l);
    end
    for (int l = 0; l < Lanes; l++) begin
      expect_group(g[l], l < 2 ? 0 : ReasonGroupFull, $sformatf("lane %0d with two records left",
                                                                 l));
      if (l < 2) held.push_back(g[l]);
    end
    if (Lanes == 1) begin
      g[0] = group_of(new_id(), 3, 0);
      send_group(g[0]);
      expect_group(g[0], 0, "group taking the last record");
      held.push_back(g[0]);
      g[0] = group_of(new_id(), 4, 0);
      send_group(g[0]);
      expect_group(g[0], ReasonGroupFull, "GROUP_FULL with every record taken");
    end

    // LEG_FREE counts a record from the cycle after its commit
    leg_free_expect(after_commits(g[0]), 0, "every record taken");

    // A record freed at merge R is seen by commits from R + 12: C = R + 11 is still full
    for (int late = 0; late <= 1; late++) begin
      mrg_tb_group victim = held.pop_front();
      start = cycle + 20;
      report = start + 7 - 5 - late;
      leg_report(RptCancelled, victim.id, 0, 0, 0, 0, report);
      g[0] = group_of(new_id(), 2, 0);
      send_group(g[0], start);
      expect_group(g[0], late ? 0 : ReasonGroupFull, $sformatf(
                   "group committing in R + %0d of the freeing report", 11 + late), start + 7);
      if (late == 0) begin
        g[0] = group_of(new_id(), 2, 0);
        send_group(g[0]);
        expect_group(g[0], 0, "the freed record taken");
      end
      held.push_back(g[0]);
    end
    leg_free_expect(0, 0, "every record taken again");
    g[0] = group_of(new_id(), 2, 0);
    send_group(g[0]);
    expect_group(g[0], ReasonGroupFull, "GROUP_FULL again");

    // Recovery: release every held group, then groups are accepted again
    foreach (held[i]) leg_report(RptRejected, held[i].id, 0, 0, 0, 8'd1);
    wait_cycles(40);
    for (int l = 0; l < Lanes; l++) begin
      g[l] = group_of(new_id(), 4, 0);
      send_group(g[l], 0, l);
    end
    for (int l = 0; l < Lanes; l++) expect_group(g[l], 0, $sformatf("lane %0d after release", l));
  endtask

  // legs_kill: the kill state at any leg's arrival
  task automatic test_legs_kill();
    /*verilator no_inline_task*/
    mrg_tb_group g;
    mrg_tb_sent sent;
    longint start;

    legs_boot(60000);
    for (int leg = 0; leg < 3; leg++) begin
      g = group_of(new_id(), 3);
      start = cycle + 10;
      kill_pulse[start+3+4*leg] = 1;
      send_group(g, start);
      expect_group(g, ReasonKill, $sformatf("kill_i in the arrival of leg %0d", leg));
    end
    g = group_of(new_id(), 3);
    start = cycle + 10;
    kill_pulse[start+4] = 1;
    kill_pulse[start+6] = 1;
    kill_pulse[start+8] = 1;
    kill_pulse[start+10] = 1;
    send_group(g, start);
    expect_group(g, 0, "kill_i between the arrivals of the legs");
    g = group_of(new_id(), 3);
    set_leg(g, 2, 0, base_instrument, 0, 0);
    start = cycle + 10;
    kill_pulse[start+7] = 1;
    send_group(g, start);
    expect_group(g, ReasonField, "FIELD on leg 2 before KILL at leg 1");
    g = group_of(new_id(), 3);
    g.legs[2] = plain_new(new_id());
    start = cycle + 10;
    kill_pulse[start+7] = 1;
    kill_pulse[start+11] = 1;
    send_group(g, start);
    expect_group(g, ReasonLegSequence, "kill_i during a broken sequence");

    // CTRL.KILL from W + 3, legs on each side of it
    g = group_of(new_id(), 2);
    send_group(g, cycle + 10, 0, 12);
    wait_cycles(12);
    set_kill_reg(1);
    expect_group(g, ReasonKill, "CTRL.KILL set between the legs");
    g = group_of(new_id(), 2);
    send_group(g);
    expect_group(g, ReasonKill, "group under CTRL.KILL");
    set_kill_reg(0);
    g = group_of(new_id(), 2);
    send_group(g);
    expect_group(g, 0, "group after CTRL.KILL cleared");
    set_kill_reg(1);
    order_case(order_of(TypeCancel, 0, 0, base_instrument, 0, 0, g.id), 0,
               "cancel of a group under CTRL.KILL");
    set_kill_reg(0);
  endtask

  // legs_reset: reset with legs held, and accesses in the first cycle after it
  task automatic test_legs_reset();
    /*verilator no_inline_task*/
    mrg_tb_group g;
    mrg_tb_axil_op read_free;
    mrg_tb_sent first_leg;
    mrg_tb_sent second_leg;
    int length;
    longint first;
    longint start;

    legs_boot(80000);
    length = int'(init_done_cycle - leave_cycle);
    write_leg_timeout(300);

    // Two of three legs held, the third mid-message at the reset
    g = group_of(new_id(), 3);
    start = cycle + 10;
    send_group(g, start);
    wait_until(start + 9);
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(4);
    rst_n = 1'b1;
    first = cycle + 1 + length;
    wait_cycles(4);
    $display("cycle %0d: reset with two legs held, first cycle after initialization %0d", cycle,
             first);
    read_free = reg_read_nb(RegLegFree, first);
    first_leg = submit(leg_msg(0, 2, 0, 0, 0, base_instrument, base_price, 10, new_id(),
                               new_tag()), 0, 0);
    second_leg = submit(leg_msg(1, 2, 0, 0, 0, base_instrument, base_price, 10,
                                msg_id(first_leg.received), new_tag()));
    wait_init();
    wait_op(read_free);
    if (read_free.accept_cycle != first)
      fail("intent", $sformatf("LEG_FREE read accepted in %0d, planned %0d",
                               read_free.accept_cycle, first));
    if (read_free.rdata != LegRecords)
      fail("register", $sformatf("LEG_FREE 0x%08h in the first cycle after initialization",
                                 read_free.rdata));
    group_open_expect(first + 5, first + 3, first + 7, "leg 0 taken in the first cycle");
    reg_expect(RegLegTimeout, LegTimeoutReset, "LEG_TIMEOUT after the reset");

    // Leg 0 taken in the first cycle opens a group, and its leg 1 completes it
    begin
      mrg_tb_sent unit[$];
      unit.push_back(first_leg);
      unit.push_back(second_leg);
      expect_unit(unit, ReasonInstrument, "group opened in the first cycle, its instrument cleared",
                  first + 7);
    end
    setup_standard();
    pick_base();

    // The last leg of the lost group is a stray, and new groups run
    begin
      mrg_tb_sent stray = submit(g.legs[2]);
      expect_outcome(stray, ReasonLegSequence, "last leg of the group lost in the reset");
    end
    g = group_of(new_id(), 4);
    send_group(g);
    expect_group(g, 0, "four legs after the reset");

    // LEG_FREE counts the record from the cycle after the commit, C = A + 11 on an idle gate
    leg_free_expect(after_commits(g), LegRecords - 1, "one group since the reset");
  endtask

  // Session or account bucket as the specification runs it
  longint throttle_tat;

  // legs_throttle: buckets at their limit with groups of two to four legs among single orders
  task automatic test_legs_throttle();
    /*verilator no_inline_task*/
    int unsigned interval = 2000;
    int unsigned burst = 6000;
    int conformed;
    int refused;
    int near_edge;

    legs_boot(200000);
    config_session(6, interval, burst);
    config_account(19, 64'd1 << 50, 64'd1 << 50, 64'd1 << 50, 64'd1 << 50);
    config_session(7, 0, 0);
    config_account(20, 64'd1 << 50, 64'd1 << 50, 64'd1 << 50, 64'd1 << 50, interval, burst);

    for (int bucket = 0; bucket < 2; bucket++) begin
      int session = bucket ? 7 : 6;
      int account = bucket ? 20 : 19;
      int reason = bucket ? ReasonThrAccount : ReasonThrSession;
      longint last_arrival = cycle;
      int last_outcomes = 1;
      throttle_tat = 0;
      for (int round = 0; round < 40; round++) begin
        int tokens = round % 5 == 4 ? 1 : 2 + rnd(3);
        longint bucket_edge = throttle_tat + longint'(tokens - 1) * interval - burst;
        longint target = cycle_at_time(bucket_edge) + (round % 3 == 0 ? -1 : round % 3 == 1 ? 0 : 2);
        longint earliest = cycle + 12 + 4 * (tokens - 1);
        longint start;
        longint t;
        int seen;
        longint arrival;
        mrg_tb_group g;
        mrg_tb_sent unit[$];
        bit conform;
        if (earliest < last_arrival + 4 * last_outcomes + 4 * (tokens - 1))
          earliest = last_arrival + 4 * last_outcomes + 4 * (tokens - 1);
        if (target < earliest) target = earliest;
        start = target - 3 - 4 * (tokens - 1);
        if (tokens == 1) begin
          unit.push_back(submit(plain_new(new_id(), account, 0, 10, 0, -1, session), start));
        end else begin
          g = group_of(new_id(), tokens, account, session);
          send_group(g, start);
          unit = g.sent;
        end
        wait_until(target);
        outcome_of(unit[0], seen, arrival);
        begin
          mrg_tb_outcome o = outcome_rec(unit[0]);
          if (o == null) begin
            fail("intent", $sformatf("bucket %0d round %0d: no outcome", bucket, round));
            continue;
          end
          arrival = o.unit_arrival;
        end
        t = time_at(arrival);
        conform = throttle_tat + longint'(tokens - 1) * interval <= t + burst;
        if (arrival - cycle_at_time(bucket_edge) >= -1 && arrival - cycle_at_time(bucket_edge) <= 0) near_edge++;
        expect_unit(unit, conform ? 0 : reason, $sformatf(
                    "%s bucket, %0d tokens at t %0d, TAT %0d", bucket ? "account" : "session",
                    tokens, t, throttle_tat));
        if (conform) begin
          throttle_tat = (throttle_tat > t ? throttle_tat : t) + longint'(tokens) * interval;
          conformed++;
        end else begin
          refused++;
        end
        last_arrival = arrival;
        last_outcomes = tokens;
      end
    end
    $display("cycle %0d: throttle rounds: %0d conformed, %0d refused, %0d at the edge", cycle,
             conformed, refused, near_edge);
    if (conformed == 0 || refused == 0 || near_edge < 10)
      fail("intent", "the rounds did not reach both sides of the bucket limit");

    // Mixed traffic on a throttled session with groups
    foreach (strategy[l]) begin
      strategy[l].pct_group = 30;
      strategy[l].setup.session_list.delete();
      strategy[l].setup.session_list.push_back(3);
    end
    exchange.enabled = 1;
    start_traffic(plus_orders(1500), 80, 200, 30);
    wait_traffic();
  endtask

  // legs_lanes_large: one account, one ID and four groups across lanes in one cycle
  task automatic test_legs_lanes_large();
    /*verilator no_inline_task*/
    int f = scaled(45);
    int account = 21;
    mrg_tb_group g;
    mrg_tb_group other;
    mrg_tb_group fours[Lanes];
    mrg_tb_sent single[Lanes];
    longint start;
    longint unsigned x;

    need_large();
    legs_boot(80000);
    flat_instrument(f);

    // A group and single orders on one account in one cycle: lane order decides
    for (int group_lane = 0; group_lane < Lanes; group_lane++) begin
      account = 21 + group_lane;
      config_account(account, 1_000_000, 1_000_000, 64'd1 << 50, 64'd1 << 50);
      start = cycle + 24;
      g = group_of(new_id(), 2, account);
      set_leg(g, 0, 0, f, 1000, 300);
      set_leg(g, 1, 0, f, 1000, 300);
      send_group(g, start - 4, group_lane);
      for (int l = 0; l < Lanes; l++)
        if (l != group_lane) single[l] = submit(plain_new(new_id(), account, 0, 300, 1000, f), start,
                                                l);
      begin
        longint used = 0;
        for (int l = 0; l < Lanes; l++) begin
          longint amount = l == group_lane ? 600_000 : 300_000;
          int reason = used + amount <= 1_000_000 ? 0 : ReasonOpenBuy;
          if (reason == 0) used += amount;
          if (l == group_lane) expect_group(g, reason, $sformatf("group on lane %0d", l), start + 3);
          else expect_outcome(single[l], reason, $sformatf("single order on lane %0d beside the group on lane %0d", l, group_lane));
        end
      end
    end

    // Two groups with one ID on two lanes in one cycle, and a single order beside them
    for (int pair = 0; pair < 3; pair++) begin
      x = new_id();
      start = cycle + 24;
      g = group_of(x, 2 + pair, 0);
      other = group_of(x, 4 - pair, 1);
      send_group(g, start - 4 * (1 + pair), pair);
      send_group(other, start - 4 * (3 - pair), 3);
      if (pair < 2) single[pair+1] = submit(plain_new(x, 2), start, pair + 1);
      expect_group(g, 0, $sformatf("ID on lane %0d", pair), start + 3);
      if (pair < 2)
        expect_outcome(single[pair+1], ReasonDuplicate, $sformatf(
                       "single order with the ID on lane %0d, same cycle", pair + 1));
      expect_group(other, ReasonDuplicate, "same ID on lane 3", start + 3);
    end
    x = new_id();
    start = cycle + 24;
    g = group_of(x, 3, 0);
    other = group_of(x, 2, 1);
    send_group(g, start - 8, 2);
    send_group(other, start - 3, 1);
    expect_group(g, 0, "ID completing a cycle earlier on the higher lane", start + 3);
    expect_group(other, ReasonDuplicate, "ID completing a cycle later on the lower lane",
                 start + 4);

    // Four groups complete in one cycle
    start = cycle + 24;
    for (int l = 0; l < Lanes; l++) begin
      fours[l] = group_of(new_id(), 4, l);
      send_group(fours[l], start, l);
    end
    for (int l = 0; l < Lanes; l++)
      expect_group(fours[l], 0, $sformatf("lane %0d, four groups in one cycle", l), start + 15);
  endtask

  // legs_random: groups among single orders, cancels, replaces, reports and market data
  task automatic test_legs_random();
    /*verilator no_inline_task*/
    longint orders = plus_orders(5000);
    longint groups = 0;
    longint broken = 0;
    cycle_limit = 80 * orders + 80000;
    strict_latency = 0;
    expect_credit_lows = 1;
    log_outcomes = 0;
    group_counters = 1;
    boot();
    setup_standard();
    write_leg_timeout(8 + rnd(40));
    foreach (strategy[l]) begin
      strategy[l].pct_group = 20;
      strategy[l].pct_group_break = 10;
      strategy[l].pct_field = 2;
      strategy[l].pct_malformed = 2;
      strategy[l].pct_outside = 10;
    end
    foreach (feed[m]) feed[m].pct_malformed = 2;
    exchange.per_mille_unknown = 10;
    exchange.per_mille_unexpected = 10;
    exchange.latency_min = 1 + rnd(20);
    exchange.latency_max = exchange.latency_min + rnd(300);
    start_traffic(orders, 60 + rnd(40), orders, 30 + rnd(50));
    while (orders_left > 0) begin
      wait_cycles(200 + rnd(400));
      case (rnd(6))
        0: for (int i = 0; i < 3; i++) kill_pulse[cycle+2+rnd(30)] = 1;
        1: reg_write(RegLegTimeout, 4 + rnd(60));
        2, 3:
        foreach (ord_ready[l]) begin
          ord_ready[l].ready_pct = chance(40) ? 100 : 20 + rnd(80);
          rej_ready[l].ready_pct = chance(40) ? 100 : 20 + rnd(80);
        end
        4: time_offset += rnd(20000);
        default: order_rate_pct = 40 + rnd(61);
      endcase
    end
    wait_traffic();
    foreach (strategy[l]) begin
      groups += strategy[l].groups_started;
      broken += strategy[l].groups_broken;
    end
    $display("cycle %0d: %0d groups started, %0d sent broken, %0d held legs scored", cycle, groups,
             broken, held_legs);
    if (groups == 0 || mrg_model_counter(CntGrpAccepted) == 0 ||
        mrg_model_counter(CntGrpBroken) == 0)
      fail("intent", "the random traffic accepted or broke no group");
  endtask

  // legs_throughput_large: every lane at full rate with groups, latency of every outcome
  task automatic test_legs_throughput_large();
    /*verilator no_inline_task*/
    longint orders = plus_orders(40000);
    longint first_cycle;
    longint arrivals_before;
    longint hold_before;

    need_large();
    cycle_limit = 12 * orders / Lanes + 120000;
    log_outcomes = 0;
    group_counters = 1;
    boot();
    setup_standard();
    foreach (strategy[l]) strategy[l].pct_group = 15;
    exchange.enabled = 1;
    exchange.pct_filler = 100;
    exchange.latency_min = 20;
    exchange.latency_max = 400;
    first_cycle = cycle;
    arrivals_before = orders_in;
    hold_before = group_hold_cycles;
    start_traffic(orders, 100, 64'd1 << 40, 100);
    while (orders_left > 0) @(negedge clk);
    md_left = 0;
    exchange.pct_filler = 0;
    wait_inputs_idle();
    $display("cycle %0d: %0d messages in %0d cycles, %0.3f per cycle on %0d lanes", cycle,
             orders_in - arrivals_before, cycle - first_cycle,
             real'(orders_in - arrivals_before) / real'(cycle - first_cycle), Lanes);
    $display("cycle %0d: %0d held legs; groups held ingress for %0d lane cycles, %0.2f%% of the run",
             cycle, held_legs, group_hold_cycles - hold_before,
             100.0 * real'(group_hold_cycles - hold_before) / real'((cycle - first_cycle) * Lanes));
    if (held_legs == 0) fail("intent", "no group in the throughput run");

    // Wait for a group left open at the end of the traffic to time out. Its unit then commits
    // before its outcomes leave, so the drain lets it count before the final counter reads.
    while (mrg_model_group_open(cycle - 1) != 0) @(negedge clk);
    $display("cycle %0d: no group open", cycle);
  endtask

  function automatic bit known_legs_test(string name);
    string both[] = '{
        "legs_registers", "legs_band", "legs_reasons", "legs_release", "legs_reports",
        "legs_sequence", "legs_timeout_backpressure", "legs_pacing", "legs_free_list", "legs_kill",
        "legs_reset", "legs_throttle", "legs_random", "legs_leg_checks", "legs_release_limits",
        "legs_group_replace", "legs_report_commit", "legs_sequence_four", "legs_timeout_paused",
        "legs_kill_middle", "legs_rate", "legs_timeout_exact", "legs_group_full",
        "legs_reset_records", "legs_init", "legs_stray", "legs_report_race",
        "legs_next_latency"
    };
    string large_only[] = '{"legs_lanes_large", "legs_throughput_large"};
    string base = base_name(name);
    foreach (large_only[i]) if (large_only[i] == name) return 1;
    if (base != name && !Build) return 0;
    foreach (both[i]) if (both[i] == base) return 1;
    return 0;
  endfunction

  initial begin : run_legs
    wait (test_started);
    case (base_test)
      "legs_registers": test_legs_registers();
      "legs_band": test_legs_band();
      "legs_reasons": test_legs_reasons();
      "legs_release": test_legs_release();
      "legs_reports": test_legs_reports();
      "legs_sequence": test_legs_sequence();
      "legs_timeout_backpressure": test_legs_timeout_backpressure();
      "legs_pacing": test_legs_pacing();
      "legs_next_latency": test_legs_next_latency();
      "legs_free_list": test_legs_free_list();
      "legs_kill": test_legs_kill();
      "legs_reset": test_legs_reset();
      "legs_throttle": test_legs_throttle();
      "legs_random": test_legs_random();
      "legs_init": test_legs_init();
      "legs_stray": test_legs_stray();
      "legs_leg_checks": test_legs_leg_checks();
      "legs_release_limits": test_legs_release_limits();
      "legs_group_replace": test_legs_group_replace();
      "legs_report_commit": test_legs_report_commit();
      "legs_report_race": test_legs_report_race();
      "legs_sequence_four": test_legs_sequence_four();
      "legs_timeout_paused": test_legs_timeout_paused();
      "legs_kill_middle": test_legs_kill_middle();
      "legs_rate": test_legs_rate();
      "legs_timeout_exact": test_legs_timeout_exact();
      "legs_group_full": test_legs_group_full();
      "legs_reset_records": test_legs_reset_records();
      default:
      case (test_name)
        "legs_lanes_large": test_legs_lanes_large();
        "legs_throughput_large": test_legs_throughput_large();
        default: ;
      endcase
    endcase
    if (known_legs_test(test_name)) test_done = 1;
  end

  // legs_init: LEG_FREE reads 0 while STATUS.INIT_DONE is clear and the build's count once it is
  // set. INIT_DONE only rises, so a LEG_FREE read is checked against the STATUS reads around it.
  task automatic test_legs_init();
    /*verilator no_inline_task*/
    mrg_tb_axil_op status_reads[$];
    mrg_tb_axil_op free_reads[$];
    longint release_cycle;
    longint clear_until = -1;
    longint set_from = -1;
    int reads_before = 0;
    int late_before = 0;
    int reads_after = 0;

    cycle_limit = Build ? 60000 : 20000;
    exchange.enabled = 0;
    group_counters = 1;
    apply_reset(8);
    release_cycle = cycle;
    $display("cycle %0d: reading STATUS and LEG_FREE through the initialization", cycle);

    // Read both registers in pairs until the initialization ends, and a few pairs after
    while (!init_done) begin
      status_reads.push_back(reg_read_nb(RegStatus));
      free_reads.push_back(reg_read_nb(RegLegFree));
      wait_cycles(29);
    end
    $display("cycle %0d: initialization done, %0d cycles after reset", cycle,
             init_done_cycle - leave_cycle);
    for (int i = 0; i < 4; i++) begin
      status_reads.push_back(reg_read_nb(RegStatus));
      free_reads.push_back(reg_read_nb(RegLegFree));
    end
    wait_axil_idle();

    // Find the last read that saw INIT_DONE clear and the first that saw it set
    foreach (status_reads[i]) begin
      longint at;
      at = status_reads[i].accept_cycle;
      if (status_reads[i].rdata[0]) begin
        if (set_from < 0 || at < set_from) set_from = at;
      end else if (at > clear_until) begin
        clear_until = at;
      end
    end
    if (clear_until < 0 || set_from < 0 || clear_until >= set_from)
      fail("register", $sformatf("INIT_DONE read clear until %0d and set from %0d", clear_until,
                                 set_from));

    // Check each LEG_FREE read against the state on either side of it
    foreach (free_reads[i]) begin
      longint at;
      int unsigned value;
      at = free_reads[i].accept_cycle;
      value = free_reads[i].rdata;
      if (at <= clear_until) begin
        reads_before++;
        if (at > release_cycle + LegRecords + 2) late_before++;
        if (value != 0)
          fail("register", $sformatf("LEG_FREE read %0d in %0d, INIT_DONE still clear in %0d",
                                     value, at, clear_until));
      end else if (at >= set_from) begin
        reads_after++;
        if (value != LegRecords)
          fail("register", $sformatf(
               "LEG_FREE read %0d in %0d, INIT_DONE set from %0d, expected %0d", value, at,
               set_from, LegRecords));
      end else if (value != 0 && value != LegRecords) begin
        fail("register", $sformatf("LEG_FREE read %0d in %0d, as INIT_DONE rose", value, at));
      end
    end
    $display("cycle %0d: INIT_DONE clear until %0d, set from %0d, LEG_FREE read %0d and %0d times",
             cycle, clear_until, set_from, reads_before, reads_after);

    // The reads must cover the cycles after the leg records are swept and before INIT_DONE
    if (late_before == 0 || reads_after == 0)
      fail("intent", $sformatf(
           "%0d LEG_FREE reads after the leg sweep and before INIT_DONE, %0d after", late_before,
           reads_after));
  endtask

  // legs_stray: a leg other than leg 0 on an idle lane is a broken-sequence unit of one message
  // and counts in GRP_BROKEN
  task automatic test_legs_stray();
    /*verilator no_inline_task*/
    int counters[] = '{CntOrdRejected, CntGrpRejected, CntGrpBroken, CntGrpTimeout,
                       CntRejectBase + ReasonLegSequence};
    int deltas[] = '{2, 0, 2, 0, 2};
    longint unsigned start_values[$];
    mrg_tb_sent sent[2];

    legs_boot(20000);
    foreach (counters[i]) begin
      longint unsigned value;
      read_counter(counters[i], value);
      start_values.push_back(value);
    end

    // Leg 1 of two and leg 3 of four, each on an idle lane
    sent[0] = submit(leg_msg(1, 2, 0, 0, 0, base_instrument, base_price, 10, new_id(), new_tag()));
    expect_outcome(sent[0], ReasonLegSequence, "stray leg 1 of 2");
    sent[1] = submit(leg_msg(3, 4, 1, 0, 0, base_instrument, base_price, 10, new_id(), new_tag()));
    expect_outcome(sent[1], ReasonLegSequence, "stray leg 3 of 4");
    wait_cycles(30);

    foreach (counters[i]) begin
      longint unsigned value;
      read_counter(counters[i], value);
      if (value - start_values[i] != longint'(deltas[i]))
        fail("counter", $sformatf("%s moved by %0d after two stray legs, expected %0d",
                                  counter_name(counters[i]), value - start_values[i], deltas[i]));
      else
        $display("cycle %0d: %s moved by %0d after two stray legs", cycle,
                 counter_name(counters[i]), value - start_values[i]);
    end
  endtask

  // Hits of a cover point so far, by its label
  function automatic longint cover_count(string label);
    for (int i = 0; i < $size(u_cover.point_name); i++)
      if (u_cover.point_name[i] == label) return u_cover.count[i];
    fail("intent", $sformatf("no cover point %s", label));
    return 0;
  endfunction

  // A cover point hit since the count taken before the case, once the outcomes have left
  task automatic cover_expect(string label, longint previous, string what);
    wait_cycles(40);
    if (cover_count(label) <= previous) fail("intent", $sformatf("%s: %s not hit", what, label));
    else $display("cycle %0d: %s: %s hit", cycle, what, label);
  endtask

  // A counter as the design reads it, against the model in the cycle of the read
  task automatic counter_read_expect(int index, string what);
    longint expected;
    score_counter(index, what, expected);
  endtask

  // legs_leg_checks: every lane check failing on one leg alone, at every leg position
  task automatic test_legs_leg_checks();
    /*verilator no_inline_task*/
    string names[] = '{
        "INSTRUMENT", "RESTRICTED", "PRICE_BAND above", "PRICE_BAND below",
        "PRICE_BAND without a band", "MAX_QTY", "MAX_NOTIONAL", "FIELD instrument",
        "FIELD price zero", "FIELD quantity zero", "MALFORMED tkeep", "KILL"
    };
    int reasons[] = '{
        ReasonInstrument, ReasonRestricted, ReasonPriceBand, ReasonPriceBand, ReasonPriceBand,
        ReasonMaxQty, ReasonMaxNotional, ReasonField, ReasonField, ReasonField, ReasonMalformed,
        ReasonKill
    };
    int notional_ins = scaled(43);
    int ins[4];
    int cases = 0;
    mrg_tb_group g;
    longint start;

    legs_boot(120000);
    config_instrument(notional_ins, 1, 0, 2, 100, 1_000_000, 1_000_000);
    trade_and_wait(notional_ins, 10000);
    for (int j = 0; j < 4; j++) ins[j] = setup.traded[j];

    for (int n = 2; n <= 4; n++) begin
      for (int bad = 0; bad < n; bad++) begin
        foreach (names[check]) begin
          int own = ins[bad];
          g = group_of(new_id(), n);
          for (int j = 0; j < n; j++) set_leg(g, j, j % 2, ins[j], 0, 5 + j);
          case (check)
            0: set_leg(g, bad, bad % 2, scaled(41), 6000);
            1: set_leg(g, bad, bad % 2, scaled(40));
            2: set_leg(g, bad, bad % 2, own, band_high[own] + 1);
            3: begin
              if (band_low[own] == 0) continue;
              set_leg(g, bad, bad % 2, own, band_low[own] - 1);
            end
            4: set_leg(g, bad, bad % 2, scaled(42), 1000);
            5: set_leg(g, bad, bad % 2, own, 0, setup.instrument_records[own].max_qty + 1);
            6: set_leg(g, bad, bad % 2, notional_ins, 0, 2);
            7: set_leg(g, bad, bad % 2, Instruments, 1000);
            8: g.legs[bad][95:64] = 0;
            9: set_leg(g, bad, bad % 2, own, 0, 0);
            10: g.bad_keep[bad] = 1 + bad % 3;
            default: ;
          endcase
          start = cycle + 24;
          if (check == 11) kill_pulse[start+3+4*bad] = 1;
          send_group(g, start);
          expect_group(g, reasons[check], $sformatf("%s on leg %0d of %0d alone", names[check], bad,
                                                    n), start + 3 + 4 * (n - 1));
          cases++;
        end
      end
    end
    if (cases < 100) fail("intent", $sformatf("only %0d cases ran", cases));

    // Account out of range on every leg
    g = group_of(new_id(), 3, Accounts);
    start = cycle + 24;
    send_group(g, start);
    expect_group(g, ReasonField, "FIELD account on every leg", start + 11);
  endtask

  // Orders at 1,000 a unit against the limit the design should have left: the room is accepted
  // and one unit more is refused. The exchange then cancels the probe, so the account is as before.
  task automatic probe_limit(int account, int instrument, bit sell, longint limit, longint open,
                             string what);
    longint room = (limit - open) / 1000;
    longint unsigned probe = new_id();
    string side = sell ? "open-sell" : "open-buy";
    if (room > 0)
      order_case(plain_new(probe, account, sell, uint_t'(room), 1000, instrument), 0, $sformatf(
                 "%s: %0d units up to the %s limit", what, room, side));
    order_case(plain_new(new_id(), account, sell, 1, 1000, instrument),
               sell ? ReasonOpenSell : ReasonOpenBuy, $sformatf("%s: one unit over the %s limit",
                                                               what, side));
    if (room > 0) begin
      send_report(report_of(RptCancelled, probe));
      wait_cycles(30);
    end
  endtask

  task automatic release_step(int account, int instrument, longint buy_limit, longint sell_limit,
                              longint open_buy, longint open_sell, longint position, string what);
    exposure_expect(account, open_buy, open_sell, position, what);
    probe_limit(account, instrument, 0, buy_limit, open_buy, what);
    probe_limit(account, instrument, 1, sell_limit, open_sell, what);
  endtask

  // legs_release_limits: every release of a fill or cancel probed at the limits it leaves
  task automatic test_legs_release_limits();
    /*verilator no_inline_task*/
    int f = scaled(45);
    int h = scaled(46);
    int account = 27;
    longint buy_limit = 200_000;
    longint sell_limit = 150_000;
    longint open_buy;
    longint open_sell;
    longint position;
    longint previous_unexpected;
    longint previous_unknown;
    longint covered = cover_count("cp_legs_release");
    longint unsigned id;
    mrg_tb_group g;

    legs_boot(160000);
    flat_instrument(f);
    config_instrument(h, 1, 0, 2, 2, 100000, 64'd1 << 50);
    repeat (3) trade_and_wait(h, 1000);
    config_account(account, buy_limit, sell_limit, 64'd1 << 50, 64'd1 << 50);
    config_account(account + 1, buy_limit, sell_limit, 64'd1 << 50, 64'd1 << 50);

    // Buy 100 of f (u = 1,000), sell 50 of h (u = 2,000), buy 40 of h
    id = new_id();
    g = group_of(id, 3, account);
    set_leg(g, 0, 0, f, 1000, 100);
    set_leg(g, 1, 1, h, 1000, 50);
    set_leg(g, 2, 0, h, 1000, 40);
    send_group(g);
    expect_group(g, 0, "three legs on two sides");
    open_buy = 180_000;
    open_sell = 100_000;
    position = 0;
    release_step(account, f, buy_limit, sell_limit, open_buy, open_sell, position, "accepted");

    previous_unexpected = mrg_model_counter(CntRptUnexpected);
    leg_report(RptPartial, id, 0, 1001, 80);
    open_buy -= 80_000;
    position += 80 * 1001;
    release_step(account, f, buy_limit, sell_limit, open_buy, open_sell, position,
                 "partial fill of 80 of 100 on leg 0");
    leg_report(RptPartial, id, 0, 999, 30);
    open_buy -= 20_000;
    position += 30 * 999;
    release_step(account, f, buy_limit, sell_limit, open_buy, open_sell, position,
                 "partial fill of 30 with 20 left on leg 0");
    leg_report(RptFull, id, 0, 1000, 5);
    position += 5 * 1000;
    release_step(account, f, buy_limit, sell_limit, open_buy, open_sell, position,
                 "full fill of 5 with nothing left on leg 0");
    leg_report(RptPartial, id, 0, 1000, 1);
    release_step(account, f, buy_limit, sell_limit, open_buy, open_sell, position,
                 "fill on leg 0 once done");
    leg_report(RptFull, id, 1, 1000, 30);
    open_sell -= 100_000;
    position -= 30 * 1000 * 2;
    release_step(account, f, buy_limit, sell_limit, open_buy, open_sell, position,
                 "full fill of 30 of 50 on leg 1");
    leg_report(RptPartial, id, 3, 1000, 1);
    release_step(account, f, buy_limit, sell_limit, open_buy, open_sell, position,
                 "fill on leg 3 of three");
    leg_report(RptPartial, id, 2, 1002, 10);
    open_buy -= 20_000;
    position += 10 * 1002 * 2;
    release_step(account, f, buy_limit, sell_limit, open_buy, open_sell, position,
                 "partial fill of 10 of 40 on leg 2");
    leg_report(RptPartial, id, 2, 1000, 45);
    open_buy -= 60_000;
    position += 45 * 1000 * 2;
    release_step(account, f, buy_limit, sell_limit, open_buy, open_sell, position,
                 "partial fill of 45 with 30 left on leg 2");
    counter_delta_expect(CntRptUnexpected, previous_unexpected, 2, "fills on a done or missing leg");
    counter_read_expect(CntRptUnexpected, "fills on a done or missing leg");

    // The full fill of leg 2 at zero closes the group
    previous_unknown = mrg_model_counter(CntRptUnknown);
    leg_report(RptFull, id, 2, 1000, 2);
    position += 2 * 1000 * 2;
    release_step(account, f, buy_limit, sell_limit, open_buy, open_sell, position,
                 "full fill of 2 on leg 2 at zero, group closed");
    leg_report(RptPartial, id, 1, 1000, 1);
    wait_cycles(30);
    counter_delta_expect(CntRptUnknown, previous_unknown, 1, "fill after the group closed");
    counter_read_expect(CntRptUnknown, "fill after the group closed");

    // Cancel of a four-leg group with legs partly filled, one leg done and one overfilled
    account++;
    id = new_id();
    g = group_of(id, 4, account);
    set_leg(g, 0, 0, f, 1000, 100);
    set_leg(g, 1, 1, f, 1000, 60);
    set_leg(g, 2, 0, h, 1000, 30);
    set_leg(g, 3, 1, h, 1000, 20);
    send_group(g);
    expect_group(g, 0, "four legs to cancel");
    open_buy = 160_000;
    open_sell = 100_000;
    position = 0;
    leg_report(RptAck, id);
    release_step(account, f, buy_limit, sell_limit, open_buy, open_sell, position, "acknowledged");
    leg_report(RptPartial, id, 0, 1000, 40);
    open_buy -= 40_000;
    position += 40_000;
    release_step(account, f, buy_limit, sell_limit, open_buy, open_sell, position,
                 "partial fill of 40 of 100 on leg 0");
    leg_report(RptFull, id, 3, 1000, 10);
    open_sell -= 40_000;
    position -= 20_000;
    release_step(account, f, buy_limit, sell_limit, open_buy, open_sell, position,
                 "full fill of 10 of 20 on leg 3");
    leg_report(RptPartial, id, 1, 1000, 70);
    open_sell -= 60_000;
    position -= 70_000;
    release_step(account, f, buy_limit, sell_limit, open_buy, open_sell, position,
                 "partial fill of 70 with 60 left on leg 1");
    order_case(order_of(TypeCancel, 0, account, f, 0, 0, id), 0, "cancel of the group");
    order_case(order_of(TypeCancel, 0, account, f, 0, 0, id), ReasonPending, "second cancel");
    leg_report(RptPartial, id, 2, 1000, 10);
    open_buy -= 20_000;
    position += 20_000;
    release_step(account, f, buy_limit, sell_limit, open_buy, open_sell, position,
                 "fill of 10 of 30 on leg 2 with the cancel pending");
    leg_report(RptCancelled, id);
    open_buy = 0;
    open_sell = 0;
    release_step(account, f, buy_limit, sell_limit, open_buy, open_sell, position,
                 "cancelled, legs 0 and 2 released");
    cover_expect("cp_legs_release", covered, "overfills and short full fills");
  endtask

  // legs_group_replace: a replace of a group, checked without MISMATCH, PENDING, BUSY or
  // exposure, taking no token and changing nothing
  task automatic test_legs_group_replace();
    /*verilator no_inline_task*/
    int f = scaled(45);
    int notional_ins = scaled(43);
    int account = 25;
    int throttled = 26;
    longint covered = cover_count("cp_reject_group_replace");
    longint previous_applied;
    longint previous_unexpected;
    longint unsigned id;
    longint start;
    mrg_tb_group g;
    mrg_tb_sent sent;

    legs_boot(120000);
    flat_instrument(f);
    config_instrument(notional_ins, 1, 0, 2, 100, 1_000_000, 1_000_000);
    trade_and_wait(notional_ins, 10000);
    config_account(account, 30_000, 64'd1 << 50, 64'd1 << 50, 64'd1 << 50);
    config_account(throttled, 64'd1 << 50, 64'd1 << 50, 64'd1 << 50, 64'd1 << 50, 1_000_000,
                   3_000_000);
    config_session(9, 1_000_000, 3_000_000);

    id = new_id();
    g = group_of(id, 2, account);
    set_leg(g, 0, 0, f, 1000, 10);
    set_leg(g, 1, 0, f, 1000, 10);
    send_group(g);
    expect_group(g, 0, "two buy legs of 10,000");

    // Lane checks of the replace come before GROUP_REPLACE
    order_case(order_of(TypeReplace, 0, account, f, 1000, 10, id), ReasonGroupReplace,
               "replace of the group");
    order_case(order_of(TypeReplace, 0, account, f, 1000, 10, id), ReasonMalformed,
               "replace of the group in three beats", 0, 3);
    order_case(order_of(TypeReplace, 0, account, f, 1000, 10, id, Sessions), ReasonField,
               "replace of the group, session out of range");
    order_case(order_of(TypeReplace, 0, account, f, 0, 10, id), ReasonField,
               "replace of the group, price zero");
    order_case(order_of(TypeReplace, 0, account, f, 1000, 0, id), ReasonField,
               "replace of the group, quantity zero");
    order_case(order_of(TypeReplace, 0, account, Instruments, 1000, 10, id), ReasonField,
               "replace of the group, instrument out of range");
    order_case(order_of(TypeReplace, 0, account, scaled(41), 6000, 10, id), ReasonInstrument,
               "replace of the group on an instrument not valid");
    order_case(order_of(TypeReplace, 0, account, scaled(40), mid_price(scaled(40)), 10, id),
               ReasonRestricted, "replace of the group on a restricted instrument");
    order_case(order_of(TypeReplace, 0, account, scaled(42), 1000, 10, id), ReasonPriceBand,
               "replace of the group on an instrument without a band");
    order_case(order_of(TypeReplace, 0, account, f, band_high[f] + 1, 10, id), ReasonPriceBand,
               "replace of the group above the band");
    order_case(order_of(TypeReplace, 0, account, f, 1000, 100_001, id), ReasonMaxQty,
               "replace of the group above the maximum quantity");
    order_case(order_of(TypeReplace, 0, account, notional_ins, mid_price(notional_ins), 2, id),
               ReasonMaxNotional, "replace of the group above the maximum notional");
    start = cycle + 24;
    kill_pulse[start+3] = 1;
    order_case(order_of(TypeReplace, 0, account, f, 1000, 10, id), ReasonKill,
               "replace of the group with kill_i in its arrival", start);

    // MISMATCH, exposure and BUSY are not checked
    order_case(order_of(TypeReplace, 1, 5, setup.traded[1], mid_price(setup.traded[1]), 10, id),
               ReasonGroupReplace, "replace of the group, other side, account and instrument");
    order_case(order_of(TypeReplace, 0, account, f, 1000, 90_000, id), ReasonGroupReplace,
               "replace of the group far above the open-buy limit");
    start = cycle + 24;
    leg_report(RptPartial, id, 0, 1000, 1, 0, start);
    sent = submit(order_of(TypeReplace, 0, account, f, 1000, 10, id), start);
    expect_outcome(sent, ReasonGroupReplace, "replace of the group with a fill in its BUSY window");

    // The throttles are checked with one token and none is taken
    for (int bucket = 0; bucket < 2; bucket++) begin
      int session = bucket ? 0 : 9;
      int owner = bucket ? throttled : 0;
      int reason = bucket ? ReasonThrAccount : ReasonThrSession;
      string name = bucket ? "account" : "session";
      mrg_tb_group t = group_of(new_id(), 2, owner, session);
      send_group(t);
      expect_group(t, 0, $sformatf("group taking two of three %s tokens", name));
      order_case(order_of(TypeReplace, 0, owner, base_instrument, base_price, 10, t.id, session),
                 ReasonGroupReplace, $sformatf("replace of the group, one %s token left", name));
      order_case(plain_new(new_id(), owner, 0, 10, 0, -1, session), 0, $sformatf(
                 "order taking the last %s token", name));
      order_case(plain_new(new_id(), owner, 0, 10, 0, -1, session), 0, $sformatf(
                 "order conforming because the replace took no %s token", name));
      order_case(plain_new(new_id(), owner, 0, 10, 0, -1, session), reason, $sformatf(
                 "order with the %s bucket empty", name));
      order_case(order_of(TypeReplace, 0, owner, base_instrument, base_price, 10, t.id, session),
                 reason, $sformatf("replace of the group with the %s bucket empty", name));
    end

    // The group is unchanged: a fill applies, replaced and rejected-replace reports are
    // unexpected, and the reservation is what the legs left
    previous_applied = mrg_model_counter(CntRptApplied);
    previous_unexpected = mrg_model_counter(CntRptUnexpected);
    leg_report(RptPartial, id, 1, 1000, 4);
    leg_report(RptReplaced, id);
    leg_report(RptRejected, id, 0, 0, 0, 8'd3);
    exposure_expect(account, 15_000, 0, 5_000, "group after the replaces, fills of 1 and 4");
    counter_delta_expect(CntRptApplied, previous_applied, 1, "fill after the replaces");
    counter_delta_expect(CntRptUnexpected, previous_unexpected, 2,
                         "replaced and rejected-replace reports on a group");
    counter_read_expect(CntRptApplied, "fill after the replaces");
    counter_read_expect(CntRptUnexpected, "replaced and rejected-replace reports on a group");
    probe_limit(account, f, 0, 30_000, 15_000, "group after the replaces");

    // Once the group has closed its ID is unknown
    leg_report(RptCancelled, id);
    wait_cycles(30);
    order_case(order_of(TypeReplace, 0, account, f, 1000, 10, id), ReasonUnknown,
               "replace of the closed group");

    // A replace that commits before the group finds no order, one right after it finds the group
    if (Lanes > 1) begin
      for (int same = 0; same <= 1; same++) begin
        mrg_tb_group t = group_of(new_id(), 2);
        start = cycle + 24;
        send_group(t, start);
        sent = submit(order_of(TypeReplace, 0, 0, base_instrument, base_price, 10, t.id),
                      start + 3 + same, 1);
        expect_group(t, 0, "group beside a replace on lane 1", start + 7);
        expect_outcome(sent, same ? ReasonGroupReplace : ReasonUnknown, same ?
                       "replace on lane 1 in the cycle of the last leg" :
                       "replace on lane 1 a cycle before the last leg");
        leg_report(RptCancelled, t.id);
      end
    end
    cover_expect("cp_reject_group_replace", covered, "replaces of a group");
  endtask

  // legs_report_commit: reports whose commit falls just before, in and just after the group's
  task automatic test_legs_report_commit();
    /*verilator no_inline_task*/
    mrg_tb_group g;
    longint start;
    longint previous_unknown;
    longint previous_applied;

    legs_boot(60000);

    // Legs end in start + 3 and start + 7, so the group commits in C = start + 18. A report whose
    // last beat is in start + 7 + delta commits in C + delta.
    for (int delta = -3; delta <= 3; delta++) begin
      string what = $sformatf("fill committing in C %s %0d", delta < 0 ? "-" : "+",
                              delta < 0 ? -delta : delta);
      g = group_of(new_id(), 2);
      start = cycle + 24;
      send_group(g, start);
      previous_unknown = mrg_model_counter(CntRptUnknown);
      previous_applied = mrg_model_counter(CntRptApplied);
      leg_report(RptPartial, g.id, 1, 1000, 1, 0, start + 4 + delta);
      expect_group(g, 0, what, start + 7);
      wait_cycles(40);
      counter_delta_expect(CntRptUnknown, previous_unknown, delta <= 0, what);
      counter_delta_expect(CntRptApplied, previous_applied, delta > 0, what);
      counter_read_expect(CntRptUnknown, what);
      counter_read_expect(CntRptApplied, what);
      leg_report(RptCancelled, g.id);
      wait_cycles(30);
    end

    // Fills on every report lane in one cycle merge one cycle apart and commit in C - 1 to C + 2
    if (ReportLanes > 1) begin
      g = group_of(new_id(), 2);
      start = cycle + 24;
      send_group(g, start);
      previous_unknown = mrg_model_counter(CntRptUnknown);
      previous_applied = mrg_model_counter(CntRptApplied);
      for (int p = 0; p < ReportLanes; p++) leg_report(RptPartial, g.id, p % 2, 1000, 1, 0,
                                                       start + 3, p);
      expect_group(g, 0, "fills on every report lane around the commit", start + 7);
      wait_cycles(40);
      counter_delta_expect(CntRptUnknown, previous_unknown, 2, "fills committing in C - 1 and C");
      counter_delta_expect(CntRptApplied, previous_applied, ReportLanes - 2,
                           "fills committing after C");
      counter_read_expect(CntRptUnknown, "fills on every report lane");
      counter_read_expect(CntRptApplied, "fills on every report lane");
    end
  endtask

  // Report races on one ID: a report around the commit of the group or order that opens under
  // the ID, with the ID fresh or left by a group or an order that another report closes
  localparam int RaceAccount = 40;
  localparam longint RaceLimit = 100_000_000;
  localparam int RaceKinds = 5;

  int race_ins[3];
  int race_security[3];
  longint race_targets[4][3];
  longint race_crossed[4];
  longint race_offsets[int];
  longint race_cases;

  function automatic string race_kind_name(int kind);
    case (kind)
      0: return "acknowledged";
      1: return "partial fill of 60 on leg 1";
      2: return "full fill of 10 on leg 0";
      3: return "cancelled";
      default: return "rejected new";
    endcase
  endfunction

  function automatic msg_t race_report(int kind, longint unsigned id);
    bit [7:0] types[RaceKinds] = '{RptAck, RptPartial, RptFull, RptCancelled, RptRejected};
    int legs[RaceKinds] = '{0, 1, 0, 0, 0};
    int unsigned qtys[RaceKinds] = '{0, 60, 10, 0, 0};
    msg_t m = report_of(types[kind], id, qtys[kind] != 0 ? 1000 : 0, qtys[kind],
                        kind == 4 ? 8'd1 : 8'd0);
    m[23:16] = 8'(legs[kind]);
    return m;
  endfunction

  // Buy leg on the first race instrument (tick 1), sell leg on the second (tick 2)
  function automatic mrg_tb_group race_group(longint unsigned id, int account, int unsigned buy_qty,
                                             int unsigned sell_qty);
    mrg_tb_group g = group_of(id, 2, account);
    set_leg(g, 0, 0, race_ins[0], 1000, buy_qty);
    set_leg(g, 1, 1, race_ins[1], 1000, sell_qty);
    return g;
  endfunction

  // Commits in the specification's order, reports ahead of the unit in one cycle. The race report
  // finds target 0 (nothing), 1 (the old occupant) or 2 (the new unit). History 0 has no old
  // occupant, 2 an old single order, 3 a new single order.
  function automatic void race_expect(int history, int kind, longint race_commit,
                                      longint release_commit, longint unit_commit,
                                      output int target, output int applied, output int unknown,
                                      output bit accepted);
    int open = history == 0 ? 0 : 1;
    longint first = race_commit < unit_commit ? race_commit : unit_commit;
    longint last = race_commit > unit_commit ? race_commit : unit_commit;
    if (history != 0 && release_commit < first) first = release_commit;
    if (history != 0 && release_commit > last) last = release_commit;
    target = 0;
    applied = 0;
    unknown = 0;
    accepted = 0;
    for (longint t = first; t <= last; t++) begin
      if (t == race_commit) begin
        target = open;
        if (open == 0) unknown++;
        else begin
          bit group = open == 1 ? history != 2 : history != 3;
          applied++;
          if (kind == 3 || kind == 4 || (kind == 2 && !group)) open = 0;
        end
      end
      if (history != 0 && t == release_commit) begin
        if (open == 0) unknown++;
        else begin
          applied++;
          open = 0;
        end
      end
      if (t == unit_commit) begin
        accepted = open == 0;
        if (accepted) open = 2;
      end
    end
  endfunction

  // Orders at 1,000 a unit against the long and short limits that the account's open buy, open
  // sell and position leave: the room is accepted and one unit more refused, then cancelled
  task automatic race_probes(int account, string what);
    longint buy_room = (RaceLimit - mrg_model_position(account) - mrg_model_open_buy(account)) / 1000;
    longint sell_room = (RaceLimit - mrg_model_open_sell(account) + mrg_model_position(account)) /
        1000;
    longint unsigned buy_id = new_id();
    longint unsigned sell_id = new_id();
    mrg_tb_sent probes[4];
    probes[0] = submit(plain_new(new_id(), account, 0, uint_t'(buy_room + 1), 1000, race_ins[2]));
    probes[1] = submit(plain_new(buy_id, account, 0, uint_t'(buy_room), 1000, race_ins[2]));
    probes[2] = submit(plain_new(new_id(), account, 1, uint_t'(sell_room + 1), 1000, race_ins[2]));
    probes[3] = submit(plain_new(sell_id, account, 1, uint_t'(sell_room), 1000, race_ins[2]));
    expect_outcome(probes[0], ReasonLong, {what, ": buy one unit over the long limit"});
    expect_outcome(probes[1], 0, {what, ": buy up to the long limit"});
    expect_outcome(probes[2], ReasonShort, {what, ": sell one unit over the short limit"});
    expect_outcome(probes[3], 0, {what, ": sell up to the short limit"});
    send_report(report_of(RptCancelled, buy_id));
    send_report(report_of(RptCancelled, sell_id));
  endtask

  // One case: the old occupant, the new unit with both reports around its commit, the checks
  task automatic race_case(int history, int kind, int offset, int closing, int index);
    string histories[4] = '{
        "group on a fresh ID", "group on the ID of a closing group",
        "group on the ID of a closing order", "order on the ID of a closing group"
    };
    string what = $sformatf("%s, %s at A %s %0d", histories[history], race_kind_name(kind),
                            offset < 0 ? "-" : "+", offset < 0 ? -offset : offset);
    longint unsigned id = new_id();
    int account = RaceAccount + history;
    int lane = index % Lanes;
    int race_lane = index % ReportLanes;
    int release_lane = (index + 1) % ReportLanes;
    mrg_tb_group g;
    mrg_tb_sent unit[$];
    mrg_tb_outcome o;
    mrg_tb_axil_op free_reads[$];
    longint previous[3];
    longint start;
    longint planned;
    longint arrival;
    longint race_at;
    longint release_at;
    longint race_merge;
    longint release_merge = 0;
    int target;
    int applied;
    int unknown;
    bit accepted;
    int waited = 0;

    if (history != 0)
      what = $sformatf("%s, cancel of the old one at A %s %0d", what, closing < 0 ? "-" : "+",
                       closing < 0 ? -closing : closing);

    // Old occupant of the ID
    if (history == 1 || history == 3) begin
      g = race_group(id, account, 70, 90);
      send_group(g, 0, lane);
      expect_group(g, 0, {what, ": old group"});
    end else if (history == 2) begin
      mrg_tb_sent old = submit(plain_new(id, account, 0, 80, 1000, race_ins[0]), 0, lane);
      expect_outcome(old, 0, {what, ": old order"});
    end
    wait_cycles(20);
    previous[0] = mrg_model_counter(CntRptApplied);
    previous[1] = mrg_model_counter(CntRptUnknown);
    previous[2] = mrg_model_counter(CntRptUnexpected);

    // Let the lane's outputs drain first, so that its egress credit does not hold the new unit
    while (expected[2*lane].size() + expected[2*lane+1].size() > 1 && waited < 4000) begin
      @(negedge clk);
      waited++;
    end
    waited = 0;

    // New unit with its last message in A, the cancel of the old one and the race report
    start = cycle + 30;
    planned = start + 7;
    if (history == 3) begin
      unit.push_back(submit(plain_new(id, account, 0, 40, 1000, race_ins[0]), start + 4, lane));
    end else begin
      g = race_group(id, account, 30, 50);
      send_group(g, start, lane);
      unit = g.sent;
    end
    race_at = planned + offset;
    release_at = planned + closing;
    if (history != 0 && release_at <= race_at)
      leg_report(RptCancelled, id, 0, 0, 0, 0, release_at - 3, release_lane);
    send_report(race_report(kind, id), race_at - 3, race_lane);
    if (history != 0 && release_at > race_at)
      leg_report(RptCancelled, id, 0, 0, 0, 0, release_at - 3, release_lane);
    // LEG_FREE in the commit and when the old group's record is first free again
    if ((history == 1 || history == 3) && release_at + 14 < planned + 11)
      free_reads.push_back(reg_read_nb(RegLegFree, release_at + 14));
    free_reads.push_back(reg_read_nb(RegLegFree, planned + 11));
    if ((history == 1 || history == 3) && release_at + 14 > planned + 11)
      free_reads.push_back(reg_read_nb(RegLegFree, release_at + 14));

    // Outcome of the new unit
    while (outcome_rec(unit[unit.size()-1]) == null && waited < 400) begin
      @(negedge clk);
      waited++;
    end
    o = outcome_rec(unit[0]);
    if (o == null) begin
      fail("intent", {what, ": no outcome for the new unit"});
      return;
    end
    arrival = o.unit_arrival;
    wait_until((race_at > release_at ? race_at : release_at) + 30);

    // Merges in arrival and lane order
    if (history != 0 && (release_at < race_at || (release_at == race_at && release_lane < race_lane)))
    begin
      release_merge = release_at + 2;
      race_merge = race_at + 2 > release_merge + 1 ? race_at + 2 : release_merge + 1;
    end else begin
      race_merge = race_at + 2;
      if (history != 0)
        release_merge = release_at + 2 > race_merge + 1 ? release_at + 2 : race_merge + 1;
    end
    race_expect(history, kind, race_merge + 9, release_merge + 9, arrival + 11, target, applied,
                unknown, accepted);
    race_targets[history][target]++;
    if (target == 2 && history != 0 && race_merge + 3 < release_merge + 9) race_crossed[history]++;
    if (race_offsets.exists(int'(race_at - arrival))) race_offsets[int'(race_at - arrival)]++;
    else race_offsets[int'(race_at - arrival)] = 1;
    race_cases++;

    // The model against the specification's order of commits
    foreach (unit[j]) begin
      mrg_tb_outcome u = outcome_rec(unit[j]);
      int reason = u == null ? -1 : u.stream == StreamOrd ? 0 : msg_reason(u.beats);
      if (reason != (accepted ? 0 : ReasonDuplicate))
        fail("intent", $sformatf("%s: model gives %s for message %0d of the new unit (A=%0d), the case needs %s",
                                 what, reason_name(reason), j, arrival,
                                 reason_name(accepted ? 0 : ReasonDuplicate)));
    end
    counter_delta_expect(CntRptApplied, previous[0], applied, what);
    counter_delta_expect(CntRptUnknown, previous[1], unknown, what);
    counter_delta_expect(CntRptUnexpected, previous[2], 0, what);
    $display("cycle %0d: %s: A=%0d, race report merged in %0d, cancel in %0d, unit %s, target %0d",
             cycle, what, arrival, race_merge, release_merge, accepted ? "accepted" : "DUPLICATE",
             target);

    // The design against the model: counters, free records, shares and account exposure
    counter_read_expect(CntRptApplied, what);
    counter_read_expect(CntRptUnknown, what);
    counter_read_expect(CntRptUnexpected, what);
    foreach (free_reads[i]) begin
      wait_op(free_reads[i]);
      void'(leg_free_check(free_reads[i], what));
    end
    sec_snapshot(race_security[0], what);
    sec_snapshot(race_security[1], what);
    race_probes(account, what);

    // Close what is left open under the ID
    if (mrg_model_is_open(id)) send_report(report_of(RptCancelled, id));
    wait_cycles(30);
  endtask

  // legs_report_race: every report kind from three cycles before to ten after the commit of a
  // group or order under its ID, with output backpressure off and then on
  task automatic test_legs_report_race();
    /*verilator no_inline_task*/
    int releases[] = '{-6, -2, 0, 1};
    int index = 0;
    string line;

    legs_boot(2_000_000);
    for (int i = 0; i < 3; i++) begin
      race_ins[i] = scaled(47 + i);
      race_security[i] = 300 + i;
      config_instrument(race_ins[i], 1, 0, 2, i == 1 ? 2 : 1, 1_000_000, 64'd1 << 50,
                        race_security[i]);
      repeat (3) trade_and_wait(race_ins[i], 1000);
    end
    for (int h = 0; h < 4; h++)
      config_account(RaceAccount + h, 64'd1 << 50, 64'd1 << 50, RaceLimit, RaceLimit);

    for (int pass = 0; pass < 2; pass++) begin
      if (pass == 1) begin
        $display("cycle %0d: output backpressure on", cycle);
        strict_latency = 0;
        foreach (ord_ready[l]) begin
          ord_ready[l].ready_pct = 15;
          rej_ready[l].ready_pct = 15;
        end
      end
      race_offsets.delete();
      for (int history = 0; history < 4; history++)
      for (int kind = 0; kind < RaceKinds; kind++)
      for (int offset = -3; offset <= 10; offset++)
      foreach (releases[r]) begin
        if (history == 0 && r != 0) continue;

        // One report lane takes a message every four cycles
        if (history != 0 && ReportLanes == 1 && releases[r] - offset < 4 && offset - releases[r] < 4)
          continue;
        race_case(history, kind, offset, releases[r], index++);
      end
      check_counters();

      // Offsets as they fell, every planned one at least once
      line = "";
      foreach (race_offsets[d]) line = {line, $sformatf(" %0d:%0d", d, race_offsets[d])};
      $display("Pass %0d, race reports by arrival less the unit's arrival (cycles:cases):%s", pass,
               line);
      for (int offset = -3; offset <= 10; offset++)
        if (!race_offsets.exists(offset))
          fail("intent", $sformatf("pass %0d: no race report at A %s %0d", pass,
                                   offset < 0 ? "-" : "+", offset < 0 ? -offset : offset));
    end

    for (int h = 0; h < 4; h++)
      $display("History %0d: race report found nothing in %0d, the old occupant in %0d, the new unit in %0d (%0d of them behind a lookup that still saw the old one)",
               h, race_targets[h][0], race_targets[h][1], race_targets[h][2], race_crossed[h]);
    for (int h = 0; h < 4; h++)
      if (race_targets[h][2] == 0 || (h == 0 && race_targets[h][0] == 0) ||
          (h != 0 && (race_targets[h][1] == 0 || race_crossed[h] == 0)))
        fail("intent", $sformatf("history %0d: a race target was never reached", h));
    $display("cycle %0d: %0d race cases", cycle, race_cases);
  endtask

  // legs_sequence_four: breaks at every leg of a four-leg group, the strays after them, and the
  // fields a leg may change freely
  task automatic test_legs_sequence_four();
    /*verilator no_inline_task*/
    string kinds[] = '{
        "index repeated", "index 0 again", "index out of turn", "count 3", "count 2",
        "other session", "other account", "other ID", "new order with the group's ID",
        "cancel of the group", "leg 0 of another group", "two-beat leg", "unknown type"
    };
    longint previous = mrg_model_counter(CntGrpBroken);
    longint covered = cover_count("cp_reject_leg_sequence");
    longint units = 0;

    legs_boot(100000);
    for (int at = 1; at <= 3; at++) begin
      foreach (kinds[k]) begin
        mrg_tb_group g = group_of(new_id(), 4, 1, 1);
        msg_t breaker = g.legs[at];
        mrg_tb_sent unit[$];
        longint start = cycle + 24;
        longint arrival = start + 3 + 4 * at;
        string what = $sformatf("%s in place of leg %0d of 4", kinds[k], at);
        case (k)
          0: breaker[10:9] = 2'(at - 1);
          1: breaker[10:9] = 0;
          2: breaker[10:9] = at == 3 ? 2'd1 : 2'(at + 1);
          3: breaker[13:11] = 3;
          4: breaker[13:11] = 2;
          5: breaker[23:16] = 2;
          6: breaker[47:32] = 2;
          7: breaker[191:128] = breaker[191:128] + 1;
          8: breaker = order_of(TypeNew, 0, 1, base_instrument, base_price, 10, g.id, 1);
          9: breaker = order_of(TypeCancel, 0, 1, base_instrument, 0, 0, g.id, 1);
          10: breaker = leg_msg(0, 4, 0, 1, 1, base_instrument, base_price, 10, new_id(), new_tag());
          11: g.nbeats[at] = 2;
          default: breaker[7:0] = 8'h06;
        endcase
        g.legs[at] = breaker;
        send_group(g, start);
        for (int j = 0; j <= at; j++) unit.push_back(g.sent[j]);
        expect_unit(unit, ReasonLegSequence, what, arrival);
        units++;
        for (int j = at + 1; j < 4; j++) begin
          mrg_tb_sent stray[$];
          stray.push_back(g.sent[j]);
          expect_unit(stray, ReasonLegSequence, $sformatf("%s, leg %0d left over", what, j),
                      arrival + 4 * (at + 1) + 4 * (j - at - 1));
          units++;
        end
      end
    end
    counter_delta_expect(CntGrpBroken, previous, units, "broken units and strays");
    counter_read_expect(CntGrpBroken, "broken units and strays");

    // Strays of every index on an idle lane
    for (int j = 1; j <= 3; j++) begin
      longint start = cycle + 24;
      mrg_tb_sent stray[$];
      stray.push_back(submit(leg_msg(j, 4, 0, 1, 1, base_instrument, base_price, 10, new_id(),
                                     new_tag()), start));
      expect_unit(stray, ReasonLegSequence, $sformatf("stray leg %0d on an idle lane", j),
                  start + 3);
      expect_type_byte(stray[0], 8'h84, $sformatf("stray leg %0d", j));
    end

    // Side, instrument, price and quantity are free, and a leg's own fault keeps the sequence
    for (int at = 1; at <= 3; at++) begin
      mrg_tb_group g = group_of(new_id(), 4, 1, 1);
      longint start = cycle + 24;
      set_leg(g, at, 1, setup.traded[at], 0, 3 + at);
      send_group(g, start);
      expect_group(g, 0, $sformatf("leg %0d on another side and instrument", at), start + 15);
      g = group_of(new_id(), 4, 1, 1);
      start = cycle + 24;
      set_leg(g, at, 0, base_instrument, 0, 0);
      send_group(g, start);
      expect_group(g, ReasonField, $sformatf("leg %0d with quantity zero", at), start + 15);
    end
    cover_expect("cp_reject_leg_sequence", covered, "broken sequences");
  endtask

  // legs_timeout_paused: a lone leg's timeout pauses while the lane holds ord_in_tready low for
  // egress room, and expires after exactly LEG_TIMEOUT ready cycles
  task automatic test_legs_timeout_paused();
    /*verilator no_inline_task*/
    int timeout = 24;
    int releases[] = '{6, 30, 90};
    longint covered = cover_count("cp_legs_timeout_backpressure");

    legs_boot(80000);
    strict_latency = 0;
    write_leg_timeout(timeout);
    foreach (releases[r]) begin
      mrg_tb_group g = group_of(new_id(), 2);
      mrg_tb_sent unit[$];
      longint start = cycle + 24;
      longint arrival = -1;
      longint expiry;
      longint first_beat = -1;
      int tlasts = 0;
      int count = 0;
      int lows = 0;
      string what = $sformatf("lone leg 0, ord_out released %0d cycles after it", releases[r]);

      // Six accepted orders fill ord_out while it is held, then leg 0 follows
      ord_ready[0].ready_pct = 0;
      for (int i = 0; i < 6; i++) void'(submit(plain_new(new_id()), i == 0 ? start : 0));
      void'(g.legs.pop_back());
      void'(g.nbeats.pop_back());
      void'(g.bad_keep.pop_back());
      send_group(g);

      // Leg 0 arrives with the seventh last beat, four beats and never held
      while (tlasts < 7) begin
        @(negedge clk);
        if (ord_in_tvalid[0] && ord_in_tready[0] && ord_in_tlast[0]) begin
          tlasts++;
          arrival = cycle;
        end
      end

      // Count the ready cycles after it; ord_out is released on the way
      while (count < timeout) begin
        @(negedge clk);
        if (cycle == arrival + releases[r]) ord_ready[0].ready_pct = 100;
        if (ord_in_tready[0]) count++;
        else lows++;
      end
      expiry = cycle;
      ord_ready[0].ready_pct = 100;
      $display("cycle %0d: %s: leg 0 in %0d, %0d cycles not ready, expiry due in %0d", cycle, what,
               arrival, lows, expiry);

      // The reject leaves on an idle rej_out at E + 20
      while (first_beat < 0 && cycle <= expiry + 4 * PassLatency) begin
        @(negedge clk);
        if (rej_out_tvalid[0] && rej_out_tdata[0][7:0] == (8'h80 | TypeLeg) &&
            int'(rej_out_tdata[0][31:24]) == ReasonLegSequence &&
            rej_out_tdata[0][63:32] == g.legs[0][63:32])
          first_beat = cycle;
      end
      if (lows == 0) fail("intent", $sformatf("%s: ord_in_tready never low while leg 0 was held", what));
      if (arrival_own(g.sent[0]) != arrival)
        fail("intent", $sformatf("%s: model places leg 0 in %0d, seen in %0d", what,
                                 arrival_own(g.sent[0]), arrival));
      if (first_beat != expiry + PassLatency)
        fail("timeout", $sformatf("%s: reject presented in %0d, due in %0d from the expiry in %0d",
                                  what, first_beat, expiry + PassLatency, expiry));
      else $display("cycle %0d: %s: reject in %0d as due", cycle, what, first_beat);
      unit.push_back(g.sent[0]);
      expect_unit(unit, ReasonLegSequence, what, expiry);
      wait_cycles(80);
    end
    cover_expect("cp_legs_timeout_backpressure", covered, "timeouts paused for egress room");
  endtask

  // legs_kill_middle: the kill state at a middle leg's arrival decides the group
  task automatic test_legs_kill_middle();
    /*verilator no_inline_task*/
    int offsets[] = '{2, 3, 14, 15};
    longint covered = cover_count("cp_reject_kill");
    mrg_tb_group g;
    longint start;

    legs_boot(80000);

    // kill_i in the arrival of leg 1 or 2 of four, then in every cycle of a group but its arrivals
    for (int leg = 1; leg <= 2; leg++) begin
      g = group_of(new_id(), 4);
      start = cycle + 24;
      kill_pulse[start+3+4*leg] = 1;
      send_group(g, start);
      expect_group(g, ReasonKill, $sformatf("kill_i in the arrival of leg %0d of 4", leg),
                   start + 15);
    end
    g = group_of(new_id(), 4);
    start = cycle + 24;
    for (longint c = start - 2; c <= start + 18; c++)
      if (c < start + 3 || c > start + 15 || (c - start - 3) % 4 != 0) kill_pulse[c] = 1;
    send_group(g, start);
    expect_group(g, 0, "kill_i in every cycle of the group but its arrivals", start + 15);

    // CTRL.KILL set in W and cleared in W + 12 holds the kill state from W + 3 to W + 14. Leg 1
    // of four arrives at W + offset, the other legs 24 cycles apart and outside that window.
    foreach (offsets[i]) begin
      bit killed = offsets[i] == 3 || offsets[i] == 14;
      longint w = cycle + 80;
      mrg_tb_axil_op set_op;
      mrg_tb_axil_op clear_op;
      g = group_of(new_id(), 4);
      start = w + offsets[i] - 27;
      send_group(g, start, 0, 20);
      set_op = reg_write_nb(RegCtrl, 1, w);
      clear_op = reg_write_nb(RegCtrl, 0, w + 12);
      wait_op(set_op);
      wait_op(clear_op);
      if (set_op.w_cycle != w || clear_op.w_cycle != w + 12)
        fail("intent", $sformatf("CTRL.KILL written in %0d and %0d, planned %0d and %0d",
                                 set_op.w_cycle, clear_op.w_cycle, w, w + 12));
      expect_group(g, killed ? ReasonKill : 0, $sformatf(
                   "CTRL.KILL from W + 3 to W + 14, leg 1 of 4 in W + %0d", offsets[i]),
                   start + 3 + 72);
    end
    cover_expect("cp_reject_kill", covered, "kill at a middle leg");
  endtask

  // legs_rate: every lane at full rate with groups, the latency of each outcome from its unit's
  // arrival and the ingress hold that groups cause
  task automatic test_legs_rate();
    /*verilator no_inline_task*/
    longint orders = plus_orders(20000);
    longint first_cycle;
    longint arrivals_before;
    longint hold_before;

    cycle_limit = 12 * orders / Lanes + 120000;
    log_outcomes = 0;
    group_counters = 1;
    boot();
    setup_standard();
    foreach (strategy[l]) strategy[l].pct_group = 25;
    exchange.enabled = 1;
    exchange.pct_filler = 100;
    exchange.latency_min = 20;
    exchange.latency_max = 400;
    first_cycle = cycle;
    arrivals_before = orders_in;
    hold_before = group_hold_cycles;
    start_traffic(orders, 100, 64'd1 << 40, 100);
    while (orders_left > 0) @(negedge clk);
    md_left = 0;
    exchange.pct_filler = 0;
    wait_inputs_idle();
    $display("cycle %0d: %0d messages in %0d cycles, %0.3f per cycle on %0d lanes", cycle,
             orders_in - arrivals_before, cycle - first_cycle,
             real'(orders_in - arrivals_before) / real'(cycle - first_cycle), Lanes);
    $display("cycle %0d: %0d held legs; groups held ingress for %0d lane cycles, %0.2f%% of the run",
             cycle, held_legs, group_hold_cycles - hold_before,
             100.0 * real'(group_hold_cycles - hold_before) / real'((cycle - first_cycle) * Lanes));
    while (mrg_model_group_open(cycle - 1) != 0) @(negedge clk);
    wait_cycles(80);

    // Outcome i of every unit left at A + 20 + 4i, and four-leg groups were among them
    for (int i = 0; i < 4; i++) begin
      longint seen[int];
      int due = PassLatency + 4 * i;
      if (unit_latency_hist.exists(i)) seen = unit_latency_hist[i];
      if (!seen.exists(due))
        fail("intent", $sformatf("no outcome %0d of a unit left at A + %0d", i, due));
      foreach (seen[latency])
        if (latency != due)
          fail("latency", $sformatf("%0d outcomes of index %0d left at A + %0d, due at A + %0d",
                                    seen[latency], i, latency, due));
      if (seen.exists(due))
        $display("cycle %0d: %0d outcomes of index %0d at A + %0d", cycle, seen[due], i, due);
    end
  endtask

  // First cycle in which rej_out of a lane presents the reject of a message, found by its beat 0
  task automatic reject_cycle(int lane, msg_t m, int reason, longint limit, output longint seen);
    seen = -1;
    while (seen < 0 && cycle <= limit) begin
      @(negedge clk);
      if (rej_out_tvalid[lane] && rej_out_tdata[lane][7:0] == (8'h80 | m[7:0]) &&
          int'(rej_out_tdata[lane][31:24]) == reason && rej_out_tdata[lane][63:32] == m[63:32] &&
          rej_out_tdata[lane][23:8] == m[23:8])
        seen = cycle;
    end
  endtask

  // legs_timeout_exact: timeouts with every output ready, seen at the ports
  task automatic test_legs_timeout_exact();
    /*verilator no_inline_task*/
    int values[] = '{0, 4, 5, 37};

    legs_boot(60000);
    foreach (values[v]) begin
      int threshold = values[v] < 4 ? 4 : values[v];
      write_leg_timeout(values[v]);
      for (int held = 1; held <= 3; held++) begin
        mrg_tb_group g = group_of(new_id(), 4);
        mrg_tb_sent unit[$];
        longint start = cycle + 24;
        longint expiry = start + 3 + 4 * (held - 1) + threshold;
        string what = $sformatf("%0d legs held, LEG_TIMEOUT %0d", held, values[v]);
        while (g.legs.size() > held) begin
          void'(g.legs.pop_back());
          void'(g.nbeats.pop_back());
          void'(g.bad_keep.pop_back());
        end
        send_group(g, start);
        for (int j = 0; j < held; j++) begin
          longint seen;
          reject_cycle(0, g.legs[j], ReasonLegSequence, expiry + 4 * PassLatency, seen);
          if (seen != expiry + PassLatency + 4 * j)
            fail("timeout", $sformatf("%s: leg %0d's reject presented in %0d, due in %0d", what, j,
                                      seen, expiry + PassLatency + 4 * j));
          else $display("cycle %0d: %s: leg %0d's reject in %0d as due", cycle, what, j, seen);
          unit.push_back(g.sent[j]);
        end
        expect_unit(unit, ReasonLegSequence, what, expiry);
      end
    end
  endtask

  // legs_group_full: GROUP_FULL below every other group check, changing nothing, and records
  // freed by fills
  task automatic test_legs_group_full();
    /*verilator no_inline_task*/
    int f = scaled(45);
    int tight = 29;
    longint covered = cover_count("cp_reject_group_full");
    mrg_tb_group g;
    mrg_tb_group victim;
    longint start;

    legs_boot(Build ? 160000 : 80000);
    flat_instrument(f);
    config_account(tight, 5_000, 64'd1 << 50, 64'd1 << 50, 64'd1 << 50);
    config_session(10, 1_000_000, 1_000_000);

    // Every record taken, the last by a group that fills will close
    fill_records(LegRecords - 1, 0);
    victim = group_of(new_id(), 2);
    send_group(victim);
    expect_group(victim, 0, "group taking the last record");
    leg_free_expect(after_commits(victim), 0, "every record taken");

    // Other group checks rank above GROUP_FULL
    g = group_of(new_id(), 2, tight);
    set_leg(g, 0, 0, f, 1000, 3);
    set_leg(g, 1, 0, f, 1000, 3);
    send_group(g);
    expect_group(g, ReasonOpenBuy, "OPEN_BUY with every record taken");
    g = group_of(victim.id, 3);
    send_group(g);
    expect_group(g, ReasonDuplicate, "DUPLICATE with every record taken");
    g = group_of(new_id(), 3, 0, 10);
    send_group(g);
    expect_group(g, ReasonThrSession, "THR_SESSION for three tokens with every record taken");
    g = group_of(new_id(), 2);
    set_leg(g, 1, 0, f, 1011);
    send_group(g);
    expect_group(g, ReasonPriceBand, "PRICE_BAND with every record taken");

    // A group refused for GROUP_FULL takes no token and reserves nothing
    for (int i = 0; i < 2; i++) begin
      g = group_of(new_id(), 2, 0, 10);
      send_group(g);
      expect_group(g, ReasonGroupFull, $sformatf("GROUP_FULL %0d on a bucket with two tokens", i));
    end
    g = group_of(new_id(), 2, tight);
    set_leg(g, 0, 0, f, 1000, 2);
    set_leg(g, 1, 0, f, 1000, 2);
    send_group(g);
    expect_group(g, ReasonGroupFull, "GROUP_FULL within the open-buy limit");
    probe_limit(tight, f, 0, 5_000, 0, "after GROUP_FULL");

    // Fills close the last group: a record freed at merge R is seen by commits from R + 12
    for (int late = 0; late <= 1; late++) begin
      leg_report(RptFull, victim.id, 0, 1000, 10);
      wait_cycles(30);
      leg_free_expect(0, 0, $sformatf("leg 0 of the last group filled, round %0d", late));
      start = cycle + 20;
      leg_report(RptFull, victim.id, 1, 1000, 10, 0, start + 2 - late);
      g = group_of(new_id(), 2);
      send_group(g, start);
      expect_group(g, late ? 0 : ReasonGroupFull, $sformatf(
                   "group committing in R + %0d of the closing fill", 11 + late), start + 7);
      if (late == 0) begin
        victim = group_of(new_id(), 2);
        send_group(victim);
        expect_group(victim, 0, "the record freed by fills taken");
      end else begin
        victim = g;
      end
    end
    leg_free_expect(after_commits(victim), 0, "every record taken again");

    // With a record free again, the bucket still holds both tokens
    leg_report(RptRejected, victim.id, 0, 0, 0, 8'd1);
    wait_cycles(30);
    leg_free_expect(0, 1, "one record free");
    g = group_of(new_id(), 2, 0, 10);
    send_group(g);
    expect_group(g, 0, "group taking both tokens the refused groups left");
    leg_free_expect(after_commits(g), 0, "the free record taken");
    cover_expect("cp_reject_group_full", covered, "GROUP_FULL");
  endtask

  // legs_reset_records: reset with records taken, outcomes held and legs held, then every access
  // in the first cycle after it
  task automatic test_legs_reset_records();
    /*verilator no_inline_task*/
    mrg_tb_group g;
    mrg_tb_axil_op read_free;
    mrg_tb_axil_op read_status;
    mrg_tb_axil_op write_timeout;
    mrg_tb_sent first_leg;
    longint outputs = cover_count("cp_reset_outputs_pending");
    longint first;
    longint start;
    int length;

    legs_boot(80000);
    strict_latency = 0;
    length = int'(init_done_cycle - leave_cycle);
    write_leg_timeout(200);
    for (int n = 2; n <= 4; n++) begin
      g = group_of(new_id(), n);
      send_group(g);
      expect_group(g, 0, $sformatf("%0d legs before the reset", n));
    end
    leg_free_expect(after_commits(g), LegRecords - 3, "three groups before the reset");

    // Four outcomes held on ord_out and two legs of another group held at the reset
    wait_cycles(40);
    ord_ready[0].ready_pct = 0;
    g = group_of(new_id(), 4);
    start = cycle + 24;
    send_group(g, start);
    g = group_of(new_id(), 3);
    void'(g.legs.pop_back());
    void'(g.nbeats.pop_back());
    void'(g.bad_keep.pop_back());
    send_group(g, start + 40);
    wait_until(start + 40 + 12);
    @(negedge clk);
    if (mrg_model_group_open(cycle - 1) == 0 || !ord_out_tvalid[0])
      fail("intent", "no group open or no outcome held at the reset");
    rst_n = 1'b0;
    ord_ready[0].ready_pct = 100;
    wait_cycles(4);
    rst_n = 1'b1;
    first = cycle + 1 + length;
    wait_cycles(4);
    $display("cycle %0d: reset with outcomes and legs held, first cycle after initialization %0d",
             cycle, first);

    // LEG_FREE, STATUS, a LEG_TIMEOUT write and a leg 0 in the first cycle
    read_free = reg_read_nb(RegLegFree, first);
    write_timeout = reg_write_nb(RegLegTimeout, 8, first);
    first_leg = submit(leg_msg(0, 2, 0, 0, 0, base_instrument, base_price, 10, new_id(),
                               new_tag()));
    wait_init();
    read_status = reg_read_nb(RegStatus, first + 1);
    wait_op(read_free);
    wait_op(write_timeout);
    wait_op(read_status);
    if (read_free.accept_cycle != first || write_timeout.accept_cycle != first)
      fail("intent", $sformatf("LEG_FREE read accepted in %0d and LEG_TIMEOUT write in %0d, planned %0d",
                               read_free.accept_cycle, write_timeout.accept_cycle, first));
    if (read_free.rdata != LegRecords)
      fail("register", $sformatf("LEG_FREE %0d in the first cycle after the reset, expected %0d",
                                 read_free.rdata, LegRecords));
    if (read_status.rdata[3:0] != 4'b0001)
      fail("register", $sformatf("STATUS 0x%08h in %0d, expected INIT_DONE alone",
                                 read_status.rdata, read_status.accept_cycle));

    // The lone leg 0 taken in the first cycle times out after the threshold written beside it
    begin
      mrg_tb_sent unit[$];
      unit.push_back(first_leg);
      expect_unit(unit, ReasonLegSequence, "leg 0 in the first cycle, LEG_TIMEOUT 8 written then",
                  first + 3 + 8);
    end
    cover_expect("cp_reset_outputs_pending", outputs, "reset with group outcomes held");
    setup_standard();
    pick_base();
    g = group_of(new_id(), 4);
    send_group(g);
    expect_group(g, 0, "four legs after the reset");
    leg_free_expect(after_commits(g), LegRecords - 1, "one group since the reset");
  endtask
