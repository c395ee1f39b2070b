rtl/common/sbk_ram_sp.sv
rtl/common/sbk_ram_tp.sv
dv/macros/sbk_ram_harness.sv
dv/macros/sbk_ram_tb.sv
