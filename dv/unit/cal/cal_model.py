#!/usr/bin/env python3
"""Bit-true model of the calibration solve, written from doc/units/esm_cal.rst."""

import numpy as np

NUM_ANT = 64
NUM_GROUPS = 16
MANT_W = 24
X_MAX = 63
D_PRE_BITS = 25
Q_W = 24
Q_FRAC = 18
B_W = 24
B_FRAC = 18
COR_W = 16
COR_FRAC = 13
U_SHIFT = 23
S_MIN = -25
S_MAX = 51
SEED_ENTRIES = 128


def floor_shift(x, s):
    return x >> s if s >= 0 else x << -s


def round_shift(x, s):
    if s > 0:
        return (x + (1 << (s - 1))) >> s
    return x << -s


def sat(x, bits):
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, x))


def bitlen(x):
    return int(x).bit_length()


def seed(index):
    numerator = (1 << 12) * 2 * SEED_ENTRIES
    denominator = 2 * SEED_ENTRIES + 2 * index + 1
    return (2 * numerator + denominator) // (2 * denominator)


def recip(pivot):
    """Reciprocal unit of the LDL^H engine: r with 1/pivot about r * 2^(-23 - bitlen)."""
    p = bitlen(pivot)
    x = pivot << (25 - p)
    y0 = seed((x >> 17) - 128)
    e1 = round_shift((1 << 37) - x * y0, 12)
    y1 = round_shift(y0 * e1, 12)
    e2 = round_shift((1 << 49) - x * y1, 24)
    y2 = round_shift(y1 * e2, 24)
    return min(y2, (1 << 24) - 1)


class Responses:
    """Read-back responses: mant[g][k][b][a][l] complex int24 parts, exp[g][k][b][a]."""

    def __init__(self, subbands):
        self.subbands = subbands
        shape = (NUM_GROUPS, NUM_GROUPS, subbands, 4, 4)
        self.re = np.zeros(shape, dtype=np.int64)
        self.im = np.zeros(shape, dtype=np.int64)
        self.exp = np.zeros(shape[:4], dtype=np.int64)
        self.valid = np.zeros((NUM_GROUPS, NUM_GROUPS), dtype=bool)

    def value(self, tx, rx, band):
        g, a = divmod(tx, 4)
        k, l = divmod(rx, 4)
        return self.re[g, k, band, a, l], self.im[g, k, band, a, l], self.exp[g, k, band, a]


def word_exponent(values):
    """Smallest shift that brings every value into int24."""
    shift = 0
    while any(not (-(1 << 23) <= (v >> shift) < (1 << 23)) for v in values):
        shift += 1
    return shift


def pair_valid(resp, mask, i, j):
    gi, gj = i // 4, j // 4
    return (gi != gj and resp.valid[gi, gj] and resp.valid[gj, gi] and not mask[i] and not mask[j])


def run_max_exponents(resp):
    """X[k][b]: largest exponent of a word received by slice k from another group with ok set."""
    xmax = np.zeros((NUM_GROUPS, resp.subbands), dtype=np.int64)
    for g in range(NUM_GROUPS):
        for k in range(NUM_GROUPS):
            if g == k or not resp.valid[g, k]:
                continue
            for b in range(resp.subbands):
                xmax[k, b] = max(xmax[k, b], int(resp.exp[g, k, b].max()))
    return xmax


