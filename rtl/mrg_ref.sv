// Instrument reference tables

module mrg_ref
  import mrg_pkg::*;
#(
    parameter mrg_cfg_t CFG = CFG_SMALL,
    parameter type req_t = ref_req_t,
    parameter type rsp_t = ref_rsp_t,
    parameter type ins_wr_t = instr_wr_t,
    parameter type band_wr_t = mrg_pkg::band_wr_t,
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

    input  logic [L-1:0] rd_valid_i,
    input  req_t [L-1:0] rd_req_i,
    output rsp_t [L-1:0] rd_rsp_o,

    input  logic                  cls_rd_valid_i,
    input  logic [InstrWidth-1:0] cls_rd_instrument_i,
    output logic [ClassWidth-1:0] cls_rd_class_o
);

  localparam int unsigned Depth = CFG.instruments;
  localparam int unsigned IndexWidth = unsigned'($clog2(Depth));
  localparam int unsigned InstrBits = $bits(ins_wr_i.instr);
  localparam int unsigned BandBits = $bits(band_wr_i.band);
  localparam logic [IndexWidth-1:0] LastIndex = IndexWidth'(Depth - 1);

  // Clear every table after reset
  logic init_done_q;
  logic [IndexWidth-1:0] init_index_q;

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

  // Select table writes
  logic ins_write;
  logic band_write;
  logic instr_wr_en;
  logic [IndexWidth-1:0] instr_wr_addr;
  logic [InstrBits-1:0] instr_wr_data;
  logic [ClassWidth-1:0] class_wr_data;
  logic band_wr_en;
  logic [IndexWidth-1:0] band_wr_addr;
  logic [BandBits-1:0] band_wr_data;

  assign ins_write  = ins_valid_q2 && 32'(ins_q2.instrument) < Depth;
  assign band_write = band_wr_valid_i && 32'(band_wr_i.instrument) < Depth;

  always_comb begin
    if (!init_done_q) begin
      instr_wr_en = 1'b1;
      instr_wr_addr = init_index_q;
      instr_wr_data = '0;
      class_wr_data = '0;
      band_wr_en = 1'b1;
      band_wr_addr = init_index_q;
      band_wr_data = '0;
    end else begin
      instr_wr_en = ins_write;
      instr_wr_addr = ins_q2.instrument[IndexWidth-1:0];
      instr_wr_data = ins_q2.instr;
      class_wr_data = ins_q2.instr.iclass;
      band_wr_en = band_write;
      band_wr_addr = band_wr_i.instrument[IndexWidth-1:0];
      band_wr_data = band_wr_i.band;
    end
  end

  // Order lane replicas
  for (genvar lane = 0; lane < L; lane++) begin : g_lane
    logic [IndexWidth-1:0] rd_addr;
    logic [ InstrBits-1:0] instr_rd_data;
    logic [  BandBits-1:0] band_rd_data;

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

    always_comb begin
      rd_rsp_o[lane] = '0;
      rd_rsp_o[lane].instr = instr_rd_data;
      rd_rsp_o[lane].band = band_rd_data;
    end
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

  a_no_read_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done_o |-> rd_valid_i == '0)
  else $error("mrg_ref: order read during initialization");

  a_class_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      cls_rd_valid_i |-> 32'(cls_rd_instrument_i) < Depth)
  else $error("mrg_ref: class read of instrument %0d out of range", cls_rd_instrument_i);
`endif

endmodule
