// Decision unit ordering proof with groups

module mrg_fv_dec_group
  import mrg_pkg::*;
  import mrg_fv_pkg::*;
#(
    localparam mrg_cfg_t CFG = FvDecCfg,
    localparam int unsigned L = CFG.ord_lanes
) (
    input logic clk,
    input logic rst_n,

    // Lane traffic, start is the first beat of a message taken by the lane
    input logic      [L-1:0]                  start_i,
    input logic      [L-1:0]                  msg_valid_i,
    input logic      [L-1:0][            7:0] type_i,
    input logic      [L-1:0][            7:0] spare_i,
    input ord_kind_e [L-1:0]                  kind_i,
    input logic      [L-1:0][ReasonWidth-1:0] rx_reason_i,
    input logic      [L-1:0][ReasonWidth-1:0] lane_reason_i,

    // A message that is a leg opens a group on an idle lane, and the lane's next message
    // is the group's last leg. The bank is the lane part's, carried to the issue.
    input logic [L-1:0] leg_i,
    input logic [L-1:0] bank_i,

    // Shared unit reasons, read in the commit cycle
    input logic [ReasonWidth-1:0] oid_reason_i,
    input logic [ReasonWidth-1:0] thr_reason_i,
    input logic [ReasonWidth-1:0] expo_reason_i,
    input logic [ReasonWidth-1:0] leg_reason_i,

    input logic [L-1:0] ord_out_tready,
    input logic [L-1:0] rej_out_tready
);

  localparam int unsigned LaneSelWidth = (L > 1) ? $clog2(L) : 1;
  localparam int unsigned TagWidth = 3;
  localparam int unsigned Tags = 1 << TagWidth;
  localparam int unsigned CountWidth = 4;
  localparam int unsigned EgressDepth = 8;
  localparam int unsigned ByteWidth = 8;
  localparam int unsigned Streams = 2;
  localparam int unsigned SlotCount = 8;
  localparam int unsigned SlotWidth = 3;
  localparam int unsigned PadStages = 6;
  localparam int unsigned PadAge = SerialEntry + CommitOffset;
  localparam int unsigned PadWaitMax = 3;

  // Cycles counted from msg_valid, which is one cycle after the arrival cycle A. The lane
  // result comes in A + 6, and outcome i of a unit is pushed into its egress buffer in
  // A + 18 + 4i, two cycles before its first beat. A group has two legs here.
  localparam int unsigned LaneResDelay = CollarResultOffset - 1;
  localparam int unsigned PushDelay = PassLatency - 3;
  localparam int unsigned Spacing = LegSpacing;
  localparam int unsigned GroupLegs = 2;
  localparam int unsigned LastPushDelay = PushDelay + Spacing * (GroupLegs - 1);
  localparam int unsigned GroupGap = Spacing * GroupLegs;

  // Serial reference order: waiting units ahead of this cycle's arrivals
  localparam int unsigned RefDepth = 2 * L;
  localparam int unsigned RefCountWidth = $clog2(RefDepth + L + 1);
  localparam int unsigned Stages = CommitOffset + 1;

  // Start in reset
  logic init_q = 1'b0;

  always_ff @(posedge clk) init_q <= 1'b1;

  always_comb begin
    if (!init_q) assume (!rst_n);
  end

  // Message content. Every nibble is the tag with its parity XOR a constant that differs by
  // lane and position, so no data bit is constant and no beat of one message equals a beat of
  // another. A lane holds at most five messages between msg_valid and push, so eight tags
  // are enough.
  function automatic logic [3:0] nibble_mask(input int unsigned lane, input int unsigned nibble);
    logic [31:0] hash;
    hash = (32'(lane) * 32'd64 + 32'(nibble)) * 32'h9E3779B1;
    return hash[31:28];
  endfunction

  function automatic logic [MsgWidth-1:0] raw_of(
      input int unsigned lane, input logic [TagWidth-1:0] tag, input logic [ByteWidth-1:0] msg_type,
      input logic [ByteWidth-1:0] spare);
    logic [MsgWidth-1:0] beats;
    for (int unsigned nibble = 0; nibble < MsgWidth / 4; nibble++) begin
      beats[4*nibble+:4] = {^tag, tag} ^ nibble_mask(lane, nibble);
    end
    beats[7:0]   = msg_type;
    beats[31:24] = spare;
    return beats;
  endfunction

  function automatic logic [IdWidth-1:0] id_of(input int unsigned lane,
                                               input logic [TagWidth-1:0] tag);
    return IdWidth'({1'b1, LaneSelWidth'(lane), tag});
  endfunction

  function automatic lane_res_t lane_res_of(input int unsigned lane, input logic [TagWidth-1:0] tag,
                                            input logic [ReasonWidth-1:0] reason);
    lane_res_t res;
    res.reason = reason;
    res.notional = AmountWidth'({2'b01, LaneSelWidth'(lane), tag});
    res.unit_notional = UnitWidth'({2'b10, LaneSelWidth'(lane), tag});
    res.tick = TickWidth'({2'b11, LaneSelWidth'(lane), tag});
    return res;
  endfunction

  // Held-leg summary of a group, and nothing for a single message
  function automatic grp_lane_t grp_lane_of(input int unsigned lane,
                                            input logic [TagWidth-1:0] tag, input logic group);
    grp_lane_t grp;
    grp = '0;
    if (group) begin
      grp.buy_legs = !tag[0];
      grp.sell_legs = tag[0];
      grp.buy_held = GroupTotalWidth'({2'b01, LaneSelWidth'(lane), tag});
      grp.sell_held = GroupTotalWidth'({2'b10, LaneSelWidth'(lane), tag});
    end
    return grp;
  endfunction

  // Outcome message as the specification writes it
  function automatic logic [MsgWidth-1:0] outcome_of(input logic [MsgWidth-1:0] raw,
                                                     input logic [ReasonWidth-1:0] reason);
    logic [ MsgWidth-1:0] beats;
    logic [ByteWidth-1:0] msg_type;
    beats = raw;
    if (reason != '0) begin
      msg_type = raw[7:0];
      beats[7:0] = (msg_type >= 8'h01 && msg_type <= 8'h04) ? (8'h80 | msg_type) : 8'h80;
      beats[31:24] = reason;
    end
    return beats;
  endfunction

  // Design
  logic      [          L-1:0]                                lane_res_valid;
  ord_msg_t  [          L-1:0]                                msg;
  lane_res_t [          L-1:0]                                lane_res;
  logic      [          L-1:0]                                unit_valid;
  leg_unit_t [          L-1:0]                                unit;
  grp_lane_t [          L-1:0]                                grp_lane;
  logic                                                       iss_valid;
  ord_iss_t                                                   iss;
  grp_iss_t                                                   grp_iss;
  logic                                                       iss_lane_valid;
  lane_res_t                                                  iss_lane;
  grp_lane_t                                                  iss_grp_lane;
  logic                                                       commit_valid;
  logic                                                       commit_accept;
  logic                                                       cnt_valid;
  logic      [ReasonWidth-1:0]                                cnt_reason;
  cnt_grp_ev_t                                                cnt_grp;
  logic      [          L-1:0]                                credit_ok;
  logic      [          L-1:0]                                ord_out_tvalid;
  logic      [          L-1:0][ BeatWidth-1:0]                ord_out_tdata;
  logic      [          L-1:0][           7:0]                ord_out_tkeep;
  logic      [          L-1:0]                                ord_out_tlast;
  logic      [          L-1:0]                                rej_out_tvalid;
  logic      [          L-1:0][ BeatWidth-1:0]                rej_out_tdata;
  logic      [          L-1:0][           7:0]                rej_out_tkeep;
  logic      [          L-1:0]                                rej_out_tlast;
  logic      [          L-1:0]                                push_valid;
  logic      [          L-1:0]                                push_accept;
  logic      [          L-1:0][  MsgWidth-1:0]                push_data;
  logic      [          L-1:0][CountWidth-1:0]                flight;
  logic      [          L-1:0][CountWidth-1:0]                ord_count;
  logic      [          L-1:0][CountWidth-1:0]                rej_count;
  logic      [          L-1:0][   Streams-1:0]                egress_push;
  logic      [          L-1:0][   Streams-1:0][ MsgWidth-1:0] egress_data;
  logic      [ CommitOffset:0]                                track_valid;
  logic      [ CommitOffset:0][           1:0]                track_lane;
  logic      [ CommitOffset:0][ SlotWidth-1:0]                track_slot;
  logic      [ CommitOffset:0][           1:0]                track_wait;
  logic      [ CommitOffset:0][ReasonWidth-1:0]               track_reason;
  logic      [ CommitOffset:0][LegCountWidth-1:0]             track_outcomes;
  logic      [ CommitOffset:0][           2:0]                track_flags;
  logic                                                       commit_pass;
  logic      [          L-1:0][ PadStages-1:0]                pad_valid;
  logic      [          L-1:0][ PadStages-1:0]                pad_accept;
  logic      [          L-1:0][ PadStages-1:0][ReasonWidth-1:0] pad_reason;
  logic      [          L-1:0][ PadStages-1:0][ SlotWidth-1:0] pad_slot;
  logic      [          L-1:0][ PadStages-1:0][LegCountWidth-1:0] pad_outcomes;
  logic      [          L-1:0][ SlotWidth-1:0]                release_slot;
  logic      [          L-1:0]                                release_accept;
  logic      [          L-1:0][ReasonWidth-1:0]               release_reason;
  logic      [          L-1:0][LegCountWidth-1:0]             release_left;
  logic      [          L-1:0][           1:0]                release_wait;
  logic      [          L-1:0][ SlotWidth-1:0]                write_slot;
  logic      [          L-1:0][ SlotCount-1:0][ MsgWidth-1:0] raw_word;

  mrg_fv_dec_group_dut u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .msg_valid_i     (msg_valid_i),
      .msg_i           (msg),
      .lane_res_valid_i(lane_res_valid),
      .lane_res_i      (lane_res),
      .unit_valid_i    (unit_valid),
      .unit_i          (unit),
      .unit_bank_i     (bank_i),
      .grp_lane_i      (grp_lane),
      .iss_valid_o     (iss_valid),
      .iss_o           (iss),
      .grp_iss_o       (grp_iss),
      .iss_lane_valid_o(iss_lane_valid),
      .iss_lane_o      (iss_lane),
      .iss_grp_lane_o  (iss_grp_lane),
      .oid_reason_i    (oid_reason_i),
      .thr_reason_i    (thr_reason_i),
      .expo_reason_i   (expo_reason_i),
      .leg_reason_i    (leg_reason_i),
      .commit_valid_o  (commit_valid),
      .commit_accept_o (commit_accept),
      .cnt_valid_o     (cnt_valid),
      .cnt_reason_o    (cnt_reason),
      .cnt_grp_o       (cnt_grp),
      .credit_ok_o     (credit_ok),
      .ord_out_tvalid  (ord_out_tvalid),
      .ord_out_tready  (ord_out_tready),
      .ord_out_tdata   (ord_out_tdata),
      .ord_out_tkeep   (ord_out_tkeep),
      .ord_out_tlast   (ord_out_tlast),
      .rej_out_tvalid  (rej_out_tvalid),
      .rej_out_tready  (rej_out_tready),
      .rej_out_tdata   (rej_out_tdata),
      .rej_out_tkeep   (rej_out_tkeep),
      .rej_out_tlast   (rej_out_tlast),
      .push_valid_o    (push_valid),
      .push_accept_o   (push_accept),
      .push_data_o     (push_data),
      .flight_o        (flight),
      .ord_count_o     (ord_count),
      .rej_count_o     (rej_count),
      .egress_push_o   (egress_push),
      .egress_data_o   (egress_data),
      .track_valid_o   (track_valid),
      .track_lane_o    (track_lane),
      .track_slot_o    (track_slot),
      .track_wait_o    (track_wait),
      .track_reason_o  (track_reason),
      .track_outcomes_o(track_outcomes),
      .track_flags_o   (track_flags),
      .commit_pass_o   (commit_pass),
      .pad_valid_o     (pad_valid),
      .pad_accept_o    (pad_accept),
      .pad_reason_o    (pad_reason),
      .pad_slot_o      (pad_slot),
      .pad_outcomes_o  (pad_outcomes),
      .release_slot_o  (release_slot),
      .release_accept_o(release_accept),
      .release_reason_o(release_reason),
      .release_left_o  (release_left),
      .release_wait_o  (release_wait),
      .write_slot_o    (write_slot),
      .raw_word_o      (raw_word)
  );

  // Lane pacing, groups and credit

  // A lane holds one message between its first beat and its msg_valid and takes the first
  // beat only with credit. A leg on an idle lane opens a group and is held, and the next
  // message completes it. Arrivals keep the held-tlast rule: four cycles after a single
  // message or a held leg, eight after a two-leg group.
  logic [L-1:0] started_q;
  logic [L-1:0] open_q;
  logic [L-1:0] opens;
  logic [L-1:0] completes;
  logic [L-1:0][LaneResDelay:1] msg_hist_q;
  logic [L-1:0][LastPushDelay:1] unit_hist_q;
  logic [L-1:0][LastPushDelay:1] group_hist_q;

  always_comb begin
    for (int lane = 0; lane < L; lane++) begin
      opens[lane] = msg_valid_i[lane] && !open_q[lane] && leg_i[lane];
      completes[lane] = msg_valid_i[lane] && open_q[lane];
      unit_valid[lane] = msg_valid_i[lane] && !opens[lane];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= '0;
      open_q <= '0;
      msg_hist_q <= '0;
      unit_hist_q <= '0;
      group_hist_q <= '0;
    end else begin
      for (int lane = 0; lane < L; lane++) begin
        if (start_i[lane]) started_q[lane] <= 1'b1;
        else if (msg_valid_i[lane]) started_q[lane] <= 1'b0;
        if (opens[lane]) open_q[lane] <= 1'b1;
        else if (completes[lane]) open_q[lane] <= 1'b0;
        msg_hist_q[lane] <= {msg_hist_q[lane][LaneResDelay-1:1], msg_valid_i[lane]};
        unit_hist_q[lane] <= {unit_hist_q[lane][LastPushDelay-1:1], unit_valid[lane]};
        group_hist_q[lane] <= {group_hist_q[lane][LastPushDelay-1:1], completes[lane]};
      end
    end
  end

  for (genvar lane = 0; lane < L; lane++) begin : g_env
    m_start :
    assume property (@(posedge clk)
        !start_i[lane] || (rst_n && credit_ok[lane] && (!started_q[lane] || msg_valid_i[lane])));

    m_msg :
    assume property (@(posedge clk)
        !msg_valid_i[lane] || (rst_n && started_q[lane] && msg_hist_q[lane][Spacing-1:1] == '0 &&
        (group_hist_q[lane][GroupGap-1:1] & unit_hist_q[lane][GroupGap-1:1]) == '0));

    // Legs carry their own type
    m_leg_type :
    assume property (@(posedge clk)
        !msg_valid_i[lane] || !(opens[lane] || completes[lane]) || type_i[lane] == ORD_LEG);
  end

  // Message tags and records

  logic [L-1:0][TagWidth-1:0] tag_q;
  logic [TagWidth-1:0] tag_hist_q[L][1:LastPushDelay];
  logic [L-1:0] push_expected_valid;
  logic [L-1:0] push_second;

  // Outcome 0 of a unit is pushed 17 cycles after its msg_valid, and outcome 1 of a group
  // four cycles later
  always_comb begin
    for (int lane = 0; lane < L; lane++) begin
      push_second[lane] = unit_hist_q[lane][LastPushDelay] && group_hist_q[lane][LastPushDelay];
      push_expected_valid[lane] = unit_hist_q[lane][PushDelay] || push_second[lane];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
    end else begin
      for (int lane = 0; lane < L; lane++) begin
        if (msg_valid_i[lane]) tag_q[lane] <= tag_q[lane] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < L; lane++) begin
      tag_hist_q[lane][1] <= tag_q[lane];
      for (int age = 2; age <= LastPushDelay; age++) begin
        tag_hist_q[lane][age] <= tag_hist_q[lane][age-1];
      end
    end
  end

  // Record what each message carries, and for the last message of a unit the unit
  logic [ByteWidth-1:0] type_q[L][Tags];
  logic [ByteWidth-1:0] spare_q[L][Tags];
  ord_kind_e kind_q[L][Tags];
  logic [ReasonWidth-1:0] rx_reason_q[L][Tags];
  logic [ReasonWidth-1:0] collar_reason_q[L][Tags];
  logic group_q[L][Tags];
  logic bank_q[L][Tags];
  logic [ReasonWidth-1:0] unit_reason_q[L][Tags];
  logic [ReasonWidth-1:0] final_reason_q[L][Tags];

  // The lane result of a unit. A group's combines the held leg's collar result, which
  // includes its receive reason, with the last leg's.
  logic [L-1:0][TagWidth-1:0] res_tag;
  logic [L-1:0][TagWidth-1:0] held_tag;
  logic [L-1:0][ReasonWidth-1:0] unit_reason;

  always_comb begin
    for (int unsigned lane = 0; lane < L; lane++) begin
      res_tag[lane] = tag_hist_q[lane][LaneResDelay];
      held_tag[lane] = res_tag[lane] - 1'b1;
      unit_reason[lane] = lane_reason_i[lane];
      if (group_hist_q[lane][LaneResDelay]) begin
        unit_reason[lane] = fv_lowest(
            fv_lowest(rx_reason_q[lane][held_tag[lane]], collar_reason_q[lane][held_tag[lane]]),
            lane_reason_i[lane]
        );
      end
    end
  end

  // Drive the messages, units and lane results
  always_comb begin
    for (int unsigned lane = 0; lane < L; lane++) begin
      msg[lane] = '0;
      msg[lane].raw = raw_of(lane, tag_q[lane], type_i[lane], spare_i[lane]);
      msg[lane].kind = kind_i[lane];
      msg[lane].reason = rx_reason_i[lane];
      msg[lane].id = id_of(lane, tag_q[lane]);
      unit[lane] = '0;
      unit[lane].group = completes[lane];
      unit[lane].outcomes = completes[lane] ? LegCountWidth'(GroupLegs) : LegCountWidth'(1);
      lane_res_valid[lane] = unit_hist_q[lane][LaneResDelay];
      lane_res[lane] = lane_res_of(lane, res_tag[lane], unit_reason[lane]);
      grp_lane[lane] = grp_lane_of(lane, res_tag[lane], group_hist_q[lane][LaneResDelay]);
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < L; lane++) begin
      if (msg_valid_i[lane]) begin
        type_q[lane][tag_q[lane]] <= type_i[lane];
        spare_q[lane][tag_q[lane]] <= spare_i[lane];
        kind_q[lane][tag_q[lane]] <= kind_i[lane];
        rx_reason_q[lane][tag_q[lane]] <= rx_reason_i[lane];
        group_q[lane][tag_q[lane]] <= completes[lane];
        bank_q[lane][tag_q[lane]] <= bank_i[lane];
      end
      if (msg_hist_q[lane][LaneResDelay]) begin
        collar_reason_q[lane][res_tag[lane]] <= lane_reason_i[lane];
      end
      if (lane_res_valid[lane]) begin
        unit_reason_q[lane][res_tag[lane]] <= unit_reason[lane];
      end
    end
  end

  // Serial reference order

  logic [RefCountWidth-1:0] ref_count_q;
  logic [LaneSelWidth-1:0] ref_lane_q[RefDepth];
  logic [TagWidth-1:0] ref_tag_q[RefDepth];
  logic [RefCountWidth-1:0] cand_count;
  logic [LaneSelWidth-1:0] cand_lane[RefDepth+L];
  logic [TagWidth-1:0] cand_tag[RefDepth+L];

  // List waiting units, then this cycle's arrivals by lane index
  always_comb begin
    int unsigned position;
    for (int k = 0; k < RefDepth + L; k++) begin
      cand_lane[k] = '0;
      cand_tag[k]  = '0;
    end
    for (int k = 0; k < RefDepth; k++) begin
      cand_lane[k] = ref_lane_q[k];
      cand_tag[k]  = ref_tag_q[k];
    end
    position = 32'(ref_count_q);
    for (int lane = 0; lane < L; lane++) begin
      if (unit_valid[lane] && position < RefDepth + L) begin
        cand_lane[position] = LaneSelWidth'(lane);
        cand_tag[position] = tag_q[lane];
        position = position + 1;
      end
    end
    cand_count = RefCountWidth'(position);
  end

  // Issue the head in the next cycle, one unit per cycle
  logic [Stages-1:0] stage_valid_q;
  logic [LaneSelWidth-1:0] stage_lane_q[Stages];
  logic [TagWidth-1:0] stage_tag_q[Stages];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_count_q   <= '0;
      stage_valid_q <= '0;
    end else begin
      ref_count_q   <= (cand_count != '0) ? cand_count - 1'b1 : '0;
      stage_valid_q <= {stage_valid_q[Stages-2:0], cand_count != '0};
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < RefDepth; k++) begin
      ref_lane_q[k] <= cand_lane[k+1];
      ref_tag_q[k]  <= cand_tag[k+1];
    end
    stage_lane_q[0] <= cand_lane[0];
    stage_tag_q[0]  <= cand_tag[0];
    for (int stage = 1; stage < Stages; stage++) begin
      stage_lane_q[stage] <= stage_lane_q[stage-1];
      stage_tag_q[stage]  <= stage_tag_q[stage-1];
    end
  end

  // Expected issue record, lane result and commit of the unit at each stage, known by the
  // tag of its last message
  logic [LaneSelWidth-1:0] issue_lane;
  logic [TagWidth-1:0] issue_tag;
  ord_kind_e issue_kind;
  grp_iss_t issue_grp;
  logic [LaneSelWidth-1:0] look_lane;
  logic [TagWidth-1:0] look_tag;
  logic look_now;
  logic look_group;
  logic [ReasonWidth-1:0] look_reason;
  logic [LaneSelWidth-1:0] commit_lane;
  logic [TagWidth-1:0] commit_tag;
  logic commit_group;
  logic [ReasonWidth-1:0] commit_reason;

  assign issue_lane = stage_lane_q[0];
  assign issue_tag = stage_tag_q[0];
  assign issue_kind = (rx_reason_q[issue_lane][issue_tag] != '0) ? KIND_NONE :
      kind_q[issue_lane][issue_tag];

  // A group whose last leg has a receive reason issues as a faulty single message
  always_comb begin
    issue_grp = '0;
    issue_grp.group = group_q[issue_lane][issue_tag] && issue_kind != KIND_NONE;
    issue_grp.tokens = issue_grp.group ? LegCountWidth'(GroupLegs) : LegCountWidth'(1);
    issue_grp.bank = bank_q[issue_lane][issue_tag];
  end

  // A lane result that arrives in the cycle it is presented is taken from the input
  assign look_lane = stage_lane_q[LaneResultOffset];
  assign look_tag = stage_tag_q[LaneResultOffset];
  assign look_now = lane_res_valid[look_lane] && (res_tag[look_lane] == look_tag);
  assign look_reason = look_now ? unit_reason[look_lane] : unit_reason_q[look_lane][look_tag];
  assign look_group = group_q[look_lane][look_tag];

  assign commit_lane = stage_lane_q[CommitOffset];
  assign commit_tag = stage_tag_q[CommitOffset];
  assign commit_group = group_q[commit_lane][commit_tag];
  assign commit_reason = fv_lowest(
      fv_lowest(
          rx_reason_q[commit_lane][commit_tag], unit_reason_q[commit_lane][commit_tag]
      ),
      fv_lowest(
          fv_lowest(oid_reason_i, leg_reason_i),
          fv_lowest(thr_reason_i, (oid_reason_i == RSN_GROUP_REPLACE) ? RSN_NONE : expo_reason_i))
  );

  // Each unit between issue and commit as the design tracks it. A unit issued s cycles ago
  // after waiting w cycles had its msg_valid s + 1 + w cycles ago.
  logic [CommitOffset:0] track_ok;
  logic commit_pass_ok;
  logic [L-1:0] reference_ok;

  always_comb begin
    for (int stage = 0; stage <= CommitOffset; stage++) begin
      logic [LaneSelWidth-1:0] lane;
      logic [TagWidth-1:0] tag;
      logic group;
      logic [ReasonWidth-1:0] reason;
      logic [1:0] wait_cycles;
      logic found;
      lane = stage_lane_q[stage];
      tag = stage_tag_q[stage];
      group = group_q[lane][tag];
      reason = (stage <= LaneResultOffset) ? rx_reason_q[lane][tag] :
          fv_lowest(rx_reason_q[lane][tag], unit_reason_q[lane][tag]);
      wait_cycles = '0;
      found = 1'b0;
      for (int waited = 0; waited <= PadWaitMax; waited++) begin
        if (unit_hist_q[lane][stage+1+waited] && tag_hist_q[lane][stage+1+waited] == tag) begin
          wait_cycles = 2'(waited);
          found = 1'b1;
        end
      end
      track_ok[stage] = track_valid[stage] == stage_valid_q[stage] && (!stage_valid_q[stage] ||
          (found && track_lane[stage] == 2'(lane) && track_slot[stage] == tag - SlotWidth'(group) &&
          track_wait[stage] == wait_cycles && track_reason[stage] == reason &&
          track_outcomes[stage] == (group ? LegCountWidth'(GroupLegs) : LegCountWidth'(1)) &&
          track_flags[stage] == {group, 2'b00}));
    end
    // Every unit before its commit is waiting or in a stage, and a waiting unit arrived in
    // the last three cycles
    for (int lane = 0; lane < L; lane++) begin
      reference_ok[lane] = 1'b1;
      for (int age = 1; age <= CommitOffset + 1; age++) begin
        logic held;
        held = 1'b0;
        for (int k = 0; k < RefDepth; k++) begin
          if (32'(k) < 32'(ref_count_q) && ref_lane_q[k] == LaneSelWidth'(lane) &&
              ref_tag_q[k] == tag_hist_q[lane][age] && age <= PadWaitMax) begin
            held = 1'b1;
          end
        end
        for (int stage = 0; stage <= CommitOffset; stage++) begin
          if (stage_valid_q[stage] && stage_lane_q[stage] == LaneSelWidth'(lane) &&
              stage_tag_q[stage] == tag_hist_q[lane][age] && age >= stage + 1 &&
              age <= stage + 1 + PadWaitMax) begin
            held = 1'b1;
          end
        end
        if (unit_hist_q[lane][age] && !held) reference_ok[lane] = 1'b0;
      end
    end
    // No unit is listed twice
    for (int first = 0; first < RefDepth + Stages; first++) begin
      for (int second = first + 1; second < RefDepth + Stages; second++) begin
        logic [LaneSelWidth-1:0] first_lane, second_lane;
        logic [TagWidth-1:0] first_tag, second_tag;
        logic first_valid, second_valid;
        if (first < RefDepth) begin
          first_valid = 32'(first) < 32'(ref_count_q);
          first_lane = ref_lane_q[first];
          first_tag = ref_tag_q[first];
        end else begin
          first_valid = stage_valid_q[first-RefDepth];
          first_lane = stage_lane_q[first-RefDepth];
          first_tag = stage_tag_q[first-RefDepth];
        end
        if (second < RefDepth) begin
          second_valid = 32'(second) < 32'(ref_count_q);
          second_lane = ref_lane_q[second];
          second_tag = ref_tag_q[second];
        end else begin
          second_valid = stage_valid_q[second-RefDepth];
          second_lane = stage_lane_q[second-RefDepth];
          second_tag = stage_tag_q[second-RefDepth];
        end
        if (first_valid && second_valid && first_lane == second_lane && first_tag == second_tag) begin
          reference_ok[0] = 1'b0;
        end
      end
    end

    for (int k = 0; k < RefDepth; k++) begin
      logic waiting;
      waiting = 1'b0;
      for (int age = 1; age <= PadWaitMax; age++) begin
        if (unit_hist_q[ref_lane_q[k]][age] && tag_hist_q[ref_lane_q[k]][age] == ref_tag_q[k]) begin
          waiting = 1'b1;
        end
      end
      if (32'(k) < 32'(ref_count_q) && !waiting) reference_ok[0] = 1'b0;
    end

    commit_pass_ok = !stage_valid_q[CommitOffset] || commit_pass == (fv_lowest(
        rx_reason_q[commit_lane][commit_tag], unit_reason_q[commit_lane][commit_tag]) == '0);
  end

`ifdef MRG_FV_DEC_LEMMAS
  a_track :
  assert property (@(posedge clk) disable iff (!rst_n) track_ok == '1 && commit_pass_ok);

  a_reference :
  assert property (@(posedge clk) disable iff (!rst_n) reference_ok == '1);
`endif

  // Every leg of a group takes the group's outcome
  always_ff @(posedge clk) begin
    if (stage_valid_q[CommitOffset]) begin
      final_reason_q[commit_lane][commit_tag] <= commit_reason;
      if (commit_group) final_reason_q[commit_lane][commit_tag-1'b1] <= commit_reason;
    end
  end

  // Expected push of each lane: the first message of a unit 17 cycles after its msg_valid,
  // the held leg being the message before the last, and the second four cycles later
  logic [L-1:0][TagWidth-1:0] push_tag;
  logic [L-1:0][ReasonWidth-1:0] push_reason;
  logic [L-1:0][MsgWidth-1:0] push_expected;
  logic [L-1:0][CountWidth-1:0] flight_expected;
  logic [L-1:0] release_pending;
  logic [L-1:0][1:0] release_wait_expected;
  logic [L-1:0][TagWidth-1:0] release_tag;
  logic [L-1:0][ReasonWidth-1:0] release_reason_expected;
  logic [L-1:0][PadStages-1:0] pad_ok;
  logic [L-1:0][Tags-1:0] raw_ok;
  logic [L-1:0] spacing_ok;
  logic [L-1:0] tag_ok;

  always_comb begin
    for (int unsigned lane = 0; lane < L; lane++) begin
      if (push_second[lane]) begin
        push_tag[lane] = tag_hist_q[lane][LastPushDelay];
      end else begin
        push_tag[lane] = tag_hist_q[lane][PushDelay] - TagWidth'(group_hist_q[lane][PushDelay]);
      end
      push_reason[lane] = final_reason_q[lane][push_tag[lane]];
      push_expected[lane] = outcome_of(
        raw_of(
          lane, push_tag[lane], type_q[lane][push_tag[lane]], spare_q[lane][push_tag[lane]]
        ),
        push_reason[lane]
      );

      // Messages between msg_valid and push: both legs of a group until outcome 0 leaves,
      // the last leg until outcome 1 leaves, and a held leg before its group completes
      flight_expected[lane] = CountWidth'(open_q[lane]);
      for (int age = 1; age <= LastPushDelay; age++) begin
        if (age <= PushDelay) begin
          flight_expected[lane] += CountWidth'(unit_hist_q[lane][age]) +
              CountWidth'(unit_hist_q[lane][age] && group_hist_q[lane][age]);
        end else begin
          flight_expected[lane] += CountWidth'(unit_hist_q[lane][age] && group_hist_q[lane][age]);
        end
      end

      // A group's second outcome waits in the release counter from its first push
      release_pending[lane] = 1'b0;
      release_wait_expected[lane] = '0;
      release_tag[lane] = '0;
      for (int age = PushDelay; age < LastPushDelay; age++) begin
        if (unit_hist_q[lane][age] && group_hist_q[lane][age]) begin
          release_pending[lane] = 1'b1;
          release_wait_expected[lane] = 2'(LastPushDelay - 1 - age);
          release_tag[lane] = tag_hist_q[lane][age];
        end
      end
      release_reason_expected[lane] = final_reason_q[lane][release_tag[lane]];

      // Stage p of the pad line holds the outcome of the unit with msg_valid PadAge + p
      // cycles ago once it has committed, its slot is the tag of its first message, and
      // both legs of a group have the group's reason
      for (int stage = 0; stage < PadStages; stage++) begin
        logic [TagWidth-1:0] last_tag;
        logic [ReasonWidth-1:0] reason;
        logic pad_due;
        last_tag = tag_hist_q[lane][PadAge+stage];
        reason = final_reason_q[lane][last_tag];
        pad_due = unit_hist_q[lane][PadAge+stage];
        for (int waiting = CommitOffset + 1 - PadWaitMax; waiting <= CommitOffset; waiting++) begin
          if (stage_valid_q[waiting] && stage_lane_q[waiting] == LaneSelWidth'(lane) &&
              stage_tag_q[waiting] == last_tag) begin
            pad_due = 1'b0;
          end
        end
        pad_ok[lane][stage] = pad_valid[lane][stage] == pad_due &&
            (!pad_due || !group_hist_q[lane][PadAge+stage] ||
            final_reason_q[lane][last_tag-1'b1] == reason) &&
            (!pad_valid[lane][stage] || (pad_accept[lane][stage] == (reason == '0) &&
            pad_reason[lane][stage] == reason &&
            pad_slot[lane][stage] == last_tag - SlotWidth'(group_hist_q[lane][PadAge+stage]) &&
            pad_outcomes[lane][stage] == (group_hist_q[lane][PadAge+stage] ?
            LegCountWidth'(GroupLegs) : LegCountWidth'(1))));
      end

      // Units keep the held-tlast rule in the history too
      spacing_ok[lane] = (group_hist_q[lane] & ~unit_hist_q[lane]) == '0;
      for (int older = 2; older <= LastPushDelay; older++) begin
        for (int younger = 1; younger < older; younger++) begin
          if (unit_hist_q[lane][older] && unit_hist_q[lane][younger] &&
              (older - younger < Spacing ||
               (group_hist_q[lane][older] && older - younger < GroupGap))) begin
            spacing_ok[lane] = 1'b0;
          end
        end
      end

      // The tag of a unit's last message counts the messages since, held legs included, and
      // the unit's record says whether it is a group
      tag_ok[lane] = 1'b1;
      begin
        logic [TagWidth-1:0] since;
        since = TagWidth'(open_q[lane]);
        for (int age = 1; age <= LastPushDelay; age++) begin
          if (unit_hist_q[lane][age]) begin
            if (tag_q[lane] - tag_hist_q[lane][age] != since + 1'b1 ||
                group_q[lane][tag_hist_q[lane][age]] != group_hist_q[lane][age]) begin
              tag_ok[lane] = 1'b0;
            end
            since = since + 1'b1 + TagWidth'(group_hist_q[lane][age]);
          end
        end
      end

      // Every message in flight is in the raw slot of its tag
      for (int slot = 0; slot < Tags; slot++) begin
        logic [TagWidth-1:0] distance;
        distance = tag_q[lane] - TagWidth'(slot);
        raw_ok[lane][slot] = distance == '0 || CountWidth'(distance) > flight[lane] ||
            raw_word[lane][slot] == raw_of(
            lane, TagWidth'(slot), type_q[lane][slot], spare_q[lane][slot]
        );
      end

    end
  end

  // Properties

  // Serial order: one issue per unit, I = max(A + 2, previous I + 1), lane index first
  a_issue_valid :
  assert property (@(posedge clk) disable iff (!rst_n) iss_valid == stage_valid_q[0]);

  a_issue_message :
  assert property (@(posedge clk) disable iff (!rst_n)
      !iss_valid || (iss.lane == LaneWidth'(issue_lane) &&
      iss.id == id_of(
      32'(issue_lane), issue_tag
  ) && iss.kind == issue_kind));

  a_issue_group :
  assert property (@(posedge clk) disable iff (!rst_n) !iss_valid || grp_iss == issue_grp);

  a_lane_result_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      iss_lane_valid == stage_valid_q[LaneResultOffset]);

  a_lane_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      !iss_lane_valid || (iss_lane == lane_res_of(
      32'(look_lane), look_tag, look_reason
  ) && iss_grp_lane == grp_lane_of(
      32'(look_lane), look_tag, look_group
  )));

  // One commit per unit at I + 9, accepted only when no check fails, lowest reason
  a_commit_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid == stage_valid_q[CommitOffset] && cnt_valid == commit_valid);

  a_commit_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      !commit_valid || (commit_accept == (commit_reason == '0) && cnt_reason == commit_reason));

  a_commit_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      !commit_valid || (cnt_grp.outcomes == (commit_group ? LegCountWidth'(GroupLegs) :
      LegCountWidth'(1)) && cnt_grp.grp_accepted == (commit_group && commit_accept) &&
      cnt_grp.grp_rejected == (commit_group && !commit_accept) && !cnt_grp.grp_broken &&
      !cnt_grp.grp_timeout));

  for (genvar lane = 0; lane < L; lane++) begin : g_lane
    // One push per message, outcome i of a unit in A + 18 + 4i, carrying the message and
    // its unit's result
    a_push_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        push_valid[lane] == push_expected_valid[lane]);

    a_push_outcome :
    assert property (@(posedge clk) disable iff (!rst_n)
        !push_valid[lane] || (push_accept[lane] == (push_reason[lane] == '0) &&
        push_data[lane] == push_expected[lane]));

    // Nothing is lost at the egress buffers
    a_ord_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(push_valid[lane] && push_accept[lane]) || ord_count[lane] < CountWidth'(EgressDepth));

    // Accepts go to ord_out and rejects to rej_out, the egress proof takes it from there
    a_egress_input :
    assert property (@(posedge clk) disable iff (!rst_n)
        egress_push[lane] == {push_valid[lane] && !push_accept[lane],
        push_valid[lane] && push_accept[lane]} && egress_data[lane][0] == push_data[lane] &&
        egress_data[lane][1] == push_data[lane]);

    a_rej_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(push_valid[lane] && !push_accept[lane]) || rej_count[lane] < CountWidth'(EgressDepth));

    // Credit invariant: messages in the buffer, in flight, held legs included, and in the
    // receiver fit
    a_flight_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        flight[lane] == flight_expected[lane]);

    a_ord_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(ord_count[lane]) + 32'(flight[lane]) + 32'(started_q[lane]) <= EgressDepth);

    a_rej_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(rej_count[lane]) + 32'(flight[lane]) + 32'(started_q[lane]) <= EgressDepth);

`ifdef MRG_FV_DEC_LEMMAS
    a_release_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        release_left[lane] == LegCountWidth'(release_pending[lane]) &&
        (!release_pending[lane] || (release_wait[lane] == release_wait_expected[lane] &&
        release_slot[lane] == release_tag[lane] &&
        release_accept[lane] == (release_reason_expected[lane] == '0) &&
        release_reason[lane] == release_reason_expected[lane])));

    a_unit_spacing :
    assert property (@(posedge clk) disable iff (!rst_n) spacing_ok[lane]);

    a_unit_tags :
    assert property (@(posedge clk) disable iff (!rst_n) tag_ok[lane]);

    a_pad_line :
    assert property (@(posedge clk) disable iff (!rst_n) pad_ok[lane] == '1);

    // The raw buffer slot of a message is its tag
    a_slot_tag :
    assert property (@(posedge clk) disable iff (!rst_n) write_slot[lane] == tag_q[lane]);

    a_raw_flight :
    assert property (@(posedge clk) disable iff (!rst_n) raw_ok[lane] == '1);
`endif

    // Reachability
    c_reject :
    cover property (@(posedge clk) disable iff (!rst_n) push_valid[lane] && !push_accept[lane]);

    c_accept :
    cover property (@(posedge clk) disable iff (!rst_n) push_valid[lane] && push_accept[lane]);

    c_credit_low :
    cover property (@(posedge clk) disable iff (!rst_n) started_q[lane] == 1'b0 && !credit_ok[lane]);

    c_group_accept :
    cover property (@(posedge clk) disable iff (!rst_n)
        push_valid[lane] && push_accept[lane] && push_second[lane]);

    c_group_reject :
    cover property (@(posedge clk) disable iff (!rst_n)
        push_valid[lane] && !push_accept[lane] && push_second[lane]);

    // The second leg enters its buffer while the output holds an earlier message
    c_group_held :
    cover property (@(posedge clk) disable iff (!rst_n)
        push_valid[lane] && push_accept[lane] && push_second[lane] && ord_out_tvalid[lane] &&
        !ord_out_tready[lane] && ord_count[lane] != '0);
  end

  c_all_lanes :
  cover property (@(posedge clk) disable iff (!rst_n) msg_valid_i == '1);

  c_all_lanes_push :
  cover property (@(posedge clk) disable iff (!rst_n) push_valid == '1);

  c_both_commit :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_valid && commit_lane == LaneSelWidth'(L - 1) && stage_valid_q[CommitOffset-1]);

  // A group completes on lane 0 in the cycle of a single message on lane 1
  c_group_single :
  cover property (@(posedge clk) disable iff (!rst_n)
      completes[0] && unit_valid[1] && !completes[1]);

  c_group_single_push :
  cover property (@(posedge clk) disable iff (!rst_n)
      push_valid[0] && push_valid[1] && group_hist_q[0][PushDelay] &&
      unit_hist_q[1][PushDelay] && !group_hist_q[1][PushDelay]);

  // The reference queue never overflows
  a_ref_depth :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(cand_count) <= RefDepth + 1);

  // Unused outputs of the design
  logic unused;
  assign unused = ^{iss, ord_out_tvalid, ord_out_tdata, ord_out_tkeep, ord_out_tlast,
                    rej_out_tvalid, rej_out_tdata, rej_out_tkeep, rej_out_tlast};

endmodule
