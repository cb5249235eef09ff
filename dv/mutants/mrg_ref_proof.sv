// Reference table proof wrapper

module mrg_ref_proof
  import mrg_pkg::*;
#(
    // Two instruments and two securities, the fewest the tables accept. The forward flag and
    // its output select are the same at any table size.
    localparam mrg_cfg_t CFG = '{
        ord_lanes: 1,
        rpt_lanes: 1,
        md_lanes: 1,
        instruments: 2,
        accounts: 64,
        open_orders: 8192,
        oid_sets: 1024,
        sessions: 16,
        classes: 16,
        leg_records: 1024,
        securities: 2,
        stp_groups: 4
    }
) (
    input logic clk,
    input logic rst_n,

    input logic      ins_wr_valid_i,
    input instr_wr_t ins_wr_i,
    input logic      band_wr_valid_i,
    input band_wr_t  band_wr_i,
    input logic      plan_wr_valid_i,
    input plan_wr_t  plan_wr_i,
    input logic      sec_wr_valid_i,
    input sec_wr_t   sec_wr_i,

    input logic     rd_valid_i,
    input ref_req_t rd_req_i,

    input logic                  rpt_ins_rd_valid_i,
    input logic [InstrWidth-1:0] rpt_ins_rd_instrument_i,

    input logic                  cls_rd_valid_i,
    input logic [InstrWidth-1:0] cls_rd_instrument_i,

    output logic                  init_done_o,
    output ref_rsp_t              rd_rsp_o,
    output sec_lim_t              sec_rsp_o,
    output ins_rpt_t              rpt_ins_o,
    output logic [ClassWidth:0]   class_result_o
);

  logic                  started = 1'b0;
  logic                  reset_n;
  logic                  class_taken_q;
  logic [ClassWidth-1:0] class_read;

  // Hold the reset in the first cycle, so that both designs start from their reset state
  always_ff @(posedge clk) started <= 1'b1;

  assign reset_n = rst_n && started;

  mrg_ref #(
      .CFG(CFG)
  ) u_ref (
      .clk                    (clk),
      .rst_n                  (reset_n),
      .init_done_o            (init_done_o),
      .ins_wr_valid_i         (ins_wr_valid_i),
      .ins_wr_i               (ins_wr_i),
      .band_wr_valid_i        (band_wr_valid_i),
      .band_wr_i              (band_wr_i),
      .plan_wr_valid_i        (plan_wr_valid_i),
      .plan_wr_i              (plan_wr_i),
      .sec_wr_valid_i         (sec_wr_valid_i),
      .sec_wr_i               (sec_wr_i),
      .rd_valid_i             (rd_valid_i),
      .rd_req_i               (rd_req_i),
      .rd_rsp_o               (rd_rsp_o),
      .sec_rsp_o              (sec_rsp_o),
      .rpt_ins_rd_valid_i     (rpt_ins_rd_valid_i),
      .rpt_ins_rd_instrument_i(rpt_ins_rd_instrument_i),
      .rpt_ins_o              (rpt_ins_o),
      .cls_rd_valid_i         (cls_rd_valid_i),
      .cls_rd_instrument_i    (cls_rd_instrument_i),
      .cls_rd_class_o         (class_read)
  );

  // Mark the cycle after a class read, as valid1_q of mrg_vol_state does
  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) class_taken_q <= 1'b0;
    else class_taken_q <= cls_rd_valid_i;
  end

  // Show the class only in that cycle, registered as params2_q of mrg_vol_state takes it
  always_ff @(posedge clk) begin
    class_result_o <= {class_taken_q, class_taken_q ? class_read : '0};
  end

endmodule
