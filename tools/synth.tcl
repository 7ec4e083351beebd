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

# Build each kept module once for all its places
if {[info exists ::env(SYNTH_KEEP_MODULES)] && $::env(SYNTH_KEEP_MODULES) ne ""} {
  set_keep_hierarchy -ports {*}$::env(SYNTH_KEEP_MODULES)
}
# Keep every register of the source where the unit asks for it, so the equivalence proof can pair
# them by name
if {[info exists ::env(SYNTH_KEEP_REGISTERS)] && $::env(SYNTH_KEEP_REGISTERS) ne ""} {
  set_register_policy keep
  set_keep_registers
}
link_design $top
read_sdc $sdc

# Build, keeping the inner stages where asked
# The stages guide the equivalence checker and leave the netlist as it is.
set stage_options {}
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  lappend stage_options -stages $::env(SYNTH_STAGES)
}
synthesize -effort medium {*}$stage_options

# Report
write_netlist $outdir/$top.v
report_memories
report_cell_usage
report_design_area
report_tns -max
set worst [worst_slack -max]
puts "synth: $top worst setup slack $worst ps"
puts "synth: $top total negative slack [total_negative_slack -max] ps"

# Report the worst recovery path apart
# Removal is a hold check, which synthesis does not time.
set async_pins [all_registers -async_pins]
set recovery none
if {[llength $async_pins] == 0} {
  puts "synth: $top worst recovery slack none, no asynchronous pin"
} else {
  set recovery_file $outdir/$top.recovery.rpt
  report_checks -path_delay max -to $async_pins -format end -group_path_count 1 > $recovery_file
  set handle [open $recovery_file]
  set recovery_text [read $handle]
  close $handle
  if {![regexp -line {^Endpoint (\S+), slack ([^,[:space:]]+)} $recovery_text -> endpoint recovery]} {
    error "synth: no recovery check in $recovery_file"
  }
  puts "synth: $top worst recovery slack $recovery ps at $endpoint"
  report_checks -path_delay max -to $async_pins
}

# List the worst endpoints, one line each
set endpoint_count 20000
set endpoint_file $outdir/$top.endpoints.rpt
report_checks -path_delay max -format end -group_path_count $endpoint_count > $endpoint_file

# Group the endpoints by register or port, indexes dropped
set group_worst [dict create]
set group_order {}
set handle [open $endpoint_file]
foreach line [split [read $handle] "\n"] {
  if {![regexp {^Endpoint (\S+), slack ([^,[:space:]]+)} $line -> endpoint endpoint_slack]} {
    continue
  }
  set group [regsub {\$[^/]*$} [regsub {/[^/]+$} $endpoint {}] {}]
  set group [regsub -all {\[[0-9]+\]} $group {}]
  if {![dict exists $group_worst $group]} {
    dict set group_worst $group [list $endpoint $endpoint_slack]
    lappend group_order $group
  }
}
close $handle
if {[llength $group_order] == 0} {
  error "synth: no endpoint in $endpoint_file"
}

# Report the worst path of each of the ten worst groups
set group_limit 10
puts "synth: worst endpoint groups of the $endpoint_count worst endpoints"
foreach group [lrange $group_order 0 [expr {$group_limit - 1}]] {
  lassign [dict get $group_worst $group] endpoint endpoint_slack
  puts [format "synth: group %-70s slack %10s at %s" $group $endpoint_slack $endpoint]
}
if {[llength $group_order] < $group_limit} {
  puts "synth: only [llength $group_order] endpoint groups among the endpoints listed"
}
set group_pins {}
foreach group [lrange $group_order 0 [expr {$group_limit - 1}]] {
  set endpoint [lindex [dict get $group_worst $group] 0]
  set pattern [string map {\[ \\[ \] \\] * \\* ? \\?} $endpoint]
  set pins [get_pins -quiet $pattern]
  if {[llength $pins] == 0} {
    set pins [get_ports -quiet $pattern]
  }
  if {[llength $pins] != 1} {
    error "synth: endpoint $endpoint of group $group is not found"
  }
  lappend group_pins {*}$pins
}

# Time the groups in one report
puts "synth: worst paths of the [llength $group_pins] groups, worst first"
report_checks -path_delay max -to $group_pins -group_path_count [llength $group_pins]

# Fail on a missed clock or reset release
if {$worst < 0} {
  error "synth: $top misses the clock by [expr {-$worst}] ps"
}
if {$recovery ne "none" && $recovery < 0} {
  error "synth: $top misses recovery by [expr {-$recovery}] ps"
}
