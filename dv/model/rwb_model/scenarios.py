import numpy as np

from .block import (COUNTERS, ESC_THRESHOLD_REGS, OSD_ACCEPT_REGS, Beat, IRQ_ERROR, IRQ_MALFORMED,
                    IRQ_STREAM, REG_CTRL, REG_ERROR, REG_ID, REG_IRQ_ENABLE, REG_IRQ_STATUS, REG_RING_BASE_HI,
                    REG_RING_BASE_LO, REG_RING_HEAD, REG_RING_SIZE, REG_RING_TAIL, REG_STATUS,
                    REG_STREAM_TIMEOUT, reg_osd_floor, reg_osd_threshold)
from .construct import CCE_VALUES, CRC, PUNCTURING, REPETITION, SHORTENING, build_code
from .decoder import DecodeResult, decode
from .job import candidate_values, select_member
from .channel import SOFT_MAX, SOFT_MIN, quantize, transmit
from .encode import encode_dci
from .layout import DESCRIPTOR_BYTES, FAIL, PASS, RECORD_BYTES, Descriptor
from .scenario import Scenario
from .nodes import node_program, node_program_of_mask
from .rate_recovery import recover_fixed
from .pbch import REG_PBCH_FLOOR
from .rejection import REJECT_THRESHOLD_REGS

SCENARIOS = {}


def scenario(function):
    SCENARIOS[function.__name__] = function
    return function


def rnti_list(s, count, *names):
    rng = s.rng("rnti", *names)
    values = []
    while len(values) < count:
        value = int(rng.integers(1, 0xFFF0))
        if value not in values:
            values.append(value)
    return values


def decode_members(values, desc, members):
    """Records of candidates that form one decode, as the block would give them."""
    entries = [desc.candidates[i] for i in members]
    union = 0
    for entry in entries:
        union |= entry.rnti_mask
    code = build_code(entries[0].dci_size, entries[0].al_log2)
    result = decode(code, recover_fixed(code, candidate_values(values, entries[0])), desc.rnti, union)
    return result, [select_member(result, e.rnti_mask, desc.rnti, e.dci_size) for e in entries]


def rnti_partner(dci_size, al_log2, rnti):
    """An RNTI whose codeword differs from rnti's in the least reliable masked CRC bit only."""
    code = build_code(dci_size, al_log2)
    weakest = min((bin(int(q)).count("1"), int(q), int(code.index[q])) for q in code.info_positions
                  if code.kind[q] == CRC and code.index[q] >= 8)
    return rnti ^ (1 << (23 - weakest[2]))


def require(condition, text):
    if not condition:
        raise RuntimeError(text)


def padding_shapes_program(dci_size, al_log2):
    """True when the frozen padding bits give a node program other than the one they would give
    as information bits."""
    code = build_code(dci_size, al_log2)
    information = np.zeros(code.n_size, dtype=bool)
    information[code.info_positions] = True
    return node_program(code) != node_program_of_mask(information)


def search_occasion(s, desc, snr, name, dcis, wanted, attempts=400):
    """First noise draw for which wanted(occasion) holds; dcis lists (candidate, rnti, Es/N0)."""
    for attempt in range(attempts):
        occasion = s.occasion(desc.num_cce, snr, name, attempt)
        placed = []
        for cand, rnti, dci_snr in dcis:
            entry = desc.candidates[cand]
            payload = s.rng("payload", name, attempt, cand).integers(0, 2, entry.dci_size).astype(np.uint8)
            occasion.place_dci(entry.first_cce, entry.al_log2, payload, rnti, dci_snr)
            placed.append((entry.first_cce, entry.al_log2, entry.dci_size, rnti, payload))
        if wanted(occasion):
            s.sent.setdefault(desc.job_tag, []).extend(placed)
            return occasion
    raise RuntimeError(f"{name}: no occasion found in {attempts} draws")


def simple_job(s, name, num_cce, entries, rntis, dcis, es_n0_db=3.0, **fields):
    """Place one descriptor and its clean occasion. dcis lists (candidate index, rnti index)."""
    desc = s.descriptor(num_cce, entries, rntis, **fields)
    occasion = s.occasion(num_cce, es_n0_db, name)
    for cand, rnti_index, *snr in dcis:
        entry = desc.candidates[cand]
        s.send_dci(occasion, desc.job_tag, entry.first_cce, entry.al_log2, entry.dci_size,
                   rntis[rnti_index], snr[0] if snr else None)
    s.place(desc)
    s.add_occasion(occasion, name)
    return desc, occasion


# SMOKE AND RING
@scenario
def smoke(s):
    s.junk_bits = False
    rntis = rnti_list(s, 1)
    entries = [(0, 3, 40, 1), (8, 2, 40, 1), (12, 1, 40, 1), (14, 0, 40, 1)]
    simple_job(s, "job0", 16, entries, rntis, [(1, 0)], es_n0_db=4.0)
    s.setup["tail"] = 1


@scenario
def two_jobs_held(s):
    rntis = rnti_list(s, 2)
    entries = [(0, 2, 40, 3), (4, 2, 60, 3), (8, 1, 40, 1), (10, 0, 60, 2)]
    simple_job(s, "job0", 12, entries, rntis, [(0, 0), (3, 1)], es_n0_db=4.0)
    entries = [(0, 3, 60, 1), (8, 0, 40, 2), (9, 0, 40, 2)]
    simple_job(s, "job1", 10, entries, rntis, [(0, 0), (2, 1)], es_n0_db=4.0)
    s.setup["tail"] = 2


@scenario
def one_job_held(s):
    # Each job waits alone behind a long stream gap, first on parity 0 and then on parity 1, so
    # STATUS must read one job held and not idle both times.
    rntis = rnti_list(s, 1)
    entries = [(0, 2, 40, 1), (4, 1, 40, 1)]
    simple_job(s, "job0", 8, entries, rntis, [(0, 0)])
    s.gap(3000)
    simple_job(s, "job1", 8, entries, rntis, [(1, 0)])
    s.beats[0].gap_before = 3000
    s.setup["tail"] = 1
    s.events += [("wait_cycles", 400), ("read_reg", REG_STATUS, 1 << 2),
                 ("wait_head", 1), ("tail", 2), ("wait_cycles", 400),
                 ("read_reg", REG_STATUS, 1 << 2)]


@scenario
def three_short_jobs_wstall(s):
    rntis = rnti_list(s, 1)
    for job in range(3):
        simple_job(s, f"job{job}", 2, [(job % 2, 0, 24 + 8 * job, 1)], rntis, [(0, 0)], es_n0_db=6.0)
    s.setup["tail"] = 3
    s.setup["w_stall"] = 80


@scenario
def ring_wrap(s):
    s.setup["ring_size"] = 2
    rntis = rnti_list(s, 2)
    descs = []
    for job in range(6):
        rng = s.rng("shape", job)
        al_log2 = int(rng.integers(0, 3))
        size = int(rng.choice([20, 40]))
        first = int(rng.integers(0, 4))
        entries = [(first, al_log2, size, 1 << (job % 2)), ((first + 4) % 8, 0, 12, 3)]
        desc = s.descriptor(8, entries, rntis)
        occasion = s.occasion(8, 4.0, f"job{job}")
        s.send_dci(occasion, desc.job_tag, first, al_log2, size, rntis[job % 2])
        s.add_occasion(occasion, f"job{job}")
        descs.append(desc)
    for job in range(3):
        s.place(descs[job], slot=job)
    s.setup["tail"] = 3
    s.events.append(("wait_head", 3))
    for job in range(3, 6):
        slot = job % 4
        for addr, data in s.descriptor_lines(descs[job], slot):
            s.events.append(("write_mem", addr, data))
    s.events.append(("tail", 2))



