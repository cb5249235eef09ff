// Decision unit ordering checker

module mrg_sva_dec
  import mrg_pkg::*;
#(
    parameter mrg_cfg_t CFG = CFG_SMALL,
    parameter type msg_t = ord_msg_t,
    parameter type res_t = lane_res_t,
    parameter type iss_t = ord_iss_t,
    parameter type unit_t = leg_unit_t,
    parameter type pos_t = pos_lane_t,
    localparam int unsigned L = CFG.ord_lanes,
    localparam int unsigned FreeWidth = 4,
    localparam int unsigned FlightWidth = 4
) (
    input logic clk,
    input logic rst_n,

    input logic [L-1:0] msg_valid_i,
    input msg_t [L-1:0] msg_i,
    input logic [L-1:0] lane_res_valid_i,
    input res_t [L-1:0] lane_res_i,
    input logic  [L-1:0] unit_valid_i,
    input unit_t [L-1:0] unit_i,
    input logic  [L-1:0] pos_valid_i,
    input pos_t  [L-1:0] pos_i,

    input logic iss_valid_o,
    input iss_t iss_o,
    input logic iss_lane_valid_o,
    input res_t iss_lane_o,
    input logic iss_pos_valid_o,
    input pos_t iss_pos_o,

    input logic [ReasonWidth-1:0] oid_reason_i,
    input logic [ReasonWidth-1:0] thr_reason_i,
    input logic [ReasonWidth-1:0] expo_reason_i,
    input logic [ReasonWidth-1:0] leg_reason_i,
    input logic [ReasonWidth-1:0] pos_reason_i,
    input logic [ReasonWidth-1:0] stp_reason_i,
    input logic                   commit_valid_o,
    input logic                   commit_accept_o,
    input logic [ReasonWidth-1:0] cnt_reason_o,

    // Egress push, buffer room and in-flight count
    input logic [L-1:0]                  push_valid_q,
    input logic [L-1:0]                  push_accept_q,
    input logic [L-1:0][   MsgWidth-1:0] push_data,
    input logic [L-1:0][  FreeWidth-1:0] ord_free,
    input logic [L-1:0][  FreeWidth-1:0] rej_free,
    input logic [L-1:0][FlightWidth-1:0] flight_q,

    input logic [L-1:0]                ord_out_tvalid,
    input logic [L-1:0]                ord_out_tready,
    input logic [L-1:0][BeatWidth-1:0] ord_out_tdata,
    input logic [L-1:0][          7:0] ord_out_tkeep,
    input logic [L-1:0]                ord_out_tlast,
    input logic [L-1:0]                rej_out_tvalid,
    input logic [L-1:0]                rej_out_tready,
    input logic [L-1:0][BeatWidth-1:0] rej_out_tdata,
    input logic [L-1:0][          7:0] rej_out_tkeep,
    input logic [L-1:0]                rej_out_tlast
);

  // Cycles counted from msg_valid, one cycle after the arrival cycle A
  localparam int unsigned LaneResDelay = CollarResultOffset - 1;
  localparam int unsigned PushDelay = PassLatency - 3;
  localparam int unsigned Stages = CommitOffset + 1;
  localparam int unsigned Streams = 2;
  localparam int unsigned LastBeat = MsgBeats - 1;

  // Outcome message as the specification writes it
  function automatic logic [MsgWidth-1:0] outcome_of(input logic [MsgWidth-1:0] raw,
                                                     input logic [ReasonWidth-1:0] reason);
    logic [MsgWidth-1:0] beats;
    logic [7:0] msg_type;
    beats = raw;
    if (reason != '0) begin
      msg_type = raw[7:0];
      beats[7:0] = (msg_type >= 8'h01 && msg_type <= 8'h04) ? (8'h80 | msg_type) : 8'h80;
      beats[31:24] = reason;
    end
    return beats;
  endfunction

  function automatic logic [ReasonWidth-1:0] lowest(input logic [ReasonWidth-1:0] a,
                                                    input logic [ReasonWidth-1:0] b);
    if (a == '0) return b;
    if (b == '0) return a;
    return (a < b) ? a : b;
  endfunction

  // Model of every unit from its strobe to its commit, and of every message from msg_valid
  // to its push. A unit is a single message, a group, a broken sequence or a timeout, whose
  // messages are the last k messages of its lane (k held legs for a timeout).

  typedef struct {
    msg_t                   msg;
    logic [ReasonWidth-1:0] final_reason;
  } record_t;

  typedef struct {
    msg_t                   msg;
    bit                     timeout;
    bit                     forced;
    int unsigned            first;
    int unsigned            k;
    res_t                   lane_res;
    bit                     has_lane_res;
    pos_t                   pos;
    bit                     has_pos;
  } unit_rec_t;

  typedef struct {
    int unsigned lane;
    int unsigned seq;
  } ref_t;

  record_t records[L][int unsigned];
  unit_rec_t units[L][int unsigned];
  int unsigned unit_count[L];
  int unsigned push_due[L][$];
  longint unsigned now;
  int unsigned arrived[L];
  int unsigned resulted[L];
  int unsigned posed[L];
  int unsigned pushed[L];
  ref_t waiting[$];
  ref_t stage_ref[Stages];
  bit [Stages-1:0] stage_valid;
  logic [MsgWidth-1:0] sent[L][Streams][$];
  int unsigned beat[L][Streams];
  int unsigned checked;

  // Expected values for the cycle in progress, set by the model at the edge that starts it
  logic exp_issue_valid;
  iss_t exp_issue;
  logic exp_issue_timeout;
  logic [L-1:0] exp_push_valid;
  logic exp_look_valid;
  logic exp_look_stored;
  res_t exp_look;
  int unsigned exp_look_lane;
  logic exp_pos_valid;
  logic exp_pos_stored;
  logic exp_pos_shares;
  pos_t exp_pos;
  int unsigned exp_pos_lane;
  logic exp_commit_valid;
  logic [ReasonWidth-1:0] exp_commit_base;
  logic [L-1:0] exp_push_accept;
  logic [L-1:0][MsgWidth-1:0] exp_push_data;
  logic [L-1:0][Streams-1:0] out_pending;
  logic [L-1:0][Streams-1:0][BeatWidth-1:0] out_beat;
  logic [L-1:0][Streams-1:0] out_first;
  logic [L-1:0][Streams-1:0] out_final;
  logic [L-1:0][Streams-1:0] out_due;
  logic [L-1:0][Streams-1:0] pushed_q;

  logic [L-1:0][Streams-1:0] out_valid;
  logic [L-1:0][Streams-1:0] out_ready;
  logic [L-1:0][Streams-1:0] out_last;
  logic [L-1:0][Streams-1:0][BeatWidth-1:0] out_data;
  logic [L-1:0][Streams-1:0][7:0] out_keep;

  function automatic logic [ReasonWidth-1:0] unit_reason(input unit_rec_t u);
    return (u.forced || u.timeout) ? RSN_LEG_SEQUENCE : u.msg.reason;
  endfunction

  function automatic iss_t issue_of(input int unsigned lane, input unit_rec_t u);
    iss_t iss;
    msg_t msg;
    msg = u.msg;
    iss = '0;
    iss.kind = (unit_reason(u) != '0) ? KIND_NONE : msg.kind;
    iss.lane = LaneWidth'(lane);
    iss.sell = msg.sell;
    iss.session = msg.session;
    iss.account = msg.account;
    iss.instrument = msg.instrument;
    iss.price = msg.price;
    iss.qty = msg.qty;
    iss.id = msg.id;
    iss.time_ns = msg.time_ns;
    return iss;
  endfunction

  always_comb begin
    for (int unsigned lane = 0; lane < L; lane++) begin
      out_valid[lane] = {rej_out_tvalid[lane], ord_out_tvalid[lane]};
      out_ready[lane] = {rej_out_tready[lane], ord_out_tready[lane]};
      out_last[lane]  = {rej_out_tlast[lane], ord_out_tlast[lane]};
      out_data[lane]  = {rej_out_tdata[lane], ord_out_tdata[lane]};
      out_keep[lane]  = {rej_out_tkeep[lane], ord_out_tkeep[lane]};
    end
  end

  // Set the expected values of the next cycle from the model
  task automatic expect_next();
    ref_t at;
    record_t record;
    unit_rec_t unit;

    exp_issue_valid = stage_valid[0];
    exp_issue = '0;
    exp_issue_timeout = 1'b0;
    if (stage_valid[0] && units[stage_ref[0].lane].exists(stage_ref[0].seq)) begin
      at = stage_ref[0];
      exp_issue = issue_of(at.lane, units[at.lane][at.seq]);
      exp_issue_timeout = units[at.lane][at.seq].timeout;
    end

    // A lane result arriving in the cycle it is presented is compared with the input
    exp_look_valid = stage_valid[LaneResultOffset];
    exp_look_stored = 1'b0;
    exp_look = '0;
    exp_look_lane = 0;
    at = stage_ref[LaneResultOffset];
    if (stage_valid[LaneResultOffset] && units[at.lane].exists(at.seq)) begin
      unit = units[at.lane][at.seq];
      exp_look_lane = at.lane;
      exp_look_stored = unit.has_lane_res;
      exp_look = unit.lane_res;
    end

    // Share terms likewise, kept only for a new order, replace or group
    exp_pos_valid = stage_valid[PosIssueOffset];
    exp_pos_stored = 1'b0;
    exp_pos_shares = 1'b0;
    exp_pos = '0;
    exp_pos_lane = 0;
    at = stage_ref[PosIssueOffset];
    if (stage_valid[PosIssueOffset] && units[at.lane].exists(at.seq)) begin
      unit = units[at.lane][at.seq];
      exp_pos_lane = at.lane;
      exp_pos_stored = unit.has_pos;
      exp_pos_shares = issue_of(at.lane, unit).kind inside {KIND_NEW, KIND_REPLACE};
      exp_pos = unit.pos;
    end

    exp_commit_valid = stage_valid[CommitOffset];
    exp_commit_base = '0;
    at = stage_ref[CommitOffset];
    if (stage_valid[CommitOffset] && units[at.lane].exists(at.seq)) begin
      unit = units[at.lane][at.seq];
      exp_commit_base = lowest(unit_reason(unit), unit.lane_res.reason);
    end

    for (int unsigned lane = 0; lane < L; lane++) begin
      exp_push_valid[lane] = push_due[lane].size() != 0 && push_due[lane][0] == now + 1;
      exp_push_accept[lane] = 1'b0;
      exp_push_data[lane]   = '0;
      if (records[lane].exists(pushed[lane])) begin
        record = records[lane][pushed[lane]];
        exp_push_accept[lane] = record.final_reason == '0;
        exp_push_data[lane] = outcome_of(record.msg.raw, record.final_reason);
      end
      for (int unsigned stream = 0; stream < Streams; stream++) begin
        out_pending[lane][stream] = sent[lane][stream].size() != 0;
        out_beat[lane][stream] = '0;
        if (sent[lane][stream].size() != 0) begin
          out_beat[lane][stream] = sent[lane][stream][0][BeatWidth*beat[lane][stream]+:BeatWidth];
        end
        out_first[lane][stream] = beat[lane][stream] == 0;
        out_final[lane][stream] = beat[lane][stream] == LastBeat;
      end
    end
  endtask

  // Advance the model at each edge, reading the values of the cycle that ends there
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned lane = 0; lane < L; lane++) begin
        records[lane].delete();
        units[lane].delete();
        unit_count[lane] = 0;
        push_due[lane].delete();
        arrived[lane]  = 0;
        resulted[lane] = 0;
        posed[lane] = 0;
        pushed[lane]   = 0;
        for (int unsigned stream = 0; stream < Streams; stream++) begin
          sent[lane][stream].delete();
          beat[lane][stream] = 0;
        end
      end
      waiting.delete();
      now = 0;
      stage_valid = '0;
      checked = 0;
      out_due = '0;
      pushed_q = '0;
    end else begin
      ref_t at;
      int unsigned ahead;
      logic leaving;
      logic [ReasonWidth-1:0] final_reason;

      now++;

      // A push into an output with nothing ahead of it, or with only a message whose last
      // beat leaves now, is presented in the cycle after next
      for (int unsigned lane = 0; lane < L; lane++) begin
        for (int unsigned stream = 0; stream < Streams; stream++) begin
          leaving = out_valid[lane][stream] && out_ready[lane][stream] &&
              beat[lane][stream] == LastBeat;
          ahead = sent[lane][stream].size() - 32'(pushed_q[lane][stream]);
          out_due[lane][stream] = pushed_q[lane][stream] && (ahead == 0 || (ahead == 1 && leaving));
          pushed_q[lane][stream] = push_valid_q[lane] && (push_accept_q[lane] == (stream == 0));
        end
      end

      // Record the commit outcome on every message of the unit
      at = stage_ref[CommitOffset];
      if (stage_valid[CommitOffset] && units[at.lane].exists(at.seq)) begin
        final_reason = commit_reason_of(exp_commit_base, oid_reason_i, thr_reason_i,
                                        expo_reason_i, leg_reason_i, pos_reason_i, stp_reason_i);
        for (int unsigned m = 0; m < units[at.lane][at.seq].k; m++) begin
          if (records[at.lane].exists(units[at.lane][at.seq].first + m)) begin
            records[at.lane][units[at.lane][at.seq].first + m].final_reason = final_reason;
          end
        end
        units[at.lane].delete(at.seq);
      end

      for (int unsigned lane = 0; lane < L; lane++) begin
        // Take lane results in unit order
        if (lane_res_valid_i[lane] && units[lane].exists(resulted[lane])) begin
          units[lane][resulted[lane]].lane_res = lane_res_i[lane];
          units[lane][resulted[lane]].has_lane_res = 1'b1;
          resulted[lane]++;
        end

        // Take share terms in unit order
        if (pos_valid_i[lane] && units[lane].exists(posed[lane])) begin
          units[lane][posed[lane]].pos = pos_i[lane];
          units[lane][posed[lane]].has_pos = 1'b1;
          posed[lane]++;
        end

        // Retire beats as they are taken
        for (int unsigned stream = 0; stream < Streams; stream++) begin
          if (out_valid[lane][stream] && out_ready[lane][stream]) begin
            if (beat[lane][stream] == LastBeat) begin
              if (sent[lane][stream].size() != 0) void'(sent[lane][stream].pop_front());
              beat[lane][stream] = 0;
            end else begin
              beat[lane][stream]++;
            end
          end
        end

        // Queue each push on its output and retire the message
        if (push_due[lane].size() != 0 && push_due[lane][0] == now) void'(push_due[lane].pop_front());
        if (push_valid_q[lane]) begin
          sent[lane][push_accept_q[lane]?0 : 1].push_back(push_data[lane]);
          records[lane].delete(pushed[lane]);
          pushed[lane]++;
          checked++;
        end
      end

      // Serial order: waiting units first, then this cycle's units by lane index. Outcome i
      // of a unit is pushed 17 + 4i cycles after its strobe.
      for (int unsigned lane = 0; lane < L; lane++) begin
        if (msg_valid_i[lane]) begin
          records[lane][arrived[lane]] = '{msg: msg_i[lane], final_reason: '0};
          arrived[lane]++;
        end
        if (unit_valid_i[lane]) begin
          units[lane][unit_count[lane]] = '{
              msg: msg_i[lane],
              timeout: unit_i[lane].timeout,
              forced: unit_i[lane].broken,
              first: arrived[lane] - 32'(unit_i[lane].outcomes),
              k: 32'(unit_i[lane].outcomes),
              lane_res: '0,
              has_lane_res: 1'b0,
              pos: '0,
              has_pos: 1'b0
          };
          for (int unsigned i = 0; i < 32'(unit_i[lane].outcomes); i++) begin
            push_due[lane].push_back(now + PushDelay + LegSpacing * i);
          end
          waiting.push_back('{lane: lane, seq: unit_count[lane]});
          unit_count[lane]++;
        end
      end
      for (int stage = Stages - 1; stage > 0; stage--) begin
        stage_ref[stage] = stage_ref[stage-1];
      end
      stage_valid = {stage_valid[Stages-2:0], waiting.size() != 0};
      if (waiting.size() != 0) stage_ref[0] = waiting.pop_front();
    end
    expect_next();
  end

  // Commit reason: the lowest failing reason, with the exposure, share and self-trade reasons
  // dropped for a replace of a group. The unit reasons are arguments, so an assertion passes sampled values.
  function automatic logic [ReasonWidth-1:0] commit_reason_of(
      input logic [ReasonWidth-1:0] base, input logic [ReasonWidth-1:0] oid,
      input logic [ReasonWidth-1:0] thr, input logic [ReasonWidth-1:0] expo,
      input logic [ReasonWidth-1:0] leg, input logic [ReasonWidth-1:0] pos,
      input logic [ReasonWidth-1:0] stp);
    logic [ReasonWidth-1:0] expo_kept;
    logic [ReasonWidth-1:0] pos_kept;
    logic [ReasonWidth-1:0] stp_kept;
    expo_kept = (oid == RSN_GROUP_REPLACE) ? RSN_NONE : expo;
    pos_kept = (oid == RSN_GROUP_REPLACE) ? RSN_NONE : pos;
    stp_kept = (oid == RSN_GROUP_REPLACE) ? RSN_NONE : stp;
    return lowest(lowest(lowest(base, oid), lowest(thr, lowest(expo_kept, lowest(leg, pos_kept)))),
                  stp_kept);
  endfunction

  // Report how much was checked
  final $display("mrg_sva_dec: %0d outcomes followed from arrival to output", checked);

  // Serial order and commit
  a_issue_valid :
  assert property (@(posedge clk) disable iff (!rst_n) iss_valid_o == exp_issue_valid)
  else $error("mrg_sva_dec: issue out of serial order");

  a_issue_message :
  assert property (@(posedge clk) disable iff (!rst_n) iss_valid_o |-> exp_issue_timeout ?
      iss_o.kind == KIND_NONE && iss_o.lane == exp_issue.lane : iss_o == exp_issue)
  else $error("mrg_sva_dec: issued record is not the next message in serial order");

  a_lane_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      iss_valid_o |-> ##(LaneResultOffset) iss_lane_valid_o && exp_look_valid &&
      iss_lane_o == (exp_look_stored ? exp_look : lane_res_i[exp_look_lane]))
  else $error("mrg_sva_dec: lane result not presented at issue + %0d", LaneResultOffset);

  a_lane_result_cause :
  assert property (@(posedge clk) disable iff (!rst_n) iss_lane_valid_o |-> $past(
      iss_valid_o, LaneResultOffset
  ))
  else $error("mrg_sva_dec: lane result without an issue");

  a_share_terms :
  assert property (@(posedge clk) disable iff (!rst_n)
      iss_valid_o |-> ##(PosIssueOffset) iss_pos_valid_o && exp_pos_valid &&
      iss_pos_o == (!exp_pos_shares ? '0 : exp_pos_stored ? exp_pos : pos_i[exp_pos_lane]))
  else $error("mrg_sva_dec: share terms not presented at issue + %0d", PosIssueOffset);

  a_share_terms_cause :
  assert property (@(posedge clk) disable iff (!rst_n) iss_pos_valid_o |-> $past(
      iss_valid_o, PosIssueOffset
  ))
  else $error("mrg_sva_dec: share terms without an issue");

  a_commit_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      iss_valid_o |-> ##(CommitOffset) commit_valid_o)
  else $error("mrg_sva_dec: no commit at issue + %0d", CommitOffset);

  a_commit_cause :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid_o |-> $past(
      iss_valid_o, CommitOffset
  ) && exp_commit_valid)
  else $error("mrg_sva_dec: commit without an issue");

  a_commit_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid_o |-> cnt_reason_o == commit_reason_of(
      exp_commit_base, oid_reason_i, thr_reason_i, expo_reason_i, leg_reason_i, pos_reason_i, stp_reason_i) &&
      commit_accept_o == (cnt_reason_o == '0))
  else $error("mrg_sva_dec: commit outcome is not the lowest failing reason");

  for (genvar lane = 0; lane < L; lane++) begin : g_lane
    // Exactly one push per message, outcome i of a unit at its strobe + 17 + 4i, in arrival
    // order. A single message's push is at msg_valid + 17.
    a_push_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        msg_valid_i[lane] && unit_valid_i[lane] && unit_i[lane].outcomes == 1 |->
        ##(PushDelay) push_valid_q[lane])
    else $error("mrg_sva_dec: lane %0d message without its push", lane);

    a_push_cause :
    assert property (@(posedge clk) disable iff (!rst_n) push_valid_q[lane] == exp_push_valid[lane])
    else $error("mrg_sva_dec: lane %0d push not in A + 18 + 4i of its unit", lane);

    a_push_outcome :
    assert property (@(posedge clk) disable iff (!rst_n)
        push_valid_q[lane] |-> push_accept_q[lane] == exp_push_accept[lane] &&
        push_data[lane] == exp_push_data[lane])
    else $error("mrg_sva_dec: lane %0d push is not the outcome of its message", lane);

    // Nothing is lost at the egress buffers
    a_ord_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        push_valid_q[lane] && push_accept_q[lane] |-> ord_free[lane] != '0)
    else $error("mrg_sva_dec: lane %0d accept pushed into a full buffer", lane);

    a_rej_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        push_valid_q[lane] && !push_accept_q[lane] |-> rej_free[lane] != '0)
    else $error("mrg_sva_dec: lane %0d reject pushed into a full buffer", lane);

    a_flight_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(flight_q[lane]) == arrived[lane] - pushed[lane])
    else $error("mrg_sva_dec: lane %0d in-flight count wrong", lane);

    for (genvar stream = 0; stream < Streams; stream++) begin : g_stream
      // Each outcome leaves on its own output, whole and in push order
      a_out_data :
      assert property (@(posedge clk) disable iff (!rst_n)
          out_valid[lane][stream] |-> out_pending[lane][stream] &&
          out_data[lane][stream] == out_beat[lane][stream] &&
          out_last[lane][stream] == out_final[lane][stream] && out_keep[lane][stream] == '1)
      else $error("mrg_sva_dec: lane %0d output %0d beat wrong or out of order", lane, stream);

      // A beat is held until taken, and beats of one message follow back to back
      a_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          out_valid[lane][stream] && !out_ready[lane][stream] |=> out_valid[lane][stream] &&
          $stable(
          out_data[lane][stream]
      ) && $stable(
          out_last[lane][stream]
      ))
      else $error("mrg_sva_dec: lane %0d output %0d beat changed while held", lane, stream);

      a_back_to_back :
      assert property (@(posedge clk) disable iff (!rst_n)
          out_valid[lane][stream] && out_ready[lane][stream] && !out_last[lane][stream] |=>
          out_valid[lane][stream])
      else $error("mrg_sva_dec: lane %0d output %0d gap inside a message", lane, stream);

      // First beat in A + 20 when no earlier message of the output is held back
      a_latency :
      assert property (@(posedge clk) disable iff (!rst_n)
          out_due[lane][stream] |-> out_valid[lane][stream] && out_first[lane][stream])
      else $error("mrg_sva_dec: lane %0d output %0d first beat late", lane, stream);
    end
  end

endmodule
