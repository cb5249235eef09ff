// Top-level tests, included in tb_mrg

  // Open-order table hash, for IDs that share every candidate set
  localparam longint unsigned HashMask[4][13] = '{
      '{
          64'h7B72CD6DEC4A549F,
          64'h2554A2779A578DCE,
          64'hA882B8D9BC86DDCC,
          64'hE54AF6A657F9DAB0,
          64'h57C7F47BE9CEECF1,
          64'h70850C80ECF2C677,
          64'h288810CF631403E7,
          64'h9806A42CBF45E718,
          64'h83D68661B1FBE0D2,
          64'hEFA3EA0FA8D602CC,
          64'hA14CE96815D7F609,
          64'hFA0E96923565E566,
          64'hE4EAFDC40A04AC6E
      },
      '{
          64'h33D5868FE1AE5CD1,
          64'h30F90AA1E9CEEB54,
          64'h62E33E2C1CF09D5C,
          64'hC6E9C00285E92A46,
          64'hF3CFCA373F6C1C04,
          64'h026DE4BDFBD4D741,
          64'h594429D95781C787,
          64'h257B3E4469D04AC3,
          64'h9A4FA1AA497D4277,
          64'hB777AF9DAA4E59B2,
          64'h9443F3A379D2FAF0,
          64'h2743CF59018BFA71,
          64'h0E04AA3E7799C560
      },
      '{
          64'h1F5CA74561A0CBB6,
          64'h15CABDA6CA210045,
          64'h36C17818BD618CFE,
          64'h53E5E04FAE6F9FC5,
          64'h03B71CFB878362AC,
          64'hF4C8D8DE32A95861,
          64'h475DD582F56C8D74,
          64'hC2AACFC147401CE9,
          64'hFFBFD3A681CD779A,
          64'h2187FDC33003620A,
          64'h21237D9E481A16D0,
          64'h205F509B221120B3,
          64'h931F8E00E211CB1D
      },
      '{
          64'h7977C21CCF6AD539,
          64'h4941771D86E69EB6,
          64'h33459B51F9AA130E,
          64'h4DDA670143B3DCDD,
          64'hE8BA815BF0A87A4D,
          64'h083DDAEC42AA12AA,
          64'h973632C8EF59DEF7,
          64'h7FB85C53A5F9BC3D,
          64'h90A761AE64BB2ECD,
          64'h5D5283E473CA60CE,
          64'h2A543DF5E3E06F77,
          64'h4DF3875D1D613EB2,
          64'h6D16280FB2B2B389
      }
  };
  localparam int SetBits = Build ? 13 : 10;

  function automatic int set_of(longint unsigned id, int bank);
    int set = 0;
    for (int j = 0; j < SetBits; j++) set |= int'(^(id & HashMask[bank][j])) << j;
    return set;
  endfunction

  // IDs whose sets match in all four banks: the base XOR vectors of the hash's null space
  function automatic void colliding_ids(longint unsigned base, int count,
                                        ref longint unsigned ids[$]);
    longint unsigned rows[$];
    int pivots[$];
    longint unsigned basis[$];
    int row = 0;
    for (int b = 0; b < 4; b++) for (int j = 0; j < SetBits; j++) rows.push_back(HashMask[b][j]);

    // Reduce to row echelon form over GF(2)
    for (int col = 0; col < 64 && row < rows.size(); col++) begin
      int pick = -1;
      for (int i = row; i < rows.size(); i++)
      if (rows[i][col]) begin
        pick = i;
        break;
      end
      if (pick < 0) continue;
      begin
        longint unsigned swap = rows[row];
        rows[row]  = rows[pick];
        rows[pick] = swap;
      end
      for (int i = 0; i < rows.size(); i++) if (i != row && rows[i][col]) rows[i] ^= rows[row];
      pivots.push_back(col);
      row++;
    end

    // One basis vector per free column
    for (int col = 0; col < 64 && basis.size() < 8; col++) begin
      longint unsigned v = 0;
      bit free_col = 1;
      foreach (pivots[i]) if (pivots[i] == col) free_col = 0;
      if (!free_col) continue;
      v[col] = 1;
      foreach (pivots[i]) v[pivots[i]] = rows[i][col];
      basis.push_back(v);
    end

    ids.delete();
    for (int n = 0; n < count; n++) begin
      longint unsigned id = base;
      for (int i = 0; i < basis.size(); i++) if (n[i]) id ^= basis[i];
      ids.push_back(id);
    end
  endfunction

  // Test parameters
  function automatic longint plus_orders(longint fallback);
    longint value;
    if ($value$plusargs("ORDERS=%d", value)) return value;
    return fallback;
  endfunction

  int base_instrument;
  int unsigned base_price;

  function automatic msg_t plain_new(longint unsigned id, int account = 0, bit sell = 0,
                                     int unsigned qty = 10, int unsigned price = 0,
                                     int instrument = -1, int session = 0);
    if (instrument < 0) instrument = base_instrument;
    if (price == 0) price = mid_price(instrument);
    return order_of(TypeNew, sell, account, instrument, price, qty, id, session);
  endfunction

  task automatic pick_base();
    base_instrument = setup.traded[0];
    base_price = mid_price(base_instrument);
  endtask

  // Dedicated instrument with a band of 990 to 1010 and tick 1
  task automatic flat_instrument(int index, int cls = 2);
    config_instrument(index, 1, 0, cls, 1, 100000, 64'd1 << 50);
    repeat (3) trade_and_wait(index, 1000);
  endtask

  // Probes at the edges of the latest band
  task automatic probe_band(int instrument, string what);
    int unsigned low = band_low[instrument];
    int unsigned high = band_high[instrument];
    wait_until(band_cycle[instrument] - 2);
    if (!band_valid[instrument]) begin
      order_case(plain_new(new_id(), 0, 0, 1, 1000, instrument), ReasonPriceBand, {
                 what, ": band not valid"});
      return;
    end
    order_case(plain_new(new_id(), 0, 0, 1, low == 0 ? 1 : low, instrument), 0, $sformatf(
               "%s: at low %0d", what, low));
    order_case(plain_new(new_id(), 0, 1, 1, high, instrument), 0, $sformatf(
               "%s: at high %0d", what, high));
    if (low > 1)
      order_case(plain_new(new_id(), 0, 0, 1, low - 1, instrument), ReasonPriceBand, $sformatf(
                 "%s: below low", what));
    if (high != 32'hFFFF_FFFF)
      order_case(plain_new(new_id(), 0, 1, 1, high + 1, instrument), ReasonPriceBand, $sformatf(
                 "%s: above high", what));
  endtask

  // Release a directed report and let it reach the exposure totals
  task automatic report_and_settle(msg_t m);
    send_report(m);
    wait_inputs_idle();
    wait_cycles(20);
  endtask

  task automatic smoke_registers();
    int rw[] = '{
        RegInsIndex,
        RegInsFlags,
        RegInsTick,
        RegInsMaxQty,
        RegInsMaxNotionalLo,
        RegInsMaxNotionalHi,
        RegAccIndex,
        RegAccMaxOpenBuyLo,
        RegAccMaxOpenBuyHi,
        RegAccMaxOpenSellLo,
        RegAccMaxOpenSellHi,
        RegAccMaxLongLo,
        RegAccMaxLongHi,
        RegAccMaxShortLo,
        RegAccMaxShortHi,
        RegAccThrInterval,
        RegAccThrBurst,
        RegClsIndex,
        RegClsK,
        RegClsFactor,
        RegClsMinWidth,
        RegClsMaxWidth,
        RegClsAucFraction,
        RegClsAucStep,
        RegClsAucMin,
        RegSesIndex,
        RegSesThrInterval,
        RegSesThrBurst,
        RegInsSecurity,
        RegSecIndex,
        RegSecFlags,
        RegSecMaxLongLo,
        RegSecMaxLongHi,
        RegSecMaxShortLo,
        RegSecMaxShortHi,
        RegAccStp,
        RegStpIndex
    };
    int unmapped[] = '{
        'h0030,
        'h0034,
        'h0038,
        'h0102,
        'h0120,
        'h0204,
        'h0238,
        'h0324,
        'h0410,
        'h0538,
        'h0608,
        'h0650,
        'h0800,
        'h1400,
        'h2000,
        'hFFFC
    };
    int read_only[] = '{
        RegId,
        RegVersion,
        RegBuild,
        RegSecurities,
        RegStatus,
        RegSecPositionLo,
        RegSecOpenSellHi,
        RegCounterBase,
        RegCounterBase + 4
    };
    int commits[] = '{RegInsCommit, RegAccCommit, RegClsCommit, RegSesCommit, RegSecCommit, RegSecRead,
                      RegStpRead};
    mrg_tb_axil_op same_write;
    mrg_tb_axil_op same_read;
    longint start;

    $display("cycle %0d: register map", cycle);
    reg_expect(RegId, IdValue, "ID");
    // Major version here, the full value and the leg registers in legs_registers
    begin
      int unsigned version;
      reg_read(RegVersion, version);
      if (version[31:16] != VersionValue[31:16])
        fail("register", $sformatf("VERSION 0x%08h, major version 0x%04h expected", version,
                                   VersionValue[31:16]));
    end
    reg_expect(RegBuild, Lanes | (ReportLanes << 4) | (MdLanes << 8), "BUILD");
    reg_expect(RegInstruments, Instruments, "INSTRUMENTS");
    reg_expect(RegAccounts, Accounts, "ACCOUNTS");
    reg_expect(RegSessions, Sessions, "SESSIONS");
    reg_expect(RegSecurities, Securities, "SECURITIES");
    reg_expect(RegStatus, 1, "STATUS after initialization");
    reg_expect(RegCtrl, 0, "CTRL after reset");
    foreach (rw[i]) reg_expect(rw[i], 0, "reset value");

    // Field masks
    foreach (rw[i]) begin
      reg_write(rw[i], 32'hFFFF_FFFF);
      reg_expect(rw[i], reg_mask(rw[i]), "written with ones");
      reg_write(rw[i], 32'h0);
      reg_expect(rw[i], 0, "written with zero");
    end

    // Errors: a bresp or rresp other than the map's fails in the monitor
    foreach (unmapped[i]) begin
      reg_write(unmapped[i], 32'h1234_5678);
      reg_expect(unmapped[i], 0, "unmapped");
    end
    foreach (read_only[i]) reg_write(read_only[i], 32'hFFFF_FFFF);
    reg_expect(RegId, IdValue, "ID after a write");
    reg_expect(RegStatus, 1, "STATUS after a write");
    foreach (commits[i]) reg_expect(commits[i], 0, "write-only");

    // A read in the cycle of a write to the same register returns the old value
    reg_write(RegInsTick, 32'h1234);
    start = cycle + 4;
    same_write = reg_write_nb(RegInsTick, 32'h5678, start);
    same_read = reg_read_nb(RegInsTick, start);
    wait_op(same_write);
    wait_op(same_read);
    if (same_write.accept_cycle != same_read.accept_cycle)
      fail("intent", $sformatf(
           "same-cycle access: write accepted in %0d, read in %0d",
           same_write.accept_cycle,
           same_read.accept_cycle
           ));
    else if (same_read.rdata != 32'h1234)
      fail("register", $sformatf(
           "read in the cycle of a write returned 0x%08h, expected 0x1234", same_read.rdata));
    reg_expect(RegInsTick, 32'h5678, "after the same-cycle write");

    // Address and data together, address first and data first, a commit among them
    begin
      int aw_delays[] = '{0, 3, 0, 1, 0, 2};
      int w_delays[] = '{0, 0, 3, 0, 1, 0};
      int addrs[] = '{RegInsTick, RegInsTick, RegInsTick, RegClsFactor, RegClsFactor, RegSesCommit};
      mrg_tb_axil_op op;
      $display("cycle %0d: write address and data in either order", cycle);
      reg_write(RegSesIndex, Sessions);
      foreach (aw_delays[i]) begin
        int unsigned value = 32'h0000_0100 + i;
        op = reg_write_nb(addrs[i], value);
        op.aw_delay = aw_delays[i];
        op.w_delay  = w_delays[i];
        wait_op(op);
        if ((aw_delays[i] > w_delays[i]) != (op.aw_taken > op.w_taken) ||
            (aw_delays[i] < w_delays[i]) != (op.aw_taken < op.w_taken))
          fail("intent", $sformatf(
               "write %0d: address taken in %0d, data in %0d, delays %0d and %0d",
               i,
               op.aw_taken,
               op.w_taken,
               aw_delays[i],
               w_delays[i]
               ));
        if (reg_access(addrs[i]) == AccessRw)
          reg_expect(addrs[i], value & reg_mask(addrs[i]), "written with address and data apart");
      end
      reg_write(RegSesIndex, 0);
      reg_write(RegInsTick, 0);
      reg_write(RegClsFactor, 0);
    end

    // Indexes past the build's count: accepted, commit changes nothing
    reg_write(RegInsIndex, Instruments + 3);
    reg_write(RegInsFlags, 1);
    reg_write(RegInsCommit, 0);
    reg_write(RegAccIndex, Accounts);
    reg_write(RegAccCommit, 0);
    reg_write(RegSesIndex, Sessions);
    reg_write(RegSesCommit, 0);
    reg_write(RegInsFlags, 0);
    reg_write(RegInsTick, 0);
  endtask

  // smoke: registers, configuration and a short clean run
  task automatic test_smoke();
    /*verilator no_inline_task*/
    cycle_limit = 40000;
    boot();
    smoke_registers();
    setup_standard();
    pick_base();
    order_case(plain_new(new_id()), 0, "buy inside the band");
    order_case(plain_new(new_id(), 1, 1), 0, "sell inside the band");
    order_case(plain_new(new_id(), 0, 0, 10, band_high[base_instrument] + 1), ReasonPriceBand,
               "buy above the band");
    start_traffic(plus_orders(300), 40, 200, 30);
    wait_traffic();
  endtask

  // reasons: every reject reason, lowest code first
  task automatic test_reasons();
    /*verilator no_inline_task*/
    longint unsigned x;
    longint unsigned y;
    longint unsigned z;
    longint unsigned ids[$];
    longint start;
    int t0;
    int unsigned p0;
    int notional_ins = scaled(43);
    int overflow_ins = scaled(44);

    cycle_limit = 80000;
    exchange.enabled = 0;
    boot();
    setup_standard();
    config_session(5, 1_000_000, 0);
    config_account(9, 64'd1 << 50, 64'd1 << 50, 64'd1 << 50, 64'd1 << 50, 1_000_000, 0);
    config_account(10, 1000, 1000, 64'd1 << 50, 64'd1 << 50);
    config_account(11, 64'd1 << 50, 64'd1 << 50, 1000, 1000);
    config_instrument(notional_ins, 1, 0, 2, 100, 1_000_000, 1_000_000);
    config_instrument(overflow_ins, 1, 0, 2, 65535, 32'hFFFF_FFFF, Max63);
    trade_and_wait(notional_ins, 10000);
    trade_and_wait(overflow_ins, 32'hF000_0000);
    pick_base();
    t0 = base_instrument;
    p0 = base_price;

    // 1
    order_case(plain_new(new_id()), ReasonMalformed, "MALFORMED three beats", 0, 3);
    order_case(plain_new(new_id()), ReasonMalformed, "MALFORMED six beats", 0, 6);
    order_case(plain_new(new_id()), ReasonMalformed, "MALFORMED tkeep", 0, 4, 2);
    order_case(order_of(8'h07, 0, Accounts, t0, 0, 0, new_id()), ReasonMalformed,
               "MALFORMED with field errors", 0, 5);

    // 2
    order_case(order_of(8'h07, 0, 0, t0, p0, 10, new_id()), ReasonField, "FIELD type 7");
    order_case(order_of(8'h00, 0, 0, t0, p0, 10, new_id()), ReasonField, "FIELD type 0");
    order_case(order_of(8'h81, 0, 0, t0, p0, 10, new_id()), ReasonField, "FIELD type 0x81");
    order_case(plain_new(new_id(), 0, 0, 10, p0, t0, Sessions), ReasonField, "FIELD session");
    order_case(plain_new(new_id(), Accounts), ReasonField, "FIELD account");
    order_case(plain_new(new_id(), 0, 0, 10, p0, Instruments), ReasonField, "FIELD instrument");
    order_case(plain_new(new_id(), 0, 0, 0), ReasonField, "FIELD quantity zero");
    order_case(order_of(TypeNew, 0, 0, t0, 0, 10, new_id()), ReasonField, "FIELD price zero");
    order_case(order_of(TypeCancel, 0, 0, t0, 0, 0, new_id(), Sessions), ReasonField,
               "FIELD cancel session");

    // 3
    start = cycle + 6;
    kill_pulse[start+3] = 1;
    order_case(plain_new(new_id()), ReasonKill, "KILL from kill_i in the arrival cycle", start);
    start = cycle + 6;
    kill_pulse[start+2] = 1;
    kill_pulse[start+4] = 1;
    order_case(plain_new(new_id()), 0, "kill_i around, not in, the arrival cycle", start);
    start = cycle + 6;
    kill_pulse[start+3] = 1;
    order_case(plain_new(new_id(), 0, 0, 10, 1000, scaled(41)), ReasonKill,
               "KILL before INSTRUMENT", start);

    // 4, 5
    order_case(plain_new(new_id(), 0, 0, 10, 6000, scaled(41)), ReasonInstrument,
               "INSTRUMENT not valid");
    order_case(plain_new(new_id(), 0, 0, 10, 6000, scaled(600)), ReasonInstrument,
               "INSTRUMENT never configured");
    order_case(plain_new(new_id(), 0, 0, 10, mid_price(scaled(40)), scaled(40)), ReasonRestricted,
               "RESTRICTED");
    order_case(plain_new(new_id(), 0, 0, 10, 1, scaled(40)), ReasonRestricted,
               "RESTRICTED before PRICE_BAND");

    // 6
    x = new_id();
    order_case(plain_new(x), 0, "new order X");
    order_case(plain_new(x, 1, 1), ReasonDuplicate, "DUPLICATE of X");
    order_case(plain_new(x, 0, 0, 10, 1), ReasonDuplicate, "DUPLICATE before PRICE_BAND");

    // 7
    order_case(order_of(TypeCancel, 0, 0, t0, p0, 10, new_id()), ReasonUnknown,
               "UNKNOWN_ORDER cancel");
    order_case(order_of(TypeReplace, 0, 0, t0, p0, 10, new_id()), ReasonUnknown,
               "UNKNOWN_ORDER replace");

    // 8
    order_case(order_of(TypeReplace, 1, 0, t0, p0, 10, x), ReasonMismatch, "MISMATCH side");
    order_case(order_of(TypeReplace, 0, 1, t0, p0, 10, x), ReasonMismatch, "MISMATCH account");
    order_case(order_of(TypeReplace, 0, 0, setup.traded[1], mid_price(setup.traded[1]), 10, x),
               ReasonMismatch, "MISMATCH instrument");

    // 9
    order_case(order_of(TypeCancel, 0, 0, t0, 0, 0, x), 0, "cancel X, zero price and quantity");
    order_case(order_of(TypeCancel, 0, 0, t0, p0, 10, x), ReasonPending,
               "PENDING cancel on cancel");
    order_case(order_of(TypeReplace, 0, 0, t0, p0, 20, x), ReasonPending,
               "PENDING replace on cancel");
    y = new_id();
    order_case(plain_new(y), 0, "new order Y");
    wait_cycles(10);
    order_case(order_of(TypeReplace, 0, 0, t0, p0, 20, y), 0, "replace Y");
    order_case(order_of(TypeReplace, 0, 0, t0, p0, 30, y), ReasonPending,
               "PENDING replace on replace");
    order_case(order_of(TypeCancel, 0, 0, t0, p0, 10, y), 0, "cancel Y with a replace pending");

    // 10
    z = new_id();
    order_case(plain_new(z), 0, "new order Z");
    start = cycle + 10;
    send_report(report_of(RptAck, z), start - 4);
    order_case(order_of(TypeReplace, 0, 0, t0, p0, 20, z), ReasonBusy,
               "BUSY: acknowledgement four cycles before", start);

    // 11
    order_case(plain_new(new_id(), 0, 0, 10, band_high[t0] + 1), ReasonPriceBand,
               "PRICE_BAND above high");
    order_case(plain_new(new_id(), 0, 1, 10, band_low[t0] - 1), ReasonPriceBand,
               "PRICE_BAND below low");
    order_case(plain_new(new_id(), 0, 0, 10, 5000, scaled(42)), ReasonPriceBand,
               "PRICE_BAND with no market data");
    order_case(order_of(TypeReplace, 0, 0, t0, band_high[t0] + 1, 10, z), ReasonPriceBand,
               "PRICE_BAND on a replace");

    // 12, 13
    order_case(plain_new(new_id(), 0, 0, setup.instrument_records[t0].max_qty + 1), ReasonMaxQty,
               "MAX_QTY");
    order_case(plain_new(new_id(), 0, 0, setup.instrument_records[t0].max_qty), 0,
               "quantity at MAX_QTY");
    order_case(plain_new(new_id(), 0, 0, 1, 10000, notional_ins), 0, "notional at the maximum");
    order_case(plain_new(new_id(), 0, 0, 2, 10000, notional_ins), ReasonMaxNotional,
               "MAX_NOTIONAL");
    order_case(plain_new(new_id(), 0, 0, 32'hFFFF_FFFF, 32'hF000_0000, overflow_ins),
               ReasonMaxNotional, "MAX_NOTIONAL past 2^63");

    // 14, 15
    order_case(plain_new(new_id(), 0, 0, 10, p0, t0, 5), 0, "first order of session 5");
    order_case(plain_new(new_id(), 0, 0, 10, p0, t0, 5), ReasonThrSession, "THR_SESSION");
    order_case(order_of(TypeCancel, 0, 0, t0, p0, 10, z, 5), 0, "cancel is not throttled");
    order_case(plain_new(new_id(), 9), 0, "first order of account 9");
    order_case(plain_new(new_id(), 9), ReasonThrAccount, "THR_ACCOUNT");
    order_case(plain_new(new_id(), 9, 0, 10, p0, t0, 5), ReasonThrSession,
               "THR_SESSION before THR_ACCOUNT");

    // 16 to 19
    order_case(plain_new(new_id(), 10, 0), ReasonOpenBuy, "OPEN_BUY");
    order_case(plain_new(new_id(), 10, 1), ReasonOpenSell, "OPEN_SELL");
    order_case(plain_new(new_id(), 11, 0), ReasonLong, "LONG");
    order_case(plain_new(new_id(), 11, 1), ReasonShort, "SHORT");

    // 20
    colliding_ids(new_id(), 17, ids);
    foreach (ids[i])
      for (int b = 0; b < 4; b++)
        if (set_of(ids[i], b) != set_of(ids[0], b))
          fail("intent", $sformatf("ID 0x%016h misses bank %0d's set", ids[i], b));
    for (int i = 0; i < 16; i++)
      order_case(plain_new(ids[i], 0, 0, 1), 0, $sformatf("colliding ID %0d", i));
    order_case(plain_new(ids[16], 0, 0, 1), ReasonTableFull, "TABLE_FULL");
    order_case(plain_new(ids[3], 0, 0, 1), ReasonDuplicate, "DUPLICATE before TABLE_FULL");
    order_case(plain_new(ids[16], 10, 0, 1), ReasonOpenBuy, "OPEN_BUY before TABLE_FULL");
    order_case(order_of(TypeCancel, 0, 0, t0, 0, 0, ids[5]), 0, "cancel a colliding ID");
    send_report(report_of(RptCancelled, ids[5]));
    wait_inputs_idle();
    wait_cycles(20);
    order_case(plain_new(ids[16], 0, 0, 1), 0, "the freed slot takes the 17th ID");
  endtask

  // cancel_replace: order lifecycle through cancels, replaces and their reports
  task automatic test_cancel_replace();
    /*verilator no_inline_task*/
    longint unsigned x;
    longint unsigned y;
    longint unsigned w;
    int t0;
    int unsigned p0;

    cycle_limit = 40000;
    exchange.enabled = 0;
    boot();
    setup_standard();
    pick_base();
    t0 = base_instrument;
    p0 = base_price;

    x  = new_id();
    order_case(plain_new(x, 2), 0, "new X");
    order_case(order_of(TypeReplace, 0, 2, t0, p0, 20, x), ReasonBusy, "replace X as it opens");
    wait_cycles(10);
    order_case(order_of(TypeReplace, 0, 2, t0, p0, 20, x), 0, "replace X while pending new");
    report_and_settle(report_of(RptAck, x));
    report_and_settle(report_of(RptReplaced, x));
    order_case(order_of(TypeReplace, 0, 2, t0, p0, 5, x), 0, "replace X after replaced");
    report_and_settle(report_of(RptRejected, x, 0, 0, 3));
    order_case(order_of(TypeReplace, 0, 2, t0, p0 + 1, 5, x), 0, "replace X after its reject");
    order_case(order_of(TypeCancel, 0, 2, t0, 0, 0, x), 0, "cancel X with a replace pending");
    report_and_settle(report_of(RptRejected, x, 0, 0, 2));
    order_case(order_of(TypeCancel, 0, 2, t0, 0, 0, x), 0, "cancel X after its reject");
    report_and_settle(report_of(RptReplaced, x));
    report_and_settle(report_of(RptCancelled, x));
    order_case(order_of(TypeCancel, 0, 2, t0, 0, 0, x), ReasonUnknown, "cancel X after cancelled");
    order_case(plain_new(x, 2), 0, "X again once closed");

    y = new_id();
    order_case(plain_new(y, 2, 1), 0, "new Y");
    report_and_settle(report_of(RptRejected, y, 0, 0, 1));
    order_case(order_of(TypeReplace, 1, 2, t0, p0, 5, y), ReasonUnknown,
               "replace Y after its new was rejected");

    w = new_id();
    order_case(plain_new(w, 2, 1, 100), 0, "new W");
    report_and_settle(report_of(RptAck, w));
    report_and_settle(report_of(RptPartial, w, p0, 40));
    order_case(order_of(TypeReplace, 1, 2, t0, p0, 200, w), 0, "replace W up");
    report_and_settle(report_of(RptPartial, w, p0, 10));
    report_and_settle(report_of(RptReplaced, w));
    order_case(order_of(TypeReplace, 1, 2, t0, p0, 1, w), 0, "replace W down");
    report_and_settle(report_of(RptReplaced, w));
    report_and_settle(report_of(RptFull, w, p0, 1));
    order_case(order_of(TypeReplace, 1, 2, t0, p0, 1, w), ReasonUnknown,
               "replace W after full fill");

    // Strategy traffic with the TCP engine answering
    exchange.enabled = 1;
    start_traffic(plus_orders(600), 50, 300, 20);
    wait_traffic();
  endtask

  // reports: releases by every report type, the R + 16 boundary, dropped reports
  task automatic test_reports();
    /*verilator no_inline_task*/
    int instrument = scaled(45);
    longint unsigned a;
    longint start;
    mrg_tb_sent probe;
    longint unsigned counts[8];

    cycle_limit = 40000;
    exchange.enabled = 0;
    boot();
    setup_standard();
    flat_instrument(instrument);

    // One order of 1000 x 1000 fills the account
    config_account(12, 1_000_000, 1_000_000, 64'd1 << 50, 64'd1 << 50);

    // Full fill: released from R + 16, not earlier
    a = new_id();
    order_case(plain_new(a, 12, 0, 1000, 1000, instrument), 0, "A fills the open buy");
    order_case(plain_new(new_id(), 12, 0, 1, 1000, instrument), ReasonOpenBuy,
               "one more is too much");
    start = cycle + 8;
    send_report(report_of(RptFull, a, 1000, 1000), start);
    order_case(plain_new(new_id(), 12, 0, 1000, 1000, instrument), ReasonOpenBuy,
               "probe with I = R + 15", start + 15);
    wait_cycles(20);
    a = new_id();
    order_case(plain_new(a, 12, 0, 1000, 1000, instrument), 0, "probe after the fill's release");

    // Cancelled: the probe at I = R + 16 sees the release
    order_case(order_of(TypeCancel, 0, 12, instrument, 0, 0, a), 0, "cancel the probe order");
    start = cycle + 8;
    send_report(report_of(RptCancelled, a), start);
    a = new_id();
    order_case(plain_new(a, 12, 0, 1000, 1000, instrument), 0, "probe with I = R + 16", start + 16);

    // Ack releases nothing, a partial fill releases its part
    report_and_settle(report_of(RptAck, a));
    order_case(plain_new(new_id(), 12, 0, 1, 1000, instrument), ReasonOpenBuy,
               "ack releases nothing");
    report_and_settle(report_of(RptPartial, a, 999, 300));
    order_case(plain_new(new_id(), 12, 0, 300, 1000, instrument), 0, "partial fill released 300");
    order_case(plain_new(new_id(), 12, 0, 1, 1000, instrument), ReasonOpenBuy, "and no more");

    // Replaced and rejected replace
    order_case(order_of(TypeReplace, 0, 12, instrument, 1000, 100, a), 0, "replace down to 100");
    report_and_settle(report_of(RptReplaced, a));
    order_case(plain_new(new_id(), 12, 0, 600, 1000, instrument), 0, "replaced released 600");
    order_case(order_of(TypeReplace, 0, 12, instrument, 1000, 50, a), 0, "replace down to 50");
    report_and_settle(report_of(RptRejected, a, 0, 0, 3));
    order_case(plain_new(new_id(), 12, 0, 1, 1000, instrument), ReasonOpenBuy,
               "rejected replace releases nothing");

    // Rejected new closes and releases
    config_account(13, 1_000_000, 1_000_000, 64'd1 << 50, 64'd1 << 50);
    a = new_id();
    order_case(plain_new(a, 13, 1, 1000, 1000, instrument), 0, "sell fills account 13");
    report_and_settle(report_of(RptRejected, a, 0, 0, 1));
    a = new_id();
    order_case(plain_new(a, 13, 1, 1000, 1000, instrument), 0, "rejected new released it");

    // Dropped reports against a live order with nothing pending
    for (int i = 0; i < 8; i++) counts[i] = mrg_model_counter(i);
    report_and_settle(report_of(RptAck, a));
    report_and_settle(report_of(RptFull, new_id(), 1000, 5));
    report_and_settle(report_of(RptAck, a));
    report_and_settle(report_of(RptReplaced, a));
    report_and_settle(report_of(RptRejected, a, 0, 0, 2));
    report_and_settle(report_of(RptRejected, a, 0, 0, 3));
    report_and_settle(report_of(RptRejected, a, 0, 0, 1));
    report_and_settle(report_of(RptPartial, a, 0, 5));
    report_and_settle(report_of(RptRejected, a, 0, 0, 4));
    send_report(report_of(RptAck, a), 0, 0, 3);
    send_report(report_of(RptAck, a), 0, 0, 4, 1);
    send_report(report_of(8'h26, a), 0, 0, 4);
    wait_inputs_idle();
    wait_cycles(20);
    if (mrg_model_counter(
            CntRptUnknown
        ) - counts[CntRptUnknown] != 1 || mrg_model_counter(
            CntRptUnexpected
        ) - counts[CntRptUnexpected] != 5 || mrg_model_counter(
            CntRptMalformed
        ) - counts[CntRptMalformed] != 5 || mrg_model_counter(
            CntRptApplied
        ) - counts[CntRptApplied] != 1)
      fail("intent", $sformatf(
           "dropped reports: unknown +%0d (1), unexpected +%0d (5), malformed +%0d (5), applied +%0d (1)",
           mrg_model_counter(
               CntRptUnknown
           ) - counts[CntRptUnknown],
           mrg_model_counter(
               CntRptUnexpected
           ) - counts[CntRptUnexpected],
           mrg_model_counter(
               CntRptMalformed
           ) - counts[CntRptMalformed],
           mrg_model_counter(
               CntRptApplied
           ) - counts[CntRptApplied]
           ));

    // Full-rate reports from the TCP engine
    exchange.enabled = 1;
    exchange.per_mille_unknown = 50;
    exchange.per_mille_unexpected = 50;
    exchange.per_mille_malformed = 20;
    exchange.latency_min = 12;
    exchange.latency_max = 60;
    start_traffic(plus_orders(800), 60, 300, 20);
    wait_traffic();
  endtask

  // band_live: market data moves the band, seen exactly from U + 34
  task automatic test_band_live();
    /*verilator no_inline_task*/
    int instrument = scaled(46);
    int unsigned price;
    longint at;
    longint previous;

    cycle_limit = 40000;
    exchange.enabled = 0;
    boot();

    // Check the band from the initialization at the top price. The last instrument is
    // used because the sweep of its own commit reaches it last.
    config_instrument(Instruments - 1, 1, 0, 0, 1, 100000, 64'd1 << 50);
    order_case(plain_new(new_id(), 0, 0, 1, 32'hFFFF_FFFF, Instruments - 1), ReasonPriceBand,
               "no market data yet, price 2^32 - 1");

    setup_standard();
    config_instrument(instrument, 1, 0, 3, 1, 100000, 64'd1 << 50);
    price = 20000;
    repeat (4) trade_and_wait(instrument, price);
    probe_band(instrument, "steady trades");

    // Trades walk the band
    for (int i = 0; i < 6; i++) begin
      price += 17;
      trade_and_wait(instrument, price);
      probe_band(instrument, $sformatf("walk %0d", i));
    end

    // Quotes set the reference to the mid
    previous = band_cycle[instrument];
    send_md(md_msg(MdQuote, instrument, price + 100, price + 141));
    wait_band(instrument, previous);
    probe_band(instrument, "quote");

    // One cycle before the band is visible
    previous = band_cycle[instrument];
    price += 300;
    send_md(md_msg(MdTrade, instrument, price, 1));
    while (band_cycle[instrument] == previous) @(negedge clk);
    at = band_cycle[instrument];
    order_case(plain_new(new_id(), 0, 0, 1, price, instrument), ReasonPriceBand,
               "jump, order at A = U + 33", at - 4);

    // Exactly when it is visible
    wait_cycles(40);
    previous = band_cycle[instrument];
    price += 300;
    send_md(md_msg(MdTrade, instrument, price, 1));
    while (band_cycle[instrument] == previous) @(negedge clk);
    at = band_cycle[instrument];
    order_case(plain_new(new_id(), 0, 0, 1, price, instrument), 0, "jump, order at A = U + 34",
               at - 3);

    // Same with a quote
    wait_cycles(40);
    previous = band_cycle[instrument];
    price -= 300;
    send_md(md_msg(MdQuote, instrument, price, price));
    while (band_cycle[instrument] == previous) @(negedge clk);
    at = band_cycle[instrument];
    order_case(plain_new(new_id(), 0, 1, 1, price, instrument), ReasonPriceBand,
               "quote, order at A = U + 33", at - 4);
    wait_cycles(40);
    previous = band_cycle[instrument];
    price -= 300;
    send_md(md_msg(MdQuote, instrument, price, price));
    while (band_cycle[instrument] == previous) @(negedge clk);
    at = band_cycle[instrument];
    order_case(plain_new(new_id(), 0, 1, 1, price, instrument), 0, "quote, order at A = U + 34",
               at - 3);

    // Random traffic with live market data
    exchange.enabled = 1;
    start_traffic(plus_orders(600), 50, 1500, 70);
    wait_traffic();
  endtask

  // malformed: runts right after full messages, long frames, bad tkeep, on every stream
  task automatic test_malformed();
    /*verilator no_inline_task*/
    mrg_tb_sent sent[$];
    int reasons[$];
    longint start;

    cycle_limit = 60000;
    boot();
    setup_standard();
    pick_base();

    // Every lane starts together, so runts meet full messages on all lanes in the same cycles
    start = cycle + 6;
    for (int l = 0; l < Lanes; l++) begin
      // Runts of one to three beats right behind full messages
      for (int n = 1; n <= 3; n++) begin
        sent.push_back(submit(plain_new(new_id()), start, l));
        reasons.push_back(0);
        sent.push_back(submit(plain_new(new_id()), start, l, n));
        reasons.push_back(ReasonMalformed);
      end

      // Runts in a row, then long frames and bad tkeep
      for (int n = 0; n < 4; n++) begin
        sent.push_back(submit(plain_new(new_id()), start, l, 1));
        reasons.push_back(ReasonMalformed);
      end
      sent.push_back(submit(plain_new(new_id()), start, l));
      reasons.push_back(0);
      for (int n = 5; n <= 9; n++) begin
        sent.push_back(submit(plain_new(new_id()), start, l, n));
        reasons.push_back(ReasonMalformed);
        sent.push_back(submit(plain_new(new_id()), start, l, 2));
        reasons.push_back(ReasonMalformed);
      end
      for (int b = 0; b < 4; b++) begin
        sent.push_back(submit(plain_new(new_id()), start, l, 4, b));
        reasons.push_back(ReasonMalformed);
      end
      sent.push_back(submit(plain_new(new_id()), start, l, 6, 5));
      reasons.push_back(ReasonMalformed);
      sent.push_back(submit(order_of(8'h09, 0, 0, base_instrument, 0, 0, new_id()), start, l, 2));
      reasons.push_back(ReasonMalformed);
      sent.push_back(submit(plain_new(new_id()), start, l));
      reasons.push_back(0);
    end

    foreach (sent[i])
      expect_outcome(sent[i], reasons[i], $sformatf(
                     "lane %0d framing case %0d (%0d beats)", sent[i].lane, i,
                     sent[i].frame.data.size()));

    // Runts right behind full messages wait in the input register
    $display("cycle %0d: %0d tlast beats held and then taken", cycle, held_tlasts);
    if (held_tlasts < Lanes)
      fail("intent", $sformatf("%0d tlast beats held, expected one per lane or more", held_tlasts));

    // Reports and market data
    for (int n = 1; n <= 8; n++) begin
      if (n == 4) continue;
      send_report(report_of(RptAck, new_id()), 0, 0, n);
      send_md(md_msg(MdTrade, base_instrument, base_price, 1), 0, 0, n);
    end
    for (int b = 0; b < 4; b++) begin
      send_report(report_of(RptAck, new_id()), 0, 0, 4, b);
      send_md(md_msg(MdTrade, base_instrument, base_price, 1), 0, 0, 4, b);
    end
    send_md(md_msg(8'h32, base_instrument, base_price, 1));
    send_md(md_msg(MdTrade, Instruments, base_price, 1));
    send_md(md_msg(MdTrade, base_instrument, 0, 1));
    send_md(md_msg(MdQuote, base_instrument, base_price + 1, base_price));
    send_md(md_msg(MdQuote, base_instrument, 0, base_price));
    send_md(md_msg(MdQuote, base_instrument, base_price, 0));
    send_report(report_of(RptPartial, new_id(), 0, 10));
    send_report(report_of(RptFull, new_id(), 10, 0));
    send_report(report_of(RptRejected, new_id(), 0, 0, 0));
    send_report(report_of(8'h1F, new_id()));
    wait_inputs_idle();
    wait_cycles(30);

    // Send a group of two legs, the fewest a leg 0 may announce, which the model accepts
    begin
      mrg_tb_group pair = group_of(new_id(), 2);
      $display("cycle %0d: group of two legs", cycle);
      send_group(pair);
      wait_inputs_idle();
      wait_cycles(60);
    end

    // Send a cancel with zero price and quantity, which a cancel ignores
    begin
      longint unsigned target = new_id();
      $display("cycle %0d: cancel with zero price and quantity", cycle);
      order_case(plain_new(target), 0, "order for the cancel with zero fields");
      order_case(order_of(TypeCancel, 0, 0, base_instrument, 0, 0, target), 0,
                 "cancel with zero price and quantity");
    end

    // Mixed traffic with many framing errors
    foreach (strategy[l]) begin
      strategy[l].pct_malformed = 35;
      strategy[l].pct_field = 10;
    end
    foreach (feed[m]) feed[m].pct_malformed = 20;
    exchange.per_mille_malformed = 30;
    start_traffic(plus_orders(800), 80, 400, 40);
    wait_traffic();
  endtask

  // backpressure: random egress tready, nothing lost or reordered
  task automatic test_backpressure();
    /*verilator no_inline_task*/
    longint orders = plus_orders(3000);
    cycle_limit = 80 * orders + 40000;
    strict_latency = 0;
    expect_credit_lows = 1;
    log_outcomes = 0;
    boot();
    setup_standard();
    foreach (ord_ready[l]) begin
      ord_ready[l].ready_pct = 30 + rnd(50);
      rej_ready[l].ready_pct = 30 + rnd(50);
    end
    bready_pct = 60;
    rready_pct = 60;
    foreach (strategy[l]) strategy[l].pct_malformed = 3;
    start_traffic(orders, 90, orders, 40);
    while (orders_left > 0) begin
      wait_cycles(500);
      foreach (ord_ready[l]) begin
        ord_ready[l].ready_pct = chance(20) ? 100 : 10 + rnd(90);
        rej_ready[l].ready_pct = chance(20) ? 100 : 10 + rnd(90);
      end
    end
    wait_traffic();
  endtask

  // kill: kill_i and CTRL.KILL block new orders and replaces, cancels pass
  task automatic kill_write_case(bit on, int offset, string what);
    longint start = cycle + 8;
    mrg_tb_axil_op op = reg_write_nb(RegCtrl, on, start);
    mrg_tb_sent sent = submit(plain_new(new_id()), start + offset - 3);
    int seen;
    longint arrival;
    bit killed;
    outcome_of(sent, seen, arrival);
    wait_op(op);
    killed = on ? arrival >= op.w_cycle + 3 : arrival < op.w_cycle + 3;
    if (seen != (killed ? ReasonKill : 0))
      fail("intent", $sformatf(
           "%s: W=%0d A=%0d, model gives %s, expected %s",
           what,
           op.w_cycle,
           arrival,
           reason_name(
               seen
           ),
           killed ? "KILL" : "ACCEPT"
           ));
    else
      $display(
          "cycle %0d: %s: W=%0d A=%0d %s as intended",
          cycle,
          what,
          op.w_cycle,
          arrival,
          reason_name(
              seen
          )
      );
  endtask

  task automatic test_kill();
    /*verilator no_inline_task*/
    longint unsigned x;
    longint unsigned y;
    int t0;
    int unsigned p0;
    int unsigned status;

    cycle_limit = 40000;
    exchange.enabled = 0;
    boot();
    setup_standard();
    pick_base();
    t0 = base_instrument;
    p0 = base_price;
    x  = new_id();
    y  = new_id();
    order_case(plain_new(x), 0, "X before the kill");
    order_case(plain_new(y), 0, "Y before the kill");

    // Held kill_i
    kill_level = 1;
    wait_cycles(2);
    status_expect(3, 3, "kill_i held");
    order_case(plain_new(new_id()), ReasonKill, "new under kill_i");
    order_case(order_of(TypeReplace, 0, 0, t0, p0, 5, x), ReasonKill, "replace under kill_i");
    order_case(order_of(TypeCancel, 0, 0, t0, 0, 0, x), 0, "cancel passes kill_i");
    order_case(order_of(TypeCancel, 0, 0, t0, 0, 0, x), ReasonPending, "cancel still checked");
    order_case(plain_new(new_id(), Accounts), ReasonField, "FIELD before KILL");
    kill_level = 0;
    wait_cycles(2);
    status_expect(3, 1, "kill_i dropped");
    order_case(plain_new(new_id()), 0, "new after kill_i");

    // CTRL.KILL visible from W + 3
    kill_write_case(1, 2, "CTRL.KILL set, A = W + 2");
    status_expect(3, 3, "CTRL.KILL set");
    order_case(plain_new(new_id()), ReasonKill, "new under CTRL.KILL");
    order_case(order_of(TypeReplace, 0, 0, t0, p0, 5, y), ReasonKill, "replace under CTRL.KILL");
    order_case(order_of(TypeCancel, 0, 0, t0, 0, 0, y), 0, "cancel passes CTRL.KILL");
    kill_write_case(0, 2, "CTRL.KILL cleared, A = W + 2");
    status_expect(3, 1, "CTRL.KILL cleared");
    kill_write_case(1, 3, "CTRL.KILL set, A = W + 3");
    kill_write_case(0, 3, "CTRL.KILL cleared, A = W + 3");
    reg_read(RegCtrl, status);
    if (status != 0) fail("register", $sformatf("CTRL reads 0x%08h after clearing", status));

    // Both at once, then random pulses under traffic
    reg_write(RegCtrl, 1);
    kill_level = 1;
    wait_cycles(4);
    kill_level = 0;
    wait_cycles(4);
    order_case(plain_new(new_id()), ReasonKill, "CTRL.KILL after kill_i dropped");
    reg_write(RegCtrl, 0);
    wait_cycles(4);
    exchange.enabled = 1;
    start_traffic(plus_orders(600), 70, 300, 30);
    while (orders_left > 0) begin
      wait_cycles(10 + rnd(60));
      for (int i = 0; i < 4; i++) kill_pulse[cycle+2+rnd(20)] = 1;
      if (chance(20)) begin
        kill_level = 1;
        wait_cycles(rnd(40));
        kill_level = 0;
      end
      if (chance(10)) begin
        reg_write(RegCtrl, 1);
        wait_cycles(rnd(40));
        reg_write(RegCtrl, 0);
      end
    end
    wait_traffic();
  endtask

  // throttle: session and account buckets, time jumps, parameter changes
  task automatic test_throttle();
    /*verilator no_inline_task*/
    mrg_tb_sent sent[$];
    int reason;
    longint arrival;
    int rejects;
    int accepts;

    cycle_limit = 40000;
    exchange.enabled = 0;
    boot();
    setup_standard();
    pick_base();
    config_session(6, 1000, 3000);
    config_account(20, 64'd1 << 50, 64'd1 << 50, 64'd1 << 50, 64'd1 << 50, 2000, 0);
    config_account(21, 64'd1 << 50, 64'd1 << 50, 64'd1 << 50, 64'd1 << 50, 100, 10_000);

    // A burst on session 6 passes the tolerance, then is throttled
    for (int i = 0; i < 12; i++) sent.push_back(submit(plain_new(new_id(), 0, 0, 10, 0, -1, 6)));
    foreach (sent[i]) begin
      outcome_of(sent[i], reason, arrival);
      if (reason == ReasonThrSession) rejects++;
      if (reason == 0) accepts++;
    end
    if (rejects == 0 || accepts < 2)
      fail("intent", $sformatf("session burst: %0d accepted, %0d THR_SESSION", accepts, rejects));

    // A cancel is never throttled, a replace is
    order_case(order_of(TypeCancel, 0, 0, base_instrument, 0, 0, msg_id(sent[0].received), 6), 0,
               "cancel on a throttled session");
    order_case(order_of(
               TypeReplace, 0, 0, base_instrument, base_price, 5, msg_id(sent[1].received), 6),
               ReasonThrSession, "replace on a throttled session");

    // Time jumps forward and the bucket conforms again
    time_offset += 1_000_000;
    wait_cycles(2);
    order_case(plain_new(new_id(), 0, 0, 10, 0, -1, 6), 0, "session 6 after a time jump");

    // Account bucket without tolerance: a rejected order takes no time
    order_case(plain_new(new_id(), 20), 0, "account 20 first");
    order_case(plain_new(new_id(), 20), ReasonThrAccount, "account 20 second");
    time_offset += 2100;
    wait_cycles(2);
    order_case(plain_new(new_id(), 20), 0, "account 20 once the first order's interval passed");
    order_case(plain_new(new_id(), 20), ReasonThrAccount, "account 20 right after");

    // Interval set to zero disables the bucket from I >= W + 3
    config_account(20, 64'd1 << 50, 64'd1 << 50, 64'd1 << 50, 64'd1 << 50, 0, 0);
    for (int i = 0; i < 4; i++)
      order_case(plain_new(new_id(), 20), 0, $sformatf("account 20 unthrottled %0d", i));

    // Tolerant bucket under traffic with time jumps
    setup.account_list.push_back(20);
    setup.account_list.push_back(21);
    setup.session_list.push_back(6);
    exchange.enabled = 1;
    start_traffic(plus_orders(800), 90, 300, 20);
    while (orders_left > 0) begin
      wait_cycles(100 + rnd(200));
      time_offset += rnd(20000);
    end
    wait_traffic();
  endtask

  // exposure: limits, a limit lowered below exposure, a fill racing a pending replace
  task automatic test_exposure();
    /*verilator no_inline_task*/
    int instrument = scaled(47);
    longint unsigned buys[$];
    longint unsigned x;

    cycle_limit = 60000;
    exchange.enabled = 0;
    boot();
    setup_standard();
    flat_instrument(instrument);

    // Ten orders of 1,000,000 fill the open buy
    config_account(16, 10_000_000, 64'd1 << 50, 64'd1 << 50, 64'd1 << 50);
    for (int i = 0; i < 10; i++) begin
      buys.push_back(new_id());
      order_case(plain_new(buys[i], 16, 0, 1000, 1000, instrument), 0, $sformatf("buy %0d", i));
    end
    order_case(plain_new(new_id(), 16, 0, 1, 1000, instrument), ReasonOpenBuy, "eleventh buy");
    order_case(plain_new(new_id(), 16, 1, 1000, 1000, instrument), 0, "a sell is not the open buy");

    // Limit lowered to 5,000,000 under 10,000,000 of exposure
    config_account(16, 5_000_000, 64'd1 << 50, 64'd1 << 50, 64'd1 << 50);
    wait_cycles(4);
    order_case(plain_new(new_id(), 16, 0, 1, 1000, instrument), ReasonOpenBuy,
               "increase under the lowered limit");
    order_case(order_of(TypeReplace, 0, 16, instrument, 1000, 500, buys[0]), 0,
               "risk-reducing replace under the lowered limit");
    order_case(order_of(TypeReplace, 0, 16, instrument, 999, 1000, buys[1]), 0,
               "replace at a lower price under the lowered limit");
    order_case(order_of(TypeReplace, 0, 16, instrument, 1001, 1000, buys[2]), ReasonOpenBuy,
               "replace at a higher price under the lowered limit");
    order_case(order_of(TypeReplace, 0, 16, instrument, 1000, 1001, buys[3]), ReasonOpenBuy,
               "replace up one lot under the lowered limit");
    order_case(order_of(TypeCancel, 0, 16, instrument, 0, 0, buys[4]), 0,
               "cancel under the lowered limit");
    report_and_settle(report_of(RptCancelled, buys[4]));
    report_and_settle(report_of(RptReplaced, buys[0]));
    report_and_settle(report_of(RptReplaced, buys[1]));
    for (int i = 5; i < 10; i++) report_and_settle(report_of(RptCancelled, buys[i]));
    report_and_settle(report_of(RptCancelled, buys[2]));
    report_and_settle(report_of(RptCancelled, buys[3]));

    // Open buy now 500 x 1000 + 1000 x 999 = 1,499,000 against 5,000,000
    order_case(plain_new(new_id(), 16, 0, 3501, 1000, instrument), 0, "up to the limit exactly");
    order_case(plain_new(new_id(), 16, 0, 1, 1000, instrument), ReasonOpenBuy,
               "one past the limit");

    // Sell side: open sell and short
    config_account(17, 64'd1 << 50, 3_000_000, 64'd1 << 50, 2_000_000);
    order_case(plain_new(new_id(), 17, 1, 1000, 1000, instrument), 0, "sell 1");
    order_case(plain_new(new_id(), 17, 1, 1000, 1000, instrument), 0, "sell 2");
    order_case(plain_new(new_id(), 17, 1, 1000, 1000, instrument), ReasonShort, "sell 3 is SHORT");
    config_account(17, 64'd1 << 50, 1_500_000, 64'd1 << 50, 64'd1 << 50);
    wait_cycles(4);
    order_case(plain_new(new_id(), 17, 1, 1, 1000, instrument), ReasonOpenSell,
               "OPEN_SELL after lowering");

    // A fill races a pending replace
    config_account(18, 64'd1 << 50, 64'd1 << 50, 1_000_000, 64'd1 << 50);
    x = new_id();
    order_case(plain_new(x, 18, 0, 900, 1000, instrument), 0, "X buys 900");
    report_and_settle(report_of(RptAck, x));
    order_case(order_of(TypeReplace, 0, 18, instrument, 1000, 1000, x), 0,
               "replace X to 1000 reaches max long exactly");
    order_case(plain_new(new_id(), 18, 0, 1, 1000, instrument), ReasonLong,
               "nothing more with X pending");
    report_and_settle(report_of(RptPartial, x, 1000, 500));
    order_case(plain_new(new_id(), 18, 0, 1, 1000, instrument), ReasonLong,
               "fill before the replaced report");
    report_and_settle(report_of(RptReplaced, x));
    order_case(plain_new(new_id(), 18, 0, 1, 1000, instrument), ReasonLong,
               "after the replaced report");
    report_and_settle(report_of(RptFull, x, 1000, 500));
    order_case(plain_new(new_id(), 18, 0, 1, 1000, instrument), ReasonLong, "position at max long");
    order_case(plain_new(new_id(), 18, 1, 1000, 1000, instrument), 0,
               "a sell reduces the position");

    // Fills on the other order of account 18 move the position down
    exchange.enabled = 1;
    start_traffic(plus_orders(800), 70, 300, 20);
    wait_traffic();
  endtask

  // release_position: a release that carries no fill leaves the position as it was
  task automatic test_release_position();
    /*verilator no_inline_task*/
    int instrument = scaled(47);
    longint unsigned buys[$];

    cycle_limit = 60000;
    exchange.enabled = 0;
    boot();
    setup_standard();
    flat_instrument(instrument);

    // Short limit of 1,000,000 and no position
    config_account(19, 64'd1 << 50, 64'd1 << 50, 64'd1 << 50, 1_000_000);

    // Release four buys by a cancel, a reject and two acknowledged cancels
    for (int i = 0; i < 4; i++) begin
      buys.push_back(new_id());
      order_case(plain_new(buys[i], 19, 0, 100, 1000, instrument), 0, $sformatf("buy %0d", i));
    end
    report_and_settle(report_of(RptCancelled, buys[0]));
    report_and_settle(report_of(RptRejected, buys[1], 0, 0, 1));
    for (int i = 2; i < 4; i++) begin
      report_and_settle(report_of(RptAck, buys[i]));
      report_and_settle(report_of(RptCancelled, buys[i]));
    end

    // Sells up to the short limit exactly, then one past it
    order_case(plain_new(new_id(), 19, 1, 1000, 1000, instrument), 0,
               "sell to the short limit exactly");
    order_case(plain_new(new_id(), 19, 1, 1, 1000, instrument), ReasonShort,
               "one past the short limit");

    // The same on the long side after a sell is cancelled
    config_account(20, 64'd1 << 50, 64'd1 << 50, 1_000_000, 64'd1 << 50);
    buys.delete();
    buys.push_back(new_id());
    order_case(plain_new(buys[0], 20, 1, 100, 1000, instrument), 0, "sell to cancel");
    report_and_settle(report_of(RptCancelled, buys[0]));
    order_case(plain_new(new_id(), 20, 0, 1000, 1000, instrument), 0,
               "buy to the long limit exactly");
    order_case(plain_new(new_id(), 20, 0, 1, 1000, instrument), ReasonLong,
               "one past the long limit");
  endtask

  // busy: a report applied in each cycle around a replace's commit
  task automatic test_busy();
    /*verilator no_inline_task*/
    int t0;
    int unsigned p0;
    cycle_limit = 60000;
    exchange.enabled = 0;
    boot();
    setup_standard();
    pick_base();
    t0 = base_instrument;
    p0 = base_price;
    for (int kind = 0; kind < 2; kind++) begin
      for (int offset = -11; offset <= 2; offset++) begin
        longint unsigned x = new_id();
        longint start;
        int reason = offset >= -8 && offset <= 0 ? ReasonBusy : 0;
        order_case(plain_new(x, 0, 0, 100), 0, "target");
        if (kind == 0) report_and_settle(report_of(RptAck, x));
        start = cycle + 16;
        send_report(kind == 0 ? report_of(RptPartial, x, p0, 1) : report_of(RptAck, x),
                    start + offset);
        order_case(order_of(TypeReplace, 0, 0, t0, p0, 50, x), reason, $sformatf(
                   "%s applied at C %0d", kind == 0 ? "fill" : "ack", offset), start);
        wait_cycles(20);
      end
    end

    // A cancelled target: the report closes it first
    begin
      longint unsigned x = new_id();
      longint start;
      order_case(plain_new(x, 0, 0, 100), 0, "target");
      start = cycle + 16;
      send_report(report_of(RptCancelled, x), start - 1);
      order_case(order_of(TypeReplace, 0, 0, t0, p0, 50, x), ReasonUnknown,
                 "replace after the target closed", start);
    end

    // A replace close behind its own new order: BUSY up to eight cycles, then reserved exactly
    flat_instrument(scaled(45));
    for (int gap = 4; gap <= 12; gap++) begin
      longint unsigned x = new_id();
      int account = 20 + gap;
      int unsigned room = gap <= 8 ? 1000 : 500;
      longint start;
      config_account(account, 2_000_000, 2_000_000, 64'd1 << 50, 64'd1 << 50);
      start = cycle + 10;
      void'(submit(plain_new(x, account, 0, 1000, 1000, scaled(45)), start));
      order_case(order_of(TypeReplace, 0, account, scaled(45), 1000, 1500, x),
                 gap <= 8 ? ReasonBusy : 0,
                 $sformatf("replace %0d cycles after its new order", gap), start + gap);

      // Open buy is 1,000,000 after the BUSY reject, 1,500,000 after the replace
      order_case(plain_new(new_id(), account, 0, room + 1, 1000, scaled(45)), ReasonOpenBuy,
                 $sformatf("gap %0d: one lot past the open buy limit", gap));
      order_case(plain_new(new_id(), account, 0, room, 1000, scaled(45)), 0,
                 $sformatf("gap %0d: up to the open buy limit", gap));
    end
  endtask

  // tick_change: fills and cancels release with the tick size recorded at the order's commit
  task automatic test_tick_change();
    /*verilator no_inline_task*/
    int instrument = scaled(48);
    longint unsigned a[3];
    cycle_limit = 40000;
    exchange.enabled = 0;
    boot();
    setup_standard();
    config_instrument(instrument, 1, 0, 2, 10, 100000, 64'd1 << 50);
    repeat (3) trade_and_wait(instrument, 5000);

    // Three buys of 100 at 5000 with tick 10: 5,000,000 each
    config_account(15, 20_000_000, 64'd1 << 50, 30_000_000, 64'd1 << 50);
    foreach (a[i]) begin
      a[i] = new_id();
      order_case(plain_new(a[i], 15, 0, 100, 5000, instrument), 0, $sformatf("buy %0d at tick 10", i
                 ));
    end
    config_instrument(instrument, 1, 0, 2, 50, 100000, 64'd1 << 50);
    wait_cycles(4);

    // The same order costs 25,000,000 now
    order_case(plain_new(new_id(), 15, 0, 100, 5000, instrument), ReasonOpenBuy, "buy at tick 50");

    // Fill and cancel release 5,000,000 each, the fill adds 5,000,000 to the position
    report_and_settle(report_of(RptFull, a[0], 5000, 100));
    order_case(order_of(TypeCancel, 0, 15, instrument, 0, 0, a[1]), 0, "cancel an old order");
    report_and_settle(report_of(RptCancelled, a[1]));
    report_and_settle(report_of(RptPartial, a[2], 5000, 50));

    // Open buy 2,500,000 and position 7,500,000 leave room for 12,750,000 more
    order_case(plain_new(new_id(), 15, 0, 51, 5000, instrument), 0, "buy 12,750,000 at tick 50");
    order_case(plain_new(new_id(), 15, 0, 20, 5000, instrument), ReasonOpenBuy, "open buy reached");

    // Selling back releases nothing but moves the position
    config_account(15, 64'd1 << 50, 64'd1 << 50, 64'd1 << 50, 64'd1 << 50);
    report_and_settle(report_of(RptFull, a[2], 5000, 50));
    exchange.enabled = 1;
    setup.traded.push_back(instrument);
    start_traffic(plus_orders(500), 60, 300, 20);
    while (orders_left > 0) begin
      wait_cycles(150 + rnd(150));
      config_instrument(instrument, 1, 0, 2, 1 + rnd(100), 100000, 64'd1 << 50);
    end
    wait_traffic();
  endtask

  // sweep: class and instrument commits re-band instruments that see no market data
  task automatic test_sweep();
    /*verilator no_inline_task*/
    int instrument = Instruments - 10;
    int quiet = Instruments - 20;
    mrg_tb_axil_op op;
    longint w;
    int unsigned status;

    // Initialization and three sweeps grow with the instrument count
    cycle_limit = 60000 + InitBound + 4 * SweepBound;
    exchange.enabled = 0;
    boot();
    setup_standard();
    config_class(6, 4, 'h400, 200, 200);
    config_class(7, 4, 'h400, 500, 500);
    config_instrument(instrument, 1, 0, 6, 1, 100000, 64'd1 << 50);
    config_instrument(quiet, 1, 0, 6, 1, 100000, 64'd1 << 50);
    repeat (3) trade_and_wait(instrument, 50000);
    wait_cycles(SweepBound);
    order_case(plain_new(new_id(), 0, 0, 1, 50150, instrument), 0, "inside the 200-tick band");
    order_case(plain_new(new_id(), 0, 0, 1, 5000, quiet), ReasonPriceBand,
               "no market data, no band after a sweep");

    // Cut the class to 20 ticks with no market data
    void'(reg_write_nb(RegClsIndex, 6));
    void'(reg_write_nb(RegClsMinWidth, 20));
    void'(reg_write_nb(RegClsMaxWidth, 20));
    op = reg_write_nb(RegClsCommit, 1);
    wait_op(op);
    w = op.w_cycle;
    wait_cycles(8);
    reg_read(RegStatus, status);
    if (status[2] != 1) fail("register", $sformatf("STATUS 0x%08h during a sweep", status));
    order_case(plain_new(new_id(), 0, 0, 1, 50150, instrument), -1,
               "right after the cut (either band)");
    wait_until(w + SweepBound);
    reg_read(RegStatus, status);
    if (status[2] != 0) fail("register", $sformatf("STATUS 0x%08h after the sweep bound", status));
    order_case(plain_new(new_id(), 0, 0, 1, 50150, instrument), ReasonPriceBand,
               "outside the 20-tick band after the bound");
    order_case(plain_new(new_id(), 0, 0, 1, 50020, instrument), 0, "inside the 20-tick band");
    order_case(plain_new(new_id(), 0, 0, 1, 5000, quiet), ReasonPriceBand,
               "still no band without market data");

    // Instrument commit moves it to class 7 while market data runs at full rate elsewhere
    start_traffic(0, 0, 100000, 100);
    config_instrument(instrument, 1, 0, 7, 1, 100000, 64'd1 << 50);
    w = cycle;
    wait_until(w + SweepBound);
    md_left = 0;
    order_case(plain_new(new_id(), 0, 0, 1, 50450, instrument), 0,
               "inside the 500-tick band after the bound, with market data elsewhere");
    order_case(plain_new(new_id(), 0, 0, 1, 50550, instrument), ReasonPriceBand,
               "outside 500 ticks");
    wait_inputs_idle();
    exchange.enabled = 1;
    start_traffic(plus_orders(300), 50, 200, 30);
    wait_traffic();
  endtask

  // same_cycle: an order and a trade for one instrument arrive together
  task automatic test_same_cycle();
    /*verilator no_inline_task*/
    int instrument = scaled(49);
    int unsigned price = 30000;
    cycle_limit = 40000;
    exchange.enabled = 0;
    boot();
    setup_standard();
    config_instrument(instrument, 1, 0, 3, 1, 100000, 64'd1 << 50);
    repeat (3) trade_and_wait(instrument, price);
    for (int offset = -2; offset <= 2; offset++) begin
      longint start = cycle + 10;
      int unsigned next = price + 400;
      send_md(md_msg(MdTrade, instrument, next, 1), start);
      order_case(plain_new(new_id(), 0, 0, 1, next, instrument), ReasonPriceBand, $sformatf(
                 "order at the new price, %0d cycles from the trade", offset), start + offset);
      wait_cycles(40);
      start = cycle + 10;
      send_md(md_msg(MdTrade, instrument, next + 1, 1), start);
      order_case(plain_new(new_id(), 0, 1, 1, next, instrument), 0, $sformatf(
                 "order at the last visible price, %0d cycles from the trade", offset),
                 start + offset);
      wait_cycles(40);
      price = next + 1;
    end
    exchange.enabled = 1;
    setup.traded.push_back(instrument);
    setup.fed.push_back(instrument);
    start_traffic(plus_orders(600), 90, 2000, 90);
    wait_traffic();
  endtask

  // fill_in_pipeline: reports for an order still being checked
  task automatic test_fill_in_pipeline();
    /*verilator no_inline_task*/
    int t0;
    int unsigned p0;
    cycle_limit = 40000;
    exchange.enabled = 0;
    boot();
    setup_standard();
    pick_base();
    t0 = base_instrument;
    p0 = base_price;
    for (int offset = -3; offset <= 12; offset++) begin
      longint unsigned x = new_id();
      longint start = cycle + 10;
      longint unknown = mrg_model_counter(CntRptUnknown);
      longint applied = mrg_model_counter(CntRptApplied);
      bit dropped = offset <= 0;
      send_report(report_of(RptPartial, x, p0, 1), start + offset);
      order_case(plain_new(x, 0, 0, 10), 0, $sformatf("order with a fill %0d cycles later", offset),
                 start);
      wait_cycles(30);
      if (mrg_model_counter(
              CntRptUnknown
          ) - unknown != dropped || mrg_model_counter(
              CntRptApplied
          ) - applied != !dropped)
        fail("intent", $sformatf(
             "fill %0d cycles after its order: unknown +%0d, applied +%0d",
             offset,
             mrg_model_counter(
                 CntRptUnknown
             ) - unknown,
             mrg_model_counter(
                 CntRptApplied
             ) - applied
             ));
    end
    exchange.enabled = 1;
    exchange.latency_min = 1;
    exchange.latency_max = 14;
    start_traffic(plus_orders(500), 60, 200, 20);
    wait_traffic();
  endtask

  // md_corners: first updates, saturation, malformed updates, warm-up conversion
  task automatic test_md_corners();
    /*verilator no_inline_task*/
    int fresh = scaled(50);
    int quoted = scaled(51);
    int top = scaled(52);
    int bottom = scaled(53);
    int warm = scaled(54);
    longint previous;

    cycle_limit = 80000;
    exchange.enabled = 0;
    boot();
    setup_standard();
    config_instrument(fresh, 1, 0, 0, 1, 100000, 64'd1 << 50);
    config_instrument(quoted, 1, 0, 1, 1, 100000, 64'd1 << 50);
    config_instrument(top, 1, 0, 0, 1, 100000, Max63);
    config_instrument(bottom, 1, 0, 0, 1, 100000, 64'd1 << 50);
    config_class(5, 8, 'h300, 1, 2000);
    config_instrument(warm, 1, 0, 5, 1, 100000, 64'd1 << 50);

    // First trades: the variance is not defined until two tick changes
    trade_and_wait(fresh, 20000);
    probe_band(fresh, "first trade");
    trade_and_wait(fresh, 20010);
    probe_band(fresh, "second trade");
    trade_and_wait(fresh, 20030);
    probe_band(fresh, "third trade");

    // Price gaps saturate the tick change
    trade_and_wait(fresh, 70000);
    probe_band(fresh, "gap up");
    trade_and_wait(fresh, 20000);
    probe_band(fresh, "gap down");

    // Quote before any trade
    previous = band_cycle[quoted];
    send_md(md_msg(MdQuote, quoted, 9000, 9011));
    wait_band(quoted, previous);
    probe_band(quoted, "first update a quote");

    // Saturated band edges
    trade_and_wait(top, 32'hFFFF_FF00);
    probe_band(top, "near the top of the price range");
    trade_and_wait(bottom, 100);
    probe_band(bottom, "near zero");

    // Malformed updates leave the band alone
    send_md(md_msg(MdTrade, fresh, 0, 1));
    send_md(md_msg(MdQuote, fresh, 21000, 20000));
    send_md(md_msg(MdQuote, fresh, 0, 20000));
    send_md(md_msg(MdTrade, Instruments + fresh, 20000, 1));
    send_md(md_msg(8'h33, fresh, 30000, 1));
    send_md(md_msg(MdTrade, fresh, 30000, 1), 0, 0, 3);
    send_md(md_msg(MdTrade, fresh, 30000, 1), 0, 0, 4, 3);
    wait_inputs_idle();
    wait_cycles(40);
    probe_band(fresh, "after malformed updates");

    // Back-to-back trades on one instrument
    for (int i = 0; i < 8; i++)
      send_md(md_msg(MdTrade, fresh, 20000 + 7 * i * (i % 2 ? 1 : -1), 1), 0, i % MdLanes);
    wait_inputs_idle();
    wait_cycles(40);
    probe_band(fresh, "back-to-back trades");

    // K lowered during warm-up, conversion at the recorded exponent
    for (int i = 0; i < 40; i++) send_md(md_msg(MdTrade, warm, 40000 + rnd(21) - 10, 1));
    wait_inputs_idle();
    config_class(5, 4, 'h300, 1, 2000);
    for (int i = 0; i < 260; i++) send_md(md_msg(MdTrade, warm, 40000 + rnd(21) - 10, 1));
    wait_inputs_idle();
    wait_cycles(40);
    probe_band(warm, "after the warm-up conversion");
    for (int i = 0; i < 20; i++) send_md(md_msg(MdTrade, warm, 40000 + rnd(41) - 20, 1));
    wait_inputs_idle();
    wait_cycles(40);
    probe_band(warm, "weighted form");

    // Feed with gaps and jumps under traffic
    foreach (feed[m]) begin
      feed[m].per_mille_gap  = 30;
      feed[m].per_mille_jump = 60;
      feed[m].pct_malformed  = 5;
    end
    setup.fed.push_back(fresh);
    setup.fed.push_back(warm);
    exchange.enabled = 1;
    start_traffic(plus_orders(400), 50, 3000, 90);
    wait_traffic();
  endtask

  // warmup: the change to the weighted form at every effective k, with K clamped at both ends
  task automatic test_warmup();
    /*verilator no_inline_task*/
    int raw_k[] = '{3, 5, 6, 7, 8, 9, 12};
    int instruments[$];
    int lane = 0;

    cycle_limit = 80000;
    exchange.enabled = 0;
    boot();
    setup_standard();
    foreach (raw_k[i]) begin
      int index = scaled(60 + i);
      config_class(8 + i, raw_k[i], 'h300, 1, 2000);
      config_instrument(index, 1, 0, 8 + i, 1, 100000, 64'd1 << 50);
      instruments.push_back(index);
    end

    // One trade past 2^k tick changes on each instrument, interleaved over the lanes
    for (int t = 0; t <= 1024 + 8; t++) begin
      foreach (instruments[i]) begin
        int k = raw_k[i] < 4 ? 4 : (raw_k[i] > 10 ? 10 : raw_k[i]);
        if (t > (1 << k) + 8) continue;
        send_md(md_msg(MdTrade, instruments[i], 40000 + rnd(21) - 10, 1), 0, lane);
        lane = (lane + 1) % MdLanes;
      end
    end
    $display("cycle %0d: warm-up trades queued on %0d instruments", cycle, instruments.size());
    wait_inputs_idle();
    wait_cycles(40);
    foreach (instruments[i])
      probe_band(instruments[i], $sformatf("raw K %0d after the change", raw_k[i]));

    // A few more trades in the weighted form
    foreach (instruments[i])
      for (int t = 0; t < 4; t++) send_md(md_msg(MdTrade, instruments[i], 40000 + rnd(41) - 20, 1));
    wait_inputs_idle();
    wait_cycles(40);
    foreach (instruments[i])
      probe_band(instruments[i], $sformatf("raw K %0d weighted form", raw_k[i]));

    setup.traded.push_back(instruments[0]);
    setup.fed.push_back(instruments[0]);
    exchange.enabled = 1;
    start_traffic(plus_orders(300), 50, 300, 30);
    wait_traffic();
  endtask

  // Random configuration commit under traffic
  task automatic random_commit();
    case (rnd(
        4
    ))
      0: begin
        int index = setup.traded[rnd(setup.traded.size())];
        config_instrument(index, !chance(5), chance(5), rnd(5), 1 + rnd(100), 1000 + rnd(4000),
                          chance(10) ? 64'd1 << 30 : 64'd1 << 40);
      end
      1: begin
        int index = setup.account_list[rnd(setup.account_list.size())];
        longint unsigned limit = chance(30) ? 64'd1 << (28 + rnd(8)) : 64'd1 << 50;
        config_account(index, limit, limit, limit + rnd64() % limit, limit, chance(20) ? 100 + rnd(
                       1000) : 0, rnd(5000));
      end
      2: config_class(rnd(5), rnd(16), 'h100 + rnd('h400), rnd(10), 50 + rnd(500));
      default:
      config_session(setup.session_list[rnd(setup.session_list.size())], chance(30) ? 200 + rnd(800
                     ) : 0, rnd(4000));
    endcase
  endtask

  // cfg_commits: instrument, account, class and session commits during random traffic
  task automatic test_cfg_commits();
    /*verilator no_inline_task*/
    longint orders = plus_orders(4000);
    int commits;
    int staging[] = '{
        RegInsIndex, RegInsFlags, RegInsTick, RegInsMaxQty, RegInsMaxNotionalLo,
        RegInsMaxNotionalHi, RegAccIndex, RegAccMaxOpenBuyLo, RegAccMaxOpenBuyHi,
        RegAccMaxOpenSellLo, RegAccMaxOpenSellHi, RegAccMaxLongLo, RegAccMaxLongHi,
        RegAccMaxShortLo, RegAccMaxShortHi, RegAccThrInterval, RegAccThrBurst, RegClsIndex,
        RegClsK, RegClsFactor, RegClsMinWidth, RegClsMaxWidth, RegSesIndex, RegSesThrInterval,
        RegSesThrBurst
    };
    int unlisted[] = '{12, 31, 56, 63, 64, 76, 127};
    cycle_limit  = 40 * orders + 60000;
    log_outcomes = 0;
    boot();

    // Check the reset value of every staging register
    $display("cycle %0d: staging registers after reset", cycle);
    foreach (staging[i]) reg_expect(staging[i], 0, "staging register after reset");

    setup_standard();
    start_traffic(orders, 80, 2 * orders, 60);
    while (orders_left > 0) begin
      wait_cycles(200 + rnd(200));
      random_commit();
      commits++;
    end
    $display("cycle %0d: %0d commits under traffic", cycle, commits);
    wait_traffic();

    // Unlisted counters read zero across the whole counter range
    $display("cycle %0d: unlisted counters", cycle);
    foreach (unlisted[i]) begin
      longint unsigned value;
      read_counter(unlisted[i], value);
      if (value != 0)
        fail("register", $sformatf("unlisted counter %0d read %0d, expected 0", unlisted[i], value));
    end
  endtask

  // Stage an instrument record with tick 1 and wide limits, without committing it
  task automatic stage_instrument(int index, int cls);
    void'(reg_write_nb(RegInsIndex, index));
    void'(reg_write_nb(RegInsFlags, {24'd0, 4'(cls), 2'd0, 1'b0, 1'b1}));
    void'(reg_write_nb(RegInsTick, 1));
    void'(reg_write_nb(RegInsMaxQty, 100000));
    write64(RegInsMaxNotionalLo, 64'd1 << 50);
    wait_axil_idle();
  endtask

  // Commit the staged record in cycle W and trade on an instrument merged in U = W + offset.
  // Returns U - W as the model saw it.
  task automatic commit_against_trade(int committed, int cls, int traded, int unsigned price,
                                      int offset, output longint seen);
    mrg_tb_axil_op op;
    longint previous = band_cycle[traded];
    longint w;

    // The write is taken in its first cycle, and a trade merges five cycles after its first beat
    w  = cycle + 12;
    op = reg_write_nb(RegInsCommit, 1, w);
    send_md(md_msg(MdTrade, traded, price, 1), w + offset - 5);
    wait_op(op);
    setup.instrument_records[committed].cls = cls;
    wait_band(traded, previous);
    seen = band_cycle[traded] - 34 - op.w_cycle;
    $display("cycle %0d: commit of %0d in W=%0d, trade on %0d merged in W + %0d", cycle, committed,
             op.w_cycle, traded, seen);
    feed_price[traded] = price;
  endtask

  // md_commit_edge: an instrument commit and a trade merged around W + 3, on the committed
  // instrument and on another one
  task automatic test_md_commit_edge();
    /*verilator no_inline_task*/
    int committed = Instruments - 30;
    int other = Instruments - 31;
    int cls = 7;
    int unsigned price = 40000;
    longint seen;
    bit other_edge;
    bit own_edge;

    cycle_limit = 120000;
    exchange.enabled = 0;
    boot();
    setup_standard();

    // Classes that differ in every field that shapes the update and the band
    config_class(6, 4, 'h400, 1, 100000);
    config_class(7, 10, 'h100, 1, 100000);
    config_instrument(committed, 1, 0, 7, 1, 100000, 64'd1 << 50);
    config_instrument(other, 1, 0, 6, 1, 100000, 64'd1 << 50);

    // Enough tick changes to reach the weighted form at K = 4
    for (int i = 0; i < 24; i++) begin
      send_md(md_msg(MdTrade, other, price + (i % 2 ? 9 : 0) + i % 5, 1));
      send_md(md_msg(MdTrade, committed, price + (i % 2 ? 0 : 7) + i % 3, 1));
    end
    wait_inputs_idle();
    wait_cycles(SweepBound);
    probe_band(other, "other instrument warmed up");
    probe_band(committed, "committed instrument warmed up");

    // Another instrument's commit must not reach a trade merged in any cycle around it
    for (int offset = 1; offset <= 5; offset++) begin
      stage_instrument(committed, 7);
      price += offset % 2 ? 23 : -17;
      commit_against_trade(committed, 7, other, price, offset, seen);
      if (seen == 3) other_edge = 1;
      probe_band(other, $sformatf("other instrument, trade merged in W + %0d", seen));
    end

    // The committed instrument's new class applies from U = W + 3
    for (int offset = 1; offset <= 5; offset++) begin
      cls = cls == 7 ? 6 : 7;
      stage_instrument(committed, cls);
      price += offset % 2 ? 19 : -29;
      commit_against_trade(committed, cls, committed, price, offset, seen);
      if (seen == 3) own_edge = 1;
      probe_band(committed, $sformatf("class %0d committed, trade merged in W + %0d", cls, seen));
    end

    if (!other_edge || !own_edge)
      fail("intent", $sformatf("no trade merged in W + 3 (other %b, own %b)", other_edge, own_edge));
  endtask

  // reset: reset under traffic, accesses from the first cycle, commits held through initialization
  task automatic reset_under_traffic(int round);
    longint release_cycle;
    mrg_tb_axil_op first_write;
    mrg_tb_axil_op first_read;
    mrg_tb_axil_op commits[$];
    mrg_tb_axil_op status_reads[$];
    mrg_tb_axil_op late_write;

    // Reset at a random point of the traffic, outputs possibly held
    if (chance(50)) begin
      strict_latency = 0;
      foreach (ord_ready[l]) begin
        ord_ready[l].ready_pct = 50;
        rej_ready[l].ready_pct = 50;
      end
    end
    wait_cycles(200 + rnd(1500));
    orders_left = 0;
    md_left = 0;
    @(negedge clk);
    rst_n = 1'b0;
    $display("cycle %0d: reset %0d under traffic", cycle, round);
    wait_cycles(1 + rnd(6));
    foreach (ord_ready[l]) begin
      ord_ready[l].ready_pct = 100;
      rej_ready[l].ready_pct = 100;
    end
    strict_latency = 1;
    write_queue.delete();
    read_queue.delete();
    rst_n = 1'b1;
    release_cycle = cycle;

    // First cycle after the block leaves reset
    first_write = reg_write_nb(RegClsIndex, 3, release_cycle + 2);
    first_read = reg_read_nb(RegStatus, release_cycle + 2);

    // Commits during initialization
    void'(reg_write_nb(RegClsK, 5));
    void'(reg_write_nb(RegClsMaxWidth, 77));
    commits.push_back(reg_write_nb(RegClsCommit, 1));
    late_write = reg_write_nb(RegInsIndex, 9);
    commits.push_back(reg_write_nb(RegInsCommit, 1));
    commits.push_back(reg_write_nb(RegAccCommit, 1));
    commits.push_back(reg_write_nb(RegSesCommit, 1));
    wait_op(first_read);
    while (!init_done) begin
      status_reads.push_back(reg_read_nb(RegStatus));
      wait_cycles(37);
    end
    wait_axil_idle();

    // Presented in the first cycle after reset, taken in the second
    if (first_write.accept_cycle != release_cycle + 3 || first_read.accept_cycle != release_cycle + 3)
      fail("axil", $sformatf(
           "rst_n rose in %0d: first write accepted in %0d, first read in %0d, expected %0d",
           release_cycle,
           first_write.accept_cycle,
           first_read.accept_cycle,
           release_cycle + 3
           ));
    if (first_read.rdata[0] != 0)
      fail("register", $sformatf("STATUS 0x%08h in the first cycle after reset", first_read.rdata));
    foreach (status_reads[i]) begin
      bit expect_done = status_reads[i].accept_cycle > init_done_cycle + 1;
      bit expect_busy = status_reads[i].accept_cycle < init_done_cycle - 1;
      if ((expect_done && !status_reads[i].rdata[0]) || (expect_busy && status_reads[i].rdata[0]))
        fail("register", $sformatf(
             "STATUS 0x%08h read in %0d, tready rose in %0d",
             status_reads[i].rdata,
             status_reads[i].accept_cycle,
             init_done_cycle
             ));
    end
    foreach (commits[i]) begin
      $display(
          "cycle %0d: commit to 0x%04h accepted in %0d answered in %0d (initialization ended in %0d)",
          cycle, commits[i].addr, commits[i].accept_cycle, commits[i].response_cycle,
          init_done_cycle);
      if (commits[i].response_cycle < init_done_cycle - 2)
        fail("axil", $sformatf(
             "commit to 0x%04h answered in %0d, initialization ended in %0d",
             commits[i].addr,
             commits[i].response_cycle,
             init_done_cycle
             ));
    end
    if (late_write.accept_cycle <= commits[0].response_cycle)
      fail("axil", $sformatf(
           "write accepted in %0d while a commit waited until %0d",
           late_write.accept_cycle,
           commits[0].response_cycle
           ));
  endtask

  task automatic test_reset();
    /*verilator no_inline_task*/
    cycle_limit  = 120000;
    log_outcomes = 0;
    boot();
    setup_standard();
    start_traffic(100000, 70, 100000, 50);
    for (int round = 0; round < 3; round++) begin
      reset_under_traffic(round);
      setup_standard();
      start_traffic(round == 2 ? plus_orders(800) : 100000, 70, round == 2 ? 800 : 100000, 50);
    end
    wait_traffic();
  endtask

  // first_cycle: every input and the register port used in the first cycle after initialization
  task automatic test_first_cycle();
    /*verilator no_inline_task*/
    int length;
    longint first;
    mrg_tb_axil_op read;
    mrg_tb_axil_op write;
    mrg_tb_sent sent[Lanes];

    cycle_limit = 40000;
    exchange.enabled = 0;
    boot();
    length = int'(init_done_cycle - leave_cycle);
    setup_standard();
    pick_base();

    // Reset, then hold a message on every input until the initialization ends
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(4);
    rst_n = 1'b1;
    first = cycle + 1 + length;
    wait_cycles(4);
    $display("cycle %0d: inputs held for the first cycle after initialization, %0d", cycle, first);
    for (int l = 0; l < Lanes; l++)
      sent[l] = submit(plain_new(new_id(), 0, 0, 10, base_price), 0, l);
    for (int p = 0; p < ReportLanes; p++) send_report(report_of(RptAck, new_id()), 0, p);
    for (int m = 0; m < MdLanes; m++) send_md(md_msg(MdTrade, base_instrument, base_price, 1), 0, m);
    read = reg_read_nb(RegStatus, first);
    write = reg_write_nb(RegInsIndex, 5, first);
    wait_init();
    wait_op(read);
    wait_op(write);
    if (init_done_cycle != first || read.accept_cycle != first || write.accept_cycle != first)
      fail("intent", $sformatf(
           "initialization ended in %0d, read accepted in %0d, write in %0d, planned %0d",
           init_done_cycle,
           read.accept_cycle,
           write.accept_cycle,
           first
           ));

    // The tables are clear again, so every order finds its instrument not valid
    for (int l = 0; l < Lanes; l++)
      expect_outcome(sent[l], ReasonInstrument, $sformatf("lane %0d order in the first cycle", l));

    setup_standard();
    exchange.enabled = 1;
    start_traffic(plus_orders(300), 50, 200, 30);
    wait_traffic();
  endtask

  // random: everything at once
  task automatic test_random();
    /*verilator no_inline_task*/
    longint orders = plus_orders(5000);
    cycle_limit = 60 * orders + 80000;
    strict_latency = 0;
    expect_credit_lows = 1;
    log_outcomes = 0;
    boot();
    setup_standard();
    foreach (strategy[l]) begin
      strategy[l].pct_field = 3;
      strategy[l].pct_malformed = 3;
      strategy[l].pct_other_instrument = 5;
      strategy[l].pct_outside = 15;
      strategy[l].pct_duplicate = 3;
    end
    foreach (feed[m]) begin
      feed[m].pct_malformed  = 3;
      feed[m].per_mille_gap  = 5;
      feed[m].per_mille_jump = 20;
    end
    exchange.per_mille_unknown = 20;
    exchange.per_mille_unexpected = 20;
    exchange.per_mille_malformed = 10;
    exchange.latency_min = 1 + rnd(20);
    exchange.latency_max = exchange.latency_min + rnd(300);
    axil_pipeline = 1;
    bready_pct = 70;
    rready_pct = 70;
    start_traffic(orders, 50 + rnd(50), 2 * orders, 30 + rnd(70));
    while (orders_left > 0) begin
      longint unsigned value;
      wait_cycles(100 + rnd(400));
      case (rnd(
          8
      ))
        0, 1: random_commit();
        2: for (int i = 0; i < 3; i++) kill_pulse[cycle+2+rnd(30)] = 1;
        3: begin
          reg_write(RegCtrl, 1);
          wait_cycles(rnd(60));
          reg_write(RegCtrl, 0);
        end
        4: time_offset += rnd(50000);
        5:
        foreach (ord_ready[l]) begin
          ord_ready[l].ready_pct = chance(40) ? 100 : 20 + rnd(80);
          rej_ready[l].ready_pct = chance(40) ? 100 : 20 + rnd(80);
        end
        6: read_counter(rnd(8), value);
        default: order_rate_pct = 30 + rnd(71);
      endcase
    end
    wait_traffic();
  endtask

  // throughput_large: every order lane at one order per four cycles, full-rate reports and market data
  task automatic test_throughput_large();
    /*verilator no_inline_task*/
    longint orders = plus_orders(40000);
    longint start;
    longint first_cycle;
    longint arrivals_before;
    mrg_tb_sent burst[Lanes];
    int instrument;
    int unsigned price;
    int unsigned qty;

    if (!Build) $fatal(1, "TEST %s FAILED (needs the large build)", test_name);
    cycle_limit  = 8 * orders / Lanes + 120000;
    log_outcomes = 1;
    boot();
    setup_standard();

    // Four lanes exhaust account 6 in one cycle: lane order decides
    instrument = setup.traded[0];
    foreach (setup.traded[i])
      if (longint'(mid_price(
              setup.traded[i]
          )) * setup.instrument_records[setup.traded[i]].tick > longint'(mid_price(
              instrument
          )) * setup.instrument_records[instrument].tick)
        instrument = setup.traded[i];
    price = mid_price(instrument);
    qty = uint_t'(1_200_000_000 / (longint'(price) * setup.instrument_records[instrument].tick)) + 1;
    if (qty > setup.instrument_records[instrument].max_qty)
      qty = setup.instrument_records[instrument].max_qty;
    start = cycle + 8;
    for (int l = 0; l < Lanes; l++)
      burst[l] = submit(plain_new(new_id(), 6, 0, qty, price, instrument), start, l);
    if (longint'(qty) * price * setup.instrument_records[instrument].tick <= 64'd1_000_000_000)
      fail("intent", "no instrument can take half of account 6 in one order");
    expect_outcome(burst[0], 0, "lane 0 takes account 6");
    for (int l = 1; l < Lanes; l++)
      expect_outcome(burst[l], ReasonOpenBuy, $sformatf("lane %0d finds account 6 full", l));
    log_outcomes = 0;
    outcome_log.delete();

    exchange.enabled = 1;
    exchange.pct_filler = 100;
    exchange.latency_min = 20;
    exchange.latency_max = 400;
    first_cycle = cycle;
    arrivals_before = orders_in;
    start_traffic(orders, 100, 64'd1 << 40, 100);
    while (orders_left > 0) @(negedge clk);
    md_left = 0;
    exchange.pct_filler = 0;
    wait_inputs_idle();
    $display("cycle %0d: %0d orders in %0d cycles, %0.3f orders per cycle", cycle,
             orders_in - arrivals_before, cycle - first_cycle,
             real'(orders_in - arrivals_before) / real'(cycle - first_cycle));
  endtask

  // Stop new traffic and wait until no message, report or output is left anywhere. The traffic
  // generators and the TCP engine stay paused afterwards, so that nothing moves a counter
  // behind the test's back until it clears paused.
  task automatic settle();
    int quiet = 0;
    int waited = 0;
    int unknown = exchange.per_mille_unknown;
    int unexpected = exchange.per_mille_unexpected;
    int malformed = exchange.per_mille_malformed;
    orders_left = 0;
    md_left = 0;
    paused = 0;
    exchange.per_mille_unknown = 0;
    exchange.per_mille_unexpected = 0;
    exchange.per_mille_malformed = 0;
    while (quiet < QuietCycles && waited < DrainCycles) begin
      bit busy = !exchange.idle() || mrg_model_pending() != 0;
      for (int l = 0; l < Lanes; l++) busy |= ord_src[l].busy();
      for (int m = 0; m < MdLanes; m++) busy |= md_src[m].busy();
      for (int k = 0; k < Streams; k++) busy |= expected[k].size() != 0 || out_beat[k] != 0;
      quiet = busy ? 0 : quiet + 1;
      @(negedge clk);
      waited++;
    end
    if (quiet < QuietCycles)
      fail("intent", $sformatf("traffic still moving after %0d cycles", waited));
    exchange.per_mille_unknown = unknown;
    exchange.per_mille_unexpected = unexpected;
    exchange.per_mille_malformed = malformed;
    paused = 1;
  endtask

  // Counter storage of the configuration unit. A value is deposited there by hierarchical
  // reference, at a falling edge while the block is quiet, and the model starts from the same
  // value. The read-back after every deposit fails the test if the deposit did not take.
  task automatic deposit_counter(int index, longint unsigned value);
    @(negedge clk);
`ifdef MRG_TB_GATE
    // A netlist has no counter array to reach
    $fatal(1, "counter deposits need the RTL");
`else
    u_dut.u_top.u_cfg.counter[index] <= value;
`endif
    mrg_model_counter_set(index, value);
  endtask

  function automatic bit busy_counter(int index);
    return index == CntOrdAccepted || index == CntOrdRejected || index == CntRptApplied ||
        index == CntMdApplied;
  endfunction

  // Deposit below a carry: 2^32, a higher multiple of 2^32 or 2^64
  task automatic deposit_below(int family, ref int indexes[$], ref longint unsigned start[int]);
    foreach (indexes[i]) begin
      int index = indexes[i];
      longint unsigned below = busy_counter(index) ? 10 + rnd(30) : 1 + rnd(3);
      longint unsigned value;
      case (family)
        0: value = (i % 2 ? ulong_t'(2 + rnd(1000)) << 32 : 64'd1 << 32) - below;
        default: value = 64'd0 - below;
      endcase
      deposit_counter(index, value);
      start[index] = value;
    end
    @(negedge clk);
    foreach (indexes[i]) begin
      longint unsigned value;
      read_counter(indexes[i], value);
      if (value != start[indexes[i]])
        fail("deposit", $sformatf(
             "%s read 0x%016h after depositing 0x%016h",
             counter_name(indexes[i]),
             value,
             start[indexes[i]]
             ));
    end
    $display("cycle %0d: %0d counters deposited below %s", cycle, indexes.size(),
             family == 0 ? "a multiple of 2^32" : "2^64");
  endtask

  // Low word read while quiet, traffic across the carry, then the high word: the snapshot holds
  task automatic snapshot_across_carry(int index, longint orders);
    int unsigned low;
    int unsigned high;
    longint unsigned old_value = ulong_t'(mrg_model_counter(index));
    longint unsigned new_value;
    reg_read(RegCounterBase + 8 * index, low);
    if (low != old_value[31:0])
      fail("counter", $sformatf(
           "%s low word 0x%08h, model 0x%08h", counter_name(index), low, old_value[31:0]));
    paused = 0;
    start_traffic(orders, 60, orders, 40);
    wait_traffic();
    settle();
    new_value = ulong_t'(mrg_model_counter(index));
    if (new_value[63:32] == old_value[63:32])
      fail("intent", $sformatf(
           "%s went from 0x%016h to 0x%016h, no carry", counter_name(index), old_value, new_value));
    reg_read(RegCounterBase + 8 * index + 4, high);
    if (high != old_value[63:32])
      fail("counter", $sformatf(
           "%s high word 0x%08h after the carry to 0x%016h, expected the snapshot 0x%08h",
           counter_name(index),
           high,
           new_value,
           old_value[63:32]
           ));
    else
      $display("cycle %0d: %s snapshot 0x%08h held across the carry from 0x%016h to 0x%016h",
               cycle, counter_name(index), high, old_value, new_value);
    check_counters();
  endtask

  // counters_carry: counters deposited just below 2^32 and 2^64 read consistently across the carry
  task automatic test_counters_carry();
    /*verilator no_inline_task*/
    longint orders = plus_orders(500);
    int indexes[$];
    longint unsigned start[int];
    longint unsigned last[int];
    longint unsigned final_value;
    int reads;

    cycle_limit = 60 * orders + 80000;
    boot();
    setup_standard();
    for (int i = 0; i < 8; i++) indexes.push_back(i);
    for (int c = 1; c <= ReasonTableFull; c++) indexes.push_back(CntRejectBase + c);
    foreach (strategy[l]) strategy[l].pct_malformed = 3;
    foreach (feed[m]) feed[m].pct_malformed = 3;
    exchange.per_mille_malformed = 10;
    settle();
    check_counters();

    // Carry into the high word, and from one non-zero high word to the next
    deposit_below(0, indexes, start);
    snapshot_across_carry(CntOrdAccepted, orders);

    // Carry out of the top bit
    settle();
    deposit_below(1, indexes, start);
    snapshot_across_carry(CntOrdRejected, orders);

    // Pairs read under traffic lie between the deposit and the final value, in order
    settle();
    deposit_below(0, indexes, start);
    paused = 0;
    start_traffic(orders, 60, orders, 40);
    while (orders_left > 0) begin
      int index = indexes[rnd(indexes.size())];
      longint unsigned value;
      longint unsigned delta;
      if (rnd(2) == 0) index = indexes[rnd(8)];
      read_counter(index, value);
      delta = value - start[index];
      reads++;
      if (last.exists(index) && delta < last[index])
        fail("counter", $sformatf(
             "%s read 0x%016h after 0x%016h", counter_name(index), value, start[index] + last[index]
             ));
      if (delta > ulong_t'(8 * orders))
        fail("counter", $sformatf(
             "%s read 0x%016h, deposited 0x%016h", counter_name(index), value, start[index]));
      last[index] = delta;
    end
    wait_traffic();
    settle();
    foreach (last[index]) begin
      final_value = ulong_t'(mrg_model_counter(index));
      if (last[index] > final_value - start[index])
        fail("counter", $sformatf(
             "%s read 0x%016h under traffic, model ends at 0x%016h",
             counter_name(index),
             start[index] + last[index],
             final_value
             ));
    end
    $display("cycle %0d: %0d counter pairs read under traffic", cycle, reads);
  endtask

  // Malformed reports of every kind the specification lists, returning how many were sent
  function automatic int send_malformed_reports(int lane, longint start);
    msg_t bad[$];
    int sent = 0;
    for (int n = 1; n <= 7; n++) begin
      if (n == 4) continue;
      send_report(report_of(RptAck, new_id()), start, lane, n);
      sent++;
    end
    for (int b = 0; b < 4; b++) begin
      send_report(report_of(RptAck, new_id()), start, lane, 4, b);
      sent++;
    end

    // Well framed, with a bad type, request type, fill price or fill quantity
    bad.push_back(report_of(8'h1F, new_id()));
    bad.push_back(report_of(8'h26, new_id()));
    bad.push_back(report_of(RptRejected, new_id(), 0, 0, 0));
    bad.push_back(report_of(RptRejected, new_id(), 0, 0, 4));
    bad.push_back(report_of(RptPartial, new_id(), 0, 10));
    bad.push_back(report_of(RptFull, new_id(), 10, 0));
    foreach (bad[i]) begin
      send_report(bad[i], start, lane);
      sent++;
    end
    return sent;
  endfunction

  // Read a counter and compare it with the model and with the count the case intends
  task automatic expect_counter(int index, longint unsigned intended, string what);
    longint expected;
    score_counter(index, what, expected);
    if (ulong_t'(expected) != intended)
      fail("intent", $sformatf(
           "%s: model counts %0d %s, the case needs %0d", what, expected, counter_name(index),
           intended));
  endtask

  // counters: dropped reports and market data, counted and read back over AXI4-Lite
  task automatic test_counters();
    /*verilator no_inline_task*/
    longint unsigned reports;
    longint unsigned updates;
    longint start;
    int instrument = scaled(0);

    cycle_limit = 40000;
    exchange.enabled = 0;
    boot();
    expect_counter(CntRptMalformed, 0, "after reset");
    expect_counter(CntMdMalformed, 0, "after reset");

    // One malformed report
    send_report(report_of(RptAck, new_id()), 0, 0, 3);
    wait_inputs_idle();
    wait_cycles(20);
    reports = 1;
    expect_counter(CntRptMalformed, reports, "one runt report");

    // Every lane at once, so that one cycle may count several lanes
    start = cycle + 6;
    for (int p = 0; p < ReportLanes; p++) reports += send_malformed_reports(p, start);
    wait_inputs_idle();
    wait_cycles(20);
    expect_counter(CntRptMalformed, reports, "malformed reports on every lane");

    // Malformed market data beside more malformed reports
    send_md(md_msg(MdTrade, instrument, 20000, 1), 0, 0, 3);
    send_md(md_msg(MdTrade, instrument, 20000, 1), 0, 0, 4, 2);
    send_md(md_msg(8'h32, instrument, 20000, 1));
    send_md(md_msg(MdTrade, Instruments, 20000, 1));
    send_md(md_msg(MdTrade, instrument, 0, 1));
    send_md(md_msg(MdQuote, instrument, 20001, 20000));
    updates = 6;
    reports += send_malformed_reports(0, 0);
    wait_inputs_idle();
    wait_cycles(20);
    expect_counter(CntRptMalformed, reports, "second round");
    expect_counter(CntMdMalformed, updates, "malformed market data");
  endtask

  // table_full_random: the TCP engine holds orders open until the table fills
  //
  // The table is filled by groups of IDs that share their candidate sets in all four banks, so
  // that a group holds sixteen open orders and refuses the next with TABLE_FULL. A share of the
  // new orders take their ID from these groups. The TCP engine acknowledges a share of the
  // accepted orders and then holds them open, rejecting their cancels and replaces. Once the
  // model has given TABLE_FULL rejects, the test has the TCP engine cancel every held order, and
  // the groups take new orders again.
  task automatic test_table_full_random();
    /*verilator no_inline_task*/
    longint orders = plus_orders(6000);
    int rounds = 4;
    int group_size = 40;
    longint unsigned pool[$];
    bit closed_seen[longint unsigned];
    longint full_start;
    longint full_seen;
    int reopened;
    int released;

    cycle_limit = 60 * orders + 80000;
    log_outcomes = 0;
    boot();
    setup_standard();
    for (int g = 0; g < 2; g++) begin
      longint unsigned ids[$];
      colliding_ids(new_id(), group_size, ids);
      foreach (ids[i]) pool.push_back(ids[i]);
    end
    foreach (pool[i])
      for (int b = 0; b < 4; b++)
        if (set_of(pool[i], b) != set_of(pool[i / group_size * group_size], b))
          fail("intent", $sformatf("ID 0x%016h misses bank %0d's set of its group", pool[i], b));
    foreach (strategy[l]) begin
      strategy[l].colliding = pool;
      strategy[l].pct_colliding = 40;
    end
    exchange.pct_hold = 50;
    start_traffic(orders, 70, orders, 40);

    for (int round = 0; round < rounds && orders_left > 0; round++) begin
      // Hold orders until the groups are full
      full_start = mrg_model_counter(CntRejectBase + ReasonTableFull);
      while (orders_left > 0 && mrg_model_counter(CntRejectBase + ReasonTableFull) < full_start + 8)
        @(negedge clk);
      full_seen = mrg_model_counter(CntRejectBase + ReasonTableFull) - full_start;
      if (full_seen == 0) begin
        fail("intent", $sformatf("round %0d: no TABLE_FULL before the traffic ended", round));
        break;
      end

      // Release, then watch the group IDs close and open again
      released = exchange.release_held(cycle);
      closed_seen.delete();
      reopened = 0;
      for (int waited = 0; waited < 4000 && orders_left > 0 && reopened < 8; waited += 10) begin
        foreach (pool[i]) begin
          if (mrg_model_is_open(pool[i]) == 0) closed_seen[pool[i]] = 1;
          else if (closed_seen.exists(pool[i])) begin
            closed_seen.delete(pool[i]);
            reopened++;
          end
        end
        wait_cycles(10);
      end
      $display(
          "cycle %0d: round %0d: %0d TABLE_FULL, %0d held orders cancelled, %0d group IDs accepted again",
          cycle, round, full_seen, released, reopened);
      if (reopened == 0)
        fail("intent", $sformatf("round %0d: no group ID accepted after the release", round));
    end
    if (mrg_model_counter(CntRejectBase + ReasonTableFull) == 0)
      fail("intent", "no TABLE_FULL reject");
    orders_left = 0;
    md_left = 0;
    wait_traffic();
  endtask

  // One process per test, started by the main process, keeps every routine that a simulator
  // generates from a test small
  bit test_started;
  bit test_done;

  // A name ending in _large runs the same test on the large build
  string base_test;

  function automatic string base_name(string name);
    int n = name.len();
    if (n > 6 && name.substr(n - 6, n - 1) == "_large") return name.substr(0, n - 7);
    return name;
  endfunction

  function automatic bit known_test(string name);
    string names[] = '{
        "smoke", "reasons", "cancel_replace", "reports", "band_live", "malformed", "backpressure",
        "kill", "throttle", "exposure", "release_position", "busy", "tick_change", "sweep",
        "same_cycle", "fill_in_pipeline", "md_corners", "cfg_commits", "md_commit_edge", "reset",
        "random", "throughput", "counters_carry", "counters", "table_full_random", "first_cycle",
        "warmup"
    };
    string base = base_name(name);
    if (known_lanes_test(name)) return 1;
    if (known_legs_test(name)) return 1;
    if (known_pos_test(name)) return 1;
    if (known_luld_test(name)) return 1;
    if (known_stp_test(name)) return 1;
    if (base != name && !Build) return 0;
    foreach (names[i]) if (names[i] == base) return 1;
    return 0;
  endfunction

  initial begin : run_smoke
    wait (test_started);
    if (base_test == "smoke") begin
      test_smoke();
      test_done = 1;
    end
  end

  initial begin : run_reasons
    wait (test_started);
    if (base_test == "reasons") begin
      test_reasons();
      test_done = 1;
    end
  end

  initial begin : run_cancel_replace
    wait (test_started);
    if (base_test == "cancel_replace") begin
      test_cancel_replace();
      test_done = 1;
    end
  end

  initial begin : run_reports
    wait (test_started);
    if (base_test == "reports") begin
      test_reports();
      test_done = 1;
    end
  end

  initial begin : run_band_live
    wait (test_started);
    if (base_test == "band_live") begin
      test_band_live();
      test_done = 1;
    end
  end

  initial begin : run_malformed
    wait (test_started);
    if (base_test == "malformed") begin
      test_malformed();
      test_done = 1;
    end
  end

  initial begin : run_backpressure
    wait (test_started);
    if (base_test == "backpressure") begin
      test_backpressure();
      test_done = 1;
    end
  end

  initial begin : run_kill
    wait (test_started);
    if (base_test == "kill") begin
      test_kill();
      test_done = 1;
    end
  end

  initial begin : run_throttle
    wait (test_started);
    if (base_test == "throttle") begin
      test_throttle();
      test_done = 1;
    end
  end

  initial begin : run_exposure
    wait (test_started);
    if (base_test == "exposure") begin
      test_exposure();
      test_done = 1;
    end
  end

  initial begin : run_release_position
    wait (test_started);
    if (base_test == "release_position") begin
      test_release_position();
      test_done = 1;
    end
  end

  initial begin : run_busy
    wait (test_started);
    if (base_test == "busy") begin
      test_busy();
      test_done = 1;
    end
  end

  initial begin : run_tick_change
    wait (test_started);
    if (base_test == "tick_change") begin
      test_tick_change();
      test_done = 1;
    end
  end

  initial begin : run_sweep
    wait (test_started);
    if (base_test == "sweep") begin
      test_sweep();
      test_done = 1;
    end
  end

  initial begin : run_same_cycle
    wait (test_started);
    if (base_test == "same_cycle") begin
      test_same_cycle();
      test_done = 1;
    end
  end

  initial begin : run_fill_in_pipeline
    wait (test_started);
    if (base_test == "fill_in_pipeline") begin
      test_fill_in_pipeline();
      test_done = 1;
    end
  end

  initial begin : run_md_corners
    wait (test_started);
    if (base_test == "md_corners") begin
      test_md_corners();
      test_done = 1;
    end
  end

  initial begin : run_cfg_commits
    wait (test_started);
    if (base_test == "cfg_commits") begin
      test_cfg_commits();
      test_done = 1;
    end
  end

  initial begin : run_md_commit_edge
    wait (test_started);
    if (base_test == "md_commit_edge") begin
      test_md_commit_edge();
      test_done = 1;
    end
  end

  initial begin : run_reset
    wait (test_started);
    if (base_test == "reset") begin
      test_reset();
      test_done = 1;
    end
  end

  initial begin : run_warmup
    wait (test_started);
    if (base_test == "warmup") begin
      test_warmup();
      test_done = 1;
    end
  end

  initial begin : run_first_cycle
    wait (test_started);
    if (base_test == "first_cycle") begin
      test_first_cycle();
      test_done = 1;
    end
  end

  initial begin : run_random
    wait (test_started);
    if (base_test == "random") begin
      test_random();
      test_done = 1;
    end
  end

  initial begin : run_throughput
    wait (test_started);
    if (base_test == "throughput") begin
      test_throughput_large();
      test_done = 1;
    end
  end

  initial begin : run_counters_carry
    wait (test_started);
    if (base_test == "counters_carry") begin
      test_counters_carry();
      test_done = 1;
    end
  end

  initial begin : run_counters
    wait (test_started);
    if (base_test == "counters") begin
      test_counters();
      test_done = 1;
    end
  end

  initial begin : run_table_full_random
    wait (test_started);
    if (base_test == "table_full_random") begin
      test_table_full_random();
      test_done = 1;
    end
  end
