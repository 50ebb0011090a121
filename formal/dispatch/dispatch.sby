# Dispatcher ordering proofs
#
# Sizes come from PPK_FORMAL: 2 rings, 4-entry windows, 4 job tags and 4 lanes, with 3 flows.
# prove: one job per flow in flight, window order within a flow, release before the next
# dispatch, no job lost or duplicated, completion entries below the ring size. Unbounded,
# by k-induction of depth 3.
# progress: an eligible job leaves within PROGRESS_BOUND (24 cycles) while every port is ready,
# releases come within 2 cycles, completion records are consumed at once and every ring weight
# is 0 or 1. Unbounded, by k-induction of depth 13.
# weighted: the same with ring weights of 0 to 3, which may change in any cycle, within
# 40 cycles. Unbounded, by k-induction of depth 14.
# The helper invariants make both progress tasks inductive in 10 and 11 steps, so their depth
# can stay below the bound.
# Run from this folder with the work folders outside the repository:
#   sby -f dispatch.sby --prefix <build>/dispatch

[tasks]
prove
progress
weighted

[options]
mode prove
prove: depth 3
progress: depth 13
weighted: depth 14

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -DPPK_FORMAL ppk_pkg.sv ppk_rr_arb.sv ppk_wrr_arb.sv ppk_ram_1r1w.sv ppk_skid.sv ppk_dispatch_window.sv ppk_dispatch.sv ppk_dispatch_formal.sv --top ppk_dispatch_formal
progress: read_slang -DPPK_FORMAL -DPPK_PROGRESS ppk_pkg.sv ppk_rr_arb.sv ppk_wrr_arb.sv ppk_ram_1r1w.sv ppk_skid.sv ppk_dispatch_window.sv ppk_dispatch.sv ppk_dispatch_formal.sv --top ppk_dispatch_formal
weighted: read_slang -DPPK_FORMAL -DPPK_PROGRESS -DPPK_WEIGHTED ppk_pkg.sv ppk_rr_arb.sv ppk_wrr_arb.sv ppk_ram_1r1w.sv ppk_skid.sv ppk_dispatch_window.sv ppk_dispatch.sv ppk_dispatch_formal.sv --top ppk_dispatch_formal
prep -top ppk_dispatch_formal
flatten
memory_map
opt -full
opt_clean -purge

[files]
../../rtl/core/ppk_pkg.sv
../../rtl/prim/ppk_rr_arb.sv
../../rtl/prim/ppk_wrr_arb.sv
../../rtl/prim/ppk_ram_1r1w.sv
../../rtl/prim/ppk_skid.sv
../../rtl/core/ppk_dispatch_window.sv
../../rtl/core/ppk_dispatch.sv
ppk_dispatch_formal.sv
