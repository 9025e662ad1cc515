import numpy as np

from .block import reg_osd_floor, reg_osd_threshold
from .channel import quantize, transmit
from .construct import CCE_VALUES, build_code
from .encode import encode_dci
from .job import SURE_OSD_BUDGET, candidate_values
from .layout import FAIL, PASS
from .osd import (DEFAULT_FLOOR, UNIFORM_THRESHOLD, RESET_ACCEPT, osd_class, osd_decode, osd_records,
                  uniform_accept)
from .rate_recovery import recover_fixed
from .scenarios import decode_members, rnti_list, scenario, search_occasion

OPEN_BUDGET = 0xFFFF_FFFF
OSD_SIZES = (12, 24, 40, 56)
# Only 56-bit DCIs at AL1 are recovered by OSD at the uniform threshold, near the list decoder's
# 10% BLER.
RECOVERY_DB = 3.9
AL1_CCE = {12: 16, 24: 18, 40: 20, 56: 22}   # apart, so each can carry its own DCI


# The scenarios written before the class table program one threshold into every class.
UNIFORM_ACCEPT = uniform_accept(UNIFORM_THRESHOLD, DEFAULT_FLOOR)


def osd_defaults(s):
    s.setup["osd_threshold"] = UNIFORM_THRESHOLD
    s.setup["osd_floor"] = DEFAULT_FLOOR


def after_osd(values, desc, members, accept=UNIFORM_ACCEPT):
    """Member records after the decode's OSD attempt, with the list records and the attempt."""
    result, records = decode_members(values, desc, members)
    entry = desc.candidates[members[0]]
    code = build_code(entry.dci_size, entry.al_log2)
    channel = recover_fixed(code, candidate_values(values, entry))
    masks = [desc.candidates[i].rnti_mask for i in members]
    attempted, _ = osd_records(desc, entry.dci_size, entry.al_log2, channel, masks, records, accept)
    final = [a if a is not None else r for a, r in zip(attempted or [None] * len(records), records)]
    return records, final, channel


def place_recovered(s, occasion, desc, cand, rnti, es_n0_db, name, accept=UNIFORM_ACCEPT,
                    wanted=None, draws=400):
    """Draw the candidate's DCI until list decoding loses it and OSD recovers it, or, with wanted,
    until list decoding loses it and wanted(channel, payload) holds."""
    entry = desc.candidates[cand]
    key = (entry.first_cce, entry.al_log2, entry.dci_size)
    members = [i for i, e in enumerate(desc.candidates[: desc.num_cand])
               if (e.first_cce, e.al_log2, e.dci_size) == key]
    start = CCE_VALUES * entry.first_cce
    for number in range(draws):
        rng = s.rng("recover", name, cand, number)
        payload = rng.integers(0, 2, entry.dci_size).astype(np.uint8)
        bits = encode_dci(payload, rnti, entry.al_log2)
        received = transmit(bits, es_n0_db, rng)
        occasion.values[start: start + bits.size] = quantize(received, es_n0_db)
        listed, final, channel = after_osd(occasion.values, desc, members, accept)
        record = final[members.index(cand)]
        if listed[members.index(cand)].outcome != FAIL:
            continue
        if wanted(channel, payload) if wanted else (record.osd and np.array_equal(record.payload,
                                                                                   payload)):
            s.sent.setdefault(desc.job_tag, []).append(key + (rnti, payload))
            return payload
    raise RuntimeError(f"{name}: no frame for candidate {cand} in {draws} draws")


# RECOVERY AND REJECTION
@scenario
def osd_recovers(s):
    rntis = rnti_list(s, 2)
    entries = [(0, 0, 56, 1), (2, 2, 24, 2), (8, 0, 56, 3)]
    desc = s.descriptor(12, entries, rntis, osd_enable=1, osd_rnti_mask=0x03,
                        cycle_budget=OPEN_BUDGET)
    occasion = s.occasion(12, 2.0, "job0")
    s.send_dci(occasion, desc.job_tag, 2, 2, 24, rntis[1], 1.0)
    place_recovered(s, occasion, desc, 0, rntis[0], RECOVERY_DB, "job0")
    place_recovered(s, occasion, desc, 2, rntis[1], RECOVERY_DB, "job0")
    s.place(desc)
    s.add_occasion(occasion, "job0")
    osd_defaults(s)
    s.setup["tail"] = 1
    s.notes.append("candidates 0 and 2 are lost by list decoding and recovered by OSD")


