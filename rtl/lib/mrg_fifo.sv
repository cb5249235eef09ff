// Synchronous FIFO

// in_ready depends on the count alone, so a full FIFO refuses a push even in a
// cycle that pops. The storage is a flop array, and queues of more than 4,096
// bits must be built on mrg_ram_1r1w instead.
module mrg_fifo #(
    parameter int unsigned DEPTH = 4,
    parameter type data_t = logic [7:0],
    localparam int unsigned PtrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic  in_valid,
    output logic  in_ready,
    input  data_t in_data,

    output logic  out_valid,
    input  logic  out_ready,
    output data_t out_data,

    output logic [CountWidth-1:0] count,
    output logic [CountWidth-1:0] free
);

  localparam int unsigned FlopBitsMax = 4096;

  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_depth_check
    $error("mrg_fifo: DEPTH must be a power of two, at least 2");
  end

  if (DEPTH * $bits(data_t) > FlopBitsMax) begin : g_size_check
    $error("mrg_fifo: %0d bits of storage, more than %0d", DEPTH * $bits(data_t), FlopBitsMax);
  end

  data_t                  entries      [DEPTH];
  logic  [  PtrWidth-1:0] wr_ptr_q;
  logic  [  PtrWidth-1:0] rd_ptr_q;
  logic  [CountWidth-1:0] count_q;
  logic                   push;
  logic                   pop;
  logic  [  PtrWidth-1:0] ptr_distance;

  assign in_ready = (count_q != CountWidth'(DEPTH));
  assign out_valid = (count_q != '0);
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // Store pushed entry
  always_ff @(posedge clk) begin
    if (push) begin
      entries[wr_ptr_q] <= in_data;
    end
  end

  // Advance pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  assign out_data = entries[rd_ptr_q];
  assign count = count_q;
  assign free = CountWidth'(DEPTH) - count_q;
  assign ptr_distance = wr_ptr_q - rd_ptr_q;

  // Handshake and occupancy checks
  assert property (@(posedge clk) disable iff (!rst_n) push |-> (count_q < CountWidth'(DEPTH)))
  else $error("mrg_fifo: push while full");

  assert property (@(posedge clk) disable iff (!rst_n) pop |-> (count_q != '0))
  else $error("mrg_fifo: pop while empty");

  assert property (@(posedge clk) disable iff (!rst_n) count_q <= CountWidth'(DEPTH))
  else $error("mrg_fifo: count %0d past depth", count_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      (count_q == CountWidth'(DEPTH)) ? (ptr_distance == '0) : (count_q == CountWidth'(ptr_distance)))
  else $error("mrg_fifo: pointers and count disagree");

  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else $error("mrg_fifo: head changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      in_valid
  ) && !$isunknown(
      out_ready
  ))
  else $error("mrg_fifo: unknown handshake input");

endmodule
