`verilator_config
// Assertion disables use the asynchronous reset, which Verilator flags as a sync use of an async net
lint_off -rule SYNCASYNCNET