@scenario
def osd_threshold_reject(s):
    rntis = rnti_list(s, 1)
    entries = [(0, 0, 40, 1), (1, 1, 40, 1)]
    desc = s.descriptor(4, entries, rntis, osd_enable=1, osd_rnti_mask=0x01,
                        cycle_budget=OPEN_BUDGET)

    def wanted(occasion):
        listed, final, channel = after_osd(occasion.values, desc, [0])
        if listed[0].outcome != FAIL or final[0].outcome != FAIL:
            return False
        (outcome,) = osd_decode(40, 0, channel, rntis, 0x01, UNIFORM_THRESHOLD,
                                DEFAULT_FLOOR).outcomes
        return outcome.crc_ok

    occasion = search_occasion(s, desc, 0.0, "job0", [(0, rntis[0], 0.0)], wanted)
    s.place(desc)
    s.add_occasion(occasion, "job0")
    osd_defaults(s)
    s.setup["tail"] = 1
    s.notes.append("candidate 0's OSD winner has matching free bits but a score over the threshold")


@scenario
def osd_all_zero_floor(s):
    rntis = rnti_list(s, 2)
    entries = [(0, 0, 40, 3), (2, 1, 24, 3), (4, 2, 56, 1), (8, 0, 12, 2)]
    desc = s.descriptor(12, entries, rntis, osd_enable=1, osd_rnti_mask=0x03,
                        cycle_budget=OPEN_BUDGET)
    occasion = s.occasion(12, 2.0, "job0")
    for cce in range(9):
        occasion.set_cce(cce, np.zeros(CCE_VALUES, dtype=np.int64))
    s.place(desc)
    s.add_occasion(occasion, "job0")
    osd_defaults(s)
    s.setup["tail"] = 1
    s.notes.append("candidates 0 to 3 lie on all-zero CCEs, so OSD runs and the floor rejects them")


@scenario
def osd_ties(s):
    rntis = rnti_list(s, 1)
    entries = [(0, 0, 56, 1)]
    desc = s.descriptor(4, entries, rntis, osd_enable=1, osd_rnti_mask=0x01,
                        cycle_budget=OPEN_BUDGET)
    code = build_code(56, 0)
    for number in range(200):
        rng = s.rng("ties", number)
        occasion = s.occasion(4, 2.0, "job0", number)
        payload = rng.integers(0, 2, 56).astype(np.uint8)
        bits = occasion.place_dci(0, 0, payload, rntis[0])

        # errors only on the weak half, so the strong basis is clean
        magnitude = rng.choice([2, 12], code.e_size)
        wrong = (magnitude == 2) & (rng.random(code.e_size) < 0.15)
        occasion.values[: code.e_size] = (np.where(wrong, -1, 1) * magnitude
                                          * (1 - 2 * bits.astype(np.int64)))
        listed, final, _ = after_osd(occasion.values, desc, [0])
        if listed[0].outcome == FAIL and final[0].outcome == PASS:
            s.sent.setdefault(desc.job_tag, []).append((0, 0, 56, rntis[0], payload))
            break
    else:
        raise RuntimeError("osd_ties: no occasion found")
    s.place(desc)
    s.add_occasion(occasion, "job0")
    osd_defaults(s)
    s.setup["tail"] = 1
    s.notes.append("soft values of two magnitudes, so the OSD sort orders most positions by index")


