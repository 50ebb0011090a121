# Pupuke-DPI timing constraints, times in ps

set clock_period 2780
set input_max 700
set input_min 40
set output_max 700
set output_min 40

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Time every data port against the clock
set data_inputs [list]
foreach port [all_inputs] {
  set name [get_name $port]
  if {$name ne "clk" && $name ne "rst_n"} {
    lappend data_inputs $port
  }
}
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# The reset enters through the synchronizer, so only its release is timed
set_false_path -from [get_ports rst_n]
