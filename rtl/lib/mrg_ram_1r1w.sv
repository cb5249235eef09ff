// RAM, one read and one write port

// Arrays of up to 4,096 bits are built from flops. Larger ones are tiled in
// rows and columns of the PDK register file whose tiling has the least total
// area, the larger macro on a tie. Define MRG_RAM_BEHAVIOURAL to keep every
// array in flops for fast simulation.
//
// A read in the same cycle as a write to the same address returns the old word.
// rd_data is valid only in the cycle after rd_en and is unknown otherwise.
module mrg_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic rst_n,

    input  logic                 rd_en,
    input  logic [AddrWidth-1:0] rd_addr,
    output logic [    WIDTH-1:0] rd_data,

    input logic                 wr_en,
    input logic [AddrWidth-1:0] wr_addr,
    input logic [    WIDTH-1:0] wr_data
);

  localparam longint unsigned FlopBitsMax = 4096;
  localparam longint unsigned Bits = 64'(DEPTH) * 64'(WIDTH);

  // Cost a tiling by its total macro area
  function automatic longint unsigned tiling_cost(input int unsigned macro_depth,
                                                  input int unsigned macro_width,
                                                  input longint unsigned macro_area);
    int unsigned rows;
    int unsigned columns;
    rows = (DEPTH + macro_depth - 1) / macro_depth;
    columns = (WIDTH + macro_width - 1) / macro_width;
    return macro_area * 64'(rows) * 64'(columns);
  endfunction

  // Macro shapes and Liberty areas (0.001 um^2)
  localparam int unsigned Depth128x64 = 128;
  localparam int unsigned Width128x64 = 64;
  localparam int unsigned Depth64x64 = 64;
  localparam int unsigned Width64x64 = 64;
  localparam int unsigned Depth32x46 = 32;
  localparam int unsigned Width32x46 = 46;
  localparam longint unsigned Cost128x64 = tiling_cost(Depth128x64, Width128x64, 275188);
  localparam longint unsigned Cost64x64 = tiling_cost(Depth64x64, Width64x64, 229324);
  localparam longint unsigned Cost32x46 = tiling_cost(Depth32x46, Width32x46, 82413);

  // Pick the cheapest macro, the larger one on a tie
  localparam bit Pick128x64 = (Cost128x64 <= Cost64x64) && (Cost128x64 <= Cost32x46);
  localparam bit Pick64x64 = !Pick128x64 && (Cost64x64 <= Cost32x46);
  localparam int unsigned MacroDepth =
      Pick128x64 ? Depth128x64 : (Pick64x64 ? Depth64x64 : Depth32x46);
  localparam int unsigned MacroWidth =
      Pick128x64 ? Width128x64 : (Pick64x64 ? Width64x64 : Width32x46);

`ifdef MRG_RAM_BEHAVIOURAL
  localparam bit UseMacros = 1'b0;
`else
  localparam bit UseMacros = Bits > FlopBitsMax;
