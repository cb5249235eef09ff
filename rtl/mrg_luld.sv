// Limit-up and limit-down plan entries

module mrg_luld
  import mrg_pkg::*;
#(
    parameter mrg_cfg_t CFG = CFG_SMALL,
    parameter type op_t = mrg_pkg::luld_op_t,
    parameter type class_t = mrg_pkg::class_rec_t,
    parameter type plan_wr_t = mrg_pkg::plan_wr_t
) (
    input logic clk,
    // The assertions also read the reset in their disable condition.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    output logic init_done_o,

    input logic op_valid_i,
    input op_t  op_i,

    // verilator lint_off UNUSEDSIGNAL
    // Only the auction fields of the class are used here.
    input class_t class_i,
    // verilator lint_on UNUSEDSIGNAL

    output logic     plan_wr_valid_o,
    output plan_wr_t plan_wr_o
);

  localparam int unsigned AddrWidth = $clog2(CFG.instruments);
  localparam int unsigned ComputeStages = 5;
  localparam int unsigned PadStages = MdVisible - ComputeStages;
  localparam int unsigned FractionSumWidth = FractionWidth + ExtWidth;
  localparam int unsigned PriceHalfWidth = PriceWidth / 2;
  localparam int unsigned FractionByteWidth = FractionWidth / 2;
  localparam int unsigned PartialWidth = PriceHalfWidth + FractionByteWidth;
  localparam int unsigned ProductWidth = PriceWidth + FractionWidth;
  localparam int unsigned EdgeWidth = PriceWidth + 1;
  localparam logic [FractionWidth-1:0] FractionMax = '1;
  localparam logic [FractionWidth-1:0] RoundHalf = FractionWidth'(1) << (FractionWidth - 1);

  if (PadStages < 1) begin : g_latency_check
    $error("mrg_luld: latency %0d too short", MdVisible);
  end

  if (PriceHalfWidth != FractionWidth || ExtWidth != 3) begin : g_shape_check
    $error("mrg_luld: the fraction tree and the product split assume these widths");
  end

  // Status table word
  typedef struct packed {
    plan_state_e           state;
    logic [ExtWidth-1:0]   extension;
    logic [PriceWidth-1:0] price;
  } status_t;

  typedef struct packed {
    logic                  status;
    logic [AddrWidth-1:0]  instrument;
    status_t               message;
    logic [PriceWidth-1:0] low;
    logic [PriceWidth-1:0] high;
  } op_fields_t;

  // Entry carried beside the collar arithmetic
  typedef struct packed {
    logic [AddrWidth-1:0] instrument;
    plan_rec_t            plan;
  } entry_t;

  localparam int unsigned StatusWidth = $bits(status_t);

  // Clear every status to UNKNOWN after reset
  logic                 init_busy_q;
  logic [AddrWidth-1:0] init_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy_q <= 1'b1;
      init_addr_q <= '0;
    end else if (init_busy_q) begin
      if (32'(init_addr_q) == CFG.instruments - 1) begin
        init_busy_q <= 1'b0;
      end
      init_addr_q <= init_addr_q + 1'b1;
    end
  end

  assign init_done_o = !init_busy_q;

  // U: write the table for a status, read it for a re-band operation
  logic                         op_used;
  logic                         table_rd_en;
  logic                         table_wr_en;
  logic       [  AddrWidth-1:0] table_wr_addr;
  status_t                      table_wr_word;
  logic       [StatusWidth-1:0] table_rd_data;
  op_fields_t                   op_fields;

  assign op_used = op_valid_i && (op_i.status || op_i.reband);
  assign table_rd_en = op_valid_i && op_i.reband;
  assign table_wr_en = init_busy_q || (op_valid_i && op_i.status);
  assign table_wr_addr = init_busy_q ? init_addr_q : AddrWidth'(op_i.instrument);

  assign op_fields.status = op_i.status;
  assign op_fields.instrument = AddrWidth'(op_i.instrument);
  assign op_fields.message.state = op_i.fields.state;
  assign op_fields.message.extension = op_i.fields.extension;
  assign op_fields.message.price = op_i.fields.auction_price;
  assign op_fields.low = op_i.fields.low;
  assign op_fields.high = op_i.fields.high;

  always_comb begin
    table_wr_word = '0;
    if (!init_busy_q) begin
      table_wr_word = op_fields.message;
    end
  end

  mrg_ram_1r1w #(
      .DEPTH(CFG.instruments),
      .WIDTH(StatusWidth)
  ) u_table (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (table_rd_en),
      .rd_addr(AddrWidth'(op_i.instrument)),
      .rd_data(table_rd_data),
      .wr_en  (table_wr_en),
      .wr_addr(table_wr_addr),
      .wr_data(table_wr_word)
  );

  logic       valid1_q;
  op_fields_t op1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= op_used;
    end
  end

  always_ff @(posedge clk) begin
    op1_q <= op_fields;
  end

  // U + 1: pick the message's status or the table's, and form the fraction
  status_t                        table_word;
  status_t                        selected;
  logic                           write1;
  logic    [FractionSumWidth-1:0] fraction_sum;
  logic    [   FractionWidth-1:0] fraction;
  entry_t                         entry1;

  assign table_word = table_rd_data;
  assign selected = op1_q.status ? op1_q.message : table_word;
  assign write1 = valid1_q && (op1_q.status || (table_word.state == PLAN_AUCTION));

  // Reduce the four terms of a + e * s to two in carry-save form, so the fraction takes a
  // single carry chain after the table read.
  logic [FractionSumWidth-1:0] term[4];
  logic [FractionSumWidth-1:0] save_sum;
  logic [FractionSumWidth-1:0] save_carry;
  logic [FractionSumWidth-1:0] reduced_sum;
  logic [FractionSumWidth-1:0] reduced_carry;

  always_comb begin
    term[0] = FractionSumWidth'(class_i.auc_fraction);
    for (int unsigned index = 0; index < ExtWidth; index++) begin
      term[index+1] = selected.extension[index] ? FractionSumWidth'(class_i.auc_step) << index : '0;
    end

    save_sum = term[0] ^ term[1] ^ term[2];
    save_carry = ((term[0] & term[1]) | (term[0] & term[2]) | (term[1] & term[2])) << 1;
    reduced_sum = save_sum ^ save_carry ^ term[3];
    reduced_carry = ((save_sum & save_carry) | (save_sum & term[3]) | (save_carry & term[3])) << 1;

    fraction_sum = reduced_sum + reduced_carry;
    fraction = |fraction_sum[FractionSumWidth-1:FractionWidth] ? FractionMax :
        fraction_sum[FractionWidth-1:0];
  end

  // Take the published edges in CONTINUOUS and zero in every other state
  always_comb begin
    entry1.instrument = op1_q.instrument;
    entry1.plan.state = selected.state;
    entry1.plan.low   = '0;
    entry1.plan.high  = '0;
    if (selected.state == PLAN_CONTINUOUS) begin
      entry1.plan.low  = op1_q.low;
      entry1.plan.high = op1_q.high;
    end
  end

  logic                       valid2_q;
  entry_t                     entry2_q;
  logic   [   PriceWidth-1:0] price2_q;
  logic   [   PriceWidth-1:0] minimum2_q;
  logic   [FractionWidth-1:0] fraction2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid2_q <= 1'b0;
    end else begin
      valid2_q <= write1;
    end
  end

  always_ff @(posedge clk) begin
    entry2_q    <= entry1;
    price2_q    <= selected.price;
    minimum2_q  <= class_i.auc_min;
    fraction2_q <= fraction;
  end

  // U + 2: form the four partial products of P * f, half of P by byte of f, and the edges at
  // the minimum width
  typedef logic [1:0][1:0][PartialWidth-1:0] partials_t;

  partials_t                 partial;
  logic      [EdgeWidth-1:0] low_at_minimum;
  logic      [EdgeWidth-1:0] high_at_minimum;

  assign partial[0][0] = PartialWidth'(price2_q[PriceHalfWidth-1:0]) *
      PartialWidth'(fraction2_q[FractionByteWidth-1:0]);
  assign partial[0][1] = PartialWidth'(price2_q[PriceHalfWidth-1:0]) *
      PartialWidth'(fraction2_q[FractionWidth-1:FractionByteWidth]);
  assign partial[1][0] = PartialWidth'(price2_q[PriceWidth-1:PriceHalfWidth]) *
      PartialWidth'(fraction2_q[FractionByteWidth-1:0]);
  assign partial[1][1] = PartialWidth'(price2_q[PriceWidth-1:PriceHalfWidth]) *
      PartialWidth'(fraction2_q[FractionWidth-1:FractionByteWidth]);
  assign low_at_minimum = EdgeWidth'(price2_q) - EdgeWidth'(minimum2_q);
  assign high_at_minimum = EdgeWidth'(price2_q) + EdgeWidth'(minimum2_q);

  logic                       valid3_q;
  entry_t                     entry3_q;
  logic      [PriceWidth-1:0] price3_q;
  logic      [PriceWidth-1:0] minimum3_q;
  partials_t                  partial3_q;
  logic      [ EdgeWidth-1:0] low_at_minimum3_q;
  logic      [ EdgeWidth-1:0] high_at_minimum3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid3_q <= 1'b0;
    end else begin
      valid3_q <= valid2_q;
    end
  end

  always_ff @(posedge clk) begin
    entry3_q           <= entry2_q;
    price3_q           <= price2_q;
    minimum3_q         <= minimum2_q;
    partial3_q         <= partial;
    low_at_minimum3_q  <= low_at_minimum;
    high_at_minimum3_q <= high_at_minimum;
  end

  // U + 3: sum the partial products with the rounding half
  // The outer two products do not overlap and share one term, and the half goes into the zero
  // low bits of the shifted high-by-low product, so one carry-save step leaves a single
  // addition.
  logic [ProductWidth-1:0] product_term  [3];
  logic [ProductWidth-1:0] product_sum;
  logic [ProductWidth-1:0] product_carry;
  logic [ProductWidth-1:0] rounded;
  logic [  PriceWidth-1:0] collar;

  always_comb begin
    product_term[0] = {partial3_q[1][1], partial3_q[0][0]};
    product_term[1] = ProductWidth'(partial3_q[0][1]) << FractionByteWidth;
    product_term[2] = ProductWidth'({partial3_q[1][0], RoundHalf});

    product_sum = product_term[0] ^ product_term[1] ^ product_term[2];
    product_carry = ((product_term[0] & product_term[1]) | (product_term[0] & product_term[2]) |
                     (product_term[1] & product_term[2])) << 1;
  end

  assign rounded = product_sum + product_carry;
  assign collar  = PriceWidth'(rounded >> FractionWidth);

  logic                    valid4_q;
  entry_t                  entry4_q;
  logic   [PriceWidth-1:0] price4_q;
  logic   [PriceWidth-1:0] minimum4_q;
  logic   [PriceWidth-1:0] collar4_q;
  logic   [ EdgeWidth-1:0] low_at_minimum4_q;
  logic   [ EdgeWidth-1:0] high_at_minimum4_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid4_q <= 1'b0;
    end else begin
      valid4_q <= valid3_q;
    end
  end

  always_ff @(posedge clk) begin
    entry4_q           <= entry3_q;
    price4_q           <= price3_q;
    minimum4_q         <= minimum3_q;
    collar4_q          <= collar;
    low_at_minimum4_q  <= low_at_minimum3_q;
    high_at_minimum4_q <= high_at_minimum3_q;
  end

  // U + 4: form the edges at r beside the compare with m, then select and saturate
  logic   [EdgeWidth-1:0] low_at_collar;
  logic   [EdgeWidth-1:0] high_at_collar;
  logic                   collar_wins;
  logic   [EdgeWidth-1:0] low_edge;
  logic   [EdgeWidth-1:0] high_edge;
  entry_t                 entry;

  assign low_at_collar = EdgeWidth'(price4_q) - EdgeWidth'(collar4_q);
  assign high_at_collar = EdgeWidth'(price4_q) + EdgeWidth'(collar4_q);
  assign collar_wins = collar4_q >= minimum4_q;
  assign low_edge = collar_wins ? low_at_collar : low_at_minimum4_q;
  assign high_edge = collar_wins ? high_at_collar : high_at_minimum4_q;

  always_comb begin
    entry = entry4_q;
    if (entry4_q.plan.state == PLAN_AUCTION) begin
      entry.plan.low  = low_edge[EdgeWidth-1] ? '0 : low_edge[PriceWidth-1:0];
      entry.plan.high = high_edge[EdgeWidth-1] ? '1 : high_edge[PriceWidth-1:0];
    end
  end

  logic   valid5_q;
  entry_t entry5_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid5_q <= 1'b0;
    end else begin
      valid5_q <= valid4_q;
    end
  end

  always_ff @(posedge clk) begin
    entry5_q <= entry;
  end

  // Pad to the band write's cycle
  logic   pad_valid_q[PadStages];
  entry_t pad_entry_q[PadStages];

  for (genvar stage = 0; stage < PadStages; stage++) begin : g_pad
    logic   valid_in;
    entry_t entry_in;

    if (stage == 0) begin : g_first
      assign valid_in = valid5_q;
      assign entry_in = entry5_q;
    end else begin : g_next
      assign valid_in = pad_valid_q[stage-1];
      assign entry_in = pad_entry_q[stage-1];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pad_valid_q[stage] <= 1'b0;
      end else begin
        pad_valid_q[stage] <= valid_in;
      end
    end

    always_ff @(posedge clk) begin
      pad_entry_q[stage] <= entry_in;
    end
  end

  assign plan_wr_valid_o      = pad_valid_q[PadStages-1];
  assign plan_wr_o.instrument = InstrWidth'(pad_entry_q[PadStages-1].instrument);
  assign plan_wr_o.plan       = pad_entry_q[PadStages-1].plan;

`ifndef SYNTHESIS
  // Instruments in auction, kept apart from the table
  logic auction_q[CFG.instruments];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned index = 0; index < CFG.instruments; index++) begin
        auction_q[index] <= 1'b0;
      end
    end else if (op_valid_i && op_i.status) begin
      auction_q[AddrWidth'(op_i.instrument)] <= op_i.fields.state == PLAN_AUCTION;
    end
  end

  // Expected writes from U, and the fields of each entry from U + 1
  typedef struct packed {
    logic [AddrWidth-1:0]  instrument;
    plan_state_e           state;
    logic [PriceWidth-1:0] price;
    logic [PriceWidth-1:0] minimum;
    logic [PriceWidth-1:0] low;
    logic [PriceWidth-1:0] high;
  } probe_t;

  localparam int unsigned ProbeDepth = MdVisible - 1;

  logic   [ MdVisible-1:0] history_valid_q;
  probe_t                  history_q       [ProbeDepth];
  probe_t                  past;
  logic                    expects_write;
  logic   [PriceWidth-1:0] width_low;
  logic   [PriceWidth-1:0] width_high;

  assign expects_write = op_valid_i &&
      (op_i.status || (op_i.reband && auction_q[AddrWidth'(op_i.instrument)]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_valid_q <= '0;
    end else begin
      history_valid_q <= {history_valid_q[MdVisible-2:0], expects_write};
    end
  end

  always_ff @(posedge clk) begin
    history_q[0] <= '{
        op1_q.instrument,
        selected.state,
        selected.price,
        class_i.auc_min,
        op1_q.low,
        op1_q.high
    };
    for (int unsigned stage = 1; stage < ProbeDepth; stage++) begin
      history_q[stage] <= history_q[stage-1];
    end
  end

  assign past       = history_q[ProbeDepth-1];
  assign width_low  = past.price - plan_wr_o.plan.low;
  assign width_high = plan_wr_o.plan.high - past.price;

  // Write exactly MdVisible cycles after each status and re-band in auction
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_wr_valid_o == history_valid_q[MdVisible-1])
  else $error("mrg_luld: plan write out of step with its operation");

  // Entry for the operation's instrument and state
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_wr_valid_o |->
      32'(plan_wr_o.instrument) == 32'(past.instrument) && plan_wr_o.plan.state == past.state)
  else $error("mrg_luld: plan write for the wrong operation");

  assert property (@(posedge clk) disable iff (!rst_n)
      plan_wr_valid_o |-> plan_wr_o.plan.state inside {PLAN_NONE, PLAN_CONTINUOUS, PLAN_AUCTION,
                                                       PLAN_HALTED})
  else $error("mrg_luld: plan write of state %0d", plan_wr_o.plan.state);

  // A collar contains P and is at least m wide on every side that did not saturate
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_wr_valid_o && plan_wr_o.plan.state == PLAN_AUCTION |->
      plan_wr_o.plan.low <= past.price && past.price <= plan_wr_o.plan.high)
  else $error("mrg_luld: collar excludes its reference price");

  assert property (@(posedge clk) disable iff (!rst_n)
      plan_wr_valid_o && plan_wr_o.plan.state == PLAN_AUCTION && plan_wr_o.plan.low != '0 |->
      width_low >= past.minimum)
  else $error("mrg_luld: collar low side narrower than the minimum");

  assert property (@(posedge clk) disable iff (!rst_n)
      plan_wr_valid_o && plan_wr_o.plan.state == PLAN_AUCTION && plan_wr_o.plan.high != '1 |->
      width_high >= past.minimum)
  else $error("mrg_luld: collar high side narrower than the minimum");

  assert property (@(posedge clk) disable iff (!rst_n)
      plan_wr_valid_o && plan_wr_o.plan.state == PLAN_AUCTION &&
      plan_wr_o.plan.low != '0 && plan_wr_o.plan.high != '1 |->
      width_low == width_high)
  else $error("mrg_luld: collar not symmetric about its reference price");

  // Published edges pass unchanged, and other states carry zero edges
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_wr_valid_o && plan_wr_o.plan.state == PLAN_CONTINUOUS |->
      plan_wr_o.plan.low == past.low && plan_wr_o.plan.high == past.high)
  else $error("mrg_luld: published edges changed");

  assert property (@(posedge clk) disable iff (!rst_n)
      plan_wr_valid_o && plan_wr_o.plan.state inside {PLAN_NONE, PLAN_HALTED} |->
      plan_wr_o.plan.low == '0 && plan_wr_o.plan.high == '0)
  else $error("mrg_luld: edges set outside CONTINUOUS and AUCTION");

  // Operations only after the initialization, one kind at a time, within the build
  assert property (@(posedge clk) disable iff (!rst_n) init_busy_q |-> !op_valid_i)
  else $error("mrg_luld: operation during initialization");

  assert property (@(posedge clk) disable iff (!rst_n) op_valid_i |-> !(op_i.status && op_i.reband))
  else $error("mrg_luld: operation both status and re-band");

  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid_i |-> 32'(op_i.instrument) < CFG.instruments)
  else $error("mrg_luld: instrument %0d out of range", op_i.instrument);

  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid_i && op_i.status |-> op_i.fields.state inside {PLAN_NONE, PLAN_CONTINUOUS,
                                                               PLAN_AUCTION, PLAN_HALTED})
  else $error("mrg_luld: status of state %0d", op_i.fields.state);

  // The table is written in the cycle that re-band operations read it, so a read and a write
  // must never meet, or the read would miss a status.
  assert property (@(posedge clk) disable iff (!rst_n) !(table_rd_en && table_wr_en))
  else $error("mrg_luld: status table read and write in one cycle");

  // Control outputs known out of reset
  logic [1:0] controls;

  assign controls = {plan_wr_valid_o, init_done_o};

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(controls))
  else $error("mrg_luld: unknown control output");

  // Plan write of a re-band operation, which only an instrument in auction makes
  logic [MdVisible-1:0] history_reband_q;
  logic                 reband_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_reband_q <= '0;
    end else begin
      history_reband_q <= {history_reband_q[MdVisible-2:0], op_valid_i && op_i.reband};
    end
  end

  assign reband_write = plan_wr_valid_o && history_reband_q[MdVisible-1] &&
      plan_wr_o.plan.state == PLAN_AUCTION;

  cp_reband_auction :
  cover property (@(posedge clk) disable iff (!rst_n) reband_write);
`endif

endmodule
