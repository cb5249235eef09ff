// Account exposure

module mrg_expo
  import mrg_pkg::*;
#(
    parameter mrg_cfg_t CFG = CFG_SMALL,
    parameter type iss_t = ord_iss_t,
    parameter type grp_iss_t = mrg_pkg::grp_iss_t,
    parameter type lane_t = lane_res_t,
    parameter type grp_lane_t = mrg_pkg::grp_lane_t,
    parameter type look_t = oid_look_t,
    parameter type amt_t = rpt_amt_t,
    parameter type grp_amt_t = mrg_pkg::grp_amt_t,
    parameter type acct_wr_t = mrg_pkg::acct_wr_t,
    parameter type limit_t = acct_lim_t
) (
    input  logic clk,
    // The assertions also read the reset in their disable condition.
    // verilator lint_off SYNCASYNCNET
    input  logic rst_n,
    // verilator lint_on SYNCASYNCNET
    output logic init_done_o,

    // Account commits
    input logic     acct_wr_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // The throttle parameters of the record belong to the throttle unit.
    input acct_wr_t acct_wr_i,
    // verilator lint_on UNUSEDSIGNAL

    // Order stream
    input  logic                        iss_valid_i,
    input  iss_t                        iss_i,
    input  grp_iss_t                    grp_iss_i,
    input  logic                        iss_lane_valid_i,
    input  lane_t                       iss_lane_i,
    input  grp_lane_t                   grp_lane_i,
    input  logic                        look_valid_i,
    input  look_t                       look_i,
    output logic      [ReasonWidth-1:0] reason_o,
    input  logic                        commit_valid_i,
    input  logic                        commit_accept_i,

    // Report stream
    input logic     amt_valid_i,
    input amt_t     amt_i,
    input logic     grp_amt_valid_i,
    input grp_amt_t grp_amt_i
);

  localparam int unsigned AddrWidth = (CFG.accounts > 1) ? $clog2(CFG.accounts) : 1;
  localparam logic [AddrWidth-1:0] LastAccount = AddrWidth'(CFG.accounts - 1);

  // The commit strobe arrives in W + 1, and orders read limits one cycle
  // after issue, so the write is placed in W + 3.
  localparam int unsigned LimitDelay = CfgVisible - 1;

  logic init_busy_q;
  logic [AddrWidth-1:0] init_addr_q;

  logic [LimitDelay:1] limit_valid_q;
  logic [AddrWidth-1:0] limit_addr_q[1:LimitDelay];
  limit_t limit_q[1:LimitDelay];

  logic released_rd_en;
  logic [AddrWidth-1:0] released_rd_addr;
  logic [TotalWidth-1:0] released_buy;
  logic [TotalWidth-1:0] released_sell;
  logic [TotalWidth-1:0] position;

  // Clear every account after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy_q <= 1'b1;
      init_addr_q <= '0;
      init_done_o <= 1'b0;
    end else if (init_busy_q) begin
      init_addr_q <= init_addr_q + AddrWidth'(1);
      if (init_addr_q == LastAccount) begin
        init_busy_q <= 1'b0;
        init_done_o <= 1'b1;
      end
    end
  end

  // Delay limit commits to their visibility cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_valid_q <= '0;
    end else begin
      limit_valid_q[1] <= acct_wr_valid_i && 32'(acct_wr_i.account) < CFG.accounts;
      for (int stage = 1; stage < LimitDelay; stage++) begin
        limit_valid_q[stage+1] <= limit_valid_q[stage];
      end
    end
  end

  always_ff @(posedge clk) begin
    limit_addr_q[1] <= AddrWidth'(acct_wr_i.account);
    limit_q[1] <= acct_wr_i.limits;
    for (int stage = 1; stage < LimitDelay; stage++) begin
      limit_addr_q[stage+1] <= limit_addr_q[stage];
      limit_q[stage+1] <= limit_q[stage];
    end
  end

  // Order stream
  mrg_expo_ord #(
      .CFG       (CFG),
      .iss_t     (iss_t),
      .grp_iss_t (grp_iss_t),
      .lane_t    (lane_t),
      .grp_lane_t(grp_lane_t),
      .look_t    (look_t),
      .limit_t   (limit_t)
  ) u_ord (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_valid_i      (init_busy_q),
      .init_addr_i       (init_addr_q),
      .limit_wr_valid_i  (limit_valid_q[LimitDelay]),
      .limit_wr_addr_i   (limit_addr_q[LimitDelay]),
      .limit_wr_i        (limit_q[LimitDelay]),
      .iss_valid_i       (iss_valid_i),
      .iss_i             (iss_i),
      .grp_iss_i         (grp_iss_i),
      .iss_lane_valid_i  (iss_lane_valid_i),
      .iss_lane_i        (iss_lane_i),
      .grp_lane_i        (grp_lane_i),
      .look_valid_i      (look_valid_i),
      .look_i            (look_i),
      .reason_o          (reason_o),
      .commit_valid_i    (commit_valid_i),
      .commit_accept_i   (commit_accept_i),
      .released_rd_en_o  (released_rd_en),
      .released_rd_addr_o(released_rd_addr),
      .released_rd_buy_i (released_buy),
      .released_rd_sell_i(released_sell),
      .position_rd_i     (position)
  );

  // Report stream
  mrg_expo_rpt #(
      .CFG      (CFG),
      .amt_t    (amt_t),
      .grp_amt_t(grp_amt_t)
  ) u_rpt (
      .clk                (clk),
      .rst_n              (rst_n),
      .init_valid_i       (init_busy_q),
      .init_addr_i        (init_addr_q),
      .amt_valid_i        (amt_valid_i),
      .amt_i              (amt_i),
      .grp_amt_valid_i    (grp_amt_valid_i),
      .grp_amt_i          (grp_amt_i),
      .ord_rd_en_i        (released_rd_en),
      .ord_rd_addr_i      (released_rd_addr),
      .ord_released_buy_o (released_buy),
      .ord_released_sell_o(released_sell),
      .ord_position_o     (position)
  );

  // No traffic before the tables are clear
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done_o |-> !iss_valid_i && !amt_valid_i && !grp_amt_valid_i && !acct_wr_valid_i &&
      !commit_valid_i)
  else $error("mrg_expo: traffic during initialization");

  assert property (@(posedge clk) disable iff (!rst_n) init_done_o |-> !init_busy_q)
  else $error("mrg_expo: clear still running after done");

  assert property (@(posedge clk) disable iff (!rst_n) $fell(init_busy_q) |-> init_done_o)
  else $error("mrg_expo: done not raised with the last clear");

endmodule