@scenario
def tail_high_bits(s):
    s.setup["ring_size"] = 2
    rntis = rnti_list(s, 2)
    descs = []
    for job in range(6):
        entries = [(0, 2, 40, 1 << (job % 2)), (4, 1, 24, 3), (6, 0, 20, 2)]
        desc = s.descriptor(8, entries, rntis)
        occasion = s.occasion(8, 4.0, f"job{job}")
        s.send_dci(occasion, desc.job_tag, 0, 2, 40, rntis[job % 2])
        s.add_occasion(occasion, f"job{job}")
        descs.append(desc)
    for job in range(3):
        s.place(descs[job], slot=job)
    s.setup["tail"] = 0xFFF7
    s.events.append(("wait_head", 3))
    read_regs(s, REG_RING_TAIL, REG_RING_HEAD)

    # tails equal to the head in bits 1:0
    s.events += [("forbid_fetch",), ("write_reg", REG_RING_TAIL, 0xA5A5_0007),
                 ("write_strb", REG_RING_TAIL, 0x5A00, 0x2), ("wait_cycles", 600)]
    read_regs(s, REG_RING_TAIL, REG_RING_HEAD, REG_STATUS)
    s.events.append(("allow_fetch",))

    # three more jobs, the head wraps from 3 to 2
    for job in range(3, 6):
        for addr, data in s.descriptor_lines(descs[job], job % 4):
            s.events.append(("write_mem", addr, data))
    s.events += [("write_reg", REG_RING_TAIL, 0x8000_FFF6), ("wait_head", 2)]
    read_regs(s, REG_RING_TAIL, REG_RING_HEAD)
    s.notes.append("RING_SIZE 2: tail 0xfff7 posts jobs 0 to 2, tails 0x0007 and 0x5a07 leave the ring "
                   "empty, tail 0xfff6 posts jobs 3 to 5 at slots 3, 0 and 1")


# DESCRIPTOR ERRORS
@scenario
def desc_read_error(s):
    rntis = rnti_list(s, 1)
    simple_job(s, "job0", 4, [(0, 2, 40, 1), (0, 1, 40, 1)], rntis, [(0, 0)])
    bad = s.descriptor(4, [(0, 2, 40, 1)], rntis)
    s.place(bad)
    s.events.append(("read_error", s.setup["ring_base"] + 256 + 16 * 5))
    s.events.append(("tail", 2))
    s.notes.append("descriptor 1 has a read error on its sixth beat, its occasion is never sent")


@scenario
def status_addr_misaligned(s):
    rntis = rnti_list(s, 1)
    simple_job(s, "job0", 4, [(0, 2, 40, 1)], rntis, [(0, 0)])
    bad = s.descriptor(4, [(0, 2, 40, 1)], rntis)
    bad.status_addr += 0x10
    s.place(bad)
    s.setup["tail"] = 2
    s.notes.append("descriptor 1 has its status address 16 bytes off, its occasion is never sent")


@scenario
def malformed_header(s):
    rntis = rnti_list(s, 2)
    good = [(0, 1, 40, 1), (2, 0, 40, 2)]
    faults = [
        ("num_cand_zero", dict(num_cand=0)),
        ("num_rnti_over", dict(num_rnti=9)),
        ("num_cce_over", dict(num_cce=129)),
        ("result_misaligned", dict(result_offset=0x10)),
        ("num_cand_over", dict(num_cand=49)),
        ("first_fault_wins", dict(num_rnti=0, num_cce=0)),
        ("num_cce_zero", dict(num_cce=0)),
    ]
    simple_job(s, "clean0", 4, good, rntis, [(0, 0)])
    for name, change in faults:
        desc = s.descriptor(4, good, rntis)
        occasion = s.occasion(4, 3.0, name)
        s.send_dci(occasion, desc.job_tag, 0, 1, 40, rntis[0])
        for key, value in change.items():
            if key == "result_offset":
                desc.result_addr += value
            else:
                setattr(desc, key, value)
        s.place(desc)
        s.add_occasion(occasion, name)
    simple_job(s, "clean1", 4, good, rntis, [(1, 1)])
    s.setup["tail"] = len(faults) + 2


@scenario
def invalid_mixed(s):
    rntis = rnti_list(s, 3)
    entries = [
        (0, 2, 40, 1),       # valid, carries a DCI
        (4, 5, 40, 1),       # 0x10 level
        (4, 1, 0, 1),        # 0x11 size zero
        (4, 1, 141, 1),      # 0x11 size over 140
        (14, 2, 40, 1),      # 0x12 range past num_cce
        (4, 1, 40, 0),       # 0x13 empty mask
        (4, 1, 40, 8),       # 0x13 mask past num_rnti
        (8, 0, 88, 1),       # 0x14 K over E at AL1
        (8, 1, 88, 2),       # valid 88 at AL2
        (10, 0, 20, 4),      # valid
        (11, 0, 60, 1),      # valid, fourth size
        (12, 0, 30, 1),      # 0x15 fifth size
        (6, 3, 60, 6),       # valid, AL8 from CCE 6, not aligned
        (12, 1, 20, 2),      # valid
        (4, 7, 141, 0),      # 0x10 wins over the other faults
    ]
    desc = s.descriptor(16, entries, rntis)
    occasion = s.occasion(16, 4.0, "job0")
    s.send_dci(occasion, desc.job_tag, 0, 2, 40, rntis[0])
    s.send_dci(occasion, desc.job_tag, 8, 1, 88, rntis[1])
    s.send_dci(occasion, desc.job_tag, 10, 0, 20, rntis[2], 6.0)
    s.place(desc)
    s.add_occasion(occasion, "job0")
    simple_job(s, "job1", 4, [(0, 1, 30, 1), (2, 0, 140, 1), (2, 1, 140, 1)], rntis, [(0, 0)])
    s.setup["tail"] = 2


# STREAM BINDING
def stream_pair(s, first_change, timeout=0, numbers=(0, 0)):
    """Two jobs of 6 CCEs; the first occasion is changed by first_change(beats)."""
    rntis = rnti_list(s, 2)
    entries = [(0, 1, 40, 1), (2, 1, 40, 2), (4, 0, 24, 3), (5, 0, 40, 1)]
    descs = []
    for job in range(2):
        desc = s.descriptor(6, entries, rntis, occasion=numbers[job])
        occasion = s.occasion(6, 4.0, f"job{job}")
        s.send_dci(occasion, desc.job_tag, 0, 1, 40, rntis[0])
        s.send_dci(occasion, desc.job_tag, 4, 0, 24, rntis[1], 6.0)
        s.place(desc)
        beats = s.beats_for(occasion.values, f"job{job}", number=numbers[job])
        if job == 0:
            beats = first_change(beats)
        s.add_beats(beats)
        descs.append(desc)
    s.setup["tail"] = 2
    s.setup["stream_timeout"] = timeout
    return descs


@scenario
def early_tlast(s):
    def change(beats):
        beats = beats[:20]
        beats[-1].tlast = 1
        return beats
    stream_pair(s, change)
    s.notes.append("occasion 0 ends with tlast on beat 20 of 41, so 320 values and CCEs 0 to 1 arrive")


@scenario
def missing_tlast(s):
    def change(beats):
        beats[-1].tlast = 0
        return beats
    stream_pair(s, change)


@scenario
def missing_tlast_extra(s):
    def change(beats):
        beats[-1].tlast = 0
        extra = s.beats_for(np.zeros(48, dtype=np.int64), "extra")
        extra[0].tuser = 0
        return beats + extra
    stream_pair(s, change)


@scenario
def timeout_mid_occasion(s):
    def change(beats):
        beats[30].gap_before = 20000
        return beats
    stream_pair(s, change, timeout=2000)
    s.notes.append("a gap of 20000 cycles before beat 30 of occasion 0, timeout 2000")


@scenario
def late_occasion(s):
    def change(beats):
        beats[0].gap_before = 30000
        beats[12].gap_before = 200
        return beats
    stream_pair(s, change, timeout=2000)
    s.notes.append("occasion 0 starts 30000 cycles late, timeout 2000")


@scenario
def tuser_mid_occasion(s):
    def change(beats):
        return beats[:25]
    stream_pair(s, change)
    s.notes.append("occasion 0 is cut after 25 beats, the next tuser beat arrives in its place")


