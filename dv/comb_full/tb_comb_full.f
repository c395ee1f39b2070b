rtl/sbk_pkg.sv
rtl/if/sbk_plane_if.sv
rtl/if/sbk_result_if.sv
rtl/if/sbk_kill_if.sv
rtl/common/sbk_ram_sp.sv
rtl/common/sbk_ram_tp.sv
-f rtl/comb/sbk_comb.f
dv/checkers/sbk_comb_checker.sv
dv/checkers/sbk_comb_full_checker.sv
dv/comb_full/tb_comb_full.sv
