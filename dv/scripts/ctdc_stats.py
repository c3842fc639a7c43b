#!/usr/bin/env python3
"""Recompute calibration tables and timestamp errors from testbench dumps."""

import argparse
import glob
import os
import sys

import numpy as np

T_REF_FS = 2_222_222
FRAC_BITS = 24
NUM_BINS = 2048
LUT_MAX = (1 << FRAC_BITS) - 1
SPAN_FLOOR = 257


# "m <M>" line, then every calibration code of the collection in arrival order.
def read_codes(path):
    with open(path) as f:
        key, value = f.readline().split()
        if key != "m":
            raise ValueError(f"{path}: first line must give m")
        m = int(value)
        codes = np.loadtxt(f, dtype=np.int64, ndmin=1)
    return m, codes


# "k_lo k_hi l_lo l_hi step" line, then the 2,048 table words read back.
def read_lut(path):
    with open(path) as f:
        edges = [int(v) for v in f.readline().split()]
        words = np.loadtxt(f, dtype=np.int64, ndmin=1)
    if len(edges) != 5 or words.size != NUM_BINS:
        raise ValueError(f"{path}: expected 5 edge values and {NUM_BINS} words")
    return edges, words


def table_from_codes(m, codes):
    """Bin centres of the first 2^M codes, as the engine must write them."""
    counted = codes[: 1 << m]
    hist = np.bincount(counted, minlength=NUM_BINS).astype(np.int64)
    cum = np.cumsum(hist)
    cum_prev = np.concatenate(([0], cum[:-1]))
    words = np.minimum((cum_prev + cum) << (23 - m), LUT_MAX)
    used = np.nonzero(hist)[0]
    k_lo, k_hi = int(used[0]), int(used[-1])
    span = k_hi - k_lo + 1
    edges = [k_lo, k_hi, int(words[k_lo]), int(words[k_hi]), (1 << FRAC_BITS) // span]
    return hist, words, edges


def check_tables(folder, problems, report):
    for codes_path in sorted(glob.glob(os.path.join(folder, "cal_*.codes"))):
        ch = os.path.basename(codes_path)[4:-6]
        m, codes = read_codes(codes_path)
        if codes.size < (1 << m):
            problems.append(f"channel {ch}: {codes.size} codes, fewer than 2^{m}")
            continue
        hist, words, edges = table_from_codes(m, codes)
        if hist.sum() != 1 << m:
            problems.append(f"channel {ch}: histogram total {hist.sum()}")
        lut_path = os.path.join(folder, f"lut_{ch}.words")
        if not os.path.exists(lut_path):
            problems.append(f"channel {ch}: no table dump")
            continue
        dumped_edges, dumped_words = read_lut(lut_path)
        bad = np.nonzero(dumped_words != words)[0]
        if bad.size:
            k = int(bad[0])
            problems.append(
                f"channel {ch}: {bad.size} table words differ, first at {k}: "
                f"{dumped_words[k]} against {words[k]}"
            )
        if dumped_edges != edges:
            problems.append(f"channel {ch}: edges {dumped_edges} against {edges}")
        if np.any(np.diff(dumped_words) < 0):
            problems.append(f"channel {ch}: table steps back")
        span = edges[1] - edges[0] + 1
        report.append(f"channel {ch}: M {m}, span {span} ({edges[0]} to {edges[1]}), step {edges[4]}")

        # Calibration spread against the true bin centres, where the edges were dumped.
        edges_path = os.path.join(folder, f"edges_{ch}.fs")
        if os.path.exists(edges_path):
            true_edges = np.loadtxt(edges_path, dtype=np.float64)
            centre_fs = 0.5 * (true_edges[:-1] + true_edges[1:])
            table_fs = T_REF_FS + words.astype(np.float64) * T_REF_FS / (1 << FRAC_BITS)
            inside = slice(edges[0] + 1, edges[1])
            spread = table_fs[inside] - centre_fs[inside]
            report.append(
                f"channel {ch}: table against true bin centres {np.sqrt(np.mean(spread**2)):.1f} fs rms, "
                f"{np.max(np.abs(spread)):.1f} fs peak"
            )


def check_events(folder, problems, report, rms_max, peak_max, min_events):
    path = os.path.join(folder, "events.txt")
    if not os.path.exists(path):
        problems.append("no events.txt")
        return
    rows = []
    # "<ch> <ovf> <ts hex> <true fs> <error fs>" per event.
    with open(path) as f:
        for line in f:
            ch, ovf, ts_hex, true_fs, err_fs = line.split()
            rows.append((int(ch), int(ovf), int(ts_hex, 16), int(true_fs), float(err_fs)))
    if len(rows) < min_events:
        problems.append(f"{len(rows)} events, fewer than {min_events}")
    if not rows:
        return
    ovf = np.array([r[1] for r in rows], dtype=bool)
    # Exact error in fs from the integer timestamp, then to float.
    own = np.array(
        [(r[2] * T_REF_FS - (r[3] << FRAC_BITS)) / (1 << FRAC_BITS) for r in rows], dtype=np.float64
    )
    theirs = np.array([r[4] for r in rows], dtype=np.float64)
    disagree = np.nonzero(np.abs(own - theirs) > 0.5)[0]
    if disagree.size:
        i = int(disagree[0])
        problems.append(
            f"{disagree.size} event errors disagree, first event {i}: {theirs[i]} against {own[i]:.3f} fs"
        )
    if np.any(ovf):
        problems.append(f"{int(ovf.sum())} events flagged overflow")
    err = own[~ovf]
    rms = float(np.sqrt(np.mean(err**2)))
    peak = float(np.max(np.abs(err)))
    mean = float(np.mean(err))
    report.append(f"events {err.size}: rms {rms:.1f} fs, peak {peak:.1f} fs, mean {mean:.1f} fs")
    channels = np.array([r[0] for r in rows])[~ovf]
    for ch in np.unique(channels):
        ch_err = err[channels == ch]
        report.append(
            f"channel {ch} events {ch_err.size}: rms {np.sqrt(np.mean(ch_err**2)):.1f} fs, "
            f"peak {np.max(np.abs(ch_err)):.1f} fs"
        )

    summary = {}
    summary_path = os.path.join(folder, "summary.txt")
    if os.path.exists(summary_path):
        with open(summary_path) as f:
            for line in f:
                key, value = line.split()
                summary[key] = float(value)
    else:
        problems.append("no summary.txt")
    for key, value in (("rms_fs", rms), ("peak_fs", peak), ("events", float(err.size))):
        if key not in summary:
            problems.append(f"summary lacks {key}")
        elif abs(summary[key] - value) > 0.5:
            problems.append(f"testbench {key} {summary[key]} against {value:.3f}")
    if rms > rms_max:
        problems.append(f"rms error {rms:.1f} fs above {rms_max} fs")
    if peak > peak_max:
        problems.append(f"peak error {peak:.1f} fs above {peak_max} fs")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("folder")
    parser.add_argument("--rms-max", type=float, default=1600.0, help="fs")
    parser.add_argument("--peak-max", type=float, default=5000.0, help="fs")
    parser.add_argument("--min-events", type=int, default=20000)
    parser.add_argument("--no-tables", action="store_true", help="events only")
    args = parser.parse_args()

    problems = []
    report = []
    if not args.no_tables:
        check_tables(args.folder, problems, report)
        if not glob.glob(os.path.join(args.folder, "cal_*.codes")):
            problems.append("no calibration codes")
    check_events(args.folder, problems, report, args.rms_max, args.peak_max, args.min_events)

    for line in report:
        print(line)
    for line in problems:
        print(f"FAIL {line}")
    print("ctdc_stats: " + ("FAIL" if problems else "PASS"))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
