`verilator_config

// package constants and helpers serve several units, and each build reads a subset
lint_off -rule UNUSEDPARAM -file "*rtl/ery_pkg.sv"
// configuration and slot helpers take whole structs and read only some fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/ery_pkg.sv"
// assertions read rst_n in disable iff, which counts as a synchronous use beside the asynchronous reset
lint_off -rule SYNCASYNCNET -file "*rtl/*" -match "*'rst_n'*"
// the units' assertions read their reset copy in disable iff, beside its asynchronous use, and the copies
// reach the units through port connections that Verilator renames
lint_off -rule SYNCASYNCNET -file "*rtl/*" -match "*'ery_pce_top.*rst_n*'*"
