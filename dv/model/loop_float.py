import math

import numpy as np

SCALAR, VECTOR, HYBRID = 0, 1, 2
GAINS = ["pll_prop", "pll_vel", "pll_acc", "fll_vel", "fll_acc", "dll_prop", "dll_vel", "code_aid"]

# Error scales of the coefficients: mant * 2^shift / SCALE is the gain per unit of error.
SCALE = {"pll_prop": 2.0**64, "pll_vel": 2.0**64, "pll_acc": 2.0**64, "fll_vel": 2.0**64, "fll_acc": 2.0**64,
         "dll_prop": 2.0**66, "dll_vel": 2.0**66, "code_aid": 2.0**48}

CORDIC_RESIDUAL = math.atan(2.0**-15)  # angle left after the last circular iteration, rad
LSB_CARR = 2.0**-32                    # carrier correction, cycle per sample
LSB_CODE = 2.0**-48                    # code correction, chip per sample
LSB_STATE = 2.0**-64                   # filter state and terms


def coefficients(values):
    """Gains from the 17 coefficient values: the FLL discriminator bit, then mant and shift of each gain."""
    gains = {"fll_four_quadrant": bool(values[0] & 1)}
    for g, name in enumerate(GAINS):
        mant = int(values[1 + 2 * g])
        mant = mant - 65536 if mant >= 32768 else mant
        gains[name] = mant * 2.0 ** (int(values[2 + 2 * g]) & 63) / SCALE[name]
    return gains


def two_quadrant(x, y):
    """Angle of (x, y) folded into the right half plane, cycles."""
    if x == 0 and y == 0:
        return 0.0
    if x < 0:
        x, y = -x, -y
    return math.atan2(y, x) / (2.0 * math.pi)


def four_quadrant(x, y):
    if x == 0 and y == 0:
        return 0.0
    return math.atan2(y, x) / (2.0 * math.pi)


def norm_scale(values, width):
    """2^(15 - b) of the engine's normalization, used only to bound its truncation."""
    m = 0
    for v in values:
        v = int(v)
        m |= v ^ (v >> (width - 1))
    return 2.0 ** (15 - m.bit_length())


def angle_bound(magnitude, truncated):
    """Largest difference between the engine's angle and the true one, cycles.

    magnitude is the vector's length after normalization. Truncating each component to an integer moves the angle by
    at most sqrt(2) / magnitude rad, and the 15 truncating CORDIC iterations each add at most one 2^-5 step to x and
    y, which moves it by at most 2 * 15 * sqrt(2) / (32 * magnitude). The last iteration leaves atan(2^-15), the
    rounded table adds 16 half steps of 2^-24 cycle and z16 a half step of 2^-16 cycle.
    """
    if magnitude <= 0.0:
        return 0.5
    rad = (math.sqrt(2.0) if truncated else 0.0) / magnitude + 30.0 * math.sqrt(2.0) / (32.0 * magnitude)
    return (rad + CORDIC_RESIDUAL) / (2.0 * math.pi) + 16 * 2.0**-25 + 2.0**-17


