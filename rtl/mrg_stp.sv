// Self-trade prevention levels

module mrg_stp
  import mrg_pkg::*;
#(
    parameter mrg_cfg_t CFG = CFG_SMALL,
    parameter type iss_t = ord_iss_t,
    parameter type grp_iss_t = mrg_pkg::grp_iss_t,
    parameter type stp_lane_t = mrg_pkg::stp_lane_t,
    parameter type acct_wr_t = mrg_pkg::acct_wr_t,
    parameter type stp_commit_t = mrg_pkg::stp_commit_t,
    parameter type stp_amt_t = mrg_pkg::stp_amt_t,
    parameter type snap_req_t = stp_snap_req_t,
    parameter type snap_rsp_t = stp_snap_rsp_t
) (
    input  logic clk,
    // The assertions also read the reset in their disable condition.
    // verilator lint_off SYNCASYNCNET
    input  logic rst_n,
    // verilator lint_on SYNCASYNCNET
    output logic init_done_o,

    // Account commits
    input logic     acct_wr_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the account and the low bits of its two groups are used here.
    input acct_wr_t acct_wr_i,
    // verilator lint_on UNUSEDSIGNAL

    // Order stream
    input  logic                          iss_valid_i,
    input  iss_t                          iss_i,
    input  grp_iss_t                      grp_iss_i,
    input  logic                          stp_valid_i,
    input  stp_lane_t                     stp_i,
    output logic        [ReasonWidth-1:0] reason_o,
    output stp_commit_t                   commit_o,
    input  logic                          commit_valid_i,
    input  logic                          commit_accept_i,

    // Report stream
    input logic     rel_valid_i,
    input stp_amt_t rel_i,

    // Staged read
    input  logic      snap_valid_i,
    input  snap_req_t snap_i,
    output logic      snap_valid_o,
    output snap_rsp_t snap_o
);

  localparam int unsigned AddrWidth = (CFG.instruments > 1) ? $clog2(CFG.instruments) : 1;
  localparam int unsigned AcctAddrWidth = (CFG.accounts > 1) ? $clog2(CFG.accounts) : 1;
  localparam int unsigned GroupWidth = (CFG.stp_groups > 1) ? $clog2(CFG.stp_groups) : 1;
  localparam int unsigned LiveWidth = $clog2(CFG.oid_sets * OidWays * OidBanks) + 2;
  localparam int unsigned SlotWidth = GroupWidth + 1 + PriceWidth + LiveWidth;
  localparam int unsigned AcctWidthStp = 2 * GroupWidth;
  localparam logic [AddrWidth-1:0] LastInstrument = AddrWidth'(CFG.instruments - 1);

  // Order ports 0 to 3 and the report port
  localparam int unsigned Ports = LegMax + 1;
  localparam int unsigned ReportPort = LegMax;
  localparam int unsigned SnapPort = LegMax - 1;

  typedef logic [LiveWidth-1:0] count_t;

  logic init_busy_q;
  logic [AddrWidth-1:0] init_addr_q;

  // Account groups, written in W + 2
  logic acct_valid_q;
  logic [AcctAddrWidth-1:0] acct_addr_q;
  logic [AcctWidthStp-1:0] acct_groups_q;
  logic acct_rd_en;
  logic [AcctAddrWidth-1:0] acct_rd_addr;
  logic [AcctWidthStp-1:0] acct_rd;
  logic acct_init;

  // Order ports, with the staged read on port 3
  logic [LegMax-1:0] order_rd_en;
  logic [LegMax-1:0][AddrWidth-1:0] order_rd_addr;
  logic [LegMax-1:0] rd_en;
  logic [LegMax-1:0][AddrWidth-1:0] rd_addr;
  logic [LegMax-1:0][StpBanks-1:0][StpBankSlots-1:0][SlotWidth-1:0] order_rd;
  logic [LegMax-1:0][StpBanks-1:0][StpBankSlots-1:0][LiveWidth-1:0] removed_rd;

  // Order half writes, one slot per bank
  logic [StpBanks-1:0] order_wr_en;
  logic [StpBanks-1:0][AddrWidth-1:0] order_wr_addr;
  logic [StpBanks-1:0][StpSlotWidth-1:0] order_wr_slot;
  logic [StpBanks-1:0][SlotWidth-1:0] order_wr_data;

  // Report port and the report writes
  logic [StpBanks-1:0] report_rd_en;
  logic [StpBanks-1:0][AddrWidth-1:0] report_rd_addr;
  logic [StpBanks-1:0][StpBankSlots-1:0][LiveWidth-1:0] report_rd;
  logic [StpBanks-1:0] removed_wr_en;
  logic [StpBanks-1:0][AddrWidth-1:0] removed_wr_addr;
  logic [StpBanks-1:0][StpBankSlots-1:0][LiveWidth-1:0] removed_wr_data;

  // Staged read
  logic snap_rd;
  logic [AddrWidth-1:0] snap_rd_addr;

  // Clear every instrument after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy_q <= 1'b1;
      init_addr_q <= '0;
      init_done_o <= 1'b0;
    end else if (init_busy_q) begin
      init_addr_q <= init_addr_q + AddrWidth'(1);
      if (init_addr_q == LastInstrument) begin
        init_busy_q <= 1'b0;
        init_done_o <= 1'b1;
      end
    end
  end

  // Delay account commits by one cycle, so that orders reading at issue
  // see them from I = W + 3
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acct_valid_q <= 1'b0;
    end else begin
      acct_valid_q <= acct_wr_valid_i && 32'(acct_wr_i.account) < CFG.accounts;
    end
  end

  always_ff @(posedge clk) begin
    acct_addr_q   <= AcctAddrWidth'(acct_wr_i.account);
    acct_groups_q <= {GroupWidth'(acct_wr_i.stp.group), GroupWidth'(acct_wr_i.stp.previous)};
  end

  assign acct_init = init_busy_q && 32'(init_addr_q) < CFG.accounts;

  mrg_ram_1r1w #(
      .DEPTH(CFG.accounts),
      .WIDTH(AcctWidthStp)
  ) u_groups (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (acct_rd_en),
      .rd_addr(acct_rd_addr),
      .rd_data(acct_rd),
      .wr_en  (acct_init || acct_valid_q),
      .wr_addr(init_busy_q ? AcctAddrWidth'(init_addr_q) : acct_addr_q),
      .wr_data(init_busy_q ? '0 : acct_groups_q)
  );

  // Order stream
  mrg_stp_ord #(
      .CFG         (CFG),
      .iss_t       (iss_t),
      .grp_iss_t   (grp_iss_t),
      .stp_lane_t  (stp_lane_t),
      .stp_commit_t(stp_commit_t)
  ) u_ord (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_valid_i   (init_busy_q),
      .init_addr_i    (init_addr_q),
      .iss_valid_i    (iss_valid_i),
      .iss_i          (iss_i),
      .grp_iss_i      (grp_iss_i),
      .stp_valid_i    (stp_valid_i),
      .stp_i          (stp_i),
      .reason_o       (reason_o),
      .commit_o       (commit_o),
      .commit_valid_i (commit_valid_i),
      .commit_accept_i(commit_accept_i),
      .acct_rd_en_o   (acct_rd_en),
      .acct_rd_addr_o (acct_rd_addr),
      .acct_rd_i      (acct_rd),
      .rd_en_o        (order_rd_en),
      .rd_addr_o      (order_rd_addr),
      .order_rd_i     (order_rd),
      .removed_rd_i   (removed_rd),
      .wr_en_o        (order_wr_en),
      .wr_addr_o      (order_wr_addr),
      .wr_slot_o      (order_wr_slot),
      .wr_data_o      (order_wr_data)
  );

  // Report stream and staged read
  mrg_stp_rpt #(
      .CFG       (CFG),
      .stp_amt_t (stp_amt_t),
      .snap_req_t(snap_req_t),
      .snap_rsp_t(snap_rsp_t)
  ) u_rpt (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_valid_i     (init_busy_q),
      .init_addr_i      (init_addr_q),
      .rel_valid_i      (rel_valid_i),
      .rel_i            (rel_i),
      .removed_rd_en_o  (report_rd_en),
      .removed_rd_addr_o(report_rd_addr),
      .removed_rd_i     (report_rd),
      .removed_wr_en_o  (removed_wr_en),
      .removed_wr_addr_o(removed_wr_addr),
      .removed_wr_data_o(removed_wr_data),
      .snap_valid_i     (snap_valid_i),
      .snap_i           (snap_i),
      .snap_busy_i      (order_rd_en[SnapPort]),
      .snap_rd_o        (snap_rd),
      .snap_rd_addr_o   (snap_rd_addr),
      .snap_order_rd_i  (order_rd[SnapPort]),
      .snap_removed_rd_i(removed_rd[SnapPort]),
      .snap_valid_o     (snap_valid_o),
      .snap_o           (snap_o)
  );

  // Give port 3 to the staged read in a cycle in which leg 3 does not read it
  for (genvar port = 0; port < LegMax; port++) begin : g_port_select
    if (port == SnapPort) begin : g_snap
      assign rd_en[port]   = order_rd_en[port] || snap_rd;
      assign rd_addr[port] = snap_rd ? snap_rd_addr : order_rd_addr[port];
    end else begin : g_leg
      assign rd_en[port]   = order_rd_en[port];
      assign rd_addr[port] = order_rd_addr[port];
    end
  end

  // Order half of every slot, written only by the order commit, with port k
  // read at the instrument of leg k
  for (genvar bank = 0; bank < StpBanks; bank++) begin : g_order_bank
    for (genvar slot = 0; slot < StpBankSlots; slot++) begin : g_order_slot
      logic wr_en;
      logic [LegMax-1:0][SlotWidth-1:0] slot_rd;

      assign wr_en = order_wr_en[bank] && order_wr_slot[bank] == StpSlotWidth'(slot);

      mrg_ram_nr1w #(
          .READ_PORTS(LegMax),
          .DEPTH     (CFG.instruments),
          .WIDTH     (SlotWidth)
      ) u_ram (
          .clk    (clk),
          .rst_n  (rst_n),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(slot_rd),
          .wr_en  (init_busy_q || wr_en),
          .wr_addr(init_busy_q ? init_addr_q : order_wr_addr[bank]),
          .wr_data(init_busy_q ? '0 : order_wr_data[bank])
      );

      for (genvar port = 0; port < LegMax; port++) begin : g_port
        assign order_rd[port][bank][slot] = slot_rd[port];
      end
    end
  end

  // Removed counts of both slots of a bank, written only by the report
  // stream, with four order ports and the report port
  for (genvar bank = 0; bank < StpBanks; bank++) begin : g_report_bank
    logic [Ports-1:0] port_rd_en;
    logic [Ports-1:0][AddrWidth-1:0] port_rd_addr;
    logic [Ports-1:0][StpBankSlots-1:0][LiveWidth-1:0] port_rd;

    for (genvar port = 0; port < Ports; port++) begin : g_port
      if (port == ReportPort) begin : g_report
        assign port_rd_en[port] = report_rd_en[bank];
        assign port_rd_addr[port] = report_rd_addr[bank];
        assign report_rd[bank] = port_rd[port];
      end else begin : g_order
        assign port_rd_en[port] = rd_en[port];
        assign port_rd_addr[port] = rd_addr[port];
        assign removed_rd[port][bank] = port_rd[port];
      end
    end

    mrg_ram_nr1w #(
        .READ_PORTS(Ports),
        .DEPTH     (CFG.instruments),
        .WIDTH     (StpBankSlots * LiveWidth)
    ) u_ram (
        .clk    (clk),
        .rst_n  (rst_n),
        .rd_en  (port_rd_en),
        .rd_addr(port_rd_addr),
        .rd_data(port_rd),
        .wr_en  (init_busy_q || removed_wr_en[bank]),
        .wr_addr(init_busy_q ? init_addr_q : removed_wr_addr[bank]),
        .wr_data(init_busy_q ? '0 : removed_wr_data[bank])
    );
  end

  // The clear covers the account table within the instrument sweep
  if (CFG.accounts > CFG.instruments || CFG.instruments < 2 || CFG.stp_groups < 2 ||
      (1 << AddrWidth) != CFG.instruments || GroupWidth > StpGroupWidthMax ||
      LiveWidth > StpCountWidthMax) begin : g_cfg_check
    $error(
        "mrg_stp: instruments must be a power of two at or above the accounts, within the widths"
    );
  end

`ifndef SYNTHESIS
  count_t added_q  [CFG.instruments][StpSlots];
  count_t removed_q[CFG.instruments][StpSlots];

  // Track the added and removed counts of every slot
  always_ff @(posedge clk) begin
    for (int bank = 0; bank < StpBanks; bank++) begin
      for (int slot = 0; slot < StpBankSlots; slot++) begin
        if (init_busy_q) begin
          added_q[init_addr_q][bank*StpBankSlots+slot]   <= '0;
          removed_q[init_addr_q][bank*StpBankSlots+slot] <= '0;
        end else begin
          if (order_wr_en[bank] && order_wr_slot[bank] == StpSlotWidth'(slot)) begin
            added_q[order_wr_addr[bank]][bank*StpBankSlots+slot] <=
                order_wr_data[bank][LiveWidth-1:0];
          end
          if (removed_wr_en[bank]) begin
            removed_q[removed_wr_addr[bank]][bank*StpBankSlots+slot] <= removed_wr_data[bank][slot];
          end
        end
      end
    end
  end

  // A removal never exceeds the live count, and a claim starts from a free slot
  for (genvar bank = 0; bank < StpBanks; bank++) begin : g_bank_check
    for (genvar slot = 0; slot < StpBankSlots; slot++) begin : g_slot_check
      localparam int unsigned Slot = bank * StpBankSlots + slot;
      count_t added;
      count_t removed;
      count_t removal;
      count_t live;

      assign added = added_q[removed_wr_addr[bank]][Slot];
      assign removed = removed_q[removed_wr_addr[bank]][Slot];
      assign removal = removed_wr_data[bank][slot] - removed;
      assign live = added - removed;

      assert property (@(posedge clk) disable iff (!rst_n) removed_wr_en[bank] |-> removal <= live)
      else
        $error(
            "mrg_stp: removal of %0d from slot %0d with a live count of %0d", removal, Slot, live
        );

      // A level freed by a report
      cp_stp_free :
      cover property (@(posedge clk) disable iff (!rst_n)
          removed_wr_en[bank] && removal != '0 && removal == live);

      // A level freed by a removal of two references
      cp_stp_free_two :
      cover property (@(posedge clk) disable iff (!rst_n)
          removed_wr_en[bank] && removal == count_t'(2) && removal == live);
    end
  end

  // No traffic before the tables are clear
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done_o |-> !iss_valid_i && !stp_valid_i && !commit_valid_i && !rel_valid_i &&
      !acct_wr_valid_i && !snap_valid_i)
  else $error("mrg_stp: traffic during initialization");

  assert property (@(posedge clk) disable iff (!rst_n) init_done_o |-> !init_busy_q)
  else $error("mrg_stp: clear still running after done");

  assert property (@(posedge clk) disable iff (!rst_n) $fell(init_busy_q) |-> init_done_o)
  else $error("mrg_stp: done not raised with the last clear");

  // The staged read never meets a leg-3 read, and every order write is an
  // accepted commit
  assert property (@(posedge clk) disable iff (!rst_n) !(snap_rd && order_rd_en[SnapPort]))
  else $error("mrg_stp: staged read on the port that leg 3 reads");

  assert property (@(posedge clk) disable iff (!rst_n)
      order_wr_en != '0 |-> !init_busy_q && commit_valid_i && commit_accept_i)
  else $error("mrg_stp: level written without an accepted commit");

  assert property (@(posedge clk) disable iff (!rst_n) removed_wr_en != '0 |-> !init_busy_q)
  else $error("mrg_stp: report write during the clear");
`endif

endmodule
