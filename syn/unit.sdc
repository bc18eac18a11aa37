# Azurite-GNSS unit timing constraints (picoseconds)

set core_period 1880

# Clock the unit from its core clock port
create_clock -name core_clk -period $core_period [get_ports -quiet {clk_i core_clk_i}]
set_clock_uncertainty 40 [get_clocks core_clk]

# Budget 30% of the period to the logic around the unit, and at least 5% for hold
set unit_inputs [all_inputs -no_clocks]
set unit_outputs [all_outputs]
set_input_delay -max [expr {0.30 * $core_period}] -clock core_clk $unit_inputs
set_input_delay -min [expr {0.05 * $core_period}] -clock core_clk $unit_inputs
set_output_delay -max [expr {0.30 * $core_period}] -clock core_clk $unit_outputs
set_output_delay -min [expr {-0.05 * $core_period}] -clock core_clk $unit_outputs
