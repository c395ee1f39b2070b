# =============================================================================
# C22.eqy : scheduler, kill whole_job reset to 1 instead of 0
# =============================================================================
#
# The kill bus is a pulse, and every reader (scheduler, ingest, wipe and
# peak) takes whole_job only while valid is asserted. Valid resets to 0, and
# whole_job is loaded again in the first cycle after reset, so the reset
# value is never read. The proof top C22_kill_seen.sv gives whole_job out
# under valid, and valid a cycle late through a register of its own,
# because a port would cut valid's register out of the partition of
# whole_job. Both kill registers stay unmatched, so each partition that
# reads them holds their reset and load logic.
#
# The job engines, the descriptor check and the queue RAM hold no changed
# line and are the same black boxes on both sides. Only register outputs
# and ports keep their names, because the scheduler's many aliases of its
# ports otherwise give one bit two matches. Run through
# formal/mutants/eqy_mutant.sh C22.

[options]
splitnets on

# The scheduler's own names of its interface members repeat the ports of
# the proof top, and are left to the ports.
[match *]
gold-nomatch *kill*.valid
gold-nomatch *kill*.whole_job
gold-nomatch u_sched.submit.*
gold-nomatch u_sched.slots.*
gold-nomatch u_sched.jobs.*
gold-nomatch u_sched.error.*
gold-nomatch u_sched.contexts.*
gate-nomatch *kill*.valid
gate-nomatch *kill*.whole_job
gate-nomatch u_sched.submit.*
gate-nomatch u_sched.slots.*
gate-nomatch u_sched.jobs.*
gate-nomatch u_sched.error.*
gate-nomatch u_sched.contexts.*

[gold]
read_slang --keep-hierarchy --allow-toplevel-iface-ports -F gold/sbk_rx.f gold/macros/fakeregfile_32x46.sv gold/C22_kill_seen.sv --top sbk_sched_kill_seen
hierarchy -top sbk_sched_kill_seen
blackbox sbk_sched_job* sbk_sched_check* sbk_ram_tp*
hierarchy -top sbk_sched_kill_seen
prep -top sbk_sched_kill_seen
flatten
memory_map
opt_clean
select -set state t:$*dff* %co:+[Q] w:* %i
rename -hide w:* @state %d x:* %d

[gate]
read_slang --keep-hierarchy --allow-toplevel-iface-ports -F gate/sbk_rx.f gate/macros/fakeregfile_32x46.sv gate/C22_kill_seen.sv --top sbk_sched_kill_seen
hierarchy -top sbk_sched_kill_seen
blackbox sbk_sched_job* sbk_sched_check* sbk_ram_tp*
hierarchy -top sbk_sched_kill_seen
prep -top sbk_sched_kill_seen
flatten
memory_map
opt_clean
select -set state t:$*dff* %co:+[Q] w:* %i
rename -hide w:* @state %d x:* %d

# The partition of submit.code_busy is a plain OR of matched registers, but
# the sat strategy times out on it, so its limit is short and the partitions
# it leaves open go to PDR.
[strategy sat]
use sat
depth 2
timeout 60

[strategy pdr]
use sby
depth 2
engine abc pdr
timeout 300
