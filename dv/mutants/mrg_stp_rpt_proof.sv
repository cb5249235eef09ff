// Level report stream proof wrapper

module mrg_stp_rpt_proof
  import mrg_pkg::*;
#(
    localparam mrg_cfg_t CFG = CFG_SMALL,
    localparam int unsigned AddrWidth = (CFG.instruments > 1) ? $clog2(CFG.instruments) : 1,
    localparam int unsigned GroupWidth = (CFG.stp_groups > 1) ? $clog2(CFG.stp_groups) : 1,
    localparam int unsigned LiveWidth = $clog2(CFG.oid_sets * OidWays * OidBanks) + 2,
    localparam int unsigned SlotWidth = GroupWidth + 1 + PriceWidth + LiveWidth
) (
    input logic clk,
    input logic rst_n,

    input logic                                                           init_valid_i,
    input logic          [AddrWidth-1:0]                                  init_addr_i,
    input logic                                                           rel_valid_i,
    input stp_amt_t                                                       rel_i,
    input logic          [ StpBanks-1:0][StpBankSlots-1:0][LiveWidth-1:0] removed_rd_i,
    input logic                                                           snap_valid_i,
    input stp_snap_req_t                                                  snap_i,
    input logic                                                           snap_busy_i,
    input logic          [ StpBanks-1:0][StpBankSlots-1:0][SlotWidth-1:0] snap_order_rd_i,
    input logic          [ StpBanks-1:0][StpBankSlots-1:0][LiveWidth-1:0] snap_removed_rd_i,

    output logic [           StpBanks-1:0][                       AddrWidth:0] removed_rd_o,
    output logic [           StpBanks-1:0][AddrWidth+StpBankSlots*LiveWidth:0] removed_wr_o,
    output logic [            AddrWidth:0]                                     snap_rd_o,
    output logic [$bits(stp_snap_rsp_t):0]                                     snap_o
);

  logic                                                           started = 1'b0;
  logic                                                           reset_n;
  logic          [ StpBanks-1:0]                                  removed_rd_en;
  logic          [ StpBanks-1:0][   AddrWidth-1:0]                removed_rd_addr;
  logic          [ StpBanks-1:0]                                  removed_wr_en;
  logic          [ StpBanks-1:0][   AddrWidth-1:0]                removed_wr_addr;
  logic          [ StpBanks-1:0][StpBankSlots-1:0][LiveWidth-1:0] removed_wr_data;
  logic                                                           snap_rd;
  logic          [AddrWidth-1:0]                                  snap_rd_addr;
  logic                                                           snap_valid;
  stp_snap_rsp_t                                                  snap;

  // Hold the reset in the first cycle, so that both designs start from their reset state
  always_ff @(posedge clk) started <= 1'b1;

  assign reset_n = rst_n && started;

  mrg_stp_rpt #(
      .CFG(CFG)
  ) u_rpt (
      .clk              (clk),
      .rst_n            (reset_n),
      .init_valid_i     (init_valid_i),
      .init_addr_i      (init_addr_i),
      .rel_valid_i      (rel_valid_i),
      .rel_i            (rel_i),
      .removed_rd_en_o  (removed_rd_en),
      .removed_rd_addr_o(removed_rd_addr),
      .removed_rd_i     (removed_rd_i),
      .removed_wr_en_o  (removed_wr_en),
      .removed_wr_addr_o(removed_wr_addr),
      .removed_wr_data_o(removed_wr_data),
      .snap_valid_i     (snap_valid_i),
      .snap_i           (snap_i),
      .snap_busy_i      (snap_busy_i),
      .snap_rd_o        (snap_rd),
      .snap_rd_addr_o   (snap_rd_addr),
      .snap_order_rd_i  (snap_order_rd_i),
      .snap_removed_rd_i(snap_removed_rd_i),
      .snap_valid_o     (snap_valid),
      .snap_o           (snap)
  );

  // Show each address and row only with its enable, as the RAM wrapper and mrg_cfg take them.
  // The results are registered, so that the enables do not become cut points of their own.
  always_ff @(posedge clk) begin
    for (int bank = 0; bank < StpBanks; bank++) begin
      removed_rd_o[bank] <= {removed_rd_en[bank], removed_rd_en[bank] ? removed_rd_addr[bank] : '0};
      removed_wr_o[bank] <= {
        removed_wr_en[bank],
        removed_wr_en[bank] ? {removed_wr_addr[bank], removed_wr_data[bank]} : '0
      };
    end
    snap_rd_o <= {snap_rd, snap_rd ? snap_rd_addr : '0};
    snap_o <= {snap_valid, snap_valid ? snap : '0};
  end

endmodule
