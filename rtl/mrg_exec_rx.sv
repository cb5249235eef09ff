// Report lane receiver

module mrg_exec_rx
  import mrg_pkg::*;
#(
    parameter mrg_cfg_t CFG = CFG_SMALL,
    parameter type rpt_t = rpt_iss_t,
    localparam int unsigned KeepWidth = BeatWidth / 8
) (
    input logic clk,
    input logic rst_n,

    input logic init_done_i,

    input  logic                 s_tvalid_i,
    output logic                 s_tready_o,
    input  logic [BeatWidth-1:0] s_tdata_i,
    input  logic [KeepWidth-1:0] s_tkeep_i,
    input  logic                 s_tlast_i,

    output logic                   msg_valid_o,
    output rpt_t                   msg_o,
    output logic [RptLegWidth-1:0] leg_o,
    output logic                   malformed_o
);

  localparam int unsigned BeatIndexWidth = 3;
  localparam logic [BeatIndexWidth-1:0] FirstBeat = BeatIndexWidth'(0);
  localparam logic [BeatIndexWidth-1:0] PriceBeat = BeatIndexWidth'(1);
  localparam logic [BeatIndexWidth-1:0] IdBeat = BeatIndexWidth'(2);
  localparam logic [BeatIndexWidth-1:0] LastBeat = BeatIndexWidth'(MsgBeats - 1);
  localparam logic [BeatIndexWidth-1:0] Overlong = BeatIndexWidth'(MsgBeats);
  localparam int unsigned AcctLsb = 32;
  localparam int unsigned InstrLsb = 48;

  logic                           fire;
  logic                           keep_full;
  logic      [BeatIndexWidth-1:0] beat_q;
  logic                           keep_ok_q;
  logic                           type_ok_q;
  logic                           fill_q;
  logic                           amounts_ok_q;
  logic                           range_ok_q;
  logic                           well_formed;

  logic      [               7:0] beat_type;
  logic      [               7:0] beat_request;
  logic                           type_known;
  logic                           is_fill;
  logic                           is_outside;
  logic                           has_terms;
  logic                           in_range;
  logic                           is_rejected;
  ord_kind_e                      request_kind;
  logic                           type_ok;

  // Accept beats once initialized
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s_tready_o <= 1'b0;
    else s_tready_o <= init_done_i;
  end

  assign fire         = s_tvalid_i && s_tready_o;
  assign keep_full    = &s_tkeep_i;

  // Decode the type byte of beat 0
  assign beat_type    = s_tdata_i[7:0];
  assign beat_request = s_tdata_i[15:8];
  assign type_known   = (beat_type >= RPT_ACK) && (beat_type <= RPT_OUTSIDE);
  assign is_fill      = (beat_type == RPT_PARTIAL) || (beat_type == RPT_FILL);
  assign is_outside   = (beat_type == RPT_OUTSIDE);
  assign is_rejected  = (beat_type == RPT_REJECTED);
  assign has_terms    = is_fill || is_outside;

  always_comb begin
    unique case (beat_request)
      ORD_NEW:     request_kind = KIND_NEW;
      ORD_CANCEL:  request_kind = KIND_CANCEL;
      ORD_REPLACE: request_kind = KIND_REPLACE;
      default:     request_kind = KIND_NONE;
    endcase
  end

  assign type_ok = type_known && (!is_rejected || (request_kind != KIND_NONE));

  // Check the account and instrument of an outside fill against the build
  assign in_range = !is_outside || ((32'(s_tdata_i[AcctLsb+:AcctWidth]) < CFG.accounts) &&
      (32'(s_tdata_i[InstrLsb+:InstrWidth]) < CFG.instruments));

  // Check the message at its last beat
  assign well_formed = (beat_q == LastBeat) && keep_ok_q && keep_full && type_ok_q &&
      range_ok_q && (!fill_q || amounts_ok_q);

  // Count beats and qualify the message
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q       <= FirstBeat;
      keep_ok_q    <= 1'b0;
      type_ok_q    <= 1'b0;
      fill_q       <= 1'b0;
      amounts_ok_q <= 1'b0;
      range_ok_q   <= 1'b0;
      msg_valid_o  <= 1'b0;
      malformed_o  <= 1'b0;
    end else begin
      msg_valid_o <= fire && s_tlast_i && well_formed;
      malformed_o <= fire && s_tlast_i && !well_formed;

      if (fire) begin
        if (s_tlast_i) begin
          beat_q <= FirstBeat;
        end else if (beat_q != Overlong) begin
          beat_q <= beat_q + 1'b1;
        end

        if (beat_q == FirstBeat) begin
          keep_ok_q  <= keep_full;
          type_ok_q  <= type_ok;
          range_ok_q <= in_range;
          fill_q     <= has_terms;
        end else begin
          keep_ok_q <= keep_ok_q && keep_full;
        end

        if (beat_q == PriceBeat) begin
          amounts_ok_q <= (s_tdata_i[PriceWidth-1:0] != '0) &&
              (s_tdata_i[PriceWidth+:QtyWidth] != '0);
        end
      end
    end
  end

  // Capture fields, fill terms only for fills and outside fills
  always_ff @(posedge clk) begin
    if (fire && (beat_q == FirstBeat)) begin
      msg_o.rtype      <= rpt_type_e'(beat_type);
      msg_o.rej_kind   <= is_rejected ? request_kind : KIND_NONE;
      msg_o.sell       <= is_outside && s_tdata_i[OutsideSideBit];
      msg_o.account    <= is_outside ? s_tdata_i[AcctLsb+:AcctWidth] : '0;
      msg_o.instrument <= is_outside ? s_tdata_i[InstrLsb+:InstrWidth] : '0;
      leg_o            <= is_fill ? s_tdata_i[RptLegLsb+:RptLegWidth] : '0;
    end

    if (fire && (beat_q == PriceBeat)) begin
      msg_o.price <= fill_q ? s_tdata_i[PriceWidth-1:0] : '0;
      msg_o.qty   <= fill_q ? s_tdata_i[PriceWidth+:QtyWidth] : '0;
    end

    if (fire && (beat_q == IdBeat)) begin
      msg_o.id <= s_tdata_i[IdWidth-1:0];
    end
  end

`ifndef SYNTHESIS
  // Check that no beat is held back
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> s_tready_o == $past(
      init_done_i
  ))
  else $error("report lane applied backpressure");

  // Check one outcome per message end
  assert property (@(posedge clk) disable iff (!rst_n) !(msg_valid_o && malformed_o))
  else $error("report both accepted and malformed");

  assert property (@(posedge clk) disable iff (!rst_n) msg_valid_o || malformed_o |-> $past(
      fire && s_tlast_i
  ))
  else $error("report outcome without a last beat");
`endif

endmodule
