# gatesyn tools/synth.tcl top T files F.f sdc S.sdc out DIR libs {..} macros {..} dont_use {..}
#   units {..} threads N [define NAME]
array set opt {define {} threads 1}
array set opt $argv
foreach key {top files sdc out libs macros dont_use units} {
  if {![info exists opt($key)]} {
    puts stderr "synth.tcl: missing word $key"
    exit 2
  }
}

# file lists: -F nests relative to the list, -G sets a top parameter
proc read_list {path} {
  set dir [file dirname $path]
  set fh [open $path r]
  set words [regexp -all -inline {\S+} [read $fh]]
  close $fh
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-F" || $word eq "-f"} {
      incr i
      read_list [file join $dir [lindex $words $i]]
    } elseif {[string match -G* $word]} {
      read_rtl -parameter [string range $word 2 end]
    } elseif {[string match -* $word] || [string match +* $word]} {
      puts stderr "synth.tcl: $path: unknown word $word"
      exit 2
    } else {
      read_rtl [file join $dir $word]
    }
  }
}

set_thread_count $opt(threads)

# standard cells first, since the first library sets the units
read_liberty $opt(libs)
read_liberty $opt(macros)
set_dont_use $opt(dont_use)

foreach name $opt(define) {
  read_rtl -define $name
}
read_rtl -top $opt(top)
read_list $opt(files)

# one kept module per unit, for figures by unit
foreach unit $opt(units) {
  set_keep_hierarchy nv_$unit
}
set_design_rules -same_polarity

read_sdc $opt(sdc)
synthesize

file mkdir $opt(out)
write_netlist $opt(out)/$opt(top).v
report_results > $opt(out)/results.txt
report_cell_usage > $opt(out)/area.txt
report_estimate -path_count 4 > $opt(out)/estimate.txt

# worst paths and failing endpoints by the unit that captures them
foreach unit $opt(units) {
  set ends [get_cells u_$unit/*]
  report_checks -to $ends -path_count 40 > $opt(out)/paths_$unit.txt
  report_checks -to $ends -path_count 100000 -slack_max 0 -format end > $opt(out)/ends_$unit.txt
}
report_checks -to [all_outputs] -path_count 40 > $opt(out)/paths_ports.txt
report_checks -to [all_outputs] -path_count 100000 -slack_max 0 -format end > $opt(out)/ends_ports.txt
