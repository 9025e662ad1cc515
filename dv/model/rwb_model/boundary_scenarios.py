import numpy as np

from .adaptive_scenarios import ESC_RESET, MARGINAL_DB, adaptive_descriptors, fill_lane, members_of
from .block import COUNTERS, REG_CTRL
from .channel import SOFT_RMS, noise_only, quantize
from .construct import CCE_VALUES, build_code
from .fast_decoder import code_program_arrays
from .job import decode_job
from .layout import PASS
from .nodes import RATE0
from .osd_scenarios import UNIFORM_ACCEPT
from .rejection import (REG_CNT_REJECTIONS, REJECT_BASE_OFF, REJECT_BASE_SHIFT, REJECT_CLASSES,
                        REJECT_SLOPE_FRACTION, REJECT_THRESHOLD_RESET, REJECT_THRESHOLD_RESET_VALUES,
                        exempt, first_rejection, frozen_totals, read_reject_thresholds, reject_class,
                        reject_descriptors, threshold_value, write_reject_thresholds)
from .decoder import decode
from .job import candidate_values, select_member
from .rate_recovery import recover_fixed, soft_sum
from .reject_scenarios import job_after
from .scenarios import SCENARIOS, require, rnti_list, scenario, test_plan_job

FIELD_MAX = 0xFFFF
ONE = 1 << REJECT_SLOPE_FRACTION


# TRAJECTORIES
class Trial:
    """One eight-path decode without the test, with its members' records."""

    def __init__(self, values, desc, members):
        entries = [desc.candidates[i] for i in members]
        union = 0
        for entry in entries:
            union |= entry.rnti_mask
        self.code = build_code(entries[0].dci_size, entries[0].al_log2)
        soft = candidate_values(values, entries[0])
        self.soft_sum = soft_sum(soft)
        self.plain = decode(self.code, recover_fixed(self.code, soft), list(desc.rnti), union)
        self.records = [select_member(self.plain, e.rnti_mask, list(desc.rnti), e.dci_size) for e in entries]
        self.nodes = int(code_program_arrays(self.code)[0].size)


def eight_path_trial(values, desc, members):
    return Trial(values, desc, members)


def lane_trial(occasion, desc, cand):
    return Trial(occasion.values, desc, members_of(desc, cand))


