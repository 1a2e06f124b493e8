# Timing constraints of the controller

set clock_period 3125
set ref_period 40690

# Clocks
create_clock -name clk -period $clock_period [get_ports i_clk]

# Port delays count from a virtual copy of the controller clock. The router
# gives it the tree's arrival as latency, because the neighbours that drive
# and take these ports sit on the same tree.
create_clock -name clk_io -period $clock_period
set ref_ports [get_ports -quiet i_ref_clk]
if {[llength $ref_ports] > 0} {
  create_clock -name ref_clk -period $ref_period $ref_ports

  # Only the Gray-coded reference word crosses. One bit of it changes per
  # reference tick while its valid flag is set, and a reference reset clears
  # the Gray code an edge after the flag. Bound its path into the
  # synchronizer to one controller period, so that the bits of a sampled
  # word are never more than one cycle apart, a word is never taken from two
  # different ticks, and the flag is seen low before the code clears. A clock
  # group would leave this path untimed, so the other direction and the hold
  # check are cut instead.
  set_max_delay $clock_period -ignore_clock_latency -from [get_clocks ref_clk] -to [get_clocks clk]
  set_false_path -hold -from [get_clocks ref_clk] -to [get_clocks clk]
  set_false_path -from [get_clocks clk] -to [get_clocks ref_clk]
}

# Uncertainty
# Hold is checked between edges of one clock after the clock tree is built,
# with its skew propagated, so jitter does not apply and the hold figure
# covers only the remaining skew and variation. Setup keeps the jitter.
set_clock_uncertainty -setup 100 [all_clocks]
set_clock_uncertainty -hold 25 [all_clocks]

# Hold margin at the register-file write pins
# The read-return wires into the ports' read-data macros time up to 96 ps
# faster once extracted than on their global routes, while their paths keep
# the same cells. Add 100 ps to the hold figure at every write pin, so that
# the repairs before routing pad these ends and the repair on the extracted
# wires has little left to add beside the macros. Setup keeps the clock's
# own figure, which a pin setting would otherwise replace.
set macro_write_clocks [get_pins -quiet -hierarchical */wclk]
if {[llength $macro_write_clocks] > 0} {
  set_clock_uncertainty -setup 100 $macro_write_clocks
  set_clock_uncertainty -hold 125 $macro_write_clocks
}

# Ports: a fifth of the period outside the block, at least 20 ps held
set data_inputs {}
foreach port [all_inputs] {
  if {[lsearch -exact {i_clk i_ref_clk i_ref_rst_n} [get_name $port]] < 0} {
    lappend data_inputs $port
  }
}
set_input_delay -max [expr {$clock_period * 0.2}] -clock clk_io $data_inputs
set_input_delay -min 20 -clock clk_io $data_inputs
set_output_delay -max [expr {$clock_period * 0.2}] -clock clk_io [all_outputs]
set_output_delay -min 20 -clock clk_io [all_outputs]

# Port drive and load
# Each input is driven by a small buffer of the neighbouring block, so its
# paths see a real input edge and the first cell behind the port is sized
# for it. Every output drives a few fF of wire and pins outside the block,
# so the last driver of each DFI, AXI and interrupt output is sized for a
# load rather than left unloaded.
set port_driver BUFx2_ASAP7_75t_R
set port_load 4
set driven_inputs {}
foreach port [all_inputs] {
  if {[lsearch -exact {i_clk i_ref_clk} [get_name $port]] < 0} {
    lappend driven_inputs $port
  }
}
set_driving_cell -lib_cell $port_driver -pin Y $driven_inputs
set_load $port_load [all_outputs]

# Reference reset, a fifth of the reference period outside the block
set ref_reset [get_ports -quiet i_ref_rst_n]
if {[llength $ref_reset] > 0} {
  set_input_delay -max [expr {$ref_period * 0.2}] -clock ref_clk $ref_reset
  set_input_delay -min 20 -clock ref_clk $ref_reset
}
