#!/usr/bin/env python3
# =============================================================================
# check_model.py : NumPy checks of the transaction model
# =============================================================================

import argparse
import subprocess
import sys

import numpy as np

# =============================================================================
# FFT error bounds
# =============================================================================
#
# Each stage s injects an error of complex magnitude at most eps_s into every
# element. A scaled stage rounds each component by at most 1/2, so it adds
# sqrt(2)/2. A twiddle stage adds sqrt(2)/2 for its own rounding and 2 for the
# 17-bit coefficient, because |w_q - w| <= sqrt(2)/2 / 65536 and
# |a| <= sqrt(2) * 131072. Stage t then carries an error on with a gain of at
# most 2^(1 - b_t) per element and an energy gain of exactly 2^(1 - 2 b_t)
# over the frame, and each twiddle multiplies it by at most
# gamma = 1 + sqrt(2)/2 / 65536. Against the exact DFT scaled by
# 2^-popcount(sched):
#
#   max error <= gamma^T * sum_s eps_s * prod_{t>s} 2^(1 - b_t)
#   rms error <= gamma^T * sum_s eps_s * prod_{t>s} 2^((1 - 2 b_t) / 2)
#
# For a forward then inverse round trip the forward error reaches the output
# with the inverse frame's energy gain sqrt(N) / 2^popcount(inv), so
#
#   rms(y - N x / 2^e) <= gamma^T * rms_fwd * sqrt(N) / 2^popcount(inv) + rms_inv
#
# in units of the output block exponent e = popcount(fwd) + popcount(inv).

GAMMA = 1.0 + np.sqrt(2.0) / 2.0 / 65536.0


def twiddle_stages(log2_n):
    stages = []
    q = 0
    while 2 * q + 1 < log2_n:
        if (1 << log2_n) >> (2 * q) > 4:
            stages.append(2 * q + 1)
        q += 1
    return stages


def error_bounds(log2_n, sched):
    bits = [(sched >> s) & 1 for s in range(log2_n)]
    twiddles = set(twiddle_stages(log2_n))
    worst = 0.0
    rms = 0.0
    for s in range(log2_n):
        eps = 0.0
        if bits[s]:
            eps += np.sqrt(2.0) / 2.0
        if s in twiddles:
            eps += np.sqrt(2.0) / 2.0 + 2.0
        gain_max = 1.0
        gain_rms = 1.0
        for t in range(s + 1, log2_n):
            gain_max *= 2.0 ** (1 - bits[t])
            gain_rms *= 2.0 ** ((1 - 2 * bits[t]) / 2.0)
        worst += eps * gain_max
        rms += eps * gain_rms
    scale = GAMMA ** len(twiddles)
    return worst * scale, rms * scale


def sched_fwd_nominal(log2_n):
    last_odd = log2_n - 1 - (log2_n % 2)
    return sum(1 << s for s in range(0, log2_n, 2)) | (1 << last_odd)


def sched_inv_nominal(log2_n):
    return sum(1 << s for s in range(0, log2_n, 2))


def sched_safe(log2_n):
    return (1 << log2_n) - 1


def popcount(value):
    return bin(value).count("1")


# =============================================================================
# Driver access
# =============================================================================


class Driver:
    def __init__(self, path):
        self.path = path

    def run(self, lines):
        done = subprocess.run([self.path], input="\n".join(lines) + "\n",
                              capture_output=True, text=True, check=False)
        if done.returncode != 0:
            raise RuntimeError(f"model driver failed: {done.stderr.strip()}")
        return done.stdout.splitlines()

    def fft(self, log2_n, frame, inverse, sched):
        lines = [f"init {log2_n}"]
        lines += [f"fft_in {i} {int(v.real)} {int(v.imag)}" for i, v in enumerate(frame)]
        lines += [f"fft_run {int(inverse)} {sched}", "fft_out"]
        out = self.run(lines)
        overflow = int(out[0].split()[1])
        values = np.array([complex(int(w[2]), int(w[3]))
                           for w in (line.split() for line in out[1:])])
        return values, overflow


# =============================================================================
# Checks
# =============================================================================


