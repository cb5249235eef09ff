// RAM, several read ports and one write port

// Every read port follows the timing of mrg_ram_1r1w. In flops the ports share
// one array, and each has its own read register. The register-file macros have
// one read port each, so above 4,096 bits every port gets its own copy of the
// array through mrg_ram_1r1w, and all copies take every write.
module mrg_ram_nr1w #(
    parameter int unsigned READ_PORTS = 2,
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic rst_n,

    input  logic [READ_PORTS-1:0]                rd_en,
    input  logic [READ_PORTS-1:0][AddrWidth-1:0] rd_addr,
    output logic [READ_PORTS-1:0][    WIDTH-1:0] rd_data,

    input logic                 wr_en,
    input logic [AddrWidth-1:0] wr_addr,
    input logic [    WIDTH-1:0] wr_data
);

  // Same flop bound as mrg_ram_1r1w
  localparam longint unsigned FlopBitsMax = 4096;
  localparam longint unsigned Bits = 64'(DEPTH) * 64'(WIDTH);

`ifdef MRG_RAM_BEHAVIOURAL
  localparam bit UseMacros = 1'b0;
`else
  localparam bit UseMacros = Bits > FlopBitsMax;
`endif

  if (DEPTH < 2 || READ_PORTS < 1) begin : g_size_check
    $error("mrg_ram_nr1w: DEPTH must be at least 2 and READ_PORTS at least 1");
  end

  if (!UseMacros) begin : g_flops

    logic [WIDTH-1:0] words[DEPTH];

    // Write word
    always_ff @(posedge clk) begin
      if (wr_en) begin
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

  end else begin : g_macros

    for (genvar port = 0; port < READ_PORTS; port++) begin : g_port
      mrg_ram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_ram (
          .clk    (clk),
          .rst_n  (rst_n),
          .rd_en  (rd_en[port]),
          .rd_addr(rd_addr[port]),
          .rd_data(rd_data[port]),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data)
      );
    end

  end

  // Addresses in range and enables known
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(rd_en) && !$isunknown(wr_en))
  else $error("mrg_ram_nr1w: unknown enable");

  for (genvar port = 0; port < READ_PORTS; port++) begin : g_port_check
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_en[port] |-> (32'(rd_addr[port]) < DEPTH))
    else $error("mrg_ram_nr1w: port %0d read address %0d out of range", port, rd_addr[port]);
  end

  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> (32'(wr_addr) < DEPTH))
  else $error("mrg_ram_nr1w: write address %0d out of range", wr_addr);

endmodule
