// Egress buffer and beat sender

module mrg_dec_egress
  import mrg_pkg::*;
#(
    parameter int unsigned DEPTH = 8,
    localparam int unsigned FreeWidth = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic                 push_valid_i,
    input  logic [ MsgWidth-1:0] push_data_i,
    output logic [FreeWidth-1:0] free_o,

    output logic                   m_tvalid,
    input  logic                   m_tready,
    output logic [  BeatWidth-1:0] m_tdata,
    output logic [BeatWidth/8-1:0] m_tkeep,
    output logic                   m_tlast
);

  localparam int unsigned BeatIndexWidth = $clog2(MsgBeats);
  localparam logic [BeatIndexWidth-1:0] LastBeat = BeatIndexWidth'(MsgBeats - 1);

  typedef logic [MsgWidth-1:0] message_t;

  logic                          push_ready;
  logic                          head_valid;
  logic                          head_take;
  message_t                      head_data;
  logic     [     FreeWidth-1:0] fifo_count;

  logic                          send_valid_q;
  logic     [BeatIndexWidth-1:0] beat_q;
  message_t                      send_q;
  logic                          send_done;

  mrg_fifo #(
      .DEPTH (DEPTH),
      .data_t(message_t)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_valid_i),
      .in_ready (push_ready),
      .in_data  (push_data_i),
      .out_valid(head_valid),
      .out_ready(head_take),
      .out_data (head_data),
      .count    (fifo_count),
      .free     (free_o)
  );

  // Load the next message as the last beat of the current one leaves
  assign send_done = send_valid_q && m_tready && (beat_q == LastBeat);
  assign head_take = head_valid && (!send_valid_q || send_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_valid_q <= 1'b0;
      beat_q <= '0;
    end else if (head_take) begin
      send_valid_q <= 1'b1;
      beat_q <= '0;
    end else if (send_done) begin
      send_valid_q <= 1'b0;
      beat_q <= '0;
    end else if (send_valid_q && m_tready) begin
      beat_q <= beat_q + 1'b1;
    end
  end

  // Shift the message down one beat per transfer
  always_ff @(posedge clk) begin
    if (head_take) begin
      send_q <= head_data;
    end else if (send_valid_q && m_tready) begin
      send_q <= send_q >> BeatWidth;
    end
  end

  assign m_tvalid = send_valid_q;
  assign m_tdata  = send_q[BeatWidth-1:0];
  assign m_tkeep  = '1;
  assign m_tlast  = (beat_q == LastBeat);

`ifndef SYNTHESIS
  // Never push into a full buffer
  assert property (@(posedge clk) disable iff (!rst_n) push_valid_i |-> push_ready)
  else $error("mrg_dec_egress: push into a full buffer");

  // Hold the beat until it is taken
  logic [BeatWidth:0] held_beat_q;

  always_ff @(posedge clk) begin
    held_beat_q <= {m_tlast, m_tdata};
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid && !m_tready |=> m_tvalid && ({m_tlast, m_tdata} == held_beat_q))
  else $error("mrg_dec_egress: beat changed before its transfer");

  // Four beats back to back while tready is high
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid && m_tready && !m_tlast |=> m_tvalid)
  else $error("mrg_dec_egress: gap inside a message");

  // First beat two cycles after a push into an idle path
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid_i && (fifo_count == '0) ##1 (!m_tvalid || (m_tready && m_tlast)) |=>
      m_tvalid && (beat_q == '0))
  else $error("mrg_dec_egress: first beat late on an idle output");
`endif

endmodule
