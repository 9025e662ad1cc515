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
from rwb_model.escalation import ESC_THRESHOLD_RESET, escalates  # noqa: E402
from rwb_model.job import select_member  # noqa: E402
from rwb_model.layout import PASS  # noqa: E402
from rwb_model.construct import REPETITION  # noqa: E402
from rwb_model.encode import crc_attached, polar_input, polar_transform  # noqa: E402
from rwb_model.osd import (ACCEPT_CLASSES, DEFAULT_FLOOR, RESET_ACCEPT, THRESHOLD_ONE,  # noqa: E402
                           build_osd_code, column_products, consistent_winner, crc_constant,
                           find_basis, free_syndromes, osd_class, score_attempt)
from rwb_model.osd_float import build_float_code, order1, recover_llr  # noqa: E402
from rwb_model.crc import rnti_mask_word  # noqa: E402
from rwb_model.rate_recovery import recover_fixed, soft_sum  # noqa: E402
from rwb_model.rejection import reject_class  # noqa: E402

LEVELS = [0, 1, 2, 3, 4]
REQUIRED_LEVELS = [0, 2, 4]
SIZES = [40, 56]
RNTIS = 8
TARGET_BLER = 0.10
FALSE_ALARM_LIMIT = 1.0e-4
TUNING_TRIALS = 200000
FRESH_TRIALS = 200000
FRESH_MINIMUM = 100000
# A threshold may give the tuning set at most half the limit, so that the count of a fresh set,
# whose spread is about the square root of ten at the limit, stays under it.
TUNING_SHARE = 0.5
TUNING_SET = "noise"
FRESH_SET = "fresh"
RECOVERY_TARGET = 0.2
CHUNK = 2500
# rough Es/N0 (dB) at 10% list-8 BLER, only to place the search grid
GUESS_DB = {(0, 40): 2.0, (0, 56): 4.0, (1, 40): -1.75, (1, 56): -0.5, (2, 40): -5.25,
            (2, 56): -4.0, (3, 40): -8.25, (3, 56): -7.25, (4, 40): -11.25, (4, 56): -10.25,
            (0, 12): -1.5, (1, 12): -4.75, (2, 12): -8.0, (3, 12): -11.0, (4, 12): -14.0,
            (0, 41): 2.25, (1, 41): -1.75, (2, 41): -5.0, (3, 41): -8.25, (4, 41): -11.25}
SEARCH_STEP_DB = 0.25
SEARCH_POINTS = 9
SEARCH_TRIALS = 1500
THRESHOLD_STEP = 64
FLOOR_STEPS = 64
NONE = -1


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


def list_result(code, llr, rnti, mask, al_log2, thresholds, rejection=None, soft=None):
    """Eight-path list decoding, or with thresholds adaptive decoding: two paths, and eight when
    every path died with a metric within the class's threshold. Also tells whether it escalated.
    With rejection (REJECT_THRESHOLD by class) every eight-path decode is tested for early
    rejection on the S of its soft values."""
    test = None
    if rejection is not None:
        test = (rejection[reject_class(al_log2, code.dci_size)], soft_sum(soft))
    if thresholds is None:
        return decode(code, llr, rnti, mask, reject=test), False
    result = decode(code, llr, rnti, mask, list_size=2)
    if escalates(result, thresholds[osd_class(al_log2, code.dci_size)]):
        return decode(code, llr, rnti, mask, reject=test), True
    return result, False


def list_passed(result):
    return bool(np.any(result.alive != 0)) and not result.early_end


# OSD TEST WORDS
def attempt_basis(osd_code, llr):
    """Hard decisions, weights and basis of one attempt, shared by its RNTIs."""
    llr = np.asarray(llr, dtype=np.int64)
    weight = np.abs(llr)
    order = np.argsort(-weight, kind="stable")
    transform, pivot_column, _, basis = find_basis(osd_code.columns, order, osd_code.message_bits)
    products = column_products(osd_code.columns, transform, osd_code.message_bits)
    return (llr < 0).astype(np.int64), weight, transform, pivot_column, basis, products


def examine(osd_code, state, rnti):
    """Scores and free-bit syndromes of the 65 test words for one RNTI, as the design forms
    them, and the basis position of each pivot row."""
    hard, weight, transform, pivot_column, basis, products = state
    code = osd_code.code
    scores, message0 = score_attempt(products, osd_code.crc_columns, hard, weight,
                                     osd_code.transmitted, transform, pivot_column, basis,
                                     osd_code.message_bits, crc_constant(code, rnti))
    syndromes = free_syndromes(osd_code, transform, message0,
                               code.crc_offset ^ rnti_mask_word(int(rnti)))
    return scores, syndromes, pivot_column[: osd_code.message_bits]


def winners(scores, syndromes):
    """Overall winner with its free-bit match, and the lowest score with matching free bits."""
    best = int(np.argmin(scores))
    return best, bool(syndromes[best] == 0), consistent_winner(scores, syndromes)


def sent_index(wrong_basis):
    """Test word that holds the sent codeword: 0 for order 0, 1 + p for a flip, NONE if absent."""
    wrong = np.flatnonzero(wrong_basis)
    if wrong.size == 0:
        return 0
    return 1 + int(wrong[0]) if wrong.size == 1 else NONE


