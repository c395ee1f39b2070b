#!/usr/bin/env python3
# =============================================================================
# layout_snr.py : block signal-to-noise ratio at both sizes
# =============================================================================

import argparse
import sys

import numpy as np

import sbk_stats as sbk
import statistic_error as reference

K          = 4
GUARD_LAGS = 8

# =============================================================================
# One snapshot
# =============================================================================


def block_ratios(seed, log2_n, cn0, fraction):
    """|c|^2 / sigma^2 of each data and pilot block at the injected phase.

    The blocks are correlated in double precision as the datapath
    specification describes. sigma^2 is the noise power per component,
    taken from the lags outside a guard around the injected phase. A code
    period that starts 'fraction' of an output sample late is measured at
    the better of the two phases beside it.
    """
    rng = np.random.default_rng(seed)
    np_len = 1 << (log2_n - 1)
    sets = sbk.l5_sets(rng)
    carrier, rate = sbk.bin_words(log2_n, rng.uniform(-500.0, 500.0))
    start = int(rng.integers(1, 17))
    phase = int(rng.integers(0, np_len - 1))
    tier = int(rng.integers(0, 200))
    nav = 1 - 2 * rng.integers(0, 2, 64)
    length = sbk.snapshot_length(log2_n, K, start, rate) + 64
    snapshot = sbk.tiered_snapshot(rng, log2_n, sets, length, carrier, rate, cn0=cn0,
                                   boundary=start + (phase + fraction) * rate / sbk.RATE_ONE, tier=tier,
                                   nav=nav)

    z = reference.wipe(snapshot, start, rate, carrier, (K + 1) * np_len)
    guard = [(phase + lag) % np_len for lag in range(-GUARD_LAGS, GUARD_LAGS + 1)]
    ratios = []
    for code_set, pilot in ((sbk.SET_DATA, False), (sbk.SET_PILOT, True)):
        lags = reference.correlations(z, sets[code_set], K, np_len, pilot=pilot)
        noise = np.delete(lags, guard, axis=1)
        sigma_sq = np.mean(np.abs(noise) ** 2) / 2.0
        power = np.abs(lags[:, phase:phase + 2]) ** 2 / sigma_sq
        ratios += list(power[:, np.argmax(power.mean(axis=0))])
    return ratios


def block_snr_db(log2_n, cn0, seeds, first_seed, fraction):
    """Mean block mu^2 / sigma^2 in dB, with the noise's own 2 sigma^2 taken off."""
    ratios = []
    for seed in range(first_seed, first_seed + seeds):
        ratios += block_ratios(seed, log2_n, cn0, fraction)
    return 10.0 * np.log10(np.mean(ratios) - 2.0), len(ratios)

# =============================================================================
# Comparison
# =============================================================================


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--full-cn0", type=float, default=45.0)
    parser.add_argument("--layout-cn0", type=float, default=57.0)
    parser.add_argument("--full-seeds", type=int, default=20)
    parser.add_argument("--layout-seeds", type=int, default=80)
    parser.add_argument("--limit-db", type=float, default=0.5)
    parser.add_argument("--fraction", type=float, default=0.0)
    args = parser.parse_args()

    full_db, full_blocks = block_snr_db(15, args.full_cn0, args.full_seeds, 1, args.fraction)
    layout_db, layout_blocks = block_snr_db(12, args.layout_cn0, args.layout_seeds, 1001, args.fraction)
    print(f"code period {args.fraction:.2f} of an output sample off the grid")
    difference = layout_db - full_db
    print(f"full size   N 32768, {args.full_cn0:.1f} dB-Hz: block SNR {full_db:6.2f} dB over {full_blocks} blocks")
    print(f"layout size N 4096,  {args.layout_cn0:.1f} dB-Hz: block SNR {layout_db:6.2f} dB over {layout_blocks} blocks")
    print(f"difference {difference:+.2f} dB, limit {args.limit_db:.2f} dB")
    bad = abs(difference) > args.limit_db
    print("FAIL" if bad else "PASS")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
