#!/usr/bin/env python3
import os
import random
import subprocess
import sys
from pathlib import Path

import galois
import numpy as np

ROOT = Path(__file__).resolve().parents[3]
BUILD = ROOT / os.environ.get("BUILD", "build") / "tests" / "code_galois"
LFSR_WIDTH = 14

# GPS L1 C/A: G2 phase selector stages and the first ten chips in octal, PRN 1 to 32
CA_TAPS = [
    (2, 6), (3, 7), (4, 8), (5, 9), (1, 9), (2, 10), (1, 8), (2, 9),
    (3, 10), (2, 3), (3, 4), (5, 6), (6, 7), (7, 8), (8, 9), (9, 10),
    (1, 4), (2, 5), (3, 6), (4, 7), (5, 8), (6, 9), (1, 3), (4, 6),
    (5, 7), (6, 8), (7, 9), (8, 10), (1, 6), (2, 7), (3, 8), (4, 9),
]
CA_FIRST_CHIPS = [
    0o1440, 0o1620, 0o1710, 0o1744, 0o1133, 0o1455, 0o1131, 0o1454,
    0o1626, 0o1504, 0o1642, 0o1750, 0o1764, 0o1772, 0o1775, 0o1776,
    0o1156, 0o1467, 0o1633, 0o1715, 0o1746, 0o1763, 0o1063, 0o1706,
    0o1743, 0o1761, 0o1770, 0o1774, 0o1127, 0o1453, 0o1625, 0o1712,
]


class Register:
    """One shift register: feedback polynomial 1 + sum x^k, output stages, initial state and restart count."""

    def __init__(self, degrees, outputs, init, restart=0):
        self.poly = galois.Poly.Degrees(sorted(set(degrees) | {0}, reverse=True))
        self.degree = self.poly.degree
        self.outputs = outputs
        self.init = init
        self.restart = restart
        self.y = None
        if not self.poly.is_primitive():
            raise SystemExit(f"FAIL: {self.poly} is not primitive")
        if max(outputs) > self.degree:
            raise SystemExit("FAIL: output stage beyond the register")

    def feedback_mask(self):
        return sum(1 << (k - 1) for k in self.poly.nonzero_degrees if k > 0)

    def output_mask(self):
        return sum(1 << (k - 1) for k in self.outputs)

    def sequence(self, shifts):
        # Stage n of a Fibonacci register emits y[t]. Stage k holds y[t + n - k], so the first n outputs are the
        # initial stages n down to 1, and galois keeps its state with stage 1 first.
        if self.y is None or len(self.y) < shifts + self.degree:
            state = [(self.init >> j) & 1 for j in range(self.degree)]
            lfsr = galois.FLFSR(self.poly, state=galois.GF2(state))
            self.y = np.array(lfsr.step(shifts + self.degree), dtype=np.uint8)
        return self.y

    def stage_bits(self, shift_counts):
        y = self.sequence(int(shift_counts.max()) + 1)
        out = np.zeros(len(shift_counts), dtype=np.uint8)
        for k in self.outputs:
            out ^= y[shift_counts + self.degree - k]
        return out

    def contents(self, t):
        # Register value after t shifts, including the stages above the degree that the hardware keeps.
        y = self.sequence(t + 1)
        value = 0
        for j in range(LFSR_WIDTH):
            index = t + self.degree - 1 - j
            bit = y[index] if index >= 0 else (self.init >> (j - t)) & 1
            if index < 0 and j - t >= LFSR_WIDTH:
                bit = 0
            value |= int(bit) << j
        return value


def expected_chips(g1, g2, length, start_chip, total):
    chips = np.arange(start_chip, start_chip + total) % length
    t1 = chips % g1.restart if g1.restart else chips
    t2 = chips % g2.restart if g2.restart else chips
    return g1.stage_bits(t1) ^ g2.stage_bits(t2)


def job_line(g1, g2, length, start_chip, total):
    t1 = start_chip % g1.restart if g1.restart else start_chip
    t2 = start_chip % g2.restart if g2.restart else start_chip
    fields = [
        g1.feedback_mask(), g1.output_mask(), g1.init, g1.restart,
        g2.feedback_mask(), g2.output_mask(), g2.init, g2.restart,
        length, g1.contents(t1), g2.contents(t2), t1, t2, start_chip, total,
    ]
    return " ".join(f"{v:x}" for v in fields)


