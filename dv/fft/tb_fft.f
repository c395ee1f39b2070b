rtl/sbk_pkg.sv
rtl/if/sbk_frame_if.sv
rtl/common/sbk_ram_sp.sv
rtl/common/sbk_ram_tp.sv
-f rtl/fft/sbk_fft.f
dv/fft/tb_fft.sv
