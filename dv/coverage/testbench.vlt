`verilator_config

// Testbench code is not counted, so it adds no points to the build
coverage_off -file "*dv/top/ub_*"
coverage_off -file "*/tb/*"
coverage_off -file "*/tb_*"
