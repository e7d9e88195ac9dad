`verilator_config
// Unused outputs of shared blocks are left open by name on purpose.
lint_off -rule PINCONNECTEMPTY
// Concurrent assertions are disabled by the asynchronous reset, which Verilator reports as sync use.
lint_off -rule SYNCASYNCNET
// Package constants are shared by every unit, and no unit uses all of them.
lint_off -rule UNUSEDPARAM -file "*skf_pkg.sv"
// Package helper functions take whole structs and read only some of their fields.
lint_off -rule UNUSEDSIGNAL -file "*skf_pkg.sv"
