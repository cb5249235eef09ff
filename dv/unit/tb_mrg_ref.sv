// Instrument reference tables: unit testbench
//
// Drives instrument and security limits commits as mrg_cfg presents them (W + 1), order reads
// in A + 1 on every lane and report-copy reads in R + 1, and checks every response against
// tables kept by the visibility rules of the specification: an instrument or security limits
// commit of W is seen by arrivals with A >= W + 3, and an instrument commit by outside fills
// with R >= W + 3. The security is INS_SECURITY modulo the build's count, and a limits commit
// at or above the count changes nothing.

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
  localparam int unsigned SweepBudget = Depth + 64;

  // Each commit is seen from three cycles after its strobe, whose cycle is W + 1
  localparam int unsigned SeenAfter = 3;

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

  // Commits waiting to be seen, by the cycle from which they are
  typedef struct {
    bit                  is_sec;
    int unsigned         index;
    instr_rec_t          instr;
    sec_lim_t            limits;
  } commit_t;

  commit_t    pending[int unsigned][$];

  // Responses due, by cycle
  typedef struct {
    bit         valid;
    instr_rec_t instr;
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

  // Recent instrument commits, to read their index again around the moment they are seen
  int unsigned recent_instr[$];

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
    // Mostly a few securities, sometimes any 16-bit value
    if (rng.range(2) == 0) r.security = SecWidth'(rng.next32());
    else r.security = SecWidth'(rng.range(3) + SecDepth * rng.range(3));
    return r;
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
      if (c.is_sec) begin
        if (c.index < SecDepth) sec_m[c.index] = c.limits;
      end else begin
        instr_m[c.index] = c.instr;
      end
    end
    pending.delete(cycle);
  endtask

  task automatic check_cycle();
    for (int unsigned lane = 0; lane < L; lane++) begin
      if (exp_rsp.exists(cycle) && exp_rsp[cycle][lane].valid) begin
        instr_rec_t e = exp_rsp[cycle][lane].instr;
        if (rd_rsp[lane].instr !== e)
          fail($sformatf("lane %0d instrument record %p, expected %p", lane, rd_rsp[lane].instr, e));
        if (rd_rsp[lane].band !== '0) fail($sformatf("lane %0d band not zero", lane));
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
  task automatic count_edges(input bit is_sec, input int unsigned index, input string what);
    commit_t next[$];
    if (!pending.exists(cycle + 1)) return;
    next = pending[cycle+1];
    foreach (next[k]) begin
      if (next[k].is_sec == is_sec && next[k].index == index) counts[{what, "_one_early"}]++;
    end
  endtask

  initial begin
    int unsigned sweep;

    errors = 0;
    cycle = 0;
    drive_idle();
    #0.5 rst_n = 0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1;

    // The sweep clears the tables within the instruments plus 64 cycles
    sweep = 0;
    while (!init_done && sweep <= SweepBudget) begin
      @(negedge clk);
      sweep++;
    end
    $display("initialization took %0d cycles", sweep);
    if (!init_done) fail($sformatf("initialization longer than %0d cycles", SweepBudget));

    while (cycle < Cycles) begin
      @(negedge clk);
      cycle++;
      drive_idle();
      apply_seen();

      // Instrument commit, seen from three cycles on
      if (rng.range(5) == 0) begin
        commit_t c;
        c.is_sec = 0;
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
        c.is_sec = 1;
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

      // Order reads on every lane, often of a recently committed instrument
      for (int unsigned lane = 0; lane < L; lane++) begin
        if (rng.range(2) != 0) begin
          int unsigned index;
          instr_rec_t e;
          if (recent_instr.size() != 0 && rng.range(1) == 0) begin
            index = recent_instr[rng.range(recent_instr.size() - 1)];
          end else begin
            index = pick_instrument();
          end
          e = instr_at(index);
          rd_valid[lane] = 1;
          rd_req[lane].instrument = InstrWidth'(index);
          exp_rsp[cycle+1][lane] = '{valid: 1, instr: e};
          exp_sec[cycle+2][lane] = '{valid: 1, limits: sec_at(32'(e.security))};
          count_edges(0, index, "order_read");
          count_edges(1, 32'(e.security), "limits_read");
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
        count_edges(0, index, "report_read");
        counts["report_reads"]++;
      end

      #0.5;
      check_cycle();
    end

    $display("counts: %p", counts);
    if (counts["order_read_one_early"] < 200 || counts["report_read_one_early"] < 100 ||
        counts["limits_read_one_early"] < 200 || counts["limits_out_of_range"] < 100)
      fail("too few reads at the edge of a commit's visibility");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
