#!/usr/bin/env python3
"""Node rules of the combining network and the detection input, on targeted words."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import esm_model  # noqa: E402
from fixed import EXP_EMPTY  # noqa: E402

failures = 0


def check(name, ok, text):
    global failures
    print(f"check_rules: {name}: {text}{'' if ok else '  FAILED'}", flush=True)
    failures += not ok


def exact_round_shift(x, s):
    """round_shift on Python integers for any shift."""
    return (x + (1 << (s - 1))) >> s if s > 0 else x << -s


def tree(words):
    """The lane tree on Python integers, one component per word."""
    level = list(words)
    while len(level) > 1:
        nodes = []
        for i in range(len(level) // 2):
            (ma, ea), (mb, eb) = level[2 * i], level[2 * i + 1]
            e = max(ea, eb)
            nodes.append((exact_round_shift(ma, e - ea) + exact_round_shift(mb, e - eb), e))
        level = nodes
    return level[0]


def slice_words(rng, kind, count):
    """Mantissas [16, 16, count] and exponents [16, count] of sixteen slices."""
    if kind == "random":
        exp = rng.integers(-40, 20, size=(16, count))
        mant = rng.integers(-2 ** 23, 2 ** 23, size=(16, 16, count))
    elif kind == "spread":
        exp = rng.integers(-60, 60, size=(16, count))
        mant = rng.integers(-2 ** 23, 2 ** 23, size=(16, 16, count))
    elif kind == "staircase":
        # Step exponents by one with odd mantissas, the rounding worst case
        base = rng.integers(-20, 20, size=count)
        steps = np.array([0, 1, 1, 2, 2, 3, 3, 4, 0, 1, 1, 2, 2, 3, 3, 4])
        exp = base[None, :] + 4 - steps[:, None]
        mant = rng.integers(-2 ** 22, 2 ** 22, size=(16, 16, count)) | 1
    elif kind == "full":
        exp = np.zeros((16, count), dtype=np.int64)
        mant = np.where(rng.random((16, 16, count)) < 0.5, -2 ** 23, 2 ** 23 - 1)
    else:
        exp = np.where(rng.random((16, count)) < 0.5, EXP_EMPTY, rng.integers(-10, 10, size=(16, count)))
        mant = np.where(exp[:, None, :] == EXP_EMPTY, 0, rng.integers(-2 ** 23, 2 ** 23, size=(16, 16, count)))
        exp[:, 0] = EXP_EMPTY
        mant[:, :, 0] = 0
    return mant.astype(np.int64), exp.astype(np.int64)


def main():
    rng = np.random.default_rng(5)

    # Check the lane tree's bound, width, exponent and integer rule
    for kind in ("random", "spread", "staircase", "full", "empty"):
        count = 400
        mant, exp = slice_words(rng, kind, count)
        words = [(mant[s, :8], mant[s, 8:], exp[s]) for s in range(16)]
        re, im, e = esm_model.comb_sum(words)
        total = np.concatenate([re, im])
        contributing = np.where(exp == EXP_EMPTY, -10 ** 6, exp).max(axis=0)
        expected_exp = np.where(contributing < -10 ** 5, EXP_EMPTY, contributing)
        exact = (mant * 2.0 ** exp[:, None, :]).sum(axis=0)
        error = np.abs(total * 2.0 ** e[None, :] - exact) / 2.0 ** e[None, :]
        mismatches = 0
        for n in range(0, count, 7):
            for component in range(16):
                m, _ = tree([(int(mant[s, component, n]), int(exp[s, n])) for s in range(16)])
                mismatches += m != int(total[component, n])
        empty_zero = np.all(total[:, expected_exp == EXP_EMPTY] == 0)
        check(f"lane tree {kind}",
              error.max() <= 5 and np.array_equal(e, expected_exp) and np.abs(total).max() <= 2 ** 27
              and mismatches == 0 and empty_zero,
              f"worst error {error.max():.3f} LSB (limit 5), largest |m| {np.abs(total).max()} "
              f"(int28 limit 2^27), exponent = largest contributing, {mismatches} integer mismatches")

    # Check the noise tree's growth and truncation
    mant = rng.integers(2 ** 21, 2 ** 22, size=(16, 300))
    exp = rng.integers(-30, -20, size=(16, 300))
    exp[3] = EXP_EMPTY
    mant[3] = 0
    noise, noise_exp, count = esm_model.comb_noise([(mant[s], exp[s], np.full(300, 4)) for s in range(16)])
    exact = (mant * 2.0 ** exp).sum(axis=0)
    value = noise * 2.0 ** noise_exp
    lsb = 2.0 ** noise_exp
    check("noise tree", np.all(value <= exact) and np.all(value > exact - 8 * lsb)
          and np.array_equal(noise_exp, exp.max(axis=0) + 4) and np.all(count == 64),
          f"sum in (S - 8 LSB, S], exponent = largest + 4, count {int(count[0])}")

    # Check the detection input's normalization to a 28-bit peak
    count = 2000
    e0 = rng.integers(-20, 20, size=(1, count))
    e1 = e0 + rng.integers(-3, 4, size=(1, count))
    e1[0, :50] = EXP_EMPTY
    widths = rng.integers(0, 28, size=(16, 1, count))
    lanes = rng.integers(-2 ** 27, 2 ** 27, size=(16, 1, count)) >> (27 - widths)
    lanes[:, 0, :50][8:] = 0
    lanes[:, 0, 50:60] = 0
    mask = np.array([0xF7FF])
    z_re, z_im, e_z = esm_model.det_input(mask, (lanes[:8], lanes[:8] // 3, e0), (lanes[8:], lanes[8:] // 5, e1))
    active = ((mask[0] >> np.arange(16)) & 1).astype(bool)
    value = np.concatenate([z_re, z_im])[np.concatenate([active, active])]
    peak = np.abs(value).max(axis=0)[0]
    nonzero = peak > 0
    exact = np.concatenate([lanes[:8] * 2.0 ** e0, lanes[8:] * 2.0 ** e1])[active]
    error = np.abs(z_re[active] * 2.0 ** e_z - exact) / 2.0 ** e_z
    check("det input",
          np.all(peak[nonzero] >= 2 ** 27) and np.all(peak <= 2 ** 28) and np.all(peak[50:60] == 0)
          and np.all(z_re[~active] == 0) and error.max() <= 0.5,
          f"active peak in [2^27, 2^28] for {int(nonzero.sum())} REs, zero REs stay zero, masked "
          f"layer zero, worst error {error.max():.2f} LSB of e_z (limit 0.5)")

    print("check_rules: PASS" if failures == 0 else f"check_rules: FAIL ({failures})")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
