`verilator_config

// packages hold constants and helpers for every unit, and one build uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/cm_*pkg.sv"

// decode functions take full-width build parameters and use only their low bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/cm_pkg.sv" -match "*function variable*"

// the assertion macros sample rst_ni in disable iff, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET
