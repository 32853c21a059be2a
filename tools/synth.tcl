# usage: gatesyn tools/synth.tcl -top T -f FILELIST -out PREFIX -sdc SDC -threads N
#          [-define NAME=VALUE].. [-lib LIB].. [-dont_use PATTERN].. [-blackbox MODULE]..
#          [-keep MODULE]..

set top ""
set filelist ""
set out ""
set sdc ""
set threads 1
set defines {}
set libs {}
set dont_use {}
set blackboxes {}
set kept {}

# words
for {set i 0} {$i < [llength $argv]} {incr i} {
  set word [lindex $argv $i]
  set value [lindex $argv [incr i]]
  switch -- $word {
    -top { set top $value }
    -f { set filelist $value }
    -out { set out $value }
    -sdc { set sdc $value }
    -threads { set threads $value }
    -define { lappend defines $value }
    -lib { lappend libs $value }
    -dont_use { lappend dont_use $value }
    -blackbox { lappend blackboxes $value }
    -keep { lappend kept $value }
    default { error "synth.tcl: unknown word $word" }
  }
}
foreach name {top filelist out sdc} {
  if {[set $name] eq ""} { error "synth.tcl: -$name is missing" }
}
if {[llength $libs] == 0} { error "synth.tcl: no -lib given" }

# file list: +incdir+, +define+, -f of a nested list and one source a line
set includes {}
set sources {}
proc read_list {path} {
  global includes defines sources
  set channel [open $path r]
  set lines [split [read $channel] "\n"]
  close $channel
  foreach line $lines {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} { continue }
    if {[string match "+incdir+*" $line]} {
      foreach dir [lrange [split $line +] 2 end] { if {$dir ne ""} { lappend includes $dir } }
    } elseif {[string match "+define+*" $line]} {
      foreach define [lrange [split $line +] 2 end] { if {$define ne ""} { lappend defines $define } }
    } elseif {[string match "-f *" $line]} {
      read_list [string trim [string range $line 3 end]]
    } else {
      lappend sources $line
    }
  }
}
read_list $filelist

set_thread_count $threads

# the first library sets the units, so the cell libraries come before the macros
foreach lib $libs { read_liberty $lib }
foreach pattern $dont_use { set_dont_use $pattern }

set options [list -top $top]
foreach dir $includes { lappend options -include $dir }
foreach define $defines { lappend options -define $define }
foreach module $blackboxes { lappend options -blackbox $module }
read_rtl {*}$options $sources

# each kept module is built once for all its instances
if {[llength $kept] > 0} { set_keep_hierarchy -ports {*}$kept }

# a register must hold its own value, not its complement, for the equivalence check
set_design_rules -same_polarity

read_sdc $sdc
synthesize

# report_checks is left out: it times without the buffering that FLOW-040 and the
# estimate count, and shows slacks far below theirs on every large net
report_results > $out.results
report_cell_usage -flat > $out.stat
report_estimate -path_count 4 > $out.estimate

# The worst path into and out of the black boxes of each module, by report_checks, for
# reading only: the slack that counts is that of FLOW-040, which times these paths too.
if {[llength $blackboxes] > 0} {
  set channel [open $out.borders w]
  close $channel
  foreach module $blackboxes {
    set cells [get_cells -hierarchical -quiet -filter "ref_name==$module"]
    if {[llength $cells] == 0} { continue }
    set inputs [get_pins -of_objects $cells -filter "direction==input"]
    set outputs [get_pins -of_objects $cells -filter "direction==output"]
    puts "borders: $module, [llength $cells] places"
    report_checks -to $inputs -path_count 1 >> $out.borders
    report_checks -through $outputs -path_count 1 >> $out.borders
  }
}
write_netlist $out.v
