// Reduced layout build top

module mrg_pnr
  import mrg_pkg::*;
#(
    localparam mrg_cfg_t CFG = CFG_PNR
) (
    `include "mrg_build_ports.svh"
);

  mrg_top #(
      .CFG(CFG)
  ) u_top (
      .*
  );

endmodule
