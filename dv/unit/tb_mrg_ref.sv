// Instrument reference tables: unit testbench
//
// Drives instrument and security limits commits as mrg_cfg presents them (W + 1), band and
// plan writes as the market-data path presents them (U + 34), order reads in A + 1 on every
// lane and report-copy reads in R + 1, and checks every response against tables kept by the
// visibility rules of the specification: an instrument or security limits commit of W is seen
// by arrivals with A >= W + 3, an instrument commit by outside fills with R >= W + 3, and a
// band or plan write by arrivals with A >= U + 34. The security is INS_SECURITY modulo the
// build's count, and a limits commit at or above the count changes nothing. A second reset in
// mid-run checks that the initialization clears every table that the first run wrote.

`timescale 1ns / 1ps

module tb_mrg_ref;
  import mrg_pkg::*;
  import tb_mrg_rng_pkg::*;

`ifdef MRG_TB_LARGE
  localparam mrg_cfg_t CFG = CFG_LARGE;
`else
  localparam mrg_cfg_t CFG = CFG_SMALL;
`endif
  localparam int unsigned L = CFG.ord_lanes;
  localparam int unsigned Depth = CFG.instruments;
  localparam int unsigned SecDepth = CFG.securities;
  localparam int unsigned Cycles = 60000;
  localparam int unsigned ResetCycle = Cycles / 2;
  localparam int unsigned SweepBudget = Depth + 64;

  // Each commit is seen from three cycles after its strobe, whose cycle is W + 1, and a band
  // or plan write from the cycle after its own
  localparam int unsigned SeenAfter = 3;
  localparam int unsigned WriteSeenAfter = 1;

  tb_mrg_rng rng = new(0);

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = !clk;

  // DUT ports
  logic                  init_done;
  logic                  ins_wr_valid;
  instr_wr_t             ins_wr;
  logic                  band_wr_valid;
  band_wr_t              band_wr;
  logic                  plan_wr_valid;
  plan_wr_t              plan_wr;
  logic                  sec_wr_valid;
  sec_wr_t               sec_wr;
  logic      [L-1:0]     rd_valid;
  ref_req_t  [L-1:0]     rd_req;
  ref_rsp_t  [L-1:0]     rd_rsp;
  sec_lim_t  [L-1:0]     sec_rsp;
  logic                  rpt_rd_valid;
  logic [InstrWidth-1:0] rpt_rd_instrument;
  ins_rpt_t              rpt_ins;
  logic [ClassWidth-1:0] cls_class;

  mrg_ref #(
      .CFG(CFG)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .init_done_o            (init_done),
      .ins_wr_valid_i         (ins_wr_valid),
      .ins_wr_i               (ins_wr),
      .band_wr_valid_i        (band_wr_valid),
      .band_wr_i              (band_wr),
      .plan_wr_valid_i        (plan_wr_valid),
      .plan_wr_i              (plan_wr),
      .sec_wr_valid_i         (sec_wr_valid),
      .sec_wr_i               (sec_wr),
      .rd_valid_i             (rd_valid),
      .rd_req_i               (rd_req),
      .rd_rsp_o               (rd_rsp),
      .sec_rsp_o              (sec_rsp),
      .rpt_ins_rd_valid_i     (rpt_rd_valid),
      .rpt_ins_rd_instrument_i(rpt_rd_instrument),
      .rpt_ins_o              (rpt_ins),
      .cls_rd_valid_i         (1'b0),
      .cls_rd_instrument_i    ('0),
      .cls_rd_class_o         (cls_class)
  );

  // Tables as seen by a read in the cycle in progress
  instr_rec_t instr_m[int unsigned];
  sec_lim_t   sec_m  [int unsigned];
  band_rec_t  band_m [int unsigned];
  plan_rec_t  plan_m [int unsigned];

  // Cycle from which each instrument's last commit and last plan write are seen
  int unsigned instr_seen_at[int unsigned];
  int unsigned plan_seen_at [int unsigned];

  // Instruments written before the mid-run reset
  bit written_before_reset[int unsigned];

  // Commits and writes waiting to be seen, by the cycle from which they are
  typedef enum {
    WR_INSTR,
    WR_SEC,
    WR_BAND,
    WR_PLAN
  } wr_kind_e;

  typedef struct {
    wr_kind_e    kind;
    int unsigned index;
    instr_rec_t  instr;
    sec_lim_t    limits;
    band_rec_t   band;
    plan_rec_t   plan;
  } commit_t;

  commit_t    pending[int unsigned][$];

  function automatic commit_t new_commit(input wr_kind_e kind);
    commit_t c;
    c.kind = kind;
    c.index = 0;
    c.instr = '0;
    c.limits = '0;
    c.band = '0;
    c.plan = '0;
    return c;
  endfunction

  // Responses due, by cycle
  typedef struct {
    bit         valid;
    instr_rec_t instr;
    band_rec_t  band;
    plan_rec_t  plan;
  } exp_rsp_t;

  // Limits due are held in a struct as the records are, because Verilator
  // stops with an internal error on reading a bare limits element
  typedef struct {
    bit       valid;
    sec_lim_t limits;
  } exp_sec_t;

  exp_rsp_t exp_rsp[int unsigned][L];
  exp_sec_t exp_sec[int unsigned][L];
  ins_rpt_t exp_rpt[int unsigned];

  int unsigned errors;
  int unsigned cycle;
  int unsigned counts[string];

  // Recent instrument commits and plan writes, to read their index again around the moment
  // they are seen
  int unsigned recent_instr[$];
  int unsigned recent_plan [$];

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, what);
  endtask

  function automatic instr_rec_t instr_at(input int unsigned index);
    return instr_m.exists(index) ? instr_m[index] : '0;
  endfunction

  function automatic sec_lim_t sec_at(input int unsigned index);
    return sec_m.exists(index) ? sec_m[index] : '0;
  endfunction

  function automatic band_rec_t band_at(input int unsigned index);
    return band_m.exists(index) ? band_m[index] : '0;
  endfunction

  function automatic plan_rec_t plan_at(input int unsigned index);
    return plan_m.exists(index) ? plan_m[index] : '0;
  endfunction

  // The security as the tables keep it
  function automatic logic [SecWidth-1:0] reduced(input logic [SecWidth-1:0] security);
    return security % SecWidth'(SecDepth);
  endfunction

  // Instrument index: a few hot ones, so commits and reads meet often
  function automatic int unsigned pick_instrument();
    if (rng.range(3) != 0) return rng.range(7);
    return rng.range(Depth - 1);
  endfunction

  function automatic instr_rec_t random_instr();
    instr_rec_t r;
    r.valid = rng.range(3) != 0;
    r.restricted = rng.range(7) == 0;
    r.iclass = ClassWidth'(rng.next32());
    r.tick = TickWidth'(rng.next32());
    r.max_qty = QtyWidth'(rng.next32());
    r.max_notional = AmountWidth'(rng.next64());
    r.plan_required = rng.range(1);
    // Mostly a few securities, sometimes any 16-bit value
    if (rng.range(2) == 0) r.security = SecWidth'(rng.next32());
    else r.security = SecWidth'(rng.range(3) + SecDepth * rng.range(3));
    return r;
  endfunction

  function automatic band_rec_t random_band();
    band_rec_t b;
    b.valid = rng.range(3) != 0;
    b.low = PriceWidth'(rng.next32());
    b.high = PriceWidth'(rng.next32());
    return b;
  endfunction

  // Plan entry of any state, with edges only where the state has them
  function automatic plan_rec_t random_plan();
    plan_rec_t p;
    p.state = plan_state_e'(rng.range(4));
    p.low = '0;
    p.high = '0;
    if (p.state == PLAN_CONTINUOUS || p.state == PLAN_AUCTION) begin
      p.low = PriceWidth'(rng.next32());
      p.high = PriceWidth'(rng.next32());
      if (rng.range(9) == 0) p.high = '1;
    end
    return p;
  endfunction

  function automatic sec_lim_t random_limits();
    sec_lim_t s;
    s.enable = rng.range(1);
    s.max_long = ShareLimitWidth'(rng.next64());
    s.max_short = ShareLimitWidth'(rng.next64());
    return s;
  endfunction

  // Security index of a limits commit: the hot ones, any in range, or one past the count
  function automatic logic [SecWidth-1:0] pick_security();
    int unsigned pick = rng.range(9);
    if (pick < 6) return SecWidth'(rng.range(3));
    if (pick < 8) return SecWidth'(rng.range(SecDepth - 1));
    return SecWidth'(SecDepth + rng.range(SecDepth));
  endfunction

  task automatic drive_idle();
    ins_wr_valid = 0;
    ins_wr = '0;
    band_wr_valid = 0;
    band_wr = '0;
    plan_wr_valid = 0;
    plan_wr = '0;
    sec_wr_valid = 0;
    sec_wr = '0;
    rd_valid = '0;
    rd_req = '0;
    rpt_rd_valid = 0;
    rpt_rd_instrument = '0;
  endtask

  // Apply the commits seen from this cycle on
  task automatic apply_seen();
    commit_t seen[$];
    if (!pending.exists(cycle)) return;
    seen = pending[cycle];
    foreach (seen[k]) begin
      commit_t c = seen[k];
      unique case (c.kind)
        WR_SEC: if (c.index < SecDepth) sec_m[c.index] = c.limits;
        WR_INSTR: begin
          instr_m[c.index] = c.instr;
          instr_seen_at[c.index] = cycle;
        end
        WR_BAND: band_m[c.index] = c.band;
        WR_PLAN: begin
          plan_m[c.index] = c.plan;
          plan_seen_at[c.index] = cycle;
        end
      endcase
    end
    pending.delete(cycle);
  endtask

  task automatic check_cycle();
    for (int unsigned lane = 0; lane < L; lane++) begin
      if (exp_rsp.exists(cycle) && exp_rsp[cycle][lane].valid) begin
        exp_rsp_t e = exp_rsp[cycle][lane];
        if (rd_rsp[lane].instr !== e.instr)
          fail($sformatf("lane %0d instrument record %p, expected %p", lane, rd_rsp[lane].instr,
                         e.instr));
        if (rd_rsp[lane].band !== e.band)
          fail($sformatf("lane %0d band %p, expected %p", lane, rd_rsp[lane].band, e.band));
        if (rd_rsp[lane].plan !== e.plan)
          fail($sformatf("lane %0d plan entry %p, expected %p", lane, rd_rsp[lane].plan, e.plan));
      end
      if (exp_sec.exists(cycle) && exp_sec[cycle][lane].valid) begin
        sec_lim_t expected = exp_sec[cycle][lane].limits;
        if (sec_rsp[lane] !== expected)
          fail($sformatf("lane %0d limits %p, expected %p", lane, sec_rsp[lane], expected));
      end
    end
    exp_rsp.delete(cycle);
    exp_sec.delete(cycle);
    if (exp_rpt.exists(cycle)) begin
      if (rpt_ins !== exp_rpt[cycle])
        fail($sformatf("report copy %p, expected %p", rpt_ins, exp_rpt[cycle]));
      exp_rpt.delete(cycle);
    end
  endtask

  // Count reads made one cycle before a commit of their index is seen
  task automatic count_edges(input wr_kind_e kind, input int unsigned index, input string what);
    commit_t next[$];
    if (!pending.exists(cycle + 1)) return;
    next = pending[cycle+1];
    foreach (next[k]) begin
      if (next[k].kind == kind && next[k].index == index) counts[{what, "_one_early"}]++;
    end
  endtask

  // Reset in mid-run and forget every table, so reads of the instruments written so far must
  // return the cleared entries
  task automatic reset_tables();
    foreach (instr_m[index]) written_before_reset[index] = 1;
    foreach (band_m[index]) written_before_reset[index] = 1;
    foreach (plan_m[index]) written_before_reset[index] = 1;
    @(negedge clk);
    drive_idle();
    #0.5 rst_n = 0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1;
    instr_m.delete();
    sec_m.delete();
    band_m.delete();
    plan_m.delete();
    instr_seen_at.delete();
    plan_seen_at.delete();
    pending.delete();
    exp_rsp.delete();
    exp_sec.delete();
    exp_rpt.delete();
  endtask

  // Wait for the sweep, which clears the tables within the instruments plus 64 cycles
  task automatic wait_init();
    int unsigned sweep = 0;
    while (!init_done && sweep <= SweepBudget) begin
      @(negedge clk);
      sweep++;
    end
    $display("initialization took %0d cycles", sweep);
    if (!init_done) fail($sformatf("initialization longer than %0d cycles", SweepBudget));
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    drive_idle();
    #0.5 rst_n = 0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1;
    wait_init();

    while (cycle < Cycles) begin
      if (cycle == ResetCycle) begin
        $display("cycle %0d: reset in mid-run", cycle);
        reset_tables();
        wait_init();
      end

      @(negedge clk);
      cycle++;
      drive_idle();
      apply_seen();

      // Instrument commit, seen from three cycles on
      if (rng.range(5) == 0) begin
        commit_t c;
        c = new_commit(WR_INSTR);
        c.index = pick_instrument();
        c.instr = random_instr();
        ins_wr_valid = 1;
        ins_wr.instrument = InstrWidth'(c.index);
        ins_wr.instr = c.instr;
        c.instr.security = reduced(c.instr.security);
        pending[cycle+SeenAfter].push_back(c);
        recent_instr.push_back(c.index);
        if (recent_instr.size() > 4) void'(recent_instr.pop_front());
        counts["instrument_commits"]++;
      end

      // Security limits commit, sometimes on a security of a recent instrument
      if (rng.range(4) == 0) begin
        commit_t c;
        c = new_commit(WR_SEC);
        if (recent_instr.size() != 0 && rng.range(1) == 0) begin
          c.index = 32'(instr_at(recent_instr[rng.range(recent_instr.size() - 1)]).security);
        end else begin
          c.index = 32'(pick_security());
        end
        c.limits = random_limits();
        sec_wr_valid = 1;
        sec_wr.security = SecWidth'(c.index);
        sec_wr.limits = c.limits;
        pending[cycle+SeenAfter].push_back(c);
        counts[c.index < SecDepth ? "limits_commits" : "limits_out_of_range"]++;
      end

      // Band write, seen from the next cycle
      if (rng.range(4) == 0) begin
        commit_t c;
        c = new_commit(WR_BAND);
        c.index = pick_instrument();
        c.band = random_band();
        band_wr_valid = 1;
        band_wr.instrument = InstrWidth'(c.index);
        band_wr.band = c.band;
        pending[cycle+WriteSeenAfter].push_back(c);
        counts["band_writes"]++;
      end

      // Plan write, seen from the next cycle, sometimes on a recent instrument commit
      if (rng.range(3) == 0) begin
        commit_t c;
        c = new_commit(WR_PLAN);
        if (recent_instr.size() != 0 && rng.range(2) == 0) begin
          c.index = recent_instr[rng.range(recent_instr.size() - 1)];
        end else begin
          c.index = pick_instrument();
        end
        c.plan = random_plan();
        plan_wr_valid = 1;
        plan_wr.instrument = InstrWidth'(c.index);
        plan_wr.plan = c.plan;
        pending[cycle+WriteSeenAfter].push_back(c);
        recent_plan.push_back(c.index);
        if (recent_plan.size() > 4) void'(recent_plan.pop_front());
        counts["plan_writes"]++;
      end

      // Order reads on every lane, often of a recently committed instrument
      for (int unsigned lane = 0; lane < L; lane++) begin
        if (rng.range(2) != 0) begin
          int unsigned index;
          int unsigned pick;
          instr_rec_t e;
          plan_rec_t plan;
          pick = rng.range(3);
          if (recent_instr.size() != 0 && pick == 0) begin
            index = recent_instr[rng.range(recent_instr.size() - 1)];
          end else if (recent_plan.size() != 0 && pick == 1) begin
            index = recent_plan[rng.range(recent_plan.size() - 1)];
          end else begin
            index = pick_instrument();
          end
          e = instr_at(index);
          plan = plan_at(index);
          rd_valid[lane] = 1;
          rd_req[lane].instrument = InstrWidth'(index);
          exp_rsp[cycle+1][lane] = '{valid: 1, instr: e, band: band_at(index), plan: plan};
          exp_sec[cycle+2][lane] = '{valid: 1, limits: sec_at(32'(e.security))};
          count_edges(WR_INSTR, index, "order_read");
          count_edges(WR_SEC, 32'(e.security), "limits_read");
          count_edges(WR_BAND, index, "band_read");
          count_edges(WR_PLAN, index, "plan_read");
          if (plan_seen_at.exists(index) && plan_seen_at[index] == cycle)
            counts["plan_read_first_cycle"]++;
          if (plan.state != PLAN_UNKNOWN && instr_seen_at.exists(index) &&
              plan_seen_at.exists(index) && instr_seen_at[index] > plan_seen_at[index])
            counts["plan_kept_by_instrument_commit"]++;
          if (e.plan_required && plan.state == PLAN_UNKNOWN) counts["plan_required_unknown"]++;
          if (written_before_reset.exists(index) && !instr_m.exists(index) &&
              !band_m.exists(index) && !plan_m.exists(index))
            counts["read_cleared_by_reset"]++;
          counts["order_reads"]++;
        end
      end

      // Report-copy read
      if (rng.range(2) == 0) begin
        int unsigned index;
        instr_rec_t e;
        ins_rpt_t r;
        if (recent_instr.size() != 0 && rng.range(1) == 0) begin
          index = recent_instr[rng.range(recent_instr.size() - 1)];
        end else begin
          index = pick_instrument();
        end
        e = instr_at(index);
        r = '0;
        r.valid = e.valid;
        r.tick = e.tick;
        r.security = e.security;
        rpt_rd_valid = 1;
        rpt_rd_instrument = InstrWidth'(index);
        exp_rpt[cycle+1] = r;
        count_edges(WR_INSTR, index, "report_read");
        counts["report_reads"]++;
      end

      #0.5;
      check_cycle();
    end

    $display("counts: %p", counts);
    if (counts["order_read_one_early"] < 200 || counts["report_read_one_early"] < 100 ||
        counts["limits_read_one_early"] < 200 || counts["limits_out_of_range"] < 100 ||
        counts["band_read_one_early"] < 200 || counts["plan_read_one_early"] < 200 ||
        counts["plan_read_first_cycle"] < 200)
      fail("too few reads at the edge of a commit's visibility");
    if (counts["plan_kept_by_instrument_commit"] < 200 || counts["plan_required_unknown"] < 200 ||
        counts["read_cleared_by_reset"] < 200)
      fail("too few reads of kept, required or cleared plan entries");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
