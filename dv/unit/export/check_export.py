#!/usr/bin/env python3
"""Check the export testbench's memory image and counts against the specification.

The reference follows the Export section of the specification and the unit
document: it decides from the case and the observed export starts and grants
which occasions are exported, dropped or discarded, which PRBs are overtaken,
where every record and exponent entry lies and what it holds. Start and grant
cycles are taken from the log because the specification leaves them to the
memory's pace; every rule that depends on them is checked here.
"""

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import export_hash as hashes  # noqa: E402

KIND_PILOT_LAST = 3
START_DELAY = 6 + 144 + 64
START_SLACK = 4
# A start waits for the previous export's last correction reads when a solve changed the buffer
BUFFER_WAIT = 400
CLEAR_CYCLES = 16
HARD_RESET_CYCLES = 6
RECORD_BYTES = 4096
BEAT_BYTES = 32
SLICES = 16
WORDS = 8
LANES = 8
HEADROOM = 5
MASK32 = 0xFFFFFFFF


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def sat16(value):
    return max(-32768, min(32767, value))


def corrected(h_word, c_word):
    """sat16((h * c + 2^18) >> 19) for I and Q, c with 14 fraction bits, as a 32-bit word."""
    h_re, h_im = signed(h_word, 16), signed(h_word >> 16, 16)
    c_re, c_im = signed(c_word, 20), signed(c_word >> 20, 20)
    out_re = sat16((h_re * c_re - h_im * c_im + (1 << 18)) >> 19)
    out_im = sat16((h_re * c_im + h_im * c_re + (1 << 18)) >> 19)
    return (out_re & 0xFFFF) | ((out_im & 0xFFFF) << 16)


def read_case(path):
    config, symbols, enables, flushes = {}, [], [], []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if fields[0] == "cfg":
                config[fields[1]] = int(fields[2])
            elif fields[0] == "sym":
                start, kind, hbank, slot, number, prbs, uid = map(int, fields[1:])
                symbols.append(dict(start=start, kind=kind, hbank=hbank, slot=slot,
                                    number=number, prbs=prbs, uid=uid))
            elif fields[0] == "set":
                enables.append((int(fields[1]), fields[2], int(fields[3])))
            elif fields[0] == "flush":
                flushes.append(int(fields[1]))
    return config, symbols, enables, flushes


def read_log(path):
    log = dict(grants=[], starts=[], ends=[], flushes=[], hard=[])
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            values = list(map(int, fields[1:]))
            if fields[0] == "G":
                log["grants"].append(dict(cycle=values[0], prb=values[1], bank=values[2]))
            elif fields[0] == "S":
                log["starts"].append(dict(cycle=values[0], region=values[1], buf=values[2],
                                          gen=values[3], solved=values[4]))
            elif fields[0] == "E":
                log["ends"].append(values[0])
            elif fields[0] == "H":
                log["hard"].append(values[0])
            elif fields[0] == "C":
                log.setdefault("solves", []).append(values[0])
            elif fields[0] == "F":
                log["flushes"].append(dict(start=values[0], quiet=values[1], open=values[2]))
            elif fields[0] in "ARIZK":
                log[fields[0]] = values
    return log


def read_memory(path):
    memory = {}
    with open(path) as handle:
        for line in handle:
            address, data = line.split()
            memory[int(address, 16)] = int(data, 16)
    return memory


class Checker:
    def __init__(self):
        self.errors = []

    def expect(self, condition, text):
        if not condition:
            self.errors.append(text)
        return condition


def setting_at(config, settings, name, cycle):
    """Value of a register in a cycle, after the changes of the case."""
    value = config[name]
    for when, changed, setting in settings:
        if when <= cycle and changed == name:
            value = setting
    return value


def completions(symbols, hard_resets):
    """Every last pilot symbol completes at its last RE, with its occasion within the slot."""
    occasions, previous = [], None
    for symbol in sorted(symbols, key=lambda item: item["start"]):
        if symbol["kind"] != KIND_PILOT_LAST:
            continue
        if previous and any(previous["start"] < cycle <= symbol["start"] for cycle in hard_resets):
            previous = None
        index = 1 if (previous and previous["slot"] == symbol["slot"]
                      and previous["number"] < symbol["number"]) else 0
        occasions.append(dict(symbol, index=index,
                              done=symbol["start"] + 2 * (12 * symbol["prbs"] - 1)))
        previous = symbol
    return occasions


