// Plan unit miter for m110

module mrg_luld_miter
  import mrg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       op_valid_i,
    input luld_op_t   op_i,
    input class_rec_t class_i,

    input logic [PlanStateWidth+ExtWidth+PriceWidth-1:0] table_unknown
);

  // Entry as mrg_luld carries it with two instruments, and the pad stages after U + 5
  localparam int unsigned EntryWidth = 1 + $bits(plan_rec_t);
  localparam int unsigned PadStages = MdVisible - 5;
  localparam int unsigned EdgeWidth = PriceWidth + 1;

  typedef struct packed {
    logic                  valid;
    logic [PriceWidth-1:0] price;
    logic [PriceWidth-1:0] minimum;
    logic [EdgeWidth-1:0]  low_at_minimum;
    logic [EdgeWidth-1:0]  high_at_minimum;
  } stage_t;

  logic                                trigger;
  logic                                init = 1'b1;
  stage_t                              stage3;
  stage_t                              stage4;
  logic                                valid5;
  logic [EntryWidth-1:0]               gold_entry5;
  logic [EntryWidth-1:0]               gate_entry5;
  logic [PadStages-1:0]                pad_valids;
  logic [PadStages-1:0][EntryWidth-1:0] gold_pad_entries;
  logic [PadStages-1:0][EntryWidth-1:0] gate_pad_entries;

  // Hold the reset in the first cycle
  always_ff @(posedge clk) init <= 1'b0;

  mrg_luld_pair u_pair (
      .in_clk                          (clk),
      .in_rst_n                        (rst_n && !init),
      .in_op_valid_i                   (op_valid_i),
      .in_op_i                         (op_i),
      .in_class_i                      (class_i),
      .in_table_unknown                (table_unknown),
      .trigger                         (trigger),
      .\gold.u_luld.valid3_q           (stage3.valid),
      .\gold.u_luld.price3_q           (stage3.price),
      .\gold.u_luld.minimum3_q         (stage3.minimum),
      .\gold.u_luld.low_at_minimum3_q  (stage3.low_at_minimum),
      .\gold.u_luld.high_at_minimum3_q (stage3.high_at_minimum),
      .\gold.u_luld.valid4_q           (stage4.valid),
      .\gold.u_luld.price4_q           (stage4.price),
      .\gold.u_luld.minimum4_q         (stage4.minimum),
      .\gold.u_luld.low_at_minimum4_q  (stage4.low_at_minimum),
      .\gold.u_luld.high_at_minimum4_q (stage4.high_at_minimum),
      .\gold.u_luld.valid5_q           (valid5),
      .\gold.u_luld.entry5_q[67]       (gold_entry5[67]),
      .\gold.u_luld.entry5_q[66:64]    (gold_entry5[66:64]),
      .\gold.u_luld.entry5_q[63:32]    (gold_entry5[63:32]),
      .\gold.u_luld.entry5_q[31:0]     (gold_entry5[31:0]),
      .\gate.u_luld.entry5_q[67]       (gate_entry5[67]),
      .\gate.u_luld.entry5_q[66:64]    (gate_entry5[66:64]),
      .\gate.u_luld.entry5_q[63:32]    (gate_entry5[63:32]),
      .\gate.u_luld.entry5_q[31:0]     (gate_entry5[31:0]),
      .pad_valids                      (pad_valids),
      .gold_pad_entries                (gold_pad_entries),
      .gate_pad_entries                (gate_pad_entries)
  );

  // Start both designs from the same state
  always_comb begin
    if (init) assume (!trigger);
  end

  // Outputs and every other register equal
  always_comb begin
    assert (!trigger);
  end

  // Edges at the minimum formed from the price and minimum they travel with
  always_comb begin
    assert (!stage3.valid ||
            (stage3.low_at_minimum == EdgeWidth'(stage3.price) - EdgeWidth'(stage3.minimum) &&
             stage3.high_at_minimum == EdgeWidth'(stage3.price) + EdgeWidth'(stage3.minimum)));
    assert (!stage4.valid ||
            (stage4.low_at_minimum == EdgeWidth'(stage4.price) - EdgeWidth'(stage4.minimum) &&
             stage4.high_at_minimum == EdgeWidth'(stage4.price) + EdgeWidth'(stage4.minimum)));
  end

  // Entries equal wherever their valid flag is set
  always_comb begin
    assert (!valid5 || gold_entry5 == gate_entry5);
    for (int unsigned stage = 0; stage < PadStages; stage++) begin
      assert (!pad_valids[stage] || gold_pad_entries[stage] == gate_pad_entries[stage]);
    end
  end

endmodule
