#!/usr/bin/env python3
"""Rebuilds every record of an acquisition-controller dump from the words and triggers
presented, and compares it with the packets received on the stream port."""

import sys

import numpy as np

LANES = 32
CYCLE_MASK = (1 << 48) - 1
INDEX_MASK = (1 << 53) - 1
MEM_LOG2 = 9

ADDR_CTRL = 0x008
ADDR_CMD = 0x00C
ADDR_SEG_LOG2 = 0x020
ADDR_PRE = 0x024
ADDR_REC = 0x028
ADDR_TRIG_SRC = 0x034
ADDR_RD_MASK = 0x038


class DumpError(Exception):
    pass


def merge(old, data, strb):
    value = old
    for byte in range(4):
        if strb >> byte & 1:
            value = (value & ~(0xFF << 8 * byte)) | (data & (0xFF << 8 * byte))
    return value


def word_samples(text):
    # lane 31 first in the text, so the bytes come out lane 31 first
    return np.frombuffer(bytes.fromhex(text), dtype=np.uint8)[::-1]


def beat_samples(text):
    return np.frombuffer(bytes.fromhex(text), dtype=np.uint8)[::-1]


class Checker:
    def __init__(self, num_ch, num_tdc):
        self.num_ch = num_ch
        self.num_tdc = num_tdc
        self.errors = []
        self.records = 0
        self.beats = 0
        self.resets = 0
        self.reset()

    def fail(self, msg):
        self.errors.append(msg)

    def reset(self):
        self.seg_log2 = 6
        self.pre = 0
        self.rec = 32
        self.trig_tdc = 0
        self.trig_ch = 0
        self.rd_mask = (1 << self.num_ch) - 1
        self.seq = 0
        self.next_seg = 0
        self.masks = {self.rd_mask}  # RD_MASK values since the last packet ended
        self.words = []  # presentations: (cycle, samples[num_ch, 32]) or None for a gap
        self.latest = {}  # cycle -> index of its latest presentation
        self.triggers = {}  # ts -> trigger fields
        self.packet = None

    def num_seg(self):
        return 1 << (MEM_LOG2 - self.seg_log2) if self.seg_log2 <= MEM_LOG2 else 1

    def seg_words(self):
        return 1 << self.seg_log2 if self.seg_log2 <= MEM_LOG2 else 1

    # EVENTS
    def word(self, fields):
        valid = int(fields[2])
        cycle = int(fields[3], 16)
        if len(fields) != 4 + self.num_ch:
            raise DumpError("word line with %d fields" % len(fields))
        if not valid:
            self.words.append(None)
            return
        samples = np.stack([word_samples(text) for text in fields[4:]])
        self.latest[cycle] = len(self.words)
        self.words.append((cycle, samples))

    def trigger(self, fields):
        if fields[2] == "eng":
            if self.trig_tdc:
                return
            ts = int(fields[3], 16)
            self.triggers[ts] = {"tdc": 0, "mode": int(fields[4]), "negative": int(fields[5]),
                                 "forced": int(fields[6])}
        elif fields[2] == "tdc":
            lane, ch, ver, ovf = (int(x) for x in fields[3:7])
            ts = int(fields[7], 16)
            if not self.trig_tdc or ch != self.trig_ch or ovf:
                return
            # the lowest matching lane of a cycle comes first in the dump
            cycle = int(fields[1])
            if getattr(self, "tdc_cycle", None) == (self.resets, cycle):
                return
            self.tdc_cycle = (self.resets, cycle)
            self.triggers[ts] = {"tdc": 1, "ch": ch, "ver": ver}
        else:
            raise DumpError("unknown trigger source %s" % fields[2])

    def access(self, fields):
        write = fields[3] == "W"
        addr = int(fields[4], 16) & 0xFFC
        data = int(fields[5], 16)
        strb = int(fields[6], 16)
        err = int(fields[7])
        if not write or err:
            return
        if addr == ADDR_SEG_LOG2:
            self.seg_log2 = merge(self.seg_log2, data, strb) & 0xF
            self.next_seg %= self.num_seg()
        elif addr == ADDR_PRE:
            self.pre = merge(self.pre, data, strb) & 0x3FFF
        elif addr == ADDR_REC:
            self.rec = merge(self.rec, data, strb) & 0x3FFF
        elif addr == ADDR_TRIG_SRC:
            value = merge(self.trig_tdc | self.trig_ch << 8, data, strb)
            self.trig_tdc = value & 1
            self.trig_ch = value >> 8 & 7
        elif addr == ADDR_RD_MASK:
            if strb & 1:
                self.rd_mask = data & ((1 << self.num_ch) - 1)
                self.masks.add(self.rd_mask)
        elif addr == ADDR_CMD:
            if strb & 1 and data & 1:
                self.seq = 0
                self.next_seg = 0

    def beat(self, fields):
        user = int(fields[2], 2)
        last = int(fields[3])
        data = int(fields[4], 16)
        self.beats += 1
        if self.packet is None:
            if user != 1:
                self.fail("beat with TUSER %03b outside a packet" % user)
                return
            self.packet = {"header": data, "beats": [], "users": [], "masks": self.masks}
        else:
            self.packet["beats"].append(beat_samples(fields[4]))
            self.packet["users"].append(user)
        if last:
            self.check_packet(self.packet)
            self.packet = None
            self.masks = {self.rd_mask}

    # RECORD
    def rebuild(self, ts):
        t = ((ts >> 24) << 5 | (ts >> 19) & 31) & INDEX_MASK
        s0 = (t - self.pre) & INDEX_MASK
        r0 = s0 >> 5
        off = s0 & 31
        n = self.rec // 32 + (1 if off else 0)
        r1 = (r0 + n - 1) & CYCLE_MASK
        return t, s0, r0, off, n, r1

    def check_packet(self, packet):
        self.records += 1
        h = packet["header"]
        ts = h & ((1 << 72) - 1)
        name = "record %d (ts %018x)" % (self.records, ts)
        trig = self.triggers.get(ts)
        if trig is None:
            self.fail("%s: no trigger with this timestamp was presented" % name)
            return
        t, s0, r0, off, n, r1 = self.rebuild(ts)
        beats = self.rec // 32
        # The dump holds accepted beats only, so the cycle before the header was first on the
        # port is not known: the mask must be one that RD_MASK held since the last packet.
        mask = h >> 128 & 0xF
        if mask not in packet["masks"]:
            self.fail("%s: mask %x never held by RD_MASK since the last packet (%s)"
                      % (name, mask, sorted(packet["masks"])))
        want = ts
        want |= (self.seq & 0xFFFF) << 72
        want |= (r0 % self.seg_words()) << 88
        want |= (self.next_seg & 0x3F) << 97
        want |= off << 103
        if trig["tdc"]:
            want |= 1 << 108 | trig["ch"] << 109 | trig["ver"] << 112
        else:
            want |= trig["forced"] << 120 | trig["mode"] << 121 | trig["negative"] << 123
        want |= mask << 128
        want |= beats << 136
        if h != want:
            self.fail("%s: header %064x, rebuilt %064x (differs in %064x)" % (name, h, want, h ^ want))
        self.seq = (self.seq + 1) & 0xFFFF
        self.next_seg = (self.next_seg + 1) % self.num_seg()

        channels = [c for c in range(self.num_ch) if mask >> c & 1]
        if len(packet["beats"]) != beats * len(channels):
            self.fail("%s: %d data beats, rebuilt %d" % (name, len(packet["beats"]), beats * len(channels)))
            return
        users = [c << 1 for c in channels for _ in range(beats)]
        if packet["users"] != users:
            self.fail("%s: TUSER of the data beats %s, rebuilt %s" % (name, packet["users"], users))

        # The words R0 to R1 must be one contiguous run of presentations.
        last = self.latest.get(r1)
        if last is None or last - (n - 1) < 0:
            self.fail("%s: word %012x of the record was never presented" % (name, r1))
            return
        run = self.words[last - n + 1:last + 1]
        for k, entry in enumerate(run):
            if entry is None or entry[0] != (r0 + k) & CYCLE_MASK:
                self.fail("%s: words %012x to %012x were not presented contiguously" % (name, r0, r1))
                return
        if not channels:
            return
        samples = np.concatenate([entry[1] for entry in run], axis=1)[:, off:off + self.rec]
        rebuilt = samples.reshape(self.num_ch, beats, LANES)
        seen = np.stack(packet["beats"]).reshape(len(channels), beats, LANES)
        for index, ch in enumerate(channels):
            wrong = np.nonzero(np.any(seen[index] != rebuilt[ch], axis=1))[0]
            if wrong.size:
                self.fail("%s: channel %d beats %s differ from the samples presented" % (name, ch, wrong.tolist()))

    # DRIVER
    def line(self, fields):
        kind = fields[0]
        if kind == "w":
            self.word(fields)
        elif kind == "t":
            self.trigger(fields)
        elif kind == "b":
            self.beat(fields)
        elif kind == "a":
            self.access(fields)
        elif kind == "r":
            self.resets += 1
            self.reset()
        else:
            raise DumpError("unknown line kind %s" % kind)


