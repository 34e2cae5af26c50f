"""Bit-true transaction model of esm_top."""

import numpy as np

import fixed
from fixed import EXP_EMPTY, bitlen, floor_shift, round_shift, sat
from hdl import P


# Ingest
def ingest_gain(re, im, gain, masked):
    """Gained samples and saturation flags of one antenna (int16 in, int16 out)."""
    if masked:
        zero = np.zeros_like(fixed.as_int(re))
        return zero, zero, np.zeros(zero.shape, dtype=bool)
    product_re = fixed.as_int(re) * gain
    product_im = fixed.as_int(im) * gain
    rounded_re = round_shift(product_re, 14)
    rounded_im = round_shift(product_im, 14)
    saturated = fixed.saturates(rounded_re, 16) | fixed.saturates(rounded_im, 16)
    return sat(rounded_re, 16), sat(rounded_im, 16), saturated


# FFT
def twiddle_table():
    e = np.arange(4096)
    return (np.round(65536 * np.cos(2 * np.pi * e / 4096)).astype(np.int64),
            -np.round(65536 * np.sin(2 * np.pi * e / 4096)).astype(np.int64))


TWIDDLE_RE, TWIDDLE_IM = twiddle_table()


def rotate(z_re, z_im, e):
    t_re = TWIDDLE_RE[e]
    t_im = TWIDDLE_IM[e]
    product_re, product_im = fixed.cmul(z_re, z_im, t_re, t_im)
    return round_shift(product_re, 16), round_shift(product_im, 16)


def bitrev(values, bits):
    values = np.asarray(values)
    result = np.zeros_like(values)
    for bit in range(bits):
        result |= ((values >> bit) & 1) << (bits - 1 - bit)
    return result


