# M28, narrower cast of the start offset in tracker stage A

# Both trackers are read at full size. Every flop is cut into an input (its value) and an output
# (its next value) once the asynchronous resets are turned into logic, so the miter is
# combinational and the same flop of both sides shares one input. The miter needs equal port
# lists, so a flop found on one side only stops the run.
[options]
mode prove
timeout 3600

[engines]
abc pdr

[script]
# Read the original tracker
read_slang --ignore-assertions --top ppk_track gold/core/ppk_pkg.sv gold/core/ppk_track_pkg.sv gold/prim/ppk_fifo.sv gold/core/ppk_track_interval.sv gold/core/ppk_track_entry.sv gold/core/ppk_track_link.sv gold/core/ppk_track_class.sv gold/core/ppk_track_save.sv gold/core/ppk_track.sv
prep -top ppk_track
flatten
memory_map
opt_clean

# Cut its flops
async2sync
dffunmap
splitnets -driver t:$dff %x:+[Q] t:$dff %d
autoname t:$dff %x:+[Q] t:$dff %d
select -assert-none t:$*ff* t:$*dlatch* t:$sr* t:$mem* %u %u %u t:$dff %d
expose -evert-dff t:$dff
opt_clean
select -assert-none t:$*ff* t:$*dlatch* t:$sr* t:$mem* %u %u %u
rename ppk_track gold
design -stash gold

# Read and cut the mutant the same way
read_slang --ignore-assertions --top ppk_track gate/core/ppk_pkg.sv gate/core/ppk_track_pkg.sv gate/prim/ppk_fifo.sv gate/core/ppk_track_interval.sv gate/core/ppk_track_entry.sv gate/core/ppk_track_link.sv gate/core/ppk_track_class.sv gate/core/ppk_track_save.sv gate/core/ppk_track.sv
prep -top ppk_track
flatten
memory_map
opt_clean
async2sync
dffunmap
splitnets -driver t:$dff %x:+[Q] t:$dff %d
autoname t:$dff %x:+[Q] t:$dff %d
select -assert-none t:$*ff* t:$*dlatch* t:$sr* t:$mem* %u %u %u t:$dff %d
expose -evert-dff t:$dff
opt_clean
select -assert-none t:$*ff* t:$*dlatch* t:$sr* t:$mem* %u %u %u
rename ppk_track gate
design -stash gate

# Compare every output and next value
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter

[files]
gold gold/rtl
gate gate/rtl
