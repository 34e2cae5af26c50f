#!/usr/bin/env python3
"""Bit-true model against the float64 reference for accuracy cases."""

import argparse
import json
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import channel  # noqa: E402
import esm_model  # noqa: E402
import float_ref  # noqa: E402
import run_case  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("cases", nargs="+", help="case configurations (JSON)")
    arguments = parser.parse_args()
    failures = 0
    for path in arguments.cases:
        case = channel.load_case(path)
        limit = case.expect.get("accuracy_db_min")
        if limit is None:
            print(f"check_accuracy: {case.name} has no accuracy_db_min")
            failures += 1
            continue
        print(f"check_accuracy: {case.name}, {case.channel.get('model', 'iid')} channel, "
              f"{case.channel.get('snr_db')} dB SNR", flush=True)
        stimulus = channel.Stimulus(case)
        layout = run_case.slot_layout(case, stimulus)
        model = esm_model.Model(run_case.model_inputs(case, stimulus, layout), log=lambda *_: None)
        model.run()
        reference, estimates = float_ref.reference(case, stimulus.pilots, stimulus.re, stimulus.im,
                                                   stimulus.valid)
        result = run_case.accuracy(model, reference, stimulus.true_symbols())
        overall = result["overall_db"]
        worst = max(result["per_layer_db"][l] for l in result["layers_measured"])
        conditions = []
        for occasion in estimates.values():
            for prb in range(case.n_prb):
                h = occasion["h"][:, :, prb]
                mask = case.prb_table[prb] & 0xFFFF
                layers = [l for l in range(16) if (mask >> l) & 1]
                if len(layers) > 1:
                    gram = h[:, layers].conj().T @ h[:, layers]
                    conditions.append(float(np.linalg.cond(gram)))
        used = 0
        for entry in case.prb_table:
            used |= entry & 0xFFFF
        unmeasured = [l for l in range(16) if (used >> l) & 1 and l not in result["layers_measured"]]
        print(f"check_accuracy: {case.name}: overall {overall:.2f} dB, worst layer {worst:.2f} dB, "
              f"limit -{limit} dB, Gram condition up to {max(conditions):.0f}, "
              f"{stimulus.clipped} clipped samples, {result['floored_prbs_skipped']} PRB packets with a "
              f"floored pivot not measured")
        for layer in result["layers_measured"]:
            print(f"check_accuracy: {case.name}: layer {layer:2d} {result['per_layer_db'][layer]:8.2f} dB")
        record = {"case": case.name, "overall_db": overall, "worst_layer_db": worst,
                  "per_layer_db": {l: float(result["per_layer_db"][l]) for l in result["layers_measured"]},
                  "max_condition": max(conditions),
                  "floored_packets_skipped": result["floored_prbs_skipped"]}
        out = ROOT / "build" / "test" / "model_accuracy"
        out.mkdir(parents=True, exist_ok=True)
        (out / f"{case.name}.json").write_text(json.dumps(record, indent=1) + "\n")
        if unmeasured:
            print(f"check_accuracy: {case.name}: layers {unmeasured} have no REs outside floored PRBs")
        if not (worst <= -limit) or unmeasured:
            print(f"check_accuracy: {case.name} FAILED")
            failures += 1
        else:
            print(f"check_accuracy: {case.name} passed")
    print("check_accuracy: PASS" if failures == 0 else f"check_accuracy: FAIL ({failures})")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
