`verilator_config

// The assertion macros disable every property while rst_ni is low, which
// reads the asynchronous reset on the clock. The lint run without assertions
// keeps this rule on for the design logic.
lint_off -rule SYNCASYNCNET -file "*rtl/*.sv" -match "*'rst_ni'*"

// The CORDIC latency checks look back over its whole pipeline depth. The cost
// is simulation time only.
lint_off -rule TICKCOUNT -file "*rtl/ub_cordic_vec.sv"
