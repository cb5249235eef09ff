// Band width and write

module mrg_band
  import mrg_pkg::*;
#(
    parameter mrg_cfg_t CFG = CFG_SMALL,
    parameter type res_t = mrg_pkg::vol_res_t,
    parameter type band_wr_t = mrg_pkg::band_wr_t
) (
    input logic clk,
    // The assertions also read the reset in their disable condition.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic res_valid_i,
    input res_t res_i,

    output logic     band_wr_valid_o,
    output band_wr_t band_wr_o
);

  localparam int unsigned BandLatency = MdVisible - VolResultOffset;
  localparam int unsigned SqrtLatency = VarWidth / 4;
  localparam int unsigned ComputeStages = 3;
  localparam int unsigned PadStages = BandLatency - SqrtLatency - ComputeStages;
  localparam int unsigned ProductWidth = SigmaWidth + FactorWidth;
  localparam int unsigned FactorShift = 16;
  localparam int unsigned ScaledWidth = ProductWidth - FactorShift;
  localparam int unsigned SumWidth = PriceWidth + 1;

  if (BandLatency <= SqrtLatency + ComputeStages) begin : g_latency_check
    $error("mrg_band: latency %0d too short", BandLatency);
  end

  // Operation fields carried beside the root
  typedef struct packed {
    logic [InstrWidth-1:0] instrument;
    logic                  ref_valid;
    logic [PriceWidth-1:0] ref_price;
  } place_t;

  typedef struct packed {
    place_t                 place;
    logic                   var_defined;
    logic [FactorWidth-1:0] factor;
    logic [WidthWidth-1:0]  min_width;
    logic [WidthWidth-1:0]  max_width;
  } tag_t;

  tag_t res_tag;

  assign res_tag.place.instrument = res_i.instrument;
  assign res_tag.place.ref_valid  = res_i.ref_valid;
  assign res_tag.place.ref_price  = res_i.ref_price;
  assign res_tag.var_defined      = res_i.var_defined;
  assign res_tag.factor           = res_i.params.factor;
  assign res_tag.min_width        = res_i.params.min_width;
  assign res_tag.max_width        = res_i.params.max_width;

  // Square root
  logic                  root_valid;
  logic [SigmaWidth-1:0] sigma;
  tag_t                  root_res;

  mrg_band_sqrt #(
      .RADICAND_WIDTH(VarWidth),
      .tag_t         (tag_t)
  ) u_sqrt (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (res_valid_i),
      .radicand_i (res_i.variance),
      .tag_i      (res_tag),
      .out_valid_o(root_valid),
      .root_o     (sigma),
      .tag_o      (root_res)
  );

  // Scale sigma by the class factor
  logic                      scaled_valid_q;
  logic   [ ScaledWidth-1:0] scaled_q;
  place_t                    scaled_place_q;
  logic                      scaled_defined_q;
  logic   [  WidthWidth-1:0] scaled_min_q;
  logic   [  WidthWidth-1:0] scaled_max_q;
  logic   [ProductWidth-1:0] product;

  assign product = ProductWidth'(sigma) * ProductWidth'(root_res.factor);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scaled_valid_q <= 1'b0;
    end else begin
      scaled_valid_q <= root_valid;
    end
  end

  always_ff @(posedge clk) begin
    scaled_q         <= ScaledWidth'(product >> FactorShift);
    scaled_place_q   <= root_res.place;
    scaled_defined_q <= root_res.var_defined;
    scaled_min_q     <= root_res.min_width;
    scaled_max_q     <= root_res.max_width;
  end

  // Clamp to the class minimum, then maximum
  logic                    width_valid_q;
  logic   [WidthWidth-1:0] width_q;
  place_t                  width_place_q;
  logic   [WidthWidth-1:0] raised;
  logic   [WidthWidth-1:0] width;

  always_comb begin
    raised = WidthWidth'(scaled_q);
    if (raised < scaled_min_q) begin
      raised = scaled_min_q;
    end

    width = raised;
    if (!scaled_defined_q || (raised > scaled_max_q)) begin
      width = scaled_max_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      width_valid_q <= 1'b0;
    end else begin
      width_valid_q <= scaled_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    width_q       <= width;
    width_place_q <= scaled_place_q;
  end

  // Form the band around the reference price
  logic                    valid_q;
  band_wr_t                band_q;
  logic     [SumWidth-1:0] low_sum;
  logic     [SumWidth-1:0] high_sum;
  band_wr_t                band;

  assign low_sum  = SumWidth'(width_place_q.ref_price) - SumWidth'(width_q);
  assign high_sum = SumWidth'(width_place_q.ref_price) + SumWidth'(width_q);

  always_comb begin
    band.instrument = width_place_q.instrument;
    band.band.valid = width_place_q.ref_valid;
    band.band.low   = low_sum[SumWidth-1] ? '0 : low_sum[PriceWidth-1:0];
    band.band.high  = high_sum[SumWidth-1] ? '1 : high_sum[PriceWidth-1:0];
    if (!width_place_q.ref_valid) begin
      band.band.low  = '0;
      band.band.high = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= width_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    band_q <= band;
  end

  // Pad to the fixed write cycle
  logic     pad_valid_q[PadStages];
  band_wr_t pad_band_q [PadStages];

  for (genvar stage = 0; stage < PadStages; stage++) begin : g_pad
    logic     valid_in;
    band_wr_t band_in;

    if (stage == 0) begin : g_first
      assign valid_in = valid_q;
      assign band_in  = band_q;
    end else begin : g_next
      assign valid_in = pad_valid_q[stage-1];
      assign band_in  = pad_band_q[stage-1];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pad_valid_q[stage] <= 1'b0;
      end else begin
        pad_valid_q[stage] <= valid_in;
      end
    end

    always_ff @(posedge clk) begin
      pad_band_q[stage] <= band_in;
    end
  end

  assign band_wr_valid_o = pad_valid_q[PadStages-1];
  assign band_wr_o       = pad_band_q[PadStages-1];

