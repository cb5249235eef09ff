// Order lane receiver

module mrg_ord_rx
  import mrg_pkg::*;
#(
    parameter mrg_cfg_t CFG = CFG_SMALL,
    parameter int unsigned LANE = 0,
    parameter type msg_t = ord_msg_t,
    parameter type early_t = ord_early_t,
    parameter type leg_t = ord_leg_t,
    parameter type pace_t = leg_pace_t
) (
    input logic clk,
    // The assertions also read the reset in their disable condition.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic init_done_i,
    input logic [TimeWidth-1:0] time_ns_i,
    input logic kill_i,
    input logic credit_ok_i,
    // LEG_TIMEOUT as in force in this cycle
    input logic [LegTimeoutWidth-1:0] leg_timeout_i,

    input  logic                   s_tvalid_i,
    output logic                   s_tready_o,
    input  logic [  BeatWidth-1:0] s_tdata_i,
    input  logic [BeatWidth/8-1:0] s_tkeep_i,
    input  logic                   s_tlast_i,

    output logic   early_valid_o,
    output early_t early_o,
    output logic   msg_valid_o,
    output msg_t   msg_o,
    output leg_t   leg_o,

    // Pacing from the lane part of mrg_leg in A + 2, and the timeout expiry in E + 1
    input  logic  pace_valid_i,
    input  pace_t pace_i,
    output logic  timeout_o
);

  localparam int unsigned BeatCountWidth = $clog2(MsgBeats + 1);
  localparam int unsigned TlastSpacing = MsgBeats;
  // The hold runs until A + 4k, k up to LegMax
  localparam int unsigned HoldMax = TlastSpacing * LegMax - 1;
  localparam int unsigned HoldWidth = $clog2(HoldMax + 1);

  // Field positions
  localparam int unsigned TypeLsb = 0;
  localparam int unsigned TypeWidth = 8;
  localparam int unsigned SideBit = 8;
  localparam int unsigned SessLsb = 16;
  localparam int unsigned AcctLsb = 32;
  localparam int unsigned InstrLsb = 48;
  localparam int unsigned PriceLsb = 0;
  localparam int unsigned QtyLsb = 32;
  localparam int unsigned TimeoutWidth = LegTimeoutWidth;

  localparam logic [BeatCountWidth-1:0] LastBeatIndex = BeatCountWidth'(MsgBeats - 1);
  localparam logic [BeatCountWidth-1:0] CountFull = BeatCountWidth'(MsgBeats);
  localparam logic [BeatCountWidth-1:0] PriceBeat = BeatCountWidth'(1'b1);
  localparam logic [HoldWidth-1:0] HoldStart = HoldWidth'(TlastSpacing - 1);

  logic      [      MsgBeats-1:0][BeatWidth-1:0] beat_q;
  logic      [BeatCountWidth-1:0]                count_q;
  logic      [BeatCountWidth-1:0]                count_d;
  logic                                          keep_bad_q;
  logic                                          keep_bad_d;
  logic      [     HoldWidth-1:0]                hold_q;
  logic      [     HoldWidth-1:0]                hold_d;
  logic                                          early_valid_q;
  logic                                          msg_valid_q;
  ord_kind_e                                     kind_q;
  logic      [   ReasonWidth-1:0]                reason_q;
  logic      [     TimeWidth-1:0]                time_q;
  logic                                          kill_q;

  logic                                          xfer;
  logic                                          last_xfer;
  logic                                          first_beat;
  logic                                          pace_hold;
  logic                                          expire;
  logic                                          arrive;

  // Input register, which holds an early tlast that is not on a fourth beat
  logic                                          ready_q;
  logic                                          ready_d;
  logic                                          skid_valid_q;
  logic                                          skid_valid_d;
  logic      [     BeatWidth-1:0]                skid_data_q;
  logic                                          skid_keep_ok_q;

  logic                                          port_xfer;
  logic                                          in_valid;
  logic      [     BeatWidth-1:0]                in_data;
  logic                                          in_keep_ok;
  logic                                          in_last;
  logic                                          next_first;

  // Take a held beat ahead of the port
  assign port_xfer = s_tvalid_i && ready_q;
  assign in_valid = skid_valid_q || port_xfer;
  assign in_data = skid_valid_q ? skid_data_q : s_tdata_i;
  assign in_keep_ok = skid_valid_q ? skid_keep_ok_q : s_tkeep_i == '1;
  assign in_last = skid_valid_q || s_tlast_i;

  // Handshake
  assign first_beat = count_q == '0;
  assign pace_hold = in_last && hold_q != '0;
  assign xfer = in_valid && !pace_hold;
  assign last_xfer = xfer && in_last;
  assign skid_valid_d = in_valid && pace_hold;
  assign next_first = last_xfer || (!xfer && first_beat);

  // The credit seen here gates the first beat of the next cycle. The egress slack covers
  // the cycle of delay. Hold back a fourth beat until the hold ends, so that the tlast of a
  // four-beat message transfers in its arrival cycle and never enters the input register.
  assign ready_d = init_done_i && !skid_valid_d && !(next_first && !credit_ok_i) &&
      !(count_d == LastBeatIndex && hold_d != '0);
  assign s_tready_o = ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q      <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      ready_q      <= ready_d;
      skid_valid_q <= skid_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    if (port_xfer && pace_hold) begin
      skid_data_q    <= s_tdata_i;
      skid_keep_ok_q <= s_tkeep_i == '1;
    end
  end

  // Decode stored beats
  logic [TypeWidth-1:0] msg_type;
  logic [SessWidth-1:0] session;
  logic [AcctWidth-1:0] account;
  logic [InstrWidth-1:0] instrument;
  logic [PriceWidth-1:0] price;
  logic [QtyWidth-1:0] qty;
  logic [LegIndexWidth-1:0] leg_index;
  logic [LegCountWidth-1:0] leg_count;

  assign msg_type = beat_q[0][TypeLsb+:TypeWidth];
  assign session = beat_q[0][SessLsb+:SessWidth];
  assign account = beat_q[0][AcctLsb+:AcctWidth];
  assign instrument = beat_q[0][InstrLsb+:InstrWidth];
  assign price = beat_q[1][PriceLsb+:PriceWidth];
  assign qty = beat_q[1][QtyLsb+:QtyWidth];
  assign leg_index = beat_q[0][LegIndexLsb+:LegIndexWidth];
  assign leg_count = beat_q[0][LegCountLsb+:LegCountWidth];

  // Check framing and fields at tlast
  logic framing_bad;
  logic type_ok;
  logic priced;
  logic range_bad;
  logic count_bad;
  logic field_bad;
  ord_kind_e kind;

  assign framing_bad = count_q != LastBeatIndex || keep_bad_q || !in_keep_ok;

  always_comb begin
    type_ok = 1'b1;
    priced = 1'b0;
    kind = KIND_NONE;
    case (msg_type)
      TypeWidth'(ORD_NEW): begin
        kind   = KIND_NEW;
        priced = 1'b1;
      end
      TypeWidth'(ORD_CANCEL): kind = KIND_CANCEL;
      TypeWidth'(ORD_REPLACE): begin
        kind   = KIND_REPLACE;
        priced = 1'b1;
      end
      // A leg is checked in the lane as a new order
      TypeWidth'(ORD_LEG): begin
        kind   = KIND_NEW;
        priced = 1'b1;
      end
      default: type_ok = 1'b0;
    endcase
  end

  assign range_bad = 32'(session) >= CFG.sessions || 32'(account) >= CFG.accounts ||
      32'(instrument) >= CFG.instruments;
  // Leg 0 with a count outside 2 to 4, which would open a group
  assign count_bad = msg_type == TypeWidth'(ORD_LEG) && leg_index == '0 &&
      (leg_count < LegCountWidth'(LegMin) || leg_count > LegCountWidth'(LegMax));
  assign field_bad = !type_ok || range_bad || count_bad || (priced && (price == '0 || qty == '0));

  // Hold extension, 4(k - 1)
  logic [HoldWidth-1:0] hold_extend;

  always_comb begin
    if (pace_i.outcomes == '0) hold_extend = '0;
    else hold_extend = HoldWidth'(pace_i.outcomes - 1'b1) << $clog2(TlastSpacing);
  end

  // Leg timeout: counts cycles with the tready register high since the last arrival, and
  // expires with a group open in a cycle with no tlast transfer once the count with this
  // cycle reaches max(LEG_TIMEOUT, 4)
  logic [TimeoutWidth-1:0] timeout_count_q;
  logic [TimeoutWidth-1:0] timeout_limit;
  logic                    timeout_q;

  assign timeout_limit = (leg_timeout_i < TimeoutWidth'(LegTimeoutMin)) ?
      TimeoutWidth'(LegTimeoutMin) : leg_timeout_i;
  assign expire = pace_i.open && ready_q && !last_xfer &&
      ({1'b0, timeout_count_q} + 1'b1 >= {1'b0, timeout_limit});
  assign arrive = last_xfer || expire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_count_q <= '0;
      timeout_q <= 1'b0;
    end else begin
      timeout_q <= expire;
      if (arrive) timeout_count_q <= '0;
      else if (ready_q && timeout_count_q != '1) timeout_count_q <= timeout_count_q + 1'b1;
    end
  end

  assign timeout_o = timeout_q;

  // Framing state
  always_comb begin
    count_d = count_q;
    keep_bad_d = keep_bad_q;
    if (last_xfer) begin
      count_d = '0;
      keep_bad_d = 1'b0;
    end else if (xfer) begin
      if (count_q != CountFull) count_d = count_q + 1'b1;
      keep_bad_d = keep_bad_q || !in_keep_ok;
    end
  end

  // Load at every arrival, and extend by 4(k - 1) when k comes in A + 2
  always_comb begin
    if (arrive) hold_d = HoldStart;
    else if (pace_valid_i) hold_d = hold_q - 1'b1 + hold_extend;
    else if (hold_q != '0) hold_d = hold_q - 1'b1;
    else hold_d = hold_q;
  end

  // Framing registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      keep_bad_q <= 1'b0;
      hold_q <= '0;
    end else begin
      count_q <= count_d;
      keep_bad_q <= keep_bad_d;
      hold_q <= hold_d;
    end
  end

  // Store the first four beats and clear the rest on a first beat
  always_ff @(posedge clk) begin
    if (xfer) begin
      for (int unsigned beat = 0; beat < MsgBeats; beat++) begin
        if (count_q == BeatCountWidth'(beat)) beat_q[beat] <= in_data;
        else if (first_beat) beat_q[beat] <= '0;
      end
    end
  end

  // Message and early strobes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_valid_q <= 1'b0;
      msg_valid_q <= 1'b0;
      kind_q <= KIND_NONE;
      reason_q <= RSN_NONE;
    end else begin
      early_valid_q <= xfer && count_q == PriceBeat;
      msg_valid_q   <= last_xfer;
      if (last_xfer) begin
        if (framing_bad) begin
          kind_q   <= KIND_NONE;
          reason_q <= RSN_MALFORMED;
        end else if (field_bad) begin
          kind_q   <= KIND_NONE;
          reason_q <= RSN_FIELD;
        end else begin
          kind_q   <= kind;
          reason_q <= RSN_NONE;
        end
      end
    end
  end

  // Sample time and kill in the arrival cycle
  always_ff @(posedge clk) begin
    if (last_xfer) begin
      time_q <= time_ns_i;
      kill_q <= kill_i;
    end
  end

  // Outputs
  always_comb begin
    early_o = '0;
    early_o.price = price;
    early_o.qty = qty;
  end

  always_comb begin
    msg_o = '0;
    msg_o.raw = MsgWidth'(beat_q);
    msg_o.kind = kind_q;
    msg_o.reason = reason_q;
    msg_o.sell = beat_q[0][SideBit];
    msg_o.session = session;
    msg_o.account = account;
    msg_o.instrument = instrument;
    msg_o.price = price;
    msg_o.qty = qty;
    msg_o.id = beat_q[2];
    msg_o.time_ns = time_q;
    msg_o.kill = kill_q;
  end

  // Leg fields beside the message, from the received type whether or not it is malformed
  always_comb begin
    leg_o = '0;
    leg_o.leg = msg_type == TypeWidth'(ORD_LEG);
    leg_o.index = leg_index;
    leg_o.count = leg_count;
  end

  assign early_valid_o = early_valid_q;
  assign msg_valid_o   = msg_valid_q;

`ifndef SYNTHESIS
  // Assertions
  logic                    last_xfer_q;
  logic [TlastSpacing-2:0] arrive_history_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_xfer_q <= 1'b0;
      arrive_history_q <= '0;
    end else begin
      last_xfer_q <= last_xfer;
      arrive_history_q <= {arrive_history_q[TlastSpacing-3:0], arrive};
    end
  end

  a_tlast_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) arrive |-> arrive_history_q == '0)
  else $error("lane %0d: tlast transfers closer than %0d cycles", LANE, TlastSpacing);

  a_one_msg_per_tlast :
  assert property (@(posedge clk) disable iff (!rst_n) msg_valid_o == last_xfer_q)
  else $error("lane %0d: msg_valid_o does not follow a tlast transfer", LANE);

  a_ready_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done_i |-> !s_tready_o)
  else $error("lane %0d: tready high during initialization", LANE);

  // verilog_format: off
  a_ready_flop :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> s_tready_o == $past(ready_d))
  else $error("lane %0d: tready is not the registered ready", LANE);

  a_ready_causes :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done_i && $past(init_done_i) && !s_tready_o |->
      skid_valid_q || first_beat || (count_q == LastBeatIndex && hold_q != '0))
  else $error("lane %0d: tready low inside a message with no beat held or hold running", LANE);

  a_held_beat_no_change :
  assert property (@(posedge clk) disable iff (!rst_n)
      !xfer |=> $stable(count_q) && $stable(keep_bad_q) && !msg_valid_o)
  else $error("lane %0d: receiver state changed without a transfer", LANE);

  // Held beat kept until taken and never overwritten
  a_skid_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid_q |-> !port_xfer)
  else $error("lane %0d: beat taken while another is held", LANE);

  a_skid_no_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      skid_valid_q && !xfer |=> skid_valid_q && $stable(skid_data_q) && $stable(skid_keep_ok_q))
  else $error("lane %0d: held beat dropped or changed", LANE);

  a_skid_only_tlast :
  assert property (@(posedge clk) disable iff (!rst_n) port_xfer && !xfer |-> s_tlast_i)
  else $error("lane %0d: a beat without tlast was held", LANE);

  a_skid_not_fourth :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid_d |-> count_q != LastBeatIndex)
  else $error("lane %0d: tlast on a fourth beat held", LANE);

  a_fourth_beat_after_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_xfer && count_q == LastBeatIndex |-> hold_q == '0)
  else $error("lane %0d: fourth beat taken while the hold runs", LANE);

  a_skid_catch :
  assert property (@(posedge clk) disable iff (!rst_n) port_xfer && !xfer |=> skid_valid_q)
  else $error("lane %0d: refused beat not held", LANE);

  // A held beat leaves on the fourth cycle after the previous tlast
  a_skid_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(skid_valid_q) |-> ##[0:HoldMax-1] last_xfer)
  else $error("lane %0d: held beat released late", LANE);

  // k comes in A + 2 of every arrival, while the counter still holds the beat
  a_pace_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      pace_valid_i |-> arrive_history_q[1] && hold_q == HoldWidth'(HoldStart - 1))
  else $error("lane %0d: pace not in A + 2 of an arrival", LANE);

  a_early_follows_beat1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      early_valid_o |-> $past(xfer && count_q == PriceBeat))
  else $error("lane %0d: early strobe without a beat-1 transfer", LANE);
  // verilog_format: on

  // No tlast is held in an expiry cycle, so none can be released in it
  a_expire_nothing_held :
  assert property (@(posedge clk) disable iff (!rst_n) expire |-> hold_q == '0 && !skid_valid_q)
  else $error("lane %0d: leg timeout expired while a tlast was held", LANE);
`endif

endmodule
