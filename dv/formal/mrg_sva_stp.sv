// Self-trade level checker

module mrg_sva_stp
  import mrg_pkg::*;
  import mrg_oid_pkg::*;
#(
    parameter mrg_cfg_t CFG = CFG_SMALL,
    localparam int unsigned Instruments = CFG.instruments,
    localparam int unsigned Accounts = CFG.accounts,
    localparam int unsigned Sets = CFG.oid_sets,
    localparam int unsigned SetWidth = $clog2(Sets),
    localparam int unsigned Records = CFG.leg_records,
    localparam int unsigned RecordWidth = $clog2(Records),
    localparam int unsigned GroupWidth = $clog2(CFG.stp_groups)
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // Account groups and the order stream of the self-trade unit
    input logic                          acct_wr_valid,
    input acct_wr_t                      acct_wr,
    input logic                          iss_valid,
    input ord_iss_t                      iss,
    input grp_iss_t                      grp_iss,
    input logic                          stp_valid,
    input stp_lane_t                     stp,
    input logic                          commit_valid,
    input logic                          commit_accept,
    input logic        [ReasonWidth-1:0] stp_reason,
    input stp_commit_t                   stp_commit,

    // References removed by each applied report
    input logic     rel_valid,
    input stp_amt_t rel,

    // Open-order table writes
    input logic           table_init_done,
    input oid_order_wr_t  order_wr,
    input oid_report_wr_t report_wr,

    // Leg record writes: order half at a group commit, report half at a report commit
    input logic                          leg_order_wr_en,
    input logic        [RecordWidth-1:0] leg_order_wr_addr,
    input leg_order_t                    leg_order_wr_data,
    input logic                          leg_report_wr_en,
    input logic        [RecordWidth-1:0] leg_report_wr_addr,
    input leg_report_t                   leg_report_wr_data
);

  // Cycles in which a removal is not yet seen by a commit: a report merged in R is seen by
  // orders issued from R + 16, which commit from R + 25, and its removal comes in R + 10
  localparam int unsigned Hidden = RptVisible + CommitOffset - RptResultOffset - 1;
  localparam int unsigned TermStages = CommitOffset - PosIssueOffset;
  localparam int unsigned SlotWidth = $clog2(StpSlots);

  // Level tag and the references of one open-order slot
  typedef struct packed {
    logic [GroupWidth-1:0] group;
    logic                  sell;
    logic [PriceWidth-1:0] price;
  } tag_t;

  typedef struct packed {
    logic                  valid;
    logic [InstrWidth-1:0] instrument;
    logic [SlotWidth-1:0]  slot;
  } level_ref_t;

  typedef level_ref_t [LegMax-1:0] refs_t;

  typedef struct packed {
    logic [GroupWidth-1:0] group;
    logic [GroupWidth-1:0] previous;
  } groups_t;

  // Shadows of the table and the leg records
  oid_order_t order_q[Sets][OidSlots];
  oid_request_t request_q[Sets][OidSlots];
  oid_report_t report_q[Sets][OidSlots];
  leg_order_t leg_order_q[Records];
  leg_report_t leg_report_q[Records];
  logic record_slot_valid_q[Records];
  int unsigned record_set_q[Records];
  int unsigned record_slot_q[Records];

  // References held per level slot, the pool of references made less removed, and tags
  int unsigned held_q[Instruments][StpSlots];
  int unsigned pool_q[Instruments][StpSlots];
  tag_t tag_q[Instruments][StpSlots];

  // Removal due in the next cycle from this cycle's report write, and the removals that
  // commits do not see yet
  stp_amt_t due_q;
  stp_amt_t hidden_q[Hidden];

  // Groups in force at issue, and the unit stages to the commit
  groups_t groups_q[Accounts];
  groups_t groups_seen_q[Accounts];
  logic [CommitOffset:1] unit_valid_q;
  groups_t unit_groups_q[CommitOffset+1];
  logic unit_group_q[CommitOffset+1];
  stp_lane_t term_q[TermStages+1];

  // Results of the cycle in progress
  logic held_ok;
  logic rel_ok;
  logic cross_ok;
  logic reason_ok;
  logic slot_ok;
  int unsigned bad_instrument;
  int unsigned bad_slot;
  int unsigned checked_cells;
  int unsigned checked_rows;
  int unsigned checked_commits;
  int unsigned checked_removals;

  // Slot of a reference, bank major
  function automatic logic [SlotWidth-1:0] slot_of(input logic [StpBankWidth-1:0] bank,
                                                   input logic [StpSlotWidth-1:0] slot);
    return SlotWidth'(int'(bank) * StpBankSlots + int'(slot));
  endfunction

  // References of an open-order slot as the specification defines them, none when it is free
  function automatic refs_t slot_refs(input oid_order_t order, input oid_request_t request,
                                      input oid_report_t report);
    refs_t refs;
    oid_entry_t entry;
    stp_ref_t live_ref;
    refs = '0;
    if (report.generation == order.generation && report.closed) return refs;
    if (oid_is_group(order)) begin
      leg_ref_t record;
      logic claimed;
      record = oid_group_ref(order);
      if (int'(record.index) >= Records) return refs;
      claimed = leg_report_q[record.index].generation == leg_order_q[record.index].generation;
      for (int leg = 0; leg < LegMax; leg++) begin
        leg_stp_t level;
        level = leg_order_q[record.index].stp[leg];
        if (leg < int'(leg_order_q[record.index].count) && level.held &&
            !(claimed && leg_report_q[record.index].legs[leg].done)) begin
          refs[leg].valid = 1'b1;
          refs[leg].instrument = level.instrument;
          refs[leg].slot = slot_of(StpBankWidth'(leg), level.slot);
        end
      end
      return refs;
    end
    entry = oid_entry(order, request, report);
    live_ref = oid_live_stp(order, report);
    if (live_ref.held) begin
      refs[0].valid = 1'b1;
      refs[0].instrument = order.instrument;
      refs[0].slot = slot_of(live_ref.bank, live_ref.slot);
    end
    if (entry.replace_pending && request.pend_stp.held) begin
      refs[1].valid = 1'b1;
      refs[1].instrument = order.instrument;
      refs[1].slot = slot_of(request.pend_stp.bank, request.pend_stp.slot);
    end
    return refs;
  endfunction

  function automatic refs_t refs_at(input int unsigned set, input int unsigned slot);
    return slot_refs(order_q[set][slot], request_q[set][slot], report_q[set][slot]);
  endfunction

  // Open group entry of a leg record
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

  // A buy at or above a sell of the same group crosses it
  function automatic bit tags_cross(input tag_t first, input tag_t second);
    if (first.group != second.group || first.sell == second.sell) return 1'b0;
    return first.sell ? second.price >= first.price : first.price >= second.price;
  endfunction

  // Live count of a slot as a commit of this cycle sees it
  function automatic int unsigned seen(input int unsigned instrument, input int unsigned slot);
    int unsigned count;
    count = pool_q[instrument][slot];
    for (int age = 0; age < Hidden; age++) begin
      if (hidden_q[age].banks[slot/StpBankSlots].valid &&
          int'(hidden_q[age].banks[slot/StpBankSlots].instrument) == instrument) begin
        count += int'(hidden_q[age].banks[slot/StpBankSlots].amount[slot%StpBankSlots]);
      end
    end
    return count;
  endfunction

  // Slot chosen by the rules of the level table, or -1 when none is left
  function automatic int place(input int unsigned instrument, input tag_t tag, input bit group,
                               input int unsigned leg);
    int best_free;
    int chosen;
    for (int slot = 0; slot < StpSlots; slot++) begin
      if (seen(
              instrument, slot
          ) != 0 && tag_q[instrument][slot] == tag &&
              (!group || slot / StpBankSlots == int'(leg))) begin
        return slot;
      end
    end
    best_free = 0;
    chosen = -1;
    for (int bank = 0; bank < StpBanks; bank++) begin
      int free;
      int lowest;
      free   = 0;
      lowest = -1;
      for (int slot = StpBankSlots - 1; slot >= 0; slot--) begin
        if (seen(instrument, bank * StpBankSlots + slot) == 0) begin
          free++;
          lowest = bank * StpBankSlots + slot;
        end
      end
      if (free != 0 && (group ? bank == int'(leg) : free >= best_free)) begin
        best_free = free;
        chosen = lowest;
      end
    end
    return chosen;
  endfunction

  // Move the references of a slot into or out of the held counts
  task automatic move(input refs_t refs, input bit add);
    for (int leg = 0; leg < LegMax; leg++) begin
      if (refs[leg].valid && int'(refs[leg].instrument) < Instruments) begin
        if (add) held_q[refs[leg].instrument][refs[leg].slot]++;
        else held_q[refs[leg].instrument][refs[leg].slot]--;
      end
    end
  endtask

  // Compare one level slot and one row
  task automatic check_cell(input int unsigned instrument, input int unsigned slot,
                            input stp_amt_t due);
    int unsigned pending;
    pending = 0;
    if (due.banks[slot/StpBankSlots].valid &&
        int'(due.banks[slot/StpBankSlots].instrument) == instrument) begin
      pending = int'(due.banks[slot/StpBankSlots].amount[slot%StpBankSlots]);
    end
    checked_cells++;
    if (held_q[instrument][slot] + pending != pool_q[instrument][slot]) begin
      held_ok = 1'b0;
      bad_instrument = instrument;
      bad_slot = slot;
    end
  endtask

  task automatic check_row(input int unsigned instrument);
    checked_rows++;
    for (int first = 0; first < StpSlots; first++) begin
      for (int second = first + 1; second < StpSlots; second++) begin
        if (pool_q[instrument][first] != 0 && pool_q[instrument][second] != 0 && tags_cross(
                tag_q[instrument][first], tag_q[instrument][second]
            )) begin
          cross_ok = 1'b0;
          bad_instrument = instrument;
          bad_slot = first;
        end
      end
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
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
      for (int instrument = 0; instrument < Instruments; instrument++) begin
        for (int slot = 0; slot < StpSlots; slot++) begin
          held_q[instrument][slot] = 0;
          pool_q[instrument][slot] = 0;
          tag_q[instrument][slot]  = '0;
        end
      end
      for (int account = 0; account < Accounts; account++) begin
        groups_q[account] = '0;
        groups_seen_q[account] = '0;
      end
      for (int age = 0; age < Hidden; age++) hidden_q[age] = '0;
      for (int stage = 0; stage <= CommitOffset; stage++) begin
        unit_groups_q[stage] = '0;
        unit_group_q[stage]  = 1'b0;
      end
      for (int stage = 0; stage <= TermStages; stage++) term_q[stage] = '0;
      unit_valid_q = '0;
      due_q = '0;
      held_ok = 1'b1;
      rel_ok = 1'b1;
      cross_ok = 1'b1;
      reason_ok = 1'b1;
      slot_ok = 1'b1;
      checked_cells = 0;
      checked_rows = 0;
      checked_commits = 0;
      checked_removals = 0;
    end else begin
      int unsigned order_set;
      int unsigned report_set;
      bit order_touch;
      bit report_touch;
      bit leg_touch;
      int unsigned leg_set;
      int unsigned leg_slot;
      refs_t order_before;
      refs_t report_before;
      refs_t leg_before;
      refs_t report_after;
      stp_amt_t due;
      groups_t groups;
      stp_lane_t terms;
      bit unit_group;
      bit [Instruments-1:0] rows;

      held_ok = 1'b1;
      cross_ok = 1'b1;
      reason_ok = 1'b1;
      slot_ok = 1'b1;
      rows = '0;

      // Check the commit against the levels it sees, with the groups of its issue
      groups = unit_groups_q[CommitOffset];
      unit_group = unit_group_q[CommitOffset];
      terms = term_q[TermStages];
      if (commit_valid) begin
        bit crossing;
        bit full;
        logic [ReasonWidth-1:0] expected;
        checked_commits++;
        crossing = 1'b0;
        full = 1'b0;
        for (int first = 0; first < LegMax; first++) begin
          for (int second = first + 1; second < LegMax; second++) begin
            if (unit_group && terms.valid[first] && terms.valid[second] &&
                terms.legs[first].instrument == terms.legs[second].instrument &&
                tags_cross(
                    '{group: '0, sell: terms.legs[first].sell, price: terms.legs[first].price},
                    '{group: '0, sell: terms.legs[second].sell, price: terms.legs[second].price}
                )) begin
              crossing = 1'b1;
            end
          end
        end
        for (int leg = 0; leg < LegMax; leg++) begin
          int unsigned instrument;
          tag_t tag;
          instrument = int'(terms.legs[leg].instrument);
          tag = '{group: groups.group, sell: terms.legs[leg].sell, price: terms.legs[leg].price};
          if (terms.valid[leg] && instrument < Instruments) begin
            for (int slot = 0; slot < StpSlots; slot++) begin
              if (seen(
                      instrument, slot
                  ) != 0 && ((groups.group != '0 && tags_cross(
                      tag_q[instrument][slot], tag
                  )) || (groups.previous != '0 && tags_cross(
                      tag_q[instrument][slot],
                      '{group: groups.previous, sell: tag.sell, price: tag.price}
                  )))) begin
                crossing = 1'b1;
              end
            end
            if (groups.group != '0) begin
              int chosen;
              chosen = place(instrument, tag, unit_group, leg);
              if (chosen < 0) full = 1'b1;
              if (stp_reason == RSN_NONE && chosen >= 0 &&
                  (!stp_commit.legs[leg].held ||
                   int'(slot_of(
                      stp_commit.legs[leg].bank, stp_commit.legs[leg].slot
                  )) != chosen)) begin
                slot_ok = 1'b0;
              end
            end
          end
          if (stp_reason == RSN_NONE && stp_commit.legs[leg].held &&
              !(terms.valid[leg] && groups.group != '0)) begin
            slot_ok = 1'b0;
          end
        end
        if (groups.group == '0 && groups.previous == '0) crossing = 1'b0;
        expected = crossing ? RSN_SELF_TRADE : (full ? RSN_STP_LEVELS : RSN_NONE);
        if (stp_reason != expected) reason_ok = 1'b0;
      end

      // Take this cycle's removal against the one the last report write left due
      rel_ok = 1'b1;
      if (rel_valid || due_q != '0) begin
        checked_removals++;
        for (int bank = 0; bank < StpBanks; bank++) begin
          if (!rel_valid || rel.banks[bank].valid != due_q.banks[bank].valid ||
              (due_q.banks[bank].valid && (rel.banks[bank].instrument !=
                                           due_q.banks[bank].instrument ||
                                           rel.banks[bank].amount != due_q.banks[bank].amount)))
          begin
            rel_ok = 1'b0;
          end
        end
      end
      if (rel_valid) begin
        for (int bank = 0; bank < StpBanks; bank++) begin
          if (rel.banks[bank].valid && int'(rel.banks[bank].instrument) < Instruments) begin
            for (int slot = 0; slot < StpBankSlots; slot++) begin
              pool_q[rel.banks[bank].instrument][bank*StpBankSlots+slot] -=
                  int'(rel.banks[bank].amount[slot]);
            end
            rows[rel.banks[bank].instrument] = 1'b1;
          end
        end
      end
      for (int age = Hidden - 1; age > 0; age--) hidden_q[age] = hidden_q[age-1];
      hidden_q[0] = rel_valid ? rel : '0;

      // Add the references of an accepted commit
      if (commit_valid && commit_accept) begin
        for (int leg = 0; leg < LegMax; leg++) begin
          if (stp_commit.legs[leg].held && int'(terms.legs[leg].instrument) < Instruments) begin
            int unsigned instrument;
            int unsigned slot;
            instrument = int'(terms.legs[leg].instrument);
            slot = int'(slot_of(stp_commit.legs[leg].bank, stp_commit.legs[leg].slot));
            pool_q[instrument][slot]++;
            tag_q[instrument][slot] = '{
                group: groups.group,
                sell: terms.legs[leg].sell,
                price: terms.legs[leg].price
            };
            rows[instrument] = 1'b1;
          end
        end
      end

      // Apply the table and leg record writes: report writes first, then order writes
      order_set = int'(order_wr.set[SetWidth-1:0]);
      report_set = int'(report_wr.set[SetWidth-1:0]);
      order_touch = table_init_done && order_wr.valid;
      report_touch = table_init_done && report_wr.valid;
      leg_touch = 1'b0;
      leg_set = 0;
      leg_slot = 0;
      if (leg_report_wr_en && record_owner(leg_report_wr_addr, leg_set, leg_slot)) begin
        leg_touch = !(report_touch && report_set == leg_set && report_wr.slot == leg_slot);
      end
      report_before = report_touch ? refs_at(report_set, report_wr.slot) : '0;
      leg_before = leg_touch ? refs_at(leg_set, leg_slot) : '0;
      move(report_before, 1'b0);
      move(leg_before, 1'b0);
      if (report_touch) report_q[report_set][report_wr.slot] = report_wr.report;
      if (leg_report_wr_en) leg_report_q[leg_report_wr_addr] = leg_report_wr_data;
      report_after = report_touch ? refs_at(report_set, report_wr.slot) : '0;
      move(report_after, 1'b1);
      if (leg_touch) move(refs_at(leg_set, leg_slot), 1'b1);

      // The report removes the references held before it and not after it, counted per
      // slot because a replace that joined its own level holds two in one slot
      due = '0;
      begin
        logic [LegMax-1:0] matched;
        matched = '0;
        for (int leg = 0; leg < LegMax; leg++) begin
          if (report_before[leg].valid) begin
            bit kept;
            kept = 1'b0;
            for (int later = 0; later < LegMax; later++) begin
              if (!kept && !matched[later] && report_after[later] == report_before[leg]) begin
                kept = 1'b1;
                matched[later] = 1'b1;
              end
            end
            if (!kept) begin
              int unsigned bank;
              bank = int'(report_before[leg].slot) / StpBankSlots;
              due.banks[bank].valid = 1'b1;
              due.banks[bank].instrument = report_before[leg].instrument;
              due.banks[bank].amount[int'(report_before[leg].slot)%StpBankSlots] += 1'b1;
            end
          end
        end
      end
      for (int bank = 0; bank < StpBanks; bank++) begin
        if (due.banks[bank].valid) rows[due.banks[bank].instrument] = 1'b1;
      end

      order_before = order_touch ? refs_at(order_set, order_wr.slot) : '0;
      move(order_before, 1'b0);
      if (order_touch) begin
        if (order_wr.insert) order_q[order_set][order_wr.slot] = order_wr.order;
        request_q[order_set][order_wr.slot] = order_wr.request;
      end
      if (leg_order_wr_en) begin
        leg_order_q[leg_order_wr_addr] = leg_order_wr_data;
        if (order_touch) begin
          record_slot_valid_q[leg_order_wr_addr] = 1'b1;
          record_set_q[leg_order_wr_addr] = order_set;
          record_slot_q[leg_order_wr_addr] = order_wr.slot;
        end
      end
      if (order_touch) move(refs_at(order_set, order_wr.slot), 1'b1);
      due_q = due;

      // Check every level slot of each row that changed, and its levels
      for (int instrument = 0; instrument < Instruments; instrument++) begin
        if (rows[instrument]) begin
          for (int slot = 0; slot < StpSlots; slot++) check_cell(instrument, slot, due_q);
          check_row(instrument);
        end
      end
      for (int leg = 0; leg < LegMax; leg++) begin
        if (order_before[leg].valid && int'(order_before[leg].instrument) < Instruments) begin
          check_cell(order_before[leg].instrument, order_before[leg].slot, due_q);
        end
        if (leg_before[leg].valid && int'(leg_before[leg].instrument) < Instruments) begin
          check_cell(leg_before[leg].instrument, leg_before[leg].slot, due_q);
        end
      end

      // Advance the unit stages and the groups in force
      for (int stage = CommitOffset; stage > 1; stage--) begin
        unit_groups_q[stage] = unit_groups_q[stage-1];
        unit_group_q[stage]  = unit_group_q[stage-1];
      end
      unit_groups_q[1] = groups_seen_q[int'(iss.account)%Accounts];
      unit_group_q[1]  = iss_valid && grp_iss.group;
      for (int stage = TermStages; stage > 1; stage--) term_q[stage] = term_q[stage-1];
      term_q[1] = stp_valid ? stp : '0;
      unit_valid_q = {unit_valid_q[CommitOffset-1:1], iss_valid};
      for (int account = 0; account < Accounts; account++)
      groups_seen_q[account] = groups_q[account];
      if (acct_wr_valid && int'(acct_wr.account) < Accounts) begin
        groups_q[acct_wr.account].group = acct_wr.stp.group[GroupWidth-1:0];
        groups_q[acct_wr.account].previous = acct_wr.stp.previous[GroupWidth-1:0];
      end
    end
  end

  final begin
    int unsigned differ;
    differ = 0;
    for (int instrument = 0; instrument < Instruments; instrument++) begin
      for (int slot = 0; slot < StpSlots; slot++) begin
        if (held_q[instrument][slot] != pool_q[instrument][slot]) differ++;
      end
    end
    $display(
        "mrg_sva_stp: %0d commits checked, %0d removals, %0d level slots and %0d rows after changes, %0d slots differ at the end",
        checked_commits, checked_removals, checked_cells, checked_rows, differ);
    if (differ != 0) $error("mrg_sva_stp: %0d level slots differ from the references held", differ);
  end

  // Every slot's references made less removed equal the references the open entries hold
  a_held :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |-> held_ok)
  else
    $error(
        "mrg_sva_stp: instrument %0d slot %0d count differs from the references held",
        bad_instrument,
        bad_slot
    );

  // Each report removes the references held before it and not after it
  a_rel :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |-> rel_ok)
  else $error("mrg_sva_stp: removal differs from the references its report took away");

  // No two live levels of one group on one instrument cross
  a_cross :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |-> cross_ok)
  else $error("mrg_sva_stp: instrument %0d has crossing levels of one group", bad_instrument);

  // The reason and slots of every commit follow from the levels it sees
  a_reason :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |-> reason_ok)
  else $error("mrg_sva_stp: self-trade reason differs from the levels the commit sees");

  a_slot :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |-> slot_ok)
  else $error("mrg_sva_stp: reference made in another slot than the rules choose");

endmodule