def precompute(resp, mask, band, xmax):
    """Denominators, reciprocals and the normalized matrix Q of one subband."""
    denom = [0] * NUM_ANT
    for i in range(NUM_ANT):
        k = i // 4
        for j in range(NUM_ANT):
            if not pair_valid(resp, mask, i, j):
                continue
            mre, mim, x = resp.value(j, i, band)
            shift = 2 * (int(xmax[k, band]) - int(x))
            denom[i] += floor_shift(int(mre) ** 2 + int(mim) ** 2, shift)
    rec = [0] * NUM_ANT
    dlen = [0] * NUM_ANT
    for i in range(NUM_ANT):
        if denom[i] == 0:
            continue
        dlen[i] = bitlen(denom[i])
        rec[i] = recip(floor_shift(denom[i], max(dlen[i] - D_PRE_BITS, 0)))
    qre = np.zeros((NUM_ANT, NUM_ANT), dtype=object)
    qim = np.zeros((NUM_ANT, NUM_ANT), dtype=object)
    for i in range(NUM_ANT):
        if denom[i] == 0:
            qre[i, :] = 0
            qim[i, :] = 0
            continue
        xk = int(xmax[i // 4, band])
        for j in range(NUM_ANT):
            if not pair_valid(resp, mask, i, j):
                qre[i, j] = 0
                qim[i, j] = 0
                continue
            m1re, m1im, x1 = (int(v) for v in resp.value(i, j, band))
            m2re, m2im, x2 = (int(v) for v in resp.value(j, i, band))
            ure = round_shift(m2re * rec[i], U_SHIFT)
            uim = round_shift(-m2im * rec[i], U_SHIFT)
            wre = m1re * ure - m1im * uim
            wim = m1re * uim + m1im * ure
            shift = dlen[i] + 2 * xk - x1 - x2 - Q_FRAC
            shift = max(S_MIN, min(S_MAX, shift))
            qre[i, j] = sat(round_shift(wre, shift), Q_W)
            qim[i, j] = sat(round_shift(wim, shift), Q_W)
    return denom, rec, dlen, qre, qim


def sweeps(denom, qre, qim, ref, count):
    bre = [1 << B_FRAC] * NUM_ANT
    bim = [0] * NUM_ANT
    for _ in range(count):
        for i in range(NUM_ANT):
            if i == ref or denom[i] == 0:
                continue
            nre = 0
            nim = 0
            for j in range(NUM_ANT):
                nre += qre[i, j] * bre[j] - qim[i, j] * bim[j]
                nim += qre[i, j] * bim[j] + qim[i, j] * bre[j]
            bre[i] = sat(round_shift(nre, Q_FRAC), B_W)
            bim[i] = sat(round_shift(nim, Q_FRAC), B_W)
    return bre, bim


def pack_cor(cre, cim):
    return ((cim & 0xFFFF) << 16) | (cre & 0xFFFF)


COR_UNITY = 1 << COR_FRAC


def flagged_antennas(resp, mask):
    flags = []
    for i in range(NUM_ANT):
        if mask[i]:
            flags.append(True)
            continue
        flags.append(not any(pair_valid(resp, mask, i, j) for j in range(NUM_ANT)))
    return flags


def excluded_pairs(resp, mask):
    count = 0
    for i in range(NUM_ANT):
        for j in range(i + 1, NUM_ANT):
            if i // 4 == j // 4 or mask[i] or mask[j]:
                continue
            if not pair_valid(resp, mask, i, j):
                count += 1
    return count


def solve(resp, mask, ref, count, previous):
    """New correction buffer (8 x 64 packed words) from the responses and the current buffer."""
    xmax = run_max_exponents(resp)
    flags = flagged_antennas(resp, mask)
    out = [[pack_cor(COR_UNITY, 0)] * NUM_ANT for _ in range(8)]
    bvals = []
    for band in range(resp.subbands):
        denom, _, _, qre, qim = precompute(resp, mask, band, xmax)
        bre, bim = sweeps(denom, qre, qim, ref, count)
        bvals.append((bre, bim))
        for i in range(NUM_ANT):
            if flags[i]:
                out[band][i] = previous[band][i]
            else:
                cre = sat(round_shift(bre[i], B_FRAC - COR_FRAC), COR_W)
                cim = sat(round_shift(bim[i], B_FRAC - COR_FRAC), COR_W)
                out[band][i] = pack_cor(cre, cim)
    return out, flags, excluded_pairs(resp, mask), bvals


def float_solve(resp, mask, ref, count):
    """Float64 Gauss-Seidel of the same responses, per subband."""
    result = []
    for band in range(resp.subbands):
        h = np.zeros((NUM_ANT, NUM_ANT), dtype=complex)
        valid = np.zeros((NUM_ANT, NUM_ANT), dtype=bool)
        for i in range(NUM_ANT):
            for j in range(NUM_ANT):
                if pair_valid(resp, mask, i, j):
                    valid[i, j] = True
                mre, mim, x = resp.value(i, j, band)
                h[i, j] = complex(int(mre), int(mim)) * 2.0 ** int(x)
        b = np.ones(NUM_ANT, dtype=complex)
        for _ in range(count):
            for i in range(NUM_ANT):
                if i == ref or not valid[i].any():
                    continue
                num = 0j
                den = 0.0
                for j in np.nonzero(valid[i])[0]:
                    num += b[j] * h[i, j] * np.conj(h[j, i])
                    den += abs(h[j, i]) ** 2
                if den > 0:
                    b[i] = num / den
        result.append(b)
    return result
