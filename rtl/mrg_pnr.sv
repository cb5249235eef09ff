// Reduced layout build top

module mrg_pnr
  import mrg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [0:0]                ord_in_tvalid,
    output logic [0:0]                ord_in_tready,
    input  logic [0:0][BeatWidth-1:0] ord_in_tdata,
    input  logic [0:0][7:0]           ord_in_tkeep,
    input  logic [0:0]                ord_in_tlast,

    output logic [0:0]                ord_out_tvalid,
    input  logic [0:0]                ord_out_tready,
    output logic [0:0][BeatWidth-1:0] ord_out_tdata,
    output logic [0:0][7:0]           ord_out_tkeep,
    output logic [0:0]                ord_out_tlast,

    output logic [0:0]                rej_out_tvalid,
    input  logic [0:0]                rej_out_tready,
    output logic [0:0][BeatWidth-1:0] rej_out_tdata,
    output logic [0:0][7:0]           rej_out_tkeep,
    output logic [0:0]                rej_out_tlast,

    input  logic [0:0]                rpt_in_tvalid,
    output logic [0:0]                rpt_in_tready,
    input  logic [0:0][BeatWidth-1:0] rpt_in_tdata,
    input  logic [0:0][7:0]           rpt_in_tkeep,
    input  logic [0:0]                rpt_in_tlast,

    input  logic [0:0]                md_in_tvalid,
    output logic [0:0]                md_in_tready,
    input  logic [0:0][BeatWidth-1:0] md_in_tdata,
    input  logic [0:0][7:0]           md_in_tkeep,
    input  logic [0:0]                md_in_tlast,

    input  logic [15:0] s_axil_awaddr,
    input  logic [2:0]  s_axil_awprot,
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [31:0] s_axil_wdata,
    input  logic [3:0]  s_axil_wstrb,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    output logic [1:0]  s_axil_bresp,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    input  logic [15:0] s_axil_araddr,
    input  logic [2:0]  s_axil_arprot,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    output logic [31:0] s_axil_rdata,
    output logic [1:0]  s_axil_rresp,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,

    input logic [TimeWidth-1:0] time_ns,
    input logic                 kill_i
);

  mrg_top #(
      .CFG(CFG_PNR)
  ) u_top (
      .*
  );

endmodule
