"""Channel generator and case configuration."""

import json
from pathlib import Path

import numpy as np

import cal_channel
from hdl import P, load

# Option registers that the C header may not define yet
REGMAP = load(("esm_regmap", "esm_option"))

# Keys that a slot entry of slot_descriptors cannot change
PER_CASE_KEYS = {"slots", "port_skew", "slot_descriptors", "expect", "name"}

SYMBOL_CODES = {"E": P.SYMT_EMPTY, "D": P.SYMT_DATA, "P": P.SYMT_PILOT, "C": P.SYMT_CAL}
SIZE_CODES = {1024: P.FFT_SIZE_1024, 2048: P.FFT_SIZE_2048, 4096: P.FFT_SIZE_4096}
# FFT_SIZE 3 can be written and is refused at the commit, so no slot plays it
REFUSED_SIZE = 8192
PILOT_AMPLITUDE = 23170
FULL_SCALE = 32768.0


def default_smoothing():
    """Triangular 7-tap window, cut at the allocation edges and renormalized."""
    weights = np.array([1, 2, 3, 4, 3, 2, 1], dtype=float)
    sets = np.zeros((P.SMOOTH_SETS, P.SMOOTH_TAPS), dtype=np.int64)
    for left in range(4):
        for right in range(4):
            taps = np.zeros(P.SMOOTH_TAPS)
            for t in range(P.SMOOTH_TAPS):
                if -left <= t - 3 <= right:
                    taps[t] = weights[t]
            sets[4 * left + right] = np.round(taps / taps.sum() * 16384)
    return sets


def _parse_int(value):
    if isinstance(value, str):
        return int(value, 0)
    return int(value)


