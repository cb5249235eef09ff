// Instrument reference tables

module mrg_ref
  import mrg_pkg::*;
#(
    parameter mrg_cfg_t CFG = CFG_SMALL,
    parameter type req_t = ref_req_t,
    parameter type rsp_t = ref_rsp_t,
    parameter type ins_wr_t = instr_wr_t,
    parameter type band_wr_t = mrg_pkg::band_wr_t,
    parameter type plan_wr_t = mrg_pkg::plan_wr_t,
    parameter type lim_t = sec_lim_t,
    parameter type sec_wr_t = mrg_pkg::sec_wr_t,
    parameter type rpt_ins_t = ins_rpt_t,
    localparam int unsigned L = CFG.ord_lanes
) (
    input logic clk,
    // The assertions also read the reset in their disable condition.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    output logic init_done_o,

    input logic     ins_wr_valid_i,
    input ins_wr_t  ins_wr_i,
    input logic     band_wr_valid_i,
    input band_wr_t band_wr_i,
    input logic     plan_wr_valid_i,
    input plan_wr_t plan_wr_i,
    input logic     sec_wr_valid_i,
    input sec_wr_t  sec_wr_i,

    input  logic [L-1:0] rd_valid_i,
    input  req_t [L-1:0] rd_req_i,
    output rsp_t [L-1:0] rd_rsp_o,

    // Limits of the security that the instrument read returned, in A + 3
    output lim_t [L-1:0] sec_rsp_o,

    // Report copy for outside fills, address in R + 1 and data in R + 2
    input  logic                      rpt_ins_rd_valid_i,
    input  logic     [InstrWidth-1:0] rpt_ins_rd_instrument_i,
    output rpt_ins_t                  rpt_ins_o,

    input  logic                  cls_rd_valid_i,
    input  logic [InstrWidth-1:0] cls_rd_instrument_i,
    output logic [ClassWidth-1:0] cls_rd_class_o
);

  localparam int unsigned Depth = CFG.instruments;
  localparam int unsigned IndexWidth = unsigned'($clog2(Depth));
  localparam int unsigned SecDepth = CFG.securities;
  localparam int unsigned SecIndexWidth = unsigned'($clog2(SecDepth));
  localparam int unsigned SweepDepth = (SecDepth > Depth) ? SecDepth : Depth;
  localparam int unsigned SweepWidth = unsigned'($clog2(SweepDepth));
  localparam int unsigned BandBits = $bits(band_wr_i.band);
  localparam int unsigned PlanBits = $bits(plan_wr_i.plan);
  localparam int unsigned LimBits = $bits(lim_t);
  localparam logic [SweepWidth-1:0] LastIndex = SweepWidth'(SweepDepth - 1);

  if (SecDepth < 2 || SecIndexWidth > SecWidth || (SecDepth & (SecDepth - 1)) != 0)
  begin : g_sec_check
    $error("mrg_ref: the security count must be a power of two from 2 to 2^%0d", SecWidth);
  end

  // One sweep clears every table, so a security count past the instrument count lengthens it
  localparam int unsigned InitSlack = 64;

  if (SweepDepth > Depth + InitSlack) begin : g_sweep_check
    $error(
        "mrg_ref: the security table would outlast the instrument sweep by over %0d cycles",
        InitSlack
    );
  end

  // Instrument record as stored, with the security reduced modulo the security count
  typedef struct packed {
    logic                     valid;
    logic                     restricted;
    logic [ClassWidth-1:0]    iclass;
    logic [TickWidth-1:0]     tick;
    logic [QtyWidth-1:0]      max_qty;
    logic [AmountWidth-1:0]   max_notional;
    logic [SecIndexWidth-1:0] security;
    logic                     plan_required;
  } instr_row_t;

  // Report copy as stored
  typedef struct packed {
    logic                     valid;
    logic [TickWidth-1:0]     tick;
    logic [SecIndexWidth-1:0] security;
  } rpt_row_t;

  localparam int unsigned InstrBits = $bits(instr_row_t);
  localparam int unsigned RptBits = $bits(rpt_row_t);

  // Clear every table after reset
  logic init_done_q;
  logic [SweepWidth-1:0] init_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q  <= 1'b0;
      init_index_q <= '0;
    end else if (!init_done_q) begin
      init_index_q <= init_index_q + 1'b1;
      if (init_index_q == LastIndex) init_done_q <= 1'b1;
    end
  end

  assign init_done_o = init_done_q;

  // Delay instrument commits by two cycles to meet the visibility rule
  logic ins_valid_q1;
  logic ins_valid_q2;
  ins_wr_t ins_q1;
  ins_wr_t ins_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ins_valid_q1 <= 1'b0;
      ins_valid_q2 <= 1'b0;
    end else begin
      ins_valid_q1 <= ins_wr_valid_i;
      ins_valid_q2 <= ins_valid_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (ins_wr_valid_i) ins_q1 <= ins_wr_i;
    if (ins_valid_q1) ins_q2 <= ins_q1;
  end

  // Delay security limit commits by three cycles, so the dependent read in A + 2 of an
  // arrival A >= W + 3 sees them
  localparam int unsigned SecDelay = 3;

  logic    [SecDelay-1:0] sec_valid_q;
  sec_wr_t                sec_q       [SecDelay];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sec_valid_q <= '0;
    else sec_valid_q <= {sec_valid_q[SecDelay-2:0], sec_wr_valid_i};
  end

  always_ff @(posedge clk) begin
    if (sec_wr_valid_i) sec_q[0] <= sec_wr_i;
    for (int stage = 1; stage < SecDelay; stage++) begin
      if (sec_valid_q[stage-1]) sec_q[stage] <= sec_q[stage-1];
    end
  end

  // Select table writes
  logic ins_write;
  logic band_write;
  logic plan_write;
  logic sec_write;
  logic instr_wr_en;
  logic [IndexWidth-1:0] instr_wr_addr;
  instr_row_t instr_wr_data;
  logic [ClassWidth-1:0] class_wr_data;
  rpt_row_t rpt_wr_data;
  logic band_wr_en;
  logic [IndexWidth-1:0] band_wr_addr;
  logic [BandBits-1:0] band_wr_data;
  logic plan_wr_en;
  logic [IndexWidth-1:0] plan_wr_addr;
  logic [PlanBits-1:0] plan_wr_data;
  logic sec_wr_en;
  logic [SecIndexWidth-1:0] sec_wr_addr;
  logic [LimBits-1:0] sec_wr_data;

  assign ins_write  = ins_valid_q2 && 32'(ins_q2.instrument) < Depth;
  assign band_write = band_wr_valid_i && 32'(band_wr_i.instrument) < Depth;
  assign plan_write = plan_wr_valid_i && 32'(plan_wr_i.instrument) < Depth;
  assign sec_write  = sec_valid_q[SecDelay-1] && 32'(sec_q[SecDelay-1].security) < SecDepth;

  always_comb begin
    if (!init_done_q) begin
      instr_wr_en = 1'b1;
      instr_wr_addr = init_index_q[IndexWidth-1:0];
      instr_wr_data = '0;
      class_wr_data = '0;
      rpt_wr_data = '0;
      band_wr_en = 1'b1;
      band_wr_addr = init_index_q[IndexWidth-1:0];
      band_wr_data = '0;
      plan_wr_en = 1'b1;
      plan_wr_addr = init_index_q[IndexWidth-1:0];
      plan_wr_data = '0;
      sec_wr_en = 1'b1;
      sec_wr_addr = init_index_q[SecIndexWidth-1:0];
      sec_wr_data = '0;
    end else begin
      instr_wr_en = ins_write;
      instr_wr_addr = ins_q2.instrument[IndexWidth-1:0];
      instr_wr_data.valid = ins_q2.instr.valid;
      instr_wr_data.restricted = ins_q2.instr.restricted;
      instr_wr_data.iclass = ins_q2.instr.iclass;
      instr_wr_data.tick = ins_q2.instr.tick;
      instr_wr_data.max_qty = ins_q2.instr.max_qty;
      instr_wr_data.max_notional = ins_q2.instr.max_notional;
      instr_wr_data.security = ins_q2.instr.security[SecIndexWidth-1:0];
      instr_wr_data.plan_required = ins_q2.instr.plan_required;
      class_wr_data = ins_q2.instr.iclass;
      rpt_wr_data.valid = ins_q2.instr.valid;
      rpt_wr_data.tick = ins_q2.instr.tick;
      rpt_wr_data.security = ins_q2.instr.security[SecIndexWidth-1:0];
      band_wr_en = band_write;
      band_wr_addr = band_wr_i.instrument[IndexWidth-1:0];
      band_wr_data = band_wr_i.band;
      plan_wr_en = plan_write;
      plan_wr_addr = plan_wr_i.instrument[IndexWidth-1:0];
      plan_wr_data = plan_wr_i.plan;
      sec_wr_en = sec_write;
      sec_wr_addr = sec_q[SecDelay-1].security[SecIndexWidth-1:0];
      sec_wr_data = sec_q[SecDelay-1].limits;
    end
  end

  // Order lane replicas
  for (genvar lane = 0; lane < L; lane++) begin : g_lane
    logic       [   IndexWidth-1:0] rd_addr;
    instr_row_t                     instr_rd_data;
    logic       [     BandBits-1:0] band_rd_data;
    logic       [     PlanBits-1:0] plan_rd_data;
    logic                           sec_rd_en_q;
    logic       [SecIndexWidth-1:0] sec_rd_addr;
    logic       [      LimBits-1:0] sec_rd_data;

    // Read entry 0 for an instrument out of range, which the lane rejects anyway
    assign rd_addr = 32'(rd_req_i[lane].instrument) < Depth ?
        rd_req_i[lane].instrument[IndexWidth-1:0] : '0;

    mrg_ram_1r1w #(
        .DEPTH(Depth),
        .WIDTH(InstrBits)
    ) u_instr_ram (
        .clk    (clk),
        .rst_n  (rst_n),
        .rd_en  (rd_valid_i[lane]),
        .rd_addr(rd_addr),
        .rd_data(instr_rd_data),
        .wr_en  (instr_wr_en),
        .wr_addr(instr_wr_addr),
        .wr_data(instr_wr_data)
    );

    mrg_ram_1r1w #(
        .DEPTH(Depth),
        .WIDTH(BandBits)
    ) u_band_ram (
        .clk    (clk),
        .rst_n  (rst_n),
        .rd_en  (rd_valid_i[lane]),
        .rd_addr(rd_addr),
        .rd_data(band_rd_data),
        .wr_en  (band_wr_en),
        .wr_addr(band_wr_addr),
        .wr_data(band_wr_data)
    );

    mrg_ram_1r1w #(
        .DEPTH(Depth),
        .WIDTH(PlanBits)
    ) u_plan_ram (
        .clk    (clk),
        .rst_n  (rst_n),
        .rd_en  (rd_valid_i[lane]),
        .rd_addr(rd_addr),
        .rd_data(plan_rd_data),
        .wr_en  (plan_wr_en),
        .wr_addr(plan_wr_addr),
        .wr_data(plan_wr_data)
    );

    always_comb begin
      rd_rsp_o[lane] = '0;
      rd_rsp_o[lane].instr.valid = instr_rd_data.valid;
      rd_rsp_o[lane].instr.restricted = instr_rd_data.restricted;
      rd_rsp_o[lane].instr.iclass = instr_rd_data.iclass;
      rd_rsp_o[lane].instr.tick = instr_rd_data.tick;
      rd_rsp_o[lane].instr.max_qty = instr_rd_data.max_qty;
      rd_rsp_o[lane].instr.max_notional = instr_rd_data.max_notional;
      rd_rsp_o[lane].instr.security = SecWidth'(instr_rd_data.security);
      rd_rsp_o[lane].instr.plan_required = instr_rd_data.plan_required;
      rd_rsp_o[lane].band = band_rd_data;
      rd_rsp_o[lane].plan = plan_rd_data;
    end

    // Read the limits in A + 2 with the security just read
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) sec_rd_en_q <= 1'b0;
      else sec_rd_en_q <= rd_valid_i[lane];
    end

    assign sec_rd_addr = instr_rd_data.security;

    mrg_ram_1r1w #(
        .DEPTH(SecDepth),
        .WIDTH(LimBits)
    ) u_sec_ram (
        .clk    (clk),
        .rst_n  (rst_n),
        .rd_en  (sec_rd_en_q),
        .rd_addr(sec_rd_addr),
        .rd_data(sec_rd_data),
        .wr_en  (sec_wr_en),
        .wr_addr(sec_wr_addr),
        .wr_data(sec_wr_data)
    );

    assign sec_rsp_o[lane] = sec_rd_data;
  end

  // Report copy for outside fills
  logic     [IndexWidth-1:0] rpt_rd_addr;
  rpt_row_t                  rpt_rd_data;

  assign rpt_rd_addr = rpt_ins_rd_instrument_i[IndexWidth-1:0];

  mrg_ram_1r1w #(
      .DEPTH(Depth),
      .WIDTH(RptBits)
  ) u_rpt_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (rpt_ins_rd_valid_i),
      .rd_addr(rpt_rd_addr),
      .rd_data(rpt_rd_data),
      .wr_en  (instr_wr_en),
      .wr_addr(instr_wr_addr),
      .wr_data(rpt_wr_data)
  );

  always_comb begin
    rpt_ins_o = '0;
    rpt_ins_o.valid = rpt_rd_data.valid;
    rpt_ins_o.tick = rpt_rd_data.tick;
    rpt_ins_o.security = SecWidth'(rpt_rd_data.security);
  end

  // Class copy for the market-data path
  logic [IndexWidth-1:0] cls_rd_addr;
  logic [ClassWidth-1:0] cls_ram_class;
  logic cls_forward_q;
  logic [ClassWidth-1:0] cls_forward_class_q;

  assign cls_rd_addr = cls_rd_instrument_i[IndexWidth-1:0];

  mrg_ram_1r1w #(
      .DEPTH(Depth),
      .WIDTH(ClassWidth)
  ) u_class_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (cls_rd_valid_i),
      .rd_addr(cls_rd_addr),
      .rd_data(cls_ram_class),
      .wr_en  (instr_wr_en),
      .wr_addr(instr_wr_addr),
      .wr_data(class_wr_data)
  );

  // Forward a commit written in the read cycle, because the class copy is written together with
  // the lane replicas one cycle after market data must already see it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cls_forward_q <= 1'b0;
    end else begin
      cls_forward_q <= cls_rd_valid_i && init_done_q && ins_write &&
          ins_q2.instrument == cls_rd_instrument_i;
    end
  end

  always_ff @(posedge clk) begin
    if (cls_rd_valid_i) cls_forward_class_q <= ins_q2.instr.iclass;
  end

  assign cls_rd_class_o = cls_forward_q ? cls_forward_class_q : cls_ram_class;

  // Upper bits of the security, which the tables drop
  logic unused_security;
  assign unused_security = ^{ins_q2.instr.security, sec_q[SecDelay-1].security};

