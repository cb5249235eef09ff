// Exposure order stream

module mrg_expo_ord
  import mrg_pkg::*;
#(
    parameter mrg_cfg_t CFG = CFG_SMALL,
    parameter type iss_t = ord_iss_t,
    parameter type lane_t = lane_res_t,
    parameter type look_t = oid_look_t,
    parameter type limit_t = acct_lim_t,
    localparam int unsigned AddrWidth = (CFG.accounts > 1) ? $clog2(CFG.accounts) : 1
) (
    input logic clk,
    // The assertions also read the reset in their disable condition.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // Table clear
    input logic                 init_valid_i,
    input logic [AddrWidth-1:0] init_addr_i,

    // Limit write, already delayed to its visibility cycle
    input logic                   limit_wr_valid_i,
    input logic   [AddrWidth-1:0] limit_wr_addr_i,
    input limit_t                 limit_wr_i,

    // Order stream
    input  logic                    iss_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the kind, side, account and quantity of the issue and the two
    // amounts of the lane result are used here.
    input  iss_t                    iss_i,
    input  logic                    iss_lane_valid_i,
    input  lane_t                   iss_lane_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                    look_valid_i,
    input  look_t                   look_i,
    output logic  [ReasonWidth-1:0] reason_o,
    input  logic                    commit_valid_i,
    input  logic                    commit_accept_i,

    // Report-side totals, order copy
    output logic                  released_rd_en_o,
    output logic [ AddrWidth-1:0] released_rd_addr_o,
    input  logic [TotalWidth-1:0] released_rd_buy_i,
    input  logic [TotalWidth-1:0] released_rd_sell_i,
    input  logic [TotalWidth-1:0] position_rd_i
);

  // Stages, in cycles after issue
  localparam int unsigned StageRead = 1;
  localparam int unsigned StageData = 2;
  localparam int unsigned StageHead = 3;
  localparam int unsigned StageLook = OidLookupOffset;
  localparam int unsigned StageMax = OidLookupOffset + 1;
  localparam int unsigned StageOld = OidLookupOffset + 3;
  localparam int unsigned StageMerge = CommitOffset - 1;
  localparam int unsigned StageCommit = CommitOffset;

  // Headroom and forwarded sums are kept modulo 2^66. With open totals below
  // 2^63, every difference that reaches a compare lies within 3 * 2^63 of zero,
  // so its sign is exact whatever the intermediate sums wrapped to.
  localparam int unsigned HeadWidth = TotalWidth + 2;
  localparam int unsigned WindowWidth = HeadWidth;
  localparam int unsigned LimitWidth = $bits(limit_t);

  typedef logic signed [HeadWidth-1:0] head_t;

  // Pipeline control
  logic [StageCommit:1] valid_q;
  ord_kind_e kind_q[1:StageCommit];
  logic [StageCommit:1] sell_q;
  logic [AddrWidth-1:0] acct_q[1:StageCommit];
  logic [QtyWidth-1:0] new_qty_q[1:StageMax];

  // Commit of the previous cycle, matched a cycle early against every stage
  logic [AmountWidth-1:0] last_amount_q;
  logic [StageCommit:StageData] forward_hit_q;
  logic [AmountWidth-1:0] forward_amount[StageData:StageCommit];

  // Table reads
  logic read_needed;
  logic [LimitWidth-1:0] limit_rd_data;
  logic [TotalWidth-1:0] reserved_buy_rd;
  logic [TotalWidth-1:0] reserved_sell_rd;
  limit_t limit_rd;
  logic [TotalWidth-1:0] reserved_rd;
  logic [TotalWidth-1:0] released_rd;
  logic [TotalWidth-1:0] open_rd;

  // Headroom and reserved totals
  logic [TotalWidth-1:0] open_q;
  logic [TotalWidth-1:0] position_q;
  logic [AmountWidth-1:0] limit_open_q;
  logic [AmountWidth-1:0] limit_side_q;
  head_t position_wide;
  head_t position_term;
  head_t head_open;
  head_t head_side;
  logic [TotalWidth-1:0] reserved_q[StageHead:StageMerge];
  logic [WindowWidth-1:0] window_q[StageHead:StageMerge];
  head_t head_open_q[StageLook:StageMerge];
  head_t head_side_q[StageLook:StageMerge];

  // Replace terms
  logic [StageCommit:StageMax] hit_q;
  logic [QtyWidth-1:0] live_qty_q;
  logic [UnitWidth-1:0] live_unit_q;
  logic [UnitWidth-1:0] new_unit_q;
  logic [QtyWidth-1:0] max_qty_q;
  logic [UnitWidth-1:0] max_unit_q;
  logic [AmountWidth-1:0] notional_q[StageMax:StageMerge];
  logic [AmountWidth-1:0] old_product;
  logic [AmountWidth-1:0] new_product;
  logic [AmountWidth-1:0] old_amount_q;

  // Commit stage
  head_t head_open_c_q;
  head_t head_side_c_q;
  logic [TotalWidth-1:0] reserved_c_q;
  logic [AmountWidth-1:0] old_c_q;
  logic [AmountWidth-1:0] new_c_q;
  logic open_fail;
  logic side_fail;
  logic increase;
  logic update;
  logic commit;
  logic [AmountWidth-1:0] amount;
  logic [TotalWidth-1:0] reserved_wr_data;
  logic reserved_buy_wr_en;
  logic reserved_sell_wr_en;

  // Headroom minus two amounts is negative. The two amounts are folded by one
  // carry-save level so that a single carry chain decides the sign.
  function automatic logic below_zero(input head_t head, input logic [AmountWidth-1:0] amount_a,
                                      input logic [AmountWidth-1:0] amount_b);
    logic [HeadWidth-1:0] x;
    logic [HeadWidth-1:0] y;
    logic [HeadWidth-1:0] z;
    logic [HeadWidth-1:0] sum;
    logic [HeadWidth-2:0] majority;
    logic [HeadWidth-1:0] diff;
    x = head;
    y = ~HeadWidth'(amount_a);
    z = ~HeadWidth'(amount_b);
    sum = x ^ y ^ z;
    majority = (x[HeadWidth-2:0] & y[HeadWidth-2:0]) | (x[HeadWidth-2:0] & z[HeadWidth-2:0]) |
        (y[HeadWidth-2:0] & z[HeadWidth-2:0]);
    diff = sum + {majority, 1'b1} + HeadWidth'(1);
    return diff[HeadWidth-1];
  endfunction

  // Shift control along the pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[StageCommit-1:1], iss_valid_i};
    end
  end

  always_ff @(posedge clk) begin
    kind_q[1] <= iss_i.kind;
    sell_q[1] <= iss_i.sell;
    acct_q[1] <= AddrWidth'(iss_i.account);
    new_qty_q[1] <= iss_i.qty;
    for (int stage = 1; stage < StageCommit; stage++) begin
      kind_q[stage+1] <= kind_q[stage];
      sell_q[stage+1] <= sell_q[stage];
      acct_q[stage+1] <= acct_q[stage];
    end
    for (int stage = 1; stage < StageMax; stage++) begin
      new_qty_q[stage+1] <= new_qty_q[stage];
    end
  end

  // Take the previous commit into every stage of its key
  for (genvar stage = StageData; stage <= StageCommit; stage++) begin : g_forward
    assign forward_amount[stage] = forward_hit_q[stage] ? last_amount_q : '0;
  end

  // Read limits, reserved and released totals one cycle after issue
  assign read_needed = valid_q[StageRead] &&
      (kind_q[StageRead] == KIND_NEW || kind_q[StageRead] == KIND_REPLACE);
  assign released_rd_en_o = read_needed;
  assign released_rd_addr_o = acct_q[StageRead];
  assign reserved_buy_wr_en = init_valid_i || (commit && !sell_q[StageCommit]);
  assign reserved_sell_wr_en = init_valid_i || (commit && sell_q[StageCommit]);

  mrg_ram_1r1w #(
      .DEPTH(CFG.accounts),
      .WIDTH(LimitWidth)
  ) u_limits (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (read_needed),
      .rd_addr(acct_q[StageRead]),
      .rd_data(limit_rd_data),
      .wr_en  (init_valid_i || limit_wr_valid_i),
      .wr_addr(init_valid_i ? init_addr_i : limit_wr_addr_i),
      .wr_data(init_valid_i ? '0 : limit_wr_i)
  );

  mrg_ram_1r1w #(
      .DEPTH(CFG.accounts),
      .WIDTH(TotalWidth)
  ) u_reserved_buy (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (read_needed && !sell_q[StageRead]),
      .rd_addr(acct_q[StageRead]),
      .rd_data(reserved_buy_rd),
      .wr_en  (reserved_buy_wr_en),
      .wr_addr(init_valid_i ? init_addr_i : acct_q[StageCommit]),
      .wr_data(init_valid_i ? '0 : reserved_wr_data)
  );

  mrg_ram_1r1w #(
      .DEPTH(CFG.accounts),
      .WIDTH(TotalWidth)
  ) u_reserved_sell (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (read_needed && sell_q[StageRead]),
      .rd_addr(acct_q[StageRead]),
      .rd_data(reserved_sell_rd),
      .wr_en  (reserved_sell_wr_en),
      .wr_addr(init_valid_i ? init_addr_i : acct_q[StageCommit]),
      .wr_data(init_valid_i ? '0 : reserved_wr_data)
  );

  // Select the order's side and form its open total
  assign limit_rd = limit_t'(limit_rd_data);
  assign reserved_rd = sell_q[StageData] ? reserved_sell_rd : reserved_buy_rd;
  assign released_rd = sell_q[StageData] ? released_rd_sell_i : released_rd_buy_i;
  assign open_rd = reserved_rd - released_rd;

  always_ff @(posedge clk) begin
    open_q <= open_rd;
    position_q <= position_rd_i;
    limit_open_q <= sell_q[StageData] ? limit_rd.max_open_sell : limit_rd.max_open_buy;
    limit_side_q <= sell_q[StageData] ? limit_rd.max_short : limit_rd.max_long;
  end

  // Exact headroom against both limits of the side
  assign position_wide = head_t'(signed'(position_q));
  assign position_term = sell_q[StageHead] ? position_wide : -position_wide;
  assign head_open = head_t'(limit_open_q) - head_t'(open_q);
  assign head_side = head_t'(limit_side_q) + position_term - head_t'(open_q);

  always_ff @(posedge clk) begin
    reserved_q[StageHead] <= reserved_rd;
    window_q[StageHead] <= WindowWidth'(forward_amount[StageData]);
    head_open_q[StageLook] <= head_open;
    head_side_q[StageLook] <= head_side;
    for (int stage = StageHead; stage < StageMerge; stage++) begin
      reserved_q[stage+1] <= reserved_q[stage];
      window_q[stage+1]   <= window_q[stage] + WindowWidth'(forward_amount[stage]);
    end
    for (int stage = StageLook; stage < StageMerge; stage++) begin
      head_open_q[stage+1] <= head_open_q[stage];
      head_side_q[stage+1] <= head_side_q[stage];
    end
  end

  // Capture lane result and target terms
  always_ff @(posedge clk) begin
    live_qty_q <= look_i.live_qty;
    live_unit_q <= look_i.live_unit;
    new_unit_q <= iss_lane_i.unit_notional;
    notional_q[StageMax] <= iss_lane_i.notional;
    for (int stage = StageMax; stage < StageMerge; stage++) begin
      notional_q[stage+1] <= notional_q[stage];
    end
    hit_q <= {hit_q[StageCommit-1:StageMax], look_valid_i && look_i.hit};
  end

  // Pending terms are the larger of live and requested
  always_ff @(posedge clk) begin
    max_qty_q  <= (live_qty_q > new_qty_q[StageMax]) ? live_qty_q : new_qty_q[StageMax];
    max_unit_q <= (live_unit_q > new_unit_q) ? live_unit_q : new_unit_q;
  end

  mrg_expo_mul #(
      .A_WIDTH  (QtyWidth),
      .B_WIDTH  (UnitWidth),
      .OUT_WIDTH(AmountWidth)
  ) u_old_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .a_i      (live_qty_q),
      .b_i      (live_unit_q),
      .product_o(old_product)
  );

  mrg_expo_mul #(
      .A_WIDTH  (QtyWidth),
      .B_WIDTH  (UnitWidth),
      .OUT_WIDTH(AmountWidth)
  ) u_new_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .a_i      (max_qty_q),
      .b_i      (max_unit_q),
      .product_o(new_product)
  );

  // Register the old and new reservations
  always_ff @(posedge clk) begin
    old_amount_q <= (kind_q[StageOld] == KIND_REPLACE && hit_q[StageOld]) ? old_product : '0;
    new_c_q <= (kind_q[StageMerge] == KIND_NEW) ? notional_q[StageMerge] : new_product;
  end

  // Fold the forwarded window and the old reservation into the commit operands
  always_ff @(posedge clk) begin
    head_open_c_q <= head_open_q[StageMerge] - head_t'(window_q[StageMerge]) -
        head_t'(forward_amount[StageMerge]) + head_t'(old_amount_q);
    head_side_c_q <= head_side_q[StageMerge] - head_t'(window_q[StageMerge]) -
        head_t'(forward_amount[StageMerge]) + head_t'(old_amount_q);
    reserved_c_q <= reserved_q[StageMerge] + TotalWidth'(window_q[StageMerge]) +
        TotalWidth'(forward_amount[StageMerge]) - TotalWidth'(old_amount_q);
    old_c_q <= old_amount_q;
  end

  // Check against headroom less the commit of the cycle before
  assign open_fail = below_zero(head_open_c_q, new_c_q, forward_amount[StageCommit]);
  assign side_fail = below_zero(head_side_c_q, new_c_q, forward_amount[StageCommit]);
  assign increase = new_c_q > old_c_q;
  assign update = valid_q[StageCommit] && (kind_q[StageCommit] == KIND_NEW ||
      (kind_q[StageCommit] == KIND_REPLACE && hit_q[StageCommit] && increase));

  always_comb begin
    reason_o = RSN_NONE;
    if (update) begin
      if (open_fail) begin
        reason_o = sell_q[StageCommit] ? RSN_OPEN_SELL : RSN_OPEN_BUY;
      end else if (side_fail) begin
        reason_o = sell_q[StageCommit] ? RSN_SHORT : RSN_LONG;
      end
    end
  end

  // Reserve on accept
  assign commit = commit_valid_i && commit_accept_i && update;
  assign amount = new_c_q - old_c_q;
  assign reserved_wr_data = reserved_c_q + TotalWidth'(new_c_q) +
      TotalWidth'(forward_amount[StageCommit]);

  // Match the commit against each order one stage before it is used. Only the
  // accept arrives late, so it meets the key compares at one AND gate.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_hit_q <= '0;
    end else begin
      for (int stage = StageData; stage <= StageCommit; stage++) begin
        forward_hit_q[stage] <= commit && acct_q[stage-1] == acct_q[StageCommit] &&
            sell_q[stage-1] == sell_q[StageCommit];
      end
    end
  end

  always_ff @(posedge clk) begin
    last_amount_q <= amount;
  end

