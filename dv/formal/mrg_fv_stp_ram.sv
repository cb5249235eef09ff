// Self-trade warm-start RAMs

// Stand in for the library RAMs in the warm-start level task only. Every word starts from
// a free value, and the writes of the unit's table clear are skipped, so the table keeps
// its starting contents until the first commit or removal. Reads follow the library RAMs.
module mrg_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    // verilator lint_off UNUSEDSIGNAL
    input logic rst_n,
    // verilator lint_on UNUSEDSIGNAL

    input  logic                 rd_en,
    input  logic [AddrWidth-1:0] rd_addr,
    output logic [    WIDTH-1:0] rd_data,

    input logic                 wr_en,
    input logic [AddrWidth-1:0] wr_addr,
    input logic [    WIDTH-1:0] wr_data
);

  if (1) begin : g_flops
    logic [WIDTH-1:0] words[DEPTH];

    // Write word outside the clear. The clear flag is found upwards in the unit that holds
    // this RAM.
    always_ff @(posedge clk) begin
      if (wr_en && !u_stp.init_busy_q) begin
        words[wr_addr] <= wr_data;
      end
    end

    // Register read word
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= words[rd_addr];
      end else begin
        rd_data <= 'x;
      end
    end
  end

endmodule

module mrg_ram_nr1w #(
    parameter int unsigned READ_PORTS = 2,
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    // verilator lint_off UNUSEDSIGNAL
    input logic rst_n,
    // verilator lint_on UNUSEDSIGNAL

    input  logic [READ_PORTS-1:0]                rd_en,
    input  logic [READ_PORTS-1:0][AddrWidth-1:0] rd_addr,
    output logic [READ_PORTS-1:0][    WIDTH-1:0] rd_data,

    input logic                 wr_en,
    input logic [AddrWidth-1:0] wr_addr,
    input logic [    WIDTH-1:0] wr_data
);

  if (1) begin : g_flops
    logic [WIDTH-1:0] words[DEPTH];

    // Write word outside the clear
    always_ff @(posedge clk) begin
      if (wr_en && !u_stp.init_busy_q) begin
        words[wr_addr] <= wr_data;
      end
    end

    // Register read words
    always_ff @(posedge clk) begin
      for (int unsigned port = 0; port < READ_PORTS; port++) begin
        if (rd_en[port]) begin
          rd_data[port] <= words[rd_addr[port]];
        end else begin
          rd_data[port] <= 'x;
        end
      end
    end
  end

endmodule
