#!/usr/bin/env python3
"""Closed-loop carrier and code jitter of nen_loop against the thermal-noise expressions."""

import ctypes
import math
import os
import subprocess
import sys

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
BUILD = os.path.join(ROOT, os.environ.get("BUILD", "build"), "tests", "loop_jitter")
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

import loop_float  # noqa: E402

CN0_DBHZ = 45.0
INTEGRATION = 0.010
SAMPLE_RATE = 48e6
CHIP_RATE = 1.023e6
CODE_PER_CARRIER = 1.0 / 1540.0  # GPS L1 C/A
PLL_BANDWIDTH = 15.0
DLL_BANDWIDTH = 1.0
SPACING = 1.0  # early-late spacing in chips
CHANNELS = 8   # pooled for the jitter figures
EXTRA = 2      # further channels with FLL assist and second-order filters, checked update by update only
INVALID = {8: 29, 9: 41}  # every n-th dump of these channels is flagged invalid
HYBRID = {9: (1000, 1200)}  # dumps closing in hybrid mode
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


def extra_coefficients():
    """Second-order PLL with a two-quadrant FLL assist, and the jitter PLL with a four-quadrant one, both with a
    second-order DLL, from the small-BnT gains of the loop chapter."""
    T, fs, k = INTEGRATION, SAMPLE_RATE, 1.0 - SPACING / 2.0
    sets = []
    for four, pll, fll_hz, dll_hz in ((0, "second", 2.0, 1.0), (1, "third", 1.0, 0.5)):
        if pll == "second":
            w = 10.0 / 0.53
            pll_gains = [1.414 * w / fs, w * w * T / fs, 0.0]
        else:
            w = PLL_BANDWIDTH / 0.7845
            pll_gains = [2.4 * w / fs, 1.1 * w * w * T / fs, w**3 * T * T / fs]
        wf = fll_hz / 0.53
        wd = dll_hz / 0.53
        values = [g * 2.0**64 for g in pll_gains + [1.414 * wf / fs, wf * wf * T / fs]]
        values += [1.414 * wd * k / fs * 2.0**66, wd * wd * T * k / fs * 2.0**66, CODE_PER_CARRIER * 2.0**48]
        coef = [four]
        for value in values:
            coef += list(gain(value))
        sets.append(coef)
    return sets


def write_params(path, coef, output=None, updates=None):
    """Parameters of the C correlator model. Without output and updates it writes no logs."""
    rng = np.random.default_rng(20240917)
    lines = [
        f"channels {CHANNELS + EXTRA}",
        f"dumps {DUMPS}",
        f"cn0_dbhz {CN0_DBHZ}",
        f"integration {INTEGRATION}",
        f"sample_rate {SAMPLE_RATE}",
        f"chip_rate {CHIP_RATE}",
        f"code_per_carrier {CODE_PER_CARRIER:.15e}",
        f"sigma {SIGMA}",
    ]
    if output:
        lines.append(f"output {output}")
    if updates:
        lines.append(f"updates {updates}")
    lines.append("coef " + " ".join(str(c) for c in coef))
    for ch, values in enumerate(extra_coefficients()):
        lines.append(f"channel_coef {CHANNELS + ch} " + " ".join(str(c) for c in values))
    lines += [f"invalid {ch} {period}" for ch, period in INVALID.items()]
    lines += [f"hybrid {ch} {first} {last}" for ch, (first, last) in HYBRID.items()]
    for ch in range(CHANNELS + EXTRA):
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


def correlator_model():
    """The C correlator model of the simulation as a shared object, for the float loop."""
    library = os.path.join(BUILD, "corr_model.so")
    command = [
        os.environ.get("CC", "cc"), "-O2", "-fPIC", "-shared", "-o", library,
        "dv/tb/loop_jitter/corr_model.c", "dv/tb/loop_unit/loop_model.c", "-lm",
    ]
    result = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0:
        print(result.stdout[-4000:])
        sys.exit("loop_jitter: correlator model build failed")
    model = ctypes.CDLL(library)
    model.jitter_open.argtypes = [ctypes.c_char_p]
    model.jitter_coef.argtypes = [ctypes.c_int, ctypes.c_int]
    model.jitter_dump.argtypes = [ctypes.c_int, ctypes.POINTER(ctypes.c_int)]
    model.jitter_dump.restype = None
    model.jitter_update.argtypes = [ctypes.c_int, ctypes.c_int, ctypes.c_longlong]
    model.jitter_update.restype = None
    model.jitter_steer.argtypes = [ctypes.c_int, ctypes.c_double, ctypes.c_double]
    model.jitter_steer.restype = None
    model.jitter_errors.argtypes = [ctypes.c_int, ctypes.POINTER(ctypes.c_double), ctypes.POINTER(ctypes.c_double)]
    return model


