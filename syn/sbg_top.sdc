# ============================================================================
# sbg_top.sdc : timing constraints of one instance
# ============================================================================

# ----------------------------------------------------------------------------
# Clock (picoseconds, 575 MHz)
# ----------------------------------------------------------------------------

set clock_period 1739
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# ----------------------------------------------------------------------------
# Ports
# ----------------------------------------------------------------------------

# Every port is registered at the far end, so 30% of the period is given to
# the outside on both sides, with a small minimum for hold.
set io_max [expr {0.3 * $clock_period}]
set io_min 20

set clock_port  [get_ports clk_i]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clock_port]
set_input_delay  -clock clk -max $io_max $data_inputs
set_input_delay  -clock clk -min $io_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]

# The reset is released through the synchronizer inside the block.
set_false_path -from [get_ports rst_ni]

# The strap is static while the instance is out of reset.
set_false_path -from [get_ports instance_id_i]

set_load 2 [all_outputs]