@scenario
def reset_mid_stream(s):
    rntis = rnti_list(s, 2)
    entries = [(0, 2, 40, 3), (4, 1, 60, 3), (6, 0, 40, 3)]
    descs = []
    for job in range(2):
        desc = s.descriptor(8, entries, rntis)
        s.place(desc)
        descs.append(desc)
    # occasion cut by the reset
    lost = s.occasion(8, 4.0, "lost")
    s.send_dci(lost, 0xDEAD, 0, 2, 40, rntis[0])
    s.add_occasion(lost, "lost")
    for job in range(2):
        occasion = s.occasion(8, 4.0, f"job{job}")
        s.send_dci(occasion, descs[job].job_tag, 0, 2, 40, rntis[job])
        s.send_dci(occasion, descs[job].job_tag, 4, 1, 60, rntis[1 - job])
        s.add_occasion(occasion, f"job{job}")
    s.setup["tail"] = 2
    s.events.append(("wait_beats", 20))
    s.events.append(("reset",))
    s.notes.append("reset after 20 of the 54 beats of the first occasion, whose rest is dropped; "
                   "after the reset descriptors 0 and 1 take the next two occasions")


# OCCASION NUMBERS
NUMBERED_ENTRIES = [(0, 1, 40, 1), (2, 1, 40, 2), (4, 0, 24, 3), (5, 0, 40, 1)]


def numbered_job(s, name, number, malformed=False):
    """A job of 6 CCEs expecting occasion number; returns its descriptor and occasion."""
    rntis = rnti_list(s, 2)
    desc = s.descriptor(6, NUMBERED_ENTRIES, rntis, occasion=number)
    occasion = s.occasion(6, 4.0, name)
    s.send_dci(occasion, desc.job_tag, 0, 1, 40, rntis[0])
    s.send_dci(occasion, desc.job_tag, 4, 0, 24, rntis[1], 6.0)
    if malformed:
        desc.num_rnti = 0
    s.place(desc)
    return desc, occasion


def numbered_beats(s, occasion, name, number):
    return s.beats_for(occasion.values, name, number=number)


@scenario
def occasion_wrap(s):
    # Running numbers through 255 to 0, with junk in tuser[8:1] after each first beat
    for job, number in enumerate((253, 254, 255, 0, 1)):
        _, occasion = numbered_job(s, f"job{job}", number)
        s.add_occasion(occasion, f"job{job}", number=number)
    s.setup["tail"] = 5


@scenario
def occasion_skipped(s):
    # Occasions 11 and 12 are never sent, so the first beat of 13 is ahead of jobs 11 and 12
    # (MALFORMED). Job 20 meets 147, 127 ahead, and job 147 decodes it.
    numbers = [10, 11, 12, 13, 20, 147]
    occasions = {}
    for job, number in enumerate(numbers):
        _, occasions[number] = numbered_job(s, f"job{job}", number, malformed=number == 12)
    s.add_beats(numbered_beats(s, occasions[10], "job0", 10))
    s.add_beats([Beat(0, 0, bytes(16), number=11)])
    for job, number in ((3, 13), (5, 147)):
        s.add_beats(numbered_beats(s, occasions[number], f"job{job}", number))
    s.setup["tail"] = len(numbers)
    s.notes.append("jobs 11, 12 and 20 end at the first beat of a later occasion, job 11 after a "
                   "stray beat that sets SYNC")


@scenario
def occasion_behind(s):
    # Stale occasions are dropped: a repeat of 5 before 6 (to its tlast), 4 without tlast right
    # before 7 (to the first beat of 7), 136 before 8 (128 behind) and 2 before the MALFORMED 9.
    numbers = [5, 6, 7, 8, 9, 10]
    occasions = {}
    for job, number in enumerate(numbers):
        _, occasions[number] = numbered_job(s, f"job{job}", number, malformed=number == 9)
    stale = s.occasion(6, 4.0, "stale").values

    def stale_beats(name, number, length, last=True):
        beats = s.beats_for(stale, name, number=number)[:length]
        beats[-1].tlast = int(last)
        return beats

    s.add_beats(numbered_beats(s, occasions[5], "job0", 5))
    s.add_beats(numbered_beats(s, occasions[5], "repeat5", 5))
    s.add_beats(numbered_beats(s, occasions[6], "job1", 6))
    s.add_beats(stale_beats("stale4", 4, 12, last=False))
    s.add_beats(numbered_beats(s, occasions[7], "job2", 7))
    s.add_beats(stale_beats("stale136", 136, 1))
    s.add_beats(numbered_beats(s, occasions[8], "job3", 8))
    s.add_beats(stale_beats("stale2", 2, 5))
    s.add_beats(numbered_beats(s, occasions[9], "job4", 9))
    s.add_beats(numbered_beats(s, occasions[10], "job5", 10))
    s.setup["tail"] = len(numbers)
    s.notes.append("every job decodes its own occasion, the stale ones set no flag")


@scenario
def occasion_late_after_timeout(s):
    # Two jobs are held and occasion 0 times out. A resent occasion 0 then meets job 1 and is
    # dropped, and occasion 1 comes long after the timeout value and still binds to job 1.
    numbers = [0, 1, 2]
    occasions = {}
    for job, number in enumerate(numbers):
        _, occasions[number] = numbered_job(s, f"job{job}", number)
    first = numbered_beats(s, occasions[0], "job0", 0)
    first[30].gap_before = 20000
    s.add_beats(first)
    resent = numbered_beats(s, occasions[0], "resent0", 0)
    resent[0].gap_before = 3000
    s.add_beats(resent)
    late = numbered_beats(s, occasions[1], "job1", 1)
    late[0].gap_before = 30000
    s.add_beats(late)
    s.add_beats(numbered_beats(s, occasions[2], "job2", 2))
    s.setup["tail"] = len(numbers)
    s.setup["stream_timeout"] = 2000
    s.notes.append("occasion 0 stalls 20000 cycles before beat 30 with a timeout of 2000, its rest "
                   "and a resent copy are dropped, occasion 1 starts 30000 cycles late")


@scenario
def occasion_kept_over_abort(s):
    # The first beat of occasion 2 ends job 1 and is kept with no job held. An abort follows,
    # and job 2, posted afterwards, must still take it.
    occasions = {}
    for job in range(3):
        _, occasions[job] = numbered_job(s, f"job{job}", job)
    for job in (0, 2):
        s.add_occasion(occasions[job], f"job{job}", number=job)
    s.setup["tail"] = 2
    s.events += [("wait_head", 2), ("wait_cycles", 100), ("write_reg", REG_CTRL, 3),
                 ("wait_cycles", 100), ("tail", 3)]
    s.notes.append("job 1 ends UNDERRUN at the first beat of occasion 2, which waits through an "
                   "abort with no job held and is decoded by job 2")


@scenario
def missing_tlast_numbered(s):
    def change(beats):
        beats[-1].tlast = 0
        return beats
    stream_pair(s, change, numbers=(41, 42))
    s.notes.append("occasion 41 has no tlast and the first beat of 42 follows it directly")


# DECODER CORNERS
@scenario
def all_zero_cce(s):
    rntis = rnti_list(s, 1)
    entries = [(0, 2, 40, 1), (4, 0, 40, 1), (5, 0, 24, 1), (6, 1, 60, 1), (8, 3, 40, 1)]
    desc = s.descriptor(16, entries, rntis)
    occasion = s.occasion(16, 4.0, "job0")
    s.send_dci(occasion, desc.job_tag, 0, 2, 40, rntis[0], 6.0)
    s.send_dci(occasion, desc.job_tag, 8, 3, 40, rntis[0], 2.0)
    occasion.set_cce(2, np.zeros(CCE_VALUES, dtype=np.int64))
    occasion.set_cce(10, np.zeros(CCE_VALUES, dtype=np.int64))
    for cce in (4, 5, 6, 7):
        occasion.set_cce(cce, np.zeros(CCE_VALUES, dtype=np.int64))
    outcomes = [decode_members(occasion.values, desc, [i])[1][0].outcome for i in range(5)]
    require(outcomes == [PASS, FAIL, FAIL, FAIL, PASS],
            f"all_zero_cce: outcomes {outcomes}, DCIs must pass and all-zero candidates fail")
    s.place(desc)
    s.add_occasion(occasion, "job0")
    s.setup["tail"] = 1
    s.notes.append("CCEs 2 and 10 are all zero inside DCI candidates, CCEs 4 to 7 are all zero")


