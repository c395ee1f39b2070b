rtl/fft/sbk_fft_pkg.sv
rtl/fft/sbk_fft_twiddle_rom.sv
rtl/fft/sbk_fft_delay.sv
rtl/fft/sbk_fft_sdf.sv
rtl/fft/sbk_fft_cross.sv
rtl/fft/sbk_fft_rotate.sv
rtl/fft/sbk_fft_twiddle.sv
rtl/fft/sbk_fft_frames.sv
rtl/fft/sbk_fft.sv
