# =============================================================================
# O01.eqy : sequencer, unfed command sum cast one bit wider
# =============================================================================
#
# The sum is truncated back to its own width, so the wider cast changes no
# bit. Run through formal/mutants/eqy_mutant.sh O01.

[options]
splitnets on

[gold]
read_slang --allow-toplevel-iface-ports -F gold/sbk_ax.f --top sbk_xmul_sequencer
prep -top sbk_xmul_sequencer
memory_map
opt_clean

[gate]
read_slang --allow-toplevel-iface-ports -F gate/sbk_ax.f --top sbk_xmul_sequencer
prep -top sbk_xmul_sequencer
memory_map
opt_clean

# one partition per entry, not per bit
[partition *]
merge entry*

[strategy sat]
use sat
depth 2
