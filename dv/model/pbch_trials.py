import numpy as np

from rwb_model.channel import SOFT_RMS, channel_llr, named_rng, noise_only, quantize, transmit
from rwb_model.decoder import EXACT, decode
from rwb_model.job import decode_job, select_member
from rwb_model.layout import PASS, Descriptor, PbchEntry
from rwb_model.osd import RESET_ACCEPT
from rwb_model.pbch import (MAX_CELL_ID, PBCH_DCI_SIZE, PBCH_FLOOR_RESET, PBCH_SLOTS, PBCH_VALUES,
                            encode_scrambled, interleave, pbch_code, random_payload, scramble)
from rwb_model.rate_recovery import recover_float, soft_sum

FLOAT = "float"
FIXED = "fixed"
ADAPTIVE = "adaptive"
REJECT = "reject"
ADAPTIVE_REJECT = "adaptive reject"
FLAGS = {FIXED: {}, ADAPTIVE: {"adaptive": 1}, REJECT: {"early_reject": 1},
         ADAPTIVE_REJECT: {"adaptive": 1, "early_reject": 1}}
ALL_NAMES = (FLOAT, FIXED, ADAPTIVE, REJECT, ADAPTIVE_REJECT)

# rough Es/N0 (dB) of list-8's 10% and 1% BLER, only to place the first grids
GUESS_TEN_DB = -8.75
GUESS_ONE_DB = -7.75


def block_job(cell_id, lmax64, **flags):
    desc = Descriptor(job_tag=1, num_cce=PBCH_SLOTS, num_cand=1, pbch=1, cycle_budget=0xFFFF_FFFF,
                      candidates=[PbchEntry(0, cell_id, lmax64)])
    for key, value in flags.items():
        setattr(desc, key, value)
    return desc


def random_block(rng, es_n0_db):
    """Payload, cell ID, L_max flag, scrambled payload a' and the received values of one block."""
    lmax64 = int(rng.integers(0, 2))
    payload = random_payload(rng, lmax64)
    cell_id = int(rng.integers(0, MAX_CELL_ID + 1))
    scrambled = scramble(interleave(payload), cell_id, lmax64)
    received = transmit(encode_scrambled(scrambled), es_n0_db, rng)
    return payload, cell_id, lmax64, scrambled, received


def float_correct(received, es_n0_db, scrambled):
    """Double-precision CRC-aided list-8 with the zero preset and RNTI 0."""
    code = pbch_code()
    llr = recover_float(code, channel_llr(received, es_n0_db))
    record = select_member(decode(code, llr, [0], 1, mode=EXACT), 1, [0], PBCH_DCI_SIZE)
    return record.outcome == PASS and np.array_equal(record.payload, scrambled)


def block_record(soft, cell_id, lmax64, floor, accept=RESET_ACCEPT, **flags):
    desc = block_job(cell_id, lmax64, **flags)
    result = decode_job(desc, soft, PBCH_SLOTS, 0, 0, [tuple(a) for a in accept], pbch_floor=floor)
    return result.records[0]


def bler_chunk(task):
    """Block errors of each decoder on one chunk of seeded blocks."""
    es_n0_db, chunk, trials, rms, names, floor = task
    rng = named_rng("pbch", "bler", f"{es_n0_db:.2f}", chunk)
    errors = dict.fromkeys(names, 0)
    for _ in range(trials):
        payload, cell_id, lmax64, scrambled, received = random_block(rng, es_n0_db)
        soft = quantize(received, es_n0_db, rms)
        for name in names:
            if name == FLOAT:
                errors[name] += int(not float_correct(received, es_n0_db, scrambled))
                continue
            record = block_record(soft, cell_id, lmax64, floor, **FLAGS[name])
            errors[name] += int(record.outcome != PASS or not np.array_equal(record.payload, payload))
    return es_n0_db, trials, errors


def measure(pool, snrs, names, min_errors, max_trials, chunk_trials, rms=SOFT_RMS, floor=0,
            target=None):
    """Trials at each Es/N0 until every decoder has min_errors errors or max_trials are spent.
    With target given, a point far under it in every decoder stops at 4,000 trials."""
    totals = {snr: [0, dict.fromkeys(names, 0), 0] for snr in snrs}
    while True:
        tasks = []
        for snr, (trials, errors, chunks) in totals.items():
            if trials >= max_trials or min(errors.values()) >= min_errors:
                continue
            if target is not None and trials >= 4000 and max(errors.values()) * 8 <= trials * target:
                continue
            tasks.append((snr, chunks, chunk_trials, rms, names, floor))
            totals[snr][2] += 1
        if not tasks:
            return totals
        for snr, trials, errors in pool.imap_unordered(bler_chunk, tasks):
            totals[snr][0] += trials
            for name in names:
                totals[snr][1][name] += errors[name]


