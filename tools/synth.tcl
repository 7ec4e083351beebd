# Synthesis of one build

lassign $argv top filelist sdc outdir

# Expand a file list and the lists it names
set sources {}
set options {}
proc read_filelist {path} {
  global sources options
  set handle [open $path]
  set words [regsub -all -line {(//|#).*$} [read $handle] {}]
  close $handle
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f" || $word eq "-F"} {
      incr index
      read_filelist [lindex $words $index]
    } elseif {[regexp {^\+incdir\+(.+)$} $word -> folders]} {
      foreach folder [split [string trimright $folders +] +] {
        lappend options -include $folder
      }
    } elseif {[regexp {^\+define\+(.+)$} $word -> names]} {
      foreach name [split [string trimright $names +] +] {
        lappend options -define $name
      }
    } elseif {[regexp {^-I(.*)$} $word -> folder]} {
      if {$folder eq ""} {
        incr index
        set folder [lindex $words $index]
      }
      lappend options -include $folder
    } elseif {[string index $word 0] in {- +}} {
      error "synth.tcl: option $word in $path is not handled"
    } else {
      lappend sources $word
    }
  }
}

# Use the threads given
if {[info exists ::env(SYNTH_THREADS)]} {
  set_thread_count $::env(SYNTH_THREADS)
}

# Read cells first, macros last
foreach lib $::env(SYNTH_CELL_LIBS) {
  read_liberty -dont_use $::env(SYNTH_DONT_USE) $lib
}
foreach lib $::env(SYNTH_MACRO_LIBS) {
  read_liberty $lib
}

# Read and link the design
set parameters {}
if {[info exists ::env(SYNTH_PARAMS)]} {
  foreach assignment $::env(SYNTH_PARAMS) {
    lappend parameters -parameter $assignment
  }
}
read_filelist $filelist
read_rtl -top $top {*}$parameters {*}$options {*}$sources
set_reset_inputs rst_ni
link_design $top
read_sdc $sdc

# Build and report
synthesize -effort medium
write_netlist $outdir/$top.v
report_memories
report_cell_usage
report_design_area
report_tns -max
report_checks -path_delay max -path_count 5 -group_path_count 5

# Fail on a missed clock
set slack [worst_slack -max]
puts "synth: $top worst setup slack $slack ps"
if {$slack < 0} {
  error "synth: $top misses the clock by [expr {-$slack}] ps"
}
