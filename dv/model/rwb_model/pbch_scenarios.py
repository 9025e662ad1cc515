import numpy as np

from . import traffic_scenarios
from .block import COUNTERS, REG_CTRL
from .construct import CCE_VALUES
from .decoder import decode
from .job import decode_job
from .layout import FAIL, INVALID, PASS
from .osd import RESET_ACCEPT
from .osd_scenarios import OPEN_BUDGET
from .pbch import (CHECK_CELL_ID, CHECK_PBCH_REPEAT, CHECK_SLOT_RANGE, PBCH_FLOOR_RESET, PBCH_SLOTS,
                   PBCH_VALUES, encode_pbch, pbch_code, pbch_entry, place_pbch, random_payload,
                   read_pbch_floor, write_pbch_floor)
from .rate_recovery import recover_fixed, soft_sum
from .rejection import (REJECT_THRESHOLD_RESET_VALUES, first_rejection, reject_class, threshold_value,
                        write_reject_thresholds)
from .scenarios import SCENARIOS, require, rnti_list, scenario

RESET_OSD = [tuple(entry) for entry in RESET_ACCEPT]
PBCH_CLASS = reject_class(3, 32)
# an eight-path decode of a block passes at this Es/N0 in nearly every draw, and fails in most
# draws 5 dB lower
CLEAN_DB = -7.0
WEAK_DB = -10.5
# every PBCH attempt costs 256 + 2 x 512 + 512 + 64 cycles, and 2,368 with the reserve
ATTEMPT_COST = 2368


# BLOCKS AND JOBS
def pbch_descriptor(s, num_cce, entries, **fields):
    """A PBCH job. Its RNTI list and count are ignored, so they are left empty."""
    entries = [e if hasattr(e, "word") else pbch_entry(*e) for e in entries]
    return s.descriptor(num_cce, entries, [], pbch=1, **fields)


def block_payload(rng, lmax64, v=None, top_bits=False):
    """A random payload ā with the SFN's third and second least significant bits (bits 25 and
    26) set to give v, and with top_bits the SSB index bits 5 to 3 all set for L_max 64, or the
    top bit of k_SSB set otherwise."""
    payload = random_payload(rng, lmax64)
    if v is not None:
        payload[25], payload[26] = (v >> 1) & 1, v & 1
    if top_bits:
        payload[29:] = 1 if lmax64 else [1, 0, 0]
    return payload


def payload_v(payload):
    return 2 * int(payload[25]) + int(payload[26])


def send_block(s, occasion, desc, cand, payload, es_n0_db=None):
    entry = desc.candidates[cand]
    place_pbch(occasion, entry.first_slot, payload, entry.cell_id, entry.lmax64, es_n0_db)
    s.sent.setdefault(desc.job_tag, []).append((entry.first_slot, 3, 32, 0, payload))


def set_block(occasion, first_slot, values):
    start = CCE_VALUES * first_slot
    occasion.values[start: start + PBCH_VALUES] = values


def job_records(desc, values, floor=PBCH_FLOOR_RESET, accept=RESET_OSD, reject_thresholds=None):
    result = decode_job(desc, values, desc.num_cce, 0, 0, accept, reject_thresholds=reject_thresholds,
                        pbch_floor=floor)
    return result.records


def passes_with(record, payload):
    return record.outcome == PASS and np.array_equal(record.payload, payload)


def block_trial(values, first_slot):
    """(offsets, F_j, S) of the eight-path decode of a block without the rejection test."""
    soft = values[CCE_VALUES * first_slot: CCE_VALUES * first_slot + PBCH_VALUES]
    code = pbch_code()
    result = decode(code, recover_fixed(code, soft), [0], 1)
    return result.offsets, result.frozen, soft_sum(soft)


def quiet_setup(s):
    for key in ("stream_stall", "ar_stall", "r_stall", "aw_stall", "w_stall", "b_stall"):
        s.setup[key] = 0
    s.setup.update(mem_latency_min=16, mem_latency_max=16)


