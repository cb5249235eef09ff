// Report receiver proof wrapper

module mrg_exec_rx_proof
  import mrg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                   init_done_i,
    input  logic                   s_tvalid_i,
    output logic                   s_tready_o,
    input  logic [BeatWidth-1:0]   s_tdata_i,
    input  logic [BeatWidth/8-1:0] s_tkeep_i,
    input  logic                   s_tlast_i,

    output logic [$bits(rpt_iss_t)+RptLegWidth+1:0] result_o
);

  logic                   started = 1'b0;
  logic                   reset_n;
  logic                   msg_valid;
  logic                   malformed;
  rpt_iss_t               msg;
  logic [RptLegWidth-1:0] leg;

  // Hold the reset in the first cycle, so that both designs start from their reset state
  always_ff @(posedge clk) started <= 1'b1;

  assign reset_n = rst_n && started;

  mrg_exec_rx #(
      .rpt_t(rpt_iss_t)
  ) u_rx (
      .clk        (clk),
      .rst_n      (reset_n),
      .init_done_i(init_done_i),
      .s_tvalid_i (s_tvalid_i),
      .s_tready_o (s_tready_o),
      .s_tdata_i  (s_tdata_i),
      .s_tkeep_i  (s_tkeep_i),
      .s_tlast_i  (s_tlast_i),
      .msg_valid_o(msg_valid),
      .msg_o      (msg),
      .leg_o      (leg),
      .malformed_o(malformed)
  );

  // Show the report only with its valid flag, as the merge takes it. The result is registered,
  // so that the flag does not become a cut point of its own in the proof.
  always_ff @(posedge clk) begin
    result_o <= {msg_valid, malformed, msg_valid ? {msg, leg} : '0};
  end

endmodule