class Checker:
    def __init__(self):
        self.failures = 0

    def expect(self, condition, name, detail):
        status = "PASS" if condition else "FAIL"
        print(f"{status} {name}: {detail}")
        if not condition:
            self.failures += 1


def reference_fft(frame, inverse, sched):
    n = len(frame)
    exact = np.fft.ifft(frame) * n if inverse else np.fft.fft(frame)
    return exact / 2.0 ** popcount(sched)


def check_fft(driver, checker, rng, log2_n):
    n = 1 << log2_n
    cases = [
        ("forward safe", False, sched_safe(log2_n), 65536),
        ("inverse safe", True, sched_safe(log2_n), 65536),
        ("forward nominal", False, sched_fwd_nominal(log2_n), 2048),
        ("inverse nominal", True, sched_inv_nominal(log2_n), 8192),
    ]
    for name, inverse, sched, amplitude in cases:
        frame = (rng.integers(-amplitude, amplitude + 1, n)
                 + 1j * rng.integers(-amplitude, amplitude + 1, n))
        got, overflow = driver.fft(log2_n, frame, inverse, sched)
        error = np.abs(got - reference_fft(frame, inverse, sched))
        worst, rms = error_bounds(log2_n, sched)
        label = f"S={log2_n} {name} sched=0x{sched:x}"
        checker.expect(overflow == 0, label, "no overflow")
        checker.expect(error.max() <= worst, label,
                       f"max error {error.max():.2f} <= bound {worst:.2f}")
        rms_error = np.sqrt(np.mean(error ** 2))
        checker.expect(rms_error <= rms, label,
                       f"rms error {rms_error:.3f} <= bound {rms:.3f}")


def check_round_trip(driver, checker, rng, log2_n):
    n = 1 << log2_n
    fwd = sched_fwd_nominal(log2_n)
    inv = sched_inv_nominal(log2_n)
    frame = rng.integers(-4096, 4097, n) + 1j * rng.integers(-4096, 4097, n)
    spectrum, overflow_fwd = driver.fft(log2_n, frame, False, fwd)
    back, overflow_inv = driver.fft(log2_n, spectrum, True, inv)
    exponent = popcount(fwd) + popcount(inv)
    error = np.abs(back - frame * n / 2.0 ** exponent)
    _, rms_fwd = error_bounds(log2_n, fwd)
    _, rms_inv = error_bounds(log2_n, inv)
    bound = (GAMMA ** len(twiddle_stages(log2_n)) * rms_fwd * np.sqrt(n) / 2.0 ** popcount(inv)
             + rms_inv)
    rms_error = np.sqrt(np.mean(error ** 2))
    label = f"S={log2_n} round trip exponent {exponent}"
    checker.expect(overflow_fwd == 0 and overflow_inv == 0, label, "no overflow")
    checker.expect(rms_error <= bound, label,
                   f"rms error {rms_error:.3f} <= bound {bound:.3f} output LSB")


def check_overflow(driver, checker, log2_n):
    n = 1 << log2_n
    tone = np.round(60000 * np.exp(2j * np.pi * 37 * np.arange(n) / n))
    _, overflow = driver.fft(log2_n, tone, False, sched_fwd_nominal(log2_n))
    checker.expect(overflow == 1, f"S={log2_n} strong tone nominal", f"overflow flag {overflow}")
    got, overflow = driver.fft(log2_n, tone, False, sched_safe(log2_n))
    worst, _ = error_bounds(log2_n, sched_safe(log2_n))
    error = np.abs(got - reference_fft(tone, False, sched_safe(log2_n))).max()
    checker.expect(overflow == 0 and error <= worst, f"S={log2_n} strong tone safe",
                   f"overflow flag {overflow}, max error {error:.2f} <= {worst:.2f}")


# =============================================================================
# Combiner counts and coherent sum
# =============================================================================

NH10 = "0000110101"
NH20 = "00000100110101001110"


