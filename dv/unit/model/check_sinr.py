#!/usr/bin/env python3
"""SINR codes of the bit-true model against the float64 SINR of the same estimator."""

import argparse
import json
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import channel  # noqa: E402
import esm_model  # noqa: E402
import esm_options  # noqa: E402
import float_options  # noqa: E402
import run_case  # noqa: E402
from hdl import P  # noqa: E402


def compare_case(case, limit, floored_min, out):
    print(f"check_sinr: {case.name}, {case.channel.get('model', 'iid')} channel, "
          f"{case.channel.get('snr_db')} dB SNR", flush=True)
    stimulus = channel.Stimulus(case)
    layout = run_case.slot_layout(case, stimulus)
    model = esm_model.Model(run_case.model_inputs(case, stimulus, layout), log=lambda *_: None)
    model.run()
    options = esm_options.OptionModel(case, model, log=lambda *_: None)
    options.run_sinr()
    # Floored flags in TUSER are those of the factor record
    flag_mismatch = 0
    for beat in options.sinr_beats:
        if beat["codes"] is None:
            continue
        flags = (beat["tuser"] >> P.STU_FLOORED_LSB) & 0xFFFF
        record = model.occasions[beat["occasion"]]["records"][beat["prb"]]
        flag_mismatch += flags != record["floored"]
    worst = (0.0, None)
    errors, worst, floored_skipped, not_positive = float_options.sinr_errors(case, stimulus,
                                                                          options.sinr_beats)
    compared = sum(len(v) for v in errors.values())
    worst = (worst[0], worst[1:] if worst[1] is not None else None)

    per_layer = {layer: float(np.max(np.abs(v))) for layer, v in errors.items() if v}
    mean_db = {layer: float(np.mean(v)) for layer, v in errors.items() if v}
    floored_beats = sum(1 for beat in options.sinr_beats if beat["codes"] is not None and beat["floored"])
    print(f"check_sinr: {case.name}: {floored_beats} beats carry floored flags, "
          f"{flag_mismatch} disagree with their factor record")
    if flag_mismatch or (floored_min is not None and floored_beats < floored_min):
        print(f"check_sinr: {case.name}: floored flags missing (at least {floored_min} expected)")
        return False
    if not per_layer:
        print(f"check_sinr: {case.name}: no layer compared outside floored PRBs")
        return floored_min is not None
    worst_layer = max(per_layer, key=per_layer.get)
    for layer in sorted(per_layer):
        print(f"check_sinr: {case.name}: layer {layer:2d} worst {per_layer[layer]:.4f} dB, "
              f"mean {mean_db[layer]:+.4f} dB")
    print(f"check_sinr: {case.name}: {len(options.sinr_beats)} beats, {compared} layer values compared, "
          f"{floored_skipped} PRBs with a floored pivot not compared, {not_positive} values whose "
          f"float SINR is not positive")
    if worst[1] is not None:
        slot_index, prb, layer, code_db, float_db = worst[1]
        print(f"check_sinr: {case.name}: worst layer {worst_layer}, {worst[0]:.4f} dB at slot {slot_index} "
              f"PRB {prb} layer {layer} (model {code_db:.3f} dB, float {float_db:.3f} dB), limit {limit} dB")
    out.mkdir(parents=True, exist_ok=True)
    (out / f"{case.name}.json").write_text(json.dumps({
        "case": case.name, "worst_error_db": worst[0], "worst_layer": worst_layer,
        "per_layer_worst_db": per_layer, "per_layer_mean_db": mean_db, "compared": compared,
        "floored_prbs_skipped": floored_skipped, "not_positive": not_positive}, indent=1) + "\n")
    return worst[0] <= limit


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("cases", nargs="+", help="case configurations (JSON)")
    parser.add_argument("--limit", type=float, help="error limit in dB for cases without SINR keys")
    arguments = parser.parse_args()
    failures = 0
    for path in arguments.cases:
        case = channel.load_case(path)
        limit = case.expect.get("sinr_error_db_max", arguments.limit)
        if limit is None:
            print(f"check_sinr: {case.name} has no sinr_error_db_max")
            failures += 1
            continue
        case.config["sinr"] = True
        passed = compare_case(case, float(limit), case.expect.get("sinr_floored_min"),
                              ROOT / "build" / "test" / "model_sinr")
        print(f"check_sinr: {case.name} {'passed' if passed else 'FAILED'}", flush=True)
        failures += not passed
    print("check_sinr: PASS" if failures == 0 else f"check_sinr: FAIL ({failures})")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
