// Open-order lookup lemma proof

module mrg_fv_oid
  import mrg_pkg::*;
  import mrg_oid_pkg::*;
  import mrg_fv_pkg::*;
  import mrg_fv_oid_pkg::*;
#(
    localparam mrg_cfg_t CFG = FvExpoCfg,
    localparam int unsigned Sets = CFG.oid_sets,
    localparam int unsigned AccountBits = $clog2(CFG.accounts),
    localparam int unsigned IdBits = 1,
    localparam int unsigned TermBits = 2
) (
    input logic clk,

    // Order issue, one per cycle, its lane terms and the other units' outcome at commit
    input logic                        iss_valid_i,
    input ord_kind_e                   kind_i,
    input logic                        sell_i,
    input logic      [AccountBits-1:0] account_i,
    input logic                        instrument_i,
    input logic      [     IdBits-1:0] id_i,
    input logic      [   TermBits-1:0] qty_i,
    input logic      [   TermBits-1:0] unit_i,
    input logic      [   TermBits-1:0] tick_i,
    input logic                        accept_i,

    // Merged reports, one per cycle
    input logic                     rpt_valid_i,
    input rpt_type_e                rpt_type_i,
    input ord_kind_e                rpt_request_i,
    input logic      [TermBits-1:0] rpt_price_i,
    input logic      [TermBits-1:0] rpt_qty_i,
    input logic      [  IdBits-1:0] rpt_id_i
);

  // Start in reset, then run without another
  logic init_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) init_q <= 1'b1;

  assign rst_n = init_q;

  // Design
  logic init_done;
  ord_iss_t iss;
  lane_res_t lane;
  logic [ReasonWidth-1:0] reason;
  logic commit_valid;
  logic commit_accept;
  rpt_iss_t rpt;
  oid_order_t [Sets-1:0][OidSlots-1:0] order;
  oid_request_t [Sets-1:0][OidSlots-1:0] request;
  oid_report_t [Sets-1:0][OidSlots-1:0] report;
  fv_oid_state_t state;

  always_comb begin
    iss = '0;
    iss.kind = kind_i;
    iss.sell = sell_i;
    iss.account = AcctWidth'(account_i);
    iss.instrument = InstrWidth'(instrument_i);
    iss.qty = QtyWidth'(qty_i);
    iss.id = IdWidth'(id_i);

    lane = '0;
    lane.unit_notional = UnitWidth'(unit_i);
    lane.tick = TickWidth'(tick_i);

    rpt = '0;
    rpt.rtype = rpt_type_i;
    rpt.rej_kind = rpt_request_i;
    rpt.price = PriceWidth'(rpt_price_i);
    rpt.qty = QtyWidth'(rpt_qty_i);
    rpt.id = IdWidth'(rpt_id_i);
  end

  // The commit strobe follows the issue by nine cycles, as the design's own commit stage
  assign commit_valid = state.ord_commit_valid;
  assign commit_accept = commit_valid && reason == RSN_NONE && accept_i;

  mrg_fv_oid_dut u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done_o     (init_done),
      .iss_valid_i     (iss_valid_i),
      .iss_i           (iss),
      .iss_lane_valid_i(state.look_valid[OidLookupOffset]),
      .iss_lane_i      (lane),
      .reason_o        (reason),
      .commit_valid_i  (commit_valid),
      .commit_accept_i (commit_accept),
      .rpt_valid_i     (rpt_valid_i),
      .rpt_i           (rpt),
      .order_o         (order),
      .request_o       (request),
      .report_o        (report),
      .oid_state_o     (state)
  );

  // Traffic waits for the table clear
  always_comb begin
    m_traffic :
    assume (init_done || (!iss_valid_i && !rpt_valid_i));
  end

  mrg_fv_oid_lemma #(
      .Sets       (Sets),
      .Accounts   (CFG.accounts),
      .Instruments(CFG.instruments)
  ) u_lemma (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .order_i       (order),
      .request_i     (request),
      .report_i      (report),
      .state_i       (state)
  );

endmodule
