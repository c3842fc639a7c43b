#!/usr/bin/env python3
"""Recompute the trigger engine's records from an ADC dump and compare them with the testbench's."""

import argparse
import sys

import numpy as np

T_REF_FS = 2_222_222
LANES = 32
SAMPLE_FS = T_REF_FS / LANES
CYCLE_MOD = 1 << 48
TS_MOD = 1 << 72
FRAC_BITS = 24
PHASE_BITS = 19
RECIP_K = 27
RECIP_SHIFT = 8
WIDTH_MAX = (1 << 24) - 1
HOLDOFF_MIN = 64
JUDGE_DELAY = 5  # input cycle to accept unit
L_TRIG = 14
MODE_NAMES = ("edge", "width", "runt", "pattern")
PRINT_MAX = 50

CFG_KEYS = (
    "mode", "edge_slope", "polarity", "cond", "runt_width", "arming", "clock_fall", "primary",
    "clock", "ta", "ha", "tb", "hb", "tc", "hc", "lo", "hi", "holdoff", "auto", "pattern", "mask",
)
HEX_KEYS = ("pattern", "mask")

# R[d] = ceil(2^27 / d), index 0 unused
RECIP = np.array([0] + [-(-(1 << RECIP_K) // d) for d in range(1, 256)], dtype=np.int64)


class CheckError(Exception):
    pass


def read_lines(path):
    try:
        with open(path) as f:
            return f.read().splitlines()
    except OSError as err:
        raise CheckError(f"cannot read {path}: {err.strerror}")


# ADC DUMP
def read_adc(path):
    base = None
    points = {}
    cycles = []
    valid = []
    words = []
    channels = None
    for number, line in enumerate(read_lines(path), 1):
        fields = line.split()
        where = f"{path}:{number}"
        try:
            if not fields:
                raise ValueError
            if fields[0] == "base" and len(fields) == 3:
                if base is not None:
                    raise CheckError(f"{where}: second base line")
                if int(fields[2]) != T_REF_FS:
                    raise CheckError(f"{where}: T_ref {fields[2]} fs, the check assumes {T_REF_FS}")
                base = int(fields[1])
            elif fields[0] == "p" and len(fields) == 4:
                ch, t_fs, value = int(fields[1]), int(fields[2]), float(fields[3])
                track = points.setdefault(ch, [])
                if track and t_fs < track[-1][0]:
                    raise CheckError(f"{where}: point before the last one of channel {ch}")
                track.append((t_fs, value))
            elif fields[0] == "w" and len(fields) >= 4:
                if channels is None:
                    channels = len(fields) - 3
                if len(fields) - 3 != channels or fields[2] not in ("0", "1"):
                    raise ValueError
                lanes = [bytes.fromhex(text) for text in fields[3:]]
                if any(len(lane) != LANES for lane in lanes):
                    raise ValueError
                cycles.append(int(fields[1], 16))
                valid.append(fields[2] == "1")
                words.append(b"".join(lanes))
            else:
                raise ValueError
        except ValueError:
            raise CheckError(f"{where}: line not understood: {line[:80]}")
    if base is None:
        raise CheckError(f"{path}: no base line")
    if not words:
        raise CheckError(f"{path}: no words")
    cycles = np.array(cycles, dtype=np.int64)
    if np.any((np.diff(cycles) - 1) % CYCLE_MOD != 0):
        raise CheckError(f"{path}: word cycles do not step by one")
    samples = np.frombuffer(b"".join(words), dtype=np.uint8).reshape(len(words), channels, LANES)
    tracks = {ch: (np.array([p[0] for p in pts], dtype=np.int64),
                   np.array([p[1] for p in pts], dtype=np.float64)) for ch, pts in points.items()}
    return base, tracks, cycles, np.array(valid), samples


# TRIGGER LOG
def read_trg(path):
    cfgs = []
    enables = []
    ends = []
    aligns = []
    records = []
    for number, line in enumerate(read_lines(path), 1):
        fields = line.split()
        where = f"{path}:{number}"
        try:
            if not fields:
                raise ValueError
            if fields[0] == "cfg" and len(fields) >= 2:
                settings = {}
                for item in fields[2:]:
                    key, value = item.split("=")
                    if key not in CFG_KEYS or key in settings:
                        raise ValueError
                    settings[key] = int(value, 16 if key in HEX_KEYS else 10)
                if set(settings) != set(CFG_KEYS):
                    raise CheckError(f"{where}: cfg lacks {sorted(set(CFG_KEYS) - set(settings))}")
                cfgs.append((int(fields[1]), settings))
            elif fields[0] == "enable" and len(fields) == 2:
                enables.append(int(fields[1]))
            elif fields[0] == "end" and len(fields) == 2:
                ends.append(int(fields[1]))
            elif fields[0] == "align" and len(fields) == 3:
                aligns.append((int(fields[1]), int(fields[2], 16)))
            elif fields[0] == "rec" and len(fields) == 8:
                if len(fields[3]) != 18:
                    raise ValueError
                records.append({
                    "cycle": int(fields[1]), "seq": int(fields[2]), "ts": int(fields[3], 16),
                    "mode": int(fields[4]), "negative": int(fields[5]), "forced": int(fields[6]),
                    "width": int(fields[7]),
                })
            else:
                raise ValueError
        except ValueError:
            raise CheckError(f"{where}: line not understood: {line[:80]}")
    for name, found in (("cfg", cfgs), ("enable", enables), ("end", ends), ("align", aligns)):
        if len(found) != 1:
            raise CheckError(f"{path}: {len(found)} {name} lines, the check needs exactly one")
    cfg_cycle, cfg = cfgs[0]
    if cfg["arming"] != 0:
        raise CheckError(f"{path}: arming {cfg['arming']}, the check covers normal arming only")
    if (cfg["mode"] > 3 or cfg["edge_slope"] > 2 or cfg["polarity"] > 2 or cfg["cond"] > 3
            or cfg["runt_width"] > 1 or cfg["clock_fall"] > 1):
        raise CheckError(f"{path}: cfg holds a reserved code")
    for key in ("ta", "ha", "tb", "hb", "tc", "hc"):
        if cfg[key] > 255:
            raise CheckError(f"{path}: {key} {cfg[key]} is not a code")
    return cfg_cycle, cfg, enables[0], ends[0], aligns[0], records


# LEVELS
def level(x, start, thresh, hyst):
    """State after each sample, and rising and falling crossings, for a stream of segments."""
    decision = np.zeros(x.size, dtype=np.int8)
    decision[x >= thresh] = 1
    decision[x < thresh - hyst] = -1
    decision[start] = np.where(x[start] >= thresh, 1, -1)
    last = np.maximum.accumulate(np.where(decision != 0, np.arange(x.size), 0))
    state = decision[last] == 1
    before = np.concatenate(([False], state[:-1]))
    rise = state & ~before & ~start
    fall = ~state & before & ~start
    return state, rise, fall


def width_ok(width, cfg):
    lo, hi = cfg["lo"], cfg["hi"]
    return (
        (width < lo),
        (width > hi),
        (width >= lo) & (width <= hi),
        (width < lo) | (width > hi),
    )[cfg["cond"]]


def polarity_ok(negative, polarity):
    return (~negative, negative, np.ones_like(negative))[polarity]


# QUALIFIERS
# Each returns the stream indices of qualifying reference samples with their negative flags,
# widths and interpolation crossing (level value and falling flag).
def detect_edge(cfg, a_rise, a_fall):
    flags = (a_rise, a_fall, a_rise | a_fall)[cfg["edge_slope"]]
    index = np.nonzero(flags)[0]
    fall = a_fall[index]
    return index, fall, np.zeros(index.size, dtype=np.int64), fall


def pairs(crossing, segment):
    """Crossing indices paired with the crossing before them in the same segment."""
    index = np.nonzero(crossing)[0]
    end, begin = index[1:], index[:-1]
    same = segment[end] == segment[begin]
    return end[same], begin[same]


def detect_width(cfg, a_rise, a_fall, segment):
    end, begin = pairs(a_rise | a_fall, segment)
    negative = a_rise[end]
    width = np.minimum(end - begin, WIDTH_MAX)
    keep = polarity_ok(negative, cfg["polarity"]) & width_ok(width, cfg)
    return end[keep], negative[keep], width[keep], ~negative[keep]


def detect_runt(cfg, a_rise, a_fall, b_rise, b_fall, segment):
    a_rises = np.cumsum(a_rise)
    b_falls = np.cumsum(b_fall)

    # Positive: B rises, B falls, and no A rise from the B rise's own sample on
    end, begin = pairs(b_rise | b_fall, segment)
    pick = b_fall[end]
    end, begin = end[pick], begin[pick]
    runt = (a_rises[end] - a_rises[begin - 1]) == 0
    pos_end, pos_width = end[runt], np.minimum(end[runt] - begin[runt], WIDTH_MAX)

    # Negative: A falls, A rises, and no B fall from the A fall's own sample on
    end, begin = pairs(a_rise | a_fall, segment)
    pick = a_rise[end]
    end, begin = end[pick], begin[pick]
    runt = (b_falls[end] - b_falls[begin - 1]) == 0
    neg_end, neg_width = end[runt], np.minimum(end[runt] - begin[runt], WIDTH_MAX)

    index = np.concatenate((pos_end, neg_end))
    negative = np.concatenate((np.zeros(pos_end.size, bool), np.ones(neg_end.size, bool)))
    width = np.concatenate((pos_width, neg_width))
    order = np.argsort(index, kind="stable")
    index, negative, width = index[order], negative[order], width[order]
    keep = polarity_ok(negative, cfg["polarity"])
    if cfg["runt_width"]:
        keep &= width_ok(width, cfg)
    # Positive runts end on a falling crossing of B, negative ones on a rising crossing of A.
    return index[keep], negative[keep], width[keep], ~negative[keep]


def detect_pattern(cfg, a_state, c_rise, c_fall, segment):
    clock = c_fall if cfg["clock_fall"] else c_rise
    index = np.nonzero(clock)[0]
    data = a_state[index]
    seg = segment[index]
    first = np.concatenate(([True], seg[1:] != seg[:-1]))
    rank = np.arange(index.size) - np.maximum.accumulate(np.where(first, np.arange(index.size), 0))
    mask, pattern = cfg["mask"], cfg["pattern"]
    match = rank + 1 >= mask.bit_length()
    for j in range(64):
        if mask >> j & 1:
            older = np.zeros(data.size, dtype=bool)
            older[j:] = data[: max(data.size - j, 0)]
            match &= older == bool(pattern >> j & 1)
    index = index[match]
    fall = np.full(index.size, bool(cfg["clock_fall"]))
    return index, fall, np.zeros(index.size, dtype=np.int64), fall


# EXPECTED RECORDS
def expected_records(cfg, cfg_cycle, enable, end, align, base, cycles, valid, samples):
    words = cycles.size
    if max(cfg["primary"], cfg["clock"]) >= samples.shape[1]:
        raise CheckError(f"source channel outside the {samples.shape[1]} dumped channels")

    # Testbench cycles: the word presented in cycle p is in the input register in cycle p + 1.
    found = np.nonzero(cycles == align[1])[0]
    if found.size == 0:
        raise CheckError(f"align cycle {align[1]:x} is not in the dump")
    input_cycle = align[0] + 1 + np.arange(words) - int(found[0])
    mark = int(cfg_cycle - input_cycle[0])
    if not 0 <= mark < words:
        raise CheckError(f"marked word (input cycle {cfg_cycle}) is not in the dump")

    # Stream of valid samples from the marked word on. A segment starts at every restart.
    word = mark + np.nonzero(valid[mark:])[0]
    if word.size == 0:
        raise CheckError("no valid word after the marked word")
    restart = (word == mark) | ~valid[word - 1]
    restart[0] = True
    lane = np.tile(np.arange(LANES), word.size)
    sample_word = np.repeat(word, LANES)
    start = np.repeat(restart, LANES) & (lane == 0)
    segment = np.cumsum(start) - 1
    primary = samples[word, cfg["primary"], :].reshape(-1).astype(np.int64)
    clock = samples[word, cfg["clock"], :].reshape(-1).astype(np.int64)

    a_state, a_rise, a_fall = level(primary, start, cfg["ta"], cfg["ha"])
    _, b_rise, b_fall = level(primary, start, cfg["tb"], cfg["hb"])
    _, c_rise, c_fall = level(clock, start, cfg["tc"], cfg["hc"])

    mode = cfg["mode"]
    if mode == 0:
        index, negative, width, fall = detect_edge(cfg, a_rise, a_fall)
        thresh, hyst, source = cfg["ta"], cfg["ha"], primary
    elif mode == 1:
        index, negative, width, fall = detect_width(cfg, a_rise, a_fall, segment)
        thresh, hyst, source = cfg["ta"], cfg["ha"], primary
    elif mode == 2:
        index, negative, width, fall = detect_runt(cfg, a_rise, a_fall, b_rise, b_fall, segment)
        thresh, hyst, source = cfg["ta"], cfg["ha"], primary
    else:
        index, negative, width, fall = detect_pattern(cfg, a_state, c_rise, c_fall, segment)
        thresh, hyst, source = cfg["tc"], cfg["hc"], clock
    # The runt's positive end is on level B, every other reference crossing on the mode's level.
    crossing_level = np.where(fall, thresh - hyst, thresh)
    if mode == 2:
        crossing_level = np.where(fall, cfg["tb"] - cfg["hb"], cfg["ta"])

    # Normal arming: enabled from the enable cycle, one trigger, then the holdoff in samples
    position = (sample_word[index] - mark) * LANES + lane[index]
    enabled = input_cycle[sample_word[index]] + JUDGE_DELAY >= enable
    index, negative, width, fall = index[enabled], negative[enabled], width[enabled], fall[enabled]
    crossing_level, position = crossing_level[enabled], position[enabled]
    holdoff = max(cfg["holdoff"], HOLDOFF_MIN)
    taken = []
    blocked_until = -1
    while True:
        k = int(np.searchsorted(position, blocked_until, side="left"))
        if k >= position.size:
            break
        taken.append(k)
        blocked_until = int(position[k]) + holdoff
    taken = np.array(taken, dtype=np.int64)

    expected = []
    for k in taken:
        s = int(index[k])
        cycle_in = int(input_cycle[sample_word[s]])
        if cycle_in + L_TRIG > end:
            break
        before, after, lvl = int(source[s - 1]), int(source[s]), int(crossing_level[k])
        if fall[k]:
            n, d = before - lvl, before - after
            ok = 0 <= n < d
        else:
            n, d = lvl - before, after - before
            ok = 1 <= n <= d
        if not ok:
            raise CheckError(f"internal: crossing at input cycle {cycle_in} lane {lane[s]} "
                             f"has n {n}, d {d}")
        phase = (n * int(RECIP[d])) >> RECIP_SHIFT
        c = int(cycles[sample_word[s]])
        t_sample = ((c - base) % CYCLE_MOD) * T_REF_FS + (int(lane[s]) * T_REF_FS) // LANES
        ts = ((c << FRAC_BITS) + (int(lane[s]) << PHASE_BITS) - ((1 << PHASE_BITS) - phase)) % TS_MOD
        expected.append({
            "cycle": cycle_in + L_TRIG, "ts": ts, "mode": mode, "negative": int(negative[k]),
            "forced": 0, "width": int(width[k]), "fall": bool(fall[k]), "level": lvl,
            "source_ch": cfg["clock"] if mode == 3 else cfg["primary"], "t_sample": t_sample,
        })
    late = taken.size - len(expected)
    source_ch = cfg["clock"] if mode == 3 else cfg["primary"]
    return expected, late, mark, input_cycle, word, source_ch


# ANALOG WAVEFORM
def waveform(track, t_fs):
    """Value at each time, as the ADC model computes it."""
    times, values = track
    at = np.searchsorted(times, t_fs, side="right") - 1
    result = np.empty(t_fs.size, dtype=np.float64)
    before = at < 0
    result[before] = values[0]
    last = at >= times.size - 1
    result[last & ~before] = values[-1]
    mid = ~before & ~last
    i = at[mid]
    span = times[i + 1] - times[i]
    result[mid] = values[i] + (values[i + 1] - values[i]) * (t_fs[mid] - times[i]).astype(
        np.float64) / span.astype(np.float64)
    return result


def noise_free(track, cycles, base, words, samples_ch):
    """Samples of the given words that differ from the noise-free waveform."""
    distance = (cycles[words] - base) % CYCLE_MOD
    t_fs = (distance[:, None] * T_REF_FS + (np.arange(LANES) * T_REF_FS) // LANES).reshape(-1)
    codes = np.clip(np.floor(waveform(track, t_fs) + 0.5), 0, 255).astype(np.int64)
    return int(np.count_nonzero(codes != samples_ch.reshape(-1)))


def analog_crossings(track, thresh, falling):
    """Times where the waveform crosses the level, and its slope there in codes per sample."""
    times, values = track
    v0, v1 = values[:-1], values[1:]
    t0, t1 = times[:-1].astype(np.float64), times[1:].astype(np.float64)
    hit = (v0 >= thresh) & (v1 < thresh) if falling else (v0 < thresh) & (v1 >= thresh)
    hit &= t1 > t0
    t = t0[hit] + (thresh - v0[hit]) * (t1[hit] - t0[hit]) / (v1[hit] - v0[hit])
    slope = np.abs(v1[hit] - v0[hit]) / (t1[hit] - t0[hit]) * SAMPLE_FS
    # Two points at one time are a step at that time.
    step = (t1 == t0) & ((v0 >= thresh) & (v1 < thresh) if falling else (v0 < thresh) & (v1 >= thresh))
    order = np.argsort(np.concatenate((t, t0[step])), kind="stable")
    t = np.concatenate((t, t0[step]))[order]
    slope = np.concatenate((slope, np.full(int(step.sum()), np.inf)))[order]
    return t, slope


# COMPARISON
def compare(expected, records, first_cycle, problems, out):
    seen = [r for r in records if r["cycle"] >= first_cycle]
    early = len(records) - len(seen)
    if early:
        out.append(f"{early} records of words before the marked word, not checked")
    for position, record in enumerate(records):
        if record["seq"] != position % (1 << 16):
            problems.append(f"record at cycle {record['cycle']} has seq {record['seq']}, "
                            f"expected {position % (1 << 16)}")
    fields = ("ts", "mode", "negative", "forced", "width")
    by_cycle = {r["cycle"]: r for r in expected}
    matched = []
    for record in seen:
        want = by_cycle.pop(record["cycle"], None)
        if want is None:
            problems.append(f"extra record at cycle {record['cycle']}: ts {record['ts']:018x} "
                            f"mode {record['mode']} negative {record['negative']} "
                            f"forced {record['forced']} width {record['width']}")
            continue
        differ = [f"{key} {record[key]:x} expected {want[key]:x}" if key == "ts"
                  else f"{key} {record[key]} expected {want[key]}"
                  for key in fields if record[key] != want[key]]
        if differ:
            problems.append(f"record at cycle {record['cycle']}: " + ", ".join(differ))
        matched.append((record, want))
    for want in sorted(by_cycle.values(), key=lambda r: r["cycle"]):
        problems.append(f"missing record at cycle {want['cycle']}: ts {want['ts']:018x} "
                        f"negative {want['negative']} width {want['width']}")
    return matched


def interpolation_errors(matched, tracks, base, bound, problems, out):
    errors = {}
    slow = 0
    unreached = 0
    sample = int(SAMPLE_FS)
    for record, want in matched:
        track = tracks.get(want["source_ch"])
        if track is None:
            problems.append(f"no points for channel {want['source_ch']}")
            return
        # The true crossing is the waveform's crossing of the record's level and slope nearest to
        # the timestamp, from one sample before the sample pair to one sample after it. Codes
        # round to the level from half a code away, so a waveform that lingers near the level
        # can cross in codes far from where it crosses in value. Such records are counted apart.
        times, slopes = analog_crossings(track, want["level"], want["fall"])
        near = (times >= want["t_sample"] - 2 * sample) & (times <= want["t_sample"] + sample)
        if not np.any(near):
            unreached += 1
            continue
        times, slopes = times[near], slopes[near]
        offset = (record["ts"] - (base << FRAC_BITS)) % TS_MOD
        if offset >= TS_MOD // 2:
            offset -= TS_MOD
        t_ts = offset * T_REF_FS / (1 << FRAC_BITS)
        nearest = int(np.argmin(np.abs(times - t_ts)))
        error_ps = (t_ts - times[nearest]) / 1000.0
        errors.setdefault(want["mode"], []).append(error_ps)
        # A code is within half a code of the waveform, so on a ramp of at least half a code per
        # sample linear interpolation between the two samples around the crossing lands within
        # one sample of it. Slower crossings are not bounded.
        if slopes[nearest] < 0.5:
            slow += 1
        elif bound and abs(error_ps) > SAMPLE_FS / 1000.0:
            problems.append(f"record at cycle {record['cycle']}: interpolation error "
                            f"{error_ps:.2f} ps, more than one sample")
    for mode, values in sorted(errors.items()):
        err = np.array(values)
        out.append(f"interpolation error {MODE_NAMES[mode]}: count {err.size}, "
                   f"mean {err.mean():.2f} ps, rms {np.sqrt(np.mean(err ** 2)):.2f} ps, "
                   f"peak {np.max(np.abs(err)):.2f} ps")
    if slow:
        out.append(f"{slow} crossings slower than half a code per sample, not bounded")
    if unreached:
        out.append(f"{unreached} records without a crossing of the waveform within a sample of "
                   f"their sample pair, not bounded")


def check(stem, allow_empty):
    out = []
    problems = []
    base, tracks, cycles, valid, samples = read_adc(stem + ".adc")
    cfg_cycle, cfg, enable, end, align, records = read_trg(stem + ".trg")
    expected, late, mark, input_cycle, words, source_ch = expected_records(
        cfg, cfg_cycle, enable, end, align, base, cycles, valid, samples)

    gaps = int(np.count_nonzero(valid[mark:][1:] & ~valid[mark:][:-1]))
    out.append(f"settings: mode {MODE_NAMES[cfg['mode']]}, primary {cfg['primary']}, "
               f"clock {cfg['clock']}, holdoff {max(cfg['holdoff'], HOLDOFF_MIN)} samples")
    out.append(f"words: {cycles.size} dumped, {cycles.size - mark} from the marked word "
               f"(input cycle {cfg_cycle}), {gaps} gaps after it, enabled from cycle {enable}")

    matched = compare(expected, records, cfg_cycle + L_TRIG, problems, out)
    out.append(f"records: {len(records)} seen, {len(expected)} expected, "
               f"{late} past the end at cycle {end}")
    if not expected and not records and not allow_empty:
        problems.append("no record expected and none seen, nothing was compared")

    track = tracks.get(source_ch)
    if track is None:
        problems.append(f"no points for source channel {source_ch}")
        differ = -1
    else:
        differ = noise_free(track, cycles, base, words, samples[words, source_ch, :])
    if differ > 0:
        out.append(f"{differ} samples of channel {source_ch} differ from the noise-free "
                   f"waveform, error bound not applied")
    if track is not None:
        interpolation_errors(matched, tracks, base, differ == 0, problems, out)
    return out, problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("stem", help="reads <stem>.adc and <stem>.trg")
    parser.add_argument("--allow-empty", action="store_true",
                        help="pass a run that expects no record and sees none")
    args = parser.parse_args()
    try:
        out, problems = check(args.stem, args.allow_empty)
    except CheckError as err:
        print(f"ctdc_trig_check: FAIL ({err})")
        return 1
    for line in out:
        print(line)
    for line in problems[:PRINT_MAX]:
        print(f"FAIL {line}")
    if len(problems) > PRINT_MAX:
        print(f"FAIL {len(problems) - PRINT_MAX} more problems not shown")
    if problems:
        print(f"ctdc_trig_check: FAIL ({len(problems)} problems, first: {problems[0]})")
        return 1
    print("ctdc_trig_check: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
