// Register file model, 64 x 64

// Pin names follow the PDK's LEF. A write with an unknown enable or address
// spoils the whole array, and a cycle without ren_in leaves rdata_out unknown,
// so a read of stale or unread data shows up in simulation. A read and a
// write of one address in the same cycle return the old word.
module fakeregfile_64x64 #(
    localparam int unsigned Depth = 64,
    localparam int unsigned Width = 64,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 rclk,
    input  logic                 ren_in,
    input  logic [AddrWidth-1:0] raddr_in,
    output logic [    Width-1:0] rdata_out,
    input  logic                 wclk,
    input  logic                 wen_in,
    input  logic [AddrWidth-1:0] waddr_in,
    input  logic [    Width-1:0] wdata_in,
    input  logic [    Width-1:0] wmask_in
);

  logic [Width-1:0] words[Depth];

  // Write masked bits
  always_ff @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      for (int unsigned i = 0; i < Depth; i++) begin
        words[i] <= 'x;
      end
    end else if (wen_in) begin
      words[waddr_in] <= (words[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Register read word
  always_ff @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      rdata_out <= words[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
