#!/usr/bin/env python3
"""Calibration corrections of the bit-true model against float64 and against the true chains."""

import argparse
import copy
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

PHASE_LIMIT = 0.5
DB_LIMIT = 0.05
CONVERGED_SWEEPS = 400


def corrections(result, n_subbands):
    return np.array([[complex(*result["cor"][i][b]) / 8192 for b in range(n_subbands)]
                     for i in range(64)])


def model_run(case):
    stimulus = channel.Stimulus(case)
    layout = run_case.slot_layout(case, stimulus)
    model = esm_model.Model(run_case.model_inputs(case, stimulus, layout), log=lambda *_: None)
    model.run()
    options = esm_options.OptionModel(case, model, log=lambda *_: None).run()
    return stimulus, options


def with_calibration(case, **changes):
    config = copy.deepcopy(case.config)
    for key, value in changes.items():
        if key in ("cal_sweeps",):
            config[key] = value
        else:
            config["calibration"][key] = value
    return channel.Case(config)


def check_case(case, stepping_check):
    settings = case.config["calibration"]
    print(f"check_cal: {case.name}, calibration SNR {settings.get('snr_db')} dB, "
          f"{case.cal_subband} subbands of {case.cal_sb_prbs} PRBs, {case.cal_sweeps} sweeps", flush=True)
    stimulus, options = model_run(case)
    reference = float_options.cal_float(case, stimulus.pilots, stimulus.re, stimulus.im, stimulus.valid)
    truth = stimulus.cal.truth(case)
    if len(reference) != len(options.solves) or not options.solves:
        print(f"check_cal: {case.name}: {len(options.solves)} solves in the model, "
              f"{len(reference)} in the float reference")
        return False, {}
    passed = True
    record = {"case": case.name, "runs": []}
    for index, (run, floating) in enumerate(zip(options.solves, reference)):
        result = run["result"]
        flagged = result["flagged"]
        if flagged != floating["flagged"]:
            print(f"check_cal: {case.name}: run {index}: flagged antennas differ from the float reference")
            passed = False
        solved = [i for i in range(64) if not flagged[i]]
        bit_true = corrections(result, case.cal_subband)
        phase, db, where = float_options.compare(bit_true, floating["b"], flagged, case.cal_ref)
        truth_phase, truth_db, _ = float_options.compare(floating["b"], truth, flagged, case.cal_ref)
        model_truth_phase, model_truth_db, _ = float_options.compare(bit_true, truth, flagged, case.cal_ref)
        common_phase, common_db, _ = float_options.compare(floating["b"], truth, flagged, case.cal_ref,
                                                           common=True)
        smallest = float(np.min(np.abs(bit_true[solved]))) if solved else float("nan")
        print(f"check_cal: {case.name}: run {index}: {len(solved)} antennas solved, "
              f"{sum(flagged)} flagged, {result['excluded']} pairs excluded, smallest |c| {smallest:.3f}")
        print(f"check_cal: {case.name}: run {index}: model against float64: worst phase {phase:.4f} deg"
              f"{f' (antenna {where[0]}, subband {where[1]})' if where else ''}, worst magnitude "
              f"{db:.5f} dB, limits {PHASE_LIMIT} deg and {DB_LIMIT} dB")
        print(f"check_cal: {case.name}: run {index}: after {case.cal_sweeps} sweeps, against the true "
              f"chains: float64 {truth_phase:.3f} deg {truth_db:.4f} dB, model {model_truth_phase:.3f} deg "
              f"{model_truth_db:.4f} dB, float64 without a common factor per subband {common_phase:.3f} deg "
              f"{common_db:.4f} dB (reported, not checked)")
        ok = phase <= PHASE_LIMIT and db <= DB_LIMIT
        passed &= ok
        record["runs"].append({"phase_deg": phase, "magnitude_db": db, "truth_phase_deg": truth_phase,
                               "truth_magnitude_db": truth_db, "model_truth_phase_deg": model_truth_phase,
                               "model_truth_magnitude_db": model_truth_db,
                               "common_truth_phase_deg": common_phase, "common_truth_magnitude_db": common_db,
                               "solved": len(solved),
                               "flagged": int(sum(flagged)), "excluded": result["excluded"]})

    # Converged float sweeps with and without comb stepping, against the true chains
    if stepping_check:
        errors = {}
        for stepping in (True, False):
            variant = with_calibration(case, stepping=stepping, cal_sweeps=CONVERGED_SWEEPS)
            variant_stimulus = channel.Stimulus(variant)
            runs = float_options.cal_float(variant, variant_stimulus.pilots, variant_stimulus.re,
                                           variant_stimulus.im, variant_stimulus.valid, stepping=stepping)
            errors[stepping] = float_options.compare(runs[0]["b"], variant_stimulus.cal.truth(variant),
                                                     runs[0]["flagged"], variant.cal_ref)[:2]
            print(f"check_cal: {case.name}: {CONVERGED_SWEEPS} float sweeps "
                  f"{'with' if stepping else 'without'} comb stepping against the true chains: "
                  f"{errors[stepping][0]:.3f} deg, {errors[stepping][1]:.4f} dB", flush=True)
        removed = errors[True][0] <= PHASE_LIMIT and errors[False][0] > 2 * errors[True][0] \
            and errors[False][0] > PHASE_LIMIT
        print(f"check_cal: {case.name}: comb stepping {'removes' if removed else 'does NOT remove'} the "
              f"chain-delay phase error ({errors[False][0]:.3f} deg without, {errors[True][0]:.3f} deg with)")
        record["stepping"] = {"with_deg": errors[True][0], "without_deg": errors[False][0],
                              "with_db": errors[True][1], "without_db": errors[False][1]}
        passed &= removed
    return passed, record


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("cases", nargs="+", help="case configurations (JSON) with calibration")
    parser.add_argument("--stepping", action="store_true",
                        help="also compare converged float sweeps with and without comb stepping")
    arguments = parser.parse_args()
    failures = 0
    out = ROOT / "build" / "test" / "model_cal"
    out.mkdir(parents=True, exist_ok=True)
    for path in arguments.cases:
        case = channel.load_case(path)
        if not case.config.get("calibration"):
            print(f"check_cal: {case.name} has no calibration")
            failures += 1
            continue
        passed, record = check_case(case, arguments.stepping)
        (out / f"{case.name}.json").write_text(json.dumps(record, indent=1, default=float) + "\n")
        print(f"check_cal: {case.name} {'passed' if passed else 'FAILED'}", flush=True)
        failures += not passed
    print("check_cal: PASS" if failures == 0 else f"check_cal: FAIL ({failures})")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
