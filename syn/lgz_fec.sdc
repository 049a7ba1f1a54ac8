# Legazpi-FEC timing constraints (time unit: ps)

set clock_period 2500
set input_max 500
set input_min 50
set output_max 500
set output_min 50

# Check recovery and removal at every asynchronous reset pin
set ::sta_recovery_removal_checks_enabled 1

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Data ports, with separate minimum and maximum delays
set data_inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports clk]]
set data_inputs [lsearch -all -inline -not -exact $data_inputs [get_ports rst_n]]
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# Time rst_n as the reset synchronizer's output, launched by clk. The latest
# release comes 500 ps after the edge, the synchronizer's clock-to-Q of
# about 100 ps at the slow corner and 400 ps for the block's reset buffer
# tree and wire to a unit. The earliest comes 50 ps after the edge, the
# clock-to-Q of about 40 ps at the fast corner and one buffer.
set reset_max $input_max
set reset_min $input_min
set_input_delay -max $reset_max -clock clk [get_ports rst_n]
set_input_delay -min $reset_min -clock clk [get_ports rst_n]

# In the whole block rst_n reaches only the synchronizer, whose first
# stages take it asynchronously by design, so leave that path untimed.
# The release from the synchronizer's last stage is timed like any
# register path.
set reset_sync [get_cells -quiet {u_rst_sync.* u_rst_sync/*}]
if {[llength $reset_sync] > 0} {
  set_false_path -from [get_ports rst_n] -to $reset_sync
}
