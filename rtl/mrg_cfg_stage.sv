// Staging registers and commits of mrg_cfg

module mrg_cfg_stage
  import mrg_pkg::*;
  import mrg_cfg_pkg::*;
#(
    parameter mrg_cfg_t CFG = CFG_SMALL,
    parameter type ins_wr_t = instr_wr_t,
    parameter type acct_wr_t = mrg_pkg::acct_wr_t,
    parameter type sess_wr_t = mrg_pkg::sess_wr_t,
    parameter type class_t = class_rec_t,
    parameter type sec_wr_t = mrg_pkg::sec_wr_t,
    parameter type snap_req_t = pos_snap_req_t,
    parameter type stp_snap_req_t = mrg_pkg::stp_snap_req_t,
    parameter type staged_t = cfg_staged_t
) (
    input logic clk,
    input logic rst_n,

    // Register write and the commit that takes place in this cycle
    input logic                wr_valid_i,
    input logic         [15:0] wr_addr_i,
    input logic         [31:0] wr_data_i,
    input logic                commit_i,
    input commit_kind_e        commit_kind_i,

    output staged_t staged_o,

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

  staged_t                       staged_q;
  logic    [LegTimeoutWidth-1:0] leg_timeout_q;

  // Staging register writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_q.ctrl_kill        <= 1'b0;
      staged_q.leg_timeout      <= LegTimeoutWidth'(LegTimeoutReset);
      staged_q.ins_index        <= '0;
      staged_q.ins_valid        <= 1'b0;
      staged_q.ins_restricted   <= 1'b0;
      staged_q.ins_needs_plan   <= 1'b0;
      staged_q.ins_class        <= '0;
      staged_q.ins_tick         <= '0;
      staged_q.ins_max_qty      <= '0;
      staged_q.ins_max_notional <= '0;
      staged_q.ins_security     <= '0;
      staged_q.acc_index        <= '0;
      staged_q.acc_limits       <= '0;
      staged_q.acc_thr          <= '0;
      staged_q.acc_stp          <= '0;
      staged_q.cls_index        <= '0;
      staged_q.cls_staged       <= '0;
      staged_q.ses_index        <= '0;
      staged_q.ses_thr          <= '0;
      staged_q.sec_index        <= '0;
      staged_q.sec_limits       <= '0;
      staged_q.stp_index        <= '0;
    end else if (wr_valid_i) begin
      unique case (wr_addr_i)
        AddrCtrl:             staged_q.ctrl_kill <= wr_data_i[0];
        AddrLegTimeout:       staged_q.leg_timeout <= wr_data_i[LegTimeoutWidth-1:0];
        AddrInsIndex:         staged_q.ins_index <= wr_data_i[InstrWidth-1:0];
        AddrInsFlags: begin
          staged_q.ins_valid      <= wr_data_i[0];
          staged_q.ins_restricted <= wr_data_i[1];
          staged_q.ins_needs_plan <= wr_data_i[2];
          staged_q.ins_class      <= wr_data_i[7:4];
        end
        AddrInsTick:          staged_q.ins_tick <= wr_data_i[TickWidth-1:0];
        AddrInsMaxQty:        staged_q.ins_max_qty <= wr_data_i;
        AddrInsMaxNotionalLo: staged_q.ins_max_notional[31:0] <= wr_data_i;
        AddrInsMaxNotionalHi: staged_q.ins_max_notional[62:32] <= wr_data_i[30:0];
        AddrInsSecurity:      staged_q.ins_security <= wr_data_i[SecWidth-1:0];
        AddrAccIndex:         staged_q.acc_index <= wr_data_i[AcctWidth-1:0];
        AddrAccOpenBuyLo:     staged_q.acc_limits.max_open_buy[31:0] <= wr_data_i;
        AddrAccOpenBuyHi:     staged_q.acc_limits.max_open_buy[62:32] <= wr_data_i[30:0];
        AddrAccOpenSellLo:    staged_q.acc_limits.max_open_sell[31:0] <= wr_data_i;
        AddrAccOpenSellHi:    staged_q.acc_limits.max_open_sell[62:32] <= wr_data_i[30:0];
        AddrAccLongLo:        staged_q.acc_limits.max_long[31:0] <= wr_data_i;
        AddrAccLongHi:        staged_q.acc_limits.max_long[62:32] <= wr_data_i[30:0];
        AddrAccShortLo:       staged_q.acc_limits.max_short[31:0] <= wr_data_i;
        AddrAccShortHi:       staged_q.acc_limits.max_short[62:32] <= wr_data_i[30:0];
        AddrAccThrInterval:   staged_q.acc_thr.interval <= wr_data_i;
        AddrAccThrBurst:      staged_q.acc_thr.burst <= wr_data_i;
        AddrAccStp: begin
          staged_q.acc_stp.group    <= wr_data_i[StpGroupWidthMax-1:0];
          staged_q.acc_stp.previous <= wr_data_i[StpPreviousLsb+:StpGroupWidthMax];
        end
        AddrClsIndex:         staged_q.cls_index <= wr_data_i[ClassWidth-1:0];
        AddrClsK:             staged_q.cls_staged.k <= wr_data_i[KWidth-1:0];
        AddrClsFactor:        staged_q.cls_staged.factor <= wr_data_i[FactorWidth-1:0];
        AddrClsMinWidth:      staged_q.cls_staged.min_width <= wr_data_i[WidthWidth-1:0];
        AddrClsMaxWidth:      staged_q.cls_staged.max_width <= wr_data_i[WidthWidth-1:0];
        AddrClsAucFraction:   staged_q.cls_staged.auc_fraction <= wr_data_i[FractionWidth-1:0];
        AddrClsAucStep:       staged_q.cls_staged.auc_step <= wr_data_i[FractionWidth-1:0];
        AddrClsAucMin:        staged_q.cls_staged.auc_min <= wr_data_i[PriceWidth-1:0];
        AddrSesIndex:         staged_q.ses_index <= wr_data_i[SessWidth-1:0];
        AddrSesThrInterval:   staged_q.ses_thr.interval <= wr_data_i;
        AddrSesThrBurst:      staged_q.ses_thr.burst <= wr_data_i;
        AddrSecIndex:         staged_q.sec_index <= wr_data_i[SecWidth-1:0];
        AddrSecFlags:         staged_q.sec_limits.enable <= wr_data_i[0];
        AddrSecMaxLongLo:     staged_q.sec_limits.max_long[31:0] <= wr_data_i;
        AddrSecMaxLongHi:     staged_q.sec_limits.max_long[62:32] <= wr_data_i[30:0];
        AddrSecMaxShortLo:    staged_q.sec_limits.max_short[31:0] <= wr_data_i;
        AddrSecMaxShortHi:    staged_q.sec_limits.max_short[62:32] <= wr_data_i[30:0];
        AddrStpIndex:         staged_q.stp_index <= wr_data_i[InstrWidth-1:0];
        default: begin
        end
      endcase
    end
  end

  assign kill_reg_o = staged_q.ctrl_kill;
  assign staged_o   = staged_q;

  // Delay the leg timeout so it takes effect three cycles after its write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leg_timeout_q <= LegTimeoutWidth'(LegTimeoutReset);
      leg_timeout_o <= LegTimeoutWidth'(LegTimeoutReset);
    end else begin
      leg_timeout_q <= staged_q.leg_timeout;
      leg_timeout_o <= leg_timeout_q;
    end
  end

  // Commit strobes, one cycle after the commit takes place
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ins_wr_valid_o  <= 1'b0;
      acct_wr_valid_o <= 1'b0;
      sess_wr_valid_o <= 1'b0;
      sec_wr_valid_o  <= 1'b0;
      snap_valid_o    <= 1'b0;
      sweep_trigger_o <= 1'b0;
      ins_wr_o        <= '0;
      acct_wr_o       <= '0;
      sess_wr_o       <= '0;
      sec_wr_o        <= '0;
      snap_o          <= '0;
    end else begin
      ins_wr_valid_o  <= commit_i && commit_kind_i == COMMIT_INS &&
          32'(staged_q.ins_index) < CFG.instruments;
      acct_wr_valid_o <= commit_i && commit_kind_i == COMMIT_ACC &&
          32'(staged_q.acc_index) < CFG.accounts;
      sess_wr_valid_o <= commit_i && commit_kind_i == COMMIT_SES &&
          32'(staged_q.ses_index) < CFG.sessions;
      sec_wr_valid_o  <= commit_i && commit_kind_i == COMMIT_SEC &&
          32'(staged_q.sec_index) < CFG.securities;
      snap_valid_o <= commit_i && commit_kind_i == COMMIT_READ;
      sweep_trigger_o <= commit_i &&
          ((commit_kind_i == COMMIT_INS && 32'(staged_q.ins_index) < CFG.instruments) ||
           commit_kind_i == COMMIT_CLS);

      ins_wr_o.instrument <= staged_q.ins_index;
      ins_wr_o.instr.valid <= staged_q.ins_valid;
      ins_wr_o.instr.restricted <= staged_q.ins_restricted;
      ins_wr_o.instr.iclass <= staged_q.ins_class;
      ins_wr_o.instr.tick <= staged_q.ins_tick;
      ins_wr_o.instr.max_qty <= staged_q.ins_max_qty;
      ins_wr_o.instr.max_notional <= staged_q.ins_max_notional;
      ins_wr_o.instr.security <= staged_q.ins_security;
      ins_wr_o.instr.plan_required <= staged_q.ins_needs_plan;
      acct_wr_o.account <= staged_q.acc_index;
      acct_wr_o.limits <= staged_q.acc_limits;
      acct_wr_o.thr <= staged_q.acc_thr;
      acct_wr_o.stp <= staged_q.acc_stp;
      sess_wr_o.session <= staged_q.ses_index;
      sess_wr_o.thr <= staged_q.ses_thr;
      sec_wr_o.security <= staged_q.sec_index;
      sec_wr_o.limits <= staged_q.sec_limits;

      // Read security 0 for an index past the count, whose snapshot loads zero
      snap_o.security <= (32'(staged_q.sec_index) < CFG.securities) ? staged_q.sec_index : '0;
    end
  end

  // Level read request, with instrument 0 for an index past the count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stp_snap_valid_o <= 1'b0;
      stp_snap_o       <= '0;
    end else begin
      stp_snap_valid_o <= commit_i && commit_kind_i == COMMIT_STP_READ;
      stp_snap_o.instrument <= (32'(staged_q.stp_index) < CFG.instruments) ?
          staged_q.stp_index : '0;
    end
  end

  // Class table, new from the cycle after the strobe
  logic                        cls_commit_q;
  logic       [ClassWidth-1:0] cls_commit_index;
  class_rec_t                  cls_commit_rec;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cls_commit_q     <= 1'b0;
      cls_commit_index <= '0;
      cls_commit_rec   <= '0;
    end else begin
      cls_commit_q     <= commit_i && commit_kind_i == COMMIT_CLS;
      cls_commit_index <= staged_q.cls_index;
      cls_commit_rec   <= staged_q.cls_staged;
    end
  end

  for (genvar cls = 0; cls < CFG.classes; cls++) begin : g_class
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        class_tab_o[cls] <= '0;
      end else if (cls_commit_q && cls_commit_index == ClassWidth'(cls)) begin
        class_tab_o[cls] <= cls_commit_rec;
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {
        ins_wr_valid_o,
        acct_wr_valid_o,
        sess_wr_valid_o,
        sec_wr_valid_o,
        snap_valid_o,
        stp_snap_valid_o
      }
  ))
  else $error("two commits in one cycle");
`endif

endmodule
