#!/usr/bin/env python3
import argparse
import multiprocessing
import os
import pickle
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from rwb_model.channel import named_rng, noise_only, quantize, transmit  # noqa: E402
from rwb_model.construct import build_code  # noqa: E402
from rwb_model.decoder import decode  # noqa: E402
from rwb_model.encode import encode_dci  # noqa: E402
from rwb_model.job import select_member  # noqa: E402
from rwb_model.layout import PASS  # noqa: E402
from rwb_model.construct import REPETITION  # noqa: E402
from rwb_model.osd import (ACCEPT_CLASSES, RESET_ACCEPT, THRESHOLD_ONE, attempt,  # noqa: E402
                           build_osd_code, osd_class)
from rwb_model.rate_recovery import recover_fixed  # noqa: E402

LEVELS = [0, 2, 4]
SIZES = [40, 56]
RNTIS = 8
TARGET_BLER = 0.10
FALSE_ALARM_LIMIT = 1.0e-4
RECOVERY_TARGET = 0.2
CHUNK = 2500
# rough Es/N0 (dB) at 10% list-8 BLER, only to place the search grid
GUESS_DB = {(0, 40): 2.0, (0, 56): 4.0, (2, 40): -5.25, (2, 56): -4.0, (4, 40): -11.25,
            (4, 56): -10.25}
# noise-only candidates are quantized with the gain of the level's 40-bit 10% point
NOISE_DB = {0: 2.0, 2: -5.25, 4: -11.25}
SEARCH_STEP_DB = 0.25
SEARCH_POINTS = 9
SEARCH_TRIALS = 1500
THRESHOLD_STEP = 128


def recover(code, soft, checked):
    """Rate recovery as the model gives it. Repetition of at most four values per position only
    saturates on its last addition, so a sum clipped once is exact there, and the first call of
    each chunk is checked against the model."""
    if code.mode != REPETITION or code.e_size > 4 * code.n_size:
        return recover_fixed(code, soft)
    sums = np.bincount(np.arange(code.e_size) % code.n_size, weights=soft,
                       minlength=code.n_size).astype(np.int64)
    llr = np.zeros(code.n_size, dtype=np.int64)
    llr[code.subblock] = np.clip(sums, -127, 127)
    if not checked:
        assert np.array_equal(llr, recover_fixed(code, soft))
    return llr


def random_rntis(rng):
    return [int(r) for r in rng.integers(1, 1 << 16, RNTIS)]


# NOISE-ONLY CANDIDATES
def noise_chunk(task):
    """Per trial: list decoding passed, total, and per RNTI the winning score and free-bit match."""
    al_log2, size, chunk, trials, es_n0_db = task
    rng = named_rng("osd_targets", "noise", al_log2, size, chunk)
    code = build_code(size, al_log2)
    osd_code = build_osd_code(size, al_log2)
    list_pass = np.zeros(trials, dtype=bool)
    totals = np.zeros(trials, dtype=np.int64)
    scores = np.zeros((trials, RNTIS), dtype=np.int64)
    crc_ok = np.zeros((trials, RNTIS), dtype=bool)
    for trial in range(trials):
        rnti = random_rntis(rng)
        llr = recover(code, quantize(noise_only(code.e_size, es_n0_db, rng), es_n0_db), trial)
        result = decode(code, llr, rnti, (1 << RNTIS) - 1)
        list_pass[trial] = bool(np.any(result.alive != 0)) and not result.early_end
        osd = attempt(osd_code, llr, rnti, (1 << RNTIS) - 1, 0, 0)
        totals[trial] = osd.total
        for outcome in osd.outcomes:
            scores[trial, outcome.rnti_index] = outcome.score
            crc_ok[trial, outcome.rnti_index] = outcome.crc_ok
    return (al_log2, size), chunk, list_pass, totals, scores, crc_ok


# FRAMES AT 10% BLER
def search_chunk(task):
    al_log2, size, es_n0_db, trials = task
    rng = named_rng("osd_targets", "search", al_log2, size, f"{es_n0_db:.2f}")
    code = build_code(size, al_log2)
    errors = 0
    for trial in range(trials):
        payload = rng.integers(0, 2, size).astype(np.uint8)
        rnti = int(rng.integers(1, 1 << 16))
        llr = recover(code, quantize(transmit(encode_dci(payload, rnti, al_log2), es_n0_db, rng),
                                     es_n0_db), trial)
        record = select_member(decode(code, llr, [rnti], 1), 1, [rnti], size)
        errors += int(record.outcome != PASS or not np.array_equal(record.payload, payload))
    return al_log2, size, es_n0_db, errors / trials


