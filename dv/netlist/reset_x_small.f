-f dv/netlist/netlist_small.f
dv/netlist/tb_reset_x.sv