def main():
    if len(sys.argv) != 2:
        print("usage: ctdc_acq_check.py DUMP")
        return 2
    path = sys.argv[1]
    try:
        handle = open(path)
    except OSError as error:
        print("ctdc_acq_check: FAIL, cannot open %s: %s" % (path, error))
        return 1
    checker = None
    with handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text:
                continue
            if text.startswith("#"):
                if checker is None and "NumCh" in text:
                    words = text.replace(",", " ").split()
                    checker = Checker(int(words[words.index("NumCh") + 1]),
                                      int(words[words.index("NumTdc") + 1]))
                continue
            if checker is None:
                print("ctdc_acq_check: FAIL, %s:%d: no build line before the events" % (path, number))
                return 1
            try:
                checker.line(text.split())
            except (DumpError, ValueError, IndexError) as error:
                print("ctdc_acq_check: FAIL, %s:%d: unparsed line (%s)" % (path, number, error))
                return 1
    if checker is None:
        print("ctdc_acq_check: FAIL, %s holds no events" % path)
        return 1
    if checker.packet is not None:
        checker.fail("packet without TLAST at the end of the dump")
    for msg in checker.errors[:20]:
        print("ctdc_acq_check: " + msg)
    status = "FAIL" if checker.errors or checker.records == 0 else "PASS"
    print("ctdc_acq_check: %s, %d records (%d beats) rebuilt from %s, %d disagreements, %d resets"
          % (status, checker.records, checker.beats, path, len(checker.errors), checker.resets))
    return 1 if status == "FAIL" else 0


if __name__ == "__main__":
    sys.exit(main())
