// Market-data volatility

module mrg_vol
  import mrg_pkg::*;
#(
    parameter mrg_cfg_t CFG = CFG_SMALL,
    parameter type res_t = mrg_pkg::vol_res_t,
    parameter type class_t = mrg_pkg::class_rec_t,
    parameter type op_t = mrg_pkg::luld_op_t,
    localparam int unsigned M = CFG.md_lanes
) (
    input logic clk,
    // The assertions also read the reset in their disable condition.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  logic init_done_i,
    output logic init_done_o,

    input  logic [M-1:0]                s_tvalid_i,
    output logic [M-1:0]                s_tready_o,
    input  logic [M-1:0][BeatWidth-1:0] s_tdata_i,
    input  logic [M-1:0][          7:0] s_tkeep_i,
    input  logic [M-1:0]                s_tlast_i,

    output logic                  cls_rd_valid_o,
    output logic [InstrWidth-1:0] cls_rd_instrument_o,
    input  logic [ClassWidth-1:0] cls_rd_class_i,

    input class_t [CFG.classes-1:0] class_tab_i,

    input  logic sweep_trigger_i,
    output logic sweep_busy_o,

    output logic res_valid_o,
    output res_t res_o,

    output logic   luld_op_valid_o,
    output op_t    luld_op_o,
    output class_t luld_class_o,

    output logic         cnt_applied_o,
    output logic [M-1:0] cnt_malformed_o,
    output logic         cnt_status_o,
    output logic [M-1:0] cnt_status_malformed_o
);

  // Lane receivers
  logic       [M-1:0]                 msg_valid;
  logic       [M-1:0]                 msg_trade;
  logic       [M-1:0][InstrWidth-1:0] msg_instrument;
  logic       [M-1:0][PriceWidth-1:0] msg_price;
  logic       [M-1:0]                 msg_status;
  md_status_t [M-1:0]                 msg_fields;

  for (genvar lane = 0; lane < M; lane++) begin : g_lane
    mrg_vol_rx #(
        .CFG(CFG)
    ) u_rx (
        .clk               (clk),
        .rst_n             (rst_n),
        .init_done_i       (init_done_i),
        .s_tvalid_i        (s_tvalid_i[lane]),
        .s_tready_o        (s_tready_o[lane]),
        .s_tdata_i         (s_tdata_i[lane]),
        .s_tkeep_i         (s_tkeep_i[lane]),
        .s_tlast_i         (s_tlast_i[lane]),
        .msg_valid_o       (msg_valid[lane]),
        .msg_trade_o       (msg_trade[lane]),
        .msg_instrument_o  (msg_instrument[lane]),
        .msg_price_o       (msg_price[lane]),
        .msg_status_o      (msg_status[lane]),
        .msg_fields_o      (msg_fields[lane]),
        .malformed_o       (cnt_malformed_o[lane]),
        .status_malformed_o(cnt_status_malformed_o[lane])
    );
  end

  // Merge and sweep into one operation per cycle
  logic                        op_valid;
  logic                        op_update;
  logic                        op_trade;
  logic       [InstrWidth-1:0] op_instrument;
  logic       [PriceWidth-1:0] op_price;
  logic                        op_status;
  md_status_t                  op_fields;

  mrg_vol_merge #(
      .CFG(CFG)
  ) u_merge (
      .clk             (clk),
      .rst_n           (rst_n),
      .msg_valid_i     (msg_valid),
      .msg_trade_i     (msg_trade),
      .msg_instrument_i(msg_instrument),
      .msg_price_i     (msg_price),
      .msg_status_i    (msg_status),
      .msg_fields_i    (msg_fields),
      .sweep_trigger_i (sweep_trigger_i),
      .sweep_busy_o    (sweep_busy_o),
      .op_valid_o      (op_valid),
      .op_update_o     (op_update),
      .op_trade_o      (op_trade),
      .op_instrument_o (op_instrument),
      .op_price_o      (op_price),
      .op_status_o     (op_status),
      .op_fields_o     (op_fields)
  );

  assign cnt_applied_o       = op_update;
  assign cnt_status_o        = op_status;
  assign cls_rd_valid_o      = op_valid;
  assign cls_rd_instrument_o = op_instrument;

  // Every operation to the plan unit in its merge cycle
  assign luld_op_valid_o     = op_valid;

  always_comb begin
    luld_op_o            = '0;
    luld_op_o.status     = op_status;
    luld_op_o.reband     = op_valid && !op_update;
    luld_op_o.instrument = op_instrument;
    luld_op_o.fields     = op_fields;
  end

  // An auction or a halt opens a gap in the volatility state
  logic op_gap;

  assign op_gap = (op_fields.state == PLAN_AUCTION) || (op_fields.state == PLAN_HALTED);

  // Class records as committed up to U - 3, indexed in U + 1
  class_t [CFG.classes-1:0] class_tab_q1;
  class_t [CFG.classes-1:0] class_tab_q2;
  class_t                   params;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_tab_q1 <= '0;
      class_tab_q2 <= '0;
    end else begin
      class_tab_q1 <= class_tab_i;
      class_tab_q2 <= class_tab_q1;
    end
  end

  assign params = class_tab_q2[cls_rd_class_i];
  assign luld_class_o = params;

  // State update
  logic                      state_valid;
  logic   [  InstrWidth-1:0] state_instrument;
  logic                      state_ref_valid;
  logic   [  PriceWidth-1:0] state_ref;
  logic   [  CountWidth-1:0] state_count;
  logic                      state_weighted;
  logic   [Moment1Width-1:0] state_moment1;
  logic   [Moment2Width-1:0] state_moment2;
  class_t                    state_params;

  mrg_vol_state #(
      .CFG    (CFG),
      .class_t(class_t)
  ) u_state (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done_o     (init_done_o),
      .op_valid_i      (op_valid),
      .op_update_i     (op_update),
      .op_trade_i      (op_trade),
      .op_instrument_i (op_instrument),
      .op_price_i      (op_price),
      .op_status_i     (op_status),
      .op_gap_i        (op_gap),
      .params_i        (params),
      .res_valid_o     (state_valid),
      .res_instrument_o(state_instrument),
      .res_ref_valid_o (state_ref_valid),
      .res_ref_o       (state_ref),
      .res_count_o     (state_count),
      .res_weighted_o  (state_weighted),
      .res_moment1_o   (state_moment1),
      .res_moment2_o   (state_moment2),
      .res_params_o    (state_params)
  );

  // Variance
  logic                  var_valid;
  logic [InstrWidth-1:0] var_instrument;
  logic                  var_ref_valid;
  logic [PriceWidth-1:0] var_ref;
  logic                  var_defined;
  logic [  VarWidth-1:0] var_variance;

  mrg_vol_var #(
      .CFG(CFG)
  ) u_var (
      .clk               (clk),
      .rst_n             (rst_n),
      .state_valid_i     (state_valid),
      .state_instrument_i(state_instrument),
      .state_ref_valid_i (state_ref_valid),
      .state_ref_i       (state_ref),
      .state_count_i     (state_count),
      .state_weighted_i  (state_weighted),
      .state_moment1_i   (state_moment1),
      .state_moment2_i   (state_moment2),
      .res_valid_o       (var_valid),
      .res_instrument_o  (var_instrument),
      .res_ref_valid_o   (var_ref_valid),
      .res_ref_o         (var_ref),
      .res_defined_o     (var_defined),
      .res_variance_o    (var_variance)
  );

  // Carry the class record beside the variance, which does not read it
  // Kept out of mrg_vol_var so that its proof against the RTL holds only the arithmetic.
  localparam int unsigned VarLatency = 7;

  class_t [VarLatency-1:0] params_q;

  always_ff @(posedge clk) begin
    params_q <= {params_q[VarLatency-2:0], state_params};
  end

  assign res_valid_o = var_valid;

  always_comb begin
    res_o.instrument  = var_instrument;
    res_o.ref_valid   = var_ref_valid;
    res_o.ref_price   = var_ref;
    res_o.var_defined = var_defined;
    res_o.variance    = var_variance;
    res_o.params      = params_q[VarLatency-1];
  end

