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

# The port delays count from the clock at a register of the unit, which after
# the clock tree stands for the register across the port on the same tree.
# Against the clock at the port, every input would need hold buffers for the
# whole insertion delay.
set io_reference {}
set clock_pins [all_registers -clock_pins]
if {[llength $clock_pins]} {
  set io_reference [list -reference_pin [lindex $clock_pins 0]]
}
set_input_delay -clock clk {*}$io_reference -max $in_max $data_in
set_input_delay -clock clk {*}$io_reference -min $in_min $data_in
set data_out {}
set gclk_out {}
foreach port [all_outputs] {
  if {[string match *gclk* [get_full_name $port]]} {
    lappend gclk_out $port
  } else {
    lappend data_out $port
  }
}
set_output_delay -clock clk {*}$io_reference -max $out_max $data_out
set_output_delay -clock clk {*}$io_reference -min $out_min $data_out

# Gated clock outputs of a unit timed alone (kmap_pwr) are clocks, not data
# ports, so they take no output delay.
if {[llength $gclk_out]} {
  create_generated_clock -name gclk_out -source [get_ports clk] -divide_by 1 $gclk_out
}

# Inputs have no driving cell, because slot_hold, slot_phase and the reset
# reach thousands of flops and are only buffered in layout.
set_load 0.01 [all_outputs]