# BUDGET AND TABLE STORE
def eligible_job(s, name, rntis, budget, recovered, es_n0_db=2.0):
    """One candidate per (size, level) pair, 20 OSD-eligible pairs on 32 CCEs, and an AL1 DCI that
    only OSD recovers for each (candidate, RNTI index) of recovered."""
    entries = [(AL1_CCE[size] if level == 0 else 16, level, size, 0x03) for size in OSD_SIZES
               for level in range(5)]
    desc = s.descriptor(32, entries, rntis, osd_enable=1, osd_rnti_mask=0x03, cycle_budget=budget)
    occasion = s.occasion(32, es_n0_db, name)
    for cand, rnti_index in recovered:
        place_recovered(s, occasion, desc, cand, rntis[rnti_index], RECOVERY_DB, name)
    s.place(desc)
    s.add_occasion(occasion, name)
    return desc


AL1_56 = 15   # candidate index in eligible_job


@scenario
def osd_two_jobs_held(s):
    rntis = rnti_list(s, 2)
    eligible_job(s, "job0", rntis, OPEN_BUDGET, [(AL1_56, 0)])
    eligible_job(s, "job1", rntis, OPEN_BUDGET, [(AL1_56, 1)])
    osd_defaults(s)
    s.setup["tail"] = 2
    s.notes.append("two held jobs with 20 OSD-eligible pairs each, every attempt within the budget, "
                   "and one frame in each that only OSD recovers")


@scenario
def osd_budget_zero(s):
    rntis = rnti_list(s, 2)
    eligible_job(s, "job0", rntis, 0, [(AL1_56, 0)])
    osd_defaults(s)
    s.setup["tail"] = 1
    s.notes.append("budget 0, so every eligible decode is skipped")


@scenario
def osd_budget_fits(s):
    rntis = rnti_list(s, 2)
    eligible_job(s, "job0", rntis, SURE_OSD_BUDGET, [(AL1_56, 1)])
    osd_defaults(s)
    s.setup["tail"] = 1
    s.notes.append(f"budget {SURE_OSD_BUDGET}, which fits every attempt of the job")


@scenario
def osd_budget_partial(s):
    rntis = rnti_list(s, 2)
    eligible_job(s, "job0", rntis, 12000, [(AL1_56, 1)])
    osd_defaults(s)
    s.setup["tail"] = 1
    s.notes.append("budget 12,000, so each decode's records may take the attempted or the skipped "
                   "form, and the status counts are open")


@scenario
def osd_late_occasion(s):
    # Job 1's occasion starts 60,000 cycles after job 0 has left, so its budget of 20,000 cycles
    # holds only when it counts from the first beat. From there the job takes 27 beats, two list
    # decodes and two attempts of 1,408 and 1,600 cycles, well inside the budget even with stalls,
    # so the model gives exact records.
    rntis = rnti_list(s, 2)
    entries = [(0, 1, 40, 3)]
    desc = s.descriptor(4, entries, rntis)
    occasion = s.occasion(4, 4.0, "job0")
    s.send_dci(occasion, desc.job_tag, 0, 1, 40, rntis[0], 4.0)
    s.place(desc)
    s.add_occasion(occasion, "job0")

    entries = [(0, 0, 56, 3), (2, 1, 24, 1)]
    desc = s.descriptor(4, entries, rntis, osd_enable=1, osd_rnti_mask=0x03, cycle_budget=20000)
    occasion = s.occasion(4, 2.0, "job1")
    place_recovered(s, occasion, desc, 0, rntis[1], RECOVERY_DB, "job1")
    s.place(desc)
    s.gap(60000)
    s.add_occasion(occasion, "job1")
    s.model_setup["osd_sure_budget"] = 20000
    osd_defaults(s)
    s.setup["tail"] = 2
    s.notes.append("job 1's occasion comes 60,000 cycles late, and its OSD attempt must still run "
                   "within its 20,000-cycle budget")


# ACCEPTANCE BY CLASS
def osd_winner(entry, channel, rnti, threshold, floor):
    (outcome,) = osd_decode(entry.dci_size, entry.al_log2, channel, [rnti], 1, threshold,
                            floor).outcomes
    return outcome


def accepted_between(low, high, floor, correct):
    """wanted() of a lost frame whose OSD winner passes at threshold high but not at low, with the
    sent payload when correct is set."""
    def wanted(entry, rnti):
        def check(channel, payload):
            at_high = osd_winner(entry, channel, rnti, high, floor)
            at_low = osd_winner(entry, channel, rnti, low, floor)
            return (at_high.passed and not at_low.passed
                    and (not correct or np.array_equal(at_high.payload, payload)))
        return check
    return wanted


