#!/usr/bin/env python3
"""Accuracy of the bit-true calibration solve after the default sweeps against the converged
float64 solution over random channel settings."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import cal_model as cm  # noqa: E402
import check_cal  # noqa: E402
import gen_cal  # noqa: E402

PHASE_LIMIT_DEG = 0.5
MAG_LIMIT_DB = 0.05


def errors(value, reference):
    return abs(np.angle(value / reference, deg=True)), abs(20 * np.log10(abs(value) / abs(reference)))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=100)
    parser.add_argument("--count", type=int, default=12)
    args = parser.parse_args()
    worst = [0.0, 0.0, 0.0, 0.0, 0.0, 0.0]
    for trial in range(args.count):
        rng = np.random.default_rng(args.seed + trial)
        level = 2.0 ** rng.uniform(16, 50)
        snr_db = rng.uniform(10, 35)
        ref = int(rng.integers(0, cm.NUM_ANT)) if trial % 2 else int(rng.integers(0, 4))
        masked = int(rng.integers(0, cm.NUM_ANT))
        if masked == ref:
            masked = (ref + 1) % cm.NUM_ANT
        _, _, bands = gen_cal.channel(rng, 1, level, snr_db)
        run = {"groups": 16, "subbands": 1, "sweeps": 0, "ref": ref, "mask": [masked],
               "bad": [], "abort_group": -1}
        words = gen_cal.run_words(rng, run, bands, level)
        resp = check_cal.responses(run, [list(w[:5]) + [w[5]] for w in words])
        mask = [ant == masked for ant in range(cm.NUM_ANT)]
        previous = [[cm.pack_cor(cm.COR_UNITY, 0)] * cm.NUM_ANT for _ in range(8)]
        out, flags, _, values, _ = cm.solve(resp, mask, ref, 0, previous)
        reference, starts = cm.float_solve(resp, mask, ref)
        row = [0.0] * 6
        for ant in range(cm.NUM_ANT):
            if flags[ant]:
                continue
            cor = errors(check_cal.to_complex(out[0][ant]), reference[0][ant])
            internal = errors(complex(values[0][0][ant], values[0][1][ant]) / (1 << cm.B_FRAC),
                              reference[0][ant])
            start = errors(starts[0][ant], reference[0][ant])
            row = [max(a, b) for a, b in zip(row, cor + internal + start)]
        worst = [max(a, b) for a, b in zip(worst, row)]
        print(f"scan_cal: trial {trial}, level 2^{np.log2(level):.0f}, SNR {snr_db:.0f} dB, "
              f"reference {ref}: corrections {row[0]:.4f} degrees {row[1]:.4f} dB, "
              f"b before rounding {row[2]:.5f} degrees {row[3]:.5f} dB, "
              f"float64 start {row[4]:.3f} degrees {row[5]:.3f} dB")
    print(f"scan_cal: worst over {args.count} trials against the converged float64 solution after "
          f"the default sweeps: corrections {worst[0]:.4f} degrees {worst[1]:.4f} dB, b before "
          f"rounding {worst[2]:.5f} degrees {worst[3]:.5f} dB, float64 start alone "
          f"{worst[4]:.3f} degrees {worst[5]:.3f} dB")
    if worst[0] > PHASE_LIMIT_DEG or worst[1] > MAG_LIMIT_DB:
        print("scan_cal: FAIL, calibration accuracy target missed")
        return 1
    print("scan_cal: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
