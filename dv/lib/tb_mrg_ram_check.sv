// RAM wrapper checker

module tb_mrg_ram_check #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned READ_PORTS = 1,
    localparam int unsigned AddrWidth = $clog2(DEPTH)
) (
    input  logic        clk,
    input  logic        rst_n,
    output int unsigned checks,
    output int unsigned collisions
);

  localparam int unsigned RandomWords = (WIDTH + 31) / 32;

  logic [READ_PORTS-1:0]                rd_en;
  logic [READ_PORTS-1:0][AddrWidth-1:0] rd_addr;
  logic [READ_PORTS-1:0][    WIDTH-1:0] rd_data;
  logic                                 wr_en;
  logic [ AddrWidth-1:0]                wr_addr;
  logic [     WIDTH-1:0]                wr_data;

  if (READ_PORTS == 1) begin : g_one_read
    mrg_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk    (clk),
        .rst_n  (rst_n),
        .rd_en  (rd_en[0]),
        .rd_addr(rd_addr[0]),
        .rd_data(rd_data[0]),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data)
    );
  end else begin : g_reads
    mrg_ram_nr1w #(
        .READ_PORTS(READ_PORTS),
        .DEPTH     (DEPTH),
        .WIDTH     (WIDTH)
    ) u_ram (
        .clk    (clk),
        .rst_n  (rst_n),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data)
    );
  end

  // Reference contents
  logic [    WIDTH-1:0] shadow       [     DEPTH];
  bit                   written      [     DEPTH];
  logic [    WIDTH-1:0] expected     [READ_PORTS];
  bit                   expect_valid [READ_PORTS];
  logic [AddrWidth-1:0] next_wr_addr;

  function automatic logic [WIDTH-1:0] random_word();
    logic [RandomWords*32-1:0] bits;
    for (int unsigned i = 0; i < RandomWords; i++) begin
      bits[i*32+:32] = $urandom;
    end
    return bits[WIDTH-1:0];
  endfunction

  initial begin
    checks = 0;
    collisions = 0;
    rd_en = '0;
    wr_en = 1'b0;
    rd_addr = '0;
    wr_addr = '0;
    wr_data = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      written[i] = 1'b0;
    end
    for (int unsigned port = 0; port < READ_PORTS; port++) begin
      expect_valid[port] = 1'b0;
    end
  end

  always @(posedge clk) begin
    // Check last cycle's reads
    for (int unsigned port = 0; port < READ_PORTS; port++) begin
      if (expect_valid[port]) begin
        checks <= checks + 1;
        if (rd_data[port] !== expected[port]) begin
          $error("ram %0dx%0d port %0d: read %h, expected %h", DEPTH, WIDTH, port, rd_data[port],
                 expected[port]);
        end
      end
    end

    // Note this cycle's reads against the old contents
    for (int unsigned port = 0; port < READ_PORTS; port++) begin
      expect_valid[port] = rd_en[port] && written[rd_addr[port]];
      expected[port] = shadow[rd_addr[port]];
      if (rd_en[port] && wr_en && rd_addr[port] == wr_addr && written[wr_addr]) begin
        collisions <= collisions + 1;
      end
    end

    // Apply the write
    if (wr_en) begin
      shadow[wr_addr]  = wr_data;
      written[wr_addr] = 1'b1;
    end

    // Drive the next cycle, reading the address being written one time in four
    next_wr_addr = AddrWidth'($urandom_range(DEPTH - 1));
    wr_en   <= ($urandom_range(99) < 60);
    wr_addr <= next_wr_addr;
    wr_data <= random_word();
    for (int unsigned port = 0; port < READ_PORTS; port++) begin
      rd_en[port] <= ($urandom_range(99) < 70);
      if ($urandom_range(3) == 0) begin
        rd_addr[port] <= next_wr_addr;
      end else begin
        rd_addr[port] <= AddrWidth'($urandom_range(DEPTH - 1));
      end
    end
  end

endmodule
