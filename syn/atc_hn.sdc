# Timing constraints of the home node, in the units of the ASAP7 libraries (ps, fF)

set clk_period 2780
set io_max [expr {0.2 * $clk_period}]
set in_min 50
set out_min -50

# Clock
create_clock -name clk -period $clk_period [get_ports clk]

# Ports
# We budget the home node's ports like the slice's. The outside spends a fifth
# of the cycle on either side, and the negative output minimum is a 50 ps hold
# requirement at the receiving flop.
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $io_max $data_inputs
set_input_delay -clock clk -min $in_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $out_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# Strap
# slice_id is tied at integration and never changes while the home node is out
# of reset, so its paths are not timed. This also covers its direct paths into
# the address bits of the snoops and of the AXI requests. It keeps the port
# delays above like every other port.
set_false_path -from [get_ports {slice_id[*]}]

# Reset
# rst_n is a synchronous reset with the same delays as the data inputs and is
# timed in full, as in the slice. The router must buffer it.
