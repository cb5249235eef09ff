// Exposure invariant checker

module mrg_sva_expo
  import mrg_pkg::*;
  import mrg_oid_pkg::*;
#(
    parameter mrg_cfg_t CFG = CFG_SMALL,
    localparam int unsigned Accounts = CFG.accounts,
    localparam int unsigned Sets = CFG.oid_sets,
    localparam int unsigned AccountAddrWidth = (Accounts > 1) ? $clog2(Accounts) : 1,
    localparam int unsigned SetWidth = $clog2(Sets)
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // Streams, for quiescence
    input logic iss_valid,
    input logic rpt_valid,

    // Open-order table writes
    input logic           table_init_done,
    input oid_order_wr_t  order_wr,
    input oid_report_wr_t report_wr,

    // Exposure total writes: reserved buy and sell, and the report row
    input logic                        reserved_buy_wr_en,
    input logic [AccountAddrWidth-1:0] reserved_buy_wr_addr,
    input logic [      TotalWidth-1:0] reserved_buy_wr_data,
    input logic                        reserved_sell_wr_en,
    input logic [AccountAddrWidth-1:0] reserved_sell_wr_addr,
    input logic [      TotalWidth-1:0] reserved_sell_wr_data,
    input logic                        released_wr_en,
    input logic [AccountAddrWidth-1:0] released_wr_addr,
    input logic [    3*TotalWidth-1:0] released_wr_data
);

  // Cycles from issue to the commit write, and from merge to the released total write
  localparam int unsigned OrderSettle = CommitOffset + 1;
  localparam int unsigned ReportSettle = RptVisible + 1;
  localparam logic [AmountWidth-1:0] AmountMax = '1;

  typedef logic [TotalWidth-1:0] total_t;

  // R of an open entry as the specification defines it, saturated
  function automatic total_t reserve_of(input oid_entry_t entry);
    logic [QtyWidth-1:0] qty;
    logic [UnitWidth-1:0] unit;
    logic [QtyWidth+UnitWidth-1:0] product;
    qty  = entry.live.qty;
    unit = entry.live.unit_notional;
    if (entry.replace_pending) begin
      if (entry.pend.qty > qty) qty = entry.pend.qty;
      if (entry.pend.unit_notional > unit) unit = entry.pend.unit_notional;
    end
    product = (QtyWidth + UnitWidth)'(qty) * (QtyWidth + UnitWidth)'(unit);
    if (product > (QtyWidth + UnitWidth)'(AmountMax)) return total_t'(AmountMax);
    return total_t'(product);
  endfunction

  // Shadow of the table, the totals and the sum of R per account and side
  oid_order_t order_q[Sets][OidSlots];
  oid_request_t request_q[Sets][OidSlots];
  oid_report_t report_q[Sets][OidSlots];
  total_t reserved_q[Accounts][2];
  total_t released_q[Accounts][2];
  total_t open_q[Accounts][2];
  logic [OrderSettle-1:0] iss_hist_q;
  logic [ReportSettle-1:0] rpt_hist_q;

  // Expected values for the cycle in progress
  logic quiet;
  logic totals_ok;
  int unsigned bad_account;
  int unsigned checked;

  // Add or remove a slot's R from its account
  task automatic account_slot(input int unsigned set, input int unsigned slot, input bit add);
    oid_entry_t entry;
    total_t reserve;
    int unsigned account;
    bit sell;
    if (report_q[set][slot].generation == order_q[set][slot].generation &&
        report_q[set][slot].closed) begin
      return;
    end
    entry = oid_entry(order_q[set][slot], request_q[set][slot], report_q[set][slot]);
    reserve = reserve_of(entry);
    account = order_q[set][slot].account;
    sell = order_q[set][slot].sell;
    if (account >= Accounts) return;
    if (add) open_q[account][sell] += reserve;
    else open_q[account][sell] -= reserve;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int set = 0; set < Sets; set++) begin
        for (int slot = 0; slot < OidSlots; slot++) begin
          order_q[set][slot]   = '0;
          request_q[set][slot] = '0;
          report_q[set][slot]  = OidReportCleared;
        end
      end
      for (int account = 0; account < Accounts; account++) begin
        for (int side = 0; side < 2; side++) begin
          reserved_q[account][side] = '0;
          released_q[account][side] = '0;
          open_q[account][side] = '0;
        end
      end
      iss_hist_q = '0;
      rpt_hist_q = '0;
      checked = 0;
    end else begin
      int unsigned order_set;
      int unsigned report_set;
      bit order_touch;
      bit report_touch;

      // Apply this cycle's table writes, moving each touched slot's R
      order_set = int'(order_wr.set[SetWidth-1:0]);
      report_set = int'(report_wr.set[SetWidth-1:0]);
      order_touch = table_init_done && order_wr.valid;
      report_touch = table_init_done && report_wr.valid &&
          !(order_touch && order_set == report_set && order_wr.slot == report_wr.slot);
      if (order_touch) account_slot(order_set, order_wr.slot, 1'b0);
      if (report_touch) account_slot(report_set, report_wr.slot, 1'b0);
      if (order_touch) begin
        if (order_wr.insert) order_q[order_set][order_wr.slot] = order_wr.order;
        request_q[order_set][order_wr.slot] = order_wr.request;
      end
      if (table_init_done && report_wr.valid) begin
        report_q[report_set][report_wr.slot] = report_wr.report;
      end
      if (order_touch) account_slot(order_set, order_wr.slot, 1'b1);
      if (report_touch) account_slot(report_set, report_wr.slot, 1'b1);

      // Follow the total writes, the clear included
      if (reserved_buy_wr_en && 32'(reserved_buy_wr_addr) < Accounts) begin
        reserved_q[reserved_buy_wr_addr][0] = reserved_buy_wr_data;
      end
      if (reserved_sell_wr_en && 32'(reserved_sell_wr_addr) < Accounts) begin
        reserved_q[reserved_sell_wr_addr][1] = reserved_sell_wr_data;
      end
      if (released_wr_en && 32'(released_wr_addr) < Accounts) begin
        released_q[released_wr_addr][0] = released_wr_data[3*TotalWidth-1-:TotalWidth];
        released_q[released_wr_addr][1] = released_wr_data[2*TotalWidth-1-:TotalWidth];
      end

      iss_hist_q = {iss_hist_q[OrderSettle-2:0], iss_valid};
      rpt_hist_q = {rpt_hist_q[ReportSettle-2:0], rpt_valid};
    end

    // Every accepted order and applied report has reached both the table and the totals
    quiet = init_done && iss_hist_q == '0 && rpt_hist_q == '0;
    totals_ok = 1'b1;
    bad_account = 0;
    if (quiet) begin
      checked++;
      for (int account = Accounts - 1; account >= 0; account--) begin
        for (int side = 0; side < 2; side++) begin
          if (reserved_q[account][side] - released_q[account][side] != open_q[account][side]) begin
            totals_ok   = 1'b0;
            bad_account = account;
          end
        end
      end
    end
  end

  final $display("mrg_sva_expo: open totals checked at %0d quiescent cycles", checked);

  // Reserved less released equals the sum of R over each account's open orders
  a_open_total :
  assert property (@(posedge clk) disable iff (!rst_n) quiet |-> totals_ok)
  else
    $error(
        "mrg_sva_expo: account %0d open total differs from the sum of its open orders", bad_account
    );

endmodule
