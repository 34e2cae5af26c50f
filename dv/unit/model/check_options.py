#!/usr/bin/env python3
"""Option functions of the bit-true model against direct float64 forms on random inputs."""

import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import esm_model  # noqa: E402
import esm_options  # noqa: E402
import float_options  # noqa: E402

failures = 0


def check(name, ok, text):
    global failures
    print(f"check_options: {name}: {text}{'' if ok else '  FAILED'}", flush=True)
    failures += not ok


def readback_words(rng):
    """Smallest shift and floor lanes, against the width form x = max(0, w - 24)."""
    bad = 0
    for trial in range(2000):
        scale = int(rng.integers(0, 58))
        values = [int(v) for v in rng.integers(-(1 << 62), 1 << 62, size=8) >> (62 - scale)]
        data, x = esm_options.cal_word(values[:4], values[4:])
        width = max(v.bit_length() + 1 if v >= 0 else (~v).bit_length() + 1 for v in values)
        lanes = esm_options.decode_cal_word(data, x)
        exact = all(lanes[r][0] == values[r] >> x and lanes[r][1] == values[4 + r] >> x for r in range(4))
        bad += (x != max(0, width - 24)) or not exact
    check("readback words", bad == 0, f"2000 random entries, {bad} with a wrong shift or lane")


def logarithm(rng):
    """The SINR unit's document bounds the logarithm's error by 1e-4 in log2."""
    x = np.unique(np.concatenate([rng.integers(1, 1 << 44, size=20000), np.arange(1, 2000),
                                  [1 << 40, (1 << 44) - 1]]))
    error = max(abs(esm_options.log2_code(int(v)) / 65536 - np.log2(float(v))) for v in x)
    check("logarithm", error < 1e-4, f"worst error {error:.2e} in log2 over {len(x)} values, limit 1e-4")


def random_gram(rng, layers, condition):
    h = (rng.normal(size=(64, layers)) + 1j * rng.normal(size=(64, layers))) / np.sqrt(2)
    u, _, vh = np.linalg.svd(h, full_matrices=False)
    singular = np.sqrt(np.geomspace(condition, 1.0, layers))
    return u @ np.diag(singular) @ vh


def sinr_records(rng):
    """SINR codes from ldl_factor records against the float64 SINR of the same integer Gram."""
    worst = 0.0
    count = 0
    for trial in range(60):
        layers = int(rng.integers(1, 17))
        mask = (1 << layers) - 1
        condition = float(10 ** rng.uniform(0, 3))
        h = random_gram(rng, layers, condition) * 2 ** rng.uniform(8, 12)
        gram = h.conj().T @ h
        full = np.zeros((16, 16), dtype=complex)
        full[:layers, :layers] = gram
        peak = np.max(np.abs(full))
        e_g = int(np.ceil(np.log2(peak))) - 26
        g_re = np.array([int(round(full[r, c].real / 2 ** e_g)) for r, c in zip(*np.triu_indices(16))])
        g_im = np.array([int(round(full[r, c].imag / 2 ** e_g)) for r, c in zip(*np.triu_indices(16))])
        snr_db = rng.uniform(5, 35)
        noise = np.trace(gram).real / layers / 10 ** (snr_db / 10)
        noise_exp = int(np.floor(np.log2(noise))) - 20
        noise_mant = int(noise / 2 ** noise_exp)
        record = esm_model.ldl_factor(g_re, g_im, e_g, 0, 0, 0, mask, False, 1, 0x4000, noise_mant,
                                      noise_exp, 0)
        sigma_mant, sigma_exp = esm_options.sigma_fields(record["rho8"], e_g)
        codes, _ = esm_options.sinr_codes(record, sigma_mant, sigma_exp)
        gram_int = np.zeros((16, 16), dtype=complex)
        for n, (r, c) in enumerate(zip(*np.triu_indices(16))):
            gram_int[r, c] = complex(g_re[n], g_im[n]) * 2.0 ** e_g
            gram_int[c, r] = np.conj(gram_int[r, c])
        rho = record["rho8"] * 2.0 ** (e_g - 8)
        root = np.linalg.cholesky(gram_int[:layers, :layers])
        reference = float_options.sinr_float(root.conj().T, rho, mask)
        for layer in range(layers):
            if record["floored"] or not reference[layer] > 0:
                continue
            worst = max(worst, abs(codes[layer] / 256 - 10 * np.log10(reference[layer])))
            count += 1
    check("SINR codes", worst < 0.05, f"{count} layers of 60 random records (1 to 16 layers, condition up to "
          f"1,000), worst error {worst:.4f} dB against float64, limit 0.05 dB")


