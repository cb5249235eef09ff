// Library smoke test

module tb_mrg_lib;

  localparam int unsigned Cycles = 6000;
  localparam int unsigned ResetCycle = 3000;
  localparam int unsigned FifoDepth = 8;
  localparam int unsigned RecipShift = 24;
  localparam int unsigned RecipEntries = 1024;
  localparam int unsigned MinChecks = 1000;

  typedef struct packed {
    logic [3:0]  tag;
    logic [15:0] payload;
  } fifo_word_t;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned failures;

  // Clock
  initial begin
    clk = 1'b0;
    forever #1.28 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // RAM checkers, one for each mapping
  int unsigned flops_checks;
  int unsigned flops_collisions;
  int unsigned tiled_checks;
  int unsigned tiled_collisions;
  int unsigned wide_checks;
  int unsigned wide_collisions;
  int unsigned square_checks;
  int unsigned square_collisions;
  int unsigned rows_checks;
  int unsigned rows_collisions;
  int unsigned dual_checks;
  int unsigned dual_collisions;
  int unsigned ports_checks;
  int unsigned ports_collisions;

  tb_mrg_ram_check #(
      .DEPTH(64),
      .WIDTH(32)
  ) u_flops (
      .clk       (clk),
      .rst_n     (rst_n),
      .checks    (flops_checks),
      .collisions(flops_collisions)
  );

  tb_mrg_ram_check #(
      .DEPTH(1024),
      .WIDTH(40)
  ) u_tiled (
      .clk       (clk),
      .rst_n     (rst_n),
      .checks    (tiled_checks),
      .collisions(tiled_collisions)
  );

  tb_mrg_ram_check #(
      .DEPTH(16),
      .WIDTH(300)
  ) u_wide (
      .clk       (clk),
      .rst_n     (rst_n),
      .checks    (wide_checks),
      .collisions(wide_collisions)
  );

  tb_mrg_ram_check #(
      .DEPTH(64),
      .WIDTH(128)
  ) u_square (
      .clk       (clk),
      .rst_n     (rst_n),
      .checks    (square_checks),
      .collisions(square_collisions)
  );

  tb_mrg_ram_check #(
      .DEPTH(300),
      .WIDTH(64)
  ) u_rows (
      .clk       (clk),
      .rst_n     (rst_n),
      .checks    (rows_checks),
      .collisions(rows_collisions)
  );

  tb_mrg_ram_check #(
      .DEPTH(512),
      .WIDTH(64),
      .READ_PORTS(2)
  ) u_dual (
      .clk       (clk),
      .rst_n     (rst_n),
      .checks    (dual_checks),
      .collisions(dual_collisions)
  );

  tb_mrg_ram_check #(
      .DEPTH(64),
      .WIDTH(48),
      .READ_PORTS(5)
  ) u_ports (
      .clk       (clk),
      .rst_n     (rst_n),
      .checks    (ports_checks),
      .collisions(ports_collisions)
  );

  // FIFO under test
  logic                                 fifo_in_valid;
  logic                                 fifo_in_ready;
  fifo_word_t                           fifo_in_data;
  logic                                 fifo_out_valid;
  logic                                 fifo_out_ready;
  fifo_word_t                           fifo_out_data;
  logic       [$clog2(FifoDepth+1)-1:0] fifo_count;
  logic       [$clog2(FifoDepth+1)-1:0] fifo_free;

  mrg_fifo #(
      .DEPTH (FifoDepth),
      .data_t(fifo_word_t)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fifo_in_valid),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in_data),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data (fifo_out_data),
      .count    (fifo_count),
      .free     (fifo_free)
  );

  fifo_word_t fifo_model[$];
  int unsigned fifo_pushes;
  int unsigned fifo_pops;
  int unsigned fifo_full_cycles;
  int unsigned fifo_empty_cycles;
  int unsigned push_percent;
  int unsigned pop_percent;

  // Vary the load so the FIFO runs both full and empty
  always_comb begin
    case ((cycle / 500) % 4)
      0: begin
        push_percent = 80;
        pop_percent  = 30;
      end
      1: begin
        push_percent = 30;
        pop_percent  = 80;
      end
      2: begin
        push_percent = 100;
        pop_percent  = 100;
      end
      default: begin
        push_percent = 50;
        pop_percent  = 50;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fifo_model.delete();
    end else begin
      // Compare outputs with the model
      if (fifo_count != fifo_model.size()) begin
        $error("fifo: count %0d, model holds %0d", fifo_count, fifo_model.size());
      end
      if (fifo_free != FifoDepth - fifo_model.size()) begin
        $error("fifo: free %0d with %0d held", fifo_free, fifo_model.size());
      end
      if (fifo_in_ready != (fifo_model.size() < FifoDepth)) begin
        $error("fifo: in_ready %0b with %0d held", fifo_in_ready, fifo_model.size());
      end
      if (fifo_out_valid != (fifo_model.size() > 0)) begin
        $error("fifo: out_valid %0b with %0d held", fifo_out_valid, fifo_model.size());
      end
      if (fifo_out_valid && fifo_model.size() > 0 && fifo_out_data !== fifo_model[0]) begin
        $error("fifo: head %h, expected %h", fifo_out_data, fifo_model[0]);
      end
      if (fifo_model.size() == FifoDepth) begin
        fifo_full_cycles <= fifo_full_cycles + 1;
      end
      if (fifo_model.size() == 0) begin
        fifo_empty_cycles <= fifo_empty_cycles + 1;
      end

      // Update the model
      if (fifo_out_valid && fifo_out_ready) begin
        void'(fifo_model.pop_front());
        fifo_pops <= fifo_pops + 1;
      end
      if (fifo_in_valid && fifo_in_ready) begin
        fifo_model.push_back(fifo_in_data);
        fifo_pushes <= fifo_pushes + 1;
      end
    end

    // Drive the next cycle
    fifo_in_valid  <= ($urandom_range(99) < push_percent);
    fifo_in_data   <= fifo_word_t'($urandom);
    fifo_out_ready <= ($urandom_range(99) < pop_percent);
  end

  // Reciprocal ROM
  logic        [10:0] recip_n;
  logic        [24:0] recip;
  logic        [24:0] recip_expected;
  logic               recip_expect_valid;
  int unsigned        recip_checks;

  mrg_recip_rom u_recip (
      .clk  (clk),
      .n    (recip_n),
      .recip(recip)
  );

  always @(posedge clk) begin
    if (recip_expect_valid) begin
      recip_checks <= recip_checks + 1;
      if (recip !== recip_expected) begin
        $error("recip: %0d, expected %0d", recip, recip_expected);
      end
    end
    recip_expect_valid <= 1'b1;
    if (recip_n == 0 || recip_n > RecipEntries) begin
      recip_expected <= '0;
    end else begin
      recip_expected <= 25'((64'd1 << RecipShift) / 64'(recip_n));
    end
    recip_n <= 11'(cycle);
  end

  // Reset synchronizer
  logic sync_rst_n;
  logic sync_out_n;

  mrg_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (sync_rst_n),
      .rst_sync_n(sync_out_n)
  );

  task automatic check_rst_sync();
    // Assert between edges and expect the output to follow at once
    @(posedge clk);
    #0.3 sync_rst_n = 1'b0;
    #0.1;
    if (sync_out_n !== 1'b0) begin
      $error("rst_sync: output %b while reset is asserted", sync_out_n);
    end
    repeat (3) @(posedge clk);

    // Release between edges and expect the output two edges later
    #0.3 sync_rst_n = 1'b1;
    @(posedge clk);
    #0.1;
    if (sync_out_n !== 1'b0) begin
      $error("rst_sync: released after one edge");
    end
    @(posedge clk);
    #0.1;
    if (sync_out_n !== 1'b1) begin
      $error("rst_sync: not released after two edges");
    end
  endtask

  // Check that a block did enough work
  task automatic expect_checks(input string name, input int unsigned count,
                               input int unsigned minimum);
    if (count < minimum) begin
      $error("%s: only %0d checks, at least %0d expected", name, count, minimum);
      failures++;
    end
    $display("%s: %0d checks", name, count);
  endtask

  // Check the macro each RAM was mapped onto
  task automatic expect_mapping(input string name, input bit macros, input bit pick_128x64,
                                input bit pick_64x64, input bit want_macros, input bit want_128x64,
                                input bit want_64x64);
    if (macros != want_macros || (want_macros && (pick_128x64 != want_128x64 ||
                                                  pick_64x64 != want_64x64))) begin
      $error("%s: mapped wrongly", name);
      failures++;
    end
  endtask

  task automatic check_mapping();
`ifdef MRG_RAM_BEHAVIOURAL
    localparam bit Macros = 1'b0;
`else
    localparam bit Macros = 1'b1;
`endif
    expect_mapping("ram 64x32", u_flops.g_one_read.u_ram.UseMacros,
                   u_flops.g_one_read.u_ram.Pick128x64, u_flops.g_one_read.u_ram.Pick64x64, 1'b0,
                   1'b0, 1'b0);
    expect_mapping("ram 1024x40", u_tiled.g_one_read.u_ram.UseMacros,
                   u_tiled.g_one_read.u_ram.Pick128x64, u_tiled.g_one_read.u_ram.Pick64x64, Macros,
                   1'b1, 1'b0);
    expect_mapping("ram 16x300", u_wide.g_one_read.u_ram.UseMacros,
                   u_wide.g_one_read.u_ram.Pick128x64, u_wide.g_one_read.u_ram.Pick64x64, Macros,
                   1'b0, 1'b0);
    expect_mapping("ram 64x128", u_square.g_one_read.u_ram.UseMacros,
                   u_square.g_one_read.u_ram.Pick128x64, u_square.g_one_read.u_ram.Pick64x64,
                   Macros, 1'b0, 1'b1);
    expect_mapping("ram 300x64", u_rows.g_one_read.u_ram.UseMacros,
                   u_rows.g_one_read.u_ram.Pick128x64, u_rows.g_one_read.u_ram.Pick64x64, Macros,
                   1'b1, 1'b0);
    expect_mapping("ram 512x64 two reads", u_dual.g_reads.u_ram.UseMacros, 1'b0, 1'b0, Macros,
                   1'b0, 1'b0);
    expect_mapping("ram 64x48 five reads", u_ports.g_reads.u_ram.UseMacros, 1'b0, 1'b0, 1'b0,
                   1'b0, 1'b0);
  endtask

  initial begin
    failures = 0;
    cycle = 0;
    fifo_pushes = 0;
    fifo_pops = 0;
    fifo_full_cycles = 0;
    fifo_empty_cycles = 0;
    recip_checks = 0;
    recip_n = '0;
    recip_expect_valid = 1'b0;
    fifo_in_valid = 1'b0;
    fifo_out_ready = 1'b0;
    fifo_in_data = '0;
    sync_rst_n = 1'b0;

    // Reset the block
    $display("tb_mrg_lib: reset");
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;
    sync_rst_n = 1'b1;

    // Run traffic, with a reset in the middle
    $display("tb_mrg_lib: traffic for %0d cycles", Cycles);
    wait (cycle == ResetCycle);
    #0.7 rst_n = 1'b0;
    $display("tb_mrg_lib: reset at cycle %0d", cycle);
    repeat (3) @(posedge clk);
    #0.4 rst_n = 1'b1;
    check_rst_sync();
    wait (cycle == Cycles);
    @(posedge clk);

    // Summarize
    $display("fifo: %0d pushes, %0d pops, %0d cycles full, %0d cycles empty", fifo_pushes,
             fifo_pops, fifo_full_cycles, fifo_empty_cycles);
    expect_checks("fifo pushes", fifo_pushes, MinChecks);
    expect_checks("fifo full cycles", fifo_full_cycles, 10);
    expect_checks("fifo empty cycles", fifo_empty_cycles, 10);
    expect_checks("recip", recip_checks, 2 * RecipEntries);
    expect_checks("ram 64x32 flops", flops_checks, MinChecks);
    expect_checks("ram 1024x40 tiled", tiled_checks, MinChecks);
    expect_checks("ram 16x300 wide", wide_checks, MinChecks);
    expect_checks("ram 64x128 square", square_checks, MinChecks);
    expect_checks("ram 300x64 rows", rows_checks, MinChecks);
    expect_checks("ram 512x64 two reads", dual_checks, MinChecks);
    expect_checks("ram 64x48 five reads", ports_checks, MinChecks);
    expect_checks("ram 64x32 collisions", flops_collisions, 10);
    expect_checks("ram 16x300 collisions", wide_collisions, 10);
    expect_checks("ram 512x64 collisions", dual_collisions, 10);
    expect_checks("ram 64x48 collisions", ports_collisions, 10);

    check_mapping();

    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