class Channel:
    """Floating-point scalar, hybrid and vector tracking of one channel, as the loop chapter defines it."""

    def __init__(self, coef_values):
        self.gains = coefficients(coef_values)
        self.commit()

    def commit(self):
        self.mode = SCALAR
        self.prompt = None
        self.prompt_scale = 1.0
        self.freq = 0.0   # carrier frequency, cycle per sample
        self.rate = 0.0   # carrier frequency change per dump
        self.code = 0.0   # code frequency, chip per sample

    def set_state(self, freq, rate, code):
        self.freq, self.rate, self.code = freq, rate, code

    def discriminators(self, acc, valid, fresh):
        """ep and ef in cycles, ec as (|E| - |L|) / (|E| + |L|), each with its bound against the engine."""
        ie, qe, ip, qp, il, ql = (int(v) for v in acc)
        if not valid:
            return (0.0, 0.0, 0.0), (0.0, 0.0, 0.0)
        scale = norm_scale(acc, 32)
        truncated = scale < 1.0
        ep = two_quadrant(ip, qp)
        ep_bound = angle_bound(scale * math.hypot(ip, qp), truncated)
        if abs(ep) > 0.25 - ep_bound:
            ep_bound = 0.5  # the two-quadrant fold may land on the other side

        ef, ef_bound = 0.0, 0.0
        if self.prompt is not None and fresh:
            pi, pq = self.prompt
            cross = pi * qp - pq * ip
            dot = pi * ip + pq * qp
            fold = four_quadrant if self.gains["fll_four_quadrant"] else two_quadrant
            ef = fold(dot, cross)

            # both prompts are truncated to integers before the products, and the pair again to 16 bits
            previous = self.prompt_scale * math.hypot(pi, pq)
            current = scale * math.hypot(ip, qp)
            product = self.prompt_scale * scale
            pair_scale = norm_scale([int(cross * product), int(dot * product)], 33)
            pair = pair_scale * product * math.hypot(cross, dot)
            if previous > 0.0 and current > 0.0 and pair > 0.0:
                inputs = ((math.sqrt(2.0) / previous if self.prompt_scale < 1.0 else 0.0) +
                          (math.sqrt(2.0) / current if truncated else 0.0))
                ef_bound = inputs / (2.0 * math.pi) + angle_bound(pair, pair_scale < 1.0)
            else:
                ef_bound = 0.5
            limit = 0.5 if self.gains["fll_four_quadrant"] else 0.25
            if abs(ef) > limit - ef_bound:
                ef_bound = 2.0 * limit

        # Magnitudes carry the truncation to integers (sqrt 2) and the circular iterations (15 sqrt 2 / 32) in
        # normalized units, the ratio moves by at most twice that over |E| + |L|, and the linear iterations add their
        # residual of 2^-15, one 2^-5 step for each of 15 truncations, and the rounding of z16 to 2^-14.
        early, late = math.hypot(ie, qe), math.hypot(il, ql)
        total = early + late
        ec = (early - late) / total if total > 0.0 else 0.0
        scaled = scale * total
        delta = (math.sqrt(2.0) if truncated else 0.0) + 15.0 * math.sqrt(2.0) / 32.0
        ec_bound = (2.0 * delta + 15.0 / 32.0) / scaled + 2.0**-15 + 2.0**-15 if scaled > 0.0 else 1.0
        return (ep, ef, ec), (ep_bound, ef_bound, ec_bound)

    def step(self, acc, valid=True, mode=SCALAR):
        """One dump. Returns the update (carrier cycle per sample, code chip per sample), None for a vector dump,
        and the bounds of its difference from the engine's update when both start from the same state."""
        g = self.gains
        if mode != self.mode:
            self.freq = self.rate = self.code = 0.0
            self.prompt = None
        fresh = self.prompt is not None
        (ep, ef, ec), (bp, bf, bc) = self.discriminators(acc, valid, fresh)

        rate = self.rate + g["pll_acc"] * ep + g["fll_acc"] * ef
        freq = self.freq + rate + g["pll_vel"] * ep + g["fll_vel"] * ef
        carrier = freq + g["pll_prop"] * ep
        code_freq = self.code + g["dll_vel"] * ec
        code = code_freq + g["dll_prop"] * ec + g["code_aid"] * carrier

        # one floor of 2^-64 per term, then the floors of the corrections
        rate_bound = abs(g["pll_acc"]) * bp + abs(g["fll_acc"]) * bf + 2 * LSB_STATE
        freq_bound = rate_bound + abs(g["pll_vel"]) * bp + abs(g["fll_vel"]) * bf + 2 * LSB_STATE
        carrier_bound = freq_bound + abs(g["pll_prop"]) * bp + LSB_STATE + LSB_CARR
        code_freq_bound = abs(g["dll_vel"]) * bc + LSB_STATE
        code_bound = (code_freq_bound + abs(g["dll_prop"]) * bc + abs(g["code_aid"]) * carrier_bound + 2 * LSB_STATE +
                      LSB_CODE)

        self.mode = mode
        self.prompt = (int(acc[2]), int(acc[3])) if valid else None
        self.prompt_scale = norm_scale(acc, 32)
        bounds = {"carrier": carrier_bound, "code": code_bound, "freq": freq_bound, "rate": rate_bound,
                  "code_freq": code_freq_bound, "ep": bp, "ef": bf, "ec": bc}
        if mode == SCALAR:
            self.freq, self.rate, self.code = freq, rate, code_freq
            return (carrier, code), bounds
        if mode == HYBRID:
            self.freq, self.rate, self.code = freq, rate, 0.0
            return (carrier, 0.0), bounds
        self.freq = self.rate = self.code = 0.0
        return None, bounds


def error_responses(gains, samples, length=4000):
    """Tracking error of the linearized carrier loop, per integration, after a unit phase step of the NCO and after
    a unit impulse on the discriminator. The correction from dump n holds over integration n + 1, and the
    discriminator sees the phase averaged over its integration."""
    kp, kv, ka = gains["pll_prop"], gains["pll_vel"], gains["pll_acc"]
    responses = []
    for kind in ("step", "impulse"):
        rate = freq = step = phase = 0.0
        error = np.zeros(length)
        for n in range(length):
            e = (1.0 if kind == "step" else 0.0) - (phase + step * samples / 2.0)
            error[n] = e
            measured = e + (1.0 if kind == "impulse" and n == 0 else 0.0)
            rate += ka * measured
            freq += rate + kv * measured
            phase += step * samples
            step = freq + kp * measured
        responses.append(error)
    return responses
