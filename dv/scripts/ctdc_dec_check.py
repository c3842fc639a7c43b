#!/usr/bin/env python3
"""Rebuilds every decimated word and converted timestamp of an acquisition-decimator dump from
the words, triggers and register writes presented, and compares them with the outputs."""

import sys

import numpy as np

LANES = 32
CYC_BITS = 48
CYC_MASK = (1 << CYC_BITS) - 1
HALF = 1 << (CYC_BITS - 1)
TS_MASK = (1 << 72) - 1
PHASE_BITS = 19
LATENCY = 8
K_MAX = 16

ADDR_CTRL = 0x008
ADDR_MODE = 0x020
ADDR_K = 0x024

SAMPLE, PEAK, BOXCAR, RESERVED = range(4)


class DumpError(Exception):
    pass


def word_samples(text):
    # lane 31 first in the text
    return np.frombuffer(bytes.fromhex(text), dtype=np.uint8)[::-1]


class Segment:
    """Events of one stretch between resets, by cycle."""

    def __init__(self):
        self.words = {}
        self.tdc = {}
        self.eng = {}
        self.out_words = {}
        self.out_tdc = {}
        self.out_eng = {}
        self.writes = {}
        self.last = -1

    def note(self, cycle):
        self.last = max(self.last, cycle)


def parse(path):
    num_ch = num_tdc = None
    segments = [Segment()]
    with open(path) as dump:
        for number, line in enumerate(dump, 1):
            fields = line.split()
            if not fields or fields[0] == "#":
                continue
            kind = fields[0]
            seg = segments[-1]
            try:
                if kind == "n":
                    num_ch, num_tdc = int(fields[1]), int(fields[2])
                elif kind == "r":
                    segments.append(Segment())
                elif kind == "w":
                    cycle = int(fields[1])
                    words = np.stack([word_samples(t) for t in fields[4:]])
                    seg.words[cycle] = (fields[2] == "1", int(fields[3], 16), words)
                    seg.note(cycle)
                elif kind in ("t", "u"):
                    cycle = int(fields[1])
                    lane = (int(fields[2]), int(fields[3]), int(fields[4]), int(fields[5]),
                            int(fields[6], 16))
                    target = seg.tdc if kind == "t" else seg.out_tdc
                    target.setdefault(cycle, {})[lane[0]] = lane[1:]
                    seg.note(cycle)
                elif kind in ("g", "v"):
                    cycle = int(fields[1])
                    rec = (int(fields[2], 16),) + tuple(int(f) for f in fields[3:8])
                    (seg.eng if kind == "g" else seg.out_eng)[cycle] = rec
                    seg.note(cycle)
                elif kind == "o":
                    cycle = int(fields[1])
                    words = np.stack([word_samples(t) for t in fields[3:]])
                    seg.out_words[cycle] = (int(fields[2], 16), words)
                    seg.note(cycle)
                elif kind == "a":
                    if fields[3] == "W":
                        setup = int(fields[2])
                        seg.writes[setup + 1] = (int(fields[4], 16), int(fields[5], 16),
                                                 int(fields[6], 16), fields[7] == "1")
                    seg.note(int(fields[1]))
                else:
                    raise DumpError(f"line {number}: unknown record {kind}")
            except (IndexError, ValueError) as err:
                raise DumpError(f"line {number}: {err}") from err
    if num_ch is None:
        raise DumpError("no build line")
    return num_ch, num_tdc, segments


def consistent(mode, k):
    return mode != RESERVED and k <= K_MAX and not (mode == PEAK and k == 0)


def extend_cycle(x, epoch, c_last, seen):
    if not seen:
        return x
    delta = (x - c_last) & CYC_MASK
    if delta < HALF and x < c_last:
        epoch += 1
    elif delta >= HALF and x > c_last:
        epoch -= 1
    return ((epoch & 0xFFFF) << CYC_BITS) | x


