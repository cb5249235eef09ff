# Give the raw state of each register with an asynchronous reset a name of its own.
#
# async2sync turns such a register into a plain one and drives the register's name from a
# multiplexer that shows the reset value while the reset is applied. The raw state is left
# on a wire with a generated name, which differs between the two designs. This names it
# after the register, as NAME.raw, so that expose gives it the same port in both designs.
yosys -import
foreach wire [tee -q -s result.string select -list {t:$dff} {%co1:+[Q]} {w:$auto$async2sync*} %i] {
  set cells [tee -q -s result.string select -list $wire {%ci1:+[Q]} {t:$dff} %i]
  if {[llength $cells] != 1} {
    error "no single register drives $wire"
  }
  set cell [lindex $cells 0]
  set module [lindex [split $cell /] 0]
  set name [string range $cell [string length "$module/"] end]
  if {![string match {$driver$*} $name]} {
    error "register $cell is not named after its signal"
  }
  set name [string range $name [string length {$driver$}] end]
  yosys cd $module
  yosys rename [string range $wire [string length "$module/"] end] "$name.raw"
  yosys cd ..
}
