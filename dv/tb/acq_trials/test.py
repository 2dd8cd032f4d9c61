#!/usr/bin/env python3
import glob
import os
import subprocess
import sys

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
import acq_float  # noqa: E402

TRIALS = int(os.environ.get("ACQ_TRIALS", "10"))
# a long run keeps its own folder, so the slice in make test can run beside it
BUILD = os.path.join(ROOT, os.environ.get("BUILD", "build"), "tests",
                     "acq_trials" if TRIALS == 10 else f"acq_trials_{TRIALS}")
PROCESSES = int(os.environ.get("ACQ_TRIAL_JOBS", "1"))
AGREEMENT = 0.98
TIMEOUT_PER_TRIAL = 600

CA_SELECT = [(2, 6), (3, 7), (4, 8), (5, 9), (1, 9), (2, 10), (1, 8), (2, 9), (3, 10), (2, 3), (3, 4), (5, 6), (6, 7),
             (7, 8), (8, 9), (9, 10), (1, 4), (2, 5), (3, 6), (4, 7), (5, 8), (6, 9), (1, 3), (4, 6), (5, 7), (6, 8),
             (7, 9), (8, 10), (1, 6), (2, 7), (3, 8), (4, 9)]


def build():
    obj = os.path.join(BUILD, "obj")
    cmd = [os.environ.get("VERILATOR", "verilator"), "--binary", "--timing", "--assert", "-Wall", "-Wno-fatal",
           "--x-initial", "unique", "--x-assign", "unique", "-O2", "--timescale", "1ns/1ps", "--build-jobs",
           os.environ.get("BUILD_JOBS", "2"), "-Mdir", obj, "-o", "Vacq_trials", "-f", "dv/tb/acq_unit/tb.f"]
    log = os.path.join(BUILD, "build.log")
    with open(log, "w") as f:
        if subprocess.run(cmd, cwd=ROOT, stdout=f, stderr=subprocess.STDOUT).returncode != 0:
            print(f"build failed, see {log}")
            sys.exit(1)
    return os.path.join(obj, "Vacq_trials")


def run(binary, out):
    chunks = [(k * TRIALS // PROCESSES, (k + 1) * TRIALS // PROCESSES) for k in range(PROCESSES)]
    procs = []
    for first, end in chunks:
        if end == first:
            continue
        log = open(os.path.join(out, f"sim_{first:04d}.log"), "w")
        args = [binary, "+verilator+rand+reset+2", "+verilator+seed+1", f"+trials={end - first}",
                f"+trial_first={first}", f"+trial_dir={out}", f"+watchdog={3_000_000 * (end - first) + 1_000_000}"]
        procs.append((subprocess.Popen(args, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT), log, first))
    ok = True
    for proc, log, first in procs:
        try:
            rc = proc.wait(timeout=TIMEOUT_PER_TRIAL * TRIALS)
        except subprocess.TimeoutExpired:
            proc.kill()
            rc = -1
        log.close()
        text = open(log.name).read()
        if rc != 0 or "\nPASS" not in text:
            print(f"simulation of trials from {first} failed (exit {rc}), see {log.name}")
            print("\n".join(text.splitlines()[-15:]))
            ok = False
    return ok


def parse(out):
    trials = []
    for path in sorted(glob.glob(os.path.join(out, "trials_*.txt"))):
        lines = open(path).read().splitlines()
        for outcome, job in zip(lines[0::2], lines[1::2]):
            o = dict(kv.split("=") for kv in outcome.split())
            j = dict(kv.split("=") for kv in job.split()[1:])
            trials.append((o, {k: int(v) for k, v in j.items()}))
    return trials


def float_job(j, prn):
    a, b = CA_SELECT[prn - 1]
    code = {"source": 0, "g1_feedback": 0x204, "g1_output": 0x200, "g1_init": 0x3FF, "g1_restart": 0,
            "g2_feedback": 0x3A6, "g2_output": (1 << (a - 1)) | (1 << (b - 1)), "g2_init": 0x3FF, "g2_restart": 0,
            "length": 1023, "memory_base": 0}
    check = j["g2_output"] == code["g2_output"]
    return {"log2_points": j["log2_points"], "coherent": j["coherent"], "noncoherent": j["noncoherent"],
            "half": j["half"], "start_chip": j["start_chip"], "code_step": j["code_step"],
            "doppler_start": j["doppler_start"], "doppler_step": j["doppler_step"], "bins": j["bins"],
            "threshold": j["threshold"], "code": code}, check


def main():
    # --evaluate compares the trials already written, for a look at a long run before it ends
    evaluate_only = "--evaluate" in sys.argv[1:]
    os.makedirs(BUILD, exist_ok=True)
    out = os.path.join(BUILD, "out")
    os.makedirs(out, exist_ok=True)
    if not evaluate_only:
        for old in glob.glob(os.path.join(out, "*")):
            os.remove(old)
        binary = build()
        if not run(binary, out):
            return 1

    trials = parse(out)
    agree = 0
    detected = 0
    disagreements = []
    for o, j in trials:
        t = int(o["trial"])
        job, code_ok = float_job(j, int(o["prn"]))
        if not code_ok:
            print(f"trial {t}: PRN {o['prn']} does not match the job's G2 output taps")
            return 1
        points = np.fromfile(os.path.join(out, f"trial_{t:04d}.bin"), dtype=np.uint8)
        f = acq_float.search(job, points)
        fixed = int(o["detected"])
        fixed_ratio = int(o["best"]) * job["bins"] * (1 << job["log2_points"]) / max(int(o["noise"]), 1)
        detected += fixed
        if fixed == int(f["detected"]):
            agree += 1
        else:
            disagreements.append(f"trial {t}: {float(o['cn0']):.2f} dB-Hz, fixed ratio {fixed_ratio:.3f} "
                                 f"decided {fixed}, float ratio {f['ratio']:.3f}, threshold "
                                 f"{job['threshold'] / 256.0:.3f}")
    count = len(trials)
    if count == 0 or (count != TRIALS and not evaluate_only):
        print(f"{count} trial results for {TRIALS} trials")
        return 1
    for line in disagreements:
        print(line)
    share = agree / count
    print(f"trials {count}, detected by the RTL {detected}, decisions agreeing with the float search "
          f"{agree} of {count} ({100.0 * share:.1f}%, target {100.0 * AGREEMENT:.0f}%)")
    if share < AGREEMENT:
        print("agreement below target")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
