[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
read_slang ppk_pkg.sv ppk_rsm_slots.sv ppk_refcount_formal.sv --top ppk_refcount_formal
prep -top ppk_refcount_formal

[files]
../../rtl/core/ppk_pkg.sv
../../rtl/core/ppk_rsm_slots.sv
ppk_refcount_formal.sv
