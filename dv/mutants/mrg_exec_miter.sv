// Report path miter for m75: the gold and the mutated mrg_exec side by side

// m75.sby reads each design on its own, flattens it and exposes every register as an output.
// The command miter -equiv joins the two as mrg_exec_pair, whose trigger is set when an output
// or a register differs between them. The operands, part products and values of the two
// reservation chains of u_amt (u_amt.before_* and u_amt.after_*) are left out of the trigger
// and come out of the pair as gold.* and gate.*, because an outside fill gives them other
// values in each design.
//
// Both designs start from the same state, whatever it is, and see the same inputs, reset
// included, with no assumption on any input. The proof is by induction: the outputs and the
// other registers stay equal, and the chains keep the relation asserted below.
module mrg_exec_miter
  import mrg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                 init_done_i,
    input logic [0:0]           s_tvalid_i,
    input logic [BeatWidth-1:0] s_tdata_i,
    input logic [7:0]           s_tkeep_i,
    input logic [0:0]           s_tlast_i,

    input ins_rpt_t rpt_ins_i,

    input logic         rpt_res_valid_i,
    input oid_rpt_res_t rpt_res_i,
    input grp_rpt_res_t grp_rpt_res_i
);

  // Operands, part products and values of the two chains in each design
  typedef struct packed {
    logic [QtyWidth-1:0]  before_qty;
    logic [UnitWidth-1:0] before_unit;
    logic [QtyWidth-1:0]  after_qty;
    logic [UnitWidth-1:0] after_unit;
  } operands_t;

  typedef struct packed {
    logic [6*32-1:0] before_parts;
    logic [6*32-1:0] after_parts;
  } parts_t;

  typedef struct packed {
    logic                   before_over;
    logic [AmountWidth-1:0] before_value;
    logic                   after_over;
    logic [AmountWidth-1:0] after_value;
  } values_t;

  logic      trigger;
  operands_t gold_operands;
  operands_t gate_operands;
  parts_t    gold_parts;
  parts_t    gate_parts;
  values_t   gold_values;
  values_t   gate_values;
  logic      init = 1'b1;

  mrg_exec_pair u_pair (
      .in_clk                        (clk),
      .in_rst_n                      (rst_n),
      .in_init_done_i                (init_done_i),
      .in_s_tvalid_i                 (s_tvalid_i),
      .in_s_tdata_i                  (s_tdata_i),
      .in_s_tkeep_i                  (s_tkeep_i),
      .in_s_tlast_i                  (s_tlast_i),
      .in_rpt_ins_i                  (rpt_ins_i),
      .in_rpt_res_valid_i            (rpt_res_valid_i),
      .in_rpt_res_i                  (rpt_res_i),
      .in_grp_rpt_res_i              (grp_rpt_res_i),
      .trigger                       (trigger),
      .\gold.u_amt.before_qty_q      (gold_operands.before_qty),
      .\gold.u_amt.before_unit_q     (gold_operands.before_unit),
      .\gold.u_amt.after_qty_q       (gold_operands.after_qty),
      .\gold.u_amt.after_unit_q      (gold_operands.after_unit),
      .\gold.u_amt.before_part_q[31:0]      (gold_parts.before_parts[31:0]),
      .\gold.u_amt.before_part_q[63:32]     (gold_parts.before_parts[63:32]),
      .\gold.u_amt.before_part_q[95:64]     (gold_parts.before_parts[95:64]),
      .\gold.u_amt.before_part_q[127:96]    (gold_parts.before_parts[127:96]),
      .\gold.u_amt.before_part_q[159:128]   (gold_parts.before_parts[159:128]),
      .\gold.u_amt.before_part_q[191:160]   (gold_parts.before_parts[191:160]),
      .\gold.u_amt.after_part_q[31:0]       (gold_parts.after_parts[31:0]),
      .\gold.u_amt.after_part_q[63:32]      (gold_parts.after_parts[63:32]),
      .\gold.u_amt.after_part_q[95:64]      (gold_parts.after_parts[95:64]),
      .\gold.u_amt.after_part_q[127:96]     (gold_parts.after_parts[127:96]),
      .\gold.u_amt.after_part_q[159:128]    (gold_parts.after_parts[159:128]),
      .\gold.u_amt.after_part_q[191:160]    (gold_parts.after_parts[191:160]),
      .\gold.u_amt.before_over_q     (gold_values.before_over),
      .\gold.u_amt.before_value_q    (gold_values.before_value),
      .\gold.u_amt.after_over_q      (gold_values.after_over),
      .\gold.u_amt.after_value_q     (gold_values.after_value),
      .\gate.u_amt.before_qty_q      (gate_operands.before_qty),
      .\gate.u_amt.before_unit_q     (gate_operands.before_unit),
      .\gate.u_amt.after_qty_q       (gate_operands.after_qty),
      .\gate.u_amt.after_unit_q      (gate_operands.after_unit),
      .\gate.u_amt.before_part_q[31:0]      (gate_parts.before_parts[31:0]),
      .\gate.u_amt.before_part_q[63:32]     (gate_parts.before_parts[63:32]),
      .\gate.u_amt.before_part_q[95:64]     (gate_parts.before_parts[95:64]),
      .\gate.u_amt.before_part_q[127:96]    (gate_parts.before_parts[127:96]),
      .\gate.u_amt.before_part_q[159:128]   (gate_parts.before_parts[159:128]),
      .\gate.u_amt.before_part_q[191:160]   (gate_parts.before_parts[191:160]),
      .\gate.u_amt.after_part_q[31:0]       (gate_parts.after_parts[31:0]),
      .\gate.u_amt.after_part_q[63:32]      (gate_parts.after_parts[63:32]),
      .\gate.u_amt.after_part_q[95:64]      (gate_parts.after_parts[95:64]),
      .\gate.u_amt.after_part_q[127:96]     (gate_parts.after_parts[127:96]),
      .\gate.u_amt.after_part_q[159:128]    (gate_parts.after_parts[159:128]),
      .\gate.u_amt.after_part_q[191:160]    (gate_parts.after_parts[191:160]),
      .\gate.u_amt.before_over_q     (gate_values.before_over),
      .\gate.u_amt.before_value_q    (gate_values.before_value),
      .\gate.u_amt.after_over_q      (gate_values.after_over),
      .\gate.u_amt.after_value_q     (gate_values.after_value)
  );

  // Start both designs from the same state, whatever it is
  always_ff @(posedge clk) init <= 1'b0;

  always_comb begin
    if (init) begin
      assume (!trigger);
      assume (gold_operands == gate_operands);
      assume (gold_parts == gate_parts);
      assume (gold_values == gate_values);
    end
  end

  // Every output and every other register is equal in both designs. At each stage of the
  // chains either both designs hold the same items, or each design holds the same item
  // before and after the report, as an outside fill leaves them.
  always_comb begin
    assert (!trigger);
    assert ((gold_operands == gate_operands) ||
            ((gold_operands.before_qty == gold_operands.after_qty) &&
             (gold_operands.before_unit == gold_operands.after_unit) &&
             (gate_operands.before_qty == gate_operands.after_qty) &&
             (gate_operands.before_unit == gate_operands.after_unit)));
    assert ((gold_parts == gate_parts) ||
            ((gold_parts.before_parts == gold_parts.after_parts) &&
             (gate_parts.before_parts == gate_parts.after_parts)));
    assert ((gold_values == gate_values) ||
            ((gold_values.before_over == gold_values.after_over) &&
             (gold_values.before_value == gold_values.after_value) &&
             (gate_values.before_over == gate_values.after_over) &&
             (gate_values.before_value == gate_values.after_value)));
  end

  // Congruence lemmas. Each step of the chains is written below as mrg_exec_amt writes it:
  // the part products of the operands, the saturated value of the parts, the release of the
  // values and the share change of the quantities. A lemma states that a step gives equal
  // results for equal arguments, between the designs or before and after the report within
  // one, or that the release and the share change are zero for equal arguments. Each holds
  // for every value of its arguments, so assuming it restricts no behaviour. It lets the solver
  // pass from equal arguments to equal results as words, where otherwise it would have to take
  // two multipliers apart bit by bit under the case of the disjunction that holds.
  localparam int unsigned ProductWidth = QtyWidth + UnitWidth;

  typedef logic [ProductWidth-1:0] product_t;

  // Part products of one operand pair, element [q][u] of the array in bits (5 - 3q - u) * 32
  function automatic logic [6*32-1:0] parts(input logic [QtyWidth-1:0] qty,
                                            input logic [UnitWidth-1:0] unit);
    for (int q = 0; q < 2; q++) begin
      for (int u = 0; u < 3; u++) begin
        parts[(5-q*3-u)*32+:32] = 32'(qty[q*16+:16]) * 32'(unit[u*16+:16]);
      end
    end
  endfunction

  // Overflow flag and value of the reservation from its six parts
  function automatic logic [AmountWidth:0] value(input logic [6*32-1:0] part);
    product_t row[4];
    product_t sum1;
    product_t carry1;
    product_t sum2;
    product_t carry2;
    product_t total;
    row[0] = product_t'({part[3*32+:32], part[5*32+:32]});
    row[1] = product_t'({part[0*32+:32], part[4*32+:32]}) << 16;
    row[2] = product_t'(part[2*32+:32]) << 16;
    row[3] = product_t'(part[1*32+:32]) << 32;
    sum1   = row[0] ^ row[1] ^ row[2];
    carry1 = ((row[0] & row[1]) | (row[0] & row[2]) | (row[1] & row[2])) << 1;
    sum2   = sum1 ^ carry1 ^ row[3];
    carry2 = ((sum1 & carry1) | (sum1 & row[3]) | (carry1 & row[3])) << 1;
    total  = sum2 + carry2;
    return {|total[ProductWidth-1:AmountWidth], total[AmountWidth-1:0]};
  endfunction

  // Released amount, the saturated reservation before less the one after
  function automatic logic [AmountWidth-1:0] released(input values_t v);
    logic [AmountWidth-1:0] before_amount;
    logic [AmountWidth-1:0] after_amount;
    before_amount = v.before_over ? '1 : v.before_value;
    after_amount  = v.after_over ? '1 : v.after_value;
    return before_amount - after_amount;
  endfunction

  always_comb begin
    if ((gold_operands.before_qty == gate_operands.before_qty) &&
        (gold_operands.before_unit == gate_operands.before_unit)) begin
      assume (parts(gold_operands.before_qty, gold_operands.before_unit) ==
              parts(gate_operands.before_qty, gate_operands.before_unit));
    end
    if ((gold_operands.after_qty == gate_operands.after_qty) &&
        (gold_operands.after_unit == gate_operands.after_unit)) begin
      assume (parts(gold_operands.after_qty, gold_operands.after_unit) ==
              parts(gate_operands.after_qty, gate_operands.after_unit));
    end
    if ((gold_operands.before_qty == gold_operands.after_qty) &&
        (gold_operands.before_unit == gold_operands.after_unit)) begin
      assume (parts(gold_operands.before_qty, gold_operands.before_unit) ==
              parts(gold_operands.after_qty, gold_operands.after_unit));
    end
    if ((gate_operands.before_qty == gate_operands.after_qty) &&
        (gate_operands.before_unit == gate_operands.after_unit)) begin
      assume (parts(gate_operands.before_qty, gate_operands.before_unit) ==
              parts(gate_operands.after_qty, gate_operands.after_unit));
    end
    if ((gold_operands.before_qty == gate_operands.before_qty) &&
        (gold_operands.after_qty == gate_operands.after_qty)) begin
      assume (gold_operands.before_qty - gold_operands.after_qty ==
              gate_operands.before_qty - gate_operands.after_qty);
    end
    if (gold_operands.before_qty == gold_operands.after_qty) begin
      assume (gold_operands.before_qty - gold_operands.after_qty == '0);
    end
    if (gate_operands.before_qty == gate_operands.after_qty) begin
      assume (gate_operands.before_qty - gate_operands.after_qty == '0);
    end

    if (gold_parts.before_parts == gate_parts.before_parts) begin
      assume (value(gold_parts.before_parts) == value(gate_parts.before_parts));
    end
    if (gold_parts.after_parts == gate_parts.after_parts) begin
      assume (value(gold_parts.after_parts) == value(gate_parts.after_parts));
    end
    if (gold_parts.before_parts == gold_parts.after_parts) begin
      assume (value(gold_parts.before_parts) == value(gold_parts.after_parts));
    end
    if (gate_parts.before_parts == gate_parts.after_parts) begin
      assume (value(gate_parts.before_parts) == value(gate_parts.after_parts));
    end

    if (gold_values == gate_values) begin
      assume (released(gold_values) == released(gate_values));
    end
    if ((gold_values.before_over == gold_values.after_over) &&
        (gold_values.before_value == gold_values.after_value)) begin
      assume (released(gold_values) == '0);
    end
    if ((gate_values.before_over == gate_values.after_over) &&
        (gate_values.before_value == gate_values.after_value)) begin
      assume (released(gate_values) == '0);
    end
  end

endmodule
