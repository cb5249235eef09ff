// Variance stage proof wrapper

module mrg_vol_var_proof
  import mrg_pkg::*;
#(
    localparam mrg_cfg_t CFG = CFG_SMALL
) (
    input logic clk,
    input logic rst_n,

    input logic                    state_valid_i,
    input logic [  InstrWidth-1:0] state_instrument_i,
    input logic                    state_ref_valid_i,
    input logic [  PriceWidth-1:0] state_ref_i,
    input logic [  CountWidth-1:0] state_count_i,
    input logic                    state_weighted_i,
    input logic [Moment1Width-1:0] state_moment1_i,
    input logic [Moment2Width-1:0] state_moment2_i,

    output logic [InstrWidth+PriceWidth+VarWidth+2:0] res_o
);

  logic                  started = 1'b0;
  logic                  reset_n;
  logic                  res_valid;
  logic [InstrWidth-1:0] res_instrument;
  logic                  res_ref_valid;
  logic [PriceWidth-1:0] res_ref;
  logic                  res_defined;
  logic [  VarWidth-1:0] res_variance;

  // Hold the reset in the first cycle, so that both designs start from their reset state
  always_ff @(posedge clk) started <= 1'b1;

  assign reset_n = rst_n && started;

  mrg_vol_var #(
      .CFG(CFG)
  ) u_var (
      .clk               (clk),
      .rst_n             (reset_n),
      .state_valid_i     (state_valid_i),
      .state_instrument_i(state_instrument_i),
      .state_ref_valid_i (state_ref_valid_i),
      .state_ref_i       (state_ref_i),
      .state_count_i     (state_count_i),
      .state_weighted_i  (state_weighted_i),
      .state_moment1_i   (state_moment1_i),
      .state_moment2_i   (state_moment2_i),
      .res_valid_o       (res_valid),
      .res_instrument_o  (res_instrument),
      .res_ref_valid_o   (res_ref_valid),
      .res_ref_o         (res_ref),
      .res_defined_o     (res_defined),
      .res_variance_o    (res_variance)
  );

  // Show the result only with its valid flag and the variance only while it is defined, because
  // mrg_band writes the maximum width for an undefined variance. The result is registered, so
  // that the flags do not become cut points of their own.
  always_ff @(posedge clk) begin
    res_o <= '0;
    if (res_valid) begin
      res_o <= {
        1'b1, res_instrument, res_ref_valid, res_ref, res_defined, res_defined ? res_variance : '0
      };
    end
  end

endmodule
