# Synthesis of one module at the slow ASAP7 corner, run by synth.sh.
# argv: TOP FILELIST OUTDIR THREADS; SYNTH_LIBS and SYNTH_STUBS name the Liberty files and the
# port stubs of the RAM macros, SYNTH_KEEP the modules that stay, SYNTH_PARAMS the top's
# parameters as NAME=VALUE words.
lassign $argv top filelist outdir threads

set_thread_count $threads
foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
set_design_rules -same_polarity

# file list: +incdir+ lines and source files
set options [list -top $top -define SYNTHESIS=1]
if {[info exists ::env(SYNTH_PARAMS)]} {
  foreach parameter $::env(SYNTH_PARAMS) {
    lappend options -parameter $parameter
  }
}
set sources $::env(SYNTH_STUBS)
set handle [open $filelist]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
    continue
  }
  if {[string match "+incdir+*" $line]} {
    foreach dir [lrange [split $line "+"] 2 end] {
      if {$dir ne ""} {
        lappend options -include $dir
      }
    }
  } else {
    lappend sources $line
  }
}
close $handle
read_rtl {*}$options {*}$sources

# units named in SYNTH_KEEP stay modules, each built in place, so cells count by unit
if {[info exists ::env(SYNTH_KEEP)] && $::env(SYNTH_KEEP) ne ""} {
  set_keep_hierarchy -in_place {*}$::env(SYNTH_KEEP)
}

read_sdc syn/fk.sdc
synthesize

write_netlist $outdir/$top.v
report_cell_usage > $outdir/$top.stat
report_estimate -path_count 4 > $outdir/$top.estimate
