// Exposure report stream

module mrg_expo_rpt
  import mrg_pkg::*;
#(
    parameter mrg_cfg_t CFG = CFG_SMALL,
    parameter type amt_t = rpt_amt_t,
    parameter type grp_amt_t = mrg_pkg::grp_amt_t,
    localparam int unsigned AddrWidth = (CFG.accounts > 1) ? $clog2(CFG.accounts) : 1
) (
    input logic clk,
    // The assertions also read the reset in their disable condition.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // Table clear
    input logic                 init_valid_i,
    input logic [AddrWidth-1:0] init_addr_i,

    // Report amounts
    input logic     amt_valid_i,
    input amt_t     amt_i,
    input logic     grp_amt_valid_i,
    input grp_amt_t grp_amt_i,

    // Order copy read port
    input  logic                  ord_rd_en_i,
    input  logic [ AddrWidth-1:0] ord_rd_addr_i,
    output logic [TotalWidth-1:0] ord_released_buy_o,
    output logic [TotalWidth-1:0] ord_released_sell_o,
    output logic [TotalWidth-1:0] ord_position_o
);

  typedef struct packed {
    logic [TotalWidth-1:0] released_buy;
    logic [TotalWidth-1:0] released_sell;
    logic [TotalWidth-1:0] position;
  } row_t;

  typedef logic signed [TotalWidth:0] position_sum_t;

  localparam int unsigned RowWidth = $bits(row_t);
  localparam position_sum_t PositionMax = (position_sum_t'(1) <<< AmountWidth) - position_sum_t'(1);
  localparam position_sum_t PositionMin = -PositionMax;

  logic any_valid;
  logic [AddrWidth-1:0] amt_acct;
  logic [AmountWidth-1:0] amt_buy;
  logic [AmountWidth-1:0] amt_sell;
  logic [TotalWidth-1:0] amt_delta;
  logic [RowWidth-1:0] own_rd_data;
  logic [RowWidth-1:0] ord_rd_data;
  row_t ord_row;

  // Report in its add cycle
  logic valid_q;
  logic [AddrWidth-1:0] acct_q;
  logic [AmountWidth-1:0] released_buy_q;
  logic [AmountWidth-1:0] released_sell_q;
  logic [TotalWidth-1:0] delta_q;
  logic match_new_q;
  logic match_old_q;

  // Rows written this cycle and last cycle
  logic wr_valid_q;
  logic [AddrWidth-1:0] wr_acct_q;
  row_t wr_row_q;
  logic old_valid_q;
  logic [AddrWidth-1:0] old_acct_q;
  row_t old_row_q;

  row_t base;
  row_t next;
  position_sum_t position_sum;

  // Releases on both sides and the signed position change, from a single or a group report
  assign any_valid = amt_valid_i || grp_amt_valid_i;

  always_comb begin
    if (grp_amt_valid_i) begin
      amt_acct = AddrWidth'(grp_amt_i.account);
      amt_buy = grp_amt_i.buy_released;
      amt_sell = grp_amt_i.sell_released;
      amt_delta = !grp_amt_i.pos_valid ? '0 :
          grp_amt_i.pos_sell ? -TotalWidth'(grp_amt_i.pos_delta) : TotalWidth'(grp_amt_i.pos_delta);
    end else begin
      amt_acct = AddrWidth'(amt_i.account);
      amt_buy = amt_i.sell ? '0 : amt_i.released;
      amt_sell = amt_i.sell ? amt_i.released : '0;
      amt_delta = !amt_i.pos_valid ? '0 :
          amt_i.sell ? -TotalWidth'(amt_i.pos_delta) : TotalWidth'(amt_i.pos_delta);
    end
  end

  // Both copies take every write, and only the report stream reads its own
  mrg_ram_1r1w #(
      .DEPTH(CFG.accounts),
      .WIDTH(RowWidth)
  ) u_own (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (any_valid),
      .rd_addr(amt_acct),
      .rd_data(own_rd_data),
      .wr_en  (init_valid_i || wr_valid_q),
      .wr_addr(init_valid_i ? init_addr_i : wr_acct_q),
      .wr_data(init_valid_i ? '0 : wr_row_q)
  );

  mrg_ram_1r1w #(
      .DEPTH(CFG.accounts),
      .WIDTH(RowWidth)
  ) u_ord (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (ord_rd_en_i),
      .rd_addr(ord_rd_addr_i),
      .rd_data(ord_rd_data),
      .wr_en  (init_valid_i || wr_valid_q),
      .wr_addr(init_valid_i ? init_addr_i : wr_acct_q),
      .wr_data(init_valid_i ? '0 : wr_row_q)
  );

  assign ord_row = row_t'(ord_rd_data);
  assign ord_released_buy_o = ord_row.released_buy;
  assign ord_released_sell_o = ord_row.released_sell;
  assign ord_position_o = ord_row.position;

  // Register the report and pick its forwarding source a cycle early
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      match_new_q <= 1'b0;
      match_old_q <= 1'b0;
    end else begin
      valid_q <= any_valid;
      match_new_q <= any_valid && valid_q && acct_q == amt_acct;
      match_old_q <= any_valid && wr_valid_q && wr_acct_q == amt_acct;
    end
  end

  always_ff @(posedge clk) begin
    acct_q <= amt_acct;
    released_buy_q <= amt_buy;
    released_sell_q <= amt_sell;
    delta_q <= amt_delta;
  end

  // Add the release and the saturating position change to the youngest row.
  // The row read misses the writes of the two reports before, which are
  // taken from the write registers instead.
  assign base = match_new_q ? wr_row_q : match_old_q ? old_row_q : row_t'(own_rd_data);
  assign position_sum = position_sum_t'(signed'(base.position)) + position_sum_t'(signed'(delta_q));

  always_comb begin
    next = base;
    next.released_buy = base.released_buy + TotalWidth'(released_buy_q);
    next.released_sell = base.released_sell + TotalWidth'(released_sell_q);
    if (position_sum > PositionMax) begin
      next.position = TotalWidth'(PositionMax);
    end else if (position_sum < PositionMin) begin
      next.position = TotalWidth'(PositionMin);
    end else begin
      next.position = TotalWidth'(position_sum);
    end
  end

  // Write both copies in the next cycle. Amounts arrive in R + 14 and land in
  // R + 16, and orders read their copy one cycle after issue, so the first
  // order to see a report is the one issued in R + 16.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q  <= 1'b0;
      old_valid_q <= 1'b0;
    end else begin
      wr_valid_q  <= valid_q;
      old_valid_q <= wr_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    wr_acct_q  <= acct_q;
    wr_row_q   <= next;
    old_acct_q <= wr_acct_q;
    old_row_q  <= wr_row_q;
  end

