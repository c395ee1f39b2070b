# =============================================================================
# sched_job.sby : job engine kills, ends and issue bounds
# =============================================================================

[tasks]
end
issue
commit
progress

[options]
timeout 540
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
end:   read_slang -D SBK_LAYOUT_SIZE -D CHECK_END --top sbk_sched_job_formal sbk_pkg.sv sbk_sched_step.sv sbk_sched_job.sv sbk_sched_job_formal.sv
issue: read_slang -D SBK_LAYOUT_SIZE -D CHECK_ISSUE --top sbk_sched_job_formal sbk_pkg.sv sbk_sched_step.sv sbk_sched_job.sv sbk_sched_job_formal.sv
commit: read_slang -D SBK_LAYOUT_SIZE -D CHECK_COMMIT --top sbk_sched_job_formal sbk_pkg.sv sbk_sched_step.sv sbk_sched_job.sv sbk_sched_job_formal.sv
progress: read_slang -D SBK_LAYOUT_SIZE -D CHECK_PROGRESS --top sbk_sched_job_formal sbk_pkg.sv sbk_sched_step.sv sbk_sched_job.sv sbk_sched_job_formal.sv
prep -top sbk_sched_job_formal

[files]
rtl/sbk_pkg.sv
rtl/sched/sbk_sched_step.sv
rtl/sched/sbk_sched_job.sv
formal/sbk_sched_job_formal.sv
