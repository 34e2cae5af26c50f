"""SINR reference from the factor record words, written from the unit document."""

import math

LAYERS = 16
X_FRAC = 16
Q_FRAC = 40
QMAX = 2 ** 44 - 1
LOG_SCALE = 49321
CODE_MAX = 32767
CODE_MIN = -32768


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def round_shift(x, s):
    if s > 0:
        return (x + (1 << (s - 1))) >> s
    return x << -s


def floor_shift(x, s):
    return x >> s if s >= 0 else x << -s


def sat(x, bits):
    return max(-(1 << (bits - 1)), min((1 << (bits - 1)) - 1, x))


def clamp(x, lo, hi):
    return max(lo, min(hi, x))


def lower_index(j, m):
    return 15 * m - m * (m - 1) // 2 + j - m - 1


def log_table():
    """LT[i] = floor(2^16 log2(1 + i / 64) + 0.5) for i = 0 to 64."""
    return [math.floor(65536 * math.log2(1 + i / 64) + 0.5) for i in range(65)]


LT = log_table()


def fields(words):
    """Record fields the SINR unit uses, from the fourteen words."""
    meta = words[13]
    l_entries = {}
    for m in range(15):
        for j in range(m + 1, LAYERS):
            n = lower_index(j, m)
            entry = (words[n // 10] >> (48 * (n % 10))) & ((1 << 48) - 1)
            l_entries[(j, m)] = (signed(entry, 24), signed(entry >> 24, 24))
    dinv = []
    for layer in range(LAYERS):
        entry = (words[12] >> (32 * layer)) & 0xFFFFFFFF
        dinv.append((entry & 0xFFFFFF, signed(entry >> 24, 8)))
    return {
        "l": l_entries,
        "colexp": [signed(meta >> (8 * m), 8) for m in range(15)],
        "dinv": dinv,
        "mask": (meta >> 128) & 0xFFFF,
        "floored": (meta >> 144) & 0xFFFF,
        "sigma": ((meta >> 168) & 0xFFFFFF, signed(meta >> 192, 8)),
        "slot": (meta >> 200) & 0x3FF,
        "occasion": (meta >> 210) & 1,
        "n_prb": (meta >> 211) & 0x1FF,
    }


def inverse_columns(f):
    """x[(j, k)] for j >= k, int32 I and Q with 16 fraction bits."""
    x = {}
    for k in range(LAYERS):
        x[(k, k)] = (1 << X_FRAC, 0)
        for j in range(k + 1, LAYERS):
            acc_re = 0
            acc_im = 0
            for m in range(k, j):
                lr, li = f["l"][(j, m)]
                xr, xi = x[(m, k)]
                shift = clamp(-f["colexp"][m], 0, 31)
                acc_re += round_shift(lr * xr - li * xi, shift)
                acc_im += round_shift(lr * xi + li * xr, shift)
            x[(j, k)] = (sat(-acc_re, 32), sat(-acc_im, 32))
    return x


def diagonal(f, x):
    """q_k with 40 fraction bits for every layer."""
    sm, se = f["sigma"]
    weight = []
    for j in range(LAYERS):
        r, e = f["dinv"][j]
        wm = round_shift(sm * r, 24)
        we = se + e + 24
        weight.append((wm, clamp(-8 - we, 0, 95)))
    q = []
    for k in range(LAYERS):
        total = 0
        for j in range(k, LAYERS):
            xr, xi = x[(j, k)]
            n = xr * xr + xi * xi
            wm, sw = weight[j]
            total += min(round_shift(wm * n, sw), QMAX)
        q.append(min(total, QMAX))
    return q


def log2_fixed(value):
    """LG(x): base-2 logarithm with 16 fraction bits, for 1 <= x <= 2^44."""
    b = value.bit_length()
    frac = floor_shift(value << 16, b - 1) - (1 << 16)
    index = frac >> 10
    step = frac & 1023
    return (b - 1) * 65536 + LT[index] + floor_shift((LT[index + 1] - LT[index]) * step, 10)


def code(q):
    if q == 0:
        return CODE_MAX
    if q >= 1 << Q_FRAC:
        return CODE_MIN
    u = (1 << Q_FRAC) - q
    return sat(round_shift((log2_fixed(u) - log2_fixed(q)) * LOG_SCALE, 22), 16)


def prb_codes(words):
    """Record fields and the sixteen codes (0 for inactive layers) of one PRB."""
    f = fields(words)
    q = diagonal(f, inverse_columns(f))
    codes = [code(q[k]) if f["mask"] >> k & 1 else 0 for k in range(LAYERS)]
    return f, codes, q


def beat(f, prb, codes, last):
    """TDATA, TKEEP, TUSER and TLAST of the beat of one PRB."""
    tdata = 0
    tkeep = 0
    for k in range(LAYERS):
        tdata |= (codes[k] & 0xFFFF) << (16 * k)
        if f["mask"] >> k & 1:
            tkeep |= 3 << (2 * k)
    tuser = f["slot"] | (prb << 10) | (f["occasion"] << 19) | (f["floored"] << 21)
    return (tdata, tkeep, tuser, int(last))


def null_beat(previous_tuser, flush):
    """Null beat after a beat with the given TUSER."""
    tuser = (previous_tuser & ((1 << 20) - 1)) | (int(flush) << 20)
    return (0, 0, tuser, 1)


def occasion_beats(records):
    """Expected beats of a whole occasion, records[p] being the words of PRB p."""
    beats = []
    n_prb = fields(records[0])["n_prb"]
    for prb in range(n_prb):
        f, codes, _ = prb_codes(records[prb])
        last = prb == n_prb - 1
        if f["mask"]:
            beats.append(beat(f, prb, codes, last))
        elif last and beats and not beats[-1][3]:
            beats.append(null_beat(beats[-1][2], False))
    return beats