def open_model(model, params):
    status = model.jitter_open(params.encode())
    if status != 0:
        sys.exit(f"loop_jitter: correlator model cannot read {params} ({status})")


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


def pooled(phase_error, code_error, label, pll_theory, dll_theory):
    """Pooled carrier (rad^2) and code (chip^2) variances over dumps SETTLE and on of each channel."""
    pll_var, dll_var = [], []
    print(f"loop_jitter: {label}, per channel, dumps {SETTLE} to {DUMPS - 1}")
    for ch in range(CHANNELS):
        pv = float(np.var(phase_error[ch][SETTLE:]))
        dv = float(np.var(code_error[ch][SETTLE:]))
        pll_var.append(pv)
        dll_var.append(dv)
        print(f"  channel {ch}: carrier {math.degrees(math.sqrt(pv)):6.3f} deg "
              f"({10 * math.log10(pv / pll_theory):+5.2f} dB), code {math.sqrt(dv):.5f} chip "
              f"({10 * math.log10(dv / dll_theory):+5.2f} dB)")
    return float(np.mean(pll_var)), float(np.mean(dll_var))


def check_updates(path, coef_sets):
    """Each update of the engine against one floating-point step from the fixed-point state before its dump.

    The state is the one the engine wrote back for the channel's previous dump (read from the bit-exact model, which
    the engine matched update for update), so the tolerance covers one step only and does not grow along the run.
    It is the bound of loop_float.Channel.step: the discriminator bounds from normalization, CORDIC truncation and
    rounding, carried through the gains, plus one 2^-64 floor per term and the floors of the corrections.
    """
    rows = np.loadtxt(path, delimiter=",", skiprows=1, dtype=np.int64)
    if len(rows) != (CHANNELS + EXTRA) * DUMPS:
        sys.exit(f"loop_jitter: {len(rows)} logged updates, expected {(CHANNELS + EXTRA) * DUMPS}")
    checks = 0
    failures = []
    worst = {"carrier": 0.0, "code": 0.0, "state": 0.0}
    for ch in range(CHANNELS + EXTRA):
        mine = rows[rows[:, 0] == ch]
        mine = mine[np.argsort(mine[:, 1])]
        model = loop_float.Channel(coef_sets[ch])
        state = (0, 0, 0)
        for row in mine:
            model.set_state(*(v / 2.0**64 for v in state))
            (carrier, code), bound = model.step(row[4:10], valid=bool(row[2]), mode=int(row[3]))
            got_carrier = int(row[10]) * loop_float.LSB_CARR
            got_code = int(row[11]) * loop_float.LSB_CODE
            state = tuple(int(v) for v in row[12:15])
            pairs = [("carrier", got_carrier, carrier, bound["carrier"]), ("code", got_code, code, bound["code"]),
                     ("state", state[0] / 2.0**64, model.freq, bound["freq"]),
                     ("state", state[1] / 2.0**64, model.rate, bound["rate"]),
                     ("state", state[2] / 2.0**64, model.code, bound["code_freq"])]
            for name, got, want, limit in pairs:
                checks += 1
                worst[name] = max(worst[name], abs(got - want) / limit)
                if abs(got - want) > limit:
                    failures.append(f"channel {ch} dump {row[1]}: {name} {got:.6e}, float {want:.6e}, "
                                    f"bound {limit:.3e}")
    print(f"loop_jitter: {checks} values of {len(rows)} updates against the float model, largest difference "
          f"over its bound: carrier {worst['carrier']:.3f}, code {worst['code']:.3f}, state {worst['state']:.3f}")
    return checks, failures


