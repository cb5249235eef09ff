// Report path testbench

`timescale 1ns / 1ps

module tb_mrg_exec;
  import mrg_pkg::*;
  import tb_mrg_rng_pkg::*;

`ifdef MRG_TB_LARGE
  localparam mrg_cfg_t CFG = CFG_LARGE;
`else
  localparam mrg_cfg_t CFG = CFG_SMALL;
`endif
  localparam int unsigned P = CFG.rpt_lanes;
  localparam int unsigned KeepWidth = BeatWidth / 8;
  localparam int unsigned MaxBeats = MsgBeats + 2;
  localparam int unsigned Messages = 6000;
  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned InitCycles = 20;

  typedef logic signed [127:0] big_t;

  localparam big_t AmountMax = (big_t'(1) <<< AmountWidth) - 1;

  // Stimulus, filler for ignored fields and the pacing of each lane
  tb_mrg_rng rng = new(0);
  tb_mrg_rng filler = new(1);
  tb_mrg_rng pacing = new(2);
  tb_mrg_rng stub_filler = new(3);

  // One message on a lane, and what the merge should make of it
  typedef struct {
    logic [BeatWidth-1:0] beats[MaxBeats];
    logic [KeepWidth-1:0] keep[MaxBeats];
    int unsigned count;
    string label;
    bit well_formed;
    bit outside;
    rpt_iss_t rpt;
    logic [RptLegWidth-1:0] leg;
    int unsigned merge;
  } msg_t;

  // Counter event and amounts expected in one cycle
  typedef struct {
    bit outside;
    rpt_outcome_e outcome;
  } cnt_expect_t;

  typedef struct {
    bit single;
    bit share;
    logic [AcctWidth-1:0] account;
    bit sell;
    bit pos_valid;
    big_t pos_delta;
    int unsigned security;
    longint unsigned qty;
  } amt_expect_t;

  logic clk;
  logic rst_n;
  logic init_done;
  logic [P-1:0] s_tvalid;
  logic [P-1:0] s_tready;
  logic [P-1:0][BeatWidth-1:0] s_tdata;
  logic [P-1:0][KeepWidth-1:0] s_tkeep;
  logic [P-1:0] s_tlast;
  logic rpt_valid;
  rpt_iss_t rpt;
  logic [RptLegWidth-1:0] rpt_leg;
  logic ins_rd_valid;
  logic [InstrWidth-1:0] ins_rd_instrument;
  ins_rpt_t ins;
  logic res_valid;
  oid_rpt_res_t res;
  grp_rpt_res_t grp_res;
  logic amt_valid;
  rpt_amt_t amt;
  logic grp_amt_valid;
  grp_amt_t grp_amt;
  logic pos_amt_valid;
  pos_amt_t pos_amt;
  logic cnt_valid;
  rpt_outcome_e cnt_outcome;
  logic cnt_outside;
  logic [P-1:0] cnt_malformed;

  mrg_exec #(
      .CFG      (CFG),
      .rpt_t    (rpt_iss_t),
      .rpt_res_t(oid_rpt_res_t),
      .grp_res_t(grp_rpt_res_t),
      .amt_t    (rpt_amt_t),
      .grp_amt_t(grp_amt_t),
      .ins_rpt_t(ins_rpt_t),
      .pos_amt_t(pos_amt_t)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .init_done_i            (init_done),
      .s_tvalid_i             (s_tvalid),
      .s_tready_o             (s_tready),
      .s_tdata_i              (s_tdata),
      .s_tkeep_i              (s_tkeep),
      .s_tlast_i              (s_tlast),
      .rpt_valid_o            (rpt_valid),
      .rpt_o                  (rpt),
      .rpt_leg_o              (rpt_leg),
      .rpt_ins_rd_valid_o     (ins_rd_valid),
      .rpt_ins_rd_instrument_o(ins_rd_instrument),
      .rpt_ins_i              (ins),
      .rpt_res_valid_i        (res_valid),
      .rpt_res_i              (res),
      .grp_rpt_res_i          (grp_res),
      .amt_valid_o            (amt_valid),
      .amt_o                  (amt),
      .grp_amt_valid_o        (grp_amt_valid),
      .grp_amt_o              (grp_amt),
      .pos_amt_valid_o        (pos_amt_valid),
      .pos_amt_o              (pos_amt),
      .cnt_valid_o            (cnt_valid),
      .cnt_outcome_o          (cnt_outcome),
      .cnt_outside_o          (cnt_outside),
      .cnt_malformed_o        (cnt_malformed)
  );

  initial begin
    clk = 1'b0;
    forever #1.28 clk = ~clk;
  end

  int unsigned cycle;
  int unsigned checks;
  int unsigned errors;
  int unsigned sent;
  int unsigned last_merge;
  int unsigned outside_applied;
  int unsigned outside_dropped;
  int unsigned malformed_seen;
  int unsigned adjacent_outside;

  // Instrument report copy as the instrument table would return it
  ins_rpt_t ins_table[CFG.instruments];

  msg_t lane_msg[P];
  bit lane_busy[P];
  int unsigned lane_beat[P];
  int unsigned lane_sent[P];
  msg_t merge_q[$];
  msg_t outside_wait_q[$];
  cnt_expect_t cnt_at[int unsigned];
  amt_expect_t amt_at[int unsigned];
  oid_rpt_res_t table_at[int unsigned];
  logic [P-1:0] malformed_at[int unsigned];

  // Random bits for ignored fields and idle inputs
  function automatic logic [1023:0] random_bits();
    logic [1023:0] bits;
    for (int word = 0; word < 32; word++) bits[word*32+:32] = filler.next32();
    return bits;
  endfunction

  function automatic logic [BeatWidth-1:0] random_beat();
    return {filler.next32(), filler.next32()};
  endfunction

  // Build a report of a random kind, malformed in about one case in six
  function automatic msg_t make_message();
    msg_t m;
    int unsigned kind = rng.range(0, 11);
    logic [7:0] rtype;
    logic [7:0] request = 8'(rng.range(1, 3));
    logic [PriceWidth-1:0] price = PriceWidth'(rng.range(1, 100000));
    logic [QtyWidth-1:0] qty = QtyWidth'(rng.range(1, 100000));
    logic [AcctWidth-1:0] account = AcctWidth'(rng.range(0, CFG.accounts - 1));
    logic [InstrWidth-1:0] instrument = InstrWidth'(rng.range(0, CFG.instruments - 1));
    bit sell = rng.range(0, 1) != 0;
    int unsigned fault = (rng.range(0, 5) == 0) ? rng.range(1, 8) : 0;

    if (rng.range(0, 7) == 0) price = PriceWidth'(rng.next32() | 1);
    if (rng.range(0, 7) == 0) qty = QtyWidth'(rng.next32() | 1);
    rtype   = (kind < 6) ? 8'(RPT_OUTSIDE) : 8'(8'h20 + kind - 6);

    m.count = MsgBeats;
    for (int beat = 0; beat < MaxBeats; beat++) begin
      m.beats[beat] = random_beat();
      m.keep[beat]  = '1;
    end
    m.beats[0][7:0]  = rtype;
    m.beats[0][15:8] = request;
    if (rtype == RPT_OUTSIDE) begin
      m.beats[0][OutsideSideBit] = sell;
      m.beats[0][47:32] = account;
      m.beats[0][63:48] = instrument;
    end
    m.beats[1] = {qty, price};
    m.label = (rtype == RPT_OUTSIDE) ? "outside fill" : "report";

    // Spoil one thing the message shows
    unique case (fault)
      0: ;
      1: m.count = MsgBeats - 1;
      2: m.count = MsgBeats + 1;
      3: m.keep[rng.range(0, MsgBeats-1)] = KeepWidth'(8'h7F);
      4: m.beats[1][PriceWidth-1:0] = '0;
      5: m.beats[1][PriceWidth+:QtyWidth] = '0;
      6: m.beats[0][7:0] = (rng.range(0, 1) != 0) ? 8'h27 : 8'h1F;
      7: begin
        m.beats[0][7:0]   = 8'(RPT_OUTSIDE);
        m.beats[0][47:32] = AcctWidth'(rng.range(CFG.accounts, 16'hFFFF));
      end
      default: begin
        m.beats[0][7:0]   = 8'(RPT_OUTSIDE);
        m.beats[0][63:48] = InstrWidth'(rng.range(CFG.instruments, 16'hFFFF));
      end
    endcase
    if (fault == 4 || fault == 5) begin
      if (!(m.beats[0][7:0] inside {8'(RPT_PARTIAL), 8'(RPT_FILL), 8'(RPT_OUTSIDE)})) begin
        m.beats[0][7:0] = 8'(RPT_OUTSIDE);
      end
    end

    // What the receiver decodes from a well-formed message
    rtype = m.beats[0][7:0];
    m.outside = rtype == RPT_OUTSIDE;
    m.well_formed = (fault == 0);
    m.rpt = '0;
    m.rpt.rtype = rpt_type_e'(rtype);
    m.rpt.rej_kind = (rtype == RPT_REJECTED) ? ord_kind_e'(request[1:0]) : KIND_NONE;
    if (rtype inside {8'(RPT_PARTIAL), 8'(RPT_FILL), 8'(RPT_OUTSIDE)}) begin
      m.rpt.price = m.beats[1][PriceWidth-1:0];
      m.rpt.qty   = m.beats[1][PriceWidth+:QtyWidth];
    end
    m.rpt.id = m.beats[2];
    if (m.outside) begin
      m.rpt.sell = m.beats[0][OutsideSideBit];
      m.rpt.account = m.beats[0][47:32];
      m.rpt.instrument = m.beats[0][63:48];
    end
    m.leg = (rtype inside {8'(RPT_PARTIAL), 8'(RPT_FILL)}) ? m.beats[0][23:16] : '0;
    return m;
  endfunction

  // Position change of an outside fill, q * p * t saturating
  function automatic big_t outside_delta(input rpt_iss_t r, input ins_rpt_t i);
    big_t value = big_t'(r.qty) * big_t'(r.price) * big_t'(i.tick);
    return (value > AmountMax) ? AmountMax : value;
  endfunction

  // Drive the lanes and the table stubs, one step per clock
  task automatic drive_cycle();
    for (int lane = 0; lane < P; lane++) begin
      s_tvalid[lane] = 1'b0;
      s_tlast[lane]  = 1'b0;
      s_tdata[lane]  = random_beat();
      s_tkeep[lane]  = KeepWidth'(filler.next32());
      if (!lane_busy[lane] && sent < Messages && init_done && pacing.range(0, 2) == 0) begin
        lane_msg[lane]  = make_message();
        lane_busy[lane] = 1'b1;
        lane_beat[lane] = 0;
        sent++;
      end
      if (lane_busy[lane] && pacing.range(0, 5) != 0) begin
        s_tvalid[lane] = 1'b1;
        s_tdata[lane]  = lane_msg[lane].beats[lane_beat[lane]];
        s_tkeep[lane]  = lane_msg[lane].keep[lane_beat[lane]];
        s_tlast[lane]  = lane_beat[lane] == lane_msg[lane].count - 1;
      end
    end

    res_valid = table_at.exists(cycle);
    res = res_valid ? table_at[cycle] : $bits(oid_rpt_res_t)'(random_bits());
    grp_res = $bits(grp_rpt_res_t)'(random_bits());
    grp_res.group = 1'b0;
    if (res_valid) table_at.delete(cycle);
  endtask

  // Note the beats taken at this edge, in lane order, and merge the arrivals
  task automatic take_beats();
    for (int lane = 0; lane < P; lane++) begin
      if (s_tvalid[lane] && s_tready[lane]) begin
        if (s_tlast[lane]) begin
          msg_t m = lane_msg[lane];
          lane_busy[lane] = 1'b0;
          if (m.well_formed) begin
            m.merge = (cycle + RptMergeEntry > last_merge + 1) ? cycle + RptMergeEntry :
                last_merge + 1;
            last_merge = m.merge;
            merge_q.push_back(m);
          end else begin
            if (!malformed_at.exists(cycle + 1)) malformed_at[cycle+1] = '0;
            malformed_at[cycle+1][lane] = 1'b1;
          end
        end else begin
          lane_beat[lane]++;
        end
      end
    end
  endtask

  // Check the outputs of this cycle against the merge order and the scheduled events
  task automatic check_cycle();
    logic [P-1:0] malformed_expect;
    bit matched;
    msg_t m;

    // Instrument read of an outside fill merged in the previous cycle
    checks++;
    if (ins_rd_valid) begin
      if (outside_wait_q.size() == 0 || outside_wait_q[0].merge + RptInstrRead != cycle) begin
        errors++;
        $error("[%0d] instrument read without an outside fill merged in the cycle before", cycle);
      end else begin
        m = outside_wait_q.pop_front();
        if (ins_rd_instrument != m.rpt.instrument) begin
          errors++;
          $error("[%0d] instrument read %0d, expected %0d", cycle, ins_rd_instrument,
                 m.rpt.instrument);
        end
      end
    end else if (outside_wait_q.size() != 0 && outside_wait_q[0].merge + RptInstrRead == cycle)
    begin
      errors++;
      $error("[%0d] no instrument read for the outside fill merged in %0d", cycle,
             outside_wait_q[0].merge);
      void'(outside_wait_q.pop_front());
    end

    // Merge slot: an outside fill takes its slot but is not passed on
    matched = 1'b0;
    while (merge_q.size() != 0 && merge_q[0].merge == cycle) begin
      m = merge_q.pop_front();
      checks++;
      if (m.outside) begin
        ins_rpt_t i = ins_table[m.rpt.instrument];
        cnt_expect_t c;
        if (rpt_valid) begin
          errors++;
          $error("[%0d] outside fill passed to the table", cycle);
        end
        outside_wait_q.push_back(m);
        c.outside = 1'b1;
        c.outcome = i.valid ? RPT_OUT_APPLIED : RPT_OUT_UNKNOWN;
        cnt_at[cycle+RptResultOffset] = c;
        if (i.valid) begin
          amt_expect_t a;
          a.single = 1'b1;
          a.share = 1'b1;
          a.account = m.rpt.account;
          a.sell = m.rpt.sell;
          a.pos_valid = 1'b1;
          a.pos_delta = outside_delta(m.rpt, i);
          a.security = i.security;
          a.qty = m.rpt.qty;
          amt_at[cycle+RptAmountOffset] = a;
          outside_applied++;
        end else begin
          outside_dropped++;
        end
        if (table_at.exists(
                cycle + RptResultOffset - 1
            ) ||
                (merge_q.size() != 0 && merge_q[0].merge == cycle + 1 && !merge_q[0].outside)) begin
          adjacent_outside++;
        end
      end else begin
        cnt_expect_t  c;
        oid_rpt_res_t r = $bits(oid_rpt_res_t)'(random_bits());
        matched = 1'b1;
        if (!rpt_valid || rpt !== m.rpt || rpt_leg !== m.leg) begin
          errors++;
          $error(
              "[%0d] merged report valid %0b type %0h id %0h leg %0d, expected type %0h id %0h leg %0d",
              cycle, rpt_valid, rpt.rtype, rpt.id, rpt_leg, m.rpt.rtype, m.rpt.id, m.leg);
        end

        // Answer from the table ten cycles later, applied with nothing to release
        r.outcome = rpt_outcome_e'(rng.range(0, 3));
        if (r.outcome == RPT_OUT_MALFORMED) r.outcome = RPT_OUT_APPLIED;
        r.is_fill = 1'b0;
        r.live_after = r.live_before;
        r.pend_after = r.pend_before;
        r.pending_after = r.pending_before;
        table_at[cycle+RptResultOffset] = r;
        c.outside = 1'b0;
        c.outcome = r.outcome;
        cnt_at[cycle+RptResultOffset] = c;
        if (r.outcome == RPT_OUT_APPLIED) begin
          amt_expect_t a;
          a.single = 1'b1;
          a.share = 1'b0;
          a.account = r.account;
          a.sell = r.sell;
          a.pos_valid = 1'b0;
          a.pos_delta = 0;
          a.security = 0;
          a.qty = 0;
          amt_at[cycle+RptAmountOffset] = a;
        end
      end
    end
    if (rpt_valid && !matched) begin
      errors++;
      $error("[%0d] merged report with none expected", cycle);
    end

    // Counter event in R + 10
    checks++;
    if (cnt_at.exists(cycle)) begin
      cnt_expect_t c = cnt_at[cycle];
      cnt_at.delete(cycle);
      if (!cnt_valid || cnt_outside !== c.outside || cnt_outcome !== c.outcome) begin
        errors++;
        $error("[%0d] counter event valid %0b outside %0b outcome %0d, expected %0b %0d", cycle,
               cnt_valid, cnt_outside, cnt_outcome, c.outside, c.outcome);
      end
    end else if (cnt_valid || cnt_outside) begin
      errors++;
      $error("[%0d] counter event with no report", cycle);
    end

    // Amounts in R + 14
    checks++;
    if (amt_at.exists(cycle)) begin
      amt_expect_t a = amt_at[cycle];
      amt_at.delete(cycle);
      if (!amt_valid || grp_amt_valid || pos_amt_valid !== a.share) begin
        errors++;
        $error("[%0d] amount strobes %0b %0b %0b, expected 1 0 %0b", cycle, amt_valid,
               grp_amt_valid, pos_amt_valid, a.share);
      end else if (amt.account !== a.account || amt.sell !== a.sell || amt.released != '0 ||
                   amt.pos_valid !== a.pos_valid ||
                   (a.pos_valid && big_t'(amt.pos_delta) != a.pos_delta)) begin
        errors++;
        $error(
            "[%0d] amount account %0d sell %0b released %0d position %0d, expected %0d %0b 0 %0d",
            cycle, amt.account, amt.sell, amt.released, amt.pos_delta, a.account, a.sell,
            a.pos_delta);
      end else if (a.share && (pos_amt.legs[0].valid || pos_amt.legs[1].valid ||
                               pos_amt.legs[2].valid || pos_amt.legs[3].valid ||
                               !pos_amt.pos_valid || int'(pos_amt.pos_security) != a.security ||
                               pos_amt.pos_sell !== a.sell ||
                               longint'(pos_amt.pos_qty) != a.qty)) begin
        errors++;
        $error("[%0d] share position security %0d sell %0b qty %0d, expected %0d %0b %0d", cycle,
               pos_amt.pos_security, pos_amt.pos_sell, pos_amt.pos_qty, a.security, a.sell, a.qty);
      end
    end else if (amt_valid || grp_amt_valid || pos_amt_valid) begin
      errors++;
      $error("[%0d] amounts with no applied report", cycle);
    end

    // Malformed strobes in A + 1
    checks++;
    malformed_expect = malformed_at.exists(cycle) ? malformed_at[cycle] : '0;
    if (malformed_at.exists(cycle)) malformed_at.delete(cycle);
    malformed_seen += $countones(cnt_malformed);
    if (cnt_malformed !== malformed_expect) begin
      errors++;
      $error("[%0d] malformed strobes %b, expected %b", cycle, cnt_malformed, malformed_expect);
    end
  endtask

  // Report copy of the instrument record, one cycle after its read, random otherwise
  always @(posedge clk) begin
    if (ins_rd_valid) ins <= ins_table[ins_rd_instrument];
    else ins <= ins_rpt_t'({stub_filler.next32(), stub_filler.next32()});
  end

  function automatic bit lanes_busy();
    for (int lane = 0; lane < P; lane++) begin
      if (lane_busy[lane]) return 1'b1;
    end
    return 1'b0;
  endfunction

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog expired after %0d cycles", WatchdogCycles);
  end

  initial begin : main
    $display("tb_mrg_exec: seed %0d, %0d report lanes", plusarg_seed(), P);
    cycle = 0;
    checks = 0;
    errors = 0;
    sent = 0;
    last_merge = 0;
    outside_applied = 0;
    outside_dropped = 0;
    malformed_seen = 0;
    adjacent_outside = 0;
    for (int instrument = 0; instrument < CFG.instruments; instrument++) begin
      ins_table[instrument].valid = rng.range(0, 3) != 0;
      ins_table[instrument].tick =
          TickWidth'(rng.range(0, 3) == 0 ? rng.next32() : rng.range(0, 100));
      ins_table[instrument].security = SecWidth'(rng.next32());
    end
    for (int lane = 0; lane < P; lane++) lane_busy[lane] = 1'b0;

    rst_n = 1'b0;
    init_done = 1'b0;
    s_tvalid = '0;
    s_tlast = '0;
    res_valid = 1'b0;
    repeat (3) @(posedge clk);
    #0.5;
    rst_n = 1'b1;

    $display("[%0d] sending %0d reports, outside fills and malformed messages", cycle, Messages);
    while (sent < Messages || merge_q.size() != 0 || cnt_at.size() != 0 || amt_at.size() != 0 ||
           lanes_busy()) begin
      @(posedge clk);
      take_beats();
      cycle++;
      #0.2;
      if (cycle == InitCycles) init_done = 1'b1;
      drive_cycle();
      #0.4;
      check_cycle();
    end
    repeat (4) begin
      @(posedge clk);
      cycle++;
      #0.6;
      check_cycle();
    end

    $display("tb_mrg_exec: %0d outside fills applied, %0d dropped, %0d malformed messages",
             outside_applied, outside_dropped, malformed_seen);
    $display("tb_mrg_exec: %0d outside fills next to a table result", adjacent_outside);
    checks++;
    if (outside_applied == 0 || outside_dropped == 0 || malformed_seen == 0 ||
        (P > 1 && adjacent_outside == 0)) begin
      errors++;
      $error("a kind of report was never seen");
    end
    $display("tb_mrg_exec: %0d checks, %0d errors", checks, errors);
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
