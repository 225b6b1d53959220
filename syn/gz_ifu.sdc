# ==============================================================================
# gz_ifu.sdc: core clock and port delays
# ==============================================================================

# ------------------------------------------------------------------------------
# Clock
# ------------------------------------------------------------------------------

# times in picoseconds
set clock_name   core_clk
set clock_port   clk_i
set clock_period 2500

create_clock -name $clock_name -period $clock_period [get_ports $clock_port]

# ------------------------------------------------------------------------------
# Port delays
# ------------------------------------------------------------------------------

# Every port meets a register of the core, the L2 or the walker through some
# logic of theirs. Allowing that logic 40 % of the period keeps 60 % for the
# block, and the 5 % minimum stands for the shortest path of a neighbour, so
# hold is checked at the ports as well.
set port_delay_max [expr {0.40 * $clock_period}]
set port_delay_min [expr {0.05 * $clock_period}]

set clock_object [get_ports $clock_port]
set data_inputs  [lsearch -inline -all -not -exact [all_inputs] $clock_object]

set_input_delay  -clock $clock_name -max $port_delay_max $data_inputs
set_input_delay  -clock $clock_name -min $port_delay_min $data_inputs
set_output_delay -clock $clock_name -max $port_delay_max [all_outputs]
set_output_delay -clock $clock_name -min $port_delay_min [all_outputs]

# ------------------------------------------------------------------------------
# Reset
# ------------------------------------------------------------------------------

# rst_ni keeps the port delays above, so its release is timed by recovery and
# removal at the asynchronous reset pins, and the ready outputs and RAM
# requests that it qualifies are timed as data. The reset net is buffered in
# the layout.
