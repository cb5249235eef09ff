// Lane part of the multi-leg unit

module mrg_leg_lane
  import mrg_pkg::*;
#(
    parameter int unsigned LANE = 0,
    parameter type msg_t = ord_msg_t,
    parameter type leg_t = ord_leg_t,
    parameter type res_t = lane_res_t,
    parameter type pace_t = leg_pace_t,
    parameter type unit_t = leg_unit_t,
    parameter type grp_t = grp_lane_t,
    parameter type bank_req_t = leg_bank_req_t,
    parameter type bank_rsp_t = leg_bank_rsp_t,
    parameter type lim_t = sec_lim_t,
    parameter type pos_t = pos_lane_t,
    parameter type stp_t = stp_lane_t
) (
    input logic clk,
    // The assertions also read the reset in their disable condition.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // Arrival, in A + 1 for a message and E + 1 for a timeout expiry in E
    input logic msg_valid_i,
    // Only the header fields, kind, side, instrument, price and quantity of the message are
    // used here.
    // verilator lint_off UNUSEDSIGNAL
    input msg_t msg_i,
    // verilator lint_on UNUSEDSIGNAL
    input leg_t leg_i,
    input logic timeout_i,

    // Unit to the serializer, combinational in A + 1, with the bank of a group
    output logic  unit_valid_o,
    output unit_t unit_o,
    output logic  unit_bank_o,

    // Pacing to the receiver, registered into A + 2
    output logic  pace_valid_o,
    output pace_t pace_o,

    // Group open, for STATUS.GROUP_OPEN
    output logic open_o,

    // Lane result from the collar in A + 6, one per message
    input logic res_valid_i,
    input res_t res_i,

    // Lane result of each unit to mrg_dec in A + 6
    output logic res_valid_o,
    output res_t res_o,
    output grp_t grp_o,

    // Bank read of a group commit: request in C - 1, registered response in C
    input  bank_req_t bank_req_i,
    output bank_rsp_t bank_rsp_o,

    // Security of the message's instrument in A + 2, and its limits in A + 3
    input logic [SecWidth-1:0] security_i,
    input lim_t                sec_rsp_i,

    // Share terms of each unit, registered into A + 4 (E + 4 for a timeout)
    output logic pos_valid_o,
    output pos_t pos_o,

    // Self-trade terms of each unit, registered into A + 4 with the share terms
    output stp_t stp_o
);

  localparam int unsigned Banks = 2;
  localparam int unsigned HeldMax = LegMax - 1;
  localparam int unsigned TagStages = CollarResultOffset - 1;

  // Lowest nonzero reason
  function automatic logic [ReasonWidth-1:0] lowest_reason(input logic [ReasonWidth-1:0] a,
                                                           input logic [ReasonWidth-1:0] b);
    if (a == '0) lowest_reason = b;
    else if (b == '0) lowest_reason = a;
    else lowest_reason = (a < b) ? a : b;
  endfunction

  // One held leg
  typedef struct packed {
    logic                 sell;
    logic [QtyWidth-1:0]  qty;
    logic [TickWidth-1:0] tick;
    logic [UnitWidth-1:0] unit_notional;
  } held_t;

  // Group summary of one bank, over the legs whose results have come in
  typedef struct packed {
    logic [ReasonWidth-1:0]     reason;
    logic                       buy_legs;
    logic                       sell_legs;
    logic [GroupTotalWidth-1:0] buy_held;
    logic [GroupTotalWidth-1:0] sell_held;
  } summary_t;

  // Arrival tag, carried from A + 1 to the lane result in A + 6
  typedef struct packed {
    logic                     held;     // a leg held in its bank
    logic                     group;    // a group's last leg
    logic                     forced;   // broken sequence: reason LEG_SEQUENCE
    logic                     timeout;  // timeout expiry: no message, no collar result
    logic                     bank;
    logic [LegIndexWidth-1:0] index;
  } tag_t;

  // Group header
  logic                     open_q;
  logic [LegCountWidth-1:0] count_q;
  logic [LegCountWidth-1:0] held_q;
  logic [    SessWidth-1:0] session_q;
  logic [    AcctWidth-1:0] account_q;
  logic [      IdWidth-1:0] id_q;
  logic                     bank_q;

  // Classification in A + 1
  logic                     count_ok;
  logic                     fits;
  logic                     last;
  logic                     opens;
  logic                     stray;
  logic                     hold;
  logic                     completes;
  logic                     breaks;
  logic                     arrive;
  logic [LegCountWidth-1:0] outcomes;
  logic                     hold_bank;
  logic [LegIndexWidth-1:0] hold_index;

  assign count_ok = leg_i.count >= LegCountWidth'(LegMin) && leg_i.count <= LegCountWidth'(LegMax);
  assign fits = leg_i.leg && LegCountWidth'(leg_i.index) == held_q && leg_i.count == count_q &&
      msg_i.session == session_q && msg_i.account == account_q && msg_i.id == id_q;
  assign last = held_q == count_q - 1'b1;

  assign opens = msg_valid_i && !open_q && leg_i.leg && leg_i.index == '0 && count_ok;
  assign stray = msg_valid_i && !open_q && leg_i.leg && leg_i.index != '0;
  assign completes = msg_valid_i && open_q && fits && last;
  assign breaks = msg_valid_i && open_q && !fits;
  assign hold = opens || (msg_valid_i && open_q && fits && !last);
  assign arrive = msg_valid_i || timeout_i;

  always_comb begin
    if (completes) outcomes = count_q;
    else if (breaks) outcomes = held_q + 1'b1;
    else if (timeout_i) outcomes = held_q;
    else outcomes = LegCountWidth'(1);
  end

  assign hold_bank  = opens ? !bank_q : bank_q;
  assign hold_index = opens ? '0 : LegIndexWidth'(held_q);

  // Unit strobe
  always_comb begin
    unit_o = '0;
    unit_o.group = completes;
    unit_o.broken = breaks || stray;
    unit_o.timeout = timeout_i;
    unit_o.outcomes = outcomes;
  end

  assign unit_valid_o = (msg_valid_i && !hold) || timeout_i;
  assign unit_bank_o  = bank_q;

  // Header and pacing
  logic  pace_valid_q;
  pace_t pace_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      held_q <= '0;
      bank_q <= 1'b0;
      pace_valid_q <= 1'b0;
      pace_q <= '0;
    end else begin
      pace_valid_q <= arrive;
      if (arrive) begin
        pace_q.open <= hold;
        pace_q.outcomes <= hold ? LegCountWidth'(1) : outcomes;
      end
      if (opens) begin
        open_q <= 1'b1;
        held_q <= LegCountWidth'(1);
        bank_q <= !bank_q;
      end else if (hold) begin
        held_q <= held_q + 1'b1;
      end else if (arrive) begin
        open_q <= 1'b0;
        held_q <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (opens) begin
      count_q   <= leg_i.count;
      session_q <= msg_i.session;
      account_q <= msg_i.account;
      id_q      <= msg_i.id;
    end
  end

  assign pace_valid_o = pace_valid_q;
  assign pace_o = pace_q;
  assign open_o = opens || (open_q && !(arrive && !hold));

  // Tag line from A + 1 to A + 6
  tag_t                 tag_d;
  tag_t [TagStages-1:0] tag_q;
  logic [TagStages-1:0] tag_valid_q;
  tag_t                 tag_res;
  logic                 tag_res_valid;

  always_comb begin
    tag_d = '0;
    tag_d.held = hold;
    tag_d.group = completes;
    tag_d.forced = breaks || stray || timeout_i;
    tag_d.timeout = timeout_i;
    tag_d.bank = hold ? hold_bank : bank_q;
    tag_d.index = hold_index;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tag_valid_q <= '0;
    else tag_valid_q <= {tag_valid_q[TagStages-2:0], arrive};
  end

  always_ff @(posedge clk) begin
    tag_q <= {tag_q[TagStages-2:0], tag_d};
  end

  assign tag_res = tag_q[TagStages-1];
  assign tag_res_valid = tag_valid_q[TagStages-1];

  // Banks
  held_t    [      Banks-1:0][HeldMax-1:0] held_bank_q;
  summary_t [      Banks-1:0]              summary_q;

  // Result of a held leg, added to its bank summary in A + 7
  logic                                    add_valid_q;
  logic                                    add_bank_q;
  logic                                    add_sell_q;
  logic     [AmountWidth-1:0]              add_notional_q;
  logic     [ReasonWidth-1:0]              add_reason_q;
  logic                                    res_held;

  assign res_held = tag_res_valid && !tag_res.timeout && tag_res.held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) add_valid_q <= 1'b0;
    else add_valid_q <= res_held;
  end

  always_ff @(posedge clk) begin
    // Side and quantity of a held leg in A + 1
    if (hold) begin
      held_bank_q[hold_bank][hold_index].sell <= msg_i.sell;
      held_bank_q[hold_bank][hold_index].qty  <= msg_i.qty;
    end
    // Its collar result in A + 6
    if (res_held) begin
      held_bank_q[tag_res.bank][tag_res.index].tick <= res_i.tick;
      held_bank_q[tag_res.bank][tag_res.index].unit_notional <= res_i.unit_notional;
      add_bank_q <= tag_res.bank;
      add_sell_q <= held_bank_q[tag_res.bank][tag_res.index].sell;
      add_notional_q <= res_i.notional;
      add_reason_q <= res_i.reason;
    end
  end

  // Summary: cleared at leg 0, one reason and one 65-bit add per held leg in A + 7
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      summary_q <= '0;
    end else begin
      if (add_valid_q) begin
        summary_q[add_bank_q].reason <= lowest_reason(summary_q[add_bank_q].reason, add_reason_q);
        if (add_sell_q) begin
          summary_q[add_bank_q].sell_legs <= 1'b1;
          summary_q[add_bank_q].sell_held <=
              summary_q[add_bank_q].sell_held + GroupTotalWidth'(add_notional_q);
        end else begin
          summary_q[add_bank_q].buy_legs <= 1'b1;
          summary_q[add_bank_q].buy_held <=
              summary_q[add_bank_q].buy_held + GroupTotalWidth'(add_notional_q);
        end
      end
      if (opens) summary_q[hold_bank] <= '0;
    end
  end

  // Lane result of the unit in A + 6 (E + 6 for a timeout, which has no collar result)
  summary_t res_summary;

  assign res_summary = summary_q[tag_res.bank];
  assign res_valid_o = tag_res_valid && !tag_res.held;

  always_comb begin
    res_o = res_i;
    grp_o = '0;
    if (tag_res.timeout) begin
      res_o = '0;
      res_o.reason = RSN_LEG_SEQUENCE;
    end else if (tag_res.forced) begin
      res_o.reason = RSN_LEG_SEQUENCE;
    end else if (tag_res.group) begin
      res_o.reason = lowest_reason(res_summary.reason, res_i.reason);
      grp_o.buy_legs = res_summary.buy_legs;
      grp_o.sell_legs = res_summary.sell_legs;
      grp_o.buy_held = res_summary.buy_held;
      grp_o.sell_held = res_summary.sell_held;
    end
  end

  // Bank read of a group commit on this lane
  logic      bank_req_own;
  bank_rsp_t bank_rsp_d;
  bank_rsp_t bank_rsp_q;

  assign bank_req_own = bank_req_i.valid && bank_req_i.lane == LaneWidth'(LANE);

  always_comb begin
    bank_rsp_d = '0;
    for (int unsigned leg = 0; leg < HeldMax; leg++) begin
      if (bank_req_own) begin
        bank_rsp_d.legs[leg].sell = held_bank_q[bank_req_i.bank][leg].sell;
        bank_rsp_d.legs[leg].tick = held_bank_q[bank_req_i.bank][leg].tick;
        bank_rsp_d.legs[leg].unit_notional = held_bank_q[bank_req_i.bank][leg].unit_notional;
        bank_rsp_d.legs[leg].qty = held_bank_q[bank_req_i.bank][leg].qty;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bank_rsp_q <= '0;
    else bank_rsp_q <= bank_rsp_d;
  end

  assign bank_rsp_o = bank_rsp_q;

  // Share terms of one leg, as read at its own arrival
  typedef struct packed {
    logic                       check;
    logic [SecWidth-1:0]        security;
    logic                       sell;
    logic [QtyWidth-1:0]        qty;
    logic [ShareLimitWidth-1:0] limit;
  } share_t;

  // Arrival carried from A + 1 to its share terms in A + 3
  typedef struct packed {
    logic                     unit;        // completes a unit, whose terms leave in A + 4
    logic                     held;        // a held leg, whose terms wait for its group
    logic                     checked;     // a new order, replace or group with no receive reason
    logic [LegIndexWidth-1:0] last;        // slot of a held leg, or the unit's last leg
    logic                     sell;
    logic [QtyWidth-1:0]      qty;
    logic [InstrWidth-1:0]    instrument;
    logic [PriceWidth-1:0]    price;
  } pos_tag_t;

  pos_tag_t                pos_tag_d;
  pos_tag_t                pos_tag_q1;
  pos_tag_t                pos_tag_q2;
  logic                    pos_valid_q1;
  logic                    pos_valid_q2;
  logic     [SecWidth-1:0] security_q;

  always_comb begin
    pos_tag_d = '0;
    pos_tag_d.unit = unit_valid_o;
    pos_tag_d.held = hold;
    pos_tag_d.checked = unit_valid_o && !breaks && !stray && !timeout_i &&
        (msg_i.kind == KIND_NEW || msg_i.kind == KIND_REPLACE);
    if (hold) pos_tag_d.last = hold_index;
    else if (completes) pos_tag_d.last = LegIndexWidth'(held_q);
    pos_tag_d.sell = msg_i.sell;
    pos_tag_d.qty = msg_i.qty;
    pos_tag_d.instrument = msg_i.instrument;
    pos_tag_d.price = msg_i.price;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_valid_q1 <= 1'b0;
      pos_valid_q2 <= 1'b0;
    end else begin
      pos_valid_q1 <= arrive;
      pos_valid_q2 <= pos_valid_q1;
    end
  end

  always_ff @(posedge clk) begin
    pos_tag_q1 <= pos_tag_d;
    pos_tag_q2 <= pos_tag_q1;
    if (pos_valid_q1) security_q <= security_i;
  end

  // Terms of the arrival in A + 3
  share_t own;

  always_comb begin
    own.check = sec_rsp_i.enable;
    own.security = security_q;
    own.sell = pos_tag_q2.sell;
    own.qty = pos_tag_q2.qty;
    own.limit = pos_tag_q2.sell ? sec_rsp_i.max_short : sec_rsp_i.max_long;
  end

  // Level of the arrival in A + 3
  stp_leg_t own_level;

  always_comb begin
    own_level.instrument = pos_tag_q2.instrument;
    own_level.sell = pos_tag_q2.sell;
    own_level.price = pos_tag_q2.price;
  end

  // Keep the terms and levels of held legs. One set serves every group of the lane, because
  // the group reads it in A + 3 and the next leg 0 arrives no earlier than A + 8.
  share_t   [HeldMax-1:0] terms_q;
  stp_leg_t [HeldMax-1:0] levels_q;
  logic                   terms_write;

  assign terms_write = pos_valid_q2 && pos_tag_q2.held;

  always_ff @(posedge clk) begin
    if (terms_write) begin
      terms_q[pos_tag_q2.last]  <= own;
      levels_q[pos_tag_q2.last] <= own_level;
    end
  end

  // Legs of the unit: held legs from their slots and the last leg from this arrival
  share_t   [LegMax-1:0] unit_legs;
  stp_leg_t [LegMax-1:0] unit_levels;
  logic     [LegMax-1:0] unit_valid_legs;

  always_comb begin
    for (int unsigned leg = 0; leg < LegMax; leg++) begin
      if (leg < HeldMax && LegIndexWidth'(leg) != pos_tag_q2.last) begin
        unit_legs[leg]   = terms_q[leg];
        unit_levels[leg] = levels_q[leg];
      end else begin
        unit_legs[leg]   = own;
        unit_levels[leg] = own_level;
      end
      unit_valid_legs[leg] = pos_tag_q2.checked && LegIndexWidth'(leg) <= pos_tag_q2.last;
    end
  end

  // Sum the quantities of every leg on the same security and side
  pos_t pos_d;

  always_comb begin
    pos_d = '0;
    pos_d.valid = unit_valid_legs;
    for (int unsigned leg = 0; leg < LegMax; leg++) begin
      if (unit_valid_legs[leg]) begin
        pos_d.legs[leg].check = unit_legs[leg].check;
        pos_d.legs[leg].security = unit_legs[leg].security;
        pos_d.legs[leg].sell = unit_legs[leg].sell;
        pos_d.legs[leg].qty = unit_legs[leg].qty;
        pos_d.legs[leg].limit = unit_legs[leg].limit;
        for (int unsigned other = 0; other < LegMax; other++) begin
          if (unit_valid_legs[other] && unit_legs[other].security == unit_legs[leg].security &&
              unit_legs[other].sell == unit_legs[leg].sell) begin
            pos_d.legs[leg].total = pos_d.legs[leg].total + ShareSumWidth'(unit_legs[other].qty);
          end
        end
      end
    end
  end

  // Two legs cross when they are on one instrument and opposite sides and the buy is priced
  // at or above the sell
  function automatic logic legs_cross(input stp_leg_t first, input stp_leg_t second);
    logic buy_reaches;
    buy_reaches = first.sell ? (second.price >= first.price) : (first.price >= second.price);
    return (first.instrument == second.instrument) && (first.sell != second.sell) && buy_reaches;
  endfunction

  // Levels of the valid legs and the six pairwise crossings
  stp_t stp_d;

  always_comb begin
    stp_d = '0;
    stp_d.valid = unit_valid_legs;
    for (int unsigned leg = 0; leg < LegMax; leg++) begin
      if (unit_valid_legs[leg]) begin
        stp_d.legs[leg].instrument = unit_levels[leg].instrument;
        stp_d.legs[leg].sell = unit_levels[leg].sell;
        stp_d.legs[leg].price = unit_levels[leg].price;
      end
      for (int unsigned other = leg + 1; other < LegMax; other++) begin
        if (unit_valid_legs[leg] && unit_valid_legs[other] && legs_cross(
                unit_levels[leg], unit_levels[other]
            )) begin
          stp_d.crossed = 1'b1;
        end
      end
    end
  end

  logic pos_valid_q;
  pos_t pos_q;
  stp_t stp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pos_valid_q <= 1'b0;
    else pos_valid_q <= pos_valid_q2 && pos_tag_q2.unit;
  end

  always_ff @(posedge clk) begin
    if (pos_valid_q2 && pos_tag_q2.unit) begin
      pos_q <= pos_d;
      stp_q <= stp_d;
    end
  end

  assign pos_valid_o = pos_valid_q;
  assign pos_o = pos_q;
  assign stp_o = stp_q;

`ifndef SYNTHESIS
  // A timeout comes only while a group is open, never with a message
  a_timeout_open :
  assert property (@(posedge clk) disable iff (!rst_n) timeout_i |-> open_q && !msg_valid_i)
  else $error("lane %0d: timeout with no group open or with a message", LANE);

  // One collar result per message, five cycles after it
  a_result_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid_i == (tag_res_valid && !tag_res.timeout))
  else $error("lane %0d: collar result not at A + 6 of its message", LANE);

  // A held leg fits its bank, whose slots stop one short of the leg index range
  a_hold_index :
  assert property (@(posedge clk) disable iff (!rst_n) hold |-> 32'(hold_index) < HeldMax)
  else $error("lane %0d: held leg %0d past the bank's %0d slots", LANE, hold_index, HeldMax);

  // At most one unit per four cycles
  a_unit_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) arrive |=> !arrive [* (LegSpacing - 1)])
  else $error("lane %0d: arrivals closer than %0d cycles", LANE, LegSpacing);

  // The last held leg's result is in its bank before the group's result is passed on
  a_summary_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_res_valid && tag_res.group |-> !add_valid_q && !res_held)
  else $error("lane %0d: group result before its held legs", LANE);

  // Track the banks of group units that still wait for the commit's bank read. A group whose
  // last leg carries a lane reason issues without group fields and is never read.
  logic [Banks-1:0] read_due_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_due_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        if (bank_req_own && bank_req_i.bank == 1'(bank)) read_due_q[bank] <= 1'b0;
        if (completes && msg_i.reason == '0 && bank_q == 1'(bank)) read_due_q[bank] <= 1'b1;
      end
    end
  end

  a_open_bank_read :
  assert property (@(posedge clk) disable iff (!rst_n) opens |-> !read_due_q[hold_bank])
  else $error("lane %0d: bank %0d opened before the commit of its group read it", LANE, hold_bank);

  a_bank_read_due :
  assert property (@(posedge clk) disable iff (!rst_n) bank_req_own |-> read_due_q[bank_req_i.bank])
  else $error("lane %0d: bank %0d read with no group waiting for it", LANE, bank_req_i.bank);

  // Share terms of every unit three cycles after its strobe. The strobe is delayed in a
  // reset line rather than by $past, which would reach back across a reset.
  logic [2:0] unit_valid_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unit_valid_line_q <= '0;
    end else begin
      unit_valid_line_q <= {unit_valid_line_q[1:0], unit_valid_o};
    end
  end

  a_pos_after_unit :
  assert property (@(posedge clk) disable iff (!rst_n) pos_valid_o == unit_valid_line_q[2])
  else $error("lane %0d: share terms not at A + 4 of their unit", LANE);

  // The held terms that a group reads were written by its own legs, after its leg 0 and
  // before the read. The bank of each arrival tells groups apart, since it alternates at
  // every leg 0.
  logic [        1:0] terms_bank_line_q;
  logic [HeldMax-1:0] terms_ready_q;
  logic [HeldMax-1:0] terms_bank_q;

  always_ff @(posedge clk) begin
    terms_bank_line_q <= {terms_bank_line_q[0], hold ? hold_bank : bank_q};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      terms_ready_q <= '0;
      terms_bank_q  <= '0;
    end else if (terms_write) begin
      if (pos_tag_q2.last == '0) terms_ready_q <= HeldMax'(1);
      else terms_ready_q[pos_tag_q2.last] <= 1'b1;
      terms_bank_q[pos_tag_q2.last] <= terms_bank_line_q[1];
    end
  end

  for (genvar leg = 0; leg < HeldMax; leg++) begin : g_terms_check
    a_terms_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        pos_valid_q2 && pos_tag_q2.unit && pos_tag_q2.checked &&
        LegIndexWidth'(leg) < pos_tag_q2.last
        |-> terms_ready_q[leg] && terms_bank_q[leg] == terms_bank_line_q[1])
    else $error("lane %0d: held terms of leg %0d not its group's at the group's read", LANE, leg);
  end

  // Self-trade legs are the share legs, on the same sides, and zero where not valid
  a_stp_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pos_valid_o |-> stp_o.valid == pos_o.valid)
  else $error("lane %0d: self-trade legs %b, share legs %b", LANE, stp_o.valid, pos_o.valid);

  for (genvar leg = 0; leg < LegMax; leg++) begin : g_stp_check
    a_stp_side :
    assert property (@(posedge clk) disable iff (!rst_n)
        pos_valid_o && stp_o.valid[leg] |-> stp_o.legs[leg].sell == pos_o.legs[leg].sell)
    else $error("lane %0d: self-trade leg %0d on the other side from its share leg", LANE, leg);

    a_stp_idle_leg :
    assert property (@(posedge clk) disable iff (!rst_n)
        pos_valid_o && !stp_o.valid[leg] |-> stp_o.legs[leg] == '0)
    else $error("lane %0d: self-trade leg %0d not zero while not valid", LANE, leg);
  end

  // A crossing needs two valid legs
  a_stp_cross_legs :
  assert property (@(posedge clk) disable iff (!rst_n) pos_valid_o && stp_o.crossed |-> $countones(
      stp_o.valid
  ) >= 2)
  else $error("lane %0d: crossing flagged with fewer than two legs", LANE);
`endif

endmodule
