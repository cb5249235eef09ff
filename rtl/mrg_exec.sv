// Execution report path

module mrg_exec
  import mrg_pkg::*;
#(
    parameter mrg_cfg_t CFG = CFG_SMALL,
    parameter type rpt_t = rpt_iss_t,
    parameter type rpt_res_t = oid_rpt_res_t,
    parameter type grp_res_t = grp_rpt_res_t,
    parameter type amt_t = rpt_amt_t,
    parameter type grp_amt_t = mrg_pkg::grp_amt_t,
    parameter type ins_rpt_t = mrg_pkg::ins_rpt_t,
    parameter type pos_amt_t = mrg_pkg::pos_amt_t,
    localparam int unsigned P = CFG.rpt_lanes,
    localparam int unsigned KeepWidth = BeatWidth / 8
) (
    input logic clk,
    input logic rst_n,

    input logic init_done_i,

    input  logic [P-1:0]                s_tvalid_i,
    output logic [P-1:0]                s_tready_o,
    input  logic [P-1:0][BeatWidth-1:0] s_tdata_i,
    input  logic [P-1:0][KeepWidth-1:0] s_tkeep_i,
    input  logic [P-1:0]                s_tlast_i,

    output logic                   rpt_valid_o,
    output rpt_t                   rpt_o,
    output logic [RptLegWidth-1:0] rpt_leg_o,

    output logic                      rpt_ins_rd_valid_o,
    output logic     [InstrWidth-1:0] rpt_ins_rd_instrument_o,
    input  ins_rpt_t                  rpt_ins_i,

    input logic     rpt_res_valid_i,
    input rpt_res_t rpt_res_i,
    input grp_res_t grp_rpt_res_i,

    output logic     amt_valid_o,
    output amt_t     amt_o,
    output logic     grp_amt_valid_o,
    output grp_amt_t grp_amt_o,
    output logic     pos_amt_valid_o,
    output pos_amt_t pos_amt_o,

    output logic                 cnt_valid_o,
    output rpt_outcome_e         cnt_outcome_o,
    output logic                 cnt_outside_o,
    output logic         [P-1:0] cnt_malformed_o
);

  // Report with the leg index of a fill and the outside-fill flag, merged as one
  typedef struct packed {
    logic                   outside;
    logic [RptLegWidth-1:0] leg;
    rpt_t                   rpt;
  } leg_rpt_t;

  // Outside fill carried from its merge to the result stage
  typedef struct packed {
    logic                  sell;
    logic [AcctWidth-1:0]  account;
    logic [PriceWidth-1:0] price;
    logic [QtyWidth-1:0]   qty;
  } outside_t;

  localparam int unsigned ResultDelay = RptResultOffset;
  localparam int unsigned InstrDelay = RptResultOffset - RptInstrRead - 1;
  localparam int unsigned LegDelay = RptResultOffset;

  logic     [            P-1:0] lane_valid;
  leg_rpt_t [            P-1:0] lane_msg;
  logic                         merged_valid;
  leg_rpt_t                     merged;
  logic                         merged_outside;

  logic     [  ResultDelay-1:0] outside_valid_q;
  outside_t                     outside_q       [ResultDelay];
  ins_rpt_t                     ins_q           [ InstrDelay];
  logic     [LegIndexWidth-1:0] leg_q           [   LegDelay];
  logic                         outside_now;
  logic                         outside_applied;
  logic                         res_valid;
  rpt_res_t                     res;
  grp_res_t                     grp_res;

  // Deframe each lane
  for (genvar lane = 0; lane < P; lane++) begin : g_lane
    mrg_exec_rx #(
        .CFG  (CFG),
        .rpt_t(rpt_t)
    ) u_rx (
        .clk        (clk),
        .rst_n      (rst_n),
        .init_done_i(init_done_i),
        .s_tvalid_i (s_tvalid_i[lane]),
        .s_tready_o (s_tready_o[lane]),
        .s_tdata_i  (s_tdata_i[lane]),
        .s_tkeep_i  (s_tkeep_i[lane]),
        .s_tlast_i  (s_tlast_i[lane]),
        .msg_valid_o(lane_valid[lane]),
        .msg_o      (lane_msg[lane].rpt),
        .leg_o      (lane_msg[lane].leg),
        .malformed_o(cnt_malformed_o[lane])
    );

    // Decode the outside fill ahead of the merge register, off the path to the table
    assign lane_msg[lane].outside = lane_msg[lane].rpt.rtype == RPT_OUTSIDE;
  end

  // Merge into one stream
  mrg_exec_merge #(
      .LANES(P),
      .rpt_t(leg_rpt_t)
  ) u_merge (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (lane_valid),
      .in_i       (lane_msg),
      .out_valid_o(merged_valid),
      .out_o      (merged)
  );

  // Keep outside fills away from the open-order table
  assign merged_outside = merged.outside;
  assign rpt_valid_o = merged_valid && !merged_outside;
  assign rpt_o = merged.rpt;
  assign rpt_leg_o = merged.leg;

  // Read the report copy of the instrument in R + 1, data in R + 2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rpt_ins_rd_valid_o <= 1'b0;
    end else begin
      rpt_ins_rd_valid_o <= merged_valid && merged_outside;
    end
  end

  always_ff @(posedge clk) begin
    rpt_ins_rd_instrument_o <= merged.rpt.instrument;
  end

  // Carry the outside fill to R + 10, and the filled leg of every report beside it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outside_valid_q <= '0;
    end else begin
      outside_valid_q <= {outside_valid_q[ResultDelay-2:0], merged_valid && merged_outside};
    end
  end

  always_ff @(posedge clk) begin
    outside_q[0].sell    <= merged.rpt.sell;
    outside_q[0].account <= merged.rpt.account;
    outside_q[0].price   <= merged.rpt.price;
    outside_q[0].qty     <= merged.rpt.qty;
    leg_q[0]             <= merged.leg[LegIndexWidth-1:0];
    for (int stage = 1; stage < ResultDelay; stage++) begin
      outside_q[stage] <= outside_q[stage-1];
      leg_q[stage]     <= leg_q[stage-1];
    end

    ins_q[0] <= rpt_ins_i;
    for (int stage = 1; stage < InstrDelay; stage++) begin
      ins_q[stage] <= ins_q[stage-1];
    end
  end

  // Form the result of an outside fill, an applied fill with no terms or a drop
  assign outside_now = outside_valid_q[ResultDelay-1];
  assign outside_applied = ins_q[InstrDelay-1].valid;

  always_comb begin
    res_valid = rpt_res_valid_i;
    res       = rpt_res_i;
    grp_res   = grp_rpt_res_i;
    if (outside_now) begin
      res_valid      = 1'b1;
      res            = '0;
      res.outcome    = outside_applied ? RPT_OUT_APPLIED : RPT_OUT_UNKNOWN;
      res.account    = outside_q[ResultDelay-1].account;
      res.sell       = outside_q[ResultDelay-1].sell;
      res.tick       = ins_q[InstrDelay-1].tick;
      res.security   = ins_q[InstrDelay-1].security;
      res.fill_price = outside_q[ResultDelay-1].price;
      res.fill_qty   = outside_q[ResultDelay-1].qty;
      res.is_fill    = outside_applied;
      grp_res.group  = 1'b0;
    end
  end

  // Count every report outcome
  assign cnt_valid_o   = res_valid;
  assign cnt_outcome_o = res.outcome;
  assign cnt_outside_o = outside_now;

  // Compute release and position amounts
  mrg_exec_amt #(
      .rpt_res_t(rpt_res_t),
      .grp_res_t(grp_res_t),
      .amt_t    (amt_t),
      .grp_amt_t(grp_amt_t),
      .pos_amt_t(pos_amt_t)
  ) u_amt (
      .clk            (clk),
      .rst_n          (rst_n),
      .res_valid_i    (res_valid),
      .res_i          (res),
      .res_leg_i      (leg_q[LegDelay-1]),
      .grp_res_i      (grp_res),
      .amt_valid_o    (amt_valid_o),
      .amt_o          (amt_o),
      .grp_amt_valid_o(grp_amt_valid_o),
      .grp_amt_o      (grp_amt_o),
      .pos_amt_valid_o(pos_amt_valid_o),
      .pos_amt_o      (pos_amt_o)
  );

