#!/usr/bin/env python3
import argparse
import multiprocessing
import os
import pickle
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from esc_thresholds import (CHUNK, LOSS_LIMIT, RIGHT, RNTIS, SCALES, TARGETS, FAILED,  # noqa: E402
                            chunks, crossing, frame_values, gather, outcome)
from osd_targets import recover  # noqa: E402
from rwb_model.channel import SOFT_RMS, named_rng, noise_only, quantize, transmit  # noqa: E402
from rwb_model.construct import build_code  # noqa: E402
from rwb_model.decoder import decode  # noqa: E402
from rwb_model.encode import encode_dci  # noqa: E402
from rwb_model.escalation import ESC_THRESHOLD_RESET, all_dead  # noqa: E402
from rwb_model.fast_decoder import code_program_arrays  # noqa: E402
from rwb_model.osd import osd_class  # noqa: E402
from rwb_model.rate_recovery import soft_sum  # noqa: E402
from rwb_model.rejection import (REJECT_BANDS, REJECT_BASE_OFF, REJECT_BASE_SHIFT,  # noqa: E402
                                 REJECT_CLASSES, REJECT_SLOPE_FRACTION, REJECT_THRESHOLD_BITS,
                                 REJECT_THRESHOLD_RESET_VALUES, exempt, first_rejection,
                                 frozen_counts, frozen_totals, reject_class, threshold_pair,
                                 threshold_value)

MODES = ("plain", "adaptive")
LEVELS = tuple(range(5))
# SLOPE grid, 0 and then about 12% apart up to all ones
SLOPES = tuple(sorted({0} | {int(round(16 * 1.125 ** i)) for i in range(71)} | {65535}))
# Es/N0 (dB) of the coarse scan that brackets each code's targets
SCAN_DB = tuple(float(x) for x in np.arange(-16.0, 16.01, 1.0))
FINE_STEP_DB = 0.25
FINE_SPAN = 4
CHECKED = 200
FULL = {"trials": 20000, "search_trials": 1000, "scan_trials": 300, "noise": 4000}
QUICK = {"trials": 2000, "search_trials": 400, "scan_trials": 150, "noise": 500}


def class_sizes(al_log2, band):
    """Smallest and largest A' of the band that the level carries (K = A' + 24 <= E), or None."""
    low, high = REJECT_BANDS[band]
    high = min(high, (108 << al_log2) - 24)
    return None if high < low else (low, high)


def measured_keys(levels):
    keys = []
    for al_log2 in levels:
        for band in range(len(REJECT_BANDS)):
            sizes = class_sizes(al_log2, band)
            if sizes is not None:
                keys += [(al_log2, size) for size in sorted(set(sizes))]
    return keys


def key_class(key):
    return reject_class(*key)


# SNR POINTS
def search_chunk(task):
    stage, al_log2, size, es_n0_db, chunk, trials = task
    rng = named_rng("reject_thresholds", stage, al_log2, size, f"{es_n0_db:.2f}", chunk)
    code = build_code(size, al_log2)
    errors = 0
    for trial in range(trials):
        payload = rng.integers(0, 2, size).astype(np.uint8)
        rnti = int(rng.integers(1, 1 << 16))
        llr = recover(code, quantize(transmit(encode_dci(payload, rnti, al_log2), es_n0_db, rng),
                                     es_n0_db), trial)
        errors += int(outcome(decode(code, llr, [rnti], 1), rnti, size, payload)[0] != RIGHT)
    return (al_log2, size), es_n0_db, trials, errors


def run_curve(pool, stage, grids, trials, curves):
    tasks = [(stage, *key, snr, chunk, count) for key, grid in grids.items() for snr in grid
             for chunk, count in chunks(trials)]
    for key, snr, count, errors in pool.imap_unordered(search_chunk, tasks):
        done = curves[key].setdefault(snr, [0, 0])
        done[0] += count
        done[1] += errors