def build_jobs():
    rng = random.Random(1)
    jobs = []

    # GPS L1 C/A, G1 = 1 + x^3 + x^10 and G2 = 1 + x^2 + x^3 + x^6 + x^8 + x^9 + x^10, two periods and more
    for prn, taps in enumerate(CA_TAPS, start=1):
        g1 = Register([10, 3], [10], 0x3FF)
        g2 = Register([10, 9, 8, 6, 3, 2], list(taps), 0x3FF)
        if (g1.feedback_mask(), g1.output_mask(), g2.feedback_mask()) != (0x204, 0x200, 0x3A6):
            raise SystemExit("FAIL: C/A masks differ from the specification")
        jobs.append((f"C/A PRN {prn}", g1, g2, 1023, 0, 2 * 1023 + 17, prn))

    # 13-stage pair in the L5 arrangement: XA short-cycled at 8190, XB free, both truncated at 10,230 chips
    for xb_init in (0x1FFF, 0x0A5B, 0x1234):
        xa = Register([13, 12, 10, 9], [13], 0x1FFF, restart=8190)
        xb = Register([13, 12, 8, 7, 6, 4, 3, 1], [13], xb_init)
        jobs.append((f"13-stage XB {xb_init:04x}", xa, xb, 10230, 0, 10230 + 500, 0))
    xa = Register([13, 12, 10, 9], [13], 0x1FFF, restart=8190)
    xb = Register([13, 12, 8, 7, 6, 4, 3, 1], [13], 0x0777)
    jobs.append(("13-stage from chip 8000", xa, xb, 10230, 8000, 3000, 0))

    # 14-stage pairs on primitive polynomials drawn at random, with restarts, truncation and several output stages
    def primitive_degrees():
        while True:
            degrees = [14] + [k for k in range(1, 14) if rng.random() < 0.5]
            if galois.Poly.Degrees(degrees + [0]).is_primitive():
                return degrees

    for n in range(4):
        d1 = primitive_degrees()
        d2 = primitive_degrees()
        restarts = [(12000, 7000), (0, 9001), (16000, 0), (0, 0)][n]
        length = [15000, 14000, 20000, 40000][n]
        g1 = Register(d1, sorted(rng.sample(range(1, 15), 2)), rng.randrange(1, 1 << 14), restarts[0])
        g2 = Register(d2, sorted(rng.sample(range(1, 15), 3)), rng.randrange(1, 1 << 14), restarts[1])
        start = [0, 13500, rng.randrange(length), 16000][n]
        total = min(length + 600, 20000)
        jobs.append((f"14-stage set {n}", g1, g2, length, start, total, 0))
    return jobs


def main():
    jobs = build_jobs()
    for _, g1, g2, length, _, _, _ in jobs:
        for register in (g1, g2):
            register.sequence(min(register.restart or length, length))
    BUILD.mkdir(parents=True, exist_ok=True)
    jobs_path = BUILD / "jobs.txt"
    chips_path = BUILD / "chips.txt"
    jobs_path.write_text("".join(job_line(g1, g2, length, start, total) + "\n"
                                 for _, g1, g2, length, start, total, _ in jobs))

    build_jobs_count = os.environ.get("BUILD_JOBS", "2")
    with open(BUILD / "verilator.log", "w") as log:
        subprocess.run(
            ["verilator", "--binary", "--timing", "--assert", "-Wall", "-Wno-fatal", "--x-initial", "unique",
             "--x-assign", "unique", "-O2", "--timescale", "1ns/1ps", "--build-jobs", build_jobs_count,
             "-Mdir", str(BUILD / "obj"), "-o", "Vtb_code_dump", "-f", "dv/tb/code_galois/dump.f"],
            cwd=ROOT, check=True, stdout=log, stderr=subprocess.STDOUT)
    run = subprocess.run(
        [str(BUILD / "obj" / "Vtb_code_dump"), "+verilator+rand+reset+2", f"+jobs={jobs_path}",
         f"+out={chips_path}"],
        cwd=ROOT, capture_output=True, text=True)
    print(run.stdout, end="")
    if run.returncode != 0:
        print(run.stderr, end="")
        print("FAIL: simulation stopped")
        return 1

    lines = chips_path.read_text().split()
    if len(lines) != len(jobs):
        print(f"FAIL: {len(lines)} chip sequences for {len(jobs)} jobs")
        return 1

    checks = 0
    failures = 0
    for (name, g1, g2, length, start, total, prn), line in zip(jobs, lines):
        seen = np.frombuffer(line.encode(), dtype=np.uint8) - ord("0")
        expected = expected_chips(g1, g2, length, start, total)
        if len(seen) != total or not np.array_equal(seen, expected):
            where = int(np.argmax(seen[:total] != expected[:len(seen)])) if len(seen) else 0
            print(f"FAIL: {name}: {len(seen)} chips, first difference at chip {where}")
            failures += 1
        checks += 1
        if prn:
            table = [(CA_FIRST_CHIPS[prn - 1] >> (9 - i)) & 1 for i in range(10)]
            if list(seen[:10]) != table or list(expected[:10]) != table:
                print(f"FAIL: PRN {prn}: first chips {''.join(map(str, seen[:10]))}, table {CA_FIRST_CHIPS[prn - 1]:o}")
                failures += 1
            checks += 1

    chips = sum(len(line) for line in lines)
    print(f"{checks} checks on {len(jobs)} sequences, {chips} chips")
    if failures or checks == 0:
        print("FAIL")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
