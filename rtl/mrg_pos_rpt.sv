// Share limits report stream and share read

module mrg_pos_rpt
  import mrg_pkg::*;
#(
    parameter mrg_cfg_t CFG = CFG_SMALL,
    parameter type amt_t = pos_amt_t,
    parameter type snap_req_t = pos_snap_req_t,
    parameter type snap_rsp_t = pos_snap_rsp_t,
    localparam int unsigned AddrWidth = (CFG.securities > 1) ? $clog2(CFG.securities) : 1,
    localparam int unsigned Sides = 2
) (
    input logic clk,
    // The assertions also read the reset in their disable condition.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // Table clear, for the shadow tables and the checks
    // verilator lint_off UNUSEDSIGNAL
    input logic                 init_valid_i,
    input logic [AddrWidth-1:0] init_addr_i,
    // verilator lint_on UNUSEDSIGNAL

    // Share amounts of a report. Only the low bits of each security are used.
    input logic amt_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input amt_t amt_i,
    // verilator lint_on UNUSEDSIGNAL

    // Report copies, read by the read-modify-write
    output logic [    LegMax-1:0]                                rel_rd_en_o,
    output logic [    LegMax-1:0][AddrWidth-1:0]                 rel_rd_addr_o,
    input  logic [    LegMax-1:0][    Sides-1:0][ShareWidth-1:0] rel_rd_i,
    output logic                                                 pos_rd_en_o,
    output logic [ AddrWidth-1:0]                                pos_rd_addr_o,
    input  logic [ShareWidth-1:0]                                pos_rd_i,

    // Writes to every copy
    output logic [    LegMax-1:0]                                rel_wr_en_o,
    output logic [    LegMax-1:0][AddrWidth-1:0]                 rel_wr_addr_o,
    output logic [    LegMax-1:0][    Sides-1:0][ShareWidth-1:0] rel_wr_data_o,
    output logic                                                 pos_wr_en_o,
    output logic [ AddrWidth-1:0]                                pos_wr_addr_o,
    output logic [ShareWidth-1:0]                                pos_wr_data_o,

    // Share read through the leg-3 copies, in a cycle in which leg 3 does not read
    input  logic                                                  snap_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input  snap_req_t                                             snap_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                                  snap_busy_i,
    output logic                                                  snap_rd_o,
    output logic      [ AddrWidth-1:0]                            snap_rd_addr_o,
    input  logic      [    LegMax-1:0][Sides-1:0][ShareWidth-1:0] snap_res_rd_i,
    input  logic      [    LegMax-1:0][Sides-1:0][ShareWidth-1:0] snap_rel_rd_i,
    input  logic      [ShareWidth-1:0]                            snap_pos_rd_i,
    output logic                                                  snap_valid_o,
    output snap_rsp_t                                             snap_o
);

  localparam int unsigned SharesBits = $bits(amt_i.legs[0].shares);
  localparam int unsigned PosQtyBits = $bits(amt_i.pos_qty);
  localparam int unsigned PosSumWidth = ((PosQtyBits > ShareWidth) ? PosQtyBits : ShareWidth) + 2;

  typedef logic [Sides-1:0][ShareWidth-1:0] row_t;
  typedef logic signed [PosSumWidth-1:0] position_sum_t;

  localparam position_sum_t PositionMax = (position_sum_t'(1) <<< (ShareWidth - 1)) -
      position_sum_t'(1);
  localparam position_sum_t PositionMin = -PositionMax;

  // Position: amount in its read cycle, add cycle, write cycle and the cycle after
  logic pos_a_valid_q;
  logic [AddrWidth-1:0] pos_a_addr_q;
  position_sum_t pos_a_delta_q;
  logic pos_b_valid_q;
  logic [AddrWidth-1:0] pos_b_addr_q;
  position_sum_t pos_b_delta_q;
  logic pos_match_new_q;
  logic pos_match_old_q;
  logic pos_w_valid_q;
  logic [AddrWidth-1:0] pos_w_addr_q;
  logic [ShareWidth-1:0] pos_w_data_q;
  logic pos_o_valid_q;
  logic [AddrWidth-1:0] pos_o_addr_q;
  logic [ShareWidth-1:0] pos_o_data_q;
  logic [ShareWidth-1:0] pos_base;
  position_sum_t pos_sum;
  logic [ShareWidth-1:0] pos_next;

  // Share read
  logic snap_pend_q;
  logic [AddrWidth-1:0] snap_sec_q;
  logic snap_data_q;
  logic snap_sum_q;
  logic [ShareWidth-1:0] snap_res_sum[Sides];
  logic [ShareWidth-1:0] snap_rel_sum[Sides];
  logic [ShareWidth-1:0] snap_res_q[Sides];
  logic [ShareWidth-1:0] snap_rel_q[Sides];
  logic [ShareWidth-1:0] snap_pos_q;

  // Released totals of leg table j. A report reads its row in R + 15 and adds
  // the release in R + 16, and every copy is written at the end of R + 17.
  // The read misses the writes of the two reports before, which are taken
  // from the write registers instead.
  for (genvar table_j = 0; table_j < LegMax; table_j++) begin : g_rel
    logic a_valid_q;
    logic [AddrWidth-1:0] a_addr_q;
    logic a_sell_q;
    logic [SharesBits-1:0] a_shares_q;
    logic b_valid_q;
    logic [AddrWidth-1:0] b_addr_q;
    logic b_sell_q;
    logic [SharesBits-1:0] b_shares_q;
    logic match_new_q;
    logic match_old_q;
    logic w_valid_q;
    logic [AddrWidth-1:0] w_addr_q;
    row_t w_row_q;
    logic o_valid_q;
    logic [AddrWidth-1:0] o_addr_q;
    row_t o_row_q;
    row_t base;
    row_t next;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        a_valid_q   <= 1'b0;
        b_valid_q   <= 1'b0;
        match_new_q <= 1'b0;
        match_old_q <= 1'b0;
        w_valid_q   <= 1'b0;
        o_valid_q   <= 1'b0;
      end else begin
        a_valid_q   <= amt_valid_i && amt_i.legs[table_j].valid;
        b_valid_q   <= a_valid_q;
        match_new_q <= a_valid_q && b_valid_q && b_addr_q == a_addr_q;
        match_old_q <= a_valid_q && w_valid_q && w_addr_q == a_addr_q;
        w_valid_q   <= b_valid_q;
        o_valid_q   <= w_valid_q;
      end
    end

    always_ff @(posedge clk) begin
      a_addr_q <= AddrWidth'(amt_i.legs[table_j].security);
      a_sell_q <= amt_i.legs[table_j].sell;
      a_shares_q <= amt_i.legs[table_j].shares;
      b_addr_q <= a_addr_q;
      b_sell_q <= a_sell_q;
      b_shares_q <= a_shares_q;
      w_addr_q <= b_addr_q;
      w_row_q <= next;
      o_addr_q <= w_addr_q;
      o_row_q <= w_row_q;
    end

    assign rel_rd_en_o[table_j] = a_valid_q;
    assign rel_rd_addr_o[table_j] = a_addr_q;

    // Add the release on its side to the youngest row
    assign base = match_new_q ? w_row_q : match_old_q ? o_row_q : row_t'(rel_rd_i[table_j]);

    always_comb begin
      next = base;
      next[b_sell_q] = base[b_sell_q] + ShareWidth'(b_shares_q);
    end

    assign rel_wr_en_o[table_j]   = w_valid_q;
    assign rel_wr_addr_o[table_j] = w_addr_q;
    assign rel_wr_data_o[table_j] = w_row_q;

`ifndef SYNTHESIS
    row_t shadow_q[CFG.securities];

    // Track the latest row of every security
    always_ff @(posedge clk) begin
      if (init_valid_i) begin
        shadow_q[init_addr_i] <= '0;
      end else if (b_valid_q) begin
        shadow_q[b_addr_q] <= next;
      end
    end

    // Forwarding picks the youngest write of the row
    assert property (@(posedge clk) disable iff (!rst_n)
        b_valid_q && match_new_q |-> w_valid_q && w_addr_q == b_addr_q)
    else $error("mrg_pos_rpt: release forwarded from the wrong report");

    assert property (@(posedge clk) disable iff (!rst_n)
        b_valid_q && !match_new_q |-> !(w_valid_q && w_addr_q == b_addr_q))
    else $error("mrg_pos_rpt: release missed a forward from the report before");

    assert property (@(posedge clk) disable iff (!rst_n)
        b_valid_q && !match_new_q && match_old_q |-> o_valid_q && o_addr_q == b_addr_q)
    else $error("mrg_pos_rpt: release forwarded from the wrong older report");

    assert property (@(posedge clk) disable iff (!rst_n)
        b_valid_q && !match_new_q && !match_old_q |-> !(o_valid_q && o_addr_q == b_addr_q))
    else $error("mrg_pos_rpt: release missed a forward from the older report");

    assert property (@(posedge clk) disable iff (!rst_n) b_valid_q |-> base == shadow_q[b_addr_q])
    else $error("mrg_pos_rpt: released row is not the youngest of its security");
`endif
  end

  // Position, the same read-modify-write with a saturating add
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_a_valid_q   <= 1'b0;
      pos_b_valid_q   <= 1'b0;
      pos_match_new_q <= 1'b0;
      pos_match_old_q <= 1'b0;
      pos_w_valid_q   <= 1'b0;
      pos_o_valid_q   <= 1'b0;
    end else begin
      pos_a_valid_q   <= amt_valid_i && amt_i.pos_valid;
      pos_b_valid_q   <= pos_a_valid_q;
      pos_match_new_q <= pos_a_valid_q && pos_b_valid_q && pos_b_addr_q == pos_a_addr_q;
      pos_match_old_q <= pos_a_valid_q && pos_w_valid_q && pos_w_addr_q == pos_a_addr_q;
      pos_w_valid_q   <= pos_b_valid_q;
      pos_o_valid_q   <= pos_w_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    pos_a_addr_q <= AddrWidth'(amt_i.pos_security);
    pos_a_delta_q <= amt_i.pos_sell ? -position_sum_t'(amt_i.pos_qty) :
        position_sum_t'(amt_i.pos_qty);
    pos_b_addr_q <= pos_a_addr_q;
    pos_b_delta_q <= pos_a_delta_q;
    pos_w_addr_q <= pos_b_addr_q;
    pos_w_data_q <= pos_next;
    pos_o_addr_q <= pos_w_addr_q;
    pos_o_data_q <= pos_w_data_q;
  end

  assign pos_rd_en_o = pos_a_valid_q;
  assign pos_rd_addr_o = pos_a_addr_q;

  assign pos_base = pos_match_new_q ? pos_w_data_q : pos_match_old_q ? pos_o_data_q : pos_rd_i;
  assign pos_sum = position_sum_t'(signed'(pos_base)) + pos_b_delta_q;

  always_comb begin
    if (pos_sum > PositionMax) begin
      pos_next = ShareWidth'(PositionMax);
    end else if (pos_sum < PositionMin) begin
      pos_next = ShareWidth'(PositionMin);
    end else begin
      pos_next = ShareWidth'(pos_sum);
    end
  end

  assign pos_wr_en_o   = pos_w_valid_q;
  assign pos_wr_addr_o = pos_w_addr_q;
  assign pos_wr_data_o = pos_w_data_q;

  // Share read: take the request in T + 1 and read the leg-3 copies in the
  // first cycle X from T + 2 on in which no leg 3 reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_pend_q  <= 1'b0;
      snap_data_q  <= 1'b0;
      snap_sum_q   <= 1'b0;
      snap_valid_o <= 1'b0;
    end else begin
      if (snap_valid_i) begin
        snap_pend_q <= 1'b1;
      end else if (snap_rd_o) begin
        snap_pend_q <= 1'b0;
      end
      snap_data_q  <= snap_rd_o;
      snap_sum_q   <= snap_data_q;
      snap_valid_o <= snap_sum_q;
    end
  end

  always_ff @(posedge clk) begin
    if (snap_valid_i) begin
      snap_sec_q <= AddrWidth'(snap_i.security);
    end
  end

  assign snap_rd_o = snap_pend_q && !snap_busy_i;
  assign snap_rd_addr_o = snap_sec_q;

  // Sum the tables in X + 1 and form the open totals in X + 2
  always_comb begin
    for (int side = 0; side < Sides; side++) begin
      snap_res_sum[side] = '0;
      snap_rel_sum[side] = '0;
      for (int table_j = 0; table_j < LegMax; table_j++) begin
        snap_res_sum[side] = snap_res_sum[side] + snap_res_rd_i[table_j][side];
        snap_rel_sum[side] = snap_rel_sum[side] + snap_rel_rd_i[table_j][side];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int side = 0; side < Sides; side++) begin
      snap_res_q[side] <= snap_res_sum[side];
      snap_rel_q[side] <= snap_rel_sum[side];
    end
    snap_pos_q <= snap_pos_rd_i;
    snap_o.position <= snap_pos_q;
    snap_o.open_buy <= snap_res_q[0] - snap_rel_q[0];
    snap_o.open_sell <= snap_res_q[1] - snap_rel_q[1];
  end

