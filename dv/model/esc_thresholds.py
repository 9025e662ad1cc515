#!/usr/bin/env python3
import argparse
import multiprocessing
import os
import pickle
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from osd_targets import recover  # noqa: E402
from rwb_model.channel import SOFT_RMS, named_rng, noise_only, quantize, transmit  # noqa: E402
from rwb_model.construct import build_code  # noqa: E402
from rwb_model.decoder import decode  # noqa: E402
from rwb_model.encode import encode_dci  # noqa: E402
from rwb_model.escalation import ESC_THRESHOLD_RESET, all_dead, best_metric  # noqa: E402
from rwb_model.job import select_member  # noqa: E402
from rwb_model.layout import PASS  # noqa: E402
from rwb_model.osd import osd_class  # noqa: E402
from rwb_model.rate_recovery import soft_sum  # noqa: E402

# Each class is measured at its smallest size and at the size of the accuracy run, because one
# class holds codes of very different rates.
CLASS_SIZES = ((12, 40), (41, 60))
LEVELS = tuple(range(5))
SIZES = tuple(size for pair in CLASS_SIZES for size in pair)
# soft-value RMS as a multiple of the nominal
SCALES = (1, 2)
TARGETS = (0.10, 0.01)
LOSS_LIMIT = 1.0e-3
RNTIS = 8
CHUNK = 2500
# rough Es/N0 (dB) at 1% list-8 BLER, only to place the search grid
GUESS_DB = {(0, 12): -0.45, (0, 40): 3.1, (0, 41): 3.3, (0, 60): 5.1,
            (1, 12): -3.75, (1, 40): -0.8, (1, 41): -0.7, (1, 60): 0.9,
            (2, 12): -7.0, (2, 40): -4.25, (2, 41): -4.25, (2, 60): -3.0,
            (3, 12): -9.9, (3, 40): -7.3, (3, 41): -7.2, (3, 60): -6.1,
            (4, 12): -12.7, (4, 40): -10.3, (4, 41): -10.4, (4, 60): -9.1}
SEARCH_STEP_DB = 0.25
SEARCH_BELOW = 7
SEARCH_ABOVE = 3
MAX_WIDENINGS = 3

RIGHT, WRONG, FAILED = 0, 1, 2
FULL = {"trials": 100000, "search_trials": 4000, "noise": 50000}
QUICK = {"trials": 5000, "search_trials": 1000, "noise": 2500}


def class_keys(levels, sizes=SIZES):
    return [(al_log2, size) for al_log2 in levels for size in SIZES if size in sizes]


def key_class(key):
    return osd_class(*key)


def outcome(result, rnti, size, payload):
    record = select_member(result, 1, [rnti], size)
    if record.outcome != PASS:
        return FAILED, record.metric
    return (RIGHT if np.array_equal(record.payload, payload) else WRONG), record.metric


