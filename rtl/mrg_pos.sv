// Share limits per security

module mrg_pos
  import mrg_pkg::*;
#(
    parameter mrg_cfg_t CFG = CFG_SMALL,
    parameter type iss_t = ord_iss_t,
    parameter type grp_iss_t = mrg_pkg::grp_iss_t,
    parameter type pos_lane_t = mrg_pkg::pos_lane_t,
    parameter type look_t = oid_look_t,
    parameter type amt_t = pos_amt_t,
    parameter type snap_req_t = pos_snap_req_t,
    parameter type snap_rsp_t = pos_snap_rsp_t
) (
    input  logic clk,
    // The assertions also read the reset in their disable condition.
    // verilator lint_off SYNCASYNCNET
    input  logic rst_n,
    // verilator lint_on SYNCASYNCNET
    output logic init_done_o,

    // Order stream
    input  logic                        iss_valid_i,
    input  iss_t                        iss_i,
    input  grp_iss_t                    grp_iss_i,
    input  logic                        pos_valid_i,
    input  pos_lane_t                   pos_i,
    input  logic                        look_valid_i,
    input  look_t                       look_i,
    output logic      [ReasonWidth-1:0] reason_o,
    input  logic                        commit_valid_i,
    input  logic                        commit_accept_i,

    // Report stream
    input logic amt_valid_i,
    input amt_t amt_i,

    // Share read
    input  logic      snap_valid_i,
    input  snap_req_t snap_i,
    output logic      snap_valid_o,
    output snap_rsp_t snap_o
);

  localparam int unsigned AddrWidth = (CFG.securities > 1) ? $clog2(CFG.securities) : 1;
  localparam logic [AddrWidth-1:0] LastSecurity = AddrWidth'(CFG.securities - 1);
  localparam int unsigned Sides = 2;

  // Order copies 0 to 3 and the report copy
  localparam int unsigned Copies = LegMax + 1;
  localparam int unsigned OwnCopy = LegMax;
  localparam int unsigned SnapCopy = LegMax - 1;

  logic init_busy_q;
  logic [AddrWidth-1:0] init_addr_q;

  // Order copies as the order stream drives them, and with the share read on copy 3
  logic [LegMax-1:0] ord_rd_en;
  logic [LegMax-1:0][Sides-1:0] ord_res_rd_en;
  logic [LegMax-1:0][AddrWidth-1:0] ord_rd_addr;
  logic [LegMax-1:0] rd_en;
  logic [LegMax-1:0][Sides-1:0] res_rd_en;
  logic [LegMax-1:0][AddrWidth-1:0] rd_addr;
  logic [LegMax-1:0][LegMax-1:0][Sides-1:0][ShareWidth-1:0] res_rd;
  logic [LegMax-1:0][LegMax-1:0][Sides-1:0][ShareWidth-1:0] rel_rd;
  logic [LegMax-1:0][ShareWidth-1:0] pos_rd;

  // Reserved writes, one per leg table
  logic [LegMax-1:0][Sides-1:0] res_wr_en;
  logic [LegMax-1:0][AddrWidth-1:0] res_wr_addr;
  logic [LegMax-1:0][ShareWidth-1:0] res_wr_data;

  // Report copies and the report-side writes
  logic [LegMax-1:0] own_rel_rd_en;
  logic [LegMax-1:0][AddrWidth-1:0] own_rel_rd_addr;
  logic [LegMax-1:0][Sides-1:0][ShareWidth-1:0] own_rel_rd;
  logic own_pos_rd_en;
  logic [AddrWidth-1:0] own_pos_rd_addr;
  logic [ShareWidth-1:0] own_pos_rd;
  logic [LegMax-1:0] rel_wr_en;
  logic [LegMax-1:0][AddrWidth-1:0] rel_wr_addr;
  logic [LegMax-1:0][Sides-1:0][ShareWidth-1:0] rel_wr_data;
  logic pos_wr_en;
  logic [AddrWidth-1:0] pos_wr_addr;
  logic [ShareWidth-1:0] pos_wr_data;

  // Share read
  logic snap_rd;
  logic [AddrWidth-1:0] snap_rd_addr;

  // Clear every security after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy_q <= 1'b1;
      init_addr_q <= '0;
      init_done_o <= 1'b0;
    end else if (init_busy_q) begin
      init_addr_q <= init_addr_q + AddrWidth'(1);
      if (init_addr_q == LastSecurity) begin
        init_busy_q <= 1'b0;
        init_done_o <= 1'b1;
      end
    end
  end

  // Order stream
  mrg_pos_ord #(
      .CFG       (CFG),
      .iss_t     (iss_t),
      .grp_iss_t (grp_iss_t),
      .pos_lane_t(pos_lane_t),
      .look_t    (look_t)
  ) u_ord (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_valid_i   (init_busy_q),
      .init_addr_i    (init_addr_q),
      .iss_valid_i    (iss_valid_i),
      .iss_i          (iss_i),
      .grp_iss_i      (grp_iss_i),
      .pos_valid_i    (pos_valid_i),
      .pos_i          (pos_i),
      .look_valid_i   (look_valid_i),
      .look_i         (look_i),
      .reason_o       (reason_o),
      .commit_valid_i (commit_valid_i),
      .commit_accept_i(commit_accept_i),
      .rd_en_o        (ord_rd_en),
      .res_rd_en_o    (ord_res_rd_en),
      .rd_addr_o      (ord_rd_addr),
      .res_rd_i       (res_rd),
      .rel_rd_i       (rel_rd),
      .pos_rd_i       (pos_rd),
      .res_wr_en_o    (res_wr_en),
      .res_wr_addr_o  (res_wr_addr),
      .res_wr_data_o  (res_wr_data)
  );

  // Report stream and share read
  mrg_pos_rpt #(
      .CFG       (CFG),
      .amt_t     (amt_t),
      .snap_req_t(snap_req_t),
      .snap_rsp_t(snap_rsp_t)
  ) u_rpt (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_valid_i  (init_busy_q),
      .init_addr_i   (init_addr_q),
      .amt_valid_i   (amt_valid_i),
      .amt_i         (amt_i),
      .rel_rd_en_o   (own_rel_rd_en),
      .rel_rd_addr_o (own_rel_rd_addr),
      .rel_rd_i      (own_rel_rd),
      .pos_rd_en_o   (own_pos_rd_en),
      .pos_rd_addr_o (own_pos_rd_addr),
      .pos_rd_i      (own_pos_rd),
      .rel_wr_en_o   (rel_wr_en),
      .rel_wr_addr_o (rel_wr_addr),
      .rel_wr_data_o (rel_wr_data),
      .pos_wr_en_o   (pos_wr_en),
      .pos_wr_addr_o (pos_wr_addr),
      .pos_wr_data_o (pos_wr_data),
      .snap_valid_i  (snap_valid_i),
      .snap_i        (snap_i),
      .snap_busy_i   (ord_rd_en[SnapCopy]),
      .snap_rd_o     (snap_rd),
      .snap_rd_addr_o(snap_rd_addr),
      .snap_res_rd_i (res_rd[SnapCopy]),
      .snap_rel_rd_i (rel_rd[SnapCopy]),
      .snap_pos_rd_i (pos_rd[SnapCopy]),
      .snap_valid_o  (snap_valid_o),
      .snap_o        (snap_o)
  );

  // The share read takes copy 3 in a cycle in which leg 3 does not read it
  for (genvar copy = 0; copy < LegMax; copy++) begin : g_copy
    if (copy == SnapCopy) begin : g_snap
      assign rd_en[copy] = ord_rd_en[copy] || snap_rd;
      assign res_rd_en[copy] = ord_res_rd_en[copy] | {Sides{snap_rd}};
      assign rd_addr[copy] = snap_rd ? snap_rd_addr : ord_rd_addr[copy];
    end else begin : g_leg
      assign rd_en[copy] = ord_rd_en[copy];
      assign res_rd_en[copy] = ord_res_rd_en[copy];
      assign rd_addr[copy] = ord_rd_addr[copy];
    end
  end

  // Reserved totals per side and leg table, written only by that leg of an
  // order commit, with copy k read at the security of leg k
  for (genvar side = 0; side < Sides; side++) begin : g_res_side
    for (genvar table_j = 0; table_j < LegMax; table_j++) begin : g_res_table
      for (genvar copy = 0; copy < LegMax; copy++) begin : g_res_copy
        mrg_ram_1r1w #(
            .DEPTH(CFG.securities),
            .WIDTH(ShareWidth)
        ) u_ram (
            .clk    (clk),
            .rst_n  (rst_n),
            .rd_en  (res_rd_en[copy][side]),
            .rd_addr(rd_addr[copy]),
            .rd_data(res_rd[copy][table_j][side]),
            .wr_en  (init_busy_q || res_wr_en[table_j][side]),
            .wr_addr(init_busy_q ? init_addr_q : res_wr_addr[table_j]),
            .wr_data(init_busy_q ? '0 : res_wr_data[table_j])
        );
      end
    end
  end

  // Released totals of both sides per leg table, written only by that leg of
  // a report, and the position, with four order copies and the report copy
  for (genvar copy = 0; copy < Copies; copy++) begin : g_rpt_copy
    logic [LegMax-1:0] rel_copy_rd_en;
    logic [LegMax-1:0][AddrWidth-1:0] rel_copy_rd_addr;
    logic [LegMax-1:0][Sides-1:0][ShareWidth-1:0] rel_copy_rd;
    logic pos_copy_rd_en;
    logic [AddrWidth-1:0] pos_copy_rd_addr;
    logic [ShareWidth-1:0] pos_copy_rd;

    if (copy == OwnCopy) begin : g_own
      assign rel_copy_rd_en = own_rel_rd_en;
      assign rel_copy_rd_addr = own_rel_rd_addr;
      assign own_rel_rd = rel_copy_rd;
      assign pos_copy_rd_en = own_pos_rd_en;
      assign pos_copy_rd_addr = own_pos_rd_addr;
      assign own_pos_rd = pos_copy_rd;
    end else begin : g_ord
      assign rel_copy_rd_en = {LegMax{rd_en[copy]}};
      assign rel_copy_rd_addr = {LegMax{rd_addr[copy]}};
      assign rel_rd[copy] = rel_copy_rd;
      assign pos_copy_rd_en = rd_en[copy];
      assign pos_copy_rd_addr = rd_addr[copy];
      assign pos_rd[copy] = pos_copy_rd;
    end

    for (genvar table_j = 0; table_j < LegMax; table_j++) begin : g_rel_table
      mrg_ram_1r1w #(
          .DEPTH(CFG.securities),
          .WIDTH(Sides * ShareWidth)
      ) u_ram (
          .clk    (clk),
          .rst_n  (rst_n),
          .rd_en  (rel_copy_rd_en[table_j]),
          .rd_addr(rel_copy_rd_addr[table_j]),
          .rd_data(rel_copy_rd[table_j]),
          .wr_en  (init_busy_q || rel_wr_en[table_j]),
          .wr_addr(init_busy_q ? init_addr_q : rel_wr_addr[table_j]),
          .wr_data(init_busy_q ? '0 : rel_wr_data[table_j])
      );
    end

    mrg_ram_1r1w #(
        .DEPTH(CFG.securities),
        .WIDTH(ShareWidth)
    ) u_pos (
        .clk    (clk),
        .rst_n  (rst_n),
        .rd_en  (pos_copy_rd_en),
        .rd_addr(pos_copy_rd_addr),
        .rd_data(pos_copy_rd),
        .wr_en  (init_busy_q || pos_wr_en),
        .wr_addr(init_busy_q ? init_addr_q : pos_wr_addr),
        .wr_data(init_busy_q ? '0 : pos_wr_data)
    );
  end

  // Parameters in range: the clear must end within the instrument sweep's bound
  if (CFG.securities > CFG.instruments || CFG.securities < 2) begin : g_cfg_check
    $error("mrg_pos: securities must lie between 2 and the instrument count");
  end

`ifndef SYNTHESIS
  // No traffic before the tables are clear
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done_o |-> !iss_valid_i && !pos_valid_i && !look_valid_i && !commit_valid_i &&
      !amt_valid_i && !snap_valid_i)
  else $error("mrg_pos: traffic during initialization");

  assert property (@(posedge clk) disable iff (!rst_n) init_done_o |-> !init_busy_q)
  else $error("mrg_pos: clear still running after done");

  assert property (@(posedge clk) disable iff (!rst_n) $fell(init_busy_q) |-> init_done_o)
  else $error("mrg_pos: done not raised with the last clear");

  // The share read never meets a leg-3 read, and every table write is the
  // clear, an accepted commit or a report
  assert property (@(posedge clk) disable iff (!rst_n) !(snap_rd && ord_rd_en[SnapCopy]))
  else $error("mrg_pos: share read on the copy that leg 3 reads");

  assert property (@(posedge clk) disable iff (!rst_n)
      res_wr_en != '0 |-> !init_busy_q && commit_valid_i && commit_accept_i)
  else $error("mrg_pos: reserved total written without an accepted commit");

  assert property (@(posedge clk) disable iff (!rst_n)
      rel_wr_en != '0 || pos_wr_en |-> !init_busy_q)
  else $error("mrg_pos: report write during the clear");
`endif

endmodule
