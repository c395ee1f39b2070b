rtl/sbk_pkg.sv
rtl/if/sbk_result_if.sv
rtl/if/sbk_job_if.sv
rtl/if/sbk_record_if.sv
rtl/if/sbk_kill_if.sv
rtl/peak/sbk_peak_threshold.sv
rtl/peak/sbk_peak_insert.sv
rtl/peak/sbk_peak_filter.sv
rtl/peak/sbk_peak.sv
dv/checkers/sbk_peak_checker.sv
dv/checkers/sbk_peak_list_checker.sv
dv/peak/tb_peak.sv
