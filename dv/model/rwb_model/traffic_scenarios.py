import numpy as np

from .block import COUNTERS, REG_CTRL
from .construct import CCE_VALUES, info_size, rate_matched_size
from .job import decode_job
from .layout import PASS
from .osd import OSD_MAX_DCI_SIZE
from .osd_scenarios import OPEN_BUDGET, RECOVERY_DB, UNIFORM_ACCEPT, osd_defaults, place_recovered
from .scenarios import LEVEL_SNR_DB, decode_members, rnti_list, scenario

STALL_KEYS = ("ar_stall", "aw_stall", "w_stall", "b_stall", "r_stall", "stream_stall")
CCE_COUNTS = (16, 32, 48, 64, 96, 128)
BUDGET_KINDS = ("zero", "tight", "partial", "open")
# every attempt costs at least 928 cycles with the reserve, so a tight budget refuses many for sure
TIGHT_BUDGET = 4000
PARTIAL_BUDGET = 30000
# a cut job whose attempts take fewer cycles would leave few events in its OSD attempts
CUT_OSD_CYCLES = 12000
# the event may fall this far past the admission cost of the attempts, in duplicate removal,
# write-back or after the job
CUT_LATE_CYCLES = 2500
# the AL8 half of an AL16 codeword at this Es/N0 still passes in most draws
DUPLICATE_SNR_DB = -1.0


def budget_of(rng, kind):
    if kind == "zero":
        return 0
    if kind == "tight":
        return int(rng.integers(1, TIGHT_BUDGET))
    if kind == "partial":
        return int(rng.integers(TIGHT_BUDGET, PARTIAL_BUDGET))
    return OPEN_BUDGET


def traffic_setup(s):
    rng = s.rng("shape")
    s.setup["ring_base"] = int(rng.integers(0, 1 << 32)) << 8
    s.setup["ring_size"] = int(rng.integers(3, 16))
    s.setup["mem_latency_max"] = int(rng.integers(8, 48))
    for key in STALL_KEYS:
        s.setup[key] = int(rng.integers(5, 60))
    osd_defaults(s)


def fits(size, level):
    return info_size(size) <= rate_matched_size(level)


def draw_entries(rng, num_cce, sizes, num_rnti, count):
    entries = []
    while len(entries) < count:
        if entries and rng.random() < 0.1:
            first, level, size, _ = entries[int(rng.integers(0, len(entries)))]
        else:
            level = int(rng.choice(5, p=[0.3, 0.25, 0.2, 0.15, 0.1]))
            size = int(rng.choice(sizes))
            first = (1 << level) * int(rng.integers(0, num_cce >> level))
        entries.append((first, level, size, int(rng.integers(1, 1 << num_rnti))))
    return entries


def place_duplicate(s, occasion, desc, pair, rnti, name):
    """Draw the AL16 DCI until both the AL8 and the AL16 candidate on its first CCE pass with it."""
    first, size = desc.candidates[pair[0]].first_cce, desc.candidates[pair[0]].dci_size
    for number in range(100):
        payload = s.rng("duplicate", name, number).integers(0, 2, size).astype(np.uint8)
        occasion.place_dci(first, 4, payload, rnti, DUPLICATE_SNR_DB)
        records = [decode_members(occasion.values, desc, [i])[1][0] for i in pair]
        if all(r.outcome == PASS and r.rnti_value == rnti and np.array_equal(r.payload, payload)
               for r in records):
            s.sent.setdefault(desc.job_tag, []).append((first, 4, size, rnti, payload))
            return
    raise RuntimeError(f"{name}: no draw decodes at AL8 and AL16")


