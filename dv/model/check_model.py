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
    """Direct sums of the datapath specification, sections 8.2 to 8.11."""
    nd = len(data_chip)
    npl = len(pilot_chip)
    used = list(range(k)) + (list(range(10, 10 + k)) if mode == 0 else [])
    top = max(exponent[p] for p in used)
    aligned = {p: [round_shift(v, min(top - exponent[p], 19)) for v in operand[p]] for p in used}
    pilot_base = 10 if mode == 0 else 0
    candidates = []
    minority = 0

    def data_parts(d):
        first = [sum(data_chip[d + b] * aligned[b][c] for b in range(k) if d + b < nd)
                 for c in (0, 1)]
        second = [sum(data_chip[d + b - nd] * aligned[b][c] for b in range(k) if d + b >= nd)
                  for c in (0, 1)]
        return first, second

    if mode == 3:
        for h in range(1 << (k - 1)):
            signs = [1] + [-1 if (h >> (b - 1)) & 1 else 1 for b in range(1, k)]
            candidates.append(([sum(signs[b] * aligned[b][c] for b in range(k)) for c in (0, 1)], h))
        accesses = k
    elif mode == 2:
        for d in range(nd):
            first, second = data_parts(d)
            candidates.append(([first[c] + second[c] for c in (0, 1)], d))
            if d + k - 1 >= nd:
                candidates.append(([first[c] - second[c] for c in (0, 1)], d | (1 << 17)))
        accesses = nd * k
    else:
        for q in range(npl):
            window = [pilot_chip[(q + b) % npl] for b in range(k)]
            minority += min(window.count(-1), window.count(1))
            pilot = [sum(window[b] * aligned[pilot_base + b][c] for b in range(k)) for c in (0, 1)]
            if mode == 1:
                candidates.append((pilot, q))
                continue
            first, second = data_parts(q % nd)
            pairs = [(1, 1), (-1, -1)] + ([(1, -1), (-1, 1)] if q % nd + k - 1 >= nd else [])
            candidates += [([pilot[c] + a * first[c] + b * second[c] for c in (0, 1)],
                            q | ((a < 0) << 16) | ((b < 0) << 17)) for a, b in pairs]
        accesses = k + minority + (nd * k if mode == 0 else 0)

    best = None
    for total, combination in candidates:
        stat = to_float(total[0] ** 2 + total[1] ** 2, 2 * top)
        if best is None or stat > best[0]:
            best = (stat, combination)
    return best[0], best[1], len(candidates), accesses


def check_combiner_direct(driver, checker, rng, trials):
    mismatches = 0
    for trial in range(trials):
        mode = trial % 4 if trial % 8 < 4 else int(rng.integers(0, 4))
        if mode == 0:
            nd, npl = [(10, 20), (20, 100), (4, 100), (4, 20)][trial % 4]
            k = int(rng.integers(1, min(nd, 10) + 1))
        elif mode == 1:
            npl = [20, 100, 4, 25][trial % 4]
            nd = 1
            k = int(rng.integers(1, 21))
        elif mode == 2:
            nd = [4, 10, 20, 7][trial % 4]
            npl = 1
            k = int(rng.integers(1, min(nd, 20) + 1))
        else:
            nd = npl = 1
            k = int(rng.integers(1, 11))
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


# =============================================================================
# Data and exhaustive modes: counts and coherent sums
# =============================================================================


def comb_lines(mode, k, data_chip, pilot_chip, exponent, operand):
    lines = ["init 15", f"comb_setup {mode} {k} {len(data_chip)} {len(pilot_chip)}"]
    lines += [f"comb_chip 0 {i} {int(c < 0)}" for i, c in enumerate(data_chip)]
    lines += [f"comb_chip 1 {i} {int(c < 0)}" for i, c in enumerate(pilot_chip)]
    lines += [f"comb_operand {p} {exponent[p]} {operand[p][0]} {operand[p][1]}"
              for p in range(20)]
    return lines + ["comb_eval"]


def comb_words(driver, lines):
    words = driver.run(lines)[-1].split()
    return int(words[1], 0), int(words[2], 0), int(words[3]), int(words[4])


