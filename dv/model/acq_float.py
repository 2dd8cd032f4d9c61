import numpy as np

CODE_RAM_WORDS = 4096


def parity(x):
    return bin(x).count("1") & 1


def chip_sequence(code, start, count, code_ram=None):
    """Chips start .. start + count - 1 of the primary sequence, counted from a period start."""
    length = code["length"]
    if code.get("source", 0) == 1:
        ram = code_ram if code_ram is not None else [0] * CODE_RAM_WORDS
        chips = np.empty(count, dtype=np.uint8)
        for k in range(count):
            c = (start + k) % length
            word = ram[(code["memory_base"] + c // 64) % CODE_RAM_WORDS]
            chips[k] = (word >> (c % 64)) & 1
        return chips

    mask = 0x3FFF
    g1, g2 = code["g1_init"] & mask, code["g2_init"] & mask
    n1 = n2 = 0
    chip = 0
    out = np.empty(count, dtype=np.uint8)
    for k in range(start + count):
        if k >= start:
            out[k - start] = parity(g1 & code["g1_output"]) ^ parity(g2 & code["g2_output"])
        g1 = ((g1 << 1) | parity(g1 & code["g1_feedback"])) & mask
        g2 = ((g2 << 1) | parity(g2 & code["g2_feedback"])) & mask
        n1 += 1
        n2 += 1
        if code.get("g1_restart", 0) and n1 == code["g1_restart"]:
            g1, n1 = code["g1_init"] & mask, 0
        if code.get("g2_restart", 0) and n2 == code["g2_restart"]:
            g2, n2 = code["g2_init"] & mask, 0
        if chip == length - 1:
            g1, g2, n1, n2, chip = code["g1_init"] & mask, code["g2_init"] & mask, 0, 0, 0
        else:
            chip += 1
    return out


def replica(job, code_ram=None):
    """+1, -1 or 0 per point, the chip at start_chip + floor(p * code_step / 2^32)."""
    n_points = 1 << job["log2_points"]
    steps = (np.arange(n_points, dtype=np.uint64) * np.uint64(job["code_step"])) >> np.uint64(32)
    chips = chip_sequence(job["code"], job["start_chip"], int(steps[-1]) + 1, code_ram)
    c = 1.0 - 2.0 * chips[steps.astype(np.int64)].astype(np.float64)
    if job["half"]:
        c[n_points // 2:] = 0.0
    return c


def job_legal(job, max_points=8192, snapshot_points=32768):
    """The job check on the fields a search uses, at the default configuration unless told."""
    log2n = job["log2_points"]
    if not 10 <= log2n <= 13 or (1 << log2n) > max_points:
        return False
    if job["half"] not in (0, 1) or not 1 <= job["coherent"] <= 32 or not 1 <= job["noncoherent"] <= 32:
        return False
    length = job["code"]["length"]
    if not 1 <= length <= 0xFFFF or not 0 <= job["start_chip"] < length:
        return False
    if not 1 <= job["code_step"] <= 0xFFFFFFFF or not 1 <= job["bins"] <= 64:
        return False
    if job["coherent"] * job["noncoherent"] * (1 << log2n) > snapshot_points:
        return False

    # the replica may not run past one primary period over the valid lags
    lags = (1 << log2n) >> job["half"]
    return (lags - 1) * job["code_step"] < length << 32


def unpack(points):
    """Snapshot bytes {q[3:0], i[3:0]} to complex values."""
    p = np.asarray(points, dtype=np.uint8)
    i = ((p & 0xF).astype(np.int16) ^ 8) - 8
    q = ((p >> 4).astype(np.int16) ^ 8) - 8
    return i.astype(np.float64) + 1j * q.astype(np.float64)


def search(job, points, code_ram=None):
    """Tables A_b[n] and the decision, as double-precision values."""
    if not job_legal(job):
        raise ValueError("job refused by the job check")
    n_points = 1 << job["log2_points"]
    lags = n_points // 2 if job["half"] else n_points
    ncoh, nnc, bins = job["coherent"], job["noncoherent"], job["bins"]
    total = ncoh * nnc * n_points
    x = unpack(points[:total])
    code_spectrum = np.conj(np.fft.fft(replica(job, code_ram)))
    t = np.arange(total, dtype=np.uint64)

    table = np.zeros((bins, lags))
    for b in range(bins):
        freq = (job["doppler_start"] + b * job["doppler_step"]) % (1 << 32)
        phase = (t * np.uint64(freq)) & np.uint64(0xFFFFFFFF)
        w = x * np.exp(-2j * np.pi * phase.astype(np.float64) / 2.0**32)
        blocks = w.reshape(ncoh * nnc, n_points)
        y = np.fft.ifft(np.fft.fft(blocks, axis=1) * code_spectrum, axis=1)
        coherent = y.reshape(nnc, ncoh, n_points).sum(axis=1)
        table[b] = (np.abs(coherent) ** 2).sum(axis=0)[:lags]
    return decide(job, table)


def lag_distance(a, b, n_points, half):
    d = abs(a - b)
    return d if half else min(d, n_points - d)


def in_bin_second(row, phase, n_points, half):
    """The largest value of one bin more than two lags from its peak, lowest lag on a tie, or None."""
    d = np.abs(np.arange(len(row)) - phase)
    if not half:
        d = np.minimum(d, n_points - d)
    far = d > 2
    if not far.any():
        return None
    masked = np.where(far, row, -np.inf)
    return int(np.argmax(masked))


def decide(job, table):
    n_points = 1 << job["log2_points"]
    lags = table.shape[1]
    peak = table.max(axis=1)
    phase = table.argmax(axis=1)
    noise = float(table.sum())
    best_bin = int(np.argmax(peak))
    best = float(peak[best_bin])
    best_phase = int(phase[best_bin])
    second_phase = in_bin_second(table[best_bin], best_phase, n_points, job["half"])
    detected = best * table.shape[0] * lags * 256.0 > job["threshold"] * noise
    return {
        "table": table,
        "peak": peak,
        "phase": phase,
        "noise": noise,
        "best": best,
        "best_bin": best_bin,
        "best_phase": best_phase,
        "second_valid": second_phase is not None,
        "second": float(table[best_bin, second_phase]) if second_phase is not None else 0.0,
        "second_bin": best_bin,
        "second_phase": second_phase if second_phase is not None else 0,
        "detected": bool(detected),
        "ratio": best * table.shape[0] * lags / noise if noise > 0 else float("inf"),
    }