def check_combiner(driver, checker, rng):
    # dual L5 at K = 10
    lines = ["init 15", "comb_setup 0 10 10 20"]
    lines += [f"comb_chip 0 {i} {c}" for i, c in enumerate(NH10)]
    lines += [f"comb_chip 1 {i} {c}" for i, c in enumerate(NH20)]
    lines += [f"comb_operand {p} 30 {rng.integers(-9000, 9000)} {rng.integers(-9000, 9000)}"
              for p in list(range(10)) + list(range(10, 20))]
    lines += ["comb_eval"]
    words = driver.run(lines)[-1].split()
    minority = sum(min(sum(NH20[(q + k) % 20] == "1" for k in range(10)),
                       sum(NH20[(q + k) % 20] == "0" for k in range(10)))
                   for q in range(20))
    checker.expect(int(words[3]) == 76, "dual L5 K=10 hypotheses", f"{words[3]} == 76")
    checker.expect(int(words[4]) == 10 + minority + 100, "dual L5 K=10 accesses",
                   f"{words[4]} == {10 + minority + 100}")

    # L5 pilot at K = 20
    lines = ["init 15", "comb_setup 1 20 10 20"]
    lines += [f"comb_chip 1 {i} {c}" for i, c in enumerate(NH20)]
    lines += [f"comb_operand {p} 30 {rng.integers(-9000, 9000)} {rng.integers(-9000, 9000)}"
              for p in range(20)]
    lines += ["comb_eval"]
    words = driver.run(lines)[-1].split()
    checker.expect(int(words[4]) == 180, "pilot L5 K=20 accesses", f"{words[4]} == 180")
    checker.expect(int(words[3]) == 20, "pilot L5 K=20 hypotheses", f"{words[3]} == 20")

    # planted coherent signal, every pilot alignment
    for q in range(20):
        amplitude = complex(rng.integers(2000, 6000), rng.integers(-6000, 6000))
        lines = ["init 15", "comb_setup 1 10 10 20"]
        lines += [f"comb_chip 1 {i} {c}" for i, c in enumerate(NH20)]
        for k in range(10):
            sign = -1 if NH20[(q + k) % 20] == "1" else 1
            value = sign * amplitude
            lines.append(f"comb_operand {k} 20 {int(value.real)} {int(value.imag)}")
        lines.append("comb_eval")
        words = driver.run(lines)[-1].split()
        power = int(abs(10 * amplitude) ** 2 + 0.5)
        expected = to_float(power, 40)
        checker.expect(int(words[1], 0) == expected and int(words[2], 0) == q,
                       f"pilot K=10 coherent sum q={q}",
                       f"stat {words[1]} == 0x{expected:08x}, combination {words[2]}")


def round_shift(value, shift):
    return value if shift == 0 else (value + (1 << (shift - 1))) >> shift


def combiner_direct(mode, k, data_chip, pilot_chip, operand, exponent):
    """Direct sums of the datapath specification, sections 8.2 to 8.9."""
    nd = len(data_chip)
    npl = len(pilot_chip)
    used = list(range(k)) + (list(range(10, 10 + k)) if mode == 0 else [])
    top = max(exponent[p] for p in used)
    aligned = {p: [round_shift(v, min(top - exponent[p], 19)) for v in operand[p]] for p in used}
    pilot_base = 10 if mode == 0 else 0
    best = None
    hypotheses = 0
    minority = 0
    for q in range(npl):
        window = [pilot_chip[(q + b) % npl] for b in range(k)]
        minority += min(window.count(-1), window.count(1))
        pilot = [sum(window[b] * aligned[pilot_base + b][c] for b in range(k)) for c in (0, 1)]
        if mode == 1:
            candidates = [(pilot, q)]
        else:
            d = q % nd
            first = [sum(data_chip[d + b] * aligned[b][c] for b in range(k) if d + b < nd)
                     for c in (0, 1)]
            second = [sum(data_chip[d + b - nd] * aligned[b][c] for b in range(k) if d + b >= nd)
                      for c in (0, 1)]
            pairs = [(1, 1), (-1, -1)] + ([(1, -1), (-1, 1)] if d + k - 1 >= nd else [])
            candidates = [([pilot[c] + a * first[c] + b * second[c] for c in (0, 1)],
                           q | ((a < 0) << 16) | ((b < 0) << 17)) for a, b in pairs]
        for total, combination in candidates:
            stat = to_float(total[0] ** 2 + total[1] ** 2, 2 * top)
            hypotheses += 1
            if best is None or stat > best[0]:
                best = (stat, combination)
    accesses = k + minority + (nd * k if mode == 0 else 0)
    return best[0], best[1], hypotheses, accesses


