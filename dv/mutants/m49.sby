# The leg table and the open-order table from reset, both designs side by side in one miter, with
# their state held equal register by register and the unmodified design's report stages tied to
# the open-order report view. The checks are inductive together, so one step of induction settles
# them. The step takes about eight minutes on one core.

[options]
mode prove
depth 1
timeout 1500
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions -D SYNTHESIS -D MRG_RAM_BEHAVIOURAL -C gate.unit --top mrg_leg_oid_config ../../gold/rtl/mrg_pkg.sv ../../gold/rtl/mrg_oid_pkg.sv ../../gold/rtl/lib/mrg_ram_1r1w.sv ../../gold/rtl/mrg_leg.sv ../../gold/rtl/mrg_oid_pipe.sv ../../gold/rtl/mrg_oid_commit.sv ../../gold/rtl/mrg_oid.sv ../../dv/mutants/mrg_leg_oid_proof.sv
read_verilog -formal check.v
prep -top mrg_leg_oid_check
flatten
memory_map
setundef -undriven -anyseq
opt_clean

# The mutated leg table, in a library of its own
[file gate.unit]
--library gate ../../rtl/mrg_leg.sv ../../rtl/lib/mrg_ram_1r1w.sv

# The RTL is read without its assertions, because the reader refuses those of the RAM wrapper, and
# that drops the miter's own as well, so they are stated here
[file check.v]
module mrg_leg_oid_check (
    input clk
);
  wire       started;
  wire       alike;
  wire [4:0] holds;

  // The inputs of the miter are left open, so that each is one free value shared by both designs
  mrg_leg_oid_proof u_proof (
      .clk      (clk),
      .started_o(started),
      .alike_o  (alike),
      .holds_o  (holds)
  );

  always @* begin
    if (!started) begin
      assume (alike);
    end else begin
      assert (holds[0]);
      assert (holds[1]);
      assert (holds[2]);
      assert (holds[3]);
      assert (holds[4]);
    end
  end
endmodule
