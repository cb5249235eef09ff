// Testbench cover points

module mrg_tb_cover
  import mrg_tb_pkg::*;
#(
    parameter int Lanes = 1,
    parameter int ReportLanes = 1,
    parameter int MdLanes = 1,
    parameter int Instruments = 2048,
    parameter int Accounts = 64,
    parameter int Securities = 512
) (
    input logic clk,
    input logic rst_n,

    input logic [      Lanes-1:0]       ord_in_tvalid,
    input logic [      Lanes-1:0]       ord_in_tready,
    input logic [      Lanes-1:0][63:0] ord_in_tdata,
    input logic [      Lanes-1:0][ 7:0] ord_in_tkeep,
    input logic [      Lanes-1:0]       ord_in_tlast,
    input logic [      Lanes-1:0]       ord_out_tvalid,
    input logic [      Lanes-1:0]       ord_out_tready,
    input logic [      Lanes-1:0][63:0] ord_out_tdata,
    input logic [      Lanes-1:0]       rej_out_tvalid,
    input logic [      Lanes-1:0]       rej_out_tready,
    input logic [      Lanes-1:0][63:0] rej_out_tdata,
    input logic [ReportLanes-1:0]       rpt_in_tvalid,
    input logic [ReportLanes-1:0]       rpt_in_tready,
    input logic [ReportLanes-1:0][63:0] rpt_in_tdata,
    input logic [ReportLanes-1:0][ 7:0] rpt_in_tkeep,
    input logic [ReportLanes-1:0]       rpt_in_tlast,
    input logic [    MdLanes-1:0]       md_in_tvalid,
    input logic [    MdLanes-1:0]       md_in_tready,
    input logic [    MdLanes-1:0][63:0] md_in_tdata,
    input logic [    MdLanes-1:0][ 7:0] md_in_tkeep,
    input logic [    MdLanes-1:0]       md_in_tlast,

    input logic [15:0] s_axil_awaddr,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [31:0] s_axil_wdata,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [15:0] s_axil_araddr,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,

    input logic kill_i
);

  // Cover points, in report order
  typedef enum int {
    // Reject reasons on rej_out
    CpRejectMalformed,
    CpRejectField,
    CpRejectKill,
    CpRejectInstrument,
    CpRejectRestricted,
    CpRejectDuplicate,
    CpRejectUnknownOrder,
    CpRejectMismatch,
    CpRejectPending,
    CpRejectBusy,
    CpRejectPriceBand,
    CpRejectMaxQty,
    CpRejectMaxNotional,
    CpRejectThrSession,
    CpRejectThrAccount,
    CpRejectOpenBuy,
    CpRejectOpenSell,
    CpRejectLong,
    CpRejectShort,
    CpRejectTableFull,
    CpRejectLegSequence,
    CpRejectGroupFull,
    CpRejectGroupReplace,
    CpRejectPositionLong,
    CpRejectPositionShort,
    CpRejectHalted,
    CpRejectLimitUp,
    CpRejectLimitDown,
    // Accepted messages on ord_out
    CpAcceptNew,
    CpAcceptCancel,
    CpAcceptReplace,
    CpAcceptLeg,
    // Order inputs
    CpOrderNew,
    CpOrderCancel,
    CpOrderReplace,
    CpOrderLeg,
    CpOrderBadType,
    CpOrderRunt,
    CpOrderLong,
    CpOrderBadKeep,
    // Execution reports
    CpReportAck,
    CpReportPartial,
    CpReportFull,
    CpReportCancelled,
    CpReportReplaced,
    CpReportRejectedNew,
    CpReportRejectedCancel,
    CpReportRejectedReplace,
    CpReportMalformed,
    // Market data
    CpMdTrade,
    CpMdQuote,
    CpMdMalformed,
    CpMdFirstAfterReset,
    CpMdInstrumentFirstTrade,
    CpMdInstrumentFirstQuote,
    CpTradeGapUp,
    CpTradeGapDown,
    // Order and report timing
    CpOrderTradeSameCycle,
    CpFillInPipeline,
    CpReportInPipeline,
    CpLanesExhaustAccount,
    CpLimitLoweredReject,
    // Kill state changes by beat position
    CpKillRiseBeat0,
    CpKillRiseBeat1,
    CpKillRiseBeat2,
    CpKillRiseBeat3,
    CpKillFallBeat0,
    CpKillFallBeat1,
    CpKillFallBeat2,
    CpKillFallBeat3,
    CpCancelUnderKill,
    // Configuration commits
    CpCommitInstrumentTraffic,
    CpCommitAccountTraffic,
    CpCommitClassTraffic,
    CpCommitSessionTraffic,
    CpCommitDuringInit,
    CpCommitsBackToBack,
    // Warm-up conversion
    CpWarmupEndK4,
    CpWarmupEndK5,
    CpWarmupEndK6,
    CpWarmupEndK7,
    CpWarmupEndK8,
    CpWarmupEndK9,
    CpWarmupEndK10,
    // Reset and initialization
    CpResetMidTraffic,
    CpResetMidMessage,
    CpResetOutputsPending,
    CpFirstCycleOrdIn,
    CpFirstCycleRptIn,
    CpFirstCycleMdIn,
    CpFirstCycleAxil,
    // Several lanes in one cycle
    CpSameIdTwoLanes,
    CpTargetRace,
    CpThrottleLanes,
    CpMdLanesOneInstrument,
    CpReportLanesOneOrder,
    // Flow control and registers
    CpIngressBackpressure,
    CpTlastPaced,
    CpOrdOutHeld,
    CpRejOutHeld,
    CpAxilWriteApart,
    CpAxilWriteSlverr,
    CpAxilReadSlverr,
    CpStatusSweepBusy,
    CpCounterHighNonzero,
    // Multi-leg findings of the design review
    CpLegsPacing,
    CpLegsRelease,
    CpLegsTimeoutBackpressure,
    CpLegsThrottle,
    CpLegsFreeList,
    // Multi-leg cases across lanes
    CpLegsLanesAccount,
    // Positions across venues
    CpOutsideApplied,
    CpOutsideDropped,
    CpOutsideOrderSameCycle,
    CpPosGroupOneSecurity,
    CpPosGroupBothSides,
    CpPosLanesSecurity,
    CpPosLimitLowered,
    CpSecReadGroups,
    CpSecReadAfterResponse,
    CpReplaceSecurityMismatch,
    CpOutsideMalformed,
    CpPosFillRacesReplaced,
    // Limit-up and limit-down plan
    CpMdStatus,
    CpStatusMalformed,
    CpPlanUnknownCheck,
    CpPlanNoneCheck,
    CpPlanContinuousCheck,
    CpPlanAuctionCheck,
    CpPlanHaltedCheck,
    CpPlanUnknownRequired,
    CpGapTrade,
    CpGapClear,
    CpStatusTradeSameCycle,
    CpRebandAuction,
    PointCount
  } point_e;

  string point_name[PointCount] = '{
      "cp_reject_malformed",
      "cp_reject_field",
      "cp_reject_kill",
      "cp_reject_instrument",
      "cp_reject_restricted",
      "cp_reject_duplicate",
      "cp_reject_unknown_order",
      "cp_reject_mismatch",
      "cp_reject_pending",
      "cp_reject_busy",
      "cp_reject_price_band",
      "cp_reject_max_qty",
      "cp_reject_max_notional",
      "cp_reject_thr_session",
      "cp_reject_thr_account",
      "cp_reject_open_buy",
      "cp_reject_open_sell",
      "cp_reject_long",
      "cp_reject_short",
      "cp_reject_table_full",
      "cp_reject_leg_sequence",
      "cp_reject_group_full",
      "cp_reject_group_replace",
      "cp_reject_position_long",
      "cp_reject_position_short",
      "cp_reject_halted",
      "cp_reject_limit_up",
      "cp_reject_limit_down",
      "cp_accept_new",
      "cp_accept_cancel",
      "cp_accept_replace",
      "cp_accept_leg",
      "cp_order_new",
      "cp_order_cancel",
      "cp_order_replace",
      "cp_order_leg",
      "cp_order_bad_type",
      "cp_order_runt",
      "cp_order_long",
      "cp_order_bad_keep",
      "cp_report_ack",
      "cp_report_partial",
      "cp_report_full",
      "cp_report_cancelled",
      "cp_report_replaced",
      "cp_report_rejected_new",
      "cp_report_rejected_cancel",
      "cp_report_rejected_replace",
      "cp_report_malformed",
      "cp_md_trade",
      "cp_md_quote",
      "cp_md_malformed",
      "cp_md_first_after_reset",
      "cp_md_instrument_first_trade",
      "cp_md_instrument_first_quote",
      "cp_trade_gap_up",
      "cp_trade_gap_down",
      "cp_order_trade_same_cycle",
      "cp_fill_in_pipeline",
      "cp_report_in_pipeline",
      "cp_lanes_exhaust_account",
      "cp_limit_lowered_reject",
      "cp_kill_rise_beat0",
      "cp_kill_rise_beat1",
      "cp_kill_rise_beat2",
      "cp_kill_rise_beat3",
      "cp_kill_fall_beat0",
      "cp_kill_fall_beat1",
      "cp_kill_fall_beat2",
      "cp_kill_fall_beat3",
      "cp_cancel_under_kill",
      "cp_commit_instrument_traffic",
      "cp_commit_account_traffic",
      "cp_commit_class_traffic",
      "cp_commit_session_traffic",
      "cp_commit_during_init",
      "cp_commits_back_to_back",
      "cp_warmup_end_k4",
      "cp_warmup_end_k5",
      "cp_warmup_end_k6",
      "cp_warmup_end_k7",
      "cp_warmup_end_k8",
      "cp_warmup_end_k9",
      "cp_warmup_end_k10",
      "cp_reset_mid_traffic",
      "cp_reset_mid_message",
      "cp_reset_outputs_pending",
      "cp_first_cycle_ord_in",
      "cp_first_cycle_rpt_in",
      "cp_first_cycle_md_in",
      "cp_first_cycle_axil",
      "cp_same_id_two_lanes",
      "cp_target_race",
      "cp_throttle_lanes",
      "cp_md_lanes_one_instrument",
      "cp_report_lanes_one_order",
      "cp_ingress_backpressure",
      "cp_tlast_paced",
      "cp_ord_out_held",
      "cp_rej_out_held",
      "cp_axil_write_apart",
      "cp_axil_write_slverr",
      "cp_axil_read_slverr",
      "cp_status_sweep_busy",
      "cp_counter_high_nonzero",
      "cp_legs_pacing",
      "cp_legs_release",
      "cp_legs_timeout_backpressure",
      "cp_legs_throttle",
      "cp_legs_free_list",
      "cp_legs_lanes_account",
      "cp_outside_applied",
      "cp_outside_dropped",
      "cp_outside_order_same_cycle",
      "cp_pos_group_one_security",
      "cp_pos_group_both_sides",
      "cp_pos_lanes_security",
      "cp_pos_limit_lowered",
      "cp_sec_read_groups",
      "cp_sec_read_after_response",
      "cp_replace_security_mismatch",
      "cp_outside_malformed",
      "cp_pos_fill_races_replaced",
      "cp_md_status",
      "cp_status_malformed",
      "cp_plan_unknown_check",
      "cp_plan_none_check",
      "cp_plan_continuous_check",
      "cp_plan_auction_check",
      "cp_plan_halted_check",
      "cp_plan_unknown_required",
      "cp_gap_trade",
      "cp_gap_clear",
      "cp_status_trade_same_cycle",
      "cp_reband_auction"
  };

  // Cycles between a commit and an order still counted as close, and between two commits in a row
  localparam int CommitWindow = 8;
  localparam int CommitGap = 3;

  // Cycles after the last leg of a four-leg group in which a share read counts as beside it, and
  // from a share read's response to a snapshot read that follows it
  localparam int GroupWindow = 16;
  localparam int ResponseWindow = 2;

  // Arrival of an order message, kept for the pass latency
  typedef struct {
    bit valid;
    bit [63:0] head;
    bit [63:0] id;
  } arrival_t;

  typedef struct {arrival_t lane[Lanes];} arrival_cycle_t;

  // Whole order message waiting for its outcome, with the group its arrival cycle formed on one
  // account or throttle and the kill state of that cycle
  typedef struct {
    bit [255:0] beats;
    bit one_account;
    bit one_bucket;
    bit group_account;
    bit one_security;
    bit kill;
  } waiting_t;

  // Volatility bookkeeping per instrument
  typedef struct {
    bit updated;
    bit last_valid;
    bit [31:0] last;
    int n;
    int kw;
    bit ew;
    bit gap;
  } instrument_t;

  // Hits are registered, so every cover property fires one cycle after its event. The plan
  // entry at an order's check and the plan writes of re-band operations are not on the ports, so
  // these points are probed from the collar and the plan unit.
  logic [PointCount-1:0] hit_q;
  logic [PointCount-1:0] probed;
  longint count[PointCount];

  // Ingress assembly
  int ord_beat[Lanes];
  bit [63:0] ord_head[Lanes];
  bit [63:0] ord_id[Lanes];
  bit ord_keep_ok[Lanes];
  int ord_since_arrival[Lanes];
  int rpt_beat[ReportLanes];
  bit [63:0] rpt_head[ReportLanes];
  bit [63:0] rpt_amounts[ReportLanes];
  bit [63:0] rpt_id[ReportLanes];
  bit rpt_keep_ok[ReportLanes];
  int md_beat[MdLanes];
  bit [63:0] md_head[MdLanes];
  bit [63:0] md_prices[MdLanes];
  bit md_keep_ok[MdLanes];

  // Groups as the lanes take them: the count of the open group, the legs taken, and cycles
  // that ord_in_tready has stayed low since the last tlast
  int group_count[Lanes];
  int group_taken[Lanes];
  int ingress_hold[Lanes];

  // Remaining quantity and done flag of each accepted leg, by group ID
  int unsigned leg_remaining[bit [63:0]][4];
  bit leg_done[bit [63:0]][4];

  // Security and side of each leg of the group open on a lane
  int group_security[Lanes][4];
  bit group_sell[Lanes][4];

  // Side, account and instrument of each accepted new order, by ID, until a report closes it
  bit [32:0] order_terms[bit [63:0]];

  // Egress beat counts and the beats that have left
  int ord_out_beat[Lanes];
  int rej_out_beat[Lanes];
  bit [255:0] ord_out_msg[Lanes];
  bit [255:0] rej_out_msg[Lanes];

  // Whole messages received, oldest first, until their outcome has left
  localparam int WaitingLimit = 64;
  bit [255:0] ord_msg[Lanes];
  waiting_t waiting[Lanes][$];

  // Arrivals up to the pass latency ago, newest first
  arrival_cycle_t recent[PassLatency];

  // AXI4-Lite
  bit aw_done;
  bit w_done;
  bit [15:0] write_addr;
  bit [31:0] write_data;
  bit write_pending;
  int write_wait;
  bit b_seen;
  bit [15:0] read_addr;

  // Registers as written
  bit ctrl_stage;
  bit ctrl_kill;
  bit kill_prev;
  bit [15:0] ins_index;
  bit [3:0] ins_class;
  bit [15:0] acc_index;
  bit [63:0] acc_limit[4];
  bit [3:0] cls_index;
  bit [3:0] cls_k;
  int class_k[16];
  int class_of[int];
  bit lowered[int];
  bit ins_valid;
  bit [15:0] ins_security;
  bit valid_of[int];
  int security_of[int];
  bit [15:0] sec_index;
  bit sec_enable;
  bit [63:0] sec_limit[2];
  bit sec_lowered[int];
  bit sec_read_waiting;
  int since_sec_response;
  int since_four_legs;

  // Timing of commits and orders
  int since_order;
  int since_commit[4];
  int since_last_commit;
  bit last_write_commit;

  // Market data
  instrument_t instrument_state[int];
  bit md_seen;

  // Reset and initialization
  bit rst_q;
  bit active_q;
  bit mid_message_q;
  bit outputs_q;
  bit reset_traffic;
  bit reset_message;
  bit reset_outputs;
  bit ready_seen;

  function automatic int clamp_k(bit [3:0] k);
    return k < 4 ? 4 : (k > 10 ? 10 : int'(k));
  endfunction

  function automatic bit is_order_kind(bit [7:0] kind);
    return kind == TypeNew || kind == TypeReplace;
  endfunction

  function automatic bit is_target_kind(bit [7:0] kind);
    return kind == TypeCancel || kind == TypeReplace;
  endfunction

  function automatic int security_of_instrument(bit [15:0] instrument);
    return security_of.exists(int'(instrument)) ? security_of[int'(instrument)] : 0;
  endfunction

  // Oldest waiting message of a lane that an outcome repeats, -1 if none. A reject changes the
  // type and reason bytes of beat 0.
  function automatic int waiting_index(int lane, bit [255:0] outcome, bit reject);
    foreach (waiting[lane][i]) begin
      bit [255:0] sent = waiting[lane][i].beats;
      if (reject ? outcome[255:32] == sent[255:32] && outcome[23:8] == sent[23:8] :
          outcome == sent)
        return i;
    end
    return -1;
  endfunction

  // Cover points that need more lanes than the build has
  function automatic bit applies(int point);
    case (point)
      CpLanesExhaustAccount, CpSameIdTwoLanes, CpThrottleLanes, CpLegsLanesAccount,
      CpPosLanesSecurity:
      return Lanes > 1;
      CpLegsFreeList: return Lanes == 4;
      CpTargetRace: return Lanes > 2;
      CpMdLanesOneInstrument, CpStatusTradeSameCycle: return MdLanes > 1;
      CpReportLanesOneOrder, CpPosFillRacesReplaced: return ReportLanes > 1;
`ifdef MRG_TB_GATE
      CpPlanUnknownCheck, CpPlanNoneCheck, CpPlanContinuousCheck, CpPlanAuctionCheck,
      CpPlanHaltedCheck, CpPlanUnknownRequired, CpRebandAuction:
      return 0;
`endif
      default: return 1;
    endcase
  endfunction

  // Clear the bookkeeping that the block's reset clears
  function automatic void clear_state();
    leg_remaining.delete();
    leg_done.delete();
    order_terms.delete();
    foreach (ord_beat[l]) begin
      group_count[l] = 0;
      group_taken[l] = 0;
      ingress_hold[l] = -1;
      ord_beat[l] = 0;
      ord_keep_ok[l] = 1;
      ord_id[l] = '0;
      ord_since_arrival[l] = 100;
      ord_out_beat[l] = 0;
      rej_out_beat[l] = 0;
      ord_out_msg[l] = '0;
      rej_out_msg[l] = '0;
      ord_msg[l] = '0;
      waiting[l].delete();
    end
    foreach (rpt_beat[p]) begin
      rpt_beat[p] = 0;
      rpt_keep_ok[p] = 1;
      rpt_id[p] = '0;
      rpt_amounts[p] = '0;
    end
    foreach (md_beat[m]) begin
      md_beat[m] = 0;
      md_keep_ok[m] = 1;
      md_prices[m] = '0;
    end
    for (int i = 0; i < PassLatency; i++) begin
      for (int l = 0; l < Lanes; l++) recent[i].lane[l].valid = 0;
    end
    aw_done = 0;
    w_done = 0;
    write_pending = 0;
    b_seen = 0;
    ctrl_stage = 0;
    ctrl_kill = 0;
    kill_prev = 0;
    ins_index = '0;
    ins_class = '0;
    acc_index = '0;
    foreach (acc_limit[i]) acc_limit[i] = '0;
    cls_index = '0;
    cls_k = '0;
    foreach (class_k[c]) class_k[c] = 4;
    class_of.delete();
    lowered.delete();
    ins_valid = 0;
    ins_security = '0;
    valid_of.delete();
    security_of.delete();
    sec_index = '0;
    sec_enable = 0;
    foreach (sec_limit[i]) sec_limit[i] = '0;
    sec_lowered.delete();
    sec_read_waiting = 0;
    since_sec_response = 1000;
    since_four_legs = 1000;
    since_order = 1000;
    foreach (since_commit[k]) since_commit[k] = 1000;
    since_last_commit = 1000;
    last_write_commit = 0;
    instrument_state.delete();
    md_seen = 0;
    ready_seen = 0;
  endfunction

  initial begin
    clear_state();
    probed = '0;
  end

  // Probe the plan points from the design
  // The collar's check and the plan unit's re-band write are cover properties of those units,
  // which the coverage run counts. The same signals are read here at the falling edge, once the
  // registers that feed them have settled, so that the tests can require these points in the
  // simulator as well. A netlist keeps none of these names.
`ifndef MRG_TB_GATE
  logic [Lanes-1:0] lane_check;
  logic [Lanes-1:0][2:0] lane_state;
  logic [Lanes-1:0] lane_required;
  logic reband_write;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_plan_probe
    assign lane_check[lane] = tb_mrg.u_dut.u_top.g_lane[lane].u_collar.plan_check;
    assign lane_state[lane] = tb_mrg.u_dut.u_top.g_lane[lane].u_collar.plan_q.state;
    assign lane_required[lane] = tb_mrg.u_dut.u_top.g_lane[lane].u_collar.plan_required_q;
  end

  assign reband_write = tb_mrg.u_dut.u_top.u_luld.reband_write;

  always @(negedge clk) begin : probe
    probed = '0;
    for (int l = 0; l < Lanes; l++) begin
      if (lane_check[l] === 1'b1 && lane_state[l] <= 3'(PlanHalted)) begin
        probed[CpPlanUnknownCheck+int'(lane_state[l])] = 1;
        if (lane_state[l] == 3'(PlanUnknown) && lane_required[l] === 1'b1)
          probed[CpPlanUnknownRequired] = 1;
      end
    end
    if (reband_write === 1'b1) probed[CpRebandAuction] = 1;
  end
`endif

  always @(posedge clk) begin : observe
    logic [PointCount-1:0] hit;

    // Count what the cover properties see at this edge
    if (rst_n) for (int i = 0; i < PointCount; i++) if (hit_q[i]) count[i]++;
    hit = probed;

    if (!rst_n) begin
      // Note what the reset interrupted, reported once the block runs again
      if (rst_q) begin
        reset_traffic |= active_q;
        reset_message |= mid_message_q;
        reset_outputs |= outputs_q;
      end
      clear_state();
    end else begin
      bit kill_now;
      bit first_ready;
      bit [63:0] ord_beat0[Lanes];
      bit [63:0] ord_beat2[Lanes];
      bit ord_done[Lanes];
      bit ord_whole[Lanes];
      bit [63:0] rpt_beat0[ReportLanes];
      bit [63:0] rpt_beat1[ReportLanes];
      bit [63:0] rpt_beat2[ReportLanes];
      bit rpt_whole[ReportLanes];
      bit rpt_good[ReportLanes];
      bit [63:0] md_beat0[MdLanes];
      bit [63:0] md_beat1[MdLanes];
      bit md_good[MdLanes];
      bit md_status[MdLanes];
      bit any_order;
      bit one_account;
      bit one_bucket;
      bit group_account;
      bit one_security;
      bit b_first;
      int commit_kind;
      arrival_cycle_t now;

      if (reset_traffic) hit[CpResetMidTraffic] = 1;
      if (reset_message) hit[CpResetMidMessage] = 1;
      if (reset_outputs) hit[CpResetOutputsPending] = 1;
      reset_traffic = 0;
      reset_message = 0;
      reset_outputs = 0;

      // Decode the messages whose last beat moves now
      for (int l = 0; l < Lanes; l++) begin
        ord_beat0[l] = ord_beat[l] == 0 ? ord_in_tdata[l] : ord_head[l];
        ord_beat2[l] = ord_beat[l] == 2 ? ord_in_tdata[l] : ord_id[l];
        ord_done[l]  = ord_in_tvalid[l] && ord_in_tready[l] && ord_in_tlast[l];
        ord_whole[l] = ord_done[l] && ord_beat[l] == 3 && ord_keep_ok[l] &&
            ord_in_tkeep[l] == 8'hFF;
      end
      for (int p = 0; p < ReportLanes; p++) begin
        bit [7:0] kind;
        rpt_beat0[p] = rpt_beat[p] == 0 ? rpt_in_tdata[p] : rpt_head[p];
        rpt_beat1[p] = rpt_beat[p] == 1 ? rpt_in_tdata[p] : rpt_amounts[p];
        rpt_beat2[p] = rpt_beat[p] == 2 ? rpt_in_tdata[p] : rpt_id[p];
        rpt_whole[p] = rpt_in_tvalid[p] && rpt_in_tready[p] && rpt_in_tlast[p] &&
            rpt_beat[p] == 3 && rpt_keep_ok[p] && rpt_in_tkeep[p] == 8'hFF;
        kind = rpt_beat0[p][7:0];
        rpt_good[p] = rpt_whole[p] && kind >= RptAck && kind <= RptRejected &&
            (kind != RptRejected || (rpt_beat0[p][15:8] >= 1 && rpt_beat0[p][15:8] <= 3)) &&
            ((kind != RptPartial && kind != RptFull) ||
             (rpt_beat1[p][31:0] != 0 && rpt_beat1[p][63:32] != 0));
        if (kind == RptOutside)
          rpt_good[p] = rpt_whole[p] && rpt_beat1[p][31:0] != 0 && rpt_beat1[p][63:32] != 0 &&
              int'(rpt_beat0[p][47:32]) < Accounts && int'(rpt_beat0[p][63:48]) < Instruments;
      end
      for (int m = 0; m < MdLanes; m++) begin
        bit [7:0] kind;
        md_beat0[m] = md_beat[m] == 0 ? md_in_tdata[m] : md_head[m];
        md_beat1[m] = md_beat[m] == 1 ? md_in_tdata[m] : md_prices[m];
        kind = md_beat0[m][7:0];
        md_status[m] = kind == MdStatus;
        md_good[m] = md_in_tvalid[m] && md_in_tready[m] && md_in_tlast[m] && md_beat[m] == 3 &&
            md_keep_ok[m] && md_in_tkeep[m] == 8'hFF && int'(md_beat0[m][63:48]) < Instruments &&
            ((kind == MdTrade && md_beat1[m][31:0] != 0) ||
             (kind == MdQuote && md_beat1[m][31:0] != 0 && md_beat1[m][63:32] != 0 &&
              md_beat1[m][31:0] <= md_beat1[m][63:32]) ||
             (md_status[m] && status_well_formed({128'd0, md_beat1[m], md_beat0[m]}, Instruments)));
      end

      // Register writes take effect when their response is first presented
      b_first = s_axil_bvalid && !b_seen;
      commit_kind = -1;
      kill_now = kill_i || ctrl_kill;
      ctrl_kill = ctrl_stage;
      if (b_first && write_pending && s_axil_bresp == 2'(RespOkay)) begin
        automatic bit commit = reg_is_commit(int'(write_addr));
        case (int'(write_addr))
          RegCtrl: ctrl_stage = write_data[0];
          RegInsIndex: ins_index = write_data[15:0];
          RegInsFlags: begin
            ins_class = write_data[7:4];
            ins_valid = write_data[0];
          end
          RegInsSecurity: ins_security = write_data[15:0];
          RegSecIndex: sec_index = write_data[15:0];
          RegSecFlags: sec_enable = write_data[0];
          RegSecMaxLongLo: sec_limit[0][31:0] = write_data;
          RegSecMaxLongHi: sec_limit[0][63:32] = {1'b0, write_data[30:0]};
          RegSecMaxShortLo: sec_limit[1][31:0] = write_data;
          RegSecMaxShortHi: sec_limit[1][63:32] = {1'b0, write_data[30:0]};
          RegSecCommit:
          if (int'(sec_index) < Securities) begin
            logic signed [65:0] open_buy;
            logic signed [65:0] open_sell;
            logic signed [65:0] position;
            open_buy = 66'(mrg_model_sec_open_buy(int'(sec_index)));
            open_sell = 66'(mrg_model_sec_open_sell(int'(sec_index)));
            position = 66'(mrg_model_sec_position(int'(sec_index)));
            if (sec_enable && (position + open_buy > 66'(sec_limit[0]) ||
                               open_sell - position > 66'(sec_limit[1])))
              sec_lowered[int'(sec_index)] = 1;
            else if (sec_lowered.exists(int'(sec_index))) sec_lowered.delete(int'(sec_index));
          end
          RegAccIndex: acc_index = write_data[15:0];
          RegAccMaxOpenBuyLo: acc_limit[0][31:0] = write_data;
          RegAccMaxOpenBuyHi: acc_limit[0][63:32] = {1'b0, write_data[30:0]};
          RegAccMaxOpenSellLo: acc_limit[1][31:0] = write_data;
          RegAccMaxOpenSellHi: acc_limit[1][63:32] = {1'b0, write_data[30:0]};
          RegAccMaxLongLo: acc_limit[2][31:0] = write_data;
          RegAccMaxLongHi: acc_limit[2][63:32] = {1'b0, write_data[30:0]};
          RegAccMaxShortLo: acc_limit[3][31:0] = write_data;
          RegAccMaxShortHi: acc_limit[3][63:32] = {1'b0, write_data[30:0]};
          RegClsIndex: cls_index = write_data[3:0];
          RegClsK: cls_k = write_data[3:0];
          RegInsCommit:
          if (int'(ins_index) < Instruments) begin
            class_of[int'(ins_index)] = int'(ins_class);
            valid_of[int'(ins_index)] = ins_valid;
            security_of[int'(ins_index)] = int'(ins_security) % Securities;
            commit_kind = 0;
          end
          RegAccCommit:
          if (int'(acc_index) < Accounts) begin
            logic signed [65:0] open_buy;
            logic signed [65:0] open_sell;
            logic signed [65:0] position;
            logic signed [65:0] limit[4];
            open_buy = 66'(mrg_model_open_buy(int'(acc_index)));
            open_sell = 66'(mrg_model_open_sell(int'(acc_index)));
            position = 66'(mrg_model_position(int'(acc_index)));
            foreach (limit[i]) limit[i] = 66'(acc_limit[i]);
            if (open_buy > limit[0] || open_sell > limit[1] || position + open_buy > limit[2] ||
                open_sell - position > limit[3])
              lowered[int'(acc_index)] = 1;
            else if (lowered.exists(int'(acc_index))) lowered.delete(int'(acc_index));
            commit_kind = 1;
          end
          RegClsCommit: begin
            class_k[cls_index] = clamp_k(cls_k);
            commit_kind = 2;
          end
          RegSesCommit: commit_kind = 3;
          default: ;
        endcase
        if (commit && write_wait > 0) hit[CpCommitDuringInit] = 1;
        if (commit && last_write_commit && since_last_commit <= CommitGap)
          hit[CpCommitsBackToBack] = 1;
        if (commit) since_last_commit = 0;
        last_write_commit = commit;
      end
      if (b_first) write_pending = 0;
      if (s_axil_bvalid && s_axil_bready && s_axil_bresp == 2'(RespSlvErr))
        hit[CpAxilWriteSlverr] = 1;

      // Reads
      if (s_axil_rvalid && s_axil_rready) begin
        if (s_axil_rresp == 2'(RespSlvErr)) hit[CpAxilReadSlverr] = 1;
        if (int'(read_addr) == RegStatus && s_axil_rdata[2]) hit[CpStatusSweepBusy] = 1;
        if (int'(read_addr) >= RegCounterBase && int'(read_addr) <= RegCounterEnd &&
            read_addr[2] && s_axil_rdata != 0)
          hit[CpCounterHighNonzero] = 1;
      end

      // Snapshot reads that follow a share read's response
      if (s_axil_bvalid && s_axil_bready && sec_read_waiting) begin
        sec_read_waiting = 0;
        since_sec_response = 0;
      end
      if (s_axil_arvalid && s_axil_arready && int'(s_axil_araddr) >= RegSecPositionLo &&
          int'(s_axil_araddr) <= RegSecOpenSellHi && since_sec_response <= ResponseWindow)
        hit[CpSecReadAfterResponse] = 1;
      if (since_sec_response < 1000) since_sec_response++;

      // First cycle after the initialization
      first_ready = rpt_in_tready[0] && !ready_seen;
      if (first_ready) begin
        if ((ord_in_tvalid & ord_in_tready) != 0) hit[CpFirstCycleOrdIn] = 1;
        if ((rpt_in_tvalid & rpt_in_tready) != 0) hit[CpFirstCycleRptIn] = 1;
        if ((md_in_tvalid & md_in_tready) != 0) hit[CpFirstCycleMdIn] = 1;
        if ((s_axil_awvalid && s_axil_awready) || (s_axil_wvalid && s_axil_wready) ||
            (s_axil_arvalid && s_axil_arready))
          hit[CpFirstCycleAxil] = 1;
      end
      ready_seen |= rpt_in_tready[0];

      // Kill state changes, by the beat each busy lane presents
      if (ready_seen && kill_now != kill_prev) begin
        for (int l = 0; l < Lanes; l++) begin
          if (ord_in_tvalid[l] && ord_beat[l] < 4) begin
            if (kill_now) hit[CpKillRiseBeat0+ord_beat[l]] = 1;
            else hit[CpKillFallBeat0+ord_beat[l]] = 1;
          end
        end
      end
      kill_prev = kill_now;

      // Ingress flow control. A lane holds a tlast taken fewer than four cycles after its
      // previous arrival, and the cycles since that arrival stay at or below zero until the
      // held message arrives.
      for (int l = 0; l < Lanes; l++) begin
        if (ord_in_tvalid[l] && ord_in_tready[l] && ord_in_tlast[l] && ord_since_arrival[l] < 4)
          hit[CpTlastPaced] = 1;
        if (ready_seen && ord_in_tvalid[l] && !ord_in_tready[l] && ord_since_arrival[l] > 0)
          hit[CpIngressBackpressure] = 1;
        if (ord_out_tvalid[l] && !ord_out_tready[l]) hit[CpOrdOutHeld] = 1;
        if (rej_out_tvalid[l] && !rej_out_tready[l]) hit[CpRejOutHeld] = 1;
      end

      // Order inputs
      any_order = 0;
      for (int l = 0; l < Lanes; l++) begin
        automatic bit [7:0] kind = ord_beat0[l][7:0];
        now.lane[l].valid = ord_whole[l];
        now.lane[l].head = ord_beat0[l];
        now.lane[l].id = ord_beat2[l];
        if (!ord_done[l]) continue;
        any_order = 1;
        if (ord_beat[l] < 3) hit[CpOrderRunt] = 1;
        else if (ord_beat[l] > 3) hit[CpOrderLong] = 1;
        else if (!ord_whole[l]) hit[CpOrderBadKeep] = 1;
        else if (kind == TypeNew) hit[CpOrderNew] = 1;
        else if (kind == TypeCancel) hit[CpOrderCancel] = 1;
        else if (kind == TypeReplace) hit[CpOrderReplace] = 1;
        else if (kind == TypeLeg) hit[CpOrderLeg] = 1;
        else hit[CpOrderBadType] = 1;
      end

      // Lane sequence from the received fields, a timeout left to the next message
      begin
        int completed = 0;
        for (int l = 0; l < Lanes; l++) begin
          automatic bit [63:0] head = ord_beat0[l];
          automatic bit leg = head[7:0] == TypeLeg;
          automatic int index = int'(head[10:9]);
          automatic int count = int'(head[13:11]);
          if (!ord_done[l]) continue;
          if (group_count[l] != 0 && leg && index == group_taken[l] && count == group_count[l]) begin
            group_security[l][index] = security_of_instrument(head[63:48]);
            group_sell[l][index] = head[8];
            group_taken[l]++;
            if (group_taken[l] == group_count[l]) begin
              for (int j = 0; j < count; j++)
                for (int k = j + 1; k < count; k++)
                  if (group_security[l][j] == group_security[l][k]) begin
                    hit[CpPosGroupOneSecurity] = 1;
                    if (group_sell[l][j] != group_sell[l][k]) hit[CpPosGroupBothSides] = 1;
                  end
              if (count == 4) since_four_legs = 0;
              group_count[l] = 0;
              completed++;
            end
          end else if (leg && index == 0 && count >= 2 && count <= 4) begin
            group_count[l] = count;
            group_taken[l] = 1;
            group_security[l][0] = security_of_instrument(head[63:48]);
            group_sell[l][0] = head[8];
          end else begin
            group_count[l] = 0;
          end
        end
        if (Lanes == 4 && completed == 4) hit[CpLegsFreeList] = 1;
      end

      // A runt's tlast or a fourth beat held four cycles with both outputs ready follows a unit
      // of several outcomes, and a lane short of egress room between two legs must not time its
      // group out
      for (int l = 0; l < Lanes; l++) begin
        if (ord_in_tvalid[l] && ord_in_tready[l] && ord_in_tlast[l]) ingress_hold[l] = 0;
        else if (!ord_in_tready[l] && ord_out_tready[l] && rej_out_tready[l] &&
                 (ingress_hold[l] >= 0 || ord_beat[l] == 3))
          ingress_hold[l] = (ingress_hold[l] < 0 ? 0 : ingress_hold[l]) + 1;
        else ingress_hold[l] = -1;
        if (ingress_hold[l] == 4) hit[CpLegsPacing] = 1;
        if (group_count[l] != 0 && ord_beat[l] == 0 && !ord_in_tready[l] &&
            ((ord_out_tvalid[l] && !ord_out_tready[l]) || (rej_out_tvalid[l] && !rej_out_tready[l])))
          hit[CpLegsTimeoutBackpressure] = 1;
      end

      // Lanes in one cycle
      one_account = Lanes > 1;
      one_bucket = Lanes > 1;
      group_account = Lanes > 1;
      one_security = Lanes > 1;
      begin
        automatic bit any_leg = 0;
        for (int l = 0; l < Lanes; l++) begin
          automatic bit leg = ord_whole[l] && ord_beat0[l][7:0] == TypeLeg;
          any_leg |= leg;
          group_account &= (leg || (ord_whole[l] && is_order_kind(ord_beat0[l][7:0]))) &&
              ord_beat0[l][47:32] == ord_beat0[0][47:32];
        end
        group_account &= any_leg;
      end
      for (int l = 0; l < Lanes; l++) begin
        automatic bit order = ord_whole[l] && is_order_kind(ord_beat0[l][7:0]);
        one_account &= order && ord_beat0[l][47:32] == ord_beat0[0][47:32];
        one_security &= order && security_of_instrument(ord_beat0[l][63:48]) ==
            security_of_instrument(ord_beat0[0][63:48]);
        one_bucket &= order && ord_beat0[l][23:16] == ord_beat0[0][23:16];
        for (int other = l + 1; other < Lanes; other++)
          if (ord_whole[l] && ord_whole[other] && ord_beat2[l] == ord_beat2[other])
            hit[CpSameIdTwoLanes] = 1;
      end
      one_bucket |= one_account;
      if (Lanes > 2 && ord_whole[0] && ord_beat0[0][7:0] == TypeNew) begin
        automatic bit race = 1;
        for (int l = 1; l <= 2 && l < Lanes; l++)
          race &= ord_whole[l] && is_target_kind(ord_beat0[l][7:0]) && ord_beat2[l] == ord_beat2[0];
        if (race) hit[CpTargetRace] = 1;
      end

      // Whole messages wait for their outcomes
      for (int l = 0; l < Lanes; l++) begin
        if (!ord_whole[l]) continue;
        if (waiting[l].size() == WaitingLimit) void'(waiting[l].pop_front());
        waiting[l].push_back('{
            beats: {ord_in_tdata[l], ord_msg[l][191:0]},
            one_account: one_account,
            one_bucket: one_bucket,
            group_account: group_account,
            one_security: one_security,
            kill: kill_now
        });
      end

      // Outcomes joined to their arrivals as their last beat leaves, however long they were held
      for (int l = 0; l < Lanes; l++) begin
        if (rej_out_tvalid[l] && rej_out_tready[l] && rej_out_beat[l] == 3) begin
          automatic bit [255:0] outcome = {rej_out_tdata[l], rej_out_msg[l][191:0]};
          automatic int i = waiting_index(l, outcome, 1);

          // A replace with the target's side, account and instrument fails MISMATCH only on the
          // security that the target recorded
          if (outcome[31:24] == 8'(ReasonMismatch) && outcome[7:0] == (8'h80 | TypeReplace) &&
              order_terms.exists(outcome[191:128]) &&
              order_terms[outcome[191:128]] == {outcome[8], outcome[63:32]})
            hit[CpReplaceSecurityMismatch] = 1;
          if (i >= 0) begin
            automatic int reason = int'(outcome[31:24]);
            if (waiting[l][i].one_account && reason >= ReasonOpenBuy && reason <= ReasonShort)
              hit[CpLanesExhaustAccount] = 1;
            if (waiting[l][i].group_account && reason >= ReasonOpenBuy && reason <= ReasonShort)
              hit[CpLegsLanesAccount] = 1;
            if (waiting[l][i].one_security &&
                (reason == ReasonPositionLong || reason == ReasonPositionShort))
              hit[CpPosLanesSecurity] = 1;
            if (waiting[l][i].one_bucket &&
                (reason == ReasonThrSession || reason == ReasonThrAccount))
              hit[CpThrottleLanes] = 1;
            waiting[l].delete(i);
          end
        end
        if (ord_out_tvalid[l] && ord_out_tready[l] && ord_out_beat[l] == 3) begin
          automatic bit [255:0] outcome = {ord_out_tdata[l], ord_out_msg[l][191:0]};
          automatic int i = waiting_index(l, outcome, 0);
          if (outcome[7:0] == TypeNew) order_terms[outcome[191:128]] = {outcome[8], outcome[63:32]};
          if (outcome[7:0] == TypeLeg) begin
            leg_remaining[outcome[191:128]][outcome[10:9]] = outcome[127:96];
            leg_done[outcome[191:128]][outcome[10:9]] = 0;
          end
          if (i >= 0) begin
            if (outcome[7:0] == TypeCancel && waiting[l][i].kill) hit[CpCancelUnderKill] = 1;
            waiting[l].delete(i);
          end
        end
      end

      // Outputs
      for (int l = 0; l < Lanes; l++) begin
        if (rej_out_tvalid[l] && rej_out_tready[l] && rej_out_beat[l] == 0) begin
          automatic int reason = int'(rej_out_tdata[l][31:24]);
          if (reason >= ReasonMalformed && reason <= ReasonLimitDown)
            hit[CpRejectMalformed+reason-ReasonMalformed] = 1;
          if ((reason == ReasonPositionLong || reason == ReasonPositionShort) &&
              sec_lowered.exists(security_of_instrument(rej_out_tdata[l][63:48])))
            hit[CpPosLimitLowered] = 1;
          if (rej_out_tdata[l][7:0] == (8'h80 | TypeLeg) &&
              (reason == ReasonThrSession || reason == ReasonThrAccount))
            hit[CpLegsThrottle] = 1;
          if (reason >= ReasonOpenBuy && reason <= ReasonShort &&
              lowered.exists(int'(rej_out_tdata[l][47:32])))
            hit[CpLimitLoweredReject] = 1;
        end
        if (ord_out_tvalid[l] && ord_out_tready[l] && ord_out_beat[l] == 0) begin
          case (ord_out_tdata[l][7:0])
            TypeNew: hit[CpAcceptNew] = 1;
            TypeCancel: hit[CpAcceptCancel] = 1;
            TypeReplace: hit[CpAcceptReplace] = 1;
            TypeLeg: hit[CpAcceptLeg] = 1;
            default: ;
          endcase
        end
      end

      // Reports, and those naming an order still in the check pipeline
      for (int p = 0; p < ReportLanes; p++) begin
        automatic bit [7:0] kind = rpt_beat0[p][7:0];
        automatic bit in_pipeline = 0;
        if (rpt_in_tvalid[p] && rpt_in_tready[p] && rpt_in_tlast[p] && !rpt_good[p]) begin
          hit[CpReportMalformed] = 1;
          if (kind == RptOutside) hit[CpOutsideMalformed] = 1;
        end
        if (!rpt_good[p]) continue;

        // Outside fills name no order, so they are applied or dropped by their instrument alone
        if (kind == RptOutside) begin
          automatic int instrument = int'(rpt_beat0[p][63:48]);
          automatic int security = security_of_instrument(rpt_beat0[p][63:48]);
          if (valid_of.exists(instrument) && valid_of[instrument]) hit[CpOutsideApplied] = 1;
          else hit[CpOutsideDropped] = 1;
          for (int l = 0; l < Lanes; l++)
            if (ord_whole[l] && (is_order_kind(ord_beat0[l][7:0]) || ord_beat0[l][7:0] == TypeLeg) &&
                security_of_instrument(ord_beat0[l][63:48]) == security)
              hit[CpOutsideOrderSameCycle] = 1;
          continue;
        end
        if (kind == RptFull || kind == RptCancelled ||
            (kind == RptRejected && rpt_beat0[p][15:8] == 8'd1))
          order_terms.delete(rpt_beat2[p]);
        case (kind)
          RptAck: hit[CpReportAck] = 1;
          RptPartial: hit[CpReportPartial] = 1;
          RptFull: hit[CpReportFull] = 1;
          RptCancelled: hit[CpReportCancelled] = 1;
          RptReplaced: hit[CpReportReplaced] = 1;
          default:
          case (rpt_beat0[p][15:8])
            8'd1: hit[CpReportRejectedNew] = 1;
            8'd2: hit[CpReportRejectedCancel] = 1;
            default: hit[CpReportRejectedReplace] = 1;
          endcase
        endcase
        for (int age = 0; age < PassLatency - 1; age++)
          for (int l = 0; l < Lanes; l++)
            if (recent[age].lane[l].valid && recent[age].lane[l].head[7:0] == TypeNew &&
                recent[age].lane[l].id == rpt_beat2[p])
              in_pipeline = 1;
        if (in_pipeline) hit[CpReportInPipeline] = 1;

        // Overfills and short full fills of a leg
        if ((kind == RptPartial || kind == RptFull) && leg_remaining.exists(rpt_beat2[p]) &&
            rpt_beat0[p][23:16] < 4) begin
          automatic int j = int'(rpt_beat0[p][23:16]);
          automatic int unsigned qty = rpt_beat1[p][63:32];
          automatic int unsigned remaining = leg_remaining[rpt_beat2[p]][j];
          if (!leg_done[rpt_beat2[p]][j]) begin
            if ((kind == RptPartial && qty > remaining) || (kind == RptFull && qty < remaining))
              hit[CpLegsRelease] = 1;
            leg_remaining[rpt_beat2[p]][j] = qty >= remaining ? 0 : remaining - qty;
            if (kind == RptFull) leg_done[rpt_beat2[p]][j] = 1;
          end
        end
        if (in_pipeline && (kind == RptPartial || kind == RptFull)) hit[CpFillInPipeline] = 1;
      end
      // A fill and the replaced report of its order merge in one cycle from two report lanes
      for (int p = 0; p < ReportLanes; p++)
        for (int q = 0; q < ReportLanes; q++)
          if (p != q && rpt_good[p] && rpt_good[q] && rpt_beat2[p] == rpt_beat2[q] &&
              (rpt_beat0[p][7:0] == RptPartial || rpt_beat0[p][7:0] == RptFull) &&
              rpt_beat0[q][7:0] == RptReplaced)
            hit[CpPosFillRacesReplaced] = 1;
      if (ReportLanes > 1) begin
        automatic bit together = 1;
        for (int p = 0; p < ReportLanes; p++)
          together &= rpt_whole[p] && rpt_beat2[p] == rpt_beat2[0];
        if (together) hit[CpReportLanesOneOrder] = 1;
      end

      // Market data in merge order, with the volatility state's warm-up count
      for (int m = 0; m < MdLanes; m++) begin
        automatic int instrument = int'(md_beat0[m][63:48]);
        automatic bit trade = md_beat0[m][7:0] == MdTrade;
        instrument_t state;
        if (md_in_tvalid[m] && md_in_tready[m] && md_in_tlast[m] && !md_good[m]) begin
          hit[CpMdMalformed] = 1;
          if (md_status[m]) hit[CpStatusMalformed] = 1;
        end
        if (!md_good[m]) continue;
        if (instrument_state.exists(instrument)) state = instrument_state[instrument];
        else state = '{default: 0};

        // A status moves only the gap flag, and clears the last price in an auction or a halt
        if (md_status[m]) begin
          automatic int plan = int'(md_beat0[m][11:8]);
          hit[CpMdStatus] = 1;
          if (plan == PlanAuction || plan == PlanHalted) begin
            state.gap = 1;
            state.last_valid = 0;
          end else begin
            if (state.gap) hit[CpGapClear] = 1;
            state.gap = 0;
          end
          for (int other = 0; other < MdLanes; other++)
            if (other != m && md_good[other] && md_beat0[other][7:0] == MdTrade &&
                md_beat0[other][63:48] == md_beat0[m][63:48])
              hit[CpStatusTradeSameCycle] = 1;
          instrument_state[instrument] = state;
          continue;
        end
        hit[trade ? CpMdTrade : CpMdQuote] = 1;
        if (!md_seen) hit[CpMdFirstAfterReset] = 1;
        md_seen = 1;
        for (int other = m + 1; other < MdLanes; other++)
          if (md_good[other] && md_beat0[other][63:48] == md_beat0[m][63:48])
            hit[CpMdLanesOneInstrument] = 1;
        for (int l = 0; l < Lanes; l++)
          if (trade && ord_whole[l] && is_order_kind(ord_beat0[l][7:0]) &&
              ord_beat0[l][63:48] == md_beat0[m][63:48])
            hit[CpOrderTradeSameCycle] = 1;

        if (!state.updated) hit[trade ? CpMdInstrumentFirstTrade : CpMdInstrumentFirstQuote] = 1;
        state.updated = 1;
        if (trade && state.gap) begin
          hit[CpGapTrade] = 1;
          state.last = md_beat1[m][31:0];
        end else if (trade) begin
          automatic bit [31:0] price = md_beat1[m][31:0];
          if (state.last_valid) begin
            automatic longint change = longint'(price) - longint'(state.last);
            if (change > 32767) hit[CpTradeGapUp] = 1;
            if (change < -32768) hit[CpTradeGapDown] = 1;
            if (!state.ew) begin
              if (state.n == 0)
                state.kw = class_k[class_of.exists(instrument) ? class_of[instrument] : 0];
              state.n++;
              if (state.n == 1 << state.kw) begin
                state.ew = 1;
                hit[CpWarmupEndK4+state.kw-4] = 1;
              end
            end
          end
          state.last_valid = 1;
          state.last = price;
        end
        instrument_state[instrument] = state;
      end

      // Commits with orders close by
      if (commit_kind >= 0 && since_order <= CommitWindow)
        hit[CpCommitInstrumentTraffic+commit_kind] = 1;
      if (any_order)
        for (int k = 0; k < 4; k++)
          if (since_commit[k] <= CommitWindow) hit[CpCommitInstrumentTraffic+k] = 1;
      for (int k = 0; k < 4; k++)
        since_commit[k] = commit_kind == k ? 0 :
            (since_commit[k] < 1000 ? since_commit[k] + 1 : 1000);
      since_order = any_order ? 0 : (since_order < 1000 ? since_order + 1 : 1000);
      if (since_four_legs < 1000) since_four_legs++;
      if (since_last_commit < 1000) since_last_commit++;

      // Move the arrivals along
      for (int i = PassLatency - 1; i > 0; i--) recent[i] = recent[i-1];
      recent[0] = now;

      // Advance the beat counts
      for (int l = 0; l < Lanes; l++) begin
        automatic int since = ord_since_arrival[l];
        if (ord_since_arrival[l] < 100) ord_since_arrival[l]++;
        if (ord_in_tvalid[l] && ord_in_tready[l]) begin
          if (ord_beat[l] == 0) ord_head[l] = ord_in_tdata[l];
          if (ord_beat[l] == 2) ord_id[l] = ord_in_tdata[l];
          if (ord_beat[l] < 4) ord_msg[l][64*ord_beat[l]+:64] = ord_in_tdata[l];
          ord_keep_ok[l] &= ord_in_tkeep[l] == 8'hFF;
          ord_beat[l]++;
          if (ord_in_tlast[l]) begin
            ord_beat[l] = 0;
            ord_keep_ok[l] = 1;
            ord_id[l] = '0;
            ord_msg[l] = '0;
            ord_since_arrival[l] = since < 4 ? since - 3 : 1;
          end
        end
        if (ord_out_tvalid[l] && ord_out_tready[l]) begin
          ord_out_msg[l][64*ord_out_beat[l]+:64] = ord_out_tdata[l];
          ord_out_beat[l] = (ord_out_beat[l] + 1) % 4;
        end
        if (rej_out_tvalid[l] && rej_out_tready[l]) begin
          rej_out_msg[l][64*rej_out_beat[l]+:64] = rej_out_tdata[l];
          rej_out_beat[l] = (rej_out_beat[l] + 1) % 4;
        end
      end
      for (int p = 0; p < ReportLanes; p++) begin
        if (rpt_in_tvalid[p] && rpt_in_tready[p]) begin
          if (rpt_beat[p] == 0) rpt_head[p] = rpt_in_tdata[p];
          if (rpt_beat[p] == 1) rpt_amounts[p] = rpt_in_tdata[p];
          if (rpt_beat[p] == 2) rpt_id[p] = rpt_in_tdata[p];
          rpt_keep_ok[p] &= rpt_in_tkeep[p] == 8'hFF;
          rpt_beat[p]++;
          if (rpt_in_tlast[p]) begin
            rpt_beat[p] = 0;
            rpt_keep_ok[p] = 1;
            rpt_amounts[p] = '0;
            rpt_id[p] = '0;
          end
        end
      end
      for (int m = 0; m < MdLanes; m++) begin
        if (md_in_tvalid[m] && md_in_tready[m]) begin
          if (md_beat[m] == 0) md_head[m] = md_in_tdata[m];
          if (md_beat[m] == 1) md_prices[m] = md_in_tdata[m];
          md_keep_ok[m] &= md_in_tkeep[m] == 8'hFF;
          md_beat[m]++;
          if (md_in_tlast[m]) begin
            md_beat[m] = 0;
            md_keep_ok[m] = 1;
            md_prices[m] = '0;
          end
        end
      end

      // AXI4-Lite handshakes
      if (s_axil_bvalid && s_axil_bready) b_seen = 0;
      else if (s_axil_bvalid) b_seen = 1;
      if (write_pending) write_wait++;
      if ((s_axil_awvalid && s_axil_awready) != (s_axil_wvalid && s_axil_wready))
        hit[CpAxilWriteApart] = 1;
      if (s_axil_awvalid && s_axil_awready) begin
        aw_done = 1;
        write_addr = s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_done = 1;
        write_data = s_axil_wdata;
      end
      if (aw_done && w_done) begin
        if (int'(write_addr) == RegSecRead) begin
          sec_read_waiting = 1;
          if (since_four_legs <= GroupWindow) hit[CpSecReadGroups] = 1;
        end
        aw_done = 0;
        w_done = 0;
        write_pending = 1;
        write_wait = 0;
      end
      if (s_axil_arvalid && s_axil_arready) read_addr = s_axil_araddr;
    end

    // What the next edge will see
    active_q = (ord_in_tvalid | ord_out_tvalid | rej_out_tvalid) != 0 || rpt_in_tvalid != 0 ||
        md_in_tvalid != 0;
    mid_message_q = 0;
    foreach (ord_beat[l]) mid_message_q |= ord_beat[l] != 0;
    outputs_q = (ord_out_tvalid | rej_out_tvalid) != 0;
    rst_q = rst_n;
    hit_q <= hit;
  end

  // Hits per cover point at the end of the run
  final begin
    automatic int hits = 0;
    automatic int points = 0;
    $display("Cover points (hits):");
    for (int i = 0; i < PointCount; i++) begin
      if (!applies(i)) begin
        $display("  %s: n/a in this build", point_name[i]);
        continue;
      end
      points++;
      if (count[i] != 0) hits++;
      $display("  %s: %0d", point_name[i], count[i]);
    end
    $display("Cover points hit: %0d of %0d", hits, points);
  end

  // Reject reasons on rej_out
  cp_reject_malformed: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpRejectMalformed]);
  cp_reject_field: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpRejectField]);
  cp_reject_kill: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpRejectKill]);
  cp_reject_instrument: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpRejectInstrument]);
  cp_reject_restricted: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpRejectRestricted]);
  cp_reject_duplicate: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpRejectDuplicate]);
  cp_reject_unknown_order: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpRejectUnknownOrder]);
  cp_reject_mismatch: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpRejectMismatch]);
  cp_reject_pending: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpRejectPending]);
  cp_reject_busy: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpRejectBusy]);
  cp_reject_price_band: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpRejectPriceBand]);
  cp_reject_max_qty: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpRejectMaxQty]);
  cp_reject_max_notional: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpRejectMaxNotional]);
  cp_reject_thr_session: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpRejectThrSession]);
  cp_reject_thr_account: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpRejectThrAccount]);
  cp_reject_open_buy: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpRejectOpenBuy]);
  cp_reject_open_sell: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpRejectOpenSell]);
  cp_reject_long: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpRejectLong]);
  cp_reject_short: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpRejectShort]);
  cp_reject_table_full: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpRejectTableFull]);
  cp_reject_leg_sequence: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpRejectLegSequence]);
  cp_reject_group_full: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpRejectGroupFull]);
  cp_reject_group_replace: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpRejectGroupReplace]);
  cp_reject_position_long: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpRejectPositionLong]);
  cp_reject_position_short: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpRejectPositionShort]);
  cp_reject_halted: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpRejectHalted]);
  cp_reject_limit_up: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpRejectLimitUp]);
  cp_reject_limit_down: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpRejectLimitDown]);

  // Accepted messages on ord_out
  cp_accept_new: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpAcceptNew]);
  cp_accept_cancel: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpAcceptCancel]);
  cp_accept_replace: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpAcceptReplace]);
  cp_accept_leg: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpAcceptLeg]);

  // Order inputs
  cp_order_new: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpOrderNew]);
  cp_order_cancel: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpOrderCancel]);
  cp_order_replace: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpOrderReplace]);
  cp_order_leg: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpOrderLeg]);
  cp_order_bad_type: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpOrderBadType]);
  cp_order_runt: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpOrderRunt]);
  cp_order_long: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpOrderLong]);
  cp_order_bad_keep: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpOrderBadKeep]);

  // Execution reports
  cp_report_ack: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpReportAck]);
  cp_report_partial: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpReportPartial]);
  cp_report_full: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpReportFull]);
  cp_report_cancelled: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpReportCancelled]);
  cp_report_replaced: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpReportReplaced]);
  cp_report_rejected_new: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpReportRejectedNew]);
  cp_report_rejected_cancel: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpReportRejectedCancel]);
  cp_report_rejected_replace: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpReportRejectedReplace]);
  cp_report_malformed: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpReportMalformed]);

  // Market data
  cp_md_trade: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpMdTrade]);
  cp_md_quote: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpMdQuote]);
  cp_md_malformed: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpMdMalformed]);
  cp_md_first_after_reset: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpMdFirstAfterReset]);
  cp_md_instrument_first_trade: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpMdInstrumentFirstTrade]);
  cp_md_instrument_first_quote: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpMdInstrumentFirstQuote]);
  cp_trade_gap_up: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpTradeGapUp]);
  cp_trade_gap_down: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpTradeGapDown]);

  // Order and report timing
  cp_order_trade_same_cycle: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpOrderTradeSameCycle]);
  cp_fill_in_pipeline: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpFillInPipeline]);
  cp_report_in_pipeline: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpReportInPipeline]);
  cp_lanes_exhaust_account: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpLanesExhaustAccount]);
  cp_limit_lowered_reject: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpLimitLoweredReject]);

  // Kill state changes by beat position
  cp_kill_rise_beat0: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpKillRiseBeat0]);
  cp_kill_rise_beat1: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpKillRiseBeat1]);
  cp_kill_rise_beat2: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpKillRiseBeat2]);
  cp_kill_rise_beat3: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpKillRiseBeat3]);
  cp_kill_fall_beat0: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpKillFallBeat0]);
  cp_kill_fall_beat1: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpKillFallBeat1]);
  cp_kill_fall_beat2: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpKillFallBeat2]);
  cp_kill_fall_beat3: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpKillFallBeat3]);
  cp_cancel_under_kill: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpCancelUnderKill]);

  // Configuration commits
  cp_commit_instrument_traffic: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpCommitInstrumentTraffic]);
  cp_commit_account_traffic: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpCommitAccountTraffic]);
  cp_commit_class_traffic: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpCommitClassTraffic]);
  cp_commit_session_traffic: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpCommitSessionTraffic]);
  cp_commit_during_init: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpCommitDuringInit]);
  cp_commits_back_to_back: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpCommitsBackToBack]);

  // Warm-up conversion
  cp_warmup_end_k4: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpWarmupEndK4]);
  cp_warmup_end_k5: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpWarmupEndK5]);
  cp_warmup_end_k6: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpWarmupEndK6]);
  cp_warmup_end_k7: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpWarmupEndK7]);
  cp_warmup_end_k8: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpWarmupEndK8]);
  cp_warmup_end_k9: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpWarmupEndK9]);
  cp_warmup_end_k10: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpWarmupEndK10]);

  // Reset and initialization
  cp_reset_mid_traffic: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpResetMidTraffic]);
  cp_reset_mid_message: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpResetMidMessage]);
  cp_reset_outputs_pending: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpResetOutputsPending]);
  cp_first_cycle_ord_in: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpFirstCycleOrdIn]);
  cp_first_cycle_rpt_in: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpFirstCycleRptIn]);
  cp_first_cycle_md_in: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpFirstCycleMdIn]);
  cp_first_cycle_axil: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpFirstCycleAxil]);

  // Several lanes in one cycle
  cp_same_id_two_lanes: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpSameIdTwoLanes]);
  cp_target_race: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpTargetRace]);
  cp_throttle_lanes: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpThrottleLanes]);
  cp_md_lanes_one_instrument: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpMdLanesOneInstrument]);
  cp_report_lanes_one_order: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpReportLanesOneOrder]);

  // Flow control and registers
  cp_ingress_backpressure: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpIngressBackpressure]);
  cp_tlast_paced: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpTlastPaced]);
  cp_ord_out_held: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpOrdOutHeld]);
  cp_rej_out_held: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpRejOutHeld]);
  cp_axil_write_apart: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpAxilWriteApart]);
  cp_axil_write_slverr: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpAxilWriteSlverr]);
  cp_axil_read_slverr: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpAxilReadSlverr]);
  cp_status_sweep_busy: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpStatusSweepBusy]);
  cp_counter_high_nonzero: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpCounterHighNonzero]);

  // Multi-leg findings of the design review
  cp_legs_pacing: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpLegsPacing]);
  cp_legs_release: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpLegsRelease]);
  cp_legs_timeout_backpressure: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpLegsTimeoutBackpressure]);
  cp_legs_throttle: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpLegsThrottle]);
  cp_legs_free_list: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpLegsFreeList]);

  // Multi-leg cases across lanes
  cp_legs_lanes_account: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpLegsLanesAccount]);

  // Positions across venues
  cp_outside_applied: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpOutsideApplied]);
  cp_outside_dropped: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpOutsideDropped]);
  cp_outside_order_same_cycle: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpOutsideOrderSameCycle]);
  cp_pos_group_one_security: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpPosGroupOneSecurity]);
  cp_pos_group_both_sides: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpPosGroupBothSides]);
  cp_pos_lanes_security: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpPosLanesSecurity]);
  cp_pos_limit_lowered: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpPosLimitLowered]);
  cp_sec_read_groups: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpSecReadGroups]);
  cp_sec_read_after_response: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpSecReadAfterResponse]);
  cp_replace_security_mismatch: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpReplaceSecurityMismatch]);
  cp_outside_malformed: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpOutsideMalformed]);
  cp_pos_fill_races_replaced: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpPosFillRacesReplaced]);

  // Limit-up and limit-down plan
  cp_md_status: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpMdStatus]);
  cp_status_malformed: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpStatusMalformed]);
  cp_gap_trade: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpGapTrade]);
  cp_gap_clear: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpGapClear]);
  cp_status_trade_same_cycle: cover property (@(posedge clk) disable iff (!rst_n) hit_q[CpStatusTradeSameCycle]);
endmodule
