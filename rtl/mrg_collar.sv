// Price collar and notional checks

module mrg_collar
  import mrg_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // The collar has no build-dependent size, the record is kept for a uniform unit interface.
    parameter mrg_cfg_t CFG = CFG_SMALL,
    // verilator lint_on UNUSEDPARAM
    parameter type msg_t = ord_msg_t,
    parameter type early_t = ord_early_t,
    parameter type rsp_t = ref_rsp_t,
    parameter type res_t = lane_res_t
) (
    input logic clk,
    // The assertions also read the reset in their disable condition.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic   early_valid_i,
    input early_t early_i,

    // verilator lint_off UNUSEDSIGNAL
    // Only the decoded price, quantity, side, kind, reason and kill are used here.
    input logic msg_valid_i,
    input msg_t msg_i,
    // The class is not used by the collar.
    input rsp_t ref_rsp_i,
    // verilator lint_on UNUSEDSIGNAL

    output logic res_valid_o,
    output res_t res_o
);

  localparam int unsigned HalfWidth = QtyWidth / 2;
  localparam int unsigned PartWidth = PriceWidth + HalfWidth;
  localparam int unsigned ProductWidth = PriceWidth + QtyWidth;
  localparam int unsigned WordWidth = ProductWidth / 2;
  localparam int unsigned TickPartWidth = WordWidth + TickWidth;
  localparam int unsigned NotionalWidth = ProductWidth + TickWidth;
  localparam int unsigned UpperWidth = NotionalWidth - WordWidth;

  // Price times quantity, two 32x16 partial products then their sum
  logic part_valid_q;
  logic [PartWidth-1:0] part_low_q;
  logic [PartWidth-1:0] part_high_q;
  logic [ProductWidth-1:0] product_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) part_valid_q <= 1'b0;
    else part_valid_q <= early_valid_i;
  end

  always_ff @(posedge clk) begin
    if (early_valid_i) begin
      part_low_q  <= PartWidth'(early_i.price) * PartWidth'(early_i.qty[HalfWidth-1:0]);
      part_high_q <= PartWidth'(early_i.price) * PartWidth'(early_i.qty[QtyWidth-1:HalfWidth]);
    end
    if (part_valid_q) begin
      product_q <= ProductWidth'(part_low_q) + {part_high_q, HalfWidth'(0)};
    end
  end

  // Stage A+2, message and product
  typedef struct packed {
    ord_kind_e               kind;
    logic [ReasonWidth-1:0]  reason;
    logic                    kill;
    logic                    sell;
    logic [PriceWidth-1:0]   price;
    logic [QtyWidth-1:0]     qty;
    logic [ProductWidth-1:0] price_qty;
  } msg_stage_t;

  logic msg_valid_q;
  msg_stage_t msg_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) msg_valid_q <= 1'b0;
    else msg_valid_q <= msg_valid_i;
  end

  always_ff @(posedge clk) begin
    if (msg_valid_i) begin
      msg_q.kind <= msg_i.kind;
      msg_q.reason <= msg_i.reason;
      msg_q.kill <= msg_i.kill;
      msg_q.sell <= msg_i.sell;
      msg_q.price <= msg_i.price;
      msg_q.qty <= msg_i.qty;
      msg_q.price_qty <= product_q;
    end
  end

  // Stage A+3, register the record straight from the table
  logic ref_valid_q;
  msg_stage_t ref_msg_q;
  logic instr_valid_q;
  logic restricted_q;
  logic [TickWidth-1:0] ref_tick_q;
  logic [QtyWidth-1:0] max_qty_q;
  logic [AmountWidth-1:0] max_notional_q;
  band_rec_t band_q;
  logic plan_required_q;
  plan_rec_t plan_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ref_valid_q <= 1'b0;
    else ref_valid_q <= msg_valid_q;
  end

  always_ff @(posedge clk) begin
    if (msg_valid_q) begin
      ref_msg_q <= msg_q;
      instr_valid_q <= ref_rsp_i.instr.valid;
      restricted_q <= ref_rsp_i.instr.restricted;
      ref_tick_q <= ref_rsp_i.instr.tick;
      max_qty_q <= ref_rsp_i.instr.max_qty;
      max_notional_q <= ref_rsp_i.instr.max_notional;
      band_q <= ref_rsp_i.band;
      plan_required_q <= ref_rsp_i.instr.plan_required;
      plan_q <= ref_rsp_i.plan;
    end
  end

  // Stage A+4, tick products and limit compares
  logic gated;
  logic [ReasonWidth-1:0] static_reason;

  assign gated = ref_msg_q.kind == KIND_NEW || ref_msg_q.kind == KIND_REPLACE;

  always_comb begin
    static_reason = RSN_NONE;
    if (ref_msg_q.reason != RSN_NONE) static_reason = ref_msg_q.reason;
    else if (!gated) static_reason = RSN_NONE;
    else if (ref_msg_q.kill) static_reason = RSN_KILL;
    else if (!instr_valid_q) static_reason = RSN_INSTRUMENT;
    else if (restricted_q) static_reason = RSN_RESTRICTED;
    else if (!band_q.valid || ref_msg_q.price < band_q.low || ref_msg_q.price > band_q.high)
      static_reason = RSN_PRICE_BAND;
    else if (ref_msg_q.qty > max_qty_q) static_reason = RSN_MAX_QTY;
  end

  // Decode the plan state. The edge compares go straight into flops, and the side and state
  // select them a cycle later.
  logic plan_halted;
  logic plan_limited;

  assign plan_halted = plan_q.state == PLAN_HALTED ||
      (plan_q.state == PLAN_UNKNOWN && plan_required_q);
  assign plan_limited = plan_q.state == PLAN_CONTINUOUS || plan_q.state == PLAN_AUCTION;

  logic [TickPartWidth-1:0] word_low;
  logic [TickPartWidth-1:0] word_high;
  logic [TickPartWidth-1:0] tick_wide;

  assign word_low  = TickPartWidth'(ref_msg_q.price_qty[WordWidth-1:0]);
  assign word_high = TickPartWidth'(ref_msg_q.price_qty[ProductWidth-1:WordWidth]);
  assign tick_wide = TickPartWidth'(ref_tick_q);

  logic tick_valid_q;
  logic [ReasonWidth-1:0] tick_reason_q;
  logic tick_gated_q;
  logic tick_clear_q;
  logic [TickPartWidth-1:0] tick_low_q;
  logic [TickPartWidth-1:0] tick_high_q;
  logic [UnitWidth-1:0] tick_unit_q;
  logic [TickWidth-1:0] tick_q;
  logic [AmountWidth-1:0] tick_max_q;
  logic tick_halted_q;
  logic tick_limited_q;
  logic tick_sell_q;
  logic tick_above_q;
  logic tick_below_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tick_valid_q <= 1'b0;
    else tick_valid_q <= ref_valid_q;
  end

  always_ff @(posedge clk) begin
    if (ref_valid_q) begin
      tick_reason_q <= static_reason;
      tick_gated_q <= gated && ref_msg_q.reason == RSN_NONE;
      tick_clear_q <= ref_msg_q.reason != RSN_NONE;
      tick_low_q <= word_low * tick_wide;
      tick_high_q <= word_high * tick_wide;
      tick_unit_q <= UnitWidth'(ref_msg_q.price) * UnitWidth'(ref_tick_q);
      tick_q <= ref_tick_q;
      tick_max_q <= max_notional_q;
      tick_halted_q <= plan_halted;
      tick_limited_q <= plan_limited;
      tick_sell_q <= ref_msg_q.sell;
      tick_above_q <= ref_msg_q.price > plan_q.high;
      tick_below_q <= ref_msg_q.price < plan_q.low;
    end
  end

  // Stage A+5, sum the tick products
  logic sum_valid_q;
  logic [ReasonWidth-1:0] sum_reason_q;
  logic sum_gated_q;
  logic sum_clear_q;
  logic [UpperWidth-1:0] sum_upper_q;
  logic [WordWidth-1:0] sum_lower_q;
  logic [UnitWidth-1:0] sum_unit_q;
  logic [TickWidth-1:0] sum_tick_q;
  logic [AmountWidth-1:0] sum_max_q;
  logic [ReasonWidth-1:0] sum_plan_reason_q;
  logic [ReasonWidth-1:0] plan_reason;

  // Rank the plan reasons of a checked message
  always_comb begin
    if (!tick_gated_q) plan_reason = RSN_NONE;
    else if (tick_halted_q) plan_reason = RSN_HALTED;
    else if (tick_limited_q && !tick_sell_q && tick_above_q) plan_reason = RSN_LIMIT_UP;
    else if (tick_limited_q && tick_sell_q && tick_below_q) plan_reason = RSN_LIMIT_DOWN;
    else plan_reason = RSN_NONE;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sum_valid_q <= 1'b0;
    else sum_valid_q <= tick_valid_q;
  end

  always_ff @(posedge clk) begin
    if (tick_valid_q) begin
      sum_reason_q <= tick_reason_q;
      sum_gated_q <= tick_gated_q;
      sum_clear_q <= tick_clear_q;
      sum_upper_q <= tick_high_q + UpperWidth'(tick_low_q[TickPartWidth-1:WordWidth]);
      sum_lower_q <= tick_low_q[WordWidth-1:0];
      sum_unit_q <= tick_unit_q;
      sum_tick_q <= tick_q;
      sum_max_q <= tick_max_q;
      sum_plan_reason_q <= plan_reason;
    end
  end

  // Stage A+6, 63-bit rule, notional limit and result
  logic [NotionalWidth-1:0] notional;
  logic too_wide;
  logic over_max;
  res_t res_d;

  assign notional = {sum_upper_q, sum_lower_q};
  assign too_wide = notional[NotionalWidth-1:AmountWidth] != '0;
  assign over_max = notional[AmountWidth-1:0] > sum_max_q;

  always_comb begin
    res_d = '0;
    if (sum_reason_q != RSN_NONE) res_d.reason = sum_reason_q;
    else if (sum_gated_q && (too_wide || over_max)) res_d.reason = RSN_MAX_NOTIONAL;
    else res_d.reason = sum_plan_reason_q;

    // Zero the amounts of a message with a receive reason, whose product may never have been formed
    if (!sum_clear_q) begin
      res_d.notional = too_wide ? '1 : notional[AmountWidth-1:0];
      res_d.unit_notional = sum_unit_q;
      res_d.tick = sum_tick_q;
    end
  end

  logic res_valid_q;
  res_t res_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) res_valid_q <= 1'b0;
    else res_valid_q <= sum_valid_q;
  end

  always_ff @(posedge clk) begin
    if (sum_valid_q) res_q <= res_d;
  end

  assign res_valid_o = res_valid_q;
  assign res_o = res_q;

