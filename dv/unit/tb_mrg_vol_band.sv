// Volatility and band unit testbench

`timescale 1ns / 1ps

module tb_mrg_vol_band;
  import mrg_pkg::*;

  localparam longint unsigned WatchdogCycles = 400000;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #1.28 clk = ~clk;
  end

  // Small build first, then the large build with two lanes
  logic        start_small;
  logic        start_large;
  logic        done_small;
  logic        done_large;
  int unsigned errors_small;
  int unsigned errors_large;
  int unsigned checks_small;
  int unsigned checks_large;
  int          csv_small;
  int          csv_large;
  int          status_csv_small;
  int          status_csv_large;

  tb_mrg_vol_band_env #(
      .CFG  (CFG_SMALL),
      .BUILD(0),
      .NAME ("small")
  ) u_small (
      .clk       (clk),
      .start     (start_small),
      .csv       (csv_small),
      .status_csv(status_csv_small),
      .done      (done_small),
      .errors    (errors_small),
      .checks    (checks_small)
  );

  tb_mrg_vol_band_env #(
      .CFG  (CFG_LARGE),
      .BUILD(1),
      .NAME ("large")
  ) u_large (
      .clk       (clk),
      .start     (start_large),
      .csv       (csv_large),
      .status_csv(status_csv_large),
      .done      (done_large),
      .errors    (errors_large),
      .checks    (checks_large)
  );

  // Watchdog
  longint unsigned cycles;

  initial begin
    cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (cycles % 20000 == 0) begin
        $display("tb_mrg_vol_band: cycle %0d", cycles);
      end
      if (cycles > WatchdogCycles) begin
        $error("watchdog expired after %0d cycles", cycles);
        $finish;
      end
    end
  end

  // Open a trade log named by a plusarg
  function automatic int open_log(input string plusarg);
    string path;
    int    handle;
    handle = 0;
    if ($value$plusargs({plusarg, "=%s"}, path)) begin
      handle = $fopen(path, "w");
      if (handle == 0) begin
        $error("cannot open %s", path);
      end
    end
    return handle;
  endfunction

  // Run, the small build logging to +vol_csv and the large build to +vol_csv_large, and the status
  // phases to +vol_status_csv and +vol_status_csv_large
  initial begin
    start_small      = 1'b0;
    start_large      = 1'b0;
    csv_small        = open_log("vol_csv");
    csv_large        = open_log("vol_csv_large");
    status_csv_small = open_log("vol_status_csv");
    status_csv_large = open_log("vol_status_csv_large");

    start_small = 1'b1;
    wait (done_small);
    start_large = 1'b1;
    wait (done_large);

    if (csv_small != 0) begin
      $fclose(csv_small);
    end
    if (csv_large != 0) begin
      $fclose(csv_large);
    end
    if (status_csv_small != 0) begin
      $fclose(status_csv_small);
    end
    if (status_csv_large != 0) begin
      $fclose(status_csv_large);
    end
    $display("tb_mrg_vol_band: %0d checks, %0d mismatches", checks_small + checks_large,
             errors_small + errors_large);
    if (errors_small + errors_large == 0) $display("TEST PASSED");
    else $error("TEST FAILED (%0d errors)", errors_small + errors_large);
    $finish;
  end

endmodule
