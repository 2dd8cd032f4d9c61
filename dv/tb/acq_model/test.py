#!/usr/bin/env python3
import ctypes as ct
import os
import subprocess
import sys

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
BUILD = os.path.join(ROOT, os.environ.get("BUILD", "build"), "tests", "acq_model")
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
import acq_float  # noqa: E402

sys.path.insert(0, os.path.join(ROOT, "dv", "tb", "acq_search"))
import acq_ref  # noqa: E402

MAX_BINS = 64
CA_2048 = 1023 << 21  # C/A at 2,048 points per code period
CA_8192 = 1023 << 19  # C/A at 8,192 points per code period
CA_OCTAL_HEAD = {1: 0o1440, 2: 0o1620, 3: 0o1710, 4: 0o1744, 17: 0o1156, 32: 0o1712}


# BINDINGS
class CodeCfg(ct.Structure):
    _fields_ = [("source", ct.c_uint)] + [(n, ct.c_uint16) for n in (
        "g1_feedback", "g1_output", "g1_init", "g1_restart", "g2_feedback", "g2_output", "g2_init", "g2_restart",
        "length", "memory_base", "secondary_base", "secondary_length", "subcarrier")]


class Job(ct.Structure):
    _fields_ = [("tag", ct.c_uint), ("band", ct.c_uint), ("capture", ct.c_uint), ("block", ct.c_uint64),
                ("mix_step", ct.c_int32), ("resample_step", ct.c_uint32), ("requant_shift", ct.c_uint),
                ("log2_points", ct.c_uint), ("half", ct.c_uint), ("coherent", ct.c_uint),
                ("noncoherent", ct.c_uint), ("code", CodeCfg), ("start_chip", ct.c_uint),
                ("code_step", ct.c_uint32), ("doppler_start", ct.c_uint32), ("doppler_step", ct.c_uint32),
                ("bins", ct.c_uint), ("threshold", ct.c_uint)]


class Result(ct.Structure):
    _fields_ = [("peak", ct.c_uint64 * MAX_BINS), ("phase", ct.c_uint * MAX_BINS), ("noise", ct.c_uint64),
                ("best", ct.c_uint64), ("second", ct.c_uint64), ("best_phase", ct.c_uint),
                ("best_bin", ct.c_uint), ("second_phase", ct.c_uint), ("second_bin", ct.c_uint),
                ("second_valid", ct.c_uint), ("detected", ct.c_uint), ("fft_wraps", ct.c_long),
                ("coherent_wraps", ct.c_long), ("power_wraps", ct.c_long),
                ("bin_second", ct.c_uint64 * MAX_BINS), ("bin_second_phase", ct.c_uint * MAX_BINS),
                ("bin_second_valid", ct.c_uint * MAX_BINS)]


def build():
    os.makedirs(BUILD, exist_ok=True)
    lib = os.path.join(BUILD, "libacq.so")
    gen = os.path.join(BUILD, "nen_gen")
    subprocess.run(["gcc", "-O2", "-Wall", "-Wextra", "-Werror", "-shared", "-fPIC", "-o", lib,
                    "dv/model/nen_model_acq.c", "dv/gen/nen_gen.c", "-lm"], cwd=ROOT, check=True)
    subprocess.run(["gcc", "-O2", "-Wall", "-o", gen, "dv/gen/nen_gen.c", "dv/gen/nen_gen_cli.c", "-lm"],
                   cwd=ROOT, check=True)
    return ct.CDLL(lib), gen


def cpx_array(values):
    a = np.zeros(2 * len(values), dtype=np.int32)
    a[0::2] = np.real(values)
    a[1::2] = np.imag(values)
    return a


def ptr(a, kind=ct.c_int32):
    return a.ctypes.data_as(ct.POINTER(kind))


def ca_code(prn):
    select = [(2, 6), (3, 7), (4, 8), (5, 9), (1, 9), (2, 10), (1, 8), (2, 9), (3, 10), (2, 3), (3, 4), (5, 6),
              (6, 7), (7, 8), (8, 9), (9, 10), (1, 4), (2, 5), (3, 6), (4, 7), (5, 8), (6, 9), (1, 3), (4, 6),
              (5, 7), (6, 8), (7, 9), (8, 10), (1, 6), (2, 7), (3, 8), (4, 9)][prn - 1]
    return {"source": 0, "g1_feedback": 0x204, "g1_output": 0x200, "g1_init": 0x3FF, "g1_restart": 0,
            "g2_feedback": 0x3A6, "g2_output": (1 << (select[0] - 1)) | (1 << (select[1] - 1)), "g2_init": 0x3FF,
            "g2_restart": 0, "length": 1023, "memory_base": 0}


def make_job(**fields):
    job = {"tag": 0, "band": 0, "capture": 0, "block": 0, "mix_step": 0, "resample_step": 183251937,
           "requant_shift": 4, "log2_points": 11, "half": 0, "coherent": 1, "noncoherent": 1, "code": ca_code(1),
           "start_chip": 0, "code_step": 2145386496, "doppler_start": 0, "doppler_step": 0, "bins": 1,
           "threshold": 0}
    job.update(fields)
    return job


