// Plan unit proof wrapper

module mrg_luld_proof
  import mrg_pkg::*;
#(
    // Two instruments, the fewest the status table accepts. The collar stages are the same at
    // any table size.
    localparam mrg_cfg_t CFG = '{
        ord_lanes: 1,
        rpt_lanes: 1,
        md_lanes: 1,
        instruments: 2,
        accounts: 64,
        open_orders: 8192,
        oid_sets: 1024,
        sessions: 16,
        classes: 16,
        leg_records: 1024,
        securities: 2,
        stp_groups: 4
    }
) (
    input logic clk,
    input logic rst_n,

    input logic       op_valid_i,
    input luld_op_t   op_i,
    input class_rec_t class_i,

    output logic     init_done_o,
    output logic     plan_wr_valid_o,
    output plan_wr_t plan_wr_o
);

  plan_wr_t plan_write;

  mrg_luld #(
      .CFG(CFG)
  ) u_luld (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done_o    (init_done_o),
      .op_valid_i     (op_valid_i),
      .op_i           (op_i),
      .class_i        (class_i),
      .plan_wr_valid_o(plan_wr_valid_o),
      .plan_wr_o      (plan_write)
  );

  // Show the plan write only with its valid flag, as mrg_ref takes it
  assign plan_wr_o = plan_wr_valid_o ? plan_write : '0;

endmodule
