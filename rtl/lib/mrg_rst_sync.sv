// Reset synchronizer

// Reset asserts at once and releases on the second rising clock edge after
// rst_n rises.
module mrg_rst_sync (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n
);

  localparam int unsigned Stages = 2;

  logic [Stages-1:0] stages_q;

  // Shift ones in behind reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stages_q <= '0;
    end else begin
      stages_q <= {stages_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_sync_n = stages_q[Stages-1];

  // Assertion and release timing
  assert property (@(posedge clk) !rst_n |-> !rst_sync_n)
  else $error("mrg_rst_sync: output high during reset");

  assert property (@(posedge clk) $rose(rst_sync_n) |-> $past(rst_n, 1) && $past(rst_n, 2))
  else $error("mrg_rst_sync: early release");

endmodule
