#!/usr/bin/env python3
import math

import numpy as np

SET_CN0 = [30, 35, 40, 45, 50, 30, 35, 40, 45, 50]
DOPPLER = [-2500, -1200, 300, 1700, 2900, -3100, -700, 900, 2200, 3600]
PERIOD_MS = [1, 1, 1, 1, 1, 20, 20, 20, 20, 20]
G2_STAGES = [(2, 6), (3, 7), (4, 8), (5, 9), (1, 9), (2, 10), (1, 8), (2, 9), (3, 10), (2, 3)]
OVERSAMPLE = 16
RMS = 2.5  # generator AGC target, 4-bit steps per rail


def ca_code(stages):
    g1 = [1] * 10
    g2 = [1] * 10
    chips = []
    for _ in range(1023):
        chips.append(g1[9] ^ g2[stages[0] - 1] ^ g2[stages[1] - 1])
        g1 = [g1[2] ^ g1[9]] + g1[:9]
        g2 = [g2[1] ^ g2[2] ^ g2[5] ^ g2[7] ^ g2[8] ^ g2[9]] + g2[:9]
    return 1 - 2 * np.array(chips)


def quantizer_loss_db():
    # rounded to integers from -8 to 7, Gaussian input
    cdf = lambda x: 0.5 * (1.0 + math.erf(x / (RMS * math.sqrt(2.0))))
    pdf = lambda x: math.exp(-0.5 * (x / RMS) ** 2) / (RMS * math.sqrt(2.0 * math.pi))
    cross = power = 0.0
    for level in range(-8, 8):
        low = -math.inf if level == -8 else level - 0.5
        high = math.inf if level == 7 else level + 0.5
        mass = cdf(high) - cdf(low)
        cross += level * RMS**2 * ((pdf(low) if low > -math.inf else 0.0) - (pdf(high) if high < math.inf else 0.0))
        power += level**2 * mass
    return -10.0 * math.log10(cross**2 / (RMS**2 * power))


def main():
    codes = [ca_code(s) for s in G2_STAGES]
    samples = np.repeat(codes, OVERSAMPLE, axis=1).astype(float)
    t = np.arange(1023 * OVERSAMPLE) / (1.023e6 * OVERSAMPLE)
    print(f"4-bit converter at {RMS} steps RMS: {quantizer_loss_db():.3f} dB")
    for i, code in enumerate(codes):
        period = PERIOD_MS[i] * 1e-3
        spectrum = np.conj(np.fft.fft(samples[i]))
        interference = 0.0
        for j in range(len(codes)):
            if j == i:
                continue
            offset = DOPPLER[j] - DOPPLER[i]
            # mean cross-correlation power over every delay, then the coherent sum over the periods
            product = np.fft.ifft(spectrum * np.fft.fft(samples[j] * np.exp(2j * np.pi * offset * t))) / t.size
            periods = np.exp(2j * np.pi * offset * 1e-3 * np.arange(PERIOD_MS[i]))
            gain = abs(periods.mean()) ** 2
            interference += 10 ** (SET_CN0[j] / 10) * period * np.mean(abs(product) ** 2) * gain
        side = np.array([np.dot(code, np.roll(code, d)) for d in range(6)]) / 1023
        lobe = 10 ** (SET_CN0[i] / 10) * period * side[4] ** 2
        print(f"PRN {i + 1:2d} {SET_CN0[i]} dB-Hz {PERIOD_MS[i]:2d} ms: others add {interference:.3f} N0 "
              f"({-10 * math.log10(1 + interference):.2f} dB), tap at 4 chips adds {lobe:.3f} N0 "
              f"(together {-10 * math.log10(1 + interference + lobe):.2f} dB)")


if __name__ == "__main__":
    main()