def fft_path(y_re, y_im, n):
    """Radix-2^2 SDF path of M = N/2 points on [..., M] arrays, in token order."""
    m = n // 2
    y_re, y_im = y_re.copy(), y_im.copy()
    shape = y_re.shape[:-1]
    p = np.arange(m)
    for d in (1024, 512, 256, 128, 64, 32, 16, 8, 4, 2, 1):
        if 2 * d > m:
            continue
        blocks = m // (2 * d)
        view_re = y_re.reshape(shape + (blocks, 2, d))
        view_im = y_im.reshape(shape + (blocks, 2, d))
        top_re, top_im = view_re[..., 0, :].copy(), view_im[..., 0, :].copy()
        bottom_re, bottom_im = view_re[..., 1, :].copy(), view_im[..., 1, :].copy()
        sum_re, sum_im = top_re + bottom_re, top_im + bottom_im
        diff_re, diff_im = top_re - bottom_re, top_im - bottom_im
        if d in (512, 128, 32, 8, 2):
            # Multiply the second half of each difference block by -j
            upper = np.arange(d) >= d // 2
            rotated_re, rotated_im = diff_im, -diff_re
            diff_re = np.where(upper, rotated_re, diff_re)
            diff_im = np.where(upper, rotated_im, diff_im)
        view_re[..., 0, :], view_im[..., 0, :] = sum_re, sum_im
        view_re[..., 1, :], view_im[..., 1, :] = diff_re, diff_im
        y_re = view_re.reshape(shape + (m,))
        y_im = view_im.reshape(shape + (m,))
        if d in (1024, 256, 64, 16, 4):
            e_block = d
            position = p % (4 * e_block)
            r1 = position % e_block
            r2 = (position // e_block) % 2
            h = (position // (2 * e_block)) % 2
            if d == 1024 or (d == 256 and n == 1024):
                h = np.zeros_like(h)
            e = r1 * (h + 2 * r2) * 4096 // (4 * e_block)
            y_re, y_im = rotate(y_re, y_im, e)
    return y_re, y_im


def fft(x_re, x_im):
    """Reorder-store bins [..., N] (int24) and exponents [...] of the gained body samples [..., N]."""
    x_re, x_im = fixed.as_int(x_re), fixed.as_int(x_im)
    n = x_re.shape[-1]
    log2n = int(np.log2(n))
    m = n // 2
    index = np.arange(m)
    sign = np.where(index % 2 == 1, -1, 1)
    first_re, first_im = x_re[..., :m], x_im[..., :m]
    second_re, second_im = x_re[..., m:], x_im[..., m:]
    a_re, a_im = sign * (first_re + second_re), sign * (first_im + second_im)
    b_re, b_im = rotate(sign * (first_re - second_re), sign * (first_im - second_im),
                        index * 4096 // n)
    bins = 2 * bitrev(index, log2n - 1)
    store_re = np.zeros(x_re.shape, dtype=np.int64)
    store_im = np.zeros(x_re.shape, dtype=np.int64)
    for offset, (path_re, path_im) in enumerate(((a_re, a_im), (b_re, b_im))):
        z_re, z_im = fft_path(path_re, path_im, n)
        store_re[..., bins + offset] = sat(round_shift(z_re, log2n - 7), 24)
        store_im[..., bins + offset] = sat(round_shift(z_im, log2n - 7), 24)
    peak = fixed.mag(store_re, store_im).max(axis=-1)
    exponent = np.maximum(0, bitlen(peak) - 15)
    return store_re, store_im, exponent


# Demapper
def demap(store_re, store_im, exponent, ok):
    """Demapped 16-bit samples of the given bins: sat(round_shift(v, e), 16), zero when not ok."""
    e = fixed.as_int(exponent)[..., None]
    y_re = sat(round_shift(store_re, e), 16)
    y_im = sat(round_shift(store_im, e), 16)
    if not ok:
        return np.zeros_like(y_re), np.zeros_like(y_im), np.zeros_like(fixed.as_int(exponent))
    return y_re, y_im, fixed.as_int(exponent)


# Channel estimator
def allocation(prb_table, n_prb):
    """Coefficient set [l, P] and in-allocation flags [l, P, tap] of the smoothing FIR."""
    sets = np.zeros((16, n_prb), dtype=np.int64)
    inside = np.zeros((16, n_prb, 7), dtype=bool)
    for layer in range(16):
        mask = [(prb_table[p] >> layer) & 1 for p in range(n_prb)]
        boundary = [(prb_table[p] >> (16 + layer)) & 1 for p in range(n_prb)]
        for prb in range(n_prb):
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


def noise_k(n_layers, n_pairs):
    return int(np.floor(2 ** 16 / (n_layers * n_pairs) + 0.5))


def chest(desc, prb_table, slice_index, last, first=None):
    """H words, PRB exponents and noise partials of one slice for one occasion.

    last and first are dicts of the demapped pilot symbols: y_re, y_im [4, n_sc], exp [4],
    ok, pilot_re, pilot_im [n_sc]. first is None for a one-symbol occasion.
    Returns h_re, h_im [4, 16, n_prb] int16, exp [n_prb], noise_mant, noise_exp, noise_cnt [n_prb].
    """
    n_prb = desc["n_prb"]
    comb = 4 if desc["comb4"] else 2
    n_pair = 2 if comb == 4 else 3
    n_pilot = 12 // comb

    def products(symbol):
        z_re, z_im = fixed.cmul_conj(symbol["pilot_re"][None, :], symbol["pilot_im"][None, :],
                                     symbol["y_re"], symbol["y_im"])
        return sat(round_shift(z_re, 15), 18), sat(round_shift(z_im, 15), 18)

    z1_re, z1_im = products(last)
    e1 = fixed.as_int(last["exp"])
    two = first is not None
    if two:
        z0_re, z0_im = products(first)
        e0 = fixed.as_int(first["exp"])
        m = np.maximum(e0, e1)
        u0_re, u0_im = floor_shift(z0_re, (m - e0)[:, None]), floor_shift(z0_im, (m - e0)[:, None])
        u1_re, u1_im = floor_shift(z1_re, (m - e1)[:, None]), floor_shift(z1_im, (m - e1)[:, None])
        t0 = (u0_re + u1_re, u0_im + u1_im)
        t1 = (u0_re - u1_re, u0_im - u1_im)
        x = m - 1
        ok = bool(first["ok"]) and bool(last["ok"])
    else:
        t0 = (z1_re, z1_im)
        t1 = (np.zeros_like(z1_re), np.zeros_like(z1_im))
        x = e1
        ok = bool(last["ok"])

    # Frequency despreading: Q[a, l, P, j], raw r[a, l, P]
    prbs = np.arange(n_prb)
    pilots = np.arange(n_pilot)
    pairs = ((0, 1), (1, 2)) if comb == 4 else ((0, 1), (2, 3), (4, 5))
    q_re = np.zeros((4, 16, n_prb, n_pair), dtype=np.int64)
    q_im = np.zeros_like(q_re)
    for layer in range(16):
        use_t1 = two and desc["tcode_en"] and desc["tcode"][layer]
        t_re, t_im = t1 if use_t1 else t0
        g = prbs % 2 if comb == 4 else np.zeros(n_prb, dtype=np.int64)
        index = 12 * prbs[:, None] + desc["comb_off"][layer] + comb * pilots[None, :]
        signs = np.where((desc["fcode"][layer] * (g[:, None] + pilots[None, :])) % 2 == 1, -1, 1)
        v_re = t_re[:, index] * signs[None]
        v_im = t_im[:, index] * signs[None]
        for j, (i0, i1) in enumerate(pairs):
            q_re[:, layer, :, j] = v_re[:, :, i0] + v_re[:, :, i1]
            q_im[:, layer, :, j] = v_im[:, :, i0] + v_im[:, :, i1]
    r_re, r_im = q_re.sum(axis=3), q_im.sum(axis=3)
    if comb == 2:
        r_re, r_im = round_shift(r_re * 43691, 16), round_shift(r_im * 43691, 16)

    # Smoothing across PRBs inside the allocation
    sets, inside = allocation(prb_table, n_prb)
    coefficients = np.array(desc["smooth"], dtype=np.int64)
    masks = np.array([prb_table[p] & 0xFFFF for p in range(n_prb)], dtype=np.int64)
    in_mask = ((masks[None, :] >> np.arange(16)[:, None]) & 1).astype(bool)
    pad_re = np.zeros((4, 16, n_prb + 6), dtype=np.int64)
    pad_im = np.zeros_like(pad_re)
    pad_re[:, :, 3:3 + n_prb] = r_re
    pad_im[:, :, 3:3 + n_prb] = r_im
    acc_re = np.zeros((4, 16, n_prb), dtype=np.int64)
    acc_im = np.zeros_like(acc_re)
    for tap in range(7):
        c = coefficients[sets, tap] * inside[:, :, tap]          # [l, P]
        acc_re += c[None] * pad_re[:, :, tap:tap + n_prb]
        acc_im += c[None] * pad_im[:, :, tap:tap + n_prb]
    hs_re = np.where(in_mask[None], round_shift(acc_re, 14), 0)
    hs_im = np.where(in_mask[None], round_shift(acc_im, 14), 0)

    # PRB exponent and 16-bit coefficients
    x_max = int(x.max())
    shift = (x_max - x)[:, None, None]
    peak = fixed.mag(floor_shift(hs_re, shift), floor_shift(hs_im, shift)).max(axis=(0, 1))
    exp = np.where(peak == 0, EXP_EMPTY, x_max - 2 + bitlen(peak) - 15)
    down = exp[None, None, :] - x[:, None, None] + 2
    h_re = np.where(peak[None, None, :] == 0, 0, sat(round_shift(hs_re, down), 16))
    h_im = np.where(peak[None, None, :] == 0, 0, sat(round_shift(hs_im, down), 16))

    # Noise residual of the PRB's own pairs
    d_re = sat(round_shift(2 * q_re - hs_re[..., None], 4), 18)
    d_im = sat(round_shift(2 * q_im - hs_im[..., None], 4), 18)
    energy = d_re ** 2 + d_im ** 2
    energy = np.where(in_mask[None, :, :, None], energy, 0).sum(axis=(1, 3))   # [a, P]
    antennas = 4 * slice_index + np.arange(4)
    counted = np.array([not desc["ant_mask"][a] for a in antennas])
    noise_mant = np.zeros(n_prb, dtype=np.int64)
    noise_exp = np.full(n_prb, EXP_EMPTY, dtype=np.int64)
    if counted.any():
        y_exp = 2 * x + 4
        y_max = int(y_exp[counted].max())
        total = np.zeros(n_prb, dtype=np.int64)
        for a in range(4):
            if counted[a]:
                total += floor_shift(energy[a], y_max - y_exp[a])
        n_layers = in_mask.sum(axis=0)
        for prb in range(n_prb):
            if n_layers[prb] == 0 or total[prb] == 0:
                continue
            b = int(bitlen(total[prb]))
            sh = max(0, b - 24)
            k = noise_k(int(n_layers[prb]), n_pair)
            noise_mant[prb] = int(floor_shift(int(floor_shift(total[prb], sh)) * k, 16))
            noise_exp[prb] = y_max + sh + (2 if two else 1)
    noise_cnt = np.full(n_prb, int(counted.sum()), dtype=np.int64)

    if not ok:
        h_re = np.zeros_like(h_re)
        h_im = np.zeros_like(h_im)
        exp = np.full(n_prb, EXP_EMPTY, dtype=np.int64)
        noise_mant[:] = 0
        noise_exp[:] = EXP_EMPTY
        noise_cnt[:] = 0
    exp = fixed.exp_limit(exp)
    noise_exp = fixed.exp_limit(noise_exp)
    return {"h_re": h_re, "h_im": h_im, "exp": exp, "noise_mant": noise_mant,
            "noise_exp": noise_exp, "noise_cnt": noise_cnt, "x": x, "hs_re": hs_re,
            "hs_im": hs_im, "ok": ok}


# Matched filter
GRAM_ROWS, GRAM_COLS = np.triu_indices(16)


def mf_re(h_re, h_im, h_exp, y_re, y_im, y_exp, ok):
    """Link lanes of the data REs of one slice and symbol.

    h [4, 16, n_prb] with exponents [n_prb], y [4, n_sc] with exponents [4].
    Returns lanes [16, n_sc] and the exponent per RE [n_sc] (part 0 holds lanes 0 to 7).
    """
    n_sc = y_re.shape[-1]
    prb = np.arange(n_sc) // 12
    h_exp = fixed.as_int(h_exp)[prb]
    if not ok:
        zero = np.zeros((16, n_sc), dtype=np.int64)
        return zero, zero.copy(), np.full(n_sc, EXP_EMPTY, dtype=np.int64)
    y_exp = fixed.as_int(y_exp)
    ey = int(y_exp.max())
    acc_re = np.zeros((16, n_sc), dtype=np.int64)
    acc_im = np.zeros_like(acc_re)
    for a in range(4):
        p_re, p_im = fixed.cmul_conj(h_re[a][:, prb], h_im[a][:, prb],
                                     y_re[a][None, :], y_im[a][None, :])
        acc_re += floor_shift(p_re, ey - int(y_exp[a]))
        acc_im += floor_shift(p_im, ey - int(y_exp[a]))
    empty = h_exp == EXP_EMPTY
    lane_re = np.where(empty[None], 0, sat(round_shift(acc_re, 11), 24))
    lane_im = np.where(empty[None], 0, sat(round_shift(acc_im, 11), 24))
    exp = np.where(empty, EXP_EMPTY, fixed.exp_limit(h_exp + ey + 11))
    return lane_re, lane_im, exp


def mf_gram(h_re, h_im, h_exp):
    """Upper-triangle Gram lanes [136, n_prb] in row-major order and the exponents [n_prb].

    h is [4, 16, n_prb] with exponents [n_prb].
    """
    h_exp = fixed.as_int(h_exp)
    g_re, g_im = fixed.cmul_conj(h_re[:, GRAM_ROWS], h_im[:, GRAM_ROWS],
                                 h_re[:, GRAM_COLS], h_im[:, GRAM_COLS])
    g_re, g_im = g_re.sum(axis=0), g_im.sum(axis=0)
    empty = h_exp == EXP_EMPTY
    lane_re = np.where(empty[None], 0, sat(round_shift(g_re, 11), 24))
    lane_im = np.where(empty[None], 0, sat(round_shift(g_im, 11), 24))
    exp = np.where(empty, EXP_EMPTY, fixed.exp_limit(2 * h_exp + 11))
    return lane_re, lane_im, exp


# Combining network
def comb_node(a, b):
    """One lane node on (re, im, exp) words. Exponents broadcast against the last axis of the lanes.

    The output takes the larger exponent, and the other input is brought to it with an exact
    round_shift. The mantissa grows by one bit instead of the exponent.
    """
    a_re, a_im, a_exp = a
    b_re, b_im, b_exp = b
    a_exp, b_exp = fixed.as_int(a_exp), fixed.as_int(b_exp)
    e = np.maximum(a_exp, b_exp)
    m_re = round_shift(a_re, e - a_exp) + round_shift(b_re, e - b_exp)
    m_im = round_shift(a_im, e - a_exp) + round_shift(b_im, e - b_exp)
    return m_re, m_im, e


def comb_sum(words):
    """Sum of 16 slice words [(re, im, exp)] through the four-level tree, int28 lanes."""
    level = list(words)
    while len(level) > 1:
        level = [comb_node(level[2 * i], level[2 * i + 1]) for i in range(len(level) // 2)]
    return level[0]


def comb_noise_node(a, b):
    """One noise node: one bit of exponent growth and floor_shift of both inputs."""
    a_mant, a_exp = a
    b_mant, b_exp = b
    a_exp, b_exp = fixed.as_int(a_exp), fixed.as_int(b_exp)
    e = np.maximum(a_exp, b_exp) + 1
    mant = floor_shift(a_mant, e - a_exp) + floor_shift(b_mant, e - b_exp)
    both_empty = (a_exp == EXP_EMPTY) & (b_exp == EXP_EMPTY)
    return mant, np.where(both_empty, EXP_EMPTY, np.minimum(e, 127))


def comb_noise(partials):
    """Noise sum of 16 slices [(mant, exp, cnt)] with the noise node rule, and the count."""
    level = [(fixed.as_int(m), fixed.as_int(e)) for m, e, _ in partials]
    while len(level) > 1:
        level = [comb_noise_node(level[2 * i], level[2 * i + 1]) for i in range(len(level) // 2)]
    mant, exp = level[0]
    return mant, exp, sum(fixed.as_int(c) for _, _, c in partials)


# LDL^H engine
def _seed_table():
    table = []
    for i in range(128):
        denominator = 257 + 2 * i
        table.append((2 * 2 ** 20 + denominator) // (2 * denominator))
    return table


SEED = _seed_table()


def _round_shift(x, s):
    """round_shift on Python integers, exact for any shift."""
    if s > 0:
        return (x + (1 << (s - 1))) >> s
    return x << -s


def _floor_shift(x, s):
    return x >> s if s >= 0 else x << -s


def _sat(x, bits):
    return max(-(1 << (bits - 1)), min((1 << (bits - 1)) - 1, x))


def _bitlen(x):
    return int(x).bit_length()


def recip_count(count):
    return 0 if count == 0 else (2 ** 17 + count) // (2 * count)


def reciprocal(d):
    """r and p of a pivot d (1 to 2^25 - 1): 1 / d is about r * 2^(-23 - p)."""
    p = _bitlen(d)
    x = d << (25 - p) if p <= 25 else d >> (p - 25)
    y0 = SEED[(x >> 17) - 128]
    e1 = _round_shift(2 ** 37 - x * y0, 12)
    y1 = _round_shift(y0 * e1, 12)
    e2 = _round_shift(2 ** 49 - x * y1, 24)
    y2 = _round_shift(y1 * e2, 24)
    return min(y2, 2 ** 24 - 1), p


def ldl_factor(gram_re, gram_im, gram_exp, noise_mant, noise_exp, noise_cnt, mask,
               incomplete, noise_ovr_en, noise_scale, noise_ovr_mant, noise_ovr_exp, floor):
    """Factor record of one PRB from its combined Gram (upper triangle [136], row-major)."""
    e_g = int(gram_exp)
    active = [(mask >> l) & 1 == 1 for l in range(16)]

    # Regularization in Gram units with eight fraction bits
    if noise_ovr_en:
        u = int(noise_ovr_mant)
        e_r = int(noise_ovr_exp)
    else:
        u = int(noise_mant) * int(noise_scale) * recip_count(int(noise_cnt))
        e_r = int(noise_exp) - 30
    rho8 = max(0, min(2 ** 48 - 1, _floor_shift(u, e_g - e_r - 8)))

    upper = {}
    for n, (r, c) in enumerate(zip(GRAM_ROWS, GRAM_COLS)):
        upper[(int(r), int(c))] = (int(gram_re[n]), int(gram_im[n]))

    # Normalization to the block exponent
    diag = [upper[(i, i)][0] * 256 + rho8 for i in range(16)]
    m = max([0] + [diag[i] for i in range(16) if active[i]])
    s = _bitlen(m) - 24
    block_exp = _sat(e_g - 8 + s, 8)
    a_re = [[0] * 16 for _ in range(16)]
    a_im = [[0] * 16 for _ in range(16)]
    for i in range(16):
        a_re[i][i] = _round_shift(max(diag[i], 0), s) if active[i] else 2 ** 23
    for c in range(16):
        for r in range(c):
            if active[r] and active[c]:
                g_re, g_im = upper[(r, c)]
                a_re[c][r] = _sat(_round_shift(g_re * 256, s), 26)
                a_im[c][r] = _sat(-_round_shift(g_im * 256, s), 26)
    m_n = _round_shift(m, s)
    floor_n = max(1, (int(floor) * m_n) >> 24)

    # Left-looking LDL^H
    w_re = [[0] * 16 for _ in range(16)]
    w_im = [[0] * 16 for _ in range(16)]
    l_re = [[0] * 16 for _ in range(16)]
    l_im = [[0] * 16 for _ in range(16)]
    frac = [0] * 16
    recip = [0] * 16
    pbits = [0] * 16
    floored = 0
    for j in range(16):
        acc_re = {}
        acc_im = {}
        for i in range(j, 16):
            total_re, total_im = a_re[i][j], a_im[i][j]
            for k in range(j):
                # W_ik * conj(l_jk)
                pr = w_re[i][k] * l_re[j][k] + w_im[i][k] * l_im[j][k]
                pi = w_im[i][k] * l_re[j][k] - w_re[i][k] * l_im[j][k]
                total_re -= _sat(_round_shift(pr, frac[k]), 28)
                total_im -= _sat(_round_shift(pi, frac[k]), 28)
            acc_re[i], acc_im[i] = total_re, total_im
        for i in range(j + 1, 16):
            w_re[i][j] = _sat(acc_re[i], 26)
            w_im[i][j] = _sat(acc_im[i], 26)
        pivot = _sat(acc_re[j], 26)
        if active[j] and pivot < floor_n:
            pivot = floor_n
            floored |= 1 << j
        r, p = reciprocal(pivot)
        recip[j], pbits[j] = r, p
        shift = 13 + (p + 1) // 2
        frac[j] = 10 + p // 2
        for i in range(j + 1, 16):
            l_re[i][j] = _sat(_round_shift(w_re[i][j] * r, shift), 24)
            l_im[i][j] = _sat(_round_shift(w_im[i][j] * r, shift), 24)

    dinv_mant = [recip[l] if active[l] else 0 for l in range(16)]
    dinv_exp = [_sat(-23 - pbits[l] - block_exp, 8) if active[l] else 0 for l in range(16)]
    return {"l_re": np.array(l_re, dtype=np.int64), "l_im": np.array(l_im, dtype=np.int64),
            "col_exp": [-frac[k] for k in range(15)], "dinv_mant": dinv_mant,
            "dinv_exp": dinv_exp, "block_exp": block_exp, "mask": int(mask),
            "floored": floored, "valid": 1, "incomplete": int(bool(incomplete)),
            "rho8": rho8, "pivot": pbits,
            "sigma_mant": rho8 >> max(0, _bitlen(rho8) - 24),
            "sigma_exp": _sat(e_g - 8 + max(0, _bitlen(rho8) - 24), 8)}


def pack_factor(record):
    """The fourteen 512-bit words of a factor record, as Python integers."""
    words = [0] * P.FAC_WORDS
    n = 0
    for k in range(15):
        for i in range(k + 1, 16):
            entry = ((int(record["l_im"][i][k]) & 0xFFFFFF) << 24) | (int(record["l_re"][i][k]) & 0xFFFFFF)
            words[n // 10] |= entry << (48 * (n % 10))
            n += 1
    for l in range(16):
        entry = ((record["dinv_exp"][l] & 0xFF) << 24) | (record["dinv_mant"][l] & 0xFFFFFF)
        words[P.FAC_DINV_WORD] |= entry << (32 * l)
    meta = 0
    for k in range(15):
        meta |= (record["col_exp"][k] & 0xFF) << (P.FAC_COLEXP_LSB + 8 * k)
    meta |= (record["block_exp"] & 0xFF) << P.FAC_EXP_LSB
    meta |= (record["mask"] & 0xFFFF) << P.FAC_MASK_LSB
    meta |= (record["floored"] & 0xFFFF) << P.FAC_FLOORED_LSB
    meta |= record["valid"] << P.FAC_VALID_BIT
    meta |= record["incomplete"] << P.FAC_INCOMPLETE_BIT
    meta |= (record.get("sigma_mant", 0) & 0xFFFFFF) << P.FAC_SIGMA_MANT_LSB
    meta |= (record.get("sigma_exp", 0) & 0xFF) << P.FAC_SIGMA_EXP_LSB
    meta |= (record.get("slot", 0) & 0x3FF) << P.FAC_SLOT_LSB
    meta |= (record.get("occasion", 0) & 1) << P.FAC_OCCASION_BIT
    meta |= (record.get("n_prb", 0) & 0x1FF) << P.FAC_NPRB_LSB
    words[P.FAC_META_WORD] = meta
    return words


# Detection engine
def stack_records(records):
    """Batch factor records of several PRBs for det_solve."""
    return {
        "l_re": np.stack([r["l_re"] for r in records]),
        "l_im": np.stack([r["l_im"] for r in records]),
        "shift": np.array([[min(max(-c, 0), 63) for c in r["col_exp"]] for r in records],
                          dtype=np.int64),
        "dinv_mant": np.array([r["dinv_mant"] for r in records], dtype=np.int64),
        "dinv_exp": np.array([r["dinv_exp"] for r in records], dtype=np.int64),
        "mask": np.array([r["mask"] for r in records], dtype=np.int64),
    }


def det_input(mask, part0, part1):
    """Per-RE block normalization of the two int28 RE words into int32 components.

    mask is [B], part0 and part1 are (re, im, exp) with lanes [8, B, n] and exponents [B, n].
    Returns z_re, z_im [16, B, n] and the vector exponent e_z [B, n].
    """
    mask = fixed.as_int(mask)
    active = ((mask[None, :] >> np.arange(16)[:, None]) & 1).astype(bool)[:, :, None]   # [16, B, 1]
    z_re, z_im, n_words = [], [], []
    for part, (re, im, exp) in enumerate((part0, part1)):
        rows = active[8 * part:8 * part + 8]
        re = np.where(rows, fixed.as_int(re), 0)
        im = np.where(rows, fixed.as_int(im), 0)

        # OR the magnitudes, complementing negative components
        folded = np.concatenate([np.where(re < 0, ~re, re), np.where(im < 0, ~im, im)])
        peak = np.bitwise_or.reduce(folded, axis=0)                    # [B, n]
        n_words.append(fixed.as_int(exp) + bitlen(peak))
        z_re.append(re)
        z_im.append(im)
    e_z = np.maximum(n_words[0], n_words[1]) - 28
    for part, (_, _, exp) in enumerate((part0, part1)):
        shift = e_z - fixed.as_int(exp)
        right = np.clip(shift, 1, 31)
        left = np.clip(-shift, 0, 31)

        # Limit both shifts, because a word shifted left by more than 28 bits is all zero
        z_re[part] = np.where(shift > 0, round_shift(z_re[part], right), z_re[part] << left)
        z_im[part] = np.where(shift > 0, round_shift(z_im[part], right), z_im[part] << left)
    return np.concatenate(z_re), np.concatenate(z_im), e_z


def det_solve(batch, part0, part1):
    """Solve the REs of a batch of PRBs.

    batch comes from stack_records (B PRBs). part0 and part1 are (re, im, exp) with int28 lanes
    [8, B, n] and exponents [B, n]. Returns x_re, x_im [16, B, n] (int32) and e_x [B, n].
    """
    v_re, v_im, e_z = det_input(batch["mask"], part0, part1)
    l_re, l_im = batch["l_re"], batch["l_im"]
    shift = batch["shift"][:, :, None]

    # Forward substitution
    for k in range(15):
        for i in range(k + 1, 16):
            p_re, p_im = fixed.cmul(l_re[:, i, k, None], l_im[:, i, k, None], v_re[k], v_im[k])
            v_re[i] = sat(v_re[i] - round_shift(p_re, shift[:, k]), 32)
            v_im[i] = sat(v_im[i] - round_shift(p_im, shift[:, k]), 32)

    # Diagonal scaling
    active = ((batch["mask"][:, None] >> np.arange(16)[None, :]) & 1).astype(bool)   # [B, 16]
    d_max = np.where(active, batch["dinv_exp"], -(1 << 20)).max(axis=1)
    d_max = np.where(active.any(axis=1), d_max, 0)
    for k in range(16):
        t = np.clip(23 + d_max - batch["dinv_exp"][:, k], 0, 63)[:, None]
        mant = batch["dinv_mant"][:, k, None]
        v_re[k] = sat(round_shift(v_re[k] * mant, t), 32)
        v_im[k] = sat(round_shift(v_im[k] * mant, t), 32)

    # Back substitution with conj(L)
    for k in range(15, 0, -1):
        for i in range(k):
            p_re, p_im = fixed.cmul(l_re[:, k, i, None], -l_im[:, k, i, None], v_re[k], v_im[k])
            v_re[i] = sat(v_re[i] - round_shift(p_re, shift[:, i]), 32)
            v_im[i] = sat(v_im[i] - round_shift(p_im, shift[:, i]), 32)
    return v_re, v_im, e_z + d_max[:, None] + 23


def det_round(x_re, x_im, e_x, mask):
    """Output of a batch of PRBs: exponent [B], int16 values [16, B, n], saturation flags [B, n].

    x is [16, B, n] with exponents [B, n] and masks [B].
    """
    mask = fixed.as_int(mask)
    active = ((mask[:, None] >> np.arange(16)[None, :]) & 1).astype(bool).T[:, :, None]  # [16, B, 1]
    magnitude = np.where(active, fixed.mag(x_re, x_im), 0)
    peak = magnitude.max(axis=0)                                   # [B, n]
    n = e_x + bitlen(peak) - 15
    exponent = np.clip(n.max(axis=1), -128, 127)                   # [B]
    shift = exponent[:, None] - e_x                                # [B, n]
    right = np.clip(shift, 1, 40)
    left = np.clip(-shift, 0, 17)

    def scale(v):
        return np.where(shift > 0, round_shift(v, right), v << left)

    raw_re, raw_im = scale(x_re), scale(x_im)
    saturated = (fixed.saturates(raw_re, 16) | fixed.saturates(raw_im, 16)) & active
    out_re = np.where(active, sat(raw_re, 16), 0)
    out_im = np.where(active, sat(raw_im, 16), 0)
    return exponent, out_re, out_im, saturated.any(axis=0)


# Top level
KIND_NAMES = {P.KIND_LIVE: "LIVE", P.KIND_BACKLOG: "BACKLOG", P.KIND_PILOT_FIRST: "PILOT_FIRST",
              P.KIND_PILOT_LAST: "PILOT_LAST", P.KIND_CAL: "CAL", P.KIND_PRE_PILOT: "PRE_PILOT"}
READOUT_OFFSET = {1024: P.READOUT_OFFSET_1024, 2048: P.READOUT_OFFSET_2048,
                  4096: P.READOUT_OFFSET_4096}
FFT_SIZES = {P.FFT_SIZE_1024: 1024, P.FFT_SIZE_2048: 2048, P.FFT_SIZE_4096: 4096}
GRAM_LINK_DELAY = P.LAT_DMP + P.LAT_CHE_H + P.LAT_MF_GRAM

# Live RE latency L_N after T_s, less the readout slot 2k, and the window of every live beat
# around it, as the specification gives them (Live latency) rather than from the design's
# readout offsets
LIVE_LATENCY = {1024: 2564, 2048: 4612, 4096: 8708}
LATENCY_WINDOW = (-16, 15)


class Inputs:
    """What the testbench plays: descriptor, tables, port samples and slot layout."""

    def __init__(self, desc, prb_table, pilot_re, pilot_im, ports, slots, port_skew=None,
                 slot_descs=None, first_after_reset=None, tag_faults=None):
        self.desc = desc
        self.prb_table = list(prb_table)
        self.pilot_re = pilot_re
        self.pilot_im = pilot_im
        self.ports = ports            # per port: (tuser, re, im, valid) per sample line
        self.slots = slots            # per slot: {"number", "first_line"}
        self.port_skew = port_skew or {}
        # Per slot: {"desc", "prb_table", "pilot_re", "pilot_im"}, or None for one descriptor
        self.slot_descs = slot_descs
        # First slot after a datapath reset, which clears every factor written before it
        self.first_after_reset = first_after_reset
        # Link tag faults of the first slot: {"slice", "symbol", "re", "count"}, both parts of
        # each RE
        self.tag_faults = list(tag_faults or [])


def classify(desc, n_slots):
    """Readout of every slot and symbol, following the scheduler's rules.

    desc is one descriptor for every slot, or a list with the descriptor of each slot.

    Returns a list of readouts in time order: dicts with slot index, symbol, kind, hbank,
    region, occasion (list of symbols) and the occasion key whose factor a data symbol uses.
    """
    descs = desc if isinstance(desc, list) else [desc] * n_slots
    readouts = []
    hbank = 0
    latest = None
    for slot_index in range(n_slots):
        types = descs[slot_index]["symt"]
        occasions, s = [], 0
        while s < P.SYM_PER_SLOT:
            if types[s] == P.SYMT_PILOT:
                if s + 1 < P.SYM_PER_SLOT and types[s + 1] == P.SYMT_PILOT:
                    occasions.append([s, s + 1])
                    s += 2
                    continue
                occasions.append([s])
            s += 1
        first_occasion = occasions[0][0] if occasions else None
        occasion_bank = {}
        bank = hbank
        for occasion in occasions:
            occasion_bank[tuple(occasion)] = bank
            bank ^= 1
        region = 0
        for s in range(P.SYM_PER_SLOT):
            kind = None
            record = {"slot": slot_index, "sym": s}
            occasion = next((o for o in occasions if s in o), None)
            if types[s] == P.SYMT_PILOT:
                key = (slot_index, tuple(occasion))
                kind = P.KIND_PILOT_FIRST if len(occasion) == 2 and s == occasion[0] else P.KIND_PILOT_LAST
                record.update(hbank=occasion_bank[tuple(occasion)], occasion=key)
                if kind == P.KIND_PILOT_LAST:
                    latest = (key, occasion_bank[tuple(occasion)])
            elif types[s] == P.SYMT_DATA:
                if first_occasion is not None and s < first_occasion:
                    if region < 3:
                        kind = P.KIND_PRE_PILOT
                        first = (slot_index, tuple(occasions[0]))
                        record.update(hbank=occasion_bank[tuple(occasions[0])], occasion=first,
                                      region=region)
                    region += 1
                elif latest is not None:
                    kind = P.KIND_LIVE
                    record.update(hbank=latest[1], occasion=latest[0])
                else:
                    kind = P.KIND_LIVE
                    record.update(hbank=hbank, occasion=None)
            elif types[s] == P.SYMT_CAL:
                kind = P.KIND_CAL
                record.update(hbank=latest[1] if latest else hbank, occasion=None)
            if kind is not None:
                record["kind"] = kind
                record.setdefault("region", 0)
                readouts.append(record)
        hbank = bank
    return readouts


class Model:
    """Bit-true model of esm_top for one case, without backpressure."""

    # Earliest and latest count of a factor after its first Gram word, from the LDL^H document
    def __init__(self, inputs, ready_latency=(987, 1011), log=print):
        self.inputs = inputs
        self.desc = inputs.desc
        self.n = FFT_SIZES[self.desc["fft_size"]]
        self.cadence = self.desc["cadence"]
        self.n_prb = self.desc["n_prb"]
        self.n_sc = 12 * self.n_prb
        self.ready_latency = ready_latency
        self.log = log
        self.slot_info = self._slot_info(inputs)
        self.counters = {"MISALIGN": [0] * P.NUM_SLICES, "SAT": [0] * P.NUM_ANT,
                         "RESET_DISCARD": [0] * P.NUM_SLICES, "STROBE_ERR": 0, "TAG_ERR": 0,
                         "INCOMPLETE": 0, "FLOOR": 0, "LIVE_DROP": 0, "NO_FACTOR": 0,
                         "BACKLOG_DISCARD": 0, "OUT_SAT": 0, "SINR_DROP": 0,
                         "EXPORT_ABORT": 0, "EXPORT_ERR": 0, "CAL_DONE": 0}

    @staticmethod
    def _slot_info(inputs):
        """Descriptor, tables, sizes and first-sample cycle of every slot."""
        info = []
        t0 = 0
        for index, slot in enumerate(inputs.slots):
            if inputs.slot_descs is None:
                entry = {"desc": inputs.desc, "prb_table": inputs.prb_table,
                         "pilot_re": inputs.pilot_re, "pilot_im": inputs.pilot_im}
            else:
                entry = dict(inputs.slot_descs[index])
                entry["prb_table"] = list(entry["prb_table"])
            desc = entry["desc"]
            entry["n"] = FFT_SIZES[desc["fft_size"]]
            entry["cadence"] = desc["cadence"]
            entry["n_prb"] = desc["n_prb"]
            entry["n_sc"] = 12 * desc["n_prb"]
            if index > 0:
                previous = info[-1]
                t0 += previous["cadence"] * (slot["first_line"] - inputs.slots[index - 1]["first_line"])
            else:
                t0 = entry["cadence"] * slot["first_line"]
            entry["t0"] = t0
            info.append(entry)
        return info

    # Layout helpers
    def symbol_start(self, s, slot_index=0):
        info = self.slot_info[slot_index]
        return sum(info["desc"]["cp"][k] + info["n"] for k in range(s))

    # Ingest and FFT
    def run_front(self):
        """Accepted symbols, FFT stores and exponents of every slice."""
        self.accepted = {}
        self.store = {}
        for port in range(P.NUM_SLICES):
            tuser, re, im, valid = self.inputs.ports[port]
            markers = np.flatnonzero(valid & ((tuser & 1) == 1))
            skew = self.inputs.port_skew.get(port, 0)
            for slot_index, slot in enumerate(self.inputs.slots):
                desc = self.slot_info[slot_index]["desc"]
                n = self.slot_info[slot_index]["n"]
                types = desc["symt"]
                for s in range(P.SYM_PER_SLOT):
                    nominal = slot["first_line"] + 4 * self.symbol_start(s, slot_index)
                    accepted, events = self._match(markers, tuser, valid, nominal, s, skew, types[s],
                                                   slot_index)
                    self.counters["MISALIGN"][port] += events
                    self.accepted[(port, slot_index, s)] = accepted is not None
                    if accepted is None or types[s] == P.SYMT_EMPTY:
                        continue
                    body = accepted + 4 * desc["cp"][s]
                    lines = body + np.arange(4 * n)
                    x_re = np.zeros((4, n), dtype=np.int64)
                    x_im = np.zeros((4, n), dtype=np.int64)
                    for a in range(4):
                        antenna = 4 * port + a
                        g_re, g_im, saturated = ingest_gain(
                            re[lines[a::4]], im[lines[a::4]], desc["gain"][antenna],
                            desc["ant_mask"][antenna])
                        self.counters["SAT"][antenna] += int(saturated.sum())
                        x_re[a], x_im[a] = g_re, g_im
                    self.store[(port, slot_index, s)] = fft(x_re, x_im)

    def _match(self, markers, tuser, valid, nominal, s, skew, kind, slot_index=0):
        """Marker line of a matched symbol (or None) and the misalignment events."""
        info = self.slot_info[slot_index]
        c, window, n = info["cadence"], P.PORT_SKEW_MAX, info["n"]
        cp = info["desc"]["cp"][s]
        reach = (4 * (cp + n)) // 2

        # Look back no further than halfway to the symbol before, whose marker is its own even
        # when this symbol is longer (a larger FFT size in the next slot)
        if s > 0:
            before = 4 * (info["desc"]["cp"][s - 1] + n)
        elif slot_index > 0:
            previous = self.slot_info[slot_index - 1]
            before = 4 * (previous["desc"]["cp"][P.SYM_PER_SLOT - 1] + previous["n"])
        else:
            before = 4 * (cp + n)
        back = min(reach, before // 2)
        index = np.searchsorted(markers, nominal)
        candidates = [m for m in markers[max(index - 1, 0):index + 1] if -back <= m - nominal <= reach]
        if not candidates:
            return None, 0 if kind == P.SYMT_EMPTY else 1
        marker = min(candidates, key=lambda m: abs(c * (m - nominal) + skew))
        delta = c * (marker - nominal) + skew
        number_ok = ((int(tuser[marker]) >> 1) & 0xF) == s
        cp_ok = delta >= 0 or (-delta) // c + 1 <= 4 * cp
        body_end = marker + 4 * (cp + n)
        complete = body_end <= len(valid) and bool(valid[marker:body_end].all())
        if abs(delta) <= window and number_ok and cp_ok and complete:
            return marker, 0
        if abs(delta) <= window:
            return None, 1
        if kind == P.SYMT_EMPTY:
            return None, 1
        return None, 1 if abs(delta) < 2 * window + 1 else 2

    def demapped(self, port, slot_index, s):
        """Demapped active bins of one slice and symbol: y_re, y_im [4, n_sc], exp [4], ok."""
        key = (port, slot_index, s)
        info = self.slot_info[slot_index]
        ok = self.accepted.get(key, False) and key in self.store
        bins = info["desc"]["first_bin"] + np.arange(info["n_sc"])
        if not ok:
            zero = np.zeros((4, info["n_sc"]), dtype=np.int64)
            return {"y_re": zero, "y_im": zero.copy(), "exp": np.zeros(4, dtype=np.int64), "ok": False}
        store_re, store_im, exponent = self.store[key]
        y_re, y_im, exp = demap(store_re[:, bins], store_im[:, bins], exponent, True)
        return {"y_re": y_re, "y_im": y_im, "exp": exp, "ok": True}

    # Occasions
    def run_occasion(self, key, hbank):
        slot_index, symbols = key
        info = self.slot_info[slot_index]
        desc = info["desc"]
        prb_table = info["prb_table"]
        k = np.arange(info["n_sc"])
        estimates = []
        for port in range(P.NUM_SLICES):
            parts = []
            for s in symbols:
                symbol = self.demapped(port, slot_index, s)
                page = desc["page"][s]
                symbol["pilot_re"] = info["pilot_re"][page, k]
                symbol["pilot_im"] = info["pilot_im"][page, k]
                parts.append(symbol)
            first = parts[0] if len(parts) == 2 else None
            estimates.append(chest(desc, prb_table, port, parts[-1], first))

        # Gram per slice, combined per PRB
        words = [mf_gram(e["h_re"], e["h_im"], e["exp"]) for e in estimates]
        gram_re, gram_im, gram_exp = comb_sum(words)
        noise_mant, noise_exp, noise_cnt = comb_noise(
            [(e["noise_mant"], e["noise_exp"], e["noise_cnt"]) for e in estimates])
        records = []
        for prb in range(info["n_prb"]):
            mask = prb_table[prb] & 0xFFFF
            record = ldl_factor(gram_re[:, prb], gram_im[:, prb], gram_exp[prb], noise_mant[prb],
                                noise_exp[prb], noise_cnt[prb], mask, False,
                                desc["noise_ovr_en"], desc["noise_scale"], desc["noise_ovr_mant"],
                                fixed.to_signed(desc["noise_ovr_exp"], 8).item(), desc["floor"])
            records.append(record)
            if record["floored"]:
                self.counters["FLOOR"] += 1
        return {"estimates": estimates, "records": records, "hbank": hbank, "slot": slot_index,
                "gram": (gram_re, gram_im, gram_exp), "noise": (noise_mant, noise_exp, noise_cnt)}

    # Data symbols
    def run_data(self, readout, occasion):
        """Beats of one data symbol, per PRB: list of (prb, beats) and the incomplete flag."""
        slot_index, s = readout["slot"], readout["sym"]
        info = self.slot_info[slot_index]
        source = self.slot_info[occasion["slot"]]
        n_prb, n_sc = info["n_prb"], info["n_sc"]
        # Detect with the occasion's layer masks, which the factor records carry. A slot without
        # an occasion must keep the occasion's carrier, or its commit is refused.
        if source is not info and (source["n_prb"] != n_prb
                                   or source["desc"]["first_bin"] != info["desc"]["first_bin"]):
            raise ValueError(f"slot {slot_index} symbol {s} is detected against an occasion of slot "
                             f"{occasion['slot']} on another carrier, which the commit check "
                             f"refuses")
        lanes_re, lanes_im, exps, oks = [], [], [], []
        for port in range(P.NUM_SLICES):
            symbol = self.demapped(port, slot_index, s)
            estimate = occasion["estimates"][port]
            l_re, l_im, exp = mf_re(estimate["h_re"], estimate["h_im"], estimate["exp"],
                                    symbol["y_re"], symbol["y_im"], symbol["exp"], symbol["ok"])
            lanes_re.append(l_re)
            lanes_im.append(l_im)
            exps.append(exp)
            oks.append(symbol["ok"])
        incomplete = not all(oks)
        faulted = self.fault_res(readout, n_sc)
        parts = []
        for part in range(2):
            rows = slice(8 * part, 8 * part + 8)
            words = []
            for i in range(P.NUM_SLICES):
                word_re, word_im, word_exp = lanes_re[i][rows], lanes_im[i][rows], exps[i]
                # A slice whose tag disagrees contributes zero lanes at the empty exponent
                if faulted[i].any():
                    carried = lanes_re[i][:, faulted[i]].any() or lanes_im[i][:, faulted[i]].any()
                    if not carried:
                        raise ValueError(f"tag fault on slice {i}, which carries no data in the "
                                         f"faulted REs")
                    word_re = np.where(faulted[i][None], 0, word_re)
                    word_im = np.where(faulted[i][None], 0, word_im)
                    word_exp = np.where(faulted[i], EXP_EMPTY, word_exp)
                words.append((word_re, word_im, word_exp))
            parts.append(comb_sum(words))
        tag_error = faulted.any(axis=0)

        records = occasion["records"]
        batch = stack_records(records)
        shape = (8, n_prb, 12)

        def per_prb(word):
            re, im, exp = word
            return re.reshape(shape), im.reshape(shape), np.broadcast_to(exp, (n_sc,)).reshape(n_prb, 12)

        x_re, x_im, e_x = det_solve(batch, per_prb(parts[0]), per_prb(parts[1]))
        exponent, out_re, out_im, saturated = det_round(x_re, x_im, e_x, batch["mask"])
        backlog = readout["kind"] == P.KIND_PRE_PILOT
        slot_number = self.inputs.slots[slot_index]["number"]
        packets = []
        for prb in range(n_prb):
            record = records[prb]
            mask = record["mask"]
            if mask == 0:
                continue
            beats = []
            for sc in range(12):
                tuser = (slot_number << P.LTU_SLOT_LSB) | (s << P.LTU_SYM_LSB)
                tuser |= (prb << P.LTU_PRB_LSB) | (sc << P.LTU_SC_LSB)
                tuser |= (int(exponent[prb]) & 0xFF) << P.LTU_EXP_LSB
                tuser |= int(record["floored"] != 0) << P.LTU_FLOORED_BIT
                flagged = incomplete or record["incomplete"] or tag_error[12 * prb + sc]
                tuser |= int(flagged) << P.LTU_INCOMPLETE_BIT
                tuser |= int(backlog) << P.LTU_BACKLOG_BIT
                tdata = 0
                tkeep = 0
                for layer in range(16):
                    if (mask >> layer) & 1:
                        value = ((int(out_im[layer, prb, sc]) & 0xFFFF) << 16) | (int(out_re[layer, prb, sc]) & 0xFFFF)
                        tdata |= value << (32 * layer)
                        tkeep |= 0xF << (4 * layer)
                beats.append({"tuser": tuser, "tkeep": tkeep, "tlast": int(sc == 11),
                              "tdata": tdata, "sat": bool(saturated[prb, sc]),
                              "values": (out_re[:, prb, sc], out_im[:, prb, sc], int(exponent[prb]))})
            packets.append((prb, beats))
        return packets, incomplete

    def fault_res(self, readout, n_sc):
        """REs of a data symbol whose link tag is faulted, per slice [16, n_sc].

        Each faulted RE disagrees in both link cycles, so it counts twice on TAG_ERR.
        """
        faulted = np.zeros((P.NUM_SLICES, n_sc), dtype=bool)
        for fault in self.inputs.tag_faults:
            if readout["slot"] != 0 or readout["sym"] != fault["symbol"]:
                continue
            if readout["kind"] != P.KIND_LIVE:
                raise ValueError(f"tag fault on symbol {fault['symbol']}, which is not a live data "
                                 f"symbol; the model places faults on live symbols only")
            first, count = fault["re"], fault["count"]
            if first < 0 or count < 1 or first + count > n_sc:
                raise ValueError(f"tag fault on REs {first} to {first + count - 1} outside the "
                                 f"{n_sc} REs of the symbol")
            faulted[fault["slice"], first:first + count] = True
            self.counters["TAG_ERR"] += 2 * count
        return faulted

    # Timeline and backlog schedule
    def timeline(self, readouts):
        """Readout start RS of every readout, relative to the first slot's t0."""
        for readout in readouts:
            info = self.slot_info[readout["slot"]]
            c, n, n_prb = info["cadence"], info["n"], info["n_prb"]
            t0 = info["t0"]
            s = readout["sym"]
            start = 4 * self.symbol_start(s, readout["slot"])
            t_s = t0 + c * (start + 4 * (info["desc"]["cp"][s] + n)) - c
            readout["rs"] = t_s + READOUT_OFFSET[n]
            readout["t_s"] = t_s
            end = readout["rs"] + 24 * n_prb
            if readout["kind"] == P.KIND_PILOT_LAST:
                end = readout["rs"] + 24 * (n_prb - 1) + GRAM_LINK_DELAY + P.GRAM_CYCLES
            readout["end"] = end

    def backlog_schedule(self, readouts, latency):
        """Launch cycle of every backlog PRB, and the discarded symbols, for one LDL latency."""
        windows = sorted((r["rs"], r["end"], r["kind"]) for r in readouts)
        ready = {}   # occasion key -> list of ready cycles per PRB
        armed = {}
        for r in readouts:
            if r["kind"] == P.KIND_PILOT_LAST:
                n_prb = self.slot_info[r["slot"]]["n_prb"]
                ready[r["occasion"]] = [r["rs"] + 24 * p + GRAM_LINK_DELAY + P.LAT_CMB + latency
                                        for p in range(n_prb)]
                armed[r["occasion"]] = r["rs"] - P.LAT_PREFETCH
        regions = [r for r in readouts if r["kind"] == P.KIND_PRE_PILOT]
        launches = {}
        discards = []
        previous = None
        for r in regions:
            key = (r["slot"], r["sym"])
            launches[key] = []
            occasion = r["occasion"]
            if occasion not in ready:
                continue
            # Deadline: the next use of the region or a rewrite of its factor bank
            deadlines = [x["rs"] - P.LAT_PREFETCH for x in readouts
                         if x["rs"] > r["rs"] and ((x["kind"] == P.KIND_PRE_PILOT and x["region"] == r["region"])
                                                   or (x["kind"] == P.KIND_PILOT_LAST and x["hbank"] == r["hbank"]
                                                       and x["occasion"] != occasion))]
            deadline = min(deadlines) if deadlines else None
            cycle = max(armed[occasion], r["end"])
            for prb in range(self.slot_info[r["slot"]]["n_prb"]):
                cycle = self._next_launch(cycle, previous, windows, ready[occasion][prb])
                if deadline is not None and cycle >= deadline:
                    discards.append(key)
                    break
                launches[key].append(cycle)
                previous = cycle
        return launches, discards

    @staticmethod
    def _next_launch(cycle, previous, windows, ready_cycle):
        """First cycle at or after cycle at which a backlog PRB may be launched."""
        if previous is not None:
            cycle = max(cycle, previous + P.PRB_PERIOD)
        cycle = max(cycle, ready_cycle)
        lead = 2 * P.LAT_PREFETCH + 2 * P.PRB_PERIOD
        moved = True
        while moved:
            moved = False
            for start, end, kind in windows:
                guarded = kind in (P.KIND_PILOT_LAST, P.KIND_CAL)
                release = max(end, end + P.BACKLOG_GUARD - P.LAT_PREFETCH) if guarded else end
                if start - lead < cycle < release:
                    cycle = release
                    moved = True
        return cycle

    def run(self):
        self.log("model: ingest and FFT of 16 slices")
        self.run_front()
        readouts = classify([info["desc"] for info in self.slot_info], len(self.inputs.slots))
        self.timeline(readouts)
        occasions = {}
        packets = []
        incomplete_symbols = set()
        for readout in readouts:
            kind = readout["kind"]
            if kind == P.KIND_PILOT_LAST:
                key = readout["occasion"]
                self.log(f"model: occasion of slot {key[0]}, symbols {list(key[1])}, hbank {readout['hbank']}")
                occasions[key] = self.run_occasion(key, readout["hbank"])
        for readout in readouts:
            kind = readout["kind"]
            if kind not in (P.KIND_LIVE, P.KIND_PRE_PILOT):
                continue
            key = readout.get("occasion")
            cleared = (self.inputs.first_after_reset is not None and key is not None
                       and key[0] < self.inputs.first_after_reset <= readout["slot"])
            if key is None or key not in occasions or cleared:
                # No factor of this bank was written by the case
                self.counters["NO_FACTOR"] += 1
                readout["packets"] = []
                continue
            self.log(f"model: data symbol {readout['sym']} of slot {readout['slot']} "
                     f"({KIND_NAMES[kind if kind == P.KIND_LIVE else P.KIND_BACKLOG]})")
            readout["packets"], incomplete = self.run_data(readout, occasions[key])
            if incomplete:
                incomplete_symbols.add((kind, readout["slot"], readout["sym"]))
        self.counters["INCOMPLETE"] = len(incomplete_symbols)
        live = {r["sym"] for r in readouts if r["slot"] == 0 and r["kind"] == P.KIND_LIVE}
        for fault in self.inputs.tag_faults:
            if fault["symbol"] not in live:
                raise ValueError(f"tag fault on symbol {fault['symbol']} of the first slot, which "
                                 f"is not a live data symbol with a factor")

        # Order of the packets on the layer stream
        schedules = [self.backlog_schedule(readouts, latency) for latency in self.ready_latency]
        orders = []
        for launches, discards in schedules:
            order = []
            for readout in readouts:
                if readout["kind"] == P.KIND_LIVE:
                    for prb, beats in readout.get("packets", []):
                        order.append((readout["rs"] + 24 * prb, readout["slot"], readout["sym"], prb))
                elif readout["kind"] == P.KIND_PRE_PILOT:
                    key = (readout["slot"], readout["sym"])
                    for prb, beats in readout.get("packets", []):
                        if prb < len(launches.get(key, [])):
                            order.append((launches[key][prb] + P.LAT_PREFETCH, readout["slot"],
                                          readout["sym"], prb))
            order.sort()
            orders.append(([o[1:] for o in order], discards))
        self.order_same = all(o == orders[0] for o in orders)

        # The order between live and backlog packets is free, so only one stream is exact
        streams = {readout["kind"] for readout in readouts if readout.get("packets")}
        self.order_exact = len(streams) <= 1
        order, discards = orders[-1]
        self.counters["BACKLOG_DISCARD"] = len(discards)
        self.issue_cycles = schedules[-1][0]
        lookup = {}
        for readout in readouts:
            for prb, beats in readout.get("packets", []):
                lookup[(readout["slot"], readout["sym"], prb)] = beats
        self.beats = []
        for key in order:
            self.beats.extend(lookup[key])
        self.counters["OUT_SAT"] = sum(1 for beat in self.beats if beat["sat"])
        self.latency_windows = [
            (self.inputs.slots[r["slot"]]["number"], r["sym"],
             LIVE_LATENCY[self.slot_info[r["slot"]]["n"]]) + LATENCY_WINDOW
            for r in readouts if r["kind"] == P.KIND_LIVE and r.get("packets")]
        self.readouts = readouts
        self.occasions = occasions
        return self.beats
