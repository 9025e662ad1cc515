#!/usr/bin/env python3
import argparse
import multiprocessing
import os
import pickle
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from esc_thresholds import (CHUNK, LOSS_LIMIT, RIGHT, RNTIS, TARGETS, FAILED,  # noqa: E402
                            chunks, class_keys, frame_values, gather, key_class, outcome,
                            placed_points, print_search, run_arguments, run_frames)
from osd_targets import recover  # noqa: E402
from rwb_model.channel import SOFT_RMS, named_rng, noise_only, quantize  # noqa: E402
from rwb_model.construct import build_code  # noqa: E402
from rwb_model.decoder import REJECT_FRACTION_BITS, REJECT_OFF, decode  # noqa: E402
from rwb_model.escalation import ESC_THRESHOLD_RESET  # noqa: E402
from rwb_model.crc import rnti_mask_word  # noqa: E402
from rwb_model.fast_decoder import code_program_arrays, fast_list_decode  # noqa: E402
from rwb_model.osd import ACCEPT_CLASSES  # noqa: E402
from rwb_model.rate_recovery import soft_sum  # noqa: E402

MODES = ("plain", "adaptive")
# largest threshold that leaves the test on
LARGEST = REJECT_OFF - 1
CHECKED_FRAMES = 400
FULL = {"trials": 200000, "search_trials": 4000, "noise": 10000}
QUICK = {"trials": 10000, "search_trials": 1000, "noise": 2000}


