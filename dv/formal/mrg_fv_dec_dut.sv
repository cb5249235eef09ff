// Decision unit under proof

module mrg_fv_dec_dut
  import mrg_pkg::*;
  import mrg_fv_pkg::*;
#(
    localparam mrg_cfg_t CFG = FvDecCfg,
    localparam int unsigned L = CFG.ord_lanes,
    localparam int unsigned CountWidth = 4
) (
    input logic clk,
    input logic rst_n,

    input logic      [L-1:0] msg_valid_i,
    input ord_msg_t  [L-1:0] msg_i,
    input logic      [L-1:0] lane_res_valid_i,
    input lane_res_t [L-1:0] lane_res_i,

    output logic      iss_valid_o,
    output ord_iss_t  iss_o,
    output logic      iss_lane_valid_o,
    output lane_res_t iss_lane_o,

    input  logic [ReasonWidth-1:0] oid_reason_i,
    input  logic [ReasonWidth-1:0] thr_reason_i,
    input  logic [ReasonWidth-1:0] expo_reason_i,
    output logic                   commit_valid_o,
    output logic                   commit_accept_o,
    output logic                   cnt_valid_o,
    output logic [ReasonWidth-1:0] cnt_reason_o,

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

    // Egress push and buffer state
    output logic [L-1:0]                 push_valid_o,
    output logic [L-1:0]                 push_accept_o,
    output logic [L-1:0][  MsgWidth-1:0] push_data_o,
    output logic [L-1:0][CountWidth-1:0] flight_o,
    output logic [L-1:0][CountWidth-1:0] ord_count_o,
    output logic [L-1:0][CountWidth-1:0] rej_count_o,

    // Input of each egress buffer, accepted first
    output logic [L-1:0][1:0]               egress_push_o,
    output logic [L-1:0][1:0][MsgWidth-1:0] egress_data_o
);

  // Single messages only: every message is a unit of one outcome, with no group
  leg_unit_t [L-1:0] unit;

  always_comb begin
    for (int lane = 0; lane < L; lane++) begin
      unit[lane] = '0;
      unit[lane].outcomes = LegCountWidth'(1);
    end
  end

  mrg_dec #(
      .CFG  (CFG),
      .msg_t(ord_msg_t),
      .res_t(lane_res_t),
      .iss_t(ord_iss_t)
  ) u_dec (
      .clk             (clk),
      .rst_n           (rst_n),
      .msg_valid_i     (msg_valid_i),
      .msg_i           (msg_i),
      .lane_res_valid_i(lane_res_valid_i),
      .lane_res_i      (lane_res_i),
      .unit_valid_i    (msg_valid_i),
      .unit_i          (unit),
      .unit_bank_i     ('0),
      .grp_lane_i      ('0),
      .pos_valid_i     ('0),
      .pos_i           ('0),
      .iss_valid_o     (iss_valid_o),
      .iss_o           (iss_o),
      .grp_iss_o       (),
      .iss_lane_valid_o(iss_lane_valid_o),
      .iss_lane_o      (iss_lane_o),
      .iss_grp_lane_o  (),
      .stp_i           ('0),
      .iss_pos_valid_o (),
      .iss_pos_o       (),
      .iss_stp_o       (),
      .oid_reason_i    (oid_reason_i),
      .thr_reason_i    (thr_reason_i),
      .expo_reason_i   (expo_reason_i),
      .leg_reason_i    ('0),
      .pos_reason_i    ('0),
      .stp_reason_i    ('0),
      .commit_valid_o  (commit_valid_o),
      .commit_accept_o (commit_accept_o),
      .credit_ok_o     (credit_ok_o),
      .ord_out_tvalid  (ord_out_tvalid),
      .ord_out_tready  (ord_out_tready),
      .ord_out_tdata   (ord_out_tdata),
      .ord_out_tkeep   (ord_out_tkeep),
      .ord_out_tlast   (ord_out_tlast),
      .rej_out_tvalid  (rej_out_tvalid),
      .rej_out_tready  (rej_out_tready),
      .rej_out_tdata   (rej_out_tdata),
      .rej_out_tkeep   (rej_out_tkeep),
      .rej_out_tlast   (rej_out_tlast),
      .cnt_valid_o     (cnt_valid_o),
      .cnt_reason_o    (cnt_reason_o),
      .cnt_grp_o       ()
  );

  // Bring out the push and the buffer counts
  for (genvar lane = 0; lane < L; lane++) begin : g_lane
    assign push_valid_o[lane]     = u_dec.push_valid_q[lane];
    assign push_accept_o[lane]    = u_dec.push_accept_q[lane];
    assign push_data_o[lane]      = u_dec.push_data[lane];
    assign flight_o[lane]         = u_dec.flight_q[lane];
    assign ord_count_o[lane]      = u_dec.g_lane[lane].u_ord_egress.u_fifo.count_q;
    assign rej_count_o[lane]      = u_dec.g_lane[lane].u_rej_egress.u_fifo.count_q;

    assign egress_push_o[lane][0] = u_dec.g_lane[lane].u_ord_egress.push_valid_i;
    assign egress_data_o[lane][0] = u_dec.g_lane[lane].u_ord_egress.push_data_i;
    assign egress_push_o[lane][1] = u_dec.g_lane[lane].u_rej_egress.push_valid_i;
    assign egress_data_o[lane][1] = u_dec.g_lane[lane].u_rej_egress.push_data_i;
  end

endmodule
