"""Reference of the calibration accumulation and its normalized readback.

Written from the specification's Calibration section and the numerics of the
accumulator's unit document, on Python integers, so every sum is exact.
"""

KIND_CAL = 4
ENTRIES = 32
MANT_MAX = (1 << 23) - 1
MANT_MIN = -(1 << 23)


def product(y, pilot, exponent):
    """(y * conj(p)) * 2^e, exact, for y and p as (I, Q) integer pairs."""
    yi, yq = y
    pi, pq = pilot
    return (yi * pi + yq * pq) << exponent, (yq * pi - yi * pq) << exponent


class Accumulator:
    """Two buffers of 32 entries of four complex sums, and an ok flag per buffer."""

    def __init__(self):
        self.sums = [[[[0, 0] for _ in range(4)] for _ in range(ENTRIES)] for _ in range(2)]
        self.ok = [0, 0]
        self.symbol = None
        self.seen = set()

    def take(self, re):
        """Apply one demapped RE (a dict of the record fields)."""
        if re["kind"] != KIND_CAL or not re["active"]:
            return
        step, buffer = re["step"], re["buf"]
        k, prb = re["re"], re["prb"]
        if step == 0 and k == 0:
            self.ok[buffer] = re["ok"]
        else:
            self.ok[buffer] &= re["ok"]
        if re["symbol"] != self.symbol:
            self.symbol = re["symbol"]
            self.seen = set()
        subbands, sb_prbs = re["subbands"], re["sb_prbs"]
        band = prb // sb_prbs
        if band >= subbands:
            return
        antenna = (k - step) % 4
        entry = 4 * band + antenna
        first = step == 0 and entry not in self.seen
        self.seen.add(entry)
        for r in range(4):
            value = product(re["y"][r], re["pilot"], re["exp"][r])
            target = self.sums[buffer][entry][r]
            if first:
                target[0], target[1] = value
            else:
                target[0] += value[0]
                target[1] += value[1]

    def read(self, buffer, entry):
        """Normalized readback word: (data as an integer, exponent, ok)."""
        values = [v for r in range(4) for v in self.sums[buffer][entry][r]]
        shift = 0
        while any(not MANT_MIN <= (v >> shift) <= MANT_MAX for v in values):
            shift += 1
        data = 0
        for r in range(4):
            re_value, im_value = self.sums[buffer][entry][r]
            data |= ((re_value >> shift) & 0xFFFFFF) << (48 * r)
            data |= ((im_value >> shift) & 0xFFFFFF) << (48 * r + 24)
        return data, shift, self.ok[buffer]
