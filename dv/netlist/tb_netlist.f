rtl/sbk_pkg.sv
+incdir+dv/tb
dv/tb/sbk_tb_if.sv
dv/tb/sbk_tb_pkg.sv
dv/netlist/sbk_netlist_checker.sv
dv/netlist/sbk_netlist_binds.sv
dv/tb/sbk_tb.sv
