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
        b_float, flagged = esm_options.solve_float(response, valid_bits, masked, settings.ref,
                                                   settings.sweeps, n_sb)
        results.append({"b": b_float, "flagged": flagged, "valid": valid_bits})
    return results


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
        bit_true = np.array([[complex(*result["cor"][i][b]) / 8192 for b in range(n_sb)]
                             for i in range(P.NUM_ANT)])
        results.append({
            "model_float": compare(bit_true, floating["b"], flagged, case.cal_ref)[:2],
            "float_truth": compare(floating["b"], truth, flagged, case.cal_ref)[:2],
            "model_truth": compare(bit_true, truth, flagged, case.cal_ref)[:2],
            "flagged_same": flagged == floating["flagged"]})
    return results, len(reference)
