// Self-trade level proof

module mrg_fv_stp_level
  import mrg_pkg::*;
  import mrg_oid_pkg::*;
  import mrg_fv_stp_pkg::*;
#(
    localparam mrg_cfg_t CFG = FvStpCfg,
    localparam int unsigned Instruments = CFG.instruments,
    localparam int unsigned Accounts = CFG.accounts,
    localparam int unsigned InstrumentBits = $clog2(Instruments),
    localparam int unsigned AccountBits = $clog2(Accounts),
    localparam int unsigned GroupBits = FvStpGroupBits,
    localparam int unsigned PriceBits = FvStpPriceBits,
    localparam int unsigned CountBits = 5,
    localparam int unsigned SlotBits = $clog2(StpSlots)
) (
    input logic clk,
    input logic rst_n,

    // Unit issue, one per cycle. A group has count legs, a new order or replace leg 0 only.
    input logic                                              iss_valid_i,
    input ord_kind_e                                         kind_i,
    input logic      [  AccountBits-1:0]                     account_i,
    input logic                                              group_i,
    input logic      [LegCountWidth-1:0]                     count_i,
    input logic      [       LegMax-1:0][InstrumentBits-1:0] leg_instrument_i,
    input logic      [       LegMax-1:0]                     leg_sell_i,
    input logic      [       LegMax-1:0][     PriceBits-1:0] leg_price_i,

    // Outcome of the other units in the commit cycle
    input logic other_fail_i,

    // Account groups as the register block writes them, in W + 1
    input logic                        acct_wr_valid_i,
    input logic [     AccountBits-1:0] acct_wr_account_i,
    input logic [StpGroupWidthMax-1:0] acct_wr_group_i,
    input logic [StpGroupWidthMax-1:0] acct_wr_previous_i,

    // References removed by a report, in R + 10
    input logic                                                        rel_valid_i,
    input logic [StpBanks-1:0][InstrumentBits-1:0]                     rel_instrument_i,
    input logic [StpBanks-1:0][  StpBankSlots-1:0][StpRemoveWidth-1:0] rel_amount_i,

    // Staged level read, in T + 1. The index may lie past the last instrument.
    input logic                    snap_valid_i,
    input logic [InstrumentBits:0] snap_instrument_i,

    // Starting pool, tags and account groups of the warm start, taken in reset
    input logic        [Instruments-1:0][   StpSlots-1:0][CountBits-1:0] start_pool_i,
    input fv_stp_tag_t [Instruments-1:0][   StpSlots-1:0]                start_tag_i,
    input logic        [   Accounts-1:0][2*GroupBits-1:0]                start_groups_i
);

  // The warm start lets the table, the account table and the pool begin from any
  // consistent contents, with the table clear skipped by the RAM model of the task
`ifdef MRG_FV_STP_WARM
  localparam bit Warm = 1'b1;
`else
  localparam bit Warm = 1'b0;