def overtake_cycle(symbols, occasion, prb, since):
    """First cycle from `since` on in which a later last pilot symbol of the bank issues PRB >= prb."""
    first = None
    for symbol in symbols:
        if (symbol["kind"] != KIND_PILOT_LAST or symbol["hbank"] != occasion["hbank"]
                or symbol["start"] <= occasion["start"] or prb >= symbol["prbs"]):
            continue
        last_re = symbol["start"] + 2 * (12 * symbol["prbs"] - 1)
        if symbol["start"] + 24 * prb >= since:
            cycle = symbol["start"] + 24 * prb
        elif since <= last_re:
            cycle = since + ((since - symbol["start"]) % 2)
        else:
            continue
        first = cycle if first is None else min(first, cycle)
    return first


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True)
    parser.add_argument("--expect-drops", type=int, default=None)
    parser.add_argument("--expect-flush-zero", action="store_true")
    parser.add_argument("--expect-overtaken", action="store_true")
    parser.add_argument("--expect-cal-words", action="store_true")
    parser.add_argument("--max-prb-cycles", type=float, default=None)
    args = parser.parse_args()

    config, symbols, enables, flushes = read_case(os.path.join(args.dir, "case.txt"))
    log = read_log(os.path.join(args.dir, "log.txt"))
    memory = read_memory(os.path.join(args.dir, "mem.txt"))
    check = Checker()

    # Datapath reset windows, from the request to the end of the clear
    reset_windows = [(item["start"], item["quiet"] + 2 + CLEAR_CYCLES) for item in log["flushes"]]
    hard_windows = [(cycle, cycle + HARD_RESET_CYCLES) for cycle in log["hard"]]
    check.expect(len(log["flushes"]) == len(flushes),
                 f"{len(flushes)} datapath resets in the case, {len(log['flushes'])} completed")

    # Walk completions, starts and resets in time order
    events = [(occ["done"] + 1, 1, occ) for occ in completions(symbols, log["hard"])]
    events += [(window[0], 3, window) for window in hard_windows]
    events += [(start["cycle"] - 1, 0, start) for start in log["starts"]]
    events += [(window[0], 2, window) for window in reset_windows]
    events.sort(key=lambda item: (item[0], item[1]))
    waiting, exports, dropped_prbs, drops, epoch = None, [], 0, 0, 0
    previous_end = None
    for cycle, kind, item in events:
        if kind == 2:
            waiting = None
        elif kind == 3:
            # The hard reset loses the waiting occasion, the ring pointer and the sequence number
            waiting, previous_end = None, None
            for export in exports:
                export["cut"] = True
            epoch = len(exports)
        elif kind == 1:
            in_reset = any(lo <= cycle <= hi for lo, hi in reset_windows + hard_windows)
            if waiting is not None and not in_reset:
                drops += 1
                dropped_prbs += min(waiting["prbs"], setting_at(config, enables, "size", cycle))
                waiting = None
            if setting_at(config, enables, "enable", cycle) and not in_reset:
                waiting = item
        else:
            if not check.expect(waiting is not None, f"export started at {cycle} with no occasion"):
                continue
            earliest = waiting["done"] + START_DELAY
            if previous_end is not None:
                earliest = max(earliest, previous_end)
            slack = START_SLACK
            if exports and any(exports[-1]["start"]["cycle"] <= solve <= cycle
                               for solve in log.get("solves", [])):
                slack = BUFFER_WAIT
            check.expect(earliest <= cycle <= earliest + slack,
                         f"occasion {waiting['uid']} started at {cycle}, expected from {earliest}")
            exports.append(dict(occasion=waiting, start=item, cut=False, number=len(exports) - epoch))
            waiting = None
            index = len(exports) - 1
            previous_end = log["ends"][index] if index < len(log["ends"]) else None
    check.expect(waiting is None, "an occasion was still waiting at the end")
    check.expect(len(log["ends"]) == len(exports), "an export did not end")

    # Expected image, later exports overwriting earlier ones in the ring
    expected, optional, absent_count, pointer = {}, {}, 0, 0
    for position, export in enumerate(exports):
        occasion, start, number = export["occasion"], export["start"], export["number"]
        begin, end = start["cycle"], log["ends"][position]
        if number == 0:
            pointer = 0

        # Registers as sampled in the start cycle
        def setting(name):
            return setting_at(config, enables, name, begin - 1)
        size, sb_prbs = setting("size"), setting("sb_prbs")
        base, exp_base = setting("base") & ~0xFFF, setting("exp_base") & ~0xFFF
        ring = setting("regions") or 1
        region = pointer if pointer < ring else 0
        pointer = 0 if region + 1 == ring else region + 1
        check.expect(start["region"] == region,
                     f"export {number} reported region {start['region']}, expected {region}")
        flush_cut = any(begin <= lo <= end for lo, _ in reset_windows) or export["cut"]
        flush_at = min([lo for lo, _ in reset_windows + hard_windows if begin <= lo <= end],
                       default=None)
        grants = [g for g in log["grants"] if begin <= g["cycle"] <= end]
        prbs = min(occasion["prbs"], size)
        order = [g["prb"] for g in grants]
        check.expect(order == sorted(set(order)) and all(p < prbs for p in order),
                     f"export {number} requested PRBs out of order or out of range: {order}")
        check.expect(all(g["bank"] == occasion["hbank"] for g in grants),
                     f"export {number} requested the wrong H bank")
        granted = {g["prb"]: g["cycle"] for g in grants}
        for prb in range(prbs):
            overtaken_from = overtake_cycle(symbols, occasion, prb, begin - 2)
            if prb in granted:
                present = overtaken_from is None or overtaken_from > granted[prb] - 1
            else:
                present = False
                if flush_cut and (flush_at is None or overtaken_from is None
                                  or overtaken_from > flush_at):
                    continue
                check.expect(overtaken_from is not None and overtaken_from <= end,
                             f"export {number} left PRB {prb} out without an overtaking RE")
            if not present:
                absent_count += 1
                continue
            target = optional if flush_cut else expected
            index = size * region + prb
            subband = 0 if sb_prbs == 0 else min(prb // sb_prbs, 7)
            for slice_index in range(SLICES):
                for word in range(WORDS):
                    antenna = 4 * slice_index + word // 2
                    c_word = hashes.correction(start["buf"], start["gen"], subband, antenna)
                    value = 0
                    for lane in range(LANES):
                        h = hashes.h_word(occasion["uid"], prb, slice_index, word, lane)
                        value |= corrected(h, c_word) << (32 * lane)
                    address = (base + RECORD_BYTES * index + BEAT_BYTES * (8 * slice_index + word)) & MASK32
                    target[address] = value
            entry = 0
            for slice_index in range(SLICES):
                exponent = min(hashes.h_exp(occasion["uid"], prb, slice_index) + HEADROOM, 127)
                entry |= (exponent & 0xFF) << (8 * slice_index)
            entry |= (occasion["slot"] & 0x3FF) << 128
            entry |= occasion["index"] << 144
            entry |= occasion["hbank"] << 152
            entry |= start["solved"] << 153
            entry |= (number & MASK32) << 160
            target[(exp_base + BEAT_BYTES * index) & MASK32] = entry

    # Compare the image
    mismatches = 0
    for address, value in sorted(expected.items()):
        if memory.get(address) != value:
            mismatches += 1
            if mismatches <= 10:
                got = memory.get(address)
                check.expect(False, f"address {address:08x}: got "
                             f"{'nothing' if got is None else f'{got:064x}'}, expected {value:064x}")
    for address, value in sorted(memory.items()):
        if address in expected:
            continue
        if address in optional:
            check.expect(value == optional[address], f"address {address:08x} of a cut export differs")
            continue
        check.expect(False, f"unexpected write at {address:08x}")
    if mismatches > 10:
        check.expect(False, f"{mismatches} mismatching beats in all")

    # Counters
    aborts = log["A"][0]
    check.expect(aborts == absent_count + dropped_prbs,
                 f"EXPORT_ABORT pulses {aborts}, expected {absent_count} overtaken + {dropped_prbs} dropped")
    check.expect(log["R"][0] == log["I"][0],
                 f"EXPORT_ERR pulses {log['R'][0]}, expected {log['I'][0]} injected errors")
    check.expect(log["Z"][1] == 0, f"{log['Z'][1]} beats with WSTRB zero outside a datapath reset")
    if args.expect_drops is not None:
        check.expect(drops == args.expect_drops, f"{drops} occasions dropped, expected {args.expect_drops}")
    if args.max_prb_cycles is not None:
        # The first two PRBs fill the empty buffer, so the rate is taken from the third on
        grants = [g["cycle"] for g in log["grants"]][2:]
        rate = (grants[-1] - grants[0]) / (len(grants) - 1) if len(grants) > 1 else None
        check.expect(rate is not None and rate <= args.max_prb_cycles,
                     f"{rate} cycles per PRB between grants, at most {args.max_prb_cycles} expected")
        print(f"check_export: {rate} cycles per PRB between grants")
    if args.expect_overtaken:
        check.expect(absent_count > 0, "no PRB was overtaken")
    if args.expect_cal_words:
        check.expect(log["K"][0] > 0, "no calibration word was read back")
    if args.expect_flush_zero:
        check.expect(any(item["open"] for item in log["flushes"]), "the datapath reset met no open burst")
        check.expect(log["Z"][0] > 0, "no beat was finished with WSTRB zero")

    print(f"check_export: {len(exports)} exports, {len(expected)} beats compared, "
          f"{absent_count} overtaken PRBs, {drops} dropped occasions ({dropped_prbs} PRBs), "
          f"{aborts} abort pulses, {log['R'][0]} error pulses, {log['Z'][0]} zero-strobe beats, "
          f"{log['K'][0]} calibration words")
    for text in check.errors:
        print(f"check_export: FAIL: {text}")
    if check.errors:
        sys.exit(1)
    print("check_export: PASS")


if __name__ == "__main__":
    main()