`ifndef SYNTHESIS
  localparam logic [ShareWidth-1:0] OpenBound = ShareWidth'(1) << 62;
  localparam int unsigned SnapWaitMax = SnapBound - SnapReadToRsp - 2;

  logic [ShareWidth-1:0] pos_shadow_q[CFG.securities];
  logic [SnapReadToRsp:1] snap_rd_q;
  logic snap_sum_check_q;
  int unsigned snap_wait_q;

  // Track the latest position of every security
  always_ff @(posedge clk) begin
    if (init_valid_i) begin
      pos_shadow_q[init_addr_i] <= '0;
    end else if (pos_b_valid_q) begin
      pos_shadow_q[pos_b_addr_q] <= pos_next;
    end
  end

  // Forwarding picks the youngest write of the position
  assert property (@(posedge clk) disable iff (!rst_n)
      pos_b_valid_q && pos_match_new_q |-> pos_w_valid_q && pos_w_addr_q == pos_b_addr_q)
  else $error("mrg_pos_rpt: position forwarded from the wrong report");

  assert property (@(posedge clk) disable iff (!rst_n)
      pos_b_valid_q && !pos_match_new_q |-> !(pos_w_valid_q && pos_w_addr_q == pos_b_addr_q))
  else $error("mrg_pos_rpt: position missed a forward from the report before");

  assert property (@(posedge clk) disable iff (!rst_n)
      pos_b_valid_q && !pos_match_new_q && pos_match_old_q |->
      pos_o_valid_q && pos_o_addr_q == pos_b_addr_q)
  else $error("mrg_pos_rpt: position forwarded from the wrong older report");

  assert property (@(posedge clk) disable iff (!rst_n)
      pos_b_valid_q && !pos_match_new_q && !pos_match_old_q |->
      !(pos_o_valid_q && pos_o_addr_q == pos_b_addr_q))
  else $error("mrg_pos_rpt: position missed a forward from the older report");

  assert property (@(posedge clk) disable iff (!rst_n)
      pos_b_valid_q |-> pos_base == pos_shadow_q[pos_b_addr_q])
  else $error("mrg_pos_rpt: position is not the youngest of its security");

  // Position stays within its saturation bounds
  assert property (@(posedge clk) disable iff (!rst_n)
      pos_b_valid_q |-> position_sum_t'(signed'(pos_next)) <= PositionMax &&
      position_sum_t'(signed'(pos_next)) >= PositionMin)
  else $error("mrg_pos_rpt: position out of range");

  // No report or share read during the table clear
  assert property (@(posedge clk) disable iff (!rst_n)
      init_valid_i |-> !amt_valid_i && !pos_a_valid_q && !pos_b_valid_q && !pos_w_valid_q &&
      rel_wr_en_o == '0 && !snap_valid_i && !snap_pend_q)
  else $error("mrg_pos_rpt: report or share read during table clear");

  // One share read at a time, read within the bound and answered exactly
  // SnapReadToRsp cycles after its read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_rd_q <= '0;
      snap_sum_check_q <= 1'b0;
      snap_wait_q <= 0;
    end else begin
      snap_rd_q <= {snap_rd_q[SnapReadToRsp-1:1], snap_rd_o};
      snap_sum_check_q <= snap_data_q;
      snap_wait_q <= (snap_pend_q && !snap_rd_o) ? snap_wait_q + 1 : 0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      snap_valid_i |-> !snap_pend_q && snap_rd_q == '0)
  else $error("mrg_pos_rpt: share read requested while one is in flight");

  assert property (@(posedge clk) disable iff (!rst_n) snap_wait_q <= SnapWaitMax)
  else $error("mrg_pos_rpt: share read waited past its bound");

  assert property (@(posedge clk) disable iff (!rst_n) snap_valid_o == snap_rd_q[SnapReadToRsp])
  else
    $error("mrg_pos_rpt: share read answered other than %0d cycles after its read", SnapReadToRsp);

  // Open totals stay below 2^62 when read
  assert property (@(posedge clk) disable iff (!rst_n)
      snap_sum_check_q |-> snap_res_q[0] - snap_rel_q[0] < OpenBound &&
      snap_res_q[1] - snap_rel_q[1] < OpenBound)
  else $error("mrg_pos_rpt: open total read at or above 2^62 by a share read");
`endif

endmodule
