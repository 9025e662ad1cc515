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
from rwb_model.channel import named_rng, noise_only, quantize, transmit  # noqa: E402
from rwb_model.construct import build_code  # noqa: E402
from rwb_model.decoder import decode  # noqa: E402
from rwb_model.encode import encode_dci  # noqa: E402
from rwb_model.escalation import all_dead, best_metric  # noqa: E402
from rwb_model.job import select_member  # noqa: E402
from rwb_model.layout import PASS  # noqa: E402
from rwb_model.osd import osd_class  # noqa: E402

# one class per level and side of the 40-bit split, at the sizes of the accuracy run
CLASSES = [(al_log2, size) for al_log2 in range(5) for size in (40, 60)]
TARGETS = (0.10, 0.01)
LOSS_LIMIT = 1.0e-3
RNTIS = 8
CHUNK = 2500
# rough Es/N0 (dB) at 1% list-8 BLER, only to place the search grid
GUESS_DB = {(0, 40): 3.1, (0, 60): 5.1, (1, 40): -0.8, (1, 60): 0.9, (2, 40): -4.25,
            (2, 60): -3.0, (3, 40): -7.3, (3, 60): -6.1, (4, 40): -10.3, (4, 60): -9.1}
SEARCH_STEP_DB = 0.25
SEARCH_BELOW = 7
SEARCH_ABOVE = 3
MAX_WIDENINGS = 3

RIGHT, WRONG, FAILED = 0, 1, 2
FULL = {"trials": 100000, "search_trials": 4000, "noise": 50000}
QUICK = {"trials": 5000, "search_trials": 1000, "noise": 2500}


def outcome(result, rnti, size, payload):
    record = select_member(result, 1, [rnti], size)
    if record.outcome != PASS:
        return FAILED, record.metric
    return (RIGHT if np.array_equal(record.payload, payload) else WRONG), record.metric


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


