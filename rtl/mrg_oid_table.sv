// Open-order table memories

module mrg_oid_table
  import mrg_pkg::*;
  import mrg_oid_pkg::*;
#(
    parameter mrg_cfg_t CFG = CFG_SMALL,
    localparam int unsigned SetWidth = $clog2(CFG.oid_sets)
) (
    input logic clk,
    // The assertions also read the reset in their disable condition.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    output logic init_done_o,

    // Order stream read
    input  logic                        ord_rd_en_i,
    input  oid_sets_t                   ord_rd_sets_i,
    output oid_order_t   [OidSlots-1:0] ord_rd_order_o,
    output oid_request_t [OidSlots-1:0] ord_rd_request_o,
    output oid_report_t  [OidSlots-1:0] ord_rd_report_o,

    // Report stream read
    input  logic                        rpt_rd_en_i,
    input  oid_sets_t                   rpt_rd_sets_i,
    output oid_order_t   [OidSlots-1:0] rpt_rd_order_o,
    output oid_request_t [OidSlots-1:0] rpt_rd_request_o,
    output oid_report_t  [OidSlots-1:0] rpt_rd_report_o,

    // Commit writes
    input oid_order_wr_t  order_wr_i,
    input oid_report_wr_t report_wr_i
);

  localparam int unsigned AcctBits = $clog2(CFG.accounts);
  localparam int unsigned InstrBits = $clog2(CFG.instruments);
  localparam int unsigned SecBits = $clog2(CFG.securities);
  localparam int unsigned ReportBits = $bits(oid_report_t);
  localparam int unsigned ReadPorts = 2;
  localparam int unsigned OrderPort = 0;
  localparam int unsigned ReportPort = 1;
  localparam logic [SetWidth-1:0] LastSet = SetWidth'(CFG.oid_sets - 1);

  // Stored order half, with the account and instrument cut to the build's counts
  typedef struct packed {
    logic [IdWidth-1:0]   id;
    logic                 sell;
    logic [AcctBits-1:0]  account;
    logic [InstrBits-1:0] instrument;
    logic [TickWidth-1:0] tick;
    logic                 generation;
    terms_t               terms;
    stp_ref_t             stp;
  } order_word_t;

  localparam int unsigned OrderBits = $bits(order_word_t);

  function automatic order_word_t order_pack(input oid_order_t order);
    order_word_t word;
    word.id = order.id;
    word.sell = order.sell;
    word.account = order.account[AcctBits-1:0];
    word.instrument = order.instrument[InstrBits-1:0];
    word.tick = order.tick;
    word.generation = order.generation;
    word.terms = order.terms;
    word.stp = order.stp;
    return word;
  endfunction

  function automatic oid_order_t order_unpack(input order_word_t word);
    oid_order_t order;
    order.id = word.id;
    order.sell = word.sell;
    order.account = AcctWidth'(word.account);
    order.instrument = InstrWidth'(word.instrument);
    order.tick = word.tick;
    order.generation = word.generation;
    order.terms = word.terms;
    order.stp = word.stp;
    return order;
  endfunction

  // Stored request part, with the security cut to the build's count
  typedef struct packed {
    logic               cancel_toggle;
    logic               replace_toggle;
    terms_t             pend;
    stp_ref_t           pend_stp;
    logic [SecBits-1:0] security;
  } request_word_t;

  localparam int unsigned RequestBits = $bits(request_word_t);

  function automatic request_word_t request_pack(input oid_request_t request);
    request_word_t word;
    word.cancel_toggle = request.cancel_toggle;
    word.replace_toggle = request.replace_toggle;
    word.pend = request.pend;
    word.pend_stp = request.pend_stp;
    word.security = request.security[SecBits-1:0];
    return word;
  endfunction

  function automatic oid_request_t request_unpack(input request_word_t word);
    oid_request_t request;
    request.cancel_toggle = word.cancel_toggle;
    request.replace_toggle = word.replace_toggle;
    request.pend = word.pend;
    request.pend_stp = word.pend_stp;
    request.security = SecWidth'(word.security);
    return request;
  endfunction

  // Clear every set after reset
  logic                init_done_q;
  logic [SetWidth-1:0] init_set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
      init_set_q  <= '0;
    end else if (!init_done_q) begin
      init_set_q <= init_set_q + 1'b1;
      if (init_set_q == LastSet) init_done_q <= 1'b1;
    end
  end

  assign init_done_o = init_done_q;

  // Take the init sweep or the commit address
  logic [SetWidth-1:0] order_wr_addr;
  logic [SetWidth-1:0] report_wr_addr;

  assign order_wr_addr  = init_done_q ? order_wr_i.set[SetWidth-1:0] : init_set_q;
  assign report_wr_addr = init_done_q ? report_wr_i.set[SetWidth-1:0] : init_set_q;