def float_loop(correlator, params, coef_sets, rows):
    """The float model closes the loop on the correlator model with the same noise. The correlator is first replayed
    with the engine's own updates, which must give back the logged accumulators exactly."""
    acc = (ctypes.c_int * 6)()
    replay_failures = 0
    open_model(correlator, params)
    for ch in range(CHANNELS):
        mine = rows[rows[:, 0] == ch]
        mine = mine[np.argsort(mine[:, 1])]
        for row in mine:
            correlator.jitter_dump(ch, acc)
            if list(acc) != [int(v) for v in row[4:10]]:
                replay_failures += 1
            correlator.jitter_update(ch, int(row[10]), int(row[11]))
    correlator.jitter_close()

    phase_error, code_error = [], []
    steps = []
    open_model(correlator, params)
    for ch in range(CHANNELS):
        model = loop_float.Channel(coef_sets[ch])
        for _ in range(DUMPS):
            correlator.jitter_dump(ch, acc)
            (carrier, code), bound = model.step(list(acc))
            correlator.jitter_steer(ch, carrier * 2.0**32, code * 2.0**48)
            steps.append(bound)
        phase = np.zeros(DUMPS)
        chips = np.zeros(DUMPS)
        pointer = ctypes.POINTER(ctypes.c_double)
        if correlator.jitter_errors(ch, phase.ctypes.data_as(pointer), chips.ctypes.data_as(pointer)) != DUMPS:
            sys.exit(f"loop_jitter: correlator model gave the wrong number of errors on channel {ch}")
        phase_error.append(phase)
        code_error.append(chips)
    correlator.jitter_close()
    return phase_error, code_error, replay_failures, steps


def jitter_tolerance(coef, steps, samples):
    """Largest difference of the pooled jitter between the engine's loop and the float loop on the same noise.

    Linearized, the two loops differ by the response to what one step of each can differ by. The floors of the
    carrier correction are white noise of 1/12 LSB^2 at the NCO with a mean of half an LSB, each acting as a phase
    step of one integration's worth of frequency, and the discriminators differ by at most their bound per dump, which
    we take as fully coherent. The rms of a difference bounds the difference of the standard deviations, so
    |sigma_engine - sigma_float| stays below twice the rms of the floor noise plus the coherent terms. For the code
    loop every per-step bound, with the aiding of the carrier bound, is taken as coherent.
    """
    gains = loop_float.coefficients(coef)
    step_response, impulse_response = loop_float.error_responses(gains, samples)
    quantum = loop_float.LSB_CARR * samples
    floor_rms = quantum * math.sqrt(float(np.sum(step_response**2)) / 12.0)
    floor_mean = 0.5 * quantum * abs(float(np.sum(step_response)))
    ep_bound = max(b["ep"] for b in steps)
    carrier = 2.0 * math.pi * (2.0 * floor_rms + floor_mean + ep_bound * float(np.sum(np.abs(impulse_response))))

    # first-order aided DLL: the code error after a unit code step decays by the loop gain per integration
    chips_per_unit = 1.0 - SPACING / 2.0
    loop_gain = gains["dll_prop"] / chips_per_unit * samples
    decay = float(np.sum((1.0 - loop_gain) ** np.arange(4000)))
    carrier_bound = max(b["carrier"] for b in steps)
    per_step = (max(b["code"] for b in steps) + gains["code_aid"] * carrier_bound) * samples
    code = per_step * decay
    return carrier, code


