`verilator_config

// This pass compiles the assertions out, so a signal or parameter that only an
// assertion reads looks unused here. The pass with assertions checks unused
// signals and parameters.
lint_off -rule UNUSEDSIGNAL
lint_off -rule UNUSEDPARAM