def c_job(job):
    j = Job()
    for k, v in job.items():
        if k == "code":
            for ck, cv in v.items():
                setattr(j.code, ck, cv)
        elif k == "mix_step":
            j.mix_step = (v + (1 << 31)) % (1 << 32) - (1 << 31)
        else:
            setattr(j, k, v % (1 << 64) if k == "block" else v)
    return j


class Checker:
    def __init__(self):
        self.checks = 0
        self.failures = 0

    def __call__(self, ok, what):
        self.checks += 1
        if not ok:
            self.failures += 1
            print("FAIL", what)


# CASES
def check_transforms(lib, check, rng):
    for log2n in range(0, 14):
        n = 1 << log2n
        x = rng.integers(-46, 47, n) + 1j * rng.integers(-46, 47, n)
        xin = cpx_array(x)
        out = np.zeros(2 * n, dtype=np.int32)
        wraps = lib.nen_acq_dif(log2n, ptr(xin), ptr(out))
        big_x = out[0::2] + 1j * out[1::2]
        exact = np.fft.fft(x)

        # rounding noise: every non-trivial twiddle product adds 1/12 per rail, amplified by the stages after it
        sizes, m = [], n
        if log2n & 1:
            sizes.append(m // 2)
            m //= 2
        while m >= 4:
            sizes.append(m // 4)
            m //= 4
        rms = np.sqrt(sum(s for s in sizes if s > 0) * 2.0 / 12.0) if log2n > 2 else 0.0
        err = np.abs(big_x - exact)
        check(wraps == 0, f"forward {n}: rail wraps {wraps}")
        check(err.max() <= 5.0 * rms + 1e-6, f"forward {n}: error {err.max():.2f} against rms {rms:.2f}")

        z = rng.integers(-3000, 3001, n) + 1j * rng.integers(-3000, 3001, n)
        zin = cpx_array(z)
        wraps = lib.nen_acq_idit(log2n, ptr(zin), ptr(out))
        y = out[0::2] + 1j * out[1::2]
        exact = n * np.fft.ifft(z)
        err = np.abs(y - exact)
        # twiddle coefficients are within 2^-15 of exact, which matters for the larger inverse values
        bound = 5.0 * rms + 1e-4 * np.abs(exact).max() + 1e-6
        check(wraps == 0, f"inverse {n}: rail wraps {wraps}")
        check(err.max() <= bound, f"inverse {n}: error {err.max():.2f} against bound {bound:.2f}")

        # stream order is the bit-reversed index
        if log2n >= 10:
            stream = np.zeros(2 * n, dtype=np.int32)
            lib.nen_acq_fft_stream(0, log2n, ptr(xin), ptr(stream))
            lib.nen_acq_dif(log2n, ptr(xin), ptr(out))
            rev = np.array([lib.nen_acq_bitrev(p, log2n) for p in range(n)])
            check(np.array_equal(stream[0::2], out[0::2][rev]) and np.array_equal(stream[1::2], out[1::2][rev]),
                  f"forward stream order {n}")
            spec = np.zeros(2 * n, dtype=np.int32)
            spec[0::2], spec[1::2] = out[0::2][rev], out[1::2][rev]
            back = np.zeros(2 * n, dtype=np.int32)
            lib.nen_acq_fft_stream(1, log2n, ptr(spec), ptr(back))
            lib.nen_acq_idit(log2n, ptr(out), ptr(stream))
            check(np.array_equal(back, stream), f"inverse stream order {n}")

    # a full-scale rail beyond 24 bits is counted
    n = 8192
    big = cpx_array(np.full(n, 2000 + 0j))
    out = np.zeros(2 * n, dtype=np.int32)
    check(lib.nen_acq_dif(13, ptr(big), ptr(out)) > 0, "24-bit rail wrap not counted")

    lib.nen_acq_twiddle_cos.restype = ct.c_int32
    lib.nen_acq_twiddle_sin.restype = ct.c_int32
    for t in (0, 1, 1024, 2048, 4095, 6144, 8191):
        c, s = lib.nen_acq_twiddle_cos(t), lib.nen_acq_twiddle_sin(t)
        check(abs(c - 16384 * np.cos(2 * np.pi * t / 8192)) <= 0.5 and
              abs(s - 16384 * np.sin(2 * np.pi * t / 8192)) <= 0.5, f"twiddle {t}")


def check_rotation(lib, check):
    wi, wq = ct.c_int(), ct.c_int()
    worst = 0.0
    largest = 0
    for index in range(256):
        for xi in range(-8, 8):
            for xq in range(-8, 8):
                lib.nen_acq_rotate(xi, xq, ct.c_uint32(index << 24 | 0x5A5A5A), ct.byref(wi), ct.byref(wq))
                exact = 4 * (xi + 1j * xq) * np.exp(-2j * np.pi * index / 256)
                worst = max(worst, abs(wi.value - exact.real), abs(wq.value - exact.imag))
                largest = max(largest, abs(wi.value), abs(wq.value))
    check(worst <= 0.625, f"rotation error {worst:.3f} beyond table and rounding")
    check(largest <= 46, f"rotation result {largest} beyond 46")


def capture_reference(job, samples, total):
    phase = resample = 0
    si = sq = 0
    points = []
    cw = [int(np.floor(256 * np.cos(2 * np.pi * i / 256) + 0.5)) if np.cos(2 * np.pi * i / 256) >= 0
          else -int(np.floor(-256 * np.cos(2 * np.pi * i / 256) + 0.5)) for i in range(256)]
    sw = [int(np.floor(256 * np.sin(2 * np.pi * i / 256) + 0.5)) if np.sin(2 * np.pi * i / 256) >= 0
          else -int(np.floor(-256 * np.sin(2 * np.pi * i / 256) + 0.5)) for i in range(256)]
    shift = job["requant_shift"]
    for s in samples.tolist():
        xi, xq = ((s & 15) ^ 8) - 8, ((s >> 4) ^ 8) - 8
        k = phase >> 24
        si += (xi * cw[k] + xq * sw[k] + 32) >> 6
        sq += (xq * cw[k] - xi * sw[k] + 32) >> 6
        phase = (phase + job["mix_step"]) % (1 << 32)
        resample += job["resample_step"]
        if resample >> 32:
            resample &= 0xFFFFFFFF
            pi = max(-8, min(7, (si + ((1 << (shift - 1)) if shift else 0)) >> shift))
            pq = max(-8, min(7, (sq + ((1 << (shift - 1)) if shift else 0)) >> shift))
            points.append((pq & 15) << 4 | (pi & 15))
            si = sq = 0
            if len(points) == total:
                break
    return np.array(points, dtype=np.uint8)


def check_capture(lib, check, rng):
    for mix, step, shift, log2n in ((0, 183251937, 4, 10), (-123456789, 1 << 31, 1, 10), (987654321, 1 << 24, 9, 10),
                                    (5 << 28, 0xFFFFFFFF, 0, 10), (0x40000000, 700000000, 3, 11)):
        job = make_job(mix_step=mix, resample_step=step, requant_shift=shift, log2_points=log2n)
        total = 1 << log2n
        count = int(total * (1 << 32) / step) + 2
        samples = rng.integers(0, 256, count, dtype=np.uint8)
        points = np.zeros(total, dtype=np.uint8)
        used = lib.nen_acq_capture(ct.byref(c_job(job)), ptr(samples, ct.c_uint8), ct.c_long(count),
                                   ptr(points, ct.c_uint8))
        expect = capture_reference(job, samples, total)
        check(len(expect) == total and used > 0, f"capture step {step}: too few samples")
        check(np.array_equal(points, expect), f"capture mix {mix} step {step} shift {shift}: points differ")
        short = lib.nen_acq_capture(ct.byref(c_job(job)), ptr(samples, ct.c_uint8), ct.c_long(used - 1),
                                    ptr(points, ct.c_uint8))
        check(short == -1, "capture with too few samples not reported")


def c_replica(lib, job, ram=None):
    n = 1 << job["log2_points"]
    out = np.zeros(n, dtype=np.int8)
    ram_ptr = ram.ctypes.data_as(ct.POINTER(ct.c_uint64)) if ram is not None else None
    rc = lib.nen_acq_replica(ct.byref(c_job(job)), ram_ptr, out.ctypes.data_as(ct.POINTER(ct.c_int8)))
    return rc, out


def check_replica(lib, check, rng):
    chips = (ct.c_uint8 * 1023)()
    lib.nen_gen_ca_octal_head.restype = ct.c_int
    for prn in range(1, 33):
        lib.nen_gen_ca_code(prn, chips)
        gen = np.array(chips[:], dtype=np.int8)
        start = int(rng.integers(0, 1023))
        job = make_job(code=ca_code(prn), start_chip=start, code_step=1 << 31, log2_points=11)
        rc, rep = c_replica(lib, job)
        expect = 1 - 2 * gen[(start + np.arange(2048) // 2) % 1023]
        check(rc == 0 and np.array_equal(rep, expect), f"C/A PRN {prn} replica from chip {start}")
        head = int("".join(str(int(c)) for c in gen[:10]), 2)
        if prn in CA_OCTAL_HEAD:
            check(head == CA_OCTAL_HEAD[prn], f"C/A PRN {prn} first ten chips {head:o}")

    l5 = {"source": 0, "g1_feedback": 0x1B00, "g1_output": 0x1000, "g1_init": 0x1FFF, "g1_restart": 8190,
          "g2_feedback": 0x18ED, "g2_output": 0x1000, "g2_init": 0x0B5D, "g2_restart": 0, "length": 10230,
          "memory_base": 0}
    ram = rng.integers(0, 1 << 63, 4096, dtype=np.uint64) ^ (rng.integers(0, 2, 4096, dtype=np.uint64) << 63)
    cases = [
        make_job(code=l5, start_chip=8100, code_step=1 << 31, log2_points=13),
        make_job(code=l5, start_chip=10000, code_step=0x9999999A, log2_points=12, half=1),
        make_job(code=dict(l5, source=1, memory_base=4000, length=10230), start_chip=10100, code_step=1 << 31,
                 log2_points=13, half=1),
        make_job(code=dict(l5, source=1, memory_base=17, length=4092), start_chip=4091, code_step=0xFFFFFFFF,
                 log2_points=10),
        make_job(code=ca_code(7), start_chip=1022, code_step=1, log2_points=10),
    ]
    for job in cases:
        rc, rep = c_replica(lib, job, ram)
        expect = acq_float.replica(job, [int(w) for w in ram]).astype(np.int8)
        check(rc == 0 and np.array_equal(rep, expect),
              f"replica source {job['code']['source']} start {job['start_chip']} half {job['half']}")


def c_decide(lib, job, table):
    t = np.ascontiguousarray(table, dtype=np.uint64)
    r = Result()
    lib.nen_acq_decide(ct.byref(c_job(job)), t.ctypes.data_as(ct.POINTER(ct.c_uint64)), ct.byref(r))
    return r


def ranked_list_second(row, n_points, half, depth=6):
    """The in-bin second as the rule finds it while the bin streams: the top-ranked lags kept in a sorted list of
    six, then the first entry after the top one more than two lags from it."""
    kept = []
    for lag, value in enumerate(row):
        kept.append((-int(value), lag))
        kept.sort()
        del kept[depth:]
    peak_lag = kept[0][1]
    for value, lag in kept[1:]:
        if acq_float.lag_distance(lag, peak_lag, n_points, half) > 2:
            return -value, lag
    return None


def brute_second(row, peak_lag, n_points, half):
    far = [(-int(v), lag) for lag, v in enumerate(row) if acq_float.lag_distance(lag, peak_lag, n_points, half) > 2]
    return (-min(far)[0], min(far)[1]) if far else None


def check_second(check, r, what, value, phase, bin_index):
    got = (r.second_valid, r.second, r.second_phase, r.second_bin)
    check(got == (1, value, phase, bin_index), f"{what}: second {got}, expected {(1, value, phase, bin_index)}")


def check_decision(lib, check, rng):
    n = 1024
    job = make_job(log2_points=10, bins=4, threshold=256 * 5)

    # the second peak is the best bin's own, even with a larger peak in another bin
    table = np.full((4, n), 10, dtype=np.uint64)
    table[1, 100] = table[3, 100] = 900      # tie in value: lowest bin wins, same phase
    table[1, 500] = 650
    table[3, 700] = 899
    table[0, 1023] = 880
    r = c_decide(lib, job, table)
    check((r.best, r.best_bin, r.best_phase) == (900, 1, 100), "best: lowest bin on a tie")
    check_second(check, r, "second in the best bin", 650, 500, 1)
    check(r.noise == int(table.sum()), "noise sum")
    check([r.bin_second_phase[b] for b in range(4)] == [2, 500, 3, 700] and
          [r.bin_second[b] for b in range(4)] == [10, 650, 10, 899], "in-bin second of every bin")

    # two lags away is excluded, three lags away counts, and the lower of two equal lags wins
    table[1, 102] = 850
    table[1, 98] = 840
    table[1, 103] = table[1, 97] = 700
    table[1, 500] = 10
    r = c_decide(lib, job, table)
    check_second(check, r, "neighbourhood edges", 700, 97, 1)
    table[1, 97] = 10
    r = c_decide(lib, job, table)
    check_second(check, r, "three lags above", 700, 103, 1)

    # across the wrap in full mode, from both ends
    wrap = np.full((2, n), 1, dtype=np.uint64)
    wrap[0, 1] = 900
    wrap[0, 1023] = 800
    wrap[0, 1022] = 700
    wrap[1, 1] = 300
    r = c_decide(lib, make_job(log2_points=10, bins=2), wrap)
    check_second(check, r, "wrap from lag 1", 700, 1022, 0)
    wrap[0] = 1
    wrap[0, 1022] = 900
    wrap[0, 0] = 800
    wrap[0, 1] = 700
    r = c_decide(lib, make_job(log2_points=10, bins=2), wrap)
    check_second(check, r, "wrap from lag 1022", 700, 1, 0)

    # half mode: no wrap, and lags from N / 2 on are not searched
    half = np.full((2, 2 * n), 1, dtype=np.uint64)
    half[1, 1] = 900
    half[1, 1023] = 800                       # two lags from lag 1 only if the distance wrapped on 1,024
    half[1, 4] = 700
    half[1, 2047] = half[1, 1500] = 10**6     # outside the valid lags
    r = c_decide(lib, make_job(log2_points=11, bins=2, half=1), half)
    check((r.best, r.best_bin, r.best_phase) == (900, 1, 1), "half mode best")
    check_second(check, r, "half mode without wrap", 800, 1023, 1)

    # ties: the lower lag is the peak and the higher one the second; three equal candidates give the lowest
    ties = np.full((1, n), 5, dtype=np.uint64)
    ties[0, [40, 600]] = 77
    r = c_decide(lib, make_job(log2_points=10, bins=1), ties)
    check(r.best_phase == 40, "peak tie: lowest lag")
    check_second(check, r, "second equal to the peak", 77, 600, 0)
    ties[0, 600] = 5
    ties[0, [900, 300, 301]] = 60
    r = c_decide(lib, make_job(log2_points=10, bins=1), ties)
    check_second(check, r, "tie among candidates", 60, 300, 0)
    zero = np.zeros((1, n), dtype=np.uint64)
    r = c_decide(lib, make_job(log2_points=10, bins=1), zero)
    check(r.best_phase == 0, "all zero: peak lag 0")
    check_second(check, r, "all zero: lag 3 ahead of lag 1,021", 0, 3, 0)

    # all four neighbours above the answer
    deep = np.full((1, n), 3, dtype=np.uint64)
    deep[0, [1023, 0, 1, 2, 3, 1022]] = [500, 600, 900, 600, 500, 400]
    r = c_decide(lib, make_job(log2_points=10, bins=1), deep)
    check_second(check, r, "four neighbours above", 400, 1022, 0)

    # No legal job leaves a bin without a second (at least 512 valid lags, five in the neighbourhood), so the
    # invalid case is taken on tables of 4 and 8 points.
    for log2n, is_half, valid in ((2, 0, 0), (2, 1, 0), (3, 1, 1), (3, 0, 1)):
        small = np.arange(1, 2 * (1 << log2n) + 1, dtype=np.uint64).reshape(2, 1 << log2n)
        small[1] = small[1][::-1]
        r = c_decide(lib, make_job(log2_points=log2n, bins=2, half=is_half), small)
        f = acq_float.decide(make_job(log2_points=log2n, bins=2, half=is_half),
                             small[:, :(1 << log2n) // (2 if is_half else 1)].astype(np.float64))
        check(r.second_valid == valid and int(f["second_valid"]) == valid and r.second_bin == r.best_bin,
              f"{1 << log2n} points, half {is_half}: second valid {r.second_valid}, expected {valid}")
        if not valid:
            check(r.second == 0 and r.second_phase == 0, "fields of an invalid second are 0")

    # random tables with many ties against the ranked list of the rule, the float search and the integer reference
    mismatches = 0
    for k in range(300):
        log2n = int(rng.choice([3, 4, 5, 10]))
        is_half = int(rng.integers(0, 2))
        bins = int(rng.integers(1, 5))
        points = 1 << log2n
        lags = points // 2 if is_half else points
        t = rng.integers(0, int(rng.choice([3, 20, 1000])), (bins, points)).astype(np.uint64)
        if k % 3 == 0:
            b, peak = int(rng.integers(0, bins)), int(rng.integers(0, lags))
            for dp in (-2, -1, 0, 1, 2):
                t[b, (peak + dp) % lags] = 5000 - abs(dp)
        j = make_job(log2_points=log2n, bins=bins, half=is_half)
        r = c_decide(lib, j, t)
        f = acq_float.decide(j, t[:, :lags].astype(np.float64))
        for b in range(bins):
            row = t[b, :lags]
            want = ranked_list_second(row, points, is_half)
            ref = acq_ref.in_bin_second(row, int(r.phase[b]), points, is_half)
            got = (int(r.bin_second[b]), int(r.bin_second_phase[b])) if r.bin_second_valid[b] else None
            if not (want == got == brute_second(row, int(r.phase[b]), points, is_half) ==
                    (None if ref is None else (ref[0], ref[1]))):
                mismatches += 1
                print(f"table {k} bin {b}: model {got}, ranked list {want}, reference {ref}")
        f_second = (f["second_valid"], f["second_bin"], f["second_phase"])
        check(f_second == (bool(r.second_valid), r.second_bin, r.second_phase) and f["best_bin"] == r.best_bin,
              f"table {k}: float second {f_second}, model {(r.second_valid, r.second_bin, r.second_phase)}")
    check(mismatches == 0, f"{mismatches} bins of random tables with a different in-bin second")

    # exact threshold: best * bins * L * 256 against threshold * noise, equal at 40,960
    flat = np.zeros((1, n), dtype=np.uint64)
    flat[0, 5] = 1000
    flat[0, 100:106] = 900
    for threshold, expect in ((40960, 0), (40959, 1)):
        r = c_decide(lib, make_job(log2_points=10, bins=1, threshold=threshold), flat)
        check(r.detected == expect, f"decision at threshold {threshold}")

    for t in (table, wrap):
        j = make_job(log2_points=10, bins=t.shape[0], threshold=300)
        r = c_decide(lib, j, t)
        f = acq_float.decide(j, t.astype(np.float64))
        check((r.best_bin, r.best_phase, r.second_valid, r.second_phase, r.detected) ==
              (f["best_bin"], f["best_phase"], int(f["second_valid"]), f["second_phase"], int(f["detected"])),
              "float decision rule")


def c_search(lib, job, points, ram=None):
    r = Result()
    n = 1 << job["log2_points"]
    table = np.zeros(job["bins"] * n, dtype=np.uint64)
    ram_ptr = ram.ctypes.data_as(ct.POINTER(ct.c_uint64)) if ram is not None else None
    rc = lib.nen_acq_search(ct.byref(c_job(job)), ptr(points, ct.c_uint8), ram_ptr, ct.byref(r),
                            table.ctypes.data_as(ct.POINTER(ct.c_uint64)))
    return rc, r, table.reshape(job["bins"], n)


def generate(gen, args, count):
    path = os.path.join(BUILD, "if.bin")
    subprocess.run([gen, "-o", path, "-n", str(count)] + args, check=True)
    return np.fromfile(path, dtype=np.uint8)


def hz_to_step(hz, rate):
    return int(round(hz / rate * 2**32)) % (1 << 32)


def check_search(lib, gen, check):
    # a strong C/A signal: the peak lands at the generated code phase and Doppler
    prn, code_phase, doppler = 5, 300.25, 1500.0
    samples = generate(gen, ["--seed", "3", "--sigma", "0.02", "--ca", f"prn={prn},cn0=80,dopp={doppler},"
                             f"code={code_phase}"], 48000 * 11)
    job = make_job(code=ca_code(prn), noncoherent=10, bins=41, doppler_start=hz_to_step(-10000, 2.048e6),
                   doppler_step=hz_to_step(500, 2.048e6), threshold=256 * 8)
    points = np.zeros(10 * 2048, dtype=np.uint8)
    used = lib.nen_acq_capture(ct.byref(c_job(job)), ptr(samples, ct.c_uint8), ct.c_long(len(samples)),
                               ptr(points, ct.c_uint8))
    check(used > 0, "capture of the strong signal")
    rc, r, table = c_search(lib, job, points)
    chips_per_point = 1.023e6 / 2.048e6
    lag = ((1023 - code_phase - 0.5 * chips_per_point) % 1023) / chips_per_point
    print(f"strong signal: bin {r.best_bin}, lag {r.best_phase} (expected bin 23, lag {lag:.1f}), "
          f"detected {r.detected}, wraps {r.fft_wraps} {r.coherent_wraps} {r.power_wraps}")
    check(rc == 0 and r.best_bin == 23 and abs(r.best_phase - lag) <= 1.0, "strong signal peak position")
    check(r.detected == 1, "strong signal not detected")
    check(r.fft_wraps == 0 and r.coherent_wraps == 0 and r.power_wraps == 0, "wraps in a legal job")

    # the replica is scaled before its transform, so the fixed-point table stays within 2% of the float one
    f = acq_float.search(job, points)
    check(f["best_bin"] == r.best_bin and f["best_phase"] == r.best_phase, "float search peak position")
    ratio = r.best / f["best"]
    check(abs(ratio - 1.0) < 0.02, f"fixed against float peak {ratio:.4f}")
    agree = np.abs(table.astype(np.float64) - f["table"]).max() / f["best"]
    print(f"fixed against float: peak ratio {ratio:.5f}, largest table difference {agree:.2e} of the peak")
    check(agree < 0.02, "fixed against float tables")

    # full scale, all coherent and all non-coherent, at 8,192 points (the 38-bit sums must not wrap)
    for coherent, noncoherent in ((4, 1), (1, 4)):
        job = make_job(log2_points=13, coherent=coherent, noncoherent=noncoherent, code=ca_code(9),
                       code_step=CA_8192, bins=2, doppler_step=hz_to_step(2000, 8.192e6))
        _, rep = c_replica(lib, job)
        block = np.where(rep > 0, 0x77, 0x99).astype(np.uint8)   # (7, 7) and (-7, -7)
        points = np.tile(block, 4)
        rc, r, table = c_search(lib, job, points)
        exact = float((coherent * 8192 * 7) ** 2 * 2 * noncoherent)
        print(f"full scale Ncoh {coherent} Nnc {noncoherent}: best {r.best} against {exact:.0f}")
        check(rc == 0 and r.best_bin == 0 and r.best_phase == 0, "full-scale peak position")
        check(abs(r.best - exact) / exact < 0.08, "full-scale peak value")
        check(r.fft_wraps == 0 and r.coherent_wraps == 0 and r.power_wraps == 0, "full-scale wraps")
        check(r.best >= 2**36 if coherent == 4 else r.best < 2**36, "full-scale peak against 2^36")


def check_legal(lib, check):
    lib.nen_acq_job_legal.restype = ct.c_int
    base = make_job()
    cases = [({}, 1), ({"capture": 3}, 0), ({"resample_step": 65535}, 0), ({"resample_step": 65536}, 1),
             ({"log2_points": 9}, 0), ({"log2_points": 14}, 0), ({"coherent": 0}, 0), ({"coherent": 33}, 0),
             ({"noncoherent": 32, "coherent": 1, "log2_points": 10}, 1), ({"noncoherent": 32, "coherent": 2,
                                                                            "log2_points": 10}, 0),
             ({"start_chip": 1023}, 0), ({"start_chip": 1022}, 1), ({"code_step": 0}, 0), ({"bins": 0}, 0),
             ({"bins": 65}, 0), ({"bins": 64}, 1), ({"log2_points": 13, "coherent": 4, "code_step": CA_8192}, 1),
             ({"log2_points": 13, "coherent": 4, "noncoherent": 2, "code_step": CA_8192}, 0)]
    for fields, expect in cases:
        job = dict(base, **fields)
        got = lib.nen_acq_job_legal(ct.byref(c_job(job)), 8192, 32768)
        check(got == expect, f"legality of {fields}: {got}")
        if not set(fields) & {"band", "capture", "block", "mix_step", "resample_step", "requant_shift"}:
            check(acq_float.job_legal(job) == bool(expect), f"float legality of {fields}")


def replica_fits(log2_points, half, length, code_step):
    lags = (1 << log2_points) >> half
    return (lags - 1) * code_step < length << 32


def largest_step(log2_points, half, length):
    lags = (1 << log2_points) >> half
    return ((length << 32) - 1) // (lags - 1)


def check_replica_period(lib, check, rng):
    def legality(job):
        return lib.nen_acq_job_legal(ct.byref(c_job(job)), 8192, 32768), int(acq_float.job_legal(job))

    # (L - 1) is odd and code_step below 2^32, so (L - 1) code_step never equals length 2^32 and the pair
    # below is the whole boundary
    for log2n, half, length in ((11, 0, 1023), (11, 1, 1000), (12, 0, 4092), (12, 1, 1023), (13, 0, 4092),
                                (13, 1, 1023), (13, 0, 8000), (10, 0, 100), (10, 1, 1)):
        step = largest_step(log2n, half, length)
        lags = (1 << log2n) >> half
        check((lags - 1) * step < length << 32 <= (lags - 1) * (step + 1) and step < 0xFFFFFFFF,
              f"boundary step {step}")
        code = dict(ca_code(1), length=length)
        for code_step, expect in ((step, 1), (step + 1, 0)):
            job = make_job(log2_points=log2n, half=half, code=code, code_step=code_step)
            got = legality(job)
            check(got == (expect, expect), f"N {1 << log2n} half {half} length {length} step {code_step}: "
                                           f"model and float {got}, expected {expect}")

    # C/A at 2,048 points per period: one period fits 2,048 lags, not 4,096
    for log2n, half, expect in ((11, 0, 1), (11, 1, 1), (12, 0, 0), (12, 1, 1), (13, 0, 0), (13, 1, 0)):
        check(int(replica_fits(log2n, half, 1023, CA_2048)) == expect, f"rule at N {1 << log2n} half {half}")
        got = legality(make_job(log2_points=log2n, half=half, code_step=CA_2048))
        check(got == (expect, expect), f"C/A at 2,048 points per period, N {1 << log2n} half {half}: {got}")

    # at 1,024 points full mode every step fits a 1,023-chip code
    got = legality(make_job(log2_points=10, code_step=0xFFFFFFFF))
    check(got == (1, 1), f"N 1,024 at the largest step: {got}")

    # random jobs near the boundary against the rule
    mismatches = 0
    for _ in range(3000):
        log2n, half = int(rng.integers(10, 14)), int(rng.integers(0, 2))
        length = int(rng.choice([int(rng.integers(1, 65536)), 1023, 4092, 10230]))
        step = largest_step(log2n, half, length) + int(rng.integers(-3, 4))
        if not 1 <= step <= 0xFFFFFFFF:
            step = int(rng.integers(1, 1 << 32))
        job = make_job(log2_points=log2n, half=half, code=dict(ca_code(1), length=length), code_step=step)
        expect = int(replica_fits(log2n, half, length, step))
        if legality(job) != (expect, expect):
            mismatches += 1
            print(f"N {1 << log2n} half {half} length {length} step {step}: {legality(job)}, expected {expect}")
    check(mismatches == 0, f"{mismatches} random jobs against the replica period rule")


def integer_correlation(w, c):
    """r[n] = sum over p of w[(p + n) mod N] c[p], exactly"""
    n_points = len(c)
    twice = np.concatenate([w, w])
    return np.array([int(np.dot(twice[n:n + n_points], c)) for n in range(n_points)], dtype=np.int64)


def alias_table(lib, job, x):
    """A_0[n] of a one-bin, one-block job at zero Doppler from the model's own steps, with no job check."""
    n_points = 1 << job["log2_points"]
    spectrum = np.zeros(2 * n_points, dtype=np.int32)
    wraps = lib.nen_acq_code_spectrum(ct.byref(c_job(job)), None, ptr(spectrum))
    w = cpx_array(4 * x)
    big_w = np.zeros(2 * n_points, dtype=np.int32)
    lib.nen_acq_dif(job["log2_points"], ptr(w), ptr(big_w))
    wr, wi = big_w[0::2].astype(np.int64), big_w[1::2].astype(np.int64)
    cr, ci = spectrum[0::2].astype(np.int64), spectrum[1::2].astype(np.int64)
    product = cpx_array(((wr * cr + wi * ci + (1 << 16)) >> 17) + 1j * ((wi * cr - wr * ci + (1 << 16)) >> 17))
    y = np.zeros(2 * n_points, dtype=np.int32)
    lib.nen_acq_idit(job["log2_points"], ptr(product), ptr(y))
    yr, yi = y[0::2].astype(np.int64), y[1::2].astype(np.int64)
    return wraps, (yr * yr + yi * yi).astype(np.uint64).reshape(1, n_points)


def check_alias(lib, check, rng):
    # C/A at 2,048 points per period delayed by 700 points, in noise, over 4,096 points
    delay = 700
    period = acq_float.replica(make_job(log2_points=11)).astype(np.int64)
    signal = 3 * np.roll(np.tile(period, 2), delay)
    i = np.clip(signal + rng.integers(-4, 5, 4096), -8, 7)
    q = np.clip(rng.integers(-4, 5, 4096), -8, 7)
    x = i + 1j * q
    points = (((q & 15) << 4) | (i & 15)).astype(np.uint8)

    # refused by the model and the float search
    full = make_job(log2_points=12, code_step=CA_2048)
    rc, _, _ = c_search(lib, full, points)
    check(rc == -1, f"model searched the 4,096-point full-mode job: {rc}")
    try:
        acq_float.search(full, points)
        refused = False
    except ValueError:
        refused = True
    check(refused, "float search scored the 4,096-point full-mode job")

    # exact correlation: the replica repeats, so every lag has an equal twin 2,048 lags away
    c = np.tile(period, 2)
    power = integer_correlation(4 * i, c) ** 2 + integer_correlation(4 * q, c) ** 2
    best_lag = int(np.argmax(power))
    twin = (best_lag + 2048) % 4096
    check(best_lag == delay, f"integer correlation peak at lag {best_lag}, signal at {delay}")
    check(np.array_equal(power[:2048], power[2048:]), "integer correlation not periodic in 2,048 lags")
    print(f"alias: integer correlation best {power[best_lag]} at lag {best_lag}, {power[twin]} at lag {twin}")

    # the model's own steps with the check bypassed find the same tie as best and second peak
    spectrum_rc, table = alias_table(lib, full, x)
    check(spectrum_rc == 0, f"code spectrum wraps {spectrum_rc}")
    r = c_decide(lib, full, table)
    print(f"alias: model best {r.best} at lag {r.best_phase}, second {r.second} at lag {r.second_phase}")
    check(np.array_equal(table[0, :2048], table[0, 2048:]), "model table not periodic in 2,048 lags")
    check((r.best_phase, r.second_valid, r.second_phase) == (best_lag, 1, twin),
          f"model best lag {r.best_phase}, second lag {r.second_phase}, expected {best_lag} and {twin}")
    check(r.second == r.best, f"model second {r.second} against best {r.best}")

    # the legal jobs on the same points keep the second peak well below the best
    for job in (make_job(log2_points=12, half=1, code_step=CA_2048), make_job(log2_points=11, code_step=CA_2048)):
        rc, r, _ = c_search(lib, job, points)
        print(f"alias: N {1 << job['log2_points']} half {job['half']}: best {r.best} at lag {r.best_phase}, "
              f"second {r.second}")
        check(rc == 0 and r.best_phase == delay and 8 * r.second < r.best,
              f"N {1 << job['log2_points']} half {job['half']}: best {r.best} lag {r.best_phase}, "
              f"second {r.second}")
        f = acq_float.search(job, points)
        check(f["best_phase"] == delay and 8 * f["second"] < f["best"],
              f"float N {1 << job['log2_points']} half {job['half']}: best lag {f['best_phase']}")


def main():
    lib, gen = build()
    lib.nen_acq_capture.restype = ct.c_long
    lib.nen_acq_bitrev.restype = ct.c_uint
    check = Checker()
    rng = np.random.default_rng(11)
    check_transforms(lib, check, rng)
    check_rotation(lib, check)
    check_capture(lib, check, rng)
    check_replica(lib, check, rng)
    check_decision(lib, check, rng)
    check_legal(lib, check)
    check_replica_period(lib, check, rng)
    check_alias(lib, check, rng)
    check_search(lib, gen, check)
    print(f"checks {check.checks}, failures {check.failures}")
    if check.failures == 0 and check.checks > 0:
        print("PASS")
        return 0
    return 1


if __name__ == "__main__":
    sys.exit(main())
