// Open-order table reference model

package tb_mrg_oid_ref_pkg;
  import mrg_pkg::*;

  localparam int Banks = 4;
  localparam int Ways = 4;
  localparam longint Never = -1000;

  // One open order or group. A group keeps its leg record as the leg table writes it.
  typedef struct {
    bit                     group;
    bit                     sell;
    logic [AcctWidth-1:0]   account;
    logic [InstrWidth-1:0]  instrument;
    logic [SecWidth-1:0]    security;
    logic [TickWidth-1:0]   tick;
    bit                     live;
    bit                     cancel_pending;
    bit                     replace_pending;
    logic [QtyWidth-1:0]    ql;
    logic [UnitWidth-1:0]   ul;
    logic [QtyWidth-1:0]    qp;
    logic [UnitWidth-1:0]   up;
    stp_ref_t               live_ref;
    stp_ref_t               pend_ref;
    leg_order_t             record;
    int                     record_index;
    leg_fill_t [LegMax-1:0] fills;
    int                     bank;
    int                     set;
    int                     way;
    longint                 last_applied;
  } entry_t;

  // Lookup as seen by the exposure unit
  typedef struct {
    bit                   hit;
    bit                   group;
    logic [QtyWidth-1:0]  live_qty;
    logic [UnitWidth-1:0] live_unit;
  } look_t;

  class oid_ref;
    int set_bits;
    int sets;
    entry_t open[logic [IdWidth-1:0]];
    logic [IdWidth-1:0] occupant[int];

    // Side results of the last report: the group part, the references it removes and the
    // leg record that its close frees
    bit last_group;
    grp_rpt_res_t last_grp;
    stp_amt_t last_removal;
    int last_freed;
    int last_count;

    // References per slot of the row, those before a report less those after it
    int held[StpSlots];

    function new(int set_bits);
      this.set_bits = set_bits;
      this.sets = 1 << set_bits;
    endfunction

    function void clear();
      open.delete();
      occupant.delete();
    endfunction

    // Set of an ID in one bank, from the appendix masks
    function int set_of(int bank, logic [IdWidth-1:0] id);
      int set = 0;
      for (int j = 0; j < set_bits; j++) begin
        logic [IdWidth-1:0] masked;
        masked = id & OidHashMask[bank][j];
        set |= int'(^masked) << j;
      end
      return set;
    endfunction

    function int slot_key(int bank, int set, int way);
      return (bank * sets + set) * Ways + way;
    endfunction

    function int free_ways(int bank, int set);
      int count = 0;
      for (int way = 0; way < Ways; way++) begin
        if (!occupant.exists(slot_key(bank, set, way))) count++;
      end
      return count;
    endfunction

    function int open_count();
      return open.num();
    endfunction

    function look_t look(logic [IdWidth-1:0] id);
      look_t result;
      result.hit = open.exists(id);
      result.group = result.hit && open[id].group;
      result.live_qty = result.hit ? open[id].ql : '0;
      result.live_unit = result.hit ? open[id].ul : '0;
      return result;
    endfunction

    // Lowest failing reason of the table checks
    function int check(ord_kind_e kind, logic [IdWidth-1:0] id, bit sell,
                       logic [AcctWidth-1:0] account, logic [InstrWidth-1:0] instrument,
                       logic [SecWidth-1:0] security, longint commit);
      bit full = 1;
      case (kind)
        KIND_NEW: begin
          if (open.exists(id)) return RSN_DUPLICATE;
          for (int bank = 0; bank < Banks; bank++) begin
            if (free_ways(bank, set_of(bank, id)) != 0) full = 0;
          end
          if (full) return RSN_TABLE_FULL;
          return RSN_NONE;
        end
        KIND_CANCEL: begin
          if (!open.exists(id)) return RSN_UNKNOWN_ORDER;
          if (open[id].cancel_pending) return RSN_PENDING;
          return RSN_NONE;
        end
        KIND_REPLACE: begin
          if (!open.exists(id)) return RSN_UNKNOWN_ORDER;
          if (open[id].group) return RSN_GROUP_REPLACE;
          if (open[id].sell != sell || open[id].account != account ||
              open[id].instrument != instrument || open[id].security != security) begin
            return RSN_MISMATCH;
          end
          if (open[id].cancel_pending || open[id].replace_pending) return RSN_PENDING;
          if (open[id].last_applied >= commit - longint'(BusyWindow)) return RSN_BUSY;
          return RSN_NONE;
        end
        default: return RSN_NONE;
      endcase
    endfunction

    // Apply an accepted order. A new order makes its live reference and a replace its pending
    // one, and a group keeps the references of its legs in its record.
    function void commit(
        ord_kind_e kind, logic [IdWidth-1:0] id, bit sell, logic [AcctWidth-1:0] account,
        logic [InstrWidth-1:0] instrument, logic [SecWidth-1:0] security, logic [QtyWidth-1:0] qty,
        logic [UnitWidth-1:0] unit, logic [TickWidth-1:0] tick, longint cycle,
        stp_ref_t reference = '0, bit group = 0, leg_order_t record = '0, int record_index = 0);
      case (kind)
        KIND_NEW: begin
          entry_t e;
          int best_bank = -1;
          int best_free = 0;
          for (int bank = 0; bank < Banks; bank++) begin
            int count = free_ways(bank, set_of(bank, id));
            if (count > best_free) begin
              best_free = count;
              best_bank = bank;
            end
          end
          e.bank = best_bank;
          e.set  = set_of(best_bank, id);
          e.way  = -1;
          for (int way = Ways - 1; way >= 0; way--) begin
            if (!occupant.exists(slot_key(e.bank, e.set, way))) e.way = way;
          end
          e.group = group;
          e.sell = group ? 1'b0 : sell;
          e.account = account;
          e.instrument = group ? '0 : instrument;
          e.security = group ? '0 : security;
          e.tick = group ? '0 : tick;
          e.live_ref = group ? '0 : reference;
          e.pend_ref = '0;
          e.record = group ? record : '0;
          e.record_index = record_index;
          for (int leg = 0; leg < LegMax; leg++) begin
            e.fills[leg].done = 1'b0;
            e.fills[leg].remaining = record.legs[leg].qty;
          end
          e.live = 0;
          e.cancel_pending = 0;
          e.replace_pending = 0;
          e.ql = qty;
          e.ul = unit;
          e.qp = '0;
          e.up = '0;
          e.last_applied = cycle;
          open[id] = e;
          occupant[slot_key(e.bank, e.set, e.way)] = id;
        end
        KIND_CANCEL: open[id].cancel_pending = 1;
        KIND_REPLACE: begin
          open[id].replace_pending = 1;
          open[id].qp = qty;
          open[id].up = unit;
          open[id].pend_ref = reference;
        end
        default: ;
      endcase
    endfunction

    // Terms fields of a report result
    function void terms(entry_t e, output terms_t live, output terms_t pend, output logic pending);
      live.qty = e.ql;
      live.unit_notional = e.ul;
      pending = e.replace_pending;
      pend.qty = e.replace_pending ? e.qp : '0;
      pend.unit_notional = e.replace_pending ? e.up : '0;
    endfunction

    // Apply a report in its commit cycle
    function oid_rpt_res_t report(rpt_iss_t rpt, longint commit, logic [RptLegWidth-1:0] leg = '0);
      oid_rpt_res_t res;
      entry_t e;
      bit expected;
      bit closes;
      bit fill;

      res = '0;
      res.fill_price = rpt.price;
      res.fill_qty = rpt.qty;
      last_group = 0;
      last_grp = '0;
      last_removal = '0;
      last_freed = -1;
      last_count = 0;
      if (!open.exists(rpt.id)) begin
        res.outcome = RPT_OUT_UNKNOWN;
        return res;
      end
      if (open[rpt.id].group) return report_group(rpt, commit, leg);

      e = open[rpt.id];
      held = '{default: 0};
      count_refs(e, 1);
      res.account = e.account;
      res.sell = e.sell;
      res.tick = e.tick;
      res.security = e.security;
      terms(e, res.live_before, res.pend_before, res.pending_before);

      expected = 0;
      closes = 0;
      fill = 0;
      case (rpt.rtype)
        RPT_ACK: begin
          expected = !e.live;
          e.live   = 1;
        end
        RPT_PARTIAL: begin
          expected = 1;
          fill = 1;
          e.ql = (e.ql > rpt.qty) ? e.ql - rpt.qty : 0;
          if (e.replace_pending) e.qp = (e.qp > rpt.qty) ? e.qp - rpt.qty : 0;
          e.live = 1;
        end
        RPT_FILL: begin
          expected = 1;
          fill = 1;
          closes = 1;
        end
        RPT_CANCELLED: begin
          expected = 1;
          closes   = 1;
        end
        RPT_REPLACED: begin
          expected = e.replace_pending;
          e.ql = e.qp;
          e.ul = e.up;
          e.live_ref = e.pend_ref;
          e.replace_pending = 0;
          e.live = 1;
        end
        RPT_REJECTED: begin
          case (rpt.rej_kind)
            KIND_NEW: begin
              expected = !e.live;
              closes   = 1;
            end
            KIND_CANCEL: begin
              expected = e.cancel_pending;
              e.cancel_pending = 0;
            end
            KIND_REPLACE: begin
              expected = e.replace_pending;
              e.replace_pending = 0;
            end
            default: expected = 0;
          endcase
        end
        default: expected = 0;
      endcase

      if (!expected) begin
        res.outcome = RPT_OUT_UNEXPECTED;
        res.live_after = res.live_before;
        res.pend_after = res.pend_before;
        res.pending_after = res.pending_before;
        return res;
      end

      res.outcome = RPT_OUT_APPLIED;
      res.is_fill = fill;
      e.last_applied = commit;
      if (closes) begin
        occupant.delete(slot_key(e.bank, e.set, e.way));
        open.delete(rpt.id);
      end else begin
        terms(e, res.live_after, res.pend_after, res.pending_after);
        count_refs(e, -1);
        open[rpt.id] = e;
      end
      last_removal = removal_of(e.instrument);
      return res;
    endfunction

    // Slot number k = 2 * bank + slot of a reference
    function int slot_of(stp_ref_t reference);
      return int'(reference.bank) * StpBankSlots + int'(reference.slot);
    endfunction

    // Add the references held by the terms of a single order, the pending one only while its
    // replace is pending
    function void count_refs(entry_t e, int weight);
      if (e.live_ref.held) held[slot_of(e.live_ref)] += weight;
      if (e.replace_pending && e.pend_ref.held) held[slot_of(e.pend_ref)] += weight;
    endfunction

    // Per-bank removal of a single order's row, valid where an amount is nonzero
    function stp_amt_t removal_of(logic [InstrWidth-1:0] instrument);
      stp_amt_t removal = '0;
      for (int k = 0; k < StpSlots; k++) begin
        int bank = k / StpBankSlots;
        if (held[k] < 0 || held[k] > 2) $fatal(1, "model: slot %0d removes %0d", k, held[k]);
        if (held[k] != 0) begin
          removal.banks[bank].valid = 1'b1;
          removal.banks[bank].instrument = instrument;
          removal.banks[bank].amount[k%StpBankSlots] = StpRemoveWidth'(held[k]);
        end
      end
      return removal;
    endfunction

    // Leg record as the report pipeline reads it
    function leg_rpt_rsp_t record_of(logic [IdWidth-1:0] id, logic [RptLegWidth-1:0] leg);
      leg_rpt_rsp_t record;
      record.order = open[id].record;
      record.fills = open[id].fills;
      record.leg_in_range = int'(leg) < int'(open[id].record.count);
      return record;
    endfunction

    // Apply a report to a group, by the group rules of the report table
    function oid_rpt_res_t report_group(rpt_iss_t rpt, longint commit, logic [RptLegWidth-1:0] leg);
      oid_rpt_res_t res;
      entry_t e = open[rpt.id];
      leg_fill_t [LegMax-1:0] fills_before = e.fills;
      int count = int'(e.record.count);
      int filled = int'(leg);
      bit leg_open = filled < count && !e.fills[filled%LegMax].done;
      bit expected = 0;
      bit closes = 0;
      bit fill = 0;

      res = '0;
      res.fill_price = rpt.price;
      res.fill_qty = rpt.qty;
      res.account = e.account;
      case (rpt.rtype)
        RPT_ACK: begin
          expected = !e.live;
          e.live   = 1;
        end
        RPT_PARTIAL: begin
          expected = leg_open;
          fill = 1;
          if (expected) begin
            e.fills[filled].remaining = (e.fills[filled].remaining > rpt.qty) ?
                e.fills[filled].remaining - rpt.qty : 0;
            e.live = 1;
          end
        end
        RPT_FILL: begin
          expected = leg_open;
          fill = 1;
          if (expected) begin
            e.fills[filled].done = 1;
            e.fills[filled].remaining = 0;
            e.live = 1;
            closes = 1;
            for (int other = 0; other < count; other++) closes &= e.fills[other].done;
          end
        end
        RPT_CANCELLED: begin
          expected = 1;
          closes   = 1;
        end
        RPT_REJECTED: begin
          if (rpt.rej_kind == KIND_NEW) begin
            expected = !e.live;
            closes   = 1;
          end else if (rpt.rej_kind == KIND_CANCEL) begin
            expected = e.cancel_pending;
            e.cancel_pending = 0;
          end
        end
        default: expected = 0;
      endcase

      // Releases of every leg, and the leg that the fill names
      last_group = 1;
      last_count = count;
      last_grp.group = 1;
      for (int other = 0; other < count; other++) begin
        last_grp.legs[other].sell = e.record.legs[other].sell;
        last_grp.legs[other].unit_notional = e.record.legs[other].unit_notional;
        last_grp.legs[other].security = e.record.securities[other];
        if (expected) begin
          last_grp.legs[other].released_qty =
              fills_before[other].remaining - (closes ? 0 : e.fills[other].remaining);
        end
      end
      res.outcome = expected ? RPT_OUT_APPLIED : RPT_OUT_UNEXPECTED;
      res.is_fill = expected && fill;
      if (res.is_fill) begin
        res.sell = e.record.legs[filled].sell;
        res.tick = e.record.legs[filled].tick;
        res.security = e.record.securities[filled];
      end
      if (!expected) return res;

      // Leg j holds a reference in bank j while it is not done and the group is open
      for (int other = 0; other < count; other++) begin
        bit held_before = e.record.stp[other].held && !fills_before[other].done;
        bit held_after = !closes && e.record.stp[other].held && !e.fills[other].done;
        if (held_before && !held_after) begin
          last_removal.banks[other].valid = 1'b1;
          last_removal.banks[other].instrument = e.record.stp[other].instrument;
          last_removal.banks[other].amount[e.record.stp[other].slot] = StpRemoveWidth'(1);
        end
      end

      e.last_applied = commit;
      if (closes) begin
        occupant.delete(slot_key(e.bank, e.set, e.way));
        open.delete(rpt.id);
        last_freed = e.record_index;
      end else begin
        open[rpt.id] = e;
      end
      return res;
    endfunction
  endclass

  // IDs that share their set in every bank: a base ID plus kernel vectors of the hash
  function automatic void colliding_ids(int set_bits, logic [IdWidth-1:0] base, int count,
                                        ref logic [IdWidth-1:0] ids[$]);
    logic [IdWidth-1:0] rows[$];
    logic [IdWidth-1:0] kernel[$];
    int pivot_col[$];
    bit is_pivot[IdWidth];
    int rank;

    for (int bank = 0; bank < Banks; bank++) begin
      for (int j = 0; j < set_bits; j++) rows.push_back(OidHashMask[bank][j]);
    end

    // Reduce the rows to echelon form over GF(2)
    rank = 0;
    for (int col = 0; col < IdWidth; col++) begin
      int found = -1;
      is_pivot[col] = 0;
      for (int r = rank; r < rows.size(); r++) begin
        if (rows[r][col] && found < 0) found = r;
      end
      if (found < 0) continue;
      begin
        logic [IdWidth-1:0] swap = rows[rank];
        rows[rank]  = rows[found];
        rows[found] = swap;
      end
      for (int r = 0; r < rows.size(); r++) begin
        if (r != rank && rows[r][col]) rows[r] ^= rows[rank];
      end
      pivot_col.push_back(col);
      is_pivot[col] = 1;
      rank++;
    end

    // One kernel vector per free column
    for (int col = 0; col < IdWidth; col++) begin
      logic [IdWidth-1:0] vector;
      if (is_pivot[col]) continue;
      vector = '0;
      vector[col] = 1'b1;
      for (int r = 0; r < rank; r++) begin
        if (rows[r][col]) vector[pivot_col[r]] = 1'b1;
      end
      kernel.push_back(vector);
    end

    // Walk distinct combinations of the kernel vectors
    ids.delete();
    ids.push_back(base);
    for (int n = 1; ids.size() < count; n++) begin
      logic [IdWidth-1:0] id = base;
      for (int k = 0; k < kernel.size() && k < 31; k++) begin
        if (n & (1 << k)) id ^= kernel[k];
      end
      ids.push_back(id);
    end
  endfunction

endpackage
