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

    input logic     rpt_res_valid_i,
    input rpt_res_t rpt_res_i,
    input grp_res_t grp_rpt_res_i,

    output logic     amt_valid_o,
    output amt_t     amt_o,
    output logic     grp_amt_valid_o,
    output grp_amt_t grp_amt_o,

    output logic                 cnt_valid_o,
    output rpt_outcome_e         cnt_outcome_o,
    output logic         [P-1:0] cnt_malformed_o
);

  // Report with the leg index of a fill, merged as one
  typedef struct packed {
    logic [RptLegWidth-1:0] leg;
    rpt_t                   rpt;
  } leg_rpt_t;

  logic     [P-1:0] lane_valid;
  leg_rpt_t [P-1:0] lane_msg;
  leg_rpt_t         merged;

  // Deframe each lane
  for (genvar lane = 0; lane < P; lane++) begin : g_lane
    mrg_exec_rx #(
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
      .out_valid_o(rpt_valid_o),
      .out_o      (merged)
  );

  assign rpt_o = merged.rpt;
  assign rpt_leg_o = merged.leg;

  // Count every report outcome
  assign cnt_valid_o = rpt_res_valid_i;
  assign cnt_outcome_o = rpt_res_i.outcome;

  // Compute release and position amounts
  mrg_exec_amt #(
      .rpt_res_t(rpt_res_t),
      .grp_res_t(grp_res_t),
      .amt_t    (amt_t),
      .grp_amt_t(grp_amt_t)
  ) u_amt (
      .clk            (clk),
      .rst_n          (rst_n),
      .res_valid_i    (rpt_res_valid_i),
      .res_i          (rpt_res_i),
      .grp_res_i      (grp_rpt_res_i),
      .amt_valid_o    (amt_valid_o),
      .amt_o          (amt_o),
      .grp_amt_valid_o(grp_amt_valid_o),
      .grp_amt_o      (grp_amt_o)
  );

`ifndef SYNTHESIS
  localparam int unsigned AmountDelay = RptAmountOffset - RptResultOffset;

  logic [AmountDelay-1:0] applied_q;

  // Delay applied results, cleared by reset like the amounts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      applied_q <= '0;
    end else begin
      applied_q <= {
        applied_q[AmountDelay-2:0], rpt_res_valid_i && (rpt_res_i.outcome == RPT_OUT_APPLIED)
      };
    end
  end

  // Check that the lanes never wait
  assert property (@(posedge clk) disable iff (!rst_n) $past(init_done_i) |-> s_tready_o == '1)
  else $error("report lanes applied backpressure");

  // Check the amount delay
  assert property (@(posedge clk) disable iff (!rst_n)
      (amt_valid_o || grp_amt_valid_o) == applied_q[AmountDelay-1])
  else $error("amounts not %0d cycles after an applied report", AmountDelay);
`endif

endmodule
