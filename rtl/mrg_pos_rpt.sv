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

    // Table clear, read only by the checks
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
    output logic [    LegMax-1:0]                                released_rd_en_o,
    output logic [    LegMax-1:0][AddrWidth-1:0]                 released_rd_addr_o,
    input  logic [    LegMax-1:0][    Sides-1:0][ShareWidth-1:0] released_rd_i,
    output logic                                                 position_rd_en_o,
    output logic [ AddrWidth-1:0]                                position_rd_addr_o,
    input  logic [ShareWidth-1:0]                                position_rd_i,

    // Writes to every copy
    output logic [    LegMax-1:0]                                released_wr_en_o,
    output logic [    LegMax-1:0][AddrWidth-1:0]                 released_wr_addr_o,
    output logic [    LegMax-1:0][    Sides-1:0][ShareWidth-1:0] released_wr_data_o,
    output logic                                                 position_wr_en_o,
    output logic [ AddrWidth-1:0]                                position_wr_addr_o,
    output logic [ShareWidth-1:0]                                position_wr_data_o,

    // Share read through the leg-3 copies, in a cycle in which leg 3 does not read
    input  logic                                                  snap_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input  snap_req_t                                             snap_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                                  snap_busy_i,
    output logic                                                  snap_rd_o,
    output logic      [ AddrWidth-1:0]                            snap_rd_addr_o,
    input  logic      [    LegMax-1:0][Sides-1:0][ShareWidth-1:0] snap_reserved_rd_i,
    input  logic      [    LegMax-1:0][Sides-1:0][ShareWidth-1:0] snap_released_rd_i,
    input  logic      [ShareWidth-1:0]                            snap_position_rd_i,
    output logic                                                  snap_valid_o,
    output snap_rsp_t                                             snap_o
);

  localparam int unsigned SharesBits = $bits(amt_i.legs[0].shares);
  localparam int unsigned PositionQtyBits = $bits(amt_i.pos_qty);
  localparam int unsigned PositionSumWidth =
      ((PositionQtyBits > ShareWidth) ? PositionQtyBits : ShareWidth) + 2;

  typedef logic [ShareWidth-1:0] share_t;
  typedef logic [Sides-1:0][ShareWidth-1:0] row_t;
  typedef logic signed [PositionSumWidth-1:0] position_sum_t;

  localparam position_sum_t PositionMax = (position_sum_t'(1) <<< (ShareWidth - 1)) -
      position_sum_t'(1);
  localparam position_sum_t PositionMin = -PositionMax;

  // Released rows per leg table: read in R + 15, add in R + 16, write at the
  // end of R + 17, and the row written in the cycle before
  logic [LegMax-1:0] read_valid_q;
  logic [AddrWidth-1:0] read_addr_q[LegMax];
  logic [LegMax-1:0] read_sell_q;
  logic [SharesBits-1:0] read_shares_q[LegMax];
  logic [LegMax-1:0] add_valid_q;
  logic [AddrWidth-1:0] add_addr_q[LegMax];
  logic [LegMax-1:0] add_sell_q;
  logic [SharesBits-1:0] add_shares_q[LegMax];
  logic [LegMax-1:0] match_write_q;
  logic [LegMax-1:0] match_written_q;
  logic [LegMax-1:0] write_valid_q;
  logic [AddrWidth-1:0] write_addr_q[LegMax];
  row_t write_row_q[LegMax];
  logic [LegMax-1:0] written_valid_q;
  logic [AddrWidth-1:0] written_addr_q[LegMax];
  row_t written_row_q[LegMax];
  row_t base[LegMax];
  row_t next[LegMax];

  // Position, in the same stages
  logic position_read_valid_q;
  logic [AddrWidth-1:0] position_read_addr_q;
  position_sum_t position_read_delta_q;
  logic position_add_valid_q;
  logic [AddrWidth-1:0] position_add_addr_q;
  position_sum_t position_add_delta_q;
  logic position_match_write_q;
  logic position_match_written_q;
  logic position_write_valid_q;
  logic [AddrWidth-1:0] position_write_addr_q;
  share_t position_write_q;
  logic position_written_valid_q;
  logic [AddrWidth-1:0] position_written_addr_q;
  share_t position_written_q;
  share_t position_base;
  position_sum_t position_sum;
  share_t position_next;

  // Share read
  logic snap_pending_q;
  logic [AddrWidth-1:0] snap_security_q;
  logic snap_data_q;
  logic snap_add_q;
  logic [LegMax-1:0][ShareWidth-1:0] snap_reserved[Sides];
  logic [LegMax-1:0][ShareWidth-1:0] snap_released[Sides];
  pos_carry_save_t snap_words[Sides];
  pos_carry_save_t snap_words_q[Sides];
  share_t snap_open[Sides];
  share_t snap_position_q;

  // Released rows. A read misses the writes of the two reports before on its
  // row, which are taken from the write registers instead, matched one cycle
  // early.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= '0;
      add_valid_q <= '0;
      match_write_q <= '0;
      match_written_q <= '0;
      write_valid_q <= '0;
      written_valid_q <= '0;
    end else begin
      for (int leg_table = 0; leg_table < LegMax; leg_table++) begin
        read_valid_q[leg_table] <= amt_valid_i && amt_i.legs[leg_table].valid;
        match_write_q[leg_table] <= read_valid_q[leg_table] && add_valid_q[leg_table] &&
            add_addr_q[leg_table] == read_addr_q[leg_table];
        match_written_q[leg_table] <= read_valid_q[leg_table] && write_valid_q[leg_table] &&
            write_addr_q[leg_table] == read_addr_q[leg_table];
      end
      add_valid_q <= read_valid_q;
      write_valid_q <= add_valid_q;
      written_valid_q <= write_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int leg_table = 0; leg_table < LegMax; leg_table++) begin
      read_addr_q[leg_table] <= AddrWidth'(amt_i.legs[leg_table].security);
      read_sell_q[leg_table] <= amt_i.legs[leg_table].sell;
      read_shares_q[leg_table] <= amt_i.legs[leg_table].shares;
      add_addr_q[leg_table] <= read_addr_q[leg_table];
      add_shares_q[leg_table] <= read_shares_q[leg_table];
      write_addr_q[leg_table] <= add_addr_q[leg_table];
      write_row_q[leg_table] <= next[leg_table];
      written_addr_q[leg_table] <= write_addr_q[leg_table];
      written_row_q[leg_table] <= write_row_q[leg_table];
    end
    add_sell_q <= read_sell_q;
  end

  // Add the release on its side to the youngest row
  always_comb begin
    for (int leg_table = 0; leg_table < LegMax; leg_table++) begin
      if (match_write_q[leg_table]) begin
        base[leg_table] = write_row_q[leg_table];
      end else if (match_written_q[leg_table]) begin
        base[leg_table] = written_row_q[leg_table];
      end else begin
        base[leg_table] = released_rd_i[leg_table];
      end
      next[leg_table] = base[leg_table];
      next[leg_table][add_sell_q[leg_table]] = base[leg_table][add_sell_q[leg_table]] +
          ShareWidth'(add_shares_q[leg_table]);
    end
  end

  for (genvar leg_table = 0; leg_table < LegMax; leg_table++) begin : g_released
    assign released_rd_en_o[leg_table]   = read_valid_q[leg_table];
    assign released_rd_addr_o[leg_table] = read_addr_q[leg_table];
    assign released_wr_en_o[leg_table]   = write_valid_q[leg_table];
    assign released_wr_addr_o[leg_table] = write_addr_q[leg_table];
    assign released_wr_data_o[leg_table] = write_row_q[leg_table];
  end

  // Position, the same read-modify-write with a saturating add
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_read_valid_q <= 1'b0;
      position_add_valid_q <= 1'b0;
      position_match_write_q <= 1'b0;
      position_match_written_q <= 1'b0;
      position_write_valid_q <= 1'b0;
      position_written_valid_q <= 1'b0;
    end else begin
      position_read_valid_q <= amt_valid_i && amt_i.pos_valid;
      position_add_valid_q <= position_read_valid_q;
      position_match_write_q <= position_read_valid_q && position_add_valid_q &&
          position_add_addr_q == position_read_addr_q;
      position_match_written_q <= position_read_valid_q && position_write_valid_q &&
          position_write_addr_q == position_read_addr_q;
      position_write_valid_q <= position_add_valid_q;
      position_written_valid_q <= position_write_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    position_read_addr_q <= AddrWidth'(amt_i.pos_security);
    position_read_delta_q <= amt_i.pos_sell ? -position_sum_t'(amt_i.pos_qty) :
        position_sum_t'(amt_i.pos_qty);
    position_add_addr_q <= position_read_addr_q;
    position_add_delta_q <= position_read_delta_q;
    position_write_addr_q <= position_add_addr_q;
    position_write_q <= position_next;
    position_written_addr_q <= position_write_addr_q;
    position_written_q <= position_write_q;
  end

  assign position_rd_en_o   = position_read_valid_q;
  assign position_rd_addr_o = position_read_addr_q;

  always_comb begin
    if (position_match_write_q) begin
      position_base = position_write_q;
    end else if (position_match_written_q) begin
      position_base = position_written_q;
    end else begin
      position_base = position_rd_i;
    end
  end

  assign position_sum = position_sum_t'(signed'(position_base)) + position_add_delta_q;

  always_comb begin
    if (position_sum > PositionMax) begin
      position_next = ShareWidth'(PositionMax);
    end else if (position_sum < PositionMin) begin
      position_next = ShareWidth'(PositionMin);
    end else begin
      position_next = ShareWidth'(position_sum);
    end
  end

  assign position_wr_en_o   = position_write_valid_q;
  assign position_wr_addr_o = position_write_addr_q;
  assign position_wr_data_o = position_write_q;

  // Share read: take the request in T + 1 and read the leg-3 copies in the
  // first cycle X from T + 2 on in which no leg 3 reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_pending_q <= 1'b0;
      snap_data_q <= 1'b0;
      snap_add_q <= 1'b0;
      snap_valid_o <= 1'b0;
    end else begin
      if (snap_valid_i) begin
        snap_pending_q <= 1'b1;
      end else if (snap_rd_o) begin
        snap_pending_q <= 1'b0;
      end
      snap_data_q  <= snap_rd_o;
      snap_add_q   <= snap_data_q;
      snap_valid_o <= snap_add_q;
    end
  end

  always_ff @(posedge clk) begin
    if (snap_valid_i) begin
      snap_security_q <= AddrWidth'(snap_i.security);
    end
  end

  assign snap_rd_o = snap_pending_q && !snap_busy_i;
  assign snap_rd_addr_o = snap_security_q;

  // Reduce both sides to carry-save form in X + 1, add the words in X + 2 and
  // answer from registers in X + 3
  always_comb begin
    for (int side = 0; side < Sides; side++) begin
      for (int leg_table = 0; leg_table < LegMax; leg_table++) begin
        snap_reserved[side][leg_table] = snap_reserved_rd_i[leg_table][side];
        snap_released[side][leg_table] = snap_released_rd_i[leg_table][side];
      end
      snap_words[side] = pos_reduce_open(snap_reserved[side], snap_released[side]);
    end
  end

  for (genvar side = 0; side < Sides; side++) begin : g_snap_open
    assign snap_open[side] = snap_words_q[side].sum + snap_words_q[side].carry + PosOpenCorrection;
  end

  always_ff @(posedge clk) begin
    for (int side = 0; side < Sides; side++) begin
      snap_words_q[side] <= snap_words[side];
    end
    snap_position_q  <= snap_position_rd_i;
    snap_o.position  <= snap_position_q;
    snap_o.open_buy  <= snap_open[0];
    snap_o.open_sell <= snap_open[1];
  end

