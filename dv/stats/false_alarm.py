#!/usr/bin/env python3
# =============================================================================
# false_alarm.py : per-phase false-alarm rate on the model
# =============================================================================

import argparse
import sys

import numpy as np

import sbk_stats as sbk

P_FA = 1.0e-2
K    = 6


def threshold_factor(k, p_fa):
    """T = K ln(N_eff / P_fa) with ln N_eff = 0.6 K - 0.42, in 4 fractional bits."""
    return int(round(16.0 * k * (0.6 * k - 0.42 - np.log(p_fa))))


def gaussian_rate(k, factor, phases, rng, chunk=100000):
    """Rate on complex Gaussian operands of unit mean power, the exact noise mean."""
    signs = 1 - 2 * ((np.arange(1 << (k - 1))[:, None] >> np.arange(k - 1)) & 1)
    patterns = np.hstack([np.ones((len(signs), 1)), signs])
    above = 0
    for _ in range(phases // chunk):
        operand = rng.standard_normal((k, chunk)) + 1j * rng.standard_normal((k, chunk))
        power = np.abs(patterns @ operand) ** 2 / 2.0
        above += np.count_nonzero(power.max(axis=0) > factor / 16.0)
    return above / (phases // chunk * chunk)


def noise_job(binary, seed, log2_n, bins, log2_w, factor):
    """Exhaustive K = 6 job on a noise-only snapshot: (phases above, phases)."""
    rng = np.random.default_rng(seed)
    sets = sbk.l5_sets(rng)

    # bins 1 kHz apart, so that their block correlations are uncorrelated
    low_hz = rng.uniform(-1500.0, 1500.0)
    f0, r0 = sbk.bin_words(log2_n, low_hz)
    f1, r1 = sbk.bin_words(log2_n, low_hz + 1000.0)
    df, dr = (f1 - f0) & 0xFFFFFFFF, (r1 - r0) & 0xFFFFFFFF
    rate_last = (r0 + (bins - 1) * dr) & 0xFFFFFFFF
    start = int(rng.integers(1, 17))
    length = sbk.snapshot_length(log2_n, K, start, max(r0, rate_last)) + int(rng.integers(0, 600))

    snapshot = sbk.tiered_snapshot(rng, log2_n, sets, length, f0, r0)
    w0 = int(rng.integers(0, 1 << (log2_n - 1)))
    desc = sbk.descriptor(sbk.MODE_EXHAUSTIVE, int(rng.integers(0, 2)), K, log2_w, bins, w0,
                          f0, df, r0, dr, start, length, factor)
    record, _ = sbk.run_model(binary, log2_n, sets, snapshot, desc)
    if record[1] & 0xFF != bins or (record[0] >> 16) & 0xF != 0:
        raise RuntimeError(f"seed {seed}: record words 0x{record[0]:08x} 0x{record[1]:08x}")
    return record[4], bins << log2_w


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("model")
    parser.add_argument("--seeds", type=int, default=100)
    parser.add_argument("--first-seed", type=int, default=1)
    parser.add_argument("--log2-n", type=int, default=15)
    parser.add_argument("--bins", type=int, default=8)
    parser.add_argument("--log2-w", type=int, default=11)
    parser.add_argument("--group", type=int, default=0,
                        help="also report runs of this many jobs, as the top-level test makes")
    args = parser.parse_args()

    factor = threshold_factor(K, P_FA)
    print(f"K {K}, P_fa {P_FA}, T {factor}/16 = {factor / 16.0:.4f}, N {1 << args.log2_n}, "
          f"W {1 << args.log2_w}, {args.bins} bins, {args.seeds} seeds from {args.first_seed}")

    ideal = gaussian_rate(K, factor, 1000000, np.random.default_rng(0))
    print(f"Gaussian operands with the exact noise mean: rate {ideal:.5f} over 1,000,000 phases")

    above = []
    phases = 0
    for seed in range(args.first_seed, args.first_seed + args.seeds):
        count, searched = noise_job(args.model, seed, args.log2_n, args.bins, args.log2_w, factor)
        above.append(count)
        phases = searched
        print(f"seed {seed}: {count} of {searched} phases above")

    # Jobs are independent, so the interval comes from their spread, which
    # includes the noise mean's own error and the correlation of near phases.
    per_job = np.array(above) / phases
    rate = per_job.mean()
    spread = per_job.std(ddof=1) if len(per_job) > 1 else np.inf
    half = 1.96 * spread / np.sqrt(len(per_job))
    print(f"rate {rate:.5f} over {len(per_job) * phases} phases, 95 % interval {rate - half:.5f} "
          f"to {rate + half:.5f} (normal approximation), spread of one job {spread / rate:.1%}")

    if args.group > 1:
        runs = per_job[:len(per_job) // args.group * args.group].reshape(-1, args.group).mean(axis=1)
        outside = np.count_nonzero((runs < 0.5 * P_FA) | (runs > 2.0 * P_FA))
        print(f"runs of {args.group} jobs: spread {runs.std(ddof=1) / rate:.1%}, "
              f"{outside} of {len(runs)} outside the factor of two")

    if not 0.5 * P_FA <= rate <= 2.0 * P_FA:
        print(f"FAIL rate {rate:.5f} outside {0.5 * P_FA} to {2.0 * P_FA}")
        return 1
    print(f"PASS rate {rate:.5f} within a factor of two of {P_FA}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