`endif

  if (DEPTH < 2) begin : g_depth_check
    $error("mrg_ram_1r1w: DEPTH must be at least 2");
  end

  if (!UseMacros) begin : g_flops

    logic [WIDTH-1:0] words[DEPTH];

    // Write word
    always_ff @(posedge clk) begin
      if (wr_en) begin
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

  end else begin : g_macros

    localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned TileAddrWidth = MacroAddrWidth + RowWidth;
    localparam int unsigned TileWidth = Columns * MacroWidth;

    logic [TileAddrWidth-1:0] rd_tile_addr;
    logic [TileAddrWidth-1:0] wr_tile_addr;
    logic [     RowWidth-1:0] rd_row;
    logic [     RowWidth-1:0] wr_row;
    logic [    TileWidth-1:0] wr_tile_data;
    logic [    TileWidth-1:0] rd_tile_data [Rows];
    logic [    TileWidth-1:0] rd_selected;

    // Widen address and data to the tiling
    always_comb begin
      rd_tile_addr = '0;
      wr_tile_addr = '0;
      rd_tile_addr[AddrWidth-1:0] = rd_addr;
      wr_tile_addr[AddrWidth-1:0] = wr_addr;
      wr_tile_data = '0;
      wr_tile_data[WIDTH-1:0] = wr_data;
    end

    // Split off the row
    assign rd_row = rd_tile_addr[TileAddrWidth-1:MacroAddrWidth];
    assign wr_row = wr_tile_addr[TileAddrWidth-1:MacroAddrWidth];

    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic row_rd_en;
      logic row_wr_en;

      assign row_rd_en = rd_en && (rd_row == RowWidth'(row));
      assign row_wr_en = wr_en && (wr_row == RowWidth'(row));

      for (genvar column = 0; column < Columns; column++) begin : g_column
        localparam int unsigned Low = column * MacroWidth;

        if (Pick128x64) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_rd_en),
              .raddr_in (rd_tile_addr[MacroAddrWidth-1:0]),
              .rdata_out(rd_tile_data[row][Low+:MacroWidth]),
              .wclk     (clk),
              .wen_in   (row_wr_en),
              .waddr_in (wr_tile_addr[MacroAddrWidth-1:0]),
              .wdata_in (wr_tile_data[Low+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end else if (Pick64x64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_rd_en),
              .raddr_in (rd_tile_addr[MacroAddrWidth-1:0]),
              .rdata_out(rd_tile_data[row][Low+:MacroWidth]),
              .wclk     (clk),
              .wen_in   (row_wr_en),
              .waddr_in (wr_tile_addr[MacroAddrWidth-1:0]),
              .wdata_in (wr_tile_data[Low+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .ren_in   (row_rd_en),
              .raddr_in (rd_tile_addr[MacroAddrWidth-1:0]),
              .rdata_out(rd_tile_data[row][Low+:MacroWidth]),
              .wclk     (clk),
              .wen_in   (row_wr_en),
              .waddr_in (wr_tile_addr[MacroAddrWidth-1:0]),
              .wdata_in (wr_tile_data[Low+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end
      end
    end

    if (Rows == 1) begin : g_one_row
      logic unused_rd_row;

      assign unused_rd_row = ^rd_row;
      assign rd_selected   = rd_tile_data[0];
    end else begin : g_rows
      localparam int unsigned RowSlots = 1 << RowWidth;

      logic [ RowWidth-1:0] rd_row_q;
      logic [TileWidth-1:0] rd_slot_data[RowSlots];

      // Register the row so the output mux follows the macros' read register
      always_ff @(posedge clk) begin
        if (rd_en) begin
          rd_row_q <= rd_row;
        end
      end

      // Pad the rows to a power of two
      for (genvar slot = 0; slot < RowSlots; slot++) begin : g_slot
        if (slot < Rows) begin : g_used
          assign rd_slot_data[slot] = rd_tile_data[slot];
        end else begin : g_spare
          assign rd_slot_data[slot] = '0;
        end
      end

      // Select the row read last cycle
      assign rd_selected = rd_slot_data[rd_row_q];
    end

    if (TileWidth > WIDTH) begin : g_spare_bits
      logic [TileWidth-WIDTH-1:0] rd_unused_bits;
      assign {rd_unused_bits, rd_data} = rd_selected;
    end else begin : g_no_spare_bits
      assign rd_data = rd_selected;
    end

  end

  // Addresses in range and enables known
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(rd_en) && !$isunknown(wr_en))
  else $error("mrg_ram_1r1w: unknown enable");

  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> (32'(rd_addr) < DEPTH))
  else $error("mrg_ram_1r1w: read address %0d out of range", rd_addr);

  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> (32'(wr_addr) < DEPTH))
  else $error("mrg_ram_1r1w: write address %0d out of range", wr_addr);

endmodule
