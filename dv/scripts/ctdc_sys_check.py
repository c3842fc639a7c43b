#!/usr/bin/env python3

import sys

import numpy as np

LANES = 32
CYCLE_BITS = 48
INDEX_BITS = 53
INDEX_MASK = (1 << INDEX_BITS) - 1
TS_MASK = (1 << 72) - 1
FRAC_ONE = 1 << 24

MIX_INDEX = 0x9E3779B97F4A7C15
MIX_CHANNEL = 0xD1B54A32D192ED03
MIX_STEP = 0xBF58476D1CE4E5B9
WORD_MASK = (1 << 64) - 1


class DumpError(Exception):
    pass


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def pattern(indexes, channel):
    # Same mix as the testbench's pattern, written again here with NumPy's wrapping uint64.
    z = (indexes & np.uint64(INDEX_MASK)) * np.uint64(MIX_INDEX)
    z = z + np.uint64(channel * MIX_CHANNEL & WORD_MASK)
    z = z ^ (z >> np.uint64(29))
    z = z * np.uint64(MIX_STEP)
    z = z ^ (z >> np.uint64(32))
    return (z % np.uint64(255)).astype(np.uint8)


def beat_bytes(text):
    # bits 255 to 0 in the text, so lane 0 is the last byte
    return np.frombuffer(bytes.fromhex(text), dtype=np.uint8)[::-1]


