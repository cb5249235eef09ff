// Testbench tasks, included in tb_mrg

  // Directed steps run one at a time in the command process. A simulator that inlines every
  // task into its callers then holds one copy of them, not one per call in the tests.
  localparam int CommandCase = 0;
  localparam int CommandSetup = 1;

  mrg_tb_command commands[$];

  task automatic run_command(mrg_tb_command command);
    commands.push_back(command);
    while (!command.done) @(negedge clk);
  endtask

  // Ingress readiness
  // Lane cycles with ord_in_tready low for the lane's hold, after a runt or before a fourth beat
  function automatic longint ready_low_hold();
    return ready_low_pacing + ready_low_fourth;
  endfunction

  // Fail if a lane lowered ord_in_tready for egress room or its hold since the counts were taken
  function automatic void require_no_ingress_lows(longint credit_before, longint hold_before);
    if (ready_low_credit != credit_before || ready_low_hold() != hold_before)
      fail("intent", $sformatf(
           "ord_in_tready low in %0d lane cycles for egress room and %0d for the lane's hold",
           ready_low_credit - credit_before,
           ready_low_hold() - hold_before
           ));
  endfunction

  // Time
  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_until(longint target);
    while (cycle < target) @(negedge clk);
  endtask

  // Reset, released at a falling edge
  task automatic apply_reset(int low_cycles);
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(low_cycles);
    rst_n = 1'b1;
  endtask

  task automatic wait_init();
    while (!init_done) @(negedge clk);
    $display("cycle %0d: initialization done, %0d cycles after reset", cycle,
             init_done_cycle - leave_cycle);
  endtask

  task automatic boot();
    apply_reset(8);
    wait_init();
  endtask

  // Register accesses
  function automatic mrg_tb_axil_op reg_write_nb(int addr, int unsigned data, longint start = 0);
    mrg_tb_axil_op op = new();
    op.addr = addr;
    op.data = data;
    op.not_before = start;
    write_queue.push_back(op);
    return op;
  endfunction

  function automatic mrg_tb_axil_op reg_read_nb(int addr, longint start = 0);
    mrg_tb_axil_op op = new();
    op.addr = addr;
    op.not_before = start;
    read_queue.push_back(op);
    return op;
  endfunction

  task automatic wait_op(mrg_tb_axil_op op);
    while (!op.done) @(negedge clk);
  endtask

  task automatic reg_write(int addr, int unsigned data);
    wait_op(reg_write_nb(addr, data));
  endtask

  task automatic reg_read(int addr, output int unsigned data);
    mrg_tb_axil_op op = reg_read_nb(addr);
    wait_op(op);
    data = op.rdata;
  endtask

  task automatic wait_axil_idle();
    while (write_queue.size() != 0 || read_queue.size() != 0 || write_op != null || read_op != null ||
           write_wait.size() != 0 || read_wait.size() != 0)
      @(negedge clk);
  endtask

  task automatic reg_expect(int addr, int unsigned expected, string what);
    int unsigned value;
    reg_read(addr, value);
    if (value != expected)
      fail("register", $sformatf(
           "%s: 0x%04h read 0x%08h, expected 0x%08h", what, addr, value, expected));
  endtask

  task automatic status_expect(int unsigned mask, int unsigned expected, string what);
    int unsigned value;
    reg_read(RegStatus, value);
    if ((value & mask) != expected)
      fail("register", $sformatf(
           "%s: STATUS 0x%08h, expected 0x%08h under mask 0x%08h", what, value, expected, mask));
  endtask

  task automatic read_counter(int index, output longint unsigned value);
    longint accepted;
    read_counter_at(index, value, accepted);
  endtask

  // Both words and the cycle in which the low word's read was accepted, which fixes the value
  task automatic read_counter_at(int index, output longint unsigned value, output longint accepted);
    mrg_tb_axil_op low = reg_read_nb(RegCounterBase + 8 * index);
    int unsigned high;
    wait_op(low);
    reg_read(RegCounterBase + 8 * index + 4, high);
    value = {high, low.rdata};
    accepted = low.accept_cycle;
  endtask

  // A counter as the design reads it against the model in the cycle of the read, and the
  // model's value there
  task automatic score_counter(int index, string what, output longint expected);
    longint unsigned value;
    longint accepted;
    read_counter_at(index, value, accepted);
    expected = mrg_model_counter_at(index, accepted);
    if (value != ulong_t'(expected))
      fail("counter", $sformatf("%s: %s read %0d in %0d, model %0d", what, counter_name(index),
                                value, accepted, expected));
    else $display("cycle %0d: %s: %s %0d in %0d", cycle, what, counter_name(index), value, accepted);
  endtask

  // Configuration
  function automatic void write64(int low_addr, longint unsigned value);
    void'(reg_write_nb(low_addr, value[31:0]));
    void'(reg_write_nb(low_addr + 4, value[63:32]));
  endfunction

  // The auction registers keep their values after a commit, so each is written only when the
  // class's value differs from the staged one
  task automatic config_class(int index, int k, int factor, int min_width, int max_width,
                              int unsigned auc_fraction = 0, int unsigned auc_step = 0,
                              int unsigned auc_min = 0);
    int auction_regs[3] = '{RegClsAucFraction, RegClsAucStep, RegClsAucMin};
    int unsigned auction_values[3];
    auction_values = '{auc_fraction & 32'hFFFF, auc_step & 32'hFFFF, auc_min};
    void'(reg_write_nb(RegClsIndex, index));
    void'(reg_write_nb(RegClsK, k));
    void'(reg_write_nb(RegClsFactor, factor));
    void'(reg_write_nb(RegClsMinWidth, min_width));
    void'(reg_write_nb(RegClsMaxWidth, max_width));
    foreach (auction_regs[i])
      if ((reg_shadow.exists(auction_regs[i]) ? reg_shadow[auction_regs[i]] : 0) !=
          auction_values[i])
        void'(reg_write_nb(auction_regs[i], auction_values[i]));
    void'(reg_write_nb(RegClsCommit, 1));
    wait_axil_idle();
  endtask

  // INS_SECURITY keeps its value after a commit, so it is written only when the record's
  // security differs from the staged one
  task automatic config_instrument(int index, bit valid, bit restricted, int cls, int unsigned tick,
                                   int unsigned max_qty, longint unsigned max_notional,
                                   int security = 0, bit plan_required = 0);
    mrg_tb_instrument rec = new();
    int unsigned staged = reg_shadow.exists(RegInsSecurity) ? reg_shadow[RegInsSecurity] : 0;
    rec.index = index;
    rec.valid = valid;
    rec.restricted = restricted;
    rec.cls = cls;
    rec.tick = tick;
    rec.max_qty = max_qty;
    rec.max_notional = max_notional;
    rec.security = security;
    rec.plan_required = plan_required;
    if (index < Instruments) setup.instrument_records[index] = rec;
    void'(reg_write_nb(RegInsIndex, index));
    if (staged != uint_t'(security)) void'(reg_write_nb(RegInsSecurity, security));
    void'(reg_write_nb(RegInsFlags, {24'd0, 4'(cls), 1'b0, plan_required, restricted, valid}));
    void'(reg_write_nb(RegInsTick, tick));
    void'(reg_write_nb(RegInsMaxQty, max_qty));
    write64(RegInsMaxNotionalLo, max_notional);
    void'(reg_write_nb(RegInsCommit, 1));
    wait_axil_idle();
  endtask

  // Securities: an instrument's security as the tests committed it, a move to another security,
  // and a security's limits record
  function automatic int security_of(int instrument);
    if (setup.instrument_records.exists(instrument))
      return setup.instrument_records[instrument].security;
    return 0;
  endfunction

  task automatic config_security(int instrument, int security);
    mrg_tb_instrument rec = setup.instrument_records[instrument];
    $display("cycle %0d: instrument %0d moves from security %0d to %0d", cycle, instrument,
             rec.security, security);
    config_instrument(instrument, rec.valid, rec.restricted, rec.cls, rec.tick, rec.max_qty,
                      rec.max_notional, security, rec.plan_required);
  endtask

  task automatic config_sec_limits(int security, bit enable, longint unsigned max_long,
                                   longint unsigned max_short);
    void'(reg_write_nb(RegSecIndex, security));
    void'(reg_write_nb(RegSecFlags, enable));
    write64(RegSecMaxLongLo, max_long);
    write64(RegSecMaxShortLo, max_short);
    void'(reg_write_nb(RegSecCommit, 1));
    wait_axil_idle();
  endtask

  // Share read of a security. The six snapshot registers are read right after the write
  // response, scored against the model's snapshot at W, and left in snap_seen with the write's
  // cycles T and W. snap_spread counts the reads by W - T.
  longint unsigned snap_seen[3];
  longint snap_accept;
  longint snap_w;
  longint snap_spread[int];
  longint snap_reads;

  task automatic sec_snapshot(int security, string what, longint start = 0);
    string names[3] = '{"position", "open buy", "open sell"};
    mrg_tb_axil_op trigger;
    mrg_tb_axil_op reads[6];
    longint expected[3];
    void'(reg_write_nb(RegSecIndex, security));
    trigger = reg_write_nb(RegSecRead, 1, start);
    wait_op(trigger);
    for (int f = 0; f < 3; f++) expected[f] = mrg_model_sec_snapshot(f);
    foreach (reads[i]) reads[i] = reg_read_nb(RegSecPositionLo + 4 * i);
    foreach (reads[i]) wait_op(reads[i]);
    snap_accept = trigger.accept_cycle;
    snap_w = trigger.w_cycle;
    snap_reads++;
    if (snap_spread.exists(int'(snap_w - snap_accept))) snap_spread[int'(snap_w - snap_accept)]++;
    else snap_spread[int'(snap_w - snap_accept)] = 1;
    for (int f = 0; f < 3; f++) begin
      snap_seen[f] = {reads[2*f+1].rdata, reads[2*f].rdata};
      if (snap_seen[f] != ulong_t'(expected[f]))
        fail("share read", $sformatf("%s: security %0d %s read %0d (T=%0d, W=%0d), model %0d",
                                     what, security, names[f], longint'(snap_seen[f]),
                                     snap_accept, snap_w, expected[f]));
    end
    $display("cycle %0d: %s: security %0d position %0d, open buy %0d, open sell %0d (T=%0d, W=%0d)",
             cycle, what, security, longint'(snap_seen[0]), longint'(snap_seen[1]),
             longint'(snap_seen[2]), snap_accept, snap_w);
  endtask

  // Position, open buy and open sell of a security in the model against the specification's
  // arithmetic, then the share read of the design against the model
  task automatic share_check(int security, longint position, longint open_buy, longint open_sell,
                             string what);
    wait_cycles(30);
    if (mrg_model_sec_position(security) != position ||
        mrg_model_sec_open_buy(security) != open_buy ||
        mrg_model_sec_open_sell(security) != open_sell)
      fail("intent", $sformatf(
           "%s: model gives security %0d position %0d, open buy %0d, open sell %0d; the case needs %0d, %0d, %0d",
           what, security, mrg_model_sec_position(security), mrg_model_sec_open_buy(security),
           mrg_model_sec_open_sell(security), position, open_buy, open_sell));
    sec_snapshot(security, what);
  endtask

  task automatic config_account(int index, longint unsigned max_open_buy,
                                longint unsigned max_open_sell, longint unsigned max_long,
                                longint unsigned max_short, int unsigned interval = 0,
                                int unsigned burst = 0);
    void'(reg_write_nb(RegAccIndex, index));
    write64(RegAccMaxOpenBuyLo, max_open_buy);
    write64(RegAccMaxOpenSellLo, max_open_sell);
    write64(RegAccMaxLongLo, max_long);
    write64(RegAccMaxShortLo, max_short);
    void'(reg_write_nb(RegAccThrInterval, interval));
    void'(reg_write_nb(RegAccThrBurst, burst));
    void'(reg_write_nb(RegAccCommit, 1));
    wait_axil_idle();
  endtask

  // Account record with its self-trade groups. ACC_STP is staged with the record and keeps its
  // value after the commit, so zero is staged again afterwards and config_account keeps
  // committing accounts with no group.
  task automatic config_account_stp(int index, int group, int previous = 0,
                                    longint unsigned max_open_buy = 64'd1 << 50,
                                    longint unsigned max_open_sell = 64'd1 << 50,
                                    longint unsigned max_long = 64'd1 << 50,
                                    longint unsigned max_short = 64'd1 << 50,
                                    int unsigned interval = 0, int unsigned burst = 0);
    void'(reg_write_nb(RegAccIndex, index));
    write64(RegAccMaxOpenBuyLo, max_open_buy);
    write64(RegAccMaxOpenSellLo, max_open_sell);
    write64(RegAccMaxLongLo, max_long);
    write64(RegAccMaxShortLo, max_short);
    void'(reg_write_nb(RegAccThrInterval, interval));
    void'(reg_write_nb(RegAccThrBurst, burst));
    void'(reg_write_nb(RegAccStp, acc_stp_value(group, previous)));
    void'(reg_write_nb(RegAccCommit, 1));
    void'(reg_write_nb(RegAccStp, 0));
    wait_axil_idle();
  endtask

  // Level read of an instrument. The 16 snapshot registers are read right after the write
  // response, scored against the model's snapshot at W, and left in level_price_seen and
  // level_word_seen with the write's cycles T and W. level_spread counts the reads by W - T.
  int unsigned level_price_seen[LevelSlots];
  int unsigned level_word_seen[LevelSlots];
  longint level_accept;
  longint level_w;
  longint level_spread[int];
  longint level_reads;

  task automatic level_snapshot(int instrument, string what, longint start = 0);
    mrg_tb_axil_op trigger;
    mrg_tb_axil_op reads[2*LevelSlots];
    longint expected[2*LevelSlots];
    string line = "";
    bit waited;
    void'(reg_write_nb(RegStpIndex, instrument));
    trigger = reg_write_nb(RegStpRead, 1, start);
    wait_op(trigger);
    if (trigger.aborted) return;
    for (int i = 0; i < 2 * LevelSlots; i++) expected[i] = mrg_model_stp_snapshot(i / 2, i % 2);
    foreach (reads[i]) reads[i] = reg_read_nb(RegStpPrice0 + 4 * i);
    foreach (reads[i]) wait_op(reads[i]);
    level_accept = trigger.accept_cycle;
    level_w = trigger.w_cycle;
    level_reads++;
    if (level_spread.exists(int'(level_w - level_accept)))
      level_spread[int'(level_w - level_accept)]++;
    else level_spread[int'(level_w - level_accept)] = 1;

    // A read accepted during the initialization waits for its end, as a commit does
    waited = level_accept <= init_done_cycle + 1;
    if (!waited && (level_w < level_accept + SnapFrom || level_w > level_accept + SnapTo))
      fail("axil", $sformatf("STP_READ accepted in %0d has W = %0d, outside T + %0d to T + %0d",
                             level_accept, level_w, SnapFrom, SnapTo));

    for (int k = 0; k < LevelSlots; k++) begin
      level_price_seen[k] = reads[2*k].rdata;
      level_word_seen[k]  = reads[2*k+1].rdata;
      if (level_price_seen[k] != uint_t'(expected[2*k]) ||
          level_word_seen[k] != uint_t'(expected[2*k+1]))
        fail("level read", $sformatf(
             "%s: instrument %0d slot %0d read price 0x%08h level 0x%08h (T=%0d, W=%0d), model 0x%08h 0x%08h",
             what, instrument, k, level_price_seen[k], level_word_seen[k], level_accept, level_w,
             expected[2*k], expected[2*k+1]));
      if (level_word_seen[k] != 0)
        line = {line, $sformatf(" %0d:%s", k, level_text(
                int'(level_word_seen[k][29:24]), level_word_seen[k][31], level_price_seen[k],
                int'(level_word_seen[k][18:0])))};
    end
    $display("cycle %0d: %s: instrument %0d levels%s (T=%0d, W=%0d)", cycle, what, instrument,
             line == "" ? " all free" : line, level_accept, level_w);
  endtask

  task automatic config_session(int index, int unsigned interval, int unsigned burst);
    void'(reg_write_nb(RegSesIndex, index));
    void'(reg_write_nb(RegSesThrInterval, interval));
    void'(reg_write_nb(RegSesThrBurst, burst));
    void'(reg_write_nb(RegSesCommit, 1));
    wait_axil_idle();
  endtask

  task automatic set_kill_reg(bit on);
    reg_write(RegCtrl, on);
  endtask

  // Instruments the standard set-up uses
  function automatic int scaled(int index);
    return Build ? index * 8 + (index >= 2040 ? 7 : 0) : index;
  endfunction

  // Standard configuration: classes, instruments, accounts, sessions and warm bands
  task automatic setup_standard(int warm_trades = 6);
    mrg_tb_command command = new();
    command.kind = CommandSetup;
    command.value = warm_trades;
    run_command(command);
  endtask

  task automatic configure_standard(int warm_trades);
    int traded[] = '{0, 1, 2, 3, 17, 255, 256, 1023, 1024, 1500, 2046, 2047};
    $display("cycle %0d: configuring", cycle);

    config_class(0, 6, 'h300, 4, 400);
    config_class(1, 4, 'h200, 2, 100);
    config_class(2, 10, 'h400, 10, 1000);
    config_class(3, 0, 'h180, 1, 50);
    config_class(4, 15, 'h280, 3, 300);

    setup.traded.delete();
    setup.fed.delete();
    setup.other_instruments.delete();
    foreach (traded[i]) begin
      int index = scaled(traded[i]);
      config_instrument(index, 1, 0, i % 5, 1 + rnd(100), 2000 + rnd(3000), 64'd1 << 40);
      setup.traded.push_back(index);
      setup.fed.push_back(index);
      feed_price[index] = 1000 + rnd(100000);
    end

    // Restricted, not valid, and valid without market data
    config_instrument(scaled(40), 1, 1, 0, 5, 5000, 64'd1 << 40);
    config_instrument(scaled(41), 0, 0, 0, 5, 5000, 64'd1 << 40);
    config_instrument(scaled(42), 1, 0, 0, 5, 5000, 64'd1 << 40);
    feed_price[scaled(40)] = 5000;
    feed_price[scaled(41)] = 6000;
    setup.fed.push_back(scaled(40));
    setup.fed.push_back(scaled(41));
    setup.other_instruments.push_back(scaled(40));
    setup.other_instruments.push_back(scaled(41));
    setup.other_instruments.push_back(scaled(42));
    setup.other_instruments.push_back(scaled(600));

    // Accounts: wide, tight, throttled
    setup.account_list.delete();
    for (int a = 0; a < 6; a++) begin
      config_account(a, 64'd1 << 50, 64'd1 << 50, 64'd1 << 50, 64'd1 << 50);
      setup.account_list.push_back(a);
    end
    config_account(6, 64'd2_000_000_000, 64'd2_000_000_000, 64'd3_000_000_000, 64'd3_000_000_000);
    config_account(7, 64'd1 << 50, 64'd1 << 50, 64'd1 << 50, 64'd1 << 50, 1000, 4000);
    setup.account_list.push_back(6);
    setup.account_list.push_back(7);

    setup.session_list.delete();
    for (int s = 0; s < 4; s++) begin
      config_session(s, s == 3 ? 500 : 0, s == 3 ? 2000 : 0);
      setup.session_list.push_back(s);
    end

    warm_bands(warm_trades);
  endtask

  // Trades on every fed instrument, then wait for their bands
  task automatic warm_bands(int trades_each);
    int lane = 0;
    $display("cycle %0d: %0d warm-up trades on %0d instruments", cycle,
             trades_each * setup.fed.size(), setup.fed.size());
    for (int t = 0; t < trades_each; t++) begin
      foreach (setup.fed[i]) begin
        int index = setup.fed[i];
        md_src[lane].push(
            make_frame(
            feed[lane].trade(index, longint'(feed_price[index]) + rnd_range(-6, 6)), 4, -1, 0));
        lane = (lane + 1) % MdLanes;
      end
    end
    wait_inputs_idle();
    wait_cycles(50);
  endtask

  task automatic wait_inputs_idle();
    bit busy = 1;
    while (busy) begin
      busy = 0;
      for (int l = 0; l < Lanes; l++) busy |= ord_src[l].busy();
      for (int p = 0; p < ReportLanes; p++) busy |= rpt_src[p].busy();
      for (int m = 0; m < MdLanes; m++) busy |= md_src[m].busy();
      if (busy) @(negedge clk);
    end
  endtask

  // Directed messages
  longint unsigned tag_next = 64'h7A60_0000_0000_0001;

  function automatic longint unsigned new_tag();
    tag_next++;
    return tag_next;
  endfunction

  function automatic longint unsigned new_id();
    return {8'hD1, 24'(seed), 32'(tag_next++)};
  endfunction

  int runt_count;

  function automatic mrg_tb_sent submit(msg_t m, longint start = 0, int lane = 0, int nbeats = 4,
                                        int bad_keep = -1);
    mrg_tb_sent sent = new();

    // Number the ignored flag bits of a message that loses its ID beat, to find its outcome
    if (nbeats < 3) m[15:9] = 7'(runt_count++);
    sent.frame = make_frame(m, nbeats, bad_keep, start);
    sent.received = sent.frame.received();
    sent.lane = lane;
    sent.log_from = outcome_log.size();
    ord_src[lane].push(sent.frame);
    return sent;
  endfunction

  function automatic msg_t order_of(bit [7:0] kind, bit sell, int account, int instrument,
                                    int unsigned price, int unsigned qty, longint unsigned id,
                                    int session = 0);
    return order_msg(kind, sell, session, account, instrument, price, qty, id, new_tag());
  endfunction

  // Outcome of a received message: beats 1 to 3 and the untouched fields of beat 0
  function automatic bit same_message(msg_t outcome, msg_t received);
    return outcome[255:64] == received[255:64] && outcome[23:8] == received[23:8] &&
        outcome[63:32] == received[63:32];
  endfunction

  // Model outcome of a sent order: reason, 0 for accepted, -1 if none arrived
  task automatic outcome_of(mrg_tb_sent sent, output int reason, output longint arrival);
    int waited = 0;
    reason  = -1;
    arrival = -1;
    while (waited < 400) begin
      for (int i = sent.log_from; i < outcome_log.size(); i++) begin
        mrg_tb_outcome o = outcome_log[i];
        if (o.lane == sent.lane && same_message(o.beats, sent.received)) begin
          reason  = o.stream == StreamOrd ? 0 : msg_reason(o.beats);
          arrival = o.arrival;
          return;
        end
      end
      @(negedge clk);
      waited++;
    end
  endtask

  // Check the model's outcome of a directed case against the specification's
  task automatic expect_outcome(mrg_tb_sent sent, int reason, string what);
    mrg_tb_command command = new();
    command.kind = CommandCase;
    command.sent = sent;
    command.reason = reason;
    command.what = what;
    run_command(command);
  endtask

  task automatic order_case(msg_t m, int reason, string what, longint start = 0, int nbeats = 4,
                            int bad_keep = -1);
    mrg_tb_command command = new();
    command.kind = CommandCase;
    command.message = m;
    command.reason = reason;
    command.what = what;
    command.start = start;
    command.nbeats = nbeats;
    command.bad_keep = bad_keep;
    run_command(command);
  endtask

  task automatic check_case(mrg_tb_command command);
    int seen;
    longint arrival;
    if (command.sent == null)
      command.sent = submit(command.message, command.start, 0, command.nbeats, command.bad_keep);
    outcome_of(command.sent, seen, arrival);
    if (seen < 0)
      fail("intent", $sformatf("%s: no outcome for [%s]", command.what,
                               order_text(command.sent.received)));
    else if (command.reason >= 0 && seen != command.reason)
      fail("intent", $sformatf("%s: model gives %s, the case needs %s (A=%0d) [%s]",
                               command.what, reason_name(seen), reason_name(command.reason),
                               arrival, order_text(command.sent.received)));
    else
      $display("cycle %0d: %s: %s as intended (A=%0d)", cycle, command.what, reason_name(seen),
               arrival);
  endtask

  function automatic void send_report(msg_t m, longint start = 0, int lane = 0, int nbeats = 4,
                                      int bad_keep = -1);
    rpt_src[lane].push(make_frame(m, nbeats, bad_keep, start));
  endfunction

  function automatic void send_md(msg_t m, longint start = 0, int lane = 0, int nbeats = 4,
                                  int bad_keep = -1);
    md_src[lane].push(make_frame(m, nbeats, bad_keep, start));
  endfunction

  function automatic void send_outside_fill(bit sell, int account, int instrument,
                                           int unsigned price, int unsigned qty,
                                           longint start = 0, int lane = 0);
    send_report(outside_fill_msg(sell, account, instrument, price, qty), start, lane);
  endfunction

  // Report for an order the test placed
  function automatic msg_t report_of(bit [7:0] kind, longint unsigned id, int unsigned price = 0,
                                     int unsigned qty = 0, bit [7:0] request = 0);
    return report_msg(kind, request, price, qty, id);
  endfunction

  // A price the committed band accepts, and the band's edges
  function automatic int unsigned mid_price(int instrument);
    return band_valid[instrument] ? uint_t'((longint'(band_low[instrument]) +
                                                   band_high[instrument]) / 2) : 0;
  endfunction

  task automatic wait_band(int instrument, longint after);
    int waited = 0;
    while (band_cycle[instrument] <= after || cycle < band_cycle[instrument]) begin
      @(negedge clk);
      if (++waited > 4000) begin
        fail("intent", $sformatf("no band for instrument %0d", instrument));
        return;
      end
    end
  endtask

  // Trade and wait for its band to be in force
  task automatic trade_and_wait(int instrument, int unsigned price, int lane = 0);
    longint previous = band_cycle[instrument];
    send_md(md_msg(MdTrade, instrument, price, 100), 0, lane);
    feed_price[instrument] = price;
    wait_band(instrument, previous);
  endtask

  // Traffic
  task automatic start_traffic(longint orders, int order_rate, longint md, int md_rate);
    orders_left = orders;
    order_rate_pct = order_rate;
    md_left = md;
    md_rate_pct = md_rate;
  endtask

  task automatic wait_traffic();
    while (orders_left > 0 || md_left > 0) @(negedge clk);
    wait_inputs_idle();
  endtask

  // Wait until every expected output has left and been scored
  task automatic drain();
    int waited = 0;
    bit busy = 1;
    orders_left = 0;
    md_left = 0;
    kill_level = 0;
    paused = 0;
    exchange.enabled = 0;
    while (busy && waited < DrainCycles) begin
      busy = !exchange.idle() || write_queue.size() != 0 || read_queue.size() != 0;
      for (int l = 0; l < Lanes; l++) busy |= ord_src[l].busy();
      for (int m = 0; m < MdLanes; m++) busy |= md_src[m].busy();
      @(negedge clk);
      waited++;
    end
    wait_cycles(QuietCycles);
    busy = 1;
    while (busy && waited < DrainCycles) begin
      busy = mrg_model_pending() != 0;
      for (int k = 0; k < Streams; k++) busy |= expected[k].size() != 0 || out_beat[k] != 0;
      if (busy) begin
        @(negedge clk);
        waited++;
      end
    end
    if (busy) begin
      string left = "";
      for (int k = 0; k < Streams; k++)
      if (expected[k].size() != 0)
        left = {
          left,
          $sformatf(
              " lane %0d %s: %0d, first %s;",
              k / 2,
              k % 2 ? "rej_out" : "ord_out",
              expected[k].size(),
              expect_text(
                  expected[k][0]
              )
          )
        };
      fail("drain", $sformatf(
           "outputs still expected after %0d cycles (model %0d):%s",
           waited,
           mrg_model_pending(),
           left
           ));
    end
  endtask

  // Every counter read over AXI4-Lite against the model. The group and share tests set
  // group_counters to read REJECT_21 to REJECT_25 too.
  bit group_counters;

  task automatic check_counters();
    int indexes[$];
    for (int i = 0; i < Counters; i++) indexes.push_back(i);
    for (int c = 1; c <= (group_counters ? Reasons : ReasonTableFull); c++)
      indexes.push_back(CntRejectBase + c);
    foreach (indexes[i]) begin
      longint unsigned value;
      longint accepted;
      longint expected;
      read_counter_at(indexes[i], value, accepted);
      expected = mrg_model_counter_at(indexes[i], accepted);
      if (value != ulong_t'(expected))
        fail("counter", $sformatf(
             "%s read %0d, model %0d", counter_name(indexes[i]), value, expected));
    end
    $display(
        "cycle %0d: counters: accepted %0d, rejected %0d, reports %0d applied %0d malformed %0d unknown %0d unexpected, market data %0d applied %0d malformed",
        cycle, mrg_model_counter(0), mrg_model_counter(1), mrg_model_counter(2), mrg_model_counter(3
        ), mrg_model_counter(4), mrg_model_counter(5), mrg_model_counter(6), mrg_model_counter(7));
    if (mrg_model_counter(CntGrpAccepted) != 0 || mrg_model_counter(CntGrpRejected) != 0 ||
        mrg_model_counter(CntGrpBroken) != 0)
      $display("cycle %0d: group counters: %0d accepted, %0d rejected, %0d broken, %0d timed out",
               cycle, mrg_model_counter(CntGrpAccepted), mrg_model_counter(CntGrpRejected),
               mrg_model_counter(CntGrpBroken), mrg_model_counter(CntGrpTimeout));
  endtask

  // Stop the traffic, let every output leave and compare the counters
  task automatic quiet_check();
    bit busy = 1;
    int waited = 0;
    paused = 1;
    wait_inputs_idle();
    wait_cycles(QuietCycles);
    while (busy && waited < DrainCycles) begin
      busy = mrg_model_pending() != 0;
      for (int k = 0; k < Streams; k++) busy |= expected[k].size() != 0 || out_beat[k] != 0;
      @(negedge clk);
      waited++;
    end
    check_counters();
    paused = 0;
  endtask

  initial begin : command_process
    mrg_tb_command command;
    forever begin
      while (commands.size() == 0) @(negedge clk);
      command = commands.pop_front();
      if (command.kind == CommandSetup) configure_standard(command.value);
      else check_case(command);
      command.done = 1;
    end
  end

  // Summary and result
  task automatic end_test();
    string line;
    drain();
    check_counters();
    finished = 1;

    line = "";
    foreach (latency_hist[l]) line = {line, $sformatf(" %0d:%0d", l, latency_hist[l])};
    $display("Pass latency (cycles:messages):%s", line);
    if (held_legs != 0) begin
      line = "";
      foreach (unit_latency_hist[i, l])
        line = {line, $sformatf(" %0d:%0d:%0d", i, l, unit_latency_hist[i][l])};
      $display("Latency from the unit's arrival (outcome index:cycles:messages):%s", line);
    end
    line = "";
    foreach (port_hist[l]) line = {line, $sformatf(" %0d:%0d", l, port_hist[l])};
    $display("Pass latency from the closing tlast at the port, less 4i (cycles:messages):%s", line);
    $display("Port latency checked on %0d outcomes", port_checked);
    if (runt_port_hist.size() != 0) begin
      line = "";
      foreach (runt_port_hist[l]) line = {line, $sformatf(" %0d:%0d", l, runt_port_hist[l])};
      $display("Outcomes of units closed by a held runt, from its transfer (cycles:messages):%s",
               line);
    end
    if (!strict_latency)
      $display(
          "Messages presented later than the earliest cycle the output allowed: %0d",
          late_after_backlog
      );
    $display("Outputs of one lane that left ahead of an earlier arrival on the other output: %0d",
             cross_stream_inversions);
    if (snap_reads != 0) begin
      line = "";
      foreach (snap_spread[d]) line = {line, $sformatf(" %0d:%0d", d, snap_spread[d])};
      $display("Share reads by W - T (cycles:reads):%s", line);
    end
    if (level_reads != 0) begin
      line = "";
      foreach (level_spread[d]) line = {line, $sformatf(" %0d:%0d", d, level_spread[d])};
      $display("Level reads by W - T (cycles:reads):%s", line);
    end
    $display(
        "ord_in_tready predicted in %0d cycles on %0d lanes, low in %0d lane cycles: %0d for egress room, %0d for a held tlast, %0d before a fourth beat, %0d in reset or initialization",
        ready_cycles, Lanes, ready_low_total, ready_low_credit, ready_low_pacing, ready_low_fourth,
        ready_low_init);
    if (held_legs != 0 || group_hold_cycles != 0)
      $display("Groups: %0d held legs scored, %0d lane cycles of ingress hold past the single-message four",
               held_legs, group_hold_cycles);
    if (expect_credit_lows && ready_low_credit == 0)
      fail("intent", "output backpressure never left the egress buffers short of room");
    line = "";
    foreach (expected_reason[r])
      line = {line, $sformatf(" %s:%0d", reason_name(r), expected_reason[r])};
    $display("Outcomes:%s", line);
    $display("Totals: %0d orders, %0d reports, %0d market data in, %0d outputs, %0d matched",
             orders_in, reports_in, md_in, outputs_seen, outputs_matched);
    line = "";
    foreach (exchange.sent[kind])
      line = {line, $sformatf(" %s:%0d", kind.name(), exchange.sent[kind])};
    $display("Reports from the TCP engine:%s", line);
    foreach (fail_count[kind]) $display("Errors of kind '%s': %0d", kind, fail_count[kind]);

    if (errors == 0) begin
      $display("TEST %s PASSED", test_name);
      $finish;
    end else begin
      $display("TEST %s FAILED (%0d errors)", test_name, errors);
      $fatal(1, "TEST %s FAILED (%0d errors)", test_name, errors);
    end
  endtask