def final_records(s, desc, occasion, accept):
    records = []
    for cand, entry in enumerate(desc.candidates[: desc.num_cand]):
        _, final, _ = after_osd(occasion.values, desc, [cand], accept)
        records.append(final[0])
    return records


@scenario
def osd_class_thresholds(s):
    # Both DCIs are lost by list decoding, and each OSD winner lies between the two AL1 thresholds.
    # The 40-bit one passes only under its own class's 3,500, and the 56-bit one fails only
    # because its class takes 1,664. Every other class is set to 0.
    rntis = rnti_list(s, 2)
    entries = [(0, 0, 40, 1), (2, 0, 56, 2)]
    desc = s.descriptor(4, entries, rntis, osd_enable=1, osd_rnti_mask=0x03,
                        cycle_budget=OPEN_BUDGET)
    accept = [(0, DEFAULT_FLOOR)] * len(RESET_ACCEPT)
    accept[osd_class(0, 40)] = (3500, DEFAULT_FLOOR)
    accept[osd_class(0, 56)] = (1664, DEFAULT_FLOOR)
    occasion = s.occasion(4, 2.0, "job0")
    wanted = accepted_between(1664, 3500, DEFAULT_FLOOR, correct=True)
    place_recovered(s, occasion, desc, 0, rntis[0], 2.1, "job0", accept,
                    wanted(desc.candidates[0], rntis[0]), draws=800)
    wanted = accepted_between(1664, 3500, DEFAULT_FLOOR, correct=False)
    place_recovered(s, occasion, desc, 1, rntis[1], RECOVERY_DB, "job0", accept,
                    wanted(desc.candidates[1], rntis[1]), draws=800)
    records = final_records(s, desc, occasion, accept)
    swapped = list(accept)
    swapped[0], swapped[1] = accept[1], accept[0]
    flipped = final_records(s, desc, occasion, swapped)
    if [r.osd for r in records] != [1, 0] or [r.osd for r in flipped] != [0, 1]:
        raise RuntimeError("osd_class_thresholds: the class thresholds do not decide the records")
    s.place(desc)
    s.add_occasion(occasion, "job0")
    s.setup["osd_threshold"] = 0
    s.setup["osd_floor"] = DEFAULT_FLOOR
    s.setup[f"osd_threshold_{osd_class(0, 40)}"] = 3500
    s.setup[f"osd_threshold_{osd_class(0, 56)}"] = 1664
    s.setup["tail"] = 1
    s.notes.append("an AL1 40-bit and an AL1 56-bit candidate whose OSD winners lie between the "
                   "two classes' thresholds, so only the 40-bit one is accepted")


@scenario
def osd_reset_values(s):
    # No OSD register is written. The 40-bit winner lies above the reset threshold of the AL1
    # class for 41 to 56 bits, so it passes only through the reset value of its own class.
    rntis = rnti_list(s, 2)
    entries = [(0, 0, 40, 1), (2, 0, 56, 2)]
    desc = s.descriptor(4, entries, rntis, osd_enable=1, osd_rnti_mask=0x03,
                        cycle_budget=OPEN_BUDGET)
    occasion = s.occasion(4, 2.0, "job0")
    threshold, floor = RESET_ACCEPT[osd_class(0, 40)]
    wanted = accepted_between(RESET_ACCEPT[osd_class(0, 56)][0], threshold, floor, correct=True)
    place_recovered(s, occasion, desc, 0, rntis[0], 2.1, "job0", RESET_ACCEPT,
                    wanted(desc.candidates[0], rntis[0]), draws=800)
    place_recovered(s, occasion, desc, 1, rntis[1], RECOVERY_DB, "job0", RESET_ACCEPT)
    s.place(desc)
    s.add_occasion(occasion, "job0")
    for key in [key for key in s.setup if key.startswith("osd_")]:
        del s.setup[key]
    s.setup["tail"] = 1
    s.notes.append("OSD registers left at their reset values, and both AL1 candidates recovered "
                   "by OSD")