`ifndef SYNTHESIS
  row_t shadow_q[CFG.accounts];

  // Track the latest row of every account
  always_ff @(posedge clk) begin
    if (init_valid_i) begin
      shadow_q[init_addr_i] <= '0;
    end else if (valid_q) begin
      shadow_q[acct_q] <= next;
    end
  end

  // Forwarding picks the youngest write of the account
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q && match_new_q |-> wr_valid_q && wr_acct_q == acct_q)
  else $error("mrg_expo_rpt: forward from the wrong report");

  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q && !match_new_q |-> !(wr_valid_q && wr_acct_q == acct_q))
  else $error("mrg_expo_rpt: missed forward from the report before");

  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q && !match_new_q && match_old_q |-> old_valid_q && old_acct_q == acct_q)
  else $error("mrg_expo_rpt: forward from the wrong older report");

  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q && !match_new_q && !match_old_q |-> !(old_valid_q && old_acct_q == acct_q))
  else $error("mrg_expo_rpt: missed forward from the older report");

  assert property (@(posedge clk) disable iff (!rst_n) valid_q |-> base == shadow_q[acct_q])
  else $error("mrg_expo_rpt: row is not the youngest of its account");

  // Position stays within its saturation bounds
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q |-> position_sum_t'(signed'(next.position)) <= PositionMax &&
      position_sum_t'(signed'(next.position)) >= PositionMin)
  else $error("mrg_expo_rpt: position out of range");

  // No report during the table clear
  assert property (@(posedge clk) disable iff (!rst_n)
      init_valid_i |-> !any_valid && !valid_q && !wr_valid_q)
  else $error("mrg_expo_rpt: report during table clear");

  // One report per cycle
  assert property (@(posedge clk) disable iff (!rst_n) !(amt_valid_i && grp_amt_valid_i))
  else $error("mrg_expo_rpt: single and group amounts in one cycle");
`endif

endmodule
