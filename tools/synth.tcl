# gatesyn tools/synth.tcl top T files F.f sdc S.sdc out DIR libs {..} macros {..} dont_use {..}
#   units {..} threads N [define NAME] [blackbox {..}]
array set opt {define {} threads 1 blackbox {}}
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
# modules left out of a diagnostic run, so that the whole timing names the latest path of the rest
foreach name $opt(blackbox) {
  read_rtl -blackbox $name
}
read_list $opt(files)

# each unit is built apart, so that the estimate of the layout gives its own paths
foreach unit $opt(units) {
  set_keep_hierarchy -ports nv_$unit
}
set_design_rules -same_polarity

read_sdc $opt(sdc)
synthesize

file mkdir $opt(out)
write_netlist $opt(out)/$opt(top).v
report_results > $opt(out)/results.txt
report_cell_usage > $opt(out)/area.txt
report_estimate -path_count 4 > $opt(out)/estimate.txt
report_checks -path_count 200 > $opt(out)/paths.txt
