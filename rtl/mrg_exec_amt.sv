// Report release and position amounts

module mrg_exec_amt
  import mrg_pkg::*;
#(
    parameter type rpt_res_t = oid_rpt_res_t,
    parameter type grp_res_t = grp_rpt_res_t,
    parameter type amt_t = rpt_amt_t,
    parameter type grp_amt_t = mrg_pkg::grp_amt_t,
    parameter type pos_amt_t = mrg_pkg::pos_amt_t
) (
    input logic clk,
    input logic rst_n,

    input logic                         res_valid_i,
    input rpt_res_t                     res_i,
    input logic     [LegIndexWidth-1:0] res_leg_i,
    input grp_res_t                     grp_res_i,

    output logic     amt_valid_o,
    output amt_t     amt_o,
    output logic     grp_amt_valid_o,
    output grp_amt_t grp_amt_o,
    output logic     pos_amt_valid_o,
    output pos_amt_t pos_amt_o
);

  localparam int unsigned PartWidth = 16;
  localparam int unsigned PartProductWidth = 2 * PartWidth;
  localparam int unsigned QtyParts = QtyWidth / PartWidth;
  localparam int unsigned UnitParts = UnitWidth / PartWidth;
  localparam int unsigned PriceParts = PriceWidth / PartWidth;
  localparam int unsigned FillWidth = QtyWidth + PriceWidth;
  localparam int unsigned FillParts = FillWidth / PartWidth;
  localparam int unsigned ProductWidth = QtyWidth + UnitWidth;
  localparam int unsigned Stages = RptAmountOffset - RptResultOffset;
  localparam logic [AmountWidth-1:0] AmountMax = '1;
  localparam int unsigned SideSumWidth = AmountWidth + $clog2(LegMax);

  typedef logic [PartProductWidth-1:0] part_product_t;
  typedef logic [ProductWidth-1:0] product_t;

  // Carry-save adder, sum and shifted carry
  function automatic product_t csa_sum(input product_t a, input product_t b, input product_t c);
    return a ^ b ^ c;
  endfunction

  function automatic product_t csa_carry(input product_t a, input product_t b, input product_t c);
    return ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  // Stage valid and side fields
  logic          [      Stages-1:0] valid_q;
  logic          [   AcctWidth-1:0] account_q      [ Stages-1];
  logic                             sell_q         [ Stages-1];
  logic                             fill_q         [ Stages-1];
  logic          [      Stages-1:0] group_q;

  // Stage 1, operands and quantity times price parts
  logic          [    QtyWidth-1:0] before_qty;
  logic          [   UnitWidth-1:0] before_unit;
  logic          [    QtyWidth-1:0] after_qty;
  logic          [   UnitWidth-1:0] after_unit;
  logic          [    QtyWidth-1:0] before_qty_q;
  logic          [   UnitWidth-1:0] before_unit_q;
  logic          [    QtyWidth-1:0] after_qty_q;
  logic          [   UnitWidth-1:0] after_unit_q;
  part_product_t                    fill_part_q    [ QtyParts] [PriceParts];
  logic          [   TickWidth-1:0] tick_q1;

  // Stage 2, reservation parts and quantity times price
  part_product_t                    before_part_q  [ QtyParts] [ UnitParts];
  part_product_t                    after_part_q   [ QtyParts] [ UnitParts];
  product_t                         fill_row       [        3];
  product_t                         fill_sum;
  product_t                         fill_carry;
  logic          [   FillWidth-1:0] fill_value_q;
  logic          [   TickWidth-1:0] tick_q2;

  // Stage 3, saturated reservations and position parts
  logic          [ AmountWidth-1:0] before_value_q;
  logic                             before_over_q;
  logic          [ AmountWidth-1:0] after_value_q;
  logic                             after_over_q;
  part_product_t                    position_part_q[FillParts];

  // Leg releases, one multiplier per leg in the stages of the reservations
  logic          [    QtyWidth-1:0] leg_qty_q      [   LegMax];
  logic          [   UnitWidth-1:0] leg_unit_q     [   LegMax];
  logic                             leg_sell_q     [   LegMax] [  Stages-1];
  part_product_t                    leg_part_q     [   LegMax] [  QtyParts] [UnitParts];
  logic          [ AmountWidth-1:0] leg_value_q    [   LegMax];
  logic                             leg_over_q     [   LegMax];
  logic          [ AmountWidth-1:0] leg_amount     [   LegMax];
  logic          [SideSumWidth-1:0] buy_term       [   LegMax];
  logic          [SideSumWidth-1:0] sell_term      [   LegMax];
  logic          [SideSumWidth-1:0] buy_sum;
  logic          [SideSumWidth-1:0] sell_sum;

  // Stage 4, release and position
  logic          [ AmountWidth-1:0] before_amount;
  logic          [ AmountWidth-1:0] after_amount;
  product_t                         position_value;

  // Share releases and position, in the same stages
  pos_amt_t                         share_in;
  pos_amt_t                         share_q        [ Stages-1];
  logic                             share_change;
  logic                             share_change_q;

  // Unsigned 16 by 16 multiply
  function automatic part_product_t part_product(input logic [PartWidth-1:0] a,
                                                 input logic [PartWidth-1:0] b);
    return PartProductWidth'(a) * PartProductWidth'(b);
  endfunction

  // Overflow flag and low bits of a product
  function automatic logic [AmountWidth:0] split_amount(input product_t value);
    return {|value[ProductWidth-1:AmountWidth], value[AmountWidth-1:0]};
  endfunction

  // Reservation product from its six parts
  function automatic product_t reservation(input part_product_t part[QtyParts][UnitParts]);
    product_t row[4];
    product_t sum1;
    product_t carry1;
    product_t sum2;
    product_t carry2;
    row[0] = product_t'({part[0][2], part[0][0]});
    row[1] = product_t'({part[1][2], part[0][1]}) << PartWidth;
    row[2] = product_t'(part[1][0]) << PartWidth;
    row[3] = product_t'(part[1][1]) << (2 * PartWidth);
    sum1   = csa_sum(row[0], row[1], row[2]);
    carry1 = csa_carry(row[0], row[1], row[2]);
    sum2   = csa_sum(sum1, carry1, row[3]);
    carry2 = csa_carry(sum1, carry1, row[3]);
    return sum2 + carry2;
  endfunction

  // Select reservation operands, larger terms while a replace is pending
  always_comb begin
    before_qty  = res_i.live_before.qty;
    before_unit = res_i.live_before.unit_notional;
    if (res_i.pending_before && (res_i.pend_before.qty > before_qty)) begin
      before_qty = res_i.pend_before.qty;
    end
    if (res_i.pending_before && (res_i.pend_before.unit_notional > before_unit)) begin
      before_unit = res_i.pend_before.unit_notional;
    end

    after_qty  = res_i.live_after.qty;
    after_unit = res_i.live_after.unit_notional;
    if (res_i.pending_after && (res_i.pend_after.qty > after_qty)) begin
      after_qty = res_i.pend_after.qty;
    end
    if (res_i.pending_after && (res_i.pend_after.unit_notional > after_unit)) begin
      after_unit = res_i.pend_after.unit_notional;
    end
  end

  // Sum quantity times price parts
  always_comb begin
    fill_row[0] = product_t'({fill_part_q[1][1], fill_part_q[0][0]});
    fill_row[1] = product_t'(fill_part_q[0][1]) << PartWidth;
    fill_row[2] = product_t'(fill_part_q[1][0]) << PartWidth;
    fill_sum    = csa_sum(fill_row[0], fill_row[1], fill_row[2]);
    fill_carry  = csa_carry(fill_row[0], fill_row[1], fill_row[2]);
  end

  // Saturate reservations and sum position parts
  assign before_amount = before_over_q ? AmountMax : before_value_q;
  assign after_amount = after_over_q ? AmountMax : after_value_q;
  assign position_value = product_t'({position_part_q[2], position_part_q[0]}) +
      (product_t'({position_part_q[3], position_part_q[1]}) << PartWidth);

  // Sum four amounts with two carry-save levels and one carry chain
  function automatic logic [SideSumWidth-1:0] side_total(
      input logic [SideSumWidth-1:0] term[LegMax]);
    logic [SideSumWidth-1:0] sum1;
    logic [SideSumWidth-1:0] carry1;
    logic [SideSumWidth-1:0] sum2;
    logic [SideSumWidth-1:0] carry2;
    sum1   = term[0] ^ term[1] ^ term[2];
    carry1 = ((term[0] & term[1]) | (term[0] & term[2]) | (term[1] & term[2])) << 1;
    sum2   = sum1 ^ carry1 ^ term[3];
    carry2 = ((sum1 & carry1) | (sum1 & term[3]) | (carry1 & term[3])) << 1;
    return sum2 + carry2;
  endfunction

  // Saturate each leg release and sum each side
  for (genvar leg = 0; leg < LegMax; leg++) begin : g_leg_term
    assign leg_amount[leg] = leg_over_q[leg] ? AmountMax : leg_value_q[leg];
    assign buy_term[leg]   = leg_sell_q[leg][Stages-2] ? '0 : SideSumWidth'(leg_amount[leg]);
    assign sell_term[leg]  = leg_sell_q[leg][Stages-2] ? SideSumWidth'(leg_amount[leg]) : '0;
  end

  assign buy_sum  = side_total(buy_term);
  assign sell_sum = side_total(sell_term);

  // The side sum is written for four legs
  if (LegMax != 4) begin : g_leg_check
    $error("mrg_exec_amt: side sum expects four legs");
  end

  // Advance the valid pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      group_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], res_valid_i && (res_i.outcome == RPT_OUT_APPLIED)};
      group_q <= {group_q[Stages-2:0], grp_res_i.group};
    end
  end

  assign amt_valid_o = valid_q[Stages-1] && !group_q[Stages-1];
  assign grp_amt_valid_o = valid_q[Stages-1] && group_q[Stages-1];
  assign pos_amt_valid_o = valid_q[Stages-1] && share_change_q;

  // Advance the data pipeline
  always_ff @(posedge clk) begin
    account_q[0] <= res_i.account;
    sell_q[0]    <= res_i.sell;
    fill_q[0]    <= res_i.is_fill;
    for (int stage = 1; stage < Stages - 1; stage++) begin
      account_q[stage] <= account_q[stage-1];
      sell_q[stage]    <= sell_q[stage-1];
      fill_q[stage]    <= fill_q[stage-1];
    end

    // Latch operands and multiply quantity by price parts
    before_qty_q  <= before_qty;
    before_unit_q <= before_unit;
    after_qty_q   <= after_qty;
    after_unit_q  <= after_unit;
    tick_q1       <= res_i.tick;
    for (int q = 0; q < QtyParts; q++) begin
      for (int p = 0; p < PriceParts; p++) begin
        fill_part_q[q][p] <= part_product(res_i.fill_qty[q*PartWidth+:PartWidth],
                                          res_i.fill_price[p*PartWidth+:PartWidth]);
      end
    end

    // Multiply reservation parts and sum quantity times price
    for (int q = 0; q < QtyParts; q++) begin
      for (int u = 0; u < UnitParts; u++) begin
        before_part_q[q][u] <= part_product(
            before_qty_q[q*PartWidth+:PartWidth], before_unit_q[u*PartWidth+:PartWidth]
        );
        after_part_q[q][u] <= part_product(
            after_qty_q[q*PartWidth+:PartWidth], after_unit_q[u*PartWidth+:PartWidth]
        );
      end
    end
    fill_value_q                    <= FillWidth'(fill_sum + fill_carry);
    tick_q2                         <= tick_q1;

    // Sum reservation parts and multiply by the tick size
    {before_over_q, before_value_q} <= split_amount(reservation(before_part_q));
    {after_over_q, after_value_q}   <= split_amount(reservation(after_part_q));
    for (int f = 0; f < FillParts; f++) begin
      position_part_q[f] <= part_product(fill_value_q[f*PartWidth+:PartWidth], tick_q2);
    end

    // Subtract reservations and saturate the position change
    amt_o.account <= account_q[Stages-2];
    amt_o.sell <= sell_q[Stages-2];
    amt_o.released <= before_amount - after_amount;
    amt_o.pos_valid <= fill_q[Stages-2];
    amt_o.pos_delta <= (|position_value[ProductWidth-1:AmountWidth]) ? AmountMax :
        position_value[AmountWidth-1:0];
  end

  // Multiply each leg's released quantity by its unit notional
  always_ff @(posedge clk) begin
    for (int leg = 0; leg < LegMax; leg++) begin
      leg_qty_q[leg]     <= grp_res_i.legs[leg].released_qty;
      leg_unit_q[leg]    <= grp_res_i.legs[leg].unit_notional;
      leg_sell_q[leg][0] <= grp_res_i.legs[leg].sell;
      for (int stage = 1; stage < Stages - 1; stage++) begin
        leg_sell_q[leg][stage] <= leg_sell_q[leg][stage-1];
      end
      for (int q = 0; q < QtyParts; q++) begin
        for (int u = 0; u < UnitParts; u++) begin
          leg_part_q[leg][q][u] <= part_product(leg_qty_q[leg][q*PartWidth+:PartWidth],
                                                leg_unit_q[leg][u*PartWidth+:PartWidth]);
        end
      end
      {leg_over_q[leg], leg_value_q[leg]} <= split_amount(reservation(leg_part_q[leg]));
    end

    grp_amt_o.account <= account_q[Stages-2];
    grp_amt_o.buy_released <= (|buy_sum[SideSumWidth-1:AmountWidth]) ? AmountMax :
        buy_sum[AmountWidth-1:0];
    grp_amt_o.sell_released <= (|sell_sum[SideSumWidth-1:AmountWidth]) ? AmountMax :
        sell_sum[AmountWidth-1:0];
    grp_amt_o.pos_valid <= fill_q[Stages-2];
    grp_amt_o.pos_delta <= (|position_value[ProductWidth-1:AmountWidth]) ? AmountMax :
        position_value[AmountWidth-1:0];
    grp_amt_o.pos_sell <= sell_q[Stages-2];
  end

  // Take share terms from the legs of a group, or from the order as leg 0. The filled leg
  // of a group gives the position its security and side.
  always_comb begin
    share_in = '0;
    if (grp_res_i.group) begin
      for (int leg = 0; leg < LegMax; leg++) begin
        share_in.legs[leg].security = grp_res_i.legs[leg].security;
        share_in.legs[leg].sell     = grp_res_i.legs[leg].sell;
        share_in.legs[leg].shares   = grp_res_i.legs[leg].released_qty;
      end
      share_in.pos_security = grp_res_i.legs[res_leg_i].security;
      share_in.pos_sell     = grp_res_i.legs[res_leg_i].sell;
    end else begin
      share_in.legs[0].security = res_i.security;
      share_in.legs[0].sell     = res_i.sell;
      share_in.pos_security     = res_i.security;
      share_in.pos_sell         = res_i.sell;
    end
    share_in.pos_valid = res_i.is_fill;
    share_in.pos_qty   = res_i.fill_qty;
  end

  // A leg or position that does not change is not presented
  always_comb begin
    share_change = share_q[Stages-2].pos_valid;
    for (int leg = 0; leg < LegMax; leg++) begin
      share_change |= share_q[Stages-2].legs[leg].shares != '0;
    end
  end

  // Subtract the shares held after the report from those held before, as reservations
  always_ff @(posedge clk) begin
    share_q[0] <= share_in;

    share_q[1] <= share_q[0];
    if (!group_q[0]) share_q[1].legs[0].shares <= before_qty_q - after_qty_q;

    for (int stage = 2; stage < Stages - 1; stage++) begin
      share_q[stage] <= share_q[stage-1];
    end

    pos_amt_o <= share_q[Stages-2];
    for (int leg = 0; leg < LegMax; leg++) begin
      pos_amt_o.legs[leg].valid <= share_q[Stages-2].legs[leg].shares != '0;
    end
    share_change_q <= share_change;
  end

`ifndef SYNTHESIS
  // Check that a report never raises the shares an order holds
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q[0] && !group_q[0] |-> after_qty_q <= before_qty_q)
  else $error("report share reservation grew");

  // Check that a single report never raises its reservation
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q[Stages-2] && !group_q[Stages-2] |-> after_amount <= before_amount)
  else $error("report reservation grew");

  // A group releases less than 2^63 on each side, as its totals were when it was accepted
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q[Stages-2] && group_q[Stages-2] |->
      buy_sum[SideSumWidth-1:AmountWidth] == '0 && sell_sum[SideSumWidth-1:AmountWidth] == '0)
  else $error("group release at or above 2^63");

  assert property (@(posedge clk) disable iff (!rst_n) !(amt_valid_o && grp_amt_valid_o))
  else $error("single and group amounts in one cycle");
`endif

endmodule
