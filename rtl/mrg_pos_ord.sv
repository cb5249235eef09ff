// Share limits order stream

module mrg_pos_ord
  import mrg_pkg::*;
#(
    parameter mrg_cfg_t CFG = CFG_SMALL,
    parameter type iss_t = ord_iss_t,
    parameter type grp_iss_t = mrg_pkg::grp_iss_t,
    parameter type pos_lane_t = mrg_pkg::pos_lane_t,
    parameter type look_t = oid_look_t,
    localparam int unsigned AddrWidth = (CFG.securities > 1) ? $clog2(CFG.securities) : 1,
    localparam int unsigned Sides = 2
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
    input  logic                        iss_valid_i,
    input  logic                        pos_valid_i,
    input  logic                        look_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the kind of the issue, the group flag, the low bits of each
    // security, the fields of the share terms and the target's hit and live
    // quantity are used here.
    input  iss_t                        iss_i,
    input  grp_iss_t                    grp_iss_i,
    input  pos_lane_t                   pos_i,
    input  look_t                       look_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic      [ReasonWidth-1:0] reason_o,
    input  logic                        commit_valid_i,
    input  logic                        commit_accept_i,

    // Order copies. Copy k of every table is read at the security of leg k,
    // the reserved copies on the leg's side only.
    output logic [LegMax-1:0]                                            rd_en_o,
    output logic [LegMax-1:0][     Sides-1:0]                            reserved_rd_en_o,
    output logic [LegMax-1:0][ AddrWidth-1:0]                            rd_addr_o,
    input  logic [LegMax-1:0][    LegMax-1:0][Sides-1:0][ShareWidth-1:0] reserved_rd_i,
    input  logic [LegMax-1:0][    LegMax-1:0][Sides-1:0][ShareWidth-1:0] released_rd_i,
    input  logic [LegMax-1:0][ShareWidth-1:0]                            position_rd_i,

    // Reserved write of leg table j, to every copy of the side's table
    output logic [LegMax-1:0][     Sides-1:0] reserved_wr_en_o,
    output logic [LegMax-1:0][ AddrWidth-1:0] reserved_wr_addr_o,
    output logic [LegMax-1:0][ShareWidth-1:0] reserved_wr_data_o
);

  // Stages, in cycles after issue
  localparam int unsigned StageRead = PosIssueOffset;
  localparam int unsigned StageData = StageRead + 1;
  localparam int unsigned StageSum = StageData + 1;
  localparam int unsigned StageOpen = StageSum + 1;
  localparam int unsigned StageHead = StageOpen + 1;
  localparam int unsigned StageLook = OidLookupOffset;
  localparam int unsigned StageDiff = StageLook + 1;
  localparam int unsigned StageTerms = StageDiff + 1;
  localparam int unsigned StageMerge = CommitOffset - 1;
  localparam int unsigned StageCommit = CommitOffset;

  // Widths from the share terms. A commit forwards up to one quantity per
  // leg, and a window gathers the commits of StageData to StageMerge - 1.
  localparam int unsigned QtyBits = $bits(pos_i.legs[0].qty);
  localparam int unsigned TotalBits = $bits(pos_i.legs[0].total);
  localparam int unsigned LimitBits = $bits(pos_i.legs[0].limit);
  localparam int unsigned LiveBits = $bits(look_i.live_qty);
  localparam int unsigned DiffWidth = ((QtyBits > LiveBits) ? QtyBits : LiveBits) + 1;
  localparam int unsigned DWidth = (TotalBits > QtyBits) ? TotalBits : QtyBits;
  localparam int unsigned WindowAmounts = LegMax * (StageMerge - StageData);
  localparam int unsigned SumWidth = QtyBits + $clog2(LegMax);
  localparam int unsigned WindowWidth = QtyBits + $clog2(WindowAmounts);

  // Headroom is kept signed and two bits wider than the widest of its terms.
  // With open totals below 2^62 and positions within 2^63, every difference
  // that reaches a compare lies within 2^(HeadWidth - 1) of zero.
  localparam int unsigned HeadBase = (WindowWidth > ShareWidth) ? WindowWidth : ShareWidth;
  localparam int unsigned HeadWidth = ((DWidth > HeadBase) ? DWidth : HeadBase) + 2;

  typedef logic signed [HeadWidth-1:0] head_t;
  typedef logic [ShareWidth-1:0] share_t;

  // Pipeline control
  logic [StageCommit:1] valid_q;
  ord_kind_e kind_q[1:StageDiff];
  logic [StageRead:1] group_q;

  // Legs at the read stage, straight from the share terms
  logic unit_new;
  logic unit_replace;
  logic [LegMax-1:0] on_rd;
  logic [LegMax-1:0] sell_rd;
  logic [AddrWidth-1:0] security_rd[LegMax];

  // Legs along the pipeline
  logic [LegMax-1:0] on_q[StageData:StageCommit];
  logic [LegMax-1:0] sell_q[StageData:StageCommit];
  logic [AddrWidth-1:0] security_q[StageData:StageCommit][LegMax];
  logic [LegMax-1:0] check_q[StageData:StageDiff];
  logic [QtyBits-1:0] qty_q[StageData:StageDiff][LegMax];
  logic [TotalBits-1:0] total_q[StageData:StageDiff][LegMax];
  logic [LimitBits-1:0] limit_q[StageData:StageOpen][LegMax];

  // Table reads on each leg's side, reduced to carry-save form
  logic [LegMax-1:0][ShareWidth-1:0] reserved_side[LegMax];
  logic [LegMax-1:0][ShareWidth-1:0] released_side[LegMax];
  pos_carry_save_t open_words[LegMax];
  pos_carry_save_t open_words_q[LegMax];
  share_t position_q[LegMax];

  // Open totals and headroom
  share_t open[LegMax];
  share_t open_q[LegMax];
  head_t position_term_q[LegMax];
  head_t head[LegMax];
  head_t head_q[LegMax][StageHead:StageMerge];

  // Own reserved total of each leg in its own table, for the write
  share_t own_q[LegMax][StageSum:StageMerge];

  // Replace terms
  logic look_hit_q;
  logic [LiveBits-1:0] live_qty_q;
  logic [DiffWidth-1:0] diff;
  logic increase;
  logic replace;

  // Amounts and flags from StageTerms
  logic [LegMax-1:0] write_q[StageTerms:StageCommit];
  logic [LegMax-1:0] check_on_q[StageTerms:StageCommit];
  logic [QtyBits-1:0] amount_q[StageTerms:StageCommit][LegMax];
  logic [DWidth-1:0] d_q[StageTerms:StageCommit][LegMax];

  // Commit of the cycle before, as written
  logic [LegMax-1:0] last_commit_q;
  logic [LegMax-1:0] last_sell_q;
  logic [AddrWidth-1:0] last_security_q[LegMax];
  logic [QtyBits-1:0] last_amount_q[LegMax];

  // Forwarded commits
  logic [LegMax-1:0] data_match[LegMax];
  logic [LegMax-1:0] match[StageData:StageMerge][LegMax];
  logic [SumWidth-1:0] match_sum[StageData:StageMerge][LegMax];
  logic [LegMax-1:0] forward_hit_q[StageSum:StageCommit];
  logic [LegMax-1:0] forward_own_q[StageSum:StageCommit];
  logic [SumWidth-1:0] forward_sum_q[StageSum:StageCommit][LegMax];
  logic [SumWidth-1:0] forward[StageData:StageCommit][LegMax];
  logic [QtyBits-1:0] forward_own[StageData:StageCommit][LegMax];

  // Windows of forwarded commits, for the check and for the own table
  logic [WindowWidth-1:0] window_q[LegMax][StageSum:StageMerge];
  logic [WindowWidth-1:0] own_window_q[LegMax][StageSum:StageMerge];

  // Commit stage
  head_t head_commit_q[LegMax];
  share_t own_commit_q[LegMax];
  logic [LegMax-1:0] fail;
  logic long_fail;
  logic short_fail;
  logic commit;
  logic [LegMax-1:0] commit_leg;

  // Headroom minus two amounts is negative. The two amounts are folded by one
  // carry-save level so that a single carry chain decides the sign.
  function automatic logic below_zero(input head_t head_in, input logic [DWidth-1:0] amount_a,
                                      input logic [SumWidth-1:0] amount_b);
    logic [HeadWidth-1:0] x;
    logic [HeadWidth-1:0] y;
    logic [HeadWidth-1:0] z;
    logic [HeadWidth-1:0] sum;
    logic [HeadWidth-2:0] majority;
    logic [HeadWidth-1:0] diff_out;
    x = head_in;
    y = ~HeadWidth'(amount_a);
    z = ~HeadWidth'(amount_b);
    sum = x ^ y ^ z;
    majority = (x[HeadWidth-2:0] & y[HeadWidth-2:0]) | (x[HeadWidth-2:0] & z[HeadWidth-2:0]) |
        (y[HeadWidth-2:0] & z[HeadWidth-2:0]);
    diff_out = sum + {majority, 1'b1} + HeadWidth'(1);
    return diff_out[HeadWidth-1];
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
    kind_q[1]  <= iss_i.kind;
    group_q[1] <= grp_iss_i.group;
    for (int stage = 1; stage < StageDiff; stage++) begin
      kind_q[stage+1] <= kind_q[stage];
    end
    for (int stage = 1; stage < StageRead; stage++) begin
      group_q[stage+1] <= group_q[stage];
    end
  end

  // Pick the legs of the unit at the read stage. A new order or replace is
  // leg 0, and only a group has the others.
  assign unit_new = valid_q[StageRead] && kind_q[StageRead] == KIND_NEW;
  assign unit_replace = valid_q[StageRead] && kind_q[StageRead] == KIND_REPLACE &&
      !group_q[StageRead];

  for (genvar leg = 0; leg < LegMax; leg++) begin : g_read
    if (leg == 0) begin : g_first
      assign on_rd[leg] = pos_valid_i && pos_i.valid[leg] && (unit_new || unit_replace);
    end else begin : g_other
      assign on_rd[leg] = pos_valid_i && pos_i.valid[leg] && unit_new && group_q[StageRead];
    end
    assign sell_rd[leg] = pos_i.legs[leg].sell;
    assign security_rd[leg] = AddrWidth'(pos_i.legs[leg].security);
    assign rd_en_o[leg] = on_rd[leg];
    assign rd_addr_o[leg] = security_rd[leg];
    for (genvar side = 0; side < Sides; side++) begin : g_side
      assign reserved_rd_en_o[leg][side] = on_rd[leg] && sell_rd[leg] == 1'(side);
    end
  end

  // Carry the legs along. The flags of present legs are reset with the stage
  // valid bits, so that no reason follows a reset.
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
    sell_q[StageData] <= sell_rd;
    for (int leg = 0; leg < LegMax; leg++) begin
      security_q[StageData][leg] <= security_rd[leg];
      check_q[StageData][leg] <= pos_i.legs[leg].check;
      qty_q[StageData][leg] <= pos_i.legs[leg].qty;
      total_q[StageData][leg] <= pos_i.legs[leg].total;
      limit_q[StageData][leg] <= pos_i.legs[leg].limit;
    end
    for (int stage = StageData; stage < StageCommit; stage++) begin
      sell_q[stage+1] <= sell_q[stage];
      for (int leg = 0; leg < LegMax; leg++) begin
        security_q[stage+1][leg] <= security_q[stage][leg];
      end
    end
    for (int stage = StageData; stage < StageDiff; stage++) begin
      check_q[stage+1] <= check_q[stage];
      for (int leg = 0; leg < LegMax; leg++) begin
        qty_q[stage+1][leg]   <= qty_q[stage][leg];
        total_q[stage+1][leg] <= total_q[stage][leg];
      end
    end
    for (int stage = StageData; stage < StageOpen; stage++) begin
      for (int leg = 0; leg < LegMax; leg++) begin
        limit_q[stage+1][leg] <= limit_q[stage][leg];
      end
    end
  end

  // Reduce the eight totals on the leg's side right after the read. Only a
  // few carry-save levels follow the register file, and the carry chains
  // come in the next two stages.
  always_comb begin
    for (int leg = 0; leg < LegMax; leg++) begin
      for (int leg_table = 0; leg_table < LegMax; leg_table++) begin
        reserved_side[leg][leg_table] = reserved_rd_i[leg][leg_table][sell_q[StageData][leg]];
        released_side[leg][leg_table] = released_rd_i[leg][leg_table][sell_q[StageData][leg]];
      end
      open_words[leg] = pos_reduce_open(reserved_side[leg], released_side[leg]);
    end
  end

  always_ff @(posedge clk) begin
    for (int leg = 0; leg < LegMax; leg++) begin
      open_words_q[leg] <= open_words[leg];
      position_q[leg] <= position_rd_i[leg];
      own_q[leg][StageSum] <= reserved_side[leg][leg];
      for (int stage = StageSum; stage < StageMerge; stage++) begin
        own_q[leg][stage+1] <= own_q[leg][stage];
      end
    end
  end

  // Open total and the signed position term of the leg's side. The open
  // total is exact modulo 2^64 and below 2^62, so it is taken unsigned.
  for (genvar leg = 0; leg < LegMax; leg++) begin : g_open
    assign open[leg] = open_words_q[leg].sum + open_words_q[leg].carry + PosOpenCorrection;
  end

  always_ff @(posedge clk) begin
    for (int leg = 0; leg < LegMax; leg++) begin
      open_q[leg] <= open[leg];
      position_term_q[leg] <= sell_q[StageSum][leg] ? head_t'(signed'(position_q[leg])) :
          -head_t'(signed'(position_q[leg]));
    end
  end

  // Exact headroom: the maximum long less position and open buy, or the
  // maximum short plus position less open sell
  for (genvar leg = 0; leg < LegMax; leg++) begin : g_head
    assign head[leg] = head_t'(limit_q[StageOpen][leg]) - head_t'(open_q[leg]) +
        position_term_q[leg];
  end

  always_ff @(posedge clk) begin
    for (int leg = 0; leg < LegMax; leg++) begin
      head_q[leg][StageHead] <= head[leg];
      for (int stage = StageHead; stage < StageMerge; stage++) begin
        head_q[leg][stage+1] <= head_q[leg][stage];
      end
    end
  end

  // Replace terms: the increase Qp - Ql over the target's live quantity
  always_ff @(posedge clk) begin
    look_hit_q <= look_valid_i && look_i.hit;
    live_qty_q <= look_i.live_qty;
  end

  assign replace = kind_q[StageDiff] == KIND_REPLACE;
  assign diff = DiffWidth'(qty_q[StageDiff][0]) - DiffWidth'(live_qty_q);
  assign increase = look_hit_q && !diff[DiffWidth-1] && diff != '0;

  // A new order or group leg reserves its quantity and is checked with its
  // total. A replace reserves and is checked with its increase, if any.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = StageTerms; stage <= StageCommit; stage++) begin
        write_q[stage] <= '0;
        check_on_q[stage] <= '0;
      end
    end else begin
      for (int leg = 0; leg < LegMax; leg++) begin
        write_q[StageTerms][leg] <= on_q[StageDiff][leg] && (!replace || increase);
        check_on_q[StageTerms][leg] <= on_q[StageDiff][leg] && (!replace || increase) &&
            check_q[StageDiff][leg];
      end
      for (int stage = StageTerms; stage < StageCommit; stage++) begin
        write_q[stage+1] <= write_q[stage];
        check_on_q[stage+1] <= check_on_q[stage];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int leg = 0; leg < LegMax; leg++) begin
      amount_q[StageTerms][leg] <= replace ? QtyBits'(diff) : qty_q[StageDiff][leg];
      d_q[StageTerms][leg] <= replace ? DWidth'(diff) : DWidth'(total_q[StageDiff][leg]);
    end
    for (int stage = StageTerms; stage < StageCommit; stage++) begin
      for (int leg = 0; leg < LegMax; leg++) begin
        amount_q[stage+1][leg] <= amount_q[stage][leg];
        d_q[stage+1][leg] <= d_q[stage][leg];
      end
    end
  end

  // Only the accept arrives late, so it meets the key compares at one AND gate
  assign commit = commit_valid_i && commit_accept_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_commit_q <= '0;
    end else begin
      last_commit_q <= commit_leg;
    end
  end

  always_ff @(posedge clk) begin
    last_sell_q <= sell_q[StageCommit];
    for (int leg = 0; leg < LegMax; leg++) begin
      last_security_q[leg] <= security_q[StageCommit][leg];
      last_amount_q[leg]   <= amount_q[StageCommit][leg];
    end
  end

  // Match the commit of the cycle before against the legs at StageData. The
  // read stage has its keys only at the input ports, so this match waits for
  // the registered keys of both sides.
  always_comb begin
    for (int leg = 0; leg < LegMax; leg++) begin
      forward[StageData][leg] = '0;
      for (int source = 0; source < LegMax; source++) begin
        data_match[leg][source] = on_q[StageData][leg] && last_commit_q[source] &&
            last_sell_q[source] == sell_q[StageData][leg] &&
            last_security_q[source] == security_q[StageData][leg];
        forward[StageData][leg] = forward[StageData][leg] +
            (data_match[leg][source] ? SumWidth'(last_amount_q[source]) : '0);
      end
      forward_own[StageData][leg] = data_match[leg][leg] ? last_amount_q[leg] : '0;
    end
  end

  // Match the commit of this cycle against every leg of every younger unit
  // from StageData on. Each of its legs that writes the security and side of
  // the leg adds its amount, whatever table it writes. The sums are
  // registered without the accept, which only the hit flags take.
  always_comb begin
    for (int stage = StageData; stage <= StageMerge; stage++) begin
      for (int leg = 0; leg < LegMax; leg++) begin
        match_sum[stage][leg] = '0;
        for (int source = 0; source < LegMax; source++) begin
          match[stage][leg][source] = on_q[stage][leg] && write_q[StageCommit][source] &&
              sell_q[stage][leg] == sell_q[StageCommit][source] &&
              security_q[stage][leg] == security_q[StageCommit][source];
          match_sum[stage][leg] = match_sum[stage][leg] +
              (match[stage][leg][source] ? SumWidth'(amount_q[StageCommit][source]) : '0);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = StageSum; stage <= StageCommit; stage++) begin
        forward_hit_q[stage] <= '0;
        forward_own_q[stage] <= '0;
      end
    end else begin
      for (int stage = StageSum; stage <= StageCommit; stage++) begin
        for (int leg = 0; leg < LegMax; leg++) begin
          forward_hit_q[stage][leg] <= commit && (match[stage-1][leg] != '0);
          forward_own_q[stage][leg] <= commit && match[stage-1][leg][leg];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int stage = StageSum; stage <= StageCommit; stage++) begin
      for (int leg = 0; leg < LegMax; leg++) begin
        forward_sum_q[stage][leg] <= match_sum[stage-1][leg];
      end
    end
  end

  // Forwarded amounts of the commit of the cycle before
  for (genvar stage = StageSum; stage <= StageCommit; stage++) begin : g_forward
    for (genvar leg = 0; leg < LegMax; leg++) begin : g_leg
      assign forward[stage][leg] = forward_hit_q[stage][leg] ? forward_sum_q[stage][leg] : '0;
      assign forward_own[stage][leg] = forward_own_q[stage][leg] ? last_amount_q[leg] : '0;
    end
  end

  // Gather the commits of StageData to StageMerge - 1 into the windows
  always_ff @(posedge clk) begin
    for (int leg = 0; leg < LegMax; leg++) begin
      window_q[leg][StageSum] <= WindowWidth'(forward[StageData][leg]);
      own_window_q[leg][StageSum] <= WindowWidth'(forward_own[StageData][leg]);
      for (int stage = StageSum; stage < StageMerge; stage++) begin
        window_q[leg][stage+1] <= window_q[leg][stage] + WindowWidth'(forward[stage][leg]);
        own_window_q[leg][stage+1] <= own_window_q[leg][stage] +
            WindowWidth'(forward_own[stage][leg]);
      end
    end
  end

  // Fold the window and the commit of StageMerge - 1 into the commit operands
  always_ff @(posedge clk) begin
    for (int leg = 0; leg < LegMax; leg++) begin
      head_commit_q[leg] <= head_q[leg][StageMerge] - head_t'(window_q[leg][StageMerge]) -
          head_t'(forward[StageMerge][leg]);
      own_commit_q[leg] <= own_q[leg][StageMerge] + ShareWidth'(own_window_q[leg][StageMerge]) +
          ShareWidth'(forward_own[StageMerge][leg]);
    end
  end

  // Compare each leg on its side against headroom less the commit of the
  // cycle before. A leg that is absent, unchecked or reserves nothing is
  // masked by a registered flag.
  for (genvar leg = 0; leg < LegMax; leg++) begin : g_check
    assign fail[leg] = check_on_q[StageCommit][leg] && below_zero(
        head_commit_q[leg], d_q[StageCommit][leg], forward[StageCommit][leg]
    );
  end

  assign long_fail  = (fail & ~sell_q[StageCommit]) != '0;
  assign short_fail = (fail & sell_q[StageCommit]) != '0;

  always_comb begin
    reason_o = RSN_NONE;
    if (long_fail) begin
      reason_o = RSN_POSITION_LONG;
    end else if (short_fail) begin
      reason_o = RSN_POSITION_SHORT;
    end
  end

  // Reserve on accept, each leg in its own table
  for (genvar leg = 0; leg < LegMax; leg++) begin : g_reserve
    assign commit_leg[leg] = commit && write_q[StageCommit][leg];
    assign reserved_wr_addr_o[leg] = security_q[StageCommit][leg];
    assign reserved_wr_data_o[leg] = own_commit_q[leg] + ShareWidth'(amount_q[StageCommit][leg]) +
        ShareWidth'(forward_own[StageCommit][leg]);
    for (genvar side = 0; side < Sides; side++) begin : g_side
      assign reserved_wr_en_o[leg][side] = commit_leg[leg] && sell_q[StageCommit][leg] == 1'(side);
    end
  end

  // Stage order
  localparam bit StagesInOrder = StageDiff >= StageData && StageHead <= StageMerge &&
      StageTerms <= StageMerge;

  if (!StagesInOrder) begin : g_stage_check
    $error("mrg_pos_ord: stages out of order");
  end