# NOISE-ONLY CANDIDATES
def noise_chunk(task):
    """Per trial of the named seed set: list decoding passed, total, and per RNTI the winning
    score, its free-bit match and the lowest score with matching free bits (NONE when no test
    word matches). In adaptive mode also whether the decode escalated and whether eight-path
    decoding alone passed, and whether list decoding ended by early rejection."""
    name, al_log2, size, chunk, trials, es_n0_db, thresholds, rejection = task
    rng = named_rng("osd_targets", name, al_log2, size, chunk)
    code = build_code(size, al_log2)
    osd_code = build_osd_code(size, al_log2)
    list_pass = np.zeros(trials, dtype=bool)
    totals = np.zeros(trials, dtype=np.int64)
    scores = np.zeros((trials, RNTIS), dtype=np.int64)
    crc_ok = np.zeros((trials, RNTIS), dtype=bool)
    consistent = np.full((trials, RNTIS), NONE, dtype=np.int64)
    escalated = np.zeros(trials, dtype=bool)
    eight_pass = np.zeros(trials, dtype=bool)
    rejected = np.zeros(trials, dtype=bool)
    plain_pass = np.zeros(trials, dtype=bool)
    for trial in range(trials):
        rnti = random_rntis(rng)
        soft = quantize(noise_only(code.e_size, es_n0_db, rng), es_n0_db)
        llr = recover(code, soft, trial)
        result, escalated[trial] = list_result(code, llr, rnti, (1 << RNTIS) - 1, al_log2,
                                               thresholds, rejection, soft)
        list_pass[trial] = list_passed(result)
        rejected[trial] = result.rejected
        plain_pass[trial] = list_pass[trial]
        if result.rejected:
            plain_pass[trial] = list_passed(list_result(code, llr, rnti, (1 << RNTIS) - 1,
                                                        al_log2, thresholds)[0])
        if thresholds is not None:
            eight_pass[trial] = (list_pass[trial] if escalated[trial] else list_passed(
                list_result(code, llr, rnti, (1 << RNTIS) - 1, al_log2, None, rejection, soft)[0]))
        totals[trial] = int(np.abs(llr)[osd_code.transmitted].sum())
        state = attempt_basis(osd_code, llr)
        for r in range(RNTIS):
            word_scores, syndromes, _ = examine(osd_code, state, rnti[r])
            best, crc_ok[trial, r], best_consistent = winners(word_scores, syndromes)
            scores[trial, r] = word_scores[best]
            if best_consistent != NONE:
                consistent[trial, r] = word_scores[best_consistent]
    return name, (al_log2, size), chunk, (list_pass, totals, scores, crc_ok, consistent,
                                          escalated, eight_pass, rejected, plain_pass)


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


def lost_frame(osd_code, float_code, llr, received, es_n0_db, payload, rnti, listed_wrong):
    """One lost frame through the bit-exact and the floating-point OSD."""
    code = osd_code.code
    mother = polar_transform(polar_input(code, crc_attached(payload, rnti)))
    frame = {"listed_wrong": listed_wrong,
             "total": int(np.abs(llr)[osd_code.transmitted].sum())}

    scores, syndromes, pivot_column = examine(osd_code, attempt_basis(osd_code, llr), rnti)
    wrong = mother[pivot_column] != (np.asarray(llr)[pivot_column] < 0)
    best, frame["crc_ok"], best_consistent = winners(scores, syndromes)
    frame["score"] = int(scores[best])
    frame["wrong_basis"] = int(wrong.sum())
    frame["sent"] = sent_index(wrong)
    frame["correct"] = frame["sent"] == best
    frame["consistent_score"] = int(scores[best_consistent]) if best_consistent != NONE else NONE
    frame["consistent_correct"] = best_consistent != NONE and frame["sent"] == best_consistent

    float_llr = recover_llr(float_code, received, es_n0_db)
    outcome = order1(float_code, float_llr, rnti)
    positions = outcome.order[outcome.pivots]
    wrong = mother[positions] != (float_llr[positions] < 0)
    sent = sent_index(wrong)
    frame["float_total"] = outcome.total
    frame["float_score"] = float(outcome.scores[outcome.winner])
    frame["float_crc_ok"] = bool(outcome.syndromes[outcome.winner] == 0)
    frame["float_wrong_basis"] = int(wrong.sum())
    frame["float_sent"] = sent
    frame["float_correct"] = sent == outcome.winner
    frame["float_consistent_score"] = (float(outcome.scores[outcome.consistent_winner])
                                       if outcome.consistent_winner != NONE else NONE)
    frame["float_consistent_correct"] = (outcome.consistent_winner != NONE
                                         and sent == outcome.consistent_winner)
    return frame


