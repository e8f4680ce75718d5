# Timing constraints of mms_frer, in the standard cells' units (ps, fF)

set clk_period 3200.0

# Clock
create_clock -name clk -period $clk_period [get_ports clk]
# Jitter and skew margin for setup. Hold only needs the skew part, and the full
# figure on hold put a buffer on most flop-to-flop paths.
set_clock_uncertainty -setup 50.0 [get_clocks clk]
set_clock_uncertainty -hold 10.0 [get_clocks clk]

# Port budgets
# Neighbouring blocks launch from and capture into registers on clk. We give
# them and the wiring 30% of the period and keep 70% for our side.
set io_max [expr {0.3 * $clk_period}]
set io_min 20.0
set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_n]]

set_input_delay -clock clk -max $io_max $data_inputs
set_input_delay -clock clk -min $io_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]

# Drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]

# Reset
# rst_n is asynchronous and is released inside the block through a two-stage
# synchronizer, so it has no timing relation to clk at the port. It gets the
# same delays as the other inputs and a false path from the port.
set_input_delay -clock clk -max $io_max [get_ports rst_n]
set_input_delay -clock clk -min $io_min [get_ports rst_n]
set_false_path -from [get_ports rst_n]

# Before placement the synchronized reset is one unbuffered net to every
# register, so its recovery and removal checks mean nothing until layout
# builds the reset tree. Synthesis sets MMS_TIME_DATA_ONLY and times data pins
# only. Layout sets it for placement too and takes the exception back from
# resizing on, so the routed design has its reset pins timed.
if {[info exists ::env(MMS_TIME_DATA_ONLY)] && $::env(MMS_TIME_DATA_ONLY) == 1} {
  set_false_path -to [all_registers -async_pins]
}
