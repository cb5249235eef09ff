// Decision unit proof wrapper

// Short records for both units. mrg_dec looks at no field of the issue record but its kind
// and lane, and at no field of the lane result but its reason, and it never looks inside the
// group part of the lane result or the share terms, so one bit stands for each other field.
package mrg_dec_proof_pkg;

  import mrg_pkg::*;

  typedef struct packed {
    ord_kind_e            kind;
    logic [LaneWidth-1:0] lane;
    logic                 sell;
    logic                 session;
    logic                 account;
    logic                 instrument;
    logic                 price;
    logic                 qty;
    logic                 id;
    logic                 time_ns;
  } short_iss_t;

  typedef struct packed {
    logic [ReasonWidth-1:0] reason;
    logic                   notional;
    logic                   unit_notional;
    logic                   tick;
  } short_res_t;

  typedef struct packed {logic [1:0] tag;} short_grp_t;

  typedef struct packed {logic [1:0] tag;} short_pos_t;

endpackage

module mrg_dec_proof_unit
  import mrg_pkg::*;
#(
    parameter mrg_cfg_t CFG = CFG_SMALL,
    parameter type iss_t = ord_iss_t,
    parameter type res_t = lane_res_t,
    parameter type grp_t = grp_lane_t,
    parameter type pos_t = pos_lane_t,
    parameter int unsigned ResultWidth = 1,
    localparam int unsigned L = CFG.ord_lanes
) (
    input logic clk,
    input logic reset_n,

    input logic [ReasonWidth-1:0] oid_reason_i,
    input logic [ReasonWidth-1:0] thr_reason_i,
    input logic [ReasonWidth-1:0] expo_reason_i,
    input logic [ReasonWidth-1:0] leg_reason_i,
    input logic [ReasonWidth-1:0] pos_reason_i,

    input  logic      [L-1:0]           msg_valid_i,
    input  ord_msg_t  [L-1:0]           msg_i,
    input  logic      [L-1:0]           res_valid_i,
    input  res_t      [L-1:0]           res_i,
    input  logic      [L-1:0]           unit_valid_i,
    input  leg_unit_t [L-1:0]           unit_i,
    input  logic      [L-1:0]           bank_i,
    input  grp_t      [L-1:0]           grp_i,
    input  logic      [L-1:0]           pos_valid_i,
    input  pos_t      [L-1:0]           pos_i,
    input  logic      [L-1:0]           ord_tready_i,
    input  logic      [L-1:0]           rej_tready_i,
    output logic      [ResultWidth-1:0] result_o
);

  logic [L-1:0]      unit_take;
  logic [L-1:0][1:0] unit_wait_q;

  logic                                iss_valid;
  iss_t                                iss;
  grp_iss_t                            grp_iss;
  logic                                iss_lane_valid;
  res_t                                iss_lane;
  grp_t                                iss_grp_lane;
  logic                                iss_pos_valid;
  pos_t                                iss_pos;
  logic                                commit_valid;
  logic                                commit_accept;
  logic        [L-1:0]                 credit_ok;
  logic        [L-1:0]                 ord_tvalid;
  logic        [L-1:0][BeatWidth-1:0]  ord_tdata;
  logic        [L-1:0][          7:0]  ord_tkeep;
  logic        [L-1:0]                 ord_tlast;
  logic        [L-1:0]                 rej_tvalid;
  logic        [L-1:0][BeatWidth-1:0]  rej_tdata;
  logic        [L-1:0][          7:0]  rej_tkeep;
  logic        [L-1:0]                 rej_tlast;
  logic                                cnt_valid;
  logic        [ReasonWidth-1:0]       cnt_reason;
  cnt_grp_ev_t                         cnt_grp;

  // Pass a unit as the lane part does, at most once every four cycles per lane. mrg_leg_lane
  // asserts that the arrivals of a lane, which include its units, are four cycles apart.
  for (genvar lane = 0; lane < L; lane++) begin : g_lane
    assign unit_take[lane] = unit_valid_i[lane] && unit_wait_q[lane] == '0;
  end

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      unit_wait_q <= '0;
    end else begin
      for (int lane = 0; lane < L; lane++) begin
        unit_wait_q[lane] <= unit_take[lane] ? 2'd3 :
            unit_wait_q[lane] - 2'(unit_wait_q[lane] != '0);
      end
    end
  end

  mrg_dec #(
      .CFG      (CFG),
      .msg_t    (ord_msg_t),
      .res_t    (res_t),
      .iss_t    (iss_t),
      .unit_t   (leg_unit_t),
      .grp_t    (grp_t),
      .giss_t   (grp_iss_t),
      .cnt_grp_t(cnt_grp_ev_t),
      .pos_t    (pos_t)
  ) u_dec (
      .clk             (clk),
      .rst_n           (reset_n),
      .msg_valid_i     (msg_valid_i),
      .msg_i           (msg_i),
      .lane_res_valid_i(res_valid_i),
      .lane_res_i      (res_i),
      .unit_valid_i    (unit_take),
      .unit_i          (unit_i),
      .unit_bank_i     (bank_i),
      .grp_lane_i      (grp_i),
      .pos_valid_i     (pos_valid_i),
      .pos_i           (pos_i),
      .stp_i           ('0),
      .iss_valid_o     (iss_valid),
      .iss_o           (iss),
      .grp_iss_o       (grp_iss),
      .iss_lane_valid_o(iss_lane_valid),
      .iss_lane_o      (iss_lane),
      .iss_grp_lane_o  (iss_grp_lane),
      .iss_pos_valid_o (iss_pos_valid),
      .iss_pos_o       (iss_pos),
      .iss_stp_o       (),
      .oid_reason_i    (oid_reason_i),
      .thr_reason_i    (thr_reason_i),
      .expo_reason_i   (expo_reason_i),
      .leg_reason_i    (leg_reason_i),
      .pos_reason_i    (pos_reason_i),
      .stp_reason_i    ('0),
      .commit_valid_o  (commit_valid),
      .commit_accept_o (commit_accept),
      .credit_ok_o     (credit_ok),
      .ord_out_tvalid  (ord_tvalid),
      .ord_out_tready  (ord_tready_i),
      .ord_out_tdata   (ord_tdata),
      .ord_out_tkeep   (ord_tkeep),
      .ord_out_tlast   (ord_tlast),
      .rej_out_tvalid  (rej_tvalid),
      .rej_out_tready  (rej_tready_i),
      .rej_out_tdata   (rej_tdata),
      .rej_out_tkeep   (rej_tkeep),
      .rej_out_tlast   (rej_tlast),
      .cnt_valid_o     (cnt_valid),
      .cnt_reason_o    (cnt_reason),
      .cnt_grp_o       (cnt_grp)
  );

  // Show each record only with its valid flag. The leg, open-order, throttle and exposure
  // units and the counters carry each record beside its flag and act on it only when the flag
  // is set, so a record without its flag reaches no port of the block.
  //
  // Show the pad line's input in place of the egress streams and credit. Below the pad line
  // both designs hold the same logic, fed only by the pad line, the messages and the ready
  // inputs, so equal inputs there give equal streams and credit. The result is registered, so
  // that no flag becomes a cut point of its own in the proof.
  logic [ResultWidth-1:0] result;

  assign result = {
    iss_valid,
    iss_valid ? {iss, grp_iss} : '0,
    iss_lane_valid,
    iss_lane_valid ? {iss_lane, iss_grp_lane} : '0,
    iss_pos_valid,
    iss_pos_valid ? iss_pos : '0,
    commit_valid,
    commit_accept,
    cnt_valid,
    cnt_valid ? {cnt_reason, cnt_grp} : '0,
    u_dec.pad_insert,
    (u_dec.pad_insert != '0) ? {u_dec.pad_entry, u_dec.commit_outcome} : '0
  };

  always_ff @(posedge clk) result_o <= result;

endmodule

module mrg_dec_proof
  import mrg_pkg::*;
  import mrg_dec_proof_pkg::*;
#(
    localparam int unsigned NarrowWidth = result_width(1),
    localparam int unsigned WideWidth = result_width(4)
) (
    input logic clk,
    input logic rst_n,

    input logic [ReasonWidth-1:0] oid_reason_i,
    input logic [ReasonWidth-1:0] thr_reason_i,
    input logic [ReasonWidth-1:0] expo_reason_i,
    input logic [ReasonWidth-1:0] leg_reason_i,
    input logic [ReasonWidth-1:0] pos_reason_i,

    input  logic       [0:0]             narrow_msg_valid_i,
    input  ord_msg_t   [0:0]             narrow_msg_i,
    input  logic       [0:0]             narrow_res_valid_i,
    input  short_res_t [0:0]             narrow_res_i,
    input  logic       [0:0]             narrow_unit_valid_i,
    input  leg_unit_t  [0:0]             narrow_unit_i,
    input  logic       [0:0]             narrow_bank_i,
    input  short_grp_t [0:0]             narrow_grp_i,
    input  logic       [0:0]             narrow_pos_valid_i,
    input  short_pos_t [0:0]             narrow_pos_i,
    input  logic       [0:0]             narrow_ord_tready_i,
    input  logic       [0:0]             narrow_rej_tready_i,
    output logic       [NarrowWidth-1:0] narrow_o,

    input  logic       [3:0]           wide_msg_valid_i,
    input  ord_msg_t   [3:0]           wide_msg_i,
    input  logic       [3:0]           wide_res_valid_i,
    input  short_res_t [3:0]           wide_res_i,
    input  logic       [3:0]           wide_unit_valid_i,
    input  leg_unit_t  [3:0]           wide_unit_i,
    input  logic       [3:0]           wide_bank_i,
    input  short_grp_t [3:0]           wide_grp_i,
    input  logic       [3:0]           wide_pos_valid_i,
    input  short_pos_t [3:0]           wide_pos_i,
    input  logic       [3:0]           wide_ord_tready_i,
    input  logic       [3:0]           wide_rej_tready_i,
    output logic       [WideWidth-1:0] wide_o
);

  // Width of the result of one unit with a given lane count. The pad entry and the raw slot of
  // mrg_dec take three bits each.
  function automatic int unsigned result_width(input int unsigned lanes);
    return 1 + $bits(short_iss_t) + $bits(grp_iss_t) + 1 + $bits(short_res_t) +
        $bits(short_grp_t) + 1 + $bits(short_pos_t) + 2 + 1 + ReasonWidth + $bits(cnt_grp_ev_t) +
        lanes + 3 + 1 + ReasonWidth + 3 + LegCountWidth;
  endfunction

  logic started = 1'b0;
  logic reset_n;

  // Hold the reset in the first cycle, so that both designs start from their reset state
  always_ff @(posedge clk) started <= 1'b1;

  assign reset_n = rst_n && started;

  // One unit as in the small build, one as in the large build
  mrg_dec_proof_unit #(
      .CFG(CFG_SMALL),
      .iss_t(short_iss_t),
      .res_t(short_res_t),
      .grp_t(short_grp_t),
      .pos_t(short_pos_t),
      .ResultWidth(NarrowWidth)
  ) u_narrow (
      .clk          (clk),
      .reset_n      (reset_n),
      .oid_reason_i (oid_reason_i),
      .thr_reason_i (thr_reason_i),
      .expo_reason_i(expo_reason_i),
      .leg_reason_i (leg_reason_i),
      .pos_reason_i (pos_reason_i),
      .msg_valid_i  (narrow_msg_valid_i),
      .msg_i        (narrow_msg_i),
      .res_valid_i  (narrow_res_valid_i),
      .res_i        (narrow_res_i),
      .unit_valid_i (narrow_unit_valid_i),
      .unit_i       (narrow_unit_i),
      .bank_i       (narrow_bank_i),
      .grp_i        (narrow_grp_i),
      .pos_valid_i  (narrow_pos_valid_i),
      .pos_i        (narrow_pos_i),
      .ord_tready_i (narrow_ord_tready_i),
      .rej_tready_i (narrow_rej_tready_i),
      .result_o     (narrow_o)
  );

  mrg_dec_proof_unit #(
      .CFG(CFG_LARGE),
      .iss_t(short_iss_t),
      .res_t(short_res_t),
      .grp_t(short_grp_t),
      .pos_t(short_pos_t),
      .ResultWidth(WideWidth)
  ) u_wide (
      .clk          (clk),
      .reset_n      (reset_n),
      .oid_reason_i (oid_reason_i),
      .thr_reason_i (thr_reason_i),
      .expo_reason_i(expo_reason_i),
      .leg_reason_i (leg_reason_i),
      .pos_reason_i (pos_reason_i),
      .msg_valid_i  (wide_msg_valid_i),
      .msg_i        (wide_msg_i),
      .res_valid_i  (wide_res_valid_i),
      .res_i        (wide_res_i),
      .unit_valid_i (wide_unit_valid_i),
      .unit_i       (wide_unit_i),
      .bank_i       (wide_bank_i),
      .grp_i        (wide_grp_i),
      .pos_valid_i  (wide_pos_valid_i),
      .pos_i        (wide_pos_i),
      .ord_tready_i (wide_ord_tready_i),
      .rej_tready_i (wide_rej_tready_i),
      .result_o     (wide_o)
  );

endmodule
