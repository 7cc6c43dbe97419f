# Adamite-IPE timing constraints, ASAP7 units (ps, fF)

set clock_period 1667
set clock_port [get_ports clk]
create_clock -name clk -period $clock_period $clock_port
set_clock_uncertainty 50 [get_clocks clk]

# The engine sits between registered neighbours on the ASIC, so a port gets
# about a third of the period outside the block
set input_max 550
set input_min 40
set output_max 550
set output_min 0

set data_inputs [delete_from_list [all_inputs] $clock_port]

set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# The instance number is strapped per instance at integration and never
# changes while the clock runs, so no path from it is timed. Units other than
# adm_top do not have the port.
set instance_ports [get_ports -quiet {instance_id[*]}]
if {[llength $instance_ports] > 0} {
  set_false_path -from $instance_ports
}
