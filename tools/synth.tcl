# =============================================================================
# synth.tcl : gatesyn synthesis of vtnr_top at the ASAP7 slow corner
# =============================================================================

# Usage: gatesyn tools/synth.tcl OUT_DIR THREADS SOURCE_ROOT [NAME=VALUE ..]
# Run from the repository root. The RTL is read from SOURCE_ROOT/rtl, which is
# the repository root itself unless a copy of the RTL is laid out. Each
# NAME=VALUE becomes a define of the RTL.

if {[llength $argv] < 3} {
  error "usage: gatesyn tools/synth.tcl OUT_DIR THREADS SOURCE_ROOT \[NAME=VALUE ..\]"
}
set out_dir     [lindex $argv 0]
set threads     [lindex $argv 1]
set source_root [lindex $argv 2]
set defines     [lrange $argv 3 end]

if {![info exists ::env(FLOW_HOME)]} {
  error "FLOW_HOME is not set, so the ASAP7 platform cannot be found"
}
set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir  $platform/lib/NLDM
set lef_dir  $platform/lef

# =============================================================================
# Libraries
# =============================================================================

# Standard cells, RVT at the slow corner. The sequential library goes first
# because the first file sets the units (picoseconds, femtofarads).
set cell_libs [list \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz]

# Macros that the RAM wrappers can choose. Their Liberty files hold a single
# corner and are written in nanoseconds, so they are read last.
set macros {
  fakeram7_256x256 fakeram7_2048x39 fakeram7_64x256 fakeram7_128x64 fakeram7_256x32
  fakeregfile_64x64 fakeregfile_32x46
}

foreach lib $cell_libs {
  read_liberty $lib
}
foreach macro $macros {
  read_liberty $lib_dir/$macro.lib
}

read_lef -tech $lef_dir/asap7_tech_1x_201209.lef
read_lef -library $lef_dir/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macros {
  read_lef -library $lef_dir/$macro.lef
}

# Same cells as the platform keeps out of layout
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# =============================================================================
# Design
# =============================================================================

set file_list [open $source_root/rtl/vtnr.f r]
set sources {}
while {[gets $file_list line] >= 0} {
  set line [string trim $line]
  if {$line ne "" && ![string match "#*" $line] && ![string match "//*" $line]} {
    lappend sources $source_root/$line
  }
}
close $file_list

set define_options {}
foreach define $defines {
  lappend define_options -define $define
}

read_rtl -top vtnr_top -ignore_assertions {*}$define_options {*}$sources

set_design_rules -same_polarity
set_reset_inputs i_rst_n
set_thread_count $threads

read_sdc syn/vtnr.sdc

# =============================================================================
# Build
# =============================================================================

# The stages are kept as hints for the equivalence check
synthesize -stages $out_dir/stages

# =============================================================================
# Results
# =============================================================================

write_netlist $out_dir/vtnr_top.v

report_results > $out_dir/summary.rpt
report_wns -max >> $out_dir/summary.rpt
report_tns -max >> $out_dir/summary.rpt
report_checks -path_count 100000 -slack_max 0 -format end > $out_dir/endpoints.rpt
report_checks -path_count 400 -slack_max 0 -format full > $out_dir/paths.rpt

# Worst paths by kind of endpoint, so that the many macro pins on wide
# unbuffered nets do not hide the logic paths
set macro_pins [get_pins *.u_macro/*]
set register_pins [delete_from_list [all_registers -data_pins] $macro_pins]
report_checks -path_count 40 -slack_max 0 -format full -to $register_pins > $out_dir/paths_registers.rpt
report_checks -path_count 40 -slack_max 0 -format full -to [all_outputs] > $out_dir/paths_outputs.rpt
report_checks -path_count 40 -format full -to $macro_pins > $out_dir/paths_macros.rpt
report_checks -path_count 40 -format full -from [get_cells *.u_macro] > $out_dir/paths_macro_reads.rpt
report_checks -path_count 1 -format full > $out_dir/worst.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_design_area > $out_dir/area.rpt
report_cell_usage >> $out_dir/area.rpt
report_memories > $out_dir/memories.rpt
report_check_types > $out_dir/drv.rpt
