from dataclasses import dataclass

import numpy as np

from .block import COUNTERS, REG_CTRL
from .construct import CCE_VALUES, build_code
from .decoder import decode
from .escalation import ESC_THRESHOLD_RESET
from .job import candidate_values, decode_job, select_member
from .layout import FAIL, PASS
from .nodes import RATE1, SPC, node_program
from .osd import osd_records
from .osd_scenarios import OPEN_BUDGET, UNIFORM_ACCEPT, osd_defaults
from .rate_recovery import recover_fixed
from .scenario import Scenario
from .scenarios import SCENARIOS, require, rnti_list, scenario, test_plan_job

ESC_CLASSES = 10
ESC_LIMIT = 0xFFFF
REG_ESC_THRESHOLD = 0x100
REG_CNT_ESCALATIONS = 0x05C
ESC_RESET = ESC_THRESHOLD_RESET
CTRL_ABORT_ENABLE = 3

# Es/N0 at which a two-path decode of the pair dies while an eight-path decode of the same values
# often passes, about one draw in six
MARGINAL_DB = {0: 2.0, 1: -1.0, 2: -3.5, 3: -6.0, 4: -9.0}
CLEAN_DB = {0: 6.0, 1: 3.0, 2: 0.0, 3: -3.0, 4: -6.0}


def reg_esc_threshold(esc_class):
    return REG_ESC_THRESHOLD + 4 * esc_class


def esc_class(dci_size, al_log2):
    return 2 * al_log2 + int(dci_size > 40)


