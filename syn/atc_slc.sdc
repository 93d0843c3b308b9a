# Timing constraints of the slice, in the units of the ASAP7 libraries (ps, fF)

set clk_period 2780
set io_max [expr {0.2 * $clk_period}]
set in_min 50
set out_min -50

# Clock
create_clock -name clk -period $clk_period [get_ports clk]

# Ports
# Every port gets a min and a max delay. The outside spends a fifth of the
# cycle on either side, and the negative output minimum is a 50 ps hold
# requirement at the receiving flop.
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $io_max $data_inputs
set_input_delay -clock clk -min $in_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $out_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# Strap
# slice_id is tied at integration and never changes while the slice is out
# of reset, so its paths are not timed. It keeps the port delays above like
# every other port. A unit laid out alone may not have it.
set strap_ports [get_ports -quiet {slice_id[*]}]
if {[llength $strap_ports] > 0} {
  set_false_path -from $strap_ports
}

# Reset
# rst_n is a synchronous reset with the same delays as the data inputs. It
# fans out to every control register, so it is timed in full and the router
# must buffer it. We add no exception, because a reset released in different
# cycles would start units out of step.
