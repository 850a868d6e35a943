`verilator_config
// Assertions read the asynchronous reset in disable iff, which Verilator
// counts as a synchronous use. No flop in the design takes a synchronous reset.
lint_off -rule SYNCASYNCNET