def search(pool, keys, scan_trials, search_trials):
    """Es/N0 of list-8's 10% and 1% BLER at the nominal scale: a coarse scan, then a finer grid
    around each coarse crossing on new seeds."""
    coarse = {key: {} for key in keys}
    run_curve(pool, "scan", {key: SCAN_DB for key in keys}, scan_trials, coarse)
    grids, unplaced = {}, []
    for key in keys:
        grid = set()
        for target in TARGETS:
            rough = crossing(coarse[key], target)
            if rough is None:
                unplaced.append(key)
                continue
            grid |= {round(rough + FINE_STEP_DB * i, 2) for i in range(-FINE_SPAN, FINE_SPAN + 1)}
        grids[key] = sorted(grid)
    if unplaced:
        for key in sorted(set(unplaced)):
            print(f"AL{1 << key[0]} A={key[1]}: the scan did not bracket {TARGETS} BLER: "
                  f"{sorted(coarse[key].items())}")
        sys.exit(1)
    fine = {key: {} for key in keys}
    run_curve(pool, "search", grids, search_trials, fine)
    points = {}
    for key in keys:
        found = []
        for target in TARGETS:
            snr = crossing(fine[key], target)
            found.append(snr if snr is not None else crossing(coarse[key], target))
        points[key] = tuple(found)
    return points, fine


# FRAMES
def frame_chunk(task):
    """Per frame the two-path outcome, metric and all-dead flag, the eight-path outcome, S and the
    eight-path offset at every node end (the last value repeated past an early end)."""
    al_log2, size, es_n0_db, scale, chunk, trials = task
    nodes = int(code_program_arrays(build_code(size, al_log2))[0].size)
    two = np.zeros(trials, dtype=np.int8)
    metric = np.zeros(trials, dtype=np.int64)
    dead = np.zeros(trials, dtype=bool)
    eight = np.zeros(trials, dtype=np.int8)
    total = np.zeros(trials, dtype=np.int64)
    offsets = np.zeros((trials, nodes), dtype=np.int32)
    frames = frame_values(al_log2, size, es_n0_db, scale, chunk, trials)
    for trial, (code, payload, rnti, soft, llr) in enumerate(frames):
        result = decode(code, llr, [rnti], 1, list_size=2)
        two[trial], metric[trial] = outcome(result, rnti, size, payload)
        dead[trial] = all_dead(result)
        result = decode(code, llr, [rnti], 1)
        eight[trial] = outcome(result, rnti, size, payload)[0]
        total[trial] = soft_sum(soft)
        offsets[trial, :result.offsets.size] = result.offsets
        offsets[trial, result.offsets.size:] = result.offsets[-1]
    return (al_log2, size, scale, es_n0_db), chunk, (two, metric, dead, eight, total, offsets)


def exposed(arrays, mode, key):
    """Frames whose eight-path decode a job of the mode makes. In adaptive mode only the frames
    that escalate at the reset ESC_THRESHOLD are decoded with eight paths."""
    two, metric, dead = arrays[:3]
    if mode == "plain":
        return np.ones(two.size, dtype=bool)
    return (two == FAILED) & dead & (metric <= ESC_THRESHOLD_RESET[osd_class(*key)])