def check_combiner_direct(driver, checker, rng, trials):
    mismatches = 0
    for trial in range(trials):
        mode = int(rng.integers(0, 2))
        if mode == 0:
            nd, npl = [(10, 20), (20, 100), (4, 100), (4, 20)][trial % 4]
            k = int(rng.integers(1, min(nd, 10) + 1))
        else:
            npl = [20, 100, 4, 25][trial % 4]
            nd = 1
            k = int(rng.integers(1, 21))
        data_chip = [int(c) for c in rng.choice([-1, 1], nd)]
        pilot_chip = [int(c) for c in rng.choice([-1, 1], npl)]
        exponent = [int(e) for e in rng.integers(10, 40, 20)]
        bits = int(rng.integers(2, 18))
        operand = [[int(v) for v in rng.integers(-(1 << bits), 1 << bits, 2)] for _ in range(20)]

        lines = ["init 15", f"comb_setup {mode} {k} {nd} {npl}"]
        lines += [f"comb_chip 0 {i} {int(c < 0)}" for i, c in enumerate(data_chip)]
        lines += [f"comb_chip 1 {i} {int(c < 0)}" for i, c in enumerate(pilot_chip)]
        lines += [f"comb_operand {p} {exponent[p]} {operand[p][0]} {operand[p][1]}"
                  for p in range(20)]
        lines += ["comb_eval"]
        words = driver.run(lines)[-1].split()
        got = (int(words[1], 0), int(words[2], 0), int(words[3]), int(words[4]))
        expected = combiner_direct(mode, k, data_chip, pilot_chip, operand, exponent)
        if got != expected:
            mismatches += 1
            if mismatches <= 3:
                print(f"  mode {mode} K {k} N_d {nd} N_p {npl}: model {got}, direct {expected}")
    checker.expect(mismatches == 0, "combiner against direct sums",
                   f"{mismatches} of {trials} random phases differ")


def to_float(value, exponent):
    if value == 0:
        return 0
    length = value.bit_length()
    mantissa = value >> (length - 24) if length >= 24 else value << (24 - length)
    biased = exponent + length - 24 + 64
    if biased > 255:
        return 0xFFFFFFFF
    if biased < 1:
        return 0
    return (biased << 24) | mantissa


# =============================================================================
# End-to-end job on a synthetic signal
# =============================================================================


def code_words(primary, secondary):
    words = []
    for w in range(320):
        word = 0
        for b in range(32):
            chip = 32 * w + b
            if chip < len(primary) and primary[chip] < 0:
                word |= 1 << b
        words.append(word)
    for w in range(4):
        word = 0
        for b in range(32):
            chip = 32 * w + b
            if chip < len(secondary) and secondary[chip] < 0:
                word |= 1 << b
        words.append(word)
    words.append(len(secondary))
    return words


