#!/usr/bin/env python3

import sys

import numpy as np

LANES = 32
CYCLE_BITS = 48
CYCLE_MASK = (1 << CYCLE_BITS) - 1
HALF_CYCLES = 1 << (CYCLE_BITS - 1)
EPOCH_MASK = (1 << 16) - 1
INDEX_MASK = (1 << 53) - 1
TS_MASK = (1 << 72) - 1
FRAC_BITS = 24
PHASE_BITS = 19
SAMPLE, PEAK, BOXCAR = 0, 1, 2
MODE_NAMES = {SAMPLE: "sample", PEAK: "peak", BOXCAR: "boxcar"}


class DumpError(Exception):
    pass


def beat_bytes(text):
    # bits 255 to 0 in the text, so lane 0 is the last byte
    return np.frombuffer(bytes.fromhex(text), dtype=np.uint8)[::-1]


def field(value, low, width):
    return (value >> low) & ((1 << width) - 1)


# EXTENDED TIME
class Words:
    """Full-rate words at the decimator's input, as runs of contiguous cycles."""

    def __init__(self, runs):
        self.runs = sorted(runs)
        self.starts = [run[0] for run in self.runs]
        # Wrap count after the first word of each run
        self.epochs = []
        epoch = None
        last = None
        for cycle, word, count in self.runs:
            epoch = 0 if epoch is None else step_epoch(epoch, last, word)
            self.epochs.append(epoch)
            epoch = (epoch + ((word + count - 1) >> CYCLE_BITS)) & EPOCH_MASK
            last = (word + count - 1) & CYCLE_MASK

    def ext(self, p):
        """E after the words presented up to cycle p: None before the first word."""
        index = int(np.searchsorted(self.starts, p, side="right")) - 1
        if index < 0:
            return None
        cycle, word, count = self.runs[index]
        offset = min(p - cycle, count - 1)
        epoch = (self.epochs[index] + ((word + offset) >> CYCLE_BITS)) & EPOCH_MASK
        return epoch, (word + offset) & CYCLE_MASK


def step_epoch(epoch, last, cycle):
    delta = (cycle - last) & CYCLE_MASK
    if delta < HALF_CYCLES and cycle < last:
        return (epoch + 1) & EPOCH_MASK
    if delta >= HALF_CYCLES and cycle > last:
        return (epoch - 1) & EPOCH_MASK
    return epoch


def nearest(x, ext):
    if ext is None:
        return x
    epoch, last = ext
    delta = (x - last) & CYCLE_MASK
    if delta < HALF_CYCLES and x < last:
        epoch += 1
    elif delta >= HALF_CYCLES and x > last:
        epoch -= 1
    return ((epoch & EPOCH_MASK) << CYCLE_BITS) | x


def convert(mode, k, ts, ext):
    """Converted timestamp and decimated trigger sample on the extended time base."""
    offset = ((1 << k) - 1) << (FRAC_BITS - 6) if mode == BOXCAR else 0
    a = (ts - offset) & TS_MASK
    t = (nearest(a >> FRAC_BITS, ext) << FRAC_BITS) | (a & ((1 << FRAC_BITS) - 1))
    if mode == PEAK:
        u = t >> (k + 1)
        out = ((u >> PHASE_BITS) << (PHASE_BITS + 1)) | (u & ((1 << PHASE_BITS) - 1))
        return out & TS_MASK, ((t >> PHASE_BITS) >> (k + 1)) << 1
    return (t >> k) & TS_MASK, (t >> PHASE_BITS) >> k


