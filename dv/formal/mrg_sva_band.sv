// Collar band checker

module mrg_sva_band
  import mrg_pkg::*;
#(
    parameter mrg_cfg_t CFG = CFG_SMALL,
    localparam int unsigned L = CFG.ord_lanes,
    localparam int unsigned Depth = CFG.instruments
) (
    input logic clk,
    input logic rst_n,

    input logic      ins_wr_valid,
    input instr_wr_t ins_wr,
    input logic      band_wr_valid,
    input band_wr_t  band_wr,
    input logic      plan_wr_valid,
    input plan_wr_t  plan_wr,

    input logic      [L-1:0] msg_valid,
    input ord_msg_t  [L-1:0] msg,
    input logic      [L-1:0] lane_res_valid,
    input lane_res_t [L-1:0] lane_res
);

  // The lane result comes five cycles after msg_valid, in A + 6
  localparam int unsigned ResultDelay = CollarResultOffset - 1;

  // Plan check of a new order, replace or leg, zero when it passes
  function automatic logic [ReasonWidth-1:0] plan_reason_of(
      input logic sell, input logic [PriceWidth-1:0] price, input logic plan_required,
      input plan_rec_t plan);
    if (plan.state == PLAN_HALTED || (plan.state == PLAN_UNKNOWN && plan_required)) begin
      return RSN_HALTED;
    end
    if (plan.state == PLAN_CONTINUOUS || plan.state == PLAN_AUCTION) begin
      if (!sell && price > plan.high) return RSN_LIMIT_UP;
      if (sell && price < plan.low) return RSN_LIMIT_DOWN;
    end
    return RSN_NONE;
  endfunction

  // Lane check as the specification orders it, with the notional check left out. The plan
  // reasons rank after MAX_NOTIONAL.
  function automatic logic [ReasonWidth-1:0] reason_of(
      input ord_msg_t message, input instr_rec_t ins, input band_rec_t band,
      input plan_rec_t plan);
    if (message.reason != RSN_NONE) return message.reason;
    if (message.kind != KIND_NEW && message.kind != KIND_REPLACE) return RSN_NONE;
    if (message.kill) return RSN_KILL;
    if (!ins.valid) return RSN_INSTRUMENT;
    if (ins.restricted) return RSN_RESTRICTED;
    if (!band.valid || message.price < band.low || message.price > band.high) begin
      return RSN_PRICE_BAND;
    end
    if (message.qty > ins.max_qty) return RSN_MAX_QTY;
    return plan_reason_of(message.sell, message.price, ins.plan_required, plan);
  endfunction

  function automatic logic plan_reason(input logic [ReasonWidth-1:0] reason);
    return reason == RSN_HALTED || reason == RSN_LIMIT_UP || reason == RSN_LIMIT_DOWN;
  endfunction

  // Tables as committed. An instrument commit strobe is written two cycles later and
  // seen by arrivals from then on, and a band or plan write by arrivals from its own cycle
  // on. Every plan entry starts UNKNOWN with zero edges.
  instr_rec_t instr_q[Depth];
  band_rec_t band_q[Depth];
  plan_rec_t plan_q[Depth];
  logic ins_valid_q1;
  logic ins_valid_q2;
  instr_wr_t ins_q1;
  instr_wr_t ins_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < Depth; index++) begin
        instr_q[index] <= '0;
        band_q[index]  <= '0;
        plan_q[index]  <= '0;
      end
      ins_valid_q1 <= 1'b0;
      ins_valid_q2 <= 1'b0;
    end else begin
      ins_valid_q1 <= ins_wr_valid;
      ins_valid_q2 <= ins_valid_q1;
      if (ins_valid_q2 && 32'(ins_q2.instrument) < Depth)
        instr_q[ins_q2.instrument] <= ins_q2.instr;
      if (band_wr_valid && 32'(band_wr.instrument) < Depth)
        band_q[band_wr.instrument] <= band_wr.band;
      if (plan_wr_valid && 32'(plan_wr.instrument) < Depth)
        plan_q[plan_wr.instrument] <= plan_wr.plan;
    end
  end

  always_ff @(posedge clk) begin
    ins_q1 <= ins_wr;
    ins_q2 <= ins_q1;
  end

  // Carry each message with the record and band in force in its arrival cycle
  typedef struct packed {
    logic                   gated;
    logic                   sell;
    logic [PriceWidth-1:0]  price;
    band_rec_t              band;
    plan_rec_t              plan;
    logic                   plan_required;
    logic [ReasonWidth-1:0] reason;
    logic [TickWidth-1:0]   tick;
    logic                   received;
  } expect_t;

  expect_t [L-1:0] arrival;
  expect_t [L-1:0] expected;
  expect_t expect_q[L][1:ResultDelay];

  always_comb begin
    for (int lane = 0; lane < L; lane++) begin
      instr_rec_t ins;
      band_rec_t  band;
      plan_rec_t  plan;
      ins  = '0;
      band = '0;
      plan = '0;
      if (32'(msg[lane].instrument) < Depth) begin
        ins  = instr_q[msg[lane].instrument];
        band = band_q[msg[lane].instrument];
        plan = plan_q[msg[lane].instrument];
      end
      arrival[lane].gated = msg[lane].reason == RSN_NONE &&
          (msg[lane].kind == KIND_NEW || msg[lane].kind == KIND_REPLACE);
      arrival[lane].sell = msg[lane].sell;
      arrival[lane].price = msg[lane].price;
      arrival[lane].band = band;
      arrival[lane].plan = plan;
      arrival[lane].plan_required = ins.plan_required;
      arrival[lane].reason = reason_of(msg[lane], ins, band, plan);
      arrival[lane].tick = ins.tick;
      arrival[lane].received = msg[lane].reason != RSN_NONE;
      expected[lane] = expect_q[lane][ResultDelay];
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < L; lane++) begin
      expect_q[lane][1] <= arrival[lane];
      for (int stage = 2; stage <= ResultDelay; stage++) begin
        expect_q[lane][stage] <= expect_q[lane][stage-1];
      end
    end
  end

  // Count accepted new orders, replaces and legs, those checked against plan edges and the
  // plan rejects, and report them at the end
  int unsigned checked;
  int unsigned edge_checked;
  int unsigned plan_rejected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checked <= 0;
      edge_checked <= 0;
      plan_rejected <= 0;
    end else begin
      int unsigned accepts;
      int unsigned edges;
      int unsigned rejects;
      accepts = 0;
      edges   = 0;
      rejects = 0;
      for (int lane = 0; lane < L; lane++) begin
        if (lane_res_valid[lane] && lane_res[lane].reason == RSN_NONE && expected[lane].gated) begin
          accepts++;
          if (expected[lane].plan.state == PLAN_CONTINUOUS ||
              expected[lane].plan.state == PLAN_AUCTION) begin
            edges++;
          end
        end
        if (lane_res_valid[lane] && plan_reason(lane_res[lane].reason)) rejects++;
      end
      checked <= checked + accepts;
      edge_checked <= edge_checked + edges;
      plan_rejected <= plan_rejected + rejects;
    end
  end

  final
    $display(
        "mrg_sva_band: %0d accepts inside the band, %0d inside plan edges, %0d plan rejects",
        checked,
        edge_checked,
        plan_rejected
    );

  for (genvar lane = 0; lane < L; lane++) begin : g_lane
    // One lane result per message, in A + 6
    a_result_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        msg_valid[lane] |-> ##(ResultDelay) lane_res_valid[lane])
    else $error("mrg_sva_band: lane %0d result missing", lane);

    a_result_cause :
    assert property (@(posedge clk) disable iff (!rst_n) lane_res_valid[lane] |-> $past(
        msg_valid[lane], ResultDelay
    ))
    else $error("mrg_sva_band: lane %0d result without a message", lane);

    // An accepted new order or replace lies inside the band committed at its arrival
    a_band :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_res_valid[lane] && lane_res[lane].reason == RSN_NONE && expected[lane].gated |->
        expected[lane].band.valid && expected[lane].price >= expected[lane].band.low &&
        expected[lane].price <= expected[lane].band.high)
    else $error("mrg_sva_band: lane %0d accepted outside the band in force at arrival", lane);

    // A new order, replace or leg that passes in CONTINUOUS or AUCTION lies on the inner
    // side of the plan edge for its side
    a_plan_edge :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_res_valid[lane] && lane_res[lane].reason == RSN_NONE && expected[lane].gated &&
        (expected[lane].plan.state == PLAN_CONTINUOUS ||
        expected[lane].plan.state == PLAN_AUCTION) |->
        (expected[lane].sell ? expected[lane].price >= expected[lane].plan.low :
        expected[lane].price <= expected[lane].plan.high))
    else $error("mrg_sva_band: lane %0d accepted beyond the plan edge in force at arrival", lane);

    // None passes in HALTED, or in UNKNOWN when the instrument requires a plan
    a_plan_halted :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_res_valid[lane] && lane_res[lane].reason == RSN_NONE && expected[lane].gated |->
        !(expected[lane].plan.state == PLAN_HALTED ||
        (expected[lane].plan.state == PLAN_UNKNOWN && expected[lane].plan_required)))
    else
      $error(
          "mrg_sva_band: lane %0d accepted in plan state %0d",
          lane,
          $sampled(expected[lane].plan.state)
      );

    // The lane reason is the lowest failing lane check, the notional check aside, which
    // ranks between MAX_QTY and the plan reasons
    a_reason :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_res_valid[lane] |-> lane_res[lane].reason == expected[lane].reason ||
        (lane_res[lane].reason == RSN_MAX_NOTIONAL && expected[lane].gated &&
        (expected[lane].reason == RSN_NONE || plan_reason(expected[lane].reason))))
    else
      $error(
          "mrg_sva_band: lane %0d reason %0d, expected %0d",
          lane,
          $sampled(lane_res[lane].reason),
          $sampled(expected[lane].reason)
      );

    // The tick size is the instrument's, and a received reject carries no amounts
    a_tick :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_res_valid[lane] |-> (expected[lane].received ? (lane_res[lane].tick == '0 &&
        lane_res[lane].notional == '0 && lane_res[lane].unit_notional == '0) :
        lane_res[lane].tick == expected[lane].tick))
    else $error("mrg_sva_band: lane %0d tick size or amounts wrong", lane);
  end

endmodule
