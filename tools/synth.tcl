# Usage: gatesyn tools/synth.tcl TOP OUT_DIR SDC FILE_LIST THREADS [-lib FILE].. [-lef FILE].. [-keep MODULE]..
# Libraries are read in the order given, so the first sets the units. Each
# module named by -keep stays a block of its own in the netlist and the paths.

lassign $argv top out_dir sdc_file file_list threads
set libraries {}
set lefs {}
set kept {}
foreach {kind path} [lrange $argv 5 end] {
  switch -- $kind {
    -lib { lappend libraries $path }
    -lef { lappend lefs $path }
    -keep { lappend kept $path }
    default { error "unknown word $kind" }
  }
}

# FILE LIST
proc list_sources {path} {
  set sources {}
  set channel [open $path r]
  set words [regsub -all {(//|#)[^\n]*} [read $channel] {}]
  close $channel
  set words [regexp -all -inline {\S+} $words]
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-f"} {
      incr i
      lappend sources {*}[list_sources [lindex $words $i]]
    } else {
      lappend sources $word
    }
  }
  return $sources
}

# LIBRARIES
set_thread_count $threads
foreach library $libraries {
  read_liberty $library
}
foreach lef $lefs {
  read_lef $lef
}

# Same cells barred as in the ASAP7 layout flow, so the netlist places as is
set_dont_use -quiet {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# DESIGN
if {[llength $kept] > 0} {
  set_keep_hierarchy {*}$kept
}
read_rtl -top $top {*}[list_sources $file_list]
set_design_rules -same_polarity
read_sdc $sdc_file
synthesize

# REPORTS
puts "### results"
report_results
puts "### slack"
puts "worst setup slack [worst_slack -max -as_given]"
puts "total negative slack [total_negative_slack -max -as_given]"
puts "### memories"
report_memories
puts "### cells"
report_cell_usage -flat
puts "### worst path"
report_checks -path_count 1 -as_given
puts "### estimate"
report_estimate -path_count 4
puts "### worst paths"
report_checks -path_count 400 -as_given

write_netlist [file join $out_dir $top.v]
puts "### end"
