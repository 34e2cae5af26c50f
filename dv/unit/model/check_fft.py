#!/usr/bin/env python3
"""The model's FFT against numpy.fft at every size."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import esm_model  # noqa: E402
import fixed  # noqa: E402

# Rotation sites of the FFT document, k per size
SITES = {1024: [1, 2, 4, 6, 8], 2048: [1, 3, 5, 7, 9], 4096: [1, 2, 4, 6, 8, 10]}


def bound(n, amplitude):
    log2n = int(np.log2(n))
    total = sum(2.0 ** (log2n - k) * (2 ** -0.5 + 2.0 ** k * amplitude * 2 ** -16.5) for k in SITES[n])
    return 0.5 + 1.001 * 2.0 ** -(log2n - 7) * total


def error_power(n, mean_power):
    """Expected error power per bin of the FFT document."""
    log2n = int(np.log2(n))
    total = sum(2.0 ** (log2n - k) * (1 / 6 + 2.0 ** k * mean_power * 2 ** -32 / 6) for k in SITES[n])
    return 1 / 6 + 2.0 ** (-2 * (log2n - 7)) * total


def main():
    rng = np.random.default_rng(7)
    failures = 0
    for n in (1024, 2048, 4096):
        # Four antennas at different levels, one of them near full scale
        levels = np.array([23000.0, 2000.0, 150.0, 9000.0])[:, None]
        x = (rng.normal(size=(4, n)) + 1j * rng.normal(size=(4, n))) * levels / np.sqrt(2)
        x_re = np.clip(np.round(x.real), -32768, 32767).astype(np.int64)
        x_im = np.clip(np.round(x.imag), -32768, 32767).astype(np.int64)
        store_re, store_im, exponent = esm_model.fft(x_re, x_im)
        sign = np.where(np.arange(n) % 2 == 1, -1.0, 1.0)
        reference = np.fft.fft((x_re + 1j * x_im) * sign, axis=1) * 2.0 ** -(np.log2(n) - 7)
        for a in range(4):
            amplitude = np.abs(x_re[a] + 1j * x_im[a]).max()
            error = np.maximum(np.abs(store_re[a] - reference[a].real), np.abs(store_im[a] - reference[a].imag))
            limit = bound(n, amplitude)
            snr = 10 * np.log10(np.mean(np.abs(reference[a]) ** 2)
                                / np.mean(np.abs(store_re[a] + 1j * store_im[a] - reference[a]) ** 2))
            peak = fixed.mag(np.round(reference[a].real), np.round(reference[a].imag)).max()
            expected = max(0, int(fixed.bitlen(int(peak))) - 15)
            power = np.mean(np.abs(store_re[a] + 1j * store_im[a] - reference[a]) ** 2)
            expected_power = error_power(n, np.mean(np.abs(x_re[a] + 1j * x_im[a]) ** 2))
            ok = error.max() <= limit and abs(int(exponent[a]) - expected) <= 1
            ok = ok and power <= 2 * expected_power
            own = max(0, int(fixed.bitlen(int(fixed.mag(store_re[a], store_im[a]).max()))) - 15)
            ok = ok and own == int(exponent[a])
            print(f"check_fft: N={n} antenna {a}: worst error {error.max():.2f} (bound {limit:.1f}), "
                  f"error power {power:.3f} (2 P_e {2 * expected_power:.3f}), "
                  f"signal to error {snr:.1f} dB, exponent {exponent[a]} (numpy {expected})"
                  f"{'' if ok else '  FAILED'}", flush=True)
            failures += not ok

        # One tone per antenna lands in its own bin
        bins = np.array([n // 2, n // 2 + 37, 5, n - 3])
        t = np.arange(n)
        tone = 20000 * np.exp(2j * np.pi * (bins[:, None] - n // 2) * t[None, :] / n)
        store_re, store_im, _ = esm_model.fft(np.round(tone.real).astype(np.int64),
                                              np.round(tone.imag).astype(np.int64))
        found = np.abs(store_re + 1j * store_im).argmax(axis=1)
        ok = np.array_equal(found, bins)
        print(f"check_fft: N={n} tones at bins {bins.tolist()} found at {found.tolist()}"
              f"{'' if ok else '  FAILED'}", flush=True)
        failures += not ok
    print("check_fft: PASS" if failures == 0 else f"check_fft: FAIL ({failures})")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