def crossing(curve, target):
    """Es/N0 where the BLER falls through target, interpolated in log BLER, or None."""
    points = sorted(curve.items())
    for (low_db, low), (high_db, high) in zip(points, points[1:]):
        if low >= target > high:
            if high == 0:
                return high_db
            fraction = np.log(low / target) / np.log(low / high)
            return float(low_db + fraction * (high_db - low_db))
    return None


def curve_of(totals, name):
    return {snr: entry[1][name] / entry[0] for snr, entry in totals.items()}


def find_point(pool, names, target, guess, step, min_errors, max_trials, chunk_trials, rms=SOFT_RMS,
               floor=0, widenings=4):
    """Grid of ten points around the crossing of target, widened until every decoder crosses."""
    grid = [round(guess + step * (i - 5), 2) for i in range(10)]
    totals = {}
    for _ in range(widenings + 1):
        new = [snr for snr in grid if snr not in totals]
        totals.update(measure(pool, new, names, min_errors, max_trials, chunk_trials, rms, floor,
                              target))
        grown = False
        for name in names:
            curve = curve_of(totals, name)
            if curve[min(grid)] < target:
                grid[:0] = [round(min(grid) - step * (i + 1), 2) for i in range(3)][::-1]
                grown = True
            elif curve[max(grid)] >= target:
                grid.extend(round(max(grid) + step * (i + 1), 2) for i in range(3))
                grown = True
            if grown:
                break
        if not grown:
            break
    return {name: crossing(curve_of(totals, name), target) for name in names}, totals


# SOFT-VALUE SUMS
def sum_chunk(task):
    """S of each of a chunk of seeded blocks at es_n0_db, quantized at rms."""
    es_n0_db, chunk, trials, rms = task
    rng = named_rng("pbch", "sums", f"{es_n0_db:.2f}", chunk)
    sums = np.zeros(trials, dtype=np.int64)
    for trial in range(trials):
        received = random_block(rng, es_n0_db)[-1]
        sums[trial] = soft_sum(quantize(received, es_n0_db, rms))
    return chunk, sums


# OSD
def noise_chunk(task):
    """Per noise-only block: list PASS, OSD PASS, and whether the decode was rejected."""
    es_n0_db, chunk, trials, floor, flags = task
    rng = named_rng("pbch", "noise", chunk)
    outcome = np.zeros((trials, 3), dtype=bool)
    for trial in range(trials):
        cell_id = int(rng.integers(0, MAX_CELL_ID + 1))
        lmax64 = int(rng.integers(0, 2))
        soft = quantize(noise_only(PBCH_VALUES, es_n0_db, rng), es_n0_db)
        record = block_record(soft, cell_id, lmax64, floor, osd_enable=1, **flags)
        outcome[trial] = (record.outcome == PASS and not record.osd,
                          record.outcome == PASS and bool(record.osd), bool(record.rejected))
    return chunk, outcome


def frame_chunk(task):
    """Per block at es_n0_db: list decoding lost it, OSD recovered it, OSD passed a wrong one."""
    es_n0_db, chunk, trials, floor, flags = task
    rng = named_rng("pbch", "frames", f"{es_n0_db:.2f}", chunk)
    outcome = np.zeros((trials, 3), dtype=bool)
    for trial in range(trials):
        payload, cell_id, lmax64, scrambled, received = random_block(rng, es_n0_db)
        soft = quantize(received, es_n0_db)
        record = block_record(soft, cell_id, lmax64, floor, osd_enable=1, **flags)
        right = record.outcome == PASS and np.array_equal(record.payload, payload)
        lost = not (right and not record.osd)
        outcome[trial] = (lost, lost and right and bool(record.osd),
                          record.outcome == PASS and not right)
    return chunk, outcome



# REPORTS
ACCURACY_TARGET_DB = 0.2


