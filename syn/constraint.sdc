# Velletri-MUD timing constraints

set clock_period 2034
set clock_port clk

# Budget the ports for registered logic in the neighbouring block
set input_delay_max [expr {0.30 * $clock_period}]
set input_delay_min 40
set output_delay_max [expr {0.30 * $clock_period}]
set output_delay_min -40

# Create the core clock
create_clock -name core_clock -period $clock_period [get_ports $clock_port]

# Time the ports from and to a register of this unit, so that the far side's register
# has the same clock-tree delay. Against the ideal edge, every path from an input into a
# register fails hold by the whole insertion delay once the tree is built.
set reference_pin [lindex [all_registers -clock_pins] 0]

# Constrain every other port at both ends of its window
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock core_clock -reference_pin $reference_pin $data_inputs
set_input_delay -min $input_delay_min -clock core_clock -reference_pin $reference_pin $data_inputs
set_output_delay -max $output_delay_max -clock core_clock -reference_pin $reference_pin \
  [all_outputs]
set_output_delay -min $output_delay_min -clock core_clock -reference_pin $reference_pin \
  [all_outputs]

# Drive and load the ports like neighbouring cells
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.9 [all_outputs]
