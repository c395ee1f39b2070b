# =============================================================================
# O07.eqy : feed, chip offset adds instead of subtracting 32
# =============================================================================
#
# The offset is six bits wide, and adding or subtracting 32 modulo 64 flips
# the same top bit. Run through formal/mutants/eqy_mutant.sh O07.

[options]
splitnets on

[gold]
read_slang --allow-toplevel-iface-ports -F gold/sbk_ax.f --top sbk_xmul_feed
prep -top sbk_xmul_feed
memory_map
opt_clean

[gate]
read_slang --allow-toplevel-iface-ports -F gate/sbk_ax.f --top sbk_xmul_feed
prep -top sbk_xmul_feed
memory_map
opt_clean

[strategy sat]
use sat
depth 2
