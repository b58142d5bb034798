# CLOCK
set clock_period 2780
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# PORT DELAYS
# Every unit talks to neighbouring units on the same clock, so a port gets a quarter of the
# period at most on each side and at least 50 ps of hold.
set data_inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports clk]]
set_input_delay -max 700 -clock clk $data_inputs
set_input_delay -min 50 -clock clk $data_inputs
set_output_delay -max 700 -clock clk [all_outputs]
set_output_delay -min 50 -clock clk [all_outputs]

# EXCEPTIONS
# The synchronous reset reaches every register through one net, which is buffered only at the
# first sizing after global placement. Its paths are left out until then, so that the floorplan
# repair does not size for a net that is not yet built. pnr/time_reset.tcl takes this back.
foreach reset [get_ports -quiet rst_n] {
  set_false_path -from $reset -comment "reset net unbuffered before placement"
}
