// Exposure order stream

module mrg_expo_ord
  import mrg_pkg::*;
#(
    parameter mrg_cfg_t CFG = CFG_SMALL,
    parameter type iss_t = ord_iss_t,
    parameter type grp_iss_t = mrg_pkg::grp_iss_t,
    parameter type lane_t = lane_res_t,
    parameter type grp_lane_t = mrg_pkg::grp_lane_t,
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
    input  logic                        iss_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the kind, side, account and quantity of the issue, the group flag
    // and the two amounts of the lane result are used here.
    input  iss_t                        iss_i,
    input  grp_iss_t                    grp_iss_i,
    input  logic                        iss_lane_valid_i,
    input  lane_t                       iss_lane_i,
    // verilator lint_on UNUSEDSIGNAL
    input  grp_lane_t                   grp_lane_i,
    input  logic                        look_valid_i,
    input  look_t                       look_i,
    output logic      [ReasonWidth-1:0] reason_o,
    input  logic                        commit_valid_i,
    input  logic                        commit_accept_i,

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

  // Sides, indexed by the sell bit
  localparam int unsigned Sides = 2;
  localparam int unsigned Buy = 0;
  localparam int unsigned Sell = 1;

  // Held totals plus the last leg's notional, below 2^66
  localparam int unsigned GroupSumWidth = GroupTotalWidth + 1;

  typedef logic signed [HeadWidth-1:0] head_t;

  // Pipeline control
  logic [StageCommit:1] valid_q;
  ord_kind_e kind_q[1:StageCommit];
  logic [StageCommit:1] sell_q;
  logic [StageCommit:1] group_q;
  logic [AddrWidth-1:0] acct_q[1:StageCommit];
  logic [QtyWidth-1:0] new_qty_q[1:StageMax];

  // Commit of the previous cycle per side, matched a cycle early against every stage
  logic [AmountWidth-1:0] last_amount_q[Sides];
  logic [StageCommit:StageData] forward_hit_q[Sides];
  logic [AmountWidth-1:0] forward_amount[Sides][StageData:StageCommit];

  // Table reads
  logic read_needed;
  logic [Sides-1:0] read_side;
  logic [LimitWidth-1:0] limit_rd_data;
  limit_t limit_rd;
  logic [TotalWidth-1:0] reserved_rd[Sides];
  logic [TotalWidth-1:0] released_rd[Sides];
  logic [AmountWidth-1:0] limit_open_rd[Sides];
  logic [AmountWidth-1:0] limit_side_rd[Sides];

  // Headroom and reserved totals of both sides
  logic [TotalWidth-1:0] open_q[Sides];
  logic [TotalWidth-1:0] position_q;
  logic [AmountWidth-1:0] limit_open_q[Sides];
  logic [AmountWidth-1:0] limit_side_q[Sides];
  head_t position_wide;
  head_t position_term[Sides];
  head_t head_open[Sides];
  head_t head_side[Sides];
  logic [TotalWidth-1:0] reserved_q[Sides][StageHead:StageMerge];
  logic [WindowWidth-1:0] window_q[Sides][StageHead:StageMerge];
  head_t head_open_q[Sides][StageLook:StageMerge];
  head_t head_side_q[Sides][StageLook:StageMerge];

  // Group totals and the sides that carry a leg
  logic [GroupSumWidth-1:0] group_sum[Sides];
  logic [Sides-1:0] group_legs;
  logic [AmountWidth-1:0] group_total_q[Sides][StageMax:StageMerge];
  logic [Sides-1:0] group_legs_q[StageMax:StageMerge];
  logic [StageMerge:StageMax] group_over_q;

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
  logic [AmountWidth-1:0] single_new;
  logic [AmountWidth-1:0] old_side[Sides];

  // Commit stage
  head_t head_open_c_q[Sides];
  head_t head_side_c_q[Sides];
  logic [TotalWidth-1:0] reserved_c_q[Sides];
  logic [AmountWidth-1:0] old_c_q;
  logic [AmountWidth-1:0] new_c_q;
  logic [AmountWidth-1:0] old_side_c_q[Sides];
  logic [AmountWidth-1:0] new_side_c_q[Sides];
  logic [Sides-1:0] check_c_q;
  logic [Sides-1:0] write_c_q;
  logic over_c_q;
  logic [Sides-1:0] open_fail;
  logic [Sides-1:0] side_fail;
  logic increase;
  logic update;
  logic commit;
  logic [Sides-1:0] commit_side;
  logic [AmountWidth-1:0] amount[Sides];
  logic [TotalWidth-1:0] reserved_wr_data[Sides];
  logic [Sides-1:0] reserved_wr_en;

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
    group_q[1] <= grp_iss_i.group;
    acct_q[1] <= AddrWidth'(iss_i.account);
    new_qty_q[1] <= iss_i.qty;
    for (int stage = 1; stage < StageCommit; stage++) begin
      kind_q[stage+1]  <= kind_q[stage];
      sell_q[stage+1]  <= sell_q[stage];
      group_q[stage+1] <= group_q[stage];
      acct_q[stage+1]  <= acct_q[stage];
    end
    for (int stage = 1; stage < StageMax; stage++) begin
      new_qty_q[stage+1] <= new_qty_q[stage];
    end
  end

  // Take the previous commit into every stage of its key
  for (genvar side = 0; side < Sides; side++) begin : g_forward
    for (genvar stage = StageData; stage <= StageCommit; stage++) begin : g_stage
      assign forward_amount[side][stage] = forward_hit_q[side][stage] ? last_amount_q[side] : '0;
    end
  end

  // Read limits, reserved and released totals one cycle after issue. A group
  // reads both reserved totals, a single order those of its side.
  assign read_needed = valid_q[StageRead] &&
      (kind_q[StageRead] == KIND_NEW || kind_q[StageRead] == KIND_REPLACE);
  assign read_side[Buy] = read_needed && (group_q[StageRead] || !sell_q[StageRead]);
  assign read_side[Sell] = read_needed && (group_q[StageRead] || sell_q[StageRead]);
  assign released_rd_en_o = read_needed;
  assign released_rd_addr_o = acct_q[StageRead];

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
      .rd_en  (read_side[Buy]),
      .rd_addr(acct_q[StageRead]),
      .rd_data(reserved_rd[Buy]),
      .wr_en  (reserved_wr_en[Buy]),
      .wr_addr(init_valid_i ? init_addr_i : acct_q[StageCommit]),
      .wr_data(init_valid_i ? '0 : reserved_wr_data[Buy])
  );

  mrg_ram_1r1w #(
      .DEPTH(CFG.accounts),
      .WIDTH(TotalWidth)
  ) u_reserved_sell (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (read_side[Sell]),
      .rd_addr(acct_q[StageRead]),
      .rd_data(reserved_rd[Sell]),
      .wr_en  (reserved_wr_en[Sell]),
      .wr_addr(init_valid_i ? init_addr_i : acct_q[StageCommit]),
      .wr_data(init_valid_i ? '0 : reserved_wr_data[Sell])
  );

  // Form the open totals and limits of both sides
  assign limit_rd = limit_t'(limit_rd_data);
  assign released_rd[Buy] = released_rd_buy_i;
  assign released_rd[Sell] = released_rd_sell_i;
  assign limit_open_rd[Buy] = limit_rd.max_open_buy;
  assign limit_open_rd[Sell] = limit_rd.max_open_sell;
  assign limit_side_rd[Buy] = limit_rd.max_long;
  assign limit_side_rd[Sell] = limit_rd.max_short;

  always_ff @(posedge clk) begin
    position_q <= position_rd_i;
    for (int side = 0; side < Sides; side++) begin
      open_q[side] <= reserved_rd[side] - released_rd[side];
      limit_open_q[side] <= limit_open_rd[side];
      limit_side_q[side] <= limit_side_rd[side];
    end
  end

  // Exact headroom against the four limits
  assign position_wide = head_t'(signed'(position_q));
  assign position_term[Buy] = -position_wide;
  assign position_term[Sell] = position_wide;

  for (genvar side = 0; side < Sides; side++) begin : g_head
    assign head_open[side] = head_t'(limit_open_q[side]) - head_t'(open_q[side]);
    assign head_side[side] = head_t'(limit_side_q[side]) + position_term[side] -
        head_t'(open_q[side]);
  end

  always_ff @(posedge clk) begin
    for (int side = 0; side < Sides; side++) begin
      reserved_q[side][StageHead] <= reserved_rd[side];
      window_q[side][StageHead] <= WindowWidth'(forward_amount[side][StageData]);
      head_open_q[side][StageLook] <= head_open[side];
      head_side_q[side][StageLook] <= head_side[side];
      for (int stage = StageHead; stage < StageMerge; stage++) begin
        reserved_q[side][stage+1] <= reserved_q[side][stage];
        window_q[side][stage+1] <= window_q[side][stage] +
            WindowWidth'(forward_amount[side][stage]);
      end
      for (int stage = StageLook; stage < StageMerge; stage++) begin
        head_open_q[side][stage+1] <= head_open_q[side][stage];
        head_side_q[side][stage+1] <= head_side_q[side][stage];
      end
    end
  end

  // Add the last leg to its side of the held totals
  assign group_sum[Buy] = GroupSumWidth'(grp_lane_i.buy_held) +
      (sell_q[StageLook] ? '0 : GroupSumWidth'(iss_lane_i.notional));
  assign group_sum[Sell] = GroupSumWidth'(grp_lane_i.sell_held) +
      (sell_q[StageLook] ? GroupSumWidth'(iss_lane_i.notional) : '0);
  assign group_legs[Buy] = grp_lane_i.buy_legs || !sell_q[StageLook];
  assign group_legs[Sell] = grp_lane_i.sell_legs || sell_q[StageLook];

  // A total of 2^63 or more fails MAX_NOTIONAL, and its low bits are never reserved
  always_ff @(posedge clk) begin
    group_legs_q[StageMax] <= group_legs;
    group_over_q[StageMax] <= group_sum[Buy][GroupSumWidth-1:AmountWidth] != '0 ||
        group_sum[Sell][GroupSumWidth-1:AmountWidth] != '0;
    for (int side = 0; side < Sides; side++) begin
      group_total_q[side][StageMax] <= group_sum[side][AmountWidth-1:0];
    end
    for (int stage = StageMax; stage < StageMerge; stage++) begin
      group_legs_q[stage+1] <= group_legs_q[stage];
      group_over_q[stage+1] <= group_over_q[stage];
      for (int side = 0; side < Sides; side++) begin
        group_total_q[side][stage+1] <= group_total_q[side][stage];
      end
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

  // Register the old and new reservations, per side for a group and on the
  // order's own side for a single order
  assign single_new = (kind_q[StageMerge] == KIND_NEW) ? notional_q[StageMerge] : new_product;

  for (genvar side = 0; side < Sides; side++) begin : g_old
    assign old_side[side] = (sell_q[StageMerge] == 1'(side)) ? old_amount_q : '0;
  end

  always_ff @(posedge clk) begin
    old_amount_q <= (kind_q[StageOld] == KIND_REPLACE && hit_q[StageOld]) ? old_product : '0;
    new_c_q <= single_new;
    old_c_q <= old_amount_q;
    over_c_q <= group_q[StageMerge] && group_over_q[StageMerge];
    for (int side = 0; side < Sides; side++) begin
      if (group_q[StageMerge]) begin
        new_side_c_q[side] <= group_total_q[side][StageMerge];
        check_c_q[side] <= group_legs_q[StageMerge][side];
        write_c_q[side] <= 1'b1;
      end else begin
        new_side_c_q[side] <= (sell_q[StageMerge] == 1'(side)) ? single_new : '0;
        check_c_q[side] <= sell_q[StageMerge] == 1'(side);
        write_c_q[side] <= sell_q[StageMerge] == 1'(side);
      end
      old_side_c_q[side] <= old_side[side];
    end
  end

  // Fold the forwarded window and the old reservation into the commit operands
  always_ff @(posedge clk) begin
    for (int side = 0; side < Sides; side++) begin
      head_open_c_q[side] <= head_open_q[side][StageMerge] - head_t'(window_q[side][StageMerge]) -
          head_t'(forward_amount[side][StageMerge]) + head_t'(old_side[side]);
      head_side_c_q[side] <= head_side_q[side][StageMerge] - head_t'(window_q[side][StageMerge]) -
          head_t'(forward_amount[side][StageMerge]) + head_t'(old_side[side]);
      reserved_c_q[side] <= reserved_q[side][StageMerge] +
          TotalWidth'(window_q[side][StageMerge]) +
          TotalWidth'(forward_amount[side][StageMerge]) - TotalWidth'(old_side[side]);
    end
  end

  // Four compares in parallel against headroom less the commit of the cycle before.
  // A side that the order does not touch is masked by a registered flag.
  for (genvar side = 0; side < Sides; side++) begin : g_check
    assign open_fail[side] = check_c_q[side] && below_zero(
        head_open_c_q[side], new_side_c_q[side], forward_amount[side][StageCommit]
    );
    assign side_fail[side] = check_c_q[side] && below_zero(
        head_side_c_q[side], new_side_c_q[side], forward_amount[side][StageCommit]
    );
  end

  assign increase = new_c_q > old_c_q;
  assign update = valid_q[StageCommit] && (kind_q[StageCommit] == KIND_NEW ||
      (kind_q[StageCommit] == KIND_REPLACE && hit_q[StageCommit] && increase));

  // Lowest code first
  always_comb begin
    reason_o = RSN_NONE;
    if (update) begin
      if (over_c_q) begin
        reason_o = RSN_MAX_NOTIONAL;
      end else if (open_fail[Buy]) begin
        reason_o = RSN_OPEN_BUY;
      end else if (open_fail[Sell]) begin
        reason_o = RSN_OPEN_SELL;
      end else if (side_fail[Buy]) begin
        reason_o = RSN_LONG;
      end else if (side_fail[Sell]) begin
        reason_o = RSN_SHORT;
      end
    end
  end

  // Reserve on accept
  assign commit = commit_valid_i && commit_accept_i && update;

  for (genvar side = 0; side < Sides; side++) begin : g_reserve
    assign commit_side[side] = commit && write_c_q[side];
    assign amount[side] = new_side_c_q[side] - old_side_c_q[side];
    assign reserved_wr_data[side] = reserved_c_q[side] + TotalWidth'(new_side_c_q[side]) +
        TotalWidth'(forward_amount[side][StageCommit]);
    assign reserved_wr_en[side] = init_valid_i || commit_side[side];
  end

  // Match the commit against each order one stage before it is used. Only the
  // accept arrives late, so it meets the key compares at one AND gate.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int side = 0; side < Sides; side++) begin
        forward_hit_q[side] <= '0;
      end
    end else begin
      for (int side = 0; side < Sides; side++) begin
        for (int stage = StageData; stage <= StageCommit; stage++) begin
          forward_hit_q[side][stage] <= commit_side[side] && acct_q[stage-1] == acct_q[StageCommit];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int side = 0; side < Sides; side++) begin
      last_amount_q[side] <= amount[side];
    end
  end

`ifndef SYNTHESIS
  localparam logic [TotalWidth-1:0] OpenBound = TotalWidth'(1) << AmountWidth;

  logic [TotalWidth-1:0] released_q[Sides][StageHead:StageCommit];
  logic [TotalWidth-1:0] open_after[Sides];
  logic [TotalWidth-1:0] shadow_q[Sides][CFG.accounts];
  logic [Sides-1:0] last_side_q;
  logic [AddrWidth-1:0] last_acct_q;

  // Track the last commit, released totals and the latest reserved totals
  always_ff @(posedge clk) begin
    last_side_q <= commit_side;
    last_acct_q <= acct_q[StageCommit];
    for (int side = 0; side < Sides; side++) begin
      released_q[side][StageHead] <= released_rd[side];
      for (int stage = StageHead; stage < StageCommit; stage++) begin
        released_q[side][stage+1] <= released_q[side][stage];
      end
      if (init_valid_i) begin
        shadow_q[side][init_addr_i] <= '0;
      end else if (commit_side[side]) begin
        shadow_q[side][acct_q[StageCommit]] <= reserved_wr_data[side];
      end
    end
  end

  for (genvar side = 0; side < Sides; side++) begin : g_side_check
    logic read_q;
    logic read_q2;
    logic [TotalWidth-1:0] shadow_expected;

    // Keep the read flag two cycles in registers of this iteration. Verilator shares
    // one $past register across the iterations of a generate loop.
    always_ff @(posedge clk) begin
      read_q  <= read_side[side];
      read_q2 <= read_q;
    end

    assign open_after[side] = reserved_wr_data[side] - released_q[side][StageCommit];
    assign shadow_expected  = shadow_q[side][acct_q[StageCommit]] + TotalWidth'(amount[side]);

    // Open totals stay below 2^63 when read and after every accept
    assert property (@(posedge clk) disable iff (!rst_n) read_q2 |-> open_q[side] < OpenBound)
    else $error("mrg_expo_ord: open total read at or above 2^63");

    assert property (@(posedge clk) disable iff (!rst_n)
        commit_side[side] |-> open_after[side] < OpenBound)
    else $error("mrg_expo_ord: open total at or above 2^63 after accept");

    // Forwarding yields the youngest reserved total
    assert property (@(posedge clk) disable iff (!rst_n)
        commit_side[side] |-> reserved_wr_data[side] == shadow_expected)
    else $error("mrg_expo_ord: reserved total written is not the youngest plus the amount");

    for (genvar stage = StageData; stage <= StageCommit; stage++) begin : g_forward_check
      logic same_key;

      assign same_key = last_side_q[side] && last_acct_q == acct_q[stage];

      assert property (@(posedge clk) disable iff (!rst_n) forward_hit_q[side][stage] |-> same_key)
      else $error("mrg_expo_ord: forward from a commit of another key");

      assert property (@(posedge clk) disable iff (!rst_n)
          valid_q[stage] && same_key |-> forward_hit_q[side][stage])
      else $error("mrg_expo_ord: commit of the same key not forwarded");
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        reserved_wr_en[side] && !init_valid_i |-> commit_valid_i && commit_accept_i)
    else $error("mrg_expo_ord: reserved total written without accept");
  end

  // Updates only on accept, and never against a failing check
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_accept_i |-> commit_valid_i && reason_o == RSN_NONE)
  else $error("mrg_expo_ord: accept against an exposure reject");

  assert property (@(posedge clk) disable iff (!rst_n) !(init_valid_i && commit))
  else $error("mrg_expo_ord: commit during table clear");

  // A group issues as a new order
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q[StageRead] && group_q[StageRead] |-> kind_q[StageRead] == KIND_NEW)
  else $error("mrg_expo_ord: group issued with a kind other than new");

  // Stream alignment
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid_i == valid_q[StageCommit])
  else $error("mrg_expo_ord: commit not aligned with issue");

  assert property (@(posedge clk) disable iff (!rst_n) iss_lane_valid_i |-> valid_q[StageLook])
  else $error("mrg_expo_ord: lane result without issue");

  assert property (@(posedge clk) disable iff (!rst_n) look_valid_i |-> valid_q[StageLook])
  else $error("mrg_expo_ord: lookup without issue");
`endif

endmodule
