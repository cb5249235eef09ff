// Configuration staging proof wrapper

module mrg_cfg_stage_proof
  import mrg_pkg::*;
  import mrg_cfg_pkg::*;
#(
    // Small build with two classes, because the request depends on no class
    localparam mrg_cfg_t CFG = '{
        ord_lanes: 1,
        rpt_lanes: 1,
        md_lanes: 1,
        instruments: 2048,
        accounts: 64,
        open_orders: 8192,
        oid_sets: 1024,
        sessions: 16,
        classes: 2,
        leg_records: 1024,
        securities: 512,
        stp_groups: 4
    }
) (
    input logic clk,
    input logic rst_n,

    input logic               wr_valid_i,
    input logic        [15:0] wr_addr_i,
    input logic        [31:0] wr_data_i,
    input logic               commit_i,
    input commit_kind_e       commit_kind_i,

    output cfg_staged_t                         staged_o,
    output logic                                ins_wr_valid_o,
    output instr_wr_t                           ins_wr_o,
    output logic                                acct_wr_valid_o,
    output acct_wr_t                            acct_wr_o,
    output logic                                sess_wr_valid_o,
    output sess_wr_t                            sess_wr_o,
    output logic                                sec_wr_valid_o,
    output sec_wr_t                             sec_wr_o,
    output class_rec_t [     CFG.classes-1:0]   class_tab_o,
    output logic                                sweep_trigger_o,
    output logic                                kill_reg_o,
    output logic       [ LegTimeoutWidth-1:0]   leg_timeout_o,
    output logic       [$bits(pos_snap_req_t):0] snap_result_o
);

  logic          started = 1'b0;
  logic          reset_n;
  logic          snap_valid;
  pos_snap_req_t snap;

  // Hold the reset in the first cycle, so that both designs start from their reset state
  always_ff @(posedge clk) started <= 1'b1;

  assign reset_n = rst_n && started;

  mrg_cfg_stage #(
      .CFG(CFG)
  ) u_stage (
      .clk            (clk),
      .rst_n          (reset_n),
      .wr_valid_i     (wr_valid_i),
      .wr_addr_i      (wr_addr_i),
      .wr_data_i      (wr_data_i),
      .commit_i       (commit_i),
      .commit_kind_i  (commit_kind_i),
      .staged_o       (staged_o),
      .ins_wr_valid_o (ins_wr_valid_o),
      .ins_wr_o       (ins_wr_o),
      .acct_wr_valid_o(acct_wr_valid_o),
      .acct_wr_o      (acct_wr_o),
      .sess_wr_valid_o(sess_wr_valid_o),
      .sess_wr_o      (sess_wr_o),
      .sec_wr_valid_o (sec_wr_valid_o),
      .sec_wr_o       (sec_wr_o),
      .snap_valid_o   (snap_valid),
      .snap_o         (snap),
      .stp_snap_valid_o(),
      .stp_snap_o     (),
      .class_tab_o    (class_tab_o),
      .sweep_trigger_o(sweep_trigger_o),
      .kill_reg_o     (kill_reg_o),
      .leg_timeout_o  (leg_timeout_o)
  );

  // Show the share read request only with its valid flag, as mrg_pos takes it. The result is
  // registered, so that the flag does not become a cut point of its own in the proof.
  always_ff @(posedge clk) begin
    snap_result_o <= {snap_valid, snap_valid ? snap : '0};
  end

endmodule