@scenario
def two_rnti_match(s):
    rntis = rnti_list(s, 2)
    rntis[1] = rnti_partner(40, 2, rntis[0])
    entries = [(0, 2, 40, 3), (4, 2, 60, 3), (8, 1, 40, 3), (0, 2, 40, 2), (8, 1, 40, 1)]
    desc = s.descriptor(12, entries, rntis)

    def wanted(occasion):
        _, records = decode_members(occasion.values, desc, [0, 3])
        return records[0].multiple_match and records[1].outcome == PASS

    dcis = [(0, rntis[0], 0.0), (1, rntis[1], 1.0), (2, rntis[0], 2.0)]
    occasion = search_occasion(s, desc, 2.0, "job0", dcis, wanted)
    s.place(desc)
    s.add_occasion(occasion, "job0")
    s.setup["tail"] = 1
    s.notes.append("candidate 0 passes both RNTIs on two paths, candidate 3 selects the second path")


@scenario
def repetition(s):
    rntis = rnti_list(s, 2)
    entries = [(0, 3, 40, 1), (8, 3, 140, 2), (16, 4, 60, 3), (0, 4, 40, 1), (32, 4, 1, 1)]
    require(all(build_code(size, level).mode == REPETITION for _, level, size, _ in entries),
            "repetition: a candidate is not rate matched by repetition")
    desc = s.descriptor(48, entries, rntis)
    occasion = s.occasion(48, -2.0, "job0")
    s.send_dci(occasion, desc.job_tag, 0, 3, 40, rntis[0], 0.0)
    s.send_dci(occasion, desc.job_tag, 8, 3, 140, rntis[1], 3.0)
    s.send_dci(occasion, desc.job_tag, 16, 4, 60, rntis[0], -4.0)
    s.send_dci(occasion, desc.job_tag, 32, 4, 1, rntis[0], -6.0)
    s.place(desc)
    s.add_occasion(occasion, "job0")
    s.setup["tail"] = 1
    s.notes.append("candidate 3 (AL16 at CCE 0) covers the AL8 DCI of candidate 0 and noise")


@scenario
def punct_short_switch(s):
    rntis = rnti_list(s, 1)
    # AL1 switches above A = 23, AL2 above A = 70
    for name, level, sizes in (("al1", 0, (22, 23, 24, 25)), ("al2", 1, (69, 70, 71, 72))):
        modes = [build_code(size, level).mode for size in sizes]
        require(modes == [PUNCTURING, PUNCTURING, SHORTENING, SHORTENING],
                f"punct_short_switch: {name} modes {modes}")
        below, above = (node_program(build_code(size, level)) for size in sizes[1:3])
        require(below != above, f"punct_short_switch: {name} keeps its node program across the switch")
        entries = [(2 * i * (level + 1), level, size, 1) for i, size in enumerate(sizes)]
        simple_job(s, name, 8 * (level + 1), entries, rntis,
                   [(i, 0) for i in range(4)], es_n0_db=6.0)
    s.setup["tail"] = 2


@scenario
def smallest_dci(s):
    rntis = rnti_list(s, 1)
    groups = [(1, 2, 3, 4), (5, 6, 7, 8), (9, 10, 11, 12)]
    # The padding bits must reach the node program, so that a fast node holds frozen padding.
    require(all(padding_shapes_program(size, level) for sizes in groups for size in sizes
                if size < 12 for level in (0, 1)),
            "smallest_dci: the padding does not change a node program")
    for job, sizes in enumerate(groups):
        entries = [(i, 0, size, 1) for i, size in enumerate(sizes)]
        entries += [(4 + 2 * i, 1, size, 1) for i, size in enumerate(sizes)]
        dcis = [(i, 0, 3.0) for i in range(4)] + [(4 + i, 0, 0.0) for i in range(0, 4, 2)]
        desc = s.descriptor(12, entries, rntis)
        occasion = s.occasion(12, 3.0, f"job{job}")
        for cand, rnti_index, snr in dcis:
            entry = desc.candidates[cand]
            s.send_dci(occasion, desc.job_tag, entry.first_cce, entry.al_log2, entry.dci_size,
                       rntis[rnti_index], snr)
        s.place(desc)
        s.add_occasion(occasion, f"job{job}")
    s.setup["tail"] = 3


@scenario
def merged(s):
    s.setup["ring_base"] = 0x12_3456_7800
    rntis = rnti_list(s, 4)
    rntis[2] = rnti_partner(40, 2, rntis[1])
    entries = [
        (0, 2, 40, 0x1), (0, 2, 40, 0x2), (0, 2, 40, 0x4), (0, 2, 40, 0x6), (0, 2, 40, 0xF),
        (4, 1, 40, 0x8), (6, 1, 60, 0x1), (4, 1, 40, 0x1), (4, 1, 40, 0x9),
        (0, 2, 60, 0x2),
    ]
    desc = s.descriptor(8, entries, rntis)

    def wanted(occasion):
        _, records = decode_members(occasion.values, desc, [0, 1, 2, 3, 4])
        return records[2].outcome == PASS and records[2].confidence == 0 and records[3].multiple_match

    dcis = [(1, rntis[1], 0.0), (5, rntis[3], 4.0)]
    occasion = search_occasion(s, desc, 4.0, "job0", dcis, wanted)
    s.place(desc)
    s.add_occasion(occasion, "job0")
    s.setup["tail"] = 1
    s.notes.append("candidates 0 to 4 and 5, 7, 8 form two decodes, each member with its own mask")


# DUPLICATE REMOVAL
def dup_members(s, desc, values, members):
    """Records of the given candidates, each decoded alone."""
    return [decode_members(values, desc, [i])[1][0] for i in members]


def superpose(occasion, first_cce, bits, es_n0_db, rng):
    """Add a second codeword onto CCEs that already carry one, so that both can decode."""
    start = CCE_VALUES * first_cce
    extra = quantize(transmit(bits, es_n0_db, rng), es_n0_db)
    occasion.values[start: start + bits.size] = np.clip(
        occasion.values[start: start + bits.size] + extra, SOFT_MIN, SOFT_MAX)


def dup_payload(s, name, attempt, size):
    return s.rng("payload", name, attempt).integers(0, 2, size).astype(np.uint8)


@scenario
def dup_al8_al16(s):
    # An AL16 codeword of 40 bits repeats its N = 512 mother code, so its first eight CCEs are the
    # AL8 codeword of the same DCI. The draw is chosen so that AL16 wins on confidence.
    rntis = rnti_list(s, 2)
    entries = [(0, 3, 40, 1), (0, 3, 40, 3), (0, 4, 40, 1), (0, 2, 40, 1), (16, 3, 40, 2),
               (16, 4, 40, 2)]
    desc = s.descriptor(32, entries, rntis, dup_enable=1)
    for attempt in range(200):
        occasion = s.occasion(32, 2.0, "job0", attempt)
        payload = dup_payload(s, "job0", attempt, 40)
        occasion.place_dci(0, 4, payload, rntis[0], -2.0)
        records = dup_members(s, desc, occasion.values, [0, 2])
        if all(r.outcome == PASS for r in records) and records[0].confidence < records[1].confidence:
            break
    else:
        raise RuntimeError("dup_al8_al16: no draw decodes at both levels")
    s.sent.setdefault(desc.job_tag, []).append((0, 4, 40, rntis[0], payload))
    s.place(desc)
    s.add_occasion(occasion, "job0")
    s.setup["tail"] = 1
    s.notes.append("one DCI at AL16 on CCE 0, found again by the two AL8 candidates on CCE 0 "
                   "(one decode of two members), which are not duplicates of each other")


@scenario
def dup_three_levels(s):
    # The AL4 codeword of the same DCI is added onto CCEs 4 to 7 of the AL16 codeword, so that
    # all three levels decode it. Confidence rises with the level, so the AL4 record is beaten by
    # two records and names the AL8 one, itself a duplicate.
    rntis = rnti_list(s, 1)
    entries = [(4, 2, 40, 1), (0, 3, 40, 1), (0, 4, 40, 1), (8, 2, 40, 1)]
    desc = s.descriptor(16, entries, rntis, dup_enable=1)
    for attempt in range(200):
        occasion = s.occasion(16, 2.0, "job0", attempt)
        payload = dup_payload(s, "job0", attempt, 40)
        occasion.place_dci(0, 4, payload, rntis[0], -2.0)
        superpose(occasion, 4, encode_dci(payload, rntis[0], 2), -2.0, s.rng("al4", attempt))
        records = dup_members(s, desc, occasion.values, [0, 1, 2])
        confidences = [r.confidence for r in records]
        if all(r.outcome == PASS for r in records) and confidences[0] < confidences[1] < confidences[2]:
            break
    else:
        raise RuntimeError("dup_three_levels: no draw decodes at all three levels")
    s.sent.setdefault(desc.job_tag, []).append((0, 4, 40, rntis[0], payload))
    s.place(desc)
    s.add_occasion(occasion, "job0")
    s.setup["tail"] = 1
    s.notes.append("one DCI found at AL4 on CCE 4, AL8 on CCE 0 and AL16 on CCE 0, with "
                   "confidence rising with the level")