def check_new_mode_counts(driver, checker, rng):
    # exhaustive K = 1 to 10: 2^(K-1) hypotheses and K accesses
    wrong = []
    for k in range(1, 11):
        exponent = [int(e) for e in rng.integers(20, 30, 20)]
        operand = [[int(v) for v in rng.integers(-5000, 5000, 2)] for _ in range(20)]
        _, _, hypotheses, accesses = comb_words(driver, comb_lines(3, k, [1], [1], exponent, operand))
        if hypotheses != 2 ** (k - 1) or accesses != k:
            wrong.append((k, hypotheses, accesses))
    checker.expect(not wrong, "exhaustive K=1..10 counts", f"2^(K-1) hypotheses, K accesses, wrong {wrong}")

    # data K = 1 to min(N_d, 20): N_d + K - 1 hypotheses and N_d K accesses
    for nd in (4, 10, 20):
        wrong = []
        data_chip = [int(c) for c in rng.choice([-1, 1], nd)]
        for k in range(1, min(nd, 20) + 1):
            exponent = [int(e) for e in rng.integers(20, 30, 20)]
            operand = [[int(v) for v in rng.integers(-5000, 5000, 2)] for _ in range(20)]
            _, _, hypotheses, accesses = comb_words(driver, comb_lines(2, k, data_chip, [1],
                                                                       exponent, operand))
            if hypotheses != nd + k - 1 or accesses != nd * k:
                wrong.append((k, hypotheses, accesses))
        checker.expect(not wrong, f"data N_d={nd} K=1..{min(nd, 20)} counts",
                       f"N_d + K - 1 hypotheses, N_d K accesses, wrong {wrong}")


def data_unique(data_chip, k, d, b_sign):
    """No other data hypothesis has the same chips over the K blocks, up to one sign."""
    nd = len(data_chip)

    def pattern(align, sign):
        return np.array([data_chip[align + b] if align + b < nd else sign * data_chip[align + b - nd]
                         for b in range(k)])
    mine = pattern(d, b_sign)
    for other in range(nd):
        for sign in ((1, -1) if other + k - 1 >= nd else (1,)):
            if (other, sign) == (d, b_sign):
                continue
            theirs = pattern(other, sign)
            if np.array_equal(theirs, mine) or np.array_equal(theirs, -mine):
                return False
    return True