# QUEUE, BUDGET AND CLASS WRITES
@scenario
def osd_queue_full(s):
    # 48 AL1 decodes of eight RNTIs each, every one eligible. A list decode at N = 128 takes a few
    # hundred cycles and an attempt about 1,400, so most of the decodes wait in the queue at once.
    rntis = rnti_list(s, 8)
    entries = [(cce, 0, OSD_SIZES[cce % 4], 0xFF) for cce in range(48)]
    desc = s.descriptor(48, entries, rntis, osd_enable=1, osd_rnti_mask=0xFF,
                        cycle_budget=OPEN_BUDGET)
    occasion = s.occasion(48, 2.0, "job0")
    place_recovered(s, occasion, desc, 47, rntis[5], RECOVERY_DB, "job0")
    s.place(desc)
    s.add_occasion(occasion, "job0")
    osd_defaults(s)
    s.setup["tail"] = 1
    s.notes.append("48 eligible decodes with an open budget, so every one is attempted, and the "
                   "last one queued recovers a frame that list decoding lost")


@scenario
def osd_budget_wide(s):
    # Every budget fits each attempt, and each one would skip it if the budget lost its high bits
    # or were compared as a signed number.
    rntis = rnti_list(s, 2)
    budgets = (1 << 25, 1 << 28, 1 << 31, 0xC000_0000)
    for job, budget in enumerate(budgets):
        desc = s.descriptor(4, [(0, 0, 56, 0x03)], rntis, osd_enable=1, osd_rnti_mask=0x03,
                            cycle_budget=budget)
        occasion = s.occasion(4, 2.0, f"job{job}")
        place_recovered(s, occasion, desc, 0, rntis[job % 2], RECOVERY_DB, f"job{job}")
        s.place(desc)
        s.add_occasion(occasion, f"job{job}")
    osd_defaults(s)
    s.setup["tail"] = len(budgets)
    s.notes.append("four jobs whose budgets set bits 25, 28 and 31 alone and 31 with 30, each "
                   "with one frame that only OSD recovers")


@scenario
def osd_budget_behind_job(s):
    # Job 1's occasion follows job 0's at once, so its first beat comes while job 0 runs four
    # attempts of about 5,000 cycles each. Its budget of 12,000 cycles then holds only when it
    # counts from job 0's exit. From there job 1 builds one AL1 pair, decodes it and runs one
    # attempt of at most 1,216 cycles with the reserve, far inside the budget.
    rntis = rnti_list(s, 8)
    entries = [(16 * decode, 4, 56, 0xFF) for decode in range(4)]
    desc = s.descriptor(64, entries, rntis, osd_enable=1, osd_rnti_mask=0xFF,
                        cycle_budget=OPEN_BUDGET)
    occasion = s.occasion(64, 2.0, "job0")
    s.place(desc)
    s.add_occasion(occasion, "job0")

    desc = s.descriptor(4, [(0, 0, 56, 0x01)], rntis, osd_enable=1, osd_rnti_mask=0x01,
                        cycle_budget=12000)
    occasion = s.occasion(4, 2.0, "job1")
    place_recovered(s, occasion, desc, 0, rntis[0], RECOVERY_DB, "job1")
    s.place(desc)
    s.add_occasion(occasion, "job1")
    s.model_setup["osd_sure_budget"] = 12000
    osd_defaults(s)
    s.setup["tail"] = 2
    s.notes.append("job 1 waits behind four long attempts of job 0, and its attempt must still "
                   "run within its 12,000-cycle budget, counted from job 0's exit")


SLOW_OCCASION_GAP = 140000


