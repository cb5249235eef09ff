// Leg table and free list

module mrg_leg
  import mrg_pkg::*;
#(
    parameter mrg_cfg_t CFG = CFG_SMALL,
    parameter type iss_t = ord_iss_t,
    parameter type grp_t = grp_iss_t,
    parameter type lane_t = lane_res_t,
    parameter type pos_t = pos_lane_t,
    parameter type bank_req_t = leg_bank_req_t,
    parameter type bank_rsp_t = leg_bank_rsp_t,
    parameter type alloc_t = leg_alloc_t,
    parameter type order_wr_t = leg_order_wr_t,
    parameter type rpt_req_t = leg_rpt_req_t,
    parameter type rpt_rsp_t = leg_rpt_rsp_t,
    parameter type report_wr_t = leg_report_wr_t,
    parameter type stp_lane_t = mrg_pkg::stp_lane_t,
    parameter type stp_commit_t = mrg_pkg::stp_commit_t,
    localparam int unsigned FreeWidth = LegRecordWidthMax + 1
) (
    input logic clk,
    // The assertions also read the reset in their disable condition.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    output logic init_done_o,

    // Order stream
    input  logic                          iss_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // A group record takes only the last leg's lane, side, quantity, ID, tick size and unit
    // notional. The other fields belong to the other units of the commit.
    input  iss_t                          iss_i,
    input  grp_t                          grp_iss_i,
    input  lane_t                         iss_lane_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                          iss_pos_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // The record takes only the securities of the legs, the share terms belong to the position
    // unit.
    input  pos_t                          iss_pos_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                          iss_stp_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // The record takes only the instruments of the legs. Sides, prices and the crossing flag
    // belong to the self-trade unit.
    input  stp_lane_t                     iss_stp_i,
    // verilator lint_on UNUSEDSIGNAL
    output bank_req_t                     bank_req_o,
    input  bank_rsp_t                     bank_rsp_i,
    output alloc_t                        alloc_o,
    output logic        [ReasonWidth-1:0] reason_o,
    output order_wr_t                     order_wr_o,
    input  logic                          commit_valid_i,
    input  logic                          commit_accept_i,
    // The bank of a leg's level is its index, so only the assertions read it.
    input  stp_commit_t                   stp_commit_i,

    // Report stream
    input  logic       rpt_req_valid_i,
    input  rpt_req_t   rpt_req_i,
    output rpt_rsp_t   rpt_rsp_o,
    input  report_wr_t report_wr_i,

    // Free records as a group commit would count them
    output logic [FreeWidth-1:0] free_count_o
);

  localparam int unsigned Records = CFG.leg_records;
  localparam int unsigned IndexWidth = $clog2(Records);
  localparam int unsigned PtrWidth = IndexWidth + 1;
  localparam int unsigned LaneStage = LaneResultOffset;
  localparam int unsigned PosStage = PosIssueOffset;
  localparam int unsigned BankStage = CommitOffset - 1;
  localparam int unsigned CommitStage = CommitOffset;
  localparam int unsigned ReadStage = mrg_oid_pkg::OidViewStage;
  localparam int unsigned DataStage = ReadStage + 1;
  localparam int unsigned LastStage = RptCommitOffset - 1;
  localparam int unsigned FreeDelay = LegFreeVisible - 1;
  localparam int unsigned RefBits = $bits(leg_ref_t);
  localparam int unsigned SecBits = $clog2(CFG.securities);
  localparam int unsigned InstrBits = $clog2(CFG.instruments);
  localparam int unsigned ReportBits = $bits(leg_report_t);
  localparam logic [IndexWidth-1:0] LastIndex = IndexWidth'(Records - 1);

  // Refuse a record count at which the free list pointers would not wrap
  if (Records < 2 || (Records & (Records - 1)) != 0 || Records > 2 ** LegRecordWidthMax)
  begin : g_records_check
    $error("mrg_leg: leg_records must be a power of two from 2 to %0d", 2 ** LegRecordWidthMax);
  end

  // Stored level of one leg, with the instrument cut to the build's count
  typedef struct packed {
    logic                    held;
    logic [StpSlotWidth-1:0] slot;
    logic [InstrBits-1:0]    instrument;
  } level_word_t;

  // Stored order half, with the securities cut to the build's count
  typedef struct packed {
    logic                           generation;
    logic [LegCountWidth-1:0]       count;
    leg_terms_t [LegMax-1:0]        legs;
    logic [LegMax-1:0][SecBits-1:0] securities;
    level_word_t [LegMax-1:0]       stp;
  } order_word_t;

  localparam int unsigned OrderBits = $bits(order_word_t);

  function automatic order_word_t order_pack(input leg_order_t order);
    order_word_t word;
    word.generation = order.generation;
    word.count = order.count;
    word.legs = order.legs;
    for (int leg = 0; leg < LegMax; leg++) begin
      word.securities[leg] = order.securities[leg][SecBits-1:0];
      word.stp[leg].held = order.stp[leg].held;
      word.stp[leg].slot = order.stp[leg].slot;
      word.stp[leg].instrument = order.stp[leg].instrument[InstrBits-1:0];
    end
    return word;
  endfunction

  function automatic leg_order_t order_unpack(input order_word_t word);
    leg_order_t order;
    order.generation = word.generation;
    order.count = word.count;
    order.legs = word.legs;
    for (int leg = 0; leg < LegMax; leg++) begin
      order.securities[leg] = SecWidth'(word.securities[leg]);
      order.stp[leg].held = word.stp[leg].held;
      order.stp[leg].slot = word.stp[leg].slot;
      order.stp[leg].instrument = InstrWidth'(word.stp[leg].instrument);
    end
    return order;
  endfunction

  // Record of a group as it moves to its commit
  typedef struct packed {
    logic [LegCountWidth-1:0] count;
    logic                     bank;
    logic [LaneWidth-1:0]     lane;
    logic [IdWidth-1:0]       id;
    logic                     sell;
    logic [QtyWidth-1:0]      qty;
  } grp_stage_t;

  // Leg record as a report sees it on its way to the commit
  typedef struct packed {
    logic                         group;
    logic [LegRecordWidthMax-1:0] index;
    logic [IdWidth-1:0]           id;
    logic [RptLegWidth-1:0]       leg;
    leg_order_t                   order;
    leg_report_t                  report;
  } track_t;

  // Accepted group write with its ID, a cycle after the commit
  typedef struct packed {
    logic                         valid;
    logic [IdWidth-1:0]           id;
    logic [LegRecordWidthMax-1:0] index;
    leg_order_t                   order;
  } order_seen_t;

  // Initialization sweep
  logic                  init_done_q;
  logic [IndexWidth-1:0] init_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q  <= 1'b0;
      init_index_q <= '0;
    end else if (!init_done_q) begin
      init_index_q <= init_index_q + 1'b1;
      if (init_index_q == LastIndex) init_done_q <= 1'b1;
    end
  end

  assign init_done_o = init_done_q;

  // Carry the group from issue to commit
  logic                       stage_valid_q[          1:CommitStage];
  grp_stage_t                 stage_q      [          1:CommitStage];
  logic       [TickWidth-1:0] tick_q       [LaneStage+1:CommitStage];
  logic       [UnitWidth-1:0] unit_q       [LaneStage+1:CommitStage];
  grp_stage_t                 stage_in;

  always_comb begin
    stage_in.count = grp_iss_i.tokens;
    stage_in.bank  = grp_iss_i.bank;
    stage_in.lane  = iss_i.lane;
    stage_in.id    = iss_i.id;
    stage_in.sell  = iss_i.sell;
    stage_in.qty   = iss_i.qty;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= CommitStage; stage++) begin
        stage_valid_q[stage] <= 1'b0;
      end
    end else begin
      stage_valid_q[1] <= iss_valid_i && grp_iss_i.group;
      for (int stage = 2; stage <= CommitStage; stage++) begin
        stage_valid_q[stage] <= stage_valid_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    stage_q[1] <= stage_in;
    for (int stage = 2; stage <= CommitStage; stage++) begin
      stage_q[stage] <= stage_q[stage-1];
    end
    tick_q[LaneStage+1] <= iss_lane_i.tick;
    unit_q[LaneStage+1] <= iss_lane_i.unit_notional;
    for (int stage = LaneStage + 2; stage <= CommitStage; stage++) begin
      tick_q[stage] <= tick_q[stage-1];
      unit_q[stage] <= unit_q[stage-1];
    end
  end

  // Hold the securities of the valid legs from the serializer until the commit, in the
  // build's width
  logic [LegMax-1:0][SecBits-1:0] securities_q  [PosStage+1:CommitStage];
  logic [LegMax-1:0][SecBits-1:0] securities_in;

  always_comb begin
    for (int leg = 0; leg < LegMax; leg++) begin
      securities_in[leg] = iss_pos_i.valid[leg] ? iss_pos_i.legs[leg].security[SecBits-1:0] : '0;
    end
  end

  always_ff @(posedge clk) begin
    securities_q[PosStage+1] <= securities_in;
    for (int stage = PosStage + 2; stage <= CommitStage; stage++) begin
      securities_q[stage] <= securities_q[stage-1];
    end
  end

  // Hold the instruments of the valid legs beside them
  logic [LegMax-1:0][InstrBits-1:0] instruments_q  [PosStage+1:CommitStage];
  logic [LegMax-1:0][InstrBits-1:0] instruments_in;

  always_comb begin
    for (int leg = 0; leg < LegMax; leg++) begin
      instruments_in[leg] = iss_stp_i.valid[leg] ? iss_stp_i.legs[leg].instrument[InstrBits-1:0] :
          '0;
    end
  end

  always_ff @(posedge clk) begin
    instruments_q[PosStage+1] <= instruments_in;
    for (int stage = PosStage + 2; stage <= CommitStage; stage++) begin
      instruments_q[stage] <= instruments_q[stage-1];
    end
  end

  // Read the issuing lane's bank for the commit
  always_comb begin
    bank_req_o.valid = stage_valid_q[BankStage];
    bank_req_o.lane  = stage_q[BankStage].lane;
    bank_req_o.bank  = stage_q[BankStage].bank;
  end

  // Free list read-ahead queue
  logic     head_valid_q;
  logic     next_valid_q;
  leg_ref_t head_q;
  leg_ref_t next_q;
  logic     group_commit;
  logic     group_accept;

  assign group_commit = stage_valid_q[CommitStage];
  assign group_accept = group_commit && commit_valid_i && commit_accept_i;

  assign alloc_o.valid = head_valid_q;
  assign alloc_o.head = head_q;
  assign reason_o = (group_commit && !head_valid_q) ? ReasonWidth'(RSN_GROUP_FULL) :
      ReasonWidth'(RSN_NONE);

  // Build the order half from the bank and the last leg
  leg_order_t group_order;
  leg_terms_t last_leg;
  logic [LegCountWidth-1:0] last_index;

  always_comb begin
    last_leg.sell = stage_q[CommitStage].sell;
    last_leg.tick = tick_q[CommitStage];
    last_leg.unit_notional = unit_q[CommitStage];
    last_leg.qty = stage_q[CommitStage].qty;
    last_index = stage_q[CommitStage].count - 1'b1;

    group_order = '0;
    group_order.generation = head_q.generation;
    group_order.count = stage_q[CommitStage].count;
    for (int leg = 0; leg < LegMax; leg++) begin
      group_order.securities[leg] = SecWidth'(securities_q[CommitStage][leg]);
    end
    for (int leg = 0; leg < LegMax - 1; leg++) begin
      if (LegCountWidth'(leg) < last_index) group_order.legs[leg] = bank_rsp_i.legs[leg];
    end
    for (int leg = 0; leg < LegMax; leg++) begin
      if (LegCountWidth'(leg) == last_index) group_order.legs[leg] = last_leg;
    end

    // Level of every leg below the count, from this cycle's slot choice
    for (int leg = 0; leg < LegMax; leg++) begin
      if (LegCountWidth'(leg) < stage_q[CommitStage].count) begin
        group_order.stp[leg].held = stp_commit_i.legs[leg].held;
        group_order.stp[leg].slot = stp_commit_i.legs[leg].slot;
        group_order.stp[leg].instrument = InstrWidth'(instruments_q[CommitStage][leg]);
      end
    end
  end

  always_comb begin
    order_wr_o.valid = group_commit;
    order_wr_o.index = head_q.index;
    order_wr_o.order = group_order;
  end

  // Order half, one copy
  logic                  order_rd_en;
  logic [IndexWidth-1:0] order_rd_addr;
  logic [ OrderBits-1:0] order_rd_data;

  mrg_ram_1r1w #(
      .DEPTH(Records),
      .WIDTH(OrderBits)
  ) u_order (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (order_rd_en),
      .rd_addr(order_rd_addr),
      .rd_data(order_rd_data),
      .wr_en  (group_accept),
      .wr_addr(head_q.index[IndexWidth-1:0]),
      .wr_data(order_pack(group_order))
  );

  // Report half, cleared by the sweep under generation zero
  logic                         report_wr_en;
  logic        [IndexWidth-1:0] report_wr_addr;
  leg_report_t                  report_wr_data;
  logic        [ReportBits-1:0] report_rd_data;

  assign report_wr_en   = !init_done_q || report_wr_i.valid;
  assign report_wr_addr = init_done_q ? report_wr_i.index[IndexWidth-1:0] : init_index_q;
  assign report_wr_data = init_done_q ? report_wr_i.report : '0;

  mrg_ram_1r1w #(
      .DEPTH(Records),
      .WIDTH(ReportBits)
  ) u_report (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (order_rd_en),
      .rd_addr(order_rd_addr),
      .rd_data(report_rd_data),
      .wr_en  (report_wr_en),
      .wr_addr(report_wr_addr),
      .wr_data(report_wr_data)
  );

  // Free list, pushed by the sweep and by a report that closes its group
  logic                      list_push;
  leg_ref_t                  list_push_ref;
  logic                      list_read;
  logic     [IndexWidth-1:0] list_wr_ptr_q;
  logic     [IndexWidth-1:0] list_rd_ptr_q;
  logic     [  PtrWidth-1:0] list_count_q;
  logic     [   RefBits-1:0] list_rd_data;
  logic                      read_pending_q;
  logic                      report_free;

  assign report_free = report_wr_i.valid && report_wr_i.free;

  always_comb begin
    list_push = !init_done_q || report_free;
    list_push_ref = '0;
    if (init_done_q) begin
      list_push_ref.index = report_wr_i.index;
      list_push_ref.generation = !report_wr_i.report.generation;
    end else begin
      list_push_ref.index = LegRecordWidthMax'(init_index_q);
      list_push_ref.generation = 1'b1;
    end
  end

  // Read while the queue, after this cycle's pop and with the read in flight, has room
  logic [1:0] queue_after;

  assign queue_after = 2'(head_valid_q) + 2'(next_valid_q) + 2'(read_pending_q) - 2'(group_accept);
  assign list_read   = (list_count_q != '0) && (queue_after < 2'd2);

  mrg_ram_1r1w #(
      .DEPTH(Records),
      .WIDTH(RefBits)
  ) u_list (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (list_read),
      .rd_addr(list_rd_ptr_q),
      .rd_data(list_rd_data),
      .wr_en  (list_push),
      .wr_addr(list_wr_ptr_q),
      .wr_data(list_push_ref)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_wr_ptr_q  <= '0;
      list_rd_ptr_q  <= '0;
      list_count_q   <= '0;
      read_pending_q <= 1'b0;
    end else begin
      if (list_push) list_wr_ptr_q <= list_wr_ptr_q + 1'b1;
      if (list_read) list_rd_ptr_q <= list_rd_ptr_q + 1'b1;
      list_count_q   <= list_count_q + PtrWidth'(list_push) - PtrWidth'(list_read);
      read_pending_q <= list_read;
    end
  end

  // Pop the head at an accepted group and fill from the read in flight
  logic     first_valid;
  logic     second_valid;
  leg_ref_t first;
  leg_ref_t second;

  always_comb begin
    first_valid  = group_accept ? next_valid_q : head_valid_q;
    first        = group_accept ? next_q : head_q;
    second_valid = group_accept ? 1'b0 : next_valid_q;
    second       = next_q;
    if (read_pending_q) begin
      if (!first_valid) begin
        first_valid = 1'b1;
        first = leg_ref_t'(list_rd_data);
      end else begin
        second_valid = 1'b1;
        second = leg_ref_t'(list_rd_data);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      next_valid_q <= 1'b0;
      head_q       <= '0;
      next_q       <= '0;
    end else begin
      head_valid_q <= first_valid;
      next_valid_q <= second_valid;
      head_q       <= first;
      next_q       <= second;
    end
  end

  // Count free records, a freed one from the cycle a group could take it
  logic [FreeWidth-1:0] free_count_q;
  logic [FreeDelay-1:0] free_delay_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count_q <= '0;
      free_delay_q <= '0;
    end else begin
      free_delay_q <= {free_delay_q[FreeDelay-2:0], report_free};
      if (!init_done_q) begin
        free_count_q <= FreeWidth'(Records);
      end else begin
        free_count_q <= free_count_q + FreeWidth'(free_delay_q[FreeDelay-1]) -
            FreeWidth'(group_accept);
      end
    end
  end

  assign free_count_o = init_done_q ? free_count_q : '0;

  // Accepted group write, seen by the report stages a cycle late
  logic                                order_seen_valid_q;
  logic        [          IdWidth-1:0] order_seen_id_q;
  logic        [LegRecordWidthMax-1:0] order_seen_index_q;
  leg_order_t                          order_seen_order_q;
  order_seen_t                         order_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_seen_valid_q <= 1'b0;
    end else begin
      order_seen_valid_q <= group_accept;
    end
  end

  always_ff @(posedge clk) begin
    order_seen_id_q    <= stage_q[CommitStage].id;
    order_seen_index_q <= head_q.index;
    order_seen_order_q <= group_order;
  end

  always_comb begin
    order_seen.valid = order_seen_valid_q;
    order_seen.id    = order_seen_id_q;
    order_seen.index = order_seen_index_q;
    order_seen.order = order_seen_order_q;
  end

  // A group accepted under the report's ID replaces its record, with the old report
  // half marked as a previous occupant's
  function automatic track_t apply_order(input track_t track, input order_seen_t wr);
    track_t next;

    next = track;
    if (wr.valid && (wr.id == track.id)) begin
      next.group = 1'b1;
      next.index = wr.index;
      next.order = wr.order;
      next.report.generation = !wr.order.generation;
    end
    return next;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // The free flag belongs to the free list.
  function automatic track_t apply_report(input track_t track, input report_wr_t wr);
    // verilator lint_on UNUSEDSIGNAL
    track_t next;

    next = track;
    if (wr.valid && track.group && (wr.index == track.index)) begin
      next.report = wr.report;
    end
    return next;
  endfunction

  // Read the record of the report's group
  logic       track_valid_q      [  DataStage:LastStage];
  track_t     track_q            [  DataStage:LastStage];
  track_t     track_next         [DataStage+1:LastStage];
  track_t     track_read;
  // verilator lint_off UNUSEDSIGNAL
  // The ID has done its work once the last order write is matched.
  track_t     track_last;
  // verilator lint_on UNUSEDSIGNAL
  track_t     track_request;
  logic       report_wr_q1_valid;
  report_wr_t report_wr_q1_data;
  report_wr_t report_wr_q1;

  assign order_rd_en   = rpt_req_valid_i && rpt_req_i.group;
  assign order_rd_addr = rpt_req_i.index[IndexWidth-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = DataStage; stage <= LastStage; stage++) begin
        track_valid_q[stage] <= 1'b0;
      end
      report_wr_q1_valid <= 1'b0;
    end else begin
      track_valid_q[DataStage] <= rpt_req_valid_i;
      for (int stage = DataStage + 1; stage <= LastStage; stage++) begin
        track_valid_q[stage] <= track_valid_q[stage-1];
      end
      report_wr_q1_valid <= report_wr_i.valid;
    end
  end

  always_ff @(posedge clk) begin
    report_wr_q1_data <= report_wr_i;
  end

  always_comb begin
    report_wr_q1 = report_wr_q1_data;
    report_wr_q1.valid = report_wr_q1_valid;
  end

  // Merge the read data, then add the writes that the read missed and those of each
  // later cycle. An order write is matched by ID, because a group accepted after the
  // lookup is not yet in the request.
  always_comb begin
    track_read = track_q[DataStage];
    if (track_read.group) begin
      track_read.order  = order_unpack(order_word_t'(order_rd_data));
      track_read.report = leg_report_t'(report_rd_data);
    end else begin
      track_read.order  = '0;
      track_read.report = '0;
    end
    track_read = apply_report(track_read, report_wr_q1);
    track_next[DataStage+1] = apply_report(apply_order(track_read, order_seen), report_wr_i);
    for (int stage = DataStage + 1; stage < LastStage; stage++) begin
      track_next[stage+1] = apply_report(apply_order(track_q[stage], order_seen), report_wr_i);
    end
    track_last = apply_order(track_q[LastStage], order_seen);
  end

  always_comb begin
    track_request = '0;
    track_request.group = rpt_req_i.group;
    track_request.index = rpt_req_i.index;
    track_request.id = rpt_req_i.id;
    track_request.leg = rpt_req_i.leg;
  end

  always_ff @(posedge clk) begin
    track_q[DataStage] <= track_request;
    for (int stage = DataStage + 1; stage <= LastStage; stage++) begin
      track_q[stage] <= track_next[stage];
    end
  end

  // Resolve the fills, a report half of a previous occupant gives way to the order half
  always_comb begin
    rpt_rsp_o.order = track_last.order;
    rpt_rsp_o.leg_in_range = 32'(track_last.leg) < 32'(track_last.order.count);
    for (int leg = 0; leg < LegMax; leg++) begin
      if (track_last.report.generation == track_last.order.generation) begin
        rpt_rsp_o.fills[leg] = track_last.report.legs[leg];
      end else begin
        rpt_rsp_o.fills[leg].done = 1'b0;
        rpt_rsp_o.fills[leg].remaining = track_last.order.legs[leg].qty;
      end
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic securities_fit(input pos_t pos);
    // verilator lint_on UNUSEDSIGNAL
    logic fit;
    fit = 1'b1;
    for (int leg = 0; leg < LegMax; leg++) begin
      fit &= !pos.valid[leg] || (32'(pos.legs[leg].security) < CFG.securities);
    end
    return fit;
  endfunction

  // Track which records are free, to catch a record handed out twice or freed twice
  logic record_free[Records];

  always_ff @(posedge clk) begin
    if (list_push) record_free[list_push_ref.index[IndexWidth-1:0]] <= 1'b1;
    if (group_accept) record_free[head_q.index[IndexWidth-1:0]] <= 1'b0;
  end

  a_free_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done_q && list_push |-> !record_free[list_push_ref.index[IndexWidth-1:0]])
  else $error("mrg_leg: record freed while free");

  a_take_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_accept |-> record_free[head_q.index[IndexWidth-1:0]])
  else $error("mrg_leg: record taken while in use");

  // A group commit takes a valid head
  a_accept_head :
  assert property (@(posedge clk) disable iff (!rst_n) group_accept |-> head_valid_q)
  else $error("mrg_leg: group accepted with no free record");

  // The queue and the list agree with the free count
  a_head_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done_q |-> head_valid_q == (free_count_q != '0))
  else $error("mrg_leg: head of the free list out of step with the free count");

  a_queue_order :
  assert property (@(posedge clk) disable iff (!rst_n) next_valid_q |-> head_valid_q)
  else $error("mrg_leg: read-ahead queue has a gap");

  // verilog_format: off
  a_queue_primed :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(init_done_q) |-> head_valid_q && next_valid_q)
  else $error("mrg_leg: free list not primed at the end of the sweep");
  // verilog_format: on

  // The list never overflows or underflows
  a_list_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      list_push |-> (32'(list_count_q) < Records) || list_read)
  else $error("mrg_leg: free list overflow");

  a_free_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(free_count_q) <= Records)
  else $error("mrg_leg: more free records than the build has");

  // Records and counts fit the build
  a_report_wr_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_wr_i.valid |-> init_done_q && (32'(report_wr_i.index) < Records))
  else $error("mrg_leg: report write out of range or during initialization");

  a_group_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_commit |-> (32'(stage_q[CommitStage].count) >= LegMin) &&
      (32'(stage_q[CommitStage].count) <= LegMax))
  else $error("mrg_leg: group commit with a leg count outside 2 to 4");

  a_track_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_valid_q[LastStage] && track_last.group |-> 32'(track_last.index) < Records)
  else $error("mrg_leg: report tracks a record out of range");

  a_report_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) rpt_req_valid_i |-> init_done_q)
  else $error("mrg_leg: report before initialization");

  // verilog_format: off
  // The bank is read in the cycle before the commit of its group
  a_bank_before_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_req_o.valid |=> group_commit && stage_q[CommitStage].lane == $past(bank_req_o.lane) &&
      stage_q[CommitStage].bank == $past(bank_req_o.bank))
  else $error("mrg_leg: bank read not followed by its group commit");

  a_commit_after_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_commit |-> $past(bank_req_o.valid))
  else $error("mrg_leg: group commit without a bank read");

  // verilog_format: on

  // verilog_format: off
  // The share terms follow the issue by a fixed offset
  a_pos_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      iss_pos_valid_i == $past(iss_valid_i, PosStage))
  else $error("mrg_leg: iss_pos_valid_i out of step with the issue");

  // The serializer presents every valid leg's security in the build's width
  logic pos_fit;

  assign pos_fit = securities_fit(iss_pos_i);

  a_security_range :
  assert property (@(posedge clk) disable iff (!rst_n) iss_pos_valid_i |-> pos_fit)
  else $error("mrg_leg: leg security out of range");
  // verilog_format: on

  // The self-trade terms come with the share terms, on the same legs
  a_stp_step :
  assert property (@(posedge clk) disable iff (!rst_n) iss_stp_valid_i == iss_pos_valid_i)
  else $error("mrg_leg: iss_stp_valid_i out of step with iss_pos_valid_i");

  a_stp_legs :
  assert property (@(posedge clk) disable iff (!rst_n)
      iss_stp_valid_i |-> iss_stp_i.valid == iss_pos_i.valid)
  else $error("mrg_leg: self-trade legs %b, share legs %b", iss_stp_i.valid, iss_pos_i.valid);

  // A group holds levels only below its count, each in the bank of its own leg
  for (genvar leg = 0; leg < LegMax; leg++) begin : g_stp_check
    a_stp_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        group_commit && (LegCountWidth'(leg) >= stage_q[CommitStage].count)
        |-> !stp_commit_i.legs[leg].held)
    else $error("mrg_leg: level held for leg %0d at or past the group's count", leg);

    a_stp_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        group_commit && stp_commit_i.legs[leg].held
        |-> stp_commit_i.legs[leg].bank == StpBankWidth'(leg))
    else $error("mrg_leg: level of leg %0d in bank %0d", leg, stp_commit_i.legs[leg].bank);
  end

  // Every leg of an accepted group is on an instrument of the build, so the cut keeps it
  logic [LegMax-1:0] instruments_fit_q[PosStage+1:CommitStage];

  always_ff @(posedge clk) begin
    for (int leg = 0; leg < LegMax; leg++) begin
      instruments_fit_q[PosStage+1][leg] <= !iss_stp_i.valid[leg] ||
          (32'(iss_stp_i.legs[leg].instrument) < CFG.instruments);
    end
    for (int stage = PosStage + 2; stage <= CommitStage; stage++) begin
      instruments_fit_q[stage] <= instruments_fit_q[stage-1];
    end
  end

  a_stp_instrument_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_accept |-> &instruments_fit_q[CommitStage])
  else $error("mrg_leg: group accepted with a leg instrument out of range");

  // A leg record write of the report commit follows a report in the last tracking stage
  logic track_last_valid;

  assign track_last_valid = track_valid_q[LastStage];

  // verilog_format: off
  a_track_at_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_wr_i.valid |-> $past(track_last_valid))
  else $error("mrg_leg: report commit out of step with the last tracking stage");
  // verilog_format: on
`endif

endmodule
