# Interval merge with lazy caps against an exact set of ends, bounded at 12 positions (BMC
# depth 12)
[options]
mode bmc
depth 12

[engines]
smtbmc boolector

[script]
read_slang -DPPK_REDUCED ppk_pkg.sv ppk_track_pkg.sv ppk_track_interval.sv ppk_track_update.sv ppk_track_interval_prove.sv --top ppk_track_interval_prove
prep -top ppk_track_interval_prove

[files]
../../rtl/core/ppk_pkg.sv
../../rtl/core/ppk_track_pkg.sv
../../rtl/core/ppk_track_interval.sv
../../rtl/core/ppk_track_update.sv
ppk_track_interval_prove.sv
