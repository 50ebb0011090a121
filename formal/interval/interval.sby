# Interval runs against an exact set of ends and failing bytes, by BMC (limits in the harness).
# overflow: OVERFLOW exactly when a fifth interval counts at a new end, depth 10.
# answer: every start answered as the ends and failing bytes give it, depth 8.
# Run from this folder with the work folders outside the repository:
#   sby -f interval.sby --prefix <build>/interval

[tasks]
overflow
answer

[options]
mode bmc
overflow: depth 10
answer: depth 8

[engines]
abc bmc3

[script]
overflow: read_slang -DPPK_REDUCED -DPPK_PROVE_OVERFLOW ppk_pkg.sv ppk_track_pkg.sv ppk_track_interval.sv ppk_track_update.sv ppk_track_interval_prove.sv --top ppk_track_interval_prove
answer: read_slang -DPPK_REDUCED -DPPK_PROVE_ANSWER ppk_pkg.sv ppk_track_pkg.sv ppk_track_interval.sv ppk_track_update.sv ppk_track_interval_prove.sv --top ppk_track_interval_prove
prep -top ppk_track_interval_prove

[files]
../../rtl/core/ppk_pkg.sv
../../rtl/core/ppk_track_pkg.sv
../../rtl/core/ppk_track_interval.sv
../../rtl/core/ppk_track_update.sv
ppk_track_interval_prove.sv
