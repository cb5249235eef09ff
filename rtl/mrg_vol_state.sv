// Volatility state read-modify-write

module mrg_vol_state
  import mrg_pkg::*;
#(
    parameter mrg_cfg_t CFG = CFG_SMALL,
    parameter type class_t = mrg_pkg::class_rec_t
) (
    input logic clk,
    // The assertions also read the reset in their disable condition.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    output logic init_done_o,

    input logic                  op_valid_i,
    input logic                  op_update_i,
    input logic                  op_trade_i,
    input logic [InstrWidth-1:0] op_instrument_i,
    input logic [PriceWidth-1:0] op_price_i,
    input logic                  op_status_i,
    input logic                  op_gap_i,

    input class_t params_i,

    output logic                      res_valid_o,
    output logic   [  InstrWidth-1:0] res_instrument_o,
    output logic                      res_ref_valid_o,
    output logic   [  PriceWidth-1:0] res_ref_o,
    output logic   [  CountWidth-1:0] res_count_o,
    output logic                      res_weighted_o,
    output logic   [Moment1Width-1:0] res_moment1_o,
    output logic   [Moment2Width-1:0] res_moment2_o,
    output class_t                    res_params_o
);

  localparam int unsigned AddrWidth = $clog2(CFG.instruments);
  localparam int unsigned Window = 5;
  localparam int unsigned FracBits = 16;
  localparam int unsigned ExpSpan = KMax - KMin + 1;
  localparam int unsigned SquareWidth = 2 * DeltaWidth - 1;
  localparam int unsigned DiffWidth = PriceWidth + 1;
  localparam logic signed [DiffWidth-1:0] DeltaMax = DiffWidth'(2 ** (DeltaWidth - 1) - 1);
  localparam logic signed [DiffWidth-1:0] DeltaMin = -DiffWidth'(2 ** (DeltaWidth - 1));

  // Stored word
  typedef struct packed {
    logic                  gap;
    logic                  last_valid;
    logic [PriceWidth-1:0] last;
    logic                  ref_valid;
    logic [PriceWidth-1:0] ref_price;
  } price_t;

  typedef struct packed {
    logic [CountWidth-1:0]   count;
    logic [KWidth-1:0]       kw;
    logic                    weighted;
    logic [Moment1Width-1:0] moment1;
    logic [Moment2Width-1:0] moment2;
  } moment_t;

  typedef struct packed {
    price_t  price;
    moment_t moment;
  } word_t;

  // Moments with the flag that the next tick change converts to the weighted form
  typedef struct packed {
    moment_t moment;
    logic    converts;
  } tracked_t;

  // Update is set for a trade or a quote, and gap for a status that opens an auction or a halt
  typedef struct packed {
    logic                  update;
    logic                  trade;
    logic                  status;
    logic                  gap;
    logic [InstrWidth-1:0] instrument;
    logic [PriceWidth-1:0] price;
  } op_t;

  localparam int unsigned WordWidth = $bits(word_t);

  // Exponent as one-hot over KMin to KMax
  function automatic logic [ExpSpan-1:0] exponent_onehot(input logic [KWidth-1:0] exponent);
    logic [ExpSpan-1:0] onehot;
    for (int unsigned index = 0; index < ExpSpan; index++) begin
      onehot[index] = exponent == KWidth'(KMin + index);
    end
    return onehot;
  endfunction

  // Shifts selected by a one-hot exponent
  function automatic logic [Moment1Width-1:0] shift_right_signed(
      input logic [Moment1Width-1:0] value, input logic [ExpSpan-1:0] onehot);
    logic [Moment1Width-1:0] result;
    result = '0;
    for (int unsigned index = 0; index < ExpSpan; index++) begin
      if (onehot[index]) begin
        result |= Moment1Width'($signed(value) >>> (KMin + index));
      end
    end
    return result;
  endfunction

  function automatic logic [Moment2Width-1:0] shift_right(input logic [Moment2Width-1:0] value,
                                                          input logic [ExpSpan-1:0] onehot);
    logic [Moment2Width-1:0] result;
    result = '0;
    for (int unsigned index = 0; index < ExpSpan; index++) begin
      if (onehot[index]) begin
        result |= value >> (KMin + index);
      end
    end
    return result;
  endfunction

  function automatic logic [Moment1Width-1:0] scale_signed(input logic [Moment1Width-1:0] value,
                                                           input logic [ExpSpan-1:0] onehot);
    logic [Moment1Width-1:0] result;
    result = '0;
    for (int unsigned index = 0; index < ExpSpan; index++) begin
      if (onehot[index]) begin
        result |= value << (FracBits - KMin - index);
      end
    end
    return result;
  endfunction

  function automatic logic [Moment2Width-1:0] scale(input logic [Moment2Width-1:0] value,
                                                    input logic [ExpSpan-1:0] onehot);
    logic [Moment2Width-1:0] result;
    result = '0;
    for (int unsigned index = 0; index < ExpSpan; index++) begin
      if (onehot[index]) begin
        result |= value << (FracBits - KMin - index);
      end
    end
    return result;
  endfunction

  // Conversion pending once the count is one short of 2^kw
  function automatic logic converts_next(input logic [CountWidth-1:0] count,
                                         input logic [KWidth-1:0] kw, input logic weighted);
    logic [CountWidth-1:0] target;
    target = (CountWidth'(1'b1) << kw) - 1'b1;
    return !weighted && (count != '0) && (count == target);
  endfunction

  // Initialization clears every word
  logic                 init_busy_q;
  logic [AddrWidth-1:0] init_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy_q <= 1'b1;
      init_addr_q <= '0;
    end else if (init_busy_q) begin
      if (32'(init_addr_q) == CFG.instruments - 1) begin
        init_busy_q <= 1'b0;
      end
      init_addr_q <= init_addr_q + 1'b1;
    end
  end

  assign init_done_o = !init_busy_q;

  // Pipeline registers, numbered by cycles after U
  logic                  valid1_q;
  logic                  valid2_q;
  logic                  valid3_q;
  logic                  valid4_q;
  logic                  valid5_q;
  op_t                   op1_q;
  op_t                   op2_q;
  op_t                   op3_q;
  op_t                   op4_q;
  op_t                   op5_q;
  op_t                   op6_q;
  logic     [Window-1:0] match1_q;
  logic     [       2:0] match2_q;
  logic     [       1:0] match3_q;
  logic                  match4_q;
  price_t                price5_q;
  tracked_t              tracked5_q;
  class_t                params5_q;
  tracked_t              tracked6_q;

  // An operation reads its word in U and writes it back in U + 5, visible to reads from U + 6.
  // The read therefore misses the five operations before it, so compare against them once here
  // and carry the matches down the pipeline.
  op_t                   op0;
  op_t                   older       [Window];
  logic     [Window-1:0] match0;
  logic     [Window-1:0] older_valid;

  assign op0.update     = op_update_i && !op_status_i;
  assign op0.trade      = op_trade_i;
  assign op0.status     = op_status_i;
  assign op0.gap        = op_status_i && op_gap_i;
  assign op0.instrument = op_instrument_i;
  assign op0.price      = op_price_i;

  assign older_valid    = {valid5_q, valid4_q, valid3_q, valid2_q, valid1_q};
  assign older[0]       = op1_q;
  assign older[1]       = op2_q;
  assign older[2]       = op3_q;
  assign older[3]       = op4_q;
  assign older[4]       = op5_q;

  always_comb begin
    for (int unsigned index = 0; index < Window; index++) begin
      match0[index] = older_valid[index] && (older[index].instrument == op0.instrument);
    end
  end

  // State memory
  logic                  wr_en;
  logic  [AddrWidth-1:0] wr_addr;
  word_t                 wr_word;
  logic  [WordWidth-1:0] rd_data;

  assign wr_en   = init_busy_q || (valid5_q && (op5_q.update || op5_q.status));
  assign wr_addr = init_busy_q ? init_addr_q : AddrWidth'(op5_q.instrument);

  always_comb begin
    wr_word.price  = '0;
    wr_word.moment = '0;
    if (!init_busy_q) begin
      wr_word.price  = price5_q;
      wr_word.moment = tracked5_q.moment;
    end
  end

  mrg_ram_1r1w #(
      .DEPTH(CFG.instruments),
      .WIDTH(WordWidth)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (op_valid_i),
      .rd_addr(AddrWidth'(op0.instrument)),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_word)
  );

  // U + 1: forward prices from the operations in flight, which need no arithmetic
  logic                  last_hit;
  logic [PriceWidth-1:0] last_forward;
  logic                  ref_hit;
  logic [PriceWidth-1:0] ref_forward;
  logic                  gap_hit;
  logic                  gap_forward;
  logic                  valid_hit;
  logic                  valid_forward;
  logic                  valid_from_gap;
  op_t                   inflight       [Window];

  assign inflight[0] = op2_q;
  assign inflight[1] = op3_q;
  assign inflight[2] = op4_q;
  assign inflight[3] = op5_q;
  assign inflight[4] = op6_q;

  // Scan oldest first, so the youngest match wins. A trade sets last_valid to the inverse of
  // the gap before it, which may still be the stored one, so valid_from_gap defers that case to
  // the memory word in U + 2.
  always_comb begin
    last_hit       = 1'b0;
    last_forward   = '0;
    ref_hit        = 1'b0;
    ref_forward    = '0;
    gap_hit        = 1'b0;
    gap_forward    = 1'b0;
    valid_hit      = 1'b0;
    valid_forward  = 1'b0;
    valid_from_gap = 1'b0;
    for (int index = Window - 1; index >= 0; index--) begin
      if (match1_q[index] && inflight[index].trade) begin
        last_hit       = 1'b1;
        last_forward   = inflight[index].price;
        valid_hit      = 1'b1;
        valid_forward  = !gap_forward;
        valid_from_gap = !gap_hit;
      end
      if (match1_q[index] && inflight[index].update) begin
        ref_hit     = 1'b1;
        ref_forward = inflight[index].price;
      end
      if (match1_q[index] && inflight[index].status) begin
        gap_hit     = 1'b1;
        gap_forward = inflight[index].gap;
        if (inflight[index].gap) begin
          valid_hit      = 1'b1;
          valid_forward  = 1'b0;
          valid_from_gap = 1'b0;
        end
      end
    end
  end

  logic                      last_hit2_q;
  logic     [PriceWidth-1:0] last_forward2_q;
  logic                      ref_hit2_q;
  logic     [PriceWidth-1:0] ref_forward2_q;
  logic                      gap_hit2_q;
  logic                      gap_forward2_q;
  logic                      valid_hit2_q;
  logic                      valid_forward2_q;
  logic                      valid_from_gap2_q;
  logic                      moment_hit2_q;
  tracked_t                  moment_forward2_q;
  word_t                     ram2_q;
  class_t                    params2_q;

  always_ff @(posedge clk) begin
    last_hit2_q       <= last_hit;
    last_forward2_q   <= last_forward;
    ref_hit2_q        <= ref_hit;
    ref_forward2_q    <= ref_forward;
    gap_hit2_q        <= gap_hit;
    gap_forward2_q    <= gap_forward;
    valid_hit2_q      <= valid_hit;
    valid_forward2_q  <= valid_forward;
    valid_from_gap2_q <= valid_from_gap;
    moment_hit2_q     <= match1_q[3] || match1_q[4];
    moment_forward2_q <= match1_q[3] ? tracked5_q : tracked6_q;
    ram2_q            <= rd_data;
    params2_q         <= params_i;
  end

  // U + 2: resolve prices and the tick change
  price_t                    price_before;
  price_t                    price_after;
  logic                      tick;
  logic     [ DiffWidth-1:0] difference;
  logic     [DeltaWidth-1:0] delta;
  tracked_t                  ram_tracked;
  tracked_t                  tracked2;

  always_comb begin
    price_before.gap = gap_hit2_q ? gap_forward2_q : ram2_q.price.gap;
    if (!valid_hit2_q) begin
      price_before.last_valid = ram2_q.price.last_valid;
    end else if (valid_from_gap2_q) begin
      price_before.last_valid = !ram2_q.price.gap;
    end else begin
      price_before.last_valid = valid_forward2_q;
    end
    price_before.last      = last_hit2_q ? last_forward2_q : ram2_q.price.last;
    price_before.ref_valid = ram2_q.price.ref_valid || ref_hit2_q;
    price_before.ref_price = ref_hit2_q ? ref_forward2_q : ram2_q.price.ref_price;

    // A trade in a gap leaves last_valid clear, which the gap already implies
    price_after            = price_before;
    if (op2_q.trade) begin
      price_after.last_valid = !price_before.gap;
      price_after.last       = op2_q.price;
    end
    if (op2_q.update) begin
      price_after.ref_valid = 1'b1;
      price_after.ref_price = op2_q.price;
    end
    if (op2_q.status) begin
      price_after.gap = op2_q.gap;
      if (op2_q.gap) begin
        price_after.last_valid = 1'b0;
      end
    end
  end

  assign tick       = op2_q.trade && price_before.last_valid && !price_before.gap;
  assign difference = DiffWidth'(op2_q.price) - DiffWidth'(price_before.last);

  // Saturate the change to the signed delta range
  always_comb begin
    if ($signed(difference) > DeltaMax) begin
      delta = DeltaWidth'(DeltaMax);
    end else if ($signed(difference) < DeltaMin) begin
      delta = DeltaWidth'(DeltaMin);
    end else begin
      delta = difference[DeltaWidth-1:0];
    end
  end

  assign ram_tracked.moment = ram2_q.moment;
  assign ram_tracked.converts = converts_next(
      ram2_q.moment.count, ram2_q.moment.kw, ram2_q.moment.weighted
  );

  // Pick the newest source: write-back register, earlier forward, then memory
  always_comb begin
    if (match2_q[2]) begin
      tracked2 = tracked5_q;
    end else if (moment_hit2_q) begin
      tracked2 = moment_forward2_q;
    end else begin
      tracked2 = ram_tracked;
    end
  end

  price_t                    price3_q;
  logic                      tick3_q;
  logic     [DeltaWidth-1:0] delta3_q;
  tracked_t                  tracked3_q;
  class_t                    params3_q;
  logic     [    KWidth-1:0] k3_q;

  always_ff @(posedge clk) begin
    price3_q   <= price_after;
    tick3_q    <= tick;
    delta3_q   <= delta;
    tracked3_q <= tracked2;
    params3_q  <= params2_q;
    k3_q       <= clamp_k(params2_q.k);
  end

  // U + 3: square the change and form the terms
  tracked_t                    tracked3;
  logic     [ SquareWidth-1:0] square;
  logic     [Moment1Width-1:0] delta_wide;
  logic     [Moment2Width-1:0] square_wide;
  logic     [     ExpSpan-1:0] k_onehot;
  logic     [     ExpSpan-1:0] kw_onehot;

  assign tracked3    = match3_q[1] ? tracked5_q : tracked3_q;
  assign square      = SquareWidth'($signed(delta3_q) * $signed(delta3_q));
  assign delta_wide  = Moment1Width'($signed(delta3_q));
  assign square_wide = Moment2Width'(square);
  assign k_onehot    = exponent_onehot(k3_q);

  // Take kw before the last snoop. A conversion needs a count of at least 15, so the
  // operation that recorded kw is never the one just ahead.
  assign kw_onehot   = exponent_onehot(tracked3.moment.kw);

  price_t                      price4_q;
  logic                        tick4_q;
  tracked_t                    tracked4_q;
  class_t                      params4_q;
  logic     [      KWidth-1:0] k4_q;
  logic     [     ExpSpan-1:0] k_onehot4_q;
  logic     [     ExpSpan-1:0] kw_onehot4_q;
  logic     [Moment1Width-1:0] count_term1_q;
  logic     [Moment2Width-1:0] count_term2_q;
  logic     [Moment1Width-1:0] weight_term1_q;
  logic     [Moment2Width-1:0] weight_term2_q;
  logic     [Moment1Width-1:0] convert_term1_q;
  logic     [Moment2Width-1:0] convert_term2_q;

  always_ff @(posedge clk) begin
    price4_q        <= price3_q;
    tick4_q         <= tick3_q;
    tracked4_q      <= tracked3;
    params4_q       <= params3_q;
    k4_q            <= k3_q;
    k_onehot4_q     <= k_onehot;
    kw_onehot4_q    <= kw_onehot;
    count_term1_q   <= delta_wide;
    count_term2_q   <= square_wide;
    weight_term1_q  <= scale_signed(delta_wide, k_onehot);
    weight_term2_q  <= scale(square_wide, k_onehot);
    convert_term1_q <= scale_signed(delta_wide, kw_onehot);
    convert_term2_q <= scale(square_wide, kw_onehot);
  end

  // U + 4: update loop, one addition per field
  tracked_t                    state;
  tracked_t                    updated;
  logic                        use_weighted;
  logic                        use_convert;
  logic                        use_count;
  logic     [Moment1Width-1:0] base1;
  logic     [Moment1Width-1:0] decay1;
  logic     [Moment1Width-1:0] term1;
  logic     [Moment2Width-1:0] base2;
  logic     [Moment2Width-1:0] decay2;
  logic     [Moment2Width-1:0] term2;

  assign state        = match4_q ? tracked5_q : tracked4_q;
  assign use_weighted = tick4_q && state.moment.weighted;
  assign use_convert  = tick4_q && !state.moment.weighted && state.converts;
  assign use_count    = tick4_q && !state.moment.weighted && !state.converts;

  // Operands: base plus decay plus term, with the decay negated. A conversion forms
  // (m + t) << s as (m << s) + (t << s), so the shift stays ahead of the add.
  always_comb begin
    base1  = use_convert ? scale_signed(state.moment.moment1, kw_onehot4_q) : state.moment.moment1;
    base2  = use_convert ? scale(state.moment.moment2, kw_onehot4_q) : state.moment.moment2;
    decay1 = use_weighted ? ~shift_right_signed(state.moment.moment1, k_onehot4_q) : '0;
    decay2 = use_weighted ? ~shift_right(state.moment.moment2, k_onehot4_q) : '0;

    term1  = '0;
    term2  = '0;
    if (use_weighted) begin
      term1 = weight_term1_q;
      term2 = weight_term2_q;
    end else if (use_convert) begin
      term1 = convert_term1_q;
      term2 = convert_term2_q;
    end else if (use_count) begin
      term1 = count_term1_q;
      term2 = count_term2_q;
    end
  end

  always_comb begin
    updated.moment.moment1 = base1 + decay1 + term1 + Moment1Width'(use_weighted);
    updated.moment.moment2 = base2 + decay2 + term2 + Moment2Width'(use_weighted);

    updated.moment.count = state.moment.count;
    updated.moment.kw = state.moment.kw;
    updated.moment.weighted = state.moment.weighted || use_convert;
    if (use_count || use_convert) begin
      updated.moment.count = state.moment.count + 1'b1;
    end
    if (use_count && (state.moment.count == '0)) begin
      updated.moment.kw = k4_q;
    end

    updated.converts =
        converts_next(updated.moment.count, updated.moment.kw, updated.moment.weighted);
  end

  // U + 5 and U + 6: write-back register and its delayed copy
  always_ff @(posedge clk) begin
    price5_q   <= price4_q;
    tracked5_q <= updated;
    params5_q  <= params4_q;
    tracked6_q <= tracked5_q;
  end

  // Operation fields along the pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid1_q <= 1'b0;
      valid2_q <= 1'b0;
      valid3_q <= 1'b0;
      valid4_q <= 1'b0;
      valid5_q <= 1'b0;
      match1_q <= '0;
      match2_q <= '0;
      match3_q <= '0;
      match4_q <= 1'b0;
    end else begin
      valid1_q <= op_valid_i;
      valid2_q <= valid1_q;
      valid3_q <= valid2_q;
      valid4_q <= valid3_q;
      valid5_q <= valid4_q;
      match1_q <= op_valid_i ? match0 : '0;
      match2_q <= match1_q[2:0];
      match3_q <= match2_q[1:0];
      match4_q <= match3_q[0];
    end
  end

  always_ff @(posedge clk) begin
    op1_q <= op0;
    op2_q <= op1_q;
    op3_q <= op2_q;
    op4_q <= op3_q;
    op5_q <= op4_q;
    op6_q <= op5_q;
  end

  // Result in U + 5, none for a status
  assign res_valid_o      = valid5_q && !op5_q.status;
  assign res_instrument_o = op5_q.instrument;
  assign res_ref_valid_o  = price5_q.ref_valid;
  assign res_ref_o        = price5_q.ref_price;
  assign res_count_o      = tracked5_q.moment.count;
  assign res_weighted_o   = tracked5_q.moment.weighted;
  assign res_moment1_o    = tracked5_q.moment.moment1;
  assign res_moment2_o    = tracked5_q.moment.moment2;
  assign res_params_o     = params5_q;

`ifndef SYNTHESIS
  // Reference copy of the memory, written with it
  word_t shadow_q[CFG.instruments];

  always_ff @(posedge clk) begin
    if (wr_en) begin
      shadow_q[wr_addr] <= wr_word;
    end
  end

  // State before the operation in U + 4: the write-back register or the copy
  word_t  expected_before;
  price_t expected_after;
  logic   expected_converts;

  always_comb begin
    expected_before = shadow_q[AddrWidth'(op4_q.instrument)];
    if (valid5_q && (op5_q.instrument == op4_q.instrument)) begin
      expected_before.price  = price5_q;
      expected_before.moment = tracked5_q.moment;
    end

    expected_after = expected_before.price;
    if (op4_q.trade) begin
      expected_after.last = op4_q.price;
      if (!expected_before.price.gap) begin
        expected_after.last_valid = 1'b1;
      end
    end
    if (op4_q.update) begin
      expected_after.ref_valid = 1'b1;
      expected_after.ref_price = op4_q.price;
    end
    if (op4_q.status) begin
      expected_after.gap = op4_q.gap;
      if (op4_q.gap) begin
        expected_after.last_valid = 1'b0;
      end
    end

    expected_converts = converts_next(expected_before.moment.count, expected_before.moment.kw,
                                      expected_before.moment.weighted);
  end

  // Forwarding picks the youngest older operation on the instrument
  assert property (@(posedge clk) disable iff (!rst_n)
      valid4_q |-> state.moment == expected_before.moment)
  else $error("mrg_vol_state: stale moments forwarded for instrument %0d", op4_q.instrument);

  assert property (@(posedge clk) disable iff (!rst_n)
      valid4_q |-> price4_q == expected_after && tick4_q == (op4_q.trade &&
          expected_before.price.last_valid && !expected_before.price.gap))
  else $error("mrg_vol_state: stale prices forwarded for instrument %0d", op4_q.instrument);

  assert property (@(posedge clk) disable iff (!rst_n)
      valid4_q |-> state.converts == expected_converts)
  else $error("mrg_vol_state: conversion flag out of step");

  // No operation during initialization
  assert property (@(posedge clk) disable iff (!rst_n) init_busy_q |-> !op_valid_i)
  else $error("mrg_vol_state: operation during initialization");

  // Stored words stay in their ranges
  assert property (@(posedge clk) disable iff (!rst_n)
      valid5_q && op5_q.update |->
      (tracked5_q.moment.weighted || tracked5_q.moment.count < (CountWidth'(1'b1) << KMax)) &&
      (tracked5_q.moment.count == '0 ||
       (tracked5_q.moment.kw >= KWidth'(KMin) && tracked5_q.moment.kw <= KWidth'(KMax))))
  else $error("mrg_vol_state: count or exponent out of range");

  // A status or a trade in a gap leaves the moments as they were
  assert property (@(posedge clk) disable iff (!rst_n)
      valid4_q && (op4_q.status || expected_before.price.gap) |-> updated.moment == state.moment)
  else $error("mrg_vol_state: moments changed in a gap for instrument %0d", op4_q.instrument);

  // Every stored word in a gap has last_valid clear
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_en |-> !(wr_word.price.gap && wr_word.price.last_valid))
  else $error("mrg_vol_state: last trade valid in a gap for instrument %0d", wr_addr);

  // A status writes no result
  assert property (@(posedge clk) disable iff (!rst_n) valid5_q && op5_q.status |-> !res_valid_o)
  else $error("mrg_vol_state: result for a status");

  // A gap comes only with a status, and a status is neither a trade nor a quote
  assert property (@(posedge clk) disable iff (!rst_n)
      valid1_q |-> !(op1_q.gap && !op1_q.status) && !(op1_q.status && op1_q.update) &&
                   !(op1_q.trade && !op1_q.update))
  else $error("mrg_vol_state: inconsistent operation flags");

  // Control state known out of reset
  logic [5:0] controls;

  assign controls = {valid1_q, valid2_q, valid3_q, valid4_q, valid5_q, init_busy_q};

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(controls))
  else $error("mrg_vol_state: unknown control state");
`endif

endmodule
