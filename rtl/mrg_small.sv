// Small build top

module mrg_small
  import mrg_pkg::*;
#(
    localparam mrg_cfg_t CFG = CFG_SMALL
) (
    `include "mrg_build_ports.svh"
);

  mrg_top #(
      .CFG(CFG)
  ) u_top (
      .*
  );

endmodule
