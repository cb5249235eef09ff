# Synthesis run

# Words: top=T out=DIR sdc=FILE list=FILE.f lib=FILE (cells first, macros
# last) [dont_use=PATTERN] [keep=MODULE] [apart=MODULE] [inplace=MODULE]
# [blackbox=MODULE] [param=NAME=VALUE] [threads=N] [stages=DIR]
# [goal=balanced|area|speed] [build=OPTION of synthesize] [registers=free|keep]
set settings [dict create lib {} list {} dont_use {} keep {} apart {} inplace {} blackbox {} \
  param {} build {} threads 1 stages {} goal balanced registers free]
foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> key value]} {
    error "synth.tcl: word '$word' is not key=value"
  }
  if {$key in {lib list dont_use keep apart inplace blackbox param build}} {
    dict lappend settings $key $value
  } else {
    dict set settings $key $value
  }
}
foreach key {top out sdc list lib} {
  if {![dict exists $settings $key] || [dict get $settings $key] eq {}} {
    error "synth.tcl: $key= is missing"
  }
}
set top [dict get $settings top]
set out [dict get $settings out]
set netlist $out/$top.v

# Expand a file list, nested lists and include folders relative to the
# current folder
set include_dirs {}
proc read_file_list {path} {
  global include_dirs
  set files {}
  set channel [open $path r]
  set text [read $channel]
  close $channel
  set words {}
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    lappend words {*}[string trim $line]
  }
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-f"} {
      incr i
      lappend files {*}[read_file_list [lindex $words $i]]
    } elseif {[string match +incdir+* $word]} {
      foreach dir [lrange [split $word +] 2 end] {
        if {$dir ne {} && $dir ni $include_dirs} {
          lappend include_dirs $dir
        }
      }
    } elseif {[string match -* $word] || [string match +* $word]} {
      error "synth.tcl: option $word in $path is not handled"
    } else {
      lappend files $word
    }
  }
  return $files
}

set sources {}
foreach list [dict get $settings list] {
  lappend sources {*}[read_file_list $list]
}
puts "synth: $top from [llength $sources] files"

# Read libraries and sources
set_thread_count [dict get $settings threads]
foreach lib [dict get $settings lib] {
  read_liberty $lib
}
foreach pattern [dict get $settings dont_use] {
  set_dont_use -quiet $pattern
}
set options {}
foreach param [dict get $settings param] {
  lappend options -parameter $param
}
foreach module [dict get $settings blackbox] {
  lappend options -blackbox $module
}
foreach dir $include_dirs {
  lappend options -include $dir
}
read_rtl -top $top {*}$options $sources
if {[llength [dict get $settings keep]] > 0} {
  set_keep_hierarchy {*}[dict get $settings keep]
}

# Build each kept module once, for all its instances
if {[llength [dict get $settings apart]] > 0} {
  set_keep_hierarchy -ports {*}[dict get $settings apart]
}

# Keep each module where it stands, with the ports of the text, timed with
# the whole design
if {[llength [dict get $settings inplace]] > 0} {
  set_keep_hierarchy -in_place {*}[dict get $settings inplace]
}
set_design_rules -same_polarity
set_register_policy [dict get $settings registers]
read_sdc [dict get $settings sdc]

# Build
puts "synth: synthesizing $top"
file mkdir $out
set build_options [list -goal [dict get $settings goal] {*}[dict get $settings build]]
if {[dict get $settings stages] ne {}} {
  lappend build_options -stages [dict get $settings stages]
}
synthesize {*}$build_options

# Write reports
puts "synth: writing reports to $out"
report_results > $out/results.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_checks -path_count 25 > $out/paths.rpt
report_checks -path_count 1000 -format end > $out/endpoints.rpt
report_cell_usage > $out/cells.rpt
report_memories > $out/memories.rpt
report_self_check > $out/self_check.rpt
write_netlist $netlist
puts "synth: wrote $netlist"

# Write a flat copy for layout where modules were kept
if {[llength [concat [dict get $settings keep] [dict get $settings apart] [dict get $settings inplace]]] > 0} {
  write_netlist -flat -paths $out/${top}_flat.v
  puts "synth: wrote $out/${top}_flat.v"
}