`ifndef SYNTHESIS
  // Result history for the delayed checks
  typedef struct packed {
    logic [InstrWidth-1:0] instrument;
    logic                  ref_valid;
    logic [PriceWidth-1:0] ref_price;
  } probe_t;

  logic   [BandLatency-1:0] history_valid_q;
  probe_t                   history_q       [BandLatency];
  probe_t                   past;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_valid_q <= '0;
    end else begin
      history_valid_q <= {history_valid_q[BandLatency-2:0], res_valid_i};
    end
  end

  always_ff @(posedge clk) begin
    history_q[0] <= '{res_i.instrument, res_i.ref_valid, res_i.ref_price};
    for (int unsigned stage = 1; stage < BandLatency; stage++) begin
      history_q[stage] <= history_q[stage-1];
    end
  end

  assign past = history_q[BandLatency-1];

  // Write exactly BandLatency cycles after each result
  assert property (@(posedge clk) disable iff (!rst_n)
      band_wr_valid_o == history_valid_q[BandLatency-1])
  else $error("mrg_band: band write out of step with its result");

  // Instrument and validity carried through
  assert property (@(posedge clk) disable iff (!rst_n)
      band_wr_valid_o |->
      band_wr_o.instrument == past.instrument && band_wr_o.band.valid == past.ref_valid)
  else $error("mrg_band: band write for the wrong operation");

  // A valid band contains its reference price
  assert property (@(posedge clk) disable iff (!rst_n)
      band_wr_valid_o && band_wr_o.band.valid |->
      band_wr_o.band.low <= past.ref_price && band_wr_o.band.high >= past.ref_price)
  else $error("mrg_band: band excludes its reference price");

  // Instrument within the build
  assert property (@(posedge clk) disable iff (!rst_n)
      band_wr_valid_o |-> 32'(band_wr_o.instrument) < CFG.instruments)
  else $error("mrg_band: instrument %0d out of range", band_wr_o.instrument);

  // Control outputs known out of reset
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(band_wr_valid_o))
  else $error("mrg_band: unknown band write valid");
`endif

endmodule
