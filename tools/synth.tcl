# Synthesis of ppk_top or one unit on ASAP7 at the slow corner
#
# Arguments: file list, output folder, then defines (for example PPK_REDUCED).
# SYNTH_TOP names another top module, for figures of one unit alone.

lassign $argv file_list out_dir
set top ppk_top
if {[info exists ::env(SYNTH_TOP)]} {
  set top $::env(SYNTH_TOP)
}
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
  fakeram7_128x64.lib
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

# Leave the named modules as black boxes, to time the rest of the design alone
if {[info exists ::env(SYNTH_BLACKBOX)]} {
  foreach module $::env(SYNTH_BLACKBOX) {
    read_rtl -blackbox $module
  }
}
read_rtl -top $top {*}$sources
set_design_rules -same_polarity
set_thread_count $::env(SYNTH_THREADS)

# Keep large modules apart, optimized across their borders, for figures by unit
if {[info exists ::env(SYNTH_KEEP_SIZE)]} {
  set_keep_hierarchy -all -min_size $::env(SYNTH_KEEP_SIZE) -across
}
link_design $top
read_sdc syn/constraints.sdc

# Build against a shorter period than the constraints' when SYNTH_PERIOD is set, because
# gatesyn trades any time its own layout estimate leaves for area, and that estimate ran
# about 210 ps ahead of the timing report below. Reports still time against the constraints.
set build_options [list]
if {[info exists ::env(SYNTH_PERIOD)] && $::env(SYNTH_PERIOD) ne ""} {
  lappend build_options -period $::env(SYNTH_PERIOD)
}

# Keep the inner stages when an equivalence check follows
if {[info exists ::env(SYNTH_STAGES)]} {
  synthesize -stages $::env(SYNTH_STAGES) {*}$build_options
} else {
  synthesize {*}$build_options
}
file mkdir $out_dir
write_netlist $out_dir/$top.v

report_cell_usage
report_wns -max
report_tns -max
report_worst_slack -max
report_worst_slack -min
report_checks -path_count 20 -format end
report_checks -path_count 3

# Show the worst paths between registers, which a unit's port delays do not hide
if {$top ne "ppk_top"} {
  report_checks -from [all_registers] -to [all_registers -data_pins] -path_count 20 -format end
  report_checks -from [all_registers] -to [all_registers -data_pins] -path_count 3
}

# Sum cells, flops and macros and find the worst endpoint of each kept instance
if {[info exists ::env(SYNTH_KEEP_SIZE)]} {
  set units [dict create]
  foreach cell [get_cells -hierarchical *] {
    set unit [file dirname [get_full_name $cell]]
    set ref [get_property $cell ref_name]
    dict incr units $unit
    if {[string match DFF* $ref]} {
      dict incr flops $unit
    } elseif {[string match fake* $ref]} {
      dict incr macros $unit
    }
  }
  foreach unit [lsort [dict keys $units]] {
    foreach count {flops macros} {
      if {![info exists $count] || ![dict exists [set $count] $unit]} {
        dict set $count $unit 0
      }
    }
    puts [format "unit cells %-48s %9d cells %8d flops %4d macros" $unit \
      [dict get $units $unit] [dict get $flops $unit] [dict get $macros $unit]]
  }

  # Group the lanes, so that one path stands for the same unit of every lane
  set worst [dict create]
  foreach pin [all_registers -data_pins] {
    set slack [get_property $pin slack_max]
    if {$slack >= 1e29} {
      continue
    }
    set unit [regsub -all {g_lane\[[0-9]+\]} [file dirname [file dirname [get_full_name $pin]]] {g_lane[*]}]
    if {![dict exists $worst $unit] || $slack < [lindex [dict get $worst $unit] 0]} {
      dict set worst $unit [list $slack $pin]
    }
  }
  set ranked [lsort -real -index 1 [lmap {unit entry} $worst {list $unit [lindex $entry 0] [lindex $entry 1]}]]
  foreach entry $ranked {
    puts [format "unit slack %-48s %10.1f" [lindex $entry 0] [lindex $entry 1]]
  }
  puts "Worst path of each of the 20 worst units"
  foreach entry [lrange $ranked 0 19] {
    report_checks -to [lindex $entry 2] -format end
  }
}
