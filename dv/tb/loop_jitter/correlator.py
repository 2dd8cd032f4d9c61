import math

MASK64 = (1 << 64) - 1
TWO_PI = 6.283185307179586


class Noise:
    """xorshift64* with Box-Muller, drawing the same numbers as the C correlator model."""

    def __init__(self, seed):
        self.state = seed if seed else 1

    def next(self):
        x = self.state
        x ^= x >> 12
        x ^= (x << 25) & MASK64
        x ^= x >> 27
        self.state = x
        return (x * 0x2545F4914F6CDD1D) & MASK64

    def uniform(self):
        return ((self.next() >> 11) + 0.5) / 9007199254740992.0

    def gaussian(self):
        u = self.uniform()
        v = self.uniform()
        return math.sqrt(-2.0 * math.log(u)) * math.cos(TWO_PI * v)


def to_acc(value):
    if value > 2147483647.0:
        return 2147483647
    if value < -2147483648.0:
        return -2147483648
    return int(round(value))


def triangle(offset):
    a = abs(offset)
    return 1.0 - a if a < 1.0 else 0.0


class Correlator:
    """Early, prompt and late of one channel at half a chip spacing, with the expressions of the C correlator model,
    so that equal NCO steps give equal accumulators. Steps are in 2^-32 cycle and 2^-48 chip per sample and may be
    fractional."""

    def __init__(self, setup, seed, doppler, doppler_rate, phase0, code0, carr_error, code_error):
        self.setup = setup
        self.noise = Noise(seed)
        self.doppler, self.doppler_rate, self.phase0, self.code0 = doppler, doppler_rate, phase0, code0
        fs = setup["sample_rate"]
        self.carr_base = round((doppler + carr_error) / fs * 4294967296.0)
        self.code_base = round((setup["chip_rate"] + setup["code_per_carrier"] * (doppler + carr_error)) / fs *
                               281474976710656.0)
        self.carr_step = self.carr_base
        self.code_step = self.code_base
        self.code_phase = code0 - code_error
        self.carr_phase = 0.0
        self.bit = 1
        self.count = 0
        self.phase_error = []
        self.code_error = []

    def steer(self, carr_correction, code_correction, exact=True):
        """Corrections from the loop. Integer corrections wrap like the 32-bit and 64-bit sums of the C model."""
        if exact:
            step = (self.carr_base + carr_correction) & 0xFFFFFFFF
            self.carr_step = step - (1 << 32) if step >= 1 << 31 else step
            self.code_step = self.code_base + code_correction
        else:
            self.carr_step = self.carr_base + carr_correction
            self.code_step = self.code_base + code_correction

    def dump(self):
        s = self.setup
        k = self.count
        T, fs, cpc = s["integration"], s["sample_rate"], s["code_per_carrier"]
        samples = round(T * fs)
        t = k * T

        freq = self.doppler + self.doppler_rate * t
        theta = self.phase0 + self.doppler * t + 0.5 * self.doppler_rate * t * t
        theta_mean = theta + freq * T / 2.0 + self.doppler_rate * T * T / 6.0
        code = self.code0 + s["chip_rate"] * t + cpc * (self.doppler * t + 0.5 * self.doppler_rate * t * t)
        code_rate = s["chip_rate"] + cpc * freq
        code_mean = code + code_rate * T / 2.0 + cpc * self.doppler_rate * T * T / 6.0

        nco_freq = self.carr_step / 4294967296.0 * fs
        carr_advance = self.carr_step * samples / 4294967296.0
        code_advance = self.code_step * samples / 281474976710656.0
        phase_mean = self.carr_phase + carr_advance / 2.0
        replica_mean = self.code_phase + code_advance / 2.0
        phase_error = theta_mean - phase_mean
        code_error = code_mean - replica_mean
        residual = freq + self.doppler_rate * T / 2.0 - nco_freq

        if k % 2 == 0 and k > 0 and (self.noise.next() & 1):
            self.bit = -self.bit

        amplitude = math.sqrt(2.0 * s["sigma"] * s["sigma"] * math.pow(10.0, s["cn0_dbhz"] / 10.0) * T)
        x = math.pi * residual * T
        loss = 1.0 if abs(x) < 1e-12 else math.sin(x) / x
        n = []
        for _ in range(2):
            g0 = self.noise.gaussian()
            g1 = self.noise.gaussian()
            g2 = self.noise.gaussian()
            n.append([g0, 0.5 * g0 + 0.8660254037844386 * g1, 0.5773502691896258 * g1 + 0.816496580927726 * g2])
        wrapped = phase_error - math.floor(phase_error + 0.5)
        acc = []
        for tap, offset in enumerate((-0.5, 0.0, 0.5)):
            level = self.bit * amplitude * loss * triangle(code_error + offset)
            acc.append(to_acc(level * math.cos(TWO_PI * wrapped) + s["sigma"] * n[0][tap]))
            acc.append(to_acc(level * math.sin(TWO_PI * wrapped) + s["sigma"] * n[1][tap]))

        folded = phase_error - 0.5 * math.floor(phase_error / 0.5 + 0.5)
        self.phase_error.append(TWO_PI * folded)
        self.code_error.append(code_error)
        self.carr_phase += carr_advance
        self.code_phase += code_advance
        self.count = k + 1
        return acc