# SIXTEEN BLOCKS
def sixteen_blocks(s, name, fields=None):
    """16 blocks over 128 slots: eight pass, one for each v and L_max, among four noise blocks
    and four weak ones. Cell IDs 0 and 1007 are among the passes, an L_max 64 block carries SSB
    index bits and an L_max 8 block the top bit of k_SSB."""
    fields = fields or {}
    rng = s.rng("blocks", name)
    cells = [0, 1007] + [int(c) for c in rng.integers(1, 1007, 14)]
    kinds = ["pass"] * 8 + ["noise"] * 4 + ["weak"] * 4
    order = rng.permutation(16)
    entries = [(8 * k, cells[k], 0) for k in range(16)]
    plan = {}
    for slot, k in enumerate(order):
        kind = kinds[k]
        lmax64 = k % 2 if kind == "pass" else int(rng.integers(0, 2))
        entries[slot] = (8 * slot, cells[k], lmax64)
        plan[slot] = (kind, k // 2 if kind == "pass" else None)
    desc = pbch_descriptor(s, 128, entries, **fields)
    occasion = s.occasion(128, CLEAN_DB, name)
    payloads = {}
    for slot, (kind, v) in plan.items():
        if kind == "noise":
            continue
        lmax64 = desc.candidates[slot].lmax64
        payloads[slot] = block_payload(s.rng("payload", name, slot), lmax64, v, top_bits=v in (1, 2))
        send_block(s, occasion, desc, slot, payloads[slot], CLEAN_DB if kind == "pass" else WEAK_DB)
    return desc, occasion, plan, payloads


@scenario
def pbch_blocks(s):
    # One job of 16 blocks with the stream at one beat per cycle.
    desc, occasion, plan, payloads = sixteen_blocks(s, "job0")
    records = job_records(desc, occasion.values)
    seen = set()
    for slot, (kind, v) in plan.items():
        if kind == "pass":
            require(passes_with(records[slot], payloads[slot]), f"pbch_blocks: block {slot} is lost")
            seen.add((payload_v(payloads[slot]), desc.candidates[slot].lmax64))
        if kind == "noise":
            require(records[slot].outcome == FAIL, f"pbch_blocks: noise block {slot} passes")
    require(len(seen) == 8, f"pbch_blocks: v and L_max pairs {sorted(seen)}")
    s.place(desc)
    s.add_occasion(occasion, "job0")
    quiet_setup(s)
    s.setup["tail"] = 1
    s.notes.append("16 blocks: " + ", ".join(f"slot {8 * slot} {kind}" for slot, (kind, _) in plan.items()))


@scenario
def pbch_lmax(s):
    # Two jobs of eight blocks, all L_max 8 in job 0 and all L_max 64 in job 1, each v on two
    # blocks with the three last bits clear on one and set on the other.
    for job, lmax64 in enumerate((0, 1)):
        name = f"job{job}"
        rng = s.rng("cells", name)
        entries = [(8 * k, int(rng.integers(0, 1008)), lmax64) for k in range(8)]
        desc = pbch_descriptor(s, 64, entries)
        occasion = s.occasion(64, CLEAN_DB, name)
        payloads = [block_payload(s.rng("payload", name, k), lmax64, k % 4, top_bits=k >= 4) for k in range(8)]
        for k, payload in enumerate(payloads):
            send_block(s, occasion, desc, k, payload)
        records = job_records(desc, occasion.values)
        require(all(passes_with(r, p) for r, p in zip(records, payloads)), f"pbch_lmax: a block of job {job} is lost")
        s.place(desc)
        s.add_occasion(occasion, name)
    s.setup["tail"] = 2


@scenario
def perf_pbch_block(s):
    # One clean block alone, for its decode time at eight paths.
    desc = pbch_descriptor(s, 8, [(0, 1007, 1)])
    occasion = s.occasion(8, CLEAN_DB, "job0")
    payload = block_payload(s.rng("payload"), 1, 3, top_bits=True)
    send_block(s, occasion, desc, 0, payload)
    require(passes_with(job_records(desc, occasion.values)[0], payload), "perf_pbch_block: the block is lost")
    s.place(desc)
    s.add_occasion(occasion, "job0")
    quiet_setup(s)
    s.setup["tail"] = 1


@scenario
def perf_pbch_job(s):
    desc, occasion, _, _ = sixteen_blocks(s, "job0")
    s.place(desc)
    s.add_occasion(occasion, "job0")
    quiet_setup(s)
    s.setup["tail"] = 1


# FLOOR
def exact_block(payload, cell_id, lmax64, total):
    """Noiseless soft values of a block, of two neighbouring magnitudes, whose S is total."""
    bits = encode_pbch(payload, cell_id, lmax64)
    low, extra = divmod(total, PBCH_VALUES)
    magnitude = np.full(PBCH_VALUES, low, dtype=np.int64)
    magnitude[:extra] = low + 1
    return np.where(bits == 0, magnitude, -magnitude)


@scenario
def pbch_floor(s):
    # Four jobs on one occasion: an all-zero block, clean blocks whose S is one under the reset
    # floor and exactly at it, and a block at Es/N0 -7 dB. The floor is read at its reset value
    # and written before jobs 1 to 3 (1,000, 0 and all ones), so that the first clean block
    # passes from job 1, the all-zero block passes with metric 0 only at floor 0, and no block
    # passes at all ones.
    entries = [(0, 21, 0), (8, 300, 1), (16, 301, 0), (24, 1007, 1)]
    descs = [pbch_descriptor(s, 32, entries) for _ in range(4)]
    occasion = s.occasion(32, CLEAN_DB, "shared")
    payloads = [block_payload(s.rng("payload", cand), entries[cand][2]) for cand in range(4)]
    set_block(occasion, 0, np.zeros(PBCH_VALUES, dtype=np.int64))
    set_block(occasion, 8, exact_block(payloads[1], 300, 1, PBCH_FLOOR_RESET - 1))
    set_block(occasion, 16, exact_block(payloads[2], 301, 0, PBCH_FLOOR_RESET))
    send_block(s, occasion, descs[0], 3, payloads[3])
    floors = [PBCH_FLOOR_RESET, 1000, 0, 0xFFFF]
    expected = [[FAIL, FAIL, PASS, PASS], [FAIL, PASS, PASS, PASS], [PASS, PASS, PASS, PASS],
                [FAIL, FAIL, FAIL, FAIL]]
    for floor, outcomes in zip(floors, expected):
        records = job_records(descs[0], occasion.values, floor)
        require([r.outcome for r in records] == outcomes, f"pbch_floor: floor {floor} gives "
                f"{[r.outcome for r in records]}")
        require(all(passes_with(records[c], payloads[c]) for c in (1, 2, 3) if outcomes[c] == PASS),
                f"pbch_floor: a payload at floor {floor}")
    for job, desc in enumerate(descs):
        s.place(desc)
        s.add_occasion(occasion, f"job{job}")
    s.setup["tail"] = 0
    read_pbch_floor(s, PBCH_FLOOR_RESET)
    s.events.append(("tail", 1))
    for job, floor in enumerate(floors[1:], start=1):
        s.events += [("wait_head", job)]
        write_pbch_floor(s, floor)
        read_pbch_floor(s, floor)
        s.events.append(("tail", job + 1))
    s.notes.append(f"floors {floors}; S of the blocks 0, {PBCH_FLOOR_RESET - 1}, {PBCH_FLOOR_RESET} and "
                   f"{soft_sum(occasion.values[24 * CCE_VALUES: 24 * CCE_VALUES + PBCH_VALUES])}")


# ENTRY CHECKS
@scenario
def pbch_checks(s):
    # Repeated slots, cell IDs over 1007 and blocks past num_cce in a job whose RNTI count is 9,
    # which a PBCH job does not check. Identical entries merge and get identical records, an
    # entry repeating a slot with another cell ID or L_max is INVALID 0x17, and an entry may take
    # the slot of an earlier INVALID one. The block at slot 120 ends at slot 127.
    entries = [(0, 17, 0), (0, 17, 0), (0, 18, 0), (0, 17, 1), (8, 1008, 0), (8, 5, 1), (16, 1023, 1),
               (120, 300, 0), (121, 1, 0), (255, 2, 0), (24, 1007, 1), (124, 1008, 1), (24, 1007, 1),
               (24, 1007, 0)]
    codes = [0, 0, CHECK_PBCH_REPEAT, CHECK_PBCH_REPEAT, CHECK_CELL_ID, 0, CHECK_CELL_ID, 0,
             CHECK_SLOT_RANGE, CHECK_SLOT_RANGE, 0, CHECK_SLOT_RANGE, 0, CHECK_PBCH_REPEAT]
    desc = pbch_descriptor(s, 128, entries, num_rnti=9, dup_enable=1)
    occasion = s.occasion(128, CLEAN_DB, "job0")
    payloads = {}
    for cand in (0, 5, 7, 10):
        payloads[cand] = block_payload(s.rng("payload", cand), entries[cand][2], cand % 4, top_bits=True)
        send_block(s, occasion, desc, cand, payloads[cand])
    records = job_records(desc, occasion.values)
    for cand, code in enumerate(codes):
        if code:
            require(records[cand].outcome == INVALID and records[cand].check_code == code,
                    f"pbch_checks: entry {cand} is not INVALID {code:02x}")
    for cand, payload in payloads.items():
        require(passes_with(records[cand], payload), f"pbch_checks: block {cand} is lost")
    require(records[0].to_bytes() == records[1].to_bytes() and records[10].to_bytes() == records[12].to_bytes(),
            "pbch_checks: merged entries differ")
    s.place(desc)
    s.add_occasion(occasion, "job0")
    s.setup["tail"] = 1
    s.notes.append(f"check codes {[f'{c:02x}' for c in codes]}")


# OSD
def lost_block(s, desc, cand, name, draws=2000):
    """Soft values of a block that list decoding loses and OSD recovers at the reset settings:
    about 50 strong values of the codeword among values of magnitude 1 to 4 and random sign, so
    that S is over the floor."""
    entry = desc.candidates[cand]
    single = pbch_descriptor(s, PBCH_SLOTS, [(0, entry.cell_id, entry.lmax64)], osd_enable=1,
                             cycle_budget=OPEN_BUDGET)
    s.descriptor_count -= 1
    for number in range(draws):
        rng = s.rng("lost", name, number)
        payload = block_payload(rng, entry.lmax64, number % 4, top_bits=True)
        bits = encode_pbch(payload, entry.cell_id, entry.lmax64)
        values = rng.choice([-4, -3, -2, -1, 1, 2, 3, 4], PBCH_VALUES)
        strong = rng.choice(PBCH_VALUES, int(rng.integers(44, 60)), replace=False)
        values[strong] = np.where(bits[strong] == 0, 31, -31)
        record = job_records(single, values)[0]
        if record.osd and passes_with(record, payload):
            return payload, values
    raise RuntimeError(f"{name}: no block that only OSD recovers in {draws} draws")


@scenario
def pbch_osd(s):
    # Job 0 has OSD enabled with osd_rnti_mask 0, which a PBCH job ignores, and an open budget:
    # a block that list decoding loses and OSD recovers with its payload descrambled, beside a
    # noise block whose attempt fails. Job 1 is the same job with a budget of 1,000 cycles, under
    # the cost of one attempt, so both attempts are skipped.
    entries = [(0, 1007, 1), (8, 77, 0)]
    job0 = pbch_descriptor(s, 16, entries, osd_enable=1, osd_rnti_mask=0, cycle_budget=OPEN_BUDGET)
    job1 = pbch_descriptor(s, 16, entries, osd_enable=1, osd_rnti_mask=0, cycle_budget=1000)
    occasion = s.occasion(16, CLEAN_DB, "shared")
    payload, values = lost_block(s, job0, 0, "job0")
    set_block(occasion, 0, values)
    s.sent.setdefault(job0.job_tag, []).append((0, 3, 32, 0, payload))
    first = job_records(job0, occasion.values)
    second = job_records(job1, occasion.values)
    require(first[0].osd and passes_with(first[0], payload) and first[1].outcome == FAIL,
            "pbch_osd: job 0")
    require(all(r.osd_skipped and r.outcome == FAIL for r in second), "pbch_osd: job 1")
    for job, desc in enumerate((job0, job1)):
        s.place(desc)
        s.add_occasion(occasion, f"job{job}")
    s.setup["tail"] = 2
    s.notes.append(f"S of the recovered block {soft_sum(values)}, attempt cost {ATTEMPT_COST} with the reserve")


# ADAPTIVE AND EARLY REJECTION
def keeping_base(trials):
    """The lowest BASE with SLOPE 0 that keeps every decode of trials."""
    base = 0
    for offsets, _, total in trials:
        if total and len(offsets):
            base = max(base, -(-int(max(offsets)) * (1 << 16) // total))
    return base


def mode_job(s, adaptive, early_reject):
    fields = {"adaptive": adaptive, "early_reject": early_reject}
    desc, occasion, plan, payloads = sixteen_blocks(s, "job0", fields)
    thresholds = None
    note = ""
    if early_reject:
        passing = [block_trial(occasion.values, 8 * slot) for slot, (kind, _) in plan.items()
                   if kind == "pass"]
        base = keeping_base(passing)
        noise = [block_trial(occasion.values, 8 * slot) for slot, (kind, _) in plan.items()
                 if kind == "noise"]
        rejected = sum(first_rejection(*trial, base) >= 0 for trial in noise)
        require(rejected >= 1, f"{s.name}: BASE {base} rejects no noise block")
        thresholds = {PBCH_CLASS: (base, 0)}
        write_reject_thresholds(s, thresholds)
        note = f"; REJECT_THRESHOLD[{PBCH_CLASS}] BASE {base}, which rejects {rejected} of 4 noise blocks"
    table = None
    if thresholds:
        table = list(REJECT_THRESHOLD_RESET_VALUES)
        table[PBCH_CLASS] = threshold_value(*thresholds[PBCH_CLASS])
    records = job_records(desc, occasion.values, reject_thresholds=table)
    for slot, (kind, _) in plan.items():
        if kind == "pass":
            require(passes_with(records[slot], payloads[slot]), f"{s.name}: block {slot} is lost")
    s.place(desc)
    s.add_occasion(occasion, "job0")
    s.events.append(("tail", 1))
    s.setup["tail"] = 0
    s.notes.append(f"adaptive {adaptive}, early_reject {early_reject}{note}")


@scenario
def pbch_adaptive(s):
    mode_job(s, 1, 0)


@scenario
def pbch_early_reject(s):
    mode_job(s, 0, 1)


@scenario
def pbch_adaptive_reject(s):
    mode_job(s, 1, 1)


# PBCH AND PDCCH JOBS
@scenario
def pbch_between(s):
    # PDCCH, PBCH, PDCCH, PBCH, all with OSD on an open budget. Both PDCCH jobs are the same job
    # on the same values, with a 32-bit DCI at AL8 and a failed AL8 32-bit candidate that OSD
    # takes, and so are both PBCH jobs, with a block and a noise block. The records of each pair
    # must be equal, so no zero preset or OSD table of one kind is carried into the other.
    rntis = rnti_list(s, 2)
    entries = [(0, 3, 32, 0x1), (8, 3, 32, 0x3), (16, 2, 40, 0x2), (20, 1, 32, 0x1)]
    pdcch = [s.descriptor(24, entries, rntis, osd_enable=1, osd_rnti_mask=0x3, cycle_budget=OPEN_BUDGET)
             for _ in range(2)]
    pbch = [pbch_descriptor(s, 16, [(0, 500, 0), (8, 501, 1)], osd_enable=1, cycle_budget=OPEN_BUDGET)
            for _ in range(2)]
    pdcch_occasion = s.occasion(24, 2.0, "pdcch")
    s.send_dci(pdcch_occasion, pdcch[0].job_tag, 0, 3, 32, rntis[0], -3.0)
    pbch_occasion = s.occasion(16, CLEAN_DB, "pbch")
    payload = block_payload(s.rng("payload"), 0, 2)
    send_block(s, pbch_occasion, pbch[0], 0, payload)
    first = job_records(pdcch[0], pdcch_occasion.values)
    require(first[0].outcome == PASS and first[1].outcome == FAIL, "pbch_between: the PDCCH job")
    require(passes_with(job_records(pbch[0], pbch_occasion.values)[0], payload), "pbch_between: the block")
    for job, (desc, occasion) in enumerate(((pdcch[0], pdcch_occasion), (pbch[0], pbch_occasion),
                                           (pdcch[1], pdcch_occasion), (pbch[1], pbch_occasion))):
        s.place(desc)
        s.add_occasion(occasion, f"job{job}")
    s.setup["tail"] = 4
    s.notes.append("jobs 0 and 2 are the same PDCCH job, jobs 1 and 3 the same PBCH job")


# ABORT AND RESET
# Delays from the last beat: seeds up to 100 step 250 cycles from 100 over the four decodes of
# the job without OSD, and seeds from 101 step 400 cycles from 1,500 over the OSD attempts of the
# job with OSD.
def abort_job(s, name, osd):
    entries = [(0, 12, 0), (8, 13, 1), (16, 14, 0), (24, 15, 1)]
    desc = pbch_descriptor(s, 32, entries, osd_enable=osd, cycle_budget=OPEN_BUDGET)
    occasion = s.occasion(32, CLEAN_DB, name)
    for cand in (0, 2):
        send_block(s, occasion, desc, cand, block_payload(s.rng("payload", name, cand), entries[cand][2]))
    s.place(desc)
    return desc, len(s.add_occasion(occasion, name))


def job_after(s, name, place=True):
    """A PDCCH job with an AL8 32-bit DCI and a PBCH job with one block."""
    rntis = rnti_list(s, 2, name)
    after = s.descriptor(16, [(0, 3, 32, 0x1), (8, 3, 32, 0x2)], rntis)
    occasion = s.occasion(16, 0.0, name)
    s.send_dci(occasion, after.job_tag, 0, 3, 32, rntis[0])
    block = pbch_descriptor(s, 8, [(0, 99, 0)])
    block_occasion = s.occasion(8, CLEAN_DB, name, "pbch")
    send_block(s, block_occasion, block, 0, block_payload(s.rng("payload", name), 0))
    if place:
        s.place(after)
        s.place(block)
    return (after, occasion), (block, block_occasion)


@scenario
def pbch_abort(s):
    osd = int(s.seed > 100)
    delay = 100 + 250 * (s.seed - 1) if not osd else 1500 + 400 * (s.seed - 101)
    seed, s.seed = s.seed, 1
    _, beats = abort_job(s, "job0", osd)
    jobs = job_after(s, "after")
    s.seed = seed
    for number, (_, occasion) in enumerate(jobs):
        s.add_occasion(occasion, f"after{number}")
    s.setup.update(stream_stall=0, ar_stall=0, r_stall=0, mem_latency_min=8, mem_latency_max=8)
    s.setup["tail"] = 0
    s.setup["abortable_jobs"] = 0x1
    s.events += [("tail", 1), ("wait_stream", beats), ("wait_cycles", delay),
                 ("write_reg", REG_CTRL, 3), ("wait_head", 1), ("tail", 3)]
    s.model_events = [("tail", 3)]
    s.register_masks[COUNTERS["passes"]] = 0
    for counter in ("osd_attempts", "osd_passes"):
        s.register_masks[COUNTERS[counter]] = 0
    s.notes.append(f"abort {delay} cycles after the last beat of a PBCH job of four blocks"
                   + (" with OSD on the two noise blocks" if osd else "") + "; a PDCCH and a PBCH job follow")


@scenario
def pbch_reset(s):
    # A reset in the job's decodes (odd seeds) or its OSD attempts (even seeds), with the
    # testbench's access in the first cycle after it. The floor was written to 1,000 before the
    # job and is back at 2,048 after the reset.
    osd = s.seed % 2 == 0
    delay = (300, 1800, 800, 3500)[(s.seed - 1) % 4]
    seed, s.seed = s.seed, 1
    _, beats = abort_job(s, "job0", int(osd))
    (after, occasion), (block, block_occasion) = job_after(s, "after", place=False)
    s.seed = seed
    s.gap(delay + 3000)
    s.add_occasion(occasion, "after0")
    s.add_occasion(block_occasion, "after1")
    s.setup.update(stream_stall=0, ar_stall=0, r_stall=0, mem_latency_min=8, mem_latency_max=8)
    s.setup["tail"] = 0
    write_pbch_floor(s, 1000)
    s.events += [("tail", 1), ("wait_stream", beats), ("wait_cycles", delay)]
    rewrite = [("write_mem", addr, data) for addr, data in s.descriptor_lines(after, 0)]
    rewrite += [("write_mem", addr, data) for addr, data in s.descriptor_lines(block, 1)]
    s.model_events = s.events + [("hold", "cut"), ("reset",)] + rewrite + [("tail", 2)]
    s.events += [("reset",)] + rewrite + [("tail", 2)]
    s.notes.append(f"reset {delay} cycles after the last beat of a PBCH job"
                   + (" with OSD" if osd else "") + "; a PDCCH and a PBCH job follow from slot 0")


# RANDOM TRAFFIC
def pbch_traffic_job(s, name, number, budget, count, duplicate=False, heavy=False, recovered=False):
    """A PBCH job of up to 16 blocks with OSD on and the given budget: blocks on random slots,
    some overlapping, some repeated with the same or another cell ID, and now and then a cell ID
    over 1007 or a block past num_cce."""
    rng = s.rng("pbch", name)
    num_cce = int(rng.choice([c for c in traffic_scenarios.CCE_COUNTS if c >= 16]))
    entries = []
    for _ in range(min(count, 16)):
        if entries and rng.random() < 0.15:
            slot, cell, lmax64 = entries[int(rng.integers(0, len(entries)))]
            if rng.random() < 0.5:
                cell = int(rng.integers(0, 1008))
        else:
            slot = int(rng.integers(0, num_cce - PBCH_SLOTS + 1 + int(rng.random() < 0.05)))
            cell = int(rng.integers(0, 1024 if rng.random() < 0.05 else 1008))
            lmax64 = int(rng.integers(0, 2))
        entries.append((slot, cell, lmax64))
    desc = pbch_descriptor(s, num_cce, entries, occasion=number, osd_enable=1, cycle_budget=budget)
    occasion = s.occasion(num_cce, float(rng.uniform(-12, -4)), name)
    used = np.zeros(num_cce, dtype=bool)
    for cand in rng.permutation(len(entries)):
        slot, cell, lmax64 = entries[cand]
        if slot + PBCH_SLOTS > num_cce or cell > 1007 or used[slot: slot + PBCH_SLOTS].any() or rng.random() > 0.6:
            continue
        payload = block_payload(s.rng("payload", name, int(cand)), lmax64, int(rng.integers(0, 4)))
        send_block(s, occasion, desc, int(cand), payload, CLEAN_DB + float(rng.uniform(-5.0, 3.0)))
        used[slot: slot + PBCH_SLOTS] = True
    return desc, occasion


def pbch_traffic(base, share=0.7):
    def run(s):
        plain = traffic_scenarios.traffic_job
        draw = s.rng("pbch_share")

        def either(s, name, *args, **kwargs):
            # the cut job of the abort and reset runs stays a PDCCH job, for its duplicates
            if kwargs.get("heavy") or draw.random() >= share:
                return plain(s, name, *args, **kwargs)
            return pbch_traffic_job(s, name, *args, **kwargs)

        traffic_scenarios.traffic_job = either
        try:
            SCENARIOS[base](s)
        finally:
            traffic_scenarios.traffic_job = plain
        s.notes.append(f"PBCH share {share}")
    return run


for _base in ("traffic_jobs", "traffic_abort", "traffic_reset"):
    SCENARIOS[f"pbch_{_base}"] = pbch_traffic(_base)