def sinr_limits(rng):
    """No regularization gives 32767, and a regularization far above the Gram a low SINR."""
    h = random_gram(rng, 4, 10.0) * 2 ** 10
    gram = h.conj().T @ h
    full = np.zeros((16, 16), dtype=complex)
    full[:4, :4] = gram
    e_g = int(np.ceil(np.log2(np.max(np.abs(full))))) - 26
    rows, cols = np.triu_indices(16)
    g_re = np.array([int(round(full[r, c].real / 2 ** e_g)) for r, c in zip(rows, cols)])
    g_im = np.array([int(round(full[r, c].imag / 2 ** e_g)) for r, c in zip(rows, cols)])

    # Run both ends through the factor and the SINR arithmetic
    results = []
    for mantissa, exponent in ((0, 0), (60000, int(np.log2(np.trace(gram).real)) + 4)):
        record = esm_model.ldl_factor(g_re, g_im, e_g, 0, 0, 0, 0xF, False, 1, 0x4000, mantissa, exponent, 0)
        sigma_mant, sigma_exp = esm_options.sigma_fields(record["rho8"], e_g)
        codes, _ = esm_options.sinr_codes(record, sigma_mant, sigma_exp)
        rho = record["rho8"] * 2.0 ** (e_g - 8)
        results.append((codes, rho))
    unbounded = results[0][0][:4] == [32767] * 4 and results[0][0][4:] == [0] * 12
    codes, rho = results[1]
    reference = float_options.sinr_float(np.linalg.cholesky(gram).conj().T, rho, 0xF)
    error = max(abs(codes[l] / 256 - 10 * np.log10(reference[l])) for l in range(4))
    check("SINR limits", unbounded and error < 0.05,
          f"zero regularization {'gives' if unbounded else 'does NOT give'} 32767, a regularization "
          f"far above the Gram gives {min(codes[:4]) / 256:.1f} dB, {error:.4f} dB from float64")


def solve_range(rng):
    """Solver on direct responses with 40 dB spread between antennas, against float sweeps."""
    masked = [False] * 64
    valid = [[True] * 16 for _ in range(16)]
    gains = 10 ** (rng.uniform(-20, 20, 64) / 20) * np.exp(2j * np.pi * rng.random(64))
    coupling = (rng.normal(size=(64, 64)) + 1j * rng.normal(size=(64, 64))) / np.sqrt(2)
    coupling = np.triu(coupling, 1) + np.triu(coupling, 1).T
    response = gains[:, None] * coupling * np.conj(gains)[None, :] * 2.0 ** 44
    words = {}
    for g in range(16):
        words[g] = []
        for k in range(16):
            entries = []
            for a in range(4):
                values = response[4 * g + a, 4 * k:4 * k + 4]
                re = [int(v) for v in np.round(values.real)]
                im = [int(v) for v in np.round(values.imag)]
                data, x = esm_options.cal_word(re, im)
                entries.append((data, x, True))
            words[g].append(entries)
    desc = {"cal_subband": 1, "cal_ref": 0, "cal_sweeps": 6}
    current = [[esm_options.UNITY] * 8 for _ in range(64)]
    result = esm_options.cal_solve(words, valid, masked, desc, current)
    floating, flagged = float_options.solve_float(esm_options.responses_from_words(words, 1), valid, masked,
                                                  0, 6, 1)
    b24 = np.array([[complex(*result["b"][0][i]) / 2 ** 18] for i in range(64)])
    phase, db, _ = float_options.compare(b24, floating, flagged, 0)
    check("solve range", phase < 0.05 and db < 0.005,
          f"40 dB chain spread, 6 sweeps: sweep values against float64 {phase:.4f} deg, {db:.5f} dB, "
          f"limits 0.05 deg and 0.005 dB")


def export_rounding(rng):
    bad = 0
    for trial in range(200):
        h_re = rng.integers(-32768, 32768, size=(4, 16, 1))
        h_im = rng.integers(-32768, 32768, size=(4, 16, 1))
        estimates = [{"h_re": h_re, "h_im": h_im, "exp": np.array([int(rng.integers(-20, 20))])}] * 16
        corrections = [(int(rng.integers(-(1 << 19), 1 << 19)), int(rng.integers(-(1 << 19), 1 << 19)))
                       for _ in range(64)]
        beats, exponents = esm_options.export_record(estimates, 0, corrections)
        for beat_index in (0, 77, 127):
            k, w = divmod(beat_index, 8)
            c = complex(*corrections[4 * k + w // 2]) / 2 ** esm_options.COR_FRAC
            for j in range(8):
                word = (beats[beat_index] >> (32 * j)) & 0xFFFFFFFF
                out = complex(word & 0xFFFF, word >> 16)
                out = complex(out.real - 65536 * (out.real >= 32768), out.imag - 65536 * (out.imag >= 32768))
                exact = complex(h_re[w // 2, 8 * (w % 2) + j, 0], h_im[w // 2, 8 * (w % 2) + j, 0]) * c / 2 ** esm_options.EXP_HEADROOM
                clipped = complex(min(max(exact.real, -32768), 32767), min(max(exact.imag, -32768), 32767))
                bad += abs(out.real - clipped.real) > 0.5 or abs(out.imag - clipped.imag) > 0.5
        bad += exponents[0] != min(int(estimates[0]["exp"][0]) + esm_options.EXP_HEADROOM, 127)
    check("export rounding", bad == 0, f"200 random records, {bad} coefficients off by more than half a step")


def main():
    import argparse
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--part", choices=("functions", "logarithm"), default="functions")
    arguments = parser.parse_args()
    rng = np.random.default_rng(7)
    if arguments.part == "logarithm":
        logarithm(rng)
    else:
        readback_words(rng)
        sinr_records(rng)
        sinr_limits(rng)
        solve_range(rng)
        export_rounding(rng)
    print("check_options: PASS" if failures == 0 else f"check_options: FAIL ({failures})")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