class Path:
    """Offsets and F_j of an eight-path decode at every node end it reaches without the test."""

    def __init__(self, trial):
        self.trial = trial
        self.offsets = [int(x) for x in trial.plain.offsets]
        self.frozen = [int(x) for x in trial.plain.frozen]
        self.total = trial.soft_sum
        self.nodes = trial.nodes

    def rejected_at(self, base, slope=0):
        return first_rejection(self.offsets, self.frozen, self.total, base, slope)

    def scaled(self, node):
        return self.offsets[node] * ONE

    def base_window(self, node, slope=0):
        """(lowest, highest) BASE that, with slope, rejects at node and at no earlier node end."""
        if not self.total or node >= len(self.offsets):
            return None
        unit = self.total << REJECT_BASE_SHIFT
        low = 0
        for k in range(node):
            low = max(low, -(-(self.scaled(k) - self.total * slope * self.frozen[k]) // unit))
        high = -(-(self.scaled(node) - self.total * slope * self.frozen[node]) // unit) - 1
        high = min(high, REJECT_BASE_OFF - 1)
        return (low, high) if 0 <= low <= high else None

    def slope_window(self, node, base=0):
        """(lowest, highest) SLOPE that, with base, rejects at node and at no earlier node end."""
        if not self.total or node >= len(self.offsets):
            return None
        fixed = self.total * (base << REJECT_BASE_SHIFT)
        low = 0
        for k in range(node):
            over = self.scaled(k) - fixed
            if over > 0:
                if not self.frozen[k]:
                    return None
                low = max(low, -(-over // (self.total * self.frozen[k])))
        over = self.scaled(node) - fixed
        if over <= 0:
            return None
        high = (over - 1) // (self.total * self.frozen[node]) if self.frozen[node] else FIELD_MAX
        high = min(high, FIELD_MAX)
        return (low, high) if low <= high else None


def pair_at(path, node):
    """A (BASE, SLOPE) pair with SLOPE over 0 that rejects at node and at no earlier node
    end, with the lowest BASE found and then the highest SLOPE, so that the SLOPE term decides."""
    for trial_slope in (200, 500, 1000, 2000, 4000, 8000, 16000):
        window = path.base_window(node, trial_slope)
        if window:
            slopes = path.slope_window(node, window[0])
            if slopes and slopes[1] > 0:
                return (window[0], slopes[1])
    return None


def fill_path(s, occasion, desc, cand, wanted, name, rnti=None, es_n0_db=None, draws=1500):
    """Draws the candidate's soft values until wanted(path) holds for its eight-path decode."""
    entry = desc.candidates[cand]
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
        path = Path(eight_path_trial(occasion.values, desc, members_of(desc, cand)))
        if wanted(path):
            if payload is not None:
                key = (entry.first_cce, entry.al_log2, entry.dci_size)
                s.sent.setdefault(desc.job_tag, []).append(key + (rnti, payload))
            return path
    raise RuntimeError(f"{name}: no draw for candidate {cand} in {draws}")


def class_of(desc, cand):
    entry = desc.candidates[cand]
    return reject_class(entry.al_log2, entry.dci_size)


def after_rate0_ends(code):
    """Ends of the nodes that follow a RATE0 node of 8 positions or more, past the first node.
    The offset does not move at a RATE0 node's own end, so a rejection comes at the next node
    end, whose F_j holds the RATE0 node's count."""
    kinds, sizes, _ = code_program_arrays(code)
    return [j + 1 for j in range(1, len(kinds) - 1) if kinds[j] == RATE0 and sizes[j] >= 3]


def reset_table(thresholds):
    table = list(REJECT_THRESHOLD_RESET_VALUES)
    for r, pair in thresholds.items():
        table[r] = threshold_value(*pair)
    return table


def post(s, desc, occasion, name, thresholds=None):
    s.place(desc)
    s.add_occasion(occasion, name)
    if thresholds:
        write_reject_thresholds(s, thresholds)


# NODE ENDS
@scenario
def boundary_node_ends(s):
    # One job, a decode per class: AL1 noise rejected at the end of node 0 by BASE alone (SLOPE
    # 0, the highest BASE that rejects there), AL4 noise rejected at the node end after a RATE0
    # node of 8 or more positions by a pair whose SLOPE term decides (the highest SLOPE that
    # rejects there),
    # an AL2 56-bit DCI rejected at the last node end
    # although a path passes the CRC, a merged AL8 decode of two members rejected partway, and an
    # AL16 DCI kept at the lowest BASE that keeps it with SLOPE 1,000 (or 100, 10 or 0, the first
    # at which that BASE is over 0).
    reject_descriptors(s)
    rntis = rnti_list(s, 3)
    entries = [(0, 0, 40, 0x1), (4, 2, 40, 0x1), (2, 1, 56, 0x1), (8, 3, 40, 0x1), (8, 3, 40, 0x6),
               (16, 4, 60, 0x3)]
    desc = s.descriptor(32, entries, rntis)
    occasion = s.occasion(32, 0.0, "job0")
    thresholds = {}

    first = fill_path(s, occasion, desc, 0, lambda p: p.base_window(0) is not None, "job0")
    thresholds[class_of(desc, 0)] = (first.base_window(0)[1], 0)

    def after_rate0(path):
        return any(pair_at(path, j) for j in after_rate0_ends(path.trial.code))

    slope_path = fill_path(s, occasion, desc, 1, after_rate0, "job0")
    slope_node = next(j for j in after_rate0_ends(slope_path.trial.code) if pair_at(slope_path, j))
    thresholds[class_of(desc, 1)] = pair_at(slope_path, slope_node)

    def last_with_pass(path):
        last = path.nodes - 1
        return (path.trial.records[0].outcome == PASS and len(path.offsets) == path.nodes
                and path.base_window(last, 200) is not None)

    last = fill_path(s, occasion, desc, 2, last_with_pass, "job0", rntis[0], (-3.0, 1.0), draws=4000)
    thresholds[class_of(desc, 2)] = (sum(last.base_window(last.nodes - 1, 200)) // 2, 200)

    def merged_partway(path):
        return path.trial.records[0].outcome == PASS and any(
            path.base_window(j, 500) for j in range(path.nodes // 3, path.nodes - 1))

    merged = fill_path(s, occasion, desc, 3, merged_partway, "job0", rntis[0],
                       (MARGINAL_DB[3] - 1.0, MARGINAL_DB[3] + 2.0), draws=3000)
    merged_node = next(j for j in range(merged.nodes // 3, merged.nodes - 1) if merged.base_window(j, 500))
    thresholds[class_of(desc, 3)] = (merged.base_window(merged_node, 500)[0], 500)

    kept = fill_path(s, occasion, desc, 5, lambda p: p.trial.records[0].outcome == PASS and max(p.offsets) > 0,
                     "job0", rntis[0], (MARGINAL_DB[4], MARGINAL_DB[4] + 2.0), draws=2000)
    for kept_slope in (1000, 100, 10, 0):
        low = 0
        while kept.rejected_at(low, kept_slope) >= 0:
            low += 1
        if low:
            break
    thresholds[class_of(desc, 5)] = (low, kept_slope)

    require(first.rejected_at(*thresholds[class_of(desc, 0)]) == 0, "boundary_node_ends: node 0")
    base, slope = thresholds[class_of(desc, 1)]
    require(slope_path.rejected_at(base, slope) == slope_node and slope_path.rejected_at(base, slope + 1) != slope_node,
            "boundary_node_ends: the RATE0 node end")
    require(last.rejected_at(*thresholds[class_of(desc, 2)]) == last.nodes - 1, "boundary_node_ends: last")
    require(merged.rejected_at(*thresholds[class_of(desc, 3)]) == merged_node, "boundary_node_ends: merged")
    require(low > 0 and kept.rejected_at(low - 1, kept_slope) >= 0, "boundary_node_ends: kept at the limit")
    post(s, desc, occasion, "job0", thresholds)
    read_reject_thresholds(s, thresholds)
    s.setup["tail"] = 0
    s.events.append(("tail", 1))
    s.notes.append(f"thresholds {thresholds}; rejected at node 0 of {first.nodes}, at node {slope_node} "
                   f"of {slope_path.nodes} after a RATE0 node, with F_j {slope_path.frozen[slope_node]}, at the "
                   f"last of {last.nodes} with a pass, at {merged_node} of {merged.nodes} for the merged "
                   f"decode; the AL16 DCI kept at BASE {low} with SLOPE {kept_slope}")


# SLOPE 0 AGAINST RELEASE 1.2'S RULE
def ratio_node(path, threshold):
    """First node end where offset * 2**16 > threshold * S, release 1.2's rule, or -1."""
    for node, offset in enumerate(path.offsets):
        if offset * (1 << 16) > threshold * path.total:
            return node
    return -1


@scenario
def boundary_slope_zero(s):
    # One noise decode per level at 40 and 60 bits in two jobs with SLOPE 0: job 0 at the lowest
    # BASE that keeps each decode by release 1.2's ratio rule and job 1 one below it. The node of
    # each rejection is formed here by the ratio rule and must be the model's.
    reject_descriptors(s)
    rntis = rnti_list(s, 2)
    entries = [(0, 4, 40, 0x3), (16, 4, 60, 0x1), (32, 3, 40, 0x2), (40, 3, 60, 0x3), (48, 2, 40, 0x1),
               (52, 2, 60, 0x2), (56, 1, 40, 0x3), (58, 1, 60, 0x1), (60, 0, 40, 0x2), (61, 0, 40, 0x1)]
    descs = [s.descriptor(62, entries[:9], rntis) for _ in range(2)]
    occasion = s.occasion(62, 0.0, "shared")
    keep = {}
    for cand in range(9):
        path = fill_path(s, occasion, descs[0], cand, lambda p: max(p.offsets) > 0 and p.total > 0, "shared")
        base = -(-max(path.offsets) * (1 << 16) // path.total)
        require(base < REJECT_BASE_OFF, f"boundary_slope_zero: candidate {cand} needs BASE {base}")
        require(path.rejected_at(base) < 0 and path.rejected_at(base - 1) == ratio_node(path, base - 1) >= 0,
                f"boundary_slope_zero: candidate {cand}")
        keep[class_of(descs[0], cand)] = base
    for job, desc in enumerate(descs):
        s.place(desc)
        s.add_occasion(occasion, f"job{job}")
    s.setup["tail"] = 0
    write_reject_thresholds(s, {r: (base, 0) for r, base in keep.items()})
    s.events += [("tail", 1), ("wait_head", 1)]
    write_reject_thresholds(s, {r: (base - 1, 0) for r, base in keep.items()})
    s.events += [("tail", 2), ("wait_head", 2), ("wait_cycles", 20), ("read_reg", REG_CNT_REJECTIONS, 9)]
    s.notes.append(f"BASE by class {keep} keeps every decode of job 0, one less rejects each in job 1")


# EVERY CLASS
CLASS_SIZES = {0: (20, 40, 60, 80), 1: (20, 40, 60, 100), 2: (20, 40, 60, 100), 3: (20, 40, 60, 100),
               4: (20, 40, 60, 100)}


@scenario
def boundary_classes(s):
    # A candidate in each of the twenty classes, DCIs on some and noise on the others, in three
    # jobs on one occasion: every threshold 0 with the bit, all ones with it, and 0 without it.
    # The registers are written between the jobs and read back, and CNT_REJECTIONS is read after
    # each job against the count of the model's decodes.
    rntis = rnti_list(s, 2)
    entries = []
    first = 0
    for level in (4, 3, 2, 1, 0):
        for size in CLASS_SIZES[level]:
            entries.append((first, level, size, 0x1 + (len(entries) % 3)))
            first += 1 << level
    descs = [s.descriptor(128, entries, rntis, early_reject=bit) for bit in (1, 1, 0)]
    occasion = s.occasion(128, 0.0, "shared")
    rng = s.rng("dcis")
    for cand, (first_cce, level, size, mask) in enumerate(entries):
        if rng.random() < 0.4:
            rnti = rntis[(mask & -mask).bit_length() - 1]
            s.send_dci(occasion, descs[0].job_tag, first_cce, level, size, rnti,
                       MARGINAL_DB[level] + float(rng.uniform(0.0, 3.0)))
    zero = {r: (0, 0) for r in range(REJECT_CLASSES)}
    ones = {r: (FIELD_MAX, FIELD_MAX) for r in range(REJECT_CLASSES)}
    counts = [decode_job(desc, occasion.values, 128, 0, 0, reject_thresholds=reset_table(table)).status.rejections
              for desc, table in zip(descs, (zero, ones, zero))]
    require(counts[0] >= 10 and counts[1] == 0 and counts[2] == 0, f"boundary_classes: rejections {counts}")
    for job, desc in enumerate(descs):
        s.place(desc)
        s.add_occasion(occasion, f"job{job}")
    s.setup["tail"] = 0
    read_reject_thresholds(s, dict(enumerate(REJECT_THRESHOLD_RESET)))
    total = 0
    for job, table in enumerate((zero, ones, zero)):
        write_reject_thresholds(s, table)
        read_reject_thresholds(s, table)
        total += counts[job]
        s.events += [("tail", job + 1), ("wait_head", job + 1), ("wait_cycles", 20),
                     ("read_reg", REG_CNT_REJECTIONS, total)]
    s.notes.append(f"rejections {counts} at thresholds 0, all ones, and 0 without the bit")


# S = 0, THE EXEMPT CODE AND THE WIDEST LIMIT
@scenario
def boundary_limits(s):
    # Three cases in one job with the bit:
    # - all-zero AL1, AL2 and AL4 candidates (S = 0, one merged decode) at (0, all ones) and (0,
    #   0), never rejected
    # - AL1 candidates of 84 bits, where K = E and no frozen position counts, a DCI and noise,
    #   at threshold 0, never rejected
    # - AL16 candidates of 60 and 100 bits holding only -32 and +31, so S is near 55,296, at
    #   BASE 0xFFFE and SLOPE 0xFFFF, whose limit passes 2**32 and does not wrap in 42 bits
    reject_descriptors(s)
    rntis = rnti_list(s, 2)
    entries = [(0, 0, 40, 0x1), (2, 1, 40, 0x3), (4, 2, 60, 0x1), (4, 2, 60, 0x2), (8, 0, 84, 0x1),
               (9, 0, 84, 0x2), (10, 0, 84, 0x1), (16, 4, 60, 0x1), (32, 4, 100, 0x3)]
    desc = s.descriptor(48, entries, rntis)
    occasion = s.occasion(48, 0.0, "job0")
    for cce in range(8):
        occasion.set_cce(cce, np.zeros(CCE_VALUES, dtype=np.int64))
    s.send_dci(occasion, desc.job_tag, 8, 0, 84, rntis[0], 6.0)
    rng = s.rng("extreme")
    for first_cce, size in ((16, 60), (32, 100)):
        code = build_code(size, 4)
        span = slice(first_cce * CCE_VALUES, first_cce * CCE_VALUES + code.e_size)
        occasion.values[span] = np.where(rng.random(code.e_size) < 0.5, -32, 31)
    thresholds = {reject_class(0, 40): (0, FIELD_MAX), reject_class(1, 40): (0, 0), reject_class(2, 60): (0, 0),
                  reject_class(0, 84): (0, 0), reject_class(4, 60): (FIELD_MAX - 1, FIELD_MAX),
                  reject_class(4, 100): (FIELD_MAX - 1, FIELD_MAX)}
    require(exempt(build_code(84, 0)) and int(frozen_totals(build_code(84, 0))[-1]) == 0,
            "boundary_limits: AL1 84 bits has counted positions")
    paths = [Path(eight_path_trial(occasion.values, desc, members_of(desc, cand))) for cand in range(9)]
    for cand, path in enumerate(paths):
        pair = thresholds[class_of(desc, cand)]
        require(path.rejected_at(*pair) < 0, f"boundary_limits: candidate {cand} is rejected")
    for cand in (7, 8):
        require(paths[cand].total * ((FIELD_MAX - 1) << REJECT_BASE_SHIFT) >= 1 << 32 and max(paths[cand].offsets) > 0,
                f"boundary_limits: the limit of candidate {cand}")
    post(s, desc, occasion, "job0", thresholds)
    s.setup["tail"] = 0
    s.events += [("tail", 1), ("wait_head", 1), ("wait_cycles", 20), ("read_reg", REG_CNT_REJECTIONS, 0)]
    s.notes.append(f"S of the AL16 decodes {paths[7].total} and {paths[8].total}, largest offsets "
                   f"{max(paths[7].offsets)} and {max(paths[8].offsets)}")


# ESCALATIONS
@scenario
def boundary_escalations(s):
    # An adaptive job with the bit at the reset ESC_THRESHOLD values: eight AL1 40-bit noise
    # lanes that escalate, in two groups, with REJECT_THRESHOLD[1] at BASE 0 and the SLOPE that
    # rejects lane 0's escalation at the middle of its program. Rejected escalations carry
    # escalated and rejected.
    adaptive_descriptors(s)
    reject_descriptors(s)
    rntis = rnti_list(s, 1)
    entries = [(i, 0, 40, 0x1) for i in range(8)]
    desc = s.descriptor(8, entries, rntis)
    occasion = s.occasion(8, 0.0, "job0")
    slope = None
    for cand in range(8):
        def wanted(lane, cand=cand):
            if not lane.escalated:
                return False
            path = Path(lane_trial(occasion, desc, cand))
            if slope is None:
                return any(path.slope_window(j) for j in range(path.nodes // 3, 2 * path.nodes // 3))
            return True
        fill_lane(s, occasion, desc, cand, wanted, ESC_RESET[0], "job0", draws=2000)
        if slope is None:
            path = Path(lane_trial(occasion, desc, 0))
            node = next(j for j in range(path.nodes // 3, 2 * path.nodes // 3) if path.slope_window(j))
            slope = sum(path.slope_window(node)) // 2
    thresholds = {reject_class(0, 40): (0, slope)}
    result = decode_job(desc, occasion.values, 8, 0, 0, reject_thresholds=reset_table(thresholds))
    require(result.status.escalations == 8 and result.status.rejections >= 1,
            f"boundary_escalations: {result.status.escalations} escalations, {result.status.rejections} rejections")
    post(s, desc, occasion, "job0", thresholds)
    s.setup["tail"] = 0
    s.events += [("tail", 1), ("wait_head", 1), ("wait_cycles", 20),
                 ("read_reg", REG_CNT_REJECTIONS, result.status.rejections)]
    s.notes.append(f"SLOPE {slope} with BASE 0: {result.status.rejections} of 8 escalations rejected")


# ABORT AND RESET
def abort_job(s, name):
    """The job of the rejection abort runs with (BASE, SLOPE) thresholds: five noise decodes at
    N = 512 that the boundary rejects partway, then an AL2 DCI."""
    rntis = rnti_list(s, 2)
    entries = [(0, 2, 40, 0x1), (4, 2, 40, 0x3), (8, 3, 60, 0x1), (16, 3, 60, 0x2), (24, 3, 60, 0x1),
               (32, 1, 40, 0x1)]
    desc = s.descriptor(34, entries, rntis, early_reject=1)
    occasion = s.occasion(34, 0.0, name)
    thresholds = {}
    for cand in range(5):
        klass = class_of(desc, cand)

        def wanted(path, klass=klass):
            middle = range(path.nodes // 4, 3 * path.nodes // 4)
            if klass not in thresholds:
                return any(pair_at(path, j) for j in middle)
            return path.rejected_at(*thresholds[klass]) in middle

        path = fill_path(s, occasion, desc, cand, wanted, name, draws=3000)
        if klass not in thresholds:
            node = next(j for j in range(path.nodes // 4, 3 * path.nodes // 4) if pair_at(path, j))
            thresholds[klass] = pair_at(path, node)
    s.send_dci(occasion, desc.job_tag, 32, 1, 40, rntis[0], 5.0)
    s.place(desc)
    return thresholds, len(s.add_occasion(occasion, name))


# seeds up to 100 step 150 cycles from 100, and seeds from 101 step one cycle from 620
@scenario
def boundary_abort(s):
    delay = 100 + 150 * (s.seed - 1) if s.seed <= 100 else 620 + (s.seed - 101)
    seed, s.seed = s.seed, 1
    thresholds, beats = abort_job(s, "job0")
    _, occasion = job_after(s, "job1", early_reject=0, adaptive=0)
    s.seed = seed
    s.add_occasion(occasion, "job1")
    s.setup.update(stream_stall=0, ar_stall=0, r_stall=0, mem_latency_min=8, mem_latency_max=8)
    s.setup["tail"] = 0
    s.setup["abortable_jobs"] = 0x1
    write_reject_thresholds(s, thresholds)
    s.events += [("tail", 1), ("wait_stream", beats), ("wait_cycles", delay),
                 ("write_reg", REG_CTRL, 3), ("wait_head", 1), ("tail", 2)]
    s.model_events = [event for event in s.events if event[0] == "write_reg" and event[1] != REG_CTRL]
    s.model_events.append(("tail", 2))
    s.register_masks[COUNTERS["passes"]] = 0
    s.register_masks[REG_CNT_REJECTIONS] = 0
    s.notes.append(f"abort {delay} cycles after job 0's last beat; thresholds {thresholds}")


@scenario
def boundary_reset(s):
    # A reset 550, 800, 1,000 or 1,200 cycles after the last beat, in the rejected decodes, with
    # the testbench's access in the first cycle after it; the thresholds are written again.
    delay = (550, 800, 1000, 1200)[(s.seed - 1) % 4]
    seed, s.seed = s.seed, 1
    thresholds, beats = abort_job(s, "job0")
    after, occasion = job_after(s, "job1", place=False, early_reject=0, adaptive=0)
    again, again_occasion = job_after(s, "job2", place=False, early_reject=1, adaptive=0)
    s.seed = seed
    s.gap(delay + 3000)
    s.add_occasion(occasion, "job1")
    s.add_occasion(again_occasion, "job2")
    s.setup.update(stream_stall=0, ar_stall=0, r_stall=0, mem_latency_min=8, mem_latency_max=8)
    s.setup["tail"] = 0
    write_reject_thresholds(s, thresholds)
    s.events += [("tail", 1), ("wait_stream", beats), ("wait_cycles", delay)]
    rewrite = [("write_mem", addr, data) for addr, data in s.descriptor_lines(after, 0)]
    rewrite += [("write_mem", addr, data) for addr, data in s.descriptor_lines(again, 1)]
    rewrite += [("write_reg", 0x140 + 4 * r, threshold_value(*pair)) for r, pair in sorted(thresholds.items())]
    s.model_events = s.events + [("hold", "cut"), ("reset",)] + rewrite + [("tail", 2)]
    s.events += [("reset",)] + rewrite + [("tail", 2)]
    s.notes.append(f"reset {delay} cycles after job 0's last beat; thresholds {thresholds}")


# RANDOM TRAFFIC
TRAFFIC_PAIRS = ((0, 0), (2000, 0), (0, 300), (2000, 600), (6000, 1500), (0, 3000), (12000, 0),
                 (REJECT_BASE_OFF, FIELD_MAX))


def boundary_traffic(base):
    def run(s):
        reject_descriptors(s, 0.5, s.rng("early_reject"))
        draw = s.rng("reject_pairs")
        pairs = {r: TRAFFIC_PAIRS[int(draw.integers(0, len(TRAFFIC_PAIRS)))] for r in range(REJECT_CLASSES)}
        SCENARIOS[f"adaptive_{base}"](s)
        for r, pair in pairs.items():
            s.setup[f"reject_threshold_{r}"] = threshold_value(*pair)
        if s.setup.get("abortable_jobs"):
            s.register_masks[REG_CNT_REJECTIONS] = 0
        s.notes.append(f"early_reject share 0.5, REJECT_THRESHOLD pairs {pairs}")
    return run


for _base in ("traffic_jobs", "traffic_abort", "traffic_reset"):
    SCENARIOS[f"boundary_{_base}"] = boundary_traffic(_base)


# NOISE-ONLY JOBS
def noise_job(s, size, thresholds=None, scale=1):
    """The test plan's layout of 24 candidates of one size over 128 CCEs, noise only, eight RNTIs,
    OSD off and no stall. thresholds None keeps the reset values, and otherwise each class takes
    the largest BASE, with SLOPE 0, that rejects half its decodes before position N/2. Every
    class that is not exempt must have at least half its decodes rejected there."""
    s.junk_bits = False
    rntis = rnti_list(s, 8)
    placements = {4: [0, 16], 3: [32, 40, 48, 56], 2: [64, 68, 72, 76, 80, 84],
                  1: [88, 90, 92, 94, 96, 98], 0: [100, 104, 108, 112, 116, 120]}
    entries = [(first, level, size, 0xFF) for level in (0, 1, 2, 3, 4) for first in placements[level]]
    desc = s.descriptor(128, entries, rntis, early_reject=1, osd_enable=0, cycle_budget=24000)
    occasion = s.occasion(128, 0.0, "job0")
    occasion.values[:] = quantize(noise_only(occasion.values.size, 0.0, s.rng("noise")), 0.0, scale * SOFT_RMS)

    by_class = {}
    for cand, entry in enumerate(entries):
        path = Path(eight_path_trial(occasion.values, desc, [cand]))
        by_class.setdefault(class_of(desc, cand), []).append(path)
    table = list(REJECT_THRESHOLD_RESET_VALUES)
    chosen = {}
    shares = {}
    for r, paths in sorted(by_class.items()):
        code = paths[0].trial.code
        kinds, sizes, firsts = code_program_arrays(code)
        early = [j for j in range(len(kinds)) if firsts[j] + (1 << sizes[j]) <= code.n_size // 2]
        if thresholds is not None:
            # the largest BASE rejecting each decode before N/2, and their median
            bests = []
            for path in paths:
                rises = [path.offsets[j] * (1 << 16) // path.total for j in early
                         if j < len(path.offsets) and path.total]
                bests.append(max(rises) - 1 if rises and max(rises) > 0 else -1)
            bests.sort(reverse=True)
            base = max(0, bests[(len(bests) - 1) // 2])
            chosen[r] = (base, 0)
            table[r] = threshold_value(base, 0)
        pair = chosen.get(r, REJECT_THRESHOLD_RESET[r])
        stops = [path.rejected_at(*pair) for path in paths]
        shares[r] = (sum(0 <= node and node in early for node in stops), len(paths), exempt(code))
    if chosen:
        write_reject_thresholds(s, chosen)
    s.place(desc)
    s.add_occasion(occasion, "job0")
    s.setup["tail"] = 0
    s.events.append(("tail", 1))
    for key in ("ar_stall", "aw_stall", "w_stall", "b_stall", "r_stall", "stream_stall"):
        s.setup[key] = 0
    s.setup["mem_latency_min"] = s.setup["mem_latency_max"] = 16
    missed = {r: v for r, v in shares.items() if not v[2] and 2 * v[0] < v[1]}
    s.notes.append(f"decodes rejected before N/2 by class (rejected, decodes, exempt): {shares}; "
                   f"thresholds {chosen or 'at reset'}")
    require(not missed, f"{s.name}: classes {sorted(missed)} reject under half their noise before N/2: {missed}")


@scenario
def boundary_noise_40(s):
    noise_job(s, 40, thresholds={})


@scenario
def boundary_noise_60(s):
    noise_job(s, 60, thresholds={})


@scenario
def boundary_noise_reset_40(s):
    noise_job(s, 40)


@scenario
def boundary_noise_reset_60(s):
    noise_job(s, 60)


# PERFORMANCE
@scenario
def perf_job_reject_no_osd(s):
    reject_descriptors(s)
    test_plan_job(s, osd_enable=0)


@scenario
def perf_job_adaptive_reject_no_osd(s):
    adaptive_descriptors(s)
    reject_descriptors(s)
    test_plan_job(s, osd_enable=0)