def convert(ts, mode, k, epoch, c_last, seen):
    offset = ((1 << k) - 1) << 18 if mode == BOXCAR else 0
    a = (ts - offset) & TS_MASK
    t = (extend_cycle(a >> 24, epoch, c_last, seen) << 24) | (a & 0xFFFFFF)
    if mode == PEAK:
        u = t >> (k + 1)
        return (((u >> PHASE_BITS) << (PHASE_BITS + 1)) | (u & ((1 << PHASE_BITS) - 1))) & TS_MASK
    return (t >> k) & TS_MASK


def reduce(samples, mode, k):
    # samples: channels x 32 D input samples of one interval
    d = 1 << k
    if mode == PEAK:
        pairs = samples.reshape(samples.shape[0], LANES // 2, 2 * d)
        out = np.empty((samples.shape[0], LANES), dtype=np.uint8)
        out[:, 0::2] = pairs.min(axis=2)
        out[:, 1::2] = pairs.max(axis=2)
        return out
    groups = samples.reshape(samples.shape[0], LANES, d)
    if mode == BOXCAR:
        sums = groups.astype(np.int64).sum(axis=2)
        return ((sums + (d >> 1)) >> k).astype(np.uint8)
    return groups[:, :, 0].copy()


class Checker:
    def __init__(self, num_ch, num_tdc):
        self.num_ch = num_ch
        self.num_tdc = num_tdc
        self.errors = []
        self.words = 0
        self.lanes = 0
        self.drops = 0
        self.discards = 0

    def fail(self, msg):
        self.errors.append(msg)

    def run(self, seg, index):
        enable = False
        mode = k = 0
        seen = False
        epoch = c_last = 0
        prev_valid = False
        prev_cycle = 0
        partial = None  # (mode, k, words so far)
        sent_any = False
        w_last = 0
        unsent = False
        want_words = {}
        want_tdc = {}
        want_eng = {}
        where = f"segment {index}"

        for e in range(seg.last + 1):
            # register write decoded in this cycle
            if e in seg.writes:
                addr, data, strb, err = seg.writes[e]
                addr &= ~3
                refused = False
                if addr == ADDR_CTRL and strb & 1:
                    new_enable = bool(data & 1)
                    if new_enable and not enable and not consistent(mode, k):
                        refused = True
                    else:
                        enable = new_enable
                elif addr in (ADDR_MODE, ADDR_K):
                    if enable:
                        refused = True
                    elif strb & 1:
                        if addr == ADDR_MODE:
                            mode = data & 3
                        else:
                            k = data & 0x1F
                if addr in (ADDR_CTRL, ADDR_MODE, ADDR_K) and refused != err:
                    self.fail(f"{where} cycle {e}: write 0x{addr:03x} = 0x{data:08x} "
                              f"PSLVERR {int(err)}, expected {int(refused)}")

            valid, cycle, words = seg.words.get(e, (False, 0, None))

            # extended time after this cycle's word
            if valid:
                if seen:
                    delta = (cycle - c_last) & CYC_MASK
                    if delta < HALF and cycle < c_last:
                        epoch = (epoch + 1) & 0xFFFF
                    elif delta >= HALF and cycle > c_last:
                        epoch = (epoch - 1) & 0xFFFF
                else:
                    seen = True
                    epoch = 0
                c_last = cycle

            # triggers
            if enable:
                for lane, (ch, ver, ovf, ts) in seg.tdc.get(e, {}).items():
                    want_tdc.setdefault(e + LATENCY, {})[lane] = (
                        ch, ver, ovf, convert(ts, mode, k, epoch, c_last, seen))
                if e in seg.eng:
                    rec = seg.eng[e]
                    want_eng[e + LATENCY] = (convert(rec[0], mode, k, epoch, c_last, seen),) + rec[1:]

            # words
            contiguous = valid and prev_valid and cycle == ((prev_cycle + 1) & CYC_MASK)
            prev_valid, prev_cycle = valid, cycle
            if not enable:
                partial = None
                unsent = True
                continue
            if not valid:
                if partial is not None:
                    partial = None
                    unsent = True
                    self.discards += 1
                continue
            if partial is not None and not contiguous:
                partial = None
                unsent = True
                self.discards += 1
            d = 1 << k
            position = cycle & (d - 1)
            if position == 0:
                partial = (mode, k, [])
            if partial is None:
                unsent = True
                continue
            partial[2].append(words)
            if position == d - 1:
                p_mode, p_k, p_words = partial
                partial = None
                w = ((((epoch << CYC_BITS) | c_last)) >> p_k) & CYC_MASK
                if p_k != 0 and sent_any and unsent and w == ((w_last + 1) & CYC_MASK):
                    self.drops += 1
                    continue
                samples = np.stack(p_words, axis=1).reshape(self.num_ch, LANES * d)
                want_words[e + LATENCY] = (w, reduce(samples, p_mode, p_k))
                sent_any = True
                w_last = w
                unsent = False

        self.compare_words(where, want_words, seg.out_words, seg.last)
        self.compare_tdc(where, want_tdc, seg.out_tdc, seg.last)
        self.compare_eng(where, want_eng, seg.out_eng, seg.last)

    def compare_words(self, where, want, seen, last):
        for cycle in sorted(set(want) | set(seen)):
            if cycle > last:
                continue
            if cycle not in seen:
                self.fail(f"{where} cycle {cycle}: word w {want[cycle][0]:012x} expected, none left")
            elif cycle not in want:
                self.fail(f"{where} cycle {cycle}: word w {seen[cycle][0]:012x} left, none expected")
            else:
                self.words += 1
                if seen[cycle][0] != want[cycle][0]:
                    self.fail(f"{where} cycle {cycle}: w {seen[cycle][0]:012x}, "
                              f"expected {want[cycle][0]:012x}")
                bad = np.argwhere(seen[cycle][1] != want[cycle][1])
                if bad.size:
                    ch, lane = bad[0]
                    self.fail(f"{where} cycle {cycle}: w {want[cycle][0]:012x} channel {ch} "
                              f"lane {lane} is {seen[cycle][1][ch, lane]}, "
                              f"expected {want[cycle][1][ch, lane]}")

    def compare_tdc(self, where, want, seen, last):
        for cycle in sorted(set(want) | set(seen)):
            if cycle > last:
                continue
            expected = want.get(cycle, {})
            got = seen.get(cycle, {})
            for lane in sorted(set(expected) | set(got)):
                self.lanes += 1
                if expected.get(lane) != got.get(lane):
                    self.fail(f"{where} cycle {cycle} tp_o lane {lane}: {got.get(lane)}, "
                              f"expected {expected.get(lane)}")

    def compare_eng(self, where, want, seen, last):
        for cycle in sorted(set(want) | set(seen)):
            if cycle > last:
                continue
            self.lanes += 1
            if want.get(cycle) != seen.get(cycle):
                self.fail(f"{where} cycle {cycle} trig_o: {seen.get(cycle)}, "
                          f"expected {want.get(cycle)}")


def main():
    if len(sys.argv) != 2:
        print("usage: ctdc_dec_check.py DUMP")
        return 2
    try:
        num_ch, num_tdc, segments = parse(sys.argv[1])
    except (OSError, DumpError) as err:
        print(f"ctdc_dec_check: {err}")
        return 1
    checker = Checker(num_ch, num_tdc)
    for index, seg in enumerate(segments):
        checker.run(seg, index)
    for msg in checker.errors[:30]:
        print(f"ctdc_dec_check: {msg}")
    print(f"ctdc_dec_check: {checker.words} words and {checker.lanes} converted lanes and "
          f"records compared, {checker.discards} discards, {checker.drops} drops, "
          f"{len(checker.errors)} errors")
    if checker.words == 0:
        print("ctdc_dec_check: no output word to compare")
        return 1
    return 1 if checker.errors else 0


if __name__ == "__main__":
    sys.exit(main())
