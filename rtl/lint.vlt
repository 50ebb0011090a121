`verilator_config
// Checker modules sample the reset in disable iff, which is a synchronous use
lint_off -rule SYNCASYNCNET -file "*/rtl/check/*"
