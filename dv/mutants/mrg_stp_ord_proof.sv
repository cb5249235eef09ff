// Level order stream proof wrapper

module mrg_stp_ord_proof
  import mrg_pkg::*;
#(
    localparam mrg_cfg_t CFG = CFG_SMALL,
    localparam int unsigned AddrWidth = (CFG.instruments > 1) ? $clog2(CFG.instruments) : 1,
    localparam int unsigned AcctAddrWidth = (CFG.accounts > 1) ? $clog2(CFG.accounts) : 1,
    localparam int unsigned GroupWidth = (CFG.stp_groups > 1) ? $clog2(CFG.stp_groups) : 1,
    localparam int unsigned LiveWidth = $clog2(CFG.oid_sets * OidWays * OidBanks) + 2,
    localparam int unsigned SlotWidth = GroupWidth + 1 + PriceWidth + LiveWidth
) (
    input logic clk,
    input logic rst_n,

    input logic init_valid_i,
    input logic [AddrWidth-1:0] init_addr_i,
    input logic iss_valid_i,
    input ord_iss_t iss_i,
    input grp_iss_t grp_iss_i,
    input logic stp_valid_i,
    input stp_lane_t stp_i,
    input logic commit_valid_i,
    input logic commit_accept_i,
    input logic [2*GroupWidth-1:0] acct_rd_i,
    input logic [LegMax-1:0][StpBanks-1:0][StpBankSlots-1:0][SlotWidth-1:0] order_rd_i,
    input logic [LegMax-1:0][StpBanks-1:0][StpBankSlots-1:0][LiveWidth-1:0] removed_rd_i,

    output logic        [  ReasonWidth-1:0]                   reason_o,
    output stp_commit_t                                       commit_o,
    output logic                                              acct_rd_en_o,
    output logic        [AcctAddrWidth-1:0]                   acct_rd_addr_o,
    output logic        [       LegMax-1:0]                   rd_en_o,
    output logic        [       LegMax-1:0][   AddrWidth-1:0] rd_addr_o,
    output logic        [     StpBanks-1:0]                   wr_en_o,
    output logic        [     StpBanks-1:0][   AddrWidth-1:0] wr_addr_o,
    output logic        [     StpBanks-1:0][StpSlotWidth-1:0] wr_slot_o,
    output logic        [     StpBanks-1:0][   SlotWidth-1:0] wr_data_o
);

  logic                                              started = 1'b0;
  logic                                              reset_n;
  logic        [  ReasonWidth-1:0]                   reason;
  stp_commit_t                                       commit;
  logic                                              acct_rd_en;
  logic        [AcctAddrWidth-1:0]                   acct_rd_addr;
  logic        [       LegMax-1:0]                   rd_en;
  logic        [       LegMax-1:0][   AddrWidth-1:0] rd_addr;
  logic        [     StpBanks-1:0]                   wr_en;
  logic        [     StpBanks-1:0][   AddrWidth-1:0] wr_addr;
  logic        [     StpBanks-1:0][StpSlotWidth-1:0] wr_slot;
  logic        [     StpBanks-1:0][   SlotWidth-1:0] wr_data;

  // Hold the reset in the first cycle, so that both designs start from their reset state
  always_ff @(posedge clk) started <= 1'b1;

  assign reset_n = rst_n && started;

  mrg_stp_ord #(
      .CFG(CFG)
  ) u_ord (
      .clk            (clk),
      .rst_n          (reset_n),
      .init_valid_i   (init_valid_i),
      .init_addr_i    (init_addr_i),
      .iss_valid_i    (iss_valid_i),
      .iss_i          (iss_i),
      .grp_iss_i      (grp_iss_i),
      .stp_valid_i    (stp_valid_i),
      .stp_i          (stp_i),
      .reason_o       (reason),
      .commit_o       (commit),
      .commit_valid_i (commit_valid_i),
      .commit_accept_i(commit_accept_i),
      .acct_rd_en_o   (acct_rd_en),
      .acct_rd_addr_o (acct_rd_addr),
      .acct_rd_i      (acct_rd_i),
      .rd_en_o        (rd_en),
      .rd_addr_o      (rd_addr),
      .order_rd_i     (order_rd_i),
      .removed_rd_i   (removed_rd_i),
      .wr_en_o        (wr_en),
      .wr_addr_o      (wr_addr),
      .wr_slot_o      (wr_slot),
      .wr_data_o      (wr_data)
  );

  // Show the bank and slot of a leg only while it holds a reference, because mrg_oid and
  // mrg_leg record them only with the flag. The outputs are registered, so that the flags do
  // not become cut points of their own.
  always_ff @(posedge clk) begin
    reason_o <= reason;
    for (int leg = 0; leg < LegMax; leg++) begin
      commit_o.legs[leg] <= commit.legs[leg].held ? commit.legs[leg] : '0;
    end
    acct_rd_en_o   <= acct_rd_en;
    acct_rd_addr_o <= acct_rd_addr;
    rd_en_o        <= rd_en;
    rd_addr_o      <= rd_addr;
    wr_en_o        <= wr_en;
    wr_addr_o      <= wr_addr;
    wr_slot_o      <= wr_slot;
    wr_data_o      <= wr_data;
  end

endmodule
