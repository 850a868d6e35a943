lassign $argv top filelist sdc outdir
foreach name {SYNTH_LIBS SYNTH_DONT_USE SYNTH_KEEP SYNTH_THREADS} {
  if {![info exists ::env($name)]} {
    error "$name is not set"
  }
}

# LIBRARIES
# The standard cells come first because the first library sets the time unit.
foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}

# DESIGN
set sources {}
set list_file [open $filelist r]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "#*" $line] && ![string match "//*" $line]} {
    lappend sources $line
  }
}
close $list_file

read_rtl -top $top -ignore_assertions {*}$sources
set_dont_use $::env(SYNTH_DONT_USE)
# Every macro of the source stays, even one whose data nothing reads, so the
# equivalence check can pair the macros of the netlist with those of the source.
set_design_rules -same_polarity -no_loops -keep_macros
set_reset_inputs rst_ni
set_thread_count $::env(SYNTH_THREADS)

# Units stay as modules so that area and paths can be read per unit.
set kept {}
foreach module $::env(SYNTH_KEEP) {
  if {$module ne $top} {
    lappend kept $module
  }
}
if {[llength $kept] > 0} {
  set_keep_hierarchy {*}$kept
}

# Buffer trees are built here, although placement removes and rebuilds them,
# so that the timing reports of this netlist do not show unbuffered fan-out.
# The netlist is built for 92% of the period. Built for the whole period, it
# met the synthesizer's own layout estimate by a few ps while the timing
# reports of the written netlist missed by up to 70 ps, on paths that moved
# with every change of the text. The reports still time the full period.
set_layout_estimate -figures {hand_over 0 pin_trees 4 aim 0.92}

read_sdc $sdc

# The stages guide the equivalence checker and leave the netlist as it is.
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  synthesize -stages $::env(SYNTH_STAGES)
} else {
  synthesize
}

# REPORTS
report_results > $outdir/results.rpt
report_cell_usage > $outdir/cells.rpt
report_design_area > $outdir/area.rpt
report_memories > $outdir/memories.rpt
report_estimate -path_count 4 > $outdir/estimate.rpt
report_checks -group_path_count 20 > $outdir/timing.rpt
report_checks -group_path_count 200 -format end > $outdir/endpoints.rpt
report_checks -slack_max 0 -group_path_count 1000000 -format end > $outdir/failing.rpt

# Register and macro paths apart from port paths, whose budgets only hold at the top.
set registers [all_registers]
report_checks -from $registers -to $registers -group_path_count 20 > $outdir/timing_internal.rpt
report_checks -from $registers -to $registers -slack_max 0 -group_path_count 1000000 \
  -format end > $outdir/failing_internal.rpt
report_checks -from [all_inputs] -group_path_count 10 > $outdir/timing_inputs.rpt
report_checks -to [all_outputs] -group_path_count 10 > $outdir/timing_outputs.rpt
report_check_types > $outdir/design_rules.rpt
report_self_check > $outdir/self_check.rpt

write_netlist $outdir/netlist.v
