// Testbench traffic models

package mrg_tb_env_pkg;
  import mrg_tb_pkg::*;

  // Configured records, as the tests wrote them
  class mrg_tb_instrument;
    int index;
    bit valid;
    bit restricted;
    int cls;
    int unsigned tick;
    int unsigned max_qty;
    longint unsigned max_notional;
    int security;
    bit plan_required;
  endclass

  class mrg_tb_setup;
    int instruments;
    int accounts;
    int sessions;
    mrg_tb_instrument instrument_records[int];
    int traded[$];
    int fed[$];
    int other_instruments[$];
    int account_list[$];
    int session_list[$];
  endclass

  // Level table geometry
  localparam int LevelSlots = 8;
  localparam int LevelBankSlots = 2;

  // ACC_STP with a group and a previous group
  function automatic int unsigned acc_stp_value(int group, int previous);
    return {18'd0, 6'(previous), 2'd0, 6'(group)};
  endfunction

  function automatic string level_text(int group, bit sell, int unsigned price, int live);
    if (live == 0) return "free";
    return $sformatf("g%0d %s %0d x%0d", group, sell ? "sell" : "buy", price, live);
  endfunction

  // Level slots of one instrument as a directed case intends them
  class mrg_tb_level_row;
    int group[LevelSlots];
    bit sell[LevelSlots];
    int unsigned price[LevelSlots];
    int live[LevelSlots];

    function void put(int k, int group, bit sell, int unsigned price, int live = 1);
      this.group[k] = group;
      this.sell[k] = sell;
      this.price[k] = price;
      this.live[k] = live;
    endfunction

    function void add(int k, int count = 1);
      live[k] += count;
    endfunction

    function void drop(int k, int count = 1);
      live[k] -= count;
      if (live[k] <= 0) put(k, 0, 0, 0, 0);
    endfunction

    function void free(int k);
      put(k, 0, 0, 0, 0);
    endfunction

    // STP_PRICE_k and STP_LEVEL_k of a slot, zero in every field when it is free
    function int unsigned price_word(int k);
      return live[k] == 0 ? 0 : price[k];
    endfunction

    function int unsigned level_word(int k);
      if (live[k] == 0) return 0;
      return {sell[k], 1'b0, 6'(group[k]), 5'd0, 19'(live[k])};
    endfunction

    function string text();
      string line = "";
      for (int k = 0; k < LevelSlots; k++)
        if (live[k] != 0)
          line = {line, $sformatf(" %0d:%s", k, level_text(group[k], sell[k], price[k], live[k]))};
      return line == "" ? " all free" : line;
    endfunction
  endclass

  // Latest band per instrument, from the model's band writes
  bit band_valid[];
  int unsigned band_low[];
  int unsigned band_high[];
  longint band_cycle[];
  int unsigned feed_price[];

  function automatic void band_init(int instruments);
    band_valid = new[instruments];
    band_low   = new[instruments];
    band_high  = new[instruments];
    band_cycle = new[instruments];
    feed_price = new[instruments];
  endfunction

  function automatic int unsigned clamp_price(longint value);
    if (value < 1) return 1;
    if (value > 64'hFFFF_FFFF) return 32'hFFFF_FFFF;
    return uint_t'(value);
  endfunction

  // Latest plan entry per instrument, from the model's plan writes
  int plan_state[];
  int unsigned plan_low[];
  int unsigned plan_high[];
  longint plan_cycle[];

  function automatic void plan_init(int instruments);
    plan_state = new[instruments];
    plan_low   = new[instruments];
    plan_high  = new[instruments];
    plan_cycle = new[instruments];
  endfunction

  function automatic void plan_clear();
    foreach (plan_state[i]) begin
      plan_state[i] = PlanUnknown;
      plan_low[i]   = 0;
      plan_high[i]  = 0;
      plan_cycle[i] = 0;
    end
  endfunction

  // A price at or one tick past an edge of the latest plan entry, 0 if it has no edges
  function automatic int unsigned plan_edge_price(int instrument);
    bit [1:0] pick = 2'(rnd(4));
    if (instrument >= plan_state.size()) return 0;
    if (plan_state[instrument] != PlanContinuous && plan_state[instrument] != PlanAuction) return 0;
    case (pick)
      0: return clamp_price(plan_low[instrument]);
      1: return clamp_price(longint'(plan_low[instrument]) - 1);
      2: return clamp_price(plan_high[instrument]);
      default: return clamp_price(longint'(plan_high[instrument]) + 1);
    endcase
  endfunction

  function automatic void band_clear();
    foreach (band_valid[i]) begin
      band_valid[i] = 0;
      band_low[i]   = 0;
      band_high[i]  = 0;
      band_cycle[i] = 0;
    end
  endfunction

  // A price inside the latest band, or just outside it
  function automatic int unsigned band_price(int instrument, bit outside);
    longint low;
    longint high;
    if (instrument >= band_valid.size() || !band_valid[instrument]) begin
      longint base = (instrument < feed_price.size() && feed_price[instrument] != 0) ?
          feed_price[instrument] : 10000;
      return clamp_price(base + rnd_range(-5, 5));
    end
    low  = band_low[instrument];
    high = band_high[instrument];
    if (!outside) return clamp_price(rnd_range(low < 1 ? 1 : low, high));
    if ((chance(50) && low > 1) || high >= 64'hFFFF_FFFF)
      return clamp_price(low - 1 - rnd_range(0, low - 1 < 20 ? low - 1 - 1 : 20));
    return clamp_price(high + 1 + rnd_range(0, 20));
  endfunction

  // Strategy engine's view of an order it sent
  class mrg_tb_order_rec;
    longint unsigned id;
    bit sell;
    int session;
    int account;
    int instrument;
    int unsigned price;
    int unsigned qty;
  endclass

  // Strategy engine of one order lane
  class mrg_tb_strategy;
    int lane;
    mrg_tb_setup setup;
    longint unsigned next_id;
    mrg_tb_order_rec own[$];
    int own_limit = 400;
    int pct_cancel = 12;
    int pct_replace = 12;
    int pct_duplicate = 2;
    int pct_unknown = 1;
    int pct_mismatch = 2;
    int pct_field = 0;
    int pct_malformed = 0;
    int pct_outside = 10;
    int pct_big_qty = 2;
    int pct_other_instrument = 0;
    int pct_noise = 30;
    int pct_newest = 10;
    int pct_colliding = 0;
    int pct_plan_edge = 0;
    longint unsigned colliding[$];
    longint unsigned user_tag;

    // Groups: the share of messages that start one, and of those the share sent broken
    int pct_group = 0;
    int pct_group_break = 0;
    mrg_tb_frame group_rest[$];
    longint groups_started;
    longint groups_broken;

    function new(int lane, mrg_tb_setup setup);
      this.lane = lane;
      this.setup = setup;
      next_id = (longint'(lane + 1) << 56) | (longint'(rnd(65536)) << 32);
    endfunction

    function longint unsigned fresh_id();
      next_id += 1 + rnd(3);
      return next_id;
    endfunction

    function mrg_tb_order_rec pick_own();
      if (own.size() == 0) return null;
      if (chance(pct_newest)) return own[own.size()-1];
      return own[rnd(own.size())];
    endfunction

    function int pick_instrument();
      if (setup.other_instruments.size() != 0 && chance(pct_other_instrument))
        return setup.other_instruments[rnd(setup.other_instruments.size())];
      if (setup.traded.size() == 0) return 0;
      return setup.traded[rnd(setup.traded.size())];
    endfunction

    function int unsigned pick_qty(int instrument);
      int unsigned max_qty = 1000;
      if (setup.instrument_records.exists(
              instrument
          ) && setup.instrument_records[instrument].max_qty != 0)
        max_qty = setup.instrument_records[instrument].max_qty;
      if (chance(pct_big_qty)) return max_qty == 32'hFFFF_FFFF ? max_qty : max_qty + 1 + rnd(10);
      if (max_qty > 1000) max_qty = 1000;
      return 1 + rnd(max_qty);
    endfunction

    // Inside or outside the band, now and then at an edge of the plan
    function int unsigned pick_price(int instrument);
      int unsigned at_edge = chance(pct_plan_edge) ? plan_edge_price(instrument) : 0;
      if (at_edge != 0) return at_edge;
      return band_price(instrument, chance(pct_outside));
    endfunction

    // New order on a random instrument
    function msg_t new_order(longint unsigned id);
      mrg_tb_order_rec rec = new();
      rec.id = id;
      rec.sell = rnd(2);
      rec.session = setup.session_list.size() ? setup.session_list[rnd(setup.session_list.size())] :
          0;
      rec.account = setup.account_list.size() ? setup.account_list[rnd(setup.account_list.size())] :
          0;
      rec.instrument = pick_instrument();
      rec.price = pick_price(rec.instrument);
      rec.qty = pick_qty(rec.instrument);
      own.push_back(rec);
      if (own.size() > own_limit) void'(own.pop_front());
      return order_msg(
          TypeNew,
          rec.sell,
          rec.session,
          rec.account,
          rec.instrument,
          rec.price,
          rec.qty,
          rec.id,
          user_tag++
      );
    endfunction

    // A group of two to four legs on random instruments, queued behind its first leg. A broken
    // group stops early, or has a leg with a wrong field, or a stray leg in place of leg 0.
    function mrg_tb_frame new_group(longint start);
      msg_t legs[$];
      int count = 2 + rnd(3);
      longint unsigned id = chance(pct_duplicate) && own.size() != 0 ? own[rnd(own.size())].id :
          fresh_id();
      int session = setup.session_list.size() ? setup.session_list[rnd(setup.session_list.size())]
          : 0;
      int account = setup.account_list.size() ? setup.account_list[rnd(setup.account_list.size())]
          : 0;
      mrg_tb_order_rec rec = new();
      groups_started++;
      for (int j = 0; j < count; j++) begin
        int instrument = pick_instrument();
        legs.push_back(leg_msg(j, count, rnd(2), session, account, instrument,
                               pick_price(instrument), pick_qty(
                               instrument), id, user_tag++));
      end
      if (chance(pct_group_break)) begin
        int j = rnd(count);
        groups_broken++;
        case (rnd(6))
          0: while (legs.size() > j + 1 && legs.size() > 1) void'(legs.pop_back());
          1: legs[j][10:9] = 2'(j + 1 + rnd(3));
          2: legs[j][13:11] = 3'(legs[j][13:11] == 4 ? 2 : legs[j][13:11] + 1);
          3: legs[j][23:16] = 8'(legs[j][23:16] + 1);
          4: legs[j][191:128] = legs[j][191:128] + 1;
          default: legs[j][7:0] = TypeNew;
        endcase
      end
      rec.id = id;
      rec.sell = legs[0][8];
      rec.session = session;
      rec.account = account;
      rec.instrument = msg_instrument(legs[0]);
      rec.price = msg_price(legs[0]);
      rec.qty = msg_qty(legs[0]);
      own.push_back(rec);
      if (own.size() > own_limit) void'(own.pop_front());
      foreach (legs[j]) if (j > 0) group_rest.push_back(make_frame(legs[j], 4, -1, start));
      return make_frame(legs[0], 4, -1, start);
    endfunction

    // Next message of the mix
    function mrg_tb_frame next(longint start);
      msg_t m;
      int roll;
      int nbeats = 4;
      int bad_keep = -1;
      mrg_tb_order_rec rec;

      // Legs of a group go back to back, and no random choice is drawn while groups are off
      if (group_rest.size() != 0) return group_rest.pop_front();
      if (pct_group != 0 && chance(pct_group)) return new_group(start);
      roll = rnd(100);
      rec = pick_own();

      if (rec != null && roll < pct_cancel) begin
        longint unsigned id = chance(pct_unknown * 5) ? fresh_id() : rec.id;
        m = order_msg(
            TypeCancel,
            rec.sell,
            rec.session,
            rec.account,
            rec.instrument,
            rnd64(),
            rnd64(),
            id,
            user_tag++
        );
      end else if (rec != null && roll < pct_cancel + pct_replace) begin
        longint unsigned id = chance(pct_unknown * 5) ? fresh_id() : rec.id;
        bit sell = rec.sell;
        int account = rec.account;
        int instrument = rec.instrument;
        int unsigned price = pick_price(rec.instrument);
        int unsigned qty = chance(50) ? rec.qty : pick_qty(rec.instrument);
        if (chance(pct_mismatch)) begin
          case (rnd(
              3
          ))
            0: sell = !sell;
            1: account = setup.account_list[rnd(setup.account_list.size())];
            default: instrument = pick_instrument();
          endcase
        end
        m = order_msg(TypeReplace, sell, rec.session, account, instrument, price, qty, id,
                      user_tag++);
      end else if (rec != null && roll < pct_cancel + pct_replace + pct_duplicate) begin
        m = new_order(rec.id);
      end else if (colliding.size() != 0 && chance(pct_colliding)) begin
        m = new_order(colliding[rnd(colliding.size())]);
      end else begin
        m = new_order(fresh_id());
      end

      // Field errors
      if (chance(pct_field)) begin
        case (rnd(
            7
        ))
          0: m[7:0] = chance(50) ? 8'h00 : 8'(5 + rnd(251));
          1: m[23:16] = 8'(setup.sessions + rnd(256 - setup.sessions));
          2: m[47:32] = 16'(setup.accounts + rnd(65536 - setup.accounts));
          3: m[63:48] = 16'(setup.instruments + rnd(65536 - setup.instruments));
          4: m[95:64] = 0;
          5: m[127:96] = 0;
          default: m[7:0] = 8'h80 | 8'(rnd(4));
        endcase
      end

      if (chance(pct_noise)) m = order_noise(m);

      // Framing errors
      if (chance(pct_malformed)) begin
        case (rnd(
            4
        ))
          0: nbeats = 1 + rnd(3);
          1: nbeats = 5 + rnd(4);
          default: bad_keep = rnd(4);
        endcase
      end
      return make_frame(m, nbeats, bad_keep, start);
    endfunction
  endclass

  // TCP engine: execution reports for accepted messages
  class mrg_tb_exchange_order;
    longint unsigned id;
    bit sell;
    int unsigned price;
    int unsigned open;
    int unsigned new_price;
    int unsigned new_qty;

    // Legs of a multi-leg order, none for a single order
    int legs;
    bit leg_sell[4];
    int unsigned leg_price[4];
    int unsigned leg_open[4];
    bit leg_done[4];
  endclass

  typedef enum int {
    EvAck,
    EvFill,
    EvCancelled,
    EvReplaced,
    EvRejectNew,
    EvRejectCancel,
    EvRejectReplace,
    EvUnknown,
    EvUnexpected,
    EvMalformed,
    EvOutside,
    EvRaceFill
  } exchange_event_e;

  class mrg_tb_exchange_event;
    exchange_event_e kind;
    longint unsigned id;
  endclass

  class mrg_tb_exchange_bucket;
    mrg_tb_exchange_event events[$];
  endclass

  class mrg_tb_exchange;
    mrg_tb_source lanes[$];
    mrg_tb_exchange_order book[longint unsigned];
    mrg_tb_exchange_bucket due[longint];
    int scheduled;
    int latency_min = 24;
    int latency_max = 160;
    int pct_ack = 90;
    int pct_reject_new = 4;
    int pct_fill = 60;
    int pct_second_fill = 40;
    int pct_reject_cancel = 10;
    int pct_reject_replace = 10;
    int per_mille_unknown = 5;
    int per_mille_unexpected = 5;
    int per_mille_malformed = 0;
    int pct_filler = 0;
    int pct_hold = 0;
    int pct_overfill = 10;
    int pct_short_full = 10;
    int pct_done_leg = 3;

    // Outside fills on the listed instruments and accounts, and fills sent in the cycle of a
    // replaced report, so that the two race on the report lanes
    int per_mille_outside = 0;
    int outside_instruments[$];
    int outside_accounts[$];
    int pct_race = 0;
    mrg_tb_exchange_order forming[longint unsigned];
    bit held[longint unsigned];
    bit enabled = 1;
    int unsigned sent[exchange_event_e];

    function void schedule(longint cycle, exchange_event_e kind, longint unsigned id);
      mrg_tb_exchange_event event_ = new();
      event_.kind = kind;
      event_.id   = id;
      if (!due.exists(cycle)) due[cycle] = new();
      due[cycle].events.push_back(event_);
      scheduled++;
    endfunction

    function longint later(longint cycle);
      return cycle + rnd_range(latency_min, latency_max);
    endfunction

    // Accepted message seen on ord_out
    function void on_accept(longint cycle, msg_t m);
      longint unsigned id = msg_id(m);
      if (!enabled) return;
      case (msg_kind(
          m
      ))
        TypeNew: begin
          mrg_tb_exchange_order rec = new();
          longint at = later(cycle);
          rec.id = id;
          rec.sell = msg_sell(m);
          rec.price = msg_price(m);
          rec.open = msg_qty(m);
          book[id] = rec;

          // A held order is acknowledged at most, and stays open until released
          if (chance(pct_hold)) begin
            held[id] = 1;
            if (chance(pct_ack)) schedule(at, EvAck, id);
          end else if (chance(pct_reject_new)) begin
            schedule(at, EvRejectNew, id);
          end else begin
            if (chance(pct_ack)) schedule(at, EvAck, id);
            if (chance(pct_fill)) begin
              at = later(at);
              schedule(at, EvFill, id);
              if (chance(pct_second_fill)) schedule(later(at), EvFill, id);
            end
          end
        end
        TypeLeg: begin
          int j = msg_leg_index(m);
          int n = msg_leg_count(m);
          mrg_tb_exchange_order rec;
          if (j == 0 || !forming.exists(id)) begin
            rec = new();
            rec.id = id;
            rec.legs = n;
            forming[id] = rec;
          end
          rec = forming[id];
          if (j < 4) begin
            rec.leg_sell[j]  = msg_sell(m);
            rec.leg_price[j] = msg_price(m);
            rec.leg_open[j]  = msg_qty(m);
          end

          // The last leg completes the group: acknowledge it, then fill some legs
          if (j == n - 1) begin
            longint at = later(cycle);
            forming.delete(id);
            book[id] = rec;
            if (chance(pct_reject_new)) begin
              schedule(at, EvRejectNew, id);
            end else begin
              if (chance(pct_ack)) schedule(at, EvAck, id);
              for (int k = 0; k < n; k++)
                if (chance(pct_fill)) begin
                  at = later(at);
                  schedule(at, EvFill, id);
                end
            end
          end
        end
        TypeCancel: begin
          if (held.exists(id)) schedule(later(cycle), EvRejectCancel, id);
          else schedule(later(cycle), chance(pct_reject_cancel) ? EvRejectCancel : EvCancelled, id);
        end
        TypeReplace: begin
          if (held.exists(id)) begin
            schedule(later(cycle), EvRejectReplace, id);
          end else begin
            longint at = later(cycle);
            if (book.exists(id)) begin
              book[id].new_price = msg_price(m);
              book[id].new_qty   = msg_qty(m);
              if (chance(pct_race)) schedule(at, EvRaceFill, id);
            end
            schedule(at, chance(pct_reject_replace) ? EvRejectReplace : EvReplaced, id);
          end
        end
        default: ;
      endcase
    endfunction

    // Cancel every held order
    function int release_held(longint cycle);
      int count = held.size();
      foreach (held[id]) schedule(later(cycle), EvCancelled, id);
      held.delete();
      return count;
    endfunction

    function longint unsigned any_id();
      longint unsigned id;
      int skip;
      if (book.size() == 0) return rnd64();
      skip = rnd(book.size() < 16 ? book.size() : 16);
      void'(book.first(id));
      repeat (skip) void'(book.next(id));
      return id;
    endfunction

    // Build the report for an event, or return 0 to send nothing
    function bit build(mrg_tb_exchange_event event_, output msg_t m, output int nbeats,
                       output int bad_keep);
      mrg_tb_exchange_order rec = book.exists(event_.id) ? book[event_.id] : null;
      nbeats   = 4;
      bad_keep = -1;
      case (event_.kind)
        EvAck: begin
          if (rec == null) return 0;
          m = report_msg(RptAck, 8'(rnd(256)), rnd64(), rnd64(), rec.id);
        end
        EvFill: begin
          int unsigned qty;
          int unsigned price;
          if (rec != null && rec.legs != 0) begin
            m = group_fill(rec);
            return 1;
          end
          if (rec == null || rec.open == 0) return 0;
          qty = chance(50) ? rec.open : 1 + rnd(rec.open);
          if (rec.sell) price = clamp_price(longint'(rec.price) + rnd(3));
          else price = clamp_price(longint'(rec.price) - rnd(rec.price > 3 ? 3 : rec.price));
          rec.open -= qty;
          m = report_msg(rec.open == 0 ? RptFull : RptPartial, 8'(rnd(256)), price, qty, rec.id);
          if (rec.open == 0) book.delete(rec.id);
        end
        EvCancelled: begin
          if (rec == null) m = report_msg(RptRejected, 8'd2, rnd64(), rnd64(), event_.id);
          else begin
            m = report_msg(RptCancelled, 8'(rnd(256)), rnd64(), rnd64(), rec.id);
            book.delete(rec.id);
          end
        end
        EvReplaced: begin
          if (rec == null) m = report_msg(RptRejected, 8'd3, rnd64(), rnd64(), event_.id);
          else begin
            rec.price = rec.new_price;
            rec.open = rec.new_qty;
            m = report_msg(RptReplaced, 8'(rnd(256)), rnd64(), rnd64(), rec.id);
          end
        end
        EvRejectNew: begin
          m = report_msg(RptRejected, 8'd1, rnd64(), rnd64(), event_.id);
          if (rec != null) book.delete(rec.id);
        end
        EvRaceFill: begin
          int unsigned qty;
          if (rec == null || rec.legs != 0 || rec.open == 0) return 0;
          qty = 1 + rnd(rec.open);
          rec.open -= qty;
          rec.new_qty = rec.new_qty > qty ? rec.new_qty - qty : 0;
          m = report_msg(RptPartial, 8'(rnd(256)), rec.price, qty, rec.id);
        end
        EvOutside: begin
          int instrument = outside_instruments[rnd(outside_instruments.size())];
          int account = outside_accounts.size() ? outside_accounts[rnd(outside_accounts.size())] : 0;
          m = outside_fill_msg(rnd(2), account, instrument, 1 + rnd(20000), 1 + rnd(600));
        end
        EvRejectCancel:  m = report_msg(RptRejected, 8'd2, rnd64(), rnd64(), event_.id);
        EvRejectReplace: m = report_msg(RptRejected, 8'd3, rnd64(), rnd64(), event_.id);
        EvUnknown: begin
          bit [7:0] kind = 8'(RptAck + rnd(6));
          m = report_msg(kind, 8'(1 + rnd(3)), 1 + rnd(1000), 1 + rnd(100), rnd64());
        end
        EvUnexpected: begin
          bit [7:0] kind = chance(50) ? RptReplaced : (chance(50) ? RptAck : RptRejected);
          m = report_msg(kind, 8'(1 + rnd(3)), 1 + rnd(1000), 1 + rnd(100), any_id());
        end
        default: begin
          m = report_msg(8'(RptAck + rnd(6)), 8'(1 + rnd(3)), 1 + rnd(1000), 1 + rnd(100),
                         any_id());
          case (rnd(
              6
          ))
            0: nbeats = 1 + rnd(3);
            1: nbeats = 5 + rnd(3);
            2: bad_keep = rnd(4);
            3: m[7:0] = chance(50) ? 8'h1F : 8'(8'h27 + rnd(8));
            4: begin
              m[7:0]  = RptRejected;
              m[15:8] = chance(50) ? 8'd0 : 8'(4 + rnd(200));
            end
            default: begin
              m[7:0] = chance(50) ? RptPartial : RptFull;
              if (chance(50)) m[95:64] = 0;
              else m[127:96] = 0;
            end
          endcase
        end
      endcase
      return 1;
    endfunction

    // Fill of one leg: partial, overfilled, full or short full, now and then on a done leg
    function msg_t group_fill(mrg_tb_exchange_order rec);
      int open_legs[$];
      int j;
      int unsigned qty;
      bit full;
      bit closed = 1;
      for (int k = 0; k < rec.legs; k++) if (!rec.leg_done[k]) open_legs.push_back(k);
      if (open_legs.size() == 0 || chance(pct_done_leg)) begin
        j = rnd(rec.legs + 1);
        return leg_fill_msg(rnd(2), j, rec.leg_price[j%4], 1 + rnd(10), rec.id);
      end
      j = open_legs[rnd(open_legs.size())];
      full = chance(40);
      if (full) qty = chance(pct_short_full) && rec.leg_open[j] > 1 ? 1 + rnd(rec.leg_open[j] - 1) :
          rec.leg_open[j];
      else if (chance(pct_overfill)) qty = rec.leg_open[j] + 1 + rnd(5);
      else qty = 1 + rnd(rec.leg_open[j] > 1 ? rec.leg_open[j] : 1);
      if (qty == 0) qty = 1;
      if (full) rec.leg_done[j] = 1;
      rec.leg_open[j] = qty >= rec.leg_open[j] ? 0 : rec.leg_open[j] - qty;
      for (int k = 0; k < rec.legs; k++) closed &= rec.leg_done[k];
      if (closed) book.delete(rec.id);
      return leg_fill_msg(full, j, rec.leg_price[j], qty, rec.id);
    endfunction

    function mrg_tb_source pick_lane();
      int best = 0;
      int start = rnd(lanes.size());
      for (int i = 0; i < lanes.size(); i++) begin
        int lane = (start + i) % lanes.size();
        if (lanes[lane].depth() < lanes[best].depth()) best = lane;
      end
      if (lanes[start].depth() <= lanes[best].depth()) best = start;
      return lanes[best];
    endfunction

    function void send(mrg_tb_exchange_event event_, longint cycle);
      msg_t m;
      int   nbeats;
      int   bad_keep;
      if (!build(event_, m, nbeats, bad_keep)) return;
      pick_lane().push(make_frame(m, nbeats, bad_keep, cycle + 1));
      if (sent.exists(event_.kind)) sent[event_.kind]++;
      else sent[event_.kind] = 1;
    endfunction

    // Run the reports that fall due at this edge
    function void step(longint cycle);
      mrg_tb_exchange_event extra;
      longint at;
      while (due.first(
          at
      ) && at <= cycle) begin
        foreach (due[at].events[i]) send(due[at].events[i], cycle);
        scheduled -= due[at].events.size();
        due.delete(at);
      end
      if (!enabled) return;
      extra = new();
      extra.kind = EvMalformed;
      if (chance_per_mille(per_mille_unknown)) extra.kind = EvUnknown;
      else if (chance_per_mille(per_mille_unexpected)) extra.kind = EvUnexpected;
      else if (!chance_per_mille(per_mille_malformed)) extra = null;
      if (extra != null) send(extra, cycle);
      if (outside_instruments.size() != 0 && chance_per_mille(per_mille_outside)) begin
        mrg_tb_exchange_event outside = new();
        outside.kind = EvOutside;
        send(outside, cycle);
      end

      // Keep the lanes busy when asked to
      if (pct_filler != 0) begin
        foreach (lanes[i]) begin
          if (lanes[i].queue.size() == 0 && chance(pct_filler)) begin
            mrg_tb_exchange_event filler = new();
            filler.kind = chance(50) ? EvUnknown : EvUnexpected;
            send(filler, cycle);
          end
        end
      end
    endfunction

    function bit idle();
      foreach (lanes[i]) if (lanes[i].busy()) return 0;
      return scheduled == 0;
    endfunction

    function void clear();
      book.delete();
      forming.delete();
      due.delete();
      held.delete();
      scheduled = 0;
      foreach (lanes[i]) lanes[i].flush();
    endfunction
  endclass

  // Feed handler of one market-data lane
  class mrg_tb_feed;
    mrg_tb_setup setup;
    int step_max = 6;
    int pct_quote = 25;
    int per_mille_jump = 10;
    int per_mille_gap = 0;
    int pct_malformed = 0;
    int per_mille_status = 0;
    int pct_status_malformed = 0;
    int pct_auction = 30;
    int pct_halted = 15;
    int pct_none = 10;
    int statuses;

    function new(mrg_tb_setup setup);
      this.setup = setup;
    endfunction

    // Status around the instrument's last price: a published band, an auction, a halt or none
    function msg_t status(int instrument);
      longint price = feed_price[instrument] != 0 ? feed_price[instrument] : 1000 + rnd(100000);
      longint spread = price / 20 + 1 + rnd(40);
      int roll = rnd(100);
      int state = PlanContinuous;
      msg_t m;
      if (roll < pct_auction) state = PlanAuction;
      else if (roll < pct_auction + pct_halted) state = PlanHalted;
      else if (roll < pct_auction + pct_halted + pct_none) state = PlanNone;
      m = status_msg(state, instrument, rnd(8), clamp_price(price + rnd_range(-20, 20)),
                     clamp_price(price - spread + rnd_range(-3, 3)),
                     clamp_price(price + spread + rnd_range(-3, 3)));
      if (chance(pct_status_malformed)) begin
        case (rnd(5))
          0: m[11:8] = chance(30) ? 4'd0 : 4'(5 + rnd(11));
          1: m[15:12] = 4'(8 + rnd(8));
          2: begin
            m[11:8]  = 4'(PlanAuction);
            m[47:16] = 0;
          end
          3: begin
            m[11:8]   = 4'(PlanContinuous);
            m[127:96] = 0;
          end
          default: begin
            m[11:8]   = 4'(PlanContinuous);
            m[95:64]  = clamp_price(price + 10);
            m[127:96] = clamp_price(price);
          end
        endcase
      end
      statuses++;
      return m;
    endfunction

    function msg_t trade(int instrument, longint price);
      feed_price[instrument] = clamp_price(price);
      return md_msg(MdTrade, instrument, feed_price[instrument], rnd(10000));
    endfunction

    function msg_t quote(int instrument, longint bid, longint ask);
      return md_msg(MdQuote, instrument, clamp_price(bid), clamp_price(ask));
    endfunction

    function mrg_tb_frame next(longint start);
      msg_t m;
      int nbeats = 4;
      int bad_keep = -1;
      int instrument;
      longint price;

      if (setup.fed.size() == 0) return null;
      instrument = setup.fed[rnd(setup.fed.size())];
      price = feed_price[instrument] != 0 ? feed_price[instrument] : 1000 + rnd(100000);
      if (chance_per_mille(per_mille_status)) begin
        m = status(instrument);
      end else if (chance(pct_quote)) begin
        longint bid = price - rnd(4);
        m = quote(instrument, bid, price + rnd(4));
      end else if (chance_per_mille(per_mille_gap)) begin
        m = trade(
            instrument,
            chance(
                50
            ) || price < 40000 ? price + 33000 + rnd(
                20000
            ) : price - 33000 - rnd(
                5000)
        );
      end else if (chance_per_mille(per_mille_jump)) begin
        longint jump = price / 20 + 1;
        m = trade(instrument, chance(50) ? price + jump : price - jump);
      end else begin
        m = trade(instrument, price + rnd_range(-step_max, step_max));
      end

      if (chance(pct_malformed)) begin
        case (rnd(
            7
        ))
          0: nbeats = 1 + rnd(3);
          1: nbeats = 5 + rnd(3);
          2: bad_keep = rnd(4);
          3: m[7:0] = chance(50) ? 8'h2F : 8'(8'h33 + rnd(15));
          4: m[63:48] = 16'(setup.instruments + rnd(65536 - setup.instruments));
          5: m[95:64] = 0;
          default: begin
            m[7:0] = MdQuote;
            if (chance(50)) m[127:96] = 0;
            else begin
              m[95:64]  = 32'(price + 10);
              m[127:96] = 32'(price);
            end
          end
        endcase
      end
      return make_frame(m, nbeats, bad_keep, start);
    endfunction
  endclass

endpackage