`ifndef SYNTHESIS
  // Assertions
  a_init_done_stays :
  assert property (@(posedge clk) disable iff (!rst_n) init_done_o |=> init_done_o)
  else $error("mrg_ref: init_done_o fell outside reset");

  a_no_commit_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done_o |-> !ins_wr_valid_i)
  else $error("mrg_ref: instrument commit during initialization");

  a_no_band_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done_o |-> !band_wr_valid_i)
  else $error("mrg_ref: band write during initialization");

  a_no_plan_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done_o |-> !plan_wr_valid_i)
  else $error("mrg_ref: plan write during initialization");

  a_plan_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_wr_valid_i |-> 32'(plan_wr_i.instrument) < Depth)
  else $error("mrg_ref: plan write of instrument %0d out of range", plan_wr_i.instrument);

  a_no_sec_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done_o |-> !sec_wr_valid_i)
  else $error("mrg_ref: security limits commit during initialization");

  a_no_read_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done_o |-> rd_valid_i == '0)
  else $error("mrg_ref: order read during initialization");

  a_no_rpt_read_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done_o |-> !rpt_ins_rd_valid_i)
  else $error("mrg_ref: report read during initialization");

  a_class_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      cls_rd_valid_i |-> 32'(cls_rd_instrument_i) < Depth)
  else $error("mrg_ref: class read of instrument %0d out of range", cls_rd_instrument_i);

  a_rpt_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      rpt_ins_rd_valid_i |-> 32'(rpt_ins_rd_instrument_i) < Depth)
  else $error("mrg_ref: report read of instrument %0d out of range", rpt_ins_rd_instrument_i);
`endif

endmodule
