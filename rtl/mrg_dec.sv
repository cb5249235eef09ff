// Order decision and release

module mrg_dec
  import mrg_pkg::*;
#(
    parameter mrg_cfg_t CFG = CFG_SMALL,
    parameter type msg_t = ord_msg_t,
    parameter type res_t = lane_res_t,
    parameter type iss_t = ord_iss_t,
    parameter type unit_t = leg_unit_t,
    parameter type grp_t = grp_lane_t,
    parameter type giss_t = grp_iss_t,
    parameter type cnt_grp_t = cnt_grp_ev_t,
    parameter type pos_t = pos_lane_t,
    parameter type stp_t = stp_lane_t,
    localparam int unsigned L = CFG.ord_lanes
) (
    input logic clk,
    input logic rst_n,

    input logic [L-1:0] msg_valid_i,
    input msg_t [L-1:0] msg_i,
    input logic [L-1:0] lane_res_valid_i,
    input res_t [L-1:0] lane_res_i,

    // Units from the lane parts of mrg_leg in A + 1, with the bank of a group, and the
    // group part of the lane result beside lane_res in A + 6
    input logic  [L-1:0] unit_valid_i,
    input unit_t [L-1:0] unit_i,
    input logic  [L-1:0] unit_bank_i,
    input grp_t  [L-1:0] grp_lane_i,

    // Share and self-trade terms of each unit from the lane parts in A + 4
    input logic [L-1:0] pos_valid_i,
    input pos_t [L-1:0] pos_i,
    input stp_t [L-1:0] stp_i,

    output logic  iss_valid_o,
    output iss_t  iss_o,
    output giss_t grp_iss_o,
    output logic  iss_lane_valid_o,
    output res_t  iss_lane_o,
    output grp_t  iss_grp_lane_o,
    output logic  iss_pos_valid_o,
    output pos_t  iss_pos_o,
    output stp_t  iss_stp_o,

    input  logic [ReasonWidth-1:0] oid_reason_i,
    input  logic [ReasonWidth-1:0] thr_reason_i,
    input  logic [ReasonWidth-1:0] expo_reason_i,
    input  logic [ReasonWidth-1:0] leg_reason_i,
    input  logic [ReasonWidth-1:0] pos_reason_i,
    input  logic [ReasonWidth-1:0] stp_reason_i,
    output logic                   commit_valid_o,
    output logic                   commit_accept_o,

    output logic [L-1:0] credit_ok_o,

    output logic [L-1:0]                ord_out_tvalid,
    input  logic [L-1:0]                ord_out_tready,
    output logic [L-1:0][BeatWidth-1:0] ord_out_tdata,
    output logic [L-1:0][          7:0] ord_out_tkeep,
    output logic [L-1:0]                ord_out_tlast,

    output logic [L-1:0]                rej_out_tvalid,
    input  logic [L-1:0]                rej_out_tready,
    output logic [L-1:0][BeatWidth-1:0] rej_out_tdata,
    output logic [L-1:0][          7:0] rej_out_tkeep,
    output logic [L-1:0]                rej_out_tlast,

    output logic                       cnt_valid_o,
    output logic     [ReasonWidth-1:0] cnt_reason_o,
    output cnt_grp_t                   cnt_grp_o
);

  // Lane and queue sizes
  localparam int unsigned LaneSelWidth = (L > 1) ? $clog2(L) : 1;
  localparam int unsigned QueueDepth = L;
  localparam int unsigned CandDepth = QueueDepth + L;
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned CandCountWidth = $clog2(CandDepth + 1);

  // Serializer wait, with headroom in the age so an overrun is visible
  localparam int unsigned WaitMax = 3;
  localparam int unsigned WaitWidth = 2;
  localparam int unsigned AgeWidth = 3;

  // Raw message buffer per lane
  localparam int unsigned SlotCount = 8;
  localparam int unsigned SlotWidth = $clog2(SlotCount);

  // Release timing. Stage p of the pad line holds the outcome of arrival A in cycle
  // A + PadBase + p. The last stage reads the raw buffer, and the egress path adds the
  // read, its FIFO and its output register before the first beat.
  localparam int unsigned PadBase = SerialEntry + CommitOffset + 1;
  localparam int unsigned EgressDelay = 3;
  localparam int unsigned PadLast = PassLatency - PadBase - EgressDelay;
  localparam int unsigned PadStages = PadLast + 1;
  localparam int unsigned PadIndexWidth = $clog2(PadStages);
  localparam int unsigned PushOffset = PadBase + PadLast;

  // Egress buffers and credit
  localparam int unsigned EgressDepth = 8;
  localparam int unsigned FreeWidth = $clog2(EgressDepth + 1);
  localparam int unsigned FlightWidth = $clog2(EgressDepth + 1);
  localparam int unsigned CreditWidth = FlightWidth + 1;

  // When credit drops, a lane can still deliver one message whose tlast has passed but
  // is not yet counted, and one whose first beat was taken. One more is kept in hand so
  // that the receiver may register credit_ok. Eight entries then never run short with
  // both outputs ready, because at most five messages per lane are counted at once.
  localparam int unsigned CreditSlack = 3;

  // Reject message fields in beat 0
  localparam int unsigned TypeLsb = 0;
  localparam int unsigned ReasonLsb = 24;
  localparam int unsigned ByteWidth = 8;

  if (PadLast < WaitMax) begin : g_latency_check
    $error("mrg_dec: pass latency too short for the release pipeline");
  end

  // Issue-stage tracking record. A unit's messages sit in consecutive raw slots from slot.
  typedef struct packed {
    logic [LaneSelWidth-1:0]  lane;
    logic [SlotWidth-1:0]     slot;
    logic [WaitWidth-1:0]     wait_cycles;
    logic [ReasonWidth-1:0]   reason;
    logic [LegCountWidth-1:0] outcomes;
    logic                     group;
    logic                     broken;
    logic                     timeout;
    logic                     shares;       // a new order, replace or group: share terms go on
  } track_t;

  // Commit outcome of a unit waiting for release
  typedef struct packed {
    logic                     accept;
    logic [ReasonWidth-1:0]   reason;
    logic [SlotWidth-1:0]     slot;
    logic [LegCountWidth-1:0] outcomes;
  } outcome_t;

  // Issue record of a unit before the serializer, beside its ord_iss_t
  typedef struct packed {
    logic [SlotWidth-1:0] slot;
    logic [ReasonWidth-1:0] reason;
    logic [LegCountWidth-1:0] outcomes;
    logic group;
    logic broken;
    logic timeout;
    logic bank;
  } unit_rec_t;

  // Lowest nonzero reason
  function automatic logic [ReasonWidth-1:0] lowest_reason(input logic [ReasonWidth-1:0] a,
                                                           input logic [ReasonWidth-1:0] b);
    if (a == '0) lowest_reason = b;
    else if (b == '0) lowest_reason = a;
    else lowest_reason = (a < b) ? a : b;
  endfunction

  // Reject message from the received beats
  function automatic logic [MsgWidth-1:0] reject_of(input logic [MsgWidth-1:0] raw,
                                                    input logic [ReasonWidth-1:0] reason);
    logic [ MsgWidth-1:0] beats;
    logic [ByteWidth-1:0] msg_type;
    beats = raw;
    msg_type = raw[TypeLsb+:ByteWidth];
    if (msg_type == ORD_NEW || msg_type == ORD_CANCEL || msg_type == ORD_REPLACE ||
        msg_type == ORD_LEG) begin
      beats[TypeLsb+:ByteWidth] = ByteWidth'(ORD_REJECT) | msg_type;
    end else begin
      beats[TypeLsb+:ByteWidth] = ByteWidth'(ORD_REJECT);
    end
    beats[ReasonLsb+:ByteWidth] = reason;
    return beats;
  endfunction

  // Lane capture

  logic      [SlotWidth-1:0] write_slot_q[L];
  iss_t                      arrival_iss [L];
  unit_rec_t                 arrival_unit[L];
  iss_t                      lane_iss_q  [L];
  unit_rec_t                 lane_unit_q [L];

  // Build the issue record of each unit. A group issues from its last leg, and a broken or
  // timeout unit issues with kind none and LEG_SEQUENCE.
  always_comb begin
    for (int lane = 0; lane < L; lane++) begin
      arrival_unit[lane] = '0;
      arrival_unit[lane].outcomes = unit_i[lane].outcomes;
      arrival_unit[lane].group = unit_i[lane].group;
      arrival_unit[lane].broken = unit_i[lane].broken;
      arrival_unit[lane].timeout = unit_i[lane].timeout;
      arrival_unit[lane].bank = unit_bank_i[lane];
      // The unit's last message is in the slot written now, a timeout has none
      arrival_unit[lane].slot = write_slot_q[lane] - SlotWidth'(unit_i[lane].outcomes) +
          SlotWidth'(!unit_i[lane].timeout);
      if (unit_i[lane].broken || unit_i[lane].timeout) begin
        arrival_unit[lane].reason = RSN_LEG_SEQUENCE;
      end else begin
        arrival_unit[lane].reason = msg_i[lane].reason;
      end

      arrival_iss[lane] = '0;
      arrival_iss[lane].kind = (arrival_unit[lane].reason != '0) ? KIND_NONE : msg_i[lane].kind;
      arrival_iss[lane].lane = LaneWidth'(lane);
      arrival_iss[lane].sell = msg_i[lane].sell;
      arrival_iss[lane].session = msg_i[lane].session;
      arrival_iss[lane].account = msg_i[lane].account;
      arrival_iss[lane].instrument = msg_i[lane].instrument;
      arrival_iss[lane].price = msg_i[lane].price;
      arrival_iss[lane].qty = msg_i[lane].qty;
      arrival_iss[lane].id = msg_i[lane].id;
      arrival_iss[lane].time_ns = msg_i[lane].time_ns;
    end
  end

  // Advance the raw buffer slot per message
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int lane = 0; lane < L; lane++) begin
        write_slot_q[lane] <= '0;
      end
    end else begin
      for (int lane = 0; lane < L; lane++) begin
        if (msg_valid_i[lane]) begin
          write_slot_q[lane] <= write_slot_q[lane] + 1'b1;
        end
      end
    end
  end

  // Hold each lane's last unit until it issues
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < L; lane++) begin
      if (unit_valid_i[lane]) begin
        lane_iss_q[lane]  <= arrival_iss[lane];
        lane_unit_q[lane] <= arrival_unit[lane];
      end
    end
  end

  // Serializer

  logic      [   LaneSelWidth-1:0] queue_lane_q  [QueueDepth];
  logic      [       AgeWidth-1:0] queue_age_q   [QueueDepth];
  logic      [QueueCountWidth-1:0] queue_count_q;

  logic      [   LaneSelWidth-1:0] cand_lane     [ CandDepth];
  logic      [       AgeWidth-1:0] cand_age      [ CandDepth];
  logic      [ CandCountWidth-1:0] cand_count;

  logic                            next_valid;
  logic                            next_queued;
  logic      [   LaneSelWidth-1:0] next_lane;
  logic      [       AgeWidth-1:0] next_age;
  iss_t                            next_iss;
  unit_rec_t                       next_unit;
  giss_t                           next_grp;
  track_t                          next_track;

  logic      [   LaneSelWidth-1:0] queue_lane_d  [QueueDepth];
  logic      [       AgeWidth-1:0] queue_age_d   [QueueDepth];
  logic      [QueueCountWidth-1:0] queue_count_d;

  // List waiting messages ahead of this cycle's arrivals in lane order
  always_comb begin
    int unsigned position;
    for (int k = 0; k < CandDepth; k++) begin
      cand_lane[k] = '0;
      cand_age[k]  = '0;
    end
    for (int k = 0; k < QueueDepth; k++) begin
      cand_lane[k] = queue_lane_q[k];
      cand_age[k]  = queue_age_q[k];
    end
    position = 32'(queue_count_q);
    for (int lane = 0; lane < L; lane++) begin
      if (unit_valid_i[lane]) begin
        cand_lane[position] = LaneSelWidth'(lane);
        cand_age[position] = '0;
        position = position + 1;
      end
    end
    cand_count = CandCountWidth'(position);
  end

  // Issue the head next cycle
  assign next_valid = (cand_count != '0);
  assign next_queued = (queue_count_q != '0);
  assign next_lane = cand_lane[0];
  assign next_age = cand_age[0];

  always_comb begin
    if (next_queued) begin
      next_iss  = lane_iss_q[next_lane];
      next_unit = lane_unit_q[next_lane];
    end else begin
      next_iss  = arrival_iss[next_lane];
      next_unit = arrival_unit[next_lane];
    end
    next_track = '0;
    next_track.slot = next_unit.slot;
    next_track.reason = next_unit.reason;
    next_track.outcomes = next_unit.outcomes;
    next_track.group = next_unit.group;
    next_track.broken = next_unit.broken;
    next_track.timeout = next_unit.timeout;
    next_track.shares = next_iss.kind == KIND_NEW || next_iss.kind == KIND_REPLACE;
    next_track.lane = next_lane;
    next_track.wait_cycles = WaitWidth'(next_age);

    // A group takes one token per leg. A group whose last leg already failed in the lane
    // issues with kind none and no group fields, because its session and account may be
    // out of range, and that reason is below every commit check.
    next_grp = '0;
    next_grp.group = next_unit.group && next_iss.kind != KIND_NONE;
    next_grp.tokens = next_grp.group ? next_unit.outcomes : LegCountWidth'(1);
    next_grp.bank = next_unit.bank;
  end

  // Keep the rest, one cycle older
  always_comb begin
    for (int k = 0; k < QueueDepth; k++) begin
      queue_lane_d[k] = cand_lane[k+1];
      if (cand_age[k+1] == '1) begin
        queue_age_d[k] = cand_age[k+1];
      end else begin
        queue_age_d[k] = cand_age[k+1] + 1'b1;
      end
    end
    queue_count_d = next_valid ? QueueCountWidth'(cand_count - 1'b1) : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= '0;
    end else begin
      queue_count_q <= queue_count_d;
    end
  end

  always_ff @(posedge clk) begin
    queue_lane_q <= queue_lane_d;
    queue_age_q  <= queue_age_d;
  end

  // Issue to commit

  logic   [CommitOffset:0] track_valid_q;
  track_t                  track_q       [CommitOffset+1];
  iss_t                    iss_q;
  giss_t                   grp_iss_q;
  logic                    commit_pass_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_valid_q <= '0;
      commit_pass_q <= 1'b0;
    end else begin
      track_valid_q <= {track_valid_q[CommitOffset-1:0], next_valid};
      commit_pass_q <= track_valid_q[CommitOffset-1] && (track_q[CommitOffset-1].reason == '0);
    end
  end

  // Fold the lane result into the reason when it is presented
  always_ff @(posedge clk) begin
    iss_q <= next_iss;
    grp_iss_q <= next_grp;
    track_q[0] <= next_track;
    for (int stage = 1; stage <= CommitOffset; stage++) begin
      track_q[stage] <= track_q[stage-1];
    end
    track_q[LaneResultOffset+1].reason <= lowest_reason(
        track_q[LaneResultOffset].reason, iss_lane_o.reason
    );
  end

  assign iss_valid_o = track_valid_q[0];
  assign iss_o = iss_q;
  assign grp_iss_o = grp_iss_q;

  // Lane results

  res_t [L-1:0] lane_res_q;
  res_t [L-1:0] lane_res_now;
  grp_t [L-1:0] grp_lane_q;
  grp_t [L-1:0] grp_lane_now;
  logic [L-1:0] lane_res_held_q;
  logic [L-1:0] lane_res_take;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < L; lane++) begin
      if (lane_res_valid_i[lane]) begin
        lane_res_q[lane] <= lane_res_i[lane];
        grp_lane_q[lane] <= grp_lane_i[lane];
      end
    end
  end

  // A result arriving in the cycle it is needed goes straight through
  always_comb begin
    for (int lane = 0; lane < L; lane++) begin
      lane_res_now[lane] = lane_res_valid_i[lane] ? lane_res_i[lane] : lane_res_q[lane];
      grp_lane_now[lane] = lane_res_valid_i[lane] ? grp_lane_i[lane] : grp_lane_q[lane];
      lane_res_take[lane] = track_valid_q[LaneResultOffset] &&
          (track_q[LaneResultOffset].lane == LaneSelWidth'(lane));
    end
  end

  // Track which lanes hold a result not yet presented
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_res_held_q <= '0;
    end else begin
      lane_res_held_q <= (lane_res_held_q | lane_res_valid_i) & ~lane_res_take;
    end
  end

  assign iss_lane_valid_o = track_valid_q[LaneResultOffset];
  assign iss_lane_o = lane_res_now[track_q[LaneResultOffset].lane];
  assign iss_grp_lane_o = grp_lane_now[track_q[LaneResultOffset].lane];

  // Share and self-trade terms, held per lane from A + 4 until I + 2. The lane's next unit
  // brings its own no earlier than A + 8, and I + 2 is at most A + 7.
  pos_t [           L-1:0] pos_q;
  pos_t                    pos_now;
  stp_t [           L-1:0] stp_q;
  stp_t                    stp_now;
  logic [           L-1:0] pos_held_q;
  logic [           L-1:0] pos_take;
  logic [LaneSelWidth-1:0] pos_lane;
  logic                    pos_shares;

  assign pos_lane   = track_q[PosIssueOffset].lane;
  assign pos_shares = track_q[PosIssueOffset].shares;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < L; lane++) begin
      if (pos_valid_i[lane]) begin
        pos_q[lane] <= pos_i[lane];
        stp_q[lane] <= stp_i[lane];
      end
    end
  end

  // Terms arriving in the cycle they are needed go straight through
  always_comb begin
    pos_now = pos_valid_i[pos_lane] ? pos_i[pos_lane] : pos_q[pos_lane];
    stp_now = pos_valid_i[pos_lane] ? stp_i[pos_lane] : stp_q[pos_lane];
    for (int lane = 0; lane < L; lane++) begin
      pos_take[lane] = track_valid_q[PosIssueOffset] && (pos_lane == LaneSelWidth'(lane));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_held_q <= '0;
    end else begin
      pos_held_q <= (pos_held_q | pos_valid_i) & ~pos_take;
    end
  end

  // No leg goes on for a cancel or a unit issued with kind none
  assign iss_pos_valid_o = track_valid_q[PosIssueOffset];
  assign iss_pos_o = pos_shares ? pos_now : '0;
  assign iss_stp_o = pos_shares ? stp_now : '0;

  // Commit

  track_t                   commit_track;
  logic   [ReasonWidth-1:0] commit_reason;
  logic   [ReasonWidth-1:0] commit_expo_reason;
  logic   [ReasonWidth-1:0] commit_pos_reason;
  logic   [ReasonWidth-1:0] commit_stp_reason;

  assign commit_track = track_q[CommitOffset];
  assign commit_valid_o = track_valid_q[CommitOffset];

  // Accept is the block's critical loop, so it takes the registered lane pass and the
  // unit reasons only
  assign commit_accept_o = commit_pass_q && (oid_reason_i == '0) && (thr_reason_i == '0) &&
      (expo_reason_i == '0) && (leg_reason_i == '0) && (pos_reason_i == '0) &&
      (stp_reason_i == '0);

  // A replace of a group is not checked for exposure, shares or self-trade
  assign commit_expo_reason = (oid_reason_i == RSN_GROUP_REPLACE) ? RSN_NONE : expo_reason_i;
  assign commit_pos_reason = (oid_reason_i == RSN_GROUP_REPLACE) ? RSN_NONE : pos_reason_i;
  assign commit_stp_reason = (oid_reason_i == RSN_GROUP_REPLACE) ? RSN_NONE : stp_reason_i;

  assign commit_reason = lowest_reason(
      lowest_reason(
          lowest_reason(
              commit_track.reason, oid_reason_i
          ),
          lowest_reason(
              thr_reason_i, commit_expo_reason)
      ),
      lowest_reason(
          lowest_reason(leg_reason_i, commit_pos_reason), commit_stp_reason)
  );

  assign cnt_valid_o = commit_valid_o;
  assign cnt_reason_o = commit_reason;

  always_comb begin
    cnt_grp_o = '0;
    cnt_grp_o.outcomes = commit_track.outcomes;
    cnt_grp_o.grp_accepted = commit_valid_o && commit_track.group && commit_accept_o;
    cnt_grp_o.grp_rejected = commit_valid_o && commit_track.group && !commit_accept_o;
    cnt_grp_o.grp_broken = commit_valid_o && (commit_track.broken || commit_track.timeout);
    cnt_grp_o.grp_timeout = commit_valid_o && commit_track.timeout;
  end

  // Pad to fixed latency

  logic     [    PadStages-1:0] pad_valid_q    [L];
  outcome_t                     pad_q          [L] [PadStages];
  outcome_t                     commit_outcome;
  logic     [            L-1:0] pad_insert;
  logic     [PadIndexWidth-1:0] pad_entry;

  assign commit_outcome.accept = commit_accept_o;
  assign commit_outcome.reason = commit_reason;
  assign commit_outcome.slot = commit_track.slot;
  assign commit_outcome.outcomes = commit_track.outcomes;
  assign pad_entry = PadIndexWidth'(commit_track.wait_cycles);

  always_comb begin
    for (int lane = 0; lane < L; lane++) begin
      pad_insert[lane] = commit_valid_o && (commit_track.lane == LaneSelWidth'(lane));
    end
  end

  // Enter the pad line w stages in, so every outcome of one arrival cycle lines up
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int lane = 0; lane < L; lane++) begin
        pad_valid_q[lane] <= '0;
      end
    end else begin
      for (int lane = 0; lane < L; lane++) begin
        pad_valid_q[lane] <= {pad_valid_q[lane][PadStages-2:0], 1'b0};
        if (pad_insert[lane]) begin
          pad_valid_q[lane][pad_entry] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < L; lane++) begin
      for (int stage = 1; stage < PadStages; stage++) begin
        pad_q[lane][stage] <= pad_q[lane][stage-1];
      end
      if (pad_insert[lane]) begin
        pad_q[lane][pad_entry] <= commit_outcome;
      end
    end
  end

  // Raw buffer and egress

  logic [L-1:0]                  push_valid_q;
  logic [L-1:0]                  push_accept_q;
  logic [L-1:0][ReasonWidth-1:0] push_reason_q;
  logic [L-1:0][   MsgWidth-1:0] raw_rd_data;
  logic [L-1:0][   MsgWidth-1:0] push_data;
  logic [L-1:0][  FreeWidth-1:0] ord_free;
  logic [L-1:0][  FreeWidth-1:0] rej_free;
  logic [L-1:0][FlightWidth-1:0] flight_q;

  for (genvar lane = 0; lane < L; lane++) begin : g_lane
    outcome_t release_outcome;
    logic     release_valid;

    assign release_valid   = pad_valid_q[lane][PadLast];
    assign release_outcome = pad_q[lane][PadLast];

    // Release counter: outcome i of a unit is read in A + 17 + 4i and pushed in A + 18 + 4i
    localparam int unsigned RelWaitWidth = $clog2(LegSpacing);

    logic [LegCountWidth-1:0] rel_left_q;
    logic [ RelWaitWidth-1:0] rel_wait_q;
    logic [    SlotWidth-1:0] rel_slot_q;
    logic                     rel_accept_q;
    logic [  ReasonWidth-1:0] rel_reason_q;
    logic                     read_valid;
    logic [    SlotWidth-1:0] read_slot;
    logic                     read_accept;
    logic [  ReasonWidth-1:0] read_reason;
    logic                     rel_next;

    assign rel_next = rel_left_q != '0 && rel_wait_q == '0;
    assign read_valid = release_valid || rel_next;
    assign read_slot = release_valid ? release_outcome.slot : rel_slot_q;
    assign read_accept = release_valid ? release_outcome.accept : rel_accept_q;
    assign read_reason = release_valid ? release_outcome.reason : rel_reason_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rel_left_q <= '0;
        rel_wait_q <= '0;
      end else if (release_valid) begin
        rel_left_q <= release_outcome.outcomes - 1'b1;
        rel_wait_q <= RelWaitWidth'(LegSpacing - 1);
      end else if (rel_next) begin
        rel_left_q <= rel_left_q - 1'b1;
        rel_wait_q <= RelWaitWidth'(LegSpacing - 1);
      end else if (rel_left_q != '0) begin
        rel_wait_q <= rel_wait_q - 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (release_valid) begin
        rel_slot_q   <= release_outcome.slot + 1'b1;
        rel_accept_q <= release_outcome.accept;
        rel_reason_q <= release_outcome.reason;
      end else if (rel_next) begin
        rel_slot_q <= rel_slot_q + 1'b1;
      end
    end

    mrg_ram_1r1w #(
        .DEPTH(SlotCount),
        .WIDTH(MsgWidth)
    ) u_raw (
        .clk    (clk),
        .rst_n  (rst_n),
        .rd_en  (read_valid),
        .rd_addr(read_slot),
        .rd_data(raw_rd_data[lane]),
        .wr_en  (msg_valid_i[lane]),
        .wr_addr(write_slot_q[lane]),
        .wr_data(msg_i[lane].raw)
    );

    // Register the outcome beside the raw read
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        push_valid_q[lane] <= 1'b0;
      end else begin
        push_valid_q[lane] <= read_valid;
      end
    end

    always_ff @(posedge clk) begin
      push_accept_q[lane] <= read_accept;
      push_reason_q[lane] <= read_reason;
    end

`ifndef SYNTHESIS
    // The counter is free before the next unit of the lane is released
    assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> rel_left_q == '0)
    else $error("mrg_dec: lane %0d release while a unit is still being released", lane);
`endif

    // Forward unchanged or rewrite as a reject
    assign push_data[lane] = push_accept_q[lane] ? raw_rd_data[lane] : reject_of(
        raw_rd_data[lane], push_reason_q[lane]
    );

    mrg_dec_egress #(
        .DEPTH(EgressDepth)
    ) u_ord_egress (
        .clk         (clk),
        .rst_n       (rst_n),
        .push_valid_i(push_valid_q[lane] && push_accept_q[lane]),
        .push_data_i (push_data[lane]),
        .free_o      (ord_free[lane]),
        .m_tvalid    (ord_out_tvalid[lane]),
        .m_tready    (ord_out_tready[lane]),
        .m_tdata     (ord_out_tdata[lane]),
        .m_tkeep     (ord_out_tkeep[lane]),
        .m_tlast     (ord_out_tlast[lane])
    );

    mrg_dec_egress #(
        .DEPTH(EgressDepth)
    ) u_rej_egress (
        .clk         (clk),
        .rst_n       (rst_n),
        .push_valid_i(push_valid_q[lane] && !push_accept_q[lane]),
        .push_data_i (push_data[lane]),
        .free_o      (rej_free[lane]),
        .m_tvalid    (rej_out_tvalid[lane]),
        .m_tready    (rej_out_tready[lane]),
        .m_tdata     (rej_out_tdata[lane]),
        .m_tkeep     (rej_out_tkeep[lane]),
        .m_tlast     (rej_out_tlast[lane])
    );

    // Count messages between msg and egress push
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        flight_q[lane] <= '0;
      end else if (msg_valid_i[lane] && !push_valid_q[lane]) begin
        flight_q[lane] <= flight_q[lane] + 1'b1;
      end else if (!msg_valid_i[lane] && push_valid_q[lane]) begin
        flight_q[lane] <= flight_q[lane] - 1'b1;
      end
    end

    // Offer credit while both buffers could take every message in flight
    assign credit_ok_o[lane] =
        (CreditWidth'(ord_free[lane]) >= CreditWidth'(flight_q[lane]) + CreditWidth'(CreditSlack)) &&
        (CreditWidth'(rej_free[lane]) >= CreditWidth'(flight_q[lane]) + CreditWidth'(CreditSlack));
  end

  // Fields of the lane result, message and track record that this unit does not use
  logic unused_fields;
  always_comb begin
    unused_fields = ^{iss_lane_o.notional, iss_lane_o.unit_notional, iss_lane_o.tick,
                      commit_track.shares};
    for (int lane = 0; lane < L; lane++) begin
      unused_fields = unused_fields ^ msg_i[lane].kill;
    end
  end

`ifndef SYNTHESIS
  // Serializer wait bound and queue size
  assert property (@(posedge clk) disable iff (!rst_n) next_valid |-> next_age <= AgeWidth'(WaitMax))
  else $error("mrg_dec: serializer wait above %0d", WaitMax);

  assert property (@(posedge clk) disable iff (!rst_n)
      next_valid |-> cand_count <= CandCountWidth'(QueueDepth + 1))
  else $error("mrg_dec: issue queue overflow");

  // Lane result ready when presented, and never overwritten before use
  for (genvar lane = 0; lane < L; lane++) begin : g_lane_check
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_res_take[lane] |-> lane_res_valid_i[lane] || lane_res_held_q[lane])
    else $error("mrg_dec: lane %0d result missing at issue + %0d", lane, LaneResultOffset);

    assert property (@(posedge clk) disable iff (!rst_n)
        lane_res_valid_i[lane] |-> !lane_res_held_q[lane] || lane_res_take[lane])
    else $error("mrg_dec: lane %0d result overwritten", lane);

    // Share terms likewise, at issue + 2
    assert property (@(posedge clk) disable iff (!rst_n)
        pos_take[lane] |-> pos_valid_i[lane] || pos_held_q[lane])
    else $error("mrg_dec: lane %0d share terms missing at issue + %0d", lane, PosIssueOffset);

    assert property (@(posedge clk) disable iff (!rst_n)
        pos_valid_i[lane] |-> !pos_held_q[lane] || pos_take[lane])
    else $error("mrg_dec: lane %0d share terms overwritten", lane);

    // Pad entry lands in a free stage
    assert property (@(posedge clk) disable iff (!rst_n)
        pad_insert[lane] && (pad_entry != '0) |-> !pad_valid_q[lane][pad_entry-1'b1])
    else $error("mrg_dec: lane %0d pad collision", lane);

    // Raw slot free when written
    assert property (@(posedge clk) disable iff (!rst_n)
        msg_valid_i[lane] |-> flight_q[lane] < FlightWidth'(SlotCount))
    else $error("mrg_dec: lane %0d raw buffer overrun", lane);

    // Outcome 0 of every unit at a fixed cycle after the unit, and a single message's
    // outcome at that cycle after the message
    assert property (@(posedge clk) disable iff (!rst_n)
        unit_valid_i[lane] |-> ##(PushOffset) push_valid_q[lane])
    else $error("mrg_dec: lane %0d unit without its outcome", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        unit_valid_i[lane] && unit_i[lane].outcomes == LegCountWidth'(1) && msg_valid_i[lane]
        |-> ##(PushOffset) push_valid_q[lane])
    else $error("mrg_dec: lane %0d message without its outcome", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        unit_valid_i[lane] |-> unit_i[lane].outcomes != '0 &&
        unit_i[lane].outcomes <= LegCountWidth'(LegMax))
    else $error("mrg_dec: lane %0d unit with no outcome", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        push_valid_q[lane] |-> flight_q[lane] != '0)
    else $error("mrg_dec: lane %0d in-flight count underflow", lane);
  end

  // Accept only with a commit
  assert property (@(posedge clk) disable iff (!rst_n) commit_accept_o |-> commit_valid_o)
  else $error("mrg_dec: accept without a commit");
`endif

endmodule
