// Self-trade level order stream

module mrg_stp_ord
  import mrg_pkg::*;
#(
    parameter mrg_cfg_t CFG = CFG_SMALL,
    parameter type iss_t = ord_iss_t,
    parameter type grp_iss_t = mrg_pkg::grp_iss_t,
    parameter type stp_lane_t = mrg_pkg::stp_lane_t,
    parameter type stp_commit_t = mrg_pkg::stp_commit_t,
    localparam int unsigned AddrWidth = (CFG.instruments > 1) ? $clog2(CFG.instruments) : 1,
    localparam int unsigned AcctAddrWidth = (CFG.accounts > 1) ? $clog2(CFG.accounts) : 1,
    localparam int unsigned GroupWidth = (CFG.stp_groups > 1) ? $clog2(CFG.stp_groups) : 1,
    localparam int unsigned LiveWidth = $clog2(CFG.oid_sets * OidWays * OidBanks) + 2,
    localparam int unsigned SlotWidth = GroupWidth + 1 + PriceWidth + LiveWidth
) (
    input logic clk,
    // The assertions also read the reset in their disable condition.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // Table clear, read only by the checks
    // verilator lint_off UNUSEDSIGNAL
    input logic                 init_valid_i,
    input logic [AddrWidth-1:0] init_addr_i,
    // verilator lint_on UNUSEDSIGNAL

    // Order stream
    input  logic                          iss_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the kind and account of the issue, the group flag and the low
    // bits of each instrument are used here.
    input  iss_t                          iss_i,
    input  grp_iss_t                      grp_iss_i,
    input  logic                          stp_valid_i,
    input  stp_lane_t                     stp_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic        [ReasonWidth-1:0] reason_o,
    output stp_commit_t                   commit_o,
    input  logic                          commit_valid_i,
    input  logic                          commit_accept_i,

    // Account groups, read at issue
    output logic                     acct_rd_en_o,
    output logic [AcctAddrWidth-1:0] acct_rd_addr_o,
    input  logic [ 2*GroupWidth-1:0] acct_rd_i,

    // Order copies. Copy k of every bank is read at the instrument of leg k.
    output logic [LegMax-1:0]                                                 rd_en_o,
    output logic [LegMax-1:0][AddrWidth-1:0]                                  rd_addr_o,
    input  logic [LegMax-1:0][ StpBanks-1:0][StpBankSlots-1:0][SlotWidth-1:0] order_rd_i,
    input  logic [LegMax-1:0][ StpBanks-1:0][StpBankSlots-1:0][LiveWidth-1:0] removed_rd_i,

    // Order half write of one slot per bank, to every copy
    output logic [StpBanks-1:0]                   wr_en_o,
    output logic [StpBanks-1:0][   AddrWidth-1:0] wr_addr_o,
    output logic [StpBanks-1:0][StpSlotWidth-1:0] wr_slot_o,
    output logic [StpBanks-1:0][   SlotWidth-1:0] wr_data_o
);

  // Stages, in cycles after issue
  localparam int unsigned StageRead = PosIssueOffset;
  localparam int unsigned StageData = StageRead + 1;
  localparam int unsigned StageLast = CommitOffset - 1;
  localparam int unsigned StageCommit = CommitOffset;

  // Rows that a commit can write: leg 0 in every bank, and leg j in bank j
  localparam int unsigned PlaceRows = StpBanks + LegMax - 1;
  localparam int unsigned Outcomes = 2;
  localparam int unsigned Rejected = 0;
  localparam int unsigned Accepted = 1;

  typedef logic [LiveWidth-1:0] count_t;
  typedef logic [PriceWidth-1:0] price_t;
  typedef logic [GroupWidth-1:0] group_t;

  typedef struct packed {
    group_t group;
    logic   sell;
    price_t price;
  } tag_t;

  typedef struct packed {
    tag_t   tag;
    count_t added;
  } slot_t;

  // Legs and groups of a unit along the pipeline
  typedef struct packed {
    logic                             multi;
    logic                             crossing;
    group_t                           group;
    group_t                           previous;
    logic [LegMax-1:0]                sell;
    price_t [LegMax-1:0]              price;
    logic [LegMax-1:0][AddrWidth-1:0] instrument;
  } unit_t;

  // What a unit knows of its rows. Every slot of every row gives a blocking
  // flag, and the rows it may write give live, tag match and added count.
  typedef struct packed {
    logic [LegMax-1:0][StpBanks-1:0][StpBankSlots-1:0] blocks;
    logic [PlaceRows-1:0][StpBankSlots-1:0]            live;
    logic [PlaceRows-1:0][StpBankSlots-1:0]            same;
    count_t [PlaceRows-1:0][StpBankSlots-1:0]          added;
  } view_t;

  // Slot written in each bank by one commit
  typedef struct packed {
    logic [StpBanks-1:0]                   valid;
    logic [StpBanks-1:0][AddrWidth-1:0]    instrument;
    logic [StpBanks-1:0][StpSlotWidth-1:0] slot;
    tag_t [StpBanks-1:0]                   tag;
    count_t [StpBanks-1:0]                 added;
  } write_t;

  // Decision of one outcome of the commit before
  typedef struct packed {
    logic [ReasonWidth-1:0] reason;
    stp_ref_t [LegMax-1:0]  refs;
    logic [LegMax-1:0]      same;
    logic [LegMax-1:0]      full;
    count_t [LegMax-1:0]    next;
  } decision_t;

  // Leg and bank of a row that a commit can write
  function automatic int unsigned place_leg(input int unsigned row);
    return (row < StpBanks) ? 0 : row - StpBanks + 1;
  endfunction

  function automatic int unsigned place_bank(input int unsigned row);
    return (row < StpBanks) ? row : row - StpBanks + 1;
  endfunction

  // Own row of leg j of a group
  function automatic int unsigned own_row(input int unsigned leg);
    return (leg == 0) ? 0 : StpBanks + leg - 1;
  endfunction

  // The helpers below take the whole unit and read a few of its fields.
  // verilator lint_off UNUSEDSIGNAL

  // Tag of leg k in the unit's group
  function automatic tag_t leg_tag(input unit_t unit, input int unsigned leg);
    tag_t tag;
    tag.group = unit.group;
    tag.sell  = unit.sell[leg];
    tag.price = unit.price[leg];
    return tag;
  endfunction

  // A live level of the group or the previous group on the other side that
  // the leg's price reaches
  function automatic logic crosses(input tag_t level, input unit_t unit, input int unsigned leg);
    logic in_group;
    logic reached;
    in_group = (unit.group != '0 && level.group == unit.group) ||
        (unit.previous != '0 && level.group == unit.previous);
    reached = unit.sell[leg] ? (level.price >= unit.price[leg]) : (level.price <= unit.price[leg]);
    return in_group && level.sell != unit.sell[leg] && reached;
  endfunction

  // Take one commit's writes into a view. A written slot is live for every
  // younger unit, because its new reference cannot be removed before the
  // younger unit's read.
  function automatic view_t forward(input view_t view, input write_t write, input unit_t unit,
                                    input logic [LegMax-1:0] on);
    view_t next;
    logic [LegMax-1:0][StpBanks-1:0] row_hit;
    next = view;
    for (int leg = 0; leg < LegMax; leg++) begin
      for (int bank = 0; bank < StpBanks; bank++) begin
        row_hit[leg][bank] = on[leg] && write.valid[bank] &&
            write.instrument[bank] == unit.instrument[leg];
        for (int slot = 0; slot < StpBankSlots; slot++) begin
          if (row_hit[leg][bank] && write.slot[bank] == StpSlotWidth'(slot)) begin
            next.blocks[leg][bank][slot] = crosses(write.tag[bank], unit, leg);
          end
        end
      end
    end
    for (int row = 0; row < PlaceRows; row++) begin
      for (int slot = 0; slot < StpBankSlots; slot++) begin
        if (row_hit[place_leg(
                row
            )][place_bank(
                row
            )] && write.slot[place_bank(
                row
            )] == StpSlotWidth'(slot)) begin
          next.live[row][slot]  = 1'b1;
          next.same[row][slot]  = write.tag[place_bank(row)] == leg_tag(unit, place_leg(row));
          next.added[row][slot] = write.added[place_bank(row)];
        end
      end
    end
    return next;
  endfunction

  // Lowest slot of a row with a flag set, 0 when none is
  function automatic logic [StpSlotWidth-1:0] lowest(input logic [StpBankSlots-1:0] flags);
    return (!flags[0] && flags[1]) ? StpSlotWidth'(1) : StpSlotWidth'(0);
  endfunction

  // Check and slot choice of a unit from its view
  function automatic decision_t decide(input view_t view, input unit_t unit,
                                       input logic [LegMax-1:0] on);
    decision_t result;
    logic self_trade;
    logic [LegMax-1:0] found;
    logic [StpBanks-1:0][StpBankSlots-1:0] free;
    logic [StpBanks-1:0][1:0] free_count;
    int unsigned best;
    int unsigned row;

    free = '0;
    free_count = '0;
    best = 0;
    row = 0;

    // Crossing levels and legs of the group that cross each other
    self_trade = unit.crossing && (unit.group != '0 || unit.previous != '0);
    for (int leg = 0; leg < LegMax; leg++) begin
      if (on[leg] && view.blocks[leg] != '0) self_trade = 1'b1;
    end

    // Join or claim per leg
    result.same = '0;
    found = '0;
    for (int leg = 0; leg < LegMax; leg++) begin
      result.refs[leg] = '0;
      result.next[leg] = '0;
    end
    if (!unit.multi) begin
      for (int bank = 0; bank < StpBanks; bank++) begin
        free[bank] = ~view.live[bank];
        free_count[bank] = 2'(free[bank][0]) + 2'(free[bank][1]);
      end
      best = StpBanks - 1;
      for (int bank = StpBanks - 2; bank >= 0; bank--) begin
        if (free_count[bank] > free_count[best]) best = bank;
      end
      for (int bank = StpBanks - 1; bank >= 0; bank--) begin
        for (int slot = StpBankSlots - 1; slot >= 0; slot--) begin
          if (view.same[bank][slot]) begin
            result.same[0] = 1'b1;
            result.refs[0].bank = StpBankWidth'(bank);
            result.refs[0].slot = StpSlotWidth'(slot);
          end
        end
      end
      found[0] = result.same[0] || free_count[best] != '0;
      if (!result.same[0]) begin
        result.refs[0].bank = StpBankWidth'(best);
        result.refs[0].slot = lowest(free[best]);
      end
      row = int'(result.refs[0].bank);
      result.next[0] = view.added[row][result.refs[0].slot] + count_t'(1);
    end else begin
      for (int leg = 0; leg < LegMax; leg++) begin
        row = own_row(leg);
        result.same[leg] = view.same[row] != '0;
        found[leg] = result.same[leg] || view.live[row] != '1;
        result.refs[leg].bank = StpBankWidth'(leg);
        result.refs[leg].slot = result.same[leg] ? lowest(view.same[row]) : lowest(~view.live[row]);
        result.next[leg] = view.added[row][result.refs[leg].slot] + count_t'(1);
      end
    end

    // References only for legs of a unit in a group
    for (int leg = 0; leg < LegMax; leg++) begin
      result.refs[leg].held = on[leg] && unit.group != '0 && found[leg];
      result.full[leg] = on[leg] && unit.group != '0 && !found[leg];
    end

    if (self_trade) result.reason = RSN_SELF_TRADE;
    else if (result.full != '0) result.reason = RSN_STP_LEVELS;
    else result.reason = RSN_NONE;
    return result;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Pipeline control
  logic [StageCommit:1] valid_q;
  ord_kind_e kind_q[1:StageRead];
  logic [StageRead:1] multi_q;
  group_t group_q;
  group_t previous_q;
  logic unit_new;
  logic unit_replace;

  // Legs and views along the pipeline
  logic [LegMax-1:0] on_rd;
  unit_t unit_rd;
  logic [LegMax-1:0] on_q[StageData:StageCommit];
  unit_t unit_q[StageData:StageCommit];
  view_t view_read;
  view_t view_data;
  view_t view_q[StageData+1:StageLast];
  view_t view_last[Outcomes];
  decision_t decision_last[Outcomes];
  decision_t decision_q[Outcomes];

  // Commit stage
  logic commit;
  logic last_accept_q;
  decision_t decision;
  write_t write_now;
  logic [StpBanks-1:0] last_valid_q;
  write_t last_write_q;
  write_t last_write;

  // Shift control along the pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[StageCommit-1:1], iss_valid_i};
    end
  end

  always_ff @(posedge clk) begin
    kind_q[1]  <= iss_i.kind;
    multi_q[1] <= grp_iss_i.group;
    for (int stage = 1; stage < StageRead; stage++) begin
      kind_q[stage+1]  <= kind_q[stage];
      multi_q[stage+1] <= multi_q[stage];
    end
  end

  // Read the account groups at issue, in force for I >= W + 3
  assign acct_rd_en_o   = iss_valid_i;
  assign acct_rd_addr_o = AcctAddrWidth'(iss_i.account);

  always_ff @(posedge clk) begin
    {group_q, previous_q} <= acct_rd_i;
  end

  // Pick the legs of the unit at the read stage. A new order or replace is
  // leg 0, and only a group has the others.
  assign unit_new = valid_q[StageRead] && kind_q[StageRead] == KIND_NEW;
  assign unit_replace = valid_q[StageRead] && kind_q[StageRead] == KIND_REPLACE &&
      !multi_q[StageRead];

  for (genvar leg = 0; leg < LegMax; leg++) begin : g_read
    if (leg == 0) begin : g_first
      assign on_rd[leg] = stp_valid_i && stp_i.valid[leg] && (unit_new || unit_replace);
    end else begin : g_other
      assign on_rd[leg] = stp_valid_i && stp_i.valid[leg] && unit_new && multi_q[StageRead];
    end
    assign rd_en_o[leg]   = on_rd[leg];
    assign rd_addr_o[leg] = AddrWidth'(stp_i.legs[leg].instrument);
  end

  always_comb begin
    unit_rd.multi = multi_q[StageRead];
    unit_rd.crossing = stp_valid_i && stp_i.crossed && unit_new && multi_q[StageRead];
    unit_rd.group = group_q;
    unit_rd.previous = previous_q;
    for (int leg = 0; leg < LegMax; leg++) begin
      unit_rd.sell[leg] = stp_i.legs[leg].sell;
      unit_rd.price[leg] = PriceWidth'(stp_i.legs[leg].price);
      unit_rd.instrument[leg] = AddrWidth'(stp_i.legs[leg].instrument);
    end
  end

  // Carry the legs along. The leg flags are reset with the stage valid
  // bits, so that no reason or reference follows a reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = StageData; stage <= StageCommit; stage++) begin
        on_q[stage] <= '0;
      end
    end else begin
      on_q[StageData] <= on_rd;
      for (int stage = StageData; stage < StageCommit; stage++) begin
        on_q[stage+1] <= on_q[stage];
      end
    end
  end

  always_ff @(posedge clk) begin
    unit_q[StageData] <= unit_rd;
    for (int stage = StageData; stage < StageCommit; stage++) begin
      unit_q[stage+1] <= unit_q[stage];
    end
  end

  // Form the view from the rows read. Live is an equality of the two counts,
  // so only the price compare is a carry chain after the read.
  always_comb begin
    for (int leg = 0; leg < LegMax; leg++) begin
      for (int bank = 0; bank < StpBanks; bank++) begin
        for (int slot = 0; slot < StpBankSlots; slot++) begin
          slot_t word;
          word = slot_t'(order_rd_i[leg][bank][slot]);
          view_read.blocks[leg][bank][slot] = on_q[StageData][leg] &&
              word.added != removed_rd_i[leg][bank][slot] &&
              crosses(word.tag, unit_q[StageData], leg);
        end
      end
    end
    for (int row = 0; row < PlaceRows; row++) begin
      for (int slot = 0; slot < StpBankSlots; slot++) begin
        slot_t word;
        logic  live;
        word = slot_t'(order_rd_i[place_leg(row)][place_bank(row)][slot]);
        live = on_q[StageData][place_leg(row)] &&
            word.added != removed_rd_i[place_leg(row)][place_bank(row)][slot];
        view_read.live[row][slot] = live;
        view_read.same[row][slot] = live && word.tag == leg_tag(unit_q[StageData], place_leg(row));
        view_read.added[row][slot] = on_q[StageData][place_leg(row)] ? word.added : '0;
      end
    end
  end

  // The read missed the commit of the cycle before, kept with its accept
  assign view_data = forward(view_read, last_write, unit_q[StageData], on_q[StageData]);

  // Forward the commit of each cycle to every younger unit up to StageLast - 1.
  // The accept only selects the register input.
  always_ff @(posedge clk) begin
    view_q[StageData+1] <= commit ? forward(
        view_data, write_now, unit_q[StageData], on_q[StageData]
    ) : view_data;
    for (int stage = StageData + 1; stage < StageLast; stage++) begin
      view_q[stage+1] <= commit ? forward(view_q[stage], write_now, unit_q[stage], on_q[stage]) :
          view_q[stage];
    end
  end

  // Decide both outcomes of the commit of the cycle before, so that the
  // commit only selects between two registered decisions
  assign view_last[Rejected] = view_q[StageLast];
  assign view_last[Accepted] = forward(
      view_q[StageLast], write_now, unit_q[StageLast], on_q[StageLast]
  );

  for (genvar outcome = 0; outcome < Outcomes; outcome++) begin : g_outcome
    assign decision_last[outcome] = decide(view_last[outcome], unit_q[StageLast], on_q[StageLast]);
  end

  always_ff @(posedge clk) begin
    decision_q <= decision_last;
  end

  // Select by the accept of the cycle before
  assign commit = commit_valid_i && commit_accept_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_accept_q <= 1'b0;
    end else begin
      last_accept_q <= commit;
    end
  end

  assign decision = last_accept_q ? decision_q[Accepted] : decision_q[Rejected];
  assign reason_o = valid_q[StageCommit] ? decision.reason : RSN_NONE;

  for (genvar leg = 0; leg < LegMax; leg++) begin : g_commit
    assign commit_o.legs[leg].held = on_q[StageCommit][leg] && decision.refs[leg].held;
    assign commit_o.legs[leg].bank = decision.refs[leg].bank;
    assign commit_o.legs[leg].slot = decision.refs[leg].slot;
  end

  // Slot written in each bank if accepted: leg j of a group in bank j, or
  // the single order's leg 0 in the bank it chose
  always_comb begin
    for (int bank = 0; bank < StpBanks; bank++) begin
      int unsigned writer;
      writer = unit_q[StageCommit].multi ? bank : 0;
      write_now.valid[bank] = commit_o.legs[writer].held &&
          (unit_q[StageCommit].multi || commit_o.legs[0].bank == StpBankWidth'(bank));
      write_now.instrument[bank] = unit_q[StageCommit].instrument[writer];
      write_now.slot[bank] = commit_o.legs[writer].slot;
      write_now.tag[bank] = leg_tag(unit_q[StageCommit], writer);
      write_now.added[bank] = decision.next[writer];
    end
  end

  for (genvar bank = 0; bank < StpBanks; bank++) begin : g_write
    slot_t word;
    assign word.tag = write_now.tag[bank];
    assign word.added = write_now.added[bank];
    assign wr_en_o[bank] = commit && write_now.valid[bank];
    assign wr_addr_o[bank] = write_now.instrument[bank];
    assign wr_slot_o[bank] = write_now.slot[bank];
    assign wr_data_o[bank] = SlotWidth'(word);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= '0;
    end else begin
      last_valid_q <= wr_en_o;
    end
  end

  always_ff @(posedge clk) begin
    last_write_q <= write_now;
  end

  always_comb begin
    last_write = last_write_q;
    last_write.valid = last_valid_q;
  end

  // Stage order
  if (StageData > StageLast || CommitOffset != StageLast + 1) begin : g_stage_check
    $error("mrg_stp_ord: stages out of order");
  end

`ifndef SYNTHESIS
  slot_t shadow_q[CFG.instruments][StpBanks][StpBankSlots];
  count_t removed_q[StageData+1:StageCommit+1][LegMax][StpBanks][StpBankSlots];
  view_t view_check_q[Outcomes];
  view_t view_seen;
  view_t view_expected;
  decision_t decision_expected;
  logic [LegMax-1:0] checked_q;
  logic [LegMax-1:0][AddrWidth-1:0] checked_instrument_q;
  logic commit_q;

  // Track the youngest order half of every slot and the counts each unit read
  always_ff @(posedge clk) begin
    if (init_valid_i) begin
      for (int bank = 0; bank < StpBanks; bank++) begin
        for (int slot = 0; slot < StpBankSlots; slot++) begin
          shadow_q[init_addr_i][bank][slot] <= '0;
        end
      end
    end else begin
      for (int bank = 0; bank < StpBanks; bank++) begin
        if (wr_en_o[bank])
          shadow_q[wr_addr_o[bank]][bank][wr_slot_o[bank]] <= slot_t'(wr_data_o[bank]);
      end
    end
    for (int leg = 0; leg < LegMax; leg++) begin
      for (int bank = 0; bank < StpBanks; bank++) begin
        for (int slot = 0; slot < StpBankSlots; slot++) begin
          removed_q[StageData+1][leg][bank][slot] <= removed_rd_i[leg][bank][slot];
        end
      end
    end
    for (int stage = StageData + 1; stage <= StageCommit; stage++) begin
      removed_q[stage+1] <= removed_q[stage];
    end
    view_check_q <= view_last;
    checked_q <= commit ? (on_q[StageCommit] & {LegMax{valid_q[StageCommit]}}) : '0;
    checked_instrument_q <= unit_q[StageCommit].instrument;
    commit_q <= commit;
  end

  // The view from the youngest order half and the counts read, as the check in
  // the commit must see it
  always_comb begin
    unit_t unit;
    unit = unit_q[StageCommit];
    view_seen = last_accept_q ? view_check_q[Accepted] : view_check_q[Rejected];
    for (int leg = 0; leg < LegMax; leg++) begin
      for (int bank = 0; bank < StpBanks; bank++) begin
        for (int slot = 0; slot < StpBankSlots; slot++) begin
          slot_t word;
          word = shadow_q[unit.instrument[leg]][bank][slot];
          view_expected.blocks[leg][bank][slot] = on_q[StageCommit][leg] &&
              word.added != removed_q[StageCommit][leg][bank][slot] && crosses(word.tag, unit, leg);
        end
      end
    end
    for (int row = 0; row < PlaceRows; row++) begin
      for (int slot = 0; slot < StpBankSlots; slot++) begin
        slot_t word;
        logic  live;
        word = shadow_q[unit.instrument[place_leg(row)]][place_bank(row)][slot];
        live = on_q[StageCommit][place_leg(row)] &&
            word.added != removed_q[StageCommit][place_leg(row)][place_bank(row)][slot];
        view_expected.live[row][slot] = live;
        view_expected.same[row][slot] = live && word.tag == leg_tag(unit, place_leg(row));
        view_expected.added[row][slot] = on_q[StageCommit][place_leg(row)] ? word.added : '0;
      end
    end
    decision_expected = decide(view_expected, unit, on_q[StageCommit]);
  end

  // Forwarding gives the check every earlier commit exactly
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q[StageCommit] |-> view_seen.blocks == view_expected.blocks &&
      view_seen.live == view_expected.live && view_seen.same == view_expected.same &&
      view_seen.added == view_expected.added)
  else $error("mrg_stp_ord: view checked is not the youngest table");

  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q[StageCommit] |-> decision == decision_expected)
  else $error("mrg_stp_ord: decision differs from the youngest table");

  // A commit writes each bank at most once, and references only valid legs
  // of an account in a group
  for (genvar leg = 0; leg < LegMax; leg++) begin : g_leg_check
    assert property (@(posedge clk) disable iff (!rst_n)
        commit_o.legs[leg].held |-> valid_q[StageCommit] && on_q[StageCommit][leg] &&
        unit_q[StageCommit].group != '0)
    else $error("mrg_stp_ord: reference held for leg %0d without a level", leg);

    assert property (@(posedge clk) disable iff (!rst_n)
        commit_o.legs[leg].held && unit_q[StageCommit].multi |->
        commit_o.legs[leg].bank == StpBankWidth'(leg))
    else $error("mrg_stp_ord: leg %0d of a group outside its own bank", leg);

    if (leg > 0) begin : g_single
      assert property (@(posedge clk) disable iff (!rst_n)
          commit_o.legs[leg].held |-> unit_q[StageCommit].multi)
      else $error("mrg_stp_ord: single order holds a reference on leg %0d", leg);
    end
  end

  // After a commit, no two live slots of one group on a row it read cross,
  // with the counts that the unit read
  for (genvar leg = 0; leg < LegMax; leg++) begin : g_cross_check
    logic crossed;

    always_comb begin
      crossed = 1'b0;
      for (int first = 0; first < StpSlots; first++) begin
        for (int second = 0; second < StpSlots; second++) begin
          slot_t a;
          slot_t b;
          logic  live_a;
          logic  live_b;
          a = shadow_q[checked_instrument_q[leg]][first/StpBankSlots][first%StpBankSlots];
          b = shadow_q[checked_instrument_q[leg]][second/StpBankSlots][second%StpBankSlots];
          live_a = a.added != removed_q[StageCommit+1][leg][first/StpBankSlots][first%StpBankSlots];
          live_b = b.added !=
              removed_q[StageCommit+1][leg][second/StpBankSlots][second%StpBankSlots];
          if (live_a && live_b && a.tag.group != '0 && a.tag.group == b.tag.group &&
              !a.tag.sell && b.tag.sell && a.tag.price >= b.tag.price) begin
            crossed = 1'b1;
          end
        end
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) commit_q && checked_q[leg] |-> !crossed)
    else $error("mrg_stp_ord: two live levels of one group cross after a commit");
  end

  // Writes only on accept, and never against a self-trade reason
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_accept_i |-> commit_valid_i && reason_o == RSN_NONE)
  else $error("mrg_stp_ord: accept against a self-trade reject");

  assert property (@(posedge clk) disable iff (!rst_n)
      wr_en_o != '0 |-> commit_valid_i && commit_accept_i && !init_valid_i)
  else $error("mrg_stp_ord: level written without accept");

  // Legs only for new orders, replaces and groups
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q[StageRead] && multi_q[StageRead] |-> kind_q[StageRead] == KIND_NEW)
  else $error("mrg_stp_ord: group issued with a kind other than new");

  assert property (@(posedge clk) disable iff (!rst_n)
      stp_valid_i && stp_i.valid != '0 |-> on_rd[0] && (on_rd == stp_i.valid))
  else $error("mrg_stp_ord: self-trade legs of a unit that carries no such legs");

  // Stream alignment
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid_i == valid_q[StageCommit])
  else $error("mrg_stp_ord: commit not aligned with issue");

  assert property (@(posedge clk) disable iff (!rst_n) stp_valid_i |-> valid_q[StageRead])
  else $error("mrg_stp_ord: self-trade legs without issue");

  assert property (@(posedge clk) disable iff (!rst_n) unit_new || unit_replace |-> stp_valid_i)
  else $error("mrg_stp_ord: new order or replace without self-trade legs");

  assert property (@(posedge clk) disable iff (!rst_n) !(init_valid_i && commit_valid_i))
  else $error("mrg_stp_ord: commit during table clear");

  // Reasons, joins, claims and full rows and banks
  cp_stp_self_trade :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid_q[StageCommit] && reason_o == RSN_SELF_TRADE);

  cp_stp_levels :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid_q[StageCommit] && reason_o == RSN_STP_LEVELS);

  cp_stp_group_crossing :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid_q[StageCommit] && unit_q[StageCommit].crossing && reason_o == RSN_SELF_TRADE);

  cp_stp_join :
  cover property (@(posedge clk) disable iff (!rst_n)
      wr_en_o != '0 && (decision.same & on_q[StageCommit]) != '0);

  cp_stp_claim :
  cover property (@(posedge clk) disable iff (!rst_n)
      wr_en_o != '0 && (~decision.same & on_q[StageCommit]) != '0);

  cp_stp_full_row :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid_q[StageCommit] && !unit_q[StageCommit].multi && decision.full[0]);

  cp_stp_full_bank :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid_q[StageCommit] && unit_q[StageCommit].multi && decision.full != '0);

  cp_stp_full_bank_leg_found :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid_q[StageCommit] && unit_q[StageCommit].multi && decision.full != '0 &&
      decision.refs[0].held);

  cp_stp_outcomes_differ :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit && last_accept_q && valid_q[StageCommit] &&
      decision_q[Accepted] != decision_q[Rejected]);
`endif

endmodule
