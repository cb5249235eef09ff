// Open-order table types and entry logic

package mrg_oid_pkg;

  import mrg_pkg::*;

  // Slot geometry
  localparam int unsigned OidSlots = OidBanks * OidWays;
  localparam int unsigned OidBankWidth = $clog2(OidBanks);
  localparam int unsigned OidWayWidth = $clog2(OidWays);
  localparam int unsigned OidSlotIndexWidth = OidBankWidth + OidWayWidth;
  localparam int unsigned OidFreeCountWidth = $clog2(OidWays + 1);

  // Stages counted from issue or merge, shared by both streams
  localparam int unsigned OidReadStage = 1;
  localparam int unsigned OidDataStage = 2;
  localparam int unsigned OidViewStage = 3;
  localparam int unsigned OidLastStage = CommitOffset - 1;

  typedef logic [OidSetWidthMax-1:0] oid_set_t;
  typedef oid_set_t [OidBanks-1:0] oid_sets_t;
  typedef logic [OidSlotIndexWidth-1:0] oid_slot_t;

  // Order half, fixed part, written by an accepted new order
  typedef struct packed {
    logic [IdWidth-1:0]    id;
    logic                  sell;
    logic [AcctWidth-1:0]  account;
    logic [InstrWidth-1:0] instrument;
    logic [TickWidth-1:0]  tick;
    logic                  generation;
    terms_t                terms;
    stp_ref_t              stp;
  } oid_order_t;

  // Order half, request part, written by every accepted order
  typedef struct packed {
    logic                cancel_toggle;
    logic                replace_toggle;
    terms_t              pend;
    stp_ref_t            pend_stp;
    // Recorded by the new order and kept by every later write
    logic [SecWidth-1:0] security;
  } oid_request_t;

  // Report half, written by every applied report
  typedef struct packed {
    logic                generation;
    logic                closed;
    logic                acked;
    logic                cancel_resolved;
    logic                replace_resolved;
    logic                pend_toggle;
    terms_t              live;
    stp_ref_t            live_stp;
    logic [QtyWidth-1:0] pend_qty;
  } oid_report_t;

  // Logical entry of an open slot
  typedef struct packed {
    logic   acked;
    logic   cancel_pending;
    logic   replace_pending;
    terms_t live;
    terms_t pend;
  } oid_entry_t;

  // Candidate slots of one lookup and the halves of its open slot
  typedef struct packed {
    logic [OidSlots-1:0] free;
    logic [OidSlots-1:0] generation;
    logic                hit;
    oid_slot_t           slot;
    logic                busy;
    oid_order_t          order;
    oid_request_t        request;
    oid_report_t         report;
  } oid_view_t;

  // Order commit write
  typedef struct packed {
    logic         valid;
    logic         insert;
    oid_slot_t    slot;
    oid_set_t     set;
    oid_order_t   order;
    oid_request_t request;
  } oid_order_wr_t;

  // Report commit write
  typedef struct packed {
    logic        valid;
    oid_slot_t   slot;
    oid_set_t    set;
    oid_report_t report;
  } oid_report_wr_t;

  // Order check result, the write valid when the order is accepted
  typedef struct packed {
    logic [ReasonWidth-1:0] reason;
    logic [OidSlots-1:0]    insert_slots;
    oid_order_wr_t          wr;
  } oid_order_res_t;

  // Report commit result, with the leg record write and releases of a group
  typedef struct packed {
    oid_report_wr_t wr;
    oid_rpt_res_t   res;
    leg_report_wr_t leg_wr;
    grp_rpt_res_t   grp;
  } oid_report_res_t;

  // Report half of a cleared slot, closed under generation zero
  localparam oid_report_t OidReportCleared = '{closed: 1'b1, default: '0};

  // Each function reads only the fields its step needs.
  // verilator lint_off UNUSEDSIGNAL

  // Bank of a slot
  function automatic logic [OidBankWidth-1:0] oid_bank(input oid_slot_t slot);
    return slot[OidSlotIndexWidth-1-:OidBankWidth];
  endfunction

  // Saturating quantity decrement
  function automatic logic [QtyWidth-1:0] oid_qty_sub(input logic [QtyWidth-1:0] qty,
                                                      input logic [QtyWidth-1:0] fill);
    return (qty > fill) ? qty - fill : '0;
  endfunction

  // Combine the three halves of an open slot
  function automatic oid_entry_t oid_entry(input oid_order_t order, input oid_request_t request,
                                           input oid_report_t report);
    oid_entry_t entry;
    logic claimed;

    // A report half left by an earlier occupant carries the other generation
    claimed = report.generation == order.generation;

    // Resolve the pending flags from the toggles of both halves
    entry.acked = claimed & report.acked;
    entry.cancel_pending = request.cancel_toggle ^ (claimed & report.cancel_resolved);
    entry.replace_pending = request.replace_toggle ^ (claimed & report.replace_resolved);
    entry.live = claimed ? report.live : order.terms;
    entry.pend.unit_notional = request.pend.unit_notional;

    // Fills since the replace was committed are held by the report half
    entry.pend.qty = (claimed && (report.pend_toggle == request.replace_toggle)) ?
        report.pend_qty : request.pend.qty;
    return entry;
  endfunction

  // Build the view of a lookup from the slots read
  function automatic oid_view_t oid_view_read(
      input oid_order_t [OidSlots-1:0] order, input oid_request_t [OidSlots-1:0] request,
      input oid_report_t [OidSlots-1:0] report, input logic [IdWidth-1:0] id);
    oid_view_t view;
    logic [OidSlots-1:0] match;

    view = '0;
    // Find free slots and the open slot with this ID
    for (int slot = 0; slot < OidSlots; slot++) begin
      view.free[slot] = (report[slot].generation == order[slot].generation) && report[slot].closed;
      view.generation[slot] = order[slot].generation;
      match[slot] = !view.free[slot] && (order[slot].id == id);
    end

    // Select the open slot, at most one matches
    view.hit = |match;
    for (int slot = 0; slot < OidSlots; slot++) begin
      if (match[slot]) view.slot = oid_slot_t'(slot);
      view.order |= order[slot] & {$bits(oid_order_t) {match[slot]}};
      view.request |= request[slot] & {$bits(oid_request_t) {match[slot]}};
      view.report |= report[slot] & {$bits(oid_report_t) {match[slot]}};
    end
    return view;
  endfunction

  // Apply a report commit to a view
  function automatic oid_view_t oid_apply_report(input oid_view_t view, input oid_report_wr_t wr,
                                                 input oid_sets_t sets);
    oid_view_t next;

    next = view;
    if (wr.valid && (wr.set == sets[oid_bank(wr.slot)])) begin
      next.free[wr.slot] = wr.report.closed;
      if (view.hit && (view.slot == wr.slot)) begin
        next.report = wr.report;
        next.busy = 1'b1;
        next.hit = !wr.report.closed;
      end
    end
    return next;
  endfunction

  // Apply an order commit to a view
  function automatic oid_view_t oid_apply_order(input oid_view_t view, input oid_order_wr_t wr,
                                                input oid_sets_t sets,
                                                input logic [IdWidth-1:0] id);
    oid_view_t next;

    next = view;
    if (wr.valid && (wr.set == sets[oid_bank(wr.slot)])) begin
      if (wr.insert) begin
        next.free[wr.slot] = 1'b0;
        next.generation[wr.slot] = wr.order.generation;

        // Take a new order with this ID as the open slot. A replace of it is busy,
        // because the lookup that mrg_expo was given did not see the entry.
        if (wr.order.id == id) begin
          next.hit = 1'b1;
          next.slot = wr.slot;
          next.busy = 1'b1;
          next.order = wr.order;
          next.request = wr.request;
          next.report = OidReportCleared;
          next.report.generation = !wr.order.generation;
        end
      end else if (view.hit && (view.slot == wr.slot)) begin
        next.request = wr.request;
      end
    end
    return next;
  endfunction

  // Choose the bank with the most free ways, the lowest on ties, and its lowest free way
  function automatic logic [OidSlots-1:0] oid_insert_choice(input logic [OidSlots-1:0] free);
    logic [OidBanks-1:0][OidFreeCountWidth-1:0] count;
    logic [OidBanks-1:0] best;
    logic [OidBanks-1:0][OidWays-1:0] lowest;
    logic [OidSlots-1:0] choice;

    // Count free ways per bank
    for (int bank = 0; bank < OidBanks; bank++) begin
      count[bank] = '0;
      for (int way = 0; way < OidWays; way++) begin
        count[bank] += OidFreeCountWidth'(free[bank*OidWays+way]);
      end
    end

    // Beat every lower bank strictly and tie or beat every higher one
    for (int bank = 0; bank < OidBanks; bank++) begin
      best[bank] = count[bank] != '0;
      for (int other = 0; other < OidBanks; other++) begin
        if (other < bank) best[bank] &= count[bank] > count[other];
        if (other > bank) best[bank] &= count[bank] >= count[other];
      end
    end

    // Take the lowest free way of the chosen bank
    for (int bank = 0; bank < OidBanks; bank++) begin
      for (int way = 0; way < OidWays; way++) begin
        lowest[bank][way] = free[bank*OidWays+way];
        for (int lower = 0; lower < way; lower++) begin
          lowest[bank][way] &= !free[bank*OidWays+lower];
        end
        choice[bank*OidWays+way] = best[bank] & lowest[bank][way];
      end
    end
    return choice;
  endfunction

  // Check an order against its view and form its write
  function automatic oid_order_res_t oid_order_eval(
      input oid_view_t view, input oid_sets_t sets, input logic valid, input ord_kind_e kind,
      input logic sell, input logic [AcctWidth-1:0] account,
      input logic [InstrWidth-1:0] instrument, input logic [IdWidth-1:0] id, input terms_t terms,
      input logic [TickWidth-1:0] tick, input logic group, input logic [SecWidth-1:0] security);
    oid_order_res_t res;
    oid_entry_t entry;
    logic mismatch;
    logic generation;

    entry = oid_entry(view.order, view.request, view.report);
    mismatch = (view.order.sell != sell) || (view.order.account != account) ||
        (view.order.instrument != instrument) || (view.request.security != security);

    // Keep the request half unless the order changes it
    res = '0;
    res.insert_slots = oid_insert_choice(view.free);
    res.wr.request = view.request;
    res.wr.slot = view.slot;

    case (kind)
      KIND_NEW: begin
        if (view.hit) begin
          res.reason = RSN_DUPLICATE;
        end else if (view.free == '0) begin
          res.reason = RSN_TABLE_FULL;
        end
        res.wr.insert = 1'b1;
        for (int slot = 0; slot < OidSlots; slot++) begin
          if (res.insert_slots[slot]) res.wr.slot = oid_slot_t'(slot);
        end
        generation = !view.generation[res.wr.slot];
        if (group) begin
          // The record reference is added at the commit from the head of the free list
          res.wr.order = oid_group_order(id, account, generation, '0);
        end else begin
          res.wr.order.id = id;
          res.wr.order.sell = sell;
          res.wr.order.account = account;
          res.wr.order.instrument = instrument;
          res.wr.order.tick = tick;
          res.wr.order.generation = generation;
          res.wr.order.terms = terms;
        end
        res.wr.request = '0;
        // Record the security read at the order's own arrival, which its replaces must match
        res.wr.request.security = group ? '0 : security;
      end
      KIND_CANCEL: begin
        if (!view.hit) begin
          res.reason = RSN_UNKNOWN_ORDER;
        end else if (entry.cancel_pending) begin
          res.reason = RSN_PENDING;
        end
        res.wr.request.cancel_toggle = !view.request.cancel_toggle;
      end
      KIND_REPLACE: begin
        if (!view.hit) begin
          res.reason = RSN_UNKNOWN_ORDER;
        end else if (oid_is_group(view.order)) begin
          res.reason = RSN_GROUP_REPLACE;
        end else if (mismatch) begin
          res.reason = RSN_MISMATCH;
        end else if (entry.cancel_pending || entry.replace_pending) begin
          res.reason = RSN_PENDING;
        end else if (view.busy) begin
          res.reason = RSN_BUSY;
        end
        res.wr.request.replace_toggle = !view.request.replace_toggle;
        res.wr.request.pend = terms;
      end
      default: res.reason = RSN_NONE;
    endcase

    res.wr.valid = valid && (kind != KIND_NONE) && (res.reason == RSN_NONE);
    res.wr.set   = sets[oid_bank(res.wr.slot)];
    return res;
  endfunction

  // Evaluate a report against its view and form its write and result
  function automatic oid_report_res_t oid_report_eval(
      input oid_view_t view, input oid_sets_t sets, input logic valid, input rpt_type_e rtype,
      input ord_kind_e rej_kind, input logic [PriceWidth-1:0] price,
      input logic [QtyWidth-1:0] qty);
    oid_report_res_t res;
    oid_entry_t entry;
    oid_entry_t after;
    logic expected;
    logic closes;
    logic fill;

    entry = oid_entry(view.order, view.request, view.report);
    after = entry;
    expected = 1'b0;
    closes = 1'b0;
    fill = 1'b0;

    // Check the state against the report and apply its effect
    case (rtype)
      RPT_ACK: begin
        expected = !entry.acked;
        after.acked = 1'b1;
      end
      RPT_PARTIAL: begin
        expected = 1'b1;
        fill = 1'b1;
        after.acked = 1'b1;
        after.live.qty = oid_qty_sub(entry.live.qty, qty);
        if (entry.replace_pending) after.pend.qty = oid_qty_sub(entry.pend.qty, qty);
      end
      RPT_FILL: begin
        expected = 1'b1;
        fill = 1'b1;
        closes = 1'b1;
      end
      RPT_CANCELLED: begin
        expected = 1'b1;
        closes   = 1'b1;
      end
      RPT_REPLACED: begin
        expected = entry.replace_pending;
        after.acked = 1'b1;
        after.live = entry.pend;
        after.replace_pending = 1'b0;
      end
      RPT_REJECTED: begin
        case (rej_kind)
          KIND_NEW: begin
            expected = !entry.acked;
            closes   = 1'b1;
          end
          KIND_CANCEL: begin
            expected = entry.cancel_pending;
            after.cancel_pending = 1'b0;
          end
          KIND_REPLACE: begin
            expected = entry.replace_pending;
            after.replace_pending = 1'b0;
          end
          default: expected = 1'b0;
        endcase
      end
      default: begin
        expected = 1'b0;
      end
    endcase

    // Write the whole report half under the occupant's generation
    res.leg_wr = '0;
    res.grp = '0;
    res.wr.valid = valid && view.hit && expected;
    res.wr.slot = view.slot;
    res.wr.set = sets[oid_bank(view.slot)];
    res.wr.report.generation = view.order.generation;
    res.wr.report.closed = closes;
    res.wr.report.acked = after.acked;
    res.wr.report.cancel_resolved = view.request.cancel_toggle ^ after.cancel_pending;
    res.wr.report.replace_resolved = view.request.replace_toggle ^ after.replace_pending;
    res.wr.report.pend_toggle = view.request.replace_toggle;
    res.wr.report.live = after.live;
    res.wr.report.pend_qty = after.pend.qty;

    // Fill in the result, with pending terms only while a replace is pending
    res.res = '0;
    res.res.fill_price = price;
    res.res.fill_qty = qty;
    if (!view.hit) begin
      res.res.outcome = RPT_OUT_UNKNOWN;
    end else begin
      res.res.outcome = expected ? RPT_OUT_APPLIED : RPT_OUT_UNEXPECTED;
      res.res.account = view.order.account;
      res.res.sell = view.order.sell;
      res.res.tick = view.order.tick;
      res.res.security = view.request.security;
      res.res.is_fill = expected && fill;
      res.res.live_before = entry.live;
      res.res.pending_before = entry.replace_pending;
      res.res.pend_before = entry.replace_pending ? entry.pend : '0;
      // The after terms stay zero when the report closes the order
      if (!expected) begin
        res.res.live_after = res.res.live_before;
        res.res.pending_after = res.res.pending_before;
        res.res.pend_after = res.res.pend_before;
      end else if (!closes) begin
        res.res.live_after = after.live;
        res.res.pending_after = after.replace_pending;
        res.res.pend_after = after.replace_pending ? after.pend : '0;
      end
    end
    return res;
  endfunction

  // Group entries. A group keeps its leg record in the committed terms, which a group
  // leaves unused, and its committed quantity is zero, which no single order can have.
  localparam int unsigned OidGroupRefWidth = $bits(leg_ref_t);

  function automatic logic oid_is_group(input oid_order_t order);
    return order.terms.qty == '0;
  endfunction

  function automatic leg_ref_t oid_group_ref(input oid_order_t order);
    return leg_ref_t'(order.terms.unit_notional[OidGroupRefWidth-1:0]);
  endfunction

  function automatic oid_order_t oid_group_order(input logic [IdWidth-1:0] id,
                                                 input logic [AcctWidth-1:0] account,
                                                 input logic generation, input leg_ref_t record);
    oid_order_t order;

    order = '0;
    order.id = id;
    order.account = account;
    order.generation = generation;
    order.terms.unit_notional = UnitWidth'(record);
    return order;
  endfunction

  // Fills of a group that no report has touched yet
  function automatic leg_fill_t [LegMax-1:0] oid_group_fresh(input leg_order_t order);
    leg_fill_t [LegMax-1:0] fills;

    for (int leg = 0; leg < LegMax; leg++) begin
      fills[leg].done = 1'b0;
      fills[leg].remaining = order.legs[leg].qty;
    end
    return fills;
  endfunction

  // Evaluate a report against a group entry and its leg record
  function automatic oid_report_res_t oid_group_report_eval(
      input oid_view_t view, input leg_rpt_rsp_t record, input oid_sets_t sets, input logic valid,
      input rpt_type_e rtype, input ord_kind_e rej_kind, input logic [PriceWidth-1:0] price,
      input logic [QtyWidth-1:0] qty, input logic [RptLegWidth-1:0] leg);
    oid_report_res_t res;
    oid_entry_t entry;
    oid_entry_t after;
    leg_fill_t [LegMax-1:0] fills;
    logic [LegIndexWidth-1:0] filled;
    logic leg_open;
    logic all_done;
    logic expected;
    logic closes;
    logic fill;
    logic [QtyWidth-1:0] remaining_after;

    entry = oid_entry(view.order, view.request, view.report);
    after = entry;
    fills = record.fills;
    filled = leg[LegIndexWidth-1:0];
    leg_open = record.leg_in_range && !record.fills[filled].done;
    expected = 1'b0;
    closes = 1'b0;
    fill = 1'b0;

    // Every leg but the filled one already done
    all_done = 1'b1;
    for (int other = 0; other < LegMax; other++) begin
      if ((32'(other) < 32'(record.order.count)) && (LegIndexWidth'(other) != filled)) begin
        all_done &= record.fills[other].done;
      end
    end

    // Check the state against the report and apply its effect
    case (rtype)
      RPT_ACK: begin
        expected = !entry.acked;
        after.acked = 1'b1;
      end
      RPT_PARTIAL: begin
        expected = leg_open;
        fill = 1'b1;
        after.acked = 1'b1;
        fills[filled].remaining = oid_qty_sub(record.fills[filled].remaining, qty);
      end
      RPT_FILL: begin
        expected = leg_open;
        fill = 1'b1;
        after.acked = 1'b1;
        fills[filled].done = 1'b1;
        fills[filled].remaining = '0;
        closes = all_done;
      end
      RPT_CANCELLED: begin
        expected = 1'b1;
        closes   = 1'b1;
      end
      RPT_REJECTED: begin
        case (rej_kind)
          KIND_NEW: begin
            expected = !entry.acked;
            closes   = 1'b1;
          end
          KIND_CANCEL: begin
            expected = entry.cancel_pending;
            after.cancel_pending = 1'b0;
          end
          default: begin
            expected = 1'b0;
          end
        endcase
      end
      default: begin
        expected = 1'b0;
      end
    endcase

    // Write the entry's report half as for a single order
    res = '0;
    res.wr.valid = valid && view.hit && expected;
    res.wr.slot = view.slot;
    res.wr.set = sets[oid_bank(view.slot)];
    res.wr.report.generation = view.order.generation;
    res.wr.report.closed = closes;
    res.wr.report.acked = after.acked;
    res.wr.report.cancel_resolved = view.request.cancel_toggle ^ after.cancel_pending;
    res.wr.report.replace_resolved = view.request.replace_toggle ^ after.replace_pending;
    res.wr.report.pend_toggle = view.request.replace_toggle;
    res.wr.report.live = after.live;
    res.wr.report.pend_qty = after.pend.qty;

    // Write the record's report half, freeing the record when the group closes
    res.leg_wr.valid = res.wr.valid;
    res.leg_wr.free = closes;
    res.leg_wr.index = oid_group_ref(view.order).index;
    res.leg_wr.report.generation = record.order.generation;
    res.leg_wr.report.legs = fills;

    // Release what each leg held, all of it when the group closes
    res.grp.group = view.hit;
    for (int other = 0; other < LegMax; other++) begin
      remaining_after = closes ? '0 : fills[other].remaining;
      res.grp.legs[other].sell = record.order.legs[other].sell;
      res.grp.legs[other].unit_notional = record.order.legs[other].unit_notional;
      res.grp.legs[other].security = record.order.securities[other];
      if (expected && (32'(other) < 32'(record.order.count))) begin
        res.grp.legs[other].released_qty = record.fills[other].remaining - remaining_after;
      end
    end

    // The single-order fields carry the filled leg and release nothing
    res.res.fill_price = price;
    res.res.fill_qty   = qty;
    if (!view.hit) begin
      res.res.outcome = RPT_OUT_UNKNOWN;
    end else begin
      res.res.outcome = expected ? RPT_OUT_APPLIED : RPT_OUT_UNEXPECTED;
      res.res.account = view.order.account;
      res.res.sell = record.order.legs[filled].sell;
      res.res.tick = record.order.legs[filled].tick;
      res.res.security = record.order.securities[filled];
      res.res.is_fill = expected && fill;
    end
    return res;
  endfunction

  // Level references. The live term's reference is recorded in the order half by the new
  // order and moves to the report half with the first report, as the live terms do. The
  // pending term's reference is recorded in the request half by the replace.
  typedef logic [StpBanks-1:0][StpBankSlots-1:0][StpRemoveWidth-1:0] oid_stp_count_t;

  function automatic stp_ref_t oid_live_stp(input oid_order_t order, input oid_report_t report);
    return (report.generation == order.generation) ? report.live_stp : order.stp;
  endfunction

  // Live reference after a report, the pending one once a replaced report makes it live
  function automatic stp_ref_t oid_report_live_stp(input oid_view_t view, input rpt_type_e rtype);
    return (rtype == RPT_REPLACED) ? view.request.pend_stp : oid_live_stp(view.order, view.report);
  endfunction

  // Count the references of both terms in each slot of the row
  function automatic oid_stp_count_t oid_stp_count(input stp_ref_t live, input logic live_open,
                                                   input stp_ref_t pend, input logic pend_open);
    oid_stp_count_t count;
    logic live_here;
    logic pend_here;

    for (int bank = 0; bank < StpBanks; bank++) begin
      for (int slot = 0; slot < StpBankSlots; slot++) begin
        live_here = live_open && live.held && (live.bank == StpBankWidth'(bank)) &&
            (live.slot == StpSlotWidth'(slot));
        pend_here = pend_open && pend.held && (pend.bank == StpBankWidth'(bank)) &&
            (pend.slot == StpSlotWidth'(slot));
        count[bank][slot] = StpRemoveWidth'(live_here) + StpRemoveWidth'(pend_here);
      end
    end
    return count;
  endfunction

  // References that an applied report removes: those held before it and not after it
  function automatic stp_amt_t oid_stp_removal(input oid_view_t view, input leg_rpt_rsp_t record,
                                               input oid_report_res_t res);
    stp_amt_t removal;
    oid_entry_t entry;
    oid_entry_t after;
    oid_stp_count_t held_before;
    oid_stp_count_t held_after;
    logic leg_before;
    logic leg_after;

    removal = '0;
    if (oid_is_group(view.order)) begin
      // Leg j holds its reference in bank j until it is done or the group closes
      for (int leg = 0; leg < LegMax; leg++) begin
        leg_before = (32'(leg) < 32'(record.order.count)) && record.order.stp[leg].held &&
            !record.fills[leg].done;
        leg_after = leg_before && !res.wr.report.closed && !res.leg_wr.report.legs[leg].done;
        removal.banks[leg].valid = leg_before && !leg_after;
        removal.banks[leg].instrument = record.order.stp[leg].instrument;
        removal.banks[leg].amount[record.order.stp[leg].slot] = StpRemoveWidth'(1);
      end
    end else begin
      // Both terms of a single order lie in the row of its instrument
      entry = oid_entry(view.order, view.request, view.report);
      after = oid_entry(view.order, view.request, res.wr.report);
      held_before = oid_stp_count(oid_live_stp(view.order, view.report), 1'b1,
                                  view.request.pend_stp, entry.replace_pending);
      held_after = oid_stp_count(
          res.wr.report.live_stp,
          !res.wr.report.closed,
          view.request.pend_stp,
          !res.wr.report.closed && after.replace_pending
      );
      for (int bank = 0; bank < StpBanks; bank++) begin
        for (int slot = 0; slot < StpBankSlots; slot++) begin
          removal.banks[bank].amount[slot] = held_before[bank][slot] - held_after[bank][slot];
        end
        removal.banks[bank].valid = removal.banks[bank].amount != '0;
        removal.banks[bank].instrument = view.order.instrument;
      end
    end

    // Keep only the banks that lose a reference, and none for a dropped report
    for (int bank = 0; bank < StpBanks; bank++) begin
      if (!res.wr.valid || !removal.banks[bank].valid) removal.banks[bank] = '0;
    end
    return removal;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

endpackage