def check_job(driver, checker, rng, n0, w0):
    log2_n = 15
    np_len = 1 << (log2_n - 1)
    k_blocks = 10
    bins = 3
    log2_w = 8
    cn0 = 45.0
    fs = 20.46e6
    sigma = 4.0
    start = 2
    offset = 13
    nav = [1, 1, -1, 1]

    data_primary = rng.choice([-1, 1], 10230)
    pilot_primary = rng.choice([-1, 1], 10230)
    noise_primary = rng.choice([-1, 1], 10230)
    data_secondary = [-1 if c == "1" else 1 for c in NH10]
    pilot_secondary = [-1 if c == "1" else 1 for c in NH20]

    # rate and carrier words
    rate = 20460 << 16
    rho = rate / 2.0 ** 30
    df = (1 << 32) // (2 * k_blocks * np_len)
    f0 = 123457
    carrier = f0 + df

    # tiered signal in Gaussian noise, 4-bit codes
    count = int(start + (k_blocks + 2) * np_len * rho) + 8
    index = np.arange(count)
    t_out = (index - start) / rho
    chip_time = (t_out - n0) * 10230.0 / np_len
    period = np.floor(chip_time / 10230.0).astype(np.int64)
    chip = np.floor(chip_time).astype(np.int64) % 10230
    symbol = (period + offset) // 10
    nav_bit = np.array(nav)[symbol]
    data = data_primary[chip] * np.array(data_secondary)[(period + offset) % 10] * nav_bit
    pilot = pilot_primary[chip] * np.array(pilot_secondary)[(period + offset) % 20]
    amplitude = np.sqrt(10 ** (cn0 / 10) * 2 * sigma ** 2 / fs / 2)
    phase = 2 * np.pi * t_out * carrier / 2.0 ** 32 + 0.7
    signal = amplitude * (data + 1j * pilot) * np.exp(1j * phase)
    noisy = signal + sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    code_i = np.clip(np.round((noisy.real + 15) / 2), 0, 15).astype(int)
    code_q = np.clip(np.round((noisy.imag + 15) / 2), 0, 15).astype(int)

    lines = [f"init {log2_n}"]
    for s, words in enumerate([code_words(data_primary, data_secondary),
                               code_words(pilot_primary, pilot_secondary),
                               code_words(noise_primary, [1])]):
        lines += [f"code {s} {w} {v}" for w, v in enumerate(words)]
    lines += [f"snap {i} {(q << 4) | c}" for i, (c, q) in enumerate(zip(code_i, code_q))]
    desc = [0] * 16
    desc[0] = 0 | (k_blocks << 4) | (log2_w << 9) | (bins << 16)
    desc[1] = 0 | (1 << 4) | (2 << 8)
    desc[2] = w0
    desc[3] = f0
    desc[4] = df
    desc[5] = rate
    desc[6] = 0
    desc[7] = start
    desc[8] = count
    desc[9] = 180 * 16
    lines += [f"desc {i} {v}" for i, v in enumerate(desc)]
    lines += ["run 1 7", "record", "noise"] + [f"results {b}" for b in range(bins)]
    out = driver.run(lines)
    record = [int(line.split()[2], 0) for line in out if line.startswith("record")]
    results = [[int(w, 0) for w in line.split()[1:]] for line in out if line.startswith("result ")]

    label = f"dual L5 job n0={n0} w0={w0}"
    best_phase = record[9] & 0x3FFF
    best_bin = (record[9] >> 16) & 0xFF
    combination = record[10]
    expected_combination = offset | ((nav[1] < 0) << 16) | ((nav[2] < 0) << 17)
    checker.expect(best_phase == n0 and best_bin == 1, label,
                   f"best peak bin {best_bin} phase {best_phase}, injected bin 1 phase {n0}")
    checker.expect(combination == expected_combination, label,
                   f"combination 0x{combination:x} == 0x{expected_combination:x}")
    window = 1 << log2_w
    hypotheses = 2 * 2 * (10 + k_blocks - 1) * window * bins
    checker.expect(record[5] == hypotheses, label, f"hypotheses {record[5]} == {hypotheses}")
    checker.expect((record[0] & 0x3) == 1 and ((record[0] >> 8) & 0xFF) == 7
                   and (record[1] & 0xFF) == bins, label, "context, job and bins committed")
    check_record_from_results(checker, label, record, results, 1 << (log2_n - 1), 180 * 16)
    checker.expect(record[2] != 0 and record[4] >= 1, label,
                   f"noise mean 0x{record[2]:08x}, {record[4]} phases above threshold, "
                   f"{record[0] >> 24} retries")


def peak_list(results, np_len):
    """Staged peak list of the datapath specification, section 11, for committed bins."""
    peaks = []
    for bin_index, phase, stat, combination in results:
        def neighbor(entry):
            distance = abs(entry[2] - phase)
            return abs(entry[1] - bin_index) <= 1 and min(distance, np_len - distance) <= 2
        if any(neighbor(entry) and entry[0] >= stat for entry in peaks):
            continue
        peaks = [entry for entry in peaks if not neighbor(entry)]
        place = 0
        while place < len(peaks) and peaks[place][0] >= stat:
            place += 1
        peaks.insert(place, (stat, bin_index, phase, combination))
        peaks = peaks[:8]
    return peaks