def frame_chunk(task):
    """Per frame that list decoding loses: OSD score, total, free-bit match and payload match."""
    al_log2, size, es_n0_db, chunk, trials = task
    rng = named_rng("osd_targets", "frames", al_log2, size, chunk)
    code = build_code(size, al_log2)
    osd_code = build_osd_code(size, al_log2)
    lost = []
    for trial in range(trials):
        payload = rng.integers(0, 2, size).astype(np.uint8)
        rnti = int(rng.integers(1, 1 << 16))
        llr = recover(code, quantize(transmit(encode_dci(payload, rnti, al_log2), es_n0_db, rng),
                                     es_n0_db), trial)
        record = select_member(decode(code, llr, [rnti], 1), 1, [rnti], size)
        if record.outcome == PASS and np.array_equal(record.payload, payload):
            continue
        listed_wrong = record.outcome == PASS
        (outcome,) = attempt(osd_code, llr, [rnti], 1, 0, 0).outcomes
        total = int(np.abs(llr)[osd_code.transmitted].sum())
        lost.append((outcome.score, total, outcome.crc_ok,
                     np.array_equal(outcome.payload, payload), listed_wrong))
    return al_log2, size, chunk, trials, lost


def ten_percent_point(bler_by_snr):
    """Es/N0 where the BLER crosses 10%, interpolated in log BLER."""
    points = sorted(bler_by_snr.items())
    for (low_db, low), (high_db, high) in zip(points, points[1:]):
        if low >= TARGET_BLER >= high and high > 0:
            if low == high:
                return low_db
            fraction = np.log(low / TARGET_BLER) / np.log(low / high)
            return round(low_db + fraction * (high_db - low_db), 2)
    raise RuntimeError(f"10% BLER not bracketed by {points}")


# THRESHOLD CHOICE
def false_alarms(noise, threshold, floor, rntis):
    list_pass, totals, scores, crc_ok = noise
    within = scores[:, :rntis] * THRESHOLD_ONE <= threshold * totals[:, None]
    accepted = crc_ok[:, :rntis] & within & (totals[:, None] >= floor)
    return int(np.sum(accepted.any(axis=1) & ~list_pass))


def recovered(lost, threshold, floor):
    count = 0
    for score, total, crc_ok, correct, listed_wrong in lost:
        if listed_wrong:
            continue
        if crc_ok and correct and score * THRESHOLD_ONE <= threshold * total and total >= floor:
            count += 1
    return count


def wrong_accepts(lost, threshold, floor):
    return sum(1 for score, total, crc_ok, correct, listed_wrong in lost
               if not listed_wrong and crc_ok and not correct
               and score * THRESHOLD_ONE <= threshold * total and total >= floor)


