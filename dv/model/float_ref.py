"""Float64 reference: the same estimator and regularized zero-forcing, without rounding."""

import numpy as np
import scipy.linalg

from hdl import P

FULL_SCALE = 32768.0


def symbol_ok(case, valid, slot_index, s):
    """Per slice: every sample of the symbol was delivered."""
    start = slot_index * case.slot_samples() + case.symbol_start(s)
    stop = start + case.symbol_samples(s)
    per_antenna = valid[:, start:stop].all(axis=1)
    return per_antenna.reshape(P.NUM_SLICES, 4).all(axis=1)


def frequency_domain(case, re, im, valid, slot_index, s):
    """Store-unit bins of the active subcarriers, [antenna, k], and the slice ok flags."""
    n = case.fft_size
    start = slot_index * case.slot_samples() + case.body_start(s)
    x = (re[:, start:start + n] + 1j * im[:, start:start + n]).astype(complex)
    gain = np.array(case.gains, dtype=float) / 2 ** 14
    gain[np.array(case.ant_mask, dtype=bool)] = 0.0
    x = x * gain[:, None] * ((-1.0) ** np.arange(n))[None, :]
    spectrum = np.fft.fft(x, axis=1) * 2.0 ** -(case.log2n - 7)
    ok = symbol_ok(case, valid, slot_index, s)
    y = spectrum[:, case.active_bins()]
    y[np.repeat(~ok, 4)] = 0
    return y, ok


def allocation_sets(case):
    """Coefficient set and in-allocation flags of the seven taps, [layer, prb] and [layer, prb, tap]."""
    n_prb = case.n_prb
    sets = np.zeros((16, n_prb), dtype=int)
    inside = np.zeros((16, n_prb, 7), dtype=bool)
    for layer in range(16):
        mask = [(case.prb_table[p] >> layer) & 1 for p in range(n_prb)]
        boundary = [(case.prb_table[p] >> (16 + layer)) & 1 for p in range(n_prb)]
        for prb in range(n_prb):
            if not mask[prb]:
                continue
            left = 0
            for step in range(1, 4):
                q = prb - step
                if q < 0 or not mask[q] or boundary[q + 1]:
                    break
                left += 1
            right = 0
            for step in range(1, 4):
                q = prb + step
                if q >= n_prb or not mask[q] or boundary[q]:
                    break
                right += 1
            sets[layer, prb] = 4 * left + right
            for tap in range(7):
                inside[layer, prb, tap] = -left <= tap - 3 <= right
    return sets, inside


def estimate(case, pilots, occasion_symbols, slot_index, re, im, valid, spectra=None):
    """H[a, l, prb] in store units and the noise sum and antenna count, for one occasion.

    spectra, when given, maps a symbol number to its (y [antenna, k], slice ok) instead of
    the FFT of the time-domain input.
    """
    pilot_re, pilot_im = pilots
    comb = case.comb
    k = np.arange(case.n_sc)
    products, oks = [], []
    for s in occasion_symbols:
        if spectra is not None:
            y, ok = spectra[s]
        else:
            y, ok = frequency_domain(case, re, im, valid, slot_index, s)
        page = case.pages[s]
        p = (pilot_re[page, k] + 1j * pilot_im[page, k]) / FULL_SCALE
        products.append(y * np.conj(p)[None, :])
        oks.append(ok)
    ok = np.logical_and.reduce(oks)
    two = len(occasion_symbols) == 2
    if two:
        t0 = (products[0] + products[1]) / 2
        t1 = (products[0] - products[1]) / 2
    else:
        t0 = products[0]
        t1 = np.zeros_like(t0)

    n_prb = case.n_prb
    n_pilot = 12 // comb
    n_pair = 2 if comb == 4 else 3
    pair = np.zeros((P.NUM_ANT, 16, n_prb, n_pair), dtype=complex)
    for layer in range(16):
        t = t1 if (two and case.tcode_en and case.tcode[layer]) else t0
        for prb in range(n_prb):
            g = prb % 2 if comb == 4 else 0
            index = 12 * prb + case.comb_off[layer] + comb * np.arange(n_pilot)
            signs = (-1.0) ** (case.fcode[layer] * (g + np.arange(n_pilot)))
            values = t[:, index] * signs[None, :]
            if comb == 4:
                pair[:, layer, prb, 0] = (values[:, 0] + values[:, 1]) / 2
                pair[:, layer, prb, 1] = (values[:, 1] + values[:, 2]) / 2
            else:
                for j in range(3):
                    pair[:, layer, prb, j] = (values[:, 2 * j] + values[:, 2 * j + 1]) / 2
    raw = pair.mean(axis=3)

    sets, inside = allocation_sets(case)
    coefficients = case.smoothing.astype(float) / 2 ** 14
    smooth = np.zeros((P.NUM_ANT, 16, n_prb), dtype=complex)
    for layer in range(16):
        for prb in range(n_prb):
            if not (case.prb_table[prb] >> layer) & 1:
                continue
            for tap in range(7):
                if inside[layer, prb, tap]:
                    smooth[:, layer, prb] += (coefficients[sets[layer, prb], tap]
                                              * raw[:, layer, prb - 3 + tap])

    # Residual energy of the PRB's own pairs, counted antennas only
    masks = np.array([case.prb_table[p] & 0xFFFF for p in range(n_prb)])
    in_mask = ((masks[None, :] >> np.arange(16)[:, None]) & 1).astype(bool)  # [l, prb]
    residual = np.abs(pair - smooth[..., None]) ** 2
    energy = np.where(in_mask[None, :, :, None], residual, 0).sum(axis=(1, 3))  # [a, prb]
    counted = ~np.array(case.ant_mask, dtype=bool) & np.repeat(ok, 4)
    n_layers = in_mask.sum(axis=0)
    scale = np.where(n_layers > 0, 2.0 ** (2 if two else 1) / np.maximum(n_layers * n_pair, 1), 0)
    noise = (energy * counted[:, None]).sum(axis=0) * scale
    count = np.full(n_prb, counted.sum())

    smooth[np.repeat(~ok, 4)] = 0
    return {"h": smooth, "noise": noise, "count": count, "ok": ok, "raw": raw, "pair": pair}