`ifndef SYNTHESIS
  logic [OidSlots-1:0] slot_free;
`endif

  // One memory per half and slot, each with a read port per stream
  for (genvar slot = 0; slot < OidSlots; slot++) begin : g_slot
    localparam int unsigned Bank = slot / OidWays;

    logic                                           order_wr_en;
    logic                                           request_wr_en;
    logic                                           report_wr_en;
    order_word_t                                    order_wr_data;
    request_word_t                                  request_wr_data;
    oid_report_t                                    report_wr_data;
    logic          [ReadPorts-1:0]                  rd_en;
    logic          [ReadPorts-1:0][   SetWidth-1:0] rd_addr;
    logic          [ReadPorts-1:0][  OrderBits-1:0] order_rd_data;
    logic          [ReadPorts-1:0][RequestBits-1:0] request_rd_data;
    logic          [ReadPorts-1:0][ ReportBits-1:0] report_rd_data;

    // Select init or commit writes
    assign order_wr_en = !init_done_q ||
        (order_wr_i.valid && order_wr_i.insert && (order_wr_i.slot == oid_slot_t'(slot)));
    assign request_wr_en = !init_done_q ||
        (order_wr_i.valid && (order_wr_i.slot == oid_slot_t'(slot)));
    assign report_wr_en = !init_done_q ||
        (report_wr_i.valid && (report_wr_i.slot == oid_slot_t'(slot)));
    assign order_wr_data = init_done_q ? order_pack(order_wr_i.order) : '0;
    assign request_wr_data = init_done_q ? request_pack(order_wr_i.request) : '0;
    assign report_wr_data = init_done_q ? report_wr_i.report : OidReportCleared;

    // Read the bank's candidate set
    assign rd_en[OrderPort] = ord_rd_en_i;
    assign rd_en[ReportPort] = rpt_rd_en_i;
    assign rd_addr[OrderPort] = ord_rd_sets_i[Bank][SetWidth-1:0];
    assign rd_addr[ReportPort] = rpt_rd_sets_i[Bank][SetWidth-1:0];

    mrg_ram_nr1w #(
        .READ_PORTS(ReadPorts),
        .DEPTH     (CFG.oid_sets),
        .WIDTH     (OrderBits)
    ) u_order (
        .clk    (clk),
        .rst_n  (rst_n),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(order_rd_data),
        .wr_en  (order_wr_en),
        .wr_addr(order_wr_addr),
        .wr_data(order_wr_data)
    );

    mrg_ram_nr1w #(
        .READ_PORTS(ReadPorts),
        .DEPTH     (CFG.oid_sets),
        .WIDTH     (RequestBits)
    ) u_request (
        .clk    (clk),
        .rst_n  (rst_n),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(request_rd_data),
        .wr_en  (request_wr_en),
        .wr_addr(order_wr_addr),
        .wr_data(request_wr_data)
    );

    mrg_ram_nr1w #(
        .READ_PORTS(ReadPorts),
        .DEPTH     (CFG.oid_sets),
        .WIDTH     (ReportBits)
    ) u_report (
        .clk    (clk),
        .rst_n  (rst_n),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(report_rd_data),
        .wr_en  (report_wr_en),
        .wr_addr(report_wr_addr),
        .wr_data(report_wr_data)
    );

    assign ord_rd_order_o[slot]   = order_unpack(order_rd_data[OrderPort]);
    assign ord_rd_request_o[slot] = request_unpack(request_rd_data[OrderPort]);
    assign ord_rd_report_o[slot]  = report_rd_data[OrderPort];
    assign rpt_rd_order_o[slot]   = order_unpack(order_rd_data[ReportPort]);
    assign rpt_rd_request_o[slot] = request_unpack(request_rd_data[ReportPort]);
    assign rpt_rd_report_o[slot]  = report_rd_data[ReportPort];

`ifndef SYNTHESIS
    // Track the generations and closed flag as written
    logic order_generation [CFG.oid_sets];
    logic report_generation[CFG.oid_sets];
    logic report_closed    [CFG.oid_sets];

    always_ff @(posedge clk) begin
      if (order_wr_en) order_generation[order_wr_addr] <= order_wr_data.generation;
      if (report_wr_en) begin
        report_generation[report_wr_addr] <= report_wr_data.generation;
        report_closed[report_wr_addr] <= report_wr_data.closed;
      end
    end

    // A report commit in the same cycle comes first
    always_comb begin
      if (report_wr_en && (report_wr_addr == order_wr_addr)) begin
        slot_free[slot] = (order_generation[order_wr_addr] == report_wr_data.generation) &&
            report_wr_data.closed;
      end else begin
        slot_free[slot] = (order_generation[order_wr_addr] == report_generation[order_wr_addr]) &&
            report_closed[order_wr_addr];
      end
    end
`endif
  end

`ifndef SYNTHESIS
  // No insert into an occupied slot
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done_q && order_wr_i.valid && order_wr_i.insert |-> slot_free[order_wr_i.slot])
  else $error("mrg_oid_table: insert into an occupied slot");

  // Account, instrument and security fit the stored widths
  assert property (@(posedge clk) disable iff (!rst_n)
      order_wr_i.valid && order_wr_i.insert |->
      (32'(order_wr_i.order.account) < CFG.accounts) &&
      (32'(order_wr_i.order.instrument) < CFG.instruments) &&
      (32'(order_wr_i.request.security) < CFG.securities))
  else $error("mrg_oid_table: account, instrument or security out of range");

  // No commits while the table is cleared
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done_q |-> !order_wr_i.valid && !report_wr_i.valid)
  else $error("mrg_oid_table: commit during initialization");
`endif

endmodule
