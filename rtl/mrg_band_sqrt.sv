// Pipelined square root

module mrg_band_sqrt
  import mrg_pkg::*;
#(
    parameter int unsigned RADICAND_WIDTH = VarWidth,
    parameter type tag_t = mrg_pkg::vol_res_t,
    localparam int unsigned RootWidth = RADICAND_WIDTH / 2,
    localparam int unsigned StepsPerStage = 2,
    localparam int unsigned Stages = RootWidth / StepsPerStage,
    localparam int unsigned RemWidth = RootWidth + 2
) (
    input logic clk,
    // The assertions also read the reset in their disable condition.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic                      in_valid_i,
    input logic [RADICAND_WIDTH-1:0] radicand_i,
    input tag_t                      tag_i,

    output logic                 out_valid_o,
    output logic [RootWidth-1:0] root_o,
    output tag_t                 tag_o
);

  typedef struct packed {
    logic [RemWidth-1:0]  remainder;
    logic [RootWidth-1:0] root;
  } partial_t;

  if (RADICAND_WIDTH % (2 * StepsPerStage) != 0) begin : g_width_check
    $error("mrg_band_sqrt: RADICAND_WIDTH must be a multiple of %0d", 2 * StepsPerStage);
  end

  // One nonrestoring step. The remainder may wrap in the shift before the add, which is
  // harmless because every true remainder fits RemWidth bits.
  function automatic partial_t sqrt_step(input partial_t current, input logic [1:0] pair);
    partial_t                next;
    logic                    negative;
    logic     [RemWidth-1:0] shifted;
    logic     [RemWidth-1:0] operand;

    negative       = current.remainder[RemWidth-1];
    shifted        = {current.remainder[RemWidth-3:0], pair};
    operand        = negative ? {current.root, 2'b11} : ~{current.root, 2'b01};

    next.remainder = shifted + operand + RemWidth'(!negative);
    next.root      = {current.root[RootWidth-2:0], !next.remainder[RemWidth-1]};
    return next;
  endfunction

  // Pipeline registers, one set per stage
  logic                          valid_q  [Stages];
  partial_t                      partial_q[Stages];
  logic     [RADICAND_WIDTH-1:0] bits_q   [Stages];
  tag_t                          tag_q    [Stages];

  for (genvar stage = 0; stage < Stages; stage++) begin : g_stage
    logic                          valid_in;
    partial_t                      partial_in;
    logic     [RADICAND_WIDTH-1:0] bits_in;
    tag_t                          tag_in;
    partial_t                      partial_out;

    // Take the previous stage or the inputs
    if (stage == 0) begin : g_first
      assign valid_in   = in_valid_i;
      assign partial_in = '0;
      assign bits_in    = radicand_i;
      assign tag_in     = tag_i;
    end else begin : g_next
      assign valid_in   = valid_q[stage-1];
      assign partial_in = partial_q[stage-1];
      assign bits_in    = bits_q[stage-1];
      assign tag_in     = tag_q[stage-1];
    end

    // Run the steps of this stage
    always_comb begin
      partial_out = partial_in;
      for (int unsigned step = 0; step < StepsPerStage; step++) begin
        partial_out = sqrt_step(partial_out, bits_in[RADICAND_WIDTH-1-2*step-:2]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[stage] <= 1'b0;
      end else begin
        valid_q[stage] <= valid_in;
      end
    end

    always_ff @(posedge clk) begin
      partial_q[stage] <= partial_out;
      bits_q[stage]    <= bits_in << (2 * StepsPerStage);
      tag_q[stage]     <= tag_in;
    end
  end

  assign out_valid_o = valid_q[Stages-1];
  assign root_o      = partial_q[Stages-1].root;
  assign tag_o       = tag_q[Stages-1];

`ifndef SYNTHESIS
  // Output valid known out of reset
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid_o))
  else $error("mrg_band_sqrt: unknown output valid");

  // Check the root against the radicand that entered Stages cycles earlier
  function automatic logic root_ok(input logic [RADICAND_WIDTH-1:0] radicand,
                                   input logic [RootWidth-1:0] root);
    logic [RADICAND_WIDTH:0] wide_root;
    logic [RADICAND_WIDTH:0] low;
    logic [RADICAND_WIDTH:0] high;

    wide_root = (RADICAND_WIDTH + 1)'(root);
    low = wide_root * wide_root;
    high = (wide_root + 1) * (wide_root + 1);
    return (low <= (RADICAND_WIDTH + 1)'(radicand)) && ((RADICAND_WIDTH + 1)'(radicand) < high);
  endfunction

  logic [RADICAND_WIDTH-1:0] history_q[Stages];

  always_ff @(posedge clk) begin
    history_q[0] <= radicand_i;
    for (int unsigned stage = 1; stage < Stages; stage++) begin
      history_q[stage] <= history_q[stage-1];
    end
  end

  logic root_in_range;

  assign root_in_range = root_ok(history_q[Stages-1], root_o);

  assert property (@(posedge clk) disable iff (!rst_n) out_valid_o |-> root_in_range)
  else $error("mrg_band_sqrt: root %0d out of range", root_o);
`endif

endmodule
