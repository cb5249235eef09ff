// Throttle unit testbench

`timescale 1ns / 1ps

module tb_mrg_thr;
  import mrg_pkg::*;
  import tb_mrg_rng_pkg::*;

  tb_mrg_rng rng = new(0);
  tb_mrg_rng filler = new(1);

  localparam mrg_cfg_t CFG = CFG_SMALL;
  localparam int unsigned Sessions = CFG.sessions;
  localparam int unsigned Accounts = CFG.accounts;
  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned RandomOrders = 20000;
  localparam int unsigned WriteOffset = 1;
  localparam int unsigned Margin = 4;
  localparam int DontCare = -1;
  localparam int Pass = int'(RSN_NONE);
  localparam int ThrSession = int'(RSN_THR_SESSION);
  localparam int ThrAccount = int'(RSN_THR_ACCOUNT);

  typedef logic signed [127:0] big_t;

  typedef struct {
    int unsigned issue;
    ord_kind_e kind;
    int unsigned session;
    int unsigned account;
    int unsigned tokens;
    longint unsigned time_ns;
    bit other_reject;
    int expected;
  } order_t;

  typedef struct {
    int unsigned write;
    bit account;
    int unsigned index;
    thr_par_t par;
  } par_wr_t;

  logic clk;
  logic rst_n;
  logic init_done;
  logic acct_wr_valid;
  acct_wr_t acct_wr;
  logic sess_wr_valid;
  sess_wr_t sess_wr;
  logic iss_valid;
  ord_iss_t iss;
  grp_iss_t grp_iss;
  logic [ReasonWidth-1:0] reason;
  logic commit_valid;
  logic commit_accept;

  mrg_thr #(
      .CFG      (CFG),
      .iss_t    (ord_iss_t),
      .grp_iss_t(grp_iss_t),
      .acct_wr_t(acct_wr_t),
      .sess_wr_t(sess_wr_t)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done_o    (init_done),
      .acct_wr_valid_i(acct_wr_valid),
      .acct_wr_i      (acct_wr),
      .sess_wr_valid_i(sess_wr_valid),
      .sess_wr_i      (sess_wr),
      .iss_valid_i    (iss_valid),
      .iss_i          (iss),
      .grp_iss_i      (grp_iss),
      .reason_o       (reason),
      .commit_valid_i (commit_valid),
      .commit_accept_i(commit_accept)
  );

  initial begin
    clk = 1'b0;
    forever #1.28 clk = ~clk;
  end

  int unsigned cycle;
  int unsigned last_event;
  int unsigned checks;
  int unsigned errors;
  int unsigned group_checks;
  int unsigned group_rejects;

  order_t orders[$];
  par_wr_t par_wrs[$];
  int iss_at[int unsigned];
  int commit_at[int unsigned];
  int wr_at[int unsigned];

  // Reference buckets as seen by the next order to commit
  big_t model_session_tat[Sessions];
  big_t model_account_tat[Accounts];
  thr_par_t model_session_par[Sessions];
  thr_par_t model_account_par[Accounts];
  int unsigned par_next;

  function automatic logic [511:0] random_bits(tb_mrg_rng source);
    logic [511:0] bits;
    for (int word = 0; word < 16; word++) bits[word*32+:32] = source.next32();
    return bits;
  endfunction

  // Apply parameter commits that the order issued in cycle issue sees
  function automatic void model_catch_up(input int unsigned issue);
    while (par_next < par_wrs.size() && par_wrs[par_next].write + CfgVisible <= issue) begin
      par_wr_t w = par_wrs[par_next];
      if (w.account) model_account_par[w.index] = w.par;
      else model_session_par[w.index] = w.par;
      par_next++;
    end
  endfunction

  // A bucket conforms to m tokens when TAT + (m - 1) T <= t + B
  function automatic bit conforms(input big_t tat, input thr_par_t par, input int unsigned tokens,
                                  input longint unsigned now);
    if (par.interval == 0) return 1'b1;
    return tat + big_t'(tokens - 1) * big_t'(par.interval) <= big_t'(now) + big_t'(par.burst);
  endfunction

  function automatic big_t advance(input big_t tat, input thr_par_t par, input int unsigned tokens,
                                   input longint unsigned now);
    if (par.interval == 0) return tat;
    return ((tat > big_t'(now)) ? tat : big_t'(now)) + big_t'(tokens) * big_t'(par.interval);
  endfunction

  function automatic void note_event(input int unsigned at);
    if (at > last_event) last_event = at;
  endfunction

  function automatic void add_order(input int unsigned issue, input ord_kind_e kind,
                                    input int unsigned session, input int unsigned account,
                                    input int unsigned tokens, input longint unsigned time_ns,
                                    input int expected);
    order_t o;
    if (issue <= cycle + 1 || iss_at.exists(issue)) begin
      $fatal(1, "order issue cycle %0d is taken or past (cycle %0d)", issue, cycle);
    end
    o.issue = issue;
    o.kind = kind;
    o.session = session;
    o.account = account;
    o.tokens = tokens;
    o.time_ns = time_ns;
    o.other_reject = 1'b0;
    o.expected = expected;
    orders.push_back(o);
    iss_at[issue] = orders.size() - 1;
    commit_at[issue+CommitOffset] = orders.size() - 1;
    note_event(issue + CommitOffset);
  endfunction

  function automatic void add_par(input int unsigned write, input bit account,
                                  input int unsigned index, input int unsigned interval,
                                  input int unsigned burst);
    par_wr_t w;
    if (write <= cycle || wr_at.exists(write + WriteOffset)) begin
      $fatal(1, "parameter write cycle %0d is taken or past", write);
    end
    w.write = write;
    w.account = account;
    w.index = index;
    w.par.interval = IntervalWidth'(interval);
    w.par.burst = IntervalWidth'(burst);
    par_wrs.push_back(w);
    wr_at[write+WriteOffset] = par_wrs.size() - 1;
    note_event(write + WriteOffset);
  endfunction

  // Drive the inputs of the current cycle
  task automatic drive_cycle();
    iss_valid = 1'b0;
    iss = $bits(iss)'(random_bits(filler));
    grp_iss = $bits(grp_iss)'(random_bits(filler));
    acct_wr_valid = 1'b0;
    acct_wr = $bits(acct_wr)'(random_bits(filler));
    sess_wr_valid = 1'b0;
    sess_wr = $bits(sess_wr)'(random_bits(filler));
    commit_valid = 1'b0;
    commit_accept = 1'b0;

    if (iss_at.exists(cycle)) begin
      order_t o = orders[iss_at[cycle]];
      iss_valid = 1'b1;
      iss.kind = o.kind;
      iss.session = SessWidth'(o.session);
      iss.account = AcctWidth'(o.account);
      iss.time_ns = o.time_ns;
      grp_iss.group = o.tokens > 1;
      grp_iss.tokens = LegCountWidth'(o.tokens);
    end

    if (wr_at.exists(cycle)) begin
      par_wr_t w = par_wrs[wr_at[cycle]];
      if (w.account) begin
        acct_wr_valid = 1'b1;
        acct_wr.account = AcctWidth'(w.index);
        acct_wr.thr = w.par;
      end else begin
        sess_wr_valid = 1'b1;
        sess_wr.session = SessWidth'(w.index);
        sess_wr.thr = w.par;
      end
    end

    commit_valid = commit_at.exists(cycle);
  endtask

  // Score the commit of the current cycle and answer it
  task automatic commit_cycle();
    order_t o;
    int expected;
    bit checked;
    bit accept;
    if (!commit_at.exists(cycle)) return;
    o = orders[commit_at[cycle]];
    model_catch_up(o.issue);
    checked  = o.kind == KIND_NEW || o.kind == KIND_REPLACE;
    expected = Pass;
    if (checked) begin
      if (!conforms(
              model_session_tat[o.session], model_session_par[o.session], o.tokens, o.time_ns
          )) begin
        expected = ThrSession;
      end else if (!conforms(
              model_account_tat[o.account], model_account_par[o.account], o.tokens, o.time_ns
          )) begin
        expected = ThrAccount;
      end
    end
    checks++;
    if (o.tokens > 1) begin
      group_checks++;
      if (expected != Pass) group_rejects++;
    end
    if (int'(reason) != expected) begin
      errors++;
      $error("cycle %0d: order issued in %0d, %0d tokens at %0d: reason %0d, expected %0d", cycle,
             o.issue, o.tokens, o.time_ns, reason, expected);
    end
    if (o.expected != DontCare && int'(reason) != o.expected) begin
      errors++;
      $error("cycle %0d: order issued in %0d: reason %0d, directed %0d", cycle, o.issue, reason,
             o.expected);
    end
    accept = reason == RSN_NONE && !o.other_reject;
    commit_accept = accept;
    if (accept && checked) begin
      model_session_tat[o.session] =
          advance(model_session_tat[o.session], model_session_par[o.session], o.tokens, o.time_ns);
      model_account_tat[o.account] =
          advance(model_account_tat[o.account], model_account_par[o.account], o.tokens, o.time_ns);
    end
  endtask

  initial begin : driver
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      #0.2;
      drive_cycle();
      #0.4;
      commit_cycle();
    end
  end

  task automatic drain();
    while (cycle < last_event + Margin) @(posedge clk);
  endtask

  // Tokens of a group against the session bucket, then the account bucket
  task automatic test_directed();
    int unsigned base = cycle + 4;
    int unsigned first = base + 8;
    $display("[%0d] directed: n tokens, limits met exactly and missed by one", cycle);
    add_par(base, 1'b0, 1, 100, 250);
    add_par(base + 1, 1'b1, 2, 0, 0);
    add_par(base + 2, 1'b0, 2, 0, 0);
    add_par(base + 3, 1'b1, 3, 50, 0);
    add_order(first, KIND_NEW, 1, 2, 4, 1000, Pass);
    add_order(first + 1, KIND_NEW, 1, 2, 1, 1000, ThrSession);
    add_order(first + 2, KIND_NEW, 1, 2, 1, 1149, ThrSession);
    add_order(first + 3, KIND_NEW, 1, 2, 1, 1150, Pass);
    add_order(first + 4, KIND_NEW, 1, 2, 2, 1350, Pass);
    add_order(first + 5, KIND_NEW, 1, 2, 3, 1549, ThrSession);
    add_order(first + 6, KIND_CANCEL, 1, 2, 1, 0, Pass);
    add_order(first + 7, KIND_NEW, 1, 2, 3, 1650, Pass);
    add_order(first + 8, KIND_REPLACE, 1, 2, 1, 1900, Pass);
    add_order(first + 9, KIND_NEW, 2, 3, 4, 5000, Pass);
    add_order(first + 10, KIND_NEW, 2, 3, 2, 5249, ThrAccount);
    add_order(first + 11, KIND_NEW, 2, 3, 2, 5250, Pass);
    add_order(first + 12, KIND_NEW, 2, 3, 1, 5349, ThrAccount);
    add_order(first + 13, KIND_NEW, 2, 3, 1, 5350, Pass);
    add_order(first + 14, KIND_NEW, 1, 3, 4, 5400, ThrAccount);
    add_order(first + 15, KIND_NEW, 2, 3, 4, 5550, Pass);
    drain();
  endtask

  // Random tokens, kinds and parameters on a few buckets in consecutive cycles
  task automatic test_random(input int unsigned count);
    int unsigned base = cycle + 4;
    int unsigned issue;
    longint unsigned now;
    $display("[%0d] random: %0d orders of 1 to %0d tokens", cycle, count, LegMax);
    for (int unsigned k = 0; k < 4; k++) begin
      add_par(base + 2 * k, 1'b0, 4 + k % 2, rng.range(0, 40), rng.range(0, 200));
      add_par(base + 2 * k + 1, 1'b1, 8 + k % 3, rng.range(0, 40), rng.range(0, 200));
    end
    issue = base + 12;
    now   = 100000;
    for (int unsigned k = 0; k < count; k++) begin
      int unsigned pick = rng.range(0, 99);
      ord_kind_e kind = (pick < 60) ? KIND_NEW : (pick < 85) ? KIND_REPLACE :
          (pick < 93) ? KIND_CANCEL : KIND_NONE;
      int unsigned tokens = (kind == KIND_NEW && rng.range(
          0, 1
      ) != 0) ? rng.range(
          LegMin, LegMax
      ) : 1;
      issue += (rng.range(0, 9) < 8) ? 1 : rng.range(2, 4);
      now += rng.range(0, 30);
      add_order(issue, kind, 4 + rng.range(0, 1), 8 + rng.range(0, 2), tokens, now, DontCare);
      if (rng.range(0, 9) == 0) orders[$].other_reject = 1'b1;
      if (rng.range(0, 499) == 0) begin
        add_par(issue - 1, rng.range(0, 1) != 0, 0, 0, 0);
        par_wrs[$].index = par_wrs[$].account ? 8 + rng.range(0, 2) : 4 + rng.range(0, 1);
        par_wrs[$].par.interval = IntervalWidth'(rng.range(0, 40));
        par_wrs[$].par.burst = IntervalWidth'(rng.range(0, 200));
      end
      if (issue > cycle + 64) begin
        while (issue > cycle + 32) @(posedge clk);
      end
    end
    drain();
  endtask

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog expired after %0d cycles", WatchdogCycles);
  end

  initial begin : main
    int unsigned start;
    $display("tb_mrg_thr: seed %0d, %0d sessions, %0d accounts", plusarg_seed(), Sessions,
             Accounts);
    checks = 0;
    errors = 0;
    group_checks = 0;
    group_rejects = 0;
    last_event = 0;
    par_next = 0;
    foreach (model_session_tat[i]) model_session_tat[i] = 0;
    foreach (model_account_tat[i]) model_account_tat[i] = 0;
    foreach (model_session_par[i]) model_session_par[i] = '0;
    foreach (model_account_par[i]) model_account_par[i] = '0;
    rst_n = 1'b0;
    drive_cycle();
    repeat (3) @(posedge clk);
    #0.5;
    rst_n = 1'b1;
    start = cycle;
    while (!init_done) begin
      @(posedge clk);
      if (cycle - start > Accounts + 4) $fatal(1, "initialization did not end");
    end
    last_event = cycle;
    $display("[%0d] initialization done", cycle);

    test_directed();
    test_random(RandomOrders);

    $display("tb_mrg_thr: %0d units of several tokens, %0d of them throttled", group_checks,
             group_rejects);
    $display("tb_mrg_thr: %0d checks, %0d errors", checks, errors);
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
