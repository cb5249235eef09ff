// Decision unit proof wrapper with short records

// Both units carry the short records of mrg_dec_proof_pkg. mrg_dec reads only the kind of the
// issue record and the reason of the lane result, and it never looks inside the group part of
// the lane result or the share terms, so a short record passes every field the unit decides on.
module mrg_dec_short_proof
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

  // Width of the result of one unit with a given lane count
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
