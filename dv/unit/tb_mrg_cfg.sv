// Register unit testbench

`timescale 1ns / 1ps

module tb_mrg_cfg;
  import mrg_pkg::*;
  import tb_mrg_rng_pkg::*;

  localparam mrg_cfg_t CFG = CFG_SMALL;
  localparam int unsigned InitCycles = 40;
  localparam int unsigned RandomReads = 200;
  localparam int unsigned RandomLevelReads = 100;
  localparam int unsigned WatchdogCycles = 100000;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  // Register map of the specification
  localparam logic [15:0] RegVersion = 16'h0004;
  localparam logic [15:0] RegInstruments = 16'h000C;
  localparam logic [15:0] RegSecurities = 16'h001C;
  localparam logic [15:0] RegInsIndex = 16'h0100;
  localparam logic [15:0] RegInsFlags = 16'h0104;
  localparam logic [15:0] RegInsCommit = 16'h0118;
  localparam logic [15:0] RegInsSecurity = 16'h011C;
  localparam logic [15:0] RegAccIndex = 16'h0200;
  localparam logic [15:0] RegAccCommit = 16'h0230;
  localparam logic [15:0] RegAccStp = 16'h0234;
  localparam logic [15:0] RegAccUnmapped = 16'h0238;
  localparam logic [15:0] RegClsIndex = 16'h0300;
  localparam logic [15:0] RegClsK = 16'h0304;
  localparam logic [15:0] RegClsFactor = 16'h0308;
  localparam logic [15:0] RegClsMinWidth = 16'h030C;
  localparam logic [15:0] RegClsMaxWidth = 16'h0310;
  localparam logic [15:0] RegClsCommit = 16'h0314;
  localparam logic [15:0] RegClsAucFraction = 16'h0318;
  localparam logic [15:0] RegClsAucStep = 16'h031C;
  localparam logic [15:0] RegClsAucMin = 16'h0320;
  localparam logic [15:0] RegClsUnmapped = 16'h0324;
  localparam logic [15:0] RegSecIndex = 16'h0500;
  localparam logic [15:0] RegSecFlags = 16'h0504;
  localparam logic [15:0] RegSecMaxLongLo = 16'h0508;
  localparam logic [15:0] RegSecMaxLongHi = 16'h050C;
  localparam logic [15:0] RegSecMaxShortLo = 16'h0510;
  localparam logic [15:0] RegSecMaxShortHi = 16'h0514;
  localparam logic [15:0] RegSecCommit = 16'h0518;
  localparam logic [15:0] RegSecRead = 16'h051C;
  localparam logic [15:0] RegSecPositionLo = 16'h0520;
  localparam logic [15:0] RegSecPositionHi = 16'h0524;
  localparam logic [15:0] RegSecOpenBuyLo = 16'h0528;
  localparam logic [15:0] RegSecOpenBuyHi = 16'h052C;
  localparam logic [15:0] RegSecOpenSellLo = 16'h0530;
  localparam logic [15:0] RegSecOpenSellHi = 16'h0534;
  localparam logic [15:0] RegStpIndex = 16'h0600;
  localparam logic [15:0] RegStpRead = 16'h0604;
  localparam logic [15:0] RegStpPriceBase = 16'h0610;
  localparam logic [15:0] RegStpLevelBase = 16'h0614;
  localparam logic [15:0] RegStpLast = 16'h064C;
  localparam int unsigned StpSlotCount = 8;
  localparam int unsigned CntOrdRejected = 1;
  localparam int unsigned CntRptApplied = 2;
  localparam int unsigned CntRptUnknown = 4;
  localparam int unsigned CntOutApplied = 12;
  localparam int unsigned CntOutDropped = 13;
  localparam int unsigned CntMdApplied = 6;
  localparam int unsigned CntMdMalformed = 7;
  localparam int unsigned CntStApplied = 14;
  localparam int unsigned CntStMalformed = 15;
  localparam int unsigned CntRejectBase = 32;
  localparam int unsigned CntSelfTrade = 61;
  localparam int unsigned CntStpLevels = 62;
  localparam int unsigned CntFirstUnlisted = 63;

  tb_mrg_rng rng = new(0);
  tb_mrg_rng responder = new(1);
  tb_mrg_rng level_responder = new(2);

  logic clk;
  logic rst_n;
  logic [15:0] awaddr;
  logic awvalid;
  logic awready;
  logic [31:0] wdata;
  logic wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [15:0] araddr;
  logic arvalid;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready;
  logic init_done;
  cnt_ev_t cnt_ev;
  cnt_grp_ev_t cnt_grp_ev;
  logic snap_rsp_valid;
  pos_snap_rsp_t snap_rsp;
  logic ins_wr_valid;
  instr_wr_t ins_wr;
  logic acct_wr_valid;
  acct_wr_t acct_wr;
  logic sess_wr_valid;
  sess_wr_t sess_wr;
  logic sec_wr_valid;
  sec_wr_t sec_wr;
  logic snap_req_valid;
  pos_snap_req_t snap_req;
  logic stp_snap_req_valid;
  stp_snap_req_t stp_snap_req;
  logic stp_snap_rsp_valid;
  stp_snap_rsp_t stp_snap_rsp;
  class_rec_t [CFG.classes-1:0] class_tab;
  logic sweep_trigger;
  logic kill_reg;
  logic [LegTimeoutWidth-1:0] leg_timeout;

  mrg_cfg #(
      .CFG         (CFG),
      .ins_wr_t    (instr_wr_t),
      .acct_wr_t   (acct_wr_t),
      .sess_wr_t   (sess_wr_t),
      .class_t     (class_rec_t),
      .cnt_ev_t    (cnt_ev_t),
      .cnt_grp_ev_t(cnt_grp_ev_t),
      .sec_wr_t    (sec_wr_t),
      .snap_req_t  (pos_snap_req_t),
      .snap_rsp_t  (pos_snap_rsp_t)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axil_awaddr   (awaddr),
      .s_axil_awprot   (3'd0),
      .s_axil_awvalid  (awvalid),
      .s_axil_awready  (awready),
      .s_axil_wdata    (wdata),
      .s_axil_wstrb    (4'hF),
      .s_axil_wvalid   (wvalid),
      .s_axil_wready   (wready),
      .s_axil_bresp    (bresp),
      .s_axil_bvalid   (bvalid),
      .s_axil_bready   (bready),
      .s_axil_araddr   (araddr),
      .s_axil_arprot   (3'd0),
      .s_axil_arvalid  (arvalid),
      .s_axil_arready  (arready),
      .s_axil_rdata    (rdata),
      .s_axil_rresp    (rresp),
      .s_axil_rvalid   (rvalid),
      .s_axil_rready   (rready),
      .init_done_i     (init_done),
      .kill_state_i    (1'b0),
      .sweep_busy_i    (1'b0),
      .cnt_ev_i        (cnt_ev),
      .cnt_grp_ev_i    (cnt_grp_ev),
      .group_open_i    (1'b0),
      .leg_free_i      ('0),
      .snap_valid_i    (snap_rsp_valid),
      .snap_i          (snap_rsp),
      .stp_snap_valid_i(stp_snap_rsp_valid),
      .stp_snap_i      (stp_snap_rsp),
      .ins_wr_valid_o  (ins_wr_valid),
      .ins_wr_o        (ins_wr),
      .acct_wr_valid_o (acct_wr_valid),
      .acct_wr_o       (acct_wr),
      .sess_wr_valid_o (sess_wr_valid),
      .sess_wr_o       (sess_wr),
      .sec_wr_valid_o  (sec_wr_valid),
      .sec_wr_o        (sec_wr),
      .snap_valid_o    (snap_req_valid),
      .snap_o          (snap_req),
      .stp_snap_valid_o(stp_snap_req_valid),
      .stp_snap_o      (stp_snap_req),
      .class_tab_o     (class_tab),
      .sweep_trigger_o (sweep_trigger),
      .kill_reg_o      (kill_reg),
      .leg_timeout_o   (leg_timeout)
  );

  initial begin
    clk = 1'b0;
    forever #1.28 clk = ~clk;
  end

  int unsigned cycle = 0;
  int unsigned init_cycle;
  int unsigned checks;
  int unsigned errors;

  // Events seen by the monitor, by cycle
  int unsigned snap_req_cycle;
  int unsigned snap_req_count;
  pos_snap_req_t snap_req_seen;
  int unsigned snap_rsp_cycle;
  pos_snap_rsp_t snap_rsp_sent;
  int unsigned sec_wr_cycle;
  int unsigned sec_wr_count;
  sec_wr_t sec_wr_seen;
  int unsigned ins_wr_cycle;
  instr_wr_t ins_wr_seen;
  int unsigned sweep_count;
  int unsigned bvalid_cycle;
  bit write_ready_in_read;
  int unsigned acct_wr_cycle;
  acct_wr_t acct_wr_seen;
  int unsigned stp_req_cycle;
  int unsigned stp_req_count;
  stp_snap_req_t stp_req_seen;
  int unsigned stp_rsp_cycle;
  stp_snap_rsp_t stp_rsp_sent;

  // Delay of the share and level tables from request to response, settable per read
  int unsigned snap_delay;
  int unsigned snap_due;
  bit snap_pending;
  int unsigned stp_due;
  bit stp_pending;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("[%0d] %s", cycle, what);
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Level table response with a quarter of the slots free. A free slot returns zero in every
  // field, and a live one a nonzero count.
  function automatic stp_snap_rsp_t random_levels();
    stp_snap_rsp_t levels;
    levels = '0;
    for (int slot = 0; slot < StpSlotCount; slot++) begin
      if (level_responder.range(0, 3) != 0) begin
        levels.slots[slot].group = StpGroupWidthMax'(level_responder.next32());
        levels.slots[slot].sell = 1'(level_responder.next32());
        levels.slots[slot].price = level_responder.next32();
        levels.slots[slot].live =
            StpCountWidthMax'(level_responder.range(1, (1 << StpCountWidthMax) - 1));
      end
    end
    return levels;
  endfunction

  // Register value of STP_LEVEL_k
  function automatic logic [31:0] level_word(input stp_level_t level);
    logic [31:0] word;
    word = '0;
    word[18:0] = level.live;
    word[29:24] = level.group;
    word[31] = level.sell;
    return word;
  endfunction

  // Watch the strobes and answer share and level reads
  initial begin : monitor
    snap_pending = 1'b0;
    snap_rsp_valid = 1'b0;
    snap_rsp = '0;
    stp_pending = 1'b0;
    stp_snap_rsp_valid = 1'b0;
    stp_snap_rsp = '0;
    stp_req_count = 0;
    snap_req_count = 0;
    sec_wr_count = 0;
    sweep_count = 0;
    write_ready_in_read = 1'b0;
    forever begin
      @(posedge clk);
      #0.6;
      if (snap_req_valid) begin
        snap_req_cycle = cycle;
        snap_req_seen  = snap_req;
        snap_req_count++;
        snap_pending = 1'b1;
        snap_due = cycle + snap_delay;
      end
      if (stp_snap_req_valid) begin
        stp_req_cycle = cycle;
        stp_req_seen  = stp_snap_req;
        stp_req_count++;
        stp_pending = 1'b1;
        stp_due = cycle + snap_delay;
      end
      if (sec_wr_valid) begin
        sec_wr_cycle = cycle;
        sec_wr_seen  = sec_wr;
        sec_wr_count++;
      end
      if (acct_wr_valid) begin
        acct_wr_cycle = cycle;
        acct_wr_seen  = acct_wr;
      end
      if (ins_wr_valid) begin
        ins_wr_cycle = cycle;
        ins_wr_seen  = ins_wr;
      end
      if (sweep_trigger) sweep_count++;
      if (bvalid && bready) bvalid_cycle = cycle;
      if ((snap_pending || stp_pending) && (awready || wready)) write_ready_in_read = 1'b1;
      #0.2;
      snap_rsp_valid = 1'b0;
      snap_rsp = {responder.next64(), responder.next64(), responder.next64()};
      if (snap_pending && cycle == snap_due) begin
        snap_rsp_valid = 1'b1;
        snap_rsp_sent  = snap_rsp;
        snap_rsp_cycle = cycle;
        snap_pending   = 1'b0;
      end
      stp_snap_rsp_valid = 1'b0;
      stp_snap_rsp = random_levels();
      if (stp_pending && cycle == stp_due) begin
        stp_snap_rsp_valid = 1'b1;
        stp_rsp_sent = stp_snap_rsp;
        stp_rsp_cycle = cycle;
        stp_pending = 1'b0;
      end
    end
  end

  // Write address and data together, and return the acceptance and response cycles
  task automatic axi_write(input logic [15:0] address, input logic [31:0] data,
                           output logic [1:0] resp, output int unsigned accepted,
                           output int unsigned response);
    @(posedge clk);
    #0.2;
    awaddr  = address;
    wdata   = data;
    awvalid = 1'b1;
    wvalid  = 1'b1;
    forever begin
      #0.4;
      if (awready && wready) break;
      @(posedge clk);
      #0.2;
    end
    accepted = cycle;
    @(posedge clk);
    #0.2;
    awvalid = 1'b0;
    wvalid  = 1'b0;
    forever begin
      #0.4;
      if (bvalid) break;
      @(posedge clk);
      #0.2;
    end
    response = cycle;
    resp = bresp;
  endtask

  task automatic axi_read(input logic [15:0] address, output logic [31:0] data,
                          output logic [1:0] resp);
    @(posedge clk);
    #0.2;
    araddr  = address;
    arvalid = 1'b1;
    forever begin
      #0.4;
      if (arready) break;
      @(posedge clk);
      #0.2;
    end
    @(posedge clk);
    #0.2;
    arvalid = 1'b0;
    #0.4;
    data = rdata;
    resp = rresp;
  endtask

  task automatic write_ok(input logic [15:0] address, input logic [31:0] data);
    logic [1:0] resp;
    int unsigned accepted;
    int unsigned response;
    axi_write(address, data, resp, accepted, response);
    check(resp == RespOkay, $sformatf("write of %h answered %b", address, resp));
  endtask

  task automatic read_expect(input logic [15:0] address, input logic [31:0] expected,
                             input logic [1:0] expected_resp = RespOkay);
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(address, data, resp);
    check(data === expected && resp === expected_resp, $sformatf(
          "read of %h gave %h resp %b, expected %h resp %b",
          address,
          data,
          resp,
          expected,
          expected_resp
          ));
  endtask

  task automatic read_counter(input int unsigned index, output longint unsigned value);
    logic [31:0] low;
    logic [31:0] high;
    logic [ 1:0] resp;
    axi_read(16'h1000 + 16'(8 * index), low, resp);
    axi_read(16'h1004 + 16'(8 * index), high, resp);
    value = {high, low};
  endtask

  // A share read: request in T + 1, response held until the snapshot, registers loaded.
  // The table answers delay cycles after the request.
  task automatic share_read(input int unsigned security, input int unsigned delay,
                            input bit during_init);
    logic [1:0] resp;
    int unsigned accepted;
    int unsigned response;
    int unsigned requests;
    bit in_range = security < CFG.securities;
    pos_snap_rsp_t expected;

    snap_delay = delay;
    requests   = snap_req_count;
    write_ok(RegSecIndex, security);
    write_ready_in_read = 1'b0;
    axi_write(RegSecRead, rng.next32(), resp, accepted, response);
    check(resp == RespOkay, "SEC_READ answered with an error");
    check(snap_req_count == requests + 1, "SEC_READ made no request or more than one");
    if (!during_init) begin
      check(snap_req_cycle == accepted + 1, $sformatf(
            "share request in %0d for a write accepted in %0d", snap_req_cycle, accepted));
    end
    check(int'(snap_req_seen.security) == (in_range ? security : 0), $sformatf(
          "share request for security %0d, index %0d", snap_req_seen.security, security));
    check(response == snap_rsp_cycle + 1, $sformatf(
          "bvalid in %0d for a snapshot in %0d", response, snap_rsp_cycle));
    check(!write_ready_in_read, "write channel ready while the share read was held");
    expected = in_range ? snap_rsp_sent : '0;
    read_expect(RegSecPositionLo, expected.position[31:0]);
    read_expect(RegSecPositionHi, expected.position[63:32]);
    read_expect(RegSecOpenBuyLo, expected.open_buy[31:0]);
    read_expect(RegSecOpenBuyHi, expected.open_buy[63:32]);
    read_expect(RegSecOpenSellLo, expected.open_sell[31:0]);
    read_expect(RegSecOpenSellHi, expected.open_sell[63:32]);
  endtask

  // A level read, as the share read: request in T + 1, response held until the snapshot and
  // the 16 snapshot registers loaded. The table answers delay cycles after the request.
  task automatic level_read(input int unsigned instrument, input int unsigned delay,
                            input bit during_init);
    logic [1:0] resp;
    int unsigned accepted;
    int unsigned response;
    int unsigned requests;
    int unsigned share_requests;
    bit in_range = instrument < CFG.instruments;
    stp_snap_rsp_t expected;

    snap_delay = delay;
    requests = stp_req_count;
    share_requests = snap_req_count;
    write_ok(RegStpIndex, instrument);
    write_ready_in_read = 1'b0;
    axi_write(RegStpRead, rng.next32(), resp, accepted, response);
    check(resp == RespOkay, "STP_READ answered with an error");
    check(stp_req_count == requests + 1, "STP_READ made no level request or more than one");
    check(snap_req_count == share_requests, "STP_READ made a share request");
    if (!during_init) begin
      check(stp_req_cycle == accepted + 1, $sformatf(
            "level request in %0d for a write accepted in %0d", stp_req_cycle, accepted));
    end
    check(int'(stp_req_seen.instrument) == (in_range ? instrument : 0), $sformatf(
          "level request for instrument %0d, index %0d", stp_req_seen.instrument, instrument));
    check(response == stp_rsp_cycle + 1, $sformatf(
          "bvalid in %0d for a level snapshot in %0d", response, stp_rsp_cycle));
    if (!during_init) begin
      check(response >= accepted + 6 && response <= accepted + 11, $sformatf(
            "STP_READ accepted in %0d answered in %0d", accepted, response));
    end
    check(!write_ready_in_read, "write channel ready while the level read was held");
    expected = in_range ? stp_rsp_sent : '0;
    for (int slot = 0; slot < StpSlotCount; slot++) begin
      read_expect(RegStpPriceBase + 16'(8 * slot), expected.slots[slot].price);
      read_expect(RegStpLevelBase + 16'(8 * slot), level_word(expected.slots[slot]));
    end
  endtask

  // Present one counter event for a cycle
  task automatic count_event(input cnt_ev_t ev, input logic [LegCountWidth-1:0] outcomes);
    @(posedge clk);
    #0.2;
    cnt_ev = ev;
    cnt_grp_ev = '0;
    cnt_grp_ev.outcomes = outcomes;
    @(posedge clk);
    #0.2;
    cnt_ev = '0;
    cnt_grp_ev = '0;
  endtask

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog expired after %0d cycles", WatchdogCycles);
  end

  initial begin : main
    logic [1:0] resp;
    int unsigned accepted;
    int unsigned response;
    longint unsigned value;
    int unsigned security;
    cnt_ev_t ev;
    class_rec_t [CFG.classes-1:0] classes_before;
    class_rec_t expected_class;
    int unsigned class_index;
    int unsigned instrument;

    $display("tb_mrg_cfg: seed %0d", plusarg_seed());
    checks = 0;
    errors = 0;
    snap_delay = 4;
    rst_n = 1'b0;
    init_done = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    awaddr = '0;
    wdata = '0;
    araddr = '0;
    bready = 1'b1;
    rready = 1'b1;
    cnt_ev = '0;
    cnt_grp_ev = '0;
    repeat (3) @(posedge clk);
    #0.5;
    rst_n = 1'b1;

    // A share read written during the initialization waits for its end
    fork
      begin
        repeat (InitCycles) @(posedge clk);
        #0.2;
        init_done  = 1'b1;
        init_cycle = cycle;
      end
    join_none
    $display("[%0d] share read during the initialization", cycle);
    share_read(5, 6, 1'b1);
    check(snap_req_cycle == init_cycle + 1, $sformatf(
          "share request in %0d for an initialization ending in %0d", snap_req_cycle, init_cycle));

    // Identification and sizes
    $display("[%0d] version, counts and staging registers", cycle);
    read_expect(RegVersion, 32'h0001_0400);
    read_expect(RegInstruments, CFG.instruments);
    read_expect(RegSecurities, CFG.securities);

    // Staging registers read back with their listed bits only
    write_ok(RegSecFlags, 32'hFFFF_FFFF);
    read_expect(RegSecFlags, 32'h1);
    write_ok(RegSecMaxLongLo, 32'hDEAD_BEEF);
    write_ok(RegSecMaxLongHi, 32'hFFFF_FFFF);
    read_expect(RegSecMaxLongLo, 32'hDEAD_BEEF);
    read_expect(RegSecMaxLongHi, 32'h7FFF_FFFF);
    write_ok(RegSecMaxShortLo, 32'h1234_5678);
    write_ok(RegSecMaxShortHi, 32'h0000_0042);
    read_expect(RegSecMaxShortLo, 32'h1234_5678);
    read_expect(RegSecMaxShortHi, 32'h0000_0042);
    write_ok(RegSecIndex, 32'hABCD_0123);
    read_expect(RegSecIndex, 32'h0000_0123);
    write_ok(RegInsSecurity, 32'h5555_BEEF);
    read_expect(RegInsSecurity, 32'h0000_BEEF);

    // Write-only and read-only registers
    read_expect(RegSecCommit, '0, RespSlvErr);
    read_expect(RegSecRead, '0, RespSlvErr);
    axi_write(RegSecPositionLo, 32'h1, resp, accepted, response);
    check(resp == RespSlvErr, "write of SEC_POSITION_LO accepted");
    axi_write(RegSecurities, 32'h1, resp, accepted, response);
    check(resp == RespSlvErr, "write of SECURITIES accepted");

    // Self-trade groups and the level read registers
    $display("[%0d] self-trade registers", cycle);
    read_expect(RegAccStp, '0);
    read_expect(RegStpIndex, '0);
    write_ok(RegAccStp, 32'hFFFF_FFFF);
    read_expect(RegAccStp, 32'h0000_3F3F);
    write_ok(RegAccStp, 32'h1234_0A05);
    read_expect(RegAccStp, 32'h0000_0A05);
    write_ok(RegStpIndex, 32'hABCD_0456);
    read_expect(RegStpIndex, 32'h0000_0456);
    read_expect(RegStpRead, '0, RespSlvErr);
    for (int slot = 0; slot < StpSlotCount; slot++) begin
      read_expect(RegStpPriceBase + 16'(8 * slot), '0);
      read_expect(RegStpLevelBase + 16'(8 * slot), '0);
    end
    axi_write(RegStpPriceBase, 32'h1, resp, accepted, response);
    check(resp == RespSlvErr, "write of STP_PRICE_0 accepted");
    axi_write(RegStpLast, 32'h1, resp, accepted, response);
    check(resp == RespSlvErr, "write of STP_LEVEL_7 accepted");
    read_expect(16'h0608, '0, RespSlvErr);
    read_expect(16'h060C, '0, RespSlvErr);
    read_expect(16'h0612, '0, RespSlvErr);
    read_expect(RegStpLast + 16'h4, '0, RespSlvErr);
    read_expect(RegAccUnmapped, '0, RespSlvErr);
    axi_write(16'h0608, 32'h1, resp, accepted, response);
    check(resp == RespSlvErr, "write of 0x0608 accepted");

    // Account commit carries both groups unreduced, with the limits
    write_ok(RegAccIndex, 3);
    write_ok(RegAccStp, 32'h0000_2A15);
    axi_write(RegAccCommit, '0, resp, accepted, response);
    check(
        resp == RespOkay && acct_wr_cycle == response && acct_wr_seen.account == 3 &&
          acct_wr_seen.stp.group == 6'h15 && acct_wr_seen.stp.previous == 6'h2A,
        $sformatf(
        "account commit in %0d with groups %h and %h, response in %0d",
        acct_wr_cycle,
        acct_wr_seen.stp.group,
        acct_wr_seen.stp.previous,
        response
        ));
    read_expect(RegAccStp, 32'h0000_2A15);

    // Security commit in W + 1, and none past the count
    $display("[%0d] security and instrument commits", cycle);
    axi_write(RegSecCommit, '0, resp, accepted, response);
    check(resp == RespOkay && sec_wr_cycle == response, $sformatf(
          "security commit strobe in %0d, write response in %0d", sec_wr_cycle, response));
    check(
        sec_wr_seen.security == 16'h0123 && sec_wr_seen.limits.enable &&
          sec_wr_seen.limits.max_long == {31'h7FFF_FFFF, 32'hDEAD_BEEF} &&
          sec_wr_seen.limits.max_short == {31'h42, 32'h1234_5678},
        "security commit record");
    value = sec_wr_count;
    write_ok(RegSecIndex, CFG.securities);
    write_ok(RegSecCommit, '0);
    repeat (2) @(posedge clk);
    check(sec_wr_count == value, "commit of a security past the count");

    // Instrument commit carries all 16 bits of the security
    write_ok(RegInsIndex, 7);
    axi_write(RegInsCommit, '0, resp, accepted, response);
    check(
        ins_wr_cycle == response && ins_wr_seen.instrument == 7 &&
          ins_wr_seen.instr.security == 16'hBEEF,
        "instrument commit with its security");

    // Plan flag of the instrument record
    $display("[%0d] instrument plan flag and class auction fields", cycle);
    write_ok(RegInsFlags, 32'hFFFF_FFFF);
    read_expect(RegInsFlags, 32'h0000_00F7);
    axi_write(RegInsCommit, '0, resp, accepted, response);
    check(
        ins_wr_cycle == response && ins_wr_seen.instr.plan_required &&
          ins_wr_seen.instr.valid && ins_wr_seen.instr.restricted && ins_wr_seen.instr.iclass == 4'hF,
        "instrument commit with PLAN_REQUIRED set");
    write_ok(RegInsFlags, 32'h0000_0031);
    read_expect(RegInsFlags, 32'h0000_0031);
    axi_write(RegInsCommit, '0, resp, accepted, response);
    check(
        ins_wr_cycle == response && !ins_wr_seen.instr.plan_required &&
          ins_wr_seen.instr.valid && !ins_wr_seen.instr.restricted && ins_wr_seen.instr.iclass == 4'h3,
        "instrument commit with PLAN_REQUIRED clear");
    write_ok(RegInsFlags, 32'h0000_0004);
    read_expect(RegInsFlags, 32'h0000_0004);

    // Auction fields read back with their listed bits only
    write_ok(RegClsAucFraction, 32'hFFFF_FFFF);
    read_expect(RegClsAucFraction, 32'h0000_FFFF);
    write_ok(RegClsAucStep, 32'hFFFF_FFFF);
    read_expect(RegClsAucStep, 32'h0000_FFFF);
    write_ok(RegClsAucMin, 32'hFFFF_FFFF);
    read_expect(RegClsAucMin, 32'hFFFF_FFFF);
    read_expect(RegClsUnmapped, '0, RespSlvErr);
    axi_write(RegClsUnmapped, 32'h1, resp, accepted, response);
    check(resp == RespSlvErr, "write of 0x0324 accepted");
    read_expect(RegClsAucMin, 32'hFFFF_FFFF);

    // Class commits carry the auction fields with the rest of the record
    for (int k = 0; k < 8; k++) begin
      class_index = (k == 0) ? CFG.classes - 1 : rng.range(0, CFG.classes - 1);
      expected_class.k = 4'(rng.next32());
      expected_class.factor = 12'(rng.next32());
      expected_class.min_width = 24'(rng.next32());
      expected_class.max_width = 24'(rng.next32());
      expected_class.auc_fraction = 16'(rng.next32());
      expected_class.auc_step = 16'(rng.next32());
      expected_class.auc_min = rng.next32();
      write_ok(RegClsIndex, class_index);
      write_ok(RegClsK, {28'hABCDEF0, expected_class.k});
      write_ok(RegClsFactor, {20'hFFFFF, expected_class.factor});
      write_ok(RegClsMinWidth, {8'h5A, expected_class.min_width});
      write_ok(RegClsMaxWidth, {8'hA5, expected_class.max_width});
      write_ok(RegClsAucFraction, {16'hDEAD, expected_class.auc_fraction});
      write_ok(RegClsAucStep, {16'hBEEF, expected_class.auc_step});
      write_ok(RegClsAucMin, expected_class.auc_min);
      read_expect(RegClsAucFraction, 32'(expected_class.auc_fraction));
      read_expect(RegClsAucStep, 32'(expected_class.auc_step));
      read_expect(RegClsAucMin, expected_class.auc_min);
      classes_before = class_tab;
      value = sweep_count;
      axi_write(RegClsCommit, rng.next32(), resp, accepted, response);
      check(resp == RespOkay, "CLS_COMMIT answered with an error");
      repeat (3) @(posedge clk);
      check(sweep_count == value + 1, $sformatf(
            "class commit gave %0d sweep triggers", sweep_count - value));
      for (int cls = 0; cls < CFG.classes; cls++) begin
        if (cls == class_index) begin
          check(class_tab[cls] == expected_class, $sformatf(
                "class %0d committed as %h, expected %h", cls, class_tab[cls], expected_class));
        end else begin
          check(class_tab[cls] == classes_before[cls], $sformatf(
                "class %0d changed by a commit of class %0d", cls, class_index));
        end
      end
    end

    // Share reads at every delay the specification allows, and past the count
    $display("[%0d] share reads, responses %0d to %0d cycles after the write", cycle,
             SnapReadToRsp + 2, SnapBound);
    for (int delay = SnapReadToRsp + 1; delay < SnapBound; delay++) begin
      share_read(rng.range(0, CFG.securities - 1), delay, 1'b0);
    end
    share_read(CFG.securities, 4, 1'b0);
    share_read(16'hFFFF, 9, 1'b0);
    share_read(CFG.securities - 1, 5, 1'b0);
    for (int k = 0; k < RandomReads; k++) begin
      security = (rng.range(0, 9) == 0) ? rng.range(CFG.securities, 16'hFFFF) :
          rng.range(0, CFG.securities - 1);
      share_read(security, rng.range(SnapReadToRsp + 1, SnapBound - 1), 1'b0);
    end

    // Level reads at every delay the specification allows, past the count, and mixed with
    // share reads
    $display("[%0d] level reads, responses %0d to %0d cycles after the write", cycle,
             SnapReadToRsp + 2, SnapBound);
    for (int delay = SnapReadToRsp + 1; delay < SnapBound; delay++) begin
      level_read(rng.range(0, CFG.instruments - 1), delay, 1'b0);
    end
    level_read(CFG.instruments, 4, 1'b0);
    level_read(16'hFFFF, 9, 1'b0);
    level_read(CFG.instruments - 1, 5, 1'b0);
    level_read(0, 7, 1'b0);
    for (int k = 0; k < RandomLevelReads; k++) begin
      if (rng.range(0, 1) == 0) begin
        instrument = (rng.range(0, 9) == 0) ? rng.range(CFG.instruments, 16'hFFFF) :
            rng.range(0, CFG.instruments - 1);
        level_read(instrument, rng.range(SnapReadToRsp + 1, SnapBound - 1), 1'b0);
      end else begin
        share_read(rng.range(0, CFG.securities - 1), rng.range(SnapReadToRsp + 1, SnapBound - 1),
                   1'b0);
      end
    end

    // Each staged read leaves the other's snapshot alone
    level_read(12, 6, 1'b0);
    share_read(2, 5, 1'b0);
    for (int slot = 0; slot < StpSlotCount; slot++) begin
      read_expect(RegStpPriceBase + 16'(8 * slot), stp_rsp_sent.slots[slot].price);
      read_expect(RegStpLevelBase + 16'(8 * slot), level_word(stp_rsp_sent.slots[slot]));
    end
    level_read(40, 9, 1'b0);
    read_expect(RegSecPositionLo, snap_rsp_sent.position[31:0]);
    read_expect(RegSecOpenBuyHi, snap_rsp_sent.open_buy[63:32]);
    read_expect(RegSecOpenSellLo, snap_rsp_sent.open_sell[31:0]);

    // Outside fills and the share reasons in their counters
    $display("[%0d] counters", cycle);
    ev = '0;
    ev.rpt_valid = 1'b1;
    ev.rpt_outside = 1'b1;
    ev.rpt_outcome = RPT_OUT_APPLIED;
    repeat (3) count_event(ev, 1);
    ev.rpt_outcome = RPT_OUT_UNKNOWN;
    repeat (2) count_event(ev, 1);
    ev.rpt_outside = 1'b0;
    count_event(ev, 1);
    ev.rpt_outcome = RPT_OUT_APPLIED;
    count_event(ev, 1);
    ev = '0;
    ev.ord_valid = 1'b1;
    ev.ord_reason = RSN_POSITION_LONG;
    count_event(ev, 3);
    ev.ord_reason = RSN_POSITION_SHORT;
    count_event(ev, 2);
    ev.ord_reason = RSN_HALTED;
    count_event(ev, 4);
    count_event(ev, 1);
    ev.ord_reason = RSN_LIMIT_UP;
    count_event(ev, 2);
    ev.ord_reason = RSN_LIMIT_DOWN;
    count_event(ev, 3);
    ev.ord_reason = RSN_SELF_TRADE;
    count_event(ev, 3);
    count_event(ev, 1);
    ev.ord_reason = RSN_STP_LEVELS;
    count_event(ev, 2);

    // Statuses count as market data and on their own
    ev = '0;
    ev.md_applied = 1'b1;
    repeat (2) count_event(ev, 1);
    ev.st_applied = 1'b1;
    repeat (3) count_event(ev, 1);
    ev = '0;
    ev.md_malformed = 2'b11;
    ev.st_malformed = 2'b10;
    count_event(ev, 1);
    ev.st_malformed = 2'b11;
    count_event(ev, 1);
    ev.md_malformed = 2'b01;
    ev.st_malformed = 2'b00;
    count_event(ev, 1);
    repeat (2) @(posedge clk);
    read_counter(CntOutApplied, value);
    check(value == 3, $sformatf("OUT_APPLIED %0d, expected 3", value));
    read_counter(CntOutDropped, value);
    check(value == 2, $sformatf("OUT_DROPPED %0d, expected 2", value));
    read_counter(CntRptApplied, value);
    check(value == 1, $sformatf("RPT_APPLIED %0d, expected 1", value));
    read_counter(CntRptUnknown, value);
    check(value == 1, $sformatf("RPT_UNKNOWN %0d, expected 1", value));
    read_counter(CntRejectBase + RSN_POSITION_LONG, value);
    check(value == 3, $sformatf("REJECT_24 %0d, expected 3", value));
    read_counter(CntRejectBase + RSN_POSITION_SHORT, value);
    check(value == 2, $sformatf("REJECT_25 %0d, expected 2", value));
    read_counter(CntRejectBase + RSN_HALTED, value);
    check(value == 5, $sformatf("REJECT_26 %0d, expected 5", value));
    read_counter(CntRejectBase + RSN_LIMIT_UP, value);
    check(value == 2, $sformatf("REJECT_27 %0d, expected 2", value));
    read_counter(CntRejectBase + RSN_LIMIT_DOWN, value);
    check(value == 3, $sformatf("REJECT_28 %0d, expected 3", value));
    read_counter(CntSelfTrade, value);
    check(value == 4, $sformatf("REJECT_29 %0d, expected 4", value));
    read_counter(CntStpLevels, value);
    check(value == 2, $sformatf("REJECT_30 %0d, expected 2", value));
    read_counter(CntFirstUnlisted, value);
    check(value == 0, $sformatf("counter 63 %0d, expected 0", value));
    read_counter(CntOrdRejected, value);
    check(value == 21, $sformatf("ORD_REJECTED %0d, expected 21", value));
    read_counter(CntMdApplied, value);
    check(value == 5, $sformatf("MD_APPLIED %0d, expected 5", value));
    read_counter(CntStApplied, value);
    check(value == 3, $sformatf("ST_APPLIED %0d, expected 3", value));
    read_counter(CntMdMalformed, value);
    check(value == 5, $sformatf("MD_MALFORMED %0d, expected 5", value));
    read_counter(CntStMalformed, value);
    check(value == 3, $sformatf("ST_MALFORMED %0d, expected 3", value));

    // Reset clears the snapshots, and starts the initialization again
    $display("[%0d] reset", cycle);
    #0.3;
    rst_n = 1'b0;
    init_done = 1'b0;
    repeat (2) @(posedge clk);
    #0.5;
    rst_n = 1'b1;
    read_expect(RegSecPositionLo, '0);
    read_expect(RegSecOpenSellHi, '0);
    read_expect(RegSecFlags, '0);
    read_expect(RegInsFlags, '0);
    read_expect(RegClsAucFraction, '0);
    read_expect(RegClsAucMin, '0);
    read_expect(RegAccStp, '0);
    read_expect(RegStpIndex, '0);
    for (int slot = 0; slot < StpSlotCount; slot++) begin
      read_expect(RegStpPriceBase + 16'(8 * slot), '0);
      read_expect(RegStpLevelBase + 16'(8 * slot), '0);
    end
    read_counter(CntSelfTrade, value);
    check(value == 0, $sformatf("REJECT_29 %0d after reset", value));

    // A level read written during the initialization waits for its end
    $display("[%0d] level read during the initialization", cycle);
    fork
      begin
        repeat (InitCycles) @(posedge clk);
        #0.2;
        init_done  = 1'b1;
        init_cycle = cycle;
      end
    join_none
    level_read(9, 8, 1'b1);
    check(stp_req_cycle == init_cycle + 1, $sformatf(
          "level request in %0d for an initialization ending in %0d", stp_req_cycle, init_cycle));

    $display("tb_mrg_cfg: %0d share requests, %0d level requests", snap_req_count, stp_req_count);
    $display("tb_mrg_cfg: %0d checks, %0d errors", checks, errors);
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