def check_record_from_results(checker, label, record, results, np_len, factor):
    mean = record[2]
    threshold = to_float((mean & 0xFFFFFF) * factor, (mean >> 24) - 64 - 4) if mean else 0
    above = sum(1 for r in results if r[2] > threshold)
    peaks = peak_list(results, np_len)
    expected = [0] * 24
    for p, (stat, bin_index, phase, combination) in enumerate(peaks):
        expected[3 * p:3 * p + 3] = [stat, phase | (bin_index << 16), combination]
    checker.expect(record[3] == threshold and record[4] == above, label,
                   f"threshold 0x{record[3]:08x} and {record[4]} above it, recomputed from the mean")
    checker.expect(record[8:32] == expected and (record[0] >> 20) & 0xF == len(peaks), label,
                   f"{len(peaks)} peaks match the list rebuilt from {len(results)} phase results")


def check_retry(driver, checker, rng):
    # A carrier-only interferer turns into one spectral line of about
    # N * 28000 / 2^6 after the nominal forward transform, far above 2^17, so
    # the noise pass and every bin must saturate once and run again safe.
    log2_n = 15
    bins = 2
    rate = 20460 << 16
    count = int(2 + 3 * (1 << (log2_n - 1)) * rate / 2.0 ** 30) + 8
    t_out = (np.arange(count) - 2) / (rate / 2.0 ** 30)
    tone = 14 * np.exp(2j * np.pi * t_out * 0.01) + 0.8 * (rng.standard_normal(count)
                                                           + 1j * rng.standard_normal(count))
    code_i = np.clip(np.round((tone.real + 15) / 2), 0, 15).astype(int)
    code_q = np.clip(np.round((tone.imag + 15) / 2), 0, 15).astype(int)

    lines = [f"init {log2_n}"]
    for s, length in ((1, 20), (2, 1)):
        chips = rng.choice([-1, 1], 10230)
        words = code_words(chips, [1] * length)
        lines += [f"code {s} {w} {v}" for w, v in enumerate(words)]
    lines += [f"snap {i} {(q << 4) | c}" for i, (c, q) in enumerate(zip(code_i, code_q))]
    desc = [0] * 16
    desc[0] = 1 | (2 << 4) | (6 << 9) | (bins << 16)
    desc[1] = (1 << 4) | (2 << 8)
    desc[5] = rate
    desc[7] = 2
    desc[9] = 16
    lines += [f"desc {i} {v}" for i, v in enumerate(desc)]
    lines += ["run 3 200", "record"] + [f"results {b}" for b in range(bins)]
    out = driver.run(lines)
    record = [int(line.split()[2], 0) for line in out if line.startswith("record")]
    retried = [int(line.split()[2]) for line in out if line.startswith("retried")]
    checker.expect(record[0] >> 24 == bins + 1 and retried == [1] * bins, "pilot job with interferer",
                   f"retries {record[0] >> 24} == {bins + 1}, bins retried {retried}")
    checker.expect((record[1] & 0xFF) == bins and ((record[0] >> 16) & 0xF) == 0,
                   "pilot job with interferer", "every bin committed with status OK")


# =============================================================================
# Main
# =============================================================================


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("driver", help="model command-line driver")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    driver = Driver(args.driver)
    checker = Checker()

    for log2_n in (12, 15):
        check_fft(driver, checker, rng, log2_n)
        check_round_trip(driver, checker, rng, log2_n)
        check_overflow(driver, checker, log2_n)
    check_combiner(driver, checker, rng)
    check_combiner_direct(driver, checker, rng, 200)
    check_job(driver, checker, rng, n0=5000, w0=4900)
    check_job(driver, checker, rng, n0=30, w0=16300)
    check_retry(driver, checker, rng)

    print(f"{'FAILED' if checker.failures else 'PASSED'} with {checker.failures} failures")
    return 1 if checker.failures else 0


if __name__ == "__main__":
    sys.exit(main())
