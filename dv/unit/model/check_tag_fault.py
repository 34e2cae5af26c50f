#!/usr/bin/env python3
"""Tag fault of a case against a float64 solve of the faulted slice's share."""

import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import channel  # noqa: E402
import esm_model  # noqa: E402
import run_case  # noqa: E402
from hdl import P  # noqa: E402

# Largest change of a faulted RE against the float64 solve, relative to the solve's peak
RELATIVE_LIMIT = 1e-3


def outputs(model, symbol):
    """Layer values of every beat of a first-slot symbol by RE, incomplete flags, PRB exponents."""
    readout = next(r for r in model.readouts if r["slot"] == 0 and r["sym"] == symbol)
    values, flags, exponents = {}, {}, {}
    for prb, beats in readout["packets"]:
        for sc, beat in enumerate(beats):
            out_re, out_im, exponent = beat["values"]
            values[12 * prb + sc] = (out_re + 1j * out_im) * 2.0 ** exponent
            flags[12 * prb + sc] = (beat["tuser"] >> P.LTU_INCOMPLETE_BIT) & 1
            exponents[prb] = exponent
    return readout, values, flags, exponents


def factor_matrix(record):
    """A = L D L^H of the quantized factor record."""
    lower = np.eye(16, dtype=complex)
    for j in range(15):
        for i in range(j + 1, 16):
            lower[i, j] = (record["l_re"][i][j] + 1j * record["l_im"][i][j]) * 2.0 ** record["col_exp"][j]
    dinv = np.array(record["dinv_mant"], dtype=float) * 2.0 ** np.array(record["dinv_exp"], dtype=float)
    return lower @ np.diag(1 / dinv) @ lower.conj().T


def main():
    path = sys.argv[1]
    case = channel.load_case(path)
    fault = case.config.get("tag_fault")
    if not fault:
        print(f"check_tag_fault: {path} has no tag_fault  FAILED")
        return 1
    print(f"check_tag_fault: {case.name}, slice {fault['slice']}, symbol {fault['symbol']}, "
          f"REs {fault['re']} to {fault['re'] + fault['count'] - 1}", flush=True)

    # Run the model with and without the fault
    stimulus = channel.Stimulus(case)
    layout = run_case.slot_layout(case, stimulus)
    inputs = run_case.model_inputs(case, stimulus, layout)
    models = {}
    for name, faults in (("clean", []), ("faulted", [fault])):
        inputs.tag_faults = faults
        models[name] = esm_model.Model(inputs, log=lambda *_: None)
        models[name].run()
    readout, clean, clean_flags, clean_exponents = outputs(models["clean"], fault["symbol"])
    _, faulted, flags, exponents = outputs(models["faulted"], fault["symbol"])
    problems = []
    res = range(fault["re"], fault["re"] + fault["count"])

    # Flags and counters
    if any(clean_flags.values()):
        problems.append("the clean symbol already carries incomplete flags")
    flagged = sorted(k for k, flag in flags.items() if flag)
    if flagged != list(res):
        problems.append(f"incomplete flags on REs {flagged}, expected {list(res)}")
    tag_errors = models["faulted"].counters["TAG_ERR"] - models["clean"].counters["TAG_ERR"]
    if tag_errors != 2 * fault["count"]:
        problems.append(f"TAG_ERR rises by {tag_errors}, expected {2 * fault['count']}")
    if models["faulted"].counters["INCOMPLETE"] != models["clean"].counters["INCOMPLETE"]:
        problems.append("INCOMPLETE changes with the tag fault")

    # The slice's matched-filter share of each faulted RE, solved against the unchanged factor
    occasion = models["clean"].occasions[readout["occasion"]]
    estimate = occasion["estimates"][fault["slice"]]
    symbol = models["clean"].demapped(fault["slice"], 0, fault["symbol"])
    share_re, share_im, share_exp = esm_model.mf_re(
        estimate["h_re"], estimate["h_im"], estimate["exp"], symbol["y_re"], symbol["y_im"],
        symbol["exp"], symbol["ok"])
    worst = 0.0
    for k in res:
        record = occasion["records"][k // 12]
        active = np.array([(record["mask"] >> l) & 1 for l in range(16)], dtype=bool)
        share = (share_re[:, k] + 1j * share_im[:, k]) * 2.0 ** int(share_exp[k])
        if not np.any(share[active]):
            problems.append(f"RE {k}: the faulted slice carries no data")
            continue
        matrix = factor_matrix(record)[np.ix_(active, active)]
        solved = np.linalg.solve(matrix, share[active])
        change = (clean[k] - faulted[k])[active]
        error = np.abs(change - solved).max() / np.abs(solved).max()
        worst = max(worst, error)
        print(f"check_tag_fault: RE {k}: output change against A^-1 b of the slice {error:.2e}")
    if worst > RELATIVE_LIMIT:
        problems.append(f"worst relative error {worst:.2e} above {RELATIVE_LIMIT:.0e}")

    # Every other RE keeps its value, unless the fault moved its PRB's output exponent
    others = [k for k in clean if k not in res and np.any(clean[k] != faulted[k])
              and clean_exponents[k // 12] == exponents[k // 12]]
    if others:
        problems.append(f"REs {others} outside the fault change")
    for problem in problems:
        print(f"check_tag_fault: {problem}  FAILED")
    print("check_tag_fault: PASS" if not problems else "check_tag_fault: FAIL")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
