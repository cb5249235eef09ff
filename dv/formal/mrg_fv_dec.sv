// Decision unit ordering proof

module mrg_fv_dec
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

    // Shared unit reasons, read in the commit cycle
    input logic [ReasonWidth-1:0] oid_reason_i,
    input logic [ReasonWidth-1:0] thr_reason_i,
    input logic [ReasonWidth-1:0] expo_reason_i,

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

  // Cycles counted from msg_valid, which is one cycle after the arrival cycle A.
  // The lane result comes in A + 6 and the first beat of the outcome in A + 20,
  // two cycles after the push into the egress buffer.
  localparam int unsigned LaneResDelay = CollarResultOffset - 1;
  localparam int unsigned PushDelay = PassLatency - 3;
  localparam int unsigned Spacing = MsgBeats;

  // Serial reference order: waiting messages ahead of this cycle's arrivals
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
  logic      [          L-1:0]                               lane_res_valid;
  ord_msg_t  [          L-1:0]                               msg;
  lane_res_t [          L-1:0]                               lane_res;
  logic                                                      iss_valid;
  ord_iss_t                                                  iss;
  logic                                                      iss_lane_valid;
  lane_res_t                                                 iss_lane;
  logic                                                      commit_valid;
  logic                                                      commit_accept;
  logic                                                      cnt_valid;
  logic      [ReasonWidth-1:0]                               cnt_reason;
  logic      [          L-1:0]                               credit_ok;
  logic      [          L-1:0]                               ord_out_tvalid;
  logic      [          L-1:0][ BeatWidth-1:0]               ord_out_tdata;
  logic      [          L-1:0][           7:0]               ord_out_tkeep;
  logic      [          L-1:0]                               ord_out_tlast;
  logic      [          L-1:0]                               rej_out_tvalid;
  logic      [          L-1:0][ BeatWidth-1:0]               rej_out_tdata;
  logic      [          L-1:0][           7:0]               rej_out_tkeep;
  logic      [          L-1:0]                               rej_out_tlast;
  logic      [          L-1:0]                               push_valid;
  logic      [          L-1:0]                               push_accept;
  logic      [          L-1:0][  MsgWidth-1:0]               push_data;
  logic      [          L-1:0][CountWidth-1:0]               flight;
  logic      [          L-1:0][CountWidth-1:0]               ord_count;
  logic      [          L-1:0][CountWidth-1:0]               rej_count;
  logic      [          L-1:0][   Streams-1:0]               egress_push;
  logic      [          L-1:0][   Streams-1:0][MsgWidth-1:0] egress_data;

  mrg_fv_dec_dut u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .msg_valid_i     (msg_valid_i),
      .msg_i           (msg),
      .lane_res_valid_i(lane_res_valid),
      .lane_res_i      (lane_res),
      .iss_valid_o     (iss_valid),
      .iss_o           (iss),
      .iss_lane_valid_o(iss_lane_valid),
      .iss_lane_o      (iss_lane),
      .oid_reason_i    (oid_reason_i),
      .thr_reason_i    (thr_reason_i),
      .expo_reason_i   (expo_reason_i),
      .commit_valid_o  (commit_valid),
      .commit_accept_o (commit_accept),
      .cnt_valid_o     (cnt_valid),
      .cnt_reason_o    (cnt_reason),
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
      .egress_data_o   (egress_data)
  );

  // Lane pacing and credit

  // A lane holds one message between its first beat and its msg_valid, takes the first
  // beat only with credit, and ends messages at least four cycles apart.
  logic [L-1:0] started_q;
  logic [L-1:0][Spacing-2:0] recent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= '0;
      recent_q  <= '0;
    end else begin
      for (int lane = 0; lane < L; lane++) begin
        if (start_i[lane]) started_q[lane] <= 1'b1;
        else if (msg_valid_i[lane]) started_q[lane] <= 1'b0;
        recent_q[lane] <= {recent_q[lane][Spacing-3:0], msg_valid_i[lane]};
      end
    end
  end

  for (genvar lane = 0; lane < L; lane++) begin : g_env
    m_start :
    assume property (@(posedge clk)
        !start_i[lane] || (rst_n && credit_ok[lane] && (!started_q[lane] || msg_valid_i[lane])));

    m_msg :
    assume property (@(posedge clk)
        !msg_valid_i[lane] || (rst_n && started_q[lane] && recent_q[lane] == '0));
  end

  // Message tags and history

  logic [L-1:0][TagWidth-1:0] tag_q;
  logic [L-1:0][PushDelay:1] msg_hist_q;
  logic [TagWidth-1:0] tag_hist_q[L][1:PushDelay];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
      msg_hist_q <= '0;
    end else begin
      for (int lane = 0; lane < L; lane++) begin
        if (msg_valid_i[lane]) tag_q[lane] <= tag_q[lane] + 1'b1;
        msg_hist_q[lane] <= {msg_hist_q[lane][PushDelay-1:1], msg_valid_i[lane]};
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < L; lane++) begin
      tag_hist_q[lane][1] <= tag_q[lane];
      for (int age = 2; age <= PushDelay; age++) begin
        tag_hist_q[lane][age] <= tag_hist_q[lane][age-1];
      end
    end
  end

  // Drive the messages and their lane results
  always_comb begin
    for (int unsigned lane = 0; lane < L; lane++) begin
      msg[lane] = '0;
      msg[lane].raw = raw_of(lane, tag_q[lane], type_i[lane], spare_i[lane]);
      msg[lane].kind = kind_i[lane];
      msg[lane].reason = rx_reason_i[lane];
      msg[lane].id = id_of(lane, tag_q[lane]);
      lane_res_valid[lane] = msg_hist_q[lane][LaneResDelay];
      lane_res[lane] = lane_res_of(lane, tag_hist_q[lane][LaneResDelay], lane_reason_i[lane]);
    end
  end

  // Record what each message carries
  logic [ByteWidth-1:0] type_q[L][Tags];
  logic [ByteWidth-1:0] spare_q[L][Tags];
  ord_kind_e kind_q[L][Tags];
  logic [ReasonWidth-1:0] rx_reason_q[L][Tags];
  logic [ReasonWidth-1:0] lane_reason_q[L][Tags];
  logic [ReasonWidth-1:0] final_reason_q[L][Tags];

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < L; lane++) begin
      if (msg_valid_i[lane]) begin
        type_q[lane][tag_q[lane]] <= type_i[lane];
        spare_q[lane][tag_q[lane]] <= spare_i[lane];
        kind_q[lane][tag_q[lane]] <= kind_i[lane];
        rx_reason_q[lane][tag_q[lane]] <= rx_reason_i[lane];
      end
      if (lane_res_valid[lane]) begin
        lane_reason_q[lane][tag_hist_q[lane][LaneResDelay]] <= lane_reason_i[lane];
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

  // List waiting messages, then this cycle's arrivals by lane index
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
      if (msg_valid_i[lane] && position < RefDepth + L) begin
        cand_lane[position] = LaneSelWidth'(lane);
        cand_tag[position] = tag_q[lane];
        position = position + 1;
      end
    end
    cand_count = RefCountWidth'(position);
  end

  // Issue the head in the next cycle, one message per cycle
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

  // Expected issue record, lane result and commit of the message at each stage
  logic [LaneSelWidth-1:0] issue_lane;
  logic [TagWidth-1:0] issue_tag;
  ord_kind_e issue_kind;
  logic [LaneSelWidth-1:0] look_lane;
  logic [TagWidth-1:0] look_tag;
  logic look_now;
  logic [ReasonWidth-1:0] look_reason;
  logic [LaneSelWidth-1:0] commit_lane;
  logic [TagWidth-1:0] commit_tag;
  logic [ReasonWidth-1:0] commit_reason;

  assign issue_lane = stage_lane_q[0];
  assign issue_tag = stage_tag_q[0];
  assign issue_kind = (rx_reason_q[issue_lane][issue_tag] != '0) ? KIND_NONE :
      kind_q[issue_lane][issue_tag];

  // A lane result that arrives in the cycle it is presented is taken from the input
  assign look_lane = stage_lane_q[LaneResultOffset];
  assign look_tag = stage_tag_q[LaneResultOffset];
  assign look_now = msg_hist_q[look_lane][LaneResDelay] &&
      (tag_hist_q[look_lane][LaneResDelay] == look_tag);
  assign look_reason = look_now ? lane_reason_i[look_lane] : lane_reason_q[look_lane][look_tag];

  assign commit_lane = stage_lane_q[CommitOffset];
  assign commit_tag = stage_tag_q[CommitOffset];
  assign commit_reason = fv_lowest(
      fv_lowest(
          rx_reason_q[commit_lane][commit_tag], lane_reason_q[commit_lane][commit_tag]
      ),
      fv_lowest(
          oid_reason_i, fv_lowest(thr_reason_i, (oid_reason_i == RSN_GROUP_REPLACE) ?
          RSN_NONE : expo_reason_i))
  );

  always_ff @(posedge clk) begin
    if (stage_valid_q[CommitOffset]) final_reason_q[commit_lane][commit_tag] <= commit_reason;
  end

  // Expected push of each lane
  logic [L-1:0][TagWidth-1:0] push_tag;
  logic [L-1:0][ReasonWidth-1:0] push_reason;
  logic [L-1:0][MsgWidth-1:0] push_expected;

  always_comb begin
    for (int unsigned lane = 0; lane < L; lane++) begin
      push_tag[lane] = tag_hist_q[lane][PushDelay];
      push_reason[lane] = final_reason_q[lane][push_tag[lane]];
      push_expected[lane] = outcome_of(
        raw_of(
          lane, push_tag[lane], type_q[lane][push_tag[lane]], spare_q[lane][push_tag[lane]]
        ),
        push_reason[lane]
      );
    end
  end

  // Properties

  // Serial order: one issue per message, I = max(A + 2, previous I + 1), lane index first
  a_issue_valid :
  assert property (@(posedge clk) disable iff (!rst_n) iss_valid == stage_valid_q[0]);

  a_issue_message :
  assert property (@(posedge clk) disable iff (!rst_n)
      !iss_valid || (iss.lane == LaneWidth'(issue_lane) &&
      iss.id == id_of(
      32'(issue_lane), issue_tag
  ) && iss.kind == issue_kind));

  a_lane_result_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      iss_lane_valid == stage_valid_q[LaneResultOffset]);

  a_lane_result :
  assert property (@(posedge clk) disable iff (!rst_n) !iss_lane_valid || iss_lane == lane_res_of(
      32'(look_lane), look_tag, look_reason
  ));

  // One commit per message at I + 9, accepted only when no check fails, lowest reason
  a_commit_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid == stage_valid_q[CommitOffset] && cnt_valid == commit_valid);

  a_commit_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      !commit_valid || (commit_accept == (commit_reason == '0) && cnt_reason == commit_reason));

  for (genvar lane = 0; lane < L; lane++) begin : g_lane
    // Exactly one push per message, 17 cycles after msg_valid, in arrival order
    a_push_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        push_valid[lane] == msg_hist_q[lane][PushDelay]);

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

    // Credit invariant: messages in the buffer, in flight and in the receiver fit
    a_flight_count :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(flight[lane]) == 32'($countones(
        msg_hist_q[lane]
    )));

    a_ord_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(ord_count[lane]) + 32'(flight[lane]) + 32'(started_q[lane]) <= EgressDepth);

    a_rej_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(rej_count[lane]) + 32'(flight[lane]) + 32'(started_q[lane]) <= EgressDepth);

    // Reachability
    c_reject :
    cover property (@(posedge clk) disable iff (!rst_n) push_valid[lane] && !push_accept[lane]);

    c_accept :
    cover property (@(posedge clk) disable iff (!rst_n) push_valid[lane] && push_accept[lane]);

`ifndef MRG_FV_DEC_FOUR_LANES
    // A full buffer takes some 40 cycles to reach, so the four-lane run covers only the
    // lanes together and leaves these to the two-lane run
    c_credit_low :
    cover property (@(posedge clk) disable iff (!rst_n) started_q[lane] == 1'b0 && !credit_ok[lane]);

    c_ord_deep :
    cover property (@(posedge clk) disable iff (!rst_n) ord_count[lane] == CountWidth'(EgressDepth - 1));
`endif
  end

  c_all_lanes :
  cover property (@(posedge clk) disable iff (!rst_n) msg_valid_i == '1);

  c_all_lanes_push :
  cover property (@(posedge clk) disable iff (!rst_n) push_valid == '1);

  c_both_commit :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_valid && commit_lane == LaneSelWidth'(L - 1) && stage_valid_q[CommitOffset-1]);

  // The reference queue never overflows
  a_ref_depth :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(cand_count) <= RefDepth + 1);

  // Unused outputs of the design
  logic unused;
  assign unused = ^{iss, ord_out_tvalid, ord_out_tdata, ord_out_tkeep, ord_out_tlast,
                    rej_out_tvalid, rej_out_tdata, rej_out_tkeep, rej_out_tlast};

endmodule
