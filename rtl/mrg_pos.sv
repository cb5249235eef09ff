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

  // Order ports 0 to 3 and the report port
  localparam int unsigned Ports = LegMax + 1;
  localparam int unsigned ReportPort = LegMax;
  localparam int unsigned SnapPort = LegMax - 1;

  logic init_busy_q;
  logic [AddrWidth-1:0] init_addr_q;

  // Order ports, with the share read on port 3
  logic [LegMax-1:0] order_rd_en;
  logic [LegMax-1:0][Sides-1:0] order_reserved_rd_en;
  logic [LegMax-1:0][AddrWidth-1:0] order_rd_addr;
  logic [LegMax-1:0] rd_en;
  logic [LegMax-1:0][Sides-1:0] reserved_rd_en;
  logic [LegMax-1:0][AddrWidth-1:0] rd_addr;
  logic [LegMax-1:0][LegMax-1:0][Sides-1:0][ShareWidth-1:0] reserved_rd;
  logic [LegMax-1:0][LegMax-1:0][Sides-1:0][ShareWidth-1:0] released_rd;
  logic [LegMax-1:0][ShareWidth-1:0] position_rd;

  // Reserved writes, one per leg table
  logic [LegMax-1:0][Sides-1:0] reserved_wr_en;
  logic [LegMax-1:0][AddrWidth-1:0] reserved_wr_addr;
  logic [LegMax-1:0][ShareWidth-1:0] reserved_wr_data;

  // Report port and the report writes
  logic [LegMax-1:0] report_released_rd_en;
  logic [LegMax-1:0][AddrWidth-1:0] report_released_rd_addr;
  logic [LegMax-1:0][Sides-1:0][ShareWidth-1:0] report_released_rd;
  logic report_position_rd_en;
  logic [AddrWidth-1:0] report_position_rd_addr;
  logic [ShareWidth-1:0] report_position_rd;
  logic [LegMax-1:0] released_wr_en;
  logic [LegMax-1:0][AddrWidth-1:0] released_wr_addr;
  logic [LegMax-1:0][Sides-1:0][ShareWidth-1:0] released_wr_data;
  logic position_wr_en;
  logic [AddrWidth-1:0] position_wr_addr;
  logic [ShareWidth-1:0] position_wr_data;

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
      .clk               (clk),
      .rst_n             (rst_n),
      .init_valid_i      (init_busy_q),
      .init_addr_i       (init_addr_q),
      .iss_valid_i       (iss_valid_i),
      .pos_valid_i       (pos_valid_i),
      .look_valid_i      (look_valid_i),
      .iss_i             (iss_i),
      .grp_iss_i         (grp_iss_i),
      .pos_i             (pos_i),
      .look_i            (look_i),
      .reason_o          (reason_o),
      .commit_valid_i    (commit_valid_i),
      .commit_accept_i   (commit_accept_i),
      .rd_en_o           (order_rd_en),
      .reserved_rd_en_o  (order_reserved_rd_en),
      .rd_addr_o         (order_rd_addr),
      .reserved_rd_i     (reserved_rd),
      .released_rd_i     (released_rd),
      .position_rd_i     (position_rd),
      .reserved_wr_en_o  (reserved_wr_en),
      .reserved_wr_addr_o(reserved_wr_addr),
      .reserved_wr_data_o(reserved_wr_data)
  );

  // Report stream and share read
  mrg_pos_rpt #(
      .CFG       (CFG),
      .amt_t     (amt_t),
      .snap_req_t(snap_req_t),
      .snap_rsp_t(snap_rsp_t)
  ) u_rpt (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_valid_i      (init_busy_q),
      .init_addr_i       (init_addr_q),
      .amt_valid_i       (amt_valid_i),
      .amt_i             (amt_i),
      .released_rd_en_o  (report_released_rd_en),
      .released_rd_addr_o(report_released_rd_addr),
      .released_rd_i     (report_released_rd),
      .position_rd_en_o  (report_position_rd_en),
      .position_rd_addr_o(report_position_rd_addr),
      .position_rd_i     (report_position_rd),
      .released_wr_en_o  (released_wr_en),
      .released_wr_addr_o(released_wr_addr),
      .released_wr_data_o(released_wr_data),
      .position_wr_en_o  (position_wr_en),
      .position_wr_addr_o(position_wr_addr),
      .position_wr_data_o(position_wr_data),
      .snap_valid_i      (snap_valid_i),
      .snap_i            (snap_i),
      .snap_busy_i       (order_rd_en[SnapPort]),
      .snap_rd_o         (snap_rd),
      .snap_rd_addr_o    (snap_rd_addr),
      .snap_reserved_rd_i(reserved_rd[SnapPort]),
      .snap_released_rd_i(released_rd[SnapPort]),
      .snap_position_rd_i(position_rd[SnapPort]),
      .snap_valid_o      (snap_valid_o),
      .snap_o            (snap_o)
  );

  // Give port 3 to the share read in a cycle in which leg 3 does not read it
  for (genvar port = 0; port < LegMax; port++) begin : g_port_select
    if (port == SnapPort) begin : g_snap
      assign rd_en[port] = order_rd_en[port] || snap_rd;
      assign reserved_rd_en[port] = order_reserved_rd_en[port] | {Sides{snap_rd}};
      assign rd_addr[port] = snap_rd ? snap_rd_addr : order_rd_addr[port];
    end else begin : g_leg
      assign rd_en[port] = order_rd_en[port];
      assign reserved_rd_en[port] = order_reserved_rd_en[port];
      assign rd_addr[port] = order_rd_addr[port];
    end
  end

  // Reserved totals per side and leg table, written only by that leg of an
  // order commit, with port k read at the security of leg k
  for (genvar side = 0; side < Sides; side++) begin : g_reserved_side
    for (genvar leg_table = 0; leg_table < LegMax; leg_table++) begin : g_reserved_table
      logic [LegMax-1:0] port_rd_en;
      logic [LegMax-1:0][ShareWidth-1:0] port_rd;

      for (genvar port = 0; port < LegMax; port++) begin : g_port
        assign port_rd_en[port] = reserved_rd_en[port][side];
        assign reserved_rd[port][leg_table][side] = port_rd[port];
      end

      mrg_ram_nr1w #(
          .READ_PORTS(LegMax),
          .DEPTH     (CFG.securities),
          .WIDTH     (ShareWidth)
      ) u_ram (
          .clk    (clk),
          .rst_n  (rst_n),
          .rd_en  (port_rd_en),
          .rd_addr(rd_addr),
          .rd_data(port_rd),
          .wr_en  (init_busy_q || reserved_wr_en[leg_table][side]),
          .wr_addr(init_busy_q ? init_addr_q : reserved_wr_addr[leg_table]),
          .wr_data(init_busy_q ? '0 : reserved_wr_data[leg_table])
      );
    end
  end

  // Released totals of both sides per leg table, written only by that leg of
  // a report, with four order ports and the report port
  for (genvar leg_table = 0; leg_table < LegMax; leg_table++) begin : g_released_table
    logic [Ports-1:0] port_rd_en;
    logic [Ports-1:0][AddrWidth-1:0] port_rd_addr;
    logic [Ports-1:0][Sides-1:0][ShareWidth-1:0] port_rd;

    for (genvar port = 0; port < Ports; port++) begin : g_port
      if (port == ReportPort) begin : g_report
        assign port_rd_en[port] = report_released_rd_en[leg_table];
        assign port_rd_addr[port] = report_released_rd_addr[leg_table];
        assign report_released_rd[leg_table] = port_rd[port];
      end else begin : g_order
        assign port_rd_en[port] = rd_en[port];
        assign port_rd_addr[port] = rd_addr[port];
        assign released_rd[port][leg_table] = port_rd[port];
      end
    end

    mrg_ram_nr1w #(
        .READ_PORTS(Ports),
        .DEPTH     (CFG.securities),
        .WIDTH     (Sides * ShareWidth)
    ) u_ram (
        .clk    (clk),
        .rst_n  (rst_n),
        .rd_en  (port_rd_en),
        .rd_addr(port_rd_addr),
        .rd_data(port_rd),
        .wr_en  (init_busy_q || released_wr_en[leg_table]),
        .wr_addr(init_busy_q ? init_addr_q : released_wr_addr[leg_table]),
        .wr_data(init_busy_q ? '0 : released_wr_data[leg_table])
    );
  end

  // Position, written only by a report, with four order ports and the report
  // port
  logic [Ports-1:0] position_port_rd_en;
  logic [Ports-1:0][AddrWidth-1:0] position_port_rd_addr;
  logic [Ports-1:0][ShareWidth-1:0] position_port_rd;

  assign position_port_rd_en = {report_position_rd_en, rd_en};
  assign position_port_rd_addr = {report_position_rd_addr, rd_addr};
  assign position_rd = position_port_rd[LegMax-1:0];
  assign report_position_rd = position_port_rd[ReportPort];

  mrg_ram_nr1w #(
      .READ_PORTS(Ports),
      .DEPTH     (CFG.securities),
      .WIDTH     (ShareWidth)
  ) u_position (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (position_port_rd_en),
      .rd_addr(position_port_rd_addr),
      .rd_data(position_port_rd),
      .wr_en  (init_busy_q || position_wr_en),
      .wr_addr(init_busy_q ? init_addr_q : position_wr_addr),
      .wr_data(init_busy_q ? '0 : position_wr_data)
  );

  // The clear must end within the bound of the instrument sweep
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
  assert property (@(posedge clk) disable iff (!rst_n) !(snap_rd && order_rd_en[SnapPort]))
  else $error("mrg_pos: share read on the port that leg 3 reads");

  assert property (@(posedge clk) disable iff (!rst_n)
      reserved_wr_en != '0 |-> !init_busy_q && commit_valid_i && commit_accept_i)
  else $error("mrg_pos: reserved total written without an accepted commit");

  assert property (@(posedge clk) disable iff (!rst_n)
      released_wr_en != '0 || position_wr_en |-> !init_busy_q)
  else $error("mrg_pos: report write during the clear");
`endif

endmodule