def traffic_job(s, name, number, budget, count, duplicate=False, heavy=False, recovered=False):
    """A job with OSD on and the given budget, optionally a DCI at AL8 and AL16 on one first CCE
    and an AL1 DCI of 56 bits that only OSD recovers. A heavy job has eight RNTIs, short sizes and
    few DCIs, so most decodes go to OSD."""
    rng = s.rng("job", name)
    if heavy:
        num_rnti = 8
        num_cce = 32
        sizes = sorted({int(x) for x in rng.integers(12, OSD_MAX_DCI_SIZE + 1, 2)})
    else:
        num_rnti = int(rng.integers(1, 9))
        num_cce = int(rng.choice([c for c in CCE_COUNTS if c >= (64 if count > 24 else 16)]))
        # the lost AL1 DCI needs a CCE outside the pair's sixteen
        if duplicate and recovered:
            num_cce = max(num_cce, 32)
        sizes = {OSD_MAX_DCI_SIZE if recovered else int(rng.integers(12, OSD_MAX_DCI_SIZE + 1))}
        sizes |= {int(x) for x in rng.integers(1, 141, int(rng.integers(0, 4)))}
        sizes = sorted(sizes)
    rntis = rnti_list(s, num_rnti, name)
    entries = draw_entries(rng, num_cce, sizes, num_rnti,
                           count - 2 * duplicate - recovered)

    pair = None
    if duplicate:
        first = 16 * int(rng.integers(0, num_cce // 16))
        size = int(rng.choice([x for x in sizes if fits(x, 3)]))
        rnti_index = int(rng.integers(0, num_rnti))
        masks = [int(rng.integers(0, 1 << num_rnti)) | (1 << rnti_index) for _ in range(2)]
        # A slot past the end appends, so the pair takes the places where the entries landed.
        pair = []
        for slot, level, mask in zip(sorted(rng.choice(count, 2, replace=False)), (3, 4), masks):
            pair.append(min(int(slot), len(entries)))
            entries.insert(pair[-1], (first, level, size, mask))

    lost = None
    if recovered:
        lost_cce = int(rng.choice([c for c in range(num_cce) if not (pair and first <= c < first + 16)]))
        lost_rnti = int(rng.integers(0, num_rnti))
        lost = int(rng.integers(0, len(entries) + 1))
        entries.insert(lost, (lost_cce, 0, OSD_MAX_DCI_SIZE, 1 << lost_rnti))
        if pair:
            pair = [i + (i >= lost) for i in pair]

    osd_rnti_mask = 0xFF if heavy else int(rng.integers(1, 1 << num_rnti))
    if recovered:
        osd_rnti_mask |= 1 << lost_rnti
    desc = s.descriptor(num_cce, entries, rntis, occasion=number, osd_enable=1, dup_enable=1,
                        osd_rnti_mask=osd_rnti_mask, cycle_budget=budget)
    if rng.random() < 0.3:
        desc.result_addr |= int(rng.integers(1, 1 << 24)) << 40
    occasion = s.occasion(num_cce, float(rng.uniform(-6, 6)), name)

    # DCIs on free CCEs, then the duplicate on its own sixteen
    used = np.zeros(num_cce, dtype=bool)
    if pair:
        used[first: first + 16] = True
    if recovered:
        used[lost_cce] = True
    share = 0.2 if heavy else 0.6
    for i in rng.permutation(len(entries)):
        first_cce, level, size, mask = entries[i]
        span = 1 << level
        if used[first_cce: first_cce + span].any() or rng.random() > share or not fits(size, level):
            continue
        rnti = rntis[int(rng.choice([r for r in range(num_rnti) if (mask >> r) & 1]))]
        snr = LEVEL_SNR_DB[level] + float(rng.uniform(-1.0, 4.0))
        s.send_dci(occasion, desc.job_tag, first_cce, level, size, rnti, snr)
        used[first_cce: first_cce + span] = True
    if pair:
        place_duplicate(s, occasion, desc, pair, rntis[rnti_index], name)
    if recovered:
        place_recovered(s, occasion, desc, lost, rntis[lost_rnti], RECOVERY_DB, name)
    return desc, occasion


def job_result(desc, occasion):
    return decode_job(desc, occasion.values, desc.num_cce, 0, 0, UNIFORM_ACCEPT)


def post_job(s, desc, occasion, name, gap=None, place=True):
    if place:
        s.place(desc)
    if gap is not None:
        s.gap(gap)
    beats = s.add_occasion(occasion, name, number=desc.occasion)
    s.gap(int(s.rng("gap", name).integers(0, 200)))
    return len(beats)


def cut_job(s, name, number):
    """A heavy job with an open budget and a duplicate, whose attempts leave a wide window."""
    for draw in range(20):
        desc, occasion = traffic_job(s, f"{name}.{draw}", number, OPEN_BUDGET, 12, duplicate=True,
                                     heavy=True)
        result = job_result(desc, occasion)
        if sum(result.attempt_cycles) >= CUT_OSD_CYCLES and result.status.duplicates:
            return desc, occasion, result
        s.sent.pop(desc.job_tag, None)
    raise RuntimeError(f"{name}: no heavy job with {CUT_OSD_CYCLES} cycles of OSD in 20 draws")


def cut_delay(s, result):
    """Cycles after the cut job's last beat, anywhere from its list decoding to past its end.
    The testbench reports where the event fell."""
    return int(s.rng("delay").integers(0, sum(result.attempt_cycles) + CUT_LATE_CYCLES))


# TRAFFIC
@scenario
def traffic_jobs(s):
    traffic_setup(s)
    rng = s.rng("plan")
    jobs = 4
    kinds = [str(rng.choice(["zero", "tight"])), "partial", "open", str(rng.choice(BUDGET_KINDS))]
    kinds = [kinds[i] for i in rng.permutation(jobs)]
    full = int(rng.integers(0, jobs))
    duplicates = {int(rng.integers(0, jobs))} | {j for j in range(jobs) if rng.random() < 0.4}
    first_number = int(rng.integers(0, 256))
    for job in range(jobs):
        name = f"job{job}"
        budget = budget_of(s.rng("budget", job), kinds[job])
        count = 48 if job == full else int(rng.integers(4, 17))
        desc, occasion = traffic_job(s, name, (first_number + job) % 256, budget, count,
                                     duplicate=job in duplicates, recovered=kinds[job] == "open")
        post_job(s, desc, occasion, name)
        s.notes.append(f"job {job}: {count} candidates, budget {kinds[job]} ({budget})"
                       + (", a DCI at AL8 and AL16" if job in duplicates else "")
                       + (", a DCI that only OSD recovers" if kinds[job] == "open" else ""))
    s.setup["tail"] = jobs


def jobs_to_cut(s):
    """Posts up to two random jobs and then the job that the event cuts."""
    traffic_setup(s)
    rng = s.rng("plan")
    before = int(rng.integers(0, 3))
    after = int(rng.integers(1, 3))
    number = int(rng.integers(0, 256))
    lengths = []
    for job in range(before):
        name = f"job{job}"
        kind = str(rng.choice(BUDGET_KINDS))
        desc, occasion = traffic_job(s, name, number, budget_of(s.rng("budget", job), kind),
                                     int(rng.integers(4, 13)), duplicate=rng.random() < 0.5)
        lengths.append(post_job(s, desc, occasion, name))
        number = (number + 1) % 256

    desc, occasion, result = cut_job(s, "cut", number)
    lengths.append(post_job(s, desc, occasion, "cut"))
    number = (number + 1) % 256
    return rng, before, after, number, lengths, result


@scenario
def traffic_abort(s):
    rng, before, after, number, lengths, result = jobs_to_cut(s)
    for job in range(before + 1, before + 1 + after):
        name = f"job{job}"
        kind = str(rng.choice(BUDGET_KINDS))
        desc_after, occasion_after = traffic_job(s, name, number, budget_of(s.rng("budget", job), kind),
                                                 int(rng.integers(4, 13)), duplicate=True)
        post_job(s, desc_after, occasion_after, name)
        number = (number + 1) % 256

    jobs = before + 1 + after
    delay = cut_delay(s, result)
    s.setup["tail"] = before
    s.setup["abortable_jobs"] = 1 << before
    s.events += [("wait_head", before), ("tail", before + 1), ("wait_stream", sum(lengths)),
                 ("wait_cycles", delay), ("write_reg", REG_CTRL, 3), ("wait_head", before + 1),
                 ("tail", jobs)]

    # the model runs the jobs without the abort, and the testbench accepts ABORTED where timing decides
    s.model_setup = {"tail": jobs}
    s.model_events = []
    for counter in ("passes", "osd_attempts", "osd_passes"):
        s.register_masks[COUNTERS[counter]] = 0
    s.notes.append(f"abort {delay} cycles after the last beat of job {before}, whose "
                   f"{len(result.attempt_cycles)} OSD attempts cost {sum(result.attempt_cycles)} "
                   f"cycles by the admission rule; {after} jobs follow")


def reset_plan(s):
    """The cut job and the jobs after it, and where the reset falls: a delay after the last beat,
    or a write of the first record burst."""
    rng, before, after, number, lengths, result = jobs_to_cut(s)
    delay = cut_delay(s, result)
    writeback = s.rng("place").random() < 1 / 3
    if writeback:
        # the first record burst's address taken, or its data in and only its response awaited
        place = [("wait_writes", 1)] + ([("wait_answers", 1)] if s.rng("answer").random() < 0.5 else [])
        delay = sum(result.attempt_cycles) + CUT_LATE_CYCLES
    else:
        place = [("wait_cycles", delay)]

    # after the reset the ring starts again at slot 0, with new descriptors written by the testbench
    rewrite = []
    for slot in range(after):
        name = f"job{before + 1 + slot}"
        kind = str(rng.choice(BUDGET_KINDS))
        desc_after, occasion_after = traffic_job(s, name, number, budget_of(s.rng("budget", name), kind),
                                                 int(rng.integers(4, 13)), duplicate=True)
        rewrite += [("write_mem", addr, data) for addr, data in s.descriptor_lines(desc_after, slot)]
        post_job(s, desc_after, occasion_after, name, gap=delay + 3000 if slot == 0 else None,
                 place=False)
        number = (number + 1) % 256

    s.setup["tail"] = 0
    s.events += [("tail", before), ("wait_head", before), ("tail", before + 1),
                 ("wait_stream", sum(lengths))]
    where = (" and ".join(f"{name} {count}" for name, count in place) if writeback
             else f"{delay} cycles")
    return before, after, result, place, rewrite, where


@scenario
def traffic_reset(s):
    before, after, result, place, rewrite, where = reset_plan(s)
    s.model_events = s.events + [("hold", "cut")] + place + [("reset",)]
    s.events += place + [("reset",)]
    s.events += rewrite + [("tail", after)]
    s.model_events += rewrite + [("tail", after)]
    s.notes.append(f"reset after {where} from the last beat of job {before}, whose "
                   f"{len(result.attempt_cycles)} OSD attempts cost {sum(result.attempt_cycles)} "
                   f"cycles by the admission rule; each of its lines holds its record where the "
                   f"memory stored a W beat before the reset; {after} new jobs follow from slot 0")


@scenario
def traffic_reset_probe(s):
    """traffic_reset of the same seed with an abort in place of the reset and nothing after it.
    Up to the event both runs see the same cycles, so the probe's status record tells whether the
    reset met an OSD attempt."""
    name, s.name = s.name, "traffic_reset"
    before, _, result, place, _, where = reset_plan(s)
    s.name = name
    s.events += place + [("write_reg", REG_CTRL, 3), ("wait_head", before + 1)]
    s.setup["abortable_jobs"] = 1 << before
    s.model_setup = {"tail": before + 1}
    s.model_events = []
    for counter in ("passes", "osd_attempts", "osd_passes"):
        s.register_masks[COUNTERS[counter]] = 0
    s.notes.append(f"abort after {where} from the last beat of job {before}, where traffic_reset of "
                   f"this seed resets; its {len(result.attempt_cycles)} OSD attempts cost "
                   f"{sum(result.attempt_cycles)} cycles by the admission rule")
