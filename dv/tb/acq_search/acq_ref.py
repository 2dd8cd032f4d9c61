"""Integer reference of the acquisition chapter: capture, replica, both transforms, sums, peaks and records."""
import math

import numpy as np

MASK32 = (1 << 32) - 1


def round_away(value):
    return int(math.floor(abs(value) + 0.5)) * (1 if value >= 0 else -1)


# ROTATION
ROT_COS = np.array([round_away(256 * math.cos(2 * math.pi * i / 256)) for i in range(256)], dtype=np.int64)
ROT_SIN = np.array([round_away(256 * math.sin(2 * math.pi * i / 256)) for i in range(256)], dtype=np.int64)


def rotate(xi, xq, phase):
    index = (np.asarray(phase, dtype=np.int64) >> 24) & 0xFF
    c = ROT_COS[index]
    s = ROT_SIN[index]
    wi = (xi * c + xq * s + 32) >> 6
    wq = (xq * c - xi * s + 32) >> 6
    return wi, wq


# TWIDDLES
TW_COS = np.array([round_away(16384 * math.cos(2 * math.pi * t / 8192)) for t in range(8192)], dtype=np.int64)
TW_SIN = np.array([round_away(16384 * math.sin(2 * math.pi * t / 8192)) for t in range(8192)], dtype=np.int64)


