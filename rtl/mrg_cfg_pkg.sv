// Register map of mrg_cfg

package mrg_cfg_pkg;
  import mrg_pkg::*;

  // Addresses
  localparam logic [15:0] AddrId = 16'h0000;
  localparam logic [15:0] AddrVersion = 16'h0004;
  localparam logic [15:0] AddrBuild = 16'h0008;
  localparam logic [15:0] AddrInstruments = 16'h000C;
  localparam logic [15:0] AddrAccounts = 16'h0010;
  localparam logic [15:0] AddrSessions = 16'h0014;
  localparam logic [15:0] AddrLegRecords = 16'h0018;
  localparam logic [15:0] AddrSecurities = 16'h001C;
  localparam logic [15:0] AddrCtrl = 16'h0020;
  localparam logic [15:0] AddrStatus = 16'h0024;
  localparam logic [15:0] AddrLegTimeout = 16'h0028;
  localparam logic [15:0] AddrLegFree = 16'h002C;
  localparam logic [15:0] AddrInsIndex = 16'h0100;
  localparam logic [15:0] AddrInsFlags = 16'h0104;
  localparam logic [15:0] AddrInsTick = 16'h0108;
  localparam logic [15:0] AddrInsMaxQty = 16'h010C;
  localparam logic [15:0] AddrInsMaxNotionalLo = 16'h0110;
  localparam logic [15:0] AddrInsMaxNotionalHi = 16'h0114;
  localparam logic [15:0] AddrInsCommit = 16'h0118;
  localparam logic [15:0] AddrInsSecurity = 16'h011C;
  localparam logic [15:0] AddrAccIndex = 16'h0200;
  localparam logic [15:0] AddrAccOpenBuyLo = 16'h0208;
  localparam logic [15:0] AddrAccOpenBuyHi = 16'h020C;
  localparam logic [15:0] AddrAccOpenSellLo = 16'h0210;
  localparam logic [15:0] AddrAccOpenSellHi = 16'h0214;
  localparam logic [15:0] AddrAccLongLo = 16'h0218;
  localparam logic [15:0] AddrAccLongHi = 16'h021C;
  localparam logic [15:0] AddrAccShortLo = 16'h0220;
  localparam logic [15:0] AddrAccShortHi = 16'h0224;
  localparam logic [15:0] AddrAccThrInterval = 16'h0228;
  localparam logic [15:0] AddrAccThrBurst = 16'h022C;
  localparam logic [15:0] AddrAccCommit = 16'h0230;
  localparam logic [15:0] AddrAccStp = 16'h0234;
  localparam logic [15:0] AddrClsIndex = 16'h0300;
  localparam logic [15:0] AddrClsK = 16'h0304;
  localparam logic [15:0] AddrClsFactor = 16'h0308;
  localparam logic [15:0] AddrClsMinWidth = 16'h030C;
  localparam logic [15:0] AddrClsMaxWidth = 16'h0310;
  localparam logic [15:0] AddrClsCommit = 16'h0314;
  localparam logic [15:0] AddrClsAucFraction = 16'h0318;
  localparam logic [15:0] AddrClsAucStep = 16'h031C;
  localparam logic [15:0] AddrClsAucMin = 16'h0320;
  localparam logic [15:0] AddrSesIndex = 16'h0400;
  localparam logic [15:0] AddrSesThrInterval = 16'h0404;
  localparam logic [15:0] AddrSesThrBurst = 16'h0408;
  localparam logic [15:0] AddrSesCommit = 16'h040C;
  localparam logic [15:0] AddrSecIndex = 16'h0500;
  localparam logic [15:0] AddrSecFlags = 16'h0504;
  localparam logic [15:0] AddrSecMaxLongLo = 16'h0508;
  localparam logic [15:0] AddrSecMaxLongHi = 16'h050C;
  localparam logic [15:0] AddrSecMaxShortLo = 16'h0510;
  localparam logic [15:0] AddrSecMaxShortHi = 16'h0514;
  localparam logic [15:0] AddrSecCommit = 16'h0518;
  localparam logic [15:0] AddrSecRead = 16'h051C;
  localparam logic [15:0] AddrSecPositionLo = 16'h0520;
  localparam logic [15:0] AddrSecPositionHi = 16'h0524;
  localparam logic [15:0] AddrSecOpenBuyLo = 16'h0528;
  localparam logic [15:0] AddrSecOpenBuyHi = 16'h052C;
  localparam logic [15:0] AddrSecOpenSellLo = 16'h0530;
  localparam logic [15:0] AddrSecOpenSellHi = 16'h0534;
  localparam logic [15:0] AddrStpIndex = 16'h0600;
  localparam logic [15:0] AddrStpRead = 16'h0604;
  localparam logic [15:0] AddrStpSnapBase = 16'h0610;
  localparam logic [15:0] AddrStpSnapLimit = 16'h0650;
  localparam logic [15:0] AddrCounterBase = 16'h1000;
  localparam logic [15:0] AddrCounterLimit = 16'h1400;

  // Previous group in ACC_STP
  localparam int unsigned StpPreviousLsb = 8;

  // Commit kinds. The share read and the level read wait for the initialization as a
  // commit does.
  typedef enum logic [2:0] {
    COMMIT_INS      = 3'd0,
    COMMIT_ACC      = 3'd1,
    COMMIT_CLS      = 3'd2,
    COMMIT_SES      = 3'd3,
    COMMIT_SEC      = 3'd4,
    COMMIT_READ     = 3'd5,
    COMMIT_STP_READ = 3'd6
  } commit_kind_e;

  // Staging registers, read back through the register map
  typedef struct packed {
    logic                       ctrl_kill;
    logic [LegTimeoutWidth-1:0] leg_timeout;
    logic [InstrWidth-1:0]      ins_index;
    logic                       ins_valid;
    logic                       ins_restricted;
    logic                       ins_needs_plan;
    logic [ClassWidth-1:0]      ins_class;
    logic [TickWidth-1:0]       ins_tick;
    logic [QtyWidth-1:0]        ins_max_qty;
    logic [AmountWidth-1:0]     ins_max_notional;
    logic [SecWidth-1:0]        ins_security;
    logic [AcctWidth-1:0]       acc_index;
    acct_lim_t                  acc_limits;
    thr_par_t                   acc_thr;
    stp_acct_t                  acc_stp;
    logic [ClassWidth-1:0]      cls_index;
    class_rec_t                 cls_staged;
    logic [SessWidth-1:0]       ses_index;
    thr_par_t                   ses_thr;
    logic [SecWidth-1:0]        sec_index;
    sec_lim_t                   sec_limits;
    logic [InstrWidth-1:0]      stp_index;
  } cfg_staged_t;

endpackage
