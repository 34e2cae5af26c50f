"""Float64 references of the calibration and SINR options."""

import numpy as np

import cal_channel
import esm_options
import float_ref
from hdl import P

FULL_SCALE = 32768.0


# Calibration
def cal_float(case, pilots, re, im, valid, stepping=True):
    """Corrections of every completed run from the int16 port samples, in float64.

    Float FFT (float_ref.frequency_domain), float accumulation over the transmitting antenna's
    subcarriers, float sweeps with the pair rules of the specification. Returns a list of
    {"b" [64, S], "flagged", "valid"} per run.
    """
    settings = cal_channel.CalSettings(case)
    schedule = cal_channel.run_schedule(case, settings)
    n_sb = settings.subbands
    pilot_re, pilot_im = pilots
    k = np.arange(case.n_sc)
    subband_of_k = (k // 12) // max(settings.sb_prbs, 1)
    length = 4 * settings.run_groups()
    runs = {}
    for (slot_index, s), (group, step, run) in sorted(schedule.items()):
        if run is None:
            continue
        entry = runs.setdefault(run, {"sums": {}, "ok": {}, "count": 0})
        entry["count"] += 1
        y, ok = float_ref.frequency_domain(case, re, im, valid, slot_index, s)
        page = case.pages[s]
        p = (pilot_re[page, k] + 1j * pilot_im[page, k]) / FULL_SCALE
        z = y * np.conj(p)[None, :]
        offsets = cal_channel.transmit_offsets(step, stepping)
        sums = entry["sums"].setdefault(group, np.zeros((4, P.NUM_ANT, n_sb), dtype=complex))
        for a in range(4):
            on = (k % 4) == offsets[a]
            for b in range(n_sb):
                sums[a, :, b] += z[:, on & (subband_of_k == b)].sum(axis=1)
        previous = entry["ok"].get(group, np.ones(P.NUM_SLICES, dtype=bool))
        entry["ok"][group] = previous & ok
    results = []
    masked = [bool(m) for m in case.ant_mask]
    for run in sorted(runs):
        entry = runs[run]
        if entry["count"] < length:
            continue
        valid_bits = [[False] * P.NUM_SLICES for _ in range(P.NUM_SLICES)]
        response = [[[None] * n_sb for _ in range(P.NUM_ANT)] for _ in range(P.NUM_ANT)]
        for group, sums in entry["sums"].items():
            for slice_index in range(P.NUM_SLICES):
                valid_bits[group][slice_index] = bool(entry["ok"][group][slice_index])
            for a in range(4):
                for j in range(P.NUM_ANT):
                    for b in range(n_sb):
                        response[4 * group + a][j][b] = sums[a, j, b]
        sweeps = esm_options.sweep_count(settings.sweeps)
        b_float, flagged = solve_float(response, valid_bits, masked, settings.ref, sweeps, n_sb)
        b_converged, _, passes = solve_converged(response, valid_bits, masked, settings.ref, n_sb)
        results.append({"b": b_float, "converged": b_converged, "passes": passes,
                        "flagged": flagged, "valid": valid_bits, "response": response})
    return results


# Float sweeps, their start and their fixed point
CONVERGED_TOLERANCE = 1e-12
CONVERGED_CAP = 20000
FIXED_POINT_LIMIT = 1e-8


def subband_rows(response, partners, b):
    """Normalized rows Q[i, j] and the pair matrix of subband b, both [64, 64] complex."""
    n_ant = P.NUM_ANT
    rows = np.zeros((n_ant, n_ant), dtype=complex)
    cross = np.zeros((n_ant, n_ant), dtype=complex)
    power = np.zeros((n_ant, n_ant))
    for i in range(n_ant):
        for j in partners[i]:
            cross[i, j] = response[i][j][b] * np.conj(response[j][i][b])
            power[i, j] = abs(response[j][i][b]) ** 2
        denominator = power[i].sum()
        if denominator > 0:
            rows[i] = cross[i] / denominator
    return rows, cross, power


def start_float(cross, power, partners, flagged, ref):
    """Start values of one subband: phase 1 from the pair with the reference, phase 2 through it."""
    n_ant = P.NUM_ANT
    x = np.ones(n_ant, dtype=complex)
    eligible = [i for i in range(n_ant) if i != ref and not flagged[i]]

    # Start from the own pair with the reference
    first = [i for i in eligible if i // 4 != ref // 4 and ref in partners[i] and power[i, ref] > 0]
    for i in first:
        x[i] = cross[i, ref] / power[i, ref]

    # Start the rest through the first phase
    for i in eligible:
        if i in first:
            continue
        through = [j for j in first if j in partners[i]]
        denominator = sum(power[i, j] for j in through)
        if through and denominator > 0:
            x[i] = sum(x[j] * cross[i, j] for j in through) / denominator
    return x, first


def sweep_float(x, rows, active, ref, corrected=True):
    """One Gauss-Seidel sweep in ascending antenna order, in place, followed by the common-mode
    correction unless corrected is False. Returns the largest relative change."""
    before = x.copy()
    for i in active:
        if i == ref:
            continue
        x[i] = rows[i] @ x
    if corrected:
        common_mode(x, rows, active, ref)
    solved = [i for i in active if i != ref]
    if not solved:
        return 0.0
    return float(np.max(np.abs(x[solved] - before[solved]) / np.maximum(np.abs(x[solved]), 1e-300)))


def common_mode(x, rows, active, ref):
    """Scale every solved b by alpha = <u, Q_R> / <u, A u>, in place, and return alpha.

    A u is u minus the rows applied to every b but the reference's, so alpha is 1 at the fixed point.
    A zero denominator leaves b unchanged.
    """
    solved = [i for i in active if i != ref]
    if not solved:
        return 1.0
    others = x.copy()
    others[ref] = 0
    applied = x[solved] - rows[solved] @ others
    numerator = np.sum(np.conj(x[solved]) * rows[solved, ref])
    denominator = np.sum(np.conj(x[solved]) * applied)
    alpha = numerator / denominator if denominator != 0 else 1.0
    x[solved] *= alpha
    return alpha


def solve_float(response, valid, masked, ref, sweeps, n_subbands, start=True, corrected=True):
    """Float sweeps on complex responses h[i][j][b] (None where unread).

    Starts from the two-phase start (or from 1 with start False) and runs the given sweeps, each
    with the common-mode correction unless corrected is False.
    Returns b [64, S] (NaN for a flagged antenna) and the flagged antennas.
    """
    partners, flagged = pairs(valid, masked)
    active = [i for i in range(P.NUM_ANT) if partners[i]]
    result = np.full((P.NUM_ANT, n_subbands), np.nan + 0j)
    for b in range(n_subbands):
        rows, cross, power = subband_rows(response, partners, b)
        x = start_float(cross, power, partners, flagged, ref)[0] if start else np.ones(P.NUM_ANT, complex)
        for _ in range(sweeps):
            sweep_float(x, rows, active, ref, corrected)
        for i in range(P.NUM_ANT):
            if not flagged[i]:
                result[i, b] = x[i]
    return result, flagged


def solve_converged(response, valid, masked, ref, n_subbands, corrected=False):
    """Fixed point of the sweep formula: float sweeps until no b moves by more than
    CONVERGED_TOLERANCE (relative) in a sweep. Missing that within CONVERGED_CAP sweeps is an error.

    The plain sweeps define the target. With corrected set, each sweep carries the common-mode
    correction, which must reach the same fixed point.
    Returns b [64, S], the flagged antennas and the sweeps taken per subband.
    """
    partners, flagged = pairs(valid, masked)
    active = [i for i in range(P.NUM_ANT) if partners[i]]
    result = np.full((P.NUM_ANT, n_subbands), np.nan + 0j)
    passes = []
    for b in range(n_subbands):
        rows, cross, power = subband_rows(response, partners, b)
        x = start_float(cross, power, partners, flagged, ref)[0]
        for count in range(1, CONVERGED_CAP + 1):
            if sweep_float(x, rows, active, ref, corrected) <= CONVERGED_TOLERANCE:
                break
        else:
            raise RuntimeError(f"float sweeps of subband {b} did not converge to {CONVERGED_TOLERANCE} "
                               f"within {CONVERGED_CAP} sweeps")
        passes.append(count)
        for i in range(P.NUM_ANT):
            if not flagged[i]:
                result[i, b] = x[i]
    return result, flagged, passes


def sweeps_to_target(response, valid, masked, ref, n_subbands, converged, phase_limit, db_limit,
                     start=True, corrected=True, cap=CONVERGED_CAP):
    """Fewest float sweeps after which every solved b is within the limits of the converged b."""
    partners, flagged = pairs(valid, masked)
    active = [i for i in range(P.NUM_ANT) if partners[i]]
    solved = [i for i in range(P.NUM_ANT) if not flagged[i] and i != ref]
    worst = 0
    for b in range(n_subbands):
        rows, cross, power = subband_rows(response, partners, b)
        x = start_float(cross, power, partners, flagged, ref)[0] if start else np.ones(P.NUM_ANT, complex)
        for count in range(cap + 1):
            if count:
                sweep_float(x, rows, active, ref, corrected)
            ratio = x[solved] / converged[solved, b]
            if np.all(np.abs(np.degrees(np.angle(ratio))) <= phase_limit) and \
                    np.all(np.abs(20 * np.log10(np.abs(ratio))) <= db_limit):
                break
        else:
            raise RuntimeError(f"float sweeps of subband {b} did not reach the limits within {cap} sweeps")
        worst = max(worst, count)
    return worst


def pairs(valid, masked):
    """Valid-pair sets V_i and flagged antennas, with the pair rules of the specification."""
    partners = [[j for j in range(P.NUM_ANT) if esm_options.pair_valid(valid, masked, i, j)]
                for i in range(P.NUM_ANT)]
    flagged = [bool(masked[i]) or not partners[i] for i in range(P.NUM_ANT)]
    return partners, flagged


def compare(estimate, reference, flagged, ref, common=False):
    """Worst phase error (degrees) and magnitude error (dB) over the solved antennas.

    With common set, a complex factor per subband (the mean ratio) is taken out first, because a
    factor shared by every antenna does not change the calibrated channel's direction.
    """
    worst_phase, worst_db = 0.0, 0.0
    where = None
    solved = [i for i in range(P.NUM_ANT) if not flagged[i] and i != ref]
    factor = np.ones(reference.shape[1], dtype=complex)
    if common and solved:
        factor = np.mean(estimate[solved] / reference[solved], axis=0)
    for i in solved:
        for b in range(reference.shape[1]):
            ratio = estimate[i, b] / reference[i, b] / factor[b]
            phase = abs(np.degrees(np.angle(ratio)))
            db = abs(20 * np.log10(abs(ratio)))
            if phase > worst_phase:
                worst_phase, where = phase, (i, b)
            worst_db = max(worst_db, db)
    return worst_phase, worst_db, where


# SINR
def sinr_float(h, rho, mask):
    """Per-layer SINR (linear) of regularized zero-forcing for one PRB, NaN outside the mask."""
    import scipy.linalg
    layers = [l for l in range(16) if (mask >> l) & 1]
    result = np.full(16, np.nan)
    if not layers:
        return result
    hp = h[:, layers]
    regularized = hp.conj().T @ hp + rho * np.eye(len(layers))
    factor = scipy.linalg.cholesky(regularized, lower=True)
    inverse_factor = scipy.linalg.solve_triangular(factor, np.eye(len(layers)), lower=True)
    diagonal = np.sum(np.abs(inverse_factor) ** 2, axis=0)
    result[layers] = 1.0 / (rho * diagonal) - 1.0
    return result


def float_occasions(case, stimulus):
    """Float estimate of every occasion of every slot, keyed like the model's occasions."""
    result = {}
    for slot_index in range(len(case.slot_numbers)):
        for occasion in case.occasions():
            result[(slot_index, tuple(occasion))] = float_ref.estimate(
                case, stimulus.pilots, occasion, slot_index, stimulus.re, stimulus.im, stimulus.valid)
    return result


def sinr_errors(case, stimulus, beats):
    """SINR code minus float64 SINR in dB per layer, over beats of PRBs without a floored pivot.

    Returns the errors per layer, the worst (error, slot, PRB, layer, model dB, float dB), the
    number of PRBs skipped for a floored pivot and of values whose float SINR is not positive.
    """
    estimates = float_occasions(case, stimulus)
    errors = {layer: [] for layer in range(16)}
    floored, not_positive = 0, 0
    worst = (0.0, None)
    for beat in beats:
        if beat["codes"] is None:
            continue
        if beat["floored"]:
            floored += 1
            continue
        estimate = estimates[beat["occasion"]]
        prb = beat["prb"]
        rho = float_ref.regularization(case, estimate["noise"], estimate["count"])[prb]
        reference = sinr_float(estimate["h"][:, :, prb], rho, beat["mask"])
        for layer in range(16):
            if not (beat["mask"] >> layer) & 1:
                continue
            if not reference[layer] > 0:
                not_positive += 1
                continue
            float_db = 10 * np.log10(reference[layer])
            error = beat["codes"][layer] / 256 - float_db
            errors[layer].append(error)
            if abs(error) > worst[0]:
                worst = (abs(error), beat["slot"], prb, layer, beat["codes"][layer] / 256, float_db)
    return errors, worst, floored, not_positive


def cal_errors(case, stimulus, solves):
    """Per solved run: worst phase and magnitude of the model against float64 and of both against
    the true chains, as a dict."""
    reference = cal_float(case, stimulus.pilots, stimulus.re, stimulus.im, stimulus.valid)
    truth = stimulus.cal.truth(case)
    results = []
    for run, floating in zip(solves, reference):
        result = run["result"]
        flagged = result["flagged"]
        n_sb = run["desc"]["cal_subband"]
        bit_true = np.array([[complex(*result["cor"][i][b]) / 2 ** esm_options.COR_FRAC for b in range(n_sb)]
                             for i in range(P.NUM_ANT)])
        results.append({
            "model_float": compare(bit_true, floating["b"], flagged, case.cal_ref)[:2],
            "model_converged": compare(bit_true, floating["converged"], flagged, case.cal_ref)[:2],
            "float_truth": compare(floating["b"], truth, flagged, case.cal_ref)[:2],
            "model_truth": compare(bit_true, truth, flagged, case.cal_ref)[:2],
            "flagged_same": flagged == floating["flagged"]})
    return results, len(reference)


# Sweep study
STUDY_SNR_DB = (10, 15, 20, 25, 30, 35)
STUDY_REFS = (2, 37)


def study_case(base, snr_db, ref, seed, rng):
    """A 16-group case of the study: chains over +-6 dB including the reference, one masked antenna."""
    import channel
    config = dict(base)
    masked = int(rng.choice([i for i in range(P.NUM_ANT) if i != ref]))
    config.update(name=f"study_{snr_db}_{ref}_{seed}", seed=seed, cal_ref=ref, masked_antennas=[masked])
    config["calibration"] = dict(base["calibration"], groups=16, snr_db=snr_db, chain_db=6.0,
                                 delay_ns=50.0, seed=seed + 104729)
    return channel.Case(config)


def fixed_point_distance(run, masked, ref, n_subbands):
    """Largest relative distance between the fixed points of the corrected and the plain sweeps,
    and the corrected sweeps that reached it."""
    corrected, flagged, passes = solve_converged(run["response"], run["valid"], masked, ref, n_subbands,
                                                 corrected=True)
    solved = [i for i in range(P.NUM_ANT) if not flagged[i] and i != ref]
    plain = run["converged"][solved]
    return float(np.max(np.abs(corrected[solved] - plain) / np.abs(plain))), max(passes)


def sweep_study(base, seeds, phase_limit=0.5, db_limit=0.05, log=print):
    """Float sweeps that reach the limits of the converged solution from the start, with and without
    the common-mode correction, and from 1 with it."""
    import channel
    rng = np.random.default_rng(seeds[0])
    rows = []
    for snr_db in STUDY_SNR_DB:
        for ref in STUDY_REFS:
            for seed in seeds:
                case = study_case(base, snr_db, ref, seed, rng)
                stimulus = channel.Stimulus(case)
                masked = [bool(m) for m in case.ant_mask]
                for run in cal_float(case, stimulus.pilots, stimulus.re, stimulus.im, stimulus.valid):
                    arguments = (run["response"], run["valid"], masked, ref, case.cal_subband,
                                 run["converged"], phase_limit, db_limit)
                    started = sweeps_to_target(*arguments)
                    plain = sweeps_to_target(*arguments, corrected=False)
                    from_one = sweeps_to_target(*arguments, start=False)
                    distance, corrected_passes = fixed_point_distance(run, masked, ref, case.cal_subband)
                    row = {"snr_db": snr_db, "ref": ref, "seed": seed, "masked": case.config["masked_antennas"][0],
                           "converged_passes": max(run["passes"]), "corrected_passes": corrected_passes,
                           "fixed_point_distance": distance, "from_start": started,
                           "from_start_plain": plain, "from_one": from_one}
                    log(f"float_options: {snr_db} dB, reference {ref}, seed {seed}, antenna {row['masked']} "
                        f"masked: {started} corrected sweeps from the start ({plain} without the correction, "
                        f"{from_one} from 1), fixed points {distance:.1e} apart after {corrected_passes} "
                        f"corrected and {row['converged_passes']} plain sweeps", flush=True)
                    rows.append(row)
    return rows


def main():
    import argparse
    import json
    from pathlib import Path
    parser = argparse.ArgumentParser(description="Float64 sweeps that reach the calibration target")
    parser.add_argument("base", help="case configuration (JSON) whose carrier the study uses")
    parser.add_argument("--seeds", type=int, nargs="+", default=[1, 2])
    parser.add_argument("--sweeps", type=int, default=esm_options.DEFAULT_SWEEPS,
                        help="sweeps that must reach the limits")
    parser.add_argument("--out", help="JSON file of the study's rows")
    arguments = parser.parse_args()
    base = json.loads(Path(arguments.base).read_text())
    rows = sweep_study(base, arguments.seeds)
    worst = max(row["from_start"] for row in rows)
    distance = max(row["fixed_point_distance"] for row in rows)
    print(f"float_options: {len(rows)} runs, at most {worst} corrected float sweeps from the start reach "
          f"0.5 deg and 0.05 dB of the converged solution (at most {max(r['from_one'] for r in rows)} from 1, "
          f"{max(r['from_start_plain'] for r in rows)} without the correction)")
    print(f"float_options: plain sweeps converge to {CONVERGED_TOLERANCE} in at most "
          f"{max(r['converged_passes'] for r in rows)} sweeps, corrected sweeps in at most "
          f"{max(r['corrected_passes'] for r in rows)}, and their fixed points are at most {distance:.1e} "
          f"apart (relative), limit {FIXED_POINT_LIMIT:.0e}")
    if arguments.out:
        Path(arguments.out).write_text(json.dumps(rows, indent=1) + "\n")
    passed = worst <= arguments.sweeps and distance <= FIXED_POINT_LIMIT
    print(f"float_options: {'PASS' if passed else 'FAIL'}: {worst} sweeps needed, {arguments.sweeps} "
          f"configured by default")
    return 0 if passed else 1


if __name__ == "__main__":
    import sys
    sys.exit(main())
