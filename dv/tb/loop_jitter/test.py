#!/usr/bin/env python3
"""Closed-loop carrier and code jitter of nen_loop against the thermal-noise expressions."""

import math
import os
import subprocess
import sys

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
BUILD = os.path.join(ROOT, os.environ.get("BUILD", "build"), "tests", "loop_jitter")

CN0_DBHZ = 45.0
INTEGRATION = 0.010
SAMPLE_RATE = 48e6
CHIP_RATE = 1.023e6
CODE_PER_CARRIER = 1.0 / 1540.0  # GPS L1 C/A
PLL_BANDWIDTH = 15.0
DLL_BANDWIDTH = 1.0
SPACING = 1.0  # early-late spacing in chips
CHANNELS = 8
DUMPS = 2000
SETTLE = 200  # dumps left out while the loops pull in
SIGMA = 1500.0
LIMIT_DB = 1.0


def noise_bandwidth(k1, k2, k3, period, length=6000):
    """One-sided noise bandwidth of the discrete loop, gains in Hz per unit of error.

    The correction computed from dump n holds over integration n+1, and the discriminator
    sees the NCO phase averaged over its integration.
    """
    rate = freq = step = phase = 0.0
    response = np.zeros(length)
    for n in range(length):
        mean = phase + step * period / 2.0
        response[n] = mean
        error = (1.0 if n == 0 else 0.0) - mean
        rate += k3 * error
        freq += rate + k2 * error
        out = freq + k1 * error
        phase += step * period
        step = out
    return float(np.sum(response**2) / (2.0 * period))


def bisect(target, bandwidth_of, high):
    low = 0.0
    for _ in range(80):
        mid = 0.5 * (low + high)
        if bandwidth_of(mid) > target:
            high = mid
        else:
            low = mid
    return 0.5 * (low + high)


def gain(value):
    """Mantissa and shift with mant * 2^shift closest to value, mantissa within 16 bits."""
    if value == 0.0:
        return 0, 0
    shift = max(0, math.ceil(math.log2(abs(value) / 32767.0)))
    mant = round(value / 2.0**shift)
    if abs(mant) > 32767:
        shift += 1
        mant = round(value / 2.0**shift)
    if shift > 63:
        raise ValueError("gain out of range")
    return int(mant), int(shift)


def design():
    """The host's coefficient computation for a third-order PLL and a first-order aided DLL."""
    T = INTEGRATION

    def pll(w):
        return noise_bandwidth(2.4 * w, 1.1 * w * w * T, w**3 * T * T, T)

    w = bisect(PLL_BANDWIDTH, pll, 2.0 * PLL_BANDWIDTH / 0.7845)
    pll_hz = [2.4 * w, 1.1 * w * w * T, w**3 * T * T]  # per cycle of error
    k = bisect(DLL_BANDWIDTH, lambda x: noise_bandwidth(x, 0.0, 0.0, T), 8.0 * DLL_BANDWIDTH)
    chips_per_unit = 1.0 - SPACING / 2.0

    pll_gains = [gain(h / SAMPLE_RATE * 2.0**64) for h in pll_hz]
    dll_gain = gain(k * chips_per_unit / SAMPLE_RATE * 2.0**66)
    aid_gain = gain(CODE_PER_CARRIER * 2.0**48)
    coef = [0]
    for mant, shift in pll_gains + [(0, 0), (0, 0), dll_gain, (0, 0), aid_gain]:
        coef += [mant, shift]

    # bandwidths of the quantized gains
    pll_real = [m * 2.0**s / 2.0**64 * SAMPLE_RATE for m, s in pll_gains]
    dll_real = dll_gain[0] * 2.0**dll_gain[1] / 2.0**66 * SAMPLE_RATE / chips_per_unit
    realized = (noise_bandwidth(*pll_real, T), noise_bandwidth(dll_real, 0.0, 0.0, T))
    names = ["pll_prop", "pll_vel", "pll_acc", "dll_prop", "code_aid"]
    values = pll_hz + [k * chips_per_unit, CODE_PER_CARRIER * SAMPLE_RATE]
    for name, value, (mant, shift) in zip(names, values, pll_gains + [dll_gain, aid_gain]):
        print(f"  {name:9s} {value / SAMPLE_RATE:10.4e} per sample  mant {mant:6d}  shift {shift:2d}")
    print(f"  w = {w:.3f} rad/s (analog mapping {PLL_BANDWIDTH / 0.7845:.3f}), DLL gain {k:.4f} /s")
    print(f"  noise bandwidth of the quantized loops: PLL {realized[0]:.3f} Hz, DLL {realized[1]:.4f} Hz")
    return coef


