// Large build top

module mrg_large
  import mrg_pkg::*;
#(
    localparam mrg_cfg_t CFG = CFG_LARGE
) (
    `include "mrg_build_ports.svh"
);

  mrg_top #(
      .CFG(CFG)
  ) u_top (
      .*
  );

endmodule
