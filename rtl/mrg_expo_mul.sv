// Exposure multiplier

module mrg_expo_mul #(
    parameter int unsigned A_WIDTH   = mrg_pkg::QtyWidth,
    parameter int unsigned B_WIDTH   = mrg_pkg::UnitWidth,
    parameter int unsigned OUT_WIDTH = mrg_pkg::AmountWidth
) (
    input logic clk,
    // The assertions also read the reset in their disable condition.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic [A_WIDTH-1:0] a_i,
    input logic [B_WIDTH-1:0] b_i,

    output logic [OUT_WIDTH-1:0] product_o
);

  localparam int unsigned DigitWidth = 16;
  localparam int unsigned ADigits = (A_WIDTH + DigitWidth - 1) / DigitWidth;
  localparam int unsigned BDigits = (B_WIDTH + DigitWidth - 1) / DigitWidth;
  localparam int unsigned DigitProductWidth = 2 * DigitWidth;
  localparam int unsigned ProductWidth = A_WIDTH + B_WIDTH;
  localparam int unsigned SpanWidth = (ADigits + BDigits) * DigitWidth;
  localparam int unsigned Rows = 2 * ADigits;

  logic [ADigits*DigitWidth-1:0] a_padded;
  logic [BDigits*DigitWidth-1:0] b_padded;
  logic [DigitProductWidth-1:0] digit_product_q[ADigits][BDigits];
  logic [SpanWidth-1:0] rows[Rows];
  logic [SpanWidth-1:0] sum;
  logic [SpanWidth-1:0] carry;
  logic [SpanWidth-1:0] sum_q;
  logic [SpanWidth-1:0] carry_q;
  logic [SpanWidth-1:0] full;

  assign a_padded = (ADigits * DigitWidth)'(a_i);
  assign b_padded = (BDigits * DigitWidth)'(b_i);

  // Digit products
  always_ff @(posedge clk) begin
    for (int i = 0; i < ADigits; i++) begin
      for (int j = 0; j < BDigits; j++) begin
        digit_product_q[i][j] <= a_padded[i*DigitWidth+:DigitWidth] *
            b_padded[j*DigitWidth+:DigitWidth];
      end
    end
  end

  // Pack products of one A digit and one B digit parity into a row
  always_comb begin
    for (int row = 0; row < Rows; row++) begin
      rows[row] = '0;
    end
    for (int i = 0; i < ADigits; i++) begin
      for (int j = 0; j < BDigits; j++) begin
        rows[2*i+(j%2)][(i+j)*DigitWidth+:DigitProductWidth] = digit_product_q[i][j];
      end
    end
  end

  // Reduce rows to carry-save form
  always_comb begin
    logic [SpanWidth-1:0] next_sum;
    logic [SpanWidth-1:0] next_carry;
    sum   = rows[0];
    carry = rows[1];
    for (int row = 2; row < Rows; row++) begin
      next_sum = sum ^ carry ^ rows[row];
      next_carry = ((sum & carry) | (sum & rows[row]) | (carry & rows[row])) << 1;
      sum = next_sum;
      carry = next_carry;
    end
  end

  always_ff @(posedge clk) begin
    sum_q   <= sum;
    carry_q <= carry;
  end

  // Add and clamp, two cycles after the operands. The caller registers the
  // result, so this cycle holds only the carry-propagate add.
  assign full = sum_q + carry_q;
  assign product_o = (full[SpanWidth-1:OUT_WIDTH] != '0) ? '1 : full[OUT_WIDTH-1:0];

  // Parameters in range
  if (ProductWidth > SpanWidth || OUT_WIDTH >= SpanWidth) begin : g_width_check
    $error("mrg_expo_mul: unsupported widths");
  end

`ifndef SYNTHESIS
  logic [A_WIDTH-1:0] a_q1;
  logic [A_WIDTH-1:0] a_q2;
  logic [B_WIDTH-1:0] b_q1;
  logic [B_WIDTH-1:0] b_q2;
  logic [SpanWidth-1:0] expected;
  logic operands_known;

  always_ff @(posedge clk) begin
    a_q1 <= a_i;
    a_q2 <= a_q1;
    b_q1 <= b_i;
    b_q2 <= b_q1;
  end

  assign expected = SpanWidth'(a_q2) * SpanWidth'(b_q2);
  assign operands_known = !$isunknown({a_q2, b_q2});

  // Product matches the operands of two cycles ago
  assert property (@(posedge clk) disable iff (!rst_n) operands_known |-> full == expected)
  else $error("mrg_expo_mul: product mismatch");
`endif

endmodule