def twiddle_mul(re, im, exponent, n, inverse):
    t = (exponent * (8192 // n)) % 8192
    wr = TW_COS[t]
    wi = TW_SIN[t] if inverse else -TW_SIN[t]
    return (re * wr - im * wi + 8192) >> 14, (re * wi + im * wr + 8192) >> 14


def dif(re, im):
    """Forward DIF_N over the last axis, natural order in and out."""
    n = re.shape[-1]
    if n == 1:
        return re, im
    if int(math.log2(n)) % 2 == 1:
        h = n // 2
        a_re, b_re = re[..., :h], re[..., h:]
        a_im, b_im = im[..., :h], im[..., h:]
        e = np.arange(h)
        g1 = twiddle_mul(a_re - b_re, a_im - b_im, e, n, False)
        x0 = dif(a_re + b_re, a_im + b_im)
        x1 = dif(*g1)
        out_re = np.empty_like(re)
        out_im = np.empty_like(im)
        out_re[..., 0::2], out_im[..., 0::2] = x0
        out_re[..., 1::2], out_im[..., 1::2] = x1
        return out_re, out_im
    q = n // 4
    a = (re[..., :q], im[..., :q])
    b = (re[..., q:2 * q], im[..., q:2 * q])
    c = (re[..., 2 * q:3 * q], im[..., 2 * q:3 * q])
    d = (re[..., 3 * q:], im[..., 3 * q:])
    ac_p = (a[0] + c[0], a[1] + c[1])
    ac_m = (a[0] - c[0], a[1] - c[1])
    bd_p = (b[0] + d[0], b[1] + d[1])
    bd_m = (b[0] - d[0], b[1] - d[1])
    h = {
        (0, 0): (ac_p[0] + bd_p[0], ac_p[1] + bd_p[1]),
        (0, 1): (ac_p[0] - bd_p[0], ac_p[1] - bd_p[1]),
        (1, 0): (ac_m[0] + bd_m[1], ac_m[1] - bd_m[0]),  # (a-c) - j(b-d)
        (1, 1): (ac_m[0] - bd_m[1], ac_m[1] + bd_m[0]),  # (a-c) + j(b-d)
    }
    n3 = np.arange(q)
    out_re = np.empty_like(re)
    out_im = np.empty_like(im)
    for (k1, k2), value in h.items():
        g = twiddle_mul(value[0], value[1], n3 * (k1 + 2 * k2), n, False)
        x = dif(*g)
        out_re[..., k1 + 2 * k2::4], out_im[..., k1 + 2 * k2::4] = x
    return out_re, out_im


def idit(re, im):
    """Inverse IDIT_N over the last axis, natural order in and out."""
    n = re.shape[-1]
    if n == 1:
        return re, im
    if int(math.log2(n)) % 2 == 1:
        h = n // 2
        a0 = idit(re[..., 0::2], im[..., 0::2])
        a1 = idit(re[..., 1::2], im[..., 1::2])
        b1 = twiddle_mul(a1[0], a1[1], np.arange(h), n, True)
        out_re = np.concatenate([a0[0] + b1[0], a0[0] - b1[0]], axis=-1)
        out_im = np.concatenate([a0[1] + b1[1], a0[1] - b1[1]], axis=-1)
        return out_re, out_im
    q = n // 4
    n3 = np.arange(q)
    b = {}
    for k1 in (0, 1):
        for k2 in (0, 1):
            k = k1 + 2 * k2
            a = idit(re[..., k::4], im[..., k::4])
            b[k] = twiddle_mul(a[0], a[1], n3 * k, n, True)
    parts_re = []
    parts_im = []
    for m in range(4):
        sum_re = 0
        sum_im = 0
        for k in range(4):
            power = (k * m) % 4
            br, bi = b[k]
            # multiply by j^power
            if power == 0:
                rr, ri = br, bi
            elif power == 1:
                rr, ri = -bi, br
            elif power == 2:
                rr, ri = -br, -bi
            else:
                rr, ri = bi, -br
            sum_re = sum_re + rr
            sum_im = sum_im + ri
        parts_re.append(sum_re)
        parts_im.append(sum_im)
    return np.concatenate(parts_re, axis=-1), np.concatenate(parts_im, axis=-1)


# CODES
def parity(value):
    return bin(value).count("1") & 1


def lfsr_period(g1_fb, g1_out, g1_init, g2_fb, g2_out, g2_init, length, g1_restart=0, g2_restart=0):
    """One primary period by the steps of the code generation chapter."""
    g1, g2 = g1_init, g2_init
    c1 = c2 = 0
    chips = []
    for chip in range(length):
        chips.append(parity(g1 & g1_out) ^ parity(g2 & g2_out))
        g1 = ((g1 << 1) | parity(g1 & g1_fb)) & 0x3FFF
        g2 = ((g2 << 1) | parity(g2 & g2_fb)) & 0x3FFF
        c1 += 1
        c2 += 1
        if g1_restart and c1 == g1_restart:
            g1, c1 = g1_init, 0
        if g2_restart and c2 == g2_restart:
            g2, c2 = g2_init, 0
    return chips


def ca_taps(prn_stages):
    return sum(1 << (s - 1) for s in prn_stages)


def replica(period, start_chip, code_step, n, half):
    p = np.arange(n, dtype=np.int64)
    q = (p * code_step) >> 32
    chips = np.array(period, dtype=np.int64)[(start_chip + q) % len(period)]
    c = 1 - 2 * chips
    if half:
        c[n // 2:] = 0
    return c


# CAPTURE
def capture(samples, mix_step, resample_step, shift, points):
    """samples: int array of bytes {q, i} from the first sample of the start block. Returns the points and the
    number of ring samples used."""
    s = np.arange(len(samples), dtype=np.int64)
    xi = ((samples & 0xF) ^ 8) - 8
    xq = (((samples >> 4) & 0xF) ^ 8) - 8
    phase = (s * (mix_step & MASK32)) & MASK32
    mi, mq = rotate(xi, xq, phase)
    carry = (((s + 1) * resample_step) >> 32) - ((s * resample_step) >> 32)
    ends = np.nonzero(carry)[0][:points]
    if len(ends) < points:
        raise ValueError("not enough samples")
    ci = np.concatenate([[0], np.cumsum(mi)])
    cq = np.concatenate([[0], np.cumsum(mq)])
    bounds = np.concatenate([[0], ends + 1])
    sum_i = ci[bounds[1:]] - ci[bounds[:-1]]
    sum_q = cq[bounds[1:]] - cq[bounds[:-1]]
    rnd = (1 << (shift - 1)) if shift > 0 else 0
    pi = np.clip((sum_i + rnd) >> shift, -8, 7)
    pq = np.clip((sum_q + rnd) >> shift, -8, 7)
    return pi, pq, int(ends[-1]) + 1


# SEARCH
def search(pi, pq, job, period):
    n = 1 << job["log2"]
    ncoh = job["coherent"]
    nnc = job["noncoherent"]
    t_total = ncoh * nnc * n
    bins = job["bins"]
    half = job["half"]
    x_i = pi[:t_total]
    x_q = pq[:t_total]

    code = replica(period, job["start_chip"], job["code_step"], n, half) << (15 - job["log2"])
    c_re, c_im = dif(code.reshape(1, n), np.zeros((1, n), dtype=np.int64))
    cs_re = np.clip(c_re[0], -32768, 32767)
    cs_im = np.clip(c_im[0], -32768, 32767)

    t = np.arange(t_total, dtype=np.int64)
    lags = n // 2 if half else n
    peaks = []
    seconds = []
    noise = 0
    for b in range(bins):
        f = (job["doppler_start"] + b * job["doppler_step"]) & MASK32
        wi, wq = rotate(x_i, x_q, (t * f) & MASK32)
        w_re, w_im = dif(wi.reshape(-1, n), wq.reshape(-1, n))
        p_re = (w_re * cs_re + w_im * cs_im + (1 << 16)) >> 17
        p_im = (w_im * cs_re - w_re * cs_im + (1 << 16)) >> 17
        y_re, y_im = idit(p_re, p_im)
        s_re = y_re.reshape(nnc, ncoh, n).sum(axis=1)
        s_im = y_im.reshape(nnc, ncoh, n).sum(axis=1)
        assert np.abs(s_re).max() < (1 << 19) and np.abs(s_im).max() < (1 << 19)
        a = (s_re * s_re + s_im * s_im).sum(axis=0)
        valid = a[:lags]
        phase = int(np.argmax(valid))
        peaks.append((int(valid[phase]), phase))
        seconds.append(in_bin_second(valid, phase, n, half))
        noise += int(valid.sum())

    best_bin = 0
    for b in range(1, bins):
        if peaks[b][0] > peaks[best_bin][0]:
            best_bin = b
    best, best_phase = peaks[best_bin]
    log2_lags = job["log2"] - (1 if half else 0)
    detected = best * bins * (1 << (log2_lags + 8)) > job["threshold"] * noise
    return {
        "peaks": peaks,
        "best": best,
        "best_phase": best_phase,
        "best_bin": best_bin,
        "seconds": seconds,
        "second": seconds[best_bin],
        "noise": noise,
        "detected": detected,
    }


def in_bin_second(values, phase, n, half):
    """(value, lag) of the top-ranked lag more than two lags from phase, by value then lowest lag, or None."""
    second = None
    for lag, value in enumerate(values.tolist()):
        dp = abs(lag - phase)
        d = dp if half else min(dp, n - dp)
        if d > 2 and (second is None or value > second[0]):
            second = (int(value), lag)
    return second


# RECORDS
def header(kind, tag, flags, index, specific):
    return kind | (tag << 8) | (flags << 32) | (specific << 48) | (index << 64)


def flag_word(valid, gap, overflow, overrun, blanked, band, band_gen):
    return valid | (gap << 1) | (overflow << 2) | (overrun << 3) | (blanked << 4) | (band << 7) | (band_gen << 8)


def records(job, status, flags, index, captured, points, result=None):
    """Expected records, each a list of four 128-bit beats; beat 2 bits 95:64 (search cycles) is left 0."""
    out = []
    tag = job["tag"]
    bins = job["bins"]
    if status == 0:
        for first in range(0, bins, 6):
            beats = [header(0x06, tag, flags, index, first), 0, 0, 0]
            for e in range(6):
                b = first + e
                if b >= bins:
                    continue
                peak, phase = result["peaks"][b]
                entry = peak | (phase << 38) | (b << 51) | (1 << 63)
                beats[1 + e // 2] |= entry << (64 * (e % 2))
            out.append(beats)
    best = second = 0
    specific = status | (job["half"] << 5) | (captured << 6) | (job["log2"] << 8)
    beat1 = beat2 = 0
    if status == 0:
        specific |= (int(result["detected"]) << 3) | (int(result["second"] is not None) << 4)
        beat1 = result["best"] | (result["best_phase"] << 38) | (result["best_bin"] << 51)
        beat1 |= result["best_bin"] << 115
        if result["second"] is not None:
            value, lag = result["second"]
            beat1 |= (value << 64) | (lag << 102)
        beat2 = result["noise"]
    beat2 |= points << 96
    beat3 = ((job["doppler_start"] & MASK32) | ((job["doppler_step"] & MASK32) << 32) | (bins << 64) |
             (job["coherent"] << 72) | (job["noncoherent"] << 80) | (job["threshold"] << 88))
    out.append([header(0x05, tag, flags, index, specific), beat1, beat2, beat3])
    return out
