// Configuration registers and counters

module mrg_cfg
  import mrg_pkg::*;
  import mrg_cfg_pkg::*;
#(
    parameter mrg_cfg_t CFG = CFG_SMALL,
    parameter type ins_wr_t = instr_wr_t,
    parameter type acct_wr_t = mrg_pkg::acct_wr_t,
    parameter type sess_wr_t = mrg_pkg::sess_wr_t,
    parameter type class_t = class_rec_t,
    parameter type cnt_ev_t = mrg_pkg::cnt_ev_t,
    parameter type cnt_grp_ev_t = mrg_pkg::cnt_grp_ev_t,
    parameter type sec_wr_t = mrg_pkg::sec_wr_t,
    parameter type snap_req_t = pos_snap_req_t,
    parameter type snap_rsp_t = pos_snap_rsp_t,
    parameter type stp_snap_req_t = mrg_pkg::stp_snap_req_t,
    parameter type stp_snap_rsp_t = mrg_pkg::stp_snap_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input  logic [15:0] s_axil_awaddr,
    input  logic [ 2:0] s_axil_awprot,
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    output logic [ 1:0] s_axil_bresp,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    input  logic [15:0] s_axil_araddr,
    input  logic [ 2:0] s_axil_arprot,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,

    input logic    init_done_i,
    input logic    kill_state_i,
    input logic    sweep_busy_i,
    input cnt_ev_t cnt_ev_i,
    input cnt_grp_ev_t cnt_grp_ev_i,
    input logic group_open_i,
    input logic [LegRecordWidthMax:0] leg_free_i,
    input logic snap_valid_i,
    input snap_rsp_t snap_i,
    input logic stp_snap_valid_i,
    input stp_snap_rsp_t stp_snap_i,

    output logic                                ins_wr_valid_o,
    output ins_wr_t                             ins_wr_o,
    output logic                                acct_wr_valid_o,
    output acct_wr_t                            acct_wr_o,
    output logic                                sess_wr_valid_o,
    output sess_wr_t                            sess_wr_o,
    output logic                                sec_wr_valid_o,
    output sec_wr_t                             sec_wr_o,
    output logic                                snap_valid_o,
    output snap_req_t                           snap_o,
    output logic                                stp_snap_valid_o,
    output stp_snap_req_t                       stp_snap_o,
    output class_t        [    CFG.classes-1:0] class_tab_o,
    output logic                                sweep_trigger_o,
    output logic                                kill_reg_o,
    output logic          [LegTimeoutWidth-1:0] leg_timeout_o
);

  localparam logic [31:0] IdValue = 32'h4D52_4750;
  localparam logic [31:0] VersionValue = 32'h0001_0400;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  // Counter indexes
  localparam int unsigned CntOrdAccepted = 0;
  localparam int unsigned CntOrdRejected = 1;
  localparam int unsigned CntRptApplied = 2;
  localparam int unsigned CntRptMalformed = 3;
  localparam int unsigned CntRptUnknown = 4;
  localparam int unsigned CntRptUnexpected = 5;
  localparam int unsigned CntMdApplied = 6;
  localparam int unsigned CntMdMalformed = 7;
  localparam int unsigned CntGrpAccepted = 8;
  localparam int unsigned CntGrpRejected = 9;
  localparam int unsigned CntGrpBroken = 10;
  localparam int unsigned CntGrpTimeout = 11;
  localparam int unsigned CntOutApplied = 12;
  localparam int unsigned CntOutDropped = 13;
  localparam int unsigned CntStApplied = 14;
  localparam int unsigned CntStMalformed = 15;
  localparam int unsigned CntRejectBase = 32;
  localparam int unsigned CounterCount = CntRejectBase + StpReasonCount;
  localparam int unsigned CounterIndexWidth = 7;
  localparam int unsigned CounterSlots = 1 << $clog2(CounterCount);

  // Level snapshot slot index and STP_LEVEL_k fields
  localparam int unsigned StpSlotIndexWidth = $clog2(StpSlots);
  localparam int unsigned StpGroupLsb = 24;
  localparam int unsigned StpSellBit = 31;

  // Staging registers
  cfg_staged_t                              staged;

  // Write channel state
  logic                                     awready_q;
  logic                                     wready_q;
  logic                                     aw_held_q;
  logic          [                    15:0] awaddr_q;
  logic                                     w_held_q;
  logic          [                    31:0] wdata_q;
  logic                                     aw_have;
  logic                                     w_have;
  logic          [                    15:0] wr_addr;
  logic          [                    31:0] wr_data;
  logic                                     bvalid_d;
  logic                                     commit_wait_d;
  logic                                     aw_held_d;
  logic                                     w_held_d;
  logic                                     wr_fire;
  logic                                     bvalid_q;
  logic          [                     1:0] bresp_q;
  logic                                     commit_wait;
  commit_kind_e                             commit_wait_kind;
  logic                                     commit_now;
  commit_kind_e                             commit_now_kind;
  logic                                     wr_is_commit;
  commit_kind_e                             wr_commit_kind;
  logic                                     wr_known;
  logic                                     wr_read_only;

  // Staged read state, for the share read or the level read in flight
  logic                                     commit_now_read;
  logic                                     read_now;
  logic                                     read_done;
  logic                                     read_stp_q;
  logic                                     snap_wait;
  logic                                     snap_wait_d;
  logic                                     snap_zero_q;
  logic                                     stp_zero_q;
  snap_rsp_t                                snapshot_q;
  stp_snap_rsp_t                            stp_snapshot_q;

  // Read channel state
  logic                                     arready_q;
  logic                                     rvalid_d;
  logic                                     rd_fire;
  logic                                     rvalid_q;
  logic          [                    31:0] rdata_q;
  logic          [                     1:0] rresp_q;
  logic          [                    31:0] rd_value;
  logic                                     rd_known;
  logic                                     rd_write_only;
  logic          [                    31:0] counter_snapshot;
  logic                                     rd_counter_lo;
  logic                                     wr_stp_snap;
  logic                                     rd_stp_snap;
  logic          [   StpSlotIndexWidth-1:0] rd_stp_slot;
  logic          [                    31:0] rd_stp_word;

  // Counters
  // Slots past the last counter stay zero and are never read
  logic          [                    63:0] counter          [CounterSlots];
  logic          [   CounterIndexWidth-1:0] rd_counter_index;
  logic          [$clog2(CounterSlots)-1:0] rd_counter_slot;
  logic          [                    63:0] rd_counter_word;

  // Take address and data in either order and write once both are in
  assign aw_have = aw_held_q || (s_axil_awvalid && awready_q);
  assign w_have = w_held_q || (s_axil_wvalid && wready_q);
  assign wr_fire = aw_have && w_have;
  assign wr_addr = aw_held_q ? awaddr_q : s_axil_awaddr;
  assign wr_data = w_held_q ? wdata_q : s_axil_wdata;

  assign s_axil_awready = awready_q;
  assign s_axil_wready = wready_q;
  assign s_axil_bvalid = bvalid_q;
  assign s_axil_bresp = bresp_q;

  // Hold a channel that comes first
  assign aw_held_d = aw_have && !wr_fire;
  assign w_held_d = w_have && !wr_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
    end else begin
      aw_held_q <= aw_held_d;
      w_held_q  <= w_held_d;
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && awready_q) awaddr_q <= s_axil_awaddr;
    if (s_axil_wvalid && wready_q) wdata_q <= s_axil_wdata;
  end

  // Refuse the next write until the response of this one has been taken. A staged read
  // holds its response until the snapshot has been loaded.
  assign commit_wait_d = commit_wait ? !init_done_i : wr_fire && wr_is_commit && !init_done_i;
  assign commit_now_read = (commit_now_kind == COMMIT_READ) || (commit_now_kind == COMMIT_STP_READ);
  assign read_now = commit_now && commit_now_read;
  assign read_done = read_stp_q ? stp_snap_valid_i : snap_valid_i;
  assign snap_wait_d = read_now || (snap_wait && !read_done);
  assign bvalid_d = (bvalid_q && !s_axil_bready) || (wr_fire && !wr_is_commit) ||
      (commit_now && !commit_now_read) || (snap_wait && read_done);

  // Readies stay low in reset, so no access is taken while the logic behind them is held
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready_q <= 1'b0;
      wready_q  <= 1'b0;
    end else begin
      awready_q <= !aw_held_d && !bvalid_d && !commit_wait_d && !snap_wait_d;
      wready_q  <= !w_held_d && !bvalid_d && !commit_wait_d && !snap_wait_d;
    end
  end

  // Level snapshot range, word aligned
  assign wr_stp_snap = wr_addr >= AddrStpSnapBase && wr_addr < AddrStpSnapLimit &&
      wr_addr[1:0] == 2'b00;

  // Decode the write address
  always_comb begin
    wr_known       = 1'b1;
    wr_read_only   = 1'b0;
    wr_is_commit   = 1'b0;
    wr_commit_kind = COMMIT_INS;
    unique case (wr_addr)
      AddrId, AddrVersion, AddrBuild, AddrInstruments, AddrAccounts, AddrSessions, AddrLegRecords,
          AddrSecurities, AddrStatus, AddrLegFree, AddrSecPositionLo, AddrSecPositionHi,
          AddrSecOpenBuyLo, AddrSecOpenBuyHi, AddrSecOpenSellLo, AddrSecOpenSellHi: begin
        wr_read_only = 1'b1;
      end
      AddrCtrl, AddrLegTimeout, AddrInsIndex, AddrInsFlags, AddrInsTick, AddrInsMaxQty, AddrInsMaxNotionalLo,
          AddrInsMaxNotionalHi, AddrInsSecurity, AddrAccIndex, AddrAccOpenBuyLo, AddrAccOpenBuyHi,
          AddrAccOpenSellLo, AddrAccOpenSellHi, AddrAccLongLo, AddrAccLongHi, AddrAccShortLo,
          AddrAccShortHi, AddrAccThrInterval, AddrAccThrBurst, AddrClsIndex, AddrClsK,
          AddrClsFactor, AddrClsMinWidth, AddrClsMaxWidth, AddrClsAucFraction, AddrClsAucStep,
          AddrClsAucMin, AddrSesIndex, AddrSesThrInterval, AddrSesThrBurst, AddrSecIndex,
          AddrSecFlags, AddrSecMaxLongLo, AddrSecMaxLongHi, AddrSecMaxShortLo,
          AddrSecMaxShortHi, AddrAccStp, AddrStpIndex: begin
      end
      AddrInsCommit: begin
        wr_is_commit   = 1'b1;
        wr_commit_kind = COMMIT_INS;
      end
      AddrAccCommit: begin
        wr_is_commit   = 1'b1;
        wr_commit_kind = COMMIT_ACC;
      end
      AddrClsCommit: begin
        wr_is_commit   = 1'b1;
        wr_commit_kind = COMMIT_CLS;
      end
      AddrSesCommit: begin
        wr_is_commit   = 1'b1;
        wr_commit_kind = COMMIT_SES;
      end
      AddrSecCommit: begin
        wr_is_commit   = 1'b1;
        wr_commit_kind = COMMIT_SEC;
      end
      AddrSecRead: begin
        wr_is_commit   = 1'b1;
        wr_commit_kind = COMMIT_READ;
      end
      AddrStpRead: begin
        wr_is_commit   = 1'b1;
        wr_commit_kind = COMMIT_STP_READ;
      end
      default: begin
        wr_read_only = (wr_addr >= AddrCounterBase && wr_addr < AddrCounterLimit) || wr_stp_snap;
        wr_known     = wr_read_only;
      end
    endcase
  end

  // Pick the commit that takes place this cycle
  always_comb begin
    commit_now      = 1'b0;
    commit_now_kind = wr_commit_kind;
    if (commit_wait) begin
      commit_now      = init_done_i;
      commit_now_kind = commit_wait_kind;
    end else if (wr_fire && wr_is_commit) begin
      commit_now      = init_done_i;
      commit_now_kind = wr_commit_kind;
    end
  end

  // Write response, held commits and the staged read in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bvalid_q         <= 1'b0;
      bresp_q          <= RespOkay;
      commit_wait      <= 1'b0;
      commit_wait_kind <= COMMIT_INS;
      snap_wait        <= 1'b0;
    end else begin
      bvalid_q    <= bvalid_d;
      commit_wait <= commit_wait_d;
      snap_wait   <= snap_wait_d;

      if (wr_fire) begin
        bresp_q          <= (wr_known && !wr_read_only) ? RespOkay : RespSlvErr;
        commit_wait_kind <= wr_commit_kind;
      end
    end
  end

  // Load the snapshot in the cycle of its response, zero for an index past the count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_stp_q     <= 1'b0;
      snap_zero_q    <= 1'b0;
      stp_zero_q     <= 1'b0;
      snapshot_q     <= '0;
      stp_snapshot_q <= '0;
    end else begin
      if (read_now) begin
        read_stp_q  <= commit_now_kind == COMMIT_STP_READ;
        snap_zero_q <= 32'(staged.sec_index) >= CFG.securities;
        stp_zero_q  <= 32'(staged.stp_index) >= CFG.instruments;
      end

      if (snap_wait && !read_stp_q && snap_valid_i) begin
        snapshot_q <= snap_zero_q ? '0 : snap_i;
      end

      if (snap_wait && read_stp_q && stp_snap_valid_i) begin
        stp_snapshot_q <= stp_zero_q ? '0 : stp_snap_i;
      end
    end
  end

  // Staging registers and commits
  mrg_cfg_stage #(
      .CFG           (CFG),
      .ins_wr_t      (ins_wr_t),
      .acct_wr_t     (acct_wr_t),
      .sess_wr_t     (sess_wr_t),
      .class_t       (class_t),
      .sec_wr_t      (sec_wr_t),
      .snap_req_t    (snap_req_t),
      .stp_snap_req_t(stp_snap_req_t),
      .staged_t      (cfg_staged_t)
  ) u_stage (
      .clk             (clk),
      .rst_n           (rst_n),
      .wr_valid_i      (wr_fire),
      .wr_addr_i       (wr_addr),
      .wr_data_i       (wr_data),
      .commit_i        (commit_now),
      .commit_kind_i   (commit_now_kind),
      .staged_o        (staged),
      .ins_wr_valid_o  (ins_wr_valid_o),
      .ins_wr_o        (ins_wr_o),
      .acct_wr_valid_o (acct_wr_valid_o),
      .acct_wr_o       (acct_wr_o),
      .sess_wr_valid_o (sess_wr_valid_o),
      .sess_wr_o       (sess_wr_o),
      .sec_wr_valid_o  (sec_wr_valid_o),
      .sec_wr_o        (sec_wr_o),
      .snap_valid_o    (snap_valid_o),
      .snap_o          (snap_o),
      .stp_snap_valid_o(stp_snap_valid_o),
      .stp_snap_o      (stp_snap_o),
      .class_tab_o     (class_tab_o),
      .sweep_trigger_o (sweep_trigger_o),
      .kill_reg_o      (kill_reg_o),
      .leg_timeout_o   (leg_timeout_o)
  );

  // Register the events because the order reason arrives late in its cycle
  cnt_ev_t cnt_ev_q;
  cnt_grp_ev_t cnt_grp_ev_q;
  logic [63:0] outcomes;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_ev_q <= '0;
      cnt_grp_ev_q <= '0;
    end else begin
      cnt_ev_q <= cnt_ev_i;
      cnt_grp_ev_q <= cnt_grp_ev_i;
    end
  end

  // Every outcome of a unit counts at its commit
  assign outcomes = 64'(cnt_grp_ev_q.outcomes);

  // Count events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int idx = 0; idx < CounterSlots; idx++) begin
        counter[idx] <= '0;
      end
    end else begin
      if (cnt_ev_q.ord_valid) begin
        if (cnt_ev_q.ord_reason == RSN_NONE) begin
          counter[CntOrdAccepted] <= counter[CntOrdAccepted] + outcomes;
        end else begin
          counter[CntOrdRejected] <= counter[CntOrdRejected] + outcomes;
        end
      end

      for (int rsn = 1; rsn < StpReasonCount; rsn++) begin
        if (cnt_ev_q.ord_valid && cnt_ev_q.ord_reason == ReasonWidth'(rsn)) begin
          counter[CntRejectBase+rsn] <= counter[CntRejectBase+rsn] + outcomes;
        end
      end

      if (cnt_ev_q.ord_valid && cnt_grp_ev_q.grp_accepted) begin
        counter[CntGrpAccepted] <= counter[CntGrpAccepted] + 64'd1;
      end
      if (cnt_ev_q.ord_valid && cnt_grp_ev_q.grp_rejected) begin
        counter[CntGrpRejected] <= counter[CntGrpRejected] + 64'd1;
      end
      if (cnt_ev_q.ord_valid && (cnt_grp_ev_q.grp_broken || cnt_grp_ev_q.grp_timeout)) begin
        counter[CntGrpBroken] <= counter[CntGrpBroken] + 64'd1;
      end
      if (cnt_ev_q.ord_valid && cnt_grp_ev_q.grp_timeout) begin
        counter[CntGrpTimeout] <= counter[CntGrpTimeout] + 64'd1;
      end

      // An outside fill is dropped with outcome unknown and counted apart from reports
      if (cnt_ev_q.rpt_valid) begin
        if (cnt_ev_q.rpt_outside) begin
          if (cnt_ev_q.rpt_outcome == RPT_OUT_APPLIED) begin
            counter[CntOutApplied] <= counter[CntOutApplied] + 64'd1;
          end else begin
            counter[CntOutDropped] <= counter[CntOutDropped] + 64'd1;
          end
        end else begin
          unique case (cnt_ev_q.rpt_outcome)
            RPT_OUT_APPLIED:    counter[CntRptApplied] <= counter[CntRptApplied] + 64'd1;
            RPT_OUT_UNKNOWN:    counter[CntRptUnknown] <= counter[CntRptUnknown] + 64'd1;
            RPT_OUT_UNEXPECTED: counter[CntRptUnexpected] <= counter[CntRptUnexpected] + 64'd1;
            default: begin
            end
          endcase
        end
      end

      counter[CntRptMalformed] <= counter[CntRptMalformed] + 64'($countones(
          cnt_ev_q.rpt_malformed
      ));

      if (cnt_ev_q.md_applied) begin
        counter[CntMdApplied] <= counter[CntMdApplied] + 64'd1;
      end

      counter[CntMdMalformed] <= counter[CntMdMalformed] + 64'($countones(cnt_ev_q.md_malformed));

      // Count statuses on their own as well
      if (cnt_ev_q.st_applied) begin
        counter[CntStApplied] <= counter[CntStApplied] + 64'd1;
      end

      counter[CntStMalformed] <= counter[CntStMalformed] + 64'($countones(cnt_ev_q.st_malformed));
    end
  end

  // Pick the slot and word of a level snapshot read. The base is a multiple of eight, so
  // address bit 2 selects the word.
  assign rd_stp_snap = s_axil_araddr >= AddrStpSnapBase && s_axil_araddr < AddrStpSnapLimit &&
      s_axil_araddr[1:0] == 2'b00;
  assign rd_stp_slot = s_axil_araddr[3+:StpSlotIndexWidth] - AddrStpSnapBase[3+:StpSlotIndexWidth];

  always_comb begin
    rd_stp_word = '0;
    if (s_axil_araddr[2]) begin
      rd_stp_word[StpCountWidthMax-1:0] = stp_snapshot_q.slots[rd_stp_slot].live;
      rd_stp_word[StpGroupLsb+:StpGroupWidthMax] = stp_snapshot_q.slots[rd_stp_slot].group;
      rd_stp_word[StpSellBit] = stp_snapshot_q.slots[rd_stp_slot].sell;
    end else begin
      rd_stp_word = stp_snapshot_q.slots[rd_stp_slot].price;
    end
  end

  // Decode the read address
  assign rd_fire          = s_axil_arvalid && s_axil_arready;
  assign rd_counter_index = s_axil_araddr[CounterIndexWidth+2:3];
  assign rd_counter_slot  = rd_counter_index[$clog2(CounterSlots)-1:0];
  assign rd_counter_lo    = !s_axil_araddr[2];

  // Every address of the counter range reads, and an unlisted counter reads zero
  assign rd_counter_word  = (32'(rd_counter_index) < CounterSlots) ? counter[rd_counter_slot] : '0;

  always_comb begin
    rd_value      = '0;
    rd_known      = 1'b1;
    rd_write_only = 1'b0;
    unique case (s_axil_araddr)
      AddrId: rd_value = IdValue;
      AddrVersion: rd_value = VersionValue;
      AddrBuild: begin
        rd_value[3:0]  = 4'(CFG.ord_lanes);
        rd_value[7:4]  = 4'(CFG.rpt_lanes);
        rd_value[11:8] = 4'(CFG.md_lanes);
      end
      AddrInstruments: rd_value = CFG.instruments;
      AddrAccounts: rd_value = CFG.accounts;
      AddrSessions: rd_value = CFG.sessions;
      AddrLegRecords: rd_value = CFG.leg_records;
      AddrSecurities: rd_value = CFG.securities;
      AddrCtrl: rd_value = {31'd0, staged.ctrl_kill};
      AddrStatus: rd_value = {28'd0, group_open_i, sweep_busy_i, kill_state_i, init_done_i};
      AddrLegTimeout: rd_value = 32'(staged.leg_timeout);
      AddrLegFree: rd_value = init_done_i ? 32'(leg_free_i) : '0;
      AddrInsIndex: rd_value = 32'(staged.ins_index);
      AddrInsFlags: begin
        rd_value[0]   = staged.ins_valid;
        rd_value[1]   = staged.ins_restricted;
        rd_value[2]   = staged.ins_needs_plan;
        rd_value[7:4] = staged.ins_class;
      end
      AddrInsTick: rd_value = 32'(staged.ins_tick);
      AddrInsMaxQty: rd_value = staged.ins_max_qty;
      AddrInsMaxNotionalLo: rd_value = staged.ins_max_notional[31:0];
      AddrInsMaxNotionalHi: rd_value = {1'b0, staged.ins_max_notional[62:32]};
      AddrInsSecurity: rd_value = 32'(staged.ins_security);
      AddrAccIndex: rd_value = 32'(staged.acc_index);
      AddrAccOpenBuyLo: rd_value = staged.acc_limits.max_open_buy[31:0];
      AddrAccOpenBuyHi: rd_value = {1'b0, staged.acc_limits.max_open_buy[62:32]};
      AddrAccOpenSellLo: rd_value = staged.acc_limits.max_open_sell[31:0];
      AddrAccOpenSellHi: rd_value = {1'b0, staged.acc_limits.max_open_sell[62:32]};
      AddrAccLongLo: rd_value = staged.acc_limits.max_long[31:0];
      AddrAccLongHi: rd_value = {1'b0, staged.acc_limits.max_long[62:32]};
      AddrAccShortLo: rd_value = staged.acc_limits.max_short[31:0];
      AddrAccShortHi: rd_value = {1'b0, staged.acc_limits.max_short[62:32]};
      AddrAccThrInterval: rd_value = staged.acc_thr.interval;
      AddrAccThrBurst: rd_value = staged.acc_thr.burst;
      AddrAccStp: begin
        rd_value[StpGroupWidthMax-1:0] = staged.acc_stp.group;
        rd_value[StpPreviousLsb+:StpGroupWidthMax] = staged.acc_stp.previous;
      end
      AddrClsIndex: rd_value = 32'(staged.cls_index);
      AddrClsK: rd_value = 32'(staged.cls_staged.k);
      AddrClsFactor: rd_value = 32'(staged.cls_staged.factor);
      AddrClsMinWidth: rd_value = 32'(staged.cls_staged.min_width);
      AddrClsMaxWidth: rd_value = 32'(staged.cls_staged.max_width);
      AddrClsAucFraction: rd_value = 32'(staged.cls_staged.auc_fraction);
      AddrClsAucStep: rd_value = 32'(staged.cls_staged.auc_step);
      AddrClsAucMin: rd_value = staged.cls_staged.auc_min;
      AddrSesIndex: rd_value = 32'(staged.ses_index);
      AddrSesThrInterval: rd_value = staged.ses_thr.interval;
      AddrSesThrBurst: rd_value = staged.ses_thr.burst;
      AddrSecIndex: rd_value = 32'(staged.sec_index);
      AddrSecFlags: rd_value = {31'd0, staged.sec_limits.enable};
      AddrSecMaxLongLo: rd_value = staged.sec_limits.max_long[31:0];
      AddrSecMaxLongHi: rd_value = {1'b0, staged.sec_limits.max_long[62:32]};
      AddrSecMaxShortLo: rd_value = staged.sec_limits.max_short[31:0];
      AddrSecMaxShortHi: rd_value = {1'b0, staged.sec_limits.max_short[62:32]};
      AddrSecPositionLo: rd_value = snapshot_q.position[31:0];
      AddrSecPositionHi: rd_value = snapshot_q.position[63:32];
      AddrSecOpenBuyLo: rd_value = snapshot_q.open_buy[31:0];
      AddrSecOpenBuyHi: rd_value = snapshot_q.open_buy[63:32];
      AddrSecOpenSellLo: rd_value = snapshot_q.open_sell[31:0];
      AddrSecOpenSellHi: rd_value = snapshot_q.open_sell[63:32];
      AddrStpIndex: rd_value = 32'(staged.stp_index);
      AddrInsCommit, AddrAccCommit, AddrClsCommit, AddrSesCommit, AddrSecCommit, AddrSecRead,
          AddrStpRead: begin
        rd_write_only = 1'b1;
      end
      default: begin
        rd_known = 1'b0;
        if (s_axil_araddr >= AddrCounterBase && s_axil_araddr < AddrCounterLimit) begin
          rd_known = 1'b1;
          rd_value = rd_counter_lo ? rd_counter_word[31:0] : counter_snapshot;
        end
        if (rd_stp_snap) begin
          rd_known = 1'b1;
          rd_value = rd_stp_word;
        end
      end
    endcase
  end

  // Read response and counter snapshot
  assign rvalid_d       = rd_fire || (rvalid_q && !s_axil_rready);
  assign s_axil_arready = arready_q;
  assign s_axil_rvalid  = rvalid_q;
  assign s_axil_rdata   = rdata_q;
  assign s_axil_rresp   = rresp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arready_q        <= 1'b0;
      rvalid_q         <= 1'b0;
      rdata_q          <= '0;
      rresp_q          <= RespOkay;
      counter_snapshot <= '0;
    end else begin
      arready_q <= !rvalid_d;

      if (rvalid_q && s_axil_rready) begin
        rvalid_q <= 1'b0;
      end

      if (rd_fire) begin
        rvalid_q <= 1'b1;
        if (rd_known && !rd_write_only) begin
          rdata_q <= rd_value;
          rresp_q <= RespOkay;
        end else begin
          rdata_q <= '0;
          rresp_q <= RespSlvErr;
        end

        if (rd_known && rd_counter_lo && s_axil_araddr >= AddrCounterBase) begin
          counter_snapshot <= rd_counter_word[63:32];
        end
      end
    end
  end

  // Protection and strobes carry no meaning here
  logic unused_inputs;
  assign unused_inputs = ^{s_axil_awprot, s_axil_arprot, s_axil_wstrb};

`ifndef SYNTHESIS
  // Handshake and response rules
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("bvalid dropped before its transfer");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ))
  else $error("rvalid dropped before its transfer");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awready |-> !s_axil_bvalid && !commit_wait && !snap_wait)
  else $error("write accepted with a response outstanding");

  assert property (@(posedge clk) disable iff (!rst_n)
      commit_now && !commit_now_read |=> s_axil_bvalid)
  else $error("commit without its write response");

  assert property (@(posedge clk) disable iff (!rst_n)
      wr_fire |-> !bvalid_q && !commit_wait && !snap_wait)
  else $error("write performed with a response outstanding");

  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      s_axil_bvalid
  ) |-> $past(
      wr_fire
  ) || $past(
      commit_wait
  ) || $past(
      snap_wait
  ))
  else $error("write response without a write");

  // A channel that came first is not taken again before the write
  assert property (@(posedge clk) disable iff (!rst_n) aw_held_q |-> !s_axil_awready)
  else $error("second write address taken before the write");

  assert property (@(posedge clk) disable iff (!rst_n) w_held_q |-> !s_axil_wready)
  else $error("second write data taken before the write");

  assert property (@(posedge clk) disable iff (!rst_n) !(aw_held_q && w_held_q))
  else $error("address and data both held without a write");

  assert property (@(posedge clk) disable iff (!rst_n)
      aw_held_q && !wr_fire |=> aw_held_q && $stable(
      awaddr_q
  ))
  else $error("held write address lost");

  assert property (@(posedge clk) disable iff (!rst_n) w_held_q && !wr_fire |=> w_held_q && $stable(
      wdata_q
  ))
  else $error("held write data lost");

  // Readies are registers
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> s_axil_awready == $past(
      !aw_held_d && !bvalid_d && !commit_wait_d && !snap_wait_d
  ) && s_axil_wready == $past(
      !w_held_d && !bvalid_d && !commit_wait_d && !snap_wait_d
  ) && s_axil_arready == $past(
      !rvalid_d
  ))
  else $error("AXI4-Lite ready is not registered");

  // One read outstanding
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_arready |-> !s_axil_rvalid)
  else $error("read accepted with a response outstanding");

  assert property (@(posedge clk) disable iff (!rst_n) rd_fire |=> s_axil_rvalid)
  else $error("read without its response");

  // A unit has one to four outcomes and at most one group event
  assert property (@(posedge clk) disable iff (!rst_n)
      cnt_ev_q.ord_valid |-> cnt_grp_ev_q.outcomes >= LegCountWidth'(1) &&
      cnt_grp_ev_q.outcomes <= LegCountWidth'(LegMax))
  else $error("unit counted with %0d outcomes", cnt_grp_ev_q.outcomes);

  assert property (@(posedge clk) disable iff (!rst_n)
      cnt_ev_q.ord_valid |-> !(cnt_grp_ev_q.grp_accepted && cnt_grp_ev_q.grp_rejected))
  else $error("unit counted with conflicting group events");

  assert property (@(posedge clk) disable iff (!rst_n)
      cnt_ev_q.ord_valid && cnt_grp_ev_q.grp_accepted |-> cnt_ev_q.ord_reason == RSN_NONE)
  else $error("group counted as accepted with a reject reason");

  // An outside fill is either applied or dropped
  assert property (@(posedge clk) disable iff (!rst_n)
      cnt_ev_q.rpt_valid && cnt_ev_q.rpt_outside |->
      cnt_ev_q.rpt_outcome inside {RPT_OUT_APPLIED, RPT_OUT_UNKNOWN})
  else $error("outside fill counted with outcome %0d", cnt_ev_q.rpt_outcome);

  // A status is also a market-data message, applied or malformed
  assert property (@(posedge clk) disable iff (!rst_n) cnt_ev_q.st_applied |-> cnt_ev_q.md_applied)
  else $error("status counted without its market-data message");

  assert property (@(posedge clk) disable iff (!rst_n)
      (cnt_ev_q.st_malformed & ~cnt_ev_q.md_malformed) == '0)
  else $error("malformed status not counted as market data, lanes %b", cnt_ev_q.st_malformed);

  // Count the cycles of a staged read from its request, which the response must end in time
  localparam int unsigned SnapFirst = SnapReadToRsp + 2;
  localparam int unsigned SnapAgeWidth = $clog2(SnapBound + 2);

  logic [SnapAgeWidth-1:0] snap_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_age_q <= '0;
    end else if (read_now) begin
      snap_age_q <= SnapAgeWidth'(1);
    end else if (snap_wait && (snap_age_q <= SnapAgeWidth'(SnapBound))) begin
      snap_age_q <= snap_age_q + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      read_now |=> snap_wait && (read_stp_q ? stp_snap_valid_o && !snap_valid_o :
                                 snap_valid_o && !stp_snap_valid_o))
  else $error("staged read without its request");

  assert property (@(posedge clk) disable iff (!rst_n) snap_valid_i |-> snap_wait && !read_stp_q)
  else $error("share snapshot without a read");

  assert property (@(posedge clk) disable iff (!rst_n) stp_snap_valid_i |-> snap_wait && read_stp_q)
  else $error("level snapshot without a read");

  assert property (@(posedge clk) disable iff (!rst_n)
      read_done |-> snap_age_q >= SnapAgeWidth'(SnapFirst))
  else $error("staged snapshot %0d cycles after its read, before %0d", snap_age_q, SnapFirst);

  assert property (@(posedge clk) disable iff (!rst_n)
      snap_wait |-> snap_age_q <= SnapAgeWidth'(SnapBound))
  else $error("staged snapshot not returned within %0d cycles", SnapBound);

  // A free slot of the level table returns zero in every field
  for (genvar slot = 0; slot < StpSlots; slot++) begin : g_stp_free_check
    assert property (@(posedge clk) disable iff (!rst_n)
        stp_snap_valid_i && stp_snap_i.slots[slot].live == '0 |-> stp_snap_i.slots[slot] == '0)
    else $error("level snapshot slot %0d free with a nonzero tag", slot);
  end
`endif

endmodule
