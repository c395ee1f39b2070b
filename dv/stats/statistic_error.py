#!/usr/bin/env python3
# =============================================================================
# statistic_error.py : dual-mode statistic of the model against double precision
# =============================================================================

import argparse
import sys

import numpy as np

import sbk_stats as sbk

K          = 10
LOG2_W     = 6
LIMIT_DB   = 0.3

# Fixed-point scale of a correlation: the resampler output is 16 times the
# sample value, the carrier table has an amplitude of 127 and a replica chip
# is 65536. A statistic word is therefore |S|^2 times this gain squared.
GAIN = 16.0 * 127.0 * 65536.0

# =============================================================================
# Double-precision datapath
# =============================================================================


def wipe(snapshot, start, rate, carrier, count):
    """Output samples 0 to count - 1 of one bin, resampled and carrier removed."""
    codes = snapshot.astype(np.int64)
    x = (2.0 * (codes & 15) - 15.0) + 1j * (2.0 * (codes >> 4) - 15.0)

    j = np.arange(count, dtype=np.int64)
    position = start * sbk.RATE_ONE + j * rate
    m = position >> 30
    u = (position & (sbk.RATE_ONE - 1)) / float(sbk.RATE_ONE)
    before, here, after, later = x[m - 1], x[m], x[m + 1], x[m + 2]

    # Catmull-Rom cubic through the four neighbours
    cubic = 3.0 * here - before - 3.0 * after + later
    square = 2.0 * before - 5.0 * here + 4.0 * after - later
    y = here + 0.5 * u * ((after - before) + u * (square + u * cubic))

    phase = (j * carrier) & 0xFFFFFFFF
    return y * np.exp(-2j * np.pi * phase / 2.0**32)


def correlations(z, code, blocks, np_len, pilot):
    """Lags below N_P of each 2 N_P-sample block against the zero-padded replica."""
    n = 2 * np_len
    replica = np.zeros(n)
    replica[:np_len] = code.primary[np.arange(np_len) * sbk.CHIPS // np_len]
    code_spectrum = np.conj(np.fft.fft(replica))
    rotation = -1j if pilot else 1.0
    lags = [n * np.fft.ifft(rotation * np.fft.fft(z[k * np_len:k * np_len + n]) * code_spectrum)
            for k in range(blocks)]
    return np.array(lags)[:, :np_len]


def dual_hypotheses(data_secondary, pilot_secondary, k):
    """Combination word and the chips it applies to the data and pilot blocks."""
    n_data, n_pilot = len(data_secondary), len(pilot_secondary)
    for q in range(n_pilot):
        d = q % n_data
        pairs = [(1, 1), (-1, -1)]
        if d + k - 1 >= n_data:
            pairs += [(1, -1), (-1, 1)]
        pilot = np.array([pilot_secondary[(q + b) % n_pilot] for b in range(k)])
        for a, b_sign in pairs:
            data = np.array([(a if d + b < n_data else b_sign) * data_secondary[(d + b) % n_data]
                             for b in range(k)])
            yield q | (a < 0) << 16 | (b_sign < 0) << 17, data, pilot

# =============================================================================
# One trial
# =============================================================================


def trial(binary, seed, log2_n, cn0):
    rng = np.random.default_rng(seed)
    np_len = 1 << (log2_n - 1)
    sets = sbk.l5_sets(rng)
    data_sec = sets[sbk.SET_DATA].secondary
    pilot_sec = sets[sbk.SET_PILOT].secondary

    # signal matched to the job's one bin, first code period at 'phase'
    carrier, rate = sbk.bin_words(log2_n, rng.uniform(-500.0, 500.0))
    start = int(rng.integers(1, 17))
    phase = int(rng.integers(0, np_len))
    tier = int(rng.integers(0, 200))
    nav = 1 - 2 * rng.integers(0, 2, 64)
    length = sbk.snapshot_length(log2_n, K, start, rate) + 64
    snapshot = sbk.tiered_snapshot(rng, log2_n, sets, length, carrier, rate, cn0=cn0,
                                   boundary=start + phase * rate / sbk.RATE_ONE, tier=tier, nav=nav)

    # injected hypothesis
    symbol = tier // len(data_sec)
    crosses = tier % len(data_sec) + K - 1 >= len(data_sec)
    first, second = nav[symbol % len(nav)], nav[(symbol + 1) % len(nav)]
    injected = (tier % len(pilot_sec)) | (first < 0) << 16 | ((second if crosses else first) < 0) << 17

    # fixed-point model, window placed over the phase
    w0 = (phase - int(rng.integers(0, 1 << LOG2_W))) % np_len
    desc = sbk.descriptor(sbk.MODE_DUAL, 0, K, LOG2_W, 1, w0, carrier, 0, rate, 0, start, length,
                          0x100)
    record, results = sbk.run_model(binary, log2_n, sets, snapshot, desc, bins=[0])
    word, combination = results[0][phase]

    # double precision on the same samples
    z = wipe(snapshot, start, rate, carrier, (K + 1) * np_len)
    data = correlations(z, sets[sbk.SET_DATA], K, np_len, pilot=False)[:, phase]
    pilot = correlations(z, sets[sbk.SET_PILOT], K, np_len, pilot=True)[:, phase]
    power = {word_: GAIN**2 * abs(np.dot(d_chips, data) + np.dot(p_chips, pilot))**2
             for word_, d_chips, p_chips in dual_hypotheses(data_sec, pilot_sec, K)}

    fixed = sbk.word_value(word)
    error_db = 10.0 * np.log10(fixed / power[combination])
    best = max(power, key=power.get)
    return {"seed": seed, "cn0": cn0, "phase": phase, "fixed": fixed, "double": power[combination],
            "error_db": error_db, "combination": combination, "injected": injected,
            "double_best": best, "retries": record[0] >> 24}

# =============================================================================
# Sweep
# =============================================================================


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("model")
    parser.add_argument("--cn0", type=float, nargs="+", default=list(range(32, 46)))
    parser.add_argument("--seeds", type=int, default=5)
    parser.add_argument("--first-seed", type=int, default=1)
    parser.add_argument("--log2-n", type=int, default=15)
    args = parser.parse_args()

    print(f"dual L5, K {K}, N {1 << args.log2_n}, {args.seeds} seeds per C/N0, limit {LIMIT_DB} dB")
    print(" C/N0  seed  phase   statistic      double        error dB  combination")
    worst = 0.0
    failed = 0
    compared = 0
    at_injected = 0
    for index, cn0 in enumerate(args.cn0):
        for s in range(args.seeds):
            seed = args.first_seed + 1000 * index + s
            r = trial(args.model, seed, args.log2_n, cn0)
            compared += 1
            at_injected += r["combination"] == r["injected"]
            note = "injected" if r["combination"] == r["injected"] else f"injected 0x{r['injected']:05x}"
            if r["double_best"] != r["combination"]:
                note += f", double's best 0x{r['double_best']:05x}"
            if r["retries"]:
                note += ", retried"
            bad = abs(r["error_db"]) > LIMIT_DB
            failed += bad
            worst = max(worst, abs(r["error_db"]))
            print(f"{cn0:5.1f} {seed:5d} {r['phase']:6d}  {r['fixed']:.5e}  {r['double']:.5e}  "
                  f"{r['error_db']:+8.4f}  0x{r['combination']:05x} {note}{'  OVER LIMIT' if bad else ''}")

    print(f"{compared} cells compared, {at_injected} at the injected combination, "
          f"largest error {worst:.4f} dB, {failed} over {LIMIT_DB} dB")
    print("PASS" if failed == 0 else "FAIL")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
