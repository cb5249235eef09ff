// Group report evaluation proof wrapper

module mrg_oid_eval_proof
  import mrg_pkg::*;
  import mrg_oid_pkg::*;
(
    input  oid_view_t                view_i,
    input  leg_rpt_rsp_t             record_i,
    input  oid_sets_t                sets_i,
    input  logic                     valid_i,
    input  rpt_type_e                rtype_i,
    input  ord_kind_e                rej_kind_i,
    input  logic [   PriceWidth-1:0] price_i,
    input  logic [     QtyWidth-1:0] qty_i,
    input  logic [  RptLegWidth-1:0] leg_i,
    output oid_report_res_t          res_o
);

  assign res_o = oid_group_report_eval(view_i, record_i, sets_i, valid_i, rtype_i, rej_kind_i,
                                       price_i, qty_i, leg_i);

endmodule