def needed_base(offsets, total, frozen, slope):
    """Per frame the smallest BASE that keeps it at the SLOPE, REJECT_BASE_OFF when none below
    it does. A node end keeps the frame when offset * 2**22 <= S * (BASE * 2**6 + SLOPE * F_j)."""
    total = total[:, None]
    excess = (offsets.astype(np.int64) << REJECT_SLOPE_FRACTION) - total * slope * frozen[None, :]
    step = np.maximum(total, 1) << REJECT_BASE_SHIFT
    need = np.max(-(-excess // step), axis=1)
    need = np.maximum(need, 0)
    need[(total[:, 0] == 0) & (offsets.max(axis=1) > 0)] = REJECT_BASE_OFF
    return np.minimum(need, REJECT_BASE_OFF)


def smallest_base(arrays, mode, key, frozen, slope):
    """Smallest BASE at the SLOPE that loses at most LOSS_LIMIT of the frames that eight-path
    decoding decodes."""
    eight, total, offsets = arrays[3:6]
    right = eight == RIGHT
    allowed = int(LOSS_LIMIT * np.sum(right))
    chosen = right & exposed(arrays, mode, key)
    need = np.sort(needed_base(offsets[chosen], total[chosen], frozen, slope))[::-1]
    return int(need[allowed]) if allowed < need.size else 0


def lost(arrays, mode, key, frozen, base, slope):
    eight, total, offsets = arrays[3:6]
    chosen = (eight == RIGHT) & exposed(arrays, mode, key)
    return int(np.sum(needed_base(offsets[chosen], total[chosen], frozen, slope) > base))


# NOISE-ONLY CANDIDATES
def noise_chunk(task):
    """Per candidate with eight RNTIs: S and the offset at every node end of its eight-path decode
    without the test, and the node at which it stops."""
    al_log2, size, es_n0_db, scale, chunk, trials = task
    rng = named_rng("reject_thresholds", "noise", al_log2, size, chunk)
    code = build_code(size, al_log2)
    nodes = int(code_program_arrays(code)[0].size)
    mask = (1 << RNTIS) - 1
    total = np.zeros(trials, dtype=np.int64)
    stop = np.zeros(trials, dtype=np.int64)
    offsets = np.zeros((trials, nodes), dtype=np.int32)
    for trial in range(trials):
        rntis = [int(r) for r in rng.integers(1, 1 << 16, RNTIS)]
        soft = quantize(noise_only(code.e_size, es_n0_db, rng), es_n0_db, SOFT_RMS * scale)
        result = decode(code, recover(code, soft, trial), rntis, mask)
        total[trial] = soft_sum(soft)
        stop[trial] = result.offsets.size - 1
        offsets[trial, :result.offsets.size] = result.offsets
        offsets[trial, result.offsets.size:] = result.offsets[-1]
    return (al_log2, size, scale), chunk, (total, stop, offsets)


def node_ends(key):
    """Position after each node's last position, and N."""
    code = build_code(key[1], key[0])
    _, sizes, firsts = code_program_arrays(code)
    return firsts + (1 << sizes), code.n_size


def noise_stops(noise, key, base, slope):
    """Per noise-only candidate, the node at which the pair rejects it (or -1) and the position at
    which its decode stops, its node's end."""
    total, stop, offsets = noise
    frozen = frozen_totals(build_code(key[1], key[0]))
    ends, _ = node_ends(key)
    if base == REJECT_BASE_OFF:
        rejected = np.full(total.size, -1)
    else:
        limit = total[:, None] * ((base << REJECT_BASE_SHIFT) + slope * frozen[None, :])
        over = (offsets.astype(np.int64) << REJECT_SLOPE_FRACTION) > limit
        over &= np.arange(frozen.size)[None, :] <= stop[:, None]
        rejected = np.where(over.any(axis=1), over.argmax(axis=1), -1)
    return rejected, ends[np.where(rejected >= 0, rejected, stop)]


def noise_figures(noise, key, base, slope):
    """Rejected, rejected before position N/2, mean stop position over N."""
    rejected, position = noise_stops(noise, key, base, slope)
    _, n_size = node_ends(key)
    early = (rejected >= 0) & (2 * position <= n_size)
    return float(np.mean(rejected >= 0)), float(np.mean(early)), float(np.mean(position)) / n_size


# SEARCH BY CLASS
def class_search(frames, noise, c):
    """Per SLOPE of the grid the smallest BASE over the class's conditions, and the pair whose
    noise-only candidates stop earliest on average."""
    conditions = [(condition, snr) for condition in frames if key_class(condition[:2]) == c
                  for snr in frames[condition]]
    noise_keys = [key for key in noise if key_class(key[:2]) == c]
    rows = []
    for slope in SLOPES:
        base = 0
        for condition, snr in conditions:
            key = condition[:2]
            frozen = frozen_totals(build_code(key[1], key[0]))
            for mode in MODES:
                base = max(base, smallest_base(frames[condition][snr], mode, key, frozen, slope))
        stop = np.mean([noise_figures(noise[key], key[:2], base, slope)[2] for key in noise_keys])
        rows.append((float(stop), base, slope))
    usable = [row for row in rows if row[1] < REJECT_BASE_OFF]
    best = min(usable, key=lambda row: (row[0], row[2])) if usable else (1.0, REJECT_BASE_OFF, 0)
    return best[1], best[2], rows


# CHECK AGAINST THE DECODER'S OWN TEST
def check_chunk(task):
    """Replays the first frames and noise-only candidates of a code and counts those whose
    rejection by the decoder's test differs from the node that their trajectory gives."""
    al_log2, size, es_n0_db, scale, trials, pair = task
    base, slope = pair
    mismatches = 0
    for code, payload, rnti, soft, llr in frame_values(al_log2, size, es_n0_db, scale, 0, trials):
        plain = decode(code, llr, [rnti], 1)
        total = soft_sum(soft)
        tested = decode(code, llr, [rnti], 1, reject=(pair, total))
        expected = first_rejection(plain.offsets, plain.frozen, total, base, slope)
        mismatches += int(tested.reject_node != expected)
    return mismatches


# REPORT
def report(points, curves, frames, noise, pairs, elapsed, processes, counts):
    print("search: eight-path BLER by Es/N0 (dB) at the nominal scale, errors/trials")
    for key in sorted(curves, key=lambda k: (key_class(k), k[1])):
        text = ", ".join(f"{snr:.2f}:{e}/{n}" for snr, (n, e) in sorted(curves[key].items()))
        print(f"  AL{1 << key[0]} A={key[1]}: 10% {points[key][0]:.2f} dB, 1% {points[key][1]:.2f} dB;"
              f" {text}")
    print()

    print("per condition: class, code, scale, target BLER and its Es/N0, frames, eight-path right, "
          "frames exposed in adaptive mode, frames lost at the chosen pair without and with adaptive")
    for condition in sorted(frames, key=lambda item: (key_class(item[:2]), item[1], item[2])):
        key = condition[:2]
        c = key_class(key)
        base, slope = pairs[c][:2]
        frozen = frozen_totals(build_code(key[1], key[0]))
        for snr, target in zip(points[key], TARGETS):
            arrays = frames[condition][snr]
            right = arrays[3] == RIGHT
            escalated = int(np.sum(right & exposed(arrays, "adaptive", key)))
            print(f"  r{c:<2d} AL{1 << key[0]:<2d} A={key[1]:<3d} x{condition[2]} {target:.0%} "
                  f"{snr:6.2f} dB  {right.size:6d} {int(right.sum()):6d} {escalated:6d}  "
                  f"{lost(arrays, 'plain', key, frozen, base, slope)}/"
                  f"{lost(arrays, 'adaptive', key, frozen, base, slope)}")
    print()

    print("per class: the chosen (BASE, SLOPE), and per measured size and scale the counted frozen "
          "positions, exempt, the noise-only candidates rejected, rejected before position N/2, "
          "and their mean stop position over N; then the same at release 1.2's reset value")
    missed = []
    for c in sorted(pairs):
        base, slope, rows = pairs[c]
        old = threshold_pair(REJECT_THRESHOLD_RESET_VALUES[c])
        print(f"  class {c:2d} AL{1 << (c // 4)} A' {REJECT_BANDS[c % 4][0]}-{REJECT_BANDS[c % 4][1]}: "
              f"BASE {base} (0x{base:04X}), SLOPE {slope} (0x{slope:04X})")
        for key in sorted(k for k in noise if key_class(k[:2]) == c):
            code = build_code(key[1], key[0])
            count = int(np.sum(frozen_counts(code)))
            rejected, early, stop = noise_figures(noise[key], key[:2], base, slope)
            before = noise_figures(noise[key], key[:2], *old)
            flag = "exempt" if exempt(code) else ("" if 2 * early >= 1 else "misses the aim")
            if flag == "misses the aim":
                missed.append((c, key))
            print(f"    A={key[1]:<3d} x{key[2]}  F {count:3d} {'exempt' if exempt(code) else '':6s}"
                  f"  rejected {rejected:.3f}, before N/2 {early:.3f}, stop {stop:.3f} N"
                  f"  (reset: {before[0]:.3f}, {before[1]:.3f}, {before[2]:.3f} N)  {flag}")
        print("    grid (mean stop over N, BASE, SLOPE): " + ", ".join(
            f"{stop:.3f}/{b}/{s}" for stop, b, s in rows[::6]))
    print()
    values = [threshold_value(pairs[c][0], pairs[c][1]) for c in sorted(pairs)]
    print("REJECT_THRESHOLDS = " + " ".join(f"0x{v:08X}" for v in values))
    print("pairs: " + ", ".join(f"{c}: ({pairs[c][0]}, {pairs[c][1]})" for c in sorted(pairs)))
    for c, key in missed:
        print(f"class {c}: AL{1 << key[0]} A={key[1]} x{key[2]} misses the aim")
    trials, search_trials, scan_trials, noise_count = counts
    print(f"{trials} frames per SNR, size and scale, {scan_trials} per scan point, {search_trials} "
          f"per search point, {noise_count} noise-only candidates per size and scale")
    print(f"run time {elapsed:.0f} s on {processes} processes")


def chosen_thresholds(values, parser):
    """REJECT_THRESHOLD register values of classes 0 to 19 as given, or the model's reset values
    when none are."""
    if not values:
        values = REJECT_THRESHOLD_RESET_VALUES
    values = list(values)
    if len(values) != REJECT_CLASSES or not all(0 <= value <= REJECT_THRESHOLD_BITS for value in values):
        parser.error(f"REJECT_THRESHOLD takes {REJECT_CLASSES} register values, BASE | SLOPE << 16")
    return values


def main():
    parser = argparse.ArgumentParser(
        description="Early rejection boundaries (BASE, SLOPE) by class, on recorded trajectories.")
    parser.add_argument("--full", action="store_true",
                        help=f"{FULL['trials']} frames per SNR, size and scale, "
                             f"{FULL['scan_trials']} per scan point and {FULL['search_trials']} "
                             f"per search point, {FULL['noise']} noise-only candidates per size "
                             "and scale (under an hour on 4 processes)")
    parser.add_argument("--trials", type=int, help="frames per SNR, size and scale")
    parser.add_argument("--search-trials", type=int, help="frames per search point")
    parser.add_argument("--scan-trials", type=int, help="frames per coarse scan point")
    parser.add_argument("--noise", type=int, help="noise-only candidates per size and scale")
    parser.add_argument("--levels", type=int, nargs="+", default=LEVELS, help="al_log2 values")
    parser.add_argument("--processes", type=int, default=4)
    parser.add_argument("--save", help="keep the trial data in this file")
    parser.add_argument("--load", help="report from trial data saved by an earlier run")
    args = parser.parse_args()
    for name, value in (FULL if args.full else QUICK).items():
        if getattr(args, name) is None:
            setattr(args, name, value)

    start = time.time()
    if args.load:
        with open(args.load, "rb") as handle:
            points, curves, frames, noise, pairs, elapsed, counts = pickle.load(handle)
    else:
        counts = (args.trials, args.search_trials, args.scan_trials, args.noise)
        keys = measured_keys(args.levels)
        with multiprocessing.Pool(args.processes) as pool:
            points, curves = search(pool, keys, args.scan_trials, args.search_trials)
            tasks = [(*key, snr, scale, chunk, count) for key in keys for scale in SCALES
                     for snr in points[key] for chunk, count in chunks(args.trials)]
            frames = {}
            for (al_log2, size, scale, snr), arrays in gather(
                    pool.imap_unordered(frame_chunk, tasks), 6).items():
                frames.setdefault((al_log2, size, scale), {})[snr] = arrays
            tasks = [(*key, points[key][0], scale, chunk, count) for key in keys for scale in SCALES
                     for chunk, count in chunks(args.noise)]
            noise = gather(pool.imap_unordered(noise_chunk, tasks), 3)

            classes = sorted({key_class(key) for key in keys})
            pairs = {c: class_search(frames, noise, c) for c in classes}
            tasks = [(*key, points[key][0], scale, min(CHECKED, args.trials), pairs[key_class(key)][:2])
                     for key in keys for scale in SCALES]
            mismatches = sum(pool.imap_unordered(check_chunk, tasks))
        elapsed = time.time() - start
        if mismatches:
            print(f"error: {mismatches} replayed frames disagree with the decoder's rejection test")
            sys.exit(1)
        if args.save:
            os.makedirs(os.path.dirname(os.path.abspath(args.save)), exist_ok=True)
            with open(args.save, "wb") as handle:
                pickle.dump((points, curves, frames, noise, pairs, elapsed, counts), handle)
    print(f"seeds named reject_thresholds/scan and reject_thresholds/search/AL/A/ES_N0/CHUNK, esc_thresholds/frames/AL/A/"
          f"ES_N0/CHUNK and reject_thresholds/noise/AL/A/CHUNK, {CHUNK} trials per chunk")
    report(points, curves, frames, noise, pairs, elapsed, args.processes, counts)


if __name__ == "__main__":
    main()