def frame_chunk(task):
    """Every frame that list decoding loses, through both OSDs. With early rejection a lost frame
    also tells whether the decode was rejected and whether list decoding without rejection
    loses it too."""
    al_log2, size, es_n0_db, chunk, trials, thresholds, rejection = task
    rng = named_rng("osd_targets", "frames", al_log2, size, chunk)
    code = build_code(size, al_log2)
    osd_code = build_osd_code(size, al_log2)
    float_code = build_float_code(size, al_log2)
    lost = []
    for trial in range(trials):
        payload = rng.integers(0, 2, size).astype(np.uint8)
        rnti = int(rng.integers(1, 1 << 16))
        received = transmit(encode_dci(payload, rnti, al_log2), es_n0_db, rng)
        soft = quantize(received, es_n0_db)
        llr = recover(code, soft, trial)
        result, _ = list_result(code, llr, [rnti], 1, al_log2, thresholds, rejection, soft)
        record = select_member(result, 1, [rnti], size)
        if record.outcome == PASS and np.array_equal(record.payload, payload):
            continue
        frame = lost_frame(osd_code, float_code, llr, received, es_n0_db, payload, rnti,
                           record.outcome == PASS)
        frame["rejected"] = result.rejected
        frame["lost without rejection"] = True
        if result.rejected:
            plain = select_member(list_result(code, llr, [rnti], 1, al_log2, thresholds)[0], 1,
                                  [rnti], size)
            frame["lost without rejection"] = not (plain.outcome == PASS
                                                   and np.array_equal(plain.payload, payload))
        lost.append(frame)
    return al_log2, size, chunk, trials, lost


# DCIS FOR OTHER RNTIS
def other_chunk(task):
    """Per frame sent to one RNTI and tested against eight others: list decoding passed, and the
    lowest threshold at which OSD accepts one of them (inf when none can)."""
    al_log2, size, es_n0_db, chunk, trials = task
    rng = named_rng("osd_targets", "other", al_log2, size, chunk)
    code = build_code(size, al_log2)
    osd_code = build_osd_code(size, al_log2)
    list_pass = np.zeros(trials, dtype=bool)
    needs = np.full(trials, np.inf)
    totals = np.zeros(trials, dtype=np.int64)
    for trial in range(trials):
        payload = rng.integers(0, 2, size).astype(np.uint8)
        sent = int(rng.integers(1, 1 << 16))
        rnti = random_rntis(rng)
        llr = recover(code, quantize(transmit(encode_dci(payload, sent, al_log2), es_n0_db, rng),
                                     es_n0_db), trial)
        result = decode(code, llr, rnti, (1 << RNTIS) - 1)
        list_pass[trial] = bool(np.any(result.alive != 0)) and not result.early_end
        total = totals[trial] = int(np.abs(llr)[osd_code.transmitted].sum())
        if list_pass[trial] or total == 0 or sent in rnti:
            continue
        state = attempt_basis(osd_code, llr)
        for r in range(RNTIS):
            word_scores, syndromes, _ = examine(osd_code, state, rnti[r])
            best, crc_ok, _ = winners(word_scores, syndromes)
            if crc_ok:
                needs[trial] = min(needs[trial],
                                   np.ceil(word_scores[best] * THRESHOLD_ONE / total))
    return (al_log2, size), chunk, list_pass, needs, totals