`ifndef SYNTHESIS
  localparam int unsigned AmountDelay = RptAmountOffset - RptResultOffset;

  logic [AmountDelay-1:0] applied_q;
  logic [ResultDelay-1:0] table_q;

  // Delay applied results and table reports, cleared by reset like the amounts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      applied_q <= '0;
      table_q   <= '0;
    end else begin
      applied_q <= {applied_q[AmountDelay-2:0], res_valid && (res.outcome == RPT_OUT_APPLIED)};
      table_q   <= {table_q[ResultDelay-2:0], rpt_valid_o};
    end
  end

  // Check that the lanes never wait
  assert property (@(posedge clk) disable iff (!rst_n) $past(init_done_i) |-> s_tready_o == '1)
  else $error("report lanes applied backpressure");

  // Check the amount delay
  assert property (@(posedge clk) disable iff (!rst_n)
      (amt_valid_o || grp_amt_valid_o) == applied_q[AmountDelay-1])
  else $error("amounts not %0d cycles after an applied report", AmountDelay);

  assert property (@(posedge clk) disable iff (!rst_n) pos_amt_valid_o |-> applied_q[AmountDelay-1])
  else $error("share amounts without an applied report");

  // Check that the table answers every report it was given, and only those
  assert property (@(posedge clk) disable iff (!rst_n) rpt_res_valid_i |-> !outside_now)
  else $error("table result in the slot of an outside fill");

  assert property (@(posedge clk) disable iff (!rst_n) rpt_res_valid_i == table_q[ResultDelay-1])
  else $error("table result not %0d cycles after its report", ResultDelay);

  // Check that the instrument is read once per outside fill
  assert property (@(posedge clk) disable iff (!rst_n) rpt_ins_rd_valid_o |-> outside_valid_q[0])
  else $error("instrument read without an outside fill");
`endif

endmodule
