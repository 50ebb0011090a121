# Synthesis of ppk_top on ASAP7 at the slow corner
#
# Arguments: file list, output folder, then defines (for example PPK_REDUCED)

lassign $argv file_list out_dir
set defines [lrange $argv 2 end]
set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM

# Read the cells, slow corner, macros last
foreach lib {
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  fakeram7_256x256.lib
  fakeram7_64x256.lib
  fakeregfile_128x64.lib
  fakeregfile_64x64.lib
} {
  read_liberty $lib_dir/$lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Read the sources named by the file list
set sources [list]
set handle [open $file_list r]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
    continue
  }
  lappend sources $line
}
close $handle

# Keep small FIFOs and buffers in registers; every larger array sits in a RAM wrapper
set_memory_limit 16384

read_rtl -define PPK_SRAM_MACROS
foreach define $defines {
  read_rtl -define $define
}
read_rtl -top ppk_top {*}$sources
set_design_rules -same_polarity
set_thread_count $::env(SYNTH_THREADS)
link_design ppk_top
read_sdc syn/constraints.sdc

# Keep the inner stages when an equivalence check follows
if {[info exists ::env(SYNTH_STAGES)]} {
  synthesize -stages $::env(SYNTH_STAGES)
} else {
  synthesize
}
file mkdir $out_dir
write_netlist $out_dir/ppk_top.v

report_cell_usage
report_wns -max
report_tns -max
report_worst_slack -max
report_worst_slack -min
report_checks -path_count 20 -format end
report_checks -path_count 3
