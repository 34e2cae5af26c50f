#!/usr/bin/env python3
"""Each unit function of the bit-true model against float64 within its document's tolerance."""

import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import channel  # noqa: E402
import esm_model  # noqa: E402
import float_ref  # noqa: E402
import run_case  # noqa: E402
from hdl import P  # noqa: E402

CASES = [
    {"name": "units_comb4", "seed": 31, "n_prb": 8, "symbols": "PPDDDDDDDDDDDD", "tcode_en": True,
     "prb_masks": ["0xFFFF", "0xFFFF", "0x00FF", "0xFFFF", "0x0F0F", "0xFFFF", "0xFFFF", "0x0003"],
     "prb_boundaries": [0, 0, 0, "0x00F0", 0, 0, 0, 0],
     "channel": {"model": "exp_corr", "rho": 0.8, "snr_db": 20}},
    {"name": "units_comb2", "seed": 32, "n_prb": 5, "symbols": "PDDDDDDDDDDDDD", "comb4": False,
     "layers": 4, "masked_antennas": [3, 40], "channel": {"model": "iid", "snr_db": 30}},
]


def dequantized(re, im, exp):
    return (re + 1j * im) * 2.0 ** np.asarray(exp, dtype=float)


def main():
    import argparse
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--part", choices=("front", "det", "all"), default="all",
                        help="front: estimator to LDL^H, det: detection engine")
    arguments = parser.parse_args()
    front = arguments.part in ("front", "all")
    detection = arguments.part in ("det", "all")
    failures = 0

    def check(name, ok, text):
        nonlocal failures
        print(f"check_units: {name}: {text}{'' if ok else '  FAILED'}", flush=True)
        failures += not ok

    for config in CASES:
        case = channel.Case(config)
        stimulus = channel.Stimulus(case)
        layout = run_case.slot_layout(case, stimulus)
        model = esm_model.Model(run_case.model_inputs(case, stimulus, layout), log=lambda *_: None)
        model.run()
        name = case.name
        for key, occasion in model.occasions.items() if front else []:
            slot_index, symbols = key

            # Estimator against the float estimator on the same demapped samples
            spectra = {}
            for s in symbols:
                parts = [model.demapped(port, slot_index, s) for port in range(P.NUM_SLICES)]
                y = np.concatenate([dequantized(p["y_re"], p["y_im"], p["exp"][:, None]) for p in parts])
                spectra[s] = (y, np.array([p["ok"] for p in parts]))
            reference = float_ref.estimate(case, stimulus.pilots, list(symbols), slot_index,
                                           None, None, None, spectra)
            worst = 0.0
            for port, estimate in enumerate(occasion["estimates"]):
                h_float = reference["h"][4 * port:4 * port + 4]
                scale = 2.0 ** -estimate["exp"].astype(float)
                error_re = np.abs(estimate["h_re"] - h_float.real * scale[None, None, :])
                error_im = np.abs(estimate["h_im"] - h_float.imag * scale[None, None, :])
                empty = estimate["exp"] == esm_model.EXP_EMPTY
                error = np.where(empty[None, None, :], 0, np.maximum(error_re, error_im))
                worst = max(worst, float(error.max()))
            check(f"{name} H", worst <= 3, f"worst H error {worst:.2f} LSB (limit 3)")
            mant, exp, count = occasion["noise"]
            noise = mant * 2.0 ** exp.astype(float)
            relative = np.abs(noise - reference["noise"]) / np.maximum(reference["noise"], 1e-30)
            check(f"{name} noise", relative.max() <= 0.03 and np.array_equal(count, reference["count"]),
                  f"noise sum within {100 * relative.max():.2f} % (limit 2 % per slice plus the "
                  f"combining loss), antenna count {int(count[0])}")

            # Compare the combined Gram with the float sum of the slice lanes
            gram_re, gram_im, gram_exp = occasion["gram"]
            slices = [esm_model.mf_gram(e["h_re"], e["h_im"], e["exp"]) for e in occasion["estimates"]]
            lane_sum = sum(dequantized(w[0], w[1], w[2][None, :]) for w in slices)
            lsb = 2.0 ** gram_exp.astype(float)
            combined = dequantized(gram_re, gram_im, gram_exp[None, :])
            difference = lane_sum - combined
            tree_error = np.maximum(np.abs(difference.real), np.abs(difference.imag)) / lsb[None, :]
            top = np.max([slice_word[2] for slice_word in slices], axis=0)
            check(f"{name} combining", tree_error.max() <= 5 and np.array_equal(gram_exp, top)
                  and np.concatenate([gram_re, gram_im]).min() >= -2 ** 27
                  and np.concatenate([gram_re, gram_im]).max() < 2 ** 27,
                  f"worst tree error {tree_error.max():.2f} LSB (limit 5), every PRB at its largest "
                  f"slice exponent, int28 lanes")

            # Compare the Gram with the float sum of the 16-bit H, tree bound plus half an LSB per slice lane
            h = np.concatenate([dequantized(e["h_re"], e["h_im"], e["exp"][None, None, :])
                                for e in occasion["estimates"]])
            exact = np.einsum("alp,amp->lmp", h.conj(), h)
            rows, cols = esm_model.GRAM_ROWS, esm_model.GRAM_COLS
            difference = exact[rows, cols] - combined
            lane_error = np.maximum(np.abs(difference.real), np.abs(difference.imag)) / lsb[None, :]
            check(f"{name} Gram", lane_error.max() <= 13, f"worst Gram lane error {lane_error.max():.2f} LSB "
                  f"(limit 13)")

            # LDL^H: the record reproduces its regularized input
            worst_rel, floored = 0.0, 0
            for prb, record in enumerate(occasion["records"]):
                mask = record["mask"]
                layers = [l for l in range(16) if (mask >> l) & 1]
                if not layers or record["floored"]:
                    floored += bool(record["floored"])
                    continue
                full = np.zeros((16, 16), dtype=complex)
                full[rows, cols] = combined[:, prb]
                full = np.triu(full) + np.triu(full, 1).conj().T
                full = full.real * np.eye(16) + full * (1 - np.eye(16))
                regularized = full + record["rho8"] * 2.0 ** (int(gram_exp[prb]) - 8) * np.eye(16)
                a = regularized[np.ix_(layers, layers)]
                lower = np.eye(16, dtype=complex)
                for j in range(15):
                    for i in range(j + 1, 16):
                        lower[i, j] = (record["l_re"][i][j] + 1j * record["l_im"][i][j]) * 2.0 ** record["col_exp"][j]
                d = np.array([record["dinv_mant"][l] * 2.0 ** record["dinv_exp"][l] for l in range(16)])
                rebuilt = (lower[np.ix_(layers, layers)] @ np.diag(1 / d[layers])
                           @ lower[np.ix_(layers, layers)].conj().T)
                worst_rel = max(worst_rel, np.abs(rebuilt - a).max() / np.abs(np.diag(a)).max())
            check(f"{name} LDL", worst_rel <= 2 * 2 ** -18,
                  f"worst |L D L^H - A| {worst_rel:.2e} of the largest diagonal (limit 2^-17), "
                  f"{floored} floored PRBs left out")

        # Detection against the float solve of the rebuilt factor
        worst, checked, worst_lsb, well_conditioned = 0.0, 0, 0.0, 0
        for readout in model.readouts if detection else []:
            if readout["kind"] not in (P.KIND_LIVE, P.KIND_PRE_PILOT):
                continue
            occasion = model.occasions[readout["occasion"]]
            slot_index, s = readout["slot"], readout["sym"]
            h = [e for e in occasion["estimates"]]
            words = []
            for port in range(P.NUM_SLICES):
                symbol = model.demapped(port, slot_index, s)
                words.append(esm_model.mf_re(h[port]["h_re"], h[port]["h_im"], h[port]["exp"],
                                             symbol["y_re"], symbol["y_im"], symbol["exp"], symbol["ok"]))
            parts = [esm_model.comb_sum([(w[0][8 * p:8 * p + 8], w[1][8 * p:8 * p + 8], w[2]) for w in words])
                     for p in range(2)]
            b = np.concatenate([dequantized(parts[p][0], parts[p][1], parts[p][2][None, :]) for p in range(2)])
            for prb, beats in readout["packets"]:
                record = occasion["records"][prb]
                if record["floored"]:
                    continue
                layers = [l for l in range(16) if (record["mask"] >> l) & 1]
                lower = np.eye(16, dtype=complex)
                for j in range(15):
                    for i in range(j + 1, 16):
                        lower[i, j] = (record["l_re"][i][j] + 1j * record["l_im"][i][j]) * 2.0 ** record["col_exp"][j]
                d = np.array([record["dinv_mant"][l] * 2.0 ** record["dinv_exp"][l] for l in range(16)])
                sub = lower[np.ix_(layers, layers)]
                a = sub @ np.diag(1 / d[layers]) @ sub.conj().T
                columns = range(12 * prb, 12 * prb + 12)
                b_prb = np.where(np.isin(np.arange(16), layers)[:, None], b[:, list(columns)], 0)
                x = np.linalg.solve(a, b_prb[layers])
                exponent = beats[0]["values"][2]
                inverse = np.abs(np.linalg.inv(a)).sum(axis=1).max()
                back = np.abs(np.linalg.inv(sub.conj().T)).sum(axis=1).max()
                d_max = max(record["dinv_exp"][l] for l in layers)
                condition = np.linalg.cond(a)
                lanes = [tuple(np.asarray(item)[..., 12 * prb:12 * prb + 12][..., None, :]
                               for item in part) for part in parts]
                _, _, e_z = esm_model.det_input(np.array([record["mask"]]), lanes[0], lanes[1])
                well_conditioned += condition <= 1000
                for sc, beat in enumerate(beats):
                    e_x = int(e_z[0, sc]) + d_max + 23
                    limit = 2.0 ** exponent + 8 * (inverse * 2.0 ** int(e_z[0, sc]) + back * 2.0 ** e_x)
                    out_re, out_im, _ = beat["values"]
                    value = (out_re[layers] + 1j * out_im[layers]) * 2.0 ** exponent
                    error = np.maximum(np.abs(value.real - x[:, sc].real), np.abs(value.imag - x[:, sc].imag))
                    worst = max(worst, float((error / limit).max()))
                    if condition <= 1000:
                        worst_lsb = max(worst_lsb, float(error.max() / 2.0 ** exponent))
                    checked += 1
        if not detection:
            continue
        check(f"{name} detection", worst <= 1 and checked > 0,
              f"{checked} REs, worst error {worst:.3f} of the det document's limit")
        check(f"{name} detection LSB", worst_lsb <= 2 and well_conditioned > 0,
              f"{well_conditioned} PRB solves with condition number up to 1,000, worst error "
              f"{worst_lsb:.2f} output LSB (limit 2)")

    print("check_units: PASS" if failures == 0 else f"check_units: FAIL ({failures})")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
