// Variance from the volatility state

module mrg_vol_var
  import mrg_pkg::*;
#(
    parameter mrg_cfg_t CFG = CFG_SMALL
) (
    input logic clk,
    // The assertions also read the reset in their disable condition.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic                    state_valid_i,
    input logic [  InstrWidth-1:0] state_instrument_i,
    input logic                    state_ref_valid_i,
    input logic [  PriceWidth-1:0] state_ref_i,
    input logic [  CountWidth-1:0] state_count_i,
    input logic                    state_weighted_i,
    input logic [Moment1Width-1:0] state_moment1_i,
    input logic [Moment2Width-1:0] state_moment2_i,

    output logic                  res_valid_o,
    output logic [InstrWidth-1:0] res_instrument_o,
    output logic                  res_ref_valid_o,
    output logic [PriceWidth-1:0] res_ref_o,
    output logic                  res_defined_o,
    output logic [  VarWidth-1:0] res_variance_o
);

  localparam int unsigned Latency = 7;
  localparam int unsigned ChunkWidth = 16;
  localparam int unsigned HalfWidth = 17;
  localparam int unsigned HighWidth = Moment1Width - HalfWidth;
  localparam int unsigned Chunks = Moment2Width / ChunkWidth;
  localparam int unsigned ChunkProductWidth = ChunkWidth + RecipWidth;
  localparam int unsigned HalfProductWidth = HalfWidth + RecipWidth + 1;
  localparam int unsigned Scaled1Width = Moment1Width + RecipWidth + 1;
  localparam int unsigned Scaled2Width = Moment2Width + RecipWidth;
  localparam int unsigned MeanShift = RecipShift - 16;
  localparam int unsigned SquareShift = 16;
  localparam int unsigned HighSquareWidth = 2 * HighWidth;
  localparam int unsigned CrossWidth = HighWidth + HalfWidth + 1;
  localparam int unsigned LowSquareWidth = 2 * HalfWidth;
  localparam int unsigned DiffWidth = Moment1Width + Moment1Width - SquareShift + 2;

  if (Moment2Width % ChunkWidth != 0) begin : g_chunk_check
    $error("mrg_vol_var: second moment must split into %0d-bit chunks", ChunkWidth);
  end

  // Operation fields carried to the result
  typedef struct packed {
    logic [InstrWidth-1:0] instrument;
    logic                  ref_valid;
    logic [PriceWidth-1:0] ref_price;
    logic                  defined;
  } carry_t;

  carry_t carry5;

  assign carry5.instrument = state_instrument_i;
  assign carry5.ref_valid  = state_ref_valid_i;
  assign carry5.ref_price  = state_ref_i;
  assign carry5.defined    = state_weighted_i || (state_count_i >= CountWidth'(2));

  // U + 5: reciprocal of the count
  logic [RecipWidth-1:0] recip;

  mrg_recip_rom u_recip (
      .clk  (clk),
      .n    (state_count_i),
      .recip(recip)
  );

  logic                      valid6_q;
  logic                      valid7_q;
  logic                      valid8_q;
  logic                      valid9_q;
  logic                      valid10_q;
  logic                      valid11_q;
  carry_t                    carry6_q;
  carry_t                    carry7_q;
  carry_t                    carry8_q;
  carry_t                    carry9_q;
  carry_t                    carry10_q;
  carry_t                    carry11_q;
  logic                      weighted6_q;
  logic   [Moment1Width-1:0] moment1_6_q;
  logic   [Moment2Width-1:0] moment2_6_q;

  always_ff @(posedge clk) begin
    carry6_q <= carry5;
    weighted6_q <= state_weighted_i;
    moment1_6_q <= state_moment1_i;
    moment2_6_q <= state_moment2_i;
  end

  // U + 6: partial products with the reciprocal, at most 17 x 26 bits so each fits one stage
  logic [ChunkProductWidth-1:0] chunk_product[Chunks];
  logic [HalfProductWidth-1:0] low1_product;
  logic [HalfProductWidth-1:0] high1_product;
  logic signed [HighWidth-1:0] moment1_high;
  logic signed [RecipWidth:0] recip_signed;

  always_comb begin
    for (int unsigned chunk = 0; chunk < Chunks; chunk++) begin
      chunk_product[chunk] = ChunkProductWidth'(moment2_6_q[chunk*ChunkWidth+:ChunkWidth]) *
          ChunkProductWidth'(recip);
    end
  end

  assign low1_product  = HalfProductWidth'(moment1_6_q[HalfWidth-1:0]) * HalfProductWidth'(recip);
  assign moment1_high  = moment1_6_q[Moment1Width-1:HalfWidth];
  assign recip_signed  = {1'b0, recip};
  assign high1_product = HalfProductWidth'(moment1_high * recip_signed);

  logic                         weighted7_q;
  logic [     Moment1Width-1:0] moment1_7_q;
  logic [     Moment2Width-1:0] moment2_7_q;
  logic [ChunkProductWidth-1:0] chunk_product7_q [Chunks];
  logic [ HalfProductWidth-1:0] low1_product7_q;
  logic [ HalfProductWidth-1:0] high1_product7_q;

  always_ff @(posedge clk) begin
    carry7_q         <= carry6_q;
    weighted7_q      <= weighted6_q;
    moment1_7_q      <= moment1_6_q;
    moment2_7_q      <= moment2_6_q;
    chunk_product7_q <= chunk_product;
    low1_product7_q  <= low1_product;
    high1_product7_q <= high1_product;
  end

  // U + 7: mean and mean square
  logic [Scaled1Width-1:0] scaled1;
  logic [Scaled2Width-1:0] scaled2;
  logic [Moment1Width-1:0] mean;
  logic [Moment2Width-1:0] mean_square;
  logic signed [HalfProductWidth-1:0] high1_signed;

  assign high1_signed = high1_product7_q;
  assign scaled1 = (Scaled1Width'(high1_signed) << HalfWidth) + Scaled1Width'(low1_product7_q);

  always_comb begin
    scaled2 = '0;
    for (int unsigned chunk = 0; chunk < Chunks; chunk++) begin
      scaled2 = scaled2 + (Scaled2Width'(chunk_product7_q[chunk]) << (chunk * ChunkWidth));
    end
  end

  always_comb begin
    if (weighted7_q) begin
      mean        = moment1_7_q;
      mean_square = moment2_7_q;
    end else begin
      mean        = Moment1Width'($signed(scaled1) >>> MeanShift);
      mean_square = Moment2Width'(scaled2 >> MeanShift);
    end
  end

  logic [Moment1Width-1:0] mean8_q;
  logic [Moment2Width-1:0] mean_square8_q;

  always_ff @(posedge clk) begin
    carry8_q       <= carry7_q;
    mean8_q        <= mean;
    mean_square8_q <= mean_square;
  end

  // U + 8: partial products of the squared mean
  logic [HighWidth-1:0] mean_high;
  logic [HalfWidth-1:0] mean_low;
  logic [HighSquareWidth-1:0] high_square;
  logic [CrossWidth-1:0] cross_term;
  logic [LowSquareWidth-1:0] low_square;

  assign mean_high   = mean8_q[Moment1Width-1:HalfWidth];
  assign mean_low    = mean8_q[HalfWidth-1:0];
  assign high_square = HighSquareWidth'($signed(mean_high) * $signed(mean_high));
  assign cross_term  = CrossWidth'($signed(mean_high) * $signed({1'b0, mean_low}));
  assign low_square  = LowSquareWidth'(mean_low) * LowSquareWidth'(mean_low);

  logic [   Moment2Width-1:0] mean_square9_q;
  logic [HighSquareWidth-1:0] high_square9_q;
  logic [     CrossWidth-1:0] cross_term9_q;
  logic [ LowSquareWidth-1:0] low_square9_q;

  always_ff @(posedge clk) begin
    carry9_q       <= carry8_q;
    mean_square9_q <= mean_square8_q;
    high_square9_q <= high_square;
    cross_term9_q  <= cross_term;
    low_square9_q  <= low_square;
  end

  // U + 9: squared mean shifted down, exact because the upper terms are multiples of 2^16
  logic [DiffWidth-1:0] squared_mean;
  logic signed [CrossWidth-1:0] cross_signed;

  assign cross_signed = cross_term9_q;
  assign squared_mean = (DiffWidth'(high_square9_q) << (2 * HalfWidth - SquareShift)) +
      (DiffWidth'(cross_signed) << (HalfWidth + 1 - SquareShift)) +
      DiffWidth'(low_square9_q >> SquareShift);

  logic [Moment2Width-1:0] mean_square10_q;
  logic [   DiffWidth-1:0] squared_mean10_q;

  always_ff @(posedge clk) begin
    carry10_q        <= carry9_q;
    mean_square10_q  <= mean_square9_q;
    squared_mean10_q <= squared_mean;
  end

  // U + 10: variance, negative results clamped to zero
  logic [DiffWidth-1:0] difference;
  logic [ VarWidth-1:0] variance;

  assign difference = DiffWidth'(mean_square10_q) - squared_mean10_q;
  assign variance   = difference[DiffWidth-1] ? '0 : VarWidth'(difference);

  logic [VarWidth-1:0] variance11_q;

  always_ff @(posedge clk) begin
    carry11_q <= carry10_q;
    variance11_q <= variance;
  end

  // U + 11: result register, zero variance while undefined
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid6_q <= 1'b0;
      valid7_q <= 1'b0;
      valid8_q <= 1'b0;
      valid9_q <= 1'b0;
      valid10_q <= 1'b0;
      valid11_q <= 1'b0;
      res_valid_o <= 1'b0;
    end else begin
      valid6_q <= state_valid_i;
      valid7_q <= valid6_q;
      valid8_q <= valid7_q;
      valid9_q <= valid8_q;
      valid10_q <= valid9_q;
      valid11_q <= valid10_q;
      res_valid_o <= valid11_q;
    end
  end

  always_ff @(posedge clk) begin
    res_instrument_o <= carry11_q.instrument;
    res_ref_valid_o  <= carry11_q.ref_valid;
    res_ref_o        <= carry11_q.ref_price;
    res_defined_o    <= carry11_q.defined;
    res_variance_o   <= carry11_q.defined ? variance11_q : '0;
  end

`ifndef SYNTHESIS
  // State history for the delayed check
  logic [Latency-1:0] history_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_valid_q <= '0;
    end else begin
      history_valid_q <= {history_valid_q[Latency-2:0], state_valid_i};
    end
  end

  // Results follow their state exactly Latency cycles later
  assert property (@(posedge clk) disable iff (!rst_n) res_valid_o == history_valid_q[Latency-1])
  else $error("mrg_vol_var: result out of step with its state");

  // The warm-up mean and mean square fit their fields
  logic [Scaled1Width-1:0] mean_exact;
  logic [Scaled1Width-1:0] mean_kept;
  logic [Scaled2Width-1:0] square_exact;
  logic [Scaled2Width-1:0] square_kept;

  assign mean_exact   = Scaled1Width'($signed(scaled1) >>> MeanShift);
  assign mean_kept    = Scaled1Width'($signed(mean));
  assign square_exact = scaled2 >> MeanShift;
  assign square_kept  = Scaled2Width'(mean_square);

  assert property (@(posedge clk) disable iff (!rst_n)
      valid7_q && !weighted7_q && carry7_q.defined |->
      mean_exact == mean_kept && square_exact == square_kept)
  else $error("mrg_vol_var: warm-up mean or mean square overflow");

  // Instrument within the build
  assert property (@(posedge clk) disable iff (!rst_n)
      state_valid_i |-> 32'(state_instrument_i) < CFG.instruments)
  else $error("mrg_vol_var: instrument %0d out of range", state_instrument_i);

  // The difference never exceeds the variance field
  assert property (@(posedge clk) disable iff (!rst_n)
      valid10_q && !difference[DiffWidth-1] |-> (difference >> VarWidth) == '0)
  else $error("mrg_vol_var: variance overflow");
`endif

endmodule
