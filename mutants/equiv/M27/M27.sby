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
# Read the original tracker. The file list names its files from the repository root, so
# [files] places it beside rtl/ and -F reads it relative to itself.
read_slang --ignore-assertions -DPPK_REDUCED --top ppk_track -F gold/ppk.f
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
select -set kept w:u_alloc.cand_valid_q* w:u_alloc.cand_mask_q* w:u_alloc.free_count_q* %u %u %ci1:+$dff[Q] t:$dff %i
select -assert-count 3 @kept
setundef -zero -init @kept
expose -evert-dff t:$dff @kept %d

# Cut at the allocation grants, so the entries after them are shared
splitnets -driver w:u_stages.alloc_ok
select -assert-count 4 w:u_stages.alloc_ok*
expose -cut w:u_stages.alloc_ok*

# Compare the next candidate mask
expose w:u_alloc.pick_mask
opt_clean
select -assert-count 3 t:$*ff* t:$*dlatch* t:$sr* t:$mem* %u %u %u
rename ppk_track gold
design -stash gold

# Read and cut the mutant the same way
read_slang --ignore-assertions -DPPK_REDUCED --top ppk_track -F gate/ppk.f
prep -top ppk_track
flatten
memory_map
opt_clean
async2sync
dffunmap
splitnets -driver t:$dff %x:+[Q] t:$dff %d
autoname t:$dff %x:+[Q] t:$dff %d
select -assert-none t:$*ff* t:$*dlatch* t:$sr* t:$mem* %u %u %u t:$dff %d
select -set kept w:u_alloc.cand_valid_q* w:u_alloc.cand_mask_q* w:u_alloc.free_count_q* %u %u %ci1:+$dff[Q] t:$dff %i
select -assert-count 3 @kept
setundef -zero -init @kept
expose -evert-dff t:$dff @kept %d
splitnets -driver w:u_stages.alloc_ok
select -assert-count 4 w:u_stages.alloc_ok*
expose -cut w:u_stages.alloc_ok*
expose w:u_alloc.pick_mask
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
select -assert-count 1 w:gate.u_alloc.cand_mask_q_* %ci1:+$dff[Q] t:$dff %i
delete w:gate.u_alloc.cand_mask_q_* %ci1:+$dff[Q] t:$dff %i
connect -set gate.u_alloc.cand_mask_q_$mux_Y_B gold.u_alloc.cand_mask_q_$mux_Y_B
opt -fast

[files]
gold/ppk.f gold/rtl/ppk.f
gold/rtl gold/rtl
gate/ppk.f gate/rtl/ppk.f
gate/rtl gate/rtl
