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
# Read the original tracker. The file list names its files from the repository root, so
# [files] places it beside rtl/ and -F reads it relative to itself.
read_slang --ignore-assertions --unroll-limit 100000 --top ppk_track -F gold/ppk.f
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
read_slang --ignore-assertions --unroll-limit 100000 --top ppk_track -F gate/ppk.f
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
gold/ppk.f gold/rtl/ppk.f
gold/rtl gold/rtl
gate/ppk.f gate/rtl/ppk.f
gate/rtl gate/rtl
