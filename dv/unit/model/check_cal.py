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


def corrections(result, n_subbands):
    return np.array([[complex(*result["cor"][i][b]) / 2 ** esm_options.COR_FRAC for b in range(n_subbands)]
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
    config["calibration"].update(changes)
    return channel.Case(config)


def check_case(case, stepping_check, target):
    settings = case.config["calibration"]
    sweeps = esm_options.sweep_count(case.cal_sweeps)
    masked = [i for i in range(64) if case.ant_mask[i]]
    print(f"check_cal: {case.name}, calibration SNR {settings.get('snr_db')} dB, chains over +-"
          f"{settings.get('chain_db', 6)} dB, reference {case.cal_ref}, masked {masked}, "
          f"{case.cal_subband} subbands of {case.cal_sb_prbs} PRBs, {sweeps} sweeps", flush=True)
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
        ref = case.cal_ref
        saturated = int(sum(sum(row) for row in result["saturated"]))

        # Compare with the converged float64 solution
        phase, db, where = float_options.compare(bit_true, floating["converged"], flagged, ref)
        same_phase, same_db, _ = float_options.compare(bit_true, floating["b"], flagged, ref)
        float_phase, float_db, _ = float_options.compare(floating["b"], floating["converged"], flagged, ref)
        needed = float_options.sweeps_to_target(
            floating["response"], floating["valid"], [bool(m) for m in case.ant_mask], ref,
            case.cal_subband, floating["converged"], PHASE_LIMIT, DB_LIMIT)
        needed_plain = float_options.sweeps_to_target(
            floating["response"], floating["valid"], [bool(m) for m in case.ant_mask], ref,
            case.cal_subband, floating["converged"], PHASE_LIMIT, DB_LIMIT, corrected=False)

        # Compare the start values with the float64 start
        partners, _ = float_options.pairs(floating["valid"], [bool(m) for m in case.ant_mask])
        float_start = np.zeros((64, case.cal_subband), dtype=complex)
        for b in range(case.cal_subband):
            _, cross, power = float_options.subband_rows(floating["response"], partners, b)
            float_start[:, b] = float_options.start_float(cross, power, partners, flagged, ref)[0]
        bit_start = np.array([[complex(*result["start"][b]["b"][i]) / 2 ** 18 for b in range(case.cal_subband)]
                              for i in range(64)])
        start_phase, start_db, _ = float_options.compare(bit_start, float_start, flagged, ref)
        print(f"check_cal: {case.name}: run {index}: start values against the float64 start: "
              f"{start_phase:.4f} deg {start_db:.5f} dB (phase 1: {len(result['start'][0]['first'])} antennas)")
        ok_start = start_phase <= PHASE_LIMIT and start_db <= DB_LIMIT

        # Report the distance from the true chain ratios
        truth_phase, truth_db, _ = float_options.compare(floating["converged"], truth, flagged, ref)
        model_truth_phase, model_truth_db, _ = float_options.compare(bit_true, truth, flagged, ref)
        common_phase, common_db, _ = float_options.compare(floating["converged"], truth, flagged, ref,
                                                           common=True)
        smallest = float(np.min(np.abs(bit_true[solved]))) if solved else float("nan")
        largest = float(np.max(np.abs(bit_true[solved]))) if solved else float("nan")
        print(f"check_cal: {case.name}: run {index}: {len(solved)} antennas solved, "
              f"{sum(flagged)} flagged, {result['excluded']} pairs excluded, {saturated} corrections "
              f"saturated, |c| from {smallest:.3f} to {largest:.3f}")
        print(f"check_cal: {case.name}: run {index}: model against the converged float64 solution "
              f"({max(floating['passes'])} float sweeps to converge): worst phase {phase:.4f} deg"
              f"{f' (antenna {where[0]}, subband {where[1]})' if where else ''}, worst magnitude "
              f"{db:.5f} dB, limits {PHASE_LIMIT} deg and {DB_LIMIT} dB")
        print(f"check_cal: {case.name}: run {index}: float64 after the same {sweeps} sweeps against "
              f"the converged solution {float_phase:.4f} deg {float_db:.5f} dB, model against it "
              f"{same_phase:.4f} deg {same_db:.5f} dB; float64 from the start needs {needed} sweeps "
              f"to reach the limits ({needed_plain} without the common-mode correction)")
        print(f"check_cal: {case.name}: run {index}: against the true chains: converged float64 "
              f"{truth_phase:.3f} deg {truth_db:.4f} dB (subband averaging), model {model_truth_phase:.3f} "
              f"deg {model_truth_db:.4f} dB, converged float64 without a common factor per subband "
              f"{common_phase:.3f} deg {common_db:.4f} dB (reported, not checked)")
        if not ok_start:
            print(f"check_cal: {case.name}: run {index}: start values differ from the float64 start")
            passed = False
        if target == "same":
            ok = same_phase <= PHASE_LIMIT and same_db <= DB_LIMIT
            print(f"check_cal: {case.name}: run {index}: checked against float64 after the same sweeps "
                  f"(the converged figures are reported)")
        else:
            ok = phase <= PHASE_LIMIT and db <= DB_LIMIT
        passed &= ok
        record["runs"].append({"phase_deg": phase, "magnitude_db": db, "start_phase_deg": start_phase,
                               "start_magnitude_db": start_db,
                               "same_sweeps_phase_deg": same_phase, "same_sweeps_magnitude_db": same_db,
                               "float_sweeps_needed": needed, "plain_sweeps_needed": needed_plain,
                               "converge_passes": max(floating["passes"]),
                               "truth_phase_deg": truth_phase, "truth_magnitude_db": truth_db,
                               "model_truth_phase_deg": model_truth_phase,
                               "model_truth_magnitude_db": model_truth_db,
                               "common_truth_phase_deg": common_phase, "common_truth_magnitude_db": common_db,
                               "solved": len(solved), "saturated": saturated,
                               "flagged": int(sum(flagged)), "excluded": result["excluded"]})

    # Converged float solutions with and without comb stepping, against the true chains
    if stepping_check:
        errors = {}
        for stepping in (True, False):
            variant = with_calibration(case, stepping=stepping)
            variant_stimulus = channel.Stimulus(variant)
            runs = float_options.cal_float(variant, variant_stimulus.pilots, variant_stimulus.re,
                                           variant_stimulus.im, variant_stimulus.valid, stepping=stepping)
            errors[stepping] = float_options.compare(runs[0]["converged"], variant_stimulus.cal.truth(variant),
                                                     runs[0]["flagged"], variant.cal_ref)[:2]
            print(f"check_cal: {case.name}: converged float64 "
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
    parser.add_argument("--target", choices=("converged", "same"), default="converged",
                        help="check against the converged float64 solution (the calibration target) or "
                             "against float64 after the same sweeps")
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
        passed, record = check_case(case, arguments.stepping, arguments.target)
        (out / f"{case.name}.json").write_text(json.dumps(record, indent=1, default=float) + "\n")
        print(f"check_cal: {case.name} {'passed' if passed else 'FAILED'}", flush=True)
        failures += not passed
    print("check_cal: PASS" if failures == 0 else f"check_cal: FAIL ({failures})")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
