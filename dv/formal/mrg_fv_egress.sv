// Egress buffer delivery proof

module mrg_fv_egress
  import mrg_pkg::*;
#(
    localparam int unsigned Depth = 8,
    localparam int unsigned CountWidth = $clog2(Depth + 1),
    localparam int unsigned PtrWidth = $clog2(Depth),
    localparam int unsigned BeatIndexWidth = $clog2(MsgBeats)
) (
    input logic clk,
    input logic rst_n,

    input logic                push_valid_i,
    input logic [MsgWidth-1:0] push_data_i,
    input logic                m_tready,

    // Pick one pushed message to follow through the buffer
    input logic watch_i
);

  localparam logic [BeatIndexWidth-1:0] LastBeat = BeatIndexWidth'(MsgBeats - 1);

  // Start in reset
  logic init_q = 1'b0;

  always_ff @(posedge clk) init_q <= 1'b1;

  always_comb begin
    if (!init_q) assume (!rst_n);
  end

  // Design
  logic [CountWidth-1:0] free;
  logic m_tvalid;
  logic [BeatWidth-1:0] m_tdata;
  logic [BeatWidth/8-1:0] m_tkeep;
  logic m_tlast;
  logic [Depth-1:0][MsgWidth-1:0] entry;
  logic [PtrWidth-1:0] rd_ptr;
  logic [PtrWidth-1:0] wr_ptr;
  logic [CountWidth-1:0] count;
  logic send_valid;
  logic [BeatIndexWidth-1:0] send_beat;
  logic [MsgWidth-1:0] send_data;

  mrg_fv_egress_dut u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(push_valid_i),
      .push_data_i (push_data_i),
      .free_o      (free),
      .m_tvalid    (m_tvalid),
      .m_tready    (m_tready),
      .m_tdata     (m_tdata),
      .m_tkeep     (m_tkeep),
      .m_tlast     (m_tlast),
      .entry_o     (entry),
      .rd_ptr_o    (rd_ptr),
      .wr_ptr_o    (wr_ptr),
      .count_o     (count),
      .send_valid_o(send_valid),
      .send_beat_o (send_beat),
      .send_data_o (send_data)
  );

  // The decision unit never pushes into a full buffer, which its own proof shows
  m_room :
  assume property (@(posedge clk) !push_valid_i || (rst_n && free != '0));

  // Count messages pushed and not yet sent, and beats of the message on the output
  logic [CountWidth-1:0] pending_q;
  logic [BeatIndexWidth-1:0] beat_q;
  logic transfer;
  logic complete;

  assign transfer = m_tvalid && m_tready;
  assign complete = transfer && m_tlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      beat_q <= '0;
    end else begin
      pending_q <= pending_q + CountWidth'(push_valid_i) - CountWidth'(complete);
      if (transfer) beat_q <= beat_q + 1'b1;
    end
  end

  // Follow one message, counting the messages still ahead of it
  logic watching_q;
  logic [CountWidth-1:0] ahead_q;
  logic [MsgWidth-1:0] watch_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watching_q <= 1'b0;
      ahead_q <= '0;
    end else if (!watching_q) begin
      if (push_valid_i && watch_i) begin
        watching_q <= 1'b1;
        ahead_q <= pending_q - CountWidth'(complete);
      end
    end else if (complete) begin
      if (ahead_q == '0) watching_q <= 1'b0;
      else ahead_q <= ahead_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!watching_q && push_valid_i && watch_i) watch_data_q <= push_data_i;
  end

  // Output history for the handshake rules and the latency
  logic pushed_q;
  logic due_q;
  logic held_q;
  logic inside_q;
  logic [BeatWidth:0] held_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q <= 1'b0;
      due_q <= 1'b0;
      held_q <= 1'b0;
      inside_q <= 1'b0;
    end else begin
      pushed_q <= push_valid_i;
      due_q <= pushed_q && (pending_q == CountWidth'(1) ||
          (pending_q == CountWidth'(2) && complete));
      held_q <= m_tvalid && !m_tready;
      inside_q <= transfer && !m_tlast;
    end
  end

  always_ff @(posedge clk) begin
    held_beat_q <= {m_tlast, m_tdata};
  end

  // Properties

  // Whole four-beat messages, and only while one is pending
  a_framing :
  assert property (@(posedge clk) disable iff (!rst_n)
      !m_tvalid || (pending_q != '0 && m_tkeep == '1 && m_tlast == (beat_q == LastBeat)));

  // The followed message leaves intact once every message pushed before it has left
  a_watch_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(watching_q && ahead_q == '0 && m_tvalid) ||
      m_tdata == watch_data_q[BeatWidth*beat_q+:BeatWidth]);

  // A beat is held until taken, and beats of one message follow back to back
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !held_q || (m_tvalid && {m_tlast, m_tdata} == held_beat_q));

  a_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n) !inside_q || m_tvalid);

  // First beat two cycles after a push when no earlier message is held back
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) !due_q || (m_tvalid && beat_q == '0));

  // Buffer and sender hold exactly the pending messages, the followed one among them
  a_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(pending_q) == 32'(count) + 32'(send_valid) && count <= CountWidth'(Depth));

  a_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) wr_ptr == rd_ptr + PtrWidth'(count));

  a_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_beat == beat_q && (send_valid || beat_q == '0));

  a_watch_inside :
  assert property (@(posedge clk) disable iff (!rst_n) !watching_q || ahead_q < pending_q);

  a_watch_sender :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(watching_q && ahead_q == '0 && send_valid) ||
      send_data == (watch_data_q >> (BeatWidth * beat_q)));

  logic [PtrWidth-1:0] watch_slot;
  logic [MsgWidth-1:0] watch_entry;

  assign watch_slot  = rd_ptr + PtrWidth'(ahead_q - CountWidth'(send_valid));
  assign watch_entry = entry[watch_slot];

  a_watch_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(watching_q && ahead_q >= CountWidth'(send_valid)) || watch_entry == watch_data_q);

  // Reachability
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) count == CountWidth'(Depth));

  c_watch_late :
  cover property (@(posedge clk) disable iff (!rst_n)
      watching_q && ahead_q == '0 && m_tvalid && m_tlast && m_tready && held_q);

endmodule