`ifndef SYNTHESIS
  localparam int unsigned OpenBits = 62;
  localparam share_t OpenBound = ShareWidth'(1) << OpenBits;
  localparam int unsigned TotalCheckWidth = TotalBits + $clog2(LegMax);

  share_t reserved_sum[LegMax];
  share_t released_sum[LegMax];
  share_t shadow_q[Sides][LegMax][CFG.securities];
  share_t reserved_sum_q[LegMax][StageSum:StageCommit];
  share_t released_sum_q[LegMax][StageSum:StageOpen];
  share_t window_commit_q[LegMax];
  head_t head_merge_q[LegMax];

  // Plain sums of the totals read
  always_comb begin
    for (int leg = 0; leg < LegMax; leg++) begin
      reserved_sum[leg] = '0;
      released_sum[leg] = '0;
      for (int leg_table = 0; leg_table < LegMax; leg_table++) begin
        reserved_sum[leg] = reserved_sum[leg] + reserved_side[leg][leg_table];
        released_sum[leg] = released_sum[leg] + released_side[leg][leg_table];
      end
    end
  end

  // Track the sums each leg read, the window it checks and the latest totals
  always_ff @(posedge clk) begin
    for (int leg = 0; leg < LegMax; leg++) begin
      reserved_sum_q[leg][StageSum] <= reserved_sum[leg];
      released_sum_q[leg][StageSum] <= released_sum[leg];
      for (int stage = StageSum; stage < StageCommit; stage++) begin
        reserved_sum_q[leg][stage+1] <= reserved_sum_q[leg][stage];
      end
      for (int stage = StageSum; stage < StageOpen; stage++) begin
        released_sum_q[leg][stage+1] <= released_sum_q[leg][stage];
      end
      window_commit_q[leg] <= ShareWidth'(window_q[leg][StageMerge]) +
          ShareWidth'(forward[StageMerge][leg]);
      head_merge_q[leg] <= head_q[leg][StageMerge];
      for (int side = 0; side < Sides; side++) begin
        if (init_valid_i) begin
          shadow_q[side][leg][init_addr_i] <= '0;
        end else if (reserved_wr_en_o[leg][side]) begin
          shadow_q[side][leg][reserved_wr_addr_o[leg]] <= reserved_wr_data_o[leg];
        end
      end
    end
  end

  for (genvar leg = 0; leg < LegMax; leg++) begin : g_leg_check
    share_t shadow_sum;
    share_t seen_sum;
    share_t shadow_own;

    always_comb begin
      shadow_sum = '0;
      for (int leg_table = 0; leg_table < LegMax; leg_table++) begin
        shadow_sum = shadow_sum +
            shadow_q[sell_q[StageCommit][leg]][leg_table][security_q[StageCommit][leg]];
      end
    end

    assign seen_sum = reserved_sum_q[leg][StageCommit] + window_commit_q[leg] +
        ShareWidth'(forward[StageCommit][leg]);
    assign shadow_own = shadow_q[sell_q[StageCommit][leg]][leg][security_q[StageCommit][leg]];

    // Open totals are the plain difference of the sums read, and below 2^62
    assert property (@(posedge clk) disable iff (!rst_n)
        on_q[StageOpen][leg] |->
        open_q[leg] == reserved_sum_q[leg][StageOpen] - released_sum_q[leg][StageOpen])
    else $error("mrg_pos_ord: open total differs from the sums read");

    assert property (@(posedge clk) disable iff (!rst_n)
        on_q[StageOpen][leg] |-> open_q[leg] < OpenBound)
    else $error("mrg_pos_ord: open total read at or above 2^62");

    // Forwarding yields the youngest reserved totals, summed over the tables
    // for the check and of the leg's own table for the write
    assert property (@(posedge clk) disable iff (!rst_n)
        valid_q[StageCommit] && on_q[StageCommit][leg] |-> seen_sum == shadow_sum)
    else $error("mrg_pos_ord: reserved sum checked is not the youngest");

    // The headroom compared has the same window taken off
    assert property (@(posedge clk) disable iff (!rst_n)
        valid_q[StageCommit] && on_q[StageCommit][leg] |->
        head_commit_q[leg] == head_merge_q[leg] - head_t'(window_commit_q[leg]))
    else $error("mrg_pos_ord: headroom compared is not less the window checked");

    assert property (@(posedge clk) disable iff (!rst_n)
        commit_leg[leg] |-> reserved_wr_data_o[leg] ==
        shadow_own + ShareWidth'(amount_q[StageCommit][leg]))
    else $error("mrg_pos_ord: reserved total written is not the youngest plus the amount");

    for (genvar stage = StageSum; stage <= StageCommit; stage++) begin : g_forward_check
      logic [  LegMax-1:0] same_key;
      logic [SumWidth-1:0] same_sum;

      always_comb begin
        same_sum = '0;
        for (int source = 0; source < LegMax; source++) begin
          same_key[source] = last_commit_q[source] && last_sell_q[source] ==
              sell_q[stage][leg] && last_security_q[source] == security_q[stage][leg];
          if (same_key[source]) begin
            same_sum = same_sum + SumWidth'(last_amount_q[source]);
          end
        end
      end

      assert property (@(posedge clk) disable iff (!rst_n)
          forward_hit_q[stage][leg] |-> on_q[stage][leg] && same_key != '0)
      else $error("mrg_pos_ord: forward from a commit of another key");

      assert property (@(posedge clk) disable iff (!rst_n)
          valid_q[stage] && on_q[stage][leg] && same_key != '0 |->
          forward_hit_q[stage][leg] && forward_sum_q[stage][leg] == same_sum &&
          forward_own_q[stage][leg] == same_key[leg])
      else $error("mrg_pos_ord: commit of the same key not forwarded in full");
    end
  end

  // Writes only on accept, and never against a failing check
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_accept_i |-> commit_valid_i && reason_o == RSN_NONE)
  else $error("mrg_pos_ord: accept against a share reject");

  assert property (@(posedge clk) disable iff (!rst_n)
      reserved_wr_en_o != '0 |-> commit_valid_i && commit_accept_i && !init_valid_i)
  else $error("mrg_pos_ord: reserved total written without accept");

  // Legs only for new orders, replaces and groups, and the totals of a unit
  // summed by security and side
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q[StageRead] && group_q[StageRead] |-> kind_q[StageRead] == KIND_NEW)
  else $error("mrg_pos_ord: group issued with a kind other than new");

  assert property (@(posedge clk) disable iff (!rst_n)
      pos_valid_i && pos_i.valid != '0 |-> on_rd[0] && (on_rd == pos_i.valid))
  else $error("mrg_pos_ord: share terms of a unit that carries no such legs");

  for (genvar leg = 0; leg < LegMax; leg++) begin : g_total_check
    logic [TotalCheckWidth-1:0] expected_total;

    always_comb begin
      expected_total = '0;
      for (int other = 0; other < LegMax; other++) begin
        if (on_rd[other] && sell_rd[other] == sell_rd[leg] &&
            security_rd[other] == security_rd[leg]) begin
          expected_total = expected_total + TotalCheckWidth'(pos_i.legs[other].qty);
        end
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        on_rd[leg] && unit_new |-> expected_total == TotalCheckWidth'(pos_i.legs[leg].total))
    else $error("mrg_pos_ord: leg total is not the unit's quantity on its security and side");
  end

  // Stream alignment
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid_i == valid_q[StageCommit])
  else $error("mrg_pos_ord: commit not aligned with issue");

  assert property (@(posedge clk) disable iff (!rst_n) pos_valid_i |-> valid_q[StageRead])
  else $error("mrg_pos_ord: share terms without issue");

  assert property (@(posedge clk) disable iff (!rst_n) unit_new || unit_replace |-> pos_valid_i)
  else $error("mrg_pos_ord: new order or replace without share terms");

  assert property (@(posedge clk) disable iff (!rst_n) look_valid_i |-> valid_q[StageLook])
  else $error("mrg_pos_ord: lookup without issue");

  assert property (@(posedge clk) disable iff (!rst_n) !(init_valid_i && commit_valid_i))
  else $error("mrg_pos_ord: commit during table clear");
`endif

endmodule
