// RAM, two read ports and one write port

// Each read port has its own copy of the array, and both copies take every
// write, so the read ports follow the timing of mrg_ram_1r1w.
module mrg_ram_2r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned ReadPorts = 2
) (
    input logic clk,
    input logic rst_n,

    input  logic [ReadPorts-1:0]                rd_en,
    input  logic [ReadPorts-1:0][AddrWidth-1:0] rd_addr,
    output logic [ReadPorts-1:0][    WIDTH-1:0] rd_data,

    input logic                 wr_en,
    input logic [AddrWidth-1:0] wr_addr,
    input logic [    WIDTH-1:0] wr_data
);

  for (genvar port = 0; port < ReadPorts; port++) begin : g_copy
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

endmodule