def search(pool, classes, trials):
    """Es/N0 of each target BLER for eight-path decoding, by class."""
    grids = {key: [round(GUESS_DB[key] + SEARCH_STEP_DB * i, 2)
                   for i in range(-SEARCH_BELOW, SEARCH_ABOVE + 1)] for key in classes}
    curves = {key: {} for key in classes}
    for widening in range(MAX_WIDENINGS + 1):
        tasks = [(*key, snr, chunk, min(CHUNK, trials - chunk * CHUNK)) for key, grid in grids.items()
                 for snr in grid if snr not in curves[key] for chunk in range(-(-trials // CHUNK))]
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
    points = {key: tuple(crossing(curves[key], target) for target in TARGETS) for key in classes}
    return points, curves


# FRAMES
def frame_chunk(task):
    """Per frame the two-path outcome, its record metric and whether every path died, and the
    eight-path outcome on the same values."""
    al_log2, size, es_n0_db, chunk, trials = task
    rng = named_rng("esc_thresholds", "frames", al_log2, size, f"{es_n0_db:.2f}", chunk)
    code = build_code(size, al_log2)
    two = np.zeros(trials, dtype=np.int8)
    metric = np.zeros(trials, dtype=np.int64)
    dead = np.zeros(trials, dtype=bool)
    eight = np.zeros(trials, dtype=np.int8)
    for trial in range(trials):
        payload = rng.integers(0, 2, size).astype(np.uint8)
        rnti = int(rng.integers(1, 1 << 16))
        llr = recover(code, quantize(transmit(encode_dci(payload, rnti, al_log2), es_n0_db, rng),
                                     es_n0_db), trial)
        result = decode(code, llr, [rnti], 1, list_size=2)
        two[trial], metric[trial] = outcome(result, rnti, size, payload)
        dead[trial] = all_dead(result)
        eight[trial] = outcome(decode(code, llr, [rnti], 1), rnti, size, payload)[0]
    return (al_log2, size), es_n0_db, chunk, (two, metric, dead, eight)


# NOISE-ONLY CANDIDATES
def noise_chunk(task):
    """Per candidate the two-path record metric with eight RNTIs, or -1 when a path lives."""
    al_log2, size, es_n0_db, chunk, trials = task
    rng = named_rng("esc_thresholds", "noise", al_log2, size, chunk)
    code = build_code(size, al_log2)
    metric = np.zeros(trials, dtype=np.int64)
    for trial in range(trials):
        rntis = [int(r) for r in rng.integers(1, 1 << 16, RNTIS)]
        llr = recover(code, quantize(noise_only(code.e_size, es_n0_db, rng), es_n0_db), trial)
        result = decode(code, llr, rntis, (1 << RNTIS) - 1, list_size=2)
        metric[trial] = best_metric(result) if all_dead(result) else -1
    return (al_log2, size), chunk, metric


def run_trials(pool, classes, points, trials, noise):
    tasks = [(*key, snr, chunk, min(CHUNK, trials - chunk * CHUNK)) for key in classes
             for snr in points[key] for chunk in range(-(-trials // CHUNK))]
    parts = {}
    for key, snr, chunk, arrays in pool.imap_unordered(frame_chunk, tasks):
        parts.setdefault((key, snr), []).append((chunk, arrays))
    frames = {}
    for (key, snr), chunks in parts.items():
        chunks.sort(key=lambda part: part[0])
        frames.setdefault(key, {})[snr] = tuple(np.concatenate([arrays[i] for _, arrays in chunks])
                                                for i in range(4))

    # noise at the gain of the 10% point, as the OSD target run takes it
    tasks = [(*key, points[key][0], chunk, min(CHUNK, noise - chunk * CHUNK)) for key in classes
             for chunk in range(-(-noise // CHUNK))]
    noise_parts = {}
    for key, chunk, metric in pool.imap_unordered(noise_chunk, tasks):
        noise_parts.setdefault(key, []).append((chunk, metric))
    noise_metrics = {key: np.concatenate([m for _, m in sorted(chunks, key=lambda part: part[0])])
                     for key, chunks in noise_parts.items()}
    return frames, noise_metrics


# THRESHOLDS
def losses(arrays, threshold):
    """Frames that eight-path decoding decodes and adaptive decoding at the threshold loses."""
    two, metric, dead, eight = arrays
    escalated = (two == FAILED) & dead & (metric <= threshold)
    return int(np.sum((eight == RIGHT) & (two != RIGHT) & ~escalated))


def smallest_threshold(arrays):
    """Smallest threshold within the loss limit, or None when frames that never escalate (a
    wrong two-path pass, or a path still alive) already exceed it."""
    two, metric, dead, eight = arrays
    at_risk = (eight == RIGHT) & (two != RIGHT)
    allowed = int(LOSS_LIMIT * np.sum(eight == RIGHT))
    fixed = int(np.sum(at_risk & ~((two == FAILED) & dead)))
    if fixed > allowed:
        return None
    spare = allowed - fixed
    metrics = np.sort(metric[at_risk & (two == FAILED) & dead])[::-1]
    return int(metrics[spare]) if spare < metrics.size else 0


def escalations(arrays, threshold):
    two, metric, dead, _ = arrays
    return int(np.sum((two == FAILED) & dead & (metric <= threshold)))


def report(points, curves, frames, noise, elapsed, processes):
    rows, missing = [], []
    for key in sorted(frames, key=lambda pair: osd_class(*pair)):
        chosen = [smallest_threshold(frames[key][snr]) for snr in points[key]]
        if None in chosen:
            missing.append(key)
            continue
        rows.append((key, chosen, max(chosen)))

    print("search: eight-path BLER by Es/N0 (dB), errors/trials")
    for key in sorted(curves, key=lambda pair: osd_class(*pair)):
        text = ", ".join(f"{snr:.2f}:{e}/{n}" for snr, (n, e) in sorted(curves[key].items()))
        print(f"  AL{1 << key[0]} A={key[1]}: {text}")
    print()
    print("per SNR: Es/N0, frames, eight-path right, two-path right / wrong / failed, failed with "
          "a path alive, smallest threshold at this SNR, losses and escalated frames at the "
          "recommended threshold, adaptive wins (two-path right, eight-path not)")
    for key, chosen, threshold in rows:
        for snr, own in zip(points[key], chosen):
            two, metric, dead, eight = frames[key][snr]
            print(f"  c{osd_class(*key)} AL{1 << key[0]} A={key[1]} {snr:6.2f} dB  {two.size:6d}  "
                  f"{int(np.sum(eight == RIGHT)):6d}  {int(np.sum(two == RIGHT))}/"
                  f"{int(np.sum(two == WRONG))}/{int(np.sum(two == FAILED))}  "
                  f"{int(np.sum((two == FAILED) & ~dead))}  {own:5d}  "
                  f"{losses(frames[key][snr], threshold)}  "
                  f"{escalations(frames[key][snr], threshold)}  "
                  f"{int(np.sum((two == RIGHT) & (eight != RIGHT)))}")
    print()
    print("recommended ESC_THRESHOLD by class, losses per eight-path successes at 10% / 1%, "
          f"noise-only candidates ({RNTIS} RNTIs) escalated")
    print("class  AL  A   Es/N0 10%   Es/N0 1%  threshold  losses 10%  losses 1%  "
          "noise escalated")
    for key, chosen, threshold in rows:
        counts = []
        for snr in points[key]:
            eight = frames[key][snr][3]
            counts.append(f"{losses(frames[key][snr], threshold)}/{int(np.sum(eight == RIGHT))}")
        escalated = noise[key][(noise[key] >= 0) & (noise[key] <= threshold)].size
        print(f"{osd_class(*key):5d}  {1 << key[0]:<3d} {key[1]:<3d} {points[key][0]:9.2f}  "
              f"{points[key][1]:9.2f}  {threshold:9d}  {counts[0]:>10s}  {counts[1]:>9s}  "
              f"{escalated}/{noise[key].size} = {escalated / noise[key].size:.4f}")
    print(f"run time {elapsed:.0f} s on {processes} processes")
    for key in missing:
        print(f"no threshold meets the limit for AL{1 << key[0]} A={key[1]}")
    return not missing


def main():
    parser = argparse.ArgumentParser(description="Escalation thresholds of adaptive decoding.")
    parser.add_argument("--full", action="store_true",
                        help=f"{FULL['trials']} frames per SNR and class, {FULL['search_trials']} "
                             f"per search point, {FULL['noise']} noise-only candidates per class")
    parser.add_argument("--trials", type=int, help="frames per SNR and class")
    parser.add_argument("--search-trials", type=int, help="frames per search point")
    parser.add_argument("--noise", type=int, help="noise-only candidates per class")
    parser.add_argument("--levels", type=int, nargs="+", default=range(5), help="al_log2 values")
    parser.add_argument("--processes", type=int, default=3)
    parser.add_argument("--save", help="keep the trial data in this file")
    parser.add_argument("--load", help="report from trial data saved by an earlier run")
    args = parser.parse_args()
    for name, value in (FULL if args.full else QUICK).items():
        if getattr(args, name) is None:
            setattr(args, name, value)

    start = time.time()
    if args.load:
        with open(args.load, "rb") as handle:
            points, curves, frames, noise, elapsed, counts = pickle.load(handle)
        args.trials, args.search_trials, args.noise = counts
    else:
        classes = [key for key in CLASSES if key[0] in args.levels]
        with multiprocessing.Pool(args.processes) as pool:
            points, curves = search(pool, classes, args.search_trials)
            unplaced = [key for key in classes if None in points[key]]
            if unplaced:
                for key in unplaced:
                    print(f"AL{1 << key[0]} A={key[1]}: the search did not bracket "
                          f"{TARGETS} BLER: {sorted(curves[key].items())}")
                sys.exit(1)
            frames, noise = run_trials(pool, classes, points, args.trials, args.noise)
        elapsed = time.time() - start
        if args.save:
            os.makedirs(os.path.dirname(os.path.abspath(args.save)), exist_ok=True)
            with open(args.save, "wb") as handle:
                pickle.dump((points, curves, frames, noise, elapsed,
                             (args.trials, args.search_trials, args.noise)), handle)
    print(f"seeds named esc_thresholds/search/AL/A/ES_N0/CHUNK, esc_thresholds/frames/AL/A/ES_N0/"
          f"CHUNK and esc_thresholds/noise/AL/A/CHUNK, {CHUNK} trials per chunk, "
          f"{args.trials} frames per SNR, {args.search_trials} per search point, "
          f"{args.noise} noise-only candidates per class")
    if not report(points, curves, frames, noise, elapsed, args.processes):
        sys.exit(1)


if __name__ == "__main__":
    main()
