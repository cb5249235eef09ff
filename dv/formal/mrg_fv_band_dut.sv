// Instrument table and collars under proof

module mrg_fv_band_dut
  import mrg_pkg::*;
  import mrg_fv_pkg::*;
#(
    localparam mrg_cfg_t CFG = FvBandCfg,
    localparam int unsigned L = CFG.ord_lanes,
    localparam int unsigned Depth = CFG.instruments,
    localparam int unsigned IndexWidth = $clog2(Depth),
    localparam int unsigned SecIndexWidth = $clog2(CFG.securities)
) (
    input logic clk,
    input logic rst_n,

    output logic init_done_o,

    input logic      ins_wr_valid_i,
    input instr_wr_t ins_wr_i,
    input logic      band_wr_valid_i,
    input band_wr_t  band_wr_i,
    input logic      plan_wr_valid_i,
    input plan_wr_t  plan_wr_i,

    input logic       [L-1:0] early_valid_i,
    input ord_early_t [L-1:0] early_i,
    input logic       [L-1:0] msg_valid_i,
    input ord_msg_t   [L-1:0] msg_i,

    output logic      [L-1:0] res_valid_o,
    output lane_res_t [L-1:0] res_o,

    // Table contents of each lane replica
    output instr_rec_t [         L-1:0][Depth-1:0] instr_word_o,
    output band_rec_t  [         L-1:0][Depth-1:0] band_word_o,
    output plan_rec_t  [         L-1:0][Depth-1:0] plan_word_o,
    output logic       [IndexWidth-1:0]            init_index_o
);

  // Instrument record as mrg_ref stores it, with the security cut to the security count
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

  ref_req_t [L-1:0] ref_req;
  ref_rsp_t [L-1:0] ref_rsp;
  logic [ClassWidth-1:0] cls_rd_class;

  mrg_ref #(
      .CFG      (CFG),
      .req_t    (ref_req_t),
      .rsp_t    (ref_rsp_t),
      .ins_wr_t (instr_wr_t),
      .band_wr_t(band_wr_t),
      .plan_wr_t(plan_wr_t)
  ) u_ref (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .init_done_o            (init_done_o),
      .ins_wr_valid_i         (ins_wr_valid_i),
      .ins_wr_i               (ins_wr_i),
      .band_wr_valid_i        (band_wr_valid_i),
      .band_wr_i              (band_wr_i),
      .plan_wr_valid_i        (plan_wr_valid_i),
      .plan_wr_i              (plan_wr_i),
      .sec_wr_valid_i         (1'b0),
      .sec_wr_i               ('0),
      .rd_valid_i             (msg_valid_i),
      .rd_req_i               (ref_req),
      .rd_rsp_o               (ref_rsp),
      .sec_rsp_o              (),
      .rpt_ins_rd_valid_i     (1'b0),
      .rpt_ins_rd_instrument_i('0),
      .rpt_ins_o              (),
      .cls_rd_valid_i         (1'b0),
      .cls_rd_instrument_i    ('0),
      .cls_rd_class_o         (cls_rd_class)
  );

  for (genvar lane = 0; lane < L; lane++) begin : g_lane
    assign ref_req[lane].instrument = msg_i[lane].instrument;

    mrg_collar #(
        .CFG    (CFG),
        .msg_t  (ord_msg_t),
        .early_t(ord_early_t),
        .rsp_t  (ref_rsp_t),
        .res_t  (lane_res_t)
    ) u_collar (
        .clk          (clk),
        .rst_n        (rst_n),
        .early_valid_i(early_valid_i[lane]),
        .early_i      (early_i[lane]),
        .msg_valid_i  (msg_valid_i[lane]),
        .msg_i        (msg_i[lane]),
        .ref_rsp_i    (ref_rsp[lane]),
        .res_valid_o  (res_valid_o[lane]),
        .res_o        (res_o[lane])
    );

    // Bring out the replica's words
    for (genvar index = 0; index < Depth; index++) begin : g_word
      instr_row_t row;

      assign row = u_ref.g_lane[lane].u_instr_ram.g_flops.words[index];

      always_comb begin
        instr_word_o[lane][index] = '0;
        instr_word_o[lane][index].valid = row.valid;
        instr_word_o[lane][index].restricted = row.restricted;
        instr_word_o[lane][index].iclass = row.iclass;
        instr_word_o[lane][index].tick = row.tick;
        instr_word_o[lane][index].max_qty = row.max_qty;
        instr_word_o[lane][index].max_notional = row.max_notional;
        instr_word_o[lane][index].security = SecWidth'(row.security);
        instr_word_o[lane][index].plan_required = row.plan_required;
      end

      assign band_word_o[lane][index] = u_ref.g_lane[lane].u_band_ram.g_flops.words[index];
      assign plan_word_o[lane][index] = u_ref.g_lane[lane].u_plan_ram.g_flops.words[index];
    end
  end

  assign init_index_o = u_ref.init_index_q;

  logic unused;
  assign unused = ^cls_rd_class;

endmodule
