#!/usr/bin/env python3
"""Write the input stream of one esm_fft unit test case."""

import argparse
import sys
from pathlib import Path

import numpy as np

SIZE_CODE = {1024: 0, 2048: 1, 4096: 2}
SHORT_CP = {1024: 72, 2048: 144, 4096: 288}
FULL = 32767

# Flags of a stimulus line
FIRST = 1
LAST = 2
ABORT = 4
END = 8
CLEAR = 16


def antenna_signals(rng, n, levels):
    """Four antennas with different signals, scaled to the given peak levels."""
    t = np.arange(n)
    signals = []
    # Antenna 0: complex Gaussian noise
    signals.append(rng.standard_normal(n) + 1j * rng.standard_normal(n))
    # Antenna 1: one tone on a random bin plus a little noise
    k = rng.integers(0, n)
    signals.append(np.exp(2j * np.pi * k * t / n) + 0.01 * rng.standard_normal(n))
    # Antenna 2: OFDM-like random QPSK on a band of subcarriers
    spectrum = np.zeros(n, complex)
    used = rng.choice(n, size=n * 3 // 4, replace=False)
    spectrum[used] = (rng.choice([-1, 1], used.size) + 1j * rng.choice([-1, 1], used.size))
    signals.append(np.fft.ifft(spectrum))
    # Antenna 3: three tones with an off-bin one
    tones = sum(np.exp(2j * np.pi * (rng.integers(0, n) + off) * t / n) for off in (0, 0, 0.37))
    signals.append(tones)
    out = np.zeros((4, n), complex)
    for antenna, (signal, level) in enumerate(zip(signals, levels)):
        peak = max(np.abs(signal.real).max(), np.abs(signal.imag).max())
        scaled = signal / peak * level
        out[antenna] = np.clip(np.round(scaled.real), -32768, FULL) + 1j * np.clip(
            np.round(scaled.imag), -32768, FULL)
    return out


def symbol_plan(case, rng):
    """List of symbols: size, cadence, cp, levels, extra gap, abort position."""
    plan = []
    if case == "sizes_c1":
        for size in (1024, 1024, 2048, 2048, 4096, 4096):
            plan.append(dict(size=size, cadence=1, cp=SHORT_CP[size]))
    elif case == "cadence4":
        plan.append(dict(size=1024, cadence=4, cp=72))
        plan.append(dict(size=1024, cadence=4, cp=72, jitter=True))
        # 1024 after 4096 and the reverse, at the nominal cadences
        plan.append(dict(size=4096, cadence=1, cp=288))
        plan.append(dict(size=1024, cadence=4, cp=72))
        plan.append(dict(size=4096, cadence=1, cp=288))
        plan.append(dict(size=2048, cadence=2, cp=144, jitter=True))
    elif case == "abort":
        plan.append(dict(size=1024, cadence=1, cp=72))
        plan.append(dict(size=1024, cadence=1, cp=72, abort=0.3))
        plan.append(dict(size=1024, cadence=1, cp=72))
        plan.append(dict(size=2048, cadence=1, cp=144, abort=0.7))
        plan.append(dict(size=2048, cadence=1, cp=144))
        plan.append(dict(size=2048, cadence=1, cp=144, abort=0.95))
        plan.append(dict(size=4096, cadence=1, cp=288))
    elif case == "clear":
        # Datapath clears in the second half of a symbol, once the one before is read
        plan.append(dict(size=1024, cadence=1, cp=72))
        plan.append(dict(size=1024, cadence=1, cp=72, clear=0.9))
        plan.append(dict(size=1024, cadence=1, cp=72))
        plan.append(dict(size=2048, cadence=2, cp=144, clear=0.8))
        plan.append(dict(size=2048, cadence=2, cp=144))
        plan.append(dict(size=1024, cadence=4, cp=72))
    elif case == "levels":
        # Peaks on and near the exponent boundaries, full scale and tiny
        # The last symbol takes the nominal cadence, because 1024 points at cadence 1
        # after 4096 is a transition the commit rejects
        for size, cadence, levels in ((1024, 1, (FULL, 16384, 8, 1)),
                                      (2048, 1, (4096, 32768 // 2 - 1, 300, FULL)),
                                      (4096, 1, (100, FULL, 2048, 20000)),
                                      (1024, 4, (0, 1, FULL, 64))):
            plan.append(dict(size=size, cadence=cadence, cp=SHORT_CP[size], levels=levels))
    else:
        sys.exit(f"gen_fft: unknown case {case}")
    for entry in plan:
        entry.setdefault("levels", tuple(int(v) for v in rng.choice([FULL, 20000, 6000, 900], 4)))
    return plan


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    plan = symbol_plan(args.case, rng)
    lines = []
    kept = {}
    slot = int(rng.integers(0, 1024))
    for index, entry in enumerate(plan):
        size, cadence, cp = entry["size"], entry["cadence"], entry["cp"]
        sym = index % 14
        x = antenna_signals(rng, size, entry["levels"])
        samples = x.T.reshape(-1)
        stop = entry.get("abort", entry.get("clear"))
        cut = int(stop * samples.size) if stop is not None else None
        for j, value in enumerate(samples):
            if cut is not None and j == cut:
                lines.append((cadence - 1, 0, ABORT if "abort" in entry else CLEAR, 0, 0, 0))
                break
            gap = 4 * cp * cadence if j == 0 else cadence - 1
            if entry.get("jitter") and j > 0:
                gap += int(rng.integers(0, 3)) if rng.random() < 0.2 else 0
            flags = (FIRST if j == 0 else 0) | (LAST if j == samples.size - 1 else 0)
            word = (int(value.real) & 0xFFFF) | ((int(value.imag) & 0xFFFF) << 16)
            lines.append((gap, word, flags, SIZE_CODE[size], sym, slot))
        if cut is None:
            number = len(kept) // 2
            kept[f"sym{number}"] = x
            kept[f"meta{number}"] = np.array([size, sym, slot])
        print(f"gen_fft: symbol {index} size {size} cadence {cadence} cp {cp} "
              f"levels {entry['levels']}" + (f" cut at sample {cut}" if "abort" in entry else "")
              + (f" cleared at sample {cut}" if "clear" in entry else ""))
    # Tail so that the last symbol drains and is read
    lines.append((0, 0, END, 0, 0, 0))
    with open(out / "stim.txt", "w") as handle:
        for line in lines:
            handle.write("%x %08x %x %x %x %x\n" % line)
    np.savez(out / "symbols.npz", **kept)
    print(f"gen_fft: {len(lines)} lines, {len(kept) // 2} complete symbols in {out}")


if __name__ == "__main__":
    main()