@scenario
def dup_equal_confidence(s):
    # With the second half of an AL16 candidate all zero, it recovers exactly the LLRs of the
    # AL8 candidate on the same first CCE, so both records tie on confidence.
    rntis = rnti_list(s, 1)
    entries = [(0, 4, 40, 1), (0, 3, 40, 1), (16, 3, 40, 1), (16, 4, 40, 1)]
    desc = s.descriptor(32, entries, rntis, dup_enable=1)
    occasion = s.occasion(32, 4.0, "job0")
    for first in (0, 16):
        s.send_dci(occasion, desc.job_tag, first, 4, 40, rntis[0])
        for cce in range(first + 8, first + 16):
            occasion.set_cce(cce, np.zeros(CCE_VALUES, dtype=np.int64))
    records = dup_members(s, desc, occasion.values, range(4))
    if not (all(r.outcome == PASS for r in records) and records[0].confidence == records[1].confidence):
        raise RuntimeError("dup_equal_confidence: the pairs do not tie")
    s.place(desc)
    s.add_occasion(occasion, "job0")
    s.setup["tail"] = 1
    s.notes.append("two pairs of AL16 and AL8 passes on CCEs 0 and 16 with equal confidence, the "
                   "lower index is kept in each")


@scenario
def dup_disabled(s):
    # The three previous occasions again, each under a descriptor with dup_enable clear.
    for name in ("dup_al8_al16", "dup_three_levels", "dup_equal_confidence"):
        part = Scenario(name, s.seed)
        SCENARIOS[name](part)
        desc = Descriptor.from_bytes(b"".join(
            part.memory[part.setup["ring_base"] + offset] for offset in range(0, DESCRIPTOR_BYTES, 16)))
        entries = desc.candidates[: desc.num_cand]
        mine = s.descriptor(desc.num_cce, entries, desc.rnti[: desc.num_rnti], dup_enable=0)
        s.place(mine)
        s.add_beats(part.beats)
        s.sent.setdefault(mine.job_tag, []).extend(part.sent[desc.job_tag])
    s.setup["tail"] = 3
    s.notes.append("the duplicate scenarios' occasions with dup_enable 0, so no record is flagged")
def record_fields(record):
    payload = b"" if record.payload is None else bytes(np.asarray(record.payload, dtype=np.uint8))
    return (record.outcome, record.rnti_index, record.multiple_match, record.metric,
            record.confidence, payload)


def without_rerank(result):
    """The decode as it would end without the final re-rank, with the paths in rank order."""
    inverse = np.argsort(result.order)
    return DecodeResult(result.metrics[inverse], result.alive[inverse], result.payloads[inverse],
                        result.offset, result.early_end, np.arange(inverse.size))


@scenario
def rerank_tail(s):
    # Shortening freezes the last positions of the code, so RATE0 nodes follow the last split. At
    # the soft-value scale of the other tests their LLRs stay positive and add nothing, so the
    # DCI's soft values are scaled by ten and clipped, as a demapper with a large output scale
    # would give them. The draw is kept when skipping the final re-rank changes a record.
    rntis = rnti_list(s, 2)
    rntis[1] = rnti_partner(71, 1, rntis[0])
    entries = [(0, 1, 71, 0x3), (0, 1, 71, 0x1), (0, 1, 71, 0x2), (2, 0, 40, 0x1)]
    desc = s.descriptor(4, entries, rntis)
    members = [0, 1, 2]
    span = slice(0, 2 * CCE_VALUES)
    for attempt in range(4000):
        occasion = s.occasion(4, 3.0, "job0", attempt)
        snr = float(s.rng("snr", attempt).uniform(0.0, 4.0))
        payload = s.rng("payload", "job0", attempt).integers(0, 2, 71).astype(np.uint8)
        occasion.place_dci(0, 1, payload, rntis[0], snr)
        occasion.values[span] = np.clip(10 * occasion.values[span], -32, 31)
        result, records = decode_members(occasion.values, desc, members)
        if result.early_end:
            continue
        plain = without_rerank(result)
        changed = []
        for record, index in zip(records, members):
            entry = desc.candidates[index]
            unranked = select_member(plain, entry.rnti_mask, desc.rnti, entry.dci_size)
            changed.append(record_fields(record) != record_fields(unranked))
        if any(changed):
            break
    else:
        raise RuntimeError("rerank_tail: no draw where the final re-rank changes a record")
    require(build_code(71, 1).mode == SHORTENING, "rerank_tail: the candidate is not shortened")
    s.sent.setdefault(desc.job_tag, []).append((0, 1, 71, rntis[0], payload))
    s.place(desc)
    s.add_occasion(occasion, "job0")
    s.setup["tail"] = 1
    order = " ".join(str(int(q)) for q in result.order)
    s.notes.append(f"draw {attempt}: final order by rank {order}, records of candidates "
                   f"{[i for i, c in zip(members, changed) if c]} change without the re-rank")


# PERFORMANCE
@scenario
def perf_candidate(s):
    rntis = rnti_list(s, 1)
    simple_job(s, "job0", 4, [(0, 2, 140, 1)], rntis, [(0, 0)], es_n0_db=3.0)
    s.setup["tail"] = 1
    for key in ("ar_stall", "aw_stall", "w_stall", "b_stall", "r_stall", "stream_stall"):
        s.setup[key] = 0
    s.setup["mem_latency_min"] = s.setup["mem_latency_max"] = 16


@scenario
def perf_job(s):
    test_plan_job(s, osd_enable=1)


@scenario
def perf_job_no_osd(s):
    test_plan_job(s, osd_enable=0)


def test_plan_job(s, osd_enable):
    s.junk_bits = False
    rntis = rnti_list(s, 8)
    entries = []
    placements = {4: [0, 16], 3: [32, 40, 48, 56], 2: [64, 68, 72, 76, 80, 84],
                  1: [88, 90, 92, 94, 96, 98], 0: [100, 104, 108, 112, 116, 120]}
    entries = [(first, level, size, 0xFF) for size in (40, 60) for level in (0, 1, 2, 3, 4)
               for first in placements[level]]
    desc = s.descriptor(128, entries, rntis, osd_enable=osd_enable, osd_rnti_mask=0xFF,
                        cycle_budget=24000)
    occasion = s.occasion(128, 2.0, "job0")
    s.send_dci(occasion, desc.job_tag, 64, 2, 40, rntis[2])
    s.send_dci(occasion, desc.job_tag, 32, 3, 60, rntis[5])
    s.send_dci(occasion, desc.job_tag, 112, 0, 60, rntis[7], 5.0)
    s.place(desc)
    s.add_occasion(occasion, "job0")
    s.setup["tail"] = 1
    for key in ("ar_stall", "aw_stall", "w_stall", "b_stall", "r_stall", "stream_stall"):
        s.setup[key] = 0
    s.setup["mem_latency_min"] = s.setup["mem_latency_max"] = 16
    s.setup["osd_threshold"] = 0x0800
    s.setup["osd_floor"] = 64


@scenario
def records_cross_4k(s):
    # Job 0 starts five records below a 4 KiB boundary, so its first burst is cut there. Job 1
    # ends exactly on one, and job 2 starts on one.
    rntis = rnti_list(s, 2)
    entries = [(2 * i, 1, 40, 3) for i in range(20)]
    page = 0x05_0000_0000
    for job, result_addr in enumerate((page + 0x1000 - 5 * RECORD_BYTES,
                                       page + 0x3000 - 20 * RECORD_BYTES, page + 0x5000)):
        desc = s.descriptor(40, entries, rntis, result_addr=result_addr)
        occasion = s.occasion(40, 3.0, f"job{job}")
        s.send_dci(occasion, desc.job_tag, 4 * job, 1, 40, rntis[job % 2])
        s.place(desc)
        s.add_occasion(occasion, f"job{job}")
    s.setup["tail"] = 3