`ifndef SYNTHESIS
  localparam logic [TotalWidth-1:0] OpenBound = TotalWidth'(1) << AmountWidth;

  logic [TotalWidth-1:0] released_q[StageHead:StageCommit];
  logic [TotalWidth-1:0] open_after;
  logic [TotalWidth-1:0] shadow_q[2][CFG.accounts];
  logic [TotalWidth-1:0] shadow_expected;
  logic last_valid_q;
  logic [AddrWidth-1:0] last_acct_q;
  logic last_sell_q;

  // Track the last commit, released totals and the latest reserved totals
  always_ff @(posedge clk) begin
    last_valid_q <= commit;
    last_acct_q <= acct_q[StageCommit];
    last_sell_q <= sell_q[StageCommit];
    released_q[StageHead] <= released_rd;
    for (int stage = StageHead; stage < StageCommit; stage++) begin
      released_q[stage+1] <= released_q[stage];
    end
    if (init_valid_i) begin
      shadow_q[0][init_addr_i] <= '0;
      shadow_q[1][init_addr_i] <= '0;
    end else if (commit) begin
      shadow_q[sell_q[StageCommit]][acct_q[StageCommit]] <= reserved_wr_data;
    end
  end

  assign open_after = reserved_wr_data - released_q[StageCommit];
  assign shadow_expected = shadow_q[sell_q[StageCommit]][acct_q[StageCommit]] + TotalWidth'(amount);

  // Open totals stay below 2^63 when read and after every accept
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q[StageHead] && (kind_q[StageHead] == KIND_NEW || kind_q[StageHead] == KIND_REPLACE)
      |-> open_q < OpenBound)
  else $error("mrg_expo_ord: open total read at or above 2^63");

  assert property (@(posedge clk) disable iff (!rst_n) commit |-> open_after < OpenBound)
  else $error("mrg_expo_ord: open total at or above 2^63 after accept");

  // Forwarding yields the youngest reserved total
  assert property (@(posedge clk) disable iff (!rst_n)
      commit |-> reserved_wr_data == shadow_expected)
  else $error("mrg_expo_ord: reserved total written is not the youngest plus the amount");

  for (genvar stage = StageData; stage <= StageCommit; stage++) begin : g_forward_check
    logic same_key;

    assign same_key = last_valid_q && last_acct_q == acct_q[stage] && last_sell_q == sell_q[stage];

    assert property (@(posedge clk) disable iff (!rst_n) forward_hit_q[stage] |-> same_key)
    else $error("mrg_expo_ord: forward from a commit of another key");

    assert property (@(posedge clk) disable iff (!rst_n)
        valid_q[stage] && same_key |-> forward_hit_q[stage])
    else $error("mrg_expo_ord: commit of the same key not forwarded");
  end

  // Updates only on accept, and never against a failing check
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_accept_i |-> commit_valid_i && reason_o == RSN_NONE)
  else $error("mrg_expo_ord: accept against an exposure reject");

  assert property (@(posedge clk) disable iff (!rst_n)
      (reserved_buy_wr_en || reserved_sell_wr_en) && !init_valid_i |->
      commit_valid_i && commit_accept_i)
  else $error("mrg_expo_ord: reserved total written without accept");

  assert property (@(posedge clk) disable iff (!rst_n) !(init_valid_i && commit))
  else $error("mrg_expo_ord: commit during table clear");

  // Stream alignment
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid_i == valid_q[StageCommit])
  else $error("mrg_expo_ord: commit not aligned with issue");

  assert property (@(posedge clk) disable iff (!rst_n) iss_lane_valid_i |-> valid_q[StageLook])
  else $error("mrg_expo_ord: lane result without issue");

  assert property (@(posedge clk) disable iff (!rst_n) look_valid_i |-> valid_q[StageLook])
  else $error("mrg_expo_ord: lookup without issue");
`endif

endmodule
