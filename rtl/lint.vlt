`verilator_config
// Unused outputs of shared blocks are left open by name on purpose.
lint_off -rule PINCONNECTEMPTY
// Concurrent assertions are disabled by the asynchronous reset, which Verilator reports as sync use.
lint_off -rule SYNCASYNCNET
