set period 10.417
set in_max 2.5
set in_min 0.2
set out_max 2.5
set out_min 0.2

# A unit timed alone takes its gated clocks as ports (gclk_*), which carry the
# same clock as clk.
set clock_ports [get_ports -quiet {clk gclk_*}]
create_clock -name clk -period $period $clock_ports
set_clock_uncertainty 0.2 [get_clocks clk]

# port budgets
set data_in {}
foreach port [all_inputs] {
  if {[lsearch -exact $clock_ports $port] < 0} {
    lappend data_in $port
  }
}
set_input_delay -clock clk -max $in_max $data_in
set_input_delay -clock clk -min $in_min $data_in
set_output_delay -clock clk -max $out_max [all_outputs]
set_output_delay -clock clk -min $out_min [all_outputs]

# Inputs have no driving cell, because slot_hold, slot_phase and the reset
# reach thousands of flops and are only buffered in layout.
set_load 0.01 [all_outputs]
