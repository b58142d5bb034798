# CLOCK
set clock_period 2780
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# PORT DELAYS
# Neighbouring units on the same clock take up to a quarter of the period on each side of a
# port, and at least 50 ps. Their registers hang on the same clock tree, so the delays are
# referred to the clock pin of one of the block's own registers. Before the tree is built that
# pin sees the ideal edge, and after it the pin's propagated arrival at each corner stands for
# the neighbour's launch and capture clock. A block without registers has no tree of its own, and
# its delays stay on the ideal edge at both ends.
set data_inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports clk]]
set clock_reference [lindex [all_registers -clock_pins] 0]
set reference {}
if {$clock_reference ne ""} {
  set reference [list -reference_pin $clock_reference]
}
set_input_delay -max 700 -clock clk {*}$reference $data_inputs
set_input_delay -min 50 -clock clk {*}$reference $data_inputs
set_output_delay -max 700 -clock clk {*}$reference [all_outputs]
set_output_delay -min 50 -clock clk {*}$reference [all_outputs]

# EXCEPTIONS
# The synchronous reset fans out to every register, and synthesis leaves its buffers to layout.
# Its paths are left out until the first sizing after global placement has built them, so that
# the floorplan repair and timing-driven placement do not work on unbuffered reset wires.
# pnr/time_reset.tcl takes the exception back from then on.
foreach reset [get_ports -quiet rst_n] {
  set_false_path -from $reset -comment "reset net unbuffered before placement"
}
