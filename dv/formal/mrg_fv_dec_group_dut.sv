// Decision unit under proof with groups

module mrg_fv_dec_group_dut
  import mrg_pkg::*;
  import mrg_fv_pkg::*;
#(
    localparam mrg_cfg_t CFG = FvDecCfg,
    localparam int unsigned L = CFG.ord_lanes,
    localparam int unsigned CountWidth = 4,
    localparam int unsigned SlotCount = 8,
    localparam int unsigned SlotWidth = 3,
    localparam int unsigned PadStages = 6
) (
    input logic clk,
    input logic rst_n,

    input logic      [L-1:0] msg_valid_i,
    input ord_msg_t  [L-1:0] msg_i,
    input logic      [L-1:0] lane_res_valid_i,
    input lane_res_t [L-1:0] lane_res_i,

    // Units from the lane parts, with the group part of the lane result
    input logic      [L-1:0] unit_valid_i,
    input leg_unit_t [L-1:0] unit_i,
    input logic      [L-1:0] unit_bank_i,
    input grp_lane_t [L-1:0] grp_lane_i,

    output logic      iss_valid_o,
    output ord_iss_t  iss_o,
    output grp_iss_t  grp_iss_o,
    output logic      iss_lane_valid_o,
    output lane_res_t iss_lane_o,
    output grp_lane_t iss_grp_lane_o,

    input  logic [ReasonWidth-1:0] oid_reason_i,
    input  logic [ReasonWidth-1:0] thr_reason_i,
    input  logic [ReasonWidth-1:0] expo_reason_i,
    input  logic [ReasonWidth-1:0] leg_reason_i,
    output logic                   commit_valid_o,
    output logic                   commit_accept_o,
    output logic                   cnt_valid_o,
    output logic [ReasonWidth-1:0] cnt_reason_o,
    output cnt_grp_ev_t            cnt_grp_o,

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
    output logic [L-1:0][1:0][MsgWidth-1:0] egress_data_o,

    // Units between issue and commit
    output logic [CommitOffset:0]                      track_valid_o,
    output logic [CommitOffset:0][              1:0]   track_lane_o,
    output logic [CommitOffset:0][    SlotWidth-1:0]   track_slot_o,
    output logic [CommitOffset:0][              1:0]   track_wait_o,
    output logic [CommitOffset:0][  ReasonWidth-1:0]   track_reason_o,
    output logic [CommitOffset:0][LegCountWidth-1:0]   track_outcomes_o,
    output logic [CommitOffset:0][              2:0]   track_flags_o,
    output logic                                       commit_pass_o,

    // Outcomes on the pad line and in the release counter
    output logic [L-1:0][    PadStages-1:0]                   pad_valid_o,
    output logic [L-1:0][    PadStages-1:0]                   pad_accept_o,
    output logic [L-1:0][    PadStages-1:0][ReasonWidth-1:0]  pad_reason_o,
    output logic [L-1:0][    PadStages-1:0][  SlotWidth-1:0]  pad_slot_o,
    output logic [L-1:0][    PadStages-1:0][LegCountWidth-1:0] pad_outcomes_o,
    output logic [L-1:0][LegCountWidth-1:0]            release_left_o,
    output logic [L-1:0][              1:0]            release_wait_o,
    output logic [L-1:0][    SlotWidth-1:0]            release_slot_o,
    output logic [L-1:0]                               release_accept_o,
    output logic [L-1:0][  ReasonWidth-1:0]            release_reason_o,
    output logic [L-1:0][ SlotWidth-1:0]               write_slot_o,
    output logic [L-1:0][ SlotCount-1:0][MsgWidth-1:0] raw_word_o
);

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
      .unit_valid_i    (unit_valid_i),
      .unit_i          (unit_i),
      .unit_bank_i     (unit_bank_i),
      .grp_lane_i      (grp_lane_i),
      .pos_valid_i     ('0),
      .pos_i           ('0),
      .iss_valid_o     (iss_valid_o),
      .iss_o           (iss_o),
      .grp_iss_o       (grp_iss_o),
      .iss_lane_valid_o(iss_lane_valid_o),
      .iss_lane_o      (iss_lane_o),
      .iss_grp_lane_o  (iss_grp_lane_o),
      .stp_i           ('0),
      .iss_pos_valid_o (),
      .iss_pos_o       (),
      .iss_stp_o       (),
      .oid_reason_i    (oid_reason_i),
      .thr_reason_i    (thr_reason_i),
      .expo_reason_i   (expo_reason_i),
      .leg_reason_i    (leg_reason_i),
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
      .cnt_grp_o       (cnt_grp_o)
  );

  // Bring out the issue-to-commit record
  assign track_valid_o = u_dec.track_valid_q;
  assign commit_pass_o = u_dec.commit_pass_q;
  for (genvar stage = 0; stage <= CommitOffset; stage++) begin : g_track
    assign track_lane_o[stage]     = 2'(u_dec.track_q[stage].lane);
    assign track_slot_o[stage]     = u_dec.track_q[stage].slot;
    assign track_wait_o[stage]     = u_dec.track_q[stage].wait_cycles;
    assign track_reason_o[stage]   = u_dec.track_q[stage].reason;
    assign track_outcomes_o[stage] = u_dec.track_q[stage].outcomes;
    assign track_flags_o[stage]    = {u_dec.track_q[stage].group, u_dec.track_q[stage].broken,
                                      u_dec.track_q[stage].timeout};
  end

  // Bring out the push, the buffer counts and the raw buffer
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

    for (genvar stage = 0; stage < PadStages; stage++) begin : g_pad
      assign pad_valid_o[lane][stage]    = u_dec.pad_valid_q[lane][stage];
      assign pad_accept_o[lane][stage]   = u_dec.pad_q[lane][stage].accept;
      assign pad_reason_o[lane][stage]   = u_dec.pad_q[lane][stage].reason;
      assign pad_slot_o[lane][stage]     = u_dec.pad_q[lane][stage].slot;
      assign pad_outcomes_o[lane][stage] = u_dec.pad_q[lane][stage].outcomes;
    end
    assign release_slot_o[lane]   = u_dec.g_lane[lane].rel_slot_q;
    assign release_accept_o[lane] = u_dec.g_lane[lane].rel_accept_q;
    assign release_reason_o[lane] = u_dec.g_lane[lane].rel_reason_q;
    assign release_left_o[lane]   = u_dec.g_lane[lane].rel_left_q;
    assign release_wait_o[lane]   = u_dec.g_lane[lane].rel_wait_q;
    assign write_slot_o[lane]     = u_dec.write_slot_q[lane];
    for (genvar slot = 0; slot < SlotCount; slot++) begin : g_slot
      assign raw_word_o[lane][slot] = u_dec.g_lane[lane].u_raw.g_flops.words[slot];
    end
  end

endmodule
