// Session and account throttles

module mrg_thr
  import mrg_pkg::*;
#(
    parameter mrg_cfg_t CFG = CFG_SMALL,
    parameter type iss_t = ord_iss_t,
    parameter type grp_iss_t = mrg_pkg::grp_iss_t,
    parameter type acct_wr_t = mrg_pkg::acct_wr_t,
    parameter type sess_wr_t = mrg_pkg::sess_wr_t
) (
    input logic clk,
    input logic rst_n,

    output logic init_done_o,

    input logic     acct_wr_valid_i,
    input acct_wr_t acct_wr_i,
    input logic     sess_wr_valid_i,
    input sess_wr_t sess_wr_i,

    input logic     iss_valid_i,
    input iss_t     iss_i,
    // The bank of a group's held legs belongs to the leg table.
    // verilator lint_off UNUSEDSIGNAL
    input grp_iss_t grp_iss_i,
    // verilator lint_on UNUSEDSIGNAL

    output logic [ReasonWidth-1:0] reason_o,

    input logic commit_valid_i,
    input logic commit_accept_i
);

  localparam int unsigned Sessions = CFG.sessions;
  localparam int unsigned Accounts = CFG.accounts;
  localparam int unsigned SessionIndexWidth = (Sessions > 1) ? $clog2(Sessions) : 1;
  localparam int unsigned AccountIndexWidth = (Accounts > 1) ? $clog2(Accounts) : 1;
  localparam int unsigned ParWidth = $bits(thr_par_t);

  // Stages from issue, counted in cycles
  localparam int unsigned ParStage = 1;
  localparam int unsigned ReadStage = CommitOffset - 4;
  localparam int unsigned BucketStage = ReadStage + 1;
  localparam int unsigned CommitStage = CommitOffset;

  typedef enum logic {
    INIT_CLEAR,
    INIT_READY
  } init_state_e;

  typedef struct packed {
    logic [SessionIndexWidth-1:0] session;
    logic [AccountIndexWidth-1:0] account;
    logic [TimeWidth-1:0]         time_ns;
    logic [LegCountWidth-1:0]     tokens;
    thr_par_t                     session_par;
    thr_par_t                     account_par;
  } stage_t;

  // Initialization
  init_state_e                             init_state_q;
  logic        [    AccountIndexWidth-1:0] init_index_q;
  logic                                    clearing;

  // Parameter commits, one cycle late to meet their visibility
  logic                                    acct_wr_valid_q;
  logic        [    AccountIndexWidth-1:0] acct_wr_index_q;
  thr_par_t                                acct_wr_par_q;
  logic                                    sess_wr_valid_q;
  logic        [    SessionIndexWidth-1:0] sess_wr_index_q;
  thr_par_t                                sess_wr_par_q;
  thr_par_t                                session_par_q    [            Sessions];

  // Order pipeline
  logic                                    checked;
  logic        [            CommitStage:1] issued_q;
  logic        [            BucketStage:1] checked_q;
  logic        [CommitStage:BucketStage+1] bucket_valid_q;
  stage_t                                  stage_q          [ParStage:BucketStage];
  thr_par_t                                account_par_rd;

  // Arrival times
  logic        [            TimeWidth-1:0] session_tat_q    [            Sessions];
  logic        [            TimeWidth-1:0] session_tat_rd_q;
  logic        [            TimeWidth-1:0] account_tat_rd;
  logic                                    accept;
  logic                                    session_conform;
  logic                                    account_conform;
  logic                                    session_wr_valid;
  logic        [    SessionIndexWidth-1:0] session_wr_index;
  logic        [            TimeWidth-1:0] session_wr_tat;
  logic                                    account_wr_valid;
  logic        [    AccountIndexWidth-1:0] account_wr_index;
  logic        [            TimeWidth-1:0] account_wr_tat;

  // Account table write ports
  logic                                    par_wr_en;
  logic        [    AccountIndexWidth-1:0] par_wr_addr;
  thr_par_t                                par_wr_data;
  logic                                    tat_wr_en;
  logic        [    AccountIndexWidth-1:0] tat_wr_addr;
  logic        [            TimeWidth-1:0] tat_wr_data;

  // Clear the account tables after reset
  assign clearing    = init_state_q == INIT_CLEAR;
  assign init_done_o = init_state_q == INIT_READY;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_state_q <= INIT_CLEAR;
      init_index_q <= '0;
    end else if (clearing) begin
      init_index_q <= init_index_q + 1'b1;
      if (init_index_q == AccountIndexWidth'(Accounts - 1)) begin
        init_state_q <= INIT_READY;
      end
    end
  end

  // Register parameter commits, dropping indexes past the build
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acct_wr_valid_q <= 1'b0;
      sess_wr_valid_q <= 1'b0;
    end else begin
      acct_wr_valid_q <= acct_wr_valid_i && (32'(acct_wr_i.account) < Accounts);
      sess_wr_valid_q <= sess_wr_valid_i && (32'(sess_wr_i.session) < Sessions);
    end
  end

  always_ff @(posedge clk) begin
    acct_wr_index_q <= acct_wr_i.account[AccountIndexWidth-1:0];
    acct_wr_par_q   <= acct_wr_i.thr;
    sess_wr_index_q <= sess_wr_i.session[SessionIndexWidth-1:0];
    sess_wr_par_q   <= sess_wr_i.thr;
  end

  // Write the session parameter table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int session = 0; session < Sessions; session++) begin
        session_par_q[session] <= '0;
      end
    end else if (sess_wr_valid_q) begin
      session_par_q[sess_wr_index_q] <= sess_wr_par_q;
    end
  end

  // Write and read the account parameter table
  assign par_wr_en   = clearing || acct_wr_valid_q;
  assign par_wr_addr = clearing ? init_index_q : acct_wr_index_q;
  assign par_wr_data = clearing ? '0 : acct_wr_par_q;

  mrg_ram_1r1w #(
      .DEPTH(Accounts),
      .WIDTH(ParWidth)
  ) u_account_par (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (checked),
      .rd_addr(iss_i.account[AccountIndexWidth-1:0]),
      .rd_data(account_par_rd),
      .wr_en  (par_wr_en),
      .wr_addr(par_wr_addr),
      .wr_data(par_wr_data)
  );

  // Throttle only new orders and replaces
  assign checked = iss_valid_i && ((iss_i.kind == KIND_NEW) || (iss_i.kind == KIND_REPLACE));

  // Advance the order valid bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q  <= '0;
      checked_q <= '0;
    end else begin
      issued_q  <= {issued_q[CommitStage-1:1], iss_valid_i};
      checked_q <= {checked_q[BucketStage-1:1], checked};
    end
  end

  // Advance order data, with parameters read in the issue cycle
  always_ff @(posedge clk) begin
    stage_q[ParStage].session       <= iss_i.session[SessionIndexWidth-1:0];
    stage_q[ParStage].account       <= iss_i.account[AccountIndexWidth-1:0];
    stage_q[ParStage].time_ns       <= iss_i.time_ns;
    stage_q[ParStage].tokens        <= grp_iss_i.tokens;
    stage_q[ParStage].session_par   <= session_par_q[iss_i.session[SessionIndexWidth-1:0]];
    stage_q[ParStage].account_par   <= '0;

    stage_q[ParStage+1]             <= stage_q[ParStage];
    stage_q[ParStage+1].account_par <= account_par_rd;

    for (int stage = ParStage + 2; stage <= BucketStage; stage++) begin
      stage_q[stage] <= stage_q[stage-1];
    end
  end

  // Read arrival times

  // Arrival times are read four cycles before the commit rather than at issue, so only
  // the commits of the three cycles before the bucket stage need forwarding.
  always_ff @(posedge clk) begin
    session_tat_rd_q <= session_tat_q[stage_q[ReadStage].session];
  end

  mrg_ram_1r1w #(
      .DEPTH(Accounts),
      .WIDTH(TimeWidth)
  ) u_account_tat (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (checked_q[ReadStage]),
      .rd_addr(stage_q[ReadStage].account),
      .rd_data(account_tat_rd),
      .wr_en  (tat_wr_en),
      .wr_addr(tat_wr_addr),
      .wr_data(tat_wr_data)
  );

  // Run both bucket pipelines
  assign accept = commit_valid_i && commit_accept_i;

  mrg_thr_bucket #(
      .INDEX_WIDTH(SessionIndexWidth)
  ) u_session (
      .clk       (clk),
      .rst_n     (rst_n),
      .valid_i   (checked_q[BucketStage]),
      .index_i   (stage_q[BucketStage].session),
      .time_i    (stage_q[BucketStage].time_ns),
      .interval_i(stage_q[BucketStage].session_par.interval),
      .burst_i   (stage_q[BucketStage].session_par.burst),
      .tokens_i  (stage_q[BucketStage].tokens),
      .tat_i     (session_tat_rd_q),
      .accept_i  (accept),
      .conform_o (session_conform),
      .wr_valid_o(session_wr_valid),
      .wr_index_o(session_wr_index),
      .wr_tat_o  (session_wr_tat)
  );

  mrg_thr_bucket #(
      .INDEX_WIDTH(AccountIndexWidth)
  ) u_account (
      .clk       (clk),
      .rst_n     (rst_n),
      .valid_i   (checked_q[BucketStage]),
      .index_i   (stage_q[BucketStage].account),
      .time_i    (stage_q[BucketStage].time_ns),
      .interval_i(stage_q[BucketStage].account_par.interval),
      .burst_i   (stage_q[BucketStage].account_par.burst),
      .tokens_i  (stage_q[BucketStage].tokens),
      .tat_i     (account_tat_rd),
      .accept_i  (accept),
      .conform_o (account_conform),
      .wr_valid_o(account_wr_valid),
      .wr_index_o(account_wr_index),
      .wr_tat_o  (account_wr_tat)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bucket_valid_q <= '0;
    end else begin
      bucket_valid_q <= {bucket_valid_q[CommitStage-1:BucketStage+1], checked_q[BucketStage]};
    end
  end

  // Report the session bucket first
  always_comb begin
    reason_o = RSN_NONE;
    if (bucket_valid_q[CommitStage]) begin
      if (!session_conform) begin
        reason_o = RSN_THR_SESSION;
      end else if (!account_conform) begin
        reason_o = RSN_THR_ACCOUNT;
      end
    end
  end

  // Write back accepted arrival times
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int session = 0; session < Sessions; session++) begin
        session_tat_q[session] <= '0;
      end
    end else if (session_wr_valid) begin
      session_tat_q[session_wr_index] <= session_wr_tat;
    end
  end

  assign tat_wr_en   = clearing || account_wr_valid;
  assign tat_wr_addr = clearing ? init_index_q : account_wr_index;
  assign tat_wr_data = clearing ? '0 : account_wr_tat;

  // Limits and the order's other fields belong to other units
  logic unused_fields;
  assign unused_fields = ^{acct_wr_i, iss_i, grp_iss_i.group};

