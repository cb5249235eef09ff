// Open-order table under proof

module mrg_fv_oid_dut
  import mrg_pkg::*;
  import mrg_oid_pkg::*;
  import mrg_fv_pkg::*;
  import mrg_fv_oid_pkg::*;
#(
    localparam mrg_cfg_t CFG = FvExpoCfg,
    localparam int unsigned Sets = CFG.oid_sets
) (
    input logic clk,
    input logic rst_n,

    output logic init_done_o,

    // Order stream, as the decision unit presents it
    input  logic                        iss_valid_i,
    input  ord_iss_t                    iss_i,
    input  logic                        iss_lane_valid_i,
    input  lane_res_t                   iss_lane_i,
    output logic      [ReasonWidth-1:0] reason_o,
    input  logic                        commit_valid_i,
    input  logic                        commit_accept_i,

    // Merged execution reports
    input logic     rpt_valid_i,
    input rpt_iss_t rpt_i,

    // Open-order table
    output oid_order_t   [Sets-1:0][OidSlots-1:0] order_o,
    output oid_request_t [Sets-1:0][OidSlots-1:0] request_o,
    output oid_report_t  [Sets-1:0][OidSlots-1:0] report_o,

    // Lookup pipelines and commit stage
    output fv_oid_state_t oid_state_o
);

  logic         look_valid;
  oid_look_t    look;
  logic         rpt_res_valid;
  oid_rpt_res_t rpt_res;

  // Single orders only: the group and leg ports are tied off, and every order records
  // security 0
  mrg_oid #(
      .CFG      (CFG),
      .iss_t    (ord_iss_t),
      .lane_t   (lane_res_t),
      .look_t   (oid_look_t),
      .rpt_t    (rpt_iss_t),
      .rpt_res_t(oid_rpt_res_t)
  ) u_oid (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done_o     (init_done_o),
      .iss_valid_i     (iss_valid_i),
      .iss_i           (iss_i),
      .iss_lane_valid_i(iss_lane_valid_i),
      .iss_lane_i      (iss_lane_i),
      .iss_pos_valid_i (1'b0),
      .iss_pos_i       ('0),
      .look_valid_o    (look_valid),
      .look_o          (look),
      .reason_o        (reason_o),
      .commit_valid_i  (commit_valid_i),
      .commit_accept_i (commit_accept_i),
      .rpt_valid_i     (rpt_valid_i),
      .rpt_i           (rpt_i),
      .rpt_res_valid_o (rpt_res_valid),
      .rpt_res_o       (rpt_res),
      .grp_iss_i       ('0),
      .leg_alloc_i     ('0),
      .leg_order_i     ('0),
      .rpt_leg_i       ('0),
      .leg_req_valid_o (),
      .leg_req_o       (),
      .leg_rsp_i       ('0),
      .leg_wr_o        (),
      .grp_res_o       (),
      .stp_commit_i    ('0),
      .stp_rel_valid_o (),
      .stp_rel_o       ()
  );

  // Bring out the table
  for (genvar slot = 0; slot < OidSlots; slot++) begin : g_slot
    for (genvar set = 0; set < Sets; set++) begin : g_set
      assign order_o[set][slot] = u_oid.u_table.order_unpack(
          u_oid.u_table.g_slot[slot].u_order.g_flops.words[set]
      );
      assign request_o[set][slot] = u_oid.u_table.request_unpack(
          u_oid.u_table.g_slot[slot].u_request.g_flops.words[set]
      );
      assign report_o[set][slot] = u_oid.u_table.g_slot[slot].u_report.g_flops.words[set];
    end
  end

`include "mrg_fv_oid_probe.svh"

endmodule
