# =============================================================================
# O04.eqy : twiddle, partial product loop runs one term past the end
# =============================================================================
#
# The extra term reads and writes out of range, which changes no register.
# Run through formal/mutants/eqy_mutant.sh O04.

# The coefficient table is the same file on both sides and stays a black box.

[options]
splitnets on

[gold]
read_slang --allow-toplevel-iface-ports --blackboxed-module sbk_fft_twiddle_rom -F gold/sbk_ax.f --top sbk_fft_twiddle
prep -top sbk_fft_twiddle
opt_clean

[gate]
read_slang --allow-toplevel-iface-ports --blackboxed-module sbk_fft_twiddle_rom -F gate/sbk_ax.f --top sbk_fft_twiddle
prep -top sbk_fft_twiddle
opt_clean

[strategy sat]
use sat
depth 2
