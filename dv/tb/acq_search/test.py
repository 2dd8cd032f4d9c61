#!/usr/bin/env python3
"""Jobs through nen_acq in Verilator, every record compared with the integer reference in acq_ref.py."""
import math
import os
import subprocess
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import acq_ref  # noqa: E402

ROOT = Path(__file__).resolve().parents[3]
BUILD = ROOT / os.environ.get("BUILD", "build") / "tests" / "acq_search"
RING_SAMPLES = 1 << 17
TARGET_CYCLES = 2_000_000

# GPS L1 C/A PRN 3: G2 phase selector stages 4 and 8
PRN3 = dict(g1_fb=0x204, g1_out=0x200, g1_init=0x3FF, g2_fb=0x3A6, g2_out=acq_ref.ca_taps((4, 8)),
            g2_init=0x3FF, length=1023)
PERIOD = acq_ref.lfsr_period(PRN3["g1_fb"], PRN3["g1_out"], PRN3["g1_init"], PRN3["g2_fb"], PRN3["g2_out"],
                             PRN3["g2_init"], PRN3["length"])

SAMPLE_RATE = 4.096e6  # ring samples per second of this synthetic band
POINT_RATE = 2.048e6
MEMORY_BASE = 100
# memory code of a Galileo E1 length: PRN 3, then chips drawn at random, so a quarter of the replica meets the signal
MEMORY_LENGTH = 4092
MEMORY_CHIPS = PERIOD + np.random.default_rng(MEMORY_LENGTH).integers(0, 2, MEMORY_LENGTH - 1023).tolist()
FULL_STEP = 1023 << 19  # one code period per 8,192-point block
FULL_BLOCK = 130
FULL_POINTS = 32768
SECOND_BLOCK = 201  # first block of the second-peak patterns, four blocks per capture

# Second-peak jobs on 1,024 points at about one chip per point: (name, half, reuse of the previous snapshot,
# (lag, amplitude, every) copies of the replica, period of the points, best lag, second lag). A copy on every second
# point only correlates at half the amplitude.
SECOND_CASES = [
    ("far", 0, False, [(600, 3, 1), (200, 2, 1)], 1024, 600, 200),
    ("edges", 0, False, [(100, 3, 1), (102, 2, 1), (97, 1, 1)], 1024, 100, 97),
    ("wrap from lag 1", 0, False, [(1, 3, 1), (1023, 2, 1), (1022, 1, 1)], 1024, 1, 1022),
    ("same snapshot in half mode", 1, True, [], 1024, 1, None),
    ("wrap from lag 1022", 0, False, [(1022, 3, 1), (0, 2, 1), (1, 1, 1)], 1024, 1022, 1),
    ("half mode, no wrap", 1, False, [(1, 3, 1), (511, 2, 1), (4, 1, 1)], 1024, 1, 511),
    ("four neighbours above", 0, False,
     [(1, 2, 1), (1023, 1, 1), (0, 1, 1), (2, 1, 1), (3, 1, 1), (1022, 1, 2)], 1024, 1, 1022),
    ("ties", 0, False, [(2, 3, 1)], 256, 2, 258),
    ("zero snapshot", 0, False, [], 1024, 0, 3),
    ("zero snapshot in half mode", 1, True, [], 1024, 0, 3),
]


def step32(cycles_per_unit):
    return int(round(cycles_per_unit * 2**32)) & acq_ref.MASK32


