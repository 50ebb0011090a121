# M27, allocation candidates kept valid in the tracker

# Both trackers are read at the reduced size (32 entries, EVENT_RESERVE 17). Every flop is cut
# into a shared input and a compared next value, as for M28, except the three that the mutant's
# argument rests on: cand_valid_q, cand_mask_q and free_count_q. These stay flops, start at
# their reset value 0, and are checked by k-induction.
#
# The miter needs equal port lists, so a flop or cut found on one side only stops the run.
[options]
mode prove
depth 3
timeout 3600

[engines]
smtbmc bitwuzla

[script]
# Read the original tracker
read_slang --ignore-assertions -DPPK_REDUCED --top ppk_track gold/core/ppk_pkg.sv gold/core/ppk_track_pkg.sv gold/prim/ppk_fifo.sv gold/core/ppk_track_interval.sv gold/core/ppk_track_entry.sv gold/core/ppk_track_link.sv gold/core/ppk_track_class.sv gold/core/ppk_track_save.sv gold/core/ppk_track.sv
prep -top ppk_track
flatten
memory_map
opt_clean

# Keep the allocation flops and cut the others
async2sync
dffunmap
splitnets -driver t:$dff %x:+[Q] t:$dff %d
autoname t:$dff %x:+[Q] t:$dff %d
select -assert-none t:$*ff* t:$*dlatch* t:$sr* t:$mem* %u %u %u t:$dff %d
select -set kept w:cand_valid_q* w:cand_mask_q* w:free_count_q* %u %u %ci1:+$dff[Q] t:$dff %i
select -assert-count 3 @kept
setundef -zero -init @kept
expose -evert-dff t:$dff @kept %d

# Cut at the allocation grants, so the entries after them are shared
splitnets -driver w:alloc_ok
select -assert-count 4 w:alloc_ok*
expose -cut w:alloc_ok*

# Compare the next candidate mask
expose w:pick_mask
opt_clean
select -assert-count 3 t:$*ff* t:$*dlatch* t:$sr* t:$mem* %u %u %u
rename ppk_track gold
design -stash gold

# Read and cut the mutant the same way
read_slang --ignore-assertions -DPPK_REDUCED --top ppk_track gate/core/ppk_pkg.sv gate/core/ppk_track_pkg.sv gate/prim/ppk_fifo.sv gate/core/ppk_track_interval.sv gate/core/ppk_track_entry.sv gate/core/ppk_track_link.sv gate/core/ppk_track_class.sv gate/core/ppk_track_save.sv gate/core/ppk_track.sv
prep -top ppk_track
flatten
memory_map
opt_clean
async2sync
dffunmap
splitnets -driver t:$dff %x:+[Q] t:$dff %d
autoname t:$dff %x:+[Q] t:$dff %d
select -assert-none t:$*ff* t:$*dlatch* t:$sr* t:$mem* %u %u %u t:$dff %d
select -set kept w:cand_valid_q* w:cand_mask_q* w:free_count_q* %u %u %ci1:+$dff[Q] t:$dff %i
select -assert-count 3 @kept
setundef -zero -init @kept
expose -evert-dff t:$dff @kept %d
splitnets -driver w:alloc_ok
select -assert-count 4 w:alloc_ok*
expose -cut w:alloc_ok*
expose w:pick_mask
opt_clean
select -assert-count 3 t:$*ff* t:$*dlatch* t:$sr* t:$mem* %u %u %u
rename ppk_track gate
design -stash gate

# Compare every output, next value and grant
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter

# Share one candidate mask flop. Both sides load it from pick_mask, which the miter compares,
# and reset it to 0, so the two copies never differ before the miter fails. With two flops the
# induction has to find the masks equal through the whole pick logic, and its step had not
# finished after seven minutes, against three minutes with one.
select -assert-count 1 w:gate.cand_mask_q_* %ci1:+$dff[Q] t:$dff %i
delete w:gate.cand_mask_q_* %ci1:+$dff[Q] t:$dff %i
connect -set gate.cand_mask_q_$mux_Y_B gold.cand_mask_q_$mux_Y_B
opt -fast

[files]
gold gold/rtl
gate gate/rtl
