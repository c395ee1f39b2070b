# =============================================================================
# O11.eqy : receiver read, take compares with <= instead of <
# =============================================================================
#
# Where remaining equals room both arms give room, so the choice changes no
# value. Run through formal/mutants/eqy_mutant.sh O11.

[options]
splitnets on

# take_last shares the comparator, so it stays inside the partition of take
[match *]
gold-nomatch take_last
gate-nomatch take_last

[gold]
read_slang --allow-toplevel-iface-ports -F gold/sbk_rx.f --top sbk_ingest_rx_read
prep -top sbk_ingest_rx_read
memory_map
opt_clean

[gate]
read_slang --allow-toplevel-iface-ports -F gate/sbk_rx.f --top sbk_ingest_rx_read
prep -top sbk_ingest_rx_read
memory_map
opt_clean

[strategy sat]
use sat
depth 2
