#!/usr/bin/env python3
"""Scenario generator and reference checker for the slot scheduler unit test.

The expected timeline is computed here from the formulas of the
specification and the scheduler's unit document, never from the RTL.
Usage: sched_model.py gen SCENARIO OUTDIR SEED | sched_model.py check OUTDIR
"""
import json
import random
import sys

# Shared constants (include files and specification)
SLOT_START_DELAY = 128
READOUT = {1024: 2256, 2048: 4304, 4096: 8400}
SIZE_CODE = {1024: 0, 2048: 1, 4096: 2}
LAT_DMP, LAT_MF_RE, LAT_CHE_H, LAT_MF_GRAM, LAT_CMB = 6, 8, 144, 16, 10
LAT_PREFETCH, PRB_PERIOD, GRAM_CYCLES, BACKLOG_GUARD = 24, 24, 17, 160
BACKLOG_QUEUE_DEPTH = 160
SYMT_EMPTY, SYMT_DATA, SYMT_PILOT, SYMT_CAL = 0, 1, 2, 3
K_LIVE, K_BACKLOG, K_PF, K_PL, K_CAL, K_GRAM, K_PRE = 0, 1, 2, 3, 4, 5, 6
KIND_NAME = {0: 'LIVE', 1: 'BACKLOG', 2: 'PILOT_FIRST', 3: 'PILOT_LAST', 4: 'CAL', 5: 'GRAM',
             6: 'PRE_PILOT'}
DESC_W = 3247
CLEAR_CYCLES = 16
LINK_RE = LAT_DMP + LAT_MF_RE
LINK_GRAM = LAT_DMP + LAT_CHE_H + LAT_MF_GRAM


def pilot_value(bank, page, addr):
    return (bank << 31) | (page << 29) | (addr << 17) | 0x1ACE5


def pack_desc(d):
    v = SIZE_CODE[d['size']] | (d['cadence'] << 2) | (d['nprb'] << 5) | (d['first_bin'] << 14)
    v |= d['comb4'] << 26
    for s in range(14):
        v |= d['cp'][s] << (107 + 10 * s)
        v |= d['symt'][s] << (247 + 2 * s)
        v |= d['page'][s] << (275 + 2 * s)
    return v


def tag(sc, prb, sym, kind, slot, dbank, hbank):
    return sc | (prb << 4) | (sym << 13) | (kind << 17) | (slot << 20) | (dbank << 30) | (hbank << 31)


def ctl(k, bin_, pilot, comb_pos, entry, region, first, last, symlast):
    return (k | (bin_ << 12) | (pilot << 24) | (comb_pos << 56) | (entry << 58) | (region << 90)
            | (first << 92) | (last << 93) | (symlast << 94))


# Scenario generation

def random_symt(rng, pre, cal):
    """Symbol types with pre pre-pilot data symbols, legal occasion layout."""
    while True:
        symt = [SYMT_DATA] * 14
        s = pre
        occ = rng.choice([1, 1, 2]) if pre < 14 else 0
        for o in range(occ):
            if s > 12:
                break
            two = rng.random() < 0.5 and s < 13
            symt[s] = SYMT_PILOT
            if two:
                symt[s + 1] = SYMT_PILOT
                s += 2
            else:
                s += 1
            s += rng.randint(1, 4)
        for _ in range(rng.randint(0, 2)):
            e = rng.randint(pre + 1, 13) if pre < 13 else 13
            if symt[e] == SYMT_DATA:
                symt[e] = SYMT_EMPTY
        if cal:
            e = rng.randint(pre + 1, 13) if pre < 13 else 13
            if symt[e] == SYMT_DATA:
                symt[e] = SYMT_CAL
        # pilots must stay separated from each other by the pairing rule
        return symt


