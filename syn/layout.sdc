# CLOCK
set clock_period 2780
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# PORT DELAYS
# Neighbouring units on the same clock take up to a quarter of the period on each side of a
# port, and at least 50 ps. The delays are referred to the ideal clock edge, as no clock latency is
# set at the ports, while the registers are timed on the propagated clock after clock tree
# synthesis. Input setup slack is therefore overstated by the clock insertion delay, and input
# hold is padded by it.
set data_inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports clk]]
set_input_delay -max 700 -clock clk $data_inputs
set_input_delay -min 50 -clock clk $data_inputs
set_output_delay -max 700 -clock clk [all_outputs]
set_output_delay -min 50 -clock clk [all_outputs]

# EXCEPTIONS
# The synchronous reset fans out to every register, and synthesis leaves its buffers to layout.
# Its paths are left out until the first sizing after global placement has built them, so that
# the floorplan repair and timing-driven placement do not work on unbuffered reset wires.
# pnr/time_reset.tcl takes the exception back from then on.
foreach reset [get_ports -quiet rst_n] {
  set_false_path -from $reset -comment "reset net unbuffered before placement"
}
