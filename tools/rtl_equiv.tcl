# Word-level reference and netlist of one RTL side
#
# Arguments: file list, top, output prefix, modules to leave as black boxes, then defines.
# EQUIV_LIBS lists the cell libraries. Run from the folder that holds rtl/, since the file
# list names its files from there.

lassign $argv file_list top out boxes
set defines [lrange $argv 4 end]

# Read the logic cells that the check reads too
foreach lib $::env(EQUIV_LIBS) {
  read_liberty $lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Read the sources named by the file list
set sources [list]
set handle [open $file_list r]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "//*" $line] && ![string match "#*" $line]} {
    lappend sources $line
  }
}
close $handle

# Keep constant and equal registers under their own names, so that only bits which nothing
# reads leave the pairing, and the words take no twin or constant on trust
set_keep_registers
set_register_policy keep

# Read the design. A box is named by its parameters, since the check reads no parameters on
# an instance. Values that the language leaves open, such as reads past an end, stay open in
# the words, so the check holds whatever they take.
foreach define $defines {
  read_rtl -define $define
}
foreach module $boxes {
  read_rtl -blackbox $module
}
read_rtl -boxes_by_parameters
read_rtl -top $top {*}$sources
set_thread_count $::env(SYNTH_THREADS)

# Build for area at the lowest effort and keep the words, stages and register fates
synthesize -effort 0 -stages $out.stages -words $out.words.v -removed $out.removed.tsv
write_netlist $out.net.v
report_results
