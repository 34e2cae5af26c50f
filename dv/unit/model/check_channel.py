#!/usr/bin/env python3
"""Channel generator: condition number, SNR and the special channels as configured."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import channel  # noqa: E402
import float_ref  # noqa: E402
from hdl import P  # noqa: E402


def measured_snr(case, stimulus):
    """Per-user SNR from the received bins against the true channel and symbols, in dB."""
    scale = stimulus.amplitude * np.sqrt(case.fft_size) * 2.0 ** -(case.log2n - 7)
    response = stimulus.channel.frequency_response(case, case.active_bins())   # [a, l, k]
    live = np.ones(P.NUM_ANT, dtype=bool)
    live[case.dead_antennas] = False
    live &= ~np.array(case.ant_mask, dtype=bool)
    noise, signal, count = 0.0, 0.0, 0
    for (slot_index, s), x in stimulus.true_symbols().items():
        y, _ = float_ref.frequency_domain(case, stimulus.re, stimulus.im, stimulus.valid, slot_index, s)
        expected = np.einsum("alk,lk->ak", response, x)
        noise += np.sum(np.abs(y[live] / scale - expected[live]) ** 2)
        signal += np.sum(np.abs(response[live]) ** 2 * np.abs(x[None]) ** 2)
        count += 1
    n_layers = np.mean([bin(m).count("1") for m in case.prb_table[:case.n_prb]])
    return 10 * np.log10(signal / n_layers / noise)


def main():
    failures = 0

    def check(name, ok, text):
        nonlocal failures
        print(f"check_channel: {name}: {text}{'' if ok else '  FAILED'}", flush=True)
        failures += not ok

    # Condition number of the Gram at every active subcarrier
    for target, taps in ((1000.0, 1), (1000.0, 2), (100.0, 3)):
        case = channel.Case({"name": "cond", "seed": 5, "n_prb": 6, "symbols": "PPDDDDDDDDDDDD",
                             "tcode_en": True,
                             "channel": {"model": "cond", "cond": target, "snr_db": 35, "taps": taps}})
        stimulus = channel.Stimulus(case)
        response = stimulus.channel.frequency_response(case, case.active_bins())
        conditions = [np.linalg.cond(response[:, :, k].conj().T @ response[:, :, k])
                      for k in range(case.n_sc)]
        spread = max(abs(c / target - 1) for c in conditions)
        check(f"cond {target:.0f}, {taps} taps", spread < 1e-6,
              f"Gram condition {min(conditions):.3f} to {max(conditions):.3f}")

    # SNR per user and antenna as configured
    for model in ("iid", "exp_corr", "cond"):
        for snr in (10.0, 20.0, 35.0):
            case = channel.Case({"name": "snr", "seed": int(snr) + 3, "n_prb": 8,
                                 "symbols": "PPDDDDDDDDDDDD", "tcode_en": True,
                                 "channel": {"model": model, "snr_db": snr, "rho": 0.9,
                                             "cond": 1000}})
            stimulus = channel.Stimulus(case)
            measured = measured_snr(case, stimulus)
            check(f"{model} SNR {snr:.0f} dB", abs(measured - snr) < 0.3 and stimulus.clipped == 0,
                  f"measured {measured:.2f} dB, {stimulus.clipped} clipped samples")

    # Identical users, dead antenna, dead port and split layer
    case = channel.Case({"name": "special", "seed": 9, "n_prb": 8, "symbols": "PPDDDDDDDDDDDD",
                         "tcode_en": True, "dead_antennas": [13], "masked_antennas": [13],
                         "dead_ports": [{"port": 5, "from_symbol": 3, "mode": "absent"},
                                        {"port": 6, "from_symbol": 0, "mode": "zero"}],
                         "channel": {"model": "iid", "snr_db": 30, "identical_users": [[2, 3]],
                                     "split_layers": [[7, 4]]}})
    stimulus = channel.Stimulus(case)
    response = stimulus.channel.frequency_response(case, case.active_bins())
    check("identical users", np.array_equal(response[:, 2], response[:, 3]), "columns 2 and 3 equal")
    check("dead antenna", not stimulus.re[13].any() and not stimulus.im[13].any(), "antenna 13 all zero")
    start = case.symbol_start(3)
    check("dead port absent", not stimulus.valid[20:24, start:].any() and stimulus.valid[20:24, :start].all(),
          "port 5 has no samples from symbol 3")
    check("dead port zero", not stimulus.re[24:28].any() and stimulus.valid[24:28].all(),
          "port 6 delivers zero samples")
    lower = response[:, 7, :48]
    upper = response[:, 7, 48:]
    split_ok = np.abs(np.vdot(lower[:, -1], upper[:, 0])) < 0.5 * np.linalg.norm(lower[:, -1]) * np.linalg.norm(upper[:, 0])
    check("split layer", split_ok, "layer 7 changes its channel at PRB 4")
    lines = stimulus.port_lines(5)
    check("absent lines", lines[4 * start] == "xx xxxxxxxx" and lines[0].startswith("01 "),
          "port 5 file marks missing samples with x digits")

    print("check_channel: PASS" if failures == 0 else f"check_channel: FAIL ({failures})")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