`endif

  // Cycles in which a removal is not yet seen by a commit: a report merged in R is seen by
  // orders issued from R + 16, which commit from R + 25, and its removal comes in R + 10
  localparam int unsigned Hidden = RptVisible + CommitOffset - RptResultOffset - 1;

  // The snapshot of cycle W counts commits up to W - 4 and reports merged up to W - 21
  localparam int unsigned SnapCommitHidden = 3;
  localparam int unsigned SnapRelHidden = 10;
  localparam int unsigned SnapMin = 4;

  // An open-order slot holds at most two references, so no live count reaches this
  localparam int unsigned CountMax = 2 * CFG.open_orders;

  typedef logic [CountBits-1:0] count_t;

  // Level slot chosen for a reference, with the top bit set when one is found
  typedef logic [SlotBits:0] placed_t;

  // Start in reset, then run without another
  logic init_q = 1'b0;

  always_ff @(posedge clk) init_q <= 1'b1;

  always_comb begin
    assume (rst_n == init_q);
  end

  // Design
  logic                                                    init_done;
  acct_wr_t                                                acct_wr;
  ord_iss_t                                                iss;
  grp_iss_t                                                grp_iss;
  logic                                                    stp_valid;
  stp_lane_t                                               stp;
  logic          [ReasonWidth-1:0]                         reason;
  stp_commit_t                                             commit;
  logic                                                    commit_valid;
  logic                                                    commit_accept;
  logic                                                    rel_valid;
  stp_amt_t                                                rel;
  stp_snap_req_t                                           snap_req;
  logic                                                    snap_valid;
  stp_snap_rsp_t                                           snap;
  stp_level_t    [Instruments-1:0][          StpSlots-1:0] level;
  logic          [   Accounts-1:0][2*StpGroupWidthMax-1:0] design_groups;

  // verilator lint_off UNUSEDSIGNAL
  logic                                                    oid_init_done;
  logic                                                    leg_init_done;
  // verilator lint_on UNUSEDSIGNAL

  // Unit formed at issue
  logic          [     LegMax-1:0]                         iss_legs;
  logic                                                    iss_group;

  always_comb begin
    iss_group = group_i && kind_i == KIND_NEW;
    iss_legs  = '0;
    if (iss_group) begin
      for (int leg = 0; leg < LegMax; leg++) iss_legs[leg] = leg < int'(count_i);
    end else if (kind_i == KIND_NEW || kind_i == KIND_REPLACE) begin
      iss_legs[0] = 1'b1;
    end

    iss = '0;
    iss.kind = kind_i;
    iss.account = AcctWidth'(account_i);
    iss.instrument = InstrWidth'(leg_instrument_i[0]);
    iss.sell = leg_sell_i[0];

    grp_iss = '0;
    grp_iss.group = iss_group;
    grp_iss.tokens = iss_group ? count_i : LegCountWidth'(1);

    acct_wr = '0;
    acct_wr.account = AcctWidth'(acct_wr_account_i);
    acct_wr.stp.group = acct_wr_group_i;
    acct_wr.stp.previous = acct_wr_previous_i;

    rel = '0;
    for (int bank = 0; bank < StpBanks; bank++) begin
      rel.banks[bank].valid = rel_valid_i && rel_amount_i[bank] != '0;
      rel.banks[bank].instrument = InstrWidth'(rel_instrument_i[bank]);
      rel.banks[bank].amount = rel_valid_i ? rel_amount_i[bank] : '0;
    end
    rel_valid = rel_valid_i;

    snap_req = '0;
    snap_req.instrument = InstrWidth'(snap_instrument_i);
  end

  mrg_fv_stp_dut u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .stp_init_done_o (init_done),
      .oid_init_done_o (oid_init_done),
      .leg_init_done_o (leg_init_done),
      .acct_wr_valid_i (acct_wr_valid_i),
      .acct_wr_i       (acct_wr),
      .iss_valid_i     (iss_valid_i),
      .iss_i           (iss),
      .grp_iss_i       (grp_iss),
      .iss_lane_valid_i(1'b0),
      .iss_lane_i      ('0),
      .iss_pos_valid_i (1'b0),
      .iss_pos_i       ('0),
      .iss_stp_valid_i (stp_valid),
      .iss_stp_i       (stp),
      .stp_reason_o    (reason),
      .stp_commit_o    (commit),
      .oid_reason_o    (),
      .leg_reason_o    (),
      .commit_valid_i  (commit_valid),
      .commit_accept_i (commit_accept),
      .bank_rsp_i      ('0),
      .rpt_valid_i     (1'b0),
      .rpt_i           ('0),
      .rpt_leg_i       ('0),
      .rpt_res_valid_o (),
      .rpt_res_o       (),
      .rel_valid_i     (rel_valid),
      .rel_i           (rel),
      .rel_valid_o     (),
      .rel_o           (),
      .snap_valid_i    (snap_valid_i),
      .snap_i          (snap_req),
      .snap_valid_o    (snap_valid),
      .snap_o          (snap),
      .level_o         (level),
      .groups_o        (design_groups),
      .order_o         (),
      .request_o       (),
      .report_o        (),
      .leg_order_o     (),
      .leg_report_o    ()
  );

  // Traffic and register writes wait for the table clear, as the register block holds them
  m_traffic :
  assume property (@(posedge clk)
      init_done || (!iss_valid_i && !acct_wr_valid_i && !rel_valid_i && !snap_valid_i));

  // A group issues as a new order of two to four legs
  m_group :
  assume property (@(posedge clk)
      !group_i || (kind_i == KIND_NEW && count_i >= LegMin && count_i <= LegMax));

  // Four lanes complete at most four groups of four legs in the 16 cycles that such a
  // group takes to arrive, which bounds how long the staged read waits for its port
  logic [LegSpacing*LegMax-2:0] four_q;
  logic four;

  assign four = iss_valid_i && group_i && count_i == LegCountWidth'(LegMax);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) four_q <= '0;
    else four_q <= {four_q[LegSpacing*LegMax-3:0], four};
  end

  m_four :
  assume property (@(posedge clk) !four || $countones(four_q) < LegMax);

  // Groups in force at issue: an account write in W + 1 governs units from W + 3
  typedef struct packed {
    logic [GroupBits-1:0] group;
    logic [GroupBits-1:0] previous;
  } groups_t;

  groups_t [Accounts-1:0] groups_q;
  groups_t [Accounts-1:0] groups_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      groups_q <= Warm ? start_groups_i : '0;
      groups_seen_q <= Warm ? start_groups_i : '0;
    end else begin
      if (acct_wr_valid_i) begin
        groups_q[acct_wr_account_i].group <= acct_wr_group_i[GroupBits-1:0];
        groups_q[acct_wr_account_i].previous <= acct_wr_previous_i[GroupBits-1:0];
      end
      groups_seen_q <= groups_q;
    end
  end

  // Unit stages from issue to commit
  typedef struct packed {
    logic                                  group;
    logic [LegMax-1:0]                     legs;
    logic [LegMax-1:0][InstrumentBits-1:0] instrument;
    logic [LegMax-1:0]                     sell;
    logic [LegMax-1:0][PriceBits-1:0]      price;
    groups_t                               groups;
  } stage_t;

  logic [CommitOffset:1] stage_valid_q;
  stage_t stage_q[1:CommitOffset];
  stage_t issue_stage;

  assign issue_stage.group = iss_group;
  assign issue_stage.legs = iss_legs;
  assign issue_stage.instrument = leg_instrument_i;
  assign issue_stage.sell = leg_sell_i;
  assign issue_stage.price = leg_price_i;
  assign issue_stage.groups = groups_seen_q[account_i];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stage_valid_q <= '0;
    else stage_valid_q <= {stage_valid_q[CommitOffset-1:1], iss_valid_i};
  end

  always_ff @(posedge clk) begin
    stage_q[1] <= issue_stage;
    for (int stage = 2; stage <= CommitOffset; stage++) stage_q[stage] <= stage_q[stage-1];
  end

  // Self-trade terms in I + 2, as the serializer presents them
  stage_t stp_stage;

  assign stp_stage = stage_q[PosIssueOffset];
  assign stp_valid = stage_valid_q[PosIssueOffset];

  always_comb begin
    stp = '0;
    stp.valid = stp_stage.legs;
    for (int leg = 0; leg < LegMax; leg++) begin
      stp.legs[leg].instrument = InstrWidth'(stp_stage.instrument[leg]);
      stp.legs[leg].sell = stp_stage.sell[leg];
      stp.legs[leg].price = PriceWidth'(stp_stage.price[leg]);
    end
    stp.crossed = stp_stage.group && fv_stp_legs_cross(stp);
  end

  // Commit in I + 9, accepted when no unit rejects
  stage_t commit_stage;

  assign commit_stage  = stage_q[CommitOffset];
  assign commit_valid  = stage_valid_q[CommitOffset];
  assign commit_accept = commit_valid && !other_fail_i && reason == RSN_NONE;

  // Reference pool: the references that accepted commits made and no removal has taken
  count_t [Instruments-1:0][StpSlots-1:0] pool_q;
  fv_stp_tag_t [Instruments-1:0][StpSlots-1:0] tag_q;
  count_t [Instruments-1:0][StpSlots-1:0] added;
  count_t [Instruments-1:0][StpSlots-1:0] added_q;
  count_t [Instruments-1:0][StpSlots-1:0] removed;
  fv_stp_tag_t [LegMax-1:0] leg_tag;
  logic [LegMax-1:0][InstrumentBits-1:0] leg_instrument;
  logic [LegMax-1:0][SlotBits-1:0] leg_slot;
  logic [LegMax-1:0] leg_made;

  always_comb begin
    added = '0;
    for (int leg = 0; leg < LegMax; leg++) begin
      leg_tag[leg].group = commit_stage.groups.group;
      leg_tag[leg].sell = commit_stage.sell[leg];
      leg_tag[leg].price = commit_stage.price[leg];
      leg_instrument[leg] = commit_stage.instrument[leg];
      leg_slot[leg] = SlotBits'(fv_stp_slot(commit.legs[leg].bank, commit.legs[leg].slot));
      leg_made[leg] = commit_accept && commit.legs[leg].held;
      if (leg_made[leg]) added[leg_instrument[leg]][leg_slot[leg]] += 1'b1;
    end

    removed = '0;
    for (int bank = 0; bank < StpBanks; bank++) begin
      for (int slot = 0; slot < StpBankSlots; slot++) begin
        removed[rel_instrument_i[bank]][bank*StpBankSlots+slot] =
            rel_valid_i ? count_t'(rel_amount_i[bank][slot]) : '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_q  <= Warm ? start_pool_i : '0;
      tag_q   <= Warm ? start_tag_i : '0;
      added_q <= '0;
    end else begin
      for (int instrument = 0; instrument < Instruments; instrument++) begin
        for (int slot = 0; slot < StpSlots; slot++) begin
          pool_q[instrument][slot] <= pool_q[instrument][slot] + added[instrument][slot] -
              removed[instrument][slot];
        end
      end
      for (int leg = 0; leg < LegMax; leg++) begin
        if (leg_made[leg]) tag_q[leg_instrument[leg]][leg_slot[leg]] <= leg_tag[leg];
      end
      added_q <= added;
    end
  end

  // A report removes only references of its own entry, made by a commit at least two
  // cycles before its result, at most two from one slot. The removal is valid only for a
  // report that removes a reference.
  logic rel_ok;

  always_comb begin
    rel_ok = !rel_valid_i || rel_amount_i != '0;
    for (int bank = 0; bank < StpBanks; bank++) begin
      for (int slot = 0; slot < StpBankSlots; slot++) begin
        int unsigned level_slot;
        level_slot = bank * StpBankSlots + slot;
        rel_ok &= rel_amount_i[bank][slot] <= 2'd2;
        rel_ok &= !rel_valid_i || count_t'(rel_amount_i[bank][slot]) <=
            pool_q[rel_instrument_i[bank]][level_slot] -
            added_q[rel_instrument_i[bank]][level_slot];
      end
    end
  end

  m_rel :
  assume property (@(posedge clk) rel_ok);

  // The open-order table holds at most two references per slot, which the table full
  // reject keeps. Other units reject a commit that would pass that count.
  logic full;

  always_comb begin
    full = 1'b0;
    for (int leg = 0; leg < LegMax; leg++) begin
      full |= commit.legs[leg].held && 32'(pool_q[leg_instrument[leg]][leg_slot[leg]]) >=
          CountMax - 1;
    end
  end

  m_full :
  assume property (@(posedge clk) !(commit_valid && full) || other_fail_i);

  // One staged read at a time, as the held write response of the register block keeps it
  logic snap_busy_q;
  logic [$clog2(SnapBound+1)-1:0] snap_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_busy_q <= 1'b0;
      snap_age_q  <= '0;
    end else if (snap_valid_i) begin
      snap_busy_q <= 1'b1;
      snap_age_q  <= '0;
    end else if (snap_valid) begin
      snap_busy_q <= 1'b0;
    end else if (snap_busy_q && 32'(snap_age_q) < SnapBound) begin
      snap_age_q <= snap_age_q + 1'b1;
    end
  end

  m_snap :
  assume property (@(posedge clk) !snap_valid_i || !snap_busy_q);

  // Removals of the last cycles, which the commit of this cycle does not see yet
  typedef count_t [Instruments-1:0][StpSlots-1:0] counts_t;

  counts_t removed_q[1:Hidden];
  counts_t added_hist_q[1:SnapCommitHidden];
  counts_t view;
  counts_t stored;
  counts_t snap_view;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int age = 1; age <= Hidden; age++) removed_q[age] <= '0;
      for (int age = 1; age <= SnapCommitHidden; age++) added_hist_q[age] <= '0;
    end else begin
      removed_q[1] <= removed;
      for (int age = 2; age <= Hidden; age++) removed_q[age] <= removed_q[age-1];
      added_hist_q[1] <= added;
      for (int age = 2; age <= SnapCommitHidden; age++) added_hist_q[age] <= added_hist_q[age-1];
    end
  end

  always_comb begin
    view = pool_q;
    stored = pool_q;
    snap_view = pool_q;
    for (int age = 1; age <= Hidden; age++) begin
      for (int instrument = 0; instrument < Instruments; instrument++) begin
        for (int slot = 0; slot < StpSlots; slot++) begin
          view[instrument][slot] += removed_q[age][instrument][slot];
          if (age <= FvStpStoreLag) stored[instrument][slot] += removed_q[age][instrument][slot];
          if (age <= SnapRelHidden) snap_view[instrument][slot] += removed_q[age][instrument][slot];
        end
      end
    end
    for (int age = 1; age <= SnapCommitHidden; age++) begin
      for (int instrument = 0; instrument < Instruments; instrument++) begin
        for (int slot = 0; slot < StpSlots; slot++) begin
          snap_view[instrument][slot] -= added_hist_q[age][instrument][slot];
        end
      end
    end
  end

  // Check of the committing unit against the levels it sees
  function automatic logic tag_cross(input fv_stp_tag_t level, input logic sell,
                                     input logic [PriceBits-1:0] price);
    return level.sell != sell && (sell ? level.price >= price : price >= level.price);
  endfunction

  logic expect_cross;
  logic expect_full;
  logic [LegMax-1:0] expect_held;
  logic [LegMax-1:0][SlotBits-1:0] expect_slot;
  logic [ReasonWidth-1:0] expect_reason;

  always_comb begin
    groups_t groups;
    groups = commit_stage.groups;
    expect_cross = commit_stage.group && fv_stp_legs_cross(stp_of(commit_stage));
    expect_full = 1'b0;
    expect_held = '0;
    expect_slot = '0;
    for (int leg = 0; leg < LegMax; leg++) begin
      if (commit_stage.legs[leg]) begin
        for (int slot = 0; slot < StpSlots; slot++) begin
          fv_stp_tag_t level_tag;
          level_tag = tag_q[commit_stage.instrument[leg]][slot];
          if (view[commit_stage.instrument[leg]][slot] != '0 && tag_cross(
                  level_tag, commit_stage.sell[leg], commit_stage.price[leg]
              ) && ((groups.group != '0 && level_tag.group == groups.group) ||
                    (groups.previous != '0 && level_tag.group == groups.previous))) begin
            expect_cross = 1'b1;
          end
        end
        if (groups.group != '0) begin
          placed_t placed;
          placed = place(
            view[commit_stage.instrument[leg]],
            tag_q[commit_stage.instrument[leg]],
            leg_tag[leg],
            commit_stage.group,
            leg
          );
          expect_held[leg] = 1'b1;
          expect_slot[leg] = placed[SlotBits-1:0];
          expect_full |= !placed[SlotBits];
        end
      end
    end
    if (groups.group == '0 && groups.previous == '0) expect_cross = 1'b0;
    expect_reason = expect_cross ? RSN_SELF_TRADE : (expect_full ? RSN_STP_LEVELS : RSN_NONE);
  end

  // Self-trade terms of a stage, as the lane part forms them
  function automatic stp_lane_t stp_of(input stage_t stage);
    stp_lane_t lane;
    lane = '0;
    lane.valid = stage.legs;
    for (int leg = 0; leg < LegMax; leg++) begin
      lane.legs[leg].instrument = InstrWidth'(stage.instrument[leg]);
      lane.legs[leg].sell = stage.sell[leg];
      lane.legs[leg].price = PriceWidth'(stage.price[leg]);
    end
    return lane;
  endfunction

  // Slot of a reference by the rules of the level table
  function automatic placed_t place(input count_t [StpSlots-1:0] counts,
                                    input fv_stp_tag_t [StpSlots-1:0] tags, input fv_stp_tag_t tag,
                                    input logic group, input int unsigned leg);
    logic found;
    logic [SlotBits-1:0] chosen;
    int unsigned best_free;
    found  = 1'b0;
    chosen = '0;

    // Join the lowest live slot with the tag, in the leg's bank for a group
    for (int slot = StpSlots - 1; slot >= 0; slot--) begin
      if (counts[slot] != '0 && tags[slot] == tag &&
          (!group || slot / StpBankSlots == int'(leg))) begin
        found  = 1'b1;
        chosen = SlotBits'(slot);
      end
    end
    if (found) return {1'b1, chosen};

    // Claim the lowest free slot of the leg's bank, or of the bank with the most free
    // slots, the highest bank on ties
    best_free = 0;
    for (int bank = 0; bank < StpBanks; bank++) begin
      int unsigned free;
      free = 0;
      for (int slot = 0; slot < StpBankSlots; slot++) begin
        if (counts[bank*StpBankSlots+slot] == '0) free++;
      end
      if (free != 0 && (group ? bank == int'(leg) : free >= best_free)) begin
        best_free = free;
        found = 1'b1;
        for (int slot = StpBankSlots - 1; slot >= 0; slot--) begin
          if (counts[bank*StpBankSlots+slot] == '0) begin
            chosen = SlotBits'(bank * StpBankSlots + slot);
          end
        end
      end
    end
    return {found, chosen};
  endfunction

  // Pool rows as level slots
  stp_level_t [Instruments-1:0][StpSlots-1:0] pool_level;

  always_comb begin
    for (int instrument = 0; instrument < Instruments; instrument++) begin
      for (int slot = 0; slot < StpSlots; slot++) begin
        pool_level[instrument][slot].group = StpGroupWidthMax'(tag_q[instrument][slot].group);
        pool_level[instrument][slot].sell  = tag_q[instrument][slot].sell;
        pool_level[instrument][slot].price = PriceWidth'(tag_q[instrument][slot].price);
        pool_level[instrument][slot].live  = StpCountWidthMax'(pool_q[instrument][slot]);
      end
    end
  end

  // Warm start. Until the clear is done, the table holds the pool, the account table
  // holds the groups in force, and the pool is one that commits and removals can leave:
  // no crossing, counts below the full bound, a group on every live slot and no tag live
  // twice in one bank.
  logic init_seen_q;
  logic warm_start;
  logic warm_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) init_seen_q <= 1'b0;
    else if (init_done) init_seen_q <= 1'b1;
  end

  assign warm_start = Warm && !init_seen_q;

  always_comb begin
    warm_ok = 1'b1;
    for (int account = 0; account < Accounts; account++) begin
      warm_ok &= design_groups[account] ==
          {StpGroupWidthMax'(groups_seen_q[account].group),
           StpGroupWidthMax'(groups_seen_q[account].previous)};
    end
    for (int instrument = 0; instrument < Instruments; instrument++) begin
      warm_ok &= !fv_stp_row_cross(pool_level[instrument]);
      for (int slot = 0; slot < StpSlots; slot++) begin
        warm_ok &= 32'(pool_q[instrument][slot]) < CountMax;
        warm_ok &= level[instrument][slot].live == StpCountWidthMax'(pool_q[instrument][slot]);
        if (pool_q[instrument][slot] != '0) begin
          warm_ok &= tag_q[instrument][slot].group != '0;
          warm_ok &= level[instrument][slot].group == pool_level[instrument][slot].group &&
              level[instrument][slot].sell == pool_level[instrument][slot].sell &&
              level[instrument][slot].price == pool_level[instrument][slot].price;
        end
        for (int other = slot + 1; other < StpSlots; other++) begin
          if (other / StpBankSlots == slot / StpBankSlots && pool_q[instrument][slot] != '0 &&
              pool_q[instrument][other] != '0) begin
            warm_ok &= tag_q[instrument][slot] != tag_q[instrument][other];
          end
        end
      end
    end
  end

  m_warm :
  assume property (@(posedge clk) disable iff (!rst_n) !warm_start || warm_ok);

  // Snapshot expected in W from the levels that its cycle counts
  logic [InstrumentBits:0] snap_instrument_q;
  stp_snap_rsp_t snap_expect;

  always_ff @(posedge clk) begin
    if (snap_valid_i) snap_instrument_q <= snap_instrument_i;
  end

  always_comb begin
    snap_expect = '0;
    for (int slot = 0; slot < StpSlots; slot++) begin
      if (32'(snap_instrument_q) < Instruments &&
          snap_view[snap_instrument_q[InstrumentBits-1:0]][slot] != '0) begin
        snap_expect.slots[slot] = pool_level[snap_instrument_q[InstrumentBits-1:0]][slot];
        snap_expect.slots[slot].live =
            StpCountWidthMax'(snap_view[snap_instrument_q[InstrumentBits-1:0]][slot]);
      end
    end
  end

  // Properties

  for (genvar instrument = 0; instrument < Instruments; instrument++) begin : g_instrument
    // No two live levels of one group on the instrument cross, in the design's table and
    // in the references it was given
    a_level_cross :
    assert property (@(posedge clk) disable iff (!rst_n) !init_done || !fv_stp_row_cross(
        level[instrument]
    ));

    a_pool_cross :
    assert property (@(posedge clk) disable iff (!rst_n) !fv_stp_row_cross(pool_level[instrument]));

    for (genvar slot = 0; slot < StpSlots; slot++) begin : g_slot
      // The table's live count is the pool and the removals not yet written, and a live
      // slot keeps the tag of its references
      a_live :
      assert property (@(posedge clk) disable iff (!rst_n)
          !init_done || level[instrument][slot].live == StpCountWidthMax'(stored[instrument][slot]));

      a_tag :
      assert property (@(posedge clk) disable iff (!rst_n)
          !init_done || stored[instrument][slot] == '0 ||
          (level[instrument][slot].group == pool_level[instrument][slot].group &&
           level[instrument][slot].sell == pool_level[instrument][slot].sell &&
           level[instrument][slot].price == pool_level[instrument][slot].price));
    end
  end

  // The account table holds the groups in force
  for (genvar account = 0; account < Accounts; account++) begin : g_account
    a_groups :
    assert property (@(posedge clk) disable iff (!rst_n)
        !init_done || design_groups[account] ==
        {StpGroupWidthMax'(groups_seen_q[account].group),
         StpGroupWidthMax'(groups_seen_q[account].previous)});
  end

  // The reason of every commit is the one its levels give
  a_reason :
  assert property (@(posedge clk) disable iff (!rst_n) !commit_valid || reason == expect_reason);

  for (genvar leg = 0; leg < LegMax; leg++) begin : g_leg
    // Each leg of a unit with a group refers to a level, in its own bank for a group, in
    // the slot the rules choose
    a_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        !commit_valid || reason != RSN_NONE || commit.legs[leg].held == expect_held[leg]);

    a_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        !commit_valid || reason != RSN_NONE || !expect_held[leg] ||
        leg_slot[leg] == expect_slot[leg]);
  end

  // A staged read answers within its bound with the levels its cycle counts
  a_snap_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      !snap_busy_q || snap_valid || 32'(snap_age_q) < SnapBound - 2);

  a_snap_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      !snap_valid || (snap_busy_q && 32'(snap_age_q) >= SnapMin - 1));

  a_snap :
  assert property (@(posedge clk) disable iff (!rst_n) !snap_valid || snap == snap_expect);

  // Reachability

  // A join and a claim of a leg, a slot freed, and each reject
  logic [LegMax-1:0] joined;
  logic [LegMax-1:0] claimed;
  logic freed;

  always_comb begin
    for (int leg = 0; leg < LegMax; leg++) begin
      joined[leg]  = leg_made[leg] && view[leg_instrument[leg]][leg_slot[leg]] != '0;
      claimed[leg] = leg_made[leg] && view[leg_instrument[leg]][leg_slot[leg]] == '0;
    end
    freed = 1'b0;
    for (int instrument = 0; instrument < Instruments; instrument++) begin
      for (int slot = 0; slot < StpSlots; slot++) begin
        freed |= removed[instrument][slot] != '0 &&
            pool_q[instrument][slot] == removed[instrument][slot];
      end
    end
  end

  c_join :
  cover property (@(posedge clk) disable iff (!rst_n) |joined);

  c_claim :
  cover property (@(posedge clk) disable iff (!rst_n) |claimed);

  c_group_join :
  cover property (@(posedge clk) disable iff (!rst_n) commit_stage.group && joined[1]);

  c_free :
  cover property (@(posedge clk) disable iff (!rst_n) freed);

  c_self_trade :
  cover property (@(posedge clk) disable iff (!rst_n) commit_valid && reason == RSN_SELF_TRADE);

  c_previous :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_valid && reason == RSN_SELF_TRADE && !commit_stage.group &&
      commit_stage.groups.group != commit_stage.groups.previous &&
      commit_stage.groups.previous != '0);

  c_legs_cross :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_valid && reason == RSN_SELF_TRADE && expect_cross &&
      fv_stp_legs_cross(
      stp_of(commit_stage)
  ));

  c_levels :
  cover property (@(posedge clk) disable iff (!rst_n) commit_valid && reason == RSN_STP_LEVELS);

  c_snap :
  cover property (@(posedge clk) disable iff (!rst_n) snap_valid && snap.slots != '0);

  // From a warm start: a removal seen in the table, removals of one row and bank in the
  // cycle after and two cycles after another, and a commit on a slot whose removal is
  // being written
  if (Warm) begin : g_warm_cover
    localparam int unsigned Landed = FvStpStoreLag + 1;

    logic [Hidden:1][Instruments-1:0][StpBanks-1:0] bank_removed;
    logic landed;
    logic forward_write;
    logic forward_written;
    logic meet;

    always_comb begin
      for (int age = 1; age <= Hidden; age++) begin
        for (int instrument = 0; instrument < Instruments; instrument++) begin
          for (int bank = 0; bank < StpBanks; bank++) begin
            bank_removed[age][instrument][bank] = 1'b0;
            for (int slot = 0; slot < StpBankSlots; slot++) begin
              bank_removed[age][instrument][bank] |=
                  removed_q[age][instrument][bank*StpBankSlots+slot] != '0;
            end
          end
        end
      end
      landed = bank_removed[Landed] != '0;
      forward_write = (bank_removed[Landed] & bank_removed[Landed+1]) != '0;
      forward_written = (bank_removed[Landed] & bank_removed[Landed+2]) != '0;
      meet = 1'b0;
      for (int leg = 0; leg < LegMax; leg++) begin
        meet |= leg_made[leg] && removed_q[FvStpStoreLag][leg_instrument[leg]][leg_slot[leg]] != '0;
      end
    end

    c_landed :
    cover property (@(posedge clk) disable iff (!rst_n) landed);

    c_forward_write :
    cover property (@(posedge clk) disable iff (!rst_n) forward_write);

    c_forward_written :
    cover property (@(posedge clk) disable iff (!rst_n) forward_written);

    c_meet :
    cover property (@(posedge clk) disable iff (!rst_n) meet);
  end

endmodule
