# =============================================================================
# sched_queue.sby : descriptor queue order, depth and named resources
# =============================================================================

[tasks]
order
depth
owner
flush

[options]
mode prove
depth 4
timeout 540

[engines]
smtbmc bitwuzla

[script]
order: read_slang -D SBK_LAYOUT_SIZE -D CHECK_ORDER --top sbk_sched_queue_formal sbk_pkg.sv sbk_submit_if.sv sbk_slot_if.sv sbk_job_if.sv sbk_kill_if.sv sbk_error_if.sv sbk_ctx_if.sv sbk_ram_tp_formal.sv sbk_sched_step.sv sbk_sched_job.sv sbk_sched_check.sv sbk_sched.sv sbk_sched_queue_formal.sv
depth: read_slang -D SBK_LAYOUT_SIZE -D CHECK_DEPTH --top sbk_sched_queue_formal sbk_pkg.sv sbk_submit_if.sv sbk_slot_if.sv sbk_job_if.sv sbk_kill_if.sv sbk_error_if.sv sbk_ctx_if.sv sbk_ram_tp_formal.sv sbk_sched_step.sv sbk_sched_job.sv sbk_sched_check.sv sbk_sched.sv sbk_sched_queue_formal.sv
owner: read_slang -D SBK_LAYOUT_SIZE -D CHECK_OWNER --top sbk_sched_queue_formal sbk_pkg.sv sbk_submit_if.sv sbk_slot_if.sv sbk_job_if.sv sbk_kill_if.sv sbk_error_if.sv sbk_ctx_if.sv sbk_ram_tp_formal.sv sbk_sched_step.sv sbk_sched_job.sv sbk_sched_check.sv sbk_sched.sv sbk_sched_queue_formal.sv
flush: read_slang -D SBK_LAYOUT_SIZE -D CHECK_FLUSH --top sbk_sched_queue_formal sbk_pkg.sv sbk_submit_if.sv sbk_slot_if.sv sbk_job_if.sv sbk_kill_if.sv sbk_error_if.sv sbk_ctx_if.sv sbk_ram_tp_formal.sv sbk_sched_step.sv sbk_sched_job.sv sbk_sched_check.sv sbk_sched.sv sbk_sched_queue_formal.sv
prep -top sbk_sched_queue_formal
cutpoint sbk_sched_queue_formal/u_sched.job_idle sbk_sched_queue_formal/u_sched.job_number
cutpoint sbk_sched_queue_formal/u_sched.job_end_req sbk_sched_queue_formal/u_sched.job_end_status
cutpoint sbk_sched_queue_formal/u_sched.job_end_fail_bin sbk_sched_queue_formal/u_sched.job_ready
cutpoint sbk_sched_queue_formal/u_sched.job_desc sbk_sched_queue_formal/u_sched.job_more
cutpoint sbk_sched_queue_formal/u_sched.job_steady sbk_sched_queue_formal/u_sched.job_kill_req
cutpoint sbk_sched_queue_formal/u_sched.job_kill_whole sbk_sched_queue_formal/u_sched.job_kill_bin
cutpoint sbk_sched_queue_formal/u_sched.job_issue_noise sbk_sched_queue_formal/u_sched.job_issue_bin
cutpoint sbk_sched_queue_formal/u_sched.job_issue_carrier sbk_sched_queue_formal/u_sched.job_issue_rate
cutpoint sbk_sched_queue_formal/u_sched.job_issue_safe sbk_sched_queue_formal/u_sched.job_issue_last
owner: cutpoint sbk_sched_queue_formal/u_sched.check_sets sbk_sched_queue_formal/u_sched.check_slots
opt_clean

[files]
rtl/sbk_pkg.sv
rtl/if/sbk_submit_if.sv
rtl/if/sbk_slot_if.sv
rtl/if/sbk_job_if.sv
rtl/if/sbk_kill_if.sv
rtl/if/sbk_error_if.sv
rtl/if/sbk_ctx_if.sv
formal/sbk_ram_tp_formal.sv
rtl/sched/sbk_sched_step.sv
rtl/sched/sbk_sched_job.sv
rtl/sched/sbk_sched_check.sv
rtl/sched/sbk_sched.sv
formal/sbk_sched_queue_formal.sv
