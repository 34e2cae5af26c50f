#!/usr/bin/env python3
"""Check the bins read back from esm_fft against float64 numpy.fft."""

import argparse
import sys
from pathlib import Path

import numpy as np

STORE_W = 24
LANE_W = 2 * STORE_W
EXP_W = 4


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def exponent(peak):
    """Smallest e >= 0 with peak < 2^(15+e)."""
    e = 0
    while peak >= 2 ** (15 + e):
        e += 1
    return e


def site_steps(size):
    """Radix-2 steps done before each rounding rotation (k in the unit document)."""
    return {4096: (1, 2, 4, 6, 8, 10), 2048: (1, 3, 5, 7, 9), 1024: (1, 2, 4, 6, 8)}[size]


def hard_bound(size, amplitude):
    steps = size.bit_length() - 1
    total = sum(2 ** (steps - k) * (2 ** -0.5 + 2 ** k * amplitude * 2 ** -16.5)
                for k in site_steps(size))
    return 0.5 + 1.001 * 2.0 ** -(steps - 7) * total


def expected_power(size, mean_square):
    steps = size.bit_length() - 1
    total = sum(2 ** (steps - k) * (1 / 6 + 2 ** k * mean_square * 2.0 ** -32 / 6)
                for k in site_steps(size))
    return 1 / 6 + 2.0 ** (-2 * (steps - 7)) * total


def read_output(path):
    symbols = []
    lines = path.read_text().split("\n")
    index = 0
    while index < len(lines):
        line = lines[index].strip()
        index += 1
        if not line:
            continue
        fields = line.split()
        if fields[0] != "S":
            sys.exit(f"check_fft: unparsed line {index}: {line}")
        size, sym, slot = int(fields[1]), int(fields[2]), int(fields[3])
        exps = int(fields[4], 16)
        words = [int(lines[index + b], 16) for b in range(size)]
        index += size
        values = np.zeros((4, size), complex)
        for b, word in enumerate(words):
            for a in range(4):
                lane = (word >> (a * LANE_W)) & ((1 << LANE_W) - 1)
                values[a, b] = complex(signed(lane & 0xFFFFFF, STORE_W), signed(lane >> STORE_W, STORE_W))
        symbols.append(dict(size=size, sym=sym, slot=slot,
                            exp=[(exps >> (a * EXP_W)) & 0xF for a in range(4)], values=values))
    return symbols


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dir")
    args = parser.parse_args()
    folder = Path(args.dir)
    out_file = folder / "rtl_out.txt"
    if not out_file.exists():
        sys.exit(f"check_fft: FAIL, {out_file} is missing")
    expected = np.load(folder / "symbols.npz")
    count = len(expected.files) // 2
    symbols = read_output(out_file)
    failures = 0
    if len(symbols) != count:
        print(f"check_fft: FAIL, {len(symbols)} symbols read back, {count} expected")
        failures += 1
    stats = {}
    for index, got in enumerate(symbols[:count]):
        x = expected[f"sym{index}"]
        size, sym, slot = (int(v) for v in expected[f"meta{index}"])
        if (got["size"], got["sym"], got["slot"]) != (size, sym, slot):
            print(f"check_fft: FAIL symbol {index}: identity {got['size']} {got['sym']} "
                  f"{got['slot']}, expected {size} {sym} {slot}")
            failures += 1
            continue
        steps = size.bit_length() - 1
        sign = (-1.0) ** np.arange(size)
        for a in range(4):
            ref = np.fft.fft(x[a] * sign) * 2.0 ** -(steps - 7)
            y = got["values"][a]
            err = y - ref
            worst = max(np.abs(err.real).max(), np.abs(err.imag).max())
            amplitude = np.abs(x[a]).max()
            bound = hard_bound(size, amplitude)
            power = np.mean(np.abs(err) ** 2)
            limit = 2 * expected_power(size, np.mean(np.abs(x[a]) ** 2))
            signal = np.mean(np.abs(ref) ** 2)
            snr = 10 * np.log10(signal / power) if power > 0 and signal > 0 else float("inf")
            record = stats.setdefault(size, dict(worst=0.0, snr=float("inf")))
            record["worst"] = max(record["worst"], worst)
            if signal > 0:
                record["snr"] = min(record["snr"], snr)

            # Exponent from the stored values (exact) and from numpy (boundary allowance)
            peak = int(max(np.abs(y.real).max(), np.abs(y.imag).max()))
            exp_stored = exponent(peak)
            peak_ref = max(np.abs(ref.real).max(), np.abs(ref.imag).max())
            exp_ref = exponent(peak_ref)
            boundary = 2 ** (15 + min(exp_ref, got["exp"][a]))
            near = abs(peak_ref - boundary) <= worst + 0.5
            status = []
            if worst > bound:
                status.append(f"error {worst:.2f} over bound {bound:.2f}")
            if power > limit:
                status.append(f"error power {power:.3f} over 2 P_e = {limit:.3f}")
            if got["exp"][a] != exp_stored:
                status.append(f"exponent {got['exp'][a]} but stored peak {peak} gives {exp_stored}")
            if got["exp"][a] != exp_ref and not (abs(got["exp"][a] - exp_ref) == 1 and near):
                status.append(f"exponent {got['exp'][a]} but numpy peak {peak_ref:.1f} gives {exp_ref}")
            elif got["exp"][a] != exp_ref:
                print(f"check_fft: symbol {index} antenna {a}: numpy peak {peak_ref:.1f} on the "
                      f"2^{15 + min(exp_ref, got['exp'][a])} boundary, exponent {got['exp'][a]} "
                      f"against {exp_ref} allowed")
            verdict = "FAIL " + "; ".join(status) if status else "ok"
            print(f"check_fft: symbol {index} N {size} antenna {a}: worst {worst:.2f} "
                  f"(bound {bound:.1f}), error power {power:.3f} (limit {limit:.3f}), "
                  f"SNR {snr:.1f} dB, exponent {got['exp'][a]} {verdict}")
            failures += bool(status)
    for size in sorted(stats):
        print(f"check_fft: N {size}: worst error {stats[size]['worst']:.2f} store LSB, "
              f"lowest SNR {stats[size]['snr']:.1f} dB")
    if failures:
        print(f"check_fft: FAIL, {failures} failures")
        return 1
    print(f"check_fft: PASS, {count} symbols x 4 antennas")
    return 0


if __name__ == "__main__":
    sys.exit(main())