def decimate(mode, k, samples, rec):
    span = 1 << k
    if mode == SAMPLE:
        return samples.reshape(rec, span)[:, 0]
    if mode == BOXCAR:
        sums = samples.reshape(rec, span).astype(np.int64).sum(axis=1)
        return ((sums + (span >> 1)) >> k).astype(np.uint8)
    pairs = samples.reshape(rec // 2, 2 * span)
    result = np.empty(rec, dtype=np.uint8)
    result[0::2] = pairs.min(axis=1)
    result[1::2] = pairs.max(axis=1)
    return result


class Checker:
    def __init__(self):
        self.errors = []
        self.config = None
        self.spans = []
        self.runs = []
        self.triggers = []
        self.phases = []
        self.beats = {}
        self.samples = {}
        self.packets = 0
        self.modes = set()

    def fail(self, msg):
        self.errors.append(msg)

    # PARSING
    def read(self, path):
        with open(path) as dump:
            for number, line in enumerate(dump, 1):
                words = line.split()
                if not words or words[0].startswith("#"):
                    continue
                try:
                    self.take(words)
                except (ValueError, IndexError) as err:
                    raise DumpError("%s:%d: %s" % (path, number, err))
        if self.config is None:
            raise DumpError("no configuration line")
        if not self.phases:
            raise DumpError("no phase in the dump")

    def take(self, words):
        kind = words[0]
        if kind == "c":
            self.config = (int(words[1]), int(words[2]), words[3])
        elif kind == "n":
            self.spans.append(tuple(int(x) for x in words[1:5]))
        elif kind == "w":
            self.runs.append((int(words[1]), int(words[2], 16), int(words[3])))
        elif kind == "t":
            self.triggers.append((int(words[1]), int(words[2]), int(words[3]), int(words[4]),
                                  int(words[5]), int(words[6], 16)))
        elif kind == "l":
            values = [int(x) for x in words[1:10]]
            self.phases.append(dict(zip(
                ("first_beat", "first_cycle", "mode", "k", "seg_log2", "pre", "rec", "tdc",
                 "ch"), values)))
        elif kind == "b":
            self.beats[int(words[1])] = (int(words[2], 2), int(words[3]), words[4])
        elif kind == "s":
            self.samples[(int(words[1]), int(words[2]))] = tuple(int(x) for x in words[3:6])
        else:
            raise ValueError("unknown line kind %s" % kind)

    # CHECKS
    def state_at(self, p):
        state = (0, 0, 0)
        for start, enable, mode, k in self.spans:
            if start <= p:
                state = (enable, mode, k)
        return state

    def converted(self, words):
        """Every trigger the decimator took, converted under the setting of its cycle."""
        result = []
        for p, tdc, lane, ch, ovf, ts in self.triggers:
            enable, mode, k = self.state_at(p)
            if not enable:
                self.fail("trigger of cycle %d logged while the decimator was disabled" % p)
                continue
            out, sample = convert(mode, k, ts, words.ext(p))
            result.append((p, tdc, ch, ovf, mode, k, out, sample))
        return result

    def check(self):
        adc_channels = self.config[1]
        samples_file = np.fromfile(self.config[2], dtype=np.uint8)
        words = Words(self.runs)
        triggers = self.converted(words)
        beat_count = len(self.beats)
        for number, phase in enumerate(self.phases):
            last = (self.phases[number + 1]["first_beat"] if number + 1 < len(self.phases)
                    else beat_count)
            self.check_phase(number, phase, last, triggers, samples_file, adc_channels)

    def check_phase(self, number, phase, last, triggers, samples_file, adc_channels):
        mode, k, pre, rec = phase["mode"], phase["k"], phase["pre"], phase["rec"]
        span = 1 << k
        blocks = rec // LANES
        beat = phase["first_beat"]
        while beat < last:
            user, _, text = self.beats[beat]
            if user != 1:
                self.fail("phase %d: beat %d is not a header" % (number, beat))
                return
            header = int(text, 16)
            ts = header & TS_MASK
            where = "phase %d (%s k %d), header %018x" % (number, MODE_NAMES.get(mode), k, ts)
            if field(header, 160, 2) != mode or field(header, 168, 5) != k:
                self.fail("%s: DEC field mode %d k %d" % (where, field(header, 160, 2),
                                                          field(header, 168, 5)))
            if field(header, 136, 10) != blocks or field(header, 128, 4) != (1 << adc_channels) - 1:
                self.fail("%s: %d beats, mask %x" % (where, field(header, 136, 10),
                                                      field(header, 128, 4)))
                return
            if beat + 1 + adc_channels * blocks > last:
                self.fail("%s: packet cut short" % where)
                return

            # Trigger of the header
            matches = [entry for entry in triggers
                       if entry[0] >= phase["first_cycle"] and entry[1] == phase["tdc"]
                       and entry[4] == mode and entry[5] == k and entry[6] == ts
                       and (not phase["tdc"] or (entry[2] == phase["ch"] and not entry[3]))]
            if not matches:
                self.fail("%s: no converted trigger of the source gives it" % where)
                beat += 1 + adc_channels * blocks
                continue
            s0 = matches[-1][7] - pre
            if field(header, 103, 5) != s0 % LANES:
                self.fail("%s: off %d, expected %d" % (where, field(header, 103, 5), s0 % LANES))
            if field(header, 88, 9) != ((s0 & INDEX_MASK) >> 5) % (1 << phase["seg_log2"]):
                self.fail("%s: start %d" % (where, field(header, 88, 9)))

            # Samples of every channel
            first = (s0 * span) & INDEX_MASK
            for ch in range(adc_channels):
                if (beat, ch) not in self.samples:
                    self.fail("%s: no full-rate samples of channel %d" % (where, ch))
                    continue
                start, count, offset = self.samples[(beat, ch)]
                if start != first or count != rec * span:
                    self.fail("%s: channel %d samples from %d (%d), the record needs %d (%d)"
                              % (where, ch, start, count, first, rec * span))
                    continue
                if offset + count > samples_file.size:
                    self.fail("%s: channel %d samples past the end of the file" % (where, ch))
                    continue
                want = decimate(mode, k, samples_file[offset:offset + count], rec)
                seen = np.concatenate([
                    beat_bytes(self.beats[beat + 1 + ch * blocks + i][2]) for i in range(blocks)])
                bad = np.nonzero(seen != want)[0]
                if bad.size:
                    i = int(bad[0])
                    self.fail("%s: channel %d sample %d is %02x, the decimation gives %02x"
                              % (where, ch, i, seen[i], want[i]))
            self.packets += 1
            self.modes.add((mode, k))
            beat += 1 + adc_channels * blocks


def main():
    if len(sys.argv) != 2:
        print("usage: ctdc_sys_dec_check.py DUMP")
        return 2
    checker = Checker()
    try:
        checker.read(sys.argv[1])
        checker.check()
    except (DumpError, OSError) as err:
        print("ctdc_sys_dec_check: %s" % err)
        return 1
    if checker.packets == 0:
        checker.fail("no packet checked")
    for msg in checker.errors[:20]:
        print("ctdc_sys_dec_check: %s" % msg)
    settings = ", ".join("%s k %d" % (MODE_NAMES.get(mode), k) for mode, k in sorted(checker.modes))
    print("ctdc_sys_dec_check: %d packets in %d phases (%s), %d triggers, %d errors"
          % (checker.packets, len(checker.phases), settings, len(checker.triggers),
             len(checker.errors)))
    return 1 if checker.errors else 0


if __name__ == "__main__":
    sys.exit(main())
