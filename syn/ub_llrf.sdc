# CLOCK
set clock_period 12.5
set clock_port [get_ports clk_i]

create_clock -name clk -period $clock_period $clock_port
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold 0.10 [get_clocks clk]

# PORT BUDGETS
# The converter and bus logic outside launch and capture on the same clock.
# A quarter of the period goes to the outside in both directions, and the
# minimum values stand for the outside's shortest clock-to-output time and
# its hold requirement.
set input_delay_max [expr {0.25 * $clock_period}]
set input_delay_min 0.40
set output_delay_max [expr {0.25 * $clock_period}]
set output_delay_min -0.20

set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clock_port]

set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

# PORT ELECTRICAL
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.02 [all_outputs]

# RESET
# The layout leaves the reset pins of registers out of timing until placement
# has buffered the reset net (syn/layout/reset_untimed.tcl). That exception is
# kept out of this file because synthesis, given it, builds a different netlist
# of each build, and its self-check then proves fewer steps to that netlist.