class Checker:
    def __init__(self):
        self.errors = []
        self.config = None
        self.bounds = {}
        self.truths = []
        self.events = {}
        self.phases = []
        self.packets = 0
        self.neighbours = 0
        self.other_marks = 0
        self.worst_fs = 0.0

    def fail(self, msg):
        self.errors.append(msg)

    # PARSING
    def read(self, path):
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                fields = line.split()
                if not fields or fields[0].startswith("#"):
                    continue
                try:
                    self.line(fields)
                except (ValueError, IndexError) as err:
                    raise DumpError("line %d: %s (%s)" % (number, line.strip(), err))

    def line(self, fields):
        kind = fields[0]
        if kind == "c":
            self.config = {"tdc": int(fields[1]), "adc": int(fields[2]), "la": int(fields[3]),
                           "insertion": int(fields[4]), "t_ref": int(fields[5]),
                           "mark": int(fields[6], 16)}
        elif kind == "v":
            self.bounds[(int(fields[1]), int(fields[2]))] = float(fields[3])
        elif kind == "k":
            self.truths.append({"epoch": int(fields[2]), "ch": int(fields[3]),
                                "ovf": int(fields[4]), "cnt": int(fields[6], 16),
                                "phase": int(fields[7])})
        elif kind == "e":
            ch, ver, ovf = int(fields[3]), int(fields[4]), int(fields[5])
            self.events.setdefault((ch, int(fields[6], 16)), []).append((ver, ovf))
        elif kind == "l":
            self.phases.append({"epoch": int(fields[2]), "seg_log2": int(fields[3]),
                                "pre": int(fields[4]), "rec": int(fields[5]),
                                "delay": int(fields[6]), "ch": int(fields[7]), "beats": []})
        elif kind == "b":
            if not self.phases:
                raise DumpError("beat before the first layout")
            self.phases[-1]["beats"].append((int(fields[2], 2), int(fields[3]),
                                             int(fields[4], 16), fields[4]))
        else:
            raise DumpError("unknown line kind %s" % kind)

    # TRUE TIMES
    def ideal_index(self, truth):
        t_ref = self.config["t_ref"]
        return ((truth["cnt"] << 5) + truth["phase"] * LANES // t_ref) & INDEX_MASK

    def error_units(self, ts, truth):
        # timestamp minus true time, in units of 2^-24 fs
        t_ref = self.config["t_ref"]
        cycles = signed((ts >> 24) - truth["cnt"], CYCLE_BITS)
        return cycles * t_ref * FRAC_ONE + (ts & (FRAC_ONE - 1)) * t_ref - truth["phase"] * FRAC_ONE

    # PACKETS
    def check_phase(self, phase):
        beats = phase["beats"]
        ch = phase["ch"]
        pre, rec = phase["pre"], phase["rec"]
        mark = self.config["mark"]
        num_adc = self.config["adc"]
        per_block = rec // LANES
        # a counter load starts a new epoch, in which the time base passes old indices again
        truths = [t for t in self.truths if t["ch"] == ch and t["epoch"] == phase["epoch"]]
        own = [t for t in truths if not t["ovf"]]
        marked = np.array(sorted({self.ideal_index(t) for t in truths}), dtype=np.uint64)
        i = 0
        while i < len(beats):
            user, last, data, _ = beats[i]
            if user != 1:
                self.fail("beat %d of a phase is not a header" % i)
                return
            ts = data & TS_MASK
            version = data >> 112 & 0xFF
            mask = data >> 128 & 0xF
            count = data >> 136 & 0x3FF
            if count != per_block or mask != (1 << num_adc) - 1:
                self.fail("header %018x: mask %x, %d beats a channel" % (ts, mask, count))
                return
            length = 1 + num_adc * per_block
            if i + length > len(beats):
                self.fail("packet of %018x cut short" % ts)
                return
            if last or not beats[i + length - 1][1] or any(b[1] for b in beats[i + 1:i + length - 1]):
                self.fail("packet of %018x: TLAST not on its last beat only" % ts)
            self.packets += 1

            # header against tp_o
            if (data >> 108 & 1) != 1 or (data >> 109 & 7) != ch:
                self.fail("header %018x: source %d channel %d" % (ts, data >> 108 & 1, data >> 109 & 7))
            if (version, 0) not in self.events.get((ch, ts), []):
                self.fail("header %018x version %d: no such event of channel %d on tp_o"
                          % (ts, version, ch))

            t = (ts >> 24 << 5 | ts >> 19 & 31) & INDEX_MASK
            s0 = (t - pre) & INDEX_MASK
            if (data >> 103 & 31) != s0 % LANES or (data >> 88 & 0x1FF) != (s0 >> 5) % (1 << phase["seg_log2"]):
                self.fail("header %018x: start %d off %d, sample %d" % (ts, data >> 88 & 0x1FF,
                                                                       data >> 103 & 31, t))
            indexes = (np.uint64(s0) + np.arange(rec, dtype=np.uint64)) & np.uint64(INDEX_MASK)
            expect_mark = np.isin(indexes, marked)

            # samples: the marks found where true times lie, the pattern everywhere else
            found_per_block = []
            for block in range(num_adc):
                first = i + 1 + block * per_block
                if any(beats[b][0] != block << 1 for b in range(first, first + per_block)):
                    self.fail("packet of %018x: channel block %d has the wrong TUSER" % (ts, block))
                samples = np.concatenate([beat_bytes(beats[b][3]) for b in range(first, first + per_block)])
                found = np.nonzero(samples == mark)[0]
                found_per_block.append(set(found.tolist()))
                if not np.array_equal(found, np.nonzero(expect_mark)[0]):
                    self.fail("packet of %018x channel %d: marks at %s, true times at %s"
                              % (ts, block, found.tolist(), np.nonzero(expect_mark)[0].tolist()))
                wrong = np.nonzero((samples != pattern(indexes, block)) & ~expect_mark)[0]
                if wrong.size:
                    self.fail("packet of %018x channel %d: %d samples off the pattern, first at %d"
                              % (ts, block, wrong.size, wrong[0]))

            # the record's own true time, the nearest to its timestamp
            if not own:
                self.fail("packet of %018x: no true time of channel %d" % (ts, ch))
                i += length
                continue
            best = min(own, key=lambda truth: abs(self.error_units(ts, truth)))
            err_fs = self.error_units(ts, best) / FRAC_ONE
            bound = self.bounds.get((ch, version))
            if bound is None:
                self.fail("no accuracy bound for channel %d version %d" % (ch, version))
                i += length
                continue
            self.worst_fs = max(self.worst_fs, abs(err_fs))
            if abs(err_fs) > bound:
                self.fail("packet of %018x: %.1f fs from its true time, bound %.1f fs"
                          % (ts, err_fs, bound))
            m = self.ideal_index(best)
            shift = signed(t - m, INDEX_BITS)
            past = best["phase"] * LANES % self.config["t_ref"]  # 32 x fs past the sample boundary
            if shift == -1 and past > LANES * bound:
                self.fail("packet of %018x: one sample early, true time %.1f fs past a boundary"
                          % (ts, past / LANES))
            elif shift == 1 and self.config["t_ref"] - past > LANES * bound:
                self.fail("packet of %018x: one sample late, true time %.1f fs before a boundary"
                          % (ts, (self.config["t_ref"] - past) / LANES))
            elif abs(shift) > 1:
                self.fail("packet of %018x: %d samples from its true time" % (ts, shift))
            if shift != 0:
                self.neighbours += 1
            position = pre - shift
            if 0 <= position < rec:
                for block, found in enumerate(found_per_block):
                    if position not in found:
                        self.fail("packet of %018x channel %d: own mark not at sample %d"
                                  % (ts, block, position))
                    self.other_marks += len(found - {position})
            i += length

    def run(self):
        if self.config is None:
            raise DumpError("no configuration line")
        for phase in self.phases:
            self.check_phase(phase)
        if self.packets == 0:
            self.fail("no packet in the dump")


def main():
    if len(sys.argv) != 2:
        print("usage: ctdc_sys_check.py DUMP")
        return 2
    checker = Checker()
    try:
        checker.read(sys.argv[1])
        checker.run()
    except (OSError, DumpError) as err:
        print("ctdc_sys_check: %s" % err)
        return 2
    for msg in checker.errors[:20]:
        print("ctdc_sys_check: %s" % msg)
    print("ctdc_sys_check: %d packets in %d layouts, %d true times, %d records one sample off "
          "within the bound, %d other marks, largest error %.1f fs, %d errors"
          % (checker.packets, len(checker.phases), len(checker.truths), checker.neighbours,
             checker.other_marks, checker.worst_fs, len(checker.errors)))
    return 1 if checker.errors else 0


if __name__ == "__main__":
    sys.exit(main())