`ifndef SYNTHESIS
  // Check commit alignment with the issue pipeline
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid_i && commit_accept_i |-> issued_q[CommitStage])
  else $error("throttle commit with no order in its commit stage");

  // Check indexes of throttled orders
  assert property (@(posedge clk) disable iff (!rst_n)
      checked |-> (32'(iss_i.session) < Sessions) && (32'(iss_i.account) < Accounts))
  else $error("throttled order with session or account past the build");

  // Check that clearing sees no traffic
  assert property (@(posedge clk) disable iff (!rst_n)
      clearing |-> !iss_valid_i && !acct_wr_valid_q)
  else $error("throttle used during initialization");

  // Check that arrival times change only by an accepted commit

  // Compare with registered copies, because Verilator keeps one $past register for all
  // iterations of a generate loop and so compares every session with session 0.
  logic check_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_q <= 1'b0;
    end else begin
      check_valid_q <= 1'b1;
    end
  end

  for (genvar session = 0; session < Sessions; session++) begin : g_session_check
    logic                 written_q;
    logic [TimeWidth-1:0] tat_q;

    always_ff @(posedge clk) begin
      written_q <= session_wr_valid && (session_wr_index == SessionIndexWidth'(session));
      tat_q     <= session_tat_q[session];
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        check_valid_q && !written_q |-> session_tat_q[session] == tat_q)
    else $error("session %0d arrival time changed without a commit", session);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      session_wr_valid || account_wr_valid |-> $past(
      accept
  ))
  else $error("arrival time written without an accepted commit");
`endif

endmodule
