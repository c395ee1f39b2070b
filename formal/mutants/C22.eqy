# =============================================================================
# C22.eqy : scheduler, kill whole_job reset to 1 instead of 0
# =============================================================================
#
# The kill bus is a pulse, and every reader (scheduler, ingest, wipe and
# peak) takes whole_job only while valid is asserted. Valid resets to 0, and
# whole_job is loaded again in the first cycle after reset, so the reset value
# is never read. The proof top C22_kill_seen.sv gives whole_job out under
# valid. Both kill registers stay unmatched, so each partition that reads
# them holds their reset and load logic. Run through
# formal/mutants/eqy_mutant.sh C22.

[options]
splitnets on

[match *]
gold-nomatch *kill*.valid *kill*.whole_job
gate-nomatch *kill*.valid *kill*.whole_job

[gold]
read_slang --allow-toplevel-iface-ports -F gold/sbk_rx.f gold/macros/fakeregfile_32x46.sv gold/C22_kill_seen.sv --top sbk_sched_kill_seen
prep -top sbk_sched_kill_seen
memory_map
opt_clean

[gate]
read_slang --allow-toplevel-iface-ports -F gate/sbk_rx.f gate/macros/fakeregfile_32x46.sv gate/C22_kill_seen.sv --top sbk_sched_kill_seen
prep -top sbk_sched_kill_seen
memory_map
opt_clean

[strategy sat]
use sat
depth 2
