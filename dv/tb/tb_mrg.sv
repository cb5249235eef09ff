// Gate testbench

module tb_mrg;
  import mrg_tb_pkg::*;
  import mrg_tb_env_pkg::*;

`ifdef MRG_TB_LARGE
  `define MRG_TB_TOP mrg_large
  localparam int Build = 1;
  localparam int Lanes = 4;
  localparam int ReportLanes = 4;
  localparam int MdLanes = 2;
  localparam int Instruments = 16384;
  localparam int Accounts = 1024;
  localparam int Sessions = 64;
  localparam int Securities = 4096;
`else
  `define MRG_TB_TOP mrg_small
  localparam int Build = 0;
  localparam int Lanes = 1;
  localparam int ReportLanes = 1;
  localparam int MdLanes = 1;
  localparam int Instruments = 2048;
  localparam int Accounts = 64;
  localparam int Sessions = 16;
  localparam int Securities = 512;
`endif
  localparam int Streams = 2 * Lanes;
  localparam int InitBound = Instruments + 64;
  localparam int SweepBound = 2 * Instruments + 40;
  localparam int QuietCycles = 64;
  localparam int DrainCycles = 20000;
  localparam int ProgressCycles = 20000;

  // Clock, reset and cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // Assert the reset with an edge before the first clock edge
  initial begin
    #0.5;
    rst_n = 1'b0;
  end

  initial forever #1.28 clk = ~clk;

  // In the edge process this is the cycle that ends at the edge, elsewhere the cycle in progress
  longint                         cycle = 0;

  // Ports
  logic   [      Lanes-1:0]       ord_in_tvalid;
  logic   [      Lanes-1:0]       ord_in_tready;
  logic   [      Lanes-1:0][63:0] ord_in_tdata;
  logic   [      Lanes-1:0][ 7:0] ord_in_tkeep;
  logic   [      Lanes-1:0]       ord_in_tlast;
  logic   [      Lanes-1:0]       ord_out_tvalid;
  logic   [      Lanes-1:0]       ord_out_tready;
  logic   [      Lanes-1:0][63:0] ord_out_tdata;
  logic   [      Lanes-1:0][ 7:0] ord_out_tkeep;
  logic   [      Lanes-1:0]       ord_out_tlast;
  logic   [      Lanes-1:0]       rej_out_tvalid;
  logic   [      Lanes-1:0]       rej_out_tready;
  logic   [      Lanes-1:0][63:0] rej_out_tdata;
  logic   [      Lanes-1:0][ 7:0] rej_out_tkeep;
  logic   [      Lanes-1:0]       rej_out_tlast;
  logic   [ReportLanes-1:0]       rpt_in_tvalid;
  logic   [ReportLanes-1:0]       rpt_in_tready;
  logic   [ReportLanes-1:0][63:0] rpt_in_tdata;
  logic   [ReportLanes-1:0][ 7:0] rpt_in_tkeep;
  logic   [ReportLanes-1:0]       rpt_in_tlast;
  logic   [    MdLanes-1:0]       md_in_tvalid;
  logic   [    MdLanes-1:0]       md_in_tready;
  logic   [    MdLanes-1:0][63:0] md_in_tdata;
  logic   [    MdLanes-1:0][ 7:0] md_in_tkeep;
  logic   [    MdLanes-1:0]       md_in_tlast;
  logic   [           15:0]       s_axil_awaddr;
  logic   [            2:0]       s_axil_awprot;
  logic                           s_axil_awvalid;
  logic                           s_axil_awready;
  logic   [           31:0]       s_axil_wdata;
  logic   [            3:0]       s_axil_wstrb;
  logic                           s_axil_wvalid;
  logic                           s_axil_wready;
  logic   [            1:0]       s_axil_bresp;
  logic                           s_axil_bvalid;
  logic                           s_axil_bready;
  logic   [           15:0]       s_axil_araddr;
  logic   [            2:0]       s_axil_arprot;
  logic                           s_axil_arvalid;
  logic                           s_axil_arready;
  logic   [           31:0]       s_axil_rdata;
  logic   [            1:0]       s_axil_rresp;
  logic                           s_axil_rvalid;
  logic                           s_axil_rready;
  logic   [           63:0]       time_ns;
  logic                           kill_i;

  // Device under test
  `MRG_TB_TOP u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .ord_in_tvalid (ord_in_tvalid),
      .ord_in_tready (ord_in_tready),
      .ord_in_tdata  (ord_in_tdata),
      .ord_in_tkeep  (ord_in_tkeep),
      .ord_in_tlast  (ord_in_tlast),
      .ord_out_tvalid(ord_out_tvalid),
      .ord_out_tready(ord_out_tready),
      .ord_out_tdata (ord_out_tdata),
      .ord_out_tkeep (ord_out_tkeep),
      .ord_out_tlast (ord_out_tlast),
      .rej_out_tvalid(rej_out_tvalid),
      .rej_out_tready(rej_out_tready),
      .rej_out_tdata (rej_out_tdata),
      .rej_out_tkeep (rej_out_tkeep),
      .rej_out_tlast (rej_out_tlast),
      .rpt_in_tvalid (rpt_in_tvalid),
      .rpt_in_tready (rpt_in_tready),
      .rpt_in_tdata  (rpt_in_tdata),
      .rpt_in_tkeep  (rpt_in_tkeep),
      .rpt_in_tlast  (rpt_in_tlast),
      .md_in_tvalid  (md_in_tvalid),
      .md_in_tready  (md_in_tready),
      .md_in_tdata   (md_in_tdata),
      .md_in_tkeep   (md_in_tkeep),
      .md_in_tlast   (md_in_tlast),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .time_ns       (time_ns),
      .kill_i        (kill_i)
  );

  // Cover points
  mrg_tb_cover #(
      .Lanes(Lanes),
      .ReportLanes(ReportLanes),
      .MdLanes(MdLanes),
      .Instruments(Instruments),
      .Accounts(Accounts),
      .Securities(Securities)
  ) u_cover (.*);

  // Test control
  string test_name = "smoke";
  longint unsigned seed;
  longint cycle_limit = 200000;
  int errors;
  int fail_count[string];
  bit strict_latency = 1;
  bit finished;
  bit trace;
  int printed_per_kind = 6;

  // Reset and initialization tracking
  bit in_reset;
  bit block_active;
  bit init_done;
  int high_edges;
  longint leave_cycle = -1;
  longint init_done_cycle = -1;

  // Stimulus
  mrg_tb_setup setup;
  mrg_tb_source ord_src[Lanes];
  mrg_tb_source rpt_src[ReportLanes];
  mrg_tb_source md_src[MdLanes];
  mrg_tb_ready ord_ready[Lanes];
  mrg_tb_ready rej_ready[Lanes];
  mrg_tb_strategy strategy[Lanes];
  mrg_tb_feed feed[MdLanes];
  mrg_tb_exchange exchange;

  // Traffic generation, one chance in the percentage per cycle when a lane has nothing queued
  bit paused;
  int order_rate_pct;
  int md_rate_pct;
  longint orders_left;
  longint md_left;

  // Inputs driven from the edge process
  bit kill_level;
  bit kill_pulse[longint];
  longint time_offset;

  // AXI4-Lite master
  mrg_tb_axil_op write_queue[$];
  mrg_tb_axil_op read_queue[$];
  mrg_tb_axil_op write_op;
  mrg_tb_axil_op read_op;
  mrg_tb_axil_op write_wait[$];
  mrg_tb_axil_op read_wait[$];
  bit write_aw_done;
  bit write_w_done;
  longint write_start;
  bit b_seen;
  bit r_seen;
  int bready_pct = 100;
  int rready_pct = 100;
  bit axil_pipeline;
  int unsigned reg_shadow[int];

  // Ingress assembly
  msg_t ord_beats[Lanes];
  int ord_nbeats[Lanes];
  bit ord_keep_ok[Lanes];
  longint ord_last_tlast[Lanes];
  bit ord_held[Lanes];
  longint ord_held_from[Lanes];
  longint ord_release[Lanes];
  msg_t ord_held_beats[Lanes];
  int ord_held_nbeats[Lanes];
  bit ord_held_keep_ok[Lanes];
  longint held_tlasts;
  longint port_tlast[Lanes][longint];
  bit port_runt[Lanes][longint];
  msg_t rpt_beats[ReportLanes];
  int rpt_nbeats[ReportLanes];
  bit rpt_keep_ok[ReportLanes];
  msg_t md_beats[MdLanes];
  int md_nbeats[MdLanes];
  bit md_keep_ok[MdLanes];
  longint orders_in;
  longint reports_in;
  longint md_in;

  // Scoreboard, one entry per lane and stream
  mrg_tb_expect expected[Streams][$];
  mrg_tb_expect out_cur[Streams];
  int out_beat[Streams];
  msg_t out_seen[Streams];
  longint out_first_seen[Streams];
  longint out_prev_end[Streams];
  bit out_gap_flag[Streams];
  longint outputs_seen;
  longint outputs_matched;
  longint latency_hist[int];
  longint unit_latency_hist[int][int];
  longint port_hist[int];
  longint runt_port_hist[int];
  longint port_checked;
  longint late_after_backlog;
  longint expected_reason[int];
  bit log_outcomes = 1;
  mrg_tb_outcome outcome_log[$];
  longint cross_stream_inversions;
  longint lane_last_arrival[Lanes];

  // Prediction of ord_in_tready from the egress room, the pacing of held tlasts and the
  // initialization
  localparam int EgressDepth = 8;
  localparam int EgressMargin = 3;
  localparam int FlightFrom = 2;
  localparam int FlightTo = PassLatency - 2;
  bit ready_init_seen;
  mrg_tb_flight flight[Lanes][$];
  longint egress_due[Streams][$];
  int egress_held[Streams];
  bit egress_showing[Streams];
  bit egress_new[Streams];
  bit credit_short[Lanes];
  int credit_free[Streams];
  int credit_flight[Lanes];
  longint ready_cycles;
  longint ready_low_total;
  longint ready_low_init;
  longint ready_low_pacing;
  longint ready_low_fourth;
  longint ready_low_credit;
  bit expect_credit_lows;

  // Plan writes of the model by instrument, kept for the entry in force at an arrival, and the
  // statuses that wait for their write
  localparam int PlanHistory = 64;
  longint plan_hist_cycle[int][$];
  int plan_hist_state[int][$];
  int unsigned plan_hist_low[int][$];
  int unsigned plan_hist_high[int][$];
  int status_seen[int];
  int status_written[int];
  longint status_plan_cycle[int];
  int status_wait_instrument[$];
  longint status_wait_arrival[$];
  longint status_visible_hist[int];
  longint status_visible_max;
  longint plan_writes;
  longint reband_plan_writes;

  // Groups seen by the scoreboard
  longint held_legs;
  longint group_hold_cycles;

  // Errors
  function automatic void fail(string kind, string text);
    errors++;
    if (fail_count.exists(kind)) fail_count[kind]++;
    else fail_count[kind] = 1;
    if (fail_count[kind] <= printed_per_kind) $error("cycle %0d: %s: %s", cycle, kind, text);
    else if (fail_count[kind] == printed_per_kind + 1)
      $display("cycle %0d: further '%s' errors are counted, not printed", cycle, kind);
  endfunction

  function automatic longint time_at(longint n);
    return (n * 256 + 50) / 100 + time_offset;
  endfunction

  // Reset bookkeeping at the first edge seen in reset
  function automatic void enter_reset();
    mrg_model_init(Build);
    in_reset = 1;
    block_active = 0;
    init_done = 0;
    high_edges = 0;
    band_clear();
    plan_clear();
    plan_hist_cycle.delete();
    plan_hist_state.delete();
    plan_hist_low.delete();
    plan_hist_high.delete();
    status_seen.delete();
    status_written.delete();
    status_plan_cycle.delete();
    status_wait_instrument.delete();
    status_wait_arrival.delete();
    for (int l = 0; l < Lanes; l++) begin
      ord_src[l].flush();
      ord_nbeats[l] = 0;
      ord_keep_ok[l] = 1;
      ord_beats[l] = '0;
      ord_last_tlast[l] = -100;
      ord_held[l] = 0;
      port_tlast[l].delete();
      port_runt[l].delete();
      lane_last_arrival[l] = -1;
      flight[l].delete();
      credit_short[l] = 0;
      credit_flight[l] = 0;
    end
    ready_init_seen = 0;
    for (int p = 0; p < ReportLanes; p++) begin
      rpt_nbeats[p]  = 0;
      rpt_keep_ok[p] = 1;
      rpt_beats[p]   = '0;
    end
    for (int m = 0; m < MdLanes; m++) begin
      md_src[m].flush();
      md_nbeats[m]  = 0;
      md_keep_ok[m] = 1;
      md_beats[m]   = '0;
    end
    exchange.clear();
    for (int k = 0; k < Streams; k++) begin
      expected[k].delete();
      out_cur[k] = null;
      out_beat[k] = 0;
      out_first_seen[k] = -1;
      out_prev_end[k] = -1;
      out_gap_flag[k] = 0;
      egress_due[k].delete();
      egress_held[k] = 0;
      egress_showing[k] = 0;
      egress_new[k] = 0;
      credit_free[k] = EgressDepth;
    end

    // Accesses in flight are lost with the block's state
    if (write_op != null) begin
      write_op.aborted = 1;
      write_op.done = 1;
      write_op = null;
    end
    foreach (write_wait[i]) begin
      write_wait[i].aborted = 1;
      write_wait[i].done = 1;
    end
    write_wait.delete();
    if (read_op != null) begin
      read_op.aborted = 1;
      read_op.done = 1;
      read_op = null;
    end
    foreach (read_wait[i]) begin
      read_wait[i].aborted = 1;
      read_wait[i].done = 1;
    end
    read_wait.delete();
    b_seen = 0;
    r_seen = 0;
    reg_shadow.delete();
  endfunction

  // Reset, initialization and readiness
  function automatic void check_reset_state();
    // Registers that start from random values see no reset edge when the internal reset net
    // starts low, so they clear only at the first clock edge after power-up
    if (cycle == 0) return;
    if (!rst_n || !block_active) begin
      if (ord_out_tvalid != 0 || rej_out_tvalid != 0)
        fail("reset", "an output tvalid is high in reset");
      if (ord_in_tready != 0 || rpt_in_tready != 0 || md_in_tready != 0)
        fail("reset", "an input tready is high in reset");
      if (s_axil_bvalid || s_axil_rvalid) fail("reset", "an AXI4-Lite response is valid in reset");
      if (!rst_n && (s_axil_awready || s_axil_wready || s_axil_arready))
        fail("reset", "an AXI4-Lite ready is high in reset");
    end
  endfunction

  function automatic void track_reset();
    if (!rst_n) begin
      if (!in_reset || high_edges != 0) enter_reset();
      high_edges = 0;
      return;
    end
    if (in_reset) begin
      high_edges++;
      if (high_edges == 2) begin
        in_reset = 0;
        leave_cycle = cycle;
      end
    end
  endfunction

  function automatic void track_init();
    if (in_reset) return;
    if (!block_active) begin
      block_active = cycle > leave_cycle;
      if (!block_active) return;
    end
    if (!init_done) begin
      if (rpt_in_tready != 0 || md_in_tready != 0 || ord_in_tready != 0) begin
        init_done = 1;
        init_done_cycle = cycle;
        if (cycle - leave_cycle > InitBound)
          fail("init", $sformatf(
               "initialization took %0d cycles, bound %0d", cycle - leave_cycle, InitBound));
        if (rpt_in_tready != '1 || md_in_tready != '1 || ord_in_tready != '1)
          fail("init", $sformatf(
               "tready rose unevenly: ord %b rpt %b md %b",
               ord_in_tready,
               rpt_in_tready,
               md_in_tready
               ));
      end else if (cycle - leave_cycle == InitBound + 1) begin
        fail("init", $sformatf("no tready %0d cycles after reset", InitBound + 1));
      end
      return;
    end
    if (rpt_in_tready != '1)
      fail("ready", $sformatf("rpt_in_tready %b after initialization", rpt_in_tready));
    if (md_in_tready != '1)
      fail("ready", $sformatf("md_in_tready %b after initialization", md_in_tready));
  endfunction

  // Order ingress readiness, predicted for this cycle from the previous one
  function automatic void check_ord_ready();
    bit initialized;
    if (cycle == 0) return;
    ready_cycles++;
    if (!in_reset && block_active && rpt_in_tready == '1 && md_in_tready == '1)
      ready_init_seen = 1;
    initialized = !in_reset && block_active && ready_init_seen;
    for (int l = 0; l < Lanes; l++) begin
      bit holding = initialized && ord_held[l] && cycle > ord_held_from[l];
      bit fourth = initialized && !holding && ord_nbeats[l] == 3;
      longint hold_end = fourth ? mrg_model_order_hold(l, cycle) : -1;
      bit waiting = fourth && cycle < hold_end;
      bit boundary = ord_nbeats[l] == 0;
      bit no_room = initialized && !holding && boundary && credit_short[l];
      bit predicted = initialized && !holding && !waiting && !no_room;
      if (!predicted) begin
        ready_low_total++;
        if (!initialized) ready_low_init++;
        else if (holding) ready_low_pacing++;
        else if (waiting) begin
          ready_low_fourth++;
          group_hold_cycles++;
        end else ready_low_credit++;
      end
      if (ord_in_tready[l] !== predicted)
        fail("ord_in_tready", $sformatf(
             "lane %0d ord_in_tready %b, predicted %b (initialized %b, tlast held %b, three beats taken %b with the hold ending in %0d, boundary %b; in cycle %0d: ord_out %0d free, rej_out %0d free, %0d in flight, tlast %0d cycles ago)",
             l,
             ord_in_tready[l],
             predicted,
             initialized,
             holding,
             fourth,
             hold_end,
             boundary,
             cycle - 1,
             credit_free[2*l],
             credit_free[2*l+1],
             credit_flight[l],
             cycle - ord_last_tlast[l]
             ));
    end
  endfunction

  // First beats presented in this cycle, before the scoreboard moves the beat counts
  function automatic void watch_egress();
    for (int l = 0; l < Lanes; l++) begin
      for (int s = 0; s < 2; s++) begin
        int k = 2 * l + s;
        bit valid = s == StreamOrd ? ord_out_tvalid[l] : rej_out_tvalid[l];
        bit ready = s == StreamOrd ? ord_out_tready[l] : rej_out_tready[l];
        egress_new[k] = valid && out_beat[k] == 0 && !egress_showing[k];
        egress_showing[k] = valid && out_beat[k] == 0 && !ready;
      end
    end
  endfunction

  // Egress room in this cycle. Outcome i of a unit with arrival A is written into its buffer at
  // the end of A + 18 + 4i and leaves it in the cycle before its first beat is presented. A
  // message is in flight from the end of its own arrival + 1 until its outcome is written, so a
  // held leg stays in flight, with no end known, until its unit has an outcome.
  function automatic void update_credit();
    for (int k = 0; k < Streams; k++) begin
      while (egress_due[k].size() != 0 && egress_due[k][0] + FlightTo < cycle) begin
        void'(egress_due[k].pop_front());
        egress_held[k]++;
      end
      if (egress_new[k]) egress_held[k]--;
      credit_free[k] = EgressDepth - egress_held[k];
    end
    for (int l = 0; l < Lanes; l++) begin
      int in_flight = 0;
      while (flight[l].size() != 0 && flight[l][0].written >= 0 && flight[l][0].written < cycle)
        void'(flight[l].pop_front());
      foreach (flight[l][i])
        if (flight[l][i].arrival + FlightFrom <= cycle &&
            (flight[l][i].written < 0 || flight[l][i].written >= cycle))
          in_flight++;
      credit_flight[l] = in_flight;
      credit_short[l] = credit_free[2*l] < in_flight + EgressMargin ||
          credit_free[2*l+1] < in_flight + EgressMargin;
    end
  endfunction

  function automatic bit plan_required_of(int instrument);
    return setup.instrument_records.exists(instrument) &&
        setup.instrument_records[instrument].plan_required;
  endfunction

  // Pass one order message to the model with its arrival cycle, and keep its port transfer
  function automatic void order_arrival(int l, msg_t beats, int nbeats, bit keep_ok,
                                        longint transfer);
    mrg_model_order(l, cycle, beats, nbeats, keep_ok, time_ns, kill_i);
    port_tlast[l][cycle] = transfer;
    port_runt[l][cycle] = transfer != cycle && nbeats != 4;
    if (trace)
      $display(
          "trace %0d: ord_in %0d [%s] %0d beats keep %b time %0d kill %b",
          cycle,
          l,
          order_text(
              beats
          ),
          nbeats,
          keep_ok,
          time_ns,
          kill_i
      );
    orders_in++;
    ord_last_tlast[l] = cycle;
    begin
      mrg_tb_flight f = new();
      f.arrival = cycle;
      f.written = -1;
      flight[l].push_back(f);
    end
  endfunction

  // Ingress monitors: every message goes to the model with its tlast cycle
  function automatic void monitor_inputs();
    for (int l = 0; l < Lanes; l++) begin
      // A held tlast arrives when the model's hold for the lane ends
      if (ord_held[l] && cycle == ord_release[l]) begin
        order_arrival(l, ord_held_beats[l], ord_held_nbeats[l], ord_held_keep_ok[l],
                      ord_held_from[l]);
        ord_held[l] = 0;
      end
      if (ord_in_tvalid[l] && ord_in_tready[l]) begin
        if (ord_nbeats[l] < 4) ord_beats[l][64*ord_nbeats[l]+:64] = ord_in_tdata[l];
        ord_nbeats[l]++;
        ord_keep_ok[l] &= ord_in_tkeep[l] == 8'hFF;
        if (ord_in_tlast[l]) begin
          longint hold = mrg_model_order_hold(l, cycle);
          if (hold > cycle) begin
            // Hold beyond the four cycles that the previous message alone would need
            if (hold > ord_last_tlast[l] + 4)
              group_hold_cycles += hold - (cycle > ord_last_tlast[l] + 4 ? cycle :
                                                                            ord_last_tlast[l] + 4);
            ord_held[l] = 1;
            ord_held_from[l] = cycle;
            ord_release[l] = hold;
            ord_held_beats[l] = ord_beats[l];
            ord_held_nbeats[l] = ord_nbeats[l];
            ord_held_keep_ok[l] = ord_keep_ok[l];
            held_tlasts++;
          end else begin
            order_arrival(l, ord_beats[l], ord_nbeats[l], ord_keep_ok[l], cycle);
          end
          ord_beats[l] = '0;
          ord_nbeats[l] = 0;
          ord_keep_ok[l] = 1;
        end
      end
    end
    for (int p = 0; p < ReportLanes; p++) begin
      if (rpt_in_tvalid[p] && rpt_in_tready[p]) begin
        if (rpt_nbeats[p] < 4) rpt_beats[p][64*rpt_nbeats[p]+:64] = rpt_in_tdata[p];
        rpt_nbeats[p]++;
        rpt_keep_ok[p] &= rpt_in_tkeep[p] == 8'hFF;
        if (rpt_in_tlast[p]) begin
          mrg_model_report(p, cycle, rpt_beats[p], rpt_nbeats[p], rpt_keep_ok[p]);
          if (trace)
            $display(
                "trace %0d: rpt_in %0d type 0x%02h req %0d price %0d qty %0d id 0x%016h, %0d beats keep %b",
                cycle,
                p,
                rpt_beats[p][7:0],
                rpt_beats[p][15:8],
                rpt_beats[p][95:64],
                rpt_beats[p][127:96],
                rpt_beats[p][191:128],
                rpt_nbeats[p],
                rpt_keep_ok[p]
            );
          reports_in++;
          rpt_beats[p]   = '0;
          rpt_nbeats[p]  = 0;
          rpt_keep_ok[p] = 1;
        end
      end
    end
    for (int m = 0; m < MdLanes; m++) begin
      if (md_in_tvalid[m] && md_in_tready[m]) begin
        if (md_nbeats[m] < 4) md_beats[m][64*md_nbeats[m]+:64] = md_in_tdata[m];
        md_nbeats[m]++;
        md_keep_ok[m] &= md_in_tkeep[m] == 8'hFF;
        if (md_in_tlast[m]) begin
          mrg_model_md(m, cycle, md_beats[m], md_nbeats[m], md_keep_ok[m]);
          if (md_nbeats[m] == 4 && md_keep_ok[m] && status_well_formed(md_beats[m], Instruments))
          begin
            int instrument = msg_instrument(md_beats[m]);
            status_seen[instrument] = status_seen.exists(instrument) ? status_seen[instrument] + 1 : 1;
            status_wait_instrument.push_back(instrument);
            status_wait_arrival.push_back(cycle);
          end
          if (trace)
            $display(
                "trace %0d: md_in %0d type 0x%02h ins %0d price %0d size %0d, %0d beats keep %b",
                cycle,
                m,
                md_beats[m][7:0],
                md_beats[m][63:48],
                md_beats[m][95:64],
                md_beats[m][127:96],
                md_nbeats[m],
                md_keep_ok[m]
            );
          md_in++;
          md_beats[m]   = '0;
          md_nbeats[m]  = 0;
          md_keep_ok[m] = 1;
        end
      end
    end
  endfunction

  // AXI4-Lite: handshakes, write cycle W for the model, response timing
  function automatic void monitor_axil();
    if (s_axil_bvalid) begin
      if (write_wait.size() == 0) begin
        if (!b_seen) fail("axil", "bvalid with no write outstanding");
        b_seen = 1;
      end else begin
        mrg_tb_axil_op op = write_wait[0];
        if (!b_seen) begin
          b_seen = 1;
          op.w_cycle = cycle - 1;
          op.response_cycle = cycle;
          mrg_model_write(cycle - 1, int'(op.addr), int'(op.data));
          if (trace)
            $display("trace %0d: write W=%0d 0x%04h = 0x%08h", cycle, cycle - 1, op.addr, op.data);
          // A commit or share read accepted during initialization waits for its end, and a share
          // read answers once its snapshot is loaded
          begin
            bit waited = reg_waits_init(int'(op.addr)) &&
                (!init_done || op.accept_cycle <= init_done_cycle + 1);
            if ((int'(op.addr) == RegSecRead || int'(op.addr) == RegStpRead) && !waited) begin
              if (op.w_cycle < op.accept_cycle + SnapFrom || op.w_cycle > op.accept_cycle + SnapTo)
                fail("axil", $sformatf(
                     "snapshot read 0x%04h accepted in %0d has W = %0d, outside T + %0d to T + %0d",
                     op.addr, op.accept_cycle, op.w_cycle, SnapFrom, SnapTo));
            end else if (cycle != op.accept_cycle + 1 && !waited)
              fail("axil", $sformatf(
                   "write to 0x%04h accepted in %0d answered in %0d", op.addr, op.accept_cycle,
                   cycle));
          end
        end
        if (s_axil_bready) begin
          int expected = (reg_access(
              int'(op.addr)
          ) == AccessNone || reg_access(
              int'(op.addr)
          ) == AccessRo) ? RespSlvErr : RespOkay;
          op.resp = s_axil_bresp;
          op.done = 1;
          if (int'(s_axil_bresp) != expected)
            fail("axil", $sformatf(
                 "write to 0x%04h got bresp %0d, expected %0d", op.addr, s_axil_bresp, expected));
          if (expected == RespOkay && reg_access(int'(op.addr)) == AccessRw)
            reg_shadow[int'(op.addr)] = op.data & reg_mask(int'(op.addr));
          write_wait.delete(0);
          b_seen = 0;
        end
      end
    end

    if (write_op != null) begin
      if (s_axil_awvalid && s_axil_awready) begin
        write_aw_done = 1;
        write_op.aw_taken = cycle;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        write_w_done = 1;
        write_op.w_taken = cycle;
      end
      if (write_aw_done && write_w_done) begin
        if (write_wait.size() != 0)
          fail("axil", $sformatf(
               "write to 0x%04h accepted before the response to 0x%04h",
               write_op.addr,
               write_wait[0].addr
               ));
        write_op.accept_cycle = cycle;
        write_wait.push_back(write_op);
        write_op = null;
      end
    end

    if (read_op != null && s_axil_arvalid && s_axil_arready) begin
      read_op.accept_cycle = cycle;
      read_wait.push_back(read_op);
      read_op = null;
    end

    if (s_axil_rvalid) begin
      if (read_wait.size() == 0) begin
        if (!r_seen) fail("axil", "rvalid with no read outstanding");
        r_seen = 1;
      end else begin
        mrg_tb_axil_op op = read_wait[0];
        if (!r_seen) begin
          r_seen = 1;
          op.response_cycle = cycle;
          if (cycle != op.accept_cycle + 1)
            fail("axil", $sformatf(
                 "read of 0x%04h accepted in %0d answered in %0d", op.addr, op.accept_cycle, cycle
                 ));
        end
        if (s_axil_rready) begin
          int expected = (reg_access(
              int'(op.addr)
          ) == AccessNone || reg_access(
              int'(op.addr)
          ) == AccessWo) ? RespSlvErr : RespOkay;
          op.resp  = s_axil_rresp;
          op.rdata = s_axil_rdata;
          op.done  = 1;
          if (int'(s_axil_rresp) != expected)
            fail("axil", $sformatf(
                 "read of 0x%04h got rresp %0d, expected %0d", op.addr, s_axil_rresp, expected));
          if (expected == RespSlvErr && s_axil_rdata != 0)
            fail("axil", $sformatf(
                 "read of 0x%04h with SLVERR returned 0x%08h", op.addr, s_axil_rdata));
          read_wait.delete(0);
          r_seen = 0;
        end
      end
    end
  endfunction

  // Scoreboard
  function automatic string expect_text(mrg_tb_expect e);
    return $sformatf(
        "A=%0d %s on %s",
        e.arrival,
        output_text(
            e.beats, e.stream
        ),
        e.stream == StreamRej ? "rej_out" : "ord_out"
    );
  endfunction

  // Mark the end of the flight of the message whose outcome is written at the end of written
  function automatic void flight_end(int l, longint message_arrival, longint written);
    foreach (flight[l][i])
      if (flight[l][i].arrival == message_arrival && flight[l][i].written < 0) begin
        flight[l][i].written = written;
        return;
      end
    fail("scoreboard", $sformatf("lane %0d: outcome for an arrival in %0d that was not seen", l,
                                 message_arrival));
  endfunction

  function automatic void pull_expectations();
    msg_t   beats;
    longint arrival;
    longint unit_arrival;
    longint message_arrival;
    int     index;
    int     outcomes;
    longint own_port;
    for (int l = 0; l < Lanes; l++) begin
      for (int s = 0; s < 2; s++) begin
        while (mrg_model_expect_info(
            l, s, unit_arrival, message_arrival, index, outcomes
        ) != 0) begin
          mrg_tb_expect e = new();
          void'(mrg_model_expect(l, s, beats, arrival));
          if (arrival != unit_arrival + 4 * index)
            fail("scoreboard", $sformatf(
                 "lane %0d: outcome %0d of %0d of the unit with A=%0d given arrival %0d", l, index,
                 outcomes, unit_arrival, arrival));
          flight_end(l, message_arrival, unit_arrival + FlightTo + 4 * index);
          if (message_arrival != unit_arrival) held_legs++;
          e.beats   = beats;
          e.arrival = arrival;
          e.unit_arrival = unit_arrival;

          // Port transfer of the unit's closing tlast, the expiry for a timeout unit
          if (port_tlast[l].exists(unit_arrival)) begin
            e.port_tlast = port_tlast[l][unit_arrival];
            e.held_runt  = port_runt[l][unit_arrival];
          end else begin
            if (message_arrival == unit_arrival)
              fail("scoreboard", $sformatf("lane %0d: no tlast seen for the arrival in %0d", l,
                                           unit_arrival));
            e.port_tlast = unit_arrival;
            e.held_runt  = 0;
          end
          own_port = port_tlast[l].exists(message_arrival) ? port_tlast[l][message_arrival] : -1;

          // The closing message is the unit's last outcome
          port_tlast[l].delete(message_arrival);
          port_runt[l].delete(message_arrival);

          e.index   = index;
          e.outcomes = outcomes;
          e.stream  = s;
          expected[2*l+s].push_back(e);
          egress_due[2*l+s].push_back(arrival);
          if (s == StreamRej) begin
            if (expected_reason.exists(msg_reason(beats))) expected_reason[msg_reason(beats)]++;
            else expected_reason[msg_reason(beats)] = 1;
          end else begin
            if (expected_reason.exists(0)) expected_reason[0]++;
            else expected_reason[0] = 1;
          end
          if (log_outcomes) begin
            mrg_tb_outcome o = new();
            o.lane = l;
            o.stream = s;
            o.beats = beats;
            o.arrival = arrival;
            o.unit_arrival = unit_arrival;
            o.message_arrival = message_arrival;
            o.port_tlast = own_port;
            o.index = index;
            o.outcomes = outcomes;
            outcome_log.push_back(o);
          end
        end
      end
    end
  endfunction

  // Expectation for a message whose first beat moves now
  function automatic mrg_tb_expect match_expect(int l, int s);
    int k = 2 * l + s;
    int other = 2 * l + 1 - s;
    if (strict_latency) begin
      if (expected[k].size() != 0 && expected[k][0].arrival == cycle - PassLatency)
        return expected[k].pop_front();
      if (expected[other].size() != 0 && expected[other][0].arrival == cycle - PassLatency) begin
        mrg_tb_expect e = expected[other].pop_front();
        fail("wrong output", $sformatf(
             "lane %0d: expected %s, seen on %s",
             l,
             expect_text(
                 e
             ),
             s == StreamRej ? "rej_out" : "ord_out"
             ));
        return e;
      end
    end
    if (expected[k].size() != 0) return expected[k].pop_front();
    return null;
  endfunction

  function automatic void finish_output(int l, int s);
    int k = 2 * l + s;
    mrg_tb_expect e = out_cur[k];
    msg_t seen = out_seen[k];
    outputs_seen++;
    if (trace)
      $display(
          "trace %0d: %s %0d %s",
          cycle,
          s == StreamRej ? "rej_out" : "ord_out",
          l,
          output_text(
              seen, s
          )
      );
    if (e == null) begin
      fail("unexpected output", $sformatf(
           "lane %0d %s: %s with no expectation",
           l,
           s == StreamRej ? "rej_out" : "ord_out",
           output_text(
               seen, s
           )
           ));
      return;
    end
    if (e.stream != s) begin
      fail("wrong output", $sformatf("lane %0d: A=%0d seen %s", l, e.arrival, output_text(seen, s)
           ));
      return;
    end
    if (seen != e.beats) begin
      string detail = "";
      for (int b = 0; b < 4; b++)
      if (seen[64*b+:64] != e.beats[64*b+:64])
        detail = {
          detail,
          $sformatf(" beat %0d 0x%016h expected 0x%016h;", b, seen[64*b+:64], e.beats[64*b+:64])
        };
      fail("mismatch", $sformatf(
           "lane %0d: expected %s, seen %s:%s", l, expect_text(e), output_text(seen, s), detail));
      return;
    end
    outputs_matched++;
    if (s == StreamOrd) exchange.on_accept(cycle, seen);
  endfunction

  // Latency from the port transfer of the unit's closing tlast. Outputs that backpressure held
  // back are measured but not checked.
  function automatic void check_port_latency(int l, mrg_tb_expect e, bit on_time);
    longint latency = cycle - e.port_tlast - 4 * e.index;
    if (e.held_runt) begin
      if (runt_port_hist.exists(int'(latency))) runt_port_hist[int'(latency)]++;
      else runt_port_hist[int'(latency)] = 1;
      return;
    end
    if (port_hist.exists(int'(latency))) port_hist[int'(latency)]++;
    else port_hist[int'(latency)] = 1;
    if (!strict_latency && !on_time) return;
    port_checked++;
    if (latency != PassLatency)
      fail("port latency", $sformatf(
           "lane %0d: %s, outcome %0d of %0d of the unit closed at the port in %0d, left %0d cycles after it, due in %0d",
           l,
           expect_text(
               e
           ),
           e.index,
           e.outcomes,
           e.port_tlast,
           latency,
           e.port_tlast + PassLatency + 4 * e.index
           ));
  endfunction

  function automatic void monitor_outputs();
    for (int l = 0; l < Lanes; l++) begin
      for (int s = 0; s < 2; s++) begin
        int k = 2 * l + s;
        bit valid = s == StreamOrd ? ord_out_tvalid[l] : rej_out_tvalid[l];
        bit ready = s == StreamOrd ? ord_out_tready[l] : rej_out_tready[l];
        bit [63:0] data = s == StreamOrd ? ord_out_tdata[l] : rej_out_tdata[l];
        bit [7:0] keep = s == StreamOrd ? ord_out_tkeep[l] : rej_out_tkeep[l];
        bit last = s == StreamOrd ? ord_out_tlast[l] : rej_out_tlast[l];
        string name = s == StreamOrd ? "ord_out" : "rej_out";

        if (out_beat[k] > 0 && !valid && !out_gap_flag[k]) begin
          out_gap_flag[k] = 1;
          fail("output gap", $sformatf(
               "lane %0d %s: beat %0d not presented in the cycle after beat %0d",
               l,
               name,
               out_beat[k],
               out_beat[k] - 1
               ));
        end
        if (!valid) continue;
        if (out_beat[k] == 0 && out_first_seen[k] < 0) out_first_seen[k] = cycle;
        if (keep != 8'hFF)
          fail("output framing", $sformatf(
               "lane %0d %s beat %0d tkeep 0x%02h", l, name, out_beat[k], keep));
        if (last != (out_beat[k] == 3))
          fail("output framing", $sformatf(
               "lane %0d %s beat %0d tlast %b", l, name, out_beat[k], last));
        if (!ready) continue;

        if (out_beat[k] == 0) begin
          mrg_tb_expect e = match_expect(l, s);
          out_cur[k] = e;
          if (e != null) begin
            longint latency = cycle - e.arrival;
            longint due = e.arrival + PassLatency;
            if (out_prev_end[k] + 1 > due) due = out_prev_end[k] + 1;
            if (e.arrival < lane_last_arrival[l]) cross_stream_inversions++;
            else lane_last_arrival[l] = e.arrival;
            if (latency_hist.exists(int'(latency))) latency_hist[int'(latency)]++;
            else latency_hist[int'(latency)] = 1;
            if (unit_latency_hist.exists(e.index) &&
                unit_latency_hist[e.index].exists(int'(cycle - e.unit_arrival)))
              unit_latency_hist[e.index][int'(cycle - e.unit_arrival)]++;
            else unit_latency_hist[e.index][int'(cycle - e.unit_arrival)] = 1;
            if (strict_latency && latency != PassLatency)
              fail("latency", $sformatf(
                   "lane %0d: %s left after %0d cycles", l, expect_text(e), latency));
            if (out_first_seen[k] < e.arrival + PassLatency)
              fail("latency", $sformatf(
                   "lane %0d: %s presented in %0d, before A + %0d",
                   l,
                   expect_text(
                       e
                   ),
                   out_first_seen[k],
                   PassLatency
                   ));
            else if (out_first_seen[k] != due) late_after_backlog++;
            check_port_latency(l, e, out_first_seen[k] == cycle &&
                               cycle == e.arrival + PassLatency);
          end
        end
        out_seen[k][64*out_beat[k]+:64] = data;
        out_beat[k]++;
        if (out_beat[k] == 4) begin
          finish_output(l, s);
          out_beat[k] = 0;
          out_first_seen[k] = -1;
          out_prev_end[k] = cycle;
          out_gap_flag[k] = 0;
          out_cur[k] = null;
        end
      end
    end

    // Expectations that did not leave in time
    if (strict_latency) begin
      for (int k = 0; k < Streams; k++) begin
        while (expected[k].size() != 0 && expected[k][0].arrival + PassLatency < cycle) begin
          mrg_tb_expect e = expected[k].pop_front();
          fail("missing output", $sformatf(
               "lane %0d: expected %s in %0d, not seen",
               k / 2,
               expect_text(
                   e
               ),
               e.arrival + PassLatency
               ));
        end
      end
    end
  endfunction

  function automatic void pull_bands();
    int instrument;
    int valid;
    int low;
    int high;
    longint at;
    while (mrg_model_band_write(
        instrument, valid, low, high, at
    ) != 0) begin
      if (instrument < 0 || instrument >= Instruments) continue;
      band_valid[instrument] = valid != 0;
      band_low[instrument]   = low;
      band_high[instrument]  = high;
      band_cycle[instrument] = at;
    end
  endfunction

  // Plan writes in merge order. A write beyond the statuses seen for its instrument comes from a
  // re-band operation.
  function automatic void pull_plans();
    int instrument;
    int state;
    int low;
    int high;
    longint at;
    while (mrg_model_plan_write(
        instrument, state, low, high, at
    ) != 0) begin
      int seen;
      int written;
      if (instrument < 0 || instrument >= Instruments) continue;
      plan_writes++;
      plan_state[instrument] = state;
      plan_low[instrument]   = low;
      plan_high[instrument]  = high;
      plan_cycle[instrument] = at;
      plan_hist_cycle[instrument].push_back(at);
      plan_hist_state[instrument].push_back(state);
      plan_hist_low[instrument].push_back(low);
      plan_hist_high[instrument].push_back(high);
      if (plan_hist_cycle[instrument].size() > PlanHistory) begin
        void'(plan_hist_cycle[instrument].pop_front());
        void'(plan_hist_state[instrument].pop_front());
        void'(plan_hist_low[instrument].pop_front());
        void'(plan_hist_high[instrument].pop_front());
      end
      seen = status_seen.exists(instrument) ? status_seen[instrument] : 0;
      written = status_written.exists(instrument) ? status_written[instrument] : 0;
      if (written >= seen) begin
        reband_plan_writes++;
        continue;
      end
      status_written[instrument] = written + 1;
      status_plan_cycle[instrument] = at;
      foreach (status_wait_instrument[i])
        if (status_wait_instrument[i] == instrument) begin
          longint delay = at - status_wait_arrival[i];
          if (status_visible_hist.exists(int'(delay))) status_visible_hist[int'(delay)]++;
          else status_visible_hist[int'(delay)] = 1;
          if (delay > status_visible_max) status_visible_max = delay;
          status_wait_instrument.delete(i);
          status_wait_arrival.delete(i);
          break;
        end
    end
  endfunction

  // AXI4-Lite master, the value of each channel for the next cycle
  function automatic void drive_axil();
    // Nothing is presented while the reset is asserted
    if (!rst_n) begin
      s_axil_awvalid <= 1'b0;
      s_axil_wvalid  <= 1'b0;
      s_axil_arvalid <= 1'b0;
      return;
    end
    if (write_op == null && write_queue.size() != 0 && write_queue[0].not_before <= cycle + 1 &&
        (axil_pipeline || write_wait.size() == 0)) begin
      write_op = write_queue.pop_front();
      write_aw_done = 0;
      write_w_done = 0;
      write_start = cycle + 1;
    end
    if (read_op == null && read_queue.size() != 0 && read_queue[0].not_before <= cycle + 1 &&
        read_wait.size() == 0) begin
      read_op = read_queue.pop_front();
    end
    s_axil_awvalid <= write_op != null && !write_aw_done &&
        cycle + 1 >= write_start + write_op.aw_delay;
    s_axil_wvalid <= write_op != null && !write_w_done &&
        cycle + 1 >= write_start + write_op.w_delay;
    if (write_op != null) begin
      s_axil_awaddr <= 16'(write_op.addr);
      s_axil_wdata  <= write_op.data;
    end
    s_axil_arvalid <= read_op != null;
    if (read_op != null) s_axil_araddr <= 16'(read_op.addr);
    s_axil_bready <= bready_pct >= 100 || chance(bready_pct);
    s_axil_rready <= rready_pct >= 100 || chance(rready_pct);
  endfunction

  // Traffic generators
  function automatic void generate_traffic();
    if (!init_done || paused) return;
    for (int l = 0; l < Lanes; l++) begin
      if (orders_left > 0 && ord_src[l].queue.size() == 0 && chance(order_rate_pct)) begin
        ord_src[l].push(strategy[l].next(cycle + 1));
        orders_left--;
      end
    end
    for (int m = 0; m < MdLanes; m++) begin
      if (md_left > 0 && md_src[m].queue.size() == 0 && chance(md_rate_pct)) begin
        mrg_tb_frame f = feed[m].next(cycle + 1);
        if (f != null) begin
          md_src[m].push(f);
          md_left--;
        end
      end
    end
    exchange.step(cycle);
  endfunction

  // Drive every input for the next cycle
  function automatic void drive_inputs();
    for (int l = 0; l < Lanes; l++) begin
      ord_src[l].step(cycle, ord_in_tvalid[l] && ord_in_tready[l]);
      ord_in_tvalid[l] <= ord_src[l].valid;
      ord_in_tdata[l]  <= ord_src[l].data;
      ord_in_tkeep[l]  <= ord_src[l].keep;
      ord_in_tlast[l]  <= ord_src[l].last;
      ord_ready[l].step();
      rej_ready[l].step();
      ord_out_tready[l] <= ord_ready[l].ready;
      rej_out_tready[l] <= rej_ready[l].ready;
    end
    for (int p = 0; p < ReportLanes; p++) begin
      rpt_src[p].step(cycle, rpt_in_tvalid[p] && rpt_in_tready[p]);
      rpt_in_tvalid[p] <= rpt_src[p].valid;
      rpt_in_tdata[p]  <= rpt_src[p].data;
      rpt_in_tkeep[p]  <= rpt_src[p].keep;
      rpt_in_tlast[p]  <= rpt_src[p].last;
    end
    for (int m = 0; m < MdLanes; m++) begin
      md_src[m].step(cycle, md_in_tvalid[m] && md_in_tready[m]);
      md_in_tvalid[m] <= md_src[m].valid;
      md_in_tdata[m]  <= md_src[m].data;
      md_in_tkeep[m]  <= md_src[m].keep;
      md_in_tlast[m]  <= md_src[m].last;
    end
    time_ns <= time_at(cycle + 1);
    kill_i  <= kill_level || kill_pulse.exists(cycle + 1);
    if (kill_pulse.exists(cycle)) kill_pulse.delete(cycle);
    drive_axil();
  endfunction

  function automatic void progress();
    if (cycle % ProgressCycles != 0 || cycle == 0) return;
    $display(
        "cycle %0d: %0d orders, %0d reports, %0d market data in; %0d outputs (%0d matched); %0d errors",
        cycle, orders_in, reports_in, md_in, outputs_seen, outputs_matched, errors);
  endfunction

  // Edge process
  always @(posedge clk) begin : edge_process
    track_reset();
    check_reset_state();
    check_ord_ready();
    if (!in_reset) begin
      track_init();
      monitor_axil();
      if (block_active) begin
        monitor_inputs();
        mrg_model_order_ready(cycle, int'(ord_in_tready));
        mrg_model_advance(cycle);
        pull_expectations();
        watch_egress();
        monitor_outputs();
        update_credit();
        pull_bands();
        pull_plans();
      end
    end
    generate_traffic();
    drive_inputs();
    progress();
    if (cycle >= cycle_limit && !finished)
      $fatal(1, "TEST %s FAILED (watchdog at cycle %0d, %0d errors)", test_name, cycle, errors + 1);
    cycle <= cycle + 1;
  end

  // Protocol assertions
  for (genvar l = 0; l < Lanes; l++) begin : g_lane_sva
    a_ord_in_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
                     ord_in_tvalid[l] && !ord_in_tready[l] |=> ord_in_tvalid[l] &&
                     $stable(
        ord_in_tdata[l]
    ) && $stable(
        ord_in_tkeep[l]
    ) && $stable(
        ord_in_tlast[l]
    ))
    else fail("sva", $sformatf("ord_in %0d changed while held", l));

    a_ord_out_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
                     ord_out_tvalid[l] && !ord_out_tready[l] |=> ord_out_tvalid[l] &&
                     $stable(
        ord_out_tdata[l]
    ) && $stable(
        ord_out_tkeep[l]
    ) && $stable(
        ord_out_tlast[l]
    ))
    else fail("sva", $sformatf("ord_out %0d changed while held", l));

    a_rej_out_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
                     rej_out_tvalid[l] && !rej_out_tready[l] |=> rej_out_tvalid[l] &&
                     $stable(
        rej_out_tdata[l]
    ) && $stable(
        rej_out_tkeep[l]
    ) && $stable(
        rej_out_tlast[l]
    ))
    else fail("sva", $sformatf("rej_out %0d changed while held", l));

    a_out_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
        {ord_out_tvalid[l], rej_out_tvalid[l], ord_in_tready[l]}
    ))
    else fail("sva", $sformatf("lane %0d handshake unknown", l));

    a_ord_out_data_known :
    assert property (@(posedge clk) disable iff (!rst_n) ord_out_tvalid[l] |-> !$isunknown(
        {ord_out_tdata[l], ord_out_tkeep[l], ord_out_tlast[l]}
    ))
    else fail("sva", $sformatf("ord_out %0d data unknown", l));

    a_rej_out_data_known :
    assert property (@(posedge clk) disable iff (!rst_n) rej_out_tvalid[l] |-> !$isunknown(
        {rej_out_tdata[l], rej_out_tkeep[l], rej_out_tlast[l]}
    ))
    else fail("sva", $sformatf("rej_out %0d data unknown", l));
  end

  for (genvar p = 0; p < ReportLanes; p++) begin : g_report_sva
    a_rpt_in_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
                     rpt_in_tvalid[p] && !rpt_in_tready[p] |=> rpt_in_tvalid[p] &&
                     $stable(
        rpt_in_tdata[p]
    ) && $stable(
        rpt_in_tkeep[p]
    ) && $stable(
        rpt_in_tlast[p]
    ))
    else fail("sva", $sformatf("rpt_in %0d changed while held", p));

    a_rpt_ready_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(rpt_in_tready[p]))
    else fail("sva", $sformatf("rpt_in_tready %0d unknown", p));
  end

  for (genvar m = 0; m < MdLanes; m++) begin : g_md_sva
    a_md_in_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
                     md_in_tvalid[m] && !md_in_tready[m] |=> md_in_tvalid[m] &&
                     $stable(
        md_in_tdata[m]
    ) && $stable(
        md_in_tkeep[m]
    ) && $stable(
        md_in_tlast[m]
    ))
    else fail("sva", $sformatf("md_in %0d changed while held", m));

    a_md_ready_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(md_in_tready[m]))
    else fail("sva", $sformatf("md_in_tready %0d unknown", m));
  end

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ))
  else fail("sva", "awvalid dropped or awaddr changed while held");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ))
  else fail("sva", "wvalid dropped or wdata changed while held");

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ))
  else fail("sva", "arvalid dropped or araddr changed while held");

  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else fail("sva", "bvalid dropped or bresp changed while held");

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else fail("sva", "rvalid dropped or rdata changed while held");

  a_axil_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid}
  ))
  else fail("sva", "AXI4-Lite handshake unknown");

  a_axil_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> !$isunknown(
      {s_axil_rdata, s_axil_rresp}
  ))
  else fail("sva", "rdata unknown");

  // Test support and the tests themselves
  `include "tb_mrg_tasks.svh"
  `include "tb_mrg_tests.svh"
  `include "tb_mrg_tests_lanes.svh"
  `include "tb_mrg_tests_legs.svh"
  `include "tb_mrg_tests_pos.svh"
  `include "tb_mrg_tests_luld.svh"
  `include "tb_mrg_tests_stp.svh"

  initial begin : main
    for (int l = 0; l < Lanes; l++) begin
      ord_src[l]   = new();
      ord_ready[l] = new();
      rej_ready[l] = new();
    end
    for (int p = 0; p < ReportLanes; p++) rpt_src[p] = new();
    for (int m = 0; m < MdLanes; m++) md_src[m] = new();
    setup = new();
    setup.instruments = Instruments;
    setup.accounts = Accounts;
    setup.sessions = Sessions;
    exchange = new();
    for (int p = 0; p < ReportLanes; p++) exchange.lanes.push_back(rpt_src[p]);
    band_init(Instruments);
    plan_init(Instruments);

    ord_in_tvalid = '0;
    ord_in_tdata = '0;
    ord_in_tkeep = '0;
    ord_in_tlast = '0;
    ord_out_tready = '1;
    rej_out_tready = '1;
    rpt_in_tvalid = '0;
    rpt_in_tdata = '0;
    rpt_in_tkeep = '0;
    rpt_in_tlast = '0;
    md_in_tvalid = '0;
    md_in_tdata = '0;
    md_in_tkeep = '0;
    md_in_tlast = '0;
    s_axil_awaddr = '0;
    s_axil_awprot = '0;
    s_axil_awvalid = 1'b0;
    s_axil_wdata = '0;
    s_axil_wstrb = '1;
    s_axil_wvalid = 1'b0;
    s_axil_bready = 1'b1;
    s_axil_araddr = '0;
    s_axil_arprot = '0;
    s_axil_arvalid = 1'b0;
    s_axil_rready = 1'b1;
    time_ns = '0;
    kill_i = 1'b0;

    void'($value$plusargs("TEST=%s", test_name));
    trace = $test$plusargs("TRACE");
    void'($value$plusargs("MAXPRINT=%d", printed_per_kind));
    if (!$value$plusargs("SEED=%d", seed)) seed = $urandom;
    rng_seed(seed);
    for (int l = 0; l < Lanes; l++) strategy[l] = new(l, setup);
    for (int m = 0; m < MdLanes; m++) feed[m] = new(setup);
    $display("TEST %s: seed %0d, %s build", test_name, seed, Build ? "large" : "small");

    base_test = base_name(test_name);
    if (!known_test(test_name)) $fatal(1, "TEST %s FAILED (no such test on this build)", test_name);
    test_started = 1;
    wait (test_done);
    end_test();
  end

endmodule

`undef MRG_TB_TOP
