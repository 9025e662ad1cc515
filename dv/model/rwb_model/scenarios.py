import numpy as np

from .construct import CCE_VALUES, CRC, build_code
from .decoder import decode
from .job import candidate_values, select_member
from .layout import PASS
from .rate_recovery import recover_fixed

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
        (6, 3, 60, 6),       # 0x12 AL8 from CCE 6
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
def stream_pair(s, first_change, timeout=0):
    """Two jobs of 6 CCEs; the first occasion is changed by first_change(beats)."""
    rntis = rnti_list(s, 2)
    entries = [(0, 1, 40, 1), (2, 1, 40, 2), (4, 0, 24, 3), (5, 0, 40, 1)]
    descs = []
    for job in range(2):
        desc = s.descriptor(6, entries, rntis)
        occasion = s.occasion(6, 4.0, f"job{job}")
        s.send_dci(occasion, desc.job_tag, 0, 1, 40, rntis[0])
        s.send_dci(occasion, desc.job_tag, 4, 0, 24, rntis[1], 6.0)
        s.place(desc)
        beats = s.beats_for(occasion.values, f"job{job}")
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
        entries = [(2 * i * (level + 1), level, size, 1) for i, size in enumerate(sizes)]
        simple_job(s, name, 8 * (level + 1), entries, rntis,
                   [(i, 0) for i in range(4)], es_n0_db=6.0)
    s.setup["tail"] = 2


@scenario
def smallest_dci(s):
    rntis = rnti_list(s, 1)
    groups = [(1, 2, 3, 4), (5, 6, 7, 8), (9, 10, 11, 12)]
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
    s.junk_bits = False
    rntis = rnti_list(s, 8)
    entries = []
    placements = {4: [0, 16], 3: [32, 40, 48, 56], 2: [64, 68, 72, 76, 80, 84],
                  1: [88, 90, 92, 94, 96, 98], 0: [100, 104, 108, 112, 116, 120]}
    entries = [(first, level, size, 0xFF) for size in (40, 60) for level in (0, 1, 2, 3, 4)
               for first in placements[level]]
    desc = s.descriptor(128, entries, rntis, osd_enable=1, osd_rnti_mask=0xFF, cycle_budget=24000)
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


# RANDOM
LEVEL_SNR_DB = {0: 4.0, 1: 1.0, 2: -2.0, 3: -5.0, 4: -8.0}


def random_job(s, job, max_candidates):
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
    desc = s.descriptor(num_cce, entries, rntis)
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
    s.add_occasion(occasion, f"job{job}")
    s.gap(int(rng.integers(0, 200)))


@scenario
def random_jobs(s):
    rng = s.rng("shape")
    s.setup["ring_base"] = int(rng.integers(0, 1 << 32)) << 8
    s.setup["ring_size"] = int(rng.integers(2, 16))
    jobs = 3
    for job in range(jobs):
        random_job(s, job, 48 if (job == 0 and s.seed % 4 == 0) else 12)
    s.setup["tail"] = jobs
    for key in ("ar_stall", "aw_stall", "w_stall", "b_stall", "r_stall", "stream_stall"):
        s.setup[key] = int(rng.integers(0, 60))
