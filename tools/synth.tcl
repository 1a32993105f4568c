# Synthesis of a top at the slow ASAP7 corner, with its arrays mapped to the
# platform's fakeram and fakeregfile macros.
# Arguments: file list, output folder, top, then NAME=VALUE top parameters.
set file_list [lindex $argv 0]
set out [lindex $argv 1]
set top [lindex $argv 2]
set parameters [lrange $argv 3 end]
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
file mkdir $out

# LIBRARIES
# The first library sets the time unit (ps), so the macros come last.
foreach name {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  fakeram7_2048x39.lib
  fakeram7_256x256.lib
  fakeregfile_128x64.lib
} {
  read_liberty $lib_dir/$name
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_design_rules -same_polarity
set_thread_count $::env(SYNTH_THREADS)

# DESIGN
set sources {}
set defines {}
set reader [open $file_list]
foreach word [split [read $reader]] {
  if {$word eq ""} continue
  if {[string match +define+* $word]} {
    lappend defines -define [string range $word 8 end]
  } elseif {$word eq "-f"} {
    set nested 1
  } elseif {[info exists nested]} {
    unset nested
    set inner [open $word]
    foreach file [split [read $inner]] {
      if {$file ne ""} { lappend sources $file }
    }
    close $inner
  } else {
    lappend sources $word
  }
}
close $reader
set parameter_options {}
foreach pair $parameters {
  lappend parameter_options -parameter $pair
}
read_rtl -top $top {*}$defines {*}$parameter_options {*}$sources
read_sdc syn/pac_top.sdc

# BUILD AND REPORTS
# Slack is reported only by the layout estimate of FLOW-040, which times the
# netlist after the sizing and the buffer trees that synthesis counts on.
# report_checks and report_results time the same netlist with ideal clocks,
# wires by fan-out and unbuffered wide nets, before any repair, so they are
# not written.
synthesize
write_netlist $out/$top.v
report_cell_usage > $out/cells.txt
report_estimate -path_count 4 > $out/estimate.txt