def simulate(args):
    pool = multiprocessing.Pool(min(args.processes, 4))

    # 10% points
    search = [(al, size, GUESS_DB[(al, size)] + SEARCH_STEP_DB * (i - SEARCH_POINTS // 2),
               SEARCH_TRIALS) for al in LEVELS for size in SIZES for i in range(SEARCH_POINTS)]
    curves = {}
    for al_log2, size, es_n0_db, bler in pool.imap_unordered(search_chunk, search):
        curves.setdefault((al_log2, size), {})[es_n0_db] = bler
    points = {key: ten_percent_point(curve) for key, curve in curves.items()}

    # noise and frames
    noise_tasks = [(al, size, chunk, CHUNK, NOISE_DB[al]) for al in LEVELS for size in SIZES
                   for chunk in range(-(-args.trials // CHUNK))]
    frame_tasks = [(al, size, points[(al, size)], chunk, CHUNK) for al in LEVELS
                   for size in SIZES for chunk in range(-(-args.frames // CHUNK))]
    noise_parts = {}
    for key, chunk, *arrays in pool.imap_unordered(noise_chunk, noise_tasks):
        noise_parts.setdefault(key, []).append((chunk, arrays))
    frames = {}
    for al_log2, size, chunk, trials, lost in pool.imap_unordered(frame_chunk, frame_tasks):
        entry = frames.setdefault((al_log2, size), [0, []])
        entry[0] += trials
        entry[1].extend(lost)
    pool.close()

    noise = {}
    for key, parts in noise_parts.items():
        parts.sort(key=lambda part: part[0])
        noise[key] = tuple(np.concatenate([arrays[i] for _, arrays in parts]) for i in range(4))
    for entry in frames.values():
        entry[1].sort()
    return points, noise, frames


def largest_threshold(part, floor, rntis):
    """The largest threshold whose false alarms stay within the limit for one level and size."""
    best = 0
    for candidate in range(0, THRESHOLD_ONE, THRESHOLD_STEP):
        if false_alarms(part, candidate, floor, rntis) <= FALSE_ALARM_LIMIT * len(part[1]):
            best = candidate
    return best


def report(points, noise, frames, thresholds, floors, chosen):
    """thresholds, floors and chosen are by (AL, A) pair, chosen by RNTI count as well."""
    print("osd targets: seeds named osd_targets/noise/AL/A/CHUNK and osd_targets/frames/AL/A/CHUNK, "
          f"{CHUNK} trials per chunk")
    print("largest threshold within the false-alarm limit by class, with 1 and with "
          f"{RNTIS} RNTIs, then the threshold and floor reported below and the reset values")
    print("class  AL  A    1 RNTI  8 RNTIs  reported  floor  reset threshold  reset floor")
    for key in sorted(noise, key=lambda pair: osd_class(*pair)):
        c = osd_class(*key)
        print(f"{c:5d}  {1 << key[0]:<3d} {key[1]:<3d}  {chosen[key][1]:6d}  "
              f"{chosen[key][RNTIS]:7d}  {thresholds[key]:8d}  {floors[key]:5d}  "
              f"{RESET_ACCEPT[c][0]:15d}  {RESET_ACCEPT[c][1]:11d}")
    measured = {osd_class(*key) for key in noise}
    print("classes not measured: " + ", ".join(str(c) for c in range(ACCEPT_CLASSES)
                                               if c not in measured))
    print(f"noise-only candidates, list decoding with {RNTIS} RNTIs first")
    print(f"AL  A   Es/N0   trials  list passes  OSD false alarms (1 RNTI)  ({RNTIS} RNTIs)  "
          "lowest total")
    alarm_miss = False
    for key in sorted(noise):
        part = noise[key]
        list_pass, totals, _, _ = part
        threshold, floor = thresholds[key], floors[key]
        alarms = false_alarms(part, threshold, floor, RNTIS)
        alarm_miss |= alarms > FALSE_ALARM_LIMIT * len(totals)
        print(f"{1 << key[0]:<3d} {key[1]:<3d} {NOISE_DB[key[0]]:6.2f}  {len(totals):6d}  "
              f"{int(list_pass.sum()):11d}  {false_alarms(part, threshold, floor, 1):25d}  "
              f"{alarms:9d}  {int(totals.min()):12d}")

    print("frames at the list decoder's 10% BLER, one RNTI")
    print("AL  A   Es/N0   frames  lost  BLER    recovered  fraction  wrong accepts  lowest total")
    misses = 0
    for key in sorted(frames):
        trials, lost = frames[key]
        threshold, floor = thresholds[key], floors[key]
        saved = recovered(lost, threshold, floor)
        fraction = saved / len(lost) if lost else 0.0
        misses += int(fraction < RECOVERY_TARGET)
        lowest = min(total for _, total, _, _, _ in lost) if lost else 0
        print(f"{1 << key[0]:<3d} {key[1]:<3d} {points[key]:6.2f}  {trials:6d}  "
              f"{len(lost):4d}  {len(lost) / trials:.4f}  {saved:9d}  {fraction:8.3f}  "
              f"{wrong_accepts(lost, threshold, floor):13d}  {lowest:12d}")

    print(f"threshold, recovered fraction, then false alarms with 1 and with {RNTIS} RNTIs, "
          "each by AL and A as above")
    for candidate in list(range(0, 8001, 250)) + [10000, 12000, 16000]:
        fractions = [recovered(frames[key][1], candidate, floors[key]) / max(len(frames[key][1]), 1)
                     for key in sorted(frames)]
        alarms = [false_alarms(noise[key], candidate, floors[key], rntis)
                  for rntis in (1, RNTIS) for key in sorted(noise)]
        print(f"{candidate:6d}  " + " ".join(f"{f:.3f}" for f in fractions) + "  "
              + " ".join(str(a) for a in alarms))
    if alarm_miss:
        print(f"target missed: false alarms with {RNTIS} RNTIs")
    if misses:
        print(f"target missed: recovery below {RECOVERY_TARGET} for {misses} of {len(frames)} "
              "size and level pairs")


def main():
    parser = argparse.ArgumentParser(description="OSD false-alarm and recovery targets.")
    parser.add_argument("--trials", type=int, default=100000, help="noise-only trials per pair")
    parser.add_argument("--frames", type=int, default=20000, help="frames per pair")
    parser.add_argument("--processes", type=int, default=4)
    parser.add_argument("--threshold", type=int, default=None,
                        help="report every class at this threshold instead of its chosen one")
    parser.add_argument("--reset-values", action="store_true",
                        help="report every class at its reset threshold")
    parser.add_argument("--floor", type=int, default=None,
                        help="floor of every class, by default each class's reset value")
    parser.add_argument("--save", help="keep the trial data in this file")
    parser.add_argument("--load", help="report from trial data saved by an earlier run")
    args = parser.parse_args()
    start = time.time()
    if args.load:
        with open(args.load, "rb") as handle:
            points, noise, frames = pickle.load(handle)
    else:
        points, noise, frames = simulate(args)
        if args.save:
            os.makedirs(os.path.dirname(os.path.abspath(args.save)), exist_ok=True)
            with open(args.save, "wb") as handle:
                pickle.dump((points, noise, frames), handle)
    floors = {key: RESET_ACCEPT[osd_class(*key)][1] if args.floor is None else args.floor
              for key in noise}
    chosen = {key: {rntis: largest_threshold(noise[key], floors[key], rntis) for rntis in (1, RNTIS)}
              for key in noise}
    thresholds = {key: chosen[key][RNTIS] if args.threshold is None else args.threshold
                  for key in noise}
    if args.reset_values:
        thresholds = {key: RESET_ACCEPT[osd_class(*key)][0] for key in noise}
    report(points, noise, frames, thresholds, floors, chosen)
    print(f"run time {time.time() - start:.0f} s on {min(args.processes, 4)} processes")


if __name__ == "__main__":
    main()
