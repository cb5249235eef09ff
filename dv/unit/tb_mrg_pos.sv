// Share limits unit testbench

`timescale 1ns / 1ps

module tb_mrg_pos;
  import mrg_pkg::*;

  // Few securities, so that legs and consecutive units collide often
  localparam mrg_cfg_t CFG_FEW = '{
      ord_lanes: 1,
      rpt_lanes: 1,
      md_lanes: 1,
      instruments: 64,
      accounts: 16,
      open_orders: 512,
      oid_sets: 64,
      sessions: 4,
      classes: 16,
      leg_records: 16,
      securities: 4,
      stp_groups: 4
  };

  localparam mrg_cfg_t CFG_WIDE = '{
      ord_lanes: 1,
      rpt_lanes: 1,
      md_lanes: 1,
      instruments: 64,
      accounts: 16,
      open_orders: 512,
      oid_sets: 64,
      sessions: 4,
      classes: 16,
      leg_records: 16,
      securities: 16,
      stp_groups: 4
  };

  // Share terms with quantities of 60 bits and position changes of 63 bits,
  // so that the cumulative totals wrap past 2^64 and positions reach both
  // saturation bounds within a short test
  localparam int unsigned WideQty = 60;

  typedef struct packed {
    logic                       check;
    logic [SecWidth-1:0]        security;
    logic                       sell;
    logic [WideQty-1:0]         qty;
    logic [WideQty+1:0]         total;
    logic [ShareLimitWidth-1:0] limit;
  } wide_leg_t;

  typedef struct packed {
    logic [LegMax-1:0]      valid;
    wide_leg_t [LegMax-1:0] legs;
  } wide_lane_t;

  typedef struct packed {
    logic                 hit;
    logic [WideQty-1:0]   live_qty;
    logic [UnitWidth-1:0] live_unit;
  } wide_look_t;

  typedef struct packed {
    logic                valid;
    logic [SecWidth-1:0] security;
    logic                sell;
    logic [WideQty-1:0]  shares;
  } wide_rel_t;

  typedef struct packed {
    wide_rel_t [LegMax-1:0] legs;
    logic                   pos_valid;
    logic [SecWidth-1:0]    pos_security;
    logic                   pos_sell;
    logic [ShareWidth-2:0]  pos_qty;
  } wide_amt_t;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #1.28 clk = ~clk;
  end

  logic start_small;
  logic start_few;
  logic start_wide;
  logic done_small;
  logic done_few;
  logic done_wide;
  int unsigned errors_small;
  int unsigned errors_few;
  int unsigned errors_wide;
  int unsigned checks_small;
  int unsigned checks_few;
  int unsigned checks_wide;

  // The small build with the package types
  tb_mrg_pos_env #(
      .CFG   (CFG_SMALL),
      .STREAM(0),
      .WIDE  (1'b0),
      .NAME  ("small")
  ) u_small (
      .clk   (clk),
      .start (start_small),
      .done  (done_small),
      .errors(errors_small),
      .checks(checks_small)
  );

  // Four securities with the package types
  tb_mrg_pos_env #(
      .CFG   (CFG_FEW),
      .STREAM(1),
      .WIDE  (1'b0),
      .NAME  ("few")
  ) u_few (
      .clk   (clk),
      .start (start_few),
      .done  (done_few),
      .errors(errors_few),
      .checks(checks_few)
  );

  // Sixteen securities with wide quantities
  tb_mrg_pos_env #(
      .CFG   (CFG_WIDE),
      .lane_t(wide_lane_t),
      .look_t(wide_look_t),
      .amt_t (wide_amt_t),
      .STREAM(2),
      .WIDE  (1'b1),
      .NAME  ("wide")
  ) u_wide (
      .clk   (clk),
      .start (start_wide),
      .done  (done_wide),
      .errors(errors_wide),
      .checks(checks_wide)
  );

  // Run the three environments one after the other
  initial begin
    int unsigned errors;
    int unsigned checks;
    start_small = 1'b0;
    start_few   = 1'b0;
    start_wide  = 1'b0;
    $display("tb_mrg_pos: small build, four securities, wide quantities");

    start_small = 1'b1;
    wait (done_small);
    start_few = 1'b1;
    wait (done_few);
    start_wide = 1'b1;
    wait (done_wide);

    errors = errors_small + errors_few + errors_wide;
    checks = checks_small + checks_few + checks_wide;
    $display("tb_mrg_pos: %0d checks, %0d errors", checks, errors);
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