def lanes_of(dci_size, al_log2):
    return min(4, 512 // build_code(dci_size, al_log2).n_size)


def adaptive_descriptors(s, share=1.0, rng=None):
    """Descriptors made from here on get the adaptive bit, each with probability share when rng
    is given."""
    plain = s.descriptor

    def descriptor(*args, **fields):
        if "adaptive" not in fields:
            fields["adaptive"] = int(rng.random() < share) if rng is not None else 1
        return plain(*args, **fields)

    s.descriptor = descriptor


def write_thresholds(s, thresholds):
    """ESC_THRESHOLD writes placed before the first post, so that the job takes them."""
    s.events += [("write_reg", reg_esc_threshold(c), value) for c, value in sorted(thresholds.items())]


def read_thresholds(s, thresholds):
    s.events += [("read_reg", reg_esc_threshold(c), value) for c, value in sorted(thresholds.items())]


# LANE OUTCOMES
@dataclass
class Lane:
    escalated: bool
    best: int           # offset plus the metric at place 0 of the two-path decode, saturated
    early_end: bool     # of the two-path decode
    records: list       # list records of the members, before OSD
    two_path: object
    channel: object


def lane_outcome(values, desc, members, threshold):
    """The decode as an adaptive job runs it: two paths, then eight when every path died with a
    best metric within the threshold."""
    entries = [desc.candidates[i] for i in members]
    union = 0
    for entry in entries:
        union |= entry.rnti_mask
    code = build_code(entries[0].dci_size, entries[0].al_log2)
    channel = recover_fixed(code, candidate_values(values, entries[0]))
    two = decode(code, channel, desc.rnti, union, list_size=2)
    best = min(ESC_LIMIT, int(two.offset + two.metrics[0]))
    dead = bool(two.early_end) or not any(int(mask) & union for mask in two.alive)
    escalated = dead and best <= threshold
    final = decode(code, channel, desc.rnti, union) if escalated else two
    records = [select_member(final, e.rnti_mask, desc.rnti, e.dci_size) for e in entries]
    return Lane(escalated, best, bool(two.early_end), records, two, channel)


def members_of(desc, cand):
    entry = desc.candidates[cand]
    key = (entry.first_cce, entry.al_log2, entry.dci_size)
    return [i for i, e in enumerate(desc.candidates[: desc.num_cand])
            if (e.first_cce, e.al_log2, e.dci_size) == key]


def fill_lane(s, occasion, desc, cand, wanted, threshold, name, rnti=None, es_n0_db=None, draws=600):
    """Draws the soft values of one candidate's CCEs, a DCI to rnti at es_n0_db or noise, until
    wanted(lane) holds. A (low, high) pair draws each DCI's Es/N0 between the two. Returns the
    lane."""
    entry = desc.candidates[cand]
    members = members_of(desc, cand)
    span = slice(CCE_VALUES * entry.first_cce, CCE_VALUES * (entry.first_cce + (1 << entry.al_log2)))
    for number in range(draws):
        draw = s.occasion(desc.num_cce, occasion.es_n0_db, name, cand, number)
        payload = None
        if rnti is not None:
            payload = s.rng("payload", name, cand, number).integers(0, 2, entry.dci_size).astype(np.uint8)
            snr = es_n0_db
            if isinstance(es_n0_db, tuple):
                snr = float(s.rng("snr", name, cand, number).uniform(*es_n0_db))
            draw.place_dci(entry.first_cce, entry.al_log2, payload, rnti, snr)
        occasion.values[span] = draw.values[span]
        lane = lane_outcome(occasion.values, desc, members, threshold)
        if wanted(lane):
            if payload is not None:
                key = (entry.first_cce, entry.al_log2, entry.dci_size)
                s.sent.setdefault(desc.job_tag, []).append(key + (rnti, payload))
            return lane
    raise RuntimeError(f"{name}: no draw for candidate {cand} in {draws}")


def passes_two(lane):
    return not lane.escalated and lane.records[0].outcome == PASS


def escalates_and_passes(lane):
    return lane.escalated and lane.records[0].outcome == PASS


def escalates_and_fails(lane):
    return lane.escalated and all(r.outcome == FAIL for r in lane.records)


def fails_two(lane):
    return not lane.escalated and all(r.outcome == FAIL for r in lane.records)


# LANES AND GROUPS
@scenario
def adaptive_lanes(s):
    # One pair per lane count at 40 bits: AL4 (N = 512, one lane), AL2 (N = 256, two lanes) and
    # AL1 (N = 128, four lanes). The AL2 and AL1 pairs end in a short group. Noise candidates end
    # early in some lanes while DCI lanes run to the last node.
    adaptive_descriptors(s)
    rntis = rnti_list(s, 3)
    entries = ([(4 * i, 2, 40, 0x1 << i) for i in range(3)] + [(12 + 2 * i, 1, 40, 0x3) for i in range(3)]
               + [(18 + i, 0, 40, 0x7) for i in range(6)])
    desc = s.descriptor(24, entries, rntis)
    require([lanes_of(40, level) for level in (2, 1, 0)] == [1, 2, 4], "adaptive_lanes: lane counts")
    occasion = s.occasion(24, 0.0, "job0")
    threshold = ESC_RESET[0]
    rng = s.rng("plan")
    early = {}
    for cand, (first, level, size, mask) in enumerate(entries):
        if cand in (0, 4, 6, 9):
            rnti = rntis[(mask & -mask).bit_length() - 1]
            fill_lane(s, occasion, desc, cand, passes_two, ESC_RESET[esc_class(size, level)], "job0",
                      rnti, CLEAN_DB[level] + float(rng.uniform(0, 2)))
        elif level == 0:
            # noise lanes of the AL1 pair that end early, each at its own metric
            lane = fill_lane(s, occasion, desc, cand,
                             lambda lane: lane.early_end and lane.best not in early.values(),
                             threshold, "job0")
            early[cand] = lane.best
    s.place(desc)
    s.add_occasion(occasion, "job0")
    s.setup["tail"] = 1
    s.notes.append("AL4, AL2 and AL1 pairs of 3, 3 and 6 decodes in groups of 1, 2 and 4 lanes, "
                   "short last groups at AL2 and AL1, DCIs in lane 0 of each, AL1 noise ending early "
                   f"in candidates {sorted(early)}")


@scenario
def adaptive_fast_nodes(s):
    # Codes whose node programs hold 32-wide RATE1 and SPC nodes, at one, two and four lanes,
    # among them AL1 with A = 84 (three RATE1 nodes of 32).
    adaptive_descriptors(s)
    pairs = [(84, 0), (76, 0), (60, 1), (120, 2)]
    for size, level in pairs:
        kinds = {node.kind for node in node_program(build_code(size, level)) if node.size_log2 == 5}
        require(kinds & {RATE1, SPC}, f"adaptive_fast_nodes: {size} bits at AL{1 << level} has no "
                "32-wide RATE1 or SPC node")
    rntis = rnti_list(s, 2)
    entries = ([(i, 0, 84, 0x3) for i in range(4)] + [(4 + i, 0, 76, 0x1) for i in range(3)]
               + [(8 + 2 * i, 1, 60, 0x2) for i in range(3)] + [(16, 2, 120, 0x3), (20, 2, 120, 0x1)])
    desc = s.descriptor(24, entries, rntis)
    occasion = s.occasion(24, 0.0, "job0")
    rng = s.rng("plan")
    for cand, (first, level, size, mask) in enumerate(entries):
        threshold = ESC_RESET[esc_class(size, level)]
        if cand in (0, 2, 4, 7, 10):
            rnti = rntis[(mask & -mask).bit_length() - 1]
            fill_lane(s, occasion, desc, cand, passes_two, threshold, "job0", rnti,
                      CLEAN_DB[level] + 3.0 + float(rng.uniform(0, 2)))
        elif cand in (1, 8):
            rnti = rntis[(mask & -mask).bit_length() - 1]
            fill_lane(s, occasion, desc, cand, lambda lane: lane.escalated, threshold, "job0", rnti,
                      (MARGINAL_DB[level] - 2.0, MARGINAL_DB[level] + 6.0))
    s.place(desc)
    s.add_occasion(occasion, "job0")
    s.setup["tail"] = 1
    s.notes.append("AL1 at 84 and 76 bits, AL2 at 60 and AL4 at 120 bits; a DCI that passes at two "
                   "paths and a weak one that escalates in each of the first three pairs")


# ONE GROUP, EVERY LANE OUTCOME
@scenario
def adaptive_lane_mix(s):
    # One AL1 group of four 56-bit decodes (class 1): a pass at two paths, an escalation that
    # passes, an escalation that fails and goes to OSD, and a failure that does not escalate. The
    # class threshold is written to lie between the escalated lanes' best metrics and the last
    # lane's. A second group holds a decode of two members.
    adaptive_descriptors(s)
    rntis = rnti_list(s, 3)
    entries = ([(i, 0, 56, 0x1) for i in range(4)] + [(4, 0, 56, 0x1), (4, 0, 56, 0x6), (5, 0, 56, 0x2)])
    desc = s.descriptor(8, entries, rntis, osd_enable=1, osd_rnti_mask=0x7, cycle_budget=OPEN_BUDGET)
    occasion = s.occasion(8, 2.0, "job0")
    open_threshold = ESC_LIMIT

    def eight_fails_osd(lane):
        if not escalates_and_fails(lane) or lane.best > 12:
            return False
        attempted, _ = osd_records(desc, 56, 0, lane.channel, [0x1], lane.records, UNIFORM_ACCEPT)
        return attempted is not None and attempted[0] is not None

    fill_lane(s, occasion, desc, 0, passes_two, open_threshold, "job0", rntis[0], 6.0)
    second = fill_lane(s, occasion, desc, 1, lambda lane: escalates_and_passes(lane) and lane.best <= 12,
                       open_threshold, "job0", rntis[0], MARGINAL_DB[0])
    third = fill_lane(s, occasion, desc, 2, eight_fails_osd, open_threshold, "job0", rntis[0],
                      MARGINAL_DB[0])
    threshold = max(second.best, third.best)
    fill_lane(s, occasion, desc, 3, lambda lane: lane.best > threshold and fails_two(lane), threshold,
              "job0", draws=2000)
    merged = fill_lane(s, occasion, desc, 4, lambda lane: [r.outcome for r in lane.records] == [PASS, FAIL],
                       threshold, "job0", rntis[0], 6.0)
    require(not merged.escalated, "adaptive_lane_mix: a decode with a passed member escalated")
    s.place(desc)
    s.add_occasion(occasion, "job0")
    osd_defaults(s)
    s.setup["tail"] = 0
    write_thresholds(s, {1: threshold})
    s.events.append(("tail", 1))
    s.notes.append(f"ESC_THRESHOLD[1] = {threshold}; group 0: lane 0 passes at two paths, lane 1 "
                   f"escalates (best {second.best}) and passes, lane 2 escalates (best {third.best}), "
                   "fails and takes OSD, lane 3 fails above the threshold and takes OSD; group 1: "
                   "candidates 4 and 5 share a decode, one passed and one failed, so it does not "
                   "escalate")


# THRESHOLDS AND COUNTER
def class_job(s, name):
    """Every class, 40 and 60 bits at each level, with DCIs on some and noise on the others."""
    rntis = rnti_list(s, 2, name)
    entries = []
    for size, base in ((40, 0), (60, 32)):
        entries += [(base, 4, size, 0x3), (base + 16, 3, size, 0x1), (base + 24, 2, size, 0x2),
                    (base + 28, 1, size, 0x3), (base + 30, 0, size, 0x1), (base + 31, 0, size, 0x2)]
    desc = s.descriptor(64, entries, rntis)
    occasion = s.occasion(64, 0.0, name)
    rng = s.rng("dcis", name)
    for cand, (first, level, size, mask) in enumerate(entries):
        if rng.random() < 0.5:
            rnti = rntis[(mask & -mask).bit_length() - 1]
            snr = MARGINAL_DB[level] + float(rng.uniform(-1.0, 3.0))
            s.send_dci(occasion, desc.job_tag, first, level, size, rnti, snr)
    s.place(desc)
    s.add_occasion(occasion, name)
    return desc, occasion


def escalations(desc, values, threshold_of):
    count = 0
    seen = set()
    for cand, entry in enumerate(desc.candidates[: desc.num_cand]):
        key = (entry.first_cce, entry.al_log2, entry.dci_size)
        if key in seen:
            continue
        seen.add(key)
        lane = lane_outcome(values, desc, members_of(desc, cand),
                            threshold_of(esc_class(entry.dci_size, entry.al_log2)))
        count += int(lane.escalated)
    return count


@scenario
def adaptive_thresholds(s):
    # Reset values of every ESC_THRESHOLD and of CNT_ESCALATIONS, then a job of all ten classes
    # with every threshold at 0 and the same shape of job with every threshold at 65,535. The
    # escalation counts are computed here from the two-path decodes alone.
    adaptive_descriptors(s)
    first, first_occasion = class_job(s, "job0")
    second, second_occasion = class_job(s, "job1")
    low = escalations(first, first_occasion.values, lambda c: 0)
    high = escalations(second, second_occasion.values, lambda c: ESC_LIMIT)
    failed = sum(1 for cand in range(second.num_cand)
                 if lane_outcome(second_occasion.values, second, [cand], ESC_LIMIT).escalated)
    require(high == failed and high >= 4, "adaptive_thresholds: too few failed decodes at 65,535")
    s.setup["tail"] = 0
    read_thresholds(s, dict(enumerate(ESC_RESET)))
    s.events.append(("read_reg", REG_CNT_ESCALATIONS, 0))
    write_thresholds(s, dict.fromkeys(range(ESC_CLASSES), 0))
    read_thresholds(s, dict.fromkeys(range(ESC_CLASSES), 0))
    s.events += [("tail", 1), ("wait_head", 1), ("wait_cycles", 20),
                 ("read_reg", REG_CNT_ESCALATIONS, low)]
    write_thresholds(s, dict.fromkeys(range(ESC_CLASSES), 0xFFFFFFFF))
    read_thresholds(s, dict.fromkeys(range(ESC_CLASSES), ESC_LIMIT))
    s.events += [("tail", 2), ("wait_head", 2), ("wait_cycles", 20),
                 ("read_reg", REG_CNT_ESCALATIONS, low + high)]
    s.notes.append(f"job 0 at threshold 0 escalates {low} decodes, job 1 at 65,535 escalates every "
                   f"failed decode, {high}")


# CONSTRUCTION SLOTS
@scenario
def adaptive_construction_wait(s):
    # Six AL1 decodes of 40 bits (groups of four and two) and then short pairs, every threshold
    # 65,535 and mostly noise, so the last decode of nearly every pair escalates while the pair
    # after next waits for a construction slot.
    adaptive_descriptors(s)
    rntis = rnti_list(s, 2)
    rng = s.rng("shape")
    sizes = [24, 40, 56, 84]
    entries = []
    cce = 0
    for level in (0, 1, 2):
        for size in sizes:
            count = 6 if (size, level) == (40, 0) else 1 + int(rng.integers(0, 2))
            for _ in range(count):
                entries.append((cce, level, size, int(rng.integers(1, 4))))
                cce += 1 << level
    entries = list(dict.fromkeys(entries))
    desc = s.descriptor(64, entries, rntis)
    occasion = s.occasion(64, 0.0, "job0")
    for cand, (first, level, size, mask) in enumerate(entries):
        if cand % 5 == 2:
            s.send_dci(occasion, desc.job_tag, first, level, size,
                       rntis[(mask & -mask).bit_length() - 1], CLEAN_DB[level])
    last = {}
    for cand, entry in enumerate(entries):
        last[(entry[2], entry[1])] = cand
    escalated = sum(lane_outcome(occasion.values, desc, [cand], ESC_LIMIT).escalated
                    for cand in last.values())
    require(escalated >= len(last) - 3, "adaptive_construction_wait: too few pairs end escalating")
    s.place(desc)
    s.add_occasion(occasion, "job0")
    s.setup["tail"] = 0
    write_thresholds(s, dict.fromkeys(range(ESC_CLASSES), ESC_LIMIT))
    s.events.append(("tail", 1))
    s.notes.append(f"{len(entries)} candidates in {len(last)} pairs, the last decode of {escalated} "
                   "pairs escalates")


# ABORT AND RESET
def decode_groups(desc, decoded):
    """Two-path group of each decoded candidate: decodes of one pair in decode order, lanes_of
    at a time."""
    pairs = []
    for entry in desc.candidates[: desc.num_cand]:
        if (entry.dci_size, entry.al_log2) not in pairs:
            pairs.append((entry.dci_size, entry.al_log2))
    keys = {}
    for cand in sorted(decoded):
        entry = desc.candidates[cand]
        keys.setdefault((entry.first_cce, entry.al_log2, entry.dci_size), []).append(cand)
    order = sorted(keys, key=lambda key: (pairs.index((key[2], key[1])), keys[key][0]))
    group_of = {}
    group = -1
    lane = 0
    previous = None
    for key in order:
        if (key[2], key[1]) != previous or lane + 1 >= lanes_of(key[2], key[1]):
            group += 1
            lane = 0
        else:
            lane += 1
        previous = (key[2], key[1])
        for cand in keys[key]:
            group_of[cand] = group
    return group_of


def with_groups(s):
    """Adds each adaptive decode's group to decodes.txt as a fifth field, so that the testbench
    can hold the decodes of a group that do not escalate to becoming final together."""
    plain = s.decodes

    def decodes():
        rows = plain()
        descriptors = {entry.ring_index: entry.descriptor for entry in s.model.log
                       if entry.status is not None}
        out = []
        for index in sorted({row[0] for row in rows}):
            desc = descriptors[index]
            mine = [row for row in rows if row[0] == index]
            if not desc.adaptive:
                out += mine
                continue
            groups = decode_groups(desc, [row[1] for row in mine])
            out += [(i, cand, number, f"{kind} {groups[cand]}") for i, cand, number, kind in mine]
        return out

    s.decodes = decodes


def abort_job(s, name):
    """An adaptive job with OSD: an AL1 group of four 56-bit decodes with two escalations, one that
    fails into OSD, a non-escalating failure that queues for OSD ahead of it, and a second group."""
    rntis = rnti_list(s, 3)
    entries = [(i, 0, 56, 0x1) for i in range(6)] + [(8, 1, 56, 0x3), (10, 1, 56, 0x2)]
    desc = s.descriptor(12, entries, rntis, osd_enable=1, osd_rnti_mask=0x3, cycle_budget=OPEN_BUDGET)
    occasion = s.occasion(12, 2.0, name)
    threshold = 10
    fill_lane(s, occasion, desc, 0, escalates_and_passes, threshold, name, rntis[0], MARGINAL_DB[0])
    fill_lane(s, occasion, desc, 1, fails_two, threshold, name, draws=2000)
    fill_lane(s, occasion, desc, 2, escalates_and_fails, threshold, name, rntis[0], MARGINAL_DB[0])
    fill_lane(s, occasion, desc, 3, passes_two, threshold, name, rntis[0], 6.0)
    fill_lane(s, occasion, desc, 4, lambda lane: lane.escalated, threshold, name)
    fill_lane(s, occasion, desc, 6, escalates_and_passes, ESC_RESET[3], name, rntis[0], MARGINAL_DB[1])
    s.place(desc)
    beats = len(s.add_occasion(occasion, name))
    return desc, beats, threshold


# Delays from the last beat, spread over the first group's two-path decode, its verdict, its
# escalations, the OSD attempts and the next groups. The first group's verdict came about 480
# cycles after the last beat and the second group's about 640, so the steps are finest between.
ABORT_DELAYS = (40, 200, 400, 440, 470, 500, 520, 540, 560, 580, 600, 620, 650, 800, 1000, 1300,
                1700, 2200, 3000)


@scenario
def adaptive_abort(s):
    adaptive_descriptors(s)
    desc, beats, threshold = abort_job(s, "job0")
    adaptive_descriptors(s, 0.0, s.rng("plain"))
    after = s.descriptor(8, [(0, 2, 40, 0x1), (4, 1, 60, 0x1)], rnti_list(s, 3))
    occasion = s.occasion(8, 4.0, "job1")
    s.send_dci(occasion, after.job_tag, 0, 2, 40, after.rnti[0])
    s.place(after)
    s.add_occasion(occasion, "job1")
    delay = ABORT_DELAYS[(s.seed - 1) % len(ABORT_DELAYS)] + 7 * ((s.seed - 1) // len(ABORT_DELAYS))
    s.setup["tail"] = 0
    s.setup["abortable_jobs"] = 0x1
    with_groups(s)
    write_thresholds(s, {1: threshold, 3: ESC_RESET[3]})
    s.events += [("tail", 1), ("wait_stream", beats), ("wait_cycles", delay),
                 ("write_reg", REG_CTRL, CTRL_ABORT_ENABLE), ("wait_head", 1), ("tail", 2)]
    s.model_events = [event for event in s.events if event[0] == "write_reg" and event[1] != REG_CTRL]
    s.model_events.append(("tail", 2))
    for counter in ("passes", "osd_attempts", "osd_passes"):
        s.register_masks[COUNTERS[counter]] = 0
    s.register_masks[REG_CNT_ESCALATIONS] = 0
    s.notes.append(f"abort {delay} cycles after job 0's last beat; job 0's group 0 has escalations in "
                   "lanes 0, 2 and 4, lane 1 fails into OSD ahead of lane 2; job 1 has no adaptive bit")


# Delays that land in the escalations of abort_job's first group, after its verdict
RESET_DELAYS = (490, 510, 530, 560, 590, 620)


@scenario
def adaptive_reset(s):
    adaptive_descriptors(s)
    desc, beats, threshold = abort_job(s, "job0")
    adaptive_descriptors(s, 0.0, s.rng("plain"))
    after = s.descriptor(8, [(0, 2, 40, 0x1), (4, 1, 60, 0x1)], rnti_list(s, 3))
    occasion = s.occasion(8, 4.0, "job1")
    s.send_dci(occasion, after.job_tag, 0, 2, 40, after.rnti[0])
    s.gap(RESET_DELAYS[-1] + 3000)
    s.add_occasion(occasion, "job1")
    delay = RESET_DELAYS[(s.seed - 1) % len(RESET_DELAYS)]
    s.setup["tail"] = 0
    write_thresholds(s, {1: threshold, 3: ESC_RESET[3]})
    s.events += [("tail", 1), ("wait_stream", beats), ("wait_cycles", delay)]
    rewrite = [("write_mem", addr, data) for addr, data in s.descriptor_lines(after, 0)]
    s.model_events = s.events + [("hold", "cut"), ("reset",)] + rewrite + [("tail", 1)]
    s.events += [("reset",)] + rewrite + [("tail", 1)]
    s.notes.append(f"reset {delay} cycles after job 0's last beat, in its escalations; the testbench "
                   "reads a register in the first cycle after the reset; a job without the adaptive "
                   "bit follows from slot 0")


# DUPLICATE REMOVAL
@scenario
def adaptive_dup(s):
    # One 40-bit DCI at AL16 on CCE 0, whose first eight CCEs are its AL8 codeword. The AL16
    # candidate passes at two paths and the AL8 one only after escalating, so duplicate removal
    # compares a two-path pass with an eight-path pass.
    adaptive_descriptors(s)
    rntis = rnti_list(s, 2)
    entries = [(0, 3, 40, 0x1), (0, 4, 40, 0x1), (16, 3, 40, 0x2), (16, 4, 40, 0x2)]
    desc = s.descriptor(32, entries, rntis, dup_enable=1)
    for attempt in range(2000):
        occasion = s.occasion(32, 0.0, "job0", attempt)
        snr = float(s.rng("snr", attempt).uniform(-7.0, -3.0))
        payload = s.rng("payload", "job0", attempt).integers(0, 2, 40).astype(np.uint8)
        occasion.place_dci(0, 4, payload, rntis[0], snr)
        low = lane_outcome(occasion.values, desc, [0], ESC_RESET[6])
        high = lane_outcome(occasion.values, desc, [1], ESC_RESET[8])
        if escalates_and_passes(low) and passes_two(high):
            break
    else:
        raise RuntimeError("adaptive_dup: no draw where AL8 escalates and AL16 passes at two paths")
    s.sent.setdefault(desc.job_tag, []).append((0, 4, 40, rntis[0], payload))
    s.place(desc)
    s.add_occasion(occasion, "job0")
    s.setup["tail"] = 1
    s.notes.append(f"AL16 DCI at {snr:.2f} dB: the AL8 candidate passes after escalating, the AL16 "
                   "one at two paths, and they are duplicates")


# RELEASE 1.0 AROUND AN ADAPTIVE JOB
@scenario
def adaptive_between(s):
    # Three jobs on copies of one occasion: without the bit, with it and every threshold at
    # 65,535, and without it again. The last must equal the first record for record.
    rntis = rnti_list(s, 4)
    entries = ([(0, 3, 40, 0x3), (8, 2, 60, 0xF), (12, 1, 40, 0x5), (14, 1, 40, 0x2)]
               + [(16 + i, 0, 24, 0x1 << (i % 4)) for i in range(8)] + [(0, 4, 60, 0x8)])
    occasion = s.occasion(24, 0.0, "shared")
    rng = s.rng("dcis")
    descs = []
    for job, adaptive in enumerate((0, 1, 0)):
        desc = s.descriptor(24, entries, rntis, adaptive=adaptive, osd_enable=1, osd_rnti_mask=0x3,
                            cycle_budget=OPEN_BUDGET, dup_enable=1)
        descs.append(desc)
    for cand, (first, level, size, mask) in enumerate(entries):
        if cand % 3 == 0:
            rnti = rntis[(mask & -mask).bit_length() - 1]
            snr = MARGINAL_DB[level] + float(rng.uniform(0.0, 3.0))
            payload = s.rng("payload", cand).integers(0, 2, size).astype(np.uint8)
            occasion.place_dci(first, level, payload, rnti, snr)
            for desc in descs:
                s.sent.setdefault(desc.job_tag, []).append((first, level, size, rnti, payload))
    plain = [decode_job(desc, occasion.values, 24, 0, 0, UNIFORM_ACCEPT) for desc in (descs[0], descs[2])]
    require([r.to_bytes() for r in plain[0].records] == [r.to_bytes() for r in plain[1].records],
            "adaptive_between: the jobs without the bit differ")
    for job, desc in enumerate(descs):
        s.place(desc)
        s.add_occasion(occasion, f"job{job}")
    osd_defaults(s)
    s.setup["tail"] = 0
    write_thresholds(s, dict.fromkeys(range(ESC_CLASSES), ESC_LIMIT))
    s.events.append(("tail", 3))
    s.notes.append("jobs 0 and 2 have no adaptive bit and the same occasion as job 1, so their "
                   "records are equal; every threshold is 65,535")


# RANDOM TRAFFIC
def adaptive_traffic(base, share):
    def run(s):
        adaptive_descriptors(s, share, s.rng("adaptive"))
        thresholds = s.rng("thresholds")
        values = {c: int(thresholds.choice([0, 16, 64, ESC_RESET[c], ESC_LIMIT])) for c in range(ESC_CLASSES)}
        SCENARIOS[base](s)

        # thresholds go in before the first post, in the run and in the model's run
        writes = [("write_reg", reg_esc_threshold(c), value) for c, value in sorted(values.items())]
        tail = s.setup["tail"]
        s.setup["tail"] = 0
        s.events[:0] = writes + ([("tail", tail)] if tail else [])
        if s.model_events is not None:
            model_tail = s.model_setup.pop("tail", tail)
            s.model_events[:0] = writes + ([("tail", model_tail)] if model_tail else [])
        if s.setup.get("abortable_jobs"):
            s.register_masks[REG_CNT_ESCALATIONS] = 0
            with_groups(s)
        s.notes.append(f"adaptive share {share}, thresholds {values}")
    return run


for _base in ("traffic_jobs", "traffic_abort", "traffic_reset"):
    SCENARIOS[f"adaptive_{_base}"] = adaptive_traffic(_base, 0.5)


# PERFORMANCE
@scenario
def perf_job_adaptive(s):
    adaptive_descriptors(s)
    test_plan_job(s, osd_enable=1)


@scenario
def perf_job_adaptive_no_osd(s):
    adaptive_descriptors(s)
    test_plan_job(s, osd_enable=0)