def make_samples(rng):
    """A C/A signal on an offset carrier in noise, quantized to 4-bit rails."""
    s = np.arange(RING_SAMPLES)
    chip = (s * 1.023e6 / SAMPLE_RATE + 300.25) % 1023
    code = 1 - 2 * np.array(PERIOD)[chip.astype(np.int64)]
    carrier = np.exp(2j * np.pi * (150e3 + 2300.0) * s / SAMPLE_RATE)
    signal = 0.8 * code * carrier
    noise = rng.normal(0, 2.2, RING_SAMPLES) + 1j * rng.normal(0, 2.2, RING_SAMPLES)
    x = signal + noise
    i = np.clip(np.round(x.real), -8, 7).astype(np.int64)
    q = np.clip(np.round(x.imag), -8, 7).astype(np.int64)

    # full scale from FULL_BLOCK on: every 8,192-point block is the replica of one code period, times 7
    p = (np.arange(FULL_POINTS + 1) - 1) % 8192
    full = 7 * acq_ref.replica(PERIOD, 0, FULL_STEP, 8192, 0)[p]
    first = FULL_BLOCK * 512
    i[first:first + FULL_POINTS + 1] = full
    q[first:first + FULL_POINTS + 1] = full

    # second-peak patterns, two equal ring samples per point on both rails
    replica = acq_ref.replica(PERIOD, 0, 0xFFFF_FFFF, 1024, 0)
    block = SECOND_BLOCK
    for _, _, reuse, copies, period, _, _ in SECOND_CASES:
        if reuse:
            continue
        x = np.zeros(period, dtype=np.int64)
        for lag, amplitude, every in copies:
            copy = amplitude * np.roll(replica[:period], lag)
            if every == 2:
                copy[1::2] = 0
            x += copy
        x = np.repeat(np.clip(np.tile(x, 1024 // period), -8, 7), 2)
        i[block * 512:block * 512 + 2048] = x
        q[block * 512:block * 512 + 2048] = x
        block += 4
    return ((q & 0xF) << 4) | (i & 0xF)


def job(tag, **fields):
    base = dict(tag=tag, band=0, capture=2, block=0, mix_step=step32(150e3 / SAMPLE_RATE), resample_step=1 << 31,
                shift=3, log2=11, half=0, coherent=1, noncoherent=1, memory=0, start_chip=0,
                code_step=step32(1.023e6 / POINT_RATE), doppler_start=step32(-10e3 / POINT_RATE),
                doppler_step=step32(500 / POINT_RATE), bins=1, threshold=0x0180)
    base.update(fields)
    return base


def job_writes(j):
    ctrl = (j["tag"] | (j["band"] << 8) | (j["capture"] << 9) | (j["half"] << 11) | (j["log2"] << 12) |
            (j["coherent"] << 16) | (j["noncoherent"] << 22) | (j["shift"] << 28))
    g1_taps = PRN3["g1_fb"] | (PRN3["g1_out"] << 16)
    g2_taps = PRN3["g2_fb"] | (PRN3["g2_out"] << 16)
    chips = MEMORY_LENGTH if j["memory"] else PRN3["length"]
    length = chips | (MEMORY_BASE << 16) | (j["memory"] << 31)
    regs = [(0x000, ctrl), (0x004, j["block"] & acq_ref.MASK32), (0x008, j["block"] >> 32),
            (0x00C, j["mix_step"]), (0x010, j["resample_step"]), (0x014, j["code_step"]),
            (0x018, j["doppler_start"] & acq_ref.MASK32), (0x01C, j["doppler_step"] & acq_ref.MASK32),
            (0x020, j["bins"] | (j["threshold"] << 16)), (0x024, j["start_chip"]), (0x028, g1_taps),
            (0x02C, PRN3["g1_init"]), (0x030, g2_taps), (0x034, PRN3["g2_init"]), (0x038, length),
            (0x040, 0)]
    return [f"w {a:x} {d & acq_ref.MASK32:x}" for a, d in regs]


def code_of(j):
    return MEMORY_CHIPS if j["memory"] else PERIOD


def main():
    BUILD.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(2024)
    samples = make_samples(rng)
    (BUILD / "samples.hex").write_text("\n".join(f"{v:02x}" for v in samples) + "\n")

    # memory code, chip c in bit c mod 64 of word base + c / 64
    code_lines = []
    for w in range((MEMORY_LENGTH + 63) // 64):
        word = 0
        for b in range(64):
            c = 64 * w + b
            if c < MEMORY_LENGTH and MEMORY_CHIPS[c]:
                word |= 1 << b
        code_lines.append(f"code {MEMORY_BASE + w:x} {word:x}")

    jobs = {
        1: job(1, capture=0, block=2, log2=11, noncoherent=10, bins=41),
        2: job(2, log2=10, coherent=2, noncoherent=2, bins=5, start_chip=5, code_step=1 << 31,
               doppler_start=step32(1500 / POINT_RATE), threshold=0x7fff),
        3: job(3, log2=12, half=1, bins=3, start_chip=700, code_step=step32(1.023e6 / POINT_RATE),
               doppler_start=step32(1000 / POINT_RATE), doppler_step=step32(700 / POINT_RATE)),
        4: job(4, log2=13, coherent=2, bins=2, memory=1, start_chip=1000,
               doppler_start=step32(2000 / POINT_RATE), doppler_step=-step32(250 / POINT_RATE)),
        5: job(5, capture=1, log2=10, bins=1, shift=0, resample_step=0x9000_0000,
               mix_step=(-step32(0.01)) & acq_ref.MASK32),
        6: job(6, capture=0, block=10, bins=4),
        7: job(7, capture=0, block=105, log2=11, coherent=4, noncoherent=4, bins=2),
        8: job(8, capture=2, log2=10, bins=1),
        9: job(9, band=1, capture=0, block=50, bins=1),
        10: job(10, capture=0, block=FULL_BLOCK, log2=13, coherent=4, bins=1, shift=0, mix_step=0,
                resample_step=0xFFFF_FFFF, code_step=FULL_STEP, doppler_start=0, doppler_step=0),
        11: job(11, log2=13, noncoherent=4, bins=2, code_step=FULL_STEP, doppler_start=0,
                doppler_step=step32(1 / 8192)),
    }

    script = code_lines[:]
    script += job_writes(jobs[1])
    script += ["publish 0 0 90 1000"]
    for t in (2, 3, 4):
        script += job_writes(jobs[t])
    script += ["records 14"]
    script += job_writes(jobs[5])
    script += ["cycles 50", "publish 0 91 100 1000", "records 16"]
    script += job_writes(jobs[6])
    script += ["records 17"]
    script += job_writes(jobs[7])
    script += ["publish 0 101 125 1000", "cycles 9000", "band_reset 0", "records 18", "cycles 30000"]
    script += job_writes(jobs[8])
    script += ["records 19"]
    script += job_writes(jobs[9])
    script += ["cycles 300", "band_reset 1", "records 20"]
    script += ["publish 0 126 200 700"]
    script += job_writes(jobs[10])
    script += job_writes(jobs[11])
    script += ["records 24", "cycles 5000"]

    second_jobs = []
    block = SECOND_BLOCK
    for k, (name, half, reuse, _, _, _, _) in enumerate(SECOND_CASES):
        j = job(12 + k, capture=2 if reuse else 0, block=0 if reuse else block, mix_step=0, resample_step=1 << 31,
                log2=10, half=half, code_step=0xFFFF_FFFF, doppler_start=0, doppler_step=0x0040_0000, bins=3)
        if not reuse:
            script += [f"publish_now 0 {block} {block + 3}"]
            block += 4
        script += job_writes(j)
        script += [f"records {24 + 2 * (k + 1)}"]
        second_jobs.append(j)
    (BUILD / "script.txt").write_text("\n".join(script) + "\n")

    # EXPECTED RECORDS
    expected = []
    flags_ok = acq_ref.flag_word(1, 0, 0, 0, 0, 0, 0)
    t1 = 20480
    pi, pq, _ = acq_ref.capture(samples[2 * 512:], jobs[1]["mix_step"], jobs[1]["resample_step"], 3, t1)
    for t in (1, 2, 3, 4):
        j = jobs[t]
        result = acq_ref.search(pi, pq, j, code_of(j))
        captured = 1 if t == 1 else 0
        expected += [(t, r) for r in acq_ref.records(j, 0, flags_ok, 1024, captured, t1 if t == 1 else 0,
                                                      result)]
        print(f"job {t}: best {result['best']} at lag {result['best_phase']} bin {result['best_bin']}, "
              f"detected {int(result['detected'])}")
    p5i, p5q, _ = acq_ref.capture(samples[91 * 512:], jobs[5]["mix_step"], jobs[5]["resample_step"], 0, 1024)
    r5 = acq_ref.search(p5i, p5q, jobs[5], PERIOD)
    expected += [(5, r) for r in acq_ref.records(jobs[5], 0, flags_ok, 91 * 512, 1, 1024, r5)]
    late_flags = acq_ref.flag_word(0, 0, 0, 1, 0, 0, 0)
    expected += [(6, r) for r in acq_ref.records(jobs[6], 1, late_flags, 10 * 512, 0, 0)]
    expected += [(7, r) for r in acq_ref.records(jobs[7], 2, acq_ref.flag_word(0, 0, 0, 0, 0, 0, 0), 105 * 512,
                                                  0, 0)]
    expected += [(8, r) for r in acq_ref.records(jobs[8], 3, acq_ref.flag_word(0, 0, 0, 0, 0, 0, 0), 0, 0, 0)]
    expected += [(9, r) for r in acq_ref.records(jobs[9], 2, acq_ref.flag_word(0, 0, 0, 0, 0, 1, 0), 50 * 512,
                                                  0, 0)]
    full_i, full_q, _ = acq_ref.capture(samples[FULL_BLOCK * 512:], 0, 0xFFFF_FFFF, 0, FULL_POINTS)
    for t in (10, 11):
        result = acq_ref.search(full_i, full_q, jobs[t], PERIOD)
        expected += [(t, r) for r in acq_ref.records(jobs[t], 0, flags_ok, FULL_BLOCK * 512, int(t == 10),
                                                      FULL_POINTS if t == 10 else 0, result)]
        print(f"job {t}: best {result['best']} ({result['best'] / 2**37:.3f} of 2^37) at lag "
              f"{result['best_phase']}, detected {int(result['detected'])}")

    # The reference must put the peaks where each case was built to, or the case does not test what it names.
    design_failures = 0
    snapshot_block = None
    for (name, half, reuse, _, _, want_best, want_second), j in zip(SECOND_CASES, second_jobs):
        if not reuse:
            snapshot_block = j["block"]
            si, sq, _ = acq_ref.capture(samples[snapshot_block * 512:], 0, 1 << 31, 3, 1024)
        result = acq_ref.search(si, sq, j, PERIOD)
        expected += [(j["tag"], r) for r in acq_ref.records(j, 0, flags_ok, snapshot_block * 512, int(not reuse),
                                                             0 if reuse else 1024, result)]
        second = result["second"]
        print(f"job {j['tag']} ({name}): best lag {result['best_phase']} bin {result['best_bin']}, second "
              f"{second}")
        if (result["best_bin"] != 0 or result["best_phase"] != want_best or second is None or
                (want_second is not None and second[1] != want_second)):
            print(f"FAIL: job {j['tag']} ({name}) built for best lag {want_best} and second lag {want_second}")
            design_failures += 1

    if design_failures:
        return 1

    # BUILD AND RUN
    build_jobs = os.environ.get("BUILD_JOBS", "2")
    with open(BUILD / "verilator.log", "w") as log:
        subprocess.run(
            ["verilator", "--binary", "--timing", "--assert", "-Wall", "-Wno-fatal", "--x-initial", "unique",
             "--x-assign", "unique", "-O2", "--timescale", "1ns/1ps", "--build-jobs", build_jobs,
             "-Mdir", str(BUILD / "obj"), "-o", "Vtb_acq_search", "-f", "dv/tb/acq_search/sim.f"],
            cwd=ROOT, check=True, stdout=log, stderr=subprocess.STDOUT)
    out_path = BUILD / "records.txt"
    run = subprocess.run(
        [str(BUILD / "obj" / "Vtb_acq_search"), "+verilator+rand+reset+2", "+verilator+seed+1",
         f"+script={BUILD / 'script.txt'}", f"+samples={BUILD / 'samples.hex'}", f"+out={out_path}"],
        cwd=ROOT, capture_output=True, text=True)
    print(run.stdout, end="")
    if run.returncode != 0 or "SIMULATION DONE" not in run.stdout:
        print(run.stderr, end="")
        print("FAIL: simulation stopped")
        return 1

    # COMPARE
    got = []
    for line in out_path.read_text().splitlines():
        fields = line.split()
        got.append((int(fields[0]), [int(b, 16) for b in fields[1:5]]))
    if len(got) != len(expected):
        print(f"FAIL: {len(got)} records, expected {len(expected)}")
        return 1
    cycles_mask = ((1 << 32) - 1) << 64
    failures = 0
    search_cycles = {}
    for k, ((tag, want), (cycle, beats)) in enumerate(zip(expected, got)):
        have = beats[:]
        if (want[0] & 0xFF) == 0x05:
            search_cycles[tag] = (beats[2] >> 64) & acq_ref.MASK32
            have[2] &= ~cycles_mask
            if tag == 7:
                # the points written before the band reset depend on the ring timing
                have[2] &= ~(acq_ref.MASK32 << 96)
        for b in range(4):
            if have[b] != want[b]:
                failures += 1
                print(f"FAIL: record {k} (job {tag}) beat {b}: {have[b]:032x}, expected {want[b]:032x}")
    for tag, value in sorted(search_cycles.items()):
        print(f"job {tag}: search cycles {value}")
    if search_cycles.get(1, TARGET_CYCLES + 1) > TARGET_CYCLES:
        print(f"FAIL: target case took {search_cycles.get(1)} cycles")
        failures += 1
    for tag in (6, 7, 8, 9):
        if search_cycles.get(tag) != 0:
            print(f"FAIL: job {tag} reports search cycles without a search")
            failures += 1
    if failures:
        return 1
    print(f"acq_search: {len(got)} records of {11 + len(SECOND_CASES)} jobs match the reference; target case "
          f"{search_cycles[1]} search cycles (limit {TARGET_CYCLES})")
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