@scenario
def osd_budget_slow_occasion(s):
    # Job 1's occasion starts 20,000 cycles after job 0 has left and stops for 140,000 cycles
    # after its first beat, more than 2**17, so its budget of 100,000 cycles is spent before any
    # attempt. Job 0 has the same frame and an open budget, and recovers it.
    rntis = rnti_list(s, 2)
    occasion = s.occasion(4, 2.0, "slow")
    for job, budget in enumerate((OPEN_BUDGET, 100000)):
        desc = s.descriptor(4, [(0, 0, 56, 0x01)], rntis, osd_enable=1, osd_rnti_mask=0x01,
                            cycle_budget=budget)
        if job == 0:
            place_recovered(s, occasion, desc, 0, rntis[0], RECOVERY_DB, "slow")
            sent = s.sent[desc.job_tag]
        else:
            s.sent[desc.job_tag] = list(sent)
        s.place(desc)
        beats = s.beats_for(occasion.values, f"job{job}")
        if job == 1:
            s.gap(20000)
        s.add_beats(beats[:1])
        if job == 1:
            s.gap(SLOW_OCCASION_GAP)
        s.add_beats(beats[1:])
    s.model_setup["osd_elapsed_floor"] = SLOW_OCCASION_GAP
    osd_defaults(s)
    s.setup["tail"] = 2
    s.notes.append(f"job 1's occasion pauses {SLOW_OCCASION_GAP} cycles after its first beat, so "
                   "its attempt is skipped; job 0 recovers the same frame with an open budget")


# Job 0's attempt (N = 128, eight RNTIs) takes its class's setting between 600 and 700 cycles
# after the last beat: a sweep of the write gave the strict setting up to 600 and the loose one
# from 700 on. The job ends about 1,950 cycles after the last beat, so the last RNTI is scored
# after 1,700, and a write at 1,100 falls between the two with wide margins.
WRITE_IN_ATTEMPT_CYCLES = 1100


def only_last_rnti(rntis, loose):
    def wanted(channel, payload):
        outcomes = osd_decode(56, 0, channel, rntis, 0xFF, *loose).outcomes
        passed = [o for o in outcomes if o.passed]
        return (len(passed) == 1 and passed[0].rnti_index == 7
                and np.array_equal(passed[0].payload, payload))
    return wanted


@scenario
def osd_write_in_attempt(s):
    # Job 0's attempt takes the loose setting of its class when its table arrives. The strict
    # setting is written while the attempt works through its eight RNTIs, so only the last
    # RNTI, which alone passes, tells whether the attempt kept what it took. Job 1 repeats the
    # frame and must take the strict setting.
    rntis = rnti_list(s, 8)
    osd_class_index = osd_class(0, 56)
    loose = (0xFFFF, 0)
    strict = (0, 0xFFFFF)
    accept = list(UNIFORM_ACCEPT)
    accept[osd_class_index] = loose
    entries = [(0, 0, 56, 0xFF)]
    first = s.descriptor(4, entries, rntis, osd_enable=1, osd_rnti_mask=0xFF,
                         cycle_budget=OPEN_BUDGET)
    occasion = s.occasion(4, 2.0, "job0")
    place_recovered(s, occasion, first, 0, rntis[7], RECOVERY_DB, "job0", accept,
                    only_last_rnti(rntis, loose))
    s.place(first)
    beats = len(s.add_occasion(occasion, "job0"))

    second = s.descriptor(4, entries, rntis, osd_enable=1, osd_rnti_mask=0xFF,
                          cycle_budget=OPEN_BUDGET)
    s.place(second)
    s.sent[second.job_tag] = list(s.sent[first.job_tag])
    s.add_occasion(occasion, "job1")

    osd_defaults(s)
    s.setup[f"osd_threshold_{osd_class_index}"] = loose[0]
    s.setup[f"osd_floor_{osd_class_index}"] = loose[1]
    s.setup["tail"] = 1
    writes = [("write_reg", reg_osd_threshold(osd_class_index), strict[0]),
              ("write_reg", reg_osd_floor(osd_class_index), strict[1])]
    after = [("wait_head", 1), ("tail", 2)]
    s.events += [("wait_stream", beats), ("wait_cycles", WRITE_IN_ATTEMPT_CYCLES)] + writes + after
    s.model_events = [("wait_head", 1)] + writes + [("tail", 2)]
    s.notes.append(f"class {osd_class_index} is made strict {WRITE_IN_ATTEMPT_CYCLES} cycles after "
                   "job 0's last beat, inside its attempt, which must keep its loose setting; "
                   "job 1 sends the same frame and must take the strict one")