def write_params(path, coef, output):
    rng = np.random.default_rng(20240917)
    lines = [
        f"channels {CHANNELS}",
        f"dumps {DUMPS}",
        f"cn0_dbhz {CN0_DBHZ}",
        f"integration {INTEGRATION}",
        f"sample_rate {SAMPLE_RATE}",
        f"chip_rate {CHIP_RATE}",
        f"code_per_carrier {CODE_PER_CARRIER:.15e}",
        f"sigma {SIGMA}",
        f"output {output}",
        "coef " + " ".join(str(c) for c in coef),
    ]
    for ch in range(CHANNELS):
        seed = int(rng.integers(1, 2**62))
        doppler = rng.uniform(-3000.0, 3000.0)
        doppler_rate = rng.uniform(-0.5, 0.5)
        phase0 = rng.uniform(0.0, 1.0)
        code0 = rng.uniform(0.0, 1023.0)
        carr_error = rng.uniform(-2.0, 2.0)
        code_error = rng.uniform(-0.2, 0.2)
        lines.append(
            f"channel {ch} {seed} {doppler:.6f} {doppler_rate:.6f} {phase0:.9f} {code0:.9f} "
            f"{carr_error:.6f} {code_error:.6f}"
        )
    with open(path, "w") as f:
        f.write("\n".join(lines) + "\n")


def build():
    os.makedirs(BUILD, exist_ok=True)
    command = [
        os.environ.get("VERILATOR", "verilator"),
        "--binary", "--timing", "--assert", "-Wall", "-Wno-fatal",
        "--x-initial", "unique", "--x-assign", "unique", "-O2", "--timescale", "1ns/1ps",
        "--build-jobs", os.environ.get("BUILD_JOBS", "2"),
        "-Mdir", BUILD, "-o", "Vloop_jitter", "-f", "dv/tb/loop_jitter/sim.f",
    ]
    result = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0:
        print(result.stdout[-4000:])
        sys.exit("loop_jitter: build failed")


def main():
    print("loop_jitter: coefficients")
    coef = design()
    params = os.path.join(BUILD, "params.txt")
    output = os.path.join(BUILD, "errors.csv")
    build()
    write_params(params, coef, output)
    if os.path.exists(output):
        os.remove(output)
    run = subprocess.run(
        [os.path.join(BUILD, "Vloop_jitter"), "+verilator+rand+reset+2", "+verilator+seed+1", f"+params={params}"],
        cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
    )
    print(run.stdout.strip())
    if run.returncode != 0 or "\nPASS" not in "\n" + run.stdout:
        sys.exit("loop_jitter: simulation failed")

    data = np.loadtxt(output, delimiter=",", skiprows=1)
    channel = data[:, 0].astype(int)
    dump = data[:, 1].astype(int)
    if len(data) != CHANNELS * DUMPS:
        sys.exit(f"loop_jitter: {len(data)} error samples, expected {CHANNELS * DUMPS}")
    steady = dump >= SETTLE

    cn0 = 10.0 ** (CN0_DBHZ / 10.0)
    T = INTEGRATION
    pll_theory = PLL_BANDWIDTH / cn0 * (1.0 + 1.0 / (2.0 * T * cn0))
    dll_theory = DLL_BANDWIDTH * SPACING / (2.0 * cn0) * (1.0 + 2.0 / ((2.0 - SPACING) * T * cn0))

    pll_var = []
    dll_var = []
    print("loop_jitter: per channel, dumps %d to %d" % (SETTLE, DUMPS - 1))
    for ch in range(CHANNELS):
        sel = steady & (channel == ch)
        pv = float(np.var(data[sel, 2]))
        dv = float(np.var(data[sel, 3]))
        pll_var.append(pv)
        dll_var.append(dv)
        print(f"  channel {ch}: carrier {math.degrees(math.sqrt(pv)):6.3f} deg "
              f"({10 * math.log10(pv / pll_theory):+5.2f} dB), code {math.sqrt(dv):.5f} chip "
              f"({10 * math.log10(dv / dll_theory):+5.2f} dB)")
    pll_measured = float(np.mean(pll_var))
    dll_measured = float(np.mean(dll_var))
    pll_db = 10.0 * math.log10(pll_measured / pll_theory)
    dll_db = 10.0 * math.log10(dll_measured / dll_theory)

    print("loop_jitter: pooled over %d channels x %d dumps at %.0f dB-Hz, T = %.0f ms"
          % (CHANNELS, DUMPS, CN0_DBHZ, T * 1e3))
    print(f"  carrier jitter {math.sqrt(pll_measured):.5f} rad ({math.degrees(math.sqrt(pll_measured)):.3f} deg), "
          f"expression {math.sqrt(pll_theory):.5f} rad, {pll_db:+.2f} dB")
    print(f"  code jitter    {math.sqrt(dll_measured):.5f} chip, "
          f"expression {math.sqrt(dll_theory):.5f} chip, {dll_db:+.2f} dB")
    if abs(pll_db) > LIMIT_DB or abs(dll_db) > LIMIT_DB:
        sys.exit(f"loop_jitter: jitter outside {LIMIT_DB} dB of the expressions")
    print("PASS")


if __name__ == "__main__":
    main()
