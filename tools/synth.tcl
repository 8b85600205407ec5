# arguments: top, file list, constraints, netlist, then Liberty files (standard cells first, macros last)
lassign $argv top file_list sdc netlist
set libraries [lrange $argv 4 end]

# threads from the environment, four unless told, since whole-design runs share the machine
set threads 4
if {[info exists ::env(SYNTH_THREADS)]} {
  set threads $::env(SYNTH_THREADS)
}
set_thread_count $threads

foreach library $libraries {
  read_liberty $library
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# file lists as the simulators read them: sources, -y folders, -G parameters, nested -f
proc read_file_list {path} {
  set words {}
  set handle [open $path]
  foreach line [split [read $handle] "\n"] {
    set line [string trim [regsub {//.*$} $line {}]]
    if {$line ne ""} {
      lappend words {*}$line
    }
  }
  close $handle
  set options {}
  set files {}
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-y"} {
      incr index
      lappend options -library_dir [lindex $words $index]
    } elseif {$word eq "-f"} {
      incr index
      lassign [read_file_list [lindex $words $index]] nested_options nested_files
      lappend options {*}$nested_options
      lappend files {*}$nested_files
    } elseif {[string match -G* $word]} {
      lappend options -parameter [string range $word 2 end]
    } elseif {[string match +libext+* $word]} {
    } else {
      lappend files $word
    }
  }
  return [list $options $files]
}

# modules left as boxes, for a gate-level run that simulates their source in their place
lassign [read_file_list $file_list] options files
if {[info exists ::env(SYNTH_BLACKBOXES)]} {
  foreach module $::env(SYNTH_BLACKBOXES) {
    lappend options -blackbox $module
  }
}
read_rtl -top $top {*}$options {*}$files

# modules kept whole, so that a testbench can reach their ports
if {[info exists ::env(SYNTH_KEEP_MODULES)]} {
  set_keep_hierarchy -ports {*}$::env(SYNTH_KEEP_MODULES)
}
set_design_rules -same_polarity
set_reset_inputs i_rst_n
read_sdc $sdc

# inner stages for the equivalence checker, when asked for
set synth_options {}
if {[info exists ::env(SYNTH_STAGES)]} {
  lappend synth_options -stages $::env(SYNTH_STAGES)
}
synthesize {*}$synth_options
write_netlist $netlist

puts "==== results"
report_results
puts "==== cells"
report_cell_usage
puts "==== failing"
report_checks -path_count 1000000 -slack_max 0 -format end
puts "==== paths"
report_checks -path_count 20 -format full
puts "==== end"
