// Self-trade level table testbench

`timescale 1ns / 1ps

module tb_mrg_stp;
  import mrg_pkg::*;
  import tb_mrg_rng_pkg::*;

`ifdef MRG_TB_LARGE
  localparam mrg_cfg_t CFG = CFG_LARGE;
  localparam string NAME = "large";
  localparam int unsigned RandomUnits = 6000;
`else
  localparam mrg_cfg_t CFG = CFG_SMALL;
  localparam string NAME = "small";
  localparam int unsigned RandomUnits = 16000;
`endif

  // Timing from the specification: legs in I + 2, commit in I + 9, account
  // commits seen from I = W + 3, removals in R + 10 seen from I = R + 16, a
  // report removes references of commits before R + 9, and a staged read
  // with W = X + 3 counts commits with C <= W - 4 and reports with R <= W - 21
  localparam int unsigned Instruments = CFG.instruments;
  localparam int unsigned Groups = CFG.stp_groups;
  localparam int unsigned StpAt = PosIssueOffset;
  localparam int unsigned CommitAt = CommitOffset;
  localparam int unsigned AcctAt = 1;
  localparam int unsigned AcctSeen = 3;
  localparam int unsigned RelAt = RptResultOffset;
  localparam int unsigned ReportSeen = RptVisible;
  localparam int unsigned ReportReach = RptCommitOffset - 1;
  localparam int unsigned SnapRequestAt = 1;
  localparam int unsigned SnapFirstRead = 2;
  localparam int unsigned SnapRsp = 3;
  localparam int unsigned SnapCommitBefore = 4;
  localparam int unsigned SnapReportBefore = 21;
  localparam int unsigned SnapWMax = 10;
  localparam int unsigned Margin = 24;
  localparam int DontCare = -1;
  localparam int Pass = int'(RSN_NONE);
  localparam int SelfTrade = int'(RSN_SELF_TRADE);
  localparam int Levels = int'(RSN_STP_LEVELS);

  // Stimulus and filler for ignored fields
  tb_mrg_rng rng = new(0);
  tb_mrg_rng filler = new(1);

  logic clk;

  initial begin
    clk = 1'b0;
    forever #1.28 clk = ~clk;
  end

  // Device under test
  logic rst_n;
  logic init_done;
  logic acct_wr_valid;
  acct_wr_t acct_wr;
  logic iss_valid;
  ord_iss_t iss;
  grp_iss_t grp_iss;
  logic stp_valid;
  stp_lane_t stp;
  logic [ReasonWidth-1:0] reason;
  stp_commit_t commit;
  logic commit_valid;
  logic commit_accept;
  logic rel_valid;
  stp_amt_t rel;
  logic snap_valid;
  stp_snap_req_t snap_req;
  logic snap_rsp_valid;
  stp_snap_rsp_t snap_rsp;

  mrg_stp #(
      .CFG         (CFG),
      .iss_t       (ord_iss_t),
      .grp_iss_t   (grp_iss_t),
      .stp_lane_t  (stp_lane_t),
      .acct_wr_t   (acct_wr_t),
      .stp_commit_t(stp_commit_t),
      .stp_amt_t   (stp_amt_t),
      .snap_req_t  (stp_snap_req_t),
      .snap_rsp_t  (stp_snap_rsp_t)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done_o    (init_done),
      .acct_wr_valid_i(acct_wr_valid),
      .acct_wr_i      (acct_wr),
      .iss_valid_i    (iss_valid),
      .iss_i          (iss),
      .grp_iss_i      (grp_iss),
      .stp_valid_i    (stp_valid),
      .stp_i          (stp),
      .reason_o       (reason),
      .commit_o       (commit),
      .commit_valid_i (commit_valid),
      .commit_accept_i(commit_accept),
      .rel_valid_i    (rel_valid),
      .rel_i          (rel),
      .snap_valid_i   (snap_valid),
      .snap_i         (snap_req),
      .snap_valid_o   (snap_rsp_valid),
      .snap_o         (snap_rsp)
  );

  // Scheduled unit. Legs at or past legs carry no level.
  typedef struct {
    int unsigned issue;
    ord_kind_e kind;
    bit multi;
    int unsigned legs;
    int unsigned account;
    int unsigned instr[LegMax];
    bit sell[LegMax];
    longint unsigned price[LegMax];
    bit crossing;
    bit other_reject;
    int expected;
    int expected_slot;
  } unit_t;

  // Removals of one report per bank. A directed removal names its level,
  // which is looked up when the removals are driven.
  typedef struct {
    int unsigned merge;
    bit random;
    bit valid[StpBanks];
    int unsigned instr[StpBanks];
    int amount[StpBanks][StpBankSlots];
    bit by_level;
    int unsigned level_instr;
    bit level_sell;
    longint unsigned level_price;
    int level_amount;
  } report_t;

  typedef struct {
    int unsigned at;
    int unsigned account;
    logic [StpGroupWidthMax-1:0] group;
    logic [StpGroupWidthMax-1:0] previous;
  } acct_t;

  // Slot of the reference table
  typedef struct {
    int live;
    int unsigned group;
    bit sell;
    longint unsigned price;
  } level_t;

  typedef struct {
    int unsigned at;
    int unsigned instr;
    int unsigned slot;
    level_t tag;
    bit claim;
  } commit_ev_t;

  typedef struct {
    int unsigned request;
    int unsigned instr;
    int unsigned read;
    level_t slots[StpSlots];
  } snap_t;

  // Schedule
  unit_t scheduled[$];
  report_t reports[$];
  acct_t accts[$];
  int iss_at[int unsigned];
  int stp_at[int unsigned];
  int commit_at[int unsigned];
  int acct_at[int unsigned];
  int rel_at[int unsigned];
  int unsigned cycle;
  int unsigned last_event;
  int unsigned last_merge;
  bit report_any;

  // Reference table as the order stream sees it, and as a staged read sees it
  level_t table_commit[Instruments][StpSlots];
  level_t table_read[Instruments][StpSlots];
  int avail[Instruments][StpSlots];
  int unsigned report_next;
  int unsigned read_report_next;
  int unsigned read_commit_next;
  int unsigned avail_next;
  commit_ev_t commits[$];
  report_t driven[$];

  // Staged read in flight
  bit snap_busy;
  bit snap_waiting;
  snap_t snap_now;
  snap_t snap_expect[int unsigned];
  int unsigned snap_last_w;

  // Results
  int unsigned errors;
  int unsigned checks;
  int unsigned reason_count[3];
  int unsigned joins;
  int unsigned claims;
  int unsigned removals;
  int unsigned removals_of_two;
  int unsigned frees;
  int unsigned snaps_checked;
  int unsigned snaps_delayed;
  int unsigned next_instrument;

  // Reference helpers
  function automatic int unsigned reduce(input logic [StpGroupWidthMax-1:0] field);
    return int'(field) % Groups;
  endfunction

  function automatic void groups_at(input int unsigned account, input int unsigned issue,
                                    output int unsigned group, output int unsigned previous);
    group = 0;
    previous = 0;
    for (int i = accts.size() - 1; i >= 0; i--) begin
      if (accts[i].account == account && accts[i].at + AcctSeen <= issue) begin
        group = reduce(accts[i].group);
        previous = reduce(accts[i].previous);
        return;
      end
    end
  endfunction

  function automatic bit in_groups(input int unsigned level_group, input int unsigned group,
                                   input int unsigned previous);
    return (group != 0 && level_group == group) || (previous != 0 && level_group == previous);
  endfunction

  function automatic bit reaches(input bit sell, input longint unsigned price, input level_t level);
    if (level.sell == sell) return 1'b0;
    return sell ? level.price >= price : level.price <= price;
  endfunction

  function automatic bit legs_cross(input unit_t u);
    for (int a = 0; a < u.legs; a++) begin
      for (int b = 0; b < u.legs; b++) begin
        if (u.instr[a] == u.instr[b] && !u.sell[a] && u.sell[b] && u.price[a] >= u.price[b])
          return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Reason and slot of every leg by the rules of Check and Level table
  function automatic int model_decide(input unit_t u, output bit held[LegMax],
                                      output int unsigned slot[LegMax], output bit claim[LegMax]);
    int unsigned group;
    int unsigned previous;
    bit self_trade;
    bit full;
    groups_at(u.account, u.issue, group, previous);
    self_trade = u.multi && u.crossing && (group != 0 || previous != 0);
    full = 1'b0;
    for (int k = 0; k < LegMax; k++) begin
      held[k]  = 1'b0;
      slot[k]  = 0;
      claim[k] = 1'b0;
    end
    for (int k = 0; k < u.legs; k++) begin
      for (int s = 0; s < StpSlots; s++) begin
        level_t level = table_commit[u.instr[k]][s];
        if (level.live > 0 && in_groups(
                level.group, group, previous
            ) && reaches(
                u.sell[k], u.price[k], level
            ))
          self_trade = 1'b1;
      end
    end
    if (group != 0) begin
      for (int k = 0; k < u.legs; k++) begin
        int first = u.multi ? 2 * k : 0;
        int last = u.multi ? 2 * k + 1 : StpSlots - 1;
        int found = -1;
        for (int s = first; s <= last; s++) begin
          level_t level = table_commit[u.instr[k]][s];
          if (found < 0 && level.live > 0 && level.group == group && level.sell == u.sell[k] &&
              level.price == u.price[k])
            found = s;
        end
        if (found < 0) begin
          int best_bank = -1;
          int best_free = 0;
          for (int b = StpBanks - 1; b >= 0; b--) begin
            int free = 0;
            if (u.multi && b != k) continue;
            for (int s = 2 * b; s < 2 * b + 2; s++) begin
              if (table_commit[u.instr[k]][s].live == 0) free++;
            end
            if (free > best_free) begin
              best_free = free;
              best_bank = b;
            end
          end
          if (best_bank >= 0) begin
            found = (table_commit[u.instr[k]][2*best_bank].live == 0) ? 2 * best_bank :
                2 * best_bank + 1;
            claim[k] = 1'b1;
          end
        end
        if (found < 0) full = 1'b1;
        else begin
          held[k] = 1'b1;
          slot[k] = found;
        end
      end
    end
    if (self_trade) return SelfTrade;
    if (full) return Levels;
    return Pass;
  endfunction

  // Reports whose removals a unit issued in cycle issue sees
  function automatic void catch_up_commit(input int unsigned issue);
    while (report_next < driven.size() && driven[report_next].merge + ReportSeen <= issue) begin
      report_t r = driven[report_next];
      for (int b = 0; b < StpBanks; b++) begin
        if (!r.valid[b]) continue;
        for (int s = 0; s < StpBankSlots; s++) begin
          table_commit[r.instr[b]][2*b+s].live -= r.amount[b][s];
          if (table_commit[r.instr[b]][2*b+s].live < 0) begin
            $fatal(1, "%s: report %0d removes below zero", NAME, r.merge);
          end
        end
      end
      report_next++;
    end
  endfunction

  // Commits and reports that a staged read answering in w sees
  function automatic void catch_up_read(input int unsigned w);
    while (read_commit_next < commits.size() &&
           commits[read_commit_next].at + SnapCommitBefore <= w) begin
      commit_ev_t e = commits[read_commit_next];
      if (e.claim) begin
        int live = table_read[e.instr][e.slot].live;
        table_read[e.instr][e.slot] = e.tag;
        table_read[e.instr][e.slot].live = live + 1;
      end else begin
        table_read[e.instr][e.slot].live++;
      end
      read_commit_next++;
    end
    while (read_report_next < driven.size() &&
           driven[read_report_next].merge + SnapReportBefore <= w) begin
      report_t r = driven[read_report_next];
      for (int b = 0; b < StpBanks; b++) begin
        if (!r.valid[b]) continue;
        for (int s = 0; s < StpBankSlots; s++) table_read[r.instr[b]][2*b+s].live -= r.amount[b][s];
      end
      read_report_next++;
    end
  endfunction

  // References that a report merged in r may remove: commits up to R + 8
  function automatic void catch_up_avail(input int unsigned merge);
    while (avail_next < commits.size() && commits[avail_next].at <= merge + ReportReach) begin
      avail[commits[avail_next].instr][commits[avail_next].slot]++;
      avail_next++;
    end
  endfunction

  function automatic void model_reset();
    for (int unsigned x = 0; x < Instruments; x++) begin
      for (int s = 0; s < StpSlots; s++) begin
        table_commit[x][s] = '{live: 0, group: 0, sell: 1'b0, price: 0};
        table_read[x][s] = '{live: 0, group: 0, sell: 1'b0, price: 0};
        avail[x][s] = 0;
      end
    end
    scheduled.delete();
    reports.delete();
    accts.delete();
    commits.delete();
    driven.delete();
    iss_at.delete();
    stp_at.delete();
    commit_at.delete();
    acct_at.delete();
    rel_at.delete();
    snap_expect.delete();
    report_next = 0;
    read_report_next = 0;
    read_commit_next = 0;
    avail_next = 0;
    last_merge = 0;
    report_any = 1'b0;
    snap_busy = 1'b0;
    snap_waiting = 1'b0;
  endfunction

  // Schedule helpers
  function automatic void note_event(input int unsigned at);
    if (at > last_event) last_event = at;
  endfunction

  function automatic void add_unit(input unit_t u);
    if (u.issue < cycle || iss_at.exists(u.issue)) begin
      $fatal(1, "%s: unit issue cycle %0d is taken or past (cycle %0d)", NAME, u.issue, cycle);
    end
    u.crossing = u.multi && legs_cross(u);
    scheduled.push_back(u);
    iss_at[u.issue] = scheduled.size() - 1;
    stp_at[u.issue+StpAt] = scheduled.size() - 1;
    commit_at[u.issue+CommitAt] = scheduled.size() - 1;
    note_event(u.issue + CommitAt);
  endfunction

  function automatic unit_t blank_unit(input int unsigned issue, input ord_kind_e kind,
                                       input int unsigned account);
    unit_t u;
    u.issue = issue;
    u.kind = kind;
    u.multi = 1'b0;
    u.legs = 0;
    u.account = account;
    for (int k = 0; k < LegMax; k++) begin
      u.instr[k] = rng.range(0, Instruments - 1);
      u.sell[k]  = rng.range(0, 1) != 0;
      u.price[k] = rng.next32();
    end
    u.crossing = 1'b0;
    u.other_reject = 1'b0;
    u.expected = DontCare;
    u.expected_slot = -1;
    return u;
  endfunction

  // Single order or replace on one level, and a group with legs as levels
  function automatic void add_order(
      input int unsigned issue, input int unsigned account, input int unsigned instr,
      input bit sell, input longint unsigned price, input int expected,
      input int expected_slot = -1, input ord_kind_e kind = KIND_NEW, input bit reject = 1'b0);
    unit_t u = blank_unit(issue, kind, account);
    u.legs = (kind == KIND_NEW || kind == KIND_REPLACE) ? 1 : 0;
    u.instr[0] = instr;
    u.sell[0] = sell;
    u.price[0] = price;
    u.expected = expected;
    u.expected_slot = expected_slot;
    u.other_reject = reject;
    add_unit(u);
  endfunction

  function automatic void add_group(input int unsigned issue, input int unsigned account,
                                    input int unsigned instrs[$], input bit sells[$],
                                    input longint unsigned prices[$], input int expected);
    unit_t u = blank_unit(issue, KIND_NEW, account);
    u.multi = 1'b1;
    u.legs  = instrs.size();
    for (int k = 0; k < u.legs; k++) begin
      u.instr[k] = instrs[k];
      u.sell[k]  = sells[k];
      u.price[k] = prices[k];
    end
    u.expected = expected;
    add_unit(u);
  endfunction

  function automatic void set_groups(input int unsigned at, input int unsigned account,
                                     input logic [StpGroupWidthMax-1:0] group,
                                     input logic [StpGroupWidthMax-1:0] previous);
    acct_t a;
    if (at + AcctAt <= cycle || acct_at.exists(at + AcctAt)) begin
      $fatal(1, "%s: account commit at %0d is taken or past", NAME, at);
    end
    a.at = at;
    a.account = account;
    a.group = group;
    a.previous = previous;
    accts.push_back(a);
    acct_at[at+AcctAt] = accts.size() - 1;
    note_event(at + AcctAt);
  endfunction

  function automatic report_t blank_report(input int unsigned merge);
    report_t r;
    r.merge = merge;
    r.random = 1'b0;
    r.by_level = 1'b0;
    for (int b = 0; b < StpBanks; b++) begin
      r.valid[b] = 1'b0;
      r.instr[b] = 0;
      for (int s = 0; s < StpBankSlots; s++) r.amount[b][s] = 0;
    end
    return r;
  endfunction

  function automatic void add_report(input report_t r);
    if (r.merge + RelAt <= cycle + 1 || (report_any && r.merge <= last_merge)) begin
      $fatal(1, "%s: report merge cycle %0d is past or out of order", NAME, r.merge);
    end
    reports.push_back(r);
    rel_at[r.merge+RelAt] = reports.size() - 1;
    last_merge = r.merge;
    report_any = 1'b1;
    note_event(r.merge + ReportSeen + 4);
  endfunction

  // Report that removes amount references from the slot of one level
  function automatic void remove_level(input int unsigned merge, input int unsigned instr,
                                       input bit sell, input longint unsigned price,
                                       input int amount);
    report_t r = blank_report(merge);
    r.by_level = 1'b1;
    r.level_instr = instr;
    r.level_sell = sell;
    r.level_price = price;
    r.level_amount = amount;
    add_report(r);
  endfunction

  function automatic void add_snapshot(input int unsigned request, input int unsigned instr);
    if (snap_busy || request <= cycle + 1 || request <= snap_last_w) begin
      $fatal(1, "%s: staged read at %0d while one is in flight or past", NAME, request);
    end
    snap_busy = 1'b1;
    snap_now.request = request;
    snap_now.instr = instr;
    note_event(request - SnapRequestAt + SnapWMax + 1);
  endfunction

  function automatic int unsigned fresh_instrument();
    next_instrument = (next_instrument + 7) % Instruments;
    return next_instrument;
  endfunction

  // Fill the removals of a report from the references it may remove
  function automatic void fill_report(inout report_t r);
    catch_up_avail(r.merge);
    if (r.by_level) begin
      int found = -1;
      for (int s = 0; s < StpSlots; s++) begin
        level_t level = table_commit[r.level_instr][s];
        if (found < 0 && level.live > 0 && level.sell == r.level_sell &&
            level.price == r.level_price && avail[r.level_instr][s] >= r.level_amount)
          found = s;
      end
      if (found < 0) $fatal(1, "%s: report %0d finds no level to remove", NAME, r.merge);
      r.valid[found/2] = 1'b1;
      r.instr[found/2] = r.level_instr;
      r.amount[found/2][found%2] = r.level_amount;
    end
    if (r.random) begin
      for (int b = 0; b < StpBanks; b++) begin
        int unsigned x;
        if (rng.range(0, 99) < 50) continue;
        x = pool_instrument();
        for (int s = 0; s < StpBankSlots; s++) begin
          int most = avail[x][2*b+s] < 2 ? avail[x][2*b+s] : 2;
          r.amount[b][s] = rng.range(0, most);
          if (most > 0 && rng.range(0, 3) == 0) r.amount[b][s] = most;
        end
        if (r.amount[b][0] != 0 || r.amount[b][1] != 0) begin
          r.valid[b] = 1'b1;
          r.instr[b] = x;
        end else begin
          r.amount[b][0] = 0;
          r.amount[b][1] = 0;
        end
      end
    end
    for (int b = 0; b < StpBanks; b++) begin
      if (!r.valid[b]) continue;
      for (int s = 0; s < StpBankSlots; s++) begin
        if (r.amount[b][s] > avail[r.instr[b]][2*b+s]) begin
          $fatal(1, "%s: report %0d removes more than slot %0d holds", NAME, r.merge, 2 * b + s);
        end
        avail[r.instr[b]][2*b+s] -= r.amount[b][s];
        removals += r.amount[b][s];
        if (r.amount[b][s] == 2) removals_of_two++;
      end
    end
  endfunction

  // Instruments and accounts of the random traffic
  int unsigned pool[$];
  int unsigned random_accounts[$];

  function automatic int unsigned pool_instrument();
    return pool[rng.range(0, pool.size()-1)];
  endfunction

  // Drive the inputs of the current cycle
  task automatic drive_cycle();
    bit leg3_reads = 1'b0;
    acct_wr_valid = 1'b0;
    acct_wr = $bits(acct_wr)
        '({filler.next64(), filler.next64(), filler.next64(), filler.next64(), filler.next64()});
    iss_valid = 1'b0;
    iss = $bits(iss)'({filler.next64(), filler.next64(), filler.next64(), filler.next64()});
    grp_iss = $bits(grp_iss)'(filler.next64());
    stp_valid = 1'b0;
    stp = $bits(
        stp
    )'({
      filler.next64(),
      filler.next64(),
      filler.next64(),
      filler.next64(),
      filler.next64(),
      filler.next64(),
      filler.next64()
    });
    rel_valid = 1'b0;
    rel = $bits(rel)'({filler.next64(), filler.next64()});
    snap_valid = 1'b0;
    snap_req = $bits(snap_req)'(filler.next64());
    commit_valid = 1'b0;
    commit_accept = 1'b0;

    if (acct_at.exists(cycle)) begin
      acct_t a = accts[acct_at[cycle]];
      acct_wr_valid = 1'b1;
      acct_wr.account = AcctWidth'(a.account);
      acct_wr.stp.group = a.group;
      acct_wr.stp.previous = a.previous;
    end

    if (iss_at.exists(cycle)) begin
      unit_t u = scheduled[iss_at[cycle]];
      iss_valid = 1'b1;
      iss.kind = u.kind;
      iss.account = AcctWidth'(u.account);
      grp_iss.group = u.multi;
      grp_iss.tokens = LegCountWidth'(u.multi ? u.legs : 1);
    end

    if (stp_at.exists(cycle)) begin
      unit_t u = scheduled[stp_at[cycle]];
      stp_valid = 1'b1;
      stp.valid = '0;
      stp.crossed = u.crossing;
      for (int k = 0; k < u.legs; k++) begin
        stp.valid[k] = 1'b1;
        stp.legs[k].instrument = InstrWidth'(u.instr[k]);
        stp.legs[k].sell = u.sell[k];
        stp.legs[k].price = PriceWidth'(u.price[k]);
      end
      leg3_reads = u.legs == LegMax;
    end

    if (rel_at.exists(cycle)) begin
      int index = rel_at[cycle];
      report_t r = reports[index];
      fill_report(r);
      reports[index] = r;
      driven.push_back(r);
      rel_valid = 1'b1;
      for (int b = 0; b < StpBanks; b++) begin
        rel.banks[b].valid = r.valid[b];
        rel.banks[b].instrument = InstrWidth'(r.instr[b]);
        for (int s = 0; s < StpBankSlots; s++) begin
          rel.banks[b].amount[s] = StpRemoveWidth'(r.amount[b][s]);
        end
      end
    end

    // A staged read waits for the first cycle from T + 2 in which the unit at
    // I + 2 has no leg 3, and takes the state of the cycle before
    if (snap_waiting && cycle >= snap_now.request - SnapRequestAt + SnapFirstRead &&
        !leg3_reads) begin
      int unsigned w = cycle + SnapRsp;
      catch_up_read(w);
      snap_now.read = cycle;
      for (int s = 0; s < StpSlots; s++) begin
        snap_now.slots[s] = '{live: 0, group: 0, sell: 1'b0, price: 0};
        if (snap_now.instr < Instruments && table_read[snap_now.instr][s].live > 0) begin
          snap_now.slots[s] = table_read[snap_now.instr][s];
        end
      end
      if (cycle > snap_now.request - SnapRequestAt + SnapFirstRead) snaps_delayed++;
      if (w > snap_now.request - SnapRequestAt + SnapWMax) begin
        errors++;
        $error("%s: cycle %0d: staged read of %0d would answer past its bound", NAME, cycle,
               snap_now.request - SnapRequestAt);
      end
      snap_expect[w] = snap_now;
      snap_last_w = w;
      snap_waiting = 1'b0;
    end

    if (snap_busy && !snap_waiting && snap_now.request == cycle) begin
      snap_valid = 1'b1;
      snap_req.instrument = InstrWidth'(snap_now.instr);
      snap_waiting = 1'b1;
    end

    commit_valid = commit_at.exists(cycle);
  endtask

  // Score the staged read response of the current cycle
  task automatic check_snapshot();
    if (!snap_expect.exists(cycle)) begin
      if (snap_rsp_valid !== 1'b0) begin
        errors++;
        $error("%s: cycle %0d: staged read response without a read", NAME, cycle);
      end
      return;
    end
    begin
      snap_t e = snap_expect[cycle];
      checks++;
      snaps_checked++;
      if (snap_rsp_valid !== 1'b1) begin
        errors++;
        $error("%s: cycle %0d: no staged read response for %0d", NAME, cycle, e.instr);
      end
      for (int s = 0; s < StpSlots; s++) begin
        stp_level_t got = snap_rsp.slots[s];
        if (int'(got.live) != e.slots[s].live || int'(got.group) != e.slots[s].group ||
            got.sell !== e.slots[s].sell || longint'(got.price) != e.slots[s].price) begin
          errors++;
          $error(
              "%s: cycle %0d: read of %0d slot %0d: got %0d %0d %0b %0d, expected %0d %0d %0b %0d",
              NAME, cycle, e.instr, s, got.live, got.group, got.sell, got.price, e.slots[s].live,
              e.slots[s].group, e.slots[s].sell, e.slots[s].price);
        end
      end
      snap_expect.delete(cycle);
      snap_busy = 1'b0;
    end
  endtask

  // Score the commit of the current cycle and answer it
  task automatic commit_cycle();
    unit_t u;
    int expected;
    bit held[LegMax];
    int unsigned slot[LegMax];
    bit claim[LegMax];
    bit accept;
    int unsigned group;
    int unsigned previous;
    if (!commit_at.exists(cycle)) begin
      if (reason !== RSN_NONE || commit.legs[0].held !== 1'b0) begin
        errors++;
        $error("%s: cycle %0d: reason %0d without a commit", NAME, cycle, reason);
      end
      return;
    end
    u = scheduled[commit_at[cycle]];
    catch_up_commit(u.issue);
    expected = model_decide(u, held, slot, claim);
    checks++;
    if (int'(reason) != expected) begin
      errors++;
      $error("%s: cycle %0d: unit issued in %0d (kind %0d, %0d legs): reason %0d, expected %0d",
             NAME, cycle, u.issue, u.kind, u.legs, reason, expected);
    end
    if (u.expected != DontCare && expected != u.expected) begin
      errors++;
      $error("%s: cycle %0d: unit issued in %0d: model reason %0d, directed %0d", NAME, cycle,
             u.issue, expected, u.expected);
    end
    if (u.expected_slot >= 0 && (!held[0] || int'(slot[0]) != u.expected_slot)) begin
      errors++;
      $error("%s: cycle %0d: unit issued in %0d: model slot %0d, directed %0d", NAME, cycle,
             u.issue, slot[0], u.expected_slot);
    end
    for (int k = 0; k < LegMax; k++) begin
      stp_ref_t got = commit.legs[k];
      checks++;
      if (got.held !== held[k] || (held[k] && (int'({got.bank, got.slot}) != int'(slot[k])))) begin
        errors++;
        $error("%s: cycle %0d: unit issued in %0d leg %0d: held %0b slot %0d, expected %0b %0d",
               NAME, cycle, u.issue, k, got.held, {got.bank, got.slot}, held[k], slot[k]);
      end
    end
    if (expected == Pass) reason_count[0]++;
    else if (expected == SelfTrade) reason_count[1]++;
    else reason_count[2]++;

    // Accept and apply the references
    accept = int'(reason) == Pass && expected == Pass && !u.other_reject;
    commit_accept = accept;
    if (!accept) return;
    groups_at(u.account, u.issue, group, previous);
    for (int k = 0; k < u.legs; k++) begin
      commit_ev_t e;
      if (!held[k]) continue;
      e.at = cycle;
      e.instr = u.instr[k];
      e.slot = slot[k];
      e.tag = '{live: 0, group: group, sell: u.sell[k], price: u.price[k]};
      e.claim = claim[k];
      if (claim[k]) begin
        if (table_commit[u.instr[k]][slot[k]].live != 0)
          $fatal(1, "%s: claim of a live slot", NAME);
        table_commit[u.instr[k]][slot[k]] = e.tag;
        table_commit[u.instr[k]][slot[k]].live = 1;
        claims++;
      end else begin
        table_commit[u.instr[k]][slot[k]].live++;
        joins++;
      end
      commits.push_back(e);
    end
  endtask

  // Cycle process: drive after the edge, then score and answer the commit
  initial begin : driver
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      #0.2;
      if (rst_n) begin
        drive_cycle();
        check_snapshot();
        #0.4;
        commit_cycle();
      end
    end
  end

  // Wait for every scheduled event to pass
  task automatic drain();
    while (cycle < last_event + Margin || snap_busy) @(posedge clk);
  endtask

  // Reset in the middle of whatever runs and wait for the clear
  task automatic reset_and_init();
    int unsigned first;
    #0.7;
    rst_n = 1'b0;
    acct_wr_valid = 1'b0;
    iss_valid = 1'b0;
    stp_valid = 1'b0;
    commit_valid = 1'b0;
    commit_accept = 1'b0;
    rel_valid = 1'b0;
    snap_valid = 1'b0;
    model_reset();
    repeat (3) @(posedge clk);
    #0.5;
    rst_n = 1'b1;
    first = cycle;
    while (!init_done) begin
      @(posedge clk);
      #0.1;
      if (cycle - first > Instruments + 64) begin
        $fatal(1, "%s: initialization did not end within %0d cycles", NAME, Instruments + 64);
      end
    end
    checks++;
    if (cycle - first != Instruments) begin
      errors++;
      $error("%s: initialization took %0d cycles, expected %0d", NAME, cycle - first, Instruments);
    end
    last_event  = cycle;
    snap_last_w = cycle;
  endtask

  // Directed accounts
  localparam int unsigned AcctA = 1;
  localparam int unsigned AcctB = 2;
  localparam int unsigned AcctC = 3;
  localparam int unsigned AcctNone = 4;
  localparam int unsigned AcctPrevious = 5;
  localparam int unsigned AcctMove = 6;
  localparam int unsigned AcctOther = 7;
  localparam int unsigned AcctAlias = 0;

  // Groups of the directed accounts, with bits above the group width set
  // where the build allows, so that only the low bits count
  task automatic setup_accounts();
    int unsigned base;
    logic [StpGroupWidthMax-1:0] high;
    drain();
    base = cycle + 4;
    high = StpGroupWidthMax'(Groups);
    set_groups(base, AcctA, 1 | high, 0);
    set_groups(base + 1, AcctB, 1, 0);
    set_groups(base + 2, AcctC, 2, high);
    set_groups(base + 3, AcctNone, 0, 0);
    set_groups(base + 4, AcctPrevious, high, 1);
    set_groups(base + 5, AcctMove, 0, 0);
    set_groups(base + 6, AcctOther, Groups - 1, 0);
    drain();
  endtask

  // Crossing, joins and claims on one instrument from a quiet start
  task automatic test_check();
    int unsigned x = fresh_instrument();
    int unsigned y = fresh_instrument();
    int unsigned base;
    $display("[%0d] %s: crossing, joins and claims", cycle, NAME);
    drain();
    base = cycle + 4;
    add_order(base, AcctA, x, 0, 100, Pass, 6);
    add_order(base + 1, AcctB, x, 1, 101, Pass, 4);
    add_order(base + 2, AcctB, x, 1, 100, SelfTrade);
    add_order(base + 3, AcctC, x, 1, 99, Pass, 2);
    add_order(base + 4, AcctNone, x, 1, 50, Pass);
    add_order(base + 5, AcctPrevious, x, 1, 100, SelfTrade);
    add_order(base + 6, AcctPrevious, x, 1, 101, Pass);
    add_order(base + 7, AcctA, x, 0, 100, Pass, 6);
    add_order(base + 8, AcctB, x, 0, 101, SelfTrade);
    add_order(base + 9, AcctA, x, 0, 100, Pass, 6, KIND_REPLACE);
    add_order(base + 10, AcctA, x, 0, 100, Pass, -1, KIND_CANCEL);
    add_order(base + 11, AcctA, x, 0, 100, Pass, -1, KIND_NONE);
    add_order(base + 12, AcctOther, x, 0, 1000, Pass, 0);
    add_group(base + 13, AcctA, '{y, y}, '{0, 1}, '{10, 10}, SelfTrade);
    add_group(base + 14, AcctNone, '{y, y}, '{0, 1}, '{10, 10}, Pass);
    add_group(base + 15, AcctA, '{y, y}, '{0, 1}, '{10, 11}, Pass);
    add_group(base + 16, AcctA, '{y, x, y, x}, '{0, 0, 1, 1}, '{10, 98, 11, 102}, Pass);
    add_group(base + 17, AcctB, '{x, x}, '{1, 0}, '{200, 1}, Levels);
    add_group(base + 18, AcctB, '{y, x, y}, '{0, 1, 0}, '{5, 99, 4}, SelfTrade);
    drain();
  endtask

  // Two scheduled on one instrument at every distance from 1 to beyond the
  // commit, the first accepted or rejected at random
  task automatic test_forward();
    $display("[%0d] %s: commits forwarded at every distance", cycle, NAME);
    for (int unsigned gap = 1; gap <= CommitAt + 3; gap++) begin
      for (int unsigned variant = 0; variant < 6; variant++) begin
        int unsigned x = fresh_instrument();
        int unsigned base;
        bit reject = rng.range(0, 2) == 0;
        drain();
        base = cycle + 4;
        case (variant)
          // Second crosses the first
          0: begin
            add_order(base, AcctA, x, 0, 100, Pass, -1, KIND_NEW, reject);
            add_order(base + gap, AcctB, x, 1, 100, reject ? Pass : SelfTrade);
          end
          // Second joins the first
          1: begin
            add_order(base, AcctA, x, 0, 100, Pass, -1, KIND_NEW, reject);
            add_order(base + gap, AcctB, x, 0, 100, Pass, 6);
          end
          // Second claims beside the first
          2: begin
            add_order(base, AcctA, x, 1, 100, Pass, -1, KIND_NEW, reject);
            add_order(base + gap, AcctC, x, 0, 100, Pass, reject ? 6 : 4);
          end
          // Group legs against a single order, and a single against a group
          3: begin
            add_order(base, AcctA, x, 0, 100, Pass, -1, KIND_NEW, reject);
            add_group(base + gap, AcctB, '{x, x, x}, '{0, 0, 1}, '{100, 90, 120}, Pass);
          end
          4: begin
            add_group(base, AcctA, '{x, x, x, x}, '{0, 1, 0, 1}, '{10, 20, 11, 21}, Pass);
            add_order(base + gap, AcctB, x, 0, 20, DontCare);
          end
          // A full row in flight
          default: begin
            for (int unsigned n = 0; n < StpSlots; n++) begin
              add_order(base + n, AcctA, x, 0, 100 + n, Pass);
            end
            add_order(base + StpSlots - 1 + gap, AcctA, x, 0, 200, Levels);
          end
        endcase
        if (variant != 5 && rng.range(0, 1) == 0) begin
          add_order(base + gap + 1, AcctA, x, rng.range(0, 1), 100, DontCare);
        end
      end
    end
    drain();
  endtask

  // A removal is seen from I = R + 16 and not at I = R + 15
  task automatic test_report_seen();
    int unsigned x = fresh_instrument();
    int unsigned base;
    $display("[%0d] %s: removals seen from R + 16", cycle, NAME);
    drain();
    base = cycle + 4;
    add_order(base, AcctA, x, 0, 100, Pass, 6);
    remove_level(base + CommitAt - ReportReach, x, 0, 100, 1);
    add_order(base + CommitAt - ReportReach + ReportSeen - 1, AcctB, x, 1, 100, SelfTrade);
    add_order(base + CommitAt - ReportReach + ReportSeen, AcctB, x, 1, 100, Pass, 6);
    add_order(base + CommitAt - ReportReach + ReportSeen + 1, AcctB, x, 0, 100, SelfTrade);
    drain();
  endtask

  // Eight levels fill the row and a ninth fails, while joins still pass
  task automatic test_ninth();
    int unsigned x = fresh_instrument();
    int unsigned base;
    int unsigned order[StpSlots] = '{6, 4, 2, 0, 7, 5, 3, 1};
    $display("[%0d] %s: a ninth level", cycle, NAME);
    drain();
    base = cycle + 4;
    for (int unsigned n = 0; n < StpSlots; n++) begin
      add_order(base + n, n % 2 ? AcctC : AcctA, x, n >= 4, n >= 4 ? 200 + n : 100 + n, Pass,
                order[n]);
    end
    add_order(base + 8, AcctA, x, 0, 104, Levels);
    add_order(base + 9, AcctA, x, 0, 100, Pass, 6);
    add_order(base + 10, AcctNone, x, 0, 150, Pass);
    add_order(base + 11, AcctB, x, 0, 210, SelfTrade);
    add_order(base + 12, AcctPrevious, x, 0, 104, Pass);
    add_group(base + 13, AcctA, '{x, x}, '{0, 0}, '{100, 99}, Levels);
    drain();
  endtask

  // Single orders fill the high banks first, so a group's leg 0 still finds
  // room, and a leg whose own bank is full fails while others have room
  task automatic test_full_bank();
    int unsigned x = fresh_instrument();
    int unsigned z = fresh_instrument();
    int unsigned base;
    $display("[%0d] %s: a full bank beside free banks", cycle, NAME);
    drain();
    base = cycle + 4;
    add_order(base, AcctA, x, 0, 50, Pass, 6);
    add_order(base + 1, AcctA, x, 1, 52, Pass, 4);
    add_group(base + 2, AcctA, '{x, z}, '{0, 0}, '{51, 7}, Pass);
    add_order(base + 3, AcctA, x, 0, 48, Pass, 2);
    add_order(base + 4, AcctA, x, 0, 47, Pass, 7);
    add_order(base + 5, AcctA, x, 0, 46, Pass, 5);
    add_group(base + 6, AcctA, '{z, z, z, x}, '{0, 0, 0, 0}, '{1, 2, 3, 45}, Levels);
    add_group(base + 7, AcctA, '{z, z, z, x}, '{0, 0, 0, 0}, '{1, 2, 3, 47}, Pass);
    add_group(base + 8, AcctA, '{x, x}, '{0, 0}, '{45, 44}, Pass);
    drain();
  endtask

  // A replace at an unchanged price joins its own level, and a removal of
  // two frees the slot for a new claim
  task automatic test_remove_two();
    int unsigned x = fresh_instrument();
    int unsigned base;
    $display("[%0d] %s: a removal of two from one slot", cycle, NAME);
    drain();
    base = cycle + 4;
    add_order(base, AcctA, x, 0, 100, Pass, 6);
    add_order(base + 1, AcctA, x, 0, 100, Pass, 6, KIND_REPLACE);
    remove_level(base + CommitAt + 1 - ReportReach, x, 0, 100, 2);
    add_order(base + CommitAt + 1 - ReportReach + ReportSeen - 1, AcctB, x, 1, 90, SelfTrade);
    add_order(base + CommitAt + 1 - ReportReach + ReportSeen, AcctB, x, 1, 90, Pass, 6);
    add_snapshot(base + CommitAt + 1 - ReportReach + ReportSeen + 20, x);
    drain();
  endtask

  // Account commits are seen from I = W + 3, and a move keeps the old group
  // checked until the previous group is cleared
  task automatic test_groups();
    int unsigned x = fresh_instrument();
    int unsigned base;
    $display("[%0d] %s: group commits and moves", cycle, NAME);
    drain();
    base = cycle + 4;
    add_order(base, AcctC, x, 0, 100, Pass, 6);
    set_groups(base + 20, AcctMove, 2, 0);
    add_order(base + 20 + AcctSeen - 1, AcctMove, x, 1, 100, Pass);
    add_order(base + 20 + AcctSeen, AcctMove, x, 1, 100, SelfTrade);
    add_order(base + 20 + AcctSeen + 1, AcctMove, x, 1, 101, Pass, 4);
    set_groups(base + 30, AcctMove, 1, 2);
    add_order(base + 30 + AcctSeen, AcctMove, x, 1, 100, SelfTrade);
    add_order(base + 30 + AcctSeen + 1, AcctMove, x, 0, 101, SelfTrade);
    set_groups(base + 40, AcctMove, 1, 0);
    add_order(base + 40 + AcctSeen, AcctMove, x, 1, 100, Pass, 2);
    set_groups(base + 50, AcctMove, 0, 1);
    add_order(base + 50 + AcctSeen, AcctMove, x, 0, 100, SelfTrade);
    add_order(base + 50 + AcctSeen + 1, AcctMove, x, 0, 99, Pass);
    set_groups(base + 60, AcctMove, 0, 0);
    drain();
  endtask

  // A commit at the account count changes nothing. Cut to the table width,
  // its index would name account 0.
  task automatic test_account_past_count();
    int unsigned x = fresh_instrument();
    int unsigned base;
    $display("[%0d] %s: an account commit at the count", cycle, NAME);
    drain();
    base = cycle + 4;
    add_order(base, AcctA, x, 0, 100, Pass, 6);
    set_groups(base + 1, CFG.accounts, 1, 0);
    add_order(base + 1 + AcctSeen, AcctAlias, x, 1, 100, Pass);
    add_order(base + 2 + AcctSeen, AcctAlias, x, 1, 90, Pass);
    drain();
  endtask

  // Staged reads of a busy instrument, of one outside the table and one
  // delayed by leg-3 reads to its bound
  task automatic test_snapshot();
    int unsigned x = fresh_instrument();
    int unsigned z = fresh_instrument();
    int unsigned base;
    $display("[%0d] %s: staged reads", cycle, NAME);
    drain();
    base = cycle + 4;
    add_order(base, AcctA, x, 0, 100, Pass);
    add_order(base + 1, AcctC, x, 1, 100, Pass);
    add_order(base + 2, AcctA, x, 0, 100, Pass);
    add_snapshot(base + CommitAt + 4 - SnapRsp + SnapCommitBefore - SnapFirstRead, x);
    drain();
    base = cycle + 4;
    add_order(base, AcctB, x, 0, 99, Pass);
    add_order(base + 1, AcctB, x, 0, 98, Pass);
    add_snapshot(base + CommitAt, x);
    drain();
    base = cycle + 4;
    add_snapshot(base, Instruments + 5);
    drain();
    base = cycle + 4;
    for (int unsigned n = 0; n < 5; n++) begin
      add_group(base + n, AcctNone, '{z, z, z, z}, '{0, 0, 0, 0}, '{1, 2, 3, 4}, Pass);
    end
    add_snapshot(base + StpAt - SnapFirstRead + 1, x);
    drain();
  endtask

  // Random traffic on a few instruments and accounts
  task automatic test_random(input int unsigned count);
    int unsigned next_issue;
    int unsigned next_merge;
    int unsigned last_four;
    $display("[%0d] %s: %0d random units", cycle, NAME, count);
    drain();
    next_issue = cycle + 4;
    next_merge = cycle + 4;
    last_four  = 0;
    for (int unsigned n = 0; n < count; n++) begin
      unit_t u;
      int unsigned pick = rng.range(0, 99);
      int unsigned account = random_accounts[rng.range(0, random_accounts.size()-1)];
      // Keep the schedule a few cycles ahead of the clock
      while (next_issue > cycle + 40) @(posedge clk);
      if (pick < 45) u = blank_unit(next_issue, KIND_NEW, account);
      else if (pick < 60) u = blank_unit(next_issue, KIND_REPLACE, account);
      else if (pick < 85) begin
        u = blank_unit(next_issue, KIND_NEW, account);
        u.multi = 1'b1;
        u.legs = rng.range(LegMin, LegMax);
        if (u.legs == LegMax && next_issue < last_four + 2) u.legs = LegMax - 1;
        if (u.legs == LegMax) last_four = next_issue;
      end else if (pick < 95) u = blank_unit(next_issue, KIND_CANCEL, account);
      else u = blank_unit(next_issue, KIND_NONE, account);
      if (!u.multi && (u.kind == KIND_NEW || u.kind == KIND_REPLACE)) u.legs = 1;
      for (int k = 0; k < LegMax; k++) begin
        u.instr[k] = pool_instrument();
        // Mostly a quiet book with few prices a side, so that levels are
        // joined, and now and then any price near it
        if (rng.range(0, 9) < 7)
          u.price[k] = u.sell[k] ? 104 + rng.range(0, 3) : 93 + rng.range(0, 3);
        else u.price[k] = 90 + rng.range(0, 20);
      end
      u.other_reject = rng.range(0, 99) < 15;
      add_unit(u);
      if (next_merge + 8 < next_issue) next_merge = next_issue - 8;
      if (rng.range(0, 99) < 55 && next_issue >= next_merge) begin
        report_t r = blank_report(next_merge);
        r.random = 1'b1;
        add_report(r);
        next_merge += rng.range(1, 2);
      end
      if (rng.range(0, 999) < 3 && !acct_at.exists(next_issue + 1 + AcctAt)) begin
        int unsigned moved = random_accounts[rng.range(0, random_accounts.size()-1)];
        set_groups(next_issue + 1, moved, rng.range(0, Groups - 1), (rng.range(0, 2
                   ) == 0) ? rng.range(1, Groups - 1) : 0);
      end
      if (!snap_busy && rng.range(0, 99) < 4 && next_issue + 2 > snap_last_w) begin
        add_snapshot(next_issue + 2, pool_instrument());
      end
      next_issue += (rng.range(0, 3) == 0) ? rng.range(2, 4) : 1;
      if (n % 2000 == 1999) $display("[%0d] %s: %0d random units scheduled", cycle, NAME, n + 1);
    end
    drain();
  endtask

  // Count the slots that the reference shows free after use
  function automatic void count_frees();
    foreach (pool[i]) begin
      for (int s = 0; s < StpSlots; s++) begin
        if (table_commit[pool[i]][s].live == 0 && table_commit[pool[i]][s].price != 0) frees++;
      end
    end
  endfunction

  initial begin : main
    rst_n = 1'b0;
    errors = 0;
    checks = 0;
    joins = 0;
    claims = 0;
    removals = 0;
    removals_of_two = 0;
    frees = 0;
    snaps_checked = 0;
    snaps_delayed = 0;
    next_instrument = 11;
    snap_last_w = 0;
    reason_count = '{0, 0, 0};
    acct_wr_valid = 1'b0;
    iss_valid = 1'b0;
    stp_valid = 1'b0;
    commit_valid = 1'b0;
    commit_accept = 1'b0;
    rel_valid = 1'b0;
    snap_valid = 1'b0;
    for (int i = 0; i < 4; i++) pool.push_back(1000 + 3 * i);
    for (int i = 0; i < 8; i++) random_accounts.push_back(32 + i);
    $display("tb_mrg_stp: %s build, %0d instruments, %0d groups", NAME, Instruments, Groups);

    reset_and_init();
    setup_accounts();
    test_check();
    test_forward();
    test_report_seen();
    test_ninth();
    test_full_bank();
    test_remove_two();
    test_groups();
    test_account_past_count();
    test_snapshot();

    // Random traffic, a reset in its middle, and an order in the first
    // cycle after the clear
    begin
      int unsigned base;
      drain();
      base = cycle + 4;
      for (int i = 0; i < 8; i++) set_groups(base + i, 32 + i, i % Groups, (i == 3) ? 1 : 0);
      drain();
    end
    test_random(RandomUnits / 2);
    fork
      test_random(RandomUnits / 8);
      begin
        repeat (200) @(posedge clk);
      end
    join_any
    disable fork;
    $display("[%0d] %s: reset in mid-traffic", cycle, NAME);
    reset_and_init();
    begin
      automatic int unsigned x = fresh_instrument();
      automatic int unsigned first = cycle;
      add_order(first, AcctA, x, 0, 100, Pass);
      set_groups(first, AcctA, 1, 0);
      set_groups(first + 1, AcctB, 1, 0);
      add_order(first + AcctSeen - 1, AcctA, x, 1, 90, Pass);
      add_order(first + AcctSeen, AcctA, x, 0, 101, Pass, 6);
      add_order(first + AcctSeen + 2, AcctB, x, 1, 101, SelfTrade);
    end
    setup_accounts();
    begin
      int unsigned base;
      base = cycle + 4;
      for (int i = 0; i < 8; i++) set_groups(base + i, 32 + i, i % Groups, (i == 5) ? 2 : 0);
      drain();
    end
    test_check();
    test_random(RandomUnits / 2);
    count_frees();

    $display("tb_mrg_stp: reasons none %0d, SELF_TRADE %0d, STP_LEVELS %0d", reason_count[0],
             reason_count[1], reason_count[2]);
    $display("tb_mrg_stp: %0d joins, %0d claims, %0d removals (%0d of two), %0d free after use",
             joins, claims, removals, removals_of_two, frees);
    $display("tb_mrg_stp: %0d staged reads, %0d delayed", snaps_checked, snaps_delayed);
    if (reason_count[1] == 0 || reason_count[2] == 0 || joins == 0 || claims == 0 ||
        removals_of_two == 0 || snaps_delayed == 0) begin
      errors++;
      $error("tb_mrg_stp: a required case was not reached");
    end
    $display("tb_mrg_stp: %0d checks, %0d errors", checks, errors);
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  // Watchdog
  initial begin
    #(2.56 * 4000000);
    $fatal(1, "tb_mrg_stp: watchdog expired at cycle %0d", cycle);
  end

endmodule