`ifndef SYNTHESIS
  // Merge-cycle history for the delayed checks, statuses left out
  logic [VolResultOffset-1:0] history_valid_q;
  logic [     InstrWidth-1:0] history_instrument_q[VolResultOffset];
  logic                       banded;

  assign banded = op_valid && !op_status;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_valid_q <= '0;
    end else begin
      history_valid_q <= {history_valid_q[VolResultOffset-2:0], banded};
    end
  end

  always_ff @(posedge clk) begin
    history_instrument_q[0] <= op_instrument;
    for (int unsigned stage = 1; stage < VolResultOffset; stage++) begin
      history_instrument_q[stage] <= history_instrument_q[stage-1];
    end
  end

  // Every operation but a status leaves exactly VolResultOffset cycles after its merge cycle
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid_o == history_valid_q[VolResultOffset-1])
  else $error("mrg_vol: result out of step with its merge cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid_o |-> res_o.instrument == history_instrument_q[VolResultOffset-1])
  else $error("mrg_vol: result for the wrong instrument");

  // Plan operation in step with the merge and the class read
  assert property (@(posedge clk) disable iff (!rst_n) luld_op_valid_o == cls_rd_valid_o)
  else $error("mrg_vol: plan operation valid out of step with the merge");

  assert property (@(posedge clk) disable iff (!rst_n)
      luld_op_valid_o |-> luld_op_o.instrument == cls_rd_instrument_o &&
                          luld_op_o.reband == !cnt_applied_o && luld_op_o.status == cnt_status_o)
  else $error("mrg_vol: plan operation out of step with the merge");

  assert property (@(posedge clk) disable iff (!rst_n)
      luld_op_valid_o && luld_op_o.status |-> !luld_op_o.reband && !op_trade)
  else $error("mrg_vol: status also a trade or a re-band operation");

  // Plan class in U + 1 is the class that the band uses
  class_t history_class_q[VolResultOffset-1];

  always_ff @(posedge clk) begin
    history_class_q[0] <= luld_class_o;
    for (int unsigned stage = 1; stage < VolResultOffset - 1; stage++) begin
      history_class_q[stage] <= history_class_q[stage-1];
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid_o |-> res_o.params === history_class_q[VolResultOffset-2])
  else $error("mrg_vol: plan class differs from the band class");

  // Statuses carry a decoded state
  assert property (@(posedge clk) disable iff (!rst_n)
      cnt_status_o |-> luld_op_o.fields.state inside {PLAN_NONE, PLAN_CONTINUOUS, PLAN_AUCTION,
                                                       PLAN_HALTED})
  else $error("mrg_vol: status with state %0d", luld_op_o.fields.state);

  // A malformed status is a malformed message
  assert property (@(posedge clk) disable iff (!rst_n)
      (cnt_status_malformed_o & ~cnt_malformed_o) == '0)
  else $error("mrg_vol: status malformed strobe without its message strobe");

  // Class read in step with the operation
  logic class_read_ok;

  assign class_read_ok = !$isunknown(cls_rd_class_i) && (32'(cls_rd_class_i) < CFG.classes);

  assert property (@(posedge clk) disable iff (!rst_n) cls_rd_valid_o |=> class_read_ok)
  else $error("mrg_vol: class read returned %0d", cls_rd_class_i);

  // Control outputs known out of reset
  logic [3*M+7-1:0] controls;

  assign controls = {
    s_tready_o,
    cls_rd_valid_o,
    sweep_busy_o,
    res_valid_o,
    cnt_applied_o,
    cnt_malformed_o,
    cnt_status_o,
    cnt_status_malformed_o,
    luld_op_valid_o,
    init_done_o
  };

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(controls))
  else $error("mrg_vol: unknown control output");
`endif

endmodule
