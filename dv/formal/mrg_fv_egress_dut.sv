// Egress buffer under proof

module mrg_fv_egress_dut
  import mrg_pkg::*;
#(
    localparam int unsigned Depth = 8,
    localparam int unsigned CountWidth = $clog2(Depth + 1),
    localparam int unsigned PtrWidth = $clog2(Depth),
    localparam int unsigned BeatIndexWidth = $clog2(MsgBeats)
) (
    input logic clk,
    input logic rst_n,

    input  logic                  push_valid_i,
    input  logic [  MsgWidth-1:0] push_data_i,
    output logic [CountWidth-1:0] free_o,

    output logic                   m_tvalid,
    input  logic                   m_tready,
    output logic [  BeatWidth-1:0] m_tdata,
    output logic [BeatWidth/8-1:0] m_tkeep,
    output logic                   m_tlast,

    // Buffer and sender state
    output logic [         Depth-1:0][MsgWidth-1:0] entry_o,
    output logic [      PtrWidth-1:0]               rd_ptr_o,
    output logic [      PtrWidth-1:0]               wr_ptr_o,
    output logic [    CountWidth-1:0]               count_o,
    output logic                                    send_valid_o,
    output logic [BeatIndexWidth-1:0]               send_beat_o,
    output logic [      MsgWidth-1:0]               send_data_o
);

  mrg_dec_egress #(
      .DEPTH(Depth)
  ) u_egress (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(push_valid_i),
      .push_data_i (push_data_i),
      .free_o      (free_o),
      .m_tvalid    (m_tvalid),
      .m_tready    (m_tready),
      .m_tdata     (m_tdata),
      .m_tkeep     (m_tkeep),
      .m_tlast     (m_tlast)
  );

  // Bring out the buffer and the sender
  for (genvar entry = 0; entry < Depth; entry++) begin : g_entry
    assign entry_o[entry] = u_egress.u_fifo.entries[entry];
  end

  assign rd_ptr_o     = u_egress.u_fifo.rd_ptr_q;
  assign wr_ptr_o     = u_egress.u_fifo.wr_ptr_q;
  assign count_o      = u_egress.u_fifo.count_q;
  assign send_valid_o = u_egress.send_valid_q;
  assign send_beat_o  = u_egress.beat_q;
  assign send_data_o  = u_egress.send_q;

endmodule
