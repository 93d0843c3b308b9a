# gatesyn script: the slice at the ASAP7 slow corner with RAM macros
# gatesyn tools/synth.tcl SET_W=10 RTL_F=rtl/atc_slc.f SDC=syn/atc_slc.sdc OUT=build/synth

array set opt {
  SET_W 10
  RTL_F rtl/atc_slc.f
  SDC syn/atc_slc.sdc
  OUT build/synth
  TOP atc_slc
  THREADS 2
  EFFORT medium
}
foreach word $argv {
  if {![regexp {^([A-Z_]+)=(.*)$} $word -> name value]} {
    error "synth.tcl: expected NAME=VALUE, got '$word'"
  }
  set opt($name) $value
}
file mkdir $opt(OUT)

# Libraries
# The standard cells come first because the first Liberty file sets the time
# unit (ps). The macro files are in ns and are scaled on reading. The macros
# have a typical corner only, so they are timed at it here too.
if {![info exists ::env(FLOW_HOME)]} {
  error "synth.tcl: FLOW_HOME must name the OpenROAD-flow-scripts flow folder"
}
set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
set macros {
  fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
}
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
               SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty $lib_dir/asap7sc7p5t_$group
}
foreach macro $macros {
  read_liberty $lib_dir/$macro.lib
}

read_lef -tech $platform/lef/asap7_tech_1x_201209.lef
read_lef -library $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macros {
  read_lef -library $platform/lef/$macro.lef
}

# Sources from the file list, with +incdir+ and comments understood
set sources {}
set includes {}
set list_file [open $opt(RTL_F)]
foreach line [split [read $list_file] "\n"] {
  set line [string trim [regsub {(//|#).*$} $line {}]]
  if {$line eq ""} {
    continue
  }
  if {[regexp {^\+incdir\+(.*?)\+?$} $line -> dir]} {
    lappend includes $dir
  } elseif {[regexp {^-I(.+)$} $line -> dir]} {
    lappend includes $dir
  } elseif {[string index $line 0] ni {- +}} {
    lappend sources $line
  }
}
close $list_file
if {"rtl" ni $includes} {
  lappend includes rtl
}

# A unit taken alone as top gets SET_W too, when its module declares it, so
# that a unit's layout matches the unit inside the slice of that size.
set rtl_args [list -top $opt(TOP) -define ATC_RAM_MACROS -language 1364-2005]
foreach source $sources {
  if {[file rootname [file tail $source]] ne $opt(TOP)} {
    continue
  }
  set source_file [open $source]
  set text [read $source_file]
  close $source_file
  if {[regexp {parameter\s+SET_W\M} $text]} {
    lappend rtl_args -parameter SET_W=$opt(SET_W)
  }
}
foreach dir $includes {
  lappend rtl_args -include $dir
}
read_rtl {*}$rtl_args {*}$sources

# Platform cell rules
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L} -per_port
set_design_rules -same_polarity -keep_macros
set_reset_inputs rst_n

# An array over 4096 bits that did not go through the RAM wrappers stops the
# run, because it would be built from flops.
set_memory_limit 4096
set_thread_count $opt(THREADS)

link_design $opt(TOP)
read_sdc $opt(SDC)

synthesize -effort $opt(EFFORT) -stages $opt(OUT)/stages

write_netlist $opt(OUT)/$opt(TOP).v

# Reports
# The summary and report_checks time the netlist as written, with ideal
# clocks and no buffers on wide nets. estimate.rpt adds the buffers, wires and
# clock tree that layout is expected to bring, and is the figure to quote.
report_results > $opt(OUT)/summary.rpt
report_estimate -path_count 4 > $opt(OUT)/estimate.rpt
report_worst_slack -max > $opt(OUT)/wns.rpt
report_tns -max >> $opt(OUT)/wns.rpt
report_checks -path_count 50 -format end > $opt(OUT)/endpoints.rpt
report_checks -path_count 5 > $opt(OUT)/paths.rpt
report_design_area > $opt(OUT)/area.rpt
report_cell_usage > $opt(OUT)/cells.rpt
report_memories > $opt(OUT)/memories.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $opt(OUT)/drv.rpt