`ifndef SYNTHESIS
  // Assertions
  localparam int unsigned ResultDelay = CollarResultOffset - 1;

  logic [ResultDelay-1:0] msg_history_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) msg_history_q <= '0;
    else msg_history_q <= {msg_history_q[ResultDelay-2:0], msg_valid_i};
  end

  a_result_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid_o == msg_history_q[ResultDelay-1])
  else $error("mrg_collar: result not exactly five cycles after the message");

  a_product_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      msg_valid_i && msg_i.reason == RSN_NONE |-> !early_valid_i && !part_valid_q)
  else $error("mrg_collar: price times quantity not ready for a well-formed message");

  a_reason_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid_o |-> res_o.reason <= RSN_KILL || (res_o.reason >= RSN_INSTRUMENT &&
      res_o.reason <= RSN_RESTRICTED) || (res_o.reason >= RSN_PRICE_BAND &&
      res_o.reason <= RSN_MAX_NOTIONAL) || (res_o.reason >= RSN_HALTED &&
      res_o.reason <= RSN_LIMIT_DOWN))
  else $error("mrg_collar: reason %0d is not a lane reason", res_o.reason);

  // Plan reason of a message that passes every earlier check, from the record in A + 3
  localparam int unsigned PlanDelay = CollarResultOffset - 3;

  logic checked;
  logic [ReasonWidth-1:0] plan_expected;

  assign checked = ref_valid_q && gated && ref_msg_q.reason == RSN_NONE &&
      static_reason == RSN_NONE;

  always_comb begin
    plan_expected = RSN_NONE;
    unique case (plan_q.state)
      PLAN_UNKNOWN: if (plan_required_q) plan_expected = RSN_HALTED;
      PLAN_HALTED: plan_expected = RSN_HALTED;
      PLAN_CONTINUOUS, PLAN_AUCTION: begin
        if (!ref_msg_q.sell && ref_msg_q.price > plan_q.high) plan_expected = RSN_LIMIT_UP;
        if (ref_msg_q.sell && ref_msg_q.price < plan_q.low) plan_expected = RSN_LIMIT_DOWN;
      end
      default: plan_expected = RSN_NONE;
    endcase
  end

  logic [PlanDelay-1:0][ReasonWidth-1:0] plan_expected_q;

  always_ff @(posedge clk) begin
    plan_expected_q <= {plan_expected_q[PlanDelay-2:0], plan_expected};
  end

  a_plan_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked |-> ##(PlanDelay) res_valid_o && (res_o.reason == RSN_MAX_NOTIONAL ||
      res_o.reason == plan_expected_q[PlanDelay-1]))
  else $error("mrg_collar: reason %0d does not follow the plan entry", res_o.reason);

  a_plan_not_checked :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_valid_q && !checked |-> ##(PlanDelay) res_valid_o && res_o.reason < RSN_HALTED)
  else $error("mrg_collar: plan reason %0d on a message that the plan skips", res_o.reason);

  // Plan state in force at the check of a well-formed new order, replace or leg
  logic plan_check;

  assign plan_check = ref_valid_q && gated && ref_msg_q.reason == RSN_NONE;

  cp_plan_unknown_check :
  cover property (@(posedge clk) disable iff (!rst_n) plan_check && plan_q.state == PLAN_UNKNOWN);

  cp_plan_none_check :
  cover property (@(posedge clk) disable iff (!rst_n) plan_check && plan_q.state == PLAN_NONE);

  cp_plan_continuous_check :
  cover property (@(posedge clk) disable iff (!rst_n)
      plan_check && plan_q.state == PLAN_CONTINUOUS);

  cp_plan_auction_check :
  cover property (@(posedge clk) disable iff (!rst_n) plan_check && plan_q.state == PLAN_AUCTION);

  cp_plan_halted_check :
  cover property (@(posedge clk) disable iff (!rst_n) plan_check && plan_q.state == PLAN_HALTED);

  cp_plan_unknown_required :
  cover property (@(posedge clk) disable iff (!rst_n)
      plan_check && plan_q.state == PLAN_UNKNOWN && plan_required_q);
`endif

endmodule