def report_other(points, noise, frames, settings, args):
    tasks = [(key[0], key[1], points[key], chunk, CHUNK) for key in sorted(frames)
             for chunk in range(-(-args.other // CHUNK))]
    parts = {}
    with multiprocessing.Pool(args.processes) as pool:
        for key, chunk, *arrays in pool.imap_unordered(other_chunk, tasks):
            parts.setdefault(key, []).append(arrays)
    print(f"DCIs sent to another RNTI at the pair's 10% point, tested against {RNTIS} others, "
          "seeds named osd_targets/other/AL/A/CHUNK")
    print("AL  A   frames  list passes  OSD accepts at the pair's setting  "
          "with the floor searched  lowest need")
    for key in sorted(parts):
        list_pass, needs, totals = (np.concatenate([part[i] for part in parts[key]])
                                    for i in range(3))
        threshold, floor, _ = settings[key]["design"]
        searched, searched_floor, _ = settings[key]["floor search"]
        accepted = np.sum((needs <= threshold) & (totals >= floor))
        accepted_searched = np.sum((needs <= searched) & (totals >= searched_floor))
        print(f"{label(key)} {list_pass.size:6d}  {int(list_pass.sum()):11d}  "
              f"{int(accepted):33d}  {int(accepted_searched):23d}  {needs.min():11.0f}")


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
def alarm_needs(noise, floor, rntis, consistent=False):
    """Per noise-only candidate that list decoding failed, the lowest threshold that accepts one
    of its first rntis RNTIs (inf when none can)."""
    list_pass, totals, scores, crc_ok, consistent_scores = noise
    if consistent:
        usable = consistent_scores[:, :rntis] != NONE
        chosen = consistent_scores[:, :rntis]
    else:
        usable = crc_ok[:, :rntis]
        chosen = scores[:, :rntis]
    safe = np.maximum(totals, 1)[:, None]
    need = np.where(usable, np.ceil(chosen * THRESHOLD_ONE / safe), np.inf)
    need[(totals < floor) | (totals == 0) | list_pass] = np.inf
    return need.min(axis=1)


def false_alarms(noise, threshold, floor, rntis, consistent=False):
    return int(np.sum(alarm_needs(noise, floor, rntis, consistent) <= threshold))


def frame_needs(lost, floor, prefix="", consistent=False):
    """Per lost frame, the lowest threshold that recovers it (inf when none can)."""
    needs = []
    for frame in lost:
        total = frame[prefix + "total"]
        if consistent:
            ok = frame[prefix + "consistent_correct"]
            score = frame[prefix + "consistent_score"]
        else:
            ok = frame[prefix + "correct"]
            score = frame[prefix + "score"]
        if frame["listed_wrong"] or not ok or frame["total"] < floor or total <= 0:
            needs.append(np.inf)
        else:
            needs.append(np.ceil(score * THRESHOLD_ONE / total))
    return np.array(needs)


def recovered(lost, threshold, floor, prefix="", consistent=False):
    return int(np.sum(frame_needs(lost, floor, prefix, consistent) <= threshold))


def wrong_accepts(lost, threshold, floor, consistent=False):
    count = 0
    for frame in lost:
        ok = frame["consistent_score"] != NONE if consistent else frame["crc_ok"]
        correct = frame["consistent_correct"] if consistent else frame["correct"]
        score = frame["consistent_score"] if consistent else frame["score"]
        count += int(not frame["listed_wrong"] and ok and not correct and frame["total"] >= floor
                     and score * THRESHOLD_ONE <= threshold * frame["total"])
    return count


def largest_threshold(noise, floor, rntis, consistent=False):
    """Largest multiple of THRESHOLD_STEP whose false alarms on the tuning set stay within
    TUNING_SHARE of the limit."""
    needs = np.sort(alarm_needs(noise, floor, rntis, consistent))
    allowed = int(TUNING_SHARE * FALSE_ALARM_LIMIT * needs.size)
    limit = needs[allowed] if allowed < needs.size else np.inf
    largest = min(limit - 1, THRESHOLD_ONE - 1)
    return int(largest // THRESHOLD_STEP * THRESHOLD_STEP)


def best_setting(noise, lost, consistent=False, floors=None):
    """Threshold and floor with the most recovered frames within the tuning set's share of the
    false-alarm limit, with eight RNTIs. The lowest floor wins a tie, and the floor is at least
    DEFAULT_FLOOR. The floors run past the largest noise-only total unless given."""
    totals = noise[1]
    if floors is None:
        step = max(16, int(np.median(totals)) // FLOOR_STEPS // 16 * 16)
        floors = range(DEFAULT_FLOOR, int(totals.max()) + 2 * step, step)
    best = None
    for floor in floors:
        threshold = largest_threshold(noise, floor, RNTIS, consistent)
        saved = recovered(lost, threshold, floor, consistent=consistent)
        if best is None or saved > best[2]:
            best = (threshold, floor, saved)
    return best


def classify(lost, threshold, floor):
    """Where the lost frames go at one setting of the design's OSD."""
    counts = dict.fromkeys(["listed wrong", "not among", "not winner, consistent lowest",
                            "not winner", "winner, free bits", "threshold or floor",
                            "recovered"], 0)
    for frame in lost:
        if frame["listed_wrong"]:
            key = "listed wrong"
        elif frame["sent"] == NONE:
            key = "not among"
        elif not frame["correct"]:
            key = "not winner, consistent lowest" if frame["consistent_correct"] else "not winner"
        elif not frame["crc_ok"]:
            key = "winner, free bits"
        elif (frame["score"] * THRESHOLD_ONE > threshold * frame["total"]
              or frame["total"] < floor):
            key = "threshold or floor"
        else:
            key = "recovered"
        counts[key] += 1
    return counts


def guess_db(al_log2, size):
    """Grid centre, from the table or linear in A between the measured sizes."""
    if (al_log2, size) in GUESS_DB:
        return GUESS_DB[(al_log2, size)]
    low, high = GUESS_DB[(al_log2, SIZES[0])], GUESS_DB[(al_log2, SIZES[-1])]
    return round((low + (high - low) * (size - SIZES[0]) / (SIZES[-1] - SIZES[0])) * 4) / 4


def simulate(pool, args):
    """10% points and lost frames of every pair, and empty noise-only sets."""
    pairs = [(al, size) for al in args.levels for size in args.sizes]

    # 10% points
    search = [(al, size, guess_db(al, size) + SEARCH_STEP_DB * (i - SEARCH_POINTS // 2),
               SEARCH_TRIALS) for al, size in pairs for i in range(SEARCH_POINTS)]
    curves = {}
    for al_log2, size, es_n0_db, bler in pool.imap_unordered(search_chunk, search):
        curves.setdefault((al_log2, size), {})[es_n0_db] = bler
    points = {key: ten_percent_point(curve) for key, curve in curves.items()}

    # frames, each pair at its own 10% point
    frame_tasks = [(al, size, points[(al, size)], chunk, CHUNK, args.adaptive, args.early_reject)
                   for al, size in pairs for chunk in range(-(-args.frames // CHUNK))]
    frames = {}
    for al_log2, size, chunk, trials, lost in pool.imap_unordered(frame_chunk, frame_tasks):
        frames.setdefault((al_log2, size), []).append((chunk, trials, lost))
    for key, parts in frames.items():
        parts.sort(key=lambda part: part[0])
        frames[key] = (sum(part[1] for part in parts), [f for part in parts for f in part[2]])
    return {"points": points, "frames": frames, "thresholds": args.adaptive,
            "rejection": args.early_reject, "sets": {TUNING_SET: {}, FRESH_SET: {}}}


def fill_sets(pool, data, counts):
    """Add the noise-only chunks that each seed set lacks for its count, quantized with the gain
    of the pair's own 10% point. Returns whether any were added."""
    tasks = []
    for name, count in counts.items():
        for key in sorted(data["points"]):
            have = data["sets"][name].setdefault(key, {})
            tasks += [(name, key[0], key[1], chunk, CHUNK, data["points"][key], data["thresholds"],
                       data["rejection"]) for chunk in range(-(-count // CHUNK))
                      if chunk not in have]
    if not tasks:
        return False
    for name, key, chunk, arrays in pool.imap_unordered(noise_chunk, tasks):
        data["sets"][name][key][chunk] = arrays
    return True


def joined(data, name):
    """A seed set as noise, adaptive and rejected arrays by pair, over every chunk it holds."""
    noise, adaptive, rejected = {}, {}, {}
    for key, chunks in data["sets"][name].items():
        arrays = [np.concatenate([chunks[c][i] for c in sorted(chunks)]) for i in range(9)]
        noise[key] = tuple(arrays[:5])
        if data["thresholds"]:
            adaptive[key] = tuple(arrays[5:7])
        if data["rejection"]:
            rejected[key] = tuple(arrays[7:9])
    return noise, adaptive, rejected


def load(path):
    """Trial data saved by --save. Data of the tuple form, from before the fresh set, holds the
    tuning set only, in chunks of CHUNK trials."""
    with open(path, "rb") as handle:
        saved = pickle.load(handle)
    if isinstance(saved, dict):
        return saved
    points, noise, frames = saved[:3]
    adaptive, thresholds = saved[3:5] if len(saved) > 3 else ({}, None)
    rejected, rejection = saved[5:7] if len(saved) > 5 else ({}, None)
    sets = {TUNING_SET: {}, FRESH_SET: {}}
    for key, arrays in noise.items():
        size = arrays[1].size
        empty = np.zeros(size, dtype=bool)
        extra = (adaptive.get(key, (empty, empty)) + rejected.get(key, (empty, arrays[0])))
        whole = tuple(arrays) + tuple(extra)
        sets[TUNING_SET][key] = {chunk: tuple(a[chunk * CHUNK:(chunk + 1) * CHUNK] for a in whole)
                                 for chunk in range(-(-size // CHUNK))}
    return {"points": points, "frames": frames, "thresholds": thresholds, "rejection": rejection,
            "sets": sets}


# REPORT
def label(key):
    return f"{1 << key[0]:<3d} {key[1]:<3d}"


def report_noise(points, noise, fresh, settings):
    print(f"noise-only candidates at each pair's own 10% point, list decoding with {RNTIS} RNTIs "
          "first, false alarms at the pair's setting on the tuning set and on the fresh set")
    print(f"AL  A   Es/N0  tuning trials  list passes  alarms (1 RNTI)  ({RNTIS} RNTIs)  "
          f"CRC-consistent ({RNTIS} RNTIs)  | fresh trials  list passes  alarms ({RNTIS} RNTIs)  "
          "per 100,000  limit  | lowest total")
    for key in sorted(noise):
        part = noise[key]
        threshold, floor, _ = settings[key]["design"]
        alt_threshold, alt_floor, _ = settings[key]["consistent"]
        other = fresh.get(key)
        line = (f"{label(key)} {points[key]:6.2f}  {len(part[1]):13d}  {int(part[0].sum()):11d}  "
                f"{false_alarms(part, threshold, floor, 1):15d}  "
                f"{false_alarms(part, threshold, floor, RNTIS):10d}  "
                f"{false_alarms(part, alt_threshold, alt_floor, RNTIS, True):28d}  | ")
        if other is None:
            line += f"{0:12d}  {'-':>11}  {'-':>16}  {'-':>11}  {'-':>5}  | "
        else:
            count = other[1].size
            alarms = false_alarms(other, threshold, floor, RNTIS)
            line += (f"{count:12d}  {int(other[0].sum()):11d}  {alarms:16d}  "
                     f"{alarms * 100000 / count:11.1f}  {allowed(count):5d}  | ")
        print(line + f"{int(part[1].min()):12d}")


def allowed(count, share=1.0):
    """False alarms allowed in count candidates."""
    return int(share * FALSE_ALARM_LIMIT * count + 1e-9)


def alarm_target(fresh, settings):
    """Per pair the fresh candidates, their false alarms with eight RNTIs at the pair's setting
    (None under FRESH_MINIMUM candidates, where the target cannot be counted) and the limit."""
    rows = {}
    for key in sorted(settings):
        count = fresh[key][1].size if key in fresh else 0
        threshold, floor, _ = settings[key]["design"]
        alarms = (false_alarms(fresh[key], threshold, floor, RNTIS) if count >= FRESH_MINIMUM
                  else None)
        rows[key] = (count, alarms, allowed(count))
    return rows


def report_settings(frames, settings):
    print(f"settings per pair: the largest threshold within {TUNING_SHARE:g} of "
          f"{FALSE_ALARM_LIMIT:g} false alarms per candidate on the tuning set with {RNTIS} RNTIs, "
          "at the given floor")
    print("AL  A   frames  lost  threshold  floor  recovered  fraction  wrong accepts  "
          "| CRC-consistent: threshold  floor  recovered  fraction  wrong accepts")
    for key in sorted(frames):
        trials, lost = frames[key]
        threshold, floor, saved = settings[key]["design"]
        alt_threshold, alt_floor, alt_saved = settings[key]["consistent"]
        print(f"{label(key)} {trials:6d}  {len(lost):4d}  {threshold:9d}  {floor:5d}  "
              f"{saved:9d}  {saved / max(len(lost), 1):8.3f}  "
              f"{wrong_accepts(lost, threshold, floor):13d}  | {alt_threshold:25d}  "
              f"{alt_floor:5d}  {alt_saved:9d}  {alt_saved / max(len(lost), 1):8.3f}  "
              f"{wrong_accepts(lost, alt_threshold, alt_floor, True):13d}")


def report_floor_search(noise, frames, settings):
    print("with the floor searched as well: the floor only separates noise-only candidates, "
          "whose energy is lower, and does nothing against a DCI sent to another RNTI")
    print("AL  A   threshold  floor  recovered  fraction  wrong accepts  tuning alarms (8 RNTIs)")
    for key in sorted(frames):
        lost = frames[key][1]
        threshold, floor, saved = settings[key]["floor search"]
        print(f"{label(key)} {threshold:9d}  {floor:5d}  {saved:9d}  "
              f"{saved / max(len(lost), 1):8.3f}  {wrong_accepts(lost, threshold, floor):13d}  "
              f"{false_alarms(noise[key], threshold, floor, RNTIS):23d}")


def report_classes(frames, settings):
    print("where the lost frames go at each pair's setting: list decoding passed a wrong payload; "
          "sent word not among the 65 test words; among them, not the winner (the sent word "
          "being the lowest CRC-consistent one, then otherwise); the winner but its free bits "
          "fail; the threshold or the floor; recovered")
    print("AL  A   lost  listed wrong  not among  not winner, consistent lowest  not winner  "
          "free bits  threshold or floor  recovered")
    for key in sorted(frames):
        _, lost = frames[key]
        threshold, floor, _ = settings[key]["design"]
        counts = classify(lost, threshold, floor)
        print(f"{label(key)} {len(lost):4d}  " + "  ".join(
            f"{value:{len(name)}d}" for name, value in counts.items()))


def report_float(frames, settings):
    print("bit-exact and floating-point order-1 OSD on the same lost frames: sent word among the "
          "test words, sent word the winner, and recovered at the pair's threshold ratio")
    print("AL  A   lost  among (bit-exact, float)  winner (bit-exact, float)  "
          "recovered (bit-exact, float)  CRC-consistent winner (bit-exact, float)  "
          "mean wrong basis decisions (bit-exact, float)")
    for key in sorted(frames):
        _, lost = frames[key]
        count = max(len(lost), 1)
        threshold, floor, _ = settings[key]["design"]
        fixed = [f for f in lost if not f["listed_wrong"]]
        among = (sum(f["sent"] != NONE for f in fixed), sum(f["float_sent"] != NONE for f in fixed))
        winner = (sum(f["correct"] for f in fixed), sum(f["float_correct"] for f in fixed))
        saved = (recovered(lost, threshold, floor), recovered(lost, threshold, floor, "float_"))
        consistent = (sum(f["consistent_correct"] for f in fixed),
                      sum(f["float_consistent_correct"] for f in fixed))
        wrong = (np.mean([f["wrong_basis"] for f in fixed] or [0]),
                 np.mean([f["float_wrong_basis"] for f in fixed] or [0]))
        print(f"{label(key)} {len(lost):4d}  " + "  ".join(
            f"{a / count:.3f} {b / count:.3f}" for a, b in (among, winner, saved, consistent))
            + f"  {wrong[0]:.1f} {wrong[1]:.1f}")


def report_sweep(noise, frames, floors):
    print(f"threshold at each pair's floor, recovered fraction by pair, then false alarms with "
          f"{RNTIS} RNTIs by pair, design then CRC-consistent")
    for candidate in list(range(0, 8001, 500)) + [10000, 12000, 16000]:
        line = []
        for consistent in (False, True):
            fractions = [recovered(frames[key][1], candidate, floors[key], consistent=consistent)
                         / max(len(frames[key][1]), 1) for key in sorted(frames)]
            alarms = [false_alarms(noise[key], candidate, floors[key], RNTIS, consistent)
                      for key in sorted(noise)]
            line.append(" ".join(f"{f:.3f}" for f in fractions) + "  "
                        + " ".join(str(a) for a in alarms))
        print(f"{candidate:6d}  " + "  |  ".join(line))


def choose_settings(noise, frames, args):
    """Per pair the threshold and floor of the design's OSD, of the CRC-consistent winner and with
    the floor searched. The floor is the class's reset floor unless given."""
    floors, settings = {}, {}
    for key in sorted(frames):
        lost = frames[key][1]
        reset_threshold, reset_floor = RESET_ACCEPT[osd_class(*key)]
        floor = floors[key] = reset_floor if args.floor is None else args.floor
        if args.reset_values or args.threshold is not None:
            threshold = reset_threshold if args.reset_values else args.threshold
            fixed = (threshold, floor, recovered(lost, threshold, floor))
            alt = (threshold, floor, recovered(lost, threshold, floor, consistent=True))
        else:
            fixed = best_setting(noise[key], lost, floors=[floor])
            alt = best_setting(noise[key], lost, consistent=True, floors=[floor])
        settings[key] = {"design": fixed, "consistent": alt,
                         "floor search": best_setting(noise[key], lost)}
    return floors, settings


def report_reset(noise, fresh, frames, floors, settings):
    print(f"by class: the largest threshold within {TUNING_SHARE:g} of the false-alarm limit on "
          f"the tuning set with 1 and with {RNTIS} RNTIs at the pair's floor, the setting reported "
          "below, and the reset values with their recovered fraction and false alarms "
          f"({RNTIS} RNTIs) on the tuning and the fresh set")
    print(f"class  AL  A    1 RNTI  {RNTIS} RNTIs  reported  floor  reset threshold  reset floor  "
          "recovered  tuning alarms  fresh alarms")
    for key in sorted(frames, key=lambda pair: osd_class(*pair)):
        c = osd_class(*key)
        lost = frames[key][1]
        threshold, floor = RESET_ACCEPT[c]
        print(f"{c:5d}  {label(key)}  {largest_threshold(noise[key], floors[key], 1):6d}  "
              f"{largest_threshold(noise[key], floors[key], RNTIS):7d}  "
              f"{settings[key]['design'][0]:8d}  {settings[key]['design'][1]:5d}  "
              f"{threshold:15d}  {floor:11d}  "
              f"{recovered(lost, threshold, floor) / max(len(lost), 1):9.3f}  "
              f"{false_alarms(noise[key], threshold, floor, RNTIS):13d}  "
              + (f"{false_alarms(fresh[key], threshold, floor, RNTIS):12d}" if key in fresh
                 else f"{'-':>12}"))
    measured = {osd_class(*key) for key in frames}
    print("classes not measured: " + (", ".join(str(c) for c in range(ACCEPT_CLASSES)
                                                if c not in measured) or "none"))


def report_adaptive(name, noise, adaptive, settings, thresholds):
    print(f"adaptive decoding of the noise-only candidates of the {name} set, OSD on the final "
          "outcome: "
          f"ESC_THRESHOLD of the class, escalated decodes, list passes in adaptive mode and of "
          f"eight-path decoding alone on the same candidates, and OSD false alarms at the pair's "
          f"setting ({RNTIS} RNTIs)")
    print("AL  A   threshold  candidates  escalated  adaptive passes  eight-path passes  alarms")
    for key in sorted(adaptive):
        escalated, eight_pass = adaptive[key]
        threshold, floor, _ = settings[key]["design"]
        print(f"{label(key)} {thresholds[osd_class(*key)]:9d}  {escalated.size:10d}  "
              f"{int(escalated.sum()):9d}  {int(noise[key][0].sum()):15d}  "
              f"{int(eight_pass.sum()):17d}  {false_alarms(noise[key], threshold, floor, RNTIS):6d}")


def report_rejection(name, noise, rejected, frames, settings, rejection):
    print(f"early rejection at REJECT_THRESHOLD of the class: noise-only candidates of the {name} "
          "set rejected and "
          f"OSD false alarms ({RNTIS} RNTIs) at the pair's setting with and without rejection. "
          "Lost frames with rejection, those rejected, those lost without rejection too, and the "
          "fraction recovered by OSD of all lost frames and of those lost without rejection")
    print("AL  A   threshold  candidates  rejected  alarms  without  lost  rejected  lost without  "
          "recovered  recovered of lost without")
    for key in sorted(rejected):
        threshold, floor, _ = settings[key]["design"]
        _, lost = frames[key]
        before = [frame for frame in lost if frame["lost without rejection"]]
        was_rejected, plain_pass = rejected[key]
        plain = (plain_pass,) + tuple(noise[key][1:])
        print(f"{label(key)} {rejection[reject_class(*key)]:9d}  {was_rejected.size:10d}  "
              f"{int(was_rejected.sum()):8d}  {false_alarms(noise[key], threshold, floor, RNTIS):6d}  "
              f"{false_alarms(plain, threshold, floor, RNTIS):7d}  "
              f"{len(lost):4d}  {sum(frame['rejected'] for frame in lost):8d}  {len(before):12d}  "
              f"{recovered(lost, threshold, floor) / max(len(lost), 1):9.3f}  "
              f"{recovered(before, threshold, floor) / max(len(before), 1):25.3f}")


def report(points, noise, fresh, frames, floors, settings):
    """All tables, then the targets. Returns whether the false-alarm target was missed or could
    not be counted."""
    print(f"osd targets: seeds named osd_targets/{TUNING_SET}/AL/A/CHUNK (tuning set), "
          f"osd_targets/{FRESH_SET}/AL/A/CHUNK (fresh set) and osd_targets/frames/AL/A/CHUNK, "
          f"{CHUNK} trials per chunk")
    report_reset(noise, fresh, frames, floors, settings)
    report_noise(points, noise, fresh, settings)
    report_settings(frames, settings)
    report_floor_search(noise, frames, settings)
    report_classes(frames, settings)
    report_float(frames, settings)
    report_sweep(noise, frames, floors)

    # false alarms are counted on the fresh set, recovery of the 40- and 56-bit codes only
    rows = alarm_target(fresh, settings)
    unchecked = [key for key, (_, alarms, _) in rows.items() if alarms is None]
    over = [key for key, (_, alarms, limit) in rows.items()
            if alarms is not None and alarms > limit]
    misses = 0
    required = 0
    for key in sorted(frames):
        if key[0] in REQUIRED_LEVELS and key[1] in SIZES:
            required += 1
            misses += int(settings[key]["design"][2] < RECOVERY_TARGET * len(frames[key][1]))
    for key in unchecked:
        print(f"target not counted: {label(key)} has {rows[key][0]} fresh candidates, under "
              f"{FRESH_MINIMUM}")
    for key in over:
        count, alarms, limit = rows[key]
        print(f"target missed: {label(key)} {alarms} false alarms with {RNTIS} RNTIs in {count} "
              f"fresh candidates, limit {limit}")
    if misses:
        print(f"target missed: recovery below {RECOVERY_TARGET} for {misses} of {required} "
              "required size and level pairs")
    return bool(unchecked or over)


def pbch_targets(args):
    from pbch_trials import osd_report
    start = time.time()
    with multiprocessing.Pool(args.processes) as pool:
        lines, missed = osd_report(pool, args)
    lines.append(f"run time {time.time() - start:.0f} s on {args.processes} processes")
    print("\n".join(lines))
    if missed:
        sys.exit("PBCH false alarms over the OSD limit")


def main():
    parser = argparse.ArgumentParser(description="OSD false-alarm and recovery targets.")
    parser.add_argument("--trials", type=int, default=TUNING_TRIALS,
                        help="noise-only trials per pair of the tuning set, which sets thresholds")
    parser.add_argument("--fresh", type=int, default=FRESH_TRIALS,
                        help="noise-only trials per pair of the fresh set, which counts the "
                             "false-alarm target")
    parser.add_argument("--frames", type=int, default=20000, help="frames per pair")
    parser.add_argument("--levels", type=int, nargs="+", default=LEVELS, help="al_log2 values")
    parser.add_argument("--sizes", type=int, nargs="+", default=SIZES, help="DCI sizes")
    parser.add_argument("--processes", type=int, default=3)
    parser.add_argument("--threshold", type=int, default=None,
                        help="report every pair at this threshold instead of its best")
    parser.add_argument("--reset-values", action="store_true",
                        help="report every pair at its class's reset threshold")
    parser.add_argument("--floor", type=int, default=None,
                        help="floor of every pair, by default its class's reset floor")
    parser.add_argument("--other", type=int, default=0,
                        help="only check this many DCIs sent to other RNTIs per pair")
    parser.add_argument("--pbch", action="store_true",
                        help="PBCH blocks only: false alarms of --trials noise-only blocks and "
                             "the recovery of --frames blocks at the 10%% point")
    parser.add_argument("--save", help="keep the trial data in this file")
    parser.add_argument("--load", help="report from trial data saved by an earlier run")
    parser.add_argument("--adaptive", type=int, nargs="*", metavar="T",
                        help="list decoding in adaptive mode, with OSD on its final outcome, at "
                             "ESC_THRESHOLD of classes 0 to 9 (the reset values when none are given)")
    parser.add_argument("--early-reject", type=lambda text: int(text, 0), nargs="*", metavar="T",
                        help="test every eight-path decode for early rejection, at "
                             "REJECT_THRESHOLD of classes 0 to 19 as register values, BASE | "
                             "SLOPE << 16 (the model's reset values when none are given)")
    args = parser.parse_args()
    if args.pbch:
        return pbch_targets(args)
    if args.adaptive is not None:
        args.adaptive = list(args.adaptive or ESC_THRESHOLD_RESET)
        if len(args.adaptive) != len(ESC_THRESHOLD_RESET):
            parser.error(f"--adaptive takes {len(ESC_THRESHOLD_RESET)} thresholds")
    if args.early_reject is not None:
        from reject_thresholds import chosen_thresholds
        args.early_reject = chosen_thresholds(args.early_reject, parser)
    start = time.time()
    pool = multiprocessing.Pool(args.processes)
    data = load(args.load) if args.load else simulate(pool, args)
    counts = {TUNING_SET: args.trials} if args.other else {TUNING_SET: args.trials,
                                                             FRESH_SET: args.fresh}
    added = fill_sets(pool, data, counts)
    pool.close()
    if args.save and (added or not args.load):
        os.makedirs(os.path.dirname(os.path.abspath(args.save)), exist_ok=True)
        with open(args.save, "wb") as handle:
            pickle.dump(data, handle)
    points, frames = data["points"], data["frames"]
    noise, adaptive, rejected = joined(data, TUNING_SET)
    fresh, fresh_adaptive, fresh_rejected = joined(data, FRESH_SET)
    floors, settings = choose_settings(noise, frames, args)
    missed = False
    if args.other:
        report_other(points, noise, frames, settings, args)
    else:
        for name, trials, escalation, rejection in ((TUNING_SET, noise, adaptive, rejected),
                                                    (FRESH_SET, fresh, fresh_adaptive,
                                                     fresh_rejected)):
            title = "tuning" if name == TUNING_SET else "fresh"
            if escalation:
                report_adaptive(title, trials, escalation, settings, data["thresholds"])
            if rejection:
                report_rejection(title, trials, rejection, frames, settings, data["rejection"])
        missed = report(points, noise, fresh, frames, floors, settings)
    print(f"run time {time.time() - start:.0f} s on {args.processes} processes")
    if missed:
        sys.exit("OSD false-alarm target missed or not counted")

if __name__ == "__main__":
    main()
