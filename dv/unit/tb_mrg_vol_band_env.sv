// Volatility and band test environment

`timescale 1ns / 1ps

module tb_mrg_vol_band_env
  import mrg_pkg::*;
  import tb_mrg_rng_pkg::*;
#(
    parameter mrg_cfg_t CFG = CFG_SMALL,
    parameter int BUILD = 0,
    parameter string NAME = "small"
) (
    input logic clk,
    input logic start,
    input int   csv,

    output logic        done,
    output int unsigned errors,
    output int unsigned checks
);

  localparam int unsigned M = CFG.md_lanes;
  localparam int unsigned N = CFG.instruments;
  localparam int unsigned MaxBeats = 6;
  localparam int unsigned InitDelay = 3;
  localparam int unsigned IndexWidth = $clog2(N);

  // Each build's environment draws from its own stream, and the class auction fields from a
  // second one so that the older phases see the stimulus they always had
  tb_mrg_rng rng = new(BUILD);
  tb_mrg_rng auction_rng = new(BUILD + 2);

  // Register map used by the model
  localparam int AddrInsIndex = 'h0100;
  localparam int AddrInsFlags = 'h0104;
  localparam int AddrInsCommit = 'h0118;
  localparam int AddrClsIndex = 'h0300;
  localparam int AddrClsK = 'h0304;
  localparam int AddrClsFactor = 'h0308;
  localparam int AddrClsMinWidth = 'h030C;
  localparam int AddrClsMaxWidth = 'h0310;
  localparam int AddrClsCommit = 'h0314;

  // Model interface
  import "DPI-C" function void mrg_model_init(input int build);
  import "DPI-C" function void mrg_model_md(
    input int lane,
    input longint cycle,
    input bit [MsgWidth-1:0] beats,
    input int nbeats,
    input int keep_ok
  );
  import "DPI-C" function void mrg_model_write(
    input longint cycle_w,
    input int addr,
    input int data
  );
  import "DPI-C" function void mrg_model_advance(input longint cycle);
  import "DPI-C" function longint mrg_model_counter(input int index);
  import "DPI-C" function int mrg_model_band_write(
    output int instrument,
    output int valid,
    output int low,
    output int high,
    output longint cycle
  );

  // Device under test
  logic                               rst_n;
  logic                               init_done;
  logic                               init_done_in;
  logic       [          M-1:0]       tvalid;
  logic       [          M-1:0]       tready;
  logic       [          M-1:0][63:0] tdata;
  logic       [          M-1:0][ 7:0] tkeep;
  logic       [          M-1:0]       tlast;
  logic                               cls_rd_valid;
  logic       [ InstrWidth-1:0]       cls_rd_instrument;
  logic       [ ClassWidth-1:0]       cls_rd_class;
  class_rec_t [CFG.classes-1:0]       class_tab;
  logic                               sweep_trigger;
  logic                               sweep_busy;
  logic                               res_valid;
  vol_res_t                           res;
  logic                               band_wr_valid;
  band_wr_t                           band_wr;
  logic                               cnt_applied;
  logic       [          M-1:0]       cnt_malformed;
  logic                               luld_op_valid;
  luld_op_t                           luld_op;
  class_rec_t                         luld_class;
  logic                               cnt_status;
  logic       [          M-1:0]       cnt_status_malformed;

  mrg_vol #(
      .CFG  (CFG),
      .res_t(vol_res_t)
  ) u_vol (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .init_done_i           (init_done_in),
      .init_done_o           (init_done),
      .s_tvalid_i            (tvalid),
      .s_tready_o            (tready),
      .s_tdata_i             (tdata),
      .s_tkeep_i             (tkeep),
      .s_tlast_i             (tlast),
      .cls_rd_valid_o        (cls_rd_valid),
      .cls_rd_instrument_o   (cls_rd_instrument),
      .cls_rd_class_i        (cls_rd_class),
      .class_tab_i           (class_tab),
      .sweep_trigger_i       (sweep_trigger),
      .sweep_busy_o          (sweep_busy),
      .res_valid_o           (res_valid),
      .res_o                 (res),
      .luld_op_valid_o       (luld_op_valid),
      .luld_op_o             (luld_op),
      .luld_class_o          (luld_class),
      .cnt_applied_o         (cnt_applied),
      .cnt_malformed_o       (cnt_malformed),
      .cnt_status_o          (cnt_status),
      .cnt_status_malformed_o(cnt_status_malformed)
  );

  mrg_band #(
      .CFG      (CFG),
      .res_t    (vol_res_t),
      .band_wr_t(band_wr_t)
  ) u_band (
      .clk            (clk),
      .rst_n          (rst_n),
      .res_valid_i    (res_valid),
      .res_i          (res),
      .band_wr_valid_o(band_wr_valid),
      .band_wr_o      (band_wr)
  );

  // Cycle count, the number of the cycle that the next edge ends
  longint cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Stand-in for the other units finishing their initialization later
  logic [InitDelay-1:0] init_delay;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_delay <= '0;
    end else begin
      init_delay <= {init_delay[InitDelay-2:0], init_done};
    end
  end

  assign init_done_in = init_delay[InitDelay-1];

  // The lanes' tready follows the initialization one cycle later
  logic ready_expected;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_expected <= 1'b0;
    end else begin
      ready_expected <= init_done_in;
    end
  end

  // Message queued on a lane
  typedef struct {
    logic [63:0] beat[MaxBeats];
    logic [7:0]  keep[MaxBeats];
    int          nbeats;
    int          gap;
  } message_t;

  message_t lane_queue[M][$];

  // Class commit or instrument class change
  typedef struct {
    bit         is_class;
    int         index;
    class_rec_t rec;
    int         iclass;
  } commit_t;

  commit_t commit_queue[$];

  // Bench copies of the configuration tables
  class_rec_t [CFG.classes-1:0] class_tab_prev;
  logic [ClassWidth-1:0] class_of[N];
  longint next_commit;

  typedef struct {
    longint  due;
    commit_t commit;
  } pending_commit_t;

  pending_commit_t pending_class_tab[$];
  pending_commit_t pending_class_of[$];
  longint sweep_load[$];

  // Result and band that the bench state gives for one operation
  typedef struct {
    bit                    ref_valid;
    logic [PriceWidth-1:0] ref_price;
    bit                    defined;
    logic [VarWidth-1:0]   variance;
    band_rec_t             band;
  } expected_t;

  // Bench merge and sweep
  typedef struct {
    longint                u;
    bit                    update;
    bit                    trade;
    bit                    status;
    logic [InstrWidth-1:0] instrument;
    logic [PriceWidth-1:0] ref_price;
    md_status_t            fields;
    class_rec_t            params;
    expected_t             expected;
  } operation_t;

  typedef struct {
    longint                due;
    logic [InstrWidth-1:0] instrument;
    band_rec_t             band;
  } band_expected_t;

  operation_t                    merge_pending         [$];
  operation_t                    ops_in_flight         [$];
  band_expected_t                bands_due             [$];
  longint                        last_merge;
  int unsigned                   sweep_remaining;
  int unsigned                   sweep_position;

  // Per-lane receive state
  logic           [MsgWidth-1:0] rx_beats              [M];
  int                            rx_count              [M];
  bit                            rx_keep_ok            [M];
  int                            gap_left              [M];
  int                            beat_index            [M];
  bit                            lane_busy             [M];

  // Counts
  int unsigned                   applied_seen;
  int unsigned                   malformed_seen;
  int unsigned                   malformed_sent;
  int unsigned                   updates_sent;
  int unsigned                   band_writes;
  int unsigned                   trades_logged;
  int unsigned                   statuses_seen;
  int unsigned                   statuses_sent;
  int unsigned                   status_malformed_seen;
  int unsigned                   status_malformed_sent;

  // Trades are logged until the first reset in traffic, so every logged series starts from zero
  bit                            logging;

  // The C model takes no status messages, so the status phase is scored by the bench state alone
  bit                            model_on;

  // Plan operation of the last cycle, whose class record comes one cycle after it
  bit                            class_due;
  class_rec_t                    class_expected;

  // Market-data message checks
  function automatic bit well_formed(input logic [MsgWidth-1:0] beats, input int nbeats,
                                     input bit keep_ok);
    logic [7:0] mtype;
    int unsigned instrument;
    logic [31:0] bid;
    logic [31:0] ask;
    int unsigned state;
    int unsigned extension;
    logic [31:0] auction_price;
    mtype = beats[7:0];
    instrument = int'(beats[63:48]);
    bid = beats[95:64];
    ask = beats[127:96];
    state = int'(beats[11:8]);
    extension = int'(beats[15:12]);
    auction_price = beats[47:16];
    if (nbeats != 4 || !keep_ok) return 0;
    if (mtype != MD_TRADE && mtype != MD_QUOTE && mtype != MD_STATUS) return 0;
    if (instrument >= N) return 0;
    if (mtype == MD_TRADE) return bid != 0;
    if (mtype == MD_STATUS) begin
      if (state < 1 || state > 4 || extension > ExtMax) return 0;
      if (state == 3) return auction_price != 0;
      if (state == 2) return ask != 0 && bid <= ask;
      return 1;
    end
    return bid != 0 && ask != 0 && bid <= ask;
  endfunction

  // Bench volatility state, from the rules of the specification
  typedef struct {
    bit     last_valid;
    longint last;
    bit     ref_valid;
    longint ref_price;
    int     count;
    int     kw;
    bit     weighted;
    longint moment1;
    longint moment2;
    bit     gap;
  } vol_state_t;

  vol_state_t vol_state[N];

  function automatic longint sign_extend(input longint value, input int width);
    return (value <<< (64 - width)) >>> (64 - width);
  endfunction

  function automatic longint unsigned integer_sqrt(input longint unsigned value);
    longint unsigned root;
    root = 0;
    for (int bit_index = SigmaWidth - 1; bit_index >= 0; bit_index--) begin
      longint unsigned trial;
      trial = root | (64'd1 << bit_index);
      if (trial * trial <= value) root = trial;
    end
    return root;
  endfunction

  // Apply a trade at price p to the state
  function automatic void apply_trade(inout vol_state_t state, input longint price, input int k);
    longint delta;
    if (state.gap) begin
      state.last = price;
    end else if (!state.last_valid) begin
      state.last       = price;
      state.last_valid = 1;
    end else begin
      delta = price - state.last;
      if (delta > 32767) delta = 32767;
      if (delta < -32768) delta = -32768;
      state.last = price;
      if (!state.weighted) begin
        if (state.count == 0) state.kw = k;
        state.count++;
        state.moment1 += delta;
        state.moment2 += delta * delta;
        if (state.count == (1 << state.kw)) begin
          state.moment1  = state.moment1 <<< (16 - state.kw);
          state.moment2  = state.moment2 <<< (16 - state.kw);
          state.weighted = 1;
        end
      end else begin
        state.moment1 = state.moment1 - (state.moment1 >>> k) + (delta <<< (16 - k));
        state.moment2 = state.moment2 - (state.moment2 >>> k) + ((delta * delta) <<< (16 - k));
      end
      state.moment1 = sign_extend(state.moment1, Moment1Width);
      state.moment2 = state.moment2 & ((64'd1 << Moment2Width) - 1);
    end
    state.ref_price = price;
    state.ref_valid = 1;
  endfunction

  // Result and band of a state under a class record
  function automatic expected_t expected_from(input vol_state_t state, input class_rec_t params);
    expected_t               expected;
    logic signed     [127:0] mean;
    logic signed     [127:0] mean_square;
    logic signed     [127:0] variance;
    longint unsigned         sigma;
    longint unsigned         width;
    longint                  low;
    longint                  high;
    expected.ref_valid = state.ref_valid;
    expected.ref_price = 32'(state.ref_price);
    expected.defined   = state.weighted || state.count >= 2;
    if (state.weighted) begin
      mean        = 128'(signed'(state.moment1));
      mean_square = 128'(signed'(state.moment2));
    end else begin
      logic signed [127:0] recip;
      recip       = (state.count == 0) ? 0 : 128'((64'd1 << RecipShift) / longint'(state.count));
      mean        = (128'(signed'(state.moment1)) * recip) >>> 8;
      mean_square = (128'(signed'(state.moment2)) * recip) >>> 8;
    end
    variance = mean_square - ((mean * mean) >>> 16);
    if (variance < 0) variance = 0;
    expected.variance = VarWidth'(variance);

    sigma = integer_sqrt(64'(expected.variance));
    width = (sigma * 64'(params.factor)) >> 16;
    if (width < 64'(params.min_width)) width = 64'(params.min_width);
    if (!expected.defined || width > 64'(params.max_width)) width = 64'(params.max_width);
    low = state.ref_price - longint'(width);
    high = state.ref_price + longint'(width);
    expected.band.valid = state.ref_valid;
    expected.band.low = (low < 0) ? '0 : 32'(low);
    expected.band.high = (high > 64'hFFFF_FFFF) ? '1 : 32'(high);
    if (!state.ref_valid) begin
      expected.band.low  = '0;
      expected.band.high = '0;
    end
    return expected;
  endfunction

  // Apply one merged operation in merge order and form its expected result
  function automatic expected_t apply_operation(input operation_t op);
    vol_state_t state;
    int         index;
    index = int'(op.instrument);
    state = vol_state[index];
    if (op.status) begin
      if (op.fields.state == PLAN_AUCTION || op.fields.state == PLAN_HALTED) begin
        state.gap        = 1;
        state.last_valid = 0;
      end else begin
        state.gap = 0;
      end
    end else if (op.trade) begin
      apply_trade(state, longint'(op.ref_price), int'(clamp_k(op.params.k)));
    end else if (op.update) begin
      state.ref_price = longint'(op.ref_price);
      state.ref_valid = 1;
    end
    vol_state[index] = state;
    return expected_from(state, op.params);
  endfunction

  task automatic fail(input string text);
    $error("%s: %s (cycle %0d)", NAME, text, cycle);
    errors++;
  endtask

  // Drive lanes, collect transfers and feed the model
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int lane = 0; lane < M; lane++) begin
        rx_count[lane]   = 0;
        rx_keep_ok[lane] = 1;
        rx_beats[lane]   = '0;
      end
    end else begin
      for (int lane = 0; lane < M; lane++) begin
        bit dropped;
        bit status_dropped;
        dropped = 0;
        status_dropped = 0;
        if (tvalid[lane] && tready[lane]) begin
          if (rx_count[lane] < MsgBeats) begin
            rx_beats[lane][rx_count[lane]*64+:64] = tdata[lane];
          end
          rx_count[lane]++;
          rx_keep_ok[lane] = rx_keep_ok[lane] && (tkeep[lane] == 8'hFF);
          if (tlast[lane]) begin
            if (model_on) begin
              mrg_model_md(lane, cycle, rx_beats[lane], rx_count[lane], int'(rx_keep_ok[lane]));
            end
            if (well_formed(rx_beats[lane], rx_count[lane], rx_keep_ok[lane])) begin
              operation_t op;
              op.u = cycle + longint'(MdMergeEntry);
              if (op.u <= last_merge) begin
                op.u = last_merge + 1;
              end
              last_merge = op.u;
              op.update = 1;
              op.trade = rx_beats[lane][7:0] == MD_TRADE;
              op.status = rx_beats[lane][7:0] == MD_STATUS;
              op.instrument = rx_beats[lane][63:48];
              if (op.status) begin
                op.ref_price = '0;
                statuses_sent++;
              end else if (op.trade) begin
                op.ref_price = rx_beats[lane][95:64];
              end else begin
                op.ref_price = 32'((33'(rx_beats[lane][95:64]) + 33'(rx_beats[lane][127:96])) >> 1);
              end
              op.fields.state = plan_state_e'(rx_beats[lane][10:8]);
              op.fields.extension = rx_beats[lane][14:12];
              op.fields.auction_price = rx_beats[lane][47:16];
              op.fields.low = rx_beats[lane][95:64];
              op.fields.high = rx_beats[lane][127:96];
              merge_pending.push_back(op);
              updates_sent++;
            end else begin
              dropped = 1;
              status_dropped = rx_beats[lane][7:0] == MD_STATUS;
              malformed_sent++;
              status_malformed_sent += status_dropped;
            end
            rx_count[lane]   = 0;
            rx_keep_ok[lane] = 1;
            rx_beats[lane]   = '0;
          end
        end

        // Malformed strobes in the cycle of tlast
        if (cnt_malformed[lane] !== dropped || cnt_status_malformed[lane] !== status_dropped) begin
          fail($sformatf(
               "lane %0d malformed strobes %b %b, expected %b %b",
               lane,
               cnt_malformed[lane],
               cnt_status_malformed[lane],
               dropped,
               status_dropped
               ));
        end
      end
      if (model_on) begin
        mrg_model_advance(cycle);
      end
    end
  end

  // Present the next beat of each lane
  always @(posedge clk) begin
    for (int lane = 0; lane < M; lane++) begin
      bit advance;
      advance = !tvalid[lane] || tready[lane];
      if (!rst_n) begin
        tvalid[lane] <= 1'b0;
        tlast[lane]  <= 1'b0;
        lane_busy[lane]  = 0;
        gap_left[lane]   = 0;
        beat_index[lane] = 0;
      end else if (advance) begin
        // Finish the beat just taken
        if (tvalid[lane] && tready[lane]) begin
          beat_index[lane]++;
          if (beat_index[lane] == lane_queue[lane][0].nbeats) begin
            void'(lane_queue[lane].pop_front());
            beat_index[lane] = 0;
            lane_busy[lane]  = 0;
          end
        end

        // Start the next message after its gap
        if (!lane_busy[lane] && lane_queue[lane].size() != 0) begin
          lane_busy[lane] = 1;
          gap_left[lane]  = lane_queue[lane][0].gap;
        end

        if (lane_busy[lane] && gap_left[lane] == 0) begin
          tvalid[lane] <= 1'b1;
          tdata[lane]  <= lane_queue[lane][0].beat[beat_index[lane]];
          tkeep[lane]  <= lane_queue[lane][0].keep[beat_index[lane]];
          tlast[lane]  <= beat_index[lane] == lane_queue[lane][0].nbeats - 1;
        end else begin
          if (lane_busy[lane]) begin
            gap_left[lane]--;
          end
          tvalid[lane] <= 1'b0;
          tdata[lane]  <= 'x;
          tkeep[lane]  <= 'x;
          tlast[lane]  <= 1'bx;
        end
      end
    end
  end

  // Configuration commits and the bench class copies, after the operation of the cycle
  task automatic run_commits();
    class_tab_prev <= class_tab;
    sweep_trigger  <= 1'b0;

    // Commit in this cycle, W
    if (commit_queue.size() != 0 && cycle >= next_commit && init_done_in) begin
      pending_commit_t pending;
      pending.commit = commit_queue.pop_front();
      if (!model_on) begin
        pending.due = cycle + (pending.commit.is_class ? 1 : 2);
        if (pending.commit.is_class) pending_class_tab.push_back(pending);
        else pending_class_of.push_back(pending);
      end else if (pending.commit.is_class) begin
        mrg_model_write(cycle, AddrClsIndex, pending.commit.index);
        mrg_model_write(cycle, AddrClsK, int'(pending.commit.rec.k));
        mrg_model_write(cycle, AddrClsFactor, int'(pending.commit.rec.factor));
        mrg_model_write(cycle, AddrClsMinWidth, int'(pending.commit.rec.min_width));
        mrg_model_write(cycle, AddrClsMaxWidth, int'(pending.commit.rec.max_width));
        mrg_model_write(cycle, AddrClsCommit, 0);
        pending.due = cycle + 1;
        pending_class_tab.push_back(pending);
      end else begin
        mrg_model_write(cycle, AddrInsIndex, pending.commit.index);
        mrg_model_write(cycle, AddrInsFlags, 1 | (pending.commit.iclass << 4));
        mrg_model_write(cycle, AddrInsCommit, 0);
        pending.due = cycle + 2;
        pending_class_of.push_back(pending);
      end
      sweep_load.push_back(cycle + 2);
      sweep_trigger <= 1'b1;
      next_commit = cycle + 3;
    end

    // Class record new from W + 2
    while (pending_class_tab.size() != 0 && pending_class_tab[0].due == cycle) begin
      pending_commit_t pending;
      pending = pending_class_tab.pop_front();
      class_tab[pending.commit.index] <= pending.commit.rec;
    end

    // Instrument class seen by reads from W + 3
    while (pending_class_of.size() != 0 && pending_class_of[0].due == cycle) begin
      pending_commit_t pending;
      pending = pending_class_of.pop_front();
      class_of[pending.commit.index] = ClassWidth'(pending.commit.iclass);
    end
  endtask

  // Bench merge, sweep and configuration, checked against the merge-cycle outputs
  always @(posedge clk) begin
    if (!rst_n) begin
      merge_pending.delete();
      ops_in_flight.delete();
      bands_due.delete();
      class_due = 0;
      sweep_remaining = 0;
      sweep_position = 0;
      last_merge = -100;
      class_tab <= '0;
      class_tab_prev <= '0;
      sweep_trigger <= 1'b0;
      cls_rd_class <= '0;
      for (int index = 0; index < N; index++) begin
        class_of[index] = '0;
      end
      pending_class_tab.delete();
      pending_class_of.delete();
      sweep_load.delete();
      commit_queue.delete();
      next_commit = 0;
    end else begin
      operation_t op;
      bit have_op;
      have_op = 0;

      // Answer the class read of this cycle
      if (cls_rd_valid) begin
        cls_rd_class <= class_of[IndexWidth'(cls_rd_instrument)];
      end else begin
        cls_rd_class <= 'x;
      end

      if (sweep_busy !== (sweep_remaining != 0)) begin
        fail($sformatf("sweep busy %b, expected remaining %0d", sweep_busy, sweep_remaining));
      end

      if (merge_pending.size() != 0 && merge_pending[0].u == cycle) begin
        op = merge_pending.pop_front();
        have_op = 1;
      end else if (sweep_remaining != 0) begin
        op.u = cycle;
        op.update = 0;
        op.trade = 0;
        op.status = 0;
        op.instrument = InstrWidth'(sweep_position);
        op.ref_price = '0;
        op.fields = '0;
        have_op = 1;
        sweep_position = (sweep_position + 1) % N;
        sweep_remaining--;
      end
      if (merge_pending.size() != 0 && merge_pending[0].u <= cycle) begin
        fail("bench merge fell behind");
      end

      if (cnt_applied !== (have_op && op.update)) begin
        fail($sformatf("applied pulse %b, expected %b", cnt_applied, have_op && op.update));
      end
      if (cls_rd_valid !== have_op) begin
        fail($sformatf("operation valid %b, expected %b", cls_rd_valid, have_op));
      end else if (have_op && cls_rd_instrument !== op.instrument) begin
        fail($sformatf("operation on %0d, expected %0d", cls_rd_instrument, op.instrument));
      end
      if (cnt_status !== (have_op && op.status)) begin
        fail($sformatf("status pulse %b, expected %b", cnt_status, have_op && op.status));
      end

      // Plan operation in the merge cycle and its class record one cycle later
      if (luld_op_valid !== have_op) begin
        fail($sformatf("plan operation valid %b, expected %b", luld_op_valid, have_op));
      end else if (have_op) begin
        if (luld_op.instrument !== op.instrument || luld_op.status !== op.status ||
            luld_op.reband !== !op.update) begin
          fail($sformatf(
               "plan operation %0d status %b reband %b, expected %0d %b %b",
               luld_op.instrument,
               luld_op.status,
               luld_op.reband,
               op.instrument,
               op.status,
               !op.update
               ));
        end else if (op.status && luld_op.fields !== op.fields) begin
          fail($sformatf("status fields %p, expected %p", luld_op.fields, op.fields));
        end
      end
      if (class_due && luld_class !== class_expected) begin
        fail($sformatf("plan class %h, expected %h", luld_class, class_expected));
      end
      class_due = have_op;

      // Statuses leave no result and no band
      if (have_op) begin
        band_expected_t band;
        op.params = class_tab_prev[class_of[IndexWidth'(op.instrument)]];
        op.expected = apply_operation(op);
        class_expected = op.params;
        if (!op.status) begin
          ops_in_flight.push_back(op);
          band.due = op.u + longint'(MdVisible);
          band.instrument = op.instrument;
          band.band = op.expected.band;
          bands_due.push_back(band);
        end
      end

      // Count loaded at the start of W + 3
      while (sweep_load.size() != 0 && sweep_load[0] == cycle) begin
        void'(sweep_load.pop_front());
        sweep_remaining = N;
      end

      applied_seen += cnt_applied;
      malformed_seen += $countones(cnt_malformed);
      statuses_seen += cnt_status;
      status_malformed_seen += $countones(cnt_status_malformed);

      if (tready !== {M{ready_expected}}) begin
        fail("tready differs from the initialization state");
      end

      run_commits();
    end
  end

  // Results in U + 12, logged for the NumPy check
  always @(posedge clk) begin
    if (rst_n && res_valid) begin
      if (ops_in_flight.size() == 0) begin
        fail("result with no operation");
      end else begin
        operation_t op;
        op = ops_in_flight.pop_front();
        checks++;
        if (cycle != op.u + longint'(VolResultOffset)) begin
          fail($sformatf("result in cycle %0d for merge cycle %0d", cycle, op.u));
        end
        if (res.instrument !== op.instrument) begin
          fail($sformatf("result for instrument %0d, expected %0d", res.instrument, op.instrument));
        end
        if (res.params !== op.params) begin
          fail($sformatf("class parameters %h, expected %h", res.params, op.params));
        end
        if (op.update && (res.ref_valid !== 1'b1 || res.ref_price !== op.ref_price)) begin
          fail($sformatf("reference %0d, expected %0d", res.ref_price, op.ref_price));
        end
        if (res.ref_valid !== op.expected.ref_valid ||
            (op.expected.ref_valid && res.ref_price !== op.expected.ref_price)) begin
          fail($sformatf(
               "reference %b %0d of %0d, bench %b %0d",
               res.ref_valid,
               res.ref_price,
               op.instrument,
               op.expected.ref_valid,
               op.expected.ref_price
               ));
        end
        if (res.var_defined !== op.expected.defined ||
            (op.expected.defined && res.variance !== op.expected.variance)) begin
          fail($sformatf(
               "variance %b %0d of %0d, bench %b %0d",
               res.var_defined,
               res.variance,
               op.instrument,
               op.expected.defined,
               op.expected.variance
               ));
        end
        if (op.trade) begin
          trades_logged++;
          if (csv != 0 && logging) begin
            $fdisplay(csv, "%0d,%0d,%0d,%0d", res.instrument, clamp_k(res.params.k), res.ref_price,
                      res.variance);
          end
        end
      end
    end
  end

  // Band writes against the bench state, and a write due from it that never came
  always @(posedge clk) begin
    if (rst_n && band_wr_valid) begin
      band_expected_t band;
      band_writes++;
      checks++;
      if (bands_due.size() == 0) begin
        fail($sformatf("band write for %0d with no operation", band_wr.instrument));
      end else begin
        band = bands_due.pop_front();
        if (cycle != band.due || band_wr.instrument !== band.instrument ||
            band_wr.band !== band.band) begin
          fail($sformatf(
               "band write %0d %p in cycle %0d, bench %0d %p in cycle %0d",
               band_wr.instrument,
               band_wr.band,
               cycle,
               band.instrument,
               band.band,
               band.due
               ));
        end
      end
    end else if (rst_n && bands_due.size() != 0 && bands_due[0].due <= cycle) begin
      fail($sformatf(
           "band write for %0d due in cycle %0d never came",
           bands_due[0].instrument,
           bands_due[0].due
           ));
      void'(bands_due.pop_front());
    end
  end

  // Band writes against the model
  always @(posedge clk) begin
    if (rst_n && band_wr_valid && model_on) begin
      int     instrument;
      int     valid;
      int     low;
      int     high;
      longint due;
      string  seen;
      checks++;
      if (mrg_model_band_write(instrument, valid, low, high, due) == 0) begin
        fail($sformatf("band write for instrument %0d not in the model", band_wr.instrument));
      end else begin
        if (cycle != due) begin
          fail($sformatf("band of %0d in cycle %0d, model %0d", instrument, cycle, due));
        end
        if (int'(band_wr.instrument) != instrument || band_wr.band.valid !== valid[0]) begin
          seen = $sformatf("%0d valid %b", band_wr.instrument, band_wr.band.valid);
          fail($sformatf("band write %s, model %0d valid %0d", seen, instrument, valid));
        end else if (valid != 0 && (band_wr.band.low !== low || band_wr.band.high !== high)) begin
          seen = $sformatf("[%0d, %0d]", band_wr.band.low, band_wr.band.high);
          fail($sformatf(
               "band of %0d is %s, model [%0d, %0d]", instrument, seen, 32'(low), 32'(high)));
        end
      end
    end
  end

  // Stimulus helpers
  function automatic message_t md_message(input logic [7:0] mtype, input int instrument,
                                          input logic [31:0] bid, input logic [31:0] ask,
                                          input int gap);
    message_t message;
    message.nbeats = MsgBeats;
    message.gap = gap;
    for (int index = 0; index < MaxBeats; index++) begin
      message.beat[index] = rng.next64();
      message.keep[index] = 8'hFF;
    end
    message.beat[0][7:0] = mtype;
    message.beat[0][63:48] = 16'(instrument);
    message.beat[1] = {ask, bid};
    return message;
  endfunction

  task automatic send_trade(input int lane, input int instrument, input logic [31:0] price,
                            input int gap = 0);
    lane_queue[lane].push_back(md_message(MD_TRADE, instrument, price, rng.next32(), gap));
  endtask

  task automatic send_quote(input int lane, input int instrument, input logic [31:0] bid,
                            input logic [31:0] ask, input int gap = 0);
    lane_queue[lane].push_back(md_message(MD_QUOTE, instrument, bid, ask, gap));
  endtask

  // One malformed message of a random kind
  task automatic send_malformed(input int lane, input int gap = 0);
    message_t message;
    int kind;
    message = md_message(MD_TRADE, rng.range(N - 1), 32'd1000, 32'd2000, gap);
    kind = rng.range(8);
    case (kind)
      0: message.nbeats = rng.range(3, 1);
      1: message.nbeats = rng.range(MaxBeats, 5);
      2: begin
        int unsigned beat = rng.range(3);
        message.keep[beat] = 8'(~(8'd1 << rng.range(7)));
      end
      3: message.beat[0][7:0] = 8'(rng.range(255, 51));
      4: message.beat[0][63:48] = 16'(rng.range(65535, N));
      5: message.beat[1][31:0] = '0;
      6: begin
        message.beat[0][7:0]  = MD_QUOTE;
        message.beat[1][31:0] = '0;
      end
      7: begin
        message.beat[0][7:0]   = MD_QUOTE;
        message.beat[1][63:32] = '0;
      end
      default: begin
        message.beat[0][7:0] = MD_QUOTE;
        message.beat[1] = {32'd999, 32'd1000};
      end
    endcase
    lane_queue[lane].push_back(message);
  endtask

  // Status message, with the fields that its state does not use left random
  function automatic message_t status_message(input int instrument, input plan_state_e state,
                                              input int extension, input logic [31:0] auction_price,
                                              input logic [31:0] low, input logic [31:0] high,
                                              input int gap);
    message_t message;
    message = md_message(MD_STATUS, instrument, low, high, gap);
    message.beat[0][11:8] = 4'(state);
    message.beat[0][15:12] = 4'(extension);
    message.beat[0][47:16] = auction_price;
    return message;
  endfunction

  task automatic send_status(input int lane, input int instrument, input plan_state_e state,
                             input int gap = 0);
    logic [31:0] price;
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] auction_price;
    if (!price_of.exists(instrument)) begin
      price_of[instrument] = 64'(rng.range(5000000, 100000));
    end
    price = 32'(price_of[instrument]);
    low = rng.next32();
    high = rng.next32();
    auction_price = rng.next32();
    case (state)
      PLAN_CONTINUOUS: begin
        low  = price - 32'(rng.range(price / 10));
        high = price + 32'(rng.range(price / 10));
        if (rng.range(9) == 0) low = '0;
        if (rng.range(9) == 0) low = high;
      end
      PLAN_AUCTION: auction_price = price;
      default: ;
    endcase
    if (state != PLAN_AUCTION && rng.range(3) == 0) auction_price = '0;
    if (state != PLAN_CONTINUOUS && rng.range(3) == 0) high = '0;
    lane_queue[lane].push_back(
        status_message(instrument, state, rng.range(ExtMax), auction_price, low, high, gap));
  endtask

  function automatic plan_state_e random_state();
    return plan_state_e'(rng.range(int'(PLAN_HALTED), int'(PLAN_NONE)));
  endfunction

  // One malformed status of a random kind
  task automatic send_status_malformed(input int lane, input int gap = 0);
    message_t message;
    int kind;
    message = status_message(rng.range(N - 1), random_state(), rng.range(ExtMax), 32'd1000, 32'd900,
                             32'd1100, gap);
    kind = rng.range(9);
    case (kind)
      0: message.beat[0][11:8] = '0;
      1: message.beat[0][11:8] = 4'(rng.range(15, 5));
      2: message.beat[0][15:12] = 4'(rng.range(15, ExtMax + 1));
      3: begin
        message.beat[0][11:8]  = 4'(PLAN_AUCTION);
        message.beat[0][47:16] = '0;
      end
      4: begin
        message.beat[0][11:8]  = 4'(PLAN_CONTINUOUS);
        message.beat[1][63:32] = '0;
      end
      5: begin
        message.beat[0][11:8] = 4'(PLAN_CONTINUOUS);
        message.beat[1] = {32'd1000, 32'd1001};
      end
      6: message.nbeats = rng.range(3, 1);
      7: message.nbeats = rng.range(MaxBeats, 5);
      8: message.keep[rng.range(3)] = 8'(~(8'd1 << rng.range(7)));
      default: message.beat[0][63:48] = 16'(rng.range(65535, N));
    endcase
    lane_queue[lane].push_back(message);
  endtask

  task automatic commit_class(input int index, input int k, input int factor, input int min_width,
                              input int max_width);
    commit_t commit;
    commit.is_class = 1;
    commit.index = index;
    commit.rec.k = KWidth'(k);
    commit.rec.factor = FactorWidth'(factor);
    commit.rec.min_width = WidthWidth'(min_width);
    commit.rec.max_width = WidthWidth'(max_width);
    commit.rec.auc_fraction = FractionWidth'(auction_rng.next32());
    commit.rec.auc_step = FractionWidth'(auction_rng.next32());
    commit.rec.auc_min = PriceWidth'(auction_rng.range(500));
    commit.iclass = 0;
    commit_queue.push_back(commit);
  endtask

  task automatic commit_instrument(input int index, input int iclass);
    commit_t commit;
    commit.is_class = 0;
    commit.index = index;
    commit.rec = '0;
    commit.iclass = iclass;
    commit_queue.push_back(commit);
  endtask

  function automatic bit lanes_idle();
    for (int lane = 0; lane < M; lane++) begin
      if (lane_queue[lane].size() != 0 || tvalid[lane]) return 0;
    end
    return commit_queue.size() == 0;
  endfunction

  task automatic wait_lanes();
    while (!lanes_idle()) @(posedge clk);
  endtask

  task automatic wait_quiet();
    wait_lanes();
    while (sweep_busy || ops_in_flight.size() != 0 || bands_due.size() != 0) @(posedge clk);
    repeat (MdVisible + 8) @(posedge clk);
  endtask

  // Price series per instrument
  longint unsigned price_of[int];

  function automatic logic [31:0] next_price(input int instrument, input int step,
                                             input int jump_percent);
    longint signed price;
    longint signed move;
    if (!price_of.exists(instrument)) begin
      price_of[instrument] = 64'(rng.range(5000000, 100000));
    end
    price = longint'(price_of[instrument]);
    move  = longint'(rng.range(2 * step)) - longint'(step);
    if (rng.range(99) < jump_percent) begin
      move = longint'(rng.range(200000, 30000));
      if (rng.range(1) != 0) move = -move;
    end
    price += move;
    if (price < 1) price = 1 + longint'(rng.range(50));
    if (price > 64'hFFFF_FFFF) price = 64'hFFFF_FFFF - longint'(rng.range(50));
    price_of[instrument] = 64'(price);
    return 32'(price);
  endfunction

  task automatic send_quote_near(input int lane, input int instrument, input int gap = 0);
    logic [31:0] mid;
    logic [31:0] spread;
    if (!price_of.exists(instrument)) begin
      price_of[instrument] = 64'(rng.range(5000000, 100000));
    end
    mid = 32'(price_of[instrument]);
    spread = 32'(rng.range(20));
    if (mid <= spread) mid = spread + 1;
    if (mid > 32'hFFFF_FFFF - spread) mid = 32'hFFFF_FFFF - spread;
    send_quote(lane, instrument, mid - spread, mid + spread + 32'(rng.range(1)), gap);
  endtask

  // Instruments of the scenario
  int hot[$];
  int warm[KMax+1];
  int high_instrument;
  int low_instrument;
  int trades_on[int];

  function automatic int random_gap();
    int draw;
    draw = rng.range(99);
    if (draw < 70) return 0;
    if (draw < 90) return rng.range(3, 1);
    return rng.range(12, 4);
  endfunction

  task automatic send_mixed(input int lane);
    int draw;
    int instrument;
    int needed;
    draw = rng.range(99);

    // Favour warm-up instruments still short of their transition
    instrument = -1;
    needed = 0;
    for (int k = KMin; k <= KMax; k++) begin
      int remaining;
      remaining = (1 << k) + 40 - (trades_on.exists(warm[k]) ? trades_on[warm[k]] : 0);
      if (remaining > needed) begin
        needed = remaining;
        instrument = warm[k];
      end
    end

    if (draw < 55 && instrument >= 0) begin
      send_trade(lane, instrument, next_price(instrument, 60, 1), random_gap());
      trades_on[instrument] = trades_on.exists(instrument) ? trades_on[instrument] + 1 : 1;
    end else if (draw < 80) begin
      instrument = hot[rng.range(hot.size()-1)];
      send_trade(lane, instrument, next_price(instrument, 200, 3), random_gap());
      trades_on[instrument] = trades_on.exists(instrument) ? trades_on[instrument] + 1 : 1;
    end else if (draw < 92) begin
      instrument = hot[rng.range(hot.size()-1)];
      send_quote_near(lane, instrument, random_gap());
    end else begin
      send_malformed(lane, random_gap());
    end
  endtask

  // Both lanes on one instrument, lane 1 offset by skew cycles
  task automatic send_burst(input int instrument, input int count, input int skew);
    wait_lanes();
    for (int index = 0; index < count; index++) begin
      for (int lane = 0; lane < M; lane++) begin
        int gap;
        gap = (index == 0 && lane == 1) ? skew : 0;
        if (rng.range(3) == 0) begin
          send_quote_near(lane, instrument, gap);
        end else begin
          send_trade(lane, instrument, next_price(instrument, 300, 5), gap);
        end
      end
    end
  endtask

  // Reset, then check the clearing time
  task automatic apply_reset();
    longint released;
    rst_n = 1'b0;
    mrg_model_init(BUILD);
    applied_seen          = 0;
    malformed_seen        = 0;
    malformed_sent        = 0;
    updates_sent          = 0;
    statuses_seen         = 0;
    statuses_sent         = 0;
    status_malformed_seen = 0;
    status_malformed_sent = 0;
    for (int lane = 0; lane < M; lane++) begin
      lane_queue[lane].delete();
    end
    for (int index = 0; index < N; index++) begin
      vol_state[index] = '{default: 0};
    end
    price_of.delete();
    trades_on.delete();
    repeat (3) @(posedge clk);
    #0.3 rst_n = 1'b1;
    released = cycle;
    while (!init_done) @(posedge clk);
    if (cycle - released > longint'(N) + 64) begin
      fail($sformatf("initialization took %0d cycles", cycle - released));
    end
    $display("%s: initialized in %0d cycles", NAME, cycle - released);
    while (!init_done_in) @(posedge clk);
  endtask

  // Model counters once quiet
  task automatic check_counters();
    if (model_on && longint'(applied_seen) != mrg_model_counter(6)) begin
      fail($sformatf("applied %0d, model %0d", applied_seen, mrg_model_counter(6)));
    end
    if (model_on && longint'(malformed_seen) != mrg_model_counter(7)) begin
      fail($sformatf("malformed %0d, model %0d", malformed_seen, mrg_model_counter(7)));
    end
    if (statuses_seen != statuses_sent) begin
      fail($sformatf("statuses %0d, bench %0d", statuses_seen, statuses_sent));
    end
    if (status_malformed_seen != status_malformed_sent) begin
      fail($sformatf(
           "malformed statuses %0d, bench %0d", status_malformed_seen, status_malformed_sent));
    end
    if (malformed_seen != malformed_sent) begin
      fail($sformatf("malformed %0d, bench %0d", malformed_seen, malformed_sent));
    end
    if (applied_seen != updates_sent) begin
      fail($sformatf("applied %0d, bench %0d", applied_seen, updates_sent));
    end
    if (model_on) begin
      int     instrument;
      int     valid;
      int     low;
      int     high;
      longint due;
      if (mrg_model_band_write(instrument, valid, low, high, due) != 0) begin
        fail($sformatf("model band write for %0d in cycle %0d never came", instrument, due));
      end
    end
  endtask

  task automatic report(input string phase);
    $display("%s: %s done at cycle %0d, %0d band writes, %0d trades, %0d errors", NAME, phase,
             cycle, band_writes, trades_logged, errors);
  endtask

  // Scenario
  task automatic run();
    int messages;

    messages = (M == 1) ? 4800 : 2800;
    apply_reset();

    // Classes: raw K from 0 to 15, one with minimum above maximum, one very wide
    for (int index = 0; index < CFG.classes; index++) begin
      int factor = rng.range('h600, 'h080);
      int min_width = rng.range(20);
      commit_class(index, index, factor, min_width, rng.range(8000, 300));
    end
    commit_class(3, 3, 'h200, 500, 100);
    commit_class(13, 13, 'h100, 6000, 9000);
    commit_class(14, 14, 'hFFF, 1 << 23, (1 << WidthWidth) - 1);

    // Warm-up instruments, one per effective k, and the saturation cases
    for (int k = KMin; k <= KMax; k++) begin
      warm[k] = 16 * k + 3;
      commit_instrument(warm[k], k);
    end
    hot = '{0, 1, 2, 5, N - 1, N - 2, 100, 101};
    foreach (hot[index]) begin
      commit_instrument(hot[index], hot[index] % CFG.classes);
    end
    high_instrument = N - 3;
    low_instrument  = N - 4;
    commit_instrument(high_instrument, 14);
    commit_instrument(low_instrument, 13);
    price_of[high_instrument] = 64'hFFFF_FFFF - 40000;
    price_of[low_instrument]  = 64'd300;
    hot.push_back(high_instrument);
    hot.push_back(low_instrument);
    wait_lanes();
    report("configuration");

    // First trade after reset on every hot instrument, then a quote
    foreach (hot[index]) begin
      send_trade(index % M, hot[index], next_price(hot[index], 10, 0));
    end
    foreach (hot[index]) begin
      send_quote_near(index % M, hot[index]);
    end
    wait_lanes();
    report("first trades");

    // Saturating gaps, both directions
    for (int index = 0; index < 6; index++) begin
      send_trade(0, 5, (index % 2 != 0) ? 32'd4000000 : 32'd100, rng.range(2));
    end
    wait_lanes();
    report("saturating gaps");

    // Mixed traffic with K changes in the middle of the warm-up and after the transition
    for (int index = 0; index < messages; index++) begin
      for (int lane = 0; lane < M; lane++) begin
        send_mixed(lane);
      end
      if (index == messages / 5) begin
        commit_class(KMax, 6, 'h180, 2, 4000);
      end
      if (index == messages / 3) begin
        commit_class(5, 9, 'h200, 1, 5000);
        commit_instrument(warm[KMin], 12);
      end
      if (index == messages / 2) begin
        commit_class(7, 15, 'h300, 0, 7000);
      end

      // Class 0 holds most instruments, so the running sweep meets its commits at once
      if (index % (messages / 8) == messages / 16) begin
        int k = rng.range(15);
        int factor = rng.range('h500, 'h080);
        int min_width = rng.range(10);
        commit_class(0, k, factor, min_width, rng.range(9000, 500));
      end
      while (lane_queue[0].size() > 8) @(posedge clk);
    end
    wait_lanes();
    for (int k = KMin; k <= KMax; k++) begin
      if (trades_on[warm[k]] < (1 << k) + 1) begin
        fail($sformatf("k %0d instrument had only %0d trades", k, trades_on[warm[k]]));
      end
    end
    report("mixed traffic");

    // Same instrument on every lane, at every lane skew
    for (int skew = 0; skew < MsgBeats; skew++) begin
      send_burst(hot[skew%hot.size()], 40, skew);
    end
    wait_lanes();
    report("bursts");

    // Market data just ahead of a running sweep, so both meet on one instrument
    wait_quiet();
    commit_class(0, 4, 'h280, 3, 3000);
    for (int index = 0; index < 600; index++) begin
      if (index % 150 == 75) begin
        commit_class(0, 4 + index / 150, 'h180 + index, 2, 4000 - index);
      end
      for (int lane = 0; lane < M; lane++) begin
        if (lane_queue[lane].size() == 0) begin
          int instrument;
          instrument = int'((sweep_position + 4 + rng.range(6)) % N);
          if (rng.range(4) == 0) begin
            send_quote_near(lane, instrument);
          end else begin
            send_trade(lane, instrument, next_price(instrument, 100, 2));
          end
        end
      end
      @(posedge clk);
    end
    wait_lanes();
    report("sweep under traffic");

    // Class width cut with no market data, then a full sweep
    wait_quiet();
    commit_class(1, 1, 'h400, 0, 20);
    commit_class(2, 2, 'h100, 50, 60);
    wait_quiet();
    check_counters();
    report("width cut sweep");

    // Reset in the middle of traffic, then first trades again
    for (int index = 0; index < 200; index++) begin
      for (int lane = 0; lane < M; lane++) begin
        send_mixed(lane);
      end
    end
    repeat (300) @(posedge clk);
    @(negedge clk);
    logging = 0;
    apply_reset();
    commit_class(0, 5, 'h100, 1, 1000);
    for (int index = 0; index < 100; index++) begin
      for (int lane = 0; lane < M; lane++) begin
        send_trade(lane, hot[index%hot.size()], next_price(hot[index%hot.size()], 50, 2),
                   random_gap());
      end
    end
    wait_quiet();
    check_counters();
    report("reset in traffic");
    run_statuses();
  endtask

  // Auction on one instrument: warm-up, late prints, a halt and an extension, then the reopening
  task automatic send_auction(input int instrument);
    repeat (40) begin
      send_trade(rng.range(M - 1), instrument, next_price(instrument, 50, 0), random_gap());
    end
    send_status(rng.range(M - 1), instrument, PLAN_AUCTION);
    repeat (12) begin
      send_trade(rng.range(M - 1), instrument, next_price(instrument, 20000, 30));
    end
    send_status(rng.range(M - 1), instrument, PLAN_HALTED);
    repeat (4) begin
      send_trade(rng.range(M - 1), instrument, next_price(instrument, 20000, 30));
    end
    send_status(rng.range(M - 1), instrument, PLAN_AUCTION);
    send_quote_near(rng.range(M - 1), instrument);
    send_trade(rng.range(M - 1), instrument, next_price(instrument, 20000, 30));
    send_status(rng.range(M - 1), instrument, (rng.range(1) == 0) ? PLAN_CONTINUOUS : PLAN_NONE);
    send_trade(rng.range(M - 1), instrument, next_price(instrument, 50, 100));
    repeat (30) begin
      send_trade(rng.range(M - 1), instrument, next_price(instrument, 50, 0), random_gap());
    end
  endtask

  // Status on one lane and a trade on the other, lane 1 offset by skew cycles
  task automatic send_status_pair(input int instrument, input plan_state_e state,
                                  input bit status_first, input int skew);
    wait_lanes();
    if (status_first) begin
      send_status(0, instrument, state);
      send_trade(1, instrument, next_price(instrument, 300, 5), skew);
    end else begin
      send_trade(0, instrument, next_price(instrument, 300, 5));
      send_status(1, instrument, state, skew);
    end
    for (int lane = 0; lane < M; lane++) begin
      send_trade(lane, instrument, next_price(instrument, 300, 5));
    end
  endtask

  // Statuses, trades and quotes back to back on a few instruments
  task automatic send_status_mixed(input int lane, input int instruments, input bit malformed);
    int draw;
    int instrument;
    int gap;
    draw = rng.range(99);
    instrument = hot[rng.range(instruments-1)];
    gap = (rng.range(3) == 0) ? rng.range(3) : 0;
    if (draw < 25) begin
      send_status(lane, instrument, random_state(), gap);
    end else if (draw < 75) begin
      send_trade(lane, instrument, next_price(instrument, 200, 5), gap);
    end else if (draw < 88 || !malformed) begin
      send_quote_near(lane, instrument, gap);
    end else if (draw < 94) begin
      send_status_malformed(lane, gap);
    end else begin
      send_malformed(lane, gap);
    end
  endtask

  // Status messages, scored by the bench state
  task automatic run_statuses();
    model_on = 0;
    apply_reset();
    for (int index = 0; index < CFG.classes; index++) begin
      commit_class(index, index, rng.range('h600, 'h080), rng.range(20), rng.range(8000, 300));
    end
    foreach (hot[index]) begin
      commit_instrument(hot[index], hot[index] % CFG.classes);
    end
    wait_lanes();
    report("status configuration");

    // Late prints in an auction and the reopening print stay out of the variance
    for (int index = 0; index < 4; index++) begin
      send_auction(hot[index]);
    end
    wait_lanes();
    report("auction gaps");

    // Status and trade on one instrument from two lanes, in one cycle and at every skew
    if (M > 1) begin
      for (int skew = 0; skew <= MsgBeats + 1; skew++) begin
        for (int state = int'(PLAN_NONE); state <= int'(PLAN_HALTED); state++) begin
          send_status_pair(hot[skew%hot.size()], plan_state_e'(state), 1, skew);
          send_status_pair(hot[skew%hot.size()], plan_state_e'(state), 0, skew);
        end
      end
      wait_lanes();
      report("status and trade pairs");
    end

    // Back to back on one and on two instruments, so every forwarding distance is met
    for (int instruments = 1; instruments <= 2; instruments++) begin
      wait_lanes();
      for (int index = 0; index < 400; index++) begin
        for (int lane = 0; lane < M; lane++) begin
          send_status_mixed(lane, instruments, 0);
        end
        while (lane_queue[0].size() > 8) @(posedge clk);
      end
    end
    wait_lanes();
    report("back-to-back statuses");

    // Mixed traffic with malformed messages and class commits, so sweeps run among statuses
    for (int index = 0; index < 1200; index++) begin
      for (int lane = 0; lane < M; lane++) begin
        send_status_mixed(lane, hot.size(), 1);
      end
      if (index % 200 == 100) begin
        int iclass = rng.range(CFG.classes - 1);
        int k = rng.range(15);
        int factor = rng.range('h500, 'h080);
        int min_width = rng.range(10);
        commit_class(iclass, k, factor, min_width, rng.range(9000, 500));
      end
      while (lane_queue[0].size() > 8) @(posedge clk);
    end
    wait_quiet();
    check_counters();
    if (statuses_sent == 0 || status_malformed_sent == 0) begin
      fail($sformatf(
           "%0d statuses and %0d malformed statuses sent", statuses_sent, status_malformed_sent));
    end
    $display("%s: %0d statuses, %0d malformed statuses", NAME, statuses_seen,
             status_malformed_seen);
    report("statuses");
  endtask

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    done = 1'b0;
    errors = 0;
    checks = 0;
    applied_seen = 0;
    malformed_seen = 0;
    malformed_sent = 0;
    updates_sent = 0;
    band_writes = 0;
    trades_logged = 0;
    logging = 1;
    model_on = 1;
    for (int lane = 0; lane < M; lane++) begin
      tvalid[lane] = 1'b0;
      tlast[lane]  = 1'b0;
    end
    wait (start);
    $display("%s: start, seed %0d, %0d lanes, %0d instruments", NAME, plusarg_seed(), M, N);
    run();
    @(negedge clk);
    done  = 1'b1;
    rst_n = 1'b0;
  end

endmodule