def check_new_mode_coherent(driver, checker, rng, trials):
    stat_wrong = 0
    combination_wrong = 0
    combination_checked = 0
    for trial in range(trials):
        exhaustive = trial % 2 == 0
        if exhaustive:
            k = [1, 10][trial // 2 % 2] if trial < 8 else int(rng.integers(1, 11))
            nd = 1
            h = int(rng.integers(0, 1 << (k - 1)))
            signs = np.array([1] + [-1 if (h >> (b - 1)) & 1 else 1 for b in range(1, k)])
            data_chip = [1]
            combination = h
            unique = True
        else:
            nd = [4, 10, 20][trial // 2 % 3]
            k = [1, min(nd, 20)][trial // 6 % 2] if trial < 24 else int(rng.integers(1, nd + 1))
            data_chip = [int(c) for c in rng.choice([-1, 1], nd)]
            d = int(rng.integers(0, nd))
            crosses = d + k - 1 >= nd
            b_sign = -1 if crosses and rng.integers(0, 2) else 1
            signs = np.array([data_chip[d + b] if d + b < nd else b_sign * data_chip[d + b - nd]
                              for b in range(k)])
            combination = d | ((b_sign < 0) << 17)
            unique = data_unique(data_chip, k, d, b_sign)
        if rng.integers(0, 2):
            signs = -signs

        # operands that add up coherently, exponents spread under the largest
        top = int(rng.integers(25, 45))
        exponent = [top - int(rng.integers(0, 4)) for _ in range(20)]
        exponent[int(rng.integers(0, k))] = top
        amplitude = complex(int(rng.integers(1, 1500)), int(rng.integers(-1500, 1500)))
        operand = [[0, 0] for _ in range(20)]
        for b in range(k):
            shift = top - exponent[b]
            value = signs[b] * amplitude * 2 ** shift
            operand[b] = [int(value.real), int(value.imag)]

        stat, got, _, _ = comb_words(driver, comb_lines(2 if not exhaustive else 3, k, data_chip, [1],
                                                        exponent, operand))
        coherent = np.abs(k * amplitude) ** 2
        expected = to_float(int(round(coherent)), 2 * top)
        if stat != expected:
            stat_wrong += 1
            if stat_wrong <= 3:
                print(f"  {'exhaustive' if exhaustive else 'data'} K {k} N_d {nd}: stat 0x{stat:08x}, "
                      f"coherent sum 0x{expected:08x}")
        if unique:
            combination_checked += 1
            if got != combination:
                combination_wrong += 1
                if combination_wrong <= 3:
                    print(f"  {'exhaustive' if exhaustive else 'data'} K {k} N_d {nd}: "
                          f"combination 0x{got:x}, planted 0x{combination:x}")
    checker.expect(stat_wrong == 0, "data and exhaustive coherent sums",
                   f"{stat_wrong} of {trials} statistics differ from the NumPy coherent sum")
    checker.expect(combination_wrong == 0 and combination_checked > trials // 2,
                   "data and exhaustive planted combinations",
                   f"{combination_wrong} of {combination_checked} unique combinations differ")


# =============================================================================
# Full-code-space sum
# =============================================================================


def full_space_reference(k, frames):
    """Running sum of the datapath specification, section 13, on Python integers."""
    gain = 5 if k == 1 else 7
    lags = len(frames[0][0])
    mantissa = [0] * lags
    exponent = None
    terms = []
    if k == 1:
        for values, e in frames:
            terms.append(([v.real ** 2 + v.imag ** 2 for v in values], 2 * e))
    else:
        for m in range(len(frames) // 2):
            (v0, e0), (v1, e1) = frames[2 * m], frames[2 * m + 1]
            top = max(e0, e1)
            term = []
            for a, b in zip(v0, v1):
                a0 = complex(round_shift(int(a.real), min(top - e0, 19)), round_shift(int(a.imag), min(top - e0, 19)))
                a1 = complex(round_shift(int(b.real), min(top - e1, 19)), round_shift(int(b.imag), min(top - e1, 19)))
                term.append(max(abs(a0 + a1) ** 2, abs(a0 - a1) ** 2))
            terms.append((term, 2 * top))
    widest = 0
    for term, t in terms:
        new = t + gain if exponent is None else max(exponent, t + gain)
        d = 0 if exponent is None else new - exponent
        c = new - t
        for n in range(lags):
            value = mantissa[n]
            if d >= 36:
                value = 0
            elif d > 0:
                value = (value + (1 << (d - 1))) >> d
            value += (int(round(term[n])) + (1 << (c - 1))) >> c
            mantissa[n] = value
            widest = max(widest, value)
        exponent = new
    return mantissa, exponent, widest


def check_full_space(driver, checker, rng):
    lags = 64
    cases = ((1, 20, "random"), (1, 40, "strong"), (2, 20, "random"), (2, 20, "strong"),
             (1, 1, "random"), (1, 40, "full scale"), (2, 40, "full scale"), (1, 6, "strong first"),
             (2, 6, "strong first"))
    for k, blocks, kind in cases:
        frames = []
        for b in range(blocks):
            e = int(rng.integers(20, 34))
            scale = 131071 if kind == "strong" else int(rng.integers(100, 131071))
            values = rng.integers(-scale, scale + 1, lags) + 1j * rng.integers(-scale, scale + 1, lags)
            if kind == "strong" and b == blocks - 1:
                e += 9
            if kind == "strong first" and b < 2:
                e += 30
            if kind == "full scale":
                e = 30
                values = np.full(lags, -131072 - 131072j) if k == 1 or b % 2 == 0 else \
                    np.full(lags, -131072 - 131072j) * rng.choice([-1, 1], lags)
            frames.append((values, e))
        lines = ["init 15", f"full_begin {k} {lags}"]
        for values, e in frames:
            lines += [f"full_lag {n} {int(v.real)} {int(v.imag)}" for n, v in enumerate(values)]
            lines.append(f"full_frame {e}")
        lines.append(f"full_out {lags}")
        out = driver.run(lines)
        exponent = int(out[0].split()[1])
        mantissa = [int(line.split()[2]) for line in out[1:]]
        stats = [int(line.split()[3], 0) for line in out[1:]]
        expected, expected_exponent, widest = full_space_reference(k, frames)
        label = f"full space K={k} B={blocks} {kind}"
        checker.expect(mantissa == expected and exponent == expected_exponent, label,
                       f"running sum bit-exact against the Python reference, X = {exponent}")
        checker.expect(widest < 1 << 36, label, f"largest mantissa {widest} below 2^36")
        checker.expect(stats == [to_float(m, exponent) for m in expected], label,
                       "statistic words F(M[n], X)")

        # Against the exact non-coherent sum in double precision. Each added
        # term and each rescale rounds by at most half a unit of 2^X, and with
        # K = 2 the aligned operand of the lower exponent is rounded by up to
        # sqrt(2)/2 units of 2^E, which moves |A_0 +- A_1|^2 by 2|S| delta + delta^2.
        delta = np.sqrt(2.0) / 2.0
        if k == 1:
            exact = sum(np.abs(v) ** 2 * 2.0 ** (2 * e) for v, e in frames)
            align = 0.0
        else:
            exact = 0.0
            align = 0.0
            for m in range(blocks // 2):
                (v0, e0), (v1, e1) = frames[2 * m], frames[2 * m + 1]
                plus = np.abs(v0 * 2.0 ** e0 + v1 * 2.0 ** e1)
                minus = np.abs(v0 * 2.0 ** e0 - v1 * 2.0 ** e1)
                exact = exact + np.maximum(plus, minus) ** 2
                unit = 2.0 ** max(e0, e1) if e0 != e1 else 0.0
                align = align + 2.0 * np.maximum(plus, minus) * delta * unit + (delta * unit) ** 2
        model = np.array(mantissa, dtype=float) * 2.0 ** exponent
        allowed = align + 2 * len(frames) * 2.0 ** (exponent - 1)
        error = np.max(np.abs(model - exact) / allowed)
        bound = 1.0
        checker.expect(error <= bound, label,
                       f"error against the double-precision sum at most {error:.3f} of its "
                       f"rounding bound")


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
    df = (1 << 32) // (2 * k_blocks * np_len)
    f0 = 123457
    carrier = f0 + df

    # tiered signal in Gaussian noise, 4-bit codes
    codes = [(data_primary, data_secondary), (pilot_primary, pilot_secondary)]
    snapshot = tiered_snapshot(rng, codes, n0, offset, nav, cn0, carrier, rate, k_blocks + 1, start)
    count = len(snapshot)

    lines = [f"init {log2_n}"]
    for s, words in enumerate([code_words(data_primary, data_secondary),
                               code_words(pilot_primary, pilot_secondary),
                               code_words(noise_primary, [1])]):
        lines += [f"code {s} {w} {v}" for w, v in enumerate(words)]
    lines += [f"snap {i} {v}" for i, v in enumerate(snapshot)]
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


def tiered_snapshot(rng, codes, n0, offset, nav, cn0, carrier, rate, periods, start):
    """4-bit snapshot of a tiered signal, data on I and pilot on Q, in Gaussian noise."""
    np_len = 1 << 14
    fs = 20.46e6
    sigma = 4.0
    (data_primary, data_secondary), (pilot_primary, pilot_secondary) = codes
    rho = rate / 2.0 ** 30
    count = int(start + (periods + 1) * np_len * rho) + 8
    t_out = (np.arange(count) - start) / rho
    chip_time = (t_out - n0) * 10230.0 / np_len
    period = np.floor(chip_time / 10230.0).astype(np.int64)
    chip = np.floor(chip_time).astype(np.int64) % 10230
    nd = len(data_secondary)
    tier = period + offset
    data = (data_primary[chip] * np.array(data_secondary)[tier % nd]
            * np.array(nav)[tier // nd])
    pilot = pilot_primary[chip] * np.array(pilot_secondary)[tier % len(pilot_secondary)]
    amplitude = np.sqrt(10 ** (cn0 / 10) * 2 * sigma ** 2 / fs / 2)
    phase = 2 * np.pi * t_out * carrier / 2.0 ** 32 + 0.7
    signal = amplitude * (data + 1j * pilot) * np.exp(1j * phase)
    noisy = signal + sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    code_i = np.clip(np.round((noisy.real + 15) / 2), 0, 15).astype(int)
    code_q = np.clip(np.round((noisy.imag + 15) / 2), 0, 15).astype(int)
    return [(q << 4) | c for c, q in zip(code_i, code_q)]


def first_matching(hypotheses, truth):
    """Index order: the first hypothesis whose chips equal the truth up to one sign."""
    truth = np.array(truth)
    for chips, combination in hypotheses:
        if np.array_equal(chips, truth) or np.array_equal(chips, -truth):
            return combination
    return None


def check_mode_job(driver, checker, rng, label, mode, k, channel=0, blocks=0, both=0, nd=4):
    """One job of a single-channel or full-code-space mode on a synthetic signal."""
    np_len = 1 << 14
    bins = 3
    n0 = int(rng.integers(0, np_len))
    offset = int(rng.integers(0, 400))
    periods = blocks if mode == 4 else k
    full = mode == 4
    log2_w = 7
    w0 = (n0 - int(rng.integers(2, 126))) % np_len
    nav = [int(c) for c in rng.choice([-1, 1], 200)]
    data_secondary = [int(c) for c in rng.choice([-1, 1], nd)]
    pilot_secondary = [-1 if c == "1" else 1 for c in NH20]
    codes = [(rng.choice([-1, 1], 10230), data_secondary), (rng.choice([-1, 1], 10230), pilot_secondary)]
    rate = 20460 << 16
    df = (1 << 32) // (2 * max(periods, 1) * np_len)
    f0 = 98765
    cn0 = 47.0 if full else 45.0
    snapshot = tiered_snapshot(rng, codes, n0, offset, nav, cn0, f0 + df, rate, periods, 2)

    lines = ["init 15"]
    for s, (primary, secondary) in enumerate(codes):
        lines += [f"code {s} {w} {v}" for w, v in enumerate(code_words(primary, secondary))]
    lines += [f"code 2 {w} {v}" for w, v in enumerate(code_words(rng.choice([-1, 1], 10230), [1]))]
    lines += [f"snap {i} {v}" for i, v in enumerate(snapshot)]
    desc = [0] * 16
    desc[0] = (mode | (channel << 3) | (k << 4) | (log2_w << 9) | (bins << 16)
               | (blocks << 24) | (both << 29))
    desc[1] = 0 | (1 << 4) | (2 << 8)
    desc[2] = w0
    desc[3] = f0
    desc[4] = df
    desc[5] = rate
    desc[7] = 2
    desc[8] = len(snapshot)
    desc[9] = 40 * 16
    lines += [f"desc {i} {v}" for i, v in enumerate(desc)]
    lines += ["run 2 9", "record"] + [f"results {b}" for b in range(bins)]
    out = driver.run(lines)
    record = [int(line.split()[2], 0) for line in out if line.startswith("record")]
    results = [[int(w, 0) for w in line.split()[1:]] for line in out if line.startswith("result ")]

    # hypothesis and access counts from the formulas
    window = np_len if full else 1 << log2_w
    if mode == 2:
        per_phase = (nd + k - 1, nd * k)
    elif mode == 3:
        per_phase = (2 ** (k - 1), k)
    else:
        per_phase = (blocks if k == 1 else blocks // 2, blocks * (2 if both else 1))
    checker.expect(record[5] == per_phase[0] * window * bins and record[6] == per_phase[1] * window * bins,
                   label, f"hypotheses {record[5]} and accesses {record[6]} == "
                   f"{per_phase[0]} and {per_phase[1]} per phase over {window} phases and {bins} bins")
    checker.expect(len(results) == window * bins, label, f"{len(results)} phase results")

    # injected signal and its combination
    tier = offset
    if mode == 2 or (mode == 3 and channel == 0):
        truth = [data_secondary[(tier + b) % nd] * nav[(tier + b) // nd] for b in range(k)]
    else:
        truth = [pilot_secondary[(tier + b) % 20] for b in range(k)]
    if mode == 2:
        hypotheses = []
        for d in range(nd):
            for sign in ((1, -1) if d + k - 1 >= nd else (1,)):
                chips = [data_secondary[d + b] if d + b < nd else sign * data_secondary[d + b - nd]
                         for b in range(k)]
                hypotheses.append((np.array(chips), d | ((sign < 0) << 17)))
        expected = first_matching(hypotheses, truth)
    elif mode == 3:
        expected = sum(1 << (b - 1) for b in range(1, k) if truth[b] != truth[0])
    else:
        expected = 0
    best_phase = record[9] & 0x3FFF
    best_bin = (record[9] >> 16) & 0xFF
    checker.expect(best_phase == n0 and best_bin == 1 and record[10] == expected, label,
                   f"best peak bin {best_bin} phase {best_phase} combination 0x{record[10]:x}, "
                   f"injected bin 1 phase {n0} combination 0x{expected:x}")
    check_record_from_results(checker, label, record, results, np_len, 40 * 16)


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
    check_combiner_direct(driver, checker, rng, 400)
    check_new_mode_counts(driver, checker, rng)
    check_new_mode_coherent(driver, checker, rng, 200)
    check_full_space(driver, checker, rng)
    check_job(driver, checker, rng, n0=5000, w0=4900)
    check_job(driver, checker, rng, n0=30, w0=16300)
    check_retry(driver, checker, rng)
    check_mode_job(driver, checker, rng, "data E5b-like N_d=4 K=4 job", 2, 4, nd=4)
    check_mode_job(driver, checker, rng, "data E5a-like N_d=20 K=6 job", 2, 6, nd=20)
    check_mode_job(driver, checker, rng, "exhaustive pilot K=6 job", 3, 6, channel=1)
    check_mode_job(driver, checker, rng, "exhaustive data K=5 job", 3, 5, channel=0, nd=10)
    check_mode_job(driver, checker, rng, "full space K=1 both B=4 job", 4, 1, blocks=4, both=1)
    check_mode_job(driver, checker, rng, "full space K=2 pilot B=4 job", 4, 2, channel=1, blocks=4)

    print(f"{'FAILED' if checker.failures else 'PASSED'} with {checker.failures} failures")
    return 1 if checker.failures else 0


if __name__ == "__main__":
    sys.exit(main())