def accuracy_report(pool, args):
    """Es/N0 at 1% BLER of float list-8 and the bit-exact decoder in each mode, and its loss."""
    names = ALL_NAMES
    found, totals = find_point(pool, names, 0.01, GUESS_ONE_DB, args.step, args.min_errors,
                               args.max_trials, 500, args.rms, PBCH_FLOOR_RESET)
    lines = [".. list-table:: PBCH Es/N0 (dB) at 1% BLER, AWGN, QPSK",
             "   :header-rows: 1", "",
             "   * - decoder", "     - Es/N0 (dB)", "     - loss (dB)", "     - within 0.2 dB"]
    failed = []
    for name in names:
        point = found[name]
        loss = None if None in (point, found[FLOAT]) else point - found[FLOAT]
        verdict = "" if name == FLOAT else ("yes" if loss is not None and loss <= ACCURACY_TARGET_DB
                                            else "NO")
        if verdict == "NO":
            failed.append(name)
        lines += [f"   * - {'float list 8' if name == FLOAT else 'bit-exact, ' + name}",
                  f"     - {'n/a' if point is None else f'{point:.2f}'}",
                  f"     - {'' if name == FLOAT else ('n/a' if loss is None else f'{loss:.2f}')}",
                  f"     - {verdict}"]
    lines.append("")
    lines.append(f"Quantizer RMS {args.rms}, PBCH_FLOOR {PBCH_FLOOR_RESET}, reset ESC_THRESHOLD and REJECT_THRESHOLD, "
                 f"at least {args.min_errors} errors or {args.max_trials} trials per point, "
                 f"{sum(entry[0] for entry in totals.values())} blocks in all.")
    lines.append("Seeds: named_rng('pbch', 'bler', Es/N0 to two decimals, chunk), chunks from 0.")
    for name in names:
        curve = ", ".join(f"{snr:.2f}:{entry[1][name] / entry[0]:.4f}/{entry[0]}"
                          for snr, entry in sorted(totals.items()))
        lines.append(f"PBCH {name}: {curve}")
    return lines, failed


FALSE_ALARM_LIMIT = 1.0e-4
OSD_CHUNK = 2500


def osd_report(pool, args):
    """False alarms of noise-only blocks and recovery of lost blocks at eight-path decoding's 10%
    point, at the reset OSD values and PBCH_FLOOR."""
    found, totals = find_point(pool, (FIXED,), 0.10, GUESS_TEN_DB, 0.25, 100, 4000, 500,
                               SOFT_RMS, PBCH_FLOOR_RESET)
    point = found[FIXED]
    if point is None:
        raise RuntimeError("the 10% BLER point was not bracketed")
    point = round(point, 2)
    noise_tasks = [(point, c, OSD_CHUNK, PBCH_FLOOR_RESET, {})
                   for c in range(-(-args.trials // OSD_CHUNK))]
    noise = dict(pool.imap_unordered(noise_chunk, noise_tasks))
    noise = np.concatenate([noise[c] for c in sorted(noise)])
    frame_tasks = [(point, c, OSD_CHUNK, PBCH_FLOOR_RESET, {})
                   for c in range(-(-args.frames // OSD_CHUNK))]
    frames = dict(pool.imap_unordered(frame_chunk, frame_tasks))
    frames = np.concatenate([frames[c] for c in sorted(frames)])

    list_alarms, osd_alarms = int(noise[:, 0].sum()), int(noise[:, 1].sum())
    alarms = list_alarms + osd_alarms
    lost, recovered, wrong = (int(frames[:, k].sum()) for k in range(3))
    limit = int(len(noise) * FALSE_ALARM_LIMIT)
    lines = [".. list-table:: PBCH OSD at eight-path decoding's 10% point, reset OSD values",
             "   :header-rows: 1", "",
             "   * - 10% point (dB)", "     - noise-only blocks", "     - list passes",
             "     - OSD passes", "     - within the limit", "     - blocks", "     - lost by list",
             "     - recovered by OSD", "     - wrong passes",
             f"   * - {point:.2f}", f"     - {len(noise)}", f"     - {list_alarms}",
             f"     - {osd_alarms}", f"     - {'yes' if alarms <= limit else 'NO'}",
             f"     - {len(frames)}", f"     - {lost}",
             f"     - {recovered} ({recovered / max(lost, 1):.1%})", f"     - {wrong}", ""]
    threshold, floor = RESET_ACCEPT[6]
    lines.append(f"OSD class 6 at ({threshold}, {floor}), PBCH_FLOOR {PBCH_FLOOR_RESET}, noise "
                 f"quantized with the gain of the 10% point, at most {limit} false alarms allowed.")
    lines.append("Seeds: named_rng('pbch', 'bler', Es/N0, chunk) for the search, "
                 "named_rng('pbch', 'noise', chunk) and named_rng('pbch', 'frames', Es/N0, chunk).")
    return lines, alarms > limit
