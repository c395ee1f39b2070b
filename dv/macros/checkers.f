dv/macros/sbk_ram_sp_checker.sv
dv/macros/sbk_ram_tp_checker.sv
