+define+SBK_TB_RX
-f rtl/sbk_rx.f
+incdir+dv/tb
dv/tb/sbk_tb_if.sv
dv/tb/sbk_tb_pkg.sv
dv/checkers/sbk_top_checker.sv
dv/checkers/sbk_top_known_checker.sv
dv/checkers/sbk_ingest_checker.sv
dv/checkers/sbk_wipe_checker.sv
dv/checkers/sbk_fft_checker.sv
dv/checkers/sbk_xmul_checker.sv
dv/checkers/sbk_comb_checker.sv
dv/checkers/sbk_comb_full_checker.sv
dv/checkers/sbk_peak_checker.sv
dv/checkers/sbk_peak_list_checker.sv
dv/checkers/sbk_async_fifo_checker.sv
dv/checkers/sbk_sched_checker.sv
dv/checkers/sbk_sched_job_checker.sv
dv/checkers/sbk_regs_checker.sv
dv/tb/sbk_tb_monitors.sv
dv/tb/sbk_tb_binds.sv
dv/tb/sbk_tb.sv
