`verilator_config
// The shared package serves every unit, so most of its constants are unused here
lint_off -rule UNUSEDPARAM -file "*/ppk_pkg.sv"
