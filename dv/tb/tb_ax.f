-f rtl/sbk_ax.f
+incdir+dv/tb
dv/tb/sbk_tb_if.sv
dv/tb/sbk_tb_pkg.sv
dv/checkers/sbk_top_checker.sv
dv/tb/sbk_tb_monitors.sv
dv/tb/sbk_tb_binds.sv
dv/tb/sbk_tb.sv