def main():
    print("loop_jitter: coefficients")
    coef = design()
    params = os.path.join(BUILD, "params.txt")
    model_params = os.path.join(BUILD, "model_params.txt")
    output = os.path.join(BUILD, "errors.csv")
    updates = os.path.join(BUILD, "updates.csv")
    build()
    correlator = correlator_model()
    write_params(params, coef, output, updates)
    write_params(model_params, coef)
    for path in (output, updates):
        if os.path.exists(path):
            os.remove(path)
    run = subprocess.run(
        [os.path.join(BUILD, "Vloop_jitter"), "+verilator+rand+reset+2", "+verilator+seed+1", f"+params={params}"],
        cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
    )
    print(run.stdout.strip())
    if run.returncode != 0 or "\nPASS" not in "\n" + run.stdout:
        sys.exit("loop_jitter: simulation failed")

    data = np.loadtxt(output, delimiter=",", skiprows=1)
    if len(data) != (CHANNELS + EXTRA) * DUMPS:
        sys.exit(f"loop_jitter: {len(data)} error samples, expected {(CHANNELS + EXTRA) * DUMPS}")
    engine_phase, engine_code = [], []
    for ch in range(CHANNELS):
        mine = data[data[:, 0] == ch]
        mine = mine[np.argsort(mine[:, 1])]
        engine_phase.append(mine[:, 2])
        engine_code.append(mine[:, 3])

    cn0 = 10.0 ** (CN0_DBHZ / 10.0)
    T = INTEGRATION
    pll_theory = PLL_BANDWIDTH / cn0 * (1.0 + 1.0 / (2.0 * T * cn0))
    dll_theory = DLL_BANDWIDTH * SPACING / (2.0 * cn0) * (1.0 + 2.0 / ((2.0 - SPACING) * T * cn0))
    pll_measured, dll_measured = pooled(engine_phase, engine_code, "engine", pll_theory, dll_theory)
    pll_db = 10.0 * math.log10(pll_measured / pll_theory)
    dll_db = 10.0 * math.log10(dll_measured / dll_theory)
    print("loop_jitter: pooled over %d channels x %d dumps at %.0f dB-Hz, T = %.0f ms"
          % (CHANNELS, DUMPS, CN0_DBHZ, T * 1e3))
    print(f"  carrier jitter {math.sqrt(pll_measured):.5f} rad ({math.degrees(math.sqrt(pll_measured)):.3f} deg), "
          f"expression {math.sqrt(pll_theory):.5f} rad, {pll_db:+.2f} dB")
    print(f"  code jitter    {math.sqrt(dll_measured):.5f} chip, "
          f"expression {math.sqrt(dll_theory):.5f} chip, {dll_db:+.2f} dB")
    errors = []
    if abs(pll_db) > LIMIT_DB or abs(dll_db) > LIMIT_DB:
        errors.append(f"engine jitter outside {LIMIT_DB} dB of the expressions")

    # FLOAT MODEL
    open_model(correlator, model_params)
    coef_sets = [[correlator.jitter_coef(ch, k) for k in range(17)] for ch in range(CHANNELS + EXTRA)]
    correlator.jitter_close()
    checks, failures = check_updates(updates, coef_sets)
    for line in failures[:10]:
        print("  " + line)
    if failures:
        errors.append(f"{len(failures)} of {checks} update values outside the float model's bound")

    rows = np.loadtxt(updates, delimiter=",", skiprows=1, dtype=np.int64)
    float_phase, float_code, replay_failures, steps = float_loop(correlator, model_params, coef_sets, rows)
    if replay_failures:
        errors.append(f"correlator replay differs from the logged dumps in {replay_failures} dumps")
    float_pll, float_dll = pooled(float_phase, float_code, "float model", pll_theory, dll_theory)
    carrier_tol, code_tol = jitter_tolerance(coef, steps, round(T * SAMPLE_RATE))
    carrier_diff = abs(math.sqrt(pll_measured) - math.sqrt(float_pll))
    code_diff = abs(math.sqrt(dll_measured) - math.sqrt(float_dll))
    print(f"  float loop carrier jitter {math.sqrt(float_pll):.5f} rad "
          f"({10 * math.log10(float_pll / pll_theory):+.2f} dB), engine - float {carrier_diff:.2e} rad, "
          f"bound {carrier_tol:.2e}")
    print(f"  float loop code jitter    {math.sqrt(float_dll):.5f} chip "
          f"({10 * math.log10(float_dll / dll_theory):+.2f} dB), engine - float {code_diff:.2e} chip, "
          f"bound {code_tol:.2e}")
    if carrier_diff > carrier_tol or code_diff > code_tol:
        errors.append("engine and float loop jitter differ by more than the quantization allows")
    float_db = (10 * math.log10(float_pll / pll_theory), 10 * math.log10(float_dll / dll_theory))
    if max(abs(v) for v in float_db) > LIMIT_DB:
        errors.append(f"float loop jitter outside {LIMIT_DB} dB of the expressions")
    print(f"checks {checks + 6}")
    if errors:
        sys.exit("loop_jitter: " + "; ".join(errors))
    print("PASS")


if __name__ == "__main__":
    main()