def make_desc(rng, size, cadence, pre, cal, nprb=None, occasions=True):
    cpmin = rng.randint(8, 40)
    cp = [rng.randint(cpmin, cpmin + 40) for _ in range(14)]
    cp[0] = cpmin + 64
    maxn = min(size // 12, (cadence * 4 * (cpmin + size) - READOUT[size]) // 24)
    if nprb is None:
        nprb = rng.randint(1, min(maxn, 48))
    assert nprb <= maxn
    first_bin = rng.randint(0, size - 12 * nprb)
    symt = random_symt(rng, pre, cal) if occasions else [rng.choice([SYMT_DATA, SYMT_EMPTY, SYMT_CAL])
                                                          for _ in range(14)]
    page = [rng.randint(0, 3) for _ in range(14)]
    prb = []
    for p in range(nprb):
        mask = 0 if rng.random() < 0.15 else rng.randint(1, 0xFFFF)
        boundary = rng.randint(0, 0xFFFF) & mask
        prb.append(mask | (boundary << 16))
    return dict(size=size, cadence=cadence, nprb=nprb, first_bin=first_bin, comb4=rng.randint(0, 1),
                cp=cp, symt=symt, page=page, prb=prb)


def occasions(symt):
    count, s = 0, 0
    while s < 14:
        if symt[s] == SYMT_PILOT:
            count += 1
            s += 2 if s < 13 and symt[s + 1] == SYMT_PILOT else 1
        else:
            s += 1
    return count


def slot_length(d):
    return sum(d['cadence'] * 4 * (d['cp'][s] + d['size']) for s in range(14))


def build(scenario, seed):
    rng = random.Random(seed)
    slots = []
    if scenario == 'timeline':
        combos = [(1024, 1), (1024, 2), (2048, 1), (1024, 4), (2048, 2), (4096, 1), (2048, 4), (4096, 2),
                  (4096, 4)]
        for size, cad in combos:
            slots.append(make_desc(rng, size, cad, rng.randint(0, 3), rng.random() < 0.5))
    elif scenario == 'clear':
        # No pre-pilot symbols, so no backlog is pending at the clears
        for i in range(6):
            slots.append(make_desc(rng, 1024, rng.choice([1, 2]), 0, rng.random() < 0.5))
    elif scenario == 'release':
        # No pre-pilot symbols, so only the readers held by the testbench keep a retiring bank
        for i in range(7):
            slots.append(make_desc(rng, 1024, rng.choice([1, 2]), 0, rng.random() < 0.5))
    elif scenario == 'backlog':
        for i in range(7):
            slots.append(make_desc(rng, 1024, 1, 3 if i != 3 else rng.randint(1, 2), False,
                                   nprb=rng.randint(24, 60)))
        slots.append(make_desc(rng, 1024, 1, 0, True, occasions=False))
        slots.append(make_desc(rng, 1024, 1, 2, False, nprb=40))
    else:
        raise SystemExit('unknown scenario ' + scenario)

    events = []
    t = 200
    bank = 0
    ready = []
    holds = []
    for i, d in enumerate(slots):
        swap = i > 0
        if swap:
            bank ^= 1
            events.append(('D', t - 2000, bank, pack_desc(d), d['prb']))
        else:
            events.append(('D', 10, bank, pack_desc(d), d['prb']))
        d['bank'] = bank
        events.append(('S', t, (37 * i + 5) & 1023, int(swap)))
        length = slot_length(d)
        if scenario == 'release':
            retiring = bank ^ 1
            if i == 1:
                events.append(('B', t, t + 4096 + rng.randint(1000, 2000), retiring, 0))
            elif i == 2:
                events.append(('B', t, t + 4096 + rng.randint(500, 1500), retiring, 1))
                events.append(('B', t + 10, t + 9000, bank, 0))
            elif i == 3:
                events.append(('B', t, t + 3000 + CLEAR_CYCLES, retiring, 2))
            elif i == 4:
                events.append(('B', t, t + 4500, retiring, 0))
                events.append(('B', t + 4000, t + 4096 + rng.randint(2000, 3000), retiring, 1))
            elif i == 6:
                events.append(('B', t, t + 50, retiring, 2))
        if scenario == 'release' and i == 3:
            # Datapath reset while the retiring bank is still held by a reader
            at = t + 3000
            events.append(('I', at - 100, at + CLEAR_CYCLES + 60))
            events.append(('C', at))
            t = at + CLEAR_CYCLES + 2100 + rng.randint(0, 500)
            continue
        if scenario == 'clear' and i in (1, 3):
            # Datapath reset inside the slot: intake stop, a 16-cycle clear, then the next strobe
            at = t + rng.randint(length // 5, 4 * length // 5)
            events.append(('I', at - rng.randint(50, 400), at + CLEAR_CYCLES + 60))
            events.append(('C', at))
            t = at + CLEAR_CYCLES + 60 + rng.randint(0, 500)
            continue
        # early strobes inside the slot
        if rng.random() < 0.6:
            events.append(('S', t + rng.randint(1, length - 200), 999, 0))
        t += length
        if scenario == 'backlog' and i == 4:
            # intake stop swallows one strobe, the next one a little later starts the slot
            events.append(('I', t + 50, t + 300))
            events.append(('S', t + 100, 555, 0))
            t += 400
        elif rng.random() < 0.3:
            t += rng.randint(0, 3000)
    end = t + 30000
    if scenario == 'backlog':
        ready = [(rng.randint(20, 400), rng.randint(24, 60)) for _ in range(30)]
        # the first occasion of slot 3 never becomes ready, so its backlog is discarded
        stalled = sum(occasions(d['symt']) for d in slots[:3])
        ready[stalled] = (10 ** 7, 1)
        for _ in range(6):
            s0 = rng.randint(0, end)
            holds.append((s0, s0 + rng.randint(200, 3000)))
    else:
        ready = [(200, 30)] * 30
    return slots, events, ready, holds, end


def gen(scenario, outdir, seed):
    slots, events, ready, holds, end = build(scenario, seed)
    with open(outdir + '/scenario.txt', 'w') as f:
        for e in sorted(events, key=lambda e: e[1]):
            if e[0] == 'D':
                f.write('D %d %d %0812x\n' % (e[1], e[2], e[3]))
                for p, v in enumerate(e[4]):
                    f.write('P %d %d %d %08x\n' % (e[1], e[2], p, v))
            elif e[0] == 'S':
                f.write('S %d %d %d\n' % e[1:])
            elif e[0] == 'I':
                f.write('I %d %d\n' % e[1:])
            elif e[0] == 'C':
                f.write('C %d %d\n' % (e[1], CLEAR_CYCLES))
            elif e[0] == 'B':
                f.write('B %d %d %d %d\n' % e[1:])
        for k, (delay, period) in enumerate(ready):
            f.write('R %d %d %d\n' % (k, delay, period))
        for h in holds:
            f.write('H %d %d\n' % h)
        f.write('E %d\n' % end)
    with open(outdir + '/scenario.json', 'w') as f:
        json.dump(dict(slots=slots, events=[list(e) if e[0] != 'D' else list(e[:3]) for e in events],
                       end=end, scenario=scenario), f)
    print('sched_model: %s seed %d, %d slots, %d cycles' % (scenario, seed, len(slots), end))


# Reference timeline

def expected(outdir):
    sc = json.load(open(outdir + '/scenario.json'))
    slots = sc['slots']
    desc = {}
    strobes = []
    intake = []
    clears = []
    for e in sc['events']:
        if e[0] == 'S':
            strobes.append((e[1], e[2], e[3]))
        elif e[0] == 'I':
            intake.append((e[1], e[2]))
        elif e[0] == 'C':
            clears.append(e[1])
    # descriptors in order of their slots; each slot's write precedes its swap
    slot_iter = iter(slots)
    active_bank = 0
    active = None
    running_until = -1
    exp = []
    errs = []
    readouts = []
    occ_hbank = 1
    accepted = []
    pending_clears = sorted(clears)
    for ts, slot_number, swap in sorted(strobes):
        # A datapath clear stops the timeline and returns the occasion bank to its reset value
        while pending_clears and pending_clears[0] < ts:
            pending_clears.pop(0)
            running_until = -1
            occ_hbank = 1
        if swap:
            active_bank ^= 1
        if swap or active is None:
            active = next(slot_iter)
            assert active['bank'] == active_bank
        if ts < running_until:
            errs.append(ts + 1)
            continue
        if any(a <= ts < b for a, b in intake):
            continue
        accepted.append(ts)
        d = active
        c, n = d['cadence'], d['size']
        t0 = ts + SLOT_START_DELAY
        start = t0
        has_occ = SYMT_PILOT in d['symt']
        occ_seen = False
        prev_first = False
        pre = 0
        first_event = len(exp)
        for s in range(14):
            ln = c * 4 * (d['cp'][s] + n)
            exp.append((start, 'SYM', (s, slot_number, d['cp'][s], SIZE_CODE[n], c, d['bank'],
                                       d['symt'][s])))
            ts_ = start + ln - c
            rs = ts_ + READOUT[n]
            ty = d['symt'][s]
            kind = None
            region = 0
            hb = occ_hbank
            if ty == SYMT_PILOT:
                if prev_first:
                    kind = K_PL
                    prev_first = False
                else:
                    occ_hbank ^= 1
                    hb = occ_hbank
                    occ_seen = True
                    nxt = s < 13 and d['symt'][s + 1] == SYMT_PILOT
                    kind = K_PF if nxt else K_PL
                    prev_first = nxt
            elif ty == SYMT_DATA:
                prev_first = False
                if has_occ and not occ_seen:
                    if pre < 3:
                        kind, region, hb = K_PRE, pre, occ_hbank ^ 1
                    pre += 1
                else:
                    kind = K_LIVE
            elif ty == SYMT_CAL:
                prev_first = False
                kind = K_CAL
            else:
                prev_first = False
            if kind is not None:
                readouts.append(dict(rs=rs, kind=kind, sym=s, slot=slot_number, dbank=d['bank'],
                                     hbank=hb, region=region, nprb=d['nprb'], desc=d, strobe=ts))
            if s == 13:
                running_until = start + ln - SLOT_START_DELAY
            start += ln
        cut = min((c for c in clears if c >= ts), default=None)
        if cut is not None:
            exp[first_event:] = [e for e in exp[first_event:] if e[0] <= cut]
    kept = []
    for r in readouts:
        # Nothing of a readout comes out after the first clear after its slot's strobe
        r['cut'] = min((c for c in clears if c >= r['strobe']), default=None)
        cut = r['cut'] if r['cut'] is not None else float('inf')
        if r['rs'] - LAT_PREFETCH > cut:
            continue
        kept.append(r)
        first_event = len(exp)
        d = r['desc']
        for k in range(12 * d['nprb']):
            p, scn = divmod(k, 12)
            t = r['rs'] + 2 * k
            tg = tag(scn, p, r['sym'], r['kind'], r['slot'], r['dbank'], r['hbank'])
            pil = pilot_value(r['dbank'], d['page'][r['sym']], k) if r['kind'] in (K_PF, K_PL, K_CAL) else 0
            cp = k % 4 if d['comb4'] else k % 2
            ct = ctl(k, (d['first_bin'] + k) & 0xFFF, pil, cp, d['prb'][p], r['region'], int(scn == 0),
                     int(scn == 11), int(k == 12 * d['nprb'] - 1))
            exp.append((t, 'RE', (tg, ct)))
            mask = d['prb'][p] & 0xFFFF
            if r['kind'] == K_LIVE:
                if scn == 0:
                    exp.append((t - LAT_PREFETCH, 'PF', (tg,)))
                exp.append((t + LINK_RE, 'CMB', (tg, 0, mask)))
                exp.append((t + LINK_RE + 1, 'CMB', (tg, 1, mask)))
            if r['kind'] == K_PL and scn == 0:
                gt = tag(0, p, r['sym'], K_GRAM, r['slot'], r['dbank'], r['hbank'])
                for part in range(GRAM_CYCLES):
                    exp.append((t + LINK_GRAM + part, 'CMB', (gt, part, mask)))
        exp[first_event:] = [e for e in exp[first_event:] if e[0] <= cut]
    return sc, exp, errs, kept, accepted, clears


def parse_log(outdir):
    ev = []
    for line in open(outdir + '/events.log'):
        f = line.split()
        if not f:
            continue
        t = int(f[1])
        if f[0] == 'SYM':
            ev.append((t, 'SYM', tuple(int(x) for x in f[2:])))
        elif f[0] == 'RE':
            ev.append((t, 'RE', (int(f[2], 16), int(f[3], 16))))
        elif f[0] == 'PF':
            ev.append((t, 'PF', (int(f[2], 16),)))
        elif f[0] == 'CMB':
            ev.append((t, 'CMB', (int(f[2], 16), int(f[3]), int(f[4], 16))))
        else:
            ev.append((t, f[0], tuple(int(x) for x in f[2:])))
    return ev


def kind_of(tg):
    return (tg >> 17) & 7


def check(outdir):
    sc, exp, errs, readouts, accepted, clears = expected(outdir)
    end = sc['end']
    log = parse_log(outdir)
    fails = []

    def fail(msg):
        if len(fails) < 40:
            print('FAIL', msg)
        fails.append(msg)

    # timeline events, exact cycles
    is_bl = lambda e: (e[1] in ('RE', 'PF') and kind_of(e[2][0]) == K_BACKLOG) or \
        (e[1] == 'CMB' and kind_of(e[2][0]) == K_BACKLOG)
    got_tl = sorted(e for e in log if e[1] in ('SYM', 'RE', 'PF', 'CMB') and not is_bl(e))
    exp_tl = sorted(e for e in exp if e[0] < end)
    print('check: timeline, %d expected events, %d observed' % (len(exp_tl), len(got_tl)))
    gs, es = set(got_tl), set(exp_tl)
    for e in sorted(es - gs)[:10]:
        fail('missing %s at %d: %s' % (e[1], e[0], [hex(x) for x in e[2]]))
    for e in sorted(gs - es)[:10]:
        fail('unexpected %s at %d: %s' % (e[1], e[0], [hex(x) for x in e[2]]))
    counts = {}
    for e in exp_tl:
        if e[1] == 'RE':
            counts[KIND_NAME[kind_of(e[2][0])]] = counts.get(KIND_NAME[kind_of(e[2][0])], 0) + 1
    print('check: timeline REs by kind %s' % counts)
    sizes = sorted(set((e[2][3], e[2][4]) for e in exp_tl if e[1] == 'SYM'))
    print('check: size codes and cadences covered %s' % sizes)

    # early strobes
    got_err = [e[0] for e in log if e[1] == 'ERR']
    print('check: early strobes expected %d observed %d' % (len(errs), len(got_err)))
    if got_err != [x for x in errs if x < end]:
        fail('strobe errors %s, expected %s' % (got_err, errs))

    # accepted strobes, the only ones at which the register file may swap the banks
    got_acc = [e[0] for e in log if e[1] == 'ACC']
    print('check: accepted strobes expected %d observed %d' % (len(accepted), len(got_acc)))
    if got_acc != [x for x in accepted if x < end]:
        fail('accepted strobes %s, expected %s' % (got_acc, accepted))

    # hbank alternation over occasions
    # The occasion bank returns to its reset value at a clear
    occ = [(r['hbank'], r['cut']) for r in readouts if r['kind'] == K_PL]
    if any(occ[i][0] == occ[i + 1][0] and occ[i][1] == occ[i + 1][1] for i in range(len(occ) - 1)):
        fail('model hbank does not alternate')

    # backlog
    bl = sorted((e[0], e[2]) for e in log if e[1] == 'RE' and kind_of(e[2][0]) == K_BACKLOG)
    pf = {e[2][0]: e[0] for e in log if e[1] == 'PF' and kind_of(e[2][0]) == K_BACKLOG}
    cmb = set((e[0], e[2]) for e in log if e[1] == 'CMB' and kind_of(e[2][0]) == K_BACKLOG)
    rdy = [(e[0], e[2][0], e[2][1]) for e in log if e[1] == 'RDY']
    pre = [r for r in readouts if r['kind'] == K_PRE and r['rs'] < end]
    pls = [r for r in readouts if r['kind'] == K_PL]
    wins = []
    for r in readouts:
        n = r['nprb']
        if r['kind'] == K_PL:
            stop = r['rs'] + 24 * (n - 1) + LINK_GRAM + GRAM_CYCLES + BACKLOG_GUARD
        elif r['kind'] == K_CAL:
            stop = r['rs'] + 24 * n + BACKLOG_GUARD
        else:
            stop = r['rs'] + 24 * n
        wins.append((r['rs'], stop))

    def ready_at(bank, t):
        v = 0
        for tt, b, c in rdy:
            if tt > t:
                break
            if b == bank:
                v = c
        return v

    # group into PRBs
    prbs = []
    i = 0
    while i < len(bl):
        t, (tg, ct) = bl[i]
        grp = bl[i:i + 12]
        ok = len(grp) == 12 and all(grp[j][0] == t + 2 * j and (grp[j][1][0] >> 4) == (tg >> 4)
                                    and grp[j][1][0] & 15 == j for j in range(12))
        if not ok:
            fail('backlog PRB at %d is not 12 REs at 2-cycle spacing' % t)
            i += 1
            continue
        prbs.append((t, grp))
        i += 12
    print('check: %d backlog PRBs issued for %d pre-pilot symbols' % (len(prbs), len(pre)))

    progress = {}
    order = []
    for t, grp in prbs:
        tg = grp[0][1][0]
        p, sym, slot = (tg >> 4) & 511, (tg >> 13) & 15, (tg >> 20) & 1023
        dbank, hbank = (tg >> 30) & 1, (tg >> 31) & 1
        cands = [r for r in pre if r['sym'] == sym and r['slot'] == slot and r['dbank'] == dbank
                 and r['rs'] < t]
        if not cands:
            fail('backlog PRB at %d has no pre-pilot symbol' % t)
            continue
        r = cands[-1]
        key = id(r)
        d = r['desc']
        if progress.get(key, 0) != p:
            fail('backlog PRB %d of symbol %d slot %d out of order at %d' % (p, sym, slot, t))
        progress[key] = p + 1
        if not order or order[-1] is not r:
            order.append(r)
        if hbank != r['hbank']:
            fail('backlog hbank at %d' % t)
        for j, (tt, (tgj, ctj)) in enumerate(grp):
            k = 12 * p + j
            want = ctl(k, (d['first_bin'] + k) & 0xFFF, 0, k % 4 if d['comb4'] else k % 2, d['prb'][p],
                       r['region'], int(j == 0), int(j == 11), int(k == 12 * d['nprb'] - 1))
            if ctj != want:
                fail('backlog ctl at %d: %x, expected %x' % (tt, ctj, want))
            for part in (0, 1):
                if (tt + LINK_RE + part, (tgj, part, d['prb'][p] & 0xFFFF)) not in cmb:
                    fail('backlog link word missing for RE at %d part %d' % (tt, part))
        if pf.get(tg) != t - LAT_PREFETCH:
            fail('backlog prefetch for PRB at %d seen at %s' % (t, pf.get(tg)))
        # ready gating: decided one cycle before the launch
        decide = t - LAT_PREFETCH - 1
        own = [q for q in pls if q['hbank'] == r['hbank'] and q['rs'] > r['rs']]
        if not own or own[0]['rs'] + LINK_GRAM > decide:
            fail('backlog PRB at %d issued before its occasion\'s Gram' % t)
        if ready_at(hbank, decide) <= p:
            fail('backlog PRB %d at %d issued with ready count %d' % (p, t, ready_at(hbank, decide)))
        # windows
        last = t + 22
        for a, b in wins:
            if not (last + 2 + PRB_PERIOD + LAT_PREFETCH <= a or t >= b):
                fail('backlog PRB at %d..%d meets window %d..%d' % (t, last, a, b))
    # order: symbols never revisited
    if len(order) != len(set(map(id, order))):
        fail('backlog symbols interleaved')

    # discards
    killed = 0
    for r in pre:
        done = progress.get(id(r), 0)
        later = [q['rs'] for q in pre if q['region'] == r['region'] and q['rs'] > r['rs']]
        own = [q for q in pls if q['hbank'] == r['hbank'] and q['rs'] > r['rs']]
        later += [q['rs'] for q in own[1:2]]
        if done < r['nprb'] and later and min(later) < end:
            killed += 1
        if done < r['nprb'] and not (later and min(later) < end):
            print('check: symbol %d slot %d still pending at the end with %d of %d PRBs'
                  % (r['sym'], r['slot'], done, r['nprb']))
    got_dis = len([e for e in log if e[1] == 'DIS'])
    print('check: backlog discards expected %d observed %d' % (killed, got_dis))
    if killed != got_dis:
        fail('discard count')

    # bank release: no use of a released bank until it is active again
    rel = [(e[0], e[2][0]) for e in log if e[1] == 'REL']
    swaps = [(e[0], e[2][0]) for e in log if e[1] == 'SWAP']
    print('check: %d swaps, %d releases' % (len(swaps), len(rel)))
    for t, b in rel:
        nxt = [s for s, nb in swaps if s > t and nb == b]
        limit = nxt[0] if nxt else end + 1
        for e in log:
            if t <= e[0] < limit and e[1] in ('RE', 'PF', 'CMB'):
                if (e[2][0] >> 30) & 1 == b:
                    fail('bank %d used at %d after its release at %d' % (b, e[0], t))
                    break
    if len(rel) < len(swaps) - 1:
        fail('only %d releases for %d swaps' % (len(rel), len(swaps)))

    # release by the readers: never while a reader holds the retiring bank, and once the last
    # reader and the last link word of the bank are done, within the two registers of the release
    busy = [e[1:] for e in sc['events'] if e[0] == 'B']
    clear_ends = set(c + CLEAR_CYCLES - 1 for c in clears)
    delays = []
    for k, (ts, b) in enumerate(swaps):
        old = b ^ 1
        nxt = swaps[k + 1][0] if k + 1 < len(swaps) else end
        cut = [c for c in clears if ts < c < nxt]
        got = [t for t, rb in rel if ts < t <= nxt and rb == old]
        if cut:
            late = [t for t in got if t not in clear_ends and t > cut[0]]
            if late:
                fail('bank %d released at %s after the datapath reset at %d' % (old, late, cut[0]))
            continue
        if not got:
            fail('retiring bank %d of the swap at %d never released' % (old, ts))
            continue
        t_rel = got[0]
        uses = [e[0] for e in log if ts <= e[0] < nxt and e[1] in ('RE', 'CMB') and (e[2][0] >> 30) & 1 == old]
        last_re = max([e[0] for e in log if e[1] == 'RE' and (e[2][0] >> 30) & 1 == old and ts <= e[0] < t_rel],
                      default=None)
        bound = max([u + LAT_CMB + 2 for u in uses] + [ts + 2])
        for f, t_end, bb, unit in busy:
            if bb == old and f <= t_rel and t_end > ts:
                if t_rel < t_end + 2:
                    fail('bank %d released at %d while reader %d holds it until %d' % (old, t_rel, unit, t_end))
                bound = max(bound, t_end + 2)
        if sc.get('scenario') == 'release' and t_rel != bound:
            fail('bank %d released at %d, expected at %d' % (old, t_rel, bound))
        delays.append((None if last_re is None else t_rel - last_re, t_rel - ts))
    if delays:
        print('check: releases after the last RE of the bank (cycles): %s'
              % ['-' if d[0] is None else d[0] for d in delays])
        print('check: releases after the swap (cycles): %s' % [d[1] for d in delays])

    print('check: %s (%d failures)' % ('PASS' if not fails else 'FAIL', len(fails)))
    return 1 if fails else 0


if __name__ == '__main__':
    if sys.argv[1] == 'gen':
        gen(sys.argv[2], sys.argv[3], int(sys.argv[4]))
    else:
        sys.exit(check(sys.argv[2]))
