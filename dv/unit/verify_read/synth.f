// Word and index read steps alone, paths from the repository root
rtl/core/ppk_pkg.sv
rtl/core/ppk_verify_read.sv
dv/unit/verify_read/ppk_verify_read_word.sv
dv/unit/verify_read/ppk_verify_read_index.sv