# RANDOM
LEVEL_SNR_DB = {0: 4.0, 1: 1.0, 2: -2.0, 3: -5.0, 4: -8.0}


def random_job(s, job, max_candidates, number=0):
    rng = s.rng("job", job)
    num_rnti = int(rng.integers(1, 9))
    rntis = rnti_list(s, num_rnti, job)
    num_cce = int(rng.choice([8, 16, 24, 32, 48, 64, 96, 128]))
    sizes = sorted({int(x) for x in rng.integers(1, 141, int(rng.integers(1, 5)))})
    num_cand = int(rng.integers(1, max_candidates + 1))
    entries = []
    for _ in range(num_cand):
        if entries and rng.random() < 0.1:
            first, level, size, _ = entries[int(rng.integers(0, len(entries)))]
        else:
            level = int(rng.choice(5, p=[0.3, 0.25, 0.2, 0.15, 0.1]))
            span = 1 << level
            size = int(rng.choice(sizes))
            if span > num_cce:
                level = int(np.log2(num_cce))
                span = 1 << level
            first = span * int(rng.integers(0, num_cce // span))
        mask = int(rng.integers(1, 1 << num_rnti))
        entries.append((first, level, size, mask))
    desc = s.descriptor(num_cce, entries, rntis, occasion=number)
    if rng.random() < 0.3:
        desc.result_addr |= int(rng.integers(1, 1 << 24)) << 40
    occasion = s.occasion(num_cce, float(rng.uniform(-6, 6)), f"job{job}")
    used = np.zeros(num_cce, dtype=bool)
    for i in rng.permutation(num_cand):
        first, level, size, mask = entries[i]
        span = 1 << level
        if used[first: first + span].any() or rng.random() < 0.4:
            continue
        if size + 24 > CCE_VALUES * span and max(size, 12) + 24 > CCE_VALUES * span:
            continue
        bits = [r for r in range(num_rnti) if (mask >> r) & 1]
        rnti = rntis[int(rng.choice(bits))]
        snr = LEVEL_SNR_DB[level] + float(rng.uniform(-1.0, 4.0))
        s.send_dci(occasion, desc.job_tag, first, level, size, rnti, snr)
        used[first: first + span] = True
    s.place(desc)
    s.add_occasion(occasion, f"job{job}", number=number)
    s.gap(int(rng.integers(0, 200)))


@scenario
def random_jobs(s):
    rng = s.rng("shape")
    s.setup["ring_base"] = int(rng.integers(0, 1 << 32)) << 8
    s.setup["ring_size"] = int(rng.integers(2, 16))
    jobs = 3
    first_number = int(s.rng("occasion").integers(0, 256))
    for job in range(jobs):
        random_job(s, job, 48 if (job == 0 and s.seed % 4 == 0) else 12, (first_number + job) % 256)
    s.setup["tail"] = jobs
    for key in ("ar_stall", "aw_stall", "w_stall", "b_stall", "r_stall", "stream_stall"):
        s.setup[key] = int(rng.integers(0, 60))


# CONTROL AND ERRORS
def read_regs(s, *offsets):
    """Register reads whose values the model fills in at that point of the run."""
    s.events.extend(("read_reg", offset, None) for offset in offsets)


def cut_occasion(s, occasion, name, beat, gap):
    """An occasion that stalls for gap cycles before the given beat."""
    beats = s.beats_for(occasion.values, name)
    beats[beat].gap_before = gap
    s.add_beats(beats)
    return beats


@scenario
def write_error(s):
    rntis = rnti_list(s, 2)
    entries = [(0, 2, 40, 3), (4, 1, 60, 3), (6, 0, 40, 1)]
    descs = [simple_job(s, f"job{job}", 8, entries, rntis, [(0, job % 2), (1, 1 - job % 2)])[0]
             for job in range(3)]
    s.setup["tail"] = 1
    s.events.append(("write_error", descs[0].result_addr + RECORD_BYTES))
    s.events.append(("write_error", descs[1].status_addr))
    for head in (1, 2):
        s.events += [("wait_head", head), ("wait_cycles", 100), ("forbid_fetch",), ("tail", head + 1),
                     ("wait_cycles", 600)]
        read_regs(s, REG_STATUS, REG_CTRL, REG_ERROR, REG_IRQ_STATUS, REG_RING_HEAD)
        s.events += [("write_reg", REG_IRQ_STATUS, IRQ_ERROR), ("allow_fetch",), ("write_reg", REG_CTRL, 1)]
    s.notes.append("record 1 of job 0 and the status of job 1 are answered SLVERR, each halts the engine "
                   "and the next job is posted while halted")


@scenario
def disable_idle(s):
    rntis = rnti_list(s, 1)
    entries = [(0, 2, 40, 1), (4, 1, 40, 1)]
    for job in range(3):
        simple_job(s, f"job{job}", 8, entries, rntis, [(job % 2, 0)])
    s.beats[0].gap_before = 3000
    s.setup["tail"] = 3
    s.events += [
        ("wait_cycles", 400), ("write_reg", REG_CTRL, 0), ("forbid_fetch",),
        ("read_reg", REG_STATUS, 2 << 2), ("read_reg", REG_CTRL, 0),
        ("wait_head", 2), ("wait_cycles", 400),
        ("read_reg", REG_STATUS, 1), ("read_reg", REG_RING_HEAD, 2),
        ("allow_fetch",), ("write_reg", REG_CTRL, 1),
    ]
    # the two jobs held when ENABLE is cleared still complete, which the model does not track
    s.model_events = [("wait_head", 2), ("write_reg", REG_CTRL, 0), ("write_reg", REG_CTRL, 1)]
    s.notes.append("ENABLE is cleared with jobs 0 and 1 held and waiting for their occasions, "
                   "job 2 is fetched only after ENABLE is set again")


@scenario
def registers(s):
    s.setup["register_setup"] = 0
    rntis = rnti_list(s, 2)
    entries = [(0, 2, 40, 1), (4, 1, 60, 3), (6, 0, 40, 2)]
    simple_job(s, "clean", 8, entries, rntis, [(0, 0), (1, 1)], es_n0_db=4.0)
    bad = s.descriptor(8, entries, rntis, num_rnti=9)
    s.place(bad)
    s.add_occasion(s.occasion(8, 4.0, "malformed"), "malformed")
    short = s.descriptor(8, entries, rntis)
    occasion = s.occasion(8, 4.0, "short")
    s.send_dci(occasion, short.job_tag, 0, 2, 40, rntis[0])
    s.place(short)
    beats = s.beats_for(occasion.values, "short")[:30]
    beats[-1].tlast = 1
    s.add_beats(beats)

    listed = ([REG_ID, REG_CTRL, REG_STATUS, REG_RING_BASE_LO, REG_RING_BASE_HI, REG_RING_SIZE,
               REG_RING_HEAD, REG_RING_TAIL, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_STREAM_TIMEOUT,
               REG_ERROR] + list(COUNTERS.values()) + OSD_ACCEPT_REGS + ESC_THRESHOLD_REGS
              + REJECT_THRESHOLD_REGS + [REG_PBCH_FLOOR])
    # 0x034 and 0x038 held the single OSD threshold and floor, the OSD class table ends at 0x0CC,
    # the escalation table at 0x124, the rejection table at 0x18C and PBCH_FLOOR is at 0x190
    unlisted = [0x00C, 0x034, 0x038, 0x03C, 0x064, 0x07C, 0x0D0, 0x0FC, 0x128, 0x13C, 0x194, 0x7FC,
                0xFFC]
    read_write = [REG_RING_BASE_LO, REG_RING_BASE_HI, REG_RING_SIZE, REG_RING_TAIL, REG_IRQ_ENABLE,
                  REG_STREAM_TIMEOUT] + OSD_ACCEPT_REGS + ESC_THRESHOLD_REGS + REJECT_THRESHOLD_REGS
    read_write += [REG_PBCH_FLOOR]
    read_only = [REG_ID, REG_STATUS, REG_RING_HEAD, REG_ERROR] + list(COUNTERS.values())

    # reset values
    read_regs(s, *listed, *unlisted, 0x002, 0x023)

    # read-only and unlisted offsets
    s.events += [("write_reg", offset, 0xFFFFFFFF) for offset in read_only + unlisted]
    read_regs(s, *listed, *unlisted)

    # read-write fields
    for value in (0xFFFFFFFF, 0x5A5A5A5A, 0):
        s.events += [("write_reg", offset, value) for offset in read_write]
        read_regs(s, *read_write)

    # each class entry on its own, so a write that reaches another entry shows
    for index, offset in enumerate(OSD_ACCEPT_REGS):
        s.events.append(("write_reg", offset, 0x10001 * (index + 1) + 0x0A0A0))
    read_regs(s, *OSD_ACCEPT_REGS)

    # byte strobes
    s.events += [
        ("write_strb", reg_osd_threshold(0), 0x1234A5C3, 0x1), ("write_strb", reg_osd_threshold(9), 0x12345678, 0x2),
        ("write_strb", reg_osd_floor(0), 0xFFFFFFFF, 0x4), ("write_strb", reg_osd_floor(9), 0xFFFFFFFF, 0x0),
        ("write_strb", REG_STREAM_TIMEOUT, 0xAABBCCDD, 0xA), ("write_strb", REG_RING_BASE_LO, 0x12345678, 0xC),
        ("write_strb", REG_RING_BASE_HI, 0x0000BEAB, 0x1), ("write_strb", REG_RING_SIZE, 0x0505, 0x2),
        ("write_strb", REG_IRQ_ENABLE, 0x0300, 0x2), ("write_strb", REG_IRQ_ENABLE, 0x0102, 0x1),
        ("write_strb", REG_CTRL, 0x1, 0xE), ("write_reg", REG_CTRL, 0x2),
        ("write_reg", reg_osd_floor(5) + 3, 0x0BEE),
    ]
    read_regs(s, *read_write, REG_CTRL, reg_osd_floor(5) + 2)

    # setup and three jobs: clean, MALFORMED, UNDERRUN
    ring_base = s.setup["ring_base"]
    s.events += [
        ("write_reg", REG_RING_BASE_LO, ring_base & 0xFFFFFFFF), ("write_reg", REG_RING_BASE_HI, ring_base >> 32),
        ("write_reg", REG_RING_SIZE, 4), ("write_reg", REG_STREAM_TIMEOUT, 0),
        ("write_reg", REG_IRQ_ENABLE, 0), ("write_reg", REG_CTRL, 1),
        ("tail", 3), ("wait_head", 3), ("wait_cycles", 50),
    ]
    read_regs(s, *COUNTERS.values(), REG_STATUS, REG_RING_HEAD, REG_CTRL, REG_IRQ_STATUS)

    # interrupt line against IRQ_STATUS and IRQ_ENABLE, with W1C clears
    for step in [("write_reg", REG_IRQ_ENABLE, IRQ_MALFORMED), ("write_reg", REG_IRQ_STATUS, 0),
                 ("write_strb", REG_IRQ_STATUS, 0xF, 0x2), ("write_reg", REG_IRQ_STATUS, IRQ_MALFORMED),
                 ("write_reg", 0x02A, IRQ_STREAM), ("write_reg", REG_IRQ_STATUS, 0xF)]:
        s.events += [step, ("wait_cycles", 8)]
        read_regs(s, REG_IRQ_STATUS, 0x029)
    s.notes.append("register reset values, access types and strobes, then a clean, a MALFORMED and an "
                   "UNDERRUN job for the counters and the interrupt line")


def abort_jobs(s, names):
    """Jobs for the abort runs; returns the beat count of each occasion."""
    rntis = rnti_list(s, 3)
    long_entries = [(0, 2, 40, 1), (4, 1, 60, 3), (16, 3, 60, 3), (40, 2, 40, 2), (60, 0, 24, 4)]
    heavy_entries = ([(0, 4, 140, 7)] + [(8 * i, 3, 100, 3) for i in range(2)]
                     + [(4 * i, 2, 60, 5) for i in range(4)] + [(2 * i, 1, 40, 6) for i in range(8)])
    shapes = {"long": (64, long_entries), "heavy": (16, heavy_entries),
              "last": (8, [(0, 2, 40, 1), (4, 1, 60, 2), (6, 0, 24, 4)])}
    lengths = []
    for job, kind in enumerate(names):
        name = f"{kind}{job}"
        num_cce, entries = shapes[kind]
        desc = s.descriptor(num_cce, entries, rntis)
        occasion = s.occasion(num_cce, 3.0, name)
        for cand in range(0, len(entries), 2):
            first, level, size, mask = entries[cand]
            rnti = rntis[(mask & -mask).bit_length() - 1]
            if level < 4 or cand == 0:
                s.send_dci(occasion, desc.job_tag, first, level, size, rnti)
        s.place(desc)
        if kind == "long":
            lengths.append(len(cut_occasion(s, occasion, name, 150, 3000)))
        else:
            lengths.append(len(s.add_occasion(occasion, name)))
    # the model runs the jobs without the aborts, and the testbench accepts ABORTED where timing decides
    s.model_setup = {"tail": len(names)}
    s.model_events = []
    s.register_masks[COUNTERS["passes"]] = 0
    return lengths


@scenario
def abort(s):
    lengths = abort_jobs(s, ["long", "heavy", "long", "last"])
    s.setup["tail"] = 1
    s.setup["abortable_jobs"] = 0x7
    s.setup["aborted_jobs"] = 0x5
    s.events += [
        ("wait_stream", 60), ("write_reg", REG_CTRL, 3), ("wait_head", 1), ("read_reg", REG_CTRL, 1),
        ("tail", 3), ("wait_stream", lengths[0] + lengths[1] + 20), ("write_reg", REG_CTRL, 3),
        ("wait_head", 3), ("tail", 4),
    ]
    s.notes.append("abort in the stream of job 0, then with job 1 decoding and job 2 in its stream; "
                   "job 3 follows the dropped beats")


@scenario
def abort_decoding(s):
    lengths = abort_jobs(s, ["heavy", "last"])
    s.setup["tail"] = 1
    s.setup["abortable_jobs"] = 0x1
    delay = [20, 3000, 3900, 1500, 4300][s.seed % 5]
    s.events += [("wait_stream", lengths[0]), ("wait_cycles", delay), ("write_reg", REG_CTRL, 3),
                 ("wait_head", 1), ("tail", 2)]
    s.notes.append(f"abort {delay} cycles after the last beat of job 0, while it decodes or writes back; "
                   "job 1 is posted afterwards")



@scenario
def abort_idle(s):
    rntis = rnti_list(s, 2)
    entries = [(0, 2, 40, 1), (4, 1, 60, 3), (6, 0, 24, 2)]
    for job in range(3):
        desc = s.descriptor(8, entries, rntis)
        occasion = s.occasion(8, 4.0, f"job{job}")
        s.send_dci(occasion, desc.job_tag, 0, 2, 40, rntis[0])
        s.send_dci(occasion, desc.job_tag, 4, 1, 60, rntis[1])
        s.place(desc)
        s.add_occasion(occasion, f"job{job}")
        if job < 2:
            # a tlast among the stray beats must not end the drop
            stray = s.beats_for(np.zeros(48, dtype=np.int64), "stray", job)
            stray[0].tuser = 0
            stray[1].tlast = 1
            stray[2].tlast = 0
            s.add_beats(stray)
    s.setup["tail"] = 1

    # abort and keep fetching
    s.events += [("wait_head", 1), ("wait_cycles", 50)]
    read_regs(s, REG_STATUS)
    s.events += [("write_reg", REG_CTRL, 3)]
    read_regs(s, REG_CTRL)
    s.events += [("tail", 2), ("wait_head", 2), ("wait_cycles", 50)]
    read_regs(s, REG_IRQ_STATUS, COUNTERS["stream_errors"])

    # abort and stop with a descriptor posted while ENABLE is clear
    s.events += [("write_reg", REG_CTRL, 0), ("forbid_fetch",), ("tail", 3), ("wait_cycles", 300),
                 ("write_reg", REG_CTRL, 2)]
    read_regs(s, REG_CTRL, REG_STATUS, REG_RING_HEAD)
    s.events += [("allow_fetch",), ("write_reg", REG_CTRL, 1)]
    s.notes.append("aborts with no job held, each followed by three beats without tuser, one of them "
                   "with tlast; jobs 1 and 2 must see no SYNC")


@scenario
def reset_in_fetch(s):
    rntis = rnti_list(s, 2)
    entries = [(0, 2, 40, 3), (8, 3, 60, 3), (20, 1, 40, 1)]
    descs = []
    for job in range(2):
        desc = s.descriptor(64, entries, rntis)
        s.place(desc)
        descs.append(desc)
    runs = [(0, "first0"), (1, "cut1"), (0, "second0"), (1, "second1")]
    for job, name in runs:
        occasion = s.occasion(64, 4.0, name)
        s.send_dci(occasion, descs[job].job_tag, 0, 2, 40, rntis[job])
        s.send_dci(occasion, descs[job].job_tag, 8, 3, 60, rntis[1 - job])
        if name == "cut1":
            cut_occasion(s, occasion, name, 300, 5000)
        else:
            s.add_occasion(occasion, name)
    s.setup["tail"] = 2
    s.setup["mem_latency_min"] = s.setup["mem_latency_max"] = 8
    s.setup["r_stall"] = 0
    s.events += [("wait_cycles", 12), ("wait_beats", 0), ("reset",),
                 ("wait_head", 1), ("wait_beats", 10), ("reset",)]
    s.notes.append("a reset while descriptor 0 is read, then a reset in the occasion of job 1, "
                   "after which both jobs run again on the next two occasions")


@scenario
def reset_in_writeback(s):
    rntis = rnti_list(s, 2)
    cut_entries = [(cce, 0, 20, 1 + cce % 3) for cce in range(16)] + [(cce, 1, 20, 3) for cce in range(0, 16, 2)]
    cut = s.descriptor(16, cut_entries, rntis)
    cut_occasion = s.occasion(16, 4.0, "cut")
    for first, al_log2, rnti in ((0, 1, 0), (5, 0, 1), (9, 0, 0), (12, 1, 1)):
        s.send_dci(cut_occasion, cut.job_tag, first, al_log2, 20, rntis[rnti])
    s.place(cut, slot=0)
    s.add_occasion(cut_occasion, "cut")

    # slot 1 is read during the cut write-back and again after the reset, slot 0 then gets a new job
    after = s.descriptor(8, [(0, 2, 40, 3), (4, 1, 60, 3), (6, 0, 24, 2)], rntis)
    after_occasion = s.occasion(8, 4.0, "after")
    s.send_dci(after_occasion, after.job_tag, 0, 2, 40, rntis[1])
    s.send_dci(after_occasion, after.job_tag, 4, 1, 60, rntis[0])
    s.add_occasion(after_occasion, "after")
    fetched = s.descriptor(8, [(0, 3, 60, 1), (0, 1, 40, 2), (4, 0, 24, 3)], rntis)
    fetched_occasion = s.occasion(8, 4.0, "fetched")
    s.send_dci(fetched_occasion, fetched.job_tag, 0, 3, 60, rntis[0])
    s.place(fetched, slot=1)
    s.add_occasion(fetched_occasion, "fetched")

    # B and R are held back hardest, so that a record burst with all its data in still waits for B
    # while descriptor 1 is read
    s.setup.update(tail=0, mem_latency_min=16, mem_latency_max=16, ar_stall=20, aw_stall=50, w_stall=70,
                   b_stall=90, r_stall=90)
    s.events += [("tail", 1), ("wait_writes", 1), ("tail", 2), ("wait_reads", 1), ("wait_answers", 1),
                 ("reset",)]
    s.events += [("write_mem", addr, data) for addr, data in s.descriptor_lines(after, 0)]
    s.events.append(("tail", 2))
    s.notes.append("reset while descriptor 1 is read and a record burst of job 0 waits for B; job 0's "
                   "records and status are not compared, and after the reset a new descriptor in slot 0 "
                   "and descriptor 1 run on the next two occasions")

# STOP BEFORE A RATE0 NODE
_leaky_decoder = []


def leaky_decode(code, channel, rnti_values, union_mask):
    """The bit-exact decode, except that an early end lets one RATE0 node that follows it add
    its penalty first, as a list manager would that took the node's metric update after the
    stop. Built once from the model's own source, so that both decoders differ in that alone."""
    if not _leaky_decoder:
        from . import fast_decoder
        with open(fast_decoder.__file__) as source_file:
            source = source_file.read()
        source = source.replace("from .", "from rwb_model.").replace("cache=True", "cache=False")
        loop = "    for node in range(node_kind.size):\n        node_type = node_kind[node]\n"
        stop = "            early_end = True\n            break\n"
        require(loop in source and stop in source, "leaky_decode: the decoder loop has changed")
        source = source.replace(loop, "    stop_pending = False\n    stop_leaked = False\n" + loop
                                + "        if stop_pending:\n"
                                + "            if node_type != RATE0 or stop_leaked:\n"
                                + "                break\n"
                                + "            stop_leaked = True\n")
        source = source.replace(stop, "            early_end = True\n            stop_pending = True\n"
                                      "            continue\n")
        namespace = {"__name__": "rwb_model.leaky_decoder"}
        exec(compile(source, "leaky_decoder", "exec"), namespace)
        _leaky_decoder.append(namespace)
    from .crc import rnti_mask_word
    namespace = _leaky_decoder[0]
    masks = np.array([rnti_mask_word(int(r)) for r in rnti_values], dtype=np.int64)
    metrics, alive, payloads, offset, early_end, order, _ = namespace["fast_list_decode"](
        np.asarray(channel, dtype=np.int64), code.n_log2, code.kind, code.index,
        code.payload_rows, code.crc_offset, masks, union_mask, code.dci_size,
        *namespace["code_program_arrays"](code))
    return DecodeResult(metrics, alive, payloads, offset, early_end, order)


# Pairs where such draws are common, from one in 20 noise draws (AL1, 64 bits) to one in four
STOP_CANDIDATES = ([(cce, 0, 64) for cce in range(8)] + [(8, 1, 24), (10, 1, 12), (12, 1, 24), (14, 1, 24)]
                   + [(16, 2, 140), (20, 2, 140), (24, 3, 140), (32, 4, 140)])


@scenario
def stop_before_rate0(s):
    # 16 noise candidates of one RNTI over all five levels. Each draw is kept when its decode ends
    # early at a node followed by a RATE0 node whose penalty would change the FAIL record's
    # metric, so a stop that let that node's metric update through shows in the record.
    rntis = rnti_list(s, 1)
    entries = [(first, level, size, 0x01) for first, level, size in STOP_CANDIDATES]
    desc = s.descriptor(48, entries, rntis)
    occasion = s.occasion(48, 2.0, "job0")
    for cand, (first, level, size) in enumerate(STOP_CANDIDATES):
        code = build_code(size, level)
        span = slice(CCE_VALUES * first, CCE_VALUES * (first + (1 << level)))
        for attempt in range(1000):
            draw = s.occasion(48, 2.0, "stop", cand, attempt)
            occasion.values[span] = draw.values[span]
            channel = recover_fixed(code, candidate_values(occasion.values, desc.candidates[cand]))
            result = decode(code, channel, desc.rnti, 0x01)
            leaked = leaky_decode(code, channel, desc.rnti, 0x01)
            if (result.early_end and select_member(result, 0x01, desc.rnti, size).metric
                    != select_member(leaked, 0x01, desc.rnti, size).metric):
                break
        else:
            raise RuntimeError(f"stop_before_rate0: no draw for candidate {cand}")
    s.place(desc)
    s.add_occasion(occasion, "job0")
    s.setup["tail"] = 1
    s.notes.append("every candidate ends early just before a RATE0 node whose penalty would "
                   "change its FAIL metric")


from . import osd_scenarios, abort_scenarios  # noqa: E402,F401  registers the OSD and abort scenarios
from . import traffic_scenarios  # noqa: E402,F401  registers the random traffic scenarios
from . import counter_scenarios  # noqa: E402,F401  registers the counter timing scenarios
from . import adaptive_scenarios  # noqa: E402,F401  registers the adaptive decoding scenarios
from . import reject_scenarios  # noqa: E402,F401  registers the early rejection scenarios
from . import cover_scenarios  # noqa: E402,F401  registers the scenarios added for cover points
from . import pbch_scenarios  # noqa: E402,F401  registers the PBCH scenarios
from . import boundary_scenarios  # noqa: E402,F401  registers the rejection boundary scenarios
