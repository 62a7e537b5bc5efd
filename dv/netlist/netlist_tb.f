+incdir+.
lhn_netlist_pkg.sv
lhn_netlist_memory.sv
lhn_netlist_tb.sv