def regularization(case, noise, count):
    if case.noise_ovr_en:
        exponent = case.noise_ovr_exp - 256 if case.noise_ovr_exp >= 128 else case.noise_ovr_exp
        return np.full(noise.shape, case.noise_ovr_mant * 2.0 ** exponent)
    per_antenna = np.where(count > 0, noise / np.maximum(count, 1), 0.0)
    return case.noise_scale / 2 ** 14 * per_antenna


def detect(case, estimate_result, y):
    """Regularized zero-forcing of one data symbol, x[l, k] (NaN outside the masks)."""
    h = estimate_result["h"]
    rho = regularization(case, estimate_result["noise"], estimate_result["count"])
    x = np.full((16, case.n_sc), np.nan + 0j)
    details = []
    for prb in range(case.n_prb):
        mask = case.prb_table[prb] & 0xFFFF
        layers = [l for l in range(16) if (mask >> l) & 1]
        if not layers:
            details.append(None)
            continue
        hp = h[:, layers, prb]
        gram = hp.conj().T @ hp
        regularized = gram + rho[prb] * np.eye(len(layers))
        factor = scipy.linalg.cholesky(regularized, lower=True)
        columns = slice(12 * prb, 12 * prb + 12)
        b = hp.conj().T @ y[:, columns]
        z = scipy.linalg.solve_triangular(factor, b, lower=True)
        x[layers, columns] = scipy.linalg.solve_triangular(factor.conj().T, z, lower=False)
        details.append({"gram": gram, "rho": rho[prb], "factor": factor})
    return x, details


def symbol_plan(case):
    """Per slot and data symbol: the occasion (slot index, symbols) whose factor it uses."""
    plan = {}
    latest = None
    for slot_index in range(len(case.slot_numbers)):
        occasions = case.occasions()
        first = occasions[0] if occasions else None
        for s in range(P.SYM_PER_SLOT):
            for occasion in occasions:
                if occasion[-1] == s:
                    latest = (slot_index, tuple(occasion))
            if case.symbol_types[s] != P.SYMT_DATA:
                continue
            if first is not None and s < first[0]:
                plan[(slot_index, s)] = (slot_index, tuple(first))
            elif latest is not None:
                plan[(slot_index, s)] = latest
    return plan


def reference(case, pilots, re, im, valid):
    """Float layer estimates per (slot index, data symbol)."""
    estimates = {}
    results = {}
    for (slot_index, s), occasion in symbol_plan(case).items():
        if occasion not in estimates:
            estimates[occasion] = estimate(case, pilots, list(occasion[1]), occasion[0], re, im, valid)
        y, _ = frequency_domain(case, re, im, valid, slot_index, s)
        results[(slot_index, s)], _ = detect(case, estimates[occasion], y)
    return results, estimates
