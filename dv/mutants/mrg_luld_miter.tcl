# Plan unit miter steps for m110

yosys -import

# Feed the unknown read word of the status table from an input port. The read register takes
# x in a cycle without a read, and each design would otherwise get a free value of its own,
# which the stages carry on beside a clear valid flag. The miter gives both designs the input.
proc table_unknown {} {
  set cells [tee -q -s result.string select -list w:u_luld.u_table.rd_data {%ci1:+[Q]} \
                 {%ci1:+[D]} {%ci1:+[Y]} {t:$mux} %i]
  if {[llength $cells] != 1} {
    error "no single multiplexer feeds the table's read register"
  }
  set cell [lindex $cells 0]
  set module [lindex [split $cell /] 0]
  set text [tee -q -s result.string dump $cell]
  set port {}
  foreach candidate {A B} {
    if {[regexp "connect \\\\$candidate (\[0-9\]+)'x+\n" $text -> width]} {
      set port $candidate
    }
  }
  if {$port eq {}} {
    error "the multiplexer $cell takes no unknown word"
  }
  yosys cd $module
  yosys add -input table_unknown $width
  yosys connect -port [string range $cell [string length "$module/"] end] $port \\table_unknown
  yosys cd ..
}

# Gather the pad stages of each design into one output, first stage in the low bits
proc pad_outputs {} {
  yosys cd mrg_luld_pair
  set stages [llength [tee -q -s result.string select -list w:gold.u_luld.pad_entry_q*]]
  set text [tee -q -s result.string dump w:gold.u_luld.pad_entry_q*]
  if {$stages == 0 || ![regexp {wire width ([0-9]+)} $text -> width]} {
    error "no pad stages in mrg_luld_pair"
  }
  # The entries come from the memory of the pad and are named by stage. The valid flags are
  # bits of one vector, in which the first stage is the top bit.
  foreach {output name size reversed} [list gold_pad_entries gold.u_luld.pad_entry_q $width 0 \
                                            gate_pad_entries gate.u_luld.pad_entry_q $width 0 \
                                            pad_valids gold.u_luld.pad_valid_q 1 1] {
    yosys add -output $output [expr {$stages * $size}]
    for {set stage 0} {$stage < $stages} {incr stage} {
      set low [expr {$stage * $size}]
      set index [expr {$reversed ? $stages - 1 - $stage : $stage}]
      yosys connect -set "$output\[[expr {$low + $size - 1}]:$low\]" "\\$name\[$index\]"
    }
  }
  yosys cd ..
}

# Run table in each design before the miter, and pad in mrg_luld_pair after it
switch -- [lindex $argv 0] {
  table { table_unknown }
  pad { pad_outputs }
  default { error "mrg_luld_miter.tcl: give table or pad" }
}