`ifndef SYNTHESIS
  localparam int unsigned OpenBits = 62;
  localparam share_t OpenBound = ShareWidth'(1) << OpenBits;
  localparam int unsigned SnapWaitMax = SnapBound - SnapReadToRsp - 2;

  row_t shadow_q[LegMax][CFG.securities];
  share_t position_shadow_q[CFG.securities];
  logic [SnapReadToRsp:1] snap_rd_q;
  share_t snap_reserved_sum[Sides];
  share_t snap_released_sum[Sides];
  share_t snap_expected[Sides];
  share_t snap_expected_q[Sides];
  int unsigned snap_wait_q;

  // Track the latest row and position of every security
  always_ff @(posedge clk) begin
    for (int leg_table = 0; leg_table < LegMax; leg_table++) begin
      if (init_valid_i) begin
        shadow_q[leg_table][init_addr_i] <= '0;
      end else if (add_valid_q[leg_table]) begin
        shadow_q[leg_table][add_addr_q[leg_table]] <= next[leg_table];
      end
    end
    if (init_valid_i) begin
      position_shadow_q[init_addr_i] <= '0;
    end else if (position_add_valid_q) begin
      position_shadow_q[position_add_addr_q] <= position_next;
    end
  end

  // Forwarding picks the youngest write of the row
  for (genvar leg_table = 0; leg_table < LegMax; leg_table++) begin : g_released_check
    assert property (@(posedge clk) disable iff (!rst_n)
        add_valid_q[leg_table] && match_write_q[leg_table] |->
        write_valid_q[leg_table] && write_addr_q[leg_table] == add_addr_q[leg_table])
    else $error("mrg_pos_rpt: release forwarded from the wrong report");

    assert property (@(posedge clk) disable iff (!rst_n)
        add_valid_q[leg_table] && !match_write_q[leg_table] |->
        !(write_valid_q[leg_table] && write_addr_q[leg_table] == add_addr_q[leg_table]))
    else $error("mrg_pos_rpt: release missed a forward from the report before");

    assert property (@(posedge clk) disable iff (!rst_n)
        add_valid_q[leg_table] && !match_write_q[leg_table] && match_written_q[leg_table] |->
        written_valid_q[leg_table] && written_addr_q[leg_table] == add_addr_q[leg_table])
    else $error("mrg_pos_rpt: release forwarded from the wrong older report");

    assert property (@(posedge clk) disable iff (!rst_n)
        add_valid_q[leg_table] && !match_write_q[leg_table] && !match_written_q[leg_table] |->
        !(written_valid_q[leg_table] && written_addr_q[leg_table] == add_addr_q[leg_table]))
    else $error("mrg_pos_rpt: release missed a forward from the older report");

    assert property (@(posedge clk) disable iff (!rst_n)
        add_valid_q[leg_table] |-> base[leg_table] == shadow_q[leg_table][add_addr_q[leg_table]])
    else $error("mrg_pos_rpt: released row is not the youngest of its security");
  end

  // Forwarding picks the youngest write of the position
  assert property (@(posedge clk) disable iff (!rst_n)
      position_add_valid_q && position_match_write_q |->
      position_write_valid_q && position_write_addr_q == position_add_addr_q)
  else $error("mrg_pos_rpt: position forwarded from the wrong report");

  assert property (@(posedge clk) disable iff (!rst_n)
      position_add_valid_q && !position_match_write_q |->
      !(position_write_valid_q && position_write_addr_q == position_add_addr_q))
  else $error("mrg_pos_rpt: position missed a forward from the report before");

  assert property (@(posedge clk) disable iff (!rst_n)
      position_add_valid_q && !position_match_write_q && position_match_written_q |->
      position_written_valid_q && position_written_addr_q == position_add_addr_q)
  else $error("mrg_pos_rpt: position forwarded from the wrong older report");

  assert property (@(posedge clk) disable iff (!rst_n)
      position_add_valid_q && !position_match_write_q && !position_match_written_q |->
      !(position_written_valid_q && position_written_addr_q == position_add_addr_q))
  else $error("mrg_pos_rpt: position missed a forward from the older report");

  assert property (@(posedge clk) disable iff (!rst_n)
      position_add_valid_q |-> position_base == position_shadow_q[position_add_addr_q])
  else $error("mrg_pos_rpt: position is not the youngest of its security");

  // Position stays within its saturation bounds
  assert property (@(posedge clk) disable iff (!rst_n)
      position_add_valid_q |-> position_sum_t'(signed'(position_next)) <= PositionMax &&
      position_sum_t'(signed'(position_next)) >= PositionMin)
  else $error("mrg_pos_rpt: position out of range");

  // No report or share read during the table clear
  assert property (@(posedge clk) disable iff (!rst_n)
      init_valid_i |-> !amt_valid_i && !position_read_valid_q && !position_add_valid_q &&
      !position_write_valid_q && released_wr_en_o == '0 && !snap_valid_i && !snap_pending_q)
  else $error("mrg_pos_rpt: report or share read during table clear");

  // One share read at a time, read within the bound and answered exactly
  // SnapReadToRsp cycles after its read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_rd_q   <= '0;
      snap_wait_q <= 0;
    end else begin
      snap_rd_q   <= {snap_rd_q[SnapReadToRsp-1:1], snap_rd_o};
      snap_wait_q <= (snap_pending_q && !snap_rd_o) ? snap_wait_q + 1 : 0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      snap_valid_i |-> !snap_pending_q && snap_rd_q == '0)
  else $error("mrg_pos_rpt: share read requested while one is in flight");

  assert property (@(posedge clk) disable iff (!rst_n) snap_wait_q <= SnapWaitMax)
  else $error("mrg_pos_rpt: share read waited past its bound");

  assert property (@(posedge clk) disable iff (!rst_n) snap_valid_o == snap_rd_q[SnapReadToRsp])
  else
    $error("mrg_pos_rpt: share read answered other than %0d cycles after its read", SnapReadToRsp);

  // Open totals of a share read are the plain differences of the sums read,
  // and below 2^62
  always_comb begin
    for (int side = 0; side < Sides; side++) begin
      snap_reserved_sum[side] = '0;
      snap_released_sum[side] = '0;
      for (int leg_table = 0; leg_table < LegMax; leg_table++) begin
        snap_reserved_sum[side] = snap_reserved_sum[side] + snap_reserved[side][leg_table];
        snap_released_sum[side] = snap_released_sum[side] + snap_released[side][leg_table];
      end
      snap_expected[side] = snap_reserved_sum[side] - snap_released_sum[side];
    end
  end

  always_ff @(posedge clk) begin
    snap_expected_q <= snap_expected;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      snap_add_q |-> snap_open[0] == snap_expected_q[0] && snap_open[1] == snap_expected_q[1])
  else $error("mrg_pos_rpt: open total of a share read differs from the sums read");

  assert property (@(posedge clk) disable iff (!rst_n)
      snap_add_q |-> snap_open[0] < OpenBound && snap_open[1] < OpenBound)
  else $error("mrg_pos_rpt: open total read at or above 2^62 by a share read");
`endif

endmodule
