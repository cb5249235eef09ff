// Top-level testbench package

package mrg_tb_pkg;

  // Reference model
  import "DPI-C" function void mrg_model_init(input int build);
  import "DPI-C" function void mrg_model_order(
    input int lane,
    input longint cycle,
    input bit [255:0] beats,
    input int nbeats,
    input int keep_ok,
    input longint time_ns,
    input int kill_in
  );
  import "DPI-C" function void mrg_model_report(
    input int lane,
    input longint cycle,
    input bit [255:0] beats,
    input int nbeats,
    input int keep_ok
  );
  import "DPI-C" function void mrg_model_md(
    input int lane,
    input longint cycle,
    input bit [255:0] beats,
    input int nbeats,
    input int keep_ok
  );
  import "DPI-C" function void mrg_model_write(
    input longint cycle_w,
    input int addr,
    input int data
  );
  import "DPI-C" function void mrg_model_advance(input longint cycle);
  import "DPI-C" function int mrg_model_expect(
    input int lane,
    input int stream,
    output bit [255:0] beats,
    output longint arrival_cycle
  );
  import "DPI-C" function int mrg_model_pending();
  import "DPI-C" function longint mrg_model_counter(input int index);
  import "DPI-C" function longint mrg_model_counter_at(
    input int index,
    input longint cycle
  );
  import "DPI-C" function void mrg_model_counter_set(
    input int index,
    input longint value
  );
  import "DPI-C" function int mrg_model_band_write(
    output int instrument,
    output int valid,
    output int low,
    output int high,
    output longint cycle
  );
  import "DPI-C" function int mrg_model_plan_write(
    output int instrument,
    output int state,
    output int low,
    output int high,
    output longint cycle
  );
  import "DPI-C" function int mrg_model_plan_state(input int instrument);
  import "DPI-C" function int mrg_model_vol_gap(input int instrument);
  import "DPI-C" function longint mrg_model_open_buy(input int account);
  import "DPI-C" function longint mrg_model_open_sell(input int account);
  import "DPI-C" function longint mrg_model_position(input int account);
  import "DPI-C" function int mrg_model_is_open(input longint id);
  import "DPI-C" function void mrg_model_order_ready(
    input longint cycle,
    input int ready_mask
  );
  import "DPI-C" function longint mrg_model_order_hold(
    input int lane,
    input longint cycle
  );
  import "DPI-C" function int mrg_model_expect_info(
    input int lane,
    input int stream,
    output longint unit_arrival,
    output longint message_arrival,
    output int index,
    output int outcomes
  );
  import "DPI-C" function int mrg_model_group_open(input longint cycle);
  import "DPI-C" function int mrg_model_leg_free(input longint cycle);
  import "DPI-C" function longint mrg_model_sec_open_buy(input int security);
  import "DPI-C" function longint mrg_model_sec_open_sell(input int security);
  import "DPI-C" function longint mrg_model_sec_position(input int security);
  import "DPI-C" function longint mrg_model_sec_snapshot(input int field);
  import "DPI-C" function longint mrg_model_stp_snapshot(
    input int slot,
    input int word
  );
  import "DPI-C" function int mrg_model_stp_live(
    input int instrument,
    input int slot
  );
  import "DPI-C" function int mrg_model_stp_tag(
    input int instrument,
    input int slot,
    input int field
  );

  typedef bit [255:0] msg_t;
  typedef int unsigned uint_t;
  typedef longint unsigned ulong_t;

  // Message types
  localparam bit [7:0] TypeNew = 8'h01;
  localparam bit [7:0] TypeCancel = 8'h02;
  localparam bit [7:0] TypeReplace = 8'h03;
  localparam bit [7:0] TypeLeg = 8'h04;
  localparam bit [7:0] RptAck = 8'h20;
  localparam bit [7:0] RptPartial = 8'h21;
  localparam bit [7:0] RptFull = 8'h22;
  localparam bit [7:0] RptCancelled = 8'h23;
  localparam bit [7:0] RptReplaced = 8'h24;
  localparam bit [7:0] RptRejected = 8'h25;
  localparam bit [7:0] RptOutside = 8'h26;
  localparam bit [7:0] MdTrade = 8'h30;
  localparam bit [7:0] MdQuote = 8'h31;
  localparam bit [7:0] MdStatus = 8'h32;

  // Plan states, as a status carries them, and UNKNOWN after reset
  localparam int PlanUnknown = 0;
  localparam int PlanNone = 1;
  localparam int PlanContinuous = 2;
  localparam int PlanAuction = 3;
  localparam int PlanHalted = 4;
  localparam longint unsigned PriceMax = 64'hFFFF_FFFF;

  // Output streams
  localparam int StreamOrd = 0;
  localparam int StreamRej = 1;

  // Fixed pass latency
  localparam int PassLatency = 20;

  // Reject reasons
  localparam int ReasonMalformed = 1;
  localparam int ReasonField = 2;
  localparam int ReasonKill = 3;
  localparam int ReasonInstrument = 4;
  localparam int ReasonRestricted = 5;
  localparam int ReasonDuplicate = 6;
  localparam int ReasonUnknown = 7;
  localparam int ReasonMismatch = 8;
  localparam int ReasonPending = 9;
  localparam int ReasonBusy = 10;
  localparam int ReasonPriceBand = 11;
  localparam int ReasonMaxQty = 12;
  localparam int ReasonMaxNotional = 13;
  localparam int ReasonThrSession = 14;
  localparam int ReasonThrAccount = 15;
  localparam int ReasonOpenBuy = 16;
  localparam int ReasonOpenSell = 17;
  localparam int ReasonLong = 18;
  localparam int ReasonShort = 19;
  localparam int ReasonTableFull = 20;
  localparam int ReasonLegSequence = 21;
  localparam int ReasonGroupFull = 22;
  localparam int ReasonGroupReplace = 23;
  localparam int ReasonPositionLong = 24;
  localparam int ReasonPositionShort = 25;
  localparam int ReasonHalted = 26;
  localparam int ReasonLimitUp = 27;
  localparam int ReasonLimitDown = 28;
  localparam int ReasonSelfTrade = 29;
  localparam int ReasonStpLevels = 30;
  localparam int Reasons = 30;

  // Counters
  localparam int CntOrdAccepted = 0;
  localparam int CntOrdRejected = 1;
  localparam int CntRptApplied = 2;
  localparam int CntRptMalformed = 3;
  localparam int CntRptUnknown = 4;
  localparam int CntRptUnexpected = 5;
  localparam int CntMdApplied = 6;
  localparam int CntMdMalformed = 7;
  localparam int CntGrpAccepted = 8;
  localparam int CntGrpRejected = 9;
  localparam int CntGrpBroken = 10;
  localparam int CntGrpTimeout = 11;
  localparam int CntOutApplied = 12;
  localparam int CntOutDropped = 13;
  localparam int CntStApplied = 14;
  localparam int CntStMalformed = 15;
  localparam int Counters = 16;
  localparam int CntRejectBase = 32;

  // Registers
  localparam int RegId = 'h0000;
  localparam int RegVersion = 'h0004;
  localparam int RegBuild = 'h0008;
  localparam int RegInstruments = 'h000C;
  localparam int RegAccounts = 'h0010;
  localparam int RegSessions = 'h0014;
  localparam int RegLegRecords = 'h0018;
  localparam int RegSecurities = 'h001C;
  localparam int RegCtrl = 'h0020;
  localparam int RegStatus = 'h0024;
  localparam int RegLegTimeout = 'h0028;
  localparam int RegLegFree = 'h002C;
  localparam int RegInsIndex = 'h0100;
  localparam int RegInsFlags = 'h0104;
  localparam int RegInsTick = 'h0108;
  localparam int RegInsMaxQty = 'h010C;
  localparam int RegInsMaxNotionalLo = 'h0110;
  localparam int RegInsMaxNotionalHi = 'h0114;
  localparam int RegInsCommit = 'h0118;
  localparam int RegInsSecurity = 'h011C;
  localparam int RegAccIndex = 'h0200;
  localparam int RegAccMaxOpenBuyLo = 'h0208;
  localparam int RegAccMaxOpenBuyHi = 'h020C;
  localparam int RegAccMaxOpenSellLo = 'h0210;
  localparam int RegAccMaxOpenSellHi = 'h0214;
  localparam int RegAccMaxLongLo = 'h0218;
  localparam int RegAccMaxLongHi = 'h021C;
  localparam int RegAccMaxShortLo = 'h0220;
  localparam int RegAccMaxShortHi = 'h0224;
  localparam int RegAccThrInterval = 'h0228;
  localparam int RegAccThrBurst = 'h022C;
  localparam int RegAccCommit = 'h0230;
  localparam int RegClsIndex = 'h0300;
  localparam int RegClsK = 'h0304;
  localparam int RegClsFactor = 'h0308;
  localparam int RegClsMinWidth = 'h030C;
  localparam int RegClsMaxWidth = 'h0310;
  localparam int RegClsCommit = 'h0314;
  localparam int RegClsAucFraction = 'h0318;
  localparam int RegClsAucStep = 'h031C;
  localparam int RegClsAucMin = 'h0320;
  localparam int RegSesIndex = 'h0400;
  localparam int RegSesThrInterval = 'h0404;
  localparam int RegSesThrBurst = 'h0408;
  localparam int RegSesCommit = 'h040C;
  localparam int RegSecIndex = 'h0500;
  localparam int RegSecFlags = 'h0504;
  localparam int RegSecMaxLongLo = 'h0508;
  localparam int RegSecMaxLongHi = 'h050C;
  localparam int RegSecMaxShortLo = 'h0510;
  localparam int RegSecMaxShortHi = 'h0514;
  localparam int RegSecCommit = 'h0518;
  localparam int RegSecRead = 'h051C;
  localparam int RegSecPositionLo = 'h0520;
  localparam int RegSecPositionHi = 'h0524;
  localparam int RegSecOpenBuyLo = 'h0528;
  localparam int RegSecOpenBuyHi = 'h052C;
  localparam int RegSecOpenSellLo = 'h0530;
  localparam int RegSecOpenSellHi = 'h0534;
  localparam int RegAccStp = 'h0234;
  localparam int RegStpIndex = 'h0600;
  localparam int RegStpRead = 'h0604;
  localparam int RegStpPrice0 = 'h0610;
  localparam int RegStpLevel0 = 'h0614;
  localparam int RegStpLast = 'h064C;
  localparam int RegCounterBase = 'h1000;
  localparam int RegCounterEnd = 'h13FC;

  localparam int RespOkay = 0;
  localparam int RespSlvErr = 2;

  localparam int IdValue = 'h4D524750;
  localparam int VersionValue = 'h00010400;
  localparam int LegTimeoutReset = 'h400;

  localparam longint unsigned Max63 = 64'h7FFF_FFFF_FFFF_FFFF;

  // Cycles from the acceptance T of a SEC_READ write to its cycle W
  localparam int SnapFrom = 5;
  localparam int SnapTo = 10;

  // Register map: 0 unmapped, 1 read-only, 2 read-write, 3 write-only
  localparam int AccessNone = 0;
  localparam int AccessRo = 1;
  localparam int AccessRw = 2;
  localparam int AccessWo = 3;

  function automatic int reg_access(int addr);
    if (addr[1:0] != 0) return AccessNone;
    if (addr >= RegCounterBase && addr <= RegCounterEnd) return AccessRo;
    if (addr >= RegStpPrice0 && addr <= RegStpLast) return AccessRo;
    case (addr)
      RegId, RegVersion, RegBuild, RegInstruments, RegAccounts, RegSessions, RegLegRecords,
      RegSecurities, RegStatus, RegLegFree,
      RegSecPositionLo, RegSecPositionHi, RegSecOpenBuyLo, RegSecOpenBuyHi, RegSecOpenSellLo,
      RegSecOpenSellHi:
      return AccessRo;
      RegCtrl, RegLegTimeout,
      RegInsIndex, RegInsFlags, RegInsTick, RegInsMaxQty, RegInsMaxNotionalLo, RegInsMaxNotionalHi,
      RegAccIndex, RegAccMaxOpenBuyLo, RegAccMaxOpenBuyHi, RegAccMaxOpenSellLo, RegAccMaxOpenSellHi,
      RegAccMaxLongLo, RegAccMaxLongHi, RegAccMaxShortLo, RegAccMaxShortHi, RegAccThrInterval,
      RegAccThrBurst,
      RegClsIndex, RegClsK, RegClsFactor, RegClsMinWidth, RegClsMaxWidth, RegClsAucFraction,
      RegClsAucStep, RegClsAucMin,
      RegSesIndex, RegSesThrInterval, RegSesThrBurst,
      RegInsSecurity, RegSecIndex, RegSecFlags, RegSecMaxLongLo, RegSecMaxLongHi, RegSecMaxShortLo,
      RegSecMaxShortHi, RegAccStp, RegStpIndex:
      return AccessRw;
      RegInsCommit, RegAccCommit, RegClsCommit, RegSesCommit, RegSecCommit, RegSecRead,
      RegStpRead:
      return AccessWo;
      default: return AccessNone;
    endcase
  endfunction

  // Bits that a read-write register keeps
  function automatic int unsigned reg_mask(int addr);
    case (addr)
      RegCtrl: return 32'h1;
      RegInsIndex, RegAccIndex, RegInsTick, RegLegTimeout, RegInsSecurity, RegSecIndex, RegStpIndex:
      return 32'hFFFF;
      RegAccStp: return 32'h3F3F;
      RegSecFlags: return 32'h1;
      RegInsFlags: return 32'hF7;
      RegClsAucFraction, RegClsAucStep: return 32'hFFFF;
      RegInsMaxNotionalHi, RegAccMaxOpenBuyHi, RegAccMaxOpenSellHi, RegAccMaxLongHi,
      RegAccMaxShortHi, RegSecMaxLongHi, RegSecMaxShortHi:
      return 32'h7FFF_FFFF;
      RegClsIndex, RegClsK: return 32'hF;
      RegClsFactor: return 32'hFFF;
      RegClsMinWidth, RegClsMaxWidth: return 32'hFF_FFFF;
      RegSesIndex: return 32'hFF;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  function automatic bit reg_is_commit(int addr);
    return addr == RegInsCommit || addr == RegAccCommit || addr == RegClsCommit ||
        addr == RegSesCommit || addr == RegSecCommit;
  endfunction

  // Writes whose response waits for the end of the initialization
  function automatic bit reg_waits_init(int addr);
    return reg_is_commit(addr) || addr == RegSecRead || addr == RegStpRead;
  endfunction

  function automatic string reason_name(int code);
    case (code)
      0: return "ACCEPT";
      ReasonMalformed: return "MALFORMED";
      ReasonField: return "FIELD";
      ReasonKill: return "KILL";
      ReasonInstrument: return "INSTRUMENT";
      ReasonRestricted: return "RESTRICTED";
      ReasonDuplicate: return "DUPLICATE";
      ReasonUnknown: return "UNKNOWN_ORDER";
      ReasonMismatch: return "MISMATCH";
      ReasonPending: return "PENDING";
      ReasonBusy: return "BUSY";
      ReasonPriceBand: return "PRICE_BAND";
      ReasonMaxQty: return "MAX_QTY";
      ReasonMaxNotional: return "MAX_NOTIONAL";
      ReasonThrSession: return "THR_SESSION";
      ReasonThrAccount: return "THR_ACCOUNT";
      ReasonOpenBuy: return "OPEN_BUY";
      ReasonOpenSell: return "OPEN_SELL";
      ReasonLong: return "LONG";
      ReasonShort: return "SHORT";
      ReasonTableFull: return "TABLE_FULL";
      ReasonLegSequence: return "LEG_SEQUENCE";
      ReasonGroupFull: return "GROUP_FULL";
      ReasonGroupReplace: return "GROUP_REPLACE";
      ReasonPositionLong: return "POSITION_LONG";
      ReasonPositionShort: return "POSITION_SHORT";
      ReasonHalted: return "HALTED";
      ReasonLimitUp: return "LIMIT_UP";
      ReasonLimitDown: return "LIMIT_DOWN";
      ReasonSelfTrade: return "SELF_TRADE";
      ReasonStpLevels: return "STP_LEVELS";
      default: return $sformatf("reason %0d", code);
    endcase
  endfunction

  function automatic string counter_name(int index);
    case (index)
      CntOrdAccepted: return "ORD_ACCEPTED";
      CntOrdRejected: return "ORD_REJECTED";
      CntRptApplied: return "RPT_APPLIED";
      CntRptMalformed: return "RPT_MALFORMED";
      CntRptUnknown: return "RPT_UNKNOWN";
      CntRptUnexpected: return "RPT_UNEXPECTED";
      CntMdApplied: return "MD_APPLIED";
      CntMdMalformed: return "MD_MALFORMED";
      CntGrpAccepted: return "GRP_ACCEPTED";
      CntGrpRejected: return "GRP_REJECTED";
      CntGrpBroken: return "GRP_BROKEN";
      CntGrpTimeout: return "GRP_TIMEOUT";
      CntOutApplied: return "OUT_APPLIED";
      CntOutDropped: return "OUT_DROPPED";
      CntStApplied: return "ST_APPLIED";
      CntStMalformed: return "ST_MALFORMED";
      default: return $sformatf("REJECT_%s", reason_name(index - CntRejectBase));
    endcase
  endfunction

  // Seeded generator (xorshift64*), the same stream in every simulator
  longint unsigned rng_state = 64'h2545_F491_4F6C_DD1D;

  function automatic longint unsigned rnd64();
    rng_state = rng_state ^ (rng_state >> 12);
    rng_state = rng_state ^ (rng_state << 25);
    rng_state = rng_state ^ (rng_state >> 27);
    return rng_state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function automatic void rng_seed(longint unsigned seed);
    rng_state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (rng_state == 0) rng_state = 1;
    repeat (8) void'(rnd64());
  endfunction

  // Uniform in 0 to n-1
  function automatic int unsigned rnd(int unsigned n);
    longint unsigned draw;
    if (n == 0) return 0;
    draw = rnd64() >> 32;
    return uint_t'(draw % ulong_t'(n));
  endfunction

  // Uniform in lo to hi
  function automatic longint rnd_range(longint lo, longint hi);
    longint unsigned span;
    if (hi <= lo) return lo;
    span = ulong_t'(hi - lo) + 1;
    if (span == 0) return lo + longint'(rnd64());
    return lo + longint'(rnd64() % span);
  endfunction

  function automatic bit chance(int pct);
    return pct > 0 && rnd(100) < uint_t'(pct);
  endfunction

  function automatic bit chance_per_mille(int per_mille);
    return per_mille > 0 && rnd(1000) < uint_t'(per_mille);
  endfunction

  // Message fields
  function automatic bit [63:0] beat_of(msg_t m, int i);
    return m[64*i+:64];
  endfunction

  function automatic msg_t order_msg(bit [7:0] kind, bit sell, int session, int account,
                                     int instrument, int unsigned price, int unsigned qty,
                                     longint unsigned id, longint unsigned user);
    msg_t m = '0;
    m[7:0] = kind;
    m[8] = sell;
    m[23:16] = session[7:0];
    m[47:32] = account[15:0];
    m[63:48] = instrument[15:0];
    m[95:64] = price;
    m[127:96] = qty;
    m[191:128] = id;
    m[255:192] = user;
    return m;
  endfunction

  // Leg j of an n-leg order
  function automatic msg_t leg_msg(int index, int count, bit sell, int session, int account,
                                   int instrument, int unsigned price, int unsigned qty,
                                   longint unsigned id, longint unsigned user);
    msg_t m = order_msg(TypeLeg, sell, session, account, instrument, price, qty, id, user);
    m[10:9]  = index[1:0];
    m[13:11] = count[2:0];
    return m;
  endfunction

  function automatic int msg_leg_index(msg_t m);
    return int'(m[10:9]);
  endfunction

  function automatic int msg_leg_count(msg_t m);
    return int'(m[13:11]);
  endfunction

  // Fill the ignored bits of an order with noise
  function automatic msg_t order_noise(msg_t m);
    m[15:9]  = rnd(128);
    m[31:24] = rnd(256);
    return m;
  endfunction

  function automatic msg_t report_msg(bit [7:0] kind, bit [7:0] request, int unsigned price,
                                      int unsigned qty, longint unsigned id);
    msg_t m = '0;
    longint unsigned noise = rnd64();
    m[7:0] = kind;
    m[15:8] = request;
    m[63:16] = noise[47:0];
    m[95:64] = price;
    m[127:96] = qty;
    m[191:128] = id;
    m[255:192] = rnd64();
    return m;
  endfunction

  // Fill of leg j of a multi-leg order
  function automatic msg_t leg_fill_msg(bit full, int leg, int unsigned price, int unsigned qty,
                                        longint unsigned id);
    msg_t m = report_msg(full ? RptFull : RptPartial, 8'(rnd(256)), price, qty, id);
    m[23:16] = leg[7:0];
    return m;
  endfunction

  // Outside fill: beat 0 and beat 1 as for an order, the rest ignored
  function automatic msg_t outside_fill_msg(bit sell, int account, int instrument,
                                            int unsigned price, int unsigned qty);
    msg_t m = '0;
    longint unsigned noise = rnd64();
    m[7:0] = RptOutside;
    m[8] = sell;
    m[31:9] = noise[22:0];
    m[47:32] = account[15:0];
    m[63:48] = instrument[15:0];
    m[95:64] = price;
    m[127:96] = qty;
    m[191:128] = rnd64();
    m[255:192] = rnd64();
    return m;
  endfunction

  function automatic msg_t md_msg(bit [7:0] kind, int instrument, int unsigned price,
                                  int unsigned size_or_ask);
    msg_t m = '0;
    longint unsigned noise = rnd64();
    m[7:0] = kind;
    m[47:8] = noise[39:0];
    m[63:48] = instrument[15:0];
    m[95:64] = price;
    m[127:96] = size_or_ask;
    m[191:128] = rnd64();
    m[255:192] = rnd64();
    return m;
  endfunction

  // Status: state, extension count and auction price in beat 0, published edges in beat 1
  function automatic msg_t status_msg(int state, int instrument, int extensions,
                                      int unsigned auction_price, int unsigned low,
                                      int unsigned high);
    msg_t m = '0;
    m[7:0] = MdStatus;
    m[11:8] = state[3:0];
    m[15:12] = extensions[3:0];
    m[47:16] = auction_price;
    m[63:48] = instrument[15:0];
    m[95:64] = low;
    m[127:96] = high;
    m[191:128] = rnd64();
    m[255:192] = rnd64();
    return m;
  endfunction

  function automatic string plan_state_name(int state);
    case (state)
      PlanUnknown: return "UNKNOWN";
      PlanNone: return "NONE";
      PlanContinuous: return "CONTINUOUS";
      PlanAuction: return "AUCTION";
      PlanHalted: return "HALTED";
      default: return $sformatf("state %0d", state);
    endcase
  endfunction

  // Auction collar of the specification, as [low, high]
  function automatic void collar_edges(int unsigned auction_price, int extensions,
                                       int unsigned fraction, int unsigned step,
                                       int unsigned minimum, output int unsigned low,
                                       output int unsigned high);
    longint unsigned f = longint'(fraction) + longint'(extensions) * step;
    longint unsigned r;
    longint unsigned w;
    if (f > 64'hFFFF) f = 64'hFFFF;
    r = (longint'(auction_price) * f + 64'h8000) >> 16;
    w = r > minimum ? r : longint'(minimum);
    low = w > auction_price ? 0 : uint_t'(auction_price - w);
    high = longint'(auction_price) + w > PriceMax ? 32'hFFFF_FFFF : uint_t'(auction_price + w);
  endfunction

  // Well-formed status, by the rules of the specification
  function automatic bit status_well_formed(msg_t m, int instruments);
    int state = int'(m[11:8]);
    if (m[7:0] != MdStatus || int'(m[63:48]) >= instruments) return 0;
    if (state < PlanNone || state > PlanHalted || m[15:12] > 7) return 0;
    if (state == PlanAuction && m[47:16] == 0) return 0;
    if (state == PlanContinuous && (m[127:96] == 0 || m[95:64] > m[127:96])) return 0;
    return 1;
  endfunction

  function automatic bit [7:0] msg_kind(msg_t m);
    return m[7:0];
  endfunction

  function automatic bit msg_sell(msg_t m);
    return m[8];
  endfunction

  function automatic int msg_session(msg_t m);
    return int'(m[23:16]);
  endfunction

  function automatic int msg_reason(msg_t m);
    return int'(m[31:24]);
  endfunction

  function automatic int msg_account(msg_t m);
    return int'(m[47:32]);
  endfunction

  function automatic int msg_instrument(msg_t m);
    return int'(m[63:48]);
  endfunction

  function automatic int unsigned msg_price(msg_t m);
    return m[95:64];
  endfunction

  function automatic int unsigned msg_qty(msg_t m);
    return m[127:96];
  endfunction

  function automatic longint unsigned msg_id(msg_t m);
    return m[191:128];
  endfunction

  function automatic string order_text(msg_t m);
    return $sformatf(
        "type 0x%02h side %0d ses %0d acc %0d ins %0d price %0d qty %0d id 0x%016h",
        msg_kind(
            m
        ),
        msg_sell(
            m
        ),
        msg_session(
            m
        ),
        msg_account(
            m
        ),
        msg_instrument(
            m
        ),
        msg_price(
            m
        ),
        msg_qty(
            m
        ),
        msg_id(
            m
        )
    );
  endfunction

  function automatic string output_text(msg_t m, int stream);
    if (stream == StreamRej)
      return $sformatf(
          "reject %s (0x%02h) of [%s]", reason_name(msg_reason(m)), msg_kind(m), order_text(m)
      );
    return $sformatf("accept [%s]", order_text(m));
  endfunction

  // One AXI4-Stream frame, beat by beat
  class mrg_tb_frame;
    bit [63:0] data[$];
    bit [ 7:0] keep[$];
    longint    not_before;

    // Take nbeats beats of a message; beats past the fourth are noise
    function void build(msg_t m, int nbeats, int bad_keep_beat, longint start);
      data.delete();
      keep.delete();
      for (int i = 0; i < nbeats; i++) begin
        data.push_back(i < 4 ? m[64*i+:64] : rnd64());
        keep.push_back(i == bad_keep_beat ? 8'(rnd(255)) : 8'hFF);
      end
      not_before = start;
    endfunction

    // What the receiver reports to the model
    function msg_t received();
      msg_t m = '0;
      for (int i = 0; i < 4 && i < data.size(); i++) m[64*i+:64] = data[i];
      return m;
    endfunction

  endclass

  function automatic mrg_tb_frame make_frame(msg_t m, int nbeats = 4, int bad_keep_beat = -1,
                                             longint start = 0);
    mrg_tb_frame f = new();
    f.build(m, nbeats, bad_keep_beat, start);
    return f;
  endfunction

  // AXI4-Stream source of one lane
  class mrg_tb_source;
    mrg_tb_frame queue[$];
    mrg_tb_frame current;
    int beat;
    bit valid;
    bit [63:0] data;
    bit [7:0] keep;
    bit last;
    int idle_pct;

    function void push(mrg_tb_frame f);
      queue.push_back(f);
    endfunction

    function bit busy();
      return current != null || queue.size() != 0;
    endfunction

    function int depth();
      return queue.size() + (current != null ? 1 : 0);
    endfunction

    function void flush();
      queue.delete();
      current = null;
      valid = 0;
      last = 0;
      beat = 0;
    endfunction

    // Advance over the edge that ends cycle, then choose the beat for the next cycle
    function void step(longint cycle, bit transfer);
      if (valid && transfer) begin
        beat++;
        if (beat == current.data.size()) current = null;
      end
      if (valid && !transfer) return;
      valid = 0;
      last  = 0;
      if (current == null && queue.size() != 0 && queue[0].not_before <= cycle + 1) begin
        current = queue.pop_front();
        beat = 0;
      end
      if (current != null && !chance(idle_pct)) begin
        valid = 1;
        data  = current.data[beat];
        keep  = current.keep[beat];
        last  = beat == current.data.size() - 1;
      end
    endfunction
  endclass

  // tready of one output, random in runs
  class mrg_tb_ready;
    int ready_pct = 100;
    bit ready = 1;
    int run;

    function void step();
      if (ready_pct >= 100) begin
        ready = 1;
      end else if (run > 0) begin
        run--;
      end else begin
        ready = chance(ready_pct);
        run   = rnd(6);
      end
    endfunction
  endclass

  // One AXI4-Lite access
  class mrg_tb_axil_op;
    int unsigned addr;
    int unsigned data;
    longint not_before;
    bit done;
    bit aborted;
    int resp;
    int unsigned rdata;
    longint accept_cycle;
    longint response_cycle;
    longint w_cycle;
    int aw_delay;
    int w_delay;
    longint aw_taken;
    longint w_taken;
  endclass

  // Expected output waiting for the design; arrival is A + 4i for outcome i of its unit, and
  // port_tlast the port transfer of the tlast that closed the unit, or the expiry of a timeout
  class mrg_tb_expect;
    msg_t beats;
    longint arrival;
    longint unit_arrival;
    longint port_tlast;
    bit held_runt;
    int index;
    int outcomes;
    int stream;
  endclass

  // Outcome seen on an output, kept for directed checks
  class mrg_tb_outcome;
    int lane;
    int stream;
    msg_t beats;
    longint arrival;
    longint unit_arrival;
    longint message_arrival;
    longint port_tlast;
    int index;
    int outcomes;
  endclass

  // Message in flight on its lane, from its own arrival to the write of its outcome
  class mrg_tb_flight;
    longint arrival;
    longint written;
  endclass

  // Directed order and where to look for its outcome
  class mrg_tb_sent;
    msg_t received;
    int lane;
    int log_from;
    mrg_tb_frame frame;
  endclass

  // Multi-leg order as a test sends it: its legs, each leg's framing, and what was submitted
  class mrg_tb_group;
    longint unsigned id;
    int session;
    int account;
    int count;
    msg_t legs[$];
    int nbeats[$];
    int bad_keep[$];
    mrg_tb_sent sent[$];
  endclass

  // Directed step handed to the testbench's command process
  class mrg_tb_command;
    int kind;
    msg_t message;
    int reason;
    string what;
    longint start;
    int nbeats;
    int bad_keep;
    mrg_tb_sent sent;
    int value;
    bit done;
  endclass

endpackage
