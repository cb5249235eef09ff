// Market-data lane receiver

module mrg_vol_rx
  import mrg_pkg::*;
#(
    parameter mrg_cfg_t CFG = CFG_SMALL
) (
    input logic clk,
    // The assertions also read the reset in their disable condition.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic init_done_i,

    input  logic                 s_tvalid_i,
    output logic                 s_tready_o,
    input  logic [BeatWidth-1:0] s_tdata_i,
    input  logic [          7:0] s_tkeep_i,
    input  logic                 s_tlast_i,

    output logic                        msg_valid_o,
    output logic                        msg_trade_o,
    output logic       [InstrWidth-1:0] msg_instrument_o,
    output logic       [PriceWidth-1:0] msg_price_o,
    output logic                        msg_status_o,
    output md_status_t                  msg_fields_o,

    output logic malformed_o,
    output logic status_malformed_o
);

  localparam int unsigned BeatCountWidth = $clog2(MsgBeats);
  localparam int unsigned TypeWidth = 8;
  localparam int unsigned InstrLow = 48;
  localparam int unsigned AskLow = 32;
  localparam int unsigned SumWidth = PriceWidth + 1;

  logic fire;
  logic keep_bad;

  // Accept beats once initialized
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s_tready_o <= 1'b0;
    else s_tready_o <= init_done_i;
  end

  assign fire       = s_tvalid_i && s_tready_o;
  assign keep_bad   = s_tkeep_i != '1;

  // Beat position within the message
  logic [BeatCountWidth-1:0] beat_q;
  logic                      long_q;
  logic                      bad_q;
  logic                      first_beat;
  logic                      price_beat;
  logic                      final_beat;

  assign first_beat = (beat_q == '0) && !long_q;
  assign price_beat = (beat_q == BeatCountWidth'(1'b1)) && !long_q;
  assign final_beat = (beat_q == BeatCountWidth'(MsgBeats - 1)) && !long_q;

  // Captured fields
  logic        [       TypeWidth-1:0] type_q;
  logic        [      InstrWidth-1:0] instrument_q;
  logic        [      PriceWidth-1:0] bid_q;
  logic        [      PriceWidth-1:0] ask_q;
  plan_state_e                        state_q;
  logic        [        ExtWidth-1:0] extension_q;
  logic        [      PriceWidth-1:0] auction_price_q;

  // Check the header beat
  logic        [       TypeWidth-1:0] beat_type;
  logic        [      InstrWidth-1:0] beat_instrument;
  logic        [StatusStateWidth-1:0] beat_state;
  logic        [  StatusExtWidth-1:0] beat_extension;
  logic        [      PriceWidth-1:0] beat_auction_price;
  logic                               type_bad;
  logic                               status_bad;
  logic                               header_bad;

  assign beat_type = s_tdata_i[TypeWidth-1:0];
  assign beat_instrument = s_tdata_i[InstrLow+:InstrWidth];
  assign beat_state = s_tdata_i[StatusStateLsb+:StatusStateWidth];
  assign beat_extension = s_tdata_i[StatusExtLsb+:StatusExtWidth];
  assign beat_auction_price = s_tdata_i[StatusPriceLsb+:PriceWidth];

  assign type_bad = (beat_type != MD_TRADE) && (beat_type != MD_QUOTE) && (beat_type != MD_STATUS);

  // Check the status fields that beat 0 carries
  always_comb begin
    status_bad = 1'b0;
    if (beat_type == MD_STATUS) begin
      status_bad = (beat_state < StatusStateWidth'(PLAN_NONE)) ||
          (beat_state > StatusStateWidth'(PLAN_HALTED)) ||
          (beat_extension > StatusExtWidth'(ExtMax));
      if (beat_state == StatusStateWidth'(PLAN_AUCTION) && beat_auction_price == '0) begin
        status_bad = 1'b1;
      end
    end
  end

  assign header_bad = type_bad || status_bad || (32'(beat_instrument) >= CFG.instruments);

  // Check the captured price beat against the type
  // The compare reads the captured fields rather than the port, because the
  // hold buffers that layout puts on the ports leave too little of the cycle
  // for it. The price beat is two beats ahead of the last, so the registered
  // result is ready in time.
  logic [PriceWidth-1:0] beat_bid;
  logic [PriceWidth-1:0] beat_ask;
  logic                  price_bad;
  logic                  price_bad_q;

  assign beat_bid = s_tdata_i[PriceWidth-1:0];
  assign beat_ask = s_tdata_i[AskLow+:PriceWidth];

  always_comb begin
    if (type_q == MD_TRADE) begin
      price_bad = bid_q == '0;
    end else if (type_q == MD_STATUS) begin
      price_bad = (state_q == PLAN_CONTINUOUS) && ((ask_q == '0) || (bid_q > ask_q));
    end else begin
      price_bad = (bid_q == '0) || (ask_q == '0) || (bid_q > ask_q);
    end
  end

  always_ff @(posedge clk) begin
    price_bad_q <= price_bad;
  end

  // Track beats and sticky errors
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
      long_q <= 1'b0;
      bad_q  <= 1'b0;
    end else if (fire) begin
      if (s_tlast_i) begin
        beat_q <= '0;
        long_q <= 1'b0;
        bad_q  <= 1'b0;
      end else begin
        beat_q <= beat_q + 1'b1;
        if (final_beat) begin
          long_q <= 1'b1;
        end
        bad_q <= bad_q || keep_bad || (first_beat && header_bad);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fire && first_beat) begin
      type_q          <= beat_type;
      instrument_q    <= beat_instrument;
      state_q         <= plan_state_e'(beat_state[PlanStateWidth-1:0]);
      extension_q     <= beat_extension[ExtWidth-1:0];
      auction_price_q <= beat_auction_price;
    end
    if (fire && price_beat) begin
      bid_q <= beat_bid;
      ask_q <= beat_ask;
    end
  end

  // Judge the message on its last beat
  logic well_formed;

  assign well_formed = final_beat && !bad_q && !keep_bad && !price_bad_q;
  assign malformed_o = fire && s_tlast_i && !well_formed;

  // A message that ends on its first beat has not captured its type yet
  logic message_status;

  assign message_status = first_beat ? (beat_type == MD_STATUS) : (type_q == MD_STATUS);
  assign status_malformed_o = malformed_o && message_status;

  // Present the message in the cycle after its last beat
  logic [SumWidth-1:0] quote_sum;

  assign quote_sum = SumWidth'(bid_q) + SumWidth'(ask_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_valid_o <= 1'b0;
    end else begin
      msg_valid_o <= fire && s_tlast_i && well_formed;
    end
  end

  always_ff @(posedge clk) begin
    if (fire && s_tlast_i) begin
      msg_trade_o                <= type_q == MD_TRADE;
      msg_status_o               <= type_q == MD_STATUS;
      msg_instrument_o           <= instrument_q;
      msg_price_o                <= (type_q == MD_QUOTE) ? PriceWidth'(quote_sum >> 1) : bid_q;
      msg_fields_o.state         <= state_q;
      msg_fields_o.extension     <= extension_q;
      msg_fields_o.auction_price <= auction_price_q;
      msg_fields_o.low           <= bid_q;
      msg_fields_o.high          <= ask_q;
    end
  end

  // The registered price check needs a beat between the price beat and the last
  if (MsgBeats < 4) begin : g_beats_check
    $error("mrg_vol_rx: the price check needs at least four beats a message");
  end

`ifndef SYNTHESIS
  // Handshake known while valid
  logic handshake_known;

  assign handshake_known = !$isunknown(s_tready_o) && (!s_tready_o || !$isunknown(s_tlast_i));

  assert property (@(posedge clk) disable iff (!rst_n) s_tvalid_i |-> handshake_known)
  else $error("mrg_vol_rx: unknown handshake");

  // No transfer before initialization ends
  assert property (@(posedge clk) disable iff (!rst_n) !init_done_i |-> !fire)
  else $error("mrg_vol_rx: transfer before initialization");

  // Ready is the initialization flag one cycle late
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> s_tready_o == $past(init_done_i))
  else $error("mrg_vol_rx: tready is not the registered initialization flag");

  // A well-formed message is never also counted as malformed
  assert property (@(posedge clk) disable iff (!rst_n) malformed_o |=> !msg_valid_o)
  else $error("mrg_vol_rx: message both dropped and passed");

  // Delivered messages carry a known, in-range instrument
  logic instrument_ok;

  assign instrument_ok = !$isunknown(msg_instrument_o) && (32'(msg_instrument_o) < CFG.instruments);

  assert property (@(posedge clk) disable iff (!rst_n) msg_valid_o |-> instrument_ok)
  else $error("mrg_vol_rx: bad instrument %0d delivered", msg_instrument_o);

  // Delivered prices are nonzero
  assert property (@(posedge clk) disable iff (!rst_n)
      msg_valid_o && !msg_status_o |-> msg_price_o != '0)
  else $error("mrg_vol_rx: zero price delivered");

  // Delivered statuses obey the status rules
  logic status_ok;

  always_comb begin
    status_ok = 1'b1;
    case (msg_fields_o.state)
      PLAN_NONE, PLAN_HALTED: status_ok = 1'b1;
      PLAN_AUCTION: status_ok = msg_fields_o.auction_price != '0;
      PLAN_CONTINUOUS:
      status_ok = (msg_fields_o.high != '0) && (msg_fields_o.low <= msg_fields_o.high);
      default: status_ok = 1'b0;
    endcase
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      msg_valid_o && msg_status_o |-> status_ok && !msg_trade_o)
  else $error("mrg_vol_rx: malformed status %0d delivered", msg_fields_o.state);

  // The status strobe is a subset of the malformed strobe
  assert property (@(posedge clk) disable iff (!rst_n) status_malformed_o |-> malformed_o)
  else $error("mrg_vol_rx: status counted malformed alone");
`endif

endmodule
