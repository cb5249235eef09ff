// Exposure invariant checker

module mrg_sva_expo
  import mrg_pkg::*;
  import mrg_oid_pkg::*;
#(
    parameter mrg_cfg_t CFG = CFG_SMALL,
    localparam int unsigned Accounts = CFG.accounts,
    localparam int unsigned Sets = CFG.oid_sets,
    localparam int unsigned AccountAddrWidth = (Accounts > 1) ? $clog2(Accounts) : 1,
    localparam int unsigned SetWidth = $clog2(Sets),
    localparam int unsigned Records = CFG.leg_records,
    localparam int unsigned RecordWidth = $clog2(Records),
    localparam int unsigned Securities = CFG.securities,
    localparam int unsigned SecurityWidth = (Securities > 1) ? $clog2(Securities) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // Streams, for quiescence
    input logic iss_valid,
    input logic rpt_valid,

    // Open-order table writes and the reads of both streams
    input logic                          table_init_done,
    input oid_order_wr_t                 order_wr,
    input oid_report_wr_t                report_wr,
    input logic                          ord_rd_en,
    input oid_sets_t                     ord_rd_sets,
    input oid_order_t   [OidSlots-1:0]   ord_rd_order,
    input oid_request_t [OidSlots-1:0]   ord_rd_request,
    input oid_report_t  [OidSlots-1:0]   ord_rd_report,
    input logic                          rpt_rd_en,
    input oid_sets_t                     rpt_rd_sets,
    input oid_order_t   [OidSlots-1:0]   rpt_rd_order,
    input oid_request_t [OidSlots-1:0]   rpt_rd_request,
    input oid_report_t  [OidSlots-1:0]   rpt_rd_report,

    // Exposure total writes: reserved buy and sell, and the report row
    input logic                        reserved_buy_wr_en,
    input logic [AccountAddrWidth-1:0] reserved_buy_wr_addr,
    input logic [      TotalWidth-1:0] reserved_buy_wr_data,
    input logic                        reserved_sell_wr_en,
    input logic [AccountAddrWidth-1:0] reserved_sell_wr_addr,
    input logic [      TotalWidth-1:0] reserved_sell_wr_data,
    input logic                        released_wr_en,
    input logic [AccountAddrWidth-1:0] released_wr_addr,
    input logic [    3*TotalWidth-1:0] released_wr_data,

    // Leg record writes: order half at a group commit, report half at a report commit
    input logic                   leg_order_wr_en,
    input logic [RecordWidth-1:0] leg_order_wr_addr,
    input leg_order_t             leg_order_wr_data,
    input logic                   leg_report_wr_en,
    input logic [RecordWidth-1:0] leg_report_wr_addr,
    input leg_report_t            leg_report_wr_data,

    // Share table writes: reserved per leg table and side, released rows per leg table
    input logic [LegMax-1:0][          1:0]                 share_res_wr_en,
    input logic [LegMax-1:0][SecurityWidth-1:0]             share_res_wr_addr,
    input logic [LegMax-1:0][   ShareWidth-1:0]             share_res_wr_data,
    input logic [LegMax-1:0]                                share_rel_wr_en,
    input logic [LegMax-1:0][SecurityWidth-1:0]             share_rel_wr_addr,
    input logic [LegMax-1:0][          1:0][ShareWidth-1:0] share_rel_wr_data
);

  // Cycles from issue to the commit write, and from merge to the released total write
  localparam int unsigned OrderSettle = CommitOffset + 1;
  localparam int unsigned ReportSettle = RptVisible + 1;
  localparam int unsigned ReleaseStages = RptVisible - RptCommitOffset;
  localparam logic [SetWidth-1:0] SetMask = '1;
  localparam logic [AmountWidth-1:0] AmountMax = '1;

  // Cycles from a report's table write to its released share write, and from merge to the
  // cycle after that write. The share amounts come in R + 14, and the report copy is read,
  // added to and written in the three cycles after.
  localparam int unsigned ShareStages = PosAmountOffset + 3 - RptCommitOffset;
  localparam int unsigned ShareSettle = PosAmountOffset + 4;
  localparam int unsigned TouchMax = 64;

  typedef logic [TotalWidth-1:0] total_t;

  // Amounts of both sides, buy at index 0 and sell at index 1
  typedef total_t [1:0] pair_t;

  // R of an open entry as the specification defines it, saturated
  function automatic total_t reserve_of(input oid_entry_t entry);
    logic [QtyWidth-1:0] qty;
    logic [UnitWidth-1:0] unit;
    logic [QtyWidth+UnitWidth-1:0] product;
    qty  = entry.live.qty;
    unit = entry.live.unit_notional;
    if (entry.replace_pending) begin
      if (entry.pend.qty > qty) qty = entry.pend.qty;
      if (entry.pend.unit_notional > unit) unit = entry.pend.unit_notional;
    end
    product = (QtyWidth + UnitWidth)'(qty) * (QtyWidth + UnitWidth)'(unit);
    if (product > (QtyWidth + UnitWidth)'(AmountMax)) return total_t'(AmountMax);
    return total_t'(product);
  endfunction

  // Rb and Rs of a group from its leg record, each saturated
  function automatic pair_t group_reserve(input leg_order_t order, input leg_report_t report);
    logic claimed;
    logic [QtyWidth-1:0] qty;
    logic [TotalWidth+1:0] sum[2];
    pair_t reserve;
    claimed = report.generation == order.generation;
    sum[0] = '0;
    sum[1] = '0;
    for (int leg = 0; leg < LegMax; leg++) begin
      if (leg < int'(order.count) && !(claimed && report.legs[leg].done)) begin
        qty = claimed ? report.legs[leg].remaining : order.legs[leg].qty;
        sum[order.legs[leg].sell] += (TotalWidth + 2)'(qty) *
            (TotalWidth + 2)'(order.legs[leg].unit_notional);
      end
    end
    for (int side = 0; side < 2; side++) begin
      reserve[side] = (sum[side] > (TotalWidth + 2)'(AmountMax)) ? total_t'(AmountMax) :
          total_t'(sum[side]);
    end
    return reserve;
  endfunction

  // Release of a report write in flight, from the table write to the released total write
  typedef struct packed {
    logic  valid;
    pair_t amount;
  } release_t;

  // Shadow of the leg records
  leg_order_t leg_order_q[Records];
  leg_report_t leg_report_q[Records];

  // R of a slot on each side, zero when the slot is free
  function automatic pair_t slot_reserve(input oid_order_t order, input oid_request_t request,
                                         input oid_report_t report);
    pair_t reserve;
    leg_ref_t record;
    reserve = '0;
    if (report.generation == order.generation && report.closed) return reserve;
    if (oid_is_group(order)) begin
      record = oid_group_ref(order);
      if (int'(record.index) >= Records) return reserve;
      return group_reserve(leg_order_q[record.index], leg_report_q[record.index]);
    end
    reserve[order.sell] = reserve_of(oid_entry(order, request, report));
    return reserve;
  endfunction

  // Share reservation of one leg: security, side and quantity
  typedef struct packed {
    logic                     valid;
    logic [SecurityWidth-1:0] security;
    logic                     sell;
    logic [QtyWidth-1:0]      qty;
  } share_leg_t;

  typedef share_leg_t [LegMax-1:0] share_t;

  // Share reservation of a slot as the specification defines it, none when the slot is free
  function automatic share_t slot_shares(input oid_order_t order, input oid_request_t request,
                                         input oid_report_t report);
    share_t share;
    leg_ref_t record;
    leg_order_t legs;
    leg_report_t fills;
    logic claimed;
    oid_entry_t entry;
    share = '0;
    if (report.generation == order.generation && report.closed) return share;
    if (oid_is_group(order)) begin
      record = oid_group_ref(order);
      if (int'(record.index) >= Records) return share;
      legs = leg_order_q[record.index];
      fills = leg_report_q[record.index];
      claimed = fills.generation == legs.generation;
      for (int leg = 0; leg < LegMax; leg++) begin
        if (leg < int'(legs.count) && !(claimed && fills.legs[leg].done)) begin
          share[leg].valid = 1'b1;
          share[leg].security = legs.securities[leg][SecurityWidth-1:0];
          share[leg].sell = legs.legs[leg].sell;
          share[leg].qty = claimed ? fills.legs[leg].remaining : legs.legs[leg].qty;
        end
      end
      return share;
    end
    entry = oid_entry(order, request, report);
    share[0].valid = 1'b1;
    share[0].security = request.security[SecurityWidth-1:0];
    share[0].sell = order.sell;
    share[0].qty = entry.live.qty;
    if (entry.replace_pending && entry.pend.qty > entry.live.qty) share[0].qty = entry.pend.qty;
    return share;
  endfunction

  // Shadow of the share tables, and per security and side the tables' reserved less
  // released, the sum of the open reservations and the releases in flight
  total_t share_res_q[LegMax][2][Securities];
  total_t share_rel_q[LegMax][2][Securities];
  total_t share_table_q[Securities][2];
  total_t share_open_q[Securities][2];
  total_t share_flight_q[Securities][2];
  logic share_release_q[ShareStages];
  share_t share_prior_q[ShareStages];
  share_t share_later_q[ShareStages];
  logic [ShareSettle-1:0] share_rpt_hist_q;
  logic share_dirty_q;

  // Security and side pairs changed in the cycle, all of them once the list is full
  int unsigned touch_q[TouchMax];
  int unsigned touch_count;
  logic touch_all;

  task automatic share_touch(input int unsigned security, input logic sell);
    if (touch_count < TouchMax) begin
      touch_q[touch_count] = 2 * security + int'(sell);
      touch_count++;
    end else begin
      touch_all = 1'b1;
    end
  endtask

  // Add or remove a set of reservations from the open sums or from the releases in flight
  task automatic share_move(input share_t share, input logic add, input logic flight);
    for (int leg = 0; leg < LegMax; leg++) begin
      if (share[leg].valid && int'(share[leg].security) < Securities) begin
        if (flight && add) begin
          share_flight_q[share[leg].security][share[leg].sell] += total_t'(share[leg].qty);
        end else if (flight) begin
          share_flight_q[share[leg].security][share[leg].sell] -= total_t'(share[leg].qty);
        end else if (add) begin
          share_open_q[share[leg].security][share[leg].sell] += total_t'(share[leg].qty);
        end else begin
          share_open_q[share[leg].security][share[leg].sell] -= total_t'(share[leg].qty);
        end
        share_touch(share[leg].security, share[leg].sell);
      end
    end
  endtask

  // Shadow of the table, the totals and the sum of R per account and side
  oid_order_t order_q[Sets][OidSlots];
  oid_request_t request_q[Sets][OidSlots];
  oid_report_t report_q[Sets][OidSlots];
  total_t reserved_q[Accounts][2];
  total_t released_q[Accounts][2];
  total_t open_q[Accounts][2];
  logic [OrderSettle-1:0] iss_hist_q;
  logic [ReportSettle-1:0] rpt_hist_q;

  release_t release_q[ReleaseStages];
  int unsigned release_account_q[ReleaseStages];

  // Expected values for the cycle in progress
  logic quiet;
  logic totals_ok;
  logic flight_ok;
  logic placed_ok;
  logic unique_ok;
  logic release_ok;
  logic reserve_ok;
  logic share_quiet;
  logic share_total_ok;
  logic share_flight_ok;
  logic share_write_ok;
  int unsigned bad_account;
  int unsigned bad_security;
  int unsigned bad_side;
  int unsigned checked;
  int unsigned checked_flight;
  int unsigned checked_share;
  int unsigned checked_share_flight;

  // Table words as read by each stream, expected from the shadow at the read
  logic ord_read_q;
  logic rpt_read_q;
  oid_order_t [OidSlots-1:0] ord_expected_order_q;
  oid_request_t [OidSlots-1:0] ord_expected_request_q;
  oid_report_t [OidSlots-1:0] ord_expected_report_q;
  oid_order_t [OidSlots-1:0] rpt_expected_order_q;
  oid_request_t [OidSlots-1:0] rpt_expected_request_q;
  oid_report_t [OidSlots-1:0] rpt_expected_report_q;

  // Add or remove a slot's R from its account and its shares from their securities
  task automatic account_slot(input int unsigned set, input int unsigned slot, input bit add);
    pair_t reserve;
    int unsigned account;
    share_move(slot_shares(order_q[set][slot], request_q[set][slot], report_q[set][slot]), add,
               1'b0);
    reserve = slot_reserve(order_q[set][slot], request_q[set][slot], report_q[set][slot]);
    account = order_q[set][slot].account;
    if (account >= Accounts) return;
    for (int side = 0; side < 2; side++) begin
      if (add) open_q[account][side] += reserve[side];
      else open_q[account][side] -= reserve[side];
    end
  endtask

  // Open group entry of each leg record, so that a leg write moves its group's R
  logic record_slot_valid_q[Records];
  int unsigned record_set_q[Records];
  int unsigned record_slot_q[Records];

  function automatic bit record_owner(input int unsigned record, output int unsigned set,
                                      output int unsigned slot);
    leg_ref_t ref_now;
    set  = record_set_q[record];
    slot = record_slot_q[record];
    if (!record_slot_valid_q[record]) return 1'b0;
    if (!oid_is_group(order_q[set][slot])) return 1'b0;
    ref_now = oid_group_ref(order_q[set][slot]);
    return int'(ref_now.index) == int'(record);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    touch_count = 0;
    touch_all = 1'b0;
    if (!rst_n) begin
      for (int set = 0; set < Sets; set++) begin
        for (int slot = 0; slot < OidSlots; slot++) begin
          order_q[set][slot]   = '0;
          request_q[set][slot] = '0;
          report_q[set][slot]  = OidReportCleared;
        end
      end
      for (int record = 0; record < Records; record++) begin
        leg_order_q[record] = '0;
        leg_report_q[record] = '0;
        record_slot_valid_q[record] = 1'b0;
        record_set_q[record] = 0;
        record_slot_q[record] = 0;
      end
      for (int account = 0; account < Accounts; account++) begin
        for (int side = 0; side < 2; side++) begin
          reserved_q[account][side] = '0;
          released_q[account][side] = '0;
          open_q[account][side] = '0;
        end
      end
      iss_hist_q = '0;
      rpt_hist_q = '0;
      checked = 0;
      checked_flight = 0;
      for (int stage = 0; stage < ReleaseStages; stage++) begin
        release_q[stage] = '0;
        release_account_q[stage] = 0;
      end
      ord_read_q = 1'b0;
      rpt_read_q = 1'b0;
      placed_ok = 1'b1;
      unique_ok = 1'b1;
      release_ok = 1'b1;
      reserve_ok = 1'b1;
      for (int security = 0; security < Securities; security++) begin
        for (int side = 0; side < 2; side++) begin
          for (int table_j = 0; table_j < LegMax; table_j++) begin
            share_res_q[table_j][side][security] = '0;
            share_rel_q[table_j][side][security] = '0;
          end
          share_table_q[security][side] = '0;
          share_open_q[security][side] = '0;
          share_flight_q[security][side] = '0;
        end
      end
      for (int stage = 0; stage < ShareStages; stage++) begin
        share_release_q[stage] = 1'b0;
        share_prior_q[stage] = '0;
        share_later_q[stage] = '0;
      end
      share_rpt_hist_q = '0;
      share_dirty_q = 1'b0;
      share_write_ok = 1'b1;
      checked_share = 0;
      checked_share_flight = 0;
    end else begin
      int unsigned order_set;
      int unsigned report_set;
      bit order_touch;
      bit report_touch;
      release_t release_now;
      int unsigned release_account;
      pair_t released_before;
      pair_t reserve_change;
      int unsigned reserve_account;
      bit reserve_sell;
      bit reserve_group;
      bit leg_touch;
      int unsigned leg_set;
      int unsigned leg_slot;
      logic share_release;
      share_t share_prior;
      share_t share_later;

      // Note the words each stream reads in this cycle, before this cycle's writes
      ord_read_q = ord_rd_en;
      rpt_read_q = rpt_rd_en;
      for (int slot = 0; slot < OidSlots; slot++) begin
        int unsigned bank;
        int unsigned set;
        bank = slot / OidWays;
        set = int'(ord_rd_sets[bank][SetWidth-1:0]);
        ord_expected_order_q[slot] = order_q[set][slot];
        ord_expected_request_q[slot] = request_q[set][slot];
        ord_expected_report_q[slot] = report_q[set][slot];
        set = int'(rpt_rd_sets[bank][SetWidth-1:0]);
        rpt_expected_order_q[slot] = order_q[set][slot];
        rpt_expected_request_q[slot] = request_q[set][slot];
        rpt_expected_report_q[slot] = report_q[set][slot];
      end

      // Apply this cycle's table writes, moving each touched slot's R
      order_set = int'(order_wr.set[SetWidth-1:0]);
      report_set = int'(report_wr.set[SetWidth-1:0]);
      order_touch = table_init_done && order_wr.valid;
      report_touch = table_init_done && report_wr.valid &&
          !(order_touch && order_set == report_set && order_wr.slot == report_wr.slot);
      // A report write releases R before less R after, the order write of the same cycle
      // coming after it
      // A leg report write also moves the R of its group's entry, when no table write
      // touches that entry in this cycle
      leg_touch = 1'b0;
      leg_set = 0;
      leg_slot = 0;
      if (leg_report_wr_en && record_owner(leg_report_wr_addr, leg_set, leg_slot)) begin
        leg_touch = !(order_touch && order_set == leg_set && order_wr.slot == leg_slot) &&
            !(report_touch && report_set == leg_set && report_wr.slot == leg_slot);
      end
      if (order_touch) account_slot(order_set, order_wr.slot, 1'b0);
      if (report_touch) account_slot(report_set, report_wr.slot, 1'b0);
      if (leg_touch) account_slot(leg_set, leg_slot, 1'b0);

      release_now = '0;
      release_account = 0;
      share_release = 1'b0;
      share_prior = '0;
      share_later = '0;
      if (table_init_done && report_wr.valid) begin
        pair_t prior;
        pair_t later;
        release_now.valid = 1'b1;
        release_account = order_q[report_set][report_wr.slot].account;
        prior = slot_reserve(order_q[report_set][report_wr.slot],
                              request_q[report_set][report_wr.slot],
                              report_q[report_set][report_wr.slot]);
        share_release = 1'b1;
        share_prior = slot_shares(order_q[report_set][report_wr.slot],
                                  request_q[report_set][report_wr.slot],
                                  report_q[report_set][report_wr.slot]);
        if (leg_report_wr_en) leg_report_q[leg_report_wr_addr] = leg_report_wr_data;
        later = slot_reserve(order_q[report_set][report_wr.slot],
                             request_q[report_set][report_wr.slot], report_wr.report);
        share_later = slot_shares(order_q[report_set][report_wr.slot],
                                  request_q[report_set][report_wr.slot], report_wr.report);
        for (int side = 0; side < 2; side++) begin
          release_now.amount[side] = prior[side] - later[side];
        end
      end else if (leg_report_wr_en) begin
        leg_report_q[leg_report_wr_addr] = leg_report_wr_data;
      end

      // An insert goes to a candidate set of its ID, which has no other open entry with it
      if (table_init_done && order_wr.valid && order_wr.insert) begin
        placed_ok = order_set ==
            int'(oid_hash(int'(oid_bank(order_wr.slot)), order_wr.order.id) & SetMask);
        unique_ok = 1'b1;
        for (int slot = 0; slot < OidSlots; slot++) begin
          int unsigned set;
          set = int'(oid_hash(slot / OidWays, order_wr.order.id) & SetMask);
          if (slot != int'(order_wr.slot) && order_q[set][slot].id == order_wr.order.id &&
              !(report_q[set][slot].generation == order_q[set][slot].generation &&
              report_q[set][slot].closed)) begin
            // A report that closes that entry in this cycle frees it first
            if (!(report_touch && report_set == set && int'(report_wr.slot) == slot &&
                report_wr.report.closed)) begin
              unique_ok = 1'b0;
            end
          end
        end
      end else begin
        placed_ok = 1'b1;
        unique_ok = 1'b1;
      end

      // An order write changes R by what the order reserves, after the report write of
      // the same cycle
      reserve_change = '0;
      reserve_account = 0;
      reserve_sell = 1'b0;
      reserve_group = 1'b0;
      if (order_touch) begin
        oid_order_t order_before;
        oid_order_t order_after;
        oid_report_t report_before;
        pair_t prior;
        pair_t later;
        order_before = order_q[order_set][order_wr.slot];
        order_after = order_wr.insert ? order_wr.order : order_before;
        report_before = report_q[order_set][order_wr.slot];
        if (table_init_done && report_wr.valid && report_set == order_set &&
            report_wr.slot == order_wr.slot) begin
          report_before = report_wr.report;
        end
        prior = slot_reserve(order_before, request_q[order_set][order_wr.slot], report_before);
        if (leg_order_wr_en) leg_order_q[leg_order_wr_addr] = leg_order_wr_data;
        later = slot_reserve(order_after, order_wr.request, report_before);
        for (int side = 0; side < 2; side++) begin
          reserve_change[side] = later[side] - prior[side];
        end
        reserve_account = order_after.account;
        reserve_sell = order_after.sell;
        reserve_group = oid_is_group(order_after);
      end else if (leg_order_wr_en) begin
        leg_order_q[leg_order_wr_addr] = leg_order_wr_data;
      end

      if (order_touch) begin
        if (order_wr.insert) order_q[order_set][order_wr.slot] = order_wr.order;
        request_q[order_set][order_wr.slot] = order_wr.request;
      end
      if (table_init_done && report_wr.valid) begin
        report_q[report_set][report_wr.slot] = report_wr.report;
      end
      if (order_touch) account_slot(order_set, order_wr.slot, 1'b1);
      if (report_touch) account_slot(report_set, report_wr.slot, 1'b1);
      if (leg_touch) account_slot(leg_set, leg_slot, 1'b1);

      // Note the entry of each group as it is inserted
      if (order_touch && order_wr.insert && oid_is_group(order_wr.order)) begin
        leg_ref_t record;
        record = oid_group_ref(order_wr.order);
        if (int'(record.index) < Records) begin
          record_slot_valid_q[record.index] = 1'b1;
          record_set_q[record.index] = order_set;
          record_slot_q[record.index] = order_wr.slot;
        end
      end

      // A reserved total write adds the change in R of the order written with it, and an
      // order that changes R writes its total
      reserve_ok = 1'b1;
      if (table_init_done) begin
        // A single order writes only its own side, a group writes both
        if (reserved_buy_wr_en || reserved_sell_wr_en) begin
          reserve_ok = order_touch && (reserve_group ?
              (reserved_buy_wr_en && reserved_sell_wr_en) :
              (!(reserved_buy_wr_en && reserved_sell_wr_en) &&
              reserved_sell_wr_en == reserve_sell));
          if (reserve_ok && reserved_buy_wr_en) begin
            reserve_ok = 32'(reserved_buy_wr_addr) == reserve_account &&
                reserved_buy_wr_data == reserved_q[reserve_account][0] + reserve_change[0];
          end
          if (reserve_ok && reserved_sell_wr_en) begin
            reserve_ok = 32'(reserved_sell_wr_addr) == reserve_account &&
                reserved_sell_wr_data == reserved_q[reserve_account][1] + reserve_change[1];
          end
          if (reserve_ok && !reserved_buy_wr_en) reserve_ok = reserve_change[0] == '0;
          if (reserve_ok && !reserved_sell_wr_en) reserve_ok = reserve_change[1] == '0;
        end else begin
          reserve_ok = reserve_change == '0;
        end
      end

      // Follow the total writes, the clear included
      if (reserved_buy_wr_en && 32'(reserved_buy_wr_addr) < Accounts) begin
        reserved_q[reserved_buy_wr_addr][0] = reserved_buy_wr_data;
      end
      if (reserved_sell_wr_en && 32'(reserved_sell_wr_addr) < Accounts) begin
        reserved_q[reserved_sell_wr_addr][1] = reserved_sell_wr_data;
      end
      // The released total write adds the oldest release in flight, and only it. An outside
      // fill writes no table entry, and its write moves only the position.
      release_ok = 1'b1;
      if (table_init_done && released_wr_en && !release_q[ReleaseStages-1].valid) begin
        release_ok = 32'(released_wr_addr) < Accounts &&
            released_wr_data[3*TotalWidth-1-:TotalWidth] == released_q[released_wr_addr][0] &&
            released_wr_data[2*TotalWidth-1-:TotalWidth] == released_q[released_wr_addr][1];
      end else if (table_init_done && released_wr_en) begin
        release_ok = 32'(released_wr_addr) == release_account_q[ReleaseStages-1];
        if (release_ok) begin
          released_before[0] = released_q[released_wr_addr][0];
          released_before[1] = released_q[released_wr_addr][1];
          release_ok = released_wr_data[3*TotalWidth-1-:TotalWidth] ==
              released_before[0] + release_q[ReleaseStages-1].amount[0] &&
              released_wr_data[2*TotalWidth-1-:TotalWidth] ==
              released_before[1] + release_q[ReleaseStages-1].amount[1];
        end
      end else if (table_init_done) begin
        release_ok = !release_q[ReleaseStages-1].valid;
      end
      if (released_wr_en && 32'(released_wr_addr) < Accounts) begin
        released_q[released_wr_addr][0] = released_wr_data[3*TotalWidth-1-:TotalWidth];
        released_q[released_wr_addr][1] = released_wr_data[2*TotalWidth-1-:TotalWidth];
      end
      for (int stage = ReleaseStages - 1; stage > 0; stage--) begin
        release_q[stage] = release_q[stage-1];
        release_account_q[stage] = release_account_q[stage-1];
      end
      release_q[0] = release_now;
      release_account_q[0] = release_account;

      // Follow the share table writes. A reserved write comes only with an order write,
      // and a released write only with the oldest release in flight.
      share_write_ok = 1'b1;
      for (int table_j = 0; table_j < LegMax; table_j++) begin
        int unsigned security;
        for (int side = 0; side < 2; side++) begin
          security = int'(share_res_wr_addr[table_j]);
          if (share_res_wr_en[table_j][side] && security < Securities) begin
            if (table_init_done && !order_touch) share_write_ok = 1'b0;
            share_table_q[security][side] += share_res_wr_data[table_j] -
                share_res_q[table_j][side][security];
            share_res_q[table_j][side][security] = share_res_wr_data[table_j];
            share_touch(security, 1'(side));
          end
        end
        security = int'(share_rel_wr_addr[table_j]);
        if (share_rel_wr_en[table_j] && security < Securities) begin
          if (table_init_done && !share_release_q[ShareStages-1]) share_write_ok = 1'b0;
          for (int side = 0; side < 2; side++) begin
            share_table_q[security][side] -= share_rel_wr_data[table_j][side] -
                share_rel_q[table_j][side][security];
            share_rel_q[table_j][side][security] = share_rel_wr_data[table_j][side];
            share_touch(security, 1'(side));
          end
        end
      end

      // The oldest release leaves the flight as its released write lands, and the release
      // of this cycle's report write enters it
      if (share_release_q[ShareStages-1]) begin
        share_move(share_prior_q[ShareStages-1], 1'b0, 1'b1);
        share_move(share_later_q[ShareStages-1], 1'b1, 1'b1);
      end
      for (int stage = ShareStages - 1; stage > 0; stage--) begin
        share_release_q[stage] = share_release_q[stage-1];
        share_prior_q[stage] = share_prior_q[stage-1];
        share_later_q[stage] = share_later_q[stage-1];
      end
      share_release_q[0] = share_release;
      share_prior_q[0] = share_prior;
      share_later_q[0] = share_later;
      if (share_release) begin
        share_move(share_prior, 1'b1, 1'b1);
        share_move(share_later, 1'b0, 1'b1);
      end
      if (touch_count != 0 || touch_all) share_dirty_q = 1'b1;

      iss_hist_q = {iss_hist_q[OrderSettle-2:0], iss_valid};
      rpt_hist_q = {rpt_hist_q[ReportSettle-2:0], rpt_valid};
      share_rpt_hist_q = {share_rpt_hist_q[ShareSettle-2:0], rpt_valid};
    end

    // In every cycle, reserved less released less the releases in flight equals the sum
    flight_ok = 1'b1;
    if (rst_n && init_done) begin
      checked_flight++;
      for (int account = Accounts - 1; account >= 0; account--) begin
        for (int side = 0; side < 2; side++) begin
          total_t flight;
          flight = '0;
          for (int stage = 0; stage < ReleaseStages; stage++) begin
            if (release_q[stage].valid && release_account_q[stage] == account) begin
              flight += release_q[stage].amount[side];
            end
          end
          if (reserved_q[account][side] - released_q[account][side] - flight !=
              open_q[account][side]) begin
            flight_ok   = 1'b0;
            bad_account = account;
          end
        end
      end
    end

    // Per security and side, reserved less released less the releases in flight equals the
    // sum of the open reservations. Only the pairs changed in this cycle can break it.
    share_flight_ok = 1'b1;
    if (rst_n && init_done && (touch_count != 0 || touch_all)) begin
      checked_share_flight++;
      for (int key = 0; key < (touch_all ? 2 * Securities : touch_count); key++) begin
        int unsigned security;
        int unsigned side;
        security = touch_all ? key / 2 : touch_q[key] / 2;
        side = touch_all ? key % 2 : touch_q[key] % 2;
        if (share_table_q[security][side] - share_flight_q[security][side] !=
            share_open_q[security][side]) begin
          share_flight_ok = 1'b0;
          bad_security = security;
          bad_side = side;
        end
      end
    end

    // At the first quiescent cycle after a change, with nothing in flight, every pair
    share_quiet = init_done && iss_hist_q == '0 && share_rpt_hist_q == '0;
    share_total_ok = 1'b1;
    if (rst_n && share_quiet && share_dirty_q) begin
      checked_share++;
      share_dirty_q = 1'b0;
      for (int security = Securities - 1; security >= 0; security--) begin
        for (int side = 0; side < 2; side++) begin
          if (share_table_q[security][side] != share_open_q[security][side] ||
              share_flight_q[security][side] != '0) begin
            share_total_ok = 1'b0;
            bad_security = security;
            bad_side = side;
          end
        end
      end
    end

    // Every accepted order and applied report has reached both the table and the totals
    quiet = init_done && iss_hist_q == '0 && rpt_hist_q == '0;
    totals_ok = 1'b1;
    if (quiet) begin
      checked++;
      for (int account = Accounts - 1; account >= 0; account--) begin
        for (int side = 0; side < 2; side++) begin
          if (reserved_q[account][side] - released_q[account][side] != open_q[account][side]) begin
            totals_ok   = 1'b0;
            bad_account = account;
          end
        end
      end
    end
  end

  final begin
    $display(
        "mrg_sva_expo: open totals checked at %0d quiescent cycles and, with releases in flight, at %0d cycles",
        checked, checked_flight
    );
    $display(
        "mrg_sva_expo: share totals of every security checked at %0d quiescent cycles and, with releases in flight, at the %0d cycles that changed them",
        checked_share, checked_share_flight
    );
  end

  // Reserved less released equals the sum of R over each account's open orders
  a_open_total :
  assert property (@(posedge clk) disable iff (!rst_n) quiet |-> totals_ok)
  else
    $error(
        "mrg_sva_expo: account %0d open total differs from the sum of its open orders", bad_account
    );

  a_open_flight :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |-> flight_ok)
  else
    $error(
        "mrg_sva_expo: account %0d open total less releases in flight differs from the sum",
        bad_account
    );

  // Per security and side, reserved less released over the leg tables equals the sum of
  // the share reservations of the open orders, less the releases in flight
  a_share_total :
  assert property (@(posedge clk) disable iff (!rst_n) share_quiet |-> share_total_ok)
  else
    $error(
        "mrg_sva_expo: security %0d side %0d share total differs from the sum of its open orders",
        bad_security, bad_side
    );

  a_share_flight :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |-> share_flight_ok)
  else
    $error(
        "mrg_sva_expo: security %0d side %0d share total less releases in flight differs from the sum",
        bad_security, bad_side
    );

  a_share_write :
  assert property (@(posedge clk) disable iff (!rst_n) share_write_ok)
  else $error("mrg_sva_expo: share table written without an order write or a release due");

  a_reserve :
  assert property (@(posedge clk) disable iff (!rst_n) reserve_ok)
  else $error("mrg_sva_expo: reserved total write differs from the change in R of its order");

  // Each released total write carries the oldest release in flight
  a_release :
  assert property (@(posedge clk) disable iff (!rst_n) release_ok)
  else $error("mrg_sva_expo: released total write out of step with the report write");

  // An inserted entry lies in a candidate set of its ID and is the only open entry with it
  a_placed :
  assert property (@(posedge clk) disable iff (!rst_n) placed_ok)
  else $error("mrg_sva_expo: entry inserted outside the candidate sets of its ID");

  a_unique :
  assert property (@(posedge clk) disable iff (!rst_n) unique_ok)
  else $error("mrg_sva_expo: second open entry with one ID");

  // Both read ports of the table return every write
  a_ord_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      ord_read_q && table_init_done |->
      ord_rd_order == ord_expected_order_q && ord_rd_request == ord_expected_request_q &&
      ord_rd_report == ord_expected_report_q)
  else $error("mrg_sva_expo: order stream read differs from the table as written");

  a_rpt_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      rpt_read_q && table_init_done |->
      rpt_rd_order == rpt_expected_order_q && rpt_rd_request == rpt_expected_request_q &&
      rpt_rd_report == rpt_expected_report_q)
  else $error("mrg_sva_expo: report stream read differs from the table as written");

endmodule
