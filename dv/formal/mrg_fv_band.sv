// Collar band proof

module mrg_fv_band
  import mrg_pkg::*;
  import mrg_fv_pkg::*;
#(
    localparam mrg_cfg_t CFG = FvBandCfg,
    localparam int unsigned L = CFG.ord_lanes,
    localparam int unsigned Depth = CFG.instruments,
    localparam int unsigned IndexWidth = $clog2(Depth),
    localparam int unsigned SecIndexWidth = $clog2(CFG.securities)
) (
    input logic clk,
    input logic rst_n,

    // Table writes
    input logic      ins_wr_valid_i,
    input instr_wr_t ins_wr_i,
    input logic      band_wr_valid_i,
    input band_wr_t  band_wr_i,
    input logic      plan_wr_valid_i,
    input plan_wr_t  plan_wr_i,

    // Lane messages
    input logic       [L-1:0]                  early_valid_i,
    input ord_early_t [L-1:0]                  early_i,
    input logic       [L-1:0]                  msg_valid_i,
    input ord_kind_e  [L-1:0]                  kind_i,
    input logic       [L-1:0][ReasonWidth-1:0] rx_reason_i,
    input logic       [L-1:0]                  kill_i,
    input logic       [L-1:0]                  sell_i,
    input logic       [L-1:0][ InstrWidth-1:0] instrument_i,
    input logic       [L-1:0][ PriceWidth-1:0] price_i,
    input logic       [L-1:0][   QtyWidth-1:0] qty_i
);

  // The lane result comes five cycles after msg_valid, in A + 6
  localparam int unsigned ResultDelay = CollarResultOffset - 1;

  // Start in reset
  logic init_q = 1'b0;

  always_ff @(posedge clk) init_q <= 1'b1;

  always_comb begin
    if (!init_q) assume (!rst_n);
  end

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
    if (!band.valid || message.price < band.low || message.price > band.high) return RSN_PRICE_BAND;
    if (message.qty > ins.max_qty) return RSN_MAX_QTY;
    return plan_reason_of(message.sell, message.price, ins.plan_required, plan);
  endfunction

  // A plan entry as the writer produces it: a state that a status carries, with both edges
  // zero outside CONTINUOUS and AUCTION. The edges of those two states are left free, even
  // unordered, because no property depends on their order.
  function automatic logic plan_written(input plan_rec_t plan);
    case (plan.state)
      PLAN_CONTINUOUS, PLAN_AUCTION: return 1'b1;
      PLAN_NONE, PLAN_HALTED: return plan.low == '0 && plan.high == '0;
      default: return 1'b0;
    endcase
  endfunction

  // Record as the tables hold it, with the security modulo the security count
  function automatic instr_rec_t stored_of(input instr_rec_t ins);
    instr_rec_t stored;
    stored = ins;
    stored.security = SecWidth'(ins.security[SecIndexWidth-1:0]);
    return stored;
  endfunction

  // Design
  logic init_done;
  ord_msg_t [L-1:0] msg;
  logic [L-1:0] res_valid;
  lane_res_t [L-1:0] res;
  instr_rec_t [L-1:0][Depth-1:0] instr_word;
  band_rec_t [L-1:0][Depth-1:0] band_word;
  plan_rec_t [L-1:0][Depth-1:0] plan_word;
  logic [IndexWidth-1:0] init_index;

  always_comb begin
    for (int lane = 0; lane < L; lane++) begin
      msg[lane] = '0;
      msg[lane].kind = kind_i[lane];
      msg[lane].reason = rx_reason_i[lane];
      msg[lane].kill = kill_i[lane];
      msg[lane].sell = sell_i[lane];
      msg[lane].instrument = instrument_i[lane];
      msg[lane].price = price_i[lane];
      msg[lane].qty = qty_i[lane];
    end
  end

  mrg_fv_band_dut u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done_o    (init_done),
      .ins_wr_valid_i (ins_wr_valid_i),
      .ins_wr_i       (ins_wr_i),
      .band_wr_valid_i(band_wr_valid_i),
      .band_wr_i      (band_wr_i),
      .plan_wr_valid_i(plan_wr_valid_i),
      .plan_wr_i      (plan_wr_i),
      .early_valid_i  (early_valid_i),
      .early_i        (early_i),
      .msg_valid_i    (msg_valid_i),
      .msg_i          (msg),
      .res_valid_o    (res_valid),
      .res_o          (res),
      .instr_word_o   (instr_word),
      .band_word_o    (band_word),
      .plan_word_o    (plan_word),
      .init_index_o   (init_index)
  );

  // Traffic waits for the table clear, and a message without a receive reason names a
  // valid kind and an instrument in range, as the lane receiver guarantees
  m_quiet_in_init :
  assume property (@(posedge clk)
      (rst_n && init_done) ||
      (!ins_wr_valid_i && !band_wr_valid_i && !plan_wr_valid_i && msg_valid_i == '0));

  m_plan_written :
  assume property (@(posedge clk) !plan_wr_valid_i || plan_written(plan_wr_i.plan));

  for (genvar lane = 0; lane < L; lane++) begin : g_env
    m_decoded :
    assume property (@(posedge clk)
        rx_reason_i[lane] != RSN_NONE ||
        (kind_i[lane] != KIND_NONE && 32'(instrument_i[lane]) < Depth));
  end

  // Tables as committed

  // An instrument commit strobe is written two cycles later and seen by arrivals from then
  // on. A band or plan write is seen by arrivals from its own cycle on. The clear leaves
  // every plan entry UNKNOWN with zero edges, which is the zero word.
  instr_rec_t [Depth-1:0] instr_q;
  band_rec_t [Depth-1:0] band_q;
  plan_rec_t [Depth-1:0] plan_q;
  logic ins_valid_q1;
  logic ins_valid_q2;
  instr_wr_t ins_q1;
  instr_wr_t ins_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      instr_q <= '0;
      band_q <= '0;
      plan_q <= '0;
      ins_valid_q1 <= 1'b0;
      ins_valid_q2 <= 1'b0;
    end else begin
      ins_valid_q1 <= ins_wr_valid_i;
      ins_valid_q2 <= ins_valid_q1;
      if (ins_valid_q2 && 32'(ins_q2.instrument) < Depth) begin
        instr_q[ins_q2.instrument[IndexWidth-1:0]] <= stored_of(ins_q2.instr);
      end
      if (band_wr_valid_i && 32'(band_wr_i.instrument) < Depth) begin
        band_q[band_wr_i.instrument[IndexWidth-1:0]] <= band_wr_i.band;
      end
      if (plan_wr_valid_i && 32'(plan_wr_i.instrument) < Depth) begin
        plan_q[plan_wr_i.instrument[IndexWidth-1:0]] <= plan_wr_i.plan;
      end
    end
  end

  always_ff @(posedge clk) begin
    ins_q1 <= ins_wr_i;
    ins_q2 <= ins_q1;
  end

  // Carry each message with the record and band in force in its arrival cycle

  // In the msg_valid cycle A + 1 the registers hold every write up to the edge that ends A.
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
    logic [IndexWidth-1:0]  index;
  } expect_t;

  logic [L-1:0][ResultDelay:1] hist_q;
  expect_t expect_q[L][1:ResultDelay];
  expect_t [L-1:0] arrival;

  always_comb begin
    for (int lane = 0; lane < L; lane++) begin
      logic [IndexWidth-1:0] index;
      index = msg[lane].instrument[IndexWidth-1:0];
      arrival[lane].gated = msg[lane].reason == RSN_NONE &&
          (msg[lane].kind == KIND_NEW || msg[lane].kind == KIND_REPLACE);
      arrival[lane].sell = msg[lane].sell;
      arrival[lane].price = msg[lane].price;
      arrival[lane].band = band_q[index];
      arrival[lane].plan = plan_q[index];
      arrival[lane].plan_required = instr_q[index].plan_required;
      arrival[lane].reason = reason_of(msg[lane], instr_q[index], band_q[index], plan_q[index]);
      arrival[lane].tick = instr_q[index].tick;
      arrival[lane].received = msg[lane].reason != RSN_NONE;
      arrival[lane].index = index;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_q <= '0;
    end else begin
      for (int lane = 0; lane < L; lane++) begin
        hist_q[lane] <= {hist_q[lane][ResultDelay-1:1], msg_valid_i[lane]};
      end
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

  // Band writes of the last cycles, for the covers. At the result cycle A + 6 a write made
  // in cycle A + offset has age 6 - offset.
  localparam int unsigned BandHistory = CollarResultOffset + 2;

  typedef struct packed {
    logic                  valid;
    logic [IndexWidth-1:0] index;
    band_rec_t             old_band;
    band_rec_t             new_band;
  } band_event_t;

  band_event_t band_hist_q[1:BandHistory];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int age = 1; age <= BandHistory; age++) band_hist_q[age] <= '0;
    end else begin
      band_hist_q[1].valid <= band_wr_valid_i && 32'(band_wr_i.instrument) < Depth;
      band_hist_q[1].index <= band_wr_i.instrument[IndexWidth-1:0];
      band_hist_q[1].old_band <= band_q[band_wr_i.instrument[IndexWidth-1:0]];
      band_hist_q[1].new_band <= band_wr_i.band;
      for (int age = 2; age <= BandHistory; age++) band_hist_q[age] <= band_hist_q[age-1];
    end
  end

  // Plan writes of the same cycles
  typedef struct packed {
    logic                  valid;
    logic [IndexWidth-1:0] index;
    plan_rec_t             old_plan;
    plan_rec_t             new_plan;
  } plan_event_t;

  plan_event_t plan_hist_q[1:BandHistory];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int age = 1; age <= BandHistory; age++) plan_hist_q[age] <= '0;
    end else begin
      plan_hist_q[1].valid <= plan_wr_valid_i && 32'(plan_wr_i.instrument) < Depth;
      plan_hist_q[1].index <= plan_wr_i.instrument[IndexWidth-1:0];
      plan_hist_q[1].old_plan <= plan_q[plan_wr_i.instrument[IndexWidth-1:0]];
      plan_hist_q[1].new_plan <= plan_wr_i.plan;
      for (int age = 2; age <= BandHistory; age++) plan_hist_q[age] <= plan_hist_q[age-1];
    end
  end

  function automatic logic in_band(input logic [PriceWidth-1:0] price, input band_rec_t band);
    return band.valid && price >= band.low && price <= band.high;
  endfunction

  function automatic logic plan_reason(input logic [ReasonWidth-1:0] reason);
    return reason == RSN_HALTED || reason == RSN_LIMIT_UP || reason == RSN_LIMIT_DOWN;
  endfunction

  // Properties

  for (genvar lane = 0; lane < L; lane++) begin : g_lane
    expect_t expected;

    assign expected = expect_q[lane][ResultDelay];

    // One lane result per message, in A + 6
    a_result_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        res_valid[lane] == hist_q[lane][ResultDelay]);

    // An accepted new order or replace lies inside the band committed at its arrival
    a_band :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(res_valid[lane] && res[lane].reason == RSN_NONE && expected.gated) ||
        (expected.band.valid && expected.price >= expected.band.low &&
        expected.price <= expected.band.high));

    // A new order, replace or leg that passes in CONTINUOUS or AUCTION lies on the inner
    // side of the plan edge for its side
    a_plan_edge :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(res_valid[lane] && res[lane].reason == RSN_NONE && expected.gated &&
        (expected.plan.state == PLAN_CONTINUOUS || expected.plan.state == PLAN_AUCTION)) ||
        (expected.sell ? expected.price >= expected.plan.low :
        expected.price <= expected.plan.high));

    // None passes in HALTED, or in UNKNOWN when the instrument requires a plan
    a_plan_halted :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(res_valid[lane] && res[lane].reason == RSN_NONE && expected.gated) ||
        !(expected.plan.state == PLAN_HALTED ||
        (expected.plan.state == PLAN_UNKNOWN && expected.plan_required)));

    // The lane reason is the lowest failing lane check, the notional check aside, which
    // ranks between MAX_QTY and the plan reasons
    a_reason :
    assert property (@(posedge clk) disable iff (!rst_n)
        !res_valid[lane] || res[lane].reason == expected.reason ||
        (res[lane].reason == RSN_MAX_NOTIONAL && expected.gated &&
        (expected.reason == RSN_NONE || plan_reason(expected.reason))));

    // The tick size is the instrument's, and a received reject carries no amounts
    a_tick :
    assert property (@(posedge clk) disable iff (!rst_n)
        !res_valid[lane] || (expected.received ? (res[lane].tick == '0 &&
        res[lane].notional == '0 && res[lane].unit_notional == '0) :
        res[lane].tick == expected.tick));

    // Tables match the committed records once cleared
    for (genvar index = 0; index < Depth; index++) begin : g_word
      a_table :
      assert property (@(posedge clk) disable iff (!rst_n)
          init_done ? (instr_word[lane][index] == instr_q[index] &&
          band_word[lane][index] == band_q[index] && plan_word[lane][index] == plan_q[index]) :
          (32'(init_index) <= index || (instr_word[lane][index] == '0 &&
          band_word[lane][index] == '0 && plan_word[lane][index] == '0)));
    end

    // Reachability
    c_accept :
    cover property (@(posedge clk) disable iff (!rst_n)
        res_valid[lane] && res[lane].reason == RSN_NONE && expected.gated);

    c_band_reject :
    cover property (@(posedge clk) disable iff (!rst_n)
        res_valid[lane] && res[lane].reason == RSN_PRICE_BAND && expected.band.valid);

    // A band write to the message's instrument from two cycles before its arrival to two
    // cycles after, which moves the price across the band edge. The result follows the new
    // band for offsets up to 0 and the old band after.
    for (genvar offset = -2; offset <= 2; offset++) begin : g_offset
      localparam int unsigned Age = CollarResultOffset - offset;

      band_event_t write;

      assign write = band_hist_q[Age];

      c_band_write :
      cover property (@(posedge clk) disable iff (!rst_n)
          res_valid[lane] && expected.gated && write.valid && write.index == expected.index &&
          (res[lane].reason == RSN_NONE || res[lane].reason == RSN_PRICE_BAND) &&
          in_band(expected.price, write.old_band) != in_band(expected.price, write.new_band));
    end

    // Accepts on a plan edge, on the buy side at the high edge and on the sell side at the low
    c_continuous_edge :
    cover property (@(posedge clk) disable iff (!rst_n)
        res_valid[lane] && res[lane].reason == RSN_NONE && expected.gated &&
        expected.plan.state == PLAN_CONTINUOUS &&
        expected.price == (expected.sell ? expected.plan.low : expected.plan.high));

    c_auction_edge :
    cover property (@(posedge clk) disable iff (!rst_n)
        res_valid[lane] && res[lane].reason == RSN_NONE && expected.gated &&
        expected.plan.state == PLAN_AUCTION &&
        expected.price == (expected.sell ? expected.plan.low : expected.plan.high));

    // Rejects with each plan reason
    c_halted :
    cover property (@(posedge clk) disable iff (!rst_n)
        res_valid[lane] && res[lane].reason == RSN_HALTED && expected.plan.state == PLAN_HALTED);

    c_unknown_halted :
    cover property (@(posedge clk) disable iff (!rst_n)
        res_valid[lane] && res[lane].reason == RSN_HALTED &&
        expected.plan.state == PLAN_UNKNOWN);

    c_limit_up :
    cover property (@(posedge clk) disable iff (!rst_n)
        res_valid[lane] && res[lane].reason == RSN_LIMIT_UP);

    c_limit_down :
    cover property (@(posedge clk) disable iff (!rst_n)
        res_valid[lane] && res[lane].reason == RSN_LIMIT_DOWN);

    // Inside the auction collar and outside the band, which the band check still rejects
    c_auction_band_reject :
    cover property (@(posedge clk) disable iff (!rst_n)
        res_valid[lane] && res[lane].reason == RSN_PRICE_BAND && expected.band.valid &&
        expected.plan.state == PLAN_AUCTION && expected.price >= expected.plan.low &&
        expected.price <= expected.plan.high);

    // A plan write to the message's instrument from two cycles before its arrival to two
    // cycles after, which changes the plan check's outcome. The same rule as for a band
    // write applies.
    for (genvar offset = -2; offset <= 2; offset++) begin : g_plan_offset
      localparam int unsigned Age = CollarResultOffset - offset;

      plan_event_t write;

      assign write = plan_hist_q[Age];

      c_plan_write :
      cover property (@(posedge clk) disable iff (!rst_n)
          res_valid[lane] && expected.gated && write.valid && write.index == expected.index &&
          (res[lane].reason == RSN_NONE || plan_reason(res[lane].reason)) &&
          (plan_reason_of(expected.sell, expected.price, expected.plan_required,
          write.old_plan) == RSN_NONE) != (plan_reason_of(expected.sell, expected.price,
          expected.plan_required, write.new_plan) == RSN_NONE));
    end
  end

  a_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done || (instr_q == '0 && band_q == '0 && plan_q == '0));

endmodule