class Case:
    """A test case: descriptor, tables, channel and stimulus settings."""

    def __init__(self, config):
        self.config = config
        self.name = config.get("name", "case")
        self.seed = int(config.get("seed", 1))
        self.fft_size = int(config.get("fft_size", 1024))
        if self.fft_size not in SIZE_CODES and self.fft_size != REFUSED_SIZE:
            raise ValueError(f"fft_size {self.fft_size} is not 1024, 2048, 4096 or {REFUSED_SIZE}")
        self.log2n = int(np.log2(self.fft_size))
        self.cadence = int(config.get("cadence", 1))
        self.n_prb = int(config.get("n_prb", 4))
        self.n_sc = 12 * self.n_prb
        self.first_bin = int(config.get("first_bin", self.fft_size // 2 - 6 * self.n_prb))
        scale = self.fft_size // 1024
        self.cp = [int(c) for c in config.get("cp", [88 * scale] + [72 * scale] * 13)]
        symbols = config.get("symbols", "PDDDDDDDDDDDDD")
        if len(symbols) != P.SYM_PER_SLOT:
            raise ValueError("symbols must have 14 entries")
        self.symbol_types = [SYMBOL_CODES[c] for c in symbols]
        self.symbol_letters = symbols
        self.comb4 = bool(config.get("comb4", True))
        self.comb = 4 if self.comb4 else 2
        self.tcode_en = bool(config.get("tcode_en", False))
        self.modulation = config.get("modulation", "qpsk")

        # Pilot pages of the pilot symbols, by order of appearance unless given
        pages = config.get("pages")
        if pages is None:
            pages, count = [], 0
            for letter in symbols:
                if letter in "PC":
                    pages.append(count % 4)
                    count += 1
                else:
                    pages.append(0)
        self.pages = [int(p) for p in pages]

        # Layer masks and allocation boundaries per PRB
        if "prb_masks" in config:
            masks = [_parse_int(m) for m in config["prb_masks"]]
        else:
            layers = int(config.get("layers", 16))
            masks = [(1 << layers) - 1] * self.n_prb
        if len(masks) != self.n_prb:
            raise ValueError("prb_masks needs one entry per PRB")
        boundaries = [_parse_int(b) for b in config.get("prb_boundaries", [0] * self.n_prb)]
        if len(boundaries) != self.n_prb:
            raise ValueError("prb_boundaries needs one entry per PRB")
        self.prb_table = [(masks[i] & 0xFFFF) | ((boundaries[i] & 0xFFFF) << 16)
                          for i in range(self.n_prb)]
        self.prb_table += [0] * (P.MAX_PRB - self.n_prb)

        # Pilot layer map
        self.comb_off = list(config.get("comb_off", [l % self.comb for l in range(16)]))
        self.fcode = list(config.get("fcode", [(l // self.comb) % 2 for l in range(16)]))
        self.tcode = list(config.get("tcode", [(l // (2 * self.comb)) % 2 for l in range(16)]))

        # Antennas
        self.ant_mask = [0] * P.NUM_ANT
        for antenna in config.get("masked_antennas", []):
            self.ant_mask[int(antenna)] = 1
        self.gains = [0x4000] * P.NUM_ANT
        for antenna, gain in config.get("gains", {}).items():
            self.gains[int(antenna)] = _parse_int(gain)

        # LDL^H settings
        self.noise_scale = _parse_int(config.get("noise_scale", 0x4000))
        override = config.get("noise_override")
        self.noise_ovr_en = override is not None
        self.noise_ovr_mant = _parse_int(override[0]) if override else 0
        self.noise_ovr_exp = int(override[1]) if override else 0
        self.floor = _parse_int(config.get("floor", 1678))
        self.cal_ref = int(config.get("cal_ref", 0))
        self.cal_sweeps = int(config.get("cal_sweeps", 0))
        self.cal_subband = int(config.get("cal_subband", 0))
        self.cal_sb_prbs = int(config.get("cal_sb_prbs", 0))
        smoothing = config.get("smoothing", "triangular")
        if smoothing == "triangular":
            self.smoothing = default_smoothing()
        else:
            self.smoothing = np.array(smoothing, dtype=np.int64).reshape(P.SMOOTH_SETS, P.SMOOTH_TAPS)

        # Slots and stimulus
        self.slot_numbers = [int(s) for s in config.get("slots", [0])]
        self.channel = config.get("channel", {})
        self.dead_ports = config.get("dead_ports", [])
        self.dead_antennas = [int(a) for a in config.get("dead_antennas", [])]
        self.port_skew = {int(k): int(v) for k, v in config.get("port_skew", {}).items()}
        self.expect = config.get("expect", {})

        # Own descriptor per slot, or None when every slot uses the one above
        self.slot_descriptors = config.get("slot_descriptors")
        if self.slot_descriptors is not None:
            if len(self.slot_descriptors) != len(self.slot_numbers):
                raise ValueError("slot_descriptors needs one entry per slot")
            if self.slot_descriptors[0] is None:
                raise ValueError("the first slot needs a descriptor")
            for entry in self.slot_descriptors:
                if entry is not None and set(entry) & PER_CASE_KEYS:
                    raise ValueError(f"keys {sorted(set(entry) & PER_CASE_KEYS)} hold for the whole case")

    def slot_config(self, index, entry=None, seed=None):
        """Configuration of one slot alone: the case with a slot entry laid over it."""
        config = {k: v for k, v in self.config.items() if k not in ("slot_descriptors", "expect")}
        config.update(entry or {})
        config["slots"] = [self.slot_numbers[index]]
        config["name"] = f"{self.name}_slot{index}"
        config["seed"] = int(seed if seed is not None else (entry or {}).get("seed", self.seed + 7919 * index))
        return config

    # Derived timeline quantities
    def symbol_samples(self, s):
        """Samples per antenna of symbol s."""
        return self.cp[s] + self.fft_size

    def slot_samples(self):
        return sum(self.symbol_samples(s) for s in range(P.SYM_PER_SLOT))

    def symbol_start(self, s):
        """First sample per antenna of symbol s within its slot."""
        return sum(self.symbol_samples(k) for k in range(s))

    def body_start(self, s):
        return self.symbol_start(s) + self.cp[s]

    def layer_mask(self, prb):
        return self.prb_table[prb] & 0xFFFF

    def active_bins(self):
        return self.first_bin + np.arange(self.n_sc)

    def occasions(self):
        """Pilot occasions as lists of symbol numbers, pairing from the lowest symbol."""
        result, s = [], 0
        while s < P.SYM_PER_SLOT:
            if self.symbol_types[s] == P.SYMT_PILOT:
                if s + 1 < P.SYM_PER_SLOT and self.symbol_types[s + 1] == P.SYMT_PILOT:
                    result.append([s, s + 1])
                    s += 2
                    continue
                result.append([s])
            s += 1
        return result

    def descriptor(self):
        """Descriptor fields by name."""
        return {
            "fft_size": SIZE_CODES.get(self.fft_size, 3), "cadence": self.cadence,
            "n_prb": self.n_prb, "first_bin": self.first_bin, "comb4": int(self.comb4),
            "tcode_en": int(self.tcode_en), "noise_ovr_en": int(self.noise_ovr_en),
            "noise_scale": self.noise_scale, "noise_ovr_mant": self.noise_ovr_mant,
            "noise_ovr_exp": self.noise_ovr_exp & 0xFF, "floor": self.floor,
            "cal_ref": self.cal_ref, "cal_sweeps": self.cal_sweeps,
            "cal_subband": self.cal_subband, "cal_sb_prbs": self.cal_sb_prbs, "cp": list(self.cp),
            "symt": list(self.symbol_types), "page": list(self.pages),
            "comb_off": list(self.comb_off), "fcode": list(self.fcode),
            "tcode": list(self.tcode), "ant_mask": list(self.ant_mask),
            "gain": list(self.gains), "smooth": self.smoothing.tolist(),
        }


def load_case(path):
    return Case(json.loads(Path(path).read_text()))


# Modulation
def constellation(name):
    if name == "qpsk":
        points = np.array([1 + 1j, 1 - 1j, -1 + 1j, -1 - 1j]) / np.sqrt(2)
    elif name == "16qam":
        levels = np.array([-3, -1, 1, 3])
        points = (levels[:, None] + 1j * levels[None, :]).ravel() / np.sqrt(10)
    else:
        raise ValueError(f"unknown modulation {name}")
    return points


def pilot_pages(rng):
    """Four pages of random QPSK pilots, int16 I and Q with 15 fraction bits."""
    re = rng.choice([-PILOT_AMPLITUDE, PILOT_AMPLITUDE], size=(4, P.MAX_SC))
    im = rng.choice([-PILOT_AMPLITUDE, PILOT_AMPLITUDE], size=(4, P.MAX_SC))
    return re.astype(np.int64), im.astype(np.int64)


class Channel:
    """Per-user multipath channel with gains, timing offsets and correlation."""

    def __init__(self, case, rng):
        settings = case.channel
        n_ant, n_layer = P.NUM_ANT, P.NUM_LAYERS
        self.model = settings.get("model", "iid")
        self.snr_db = float(settings.get("snr_db", 30.0))
        self.backoff_db = float(settings.get("backoff_db", 15.0))
        n_taps = int(settings.get("taps", 3))
        min_cp = min(case.cp)
        scale = case.fft_size // 1024
        spread = int(settings.get("delay_spread", 2 * scale))
        offset_max = int(settings.get("timing_offset_max", scale))
        rx_delay_max = int(settings.get("rx_delay_max", 0))
        if spread + offset_max + rx_delay_max > min_cp:
            raise ValueError("delay spread, timing offset and chain delay exceed the CP")

        # Exponential power delay profile
        if n_taps == 1:
            self.delays = np.array([0])
        else:
            self.delays = np.round(np.linspace(0, spread, n_taps)).astype(int)
        decay = float(settings.get("decay", max(spread, 1) / 2.0))
        power = np.exp(-self.delays / decay)
        power /= power.sum()

        self.timing = rng.integers(0, offset_max + 1, size=n_layer)
        self.rx_delay = rng.integers(0, rx_delay_max + 1, size=n_ant)
        gain_std = float(settings.get("rx_gain_std_db", 0.0))
        self.rx_gain = (10 ** (rng.normal(0, gain_std, n_ant) / 20)
                        * np.exp(2j * np.pi * rng.random(n_ant)))
        tx_std = float(settings.get("tx_gain_std_db", 0.0))
        self.tx_gain = 10 ** (rng.normal(0, tx_std, n_layer) / 20)
        # Downlink chain gains, kept for calibration cases
        self.tx_chain_gain = (10 ** (rng.normal(0, gain_std, n_ant) / 20)
                              * np.exp(2j * np.pi * rng.random(n_ant)))

        # Tap gains g[a, l, t]
        def crandn(*shape):
            return (rng.normal(size=shape) + 1j * rng.normal(size=shape)) / np.sqrt(2)

        if self.model == "iid":
            gains = crandn(n_ant, n_layer, n_taps)
        elif self.model == "exp_corr":
            rho = float(settings.get("rho", 0.7))
            index = np.arange(n_layer)
            correlation = rho ** np.abs(index[:, None] - index[None, :])
            root = np.linalg.cholesky(correlation).T
            gains = np.einsum("alt,lm->amt", crandn(n_ant, n_layer, n_taps), root)
        elif self.model == "cond":
            # Gram condition number set by prescribed singular values, flat across layers
            condition = float(settings.get("cond", 1000.0))
            singular = np.sqrt(np.geomspace(condition, 1.0, n_layer))
            singular *= np.sqrt(n_ant * n_layer / np.sum(singular ** 2))
            left, _ = np.linalg.qr(crandn(n_ant, n_layer))
            right, _ = np.linalg.qr(crandn(n_layer, n_layer))
            base = left @ np.diag(singular) @ right.conj().T
            # One scalar fading per tap keeps the singular values at every subcarrier
            # Unit mean power over the active band
            scalar = crandn(n_taps)
            frequency = (case.active_bins() - case.fft_size // 2) / case.fft_size
            fading = np.exp(-2j * np.pi * frequency[:, None] * self.delays[None, :]) @ (scalar * np.sqrt(power))
            scalar = scalar / np.sqrt(np.mean(np.abs(fading) ** 2))
            gains = base[:, :, None] * scalar[None, None, :]
        else:
            raise ValueError(f"unknown channel model {self.model}")
        gains = gains * np.sqrt(power)[None, None, :]

        # Second users of split layers, each with its own channel
        self.splits = [(int(layer), int(prb)) for layer, prb in settings.get("split_layers", [])]
        if self.splits:
            extra = len(self.splits)
            gains = np.concatenate([gains, crandn(n_ant, extra, n_taps) * np.sqrt(power)[None, None, :]],
                                   axis=1)
            self.timing = np.concatenate([self.timing, rng.integers(0, offset_max + 1, size=extra)])
            self.tx_gain = np.concatenate([self.tx_gain, np.ones(extra)])

        for first, second in settings.get("identical_users", []):
            gains[:, second, :] = gains[:, first, :]
            self.timing[second] = self.timing[first]
            self.tx_gain[second] = self.tx_gain[first]
        self.gains = gains
        self.noise_var = 10 ** (-self.snr_db / 10)

    def frequency_response(self, case, bins):
        """H[a, l, k] at the given FFT bins (bin N/2 is DC), including chain gains."""
        n = case.fft_size
        frequency = (np.asarray(bins) - n // 2) / n
        delays = (self.delays[None, :] + self.timing[:, None])          # [l, t]
        phase = np.exp(-2j * np.pi * frequency[None, None, :] * delays[:, :, None])  # [l, t, k]
        response = np.einsum("alt,ltk->alk", self.gains, phase)
        chain = self.rx_gain[:, None] * np.exp(
            -2j * np.pi * frequency[None, :] * self.rx_delay[:, None])   # [a, k]
        response = response * chain[:, None, :] * self.tx_gain[None, :, None]
        # Fold the split layers' second users back in above their first PRB
        for index, (layer, prb) in enumerate(self.splits):
            upper = np.asarray(bins) >= case.first_bin + 12 * prb
            response[:, layer, upper] = response[:, P.NUM_LAYERS + index, upper]
        return response[:, :P.NUM_LAYERS]


def frequency_symbols(case, rng, pilots):
    """Transmitted frequency-domain symbols X[slot][s] as [layer, k] arrays (None when silent)."""
    points = constellation(case.modulation)
    pilot_re, pilot_im = pilots
    k = np.arange(case.n_sc)
    prb = k // 12
    masks = np.array([case.layer_mask(p) for p in range(case.n_prb)])
    active = ((masks[prb][None, :] >> np.arange(16)[:, None]) & 1).astype(bool)  # [l, k]
    occasions = case.occasions()
    pilot_index = {}
    for occasion in occasions:
        for u, s in enumerate(occasion):
            pilot_index[s] = (u, len(occasion))

    slots = []
    for _ in case.slot_numbers:
        symbols = []
        for s in range(P.SYM_PER_SLOT):
            kind = case.symbol_types[s]
            if kind == P.SYMT_DATA:
                data = points[rng.integers(0, len(points), size=(16, case.n_sc))]
                symbols.append(np.where(active, data, 0))
            elif kind == P.SYMT_PILOT:
                u, length = pilot_index[s]
                page = case.pages[s]
                value = (pilot_re[page, k] + 1j * pilot_im[page, k]) / FULL_SCALE
                x = np.zeros((16, case.n_sc), dtype=complex)
                for layer in range(16):
                    on = (k % case.comb == case.comb_off[layer]) & active[layer]
                    sign = (-1.0) ** (case.fcode[layer] * (k // case.comb))
                    if length == 2 and case.tcode_en:
                        sign = sign * (-1.0) ** (case.tcode[layer] * u)
                    x[layer] = np.where(on, value * sign, 0)
                symbols.append(x)
            else:
                symbols.append(None)
        slots.append(symbols)
    return slots


def synthesize(case, channel, symbols, rng):
    """Time-domain samples per antenna over all slots, before quantization."""
    n = case.fft_size
    slot_length = case.slot_samples()
    total = slot_length * len(case.slot_numbers)
    n_layer = channel.gains.shape[1]
    bins = case.active_bins()
    body = np.arange(n)
    sign = (-1.0) ** body

    # Transmit streams per layer
    streams = np.zeros((n_layer, total), dtype=complex)
    for slot_index, slot in enumerate(symbols):
        base = slot_index * slot_length
        for s, x in enumerate(slot):
            if x is None:
                continue
            spectrum = np.zeros((n_layer, n), dtype=complex)
            spectrum[:P.NUM_LAYERS, bins] = x
            # Move each split layer's upper PRBs to its second user
            for index, (layer, prb) in enumerate(channel.splits):
                columns = bins[12 * prb:]
                spectrum[P.NUM_LAYERS + index, columns] = spectrum[layer, columns]
                spectrum[layer, columns] = 0
            time = sign[None, :] * np.fft.ifft(spectrum, axis=1) * np.sqrt(n)
            cp = case.cp[s]
            start = base + case.symbol_start(s)
            streams[:, start:start + cp] = time[:, n - cp:]
            streams[:, start + cp:start + cp + n] = time

    # Multipath with per-user timing offsets, then chain delay and gain
    n_taps = len(channel.delays)
    shifted = np.zeros((n_layer * n_taps, total), dtype=complex)
    for layer in range(n_layer):
        for tap in range(n_taps):
            delay = channel.timing[layer] + channel.delays[tap]
            row = layer * n_taps + tap
            shifted[row, delay:] = streams[layer, :total - delay] * channel.tx_gain[layer]
    gains = channel.gains.reshape(P.NUM_ANT, n_layer * n_taps)
    received = gains @ shifted
    output = np.zeros_like(received)
    for antenna in range(P.NUM_ANT):
        delay = channel.rx_delay[antenna]
        output[antenna, delay:] = received[antenna, :total - delay] * channel.rx_gain[antenna]

    noise = (rng.normal(size=output.shape) + 1j * rng.normal(size=output.shape))
    output += noise * np.sqrt(channel.noise_var / 2)
    return output


def quantize(case, channel, samples):
    """Scale to the back-off from full scale and round to int16. Returns (re, im, clipped)."""
    live = np.ones(P.NUM_ANT, dtype=bool)
    live[case.dead_antennas] = False
    # Scale to the loudest symbol
    power = np.abs(samples[live]) ** 2
    slot_length = case.slot_samples()
    rms = 0.0
    for slot_index in range(len(case.slot_numbers)):
        for s in range(P.SYM_PER_SLOT):
            start = slot_index * slot_length + case.symbol_start(s)
            part = power[:, start:start + case.symbol_samples(s)]
            rms = max(rms, float(np.sqrt(part.mean())))
    amplitude = FULL_SCALE * 10 ** (-channel.backoff_db / 20) / rms
    scaled = samples * amplitude
    re = np.round(scaled.real)
    im = np.round(scaled.imag)
    clipped = int(np.sum((re > 32767) | (re < -32768) | (im > 32767) | (im < -32768)))
    re = np.clip(re, -32768, 32767).astype(np.int64)
    im = np.clip(im, -32768, 32767).astype(np.int64)
    re[~live] = 0
    im[~live] = 0
    return re, im, clipped, amplitude


def apply_dead_ports(case, re, im):
    """Zero or remove the samples of dead ports. Returns the per-antenna sample valid flags."""
    valid = np.ones(re.shape, dtype=bool)
    slot_length = case.slot_samples()
    for dead in case.dead_ports:
        port = int(dead["port"])
        first = int(dead.get("from_symbol", 0))
        slot = int(dead.get("from_slot", 0))
        start = slot * slot_length + case.symbol_start(first)
        stop = re.shape[1]
        # A port that misses only some symbols comes back at the next one
        if "count" in dead:
            last = slot * P.SYM_PER_SLOT + first + int(dead["count"])
            stop = (last // P.SYM_PER_SLOT) * slot_length + case.symbol_start(last % P.SYM_PER_SLOT)
        antennas = slice(4 * port, 4 * port + 4)
        re[antennas, start:stop] = 0
        im[antennas, start:stop] = 0
        if dead.get("mode", "absent") == "absent":
            valid[antennas, start:stop] = False
    return valid


class Stimulus:
    """Everything the generator makes for one case."""

    def __init__(self, case, pilots=None):
        self.case = case
        rng = np.random.default_rng(case.seed)
        self.pilots = pilot_pages(rng)
        # A slot that keeps the active descriptor keeps its pilot pages too
        if pilots is not None:
            self.pilots = pilots
        self.channel = Channel(case, rng)
        self.symbols = frequency_symbols(case, rng, self.pilots)
        samples = synthesize(case, self.channel, self.symbols, rng)
        self.cal, self.cal_schedule = cal_channel.add_calibration(case, samples, self.pilots)
        self.re, self.im, self.clipped, self.amplitude = quantize(case, self.channel, samples)
        self.valid = apply_dead_ports(case, self.re, self.im)

    def port_lines(self, port):
        """Stimulus lines of one port: TUSER and TDATA in hex, x digits for no sample."""
        case = self.case
        antennas = slice(4 * port, 4 * port + 4)
        re = self.re[antennas].T.ravel() & 0xFFFF
        im = self.im[antennas].T.ravel() & 0xFFFF
        valid = self.valid[antennas].T.ravel()
        tuser = np.zeros(re.shape, dtype=np.int64)
        slot_length = case.slot_samples()
        for slot_index in range(len(case.slot_numbers)):
            for s in range(P.SYM_PER_SLOT):
                index = 4 * (slot_index * slot_length + case.symbol_start(s))
                tuser[index] = 1 | (s << 1)
        data = (im << 16) | re
        return hex_lines(tuser, data, valid)

    def port_arrays(self, port):
        """The samples of one port as read_port_file returns them."""
        case = self.case
        antennas = slice(4 * port, 4 * port + 4)
        valid = self.valid[antennas].T.ravel()
        tuser = np.zeros(valid.shape, dtype=np.int64)
        slot_length = case.slot_samples()
        for slot_index in range(len(case.slot_numbers)):
            for s in range(P.SYM_PER_SLOT):
                tuser[4 * (slot_index * slot_length + case.symbol_start(s))] = 1 | (s << 1)
        re = np.where(valid, self.re[antennas].T.ravel(), 0)
        im = np.where(valid, self.im[antennas].T.ravel(), 0)
        return np.where(valid, tuser, 0), re, im, valid

    def write_ports(self, outdir):
        outdir = Path(outdir)
        outdir.mkdir(parents=True, exist_ok=True)
        for port in range(P.NUM_SLICES):
            lines = self.port_lines(port)
            (outdir / f"port{port:02d}.hex").write_text("\n".join(lines.tolist()) + "\n")

    def true_symbols(self):
        """Transmitted symbols per slot and data symbol, [layer, k]."""
        result = {}
        for slot_index, slot in enumerate(self.symbols):
            for s, x in enumerate(slot):
                if x is not None and self.case.symbol_types[s] == P.SYMT_DATA:
                    result[(slot_index, s)] = x
        return result


# Stimulus line format: two TUSER digits, a space, eight TDATA digits
LINE_WIDTH = 11
HEX_DIGITS = np.frombuffer(b"0123456789abcdef", dtype=np.uint8)
ABSENT_LINE = np.frombuffer(b"xx xxxxxxxx", dtype=np.uint8)
DIGIT_VALUES = np.full(256, -1, dtype=np.int64)
DIGIT_VALUES[HEX_DIGITS] = np.arange(16)
DIGIT_VALUES[np.frombuffer(b"ABCDEF", dtype=np.uint8)] = np.arange(10, 16)


def hex_lines(tuser, data, valid):
    """Stimulus lines of TUSER and TDATA in hex, and x digits where no sample is valid."""
    if tuser.size and int(tuser.max()) > 0xFF:
        raise ValueError("TUSER does not fit two hex digits")
    chars = np.empty((data.size, LINE_WIDTH), dtype=np.uint8)
    for digit in range(2):
        chars[:, digit] = HEX_DIGITS[(tuser >> (4 * (1 - digit))) & 0xF]
    chars[:, 2] = ord(" ")
    for digit in range(8):
        chars[:, 3 + digit] = HEX_DIGITS[(data >> (4 * (7 - digit))) & 0xF]
    chars[~valid] = ABSENT_LINE
    return chars.view(f"S{LINE_WIDTH}").ravel().astype(f"U{LINE_WIDTH}")


def read_port_file(path):
    """Parse a stimulus file. Returns (tuser, re, im, valid) per port sample."""
    # Decode the fixed-width lines at once, and leave any other text to the line parser
    raw = np.frombuffer(Path(path).read_bytes(), dtype=np.uint8)
    if raw.size % (LINE_WIDTH + 1) == 0:
        grid = raw.reshape(-1, LINE_WIDTH + 1)
        valid = grid[:, 0] != ord("x")
        values = DIGIT_VALUES[grid[:, [0, 1] + list(range(3, LINE_WIDTH))]]
        if ((grid[:, 2] == ord(" ")).all() and (grid[:, LINE_WIDTH] == ord("\n")).all()
                and (grid[~valid, :LINE_WIDTH] == ABSENT_LINE).all() and (values[valid] >= 0).all()):
            weights = 16 ** np.arange(7, -1, -1, dtype=np.int64)
            tuser = np.where(valid, values[:, 0] * 16 + values[:, 1], 0)
            data = np.where(valid, values[:, 2:] @ weights, 0)
            re = data & 0xFFFF
            im = data >> 16
            re = np.where(re >= 32768, re - 65536, re)
            im = np.where(im >= 32768, im - 65536, im)
            return tuser, re, im, valid
    return read_port_lines(path)


def read_port_lines(path):
    """Parse a stimulus file line by line, naming the first line that is not a sample."""
    tuser, re, im, valid = [], [], [], []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        fields = line.split()
        if len(fields) != 2:
            raise ValueError(f"{path}:{number}: expected TUSER and TDATA")
        if fields[0] == "xx":
            tuser.append(0)
            re.append(0)
            im.append(0)
            valid.append(False)
            continue
        user, data = int(fields[0], 16), int(fields[1], 16)
        tuser.append(user)
        value_re, value_im = data & 0xFFFF, data >> 16
        re.append(value_re - 65536 if value_re >= 32768 else value_re)
        im.append(value_im - 65536 if value_im >= 32768 else value_im)
        valid.append(True)
    return (np.array(tuser), np.array(re, dtype=np.int64), np.array(im, dtype=np.int64),
            np.array(valid))


# Register programming list
def read_c_header(path):
    """#define NAME VALUE lines of the C register header."""
    import re
    values = {}
    pattern = re.compile(r"^#define\s+(\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?\s*$")
    for line in Path(path).read_text().splitlines():
        if not line.startswith("#define"):
            continue
        match = pattern.match(line)
        if match:
            values[match.group(1)] = int(match.group(2), 0)
    return values


class RegisterMap:
    """Names of the C header, without the ESM_REG_ prefix. A missing name is an error."""

    def __init__(self, path):
        self.path = path
        self.values = read_c_header(path)

    def __getitem__(self, name):
        key = "ESM_REG_" + name
        if key not in self.values:
            raise KeyError(f"{self.path}: {key} is not defined")
        return self.values[key]


def register_writes(case, pilots, header):
    """(address, data) writes that program the shadow bank and commit it."""
    regs = RegisterMap(header)
    desc = case.descriptor()
    base = regs["DESC_SHADOW_BASE"]
    writes = []

    def put(offset, value):
        writes.append((base + offset, value & 0xFFFFFFFF))

    put(regs["D_FORMAT"], (desc["fft_size"] << regs["D_FFT_SIZE_LSB"])
        | (desc["cadence"] << regs["D_CADENCE_LSB"]) | (desc["comb4"] << regs["D_COMB4_BIT"])
        | (desc["tcode_en"] << regs["D_TCODE_EN_BIT"])
        | (desc["noise_ovr_en"] << regs["D_NOISE_OVR_EN_BIT"]))
    put(regs["D_CARRIER"], (desc["n_prb"] << regs["D_NPRB_LSB"])
        | (desc["first_bin"] << regs["D_FIRST_BIN_LSB"]))
    put(regs["D_NOISE_SCALE"], desc["noise_scale"])
    put(regs["D_NOISE_OVR"], (desc["noise_ovr_mant"] << regs["D_NOISE_MANT_LSB"])
        | ((desc["noise_ovr_exp"] & 0xFF) << regs["D_NOISE_EXP_LSB"]))
    put(regs["D_FLOOR"], desc["floor"])
    put(regs["D_CAL"], (desc["cal_ref"] << regs["D_CAL_REF_LSB"])
        | (desc["cal_sweeps"] << regs["D_CAL_SWEEPS_LSB"])
        | (desc["cal_subband"] << regs["D_CAL_SUBBAND_LSB"])
        | (desc["cal_sb_prbs"] << REGMAP.REG_D_CAL_SB_PRBS_LSB))
    # Two bits per symbol or layer, entry i at bit 2i
    put(regs["D_SYMT"], sum(t << (2 * s) for s, t in enumerate(desc["symt"])))
    put(regs["D_PAGE"], sum(p << (2 * s) for s, p in enumerate(desc["page"])))
    put(regs["D_COMB_OFF"], sum(o << (2 * l) for l, o in enumerate(desc["comb_off"])))
    put(regs["D_CODES"], sum(f << (regs["D_FCODE_LSB"] + l) for l, f in enumerate(desc["fcode"]))
        | sum(t << (regs["D_TCODE_LSB"] + l) for l, t in enumerate(desc["tcode"])))
    put(regs["D_ANT_MASK0"], sum(m << a for a, m in enumerate(desc["ant_mask"][:32])))
    put(regs["D_ANT_MASK1"], sum(m << a for a, m in enumerate(desc["ant_mask"][32:])))
    for s in range(regs["D_CP_ENTRIES"]):
        put(regs["D_CP_BASE"] + 4 * s, desc["cp"][s])
    for a in range(regs["D_GAIN_ENTRIES"]):
        put(regs["D_GAIN_BASE"] + 4 * a, desc["gain"][a])
    coefficients = [c for row in desc["smooth"] for c in row]
    for i in range(regs["D_SMOOTH_ENTRIES"]):
        put(regs["D_SMOOTH_BASE"] + 4 * i, coefficients[i] & 0xFFFF)

    # PRB table and the pilot pages that the pilot symbols use
    for prb in range(case.n_prb):
        writes.append((regs["PRB_SHADOW_BASE"] + 4 * prb, case.prb_table[prb]))
    pilot_re, pilot_im = pilots
    pages = sorted({case.pages[s] for s in range(P.SYM_PER_SLOT)
                    if case.symbol_types[s] in (P.SYMT_PILOT, P.SYMT_CAL)})
    for page in pages:
        for k in range(case.n_sc):
            value = ((int(pilot_im[page, k]) & 0xFFFF) << 16) | (int(pilot_re[page, k]) & 0xFFFF)
            writes.append((regs["PILOT_SHADOW_BASE"] + page * regs["PILOT_PAGE_STRIDE"] + 4 * k, value))

    writes.append((regs["BANK_CMD"], 1 << regs["BANK_CMD_COMMIT_BIT"]))
    return writes


def counter_addresses(header):
    """Counter register address of every model counter name, per slice or antenna where indexed."""
    regs = RegisterMap(header)
    singles = ["STROBE_ERR", "TAG_ERR", "INCOMPLETE", "FLOOR", "LIVE_DROP", "NO_FACTOR",
               "BACKLOG_DISCARD", "OUT_SAT", "SINR_DROP", "EXPORT_ABORT", "EXPORT_ERR", "CAL_DONE"]
    addresses = {name: regs["CNT_" + name] for name in singles}
    addresses["MISALIGN"] = [regs["CNT_MISALIGN_BASE"] + 4 * i for i in range(P.NUM_SLICES)]
    addresses["RESET_DISCARD"] = [regs["CNT_RESET_DISCARD_BASE"] + 4 * i for i in range(P.NUM_SLICES)]
    addresses["SAT"] = [regs["CNT_SAT_BASE"] + 4 * i for i in range(P.NUM_ANT)]
    return addresses


# Commit check
BUILDS = ("full", "base")


def commit_codes(case, used_layers, active=None, build="full"):
    """Failing commit codes of the interface document for a descriptor written as case.

    The full build also checks CAL_REF and CAL_SUBBAND, which the base build leaves out.

    used_layers is D_LAYERS_USED of the shadow bank, active the case of the active descriptor
    (None while the active bank holds the reset values, which every transition passes and
    whose carrier and PRB table are zero).
    """
    if build not in BUILDS:
        raise ValueError(f"unknown build {build}")
    full = build == "full"
    n, c = case.fft_size, case.cadence
    readout = {1024: P.READOUT_OFFSET_1024, 2048: P.READOUT_OFFSET_2048,
               4096: P.READOUT_OFFSET_4096, REFUSED_SIZE: P.READOUT_OFFSET_4096}
    types = case.symbol_letters
    codes = []
    if n == REFUSED_SIZE:
        codes.append(2)
    if c not in (1, 2, 4):
        codes.append(3)
    if case.n_prb == 0:
        codes.append(4)
    if 12 * case.n_prb > n:
        codes.append(5)
    if case.first_bin + 12 * case.n_prb > n:
        codes.append(6)
    if readout[n] + 24 * case.n_prb + 64 > 4 * c * (min(case.cp) + n):
        codes.append(7)
    first_pilot = types.find("P")
    if (types[:first_pilot] if first_pilot >= 0 else types).count("D") > 3:
        codes.append(8)
    runs = [run for run in types.replace("D", " ").replace("E", " ").replace("C", " ").split()]
    if len(runs) > 2:
        codes.append(9)
    if any(len(run) > 2 for run in runs):
        codes.append(10)
    layers = [l for l in range(16) if (used_layers >> l) & 1]
    if any(case.comb_off[l] >= 2 and not case.comb4 for l in layers):
        codes.append(11)
    keys = [(case.comb_off[l], case.fcode[l], case.tcode[l] if case.tcode_en else 0) for l in layers]
    if len(set(keys)) != len(keys):
        codes.append(12)
    if case.tcode_en and any(len(run) == 1 for run in runs):
        codes.append(13)
    if full and case.ant_mask[case.cal_ref]:
        codes.append(14)
    if full and "C" in types:
        subbands, width = case.cal_subband, case.cal_sb_prbs
        if not (1 <= subbands <= 8 and width > 0 and (subbands - 1) * width < case.n_prb
                <= subbands * width):
            codes.append(17)
    if c * min(case.cp) < P.PORT_SKEW_MAX + c:
        codes.append(18)

    # Transition from the active descriptor, the new slot's first sample at cycle 0
    if active is not None:
        n_old, c_old = active.fft_size, active.cadence
        last_old = -c_old
        if not c * (4 * (case.cp[0] + n) - 2 * n) > last_old + 2 * n_old + 128:
            codes.append(15)
        first_new = c * 4 * (case.cp[0] + n) - c
        if not first_new > last_old + readout[n_old] + 24 * active.n_prb + 128:
            codes.append(16)

    # A slot with data but no occasion must keep the carrier and masks its factor was built for
    if "P" not in types and "D" in types and prb_table_changes(case, active):
        codes.append(19)
    return sorted(codes)


def prb_table_changes(case, active):
    """True when the carrier or a layer mask of PRBs 0 to n_PRB - 1 differs from active's."""
    if active is None:
        carrier, table = (0, 0), [0] * P.MAX_PRB
    else:
        carrier, table = (active.n_prb, active.first_bin), active.prb_table
    if (case.n_prb, case.first_bin) != carrier:
        return True
    return any((case.prb_table[prb] ^ table[prb]) & 0xFFFF for prb in range(case.n_prb))


def transition_margins(case, active):
    """Slack in cycles of the two transition conditions (positive passes)."""
    n, c = case.fft_size, case.cadence
    readout = {1024: P.READOUT_OFFSET_1024, 2048: P.READOUT_OFFSET_2048,
               4096: P.READOUT_OFFSET_4096}
    last_old = -active.cadence
    drain = c * (4 * (case.cp[0] + n) - 2 * n) - (last_old + 2 * active.fft_size + 128)
    first_new = c * 4 * (case.cp[0] + n) - c
    readout_slack = first_new - (last_old + readout[active.fft_size] + 24 * active.n_prb + 128)
    return drain, readout_slack