# NEEDED THRESHOLDS
def needed(offset, total):
    """Per frame the smallest REJECT_THRESHOLD that passes it, ceil(offset * 2**16 / S). The
    offset never decreases, so a decode that passes its last node end passes every one. A frame
    that no threshold below 0xFFFF passes needs 0xFFFF, which turns the test off."""
    offset = np.asarray(offset, dtype=np.int64)
    total = np.asarray(total, dtype=np.int64)
    need = -(-(offset << REJECT_FRACTION_BITS) // np.maximum(total, 1))
    need[(total == 0) & (offset > 0)] = REJECT_OFF
    return np.minimum(need, REJECT_OFF)


def exposed(arrays, mode, al_log2, size):
    """Frames whose eight-path decode a job of the mode makes. In adaptive mode only the frames
    that escalate at the reset ESC_THRESHOLD are decoded with eight paths."""
    two, metric, dead = arrays[:3]
    if mode == "plain":
        return np.ones(two.size, dtype=bool)
    return (two == FAILED) & dead & (metric <= ESC_THRESHOLD_RESET[key_class((al_log2, size))])


def smallest_threshold(arrays, mode, al_log2, size, part=None):
    """Smallest threshold at which rejection loses at most LOSS_LIMIT of the frames that
    eight-path decoding decodes. part selects even (0) or odd (1) chunks."""
    eight, offset, total = arrays[3:6]
    right = eight == RIGHT
    if part is not None:
        right &= (np.arange(right.size) // CHUNK) % 2 == part
    allowed = int(LOSS_LIMIT * np.sum(right))
    need = np.sort(needed(offset, total)[right & exposed(arrays, mode, al_log2, size)])[::-1]
    return int(need[allowed]) if allowed < need.size else 0


def lost(arrays, mode, al_log2, size, threshold):
    eight, offset, total = arrays[3:6]
    return int(np.sum((eight == RIGHT) & exposed(arrays, mode, al_log2, size)
                      & (needed(offset, total) > threshold)))


# CHECK AGAINST THE DECODER'S OWN TEST
def check_chunk(task):
    """Replays the first frames of a condition's first chunk and counts the frames that the
    decoder's rejection test does not treat as the needed threshold says: kept at the threshold,
    rejected one below it."""
    al_log2, size, es_n0_db, scale, trials = task
    mismatches = 0
    for code, payload, rnti, soft, llr in frame_values(al_log2, size, es_n0_db, scale, 0, trials):
        plain = decode(code, llr, [rnti], 1)
        if outcome(plain, rnti, size, payload)[0] != RIGHT:
            continue
        total = soft_sum(soft)
        need = int(needed([plain.offset], [total])[0])
        if need >= REJECT_OFF:
            continue
        kept = decode(code, llr, [rnti], 1, reject=(need, total))
        mismatches += int(kept.rejected or outcome(kept, rnti, size, payload)[0] != RIGHT
                          or kept.offset != plain.offset)
        if need > 0:
            mismatches += int(not decode(code, llr, [rnti], 1, reject=(need - 1, total)).rejected)
    return mismatches


# NOISE-ONLY CANDIDATES
def dead_node_end(code, llr, rntis, mask):
    """Node end (1 is the first) at which an eight-path decode without rejection stops: where
    every path died, or the last node. The decode of a program's first k nodes is the start of
    the whole decode, so the first prefix that ends early is found by bisection."""
    node_kind, node_size_log2, node_first = code_program_arrays(code)
    masks = np.array([rnti_mask_word(r) for r in rntis], dtype=np.int64)
    channel = np.asarray(llr, dtype=np.int64)

    def dies_within(count):
        return fast_list_decode(channel, code.n_log2, code.kind, code.index, code.payload_rows,
                                code.crc_offset, masks, mask, code.dci_size, node_kind[:count],
                                node_size_log2[:count], node_first[:count])[4]

    low, high = 1, node_kind.size
    if not dies_within(high):
        return high
    while low < high:
        middle = (low + high) // 2
        if dies_within(middle):
            high = middle
        else:
            low = middle + 1
    return low


def noise_chunk(task):
    """Per candidate with eight RNTIs: the node end at which it stops without rejection, the node
    end at which it is rejected at the class's threshold and at the size's own (0 when it is not),
    and whether list decoding passed it."""
    al_log2, size, es_n0_db, scale, chunk, trials, thresholds = task
    rng = named_rng("reject_thresholds", "noise", al_log2, size, chunk)
    code = build_code(size, al_log2)
    mask = (1 << RNTIS) - 1
    ends = np.zeros((trials, 1 + len(thresholds)), dtype=np.int64)
    passed = np.zeros(trials, dtype=bool)
    for trial in range(trials):
        rntis = [int(r) for r in rng.integers(1, 1 << 16, RNTIS)]
        soft = quantize(noise_only(code.e_size, es_n0_db, rng), es_n0_db, SOFT_RMS * scale)
        llr = recover(code, soft, trial)
        ends[trial, 0] = dead_node_end(code, llr, rntis, mask)
        for column, threshold in enumerate(thresholds, 1):
            result = decode(code, llr, rntis, mask, reject=(threshold, soft_sum(soft)))
            ends[trial, column] = result.reject_node + 1
            if column == 1:
                passed[trial] = bool(np.any(result.alive != 0)) and not result.early_end
    return (al_log2, size, scale), chunk, (ends, passed)


def program_length(al_log2, size):
    return int(code_program_arrays(build_code(size, al_log2))[0].size)


# REPORT
def thresholds_by_condition(points, frames):
    found = {}
    for condition, by_snr in frames.items():
        al_log2, size, _ = condition
        for snr in points[(al_log2, size)]:
            for mode in MODES:
                found[(condition, snr, mode)] = smallest_threshold(by_snr[snr], mode, al_log2, size)
    return found


def recommend(found):
    """Per class the largest threshold over its conditions, and the condition that sets it."""
    best = {}
    for (condition, snr, mode), value in found.items():
        c = key_class(condition[:2])
        if c not in best or value > best[c][0]:
            best[c] = (value, condition, snr, mode)
    return best


def report(points, curves, frames, noise, thresholds, elapsed, processes):
    print_search(curves)
    found = thresholds_by_condition(points, frames)
    best = recommend(found)

    print("per condition: class, code, scale, target BLER and its Es/N0, frames, eight-path "
          "right, smallest threshold without and with adaptive (frames escalated at the reset "
          "ESC_THRESHOLD among the right ones), the same on even and odd chunks alone, and frames "
          "lost at the recommended threshold without and with adaptive")
    for condition in sorted(frames, key=lambda item: (key_class(item[:2]), item[1], item[2])):
        al_log2, size, scale = condition
        c = key_class((al_log2, size))
        for snr, target in zip(points[(al_log2, size)], TARGETS):
            arrays = frames[condition][snr]
            right = arrays[3] == RIGHT
            escalated = int(np.sum(right & exposed(arrays, "adaptive", al_log2, size)))
            halves = "/".join(str(smallest_threshold(arrays, "plain", al_log2, size, part))
                              for part in (0, 1))
            recommended = best[c][0]
            print(f"  c{c} AL{1 << al_log2} A={size} x{scale} {target:.0%} {snr:6.2f} dB  "
                  f"{right.size:6d}  {int(right.sum()):6d}  "
                  f"{found[(condition, snr, 'plain')]:5d}  "
                  f"{found[(condition, snr, 'adaptive')]:5d} ({escalated})  {halves:>11s}  "
                  f"{lost(arrays, 'plain', al_log2, size, recommended)}/"
                  f"{lost(arrays, 'adaptive', al_log2, size, recommended)}")
    print()

    print(f"recommended REJECT_THRESHOLD by class (0.16 format), the condition that sets it, and "
          f"the noise-only candidates ({RNTIS} RNTIs, 10% point gain) by size and scale. Node ends "
          "count from 1 against the program length. Without rejection: mean node end at which "
          "the decode stops. At the class's threshold, then at the largest threshold of the size "
          "alone: rejected, rejected within the first half of the program, mean node end of the "
          "rejected ones and mean node end at which every candidate stops. List passes at the "
          "class's threshold")
    for c in sorted(best):
        value, condition, snr, mode = best[c]
        ratio = value / (1 << REJECT_FRACTION_BITS)
        print(f"  class {c}  {value:5d} (0x{value:04X}, ratio {ratio:.4f})  set by "
              f"A={condition[1]} x{condition[2]} {snr:.2f} dB {mode}")
        for key in sorted(k for k in noise if key_class(k[:2]) == c):
            ends, passed = noise[key]
            length = program_length(*key[:2])
            text = [f"A={key[1]} x{key[2]} ({ends.shape[0]})  "
                    f"{np.mean(ends[:, 0]):.1f} of {length}"]
            for column, name in ((1, "class"), (2, f"own {thresholds['size'][key[:2]]}")):
                node = ends[:, column]
                rejected = node > 0
                early = rejected & (2 * node <= length)
                mean = f"{np.mean(node[rejected]):.1f}" if rejected.any() else "-"
                stop = np.where(rejected, node, ends[:, 0])
                text.append(f"{name}: {rejected.mean():.3f} {early.mean():.3f} {mean} "
                            f"{np.mean(stop):.1f}")
            flag = "" if 2 * np.sum((ends[:, 1] > 0) & (2 * ends[:, 1] <= length)) >= \
                ends.shape[0] else "  fewer than half rejected before the middle"
            print("    " + "  ".join(text) + f"  passes {int(passed.sum())}{flag}")
    print()
    values = [best[c][0] for c in sorted(best)]
    print("REJECT_THRESHOLDS = " + " ".join(str(v) for v in values))
    print("hex: " + ", ".join(f"{c}: 16'h{v:04X}" for c, v in zip(sorted(best), values)))
    print(f"run time {elapsed:.0f} s on {processes} processes")
    return values


def chosen_thresholds(values, parser):
    """REJECT_THRESHOLD of classes 0 to 9 as given, or the model's reset values when none are."""
    if not values:
        from rwb_model.rejection import REJECT_THRESHOLD_RESET
        values = REJECT_THRESHOLD_RESET
    values = list(values)
    if len(values) != ACCEPT_CLASSES or not all(0 <= value <= REJECT_OFF for value in values):
        parser.error(f"REJECT_THRESHOLD takes {ACCEPT_CLASSES} values of 0 to {REJECT_OFF}")
    return values


def main():
    parser = argparse.ArgumentParser(description="Early rejection thresholds.")
    args = run_arguments(parser, FULL, QUICK, 4)

    start = time.time()
    if args.load:
        with open(args.load, "rb") as handle:
            points, curves, frames, noise, thresholds, elapsed, counts = pickle.load(handle)
        args.trials, args.search_trials, args.noise = counts
    else:
        keys = class_keys(args.levels, args.sizes)
        with multiprocessing.Pool(args.processes) as pool:
            points, curves = placed_points(pool, keys, args.search_trials)
            frames = run_frames(pool, keys, points, args.scales, args.trials)

            tasks = [(*key, snr, scale, min(CHECKED_FRAMES, args.trials)) for key in keys
                     for scale in args.scales for snr in points[key]]
            mismatches = sum(pool.imap_unordered(check_chunk, tasks))
            if mismatches:
                print(f"error: {mismatches} checked frames disagree with the decoder's rejection "
                      "test")
                sys.exit(1)

            found = thresholds_by_condition(points, frames)
            best = recommend(found)
            thresholds = {"class": {c: best[c][0] for c in best},
                          "size": {key: max(value for (condition, _, _), value in found.items()
                                            if condition[:2] == key) for key in keys}}
            tasks = [(*key, points[key][0], scale, chunk, count,
                      (thresholds["class"][key_class(key)], thresholds["size"][key]))
                     for key in keys for scale in args.scales
                     for chunk, count in chunks(args.noise)]
            noise = gather(pool.imap_unordered(noise_chunk, tasks), 2)
        elapsed = time.time() - start
        if args.save:
            os.makedirs(os.path.dirname(os.path.abspath(args.save)), exist_ok=True)
            with open(args.save, "wb") as handle:
                pickle.dump((points, curves, frames, noise, thresholds, elapsed,
                             (args.trials, args.search_trials, args.noise)), handle)
    print(f"seeds named esc_thresholds/search/AL/A/ES_N0/CHUNK, esc_thresholds/frames/AL/A/ES_N0/"
          f"CHUNK and reject_thresholds/noise/AL/A/CHUNK, {CHUNK} trials per chunk, "
          f"{args.trials} frames per SNR, size and scale, {args.search_trials} per search point, "
          f"{args.noise} noise-only candidates per size and scale, {CHECKED_FRAMES} frames per "
          "condition checked against the decoder's rejection test")
    report(points, curves, frames, noise, thresholds, elapsed, args.processes)


if __name__ == "__main__":
    main()