def chunks(trials):
    return [(chunk, min(CHUNK, trials - chunk * CHUNK)) for chunk in range(-(-trials // CHUNK))]


def gather(parts, count):
    """Arrays of each key joined in chunk order from (key, chunk, arrays) parts."""
    joined = {}
    for key, chunk, arrays in parts:
        joined.setdefault(key, []).append((chunk, arrays))
    ordered = {key: [arrays for _, arrays in sorted(items, key=lambda item: item[0])]
               for key, items in joined.items()}
    return {key: tuple(np.concatenate([arrays[i] for arrays in parts]) for i in range(count))
            for key, parts in ordered.items()}


# SEARCH
def search_chunk(task):
    al_log2, size, es_n0_db, chunk, trials = task
    rng = named_rng("esc_thresholds", "search", al_log2, size, f"{es_n0_db:.2f}", chunk)
    code = build_code(size, al_log2)
    errors = 0
    for trial in range(trials):
        payload = rng.integers(0, 2, size).astype(np.uint8)
        rnti = int(rng.integers(1, 1 << 16))
        llr = recover(code, quantize(transmit(encode_dci(payload, rnti, al_log2), es_n0_db, rng),
                                     es_n0_db), trial)
        errors += int(outcome(decode(code, llr, [rnti], 1), rnti, size, payload)[0] != RIGHT)
    return (al_log2, size), es_n0_db, trials, errors


def crossing(curve, target):
    """Es/N0 where the BLER falls through the target, interpolated in log BLER."""
    points = sorted(curve.items())
    for (low_db, (low_trials, low_errors)), (high_db, (high_trials, high_errors)) in \
            zip(points, points[1:]):
        low, high = low_errors / low_trials, high_errors / high_trials
        if low >= target > high:
            if high == 0:
                return high_db
            fraction = np.log(low / target) / np.log(low / high)
            return round(low_db + fraction * (high_db - low_db), 2)
    return None


def search(pool, keys, trials):
    """Es/N0 of each target BLER for eight-path decoding at the nominal scale, by code."""
    grids = {key: [round(GUESS_DB[key] + SEARCH_STEP_DB * i, 2)
                   for i in range(-SEARCH_BELOW, SEARCH_ABOVE + 1)] for key in keys}
    curves = {key: {} for key in keys}
    for widening in range(MAX_WIDENINGS + 1):
        tasks = [(*key, snr, chunk, count) for key, grid in grids.items()
                 for snr in grid if snr not in curves[key] for chunk, count in chunks(trials)]
        for key, snr, count, errors in pool.imap_unordered(search_chunk, tasks):
            done = curves[key].setdefault(snr, [0, 0])
            done[0] += count
            done[1] += errors
        grown = False
        for key, grid in grids.items():
            ordered = sorted(curves[key])
            first, last = curves[key][ordered[0]], curves[key][ordered[-1]]
            if first[1] / first[0] < max(TARGETS):
                grid[:0] = [round(ordered[0] - SEARCH_STEP_DB * (i + 1), 2) for i in range(3)][::-1]
                grown = True
            elif last[1] / last[0] >= min(TARGETS):
                grid.extend(round(ordered[-1] + SEARCH_STEP_DB * (i + 1), 2) for i in range(3))
                grown = True
        if not grown or widening == MAX_WIDENINGS:
            break
    points = {key: tuple(crossing(curves[key], target) for target in TARGETS) for key in keys}
    return points, curves


def placed_points(pool, keys, trials):
    """The search's points, or an exit naming every code whose targets it did not bracket."""
    points, curves = search(pool, keys, trials)
    unplaced = [key for key in keys if None in points[key]]
    for key in unplaced:
        print(f"AL{1 << key[0]} A={key[1]}: the search did not bracket {TARGETS} BLER: "
              f"{sorted(curves[key].items())}")
    if unplaced:
        sys.exit(1)
    return points, curves


def print_search(curves):
    print("search: eight-path BLER by Es/N0 (dB) at the nominal scale, errors/trials")
    for key in sorted(curves, key=lambda pair: (key_class(pair), pair[1])):
        text = ", ".join(f"{snr:.2f}:{e}/{n}" for snr, (n, e) in sorted(curves[key].items()))
        print(f"  AL{1 << key[0]} A={key[1]}: {text}")
    print()


# FRAMES
def frame_values(al_log2, size, es_n0_db, scale, chunk, trials):
    """Payload, RNTI, soft values and channel LLRs of each frame of a chunk. Both scales take
    the same received values, so a frame differs between them by its quantization only."""
    rng = named_rng("esc_thresholds", "frames", al_log2, size, f"{es_n0_db:.2f}", chunk)
    code = build_code(size, al_log2)
    for trial in range(trials):
        payload = rng.integers(0, 2, size).astype(np.uint8)
        rnti = int(rng.integers(1, 1 << 16))
        soft = quantize(transmit(encode_dci(payload, rnti, al_log2), es_n0_db, rng), es_n0_db,
                        SOFT_RMS * scale)
        yield code, payload, rnti, soft, recover(code, soft, trial)


def frame_chunk(task):
    """Per frame the two-path outcome, its record metric and whether every path died, the
    eight-path outcome on the same values, and the eight-path decode's final offset and S."""
    al_log2, size, es_n0_db, scale, chunk, trials = task
    two = np.zeros(trials, dtype=np.int8)
    metric = np.zeros(trials, dtype=np.int64)
    dead = np.zeros(trials, dtype=bool)
    eight = np.zeros(trials, dtype=np.int8)
    offset = np.zeros(trials, dtype=np.int64)
    total = np.zeros(trials, dtype=np.int64)
    frames = frame_values(al_log2, size, es_n0_db, scale, chunk, trials)
    for trial, (code, payload, rnti, soft, llr) in enumerate(frames):
        result = decode(code, llr, [rnti], 1, list_size=2)
        two[trial], metric[trial] = outcome(result, rnti, size, payload)
        dead[trial] = all_dead(result)
        result = decode(code, llr, [rnti], 1)
        eight[trial] = outcome(result, rnti, size, payload)[0]
        offset[trial] = int(result.offset)
        total[trial] = soft_sum(soft)
    return (al_log2, size, scale, es_n0_db), chunk, (two, metric, dead, eight, offset, total)


def run_frames(pool, keys, points, scales, trials):
    """Frame arrays by (al_log2, size, scale) and Es/N0."""
    tasks = [(*key, snr, scale, chunk, count) for key in keys for scale in scales
             for snr in points[key] for chunk, count in chunks(trials)]
    frames = {}
    for (al_log2, size, scale, snr), arrays in gather(pool.imap_unordered(frame_chunk, tasks),
                                                      6).items():
        frames.setdefault((al_log2, size, scale), {})[snr] = arrays
    return frames


# NOISE-ONLY CANDIDATES
def noise_chunk(task):
    """Per candidate the two-path record metric with eight RNTIs, or -1 when a path lives."""
    al_log2, size, es_n0_db, scale, chunk, trials = task
    rng = named_rng("esc_thresholds", "noise", al_log2, size, chunk)
    code = build_code(size, al_log2)
    metric = np.zeros(trials, dtype=np.int64)
    for trial in range(trials):
        rntis = [int(r) for r in rng.integers(1, 1 << 16, RNTIS)]
        llr = recover(code, quantize(noise_only(code.e_size, es_n0_db, rng), es_n0_db,
                                     SOFT_RMS * scale), trial)
        result = decode(code, llr, rntis, (1 << RNTIS) - 1, list_size=2)
        metric[trial] = best_metric(result) if all_dead(result) else -1
    return (al_log2, size, scale), chunk, (metric,)


def run_noise(pool, keys, points, scales, noise):
    # noise at the gain of the 10% point, as the OSD target run takes it
    tasks = [(*key, points[key][0], scale, chunk, count) for key in keys for scale in scales
             for chunk, count in chunks(noise)]
    return {key: arrays[0] for key, arrays in
            gather(pool.imap_unordered(noise_chunk, tasks), 1).items()}


# THRESHOLDS
def losses(arrays, threshold):
    """Frames that eight-path decoding decodes and adaptive decoding at the threshold loses."""
    two, metric, dead, eight = arrays[:4]
    escalated = (two == FAILED) & dead & (metric <= threshold)
    return int(np.sum((eight == RIGHT) & (two != RIGHT) & ~escalated))


def smallest_threshold(arrays):
    """Smallest threshold within the loss limit, or None when frames that never escalate (a
    wrong two-path pass, or a path still alive) already exceed it."""
    two, metric, dead, eight = arrays[:4]
    at_risk = (eight == RIGHT) & (two != RIGHT)
    allowed = int(LOSS_LIMIT * np.sum(eight == RIGHT))
    fixed = int(np.sum(at_risk & ~((two == FAILED) & dead)))
    if fixed > allowed:
        return None
    spare = allowed - fixed
    metrics = np.sort(metric[at_risk & (two == FAILED) & dead])[::-1]
    return int(metrics[spare]) if spare < metrics.size else 0


def escalations(arrays, threshold):
    two, metric, dead = arrays[:3]
    return int(np.sum((two == FAILED) & dead & (metric <= threshold)))


def largest(chosen, c, scales):
    """Largest smallest threshold of class c over the conditions at the given scales, with the
    condition and SNR that set it, or None when the class has none."""
    setting = [(own, condition, snr) for (condition, snr), own in chosen.items()
               if key_class(condition[:2]) == c and condition[2] in scales and own is not None]
    return max(setting, key=lambda item: item[0]) if setting else None


def report(points, curves, frames, noise, elapsed, processes):
    """Per class the largest of the smallest thresholds over its sizes, scales and SNRs."""
    print_search(curves)
    chosen, missing = {}, []
    for condition in sorted(frames):
        key = condition[:2]
        for snr in points[key]:
            own = smallest_threshold(frames[condition][snr])
            if own is None:
                missing.append((condition, snr))
            chosen[(condition, snr)] = own
    classes = sorted({key_class(condition[:2]) for condition in frames})
    scales = sorted({condition[2] for condition in frames})
    recommended = {c: largest(chosen, c, scales)[0] for c in classes}

    print("per size, scale and SNR: frames, eight-path right, two-path right / wrong / failed, "
          "failed with a path alive, smallest threshold here, then losses and escalated frames "
          "at the recommended threshold of every scale and at the reset value, and adaptive wins "
          "(two-path right, eight-path not)")
    for condition in sorted(frames, key=lambda item: (key_class(item[:2]), item[1], item[2])):
        al_log2, size, scale = condition
        c = key_class(condition[:2])
        for snr, target in zip(points[condition[:2]], TARGETS):
            arrays = frames[condition][snr]
            two, _, dead, eight = arrays[:4]
            own = chosen[(condition, snr)]
            print(f"  c{c} AL{1 << al_log2} A={size} x{scale} {target:.0%} {snr:6.2f} dB  "
                  f"{two.size:6d}  {int(np.sum(eight == RIGHT)):6d}  "
                  f"{int(np.sum(two == RIGHT))}/{int(np.sum(two == WRONG))}/"
                  f"{int(np.sum(two == FAILED))}  {int(np.sum((two == FAILED) & ~dead))}  "
                  f"{'none' if own is None else own:>5}  "
                  f"{losses(arrays, recommended[c])} {escalations(arrays, recommended[c])}  "
                  f"{losses(arrays, ESC_THRESHOLD_RESET[c])} "
                  f"{escalations(arrays, ESC_THRESHOLD_RESET[c])}  "
                  f"{int(np.sum((two == RIGHT) & (eight != RIGHT)))}")
    print()

    print("recommended ESC_THRESHOLD by class, the largest smallest threshold over the class's "
          "conditions at each scale alone and over every scale, with the condition that sets it "
          "and its excess over the reset value")
    for c in classes:
        text = []
        for group in [[scale] for scale in scales] + ([scales] if len(scales) > 1 else []):
            found = largest(chosen, c, group)
            if found is None:
                continue
            own, condition, snr = found
            excess = max(0, own - ESC_THRESHOLD_RESET[c])
            text.append(f"x{'/'.join(str(g) for g in group)}: {own:5d} (A={condition[1]} "
                        f"x{condition[2]} {snr:.2f} dB, excess {excess})")
        print(f"  class {c} AL{1 << (c // 2)} reset {ESC_THRESHOLD_RESET[c]:5d}  "
              + "  ".join(text))
    print()
    print(f"noise-only candidates ({RNTIS} RNTIs, 10% point gain) that escalate at the "
          "recommended threshold of every scale and at the reset value")
    for key in sorted(noise, key=lambda item: (key_class(item[:2]), item[1], item[2])):
        c = key_class(key[:2])
        metric = noise[key]
        counts = [metric[(metric >= 0) & (metric <= t)].size
                  for t in (recommended[c], ESC_THRESHOLD_RESET[c])]
        print(f"  c{c} AL{1 << key[0]} A={key[1]} x{key[2]}  {counts[0]}/{metric.size}  "
              f"{counts[1]}/{metric.size}  median metric {int(np.median(metric))}")
    print(f"run time {elapsed:.0f} s on {processes} processes")
    for condition, snr in missing:
        print(f"no threshold meets the limit for AL{1 << condition[0]} A={condition[1]} "
              f"x{condition[2]} at {snr:.2f} dB")
    return not missing


def run_arguments(parser, full, quick, processes):
    """Options shared by the escalation and rejection threshold runs. Counts left unset take the
    full or quick values."""
    parser.add_argument("--full", action="store_true",
                        help=f"{full['trials']} frames per SNR, size and scale, "
                             f"{full['search_trials']} per search point, {full['noise']} "
                             "noise-only candidates per size and scale")
    parser.add_argument("--trials", type=int, help="frames per SNR, size and scale")
    parser.add_argument("--search-trials", type=int, help="frames per search point")
    parser.add_argument("--noise", type=int, help="noise-only candidates per size and scale")
    parser.add_argument("--levels", type=int, nargs="+", default=LEVELS, help="al_log2 values")
    parser.add_argument("--sizes", type=int, nargs="+", default=SIZES, choices=SIZES)
    parser.add_argument("--scales", type=int, nargs="+", default=SCALES, choices=SCALES,
                        help="soft-value RMS as a multiple of the nominal")
    parser.add_argument("--processes", type=int, default=processes)
    parser.add_argument("--save", help="keep the trial data in this file")
    parser.add_argument("--load", help="report from trial data saved by an earlier run")
    args = parser.parse_args()
    for name, value in (full if args.full else quick).items():
        if getattr(args, name) is None:
            setattr(args, name, value)
    return args


def main():
    parser = argparse.ArgumentParser(description="Escalation thresholds of adaptive decoding.")
    args = run_arguments(parser, FULL, QUICK, 3)

    start = time.time()
    if args.load:
        with open(args.load, "rb") as handle:
            points, curves, frames, noise, elapsed, counts = pickle.load(handle)
        args.trials, args.search_trials, args.noise = counts
    else:
        keys = class_keys(args.levels, args.sizes)
        with multiprocessing.Pool(args.processes) as pool:
            points, curves = placed_points(pool, keys, args.search_trials)
            frames = run_frames(pool, keys, points, args.scales, args.trials)
            noise = run_noise(pool, keys, points, args.scales, args.noise)
        elapsed = time.time() - start
        if args.save:
            os.makedirs(os.path.dirname(os.path.abspath(args.save)), exist_ok=True)
            with open(args.save, "wb") as handle:
                pickle.dump((points, curves, frames, noise, elapsed,
                             (args.trials, args.search_trials, args.noise)), handle)
    print(f"seeds named esc_thresholds/search/AL/A/ES_N0/CHUNK, esc_thresholds/frames/AL/A/ES_N0/"
          f"CHUNK and esc_thresholds/noise/AL/A/CHUNK, {CHUNK} trials per chunk, "
          f"{args.trials} frames per SNR, size and scale, {args.search_trials} per search point, "
          f"{args.noise} noise-only candidates per size and scale")
    if not report(points, curves, frames, noise, elapsed, args.processes):
        sys.exit(1)


if __name__ == "__main__":
    main()
