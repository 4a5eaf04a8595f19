# ARGUMENTS (key=value: top, filelist, sdc, out, libs, lefs, dont_use, threads)
foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> key value]} {
    error "synth.tcl: expected key=value, got '$word'"
  }
  set opt($key) $value
}
foreach key {top filelist sdc out libs} {
  if {![info exists opt($key)]} {
    error "synth.tcl: missing $key="
  }
}

# FILE LIST
# Paths in the list count from the current folder, as for the other tools.
proc read_filelist {path} {
  set includes {}
  set files {}
  set channel [open $path r]
  set words {}
  foreach line [split [read $channel] "\n"] {
    regsub {//.*$} $line {} line
    lappend words {*}$line
  }
  close $channel
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {[regexp {^\+incdir\+(.*)$} $word -> dirs]} {
      foreach dir [split [string trimright $dirs +] +] {
        lappend includes $dir
      }
    } elseif {$word eq "-f"} {
      incr i
      lassign [read_filelist [lindex $words $i]] nested_includes nested_files
      lappend includes {*}$nested_includes
      lappend files {*}$nested_files
    } elseif {[string match {[-+]*} $word]} {
      error "synth.tcl: $path: option '$word' is not handled"
    } else {
      lappend files $word
    }
  }
  return [list $includes $files]
}

# LIBRARIES
# The standard cells come first because the first library sets the time unit (ps).
set dont_use {}
if {[info exists opt(dont_use)]} {
  set dont_use $opt(dont_use)
}
read_liberty -dont_use $dont_use {*}$opt(libs)
if {[info exists opt(lefs)] && $opt(lefs) ne ""} {
  read_lef {*}$opt(lefs)
}
if {[info exists opt(threads)]} {
  set_thread_count $opt(threads)
}

# DESIGN
# Registers keep the polarity of the source and the inner stages are written,
# both for the equivalence check of the netlist.
set_design_rules -same_polarity
lassign [read_filelist $opt(filelist)] includes files
set rtl_options [list -top $opt(top)]
foreach dir $includes {
  lappend rtl_options -include $dir
}
read_rtl {*}$rtl_options {*}$files
read_sdc $opt(sdc)

file mkdir $opt(out)
synthesize -stages $opt(out)/stages
write_netlist $opt(out)/$opt(top).v

# REPORTS
puts ">>> REPORT timing"
report_checks -path_count 20
puts ">>> REPORT area"
report_cell_usage
report_design_area
puts ">>> REPORT results"
report_results

# SUMMARY
set slack [worst_slack]
if {$slack >= 1e29} {
  puts ">>> SUMMARY worst_setup_slack_ps none"
} else {
  puts [format ">>> SUMMARY worst_setup_slack_ps %.1f" $slack]
}
puts ">>> END"
