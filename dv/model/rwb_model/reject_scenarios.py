from dataclasses import dataclass

import numpy as np

from .adaptive_scenarios import (CLEAN_DB, ESC_LIMIT, ESC_RESET, MARGINAL_DB, adaptive_descriptors, esc_class,
                                 escalates_and_passes, escalations, fill_lane, lane_outcome, members_of,
                                 passes_two, write_thresholds)
from .block import COUNTERS, REG_CTRL
from .channel import SOFT_RMS, noise_only, quantize
from .construct import CCE_VALUES, build_code
from .crc import rnti_mask_word
from .decoder import REJECT_OFF, decode
from .fast_decoder import code_program_arrays, fast_list_decode
from .job import candidate_values, decode_job, select_member
from .layout import FAIL, PASS
from .osd import osd_records
from .osd_scenarios import OPEN_BUDGET, RECOVERY_DB, UNIFORM_ACCEPT, osd_defaults
from .rate_recovery import recover_fixed, soft_sum
from .rejection import (REG_CNT_REJECTIONS, REJECT_THRESHOLD_RESET, read_reject_thresholds,
                        reg_reject_threshold, reject_descriptors, threshold_pair, threshold_value,
                        write_reject_thresholds)
from .rejection import reject_class as boundary_class
from .scenarios import SCENARIOS, require, rnti_list, scenario, test_plan_job

REG_CNT_ESCALATIONS = COUNTERS["escalations"]
THRESHOLD_ONE = 1 << 16
CTRL_ABORT_ENABLE = 3


# Release 1.2's ten ratio classes, by level and A up to 40 or over. The scenarios of that
# release keep their thresholds by ratio class, and each is written as BASE with SLOPE 0 to the
# two rejection classes that cover it, which gives the same decodes.
RATIO_CLASSES = 10


def spread(thresholds):
    """REJECT_THRESHOLD by rejection class from thresholds by ratio class."""
    out = {}
    for ratio_class, value in thresholds.items():
        level, wide = divmod(ratio_class, 2)
        for band in ((2, 3) if wide else (0, 1)):
            out[4 * level + band] = value
    return out


def write_reject(s, thresholds, events=None):
    """REJECT_THRESHOLD writes by ratio class, placed where the next job takes them."""
    if events is None:
        write_reject_thresholds(s, spread(thresholds))
    else:
        events += [("write_reg", reg_reject_threshold(r), threshold_value(*threshold_pair(value)))
                   for r, value in sorted(spread(thresholds).items())]


def read_reject(s, thresholds):
    read_reject_thresholds(s, spread(thresholds))


# EIGHT-PATH DECODES WITH THE TEST
def run_nodes(code, channel, rntis, union, count, limit=-1, list_size=8):
    """The fast decode over the first count nodes of the program."""
    masks = np.array([rnti_mask_word(int(r)) for r in rntis], dtype=np.int64)
    kinds, sizes, firsts = code_program_arrays(code)
    return fast_list_decode(np.asarray(channel, dtype=np.int64), code.n_log2, code.kind, code.index,
                            code.payload_rows, code.crc_offset, masks, union, code.dci_size,
                            kinds[:count], sizes[:count], firsts[:count], list_size, limit)


def two_path_end(lane, desc, cand):
    """Node at whose end the lane's two-path decode stops."""
    entry = desc.candidates[cand]
    union = 0
    for i in members_of(desc, cand):
        union |= desc.candidates[i].rnti_mask
    code = build_code(entry.dci_size, entry.al_log2)
    nodes = len(code_program_arrays(code)[0])
    for count in range(1, nodes + 1):
        if run_nodes(code, lane.channel, desc.rnti, union, count, list_size=2)[4]:
            return count - 1
    return nodes - 1


@dataclass
class Trial:
    """One eight-path decode of a job with early_reject, before a threshold is chosen."""
    soft_sum: int
    channel: object
    code: object
    union: int
    rntis: list
    plain: object     # result without the test
    records: list     # the members' records without the test
    offsets: list     # accumulated offset at the end of each node, up to the node where it stops

    @property
    def nodes(self):
        return len(code_program_arrays(self.code)[0])

    @property
    def stop_node(self):
        return len(self.offsets) - 1

    def rises(self):
        """Node ends at which the offset rises."""
        return [k for k, offset in enumerate(self.offsets) if offset > (self.offsets[k - 1] if k else 0)]

    def thresholds_for(self, node):
        """(lowest, highest) REJECT_THRESHOLD that rejects the decode at the end of node and at no
        earlier node end, or None."""
        low_limit = self.offsets[node - 1] if node else 0
        high_limit = self.offsets[node] - 1
        if self.soft_sum == 0 or high_limit < low_limit:
            return None
        low = -(-low_limit * THRESHOLD_ONE // self.soft_sum)
        high = min(((high_limit + 1) * THRESHOLD_ONE - 1) // self.soft_sum, REJECT_OFF - 1)
        return (low, high) if low <= high else None

    def with_threshold(self, threshold):
        return decode(self.code, self.channel, self.rntis, self.union, reject=(threshold, self.soft_sum))

    def ratio(self):
        """The lowest threshold that keeps the decode."""
        top = self.offsets[-1] if self.offsets else 0
        return -(-top * THRESHOLD_ONE // self.soft_sum) if self.soft_sum else 0


def eight_path_trial(values, desc, members):
    entries = [desc.candidates[i] for i in members]
    union = 0
    for entry in entries:
        union |= entry.rnti_mask
    code = build_code(entries[0].dci_size, entries[0].al_log2)
    soft = candidate_values(values, entries[0])
    channel = recover_fixed(code, soft)
    rntis = list(desc.rnti)
    plain = decode(code, channel, rntis, union)
    records = [select_member(plain, e.rnti_mask, rntis, e.dci_size) for e in entries]
    offsets = []
    nodes = len(code_program_arrays(code)[0])
    for count in range(1, nodes + 1):
        result = run_nodes(code, channel, rntis, union, count)
        offsets.append(int(result[3]))
        if result[4]:
            break
    return Trial(soft_sum(soft), channel, code, union, rntis, plain, records, offsets)


def fill_trial(s, occasion, desc, cand, wanted, name, rnti=None, es_n0_db=None, draws=600):
    """Draws the soft values of one candidate's CCEs, a DCI to rnti at es_n0_db or noise, until
    wanted(trial) holds for its eight-path decode. A (low, high) pair draws each DCI's Es/N0
    between the two. Returns the trial."""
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
        trial = eight_path_trial(occasion.values, desc, members)
        if wanted(trial):
            if payload is not None:
                key = (entry.first_cce, entry.al_log2, entry.dci_size)
                s.sent.setdefault(desc.job_tag, []).append(key + (rnti, payload))
            return trial
    raise RuntimeError(f"{name}: no draw for candidate {cand} in {draws}")


def reject_class(desc, cand):
    entry = desc.candidates[cand]
    return esc_class(entry.dci_size, entry.al_log2)


def rejected_at(trial, threshold):
    return trial.with_threshold(threshold).reject_node


def rejections(desc, values, thresholds, adaptive=False, esc_thresholds=ESC_RESET):
    """Decodes of an accepted job that early rejection ends, from the decoder alone: every eight-path
    decode, and in an adaptive job only the escalated ones."""
    count = 0
    seen = set()
    for cand, entry in enumerate(desc.candidates[: desc.num_cand]):
        key = (entry.first_cce, entry.al_log2, entry.dci_size)
        if key in seen:
            continue
        seen.add(key)
        members = members_of(desc, cand)
        union = 0
        for i in members:
            union |= desc.candidates[i].rnti_mask
        code = build_code(entry.dci_size, entry.al_log2)
        soft = candidate_values(values, entry)
        channel = recover_fixed(code, soft)
        klass = esc_class(entry.dci_size, entry.al_log2)
        if adaptive:
            two = decode(code, channel, desc.rnti, union, list_size=2)
            dead = bool(two.early_end) or not any(int(mask) & union for mask in two.alive)
            if not (dead and min(ESC_LIMIT, int(two.offset + two.metrics[0])) <= esc_thresholds[klass]):
                continue
        count += int(decode(code, channel, desc.rnti, union, reject=(thresholds[klass], soft_sum(soft))).rejected)
    return count


# NODE ENDS
@scenario
def reject_node_ends(s):
    # One job with early_reject and one candidate or decode per class, each class threshold chosen
    # from the decode's own offsets: an AL1 noise decode rejected at the end of node 0 (a REP node)
    # with the limit one below the offset there, an AL4 noise decode rejected partway with the
    # limit equal to the offset of the node end before, an AL2 DCI rejected at the last node end
    # although a path passes the CRC, a merged AL8 decode whose first member would pass, an AL16
    # noise decode rejected and dead at the same node end, and an AL2 DCI kept with the limit
    # equal to its largest offset.
    reject_descriptors(s)
    rntis = rnti_list(s, 3)
    entries = [(0, 0, 40, 0x1), (4, 2, 40, 0x1), (2, 1, 56, 0x1), (8, 3, 40, 0x1), (8, 3, 40, 0x6),
               (16, 4, 40, 0x3), (32, 1, 40, 0x2)]
    desc = s.descriptor(34, entries, rntis)
    occasion = s.occasion(34, 0.0, "job0")
    thresholds = {}

    first = fill_trial(s, occasion, desc, 0, lambda t: t.thresholds_for(0) is not None, "job0")
    thresholds[reject_class(desc, 0)] = first.thresholds_for(0)[1]

    def partway(trial):
        middle = [k for k in trial.rises() if trial.nodes // 3 <= k <= 2 * trial.nodes // 3]
        return bool(middle) and trial.thresholds_for(middle[0]) is not None

    middle = fill_trial(s, occasion, desc, 1, partway, "job0")
    middle_node = [k for k in middle.rises() if k >= middle.nodes // 3][0]
    thresholds[reject_class(desc, 1)] = middle.thresholds_for(middle_node)[0]

    def last_with_pass(trial):
        return (trial.records[0].outcome == PASS and trial.stop_node == trial.nodes - 1
                and trial.thresholds_for(trial.nodes - 1) is not None)

    last = fill_trial(s, occasion, desc, 2, last_with_pass, "job0", rntis[0], (-3.0, 1.0), draws=4000)
    thresholds[reject_class(desc, 2)] = sum(last.thresholds_for(last.nodes - 1)) // 2

    def merged_partway(trial):
        return (trial.records[0].outcome == PASS and len(trial.rises()) >= 2
                and trial.rises()[-1] < trial.nodes - 1)

    merged = fill_trial(s, occasion, desc, 3, merged_partway, "job0", rntis[0], (MARGINAL_DB[3] - 1.0,
                        MARGINAL_DB[3] + 2.0), draws=2000)
    merged_node = merged.rises()[-1]
    thresholds[reject_class(desc, 3)] = merged.thresholds_for(merged_node)[0]

    def dead_and_rejected(trial):
        return trial.plain.early_end and trial.thresholds_for(trial.stop_node) is not None

    dead = fill_trial(s, occasion, desc, 5, dead_and_rejected, "job0", draws=2000)
    thresholds[reject_class(desc, 5)] = dead.thresholds_for(dead.stop_node)[1]

    kept = fill_trial(s, occasion, desc, 6, lambda t: t.records[0].outcome == PASS and t.offsets[-1] > 0,
                      "job0", rntis[1], (MARGINAL_DB[1], MARGINAL_DB[1] + 2.0), draws=2000)
    thresholds[reject_class(desc, 6)] = kept.ratio()

    require(rejected_at(first, thresholds[0]) == 0, "reject_node_ends: node 0")
    require(rejected_at(middle, thresholds[4]) == middle_node, "reject_node_ends: partway")
    require(rejected_at(last, thresholds[3]) == last.nodes - 1, "reject_node_ends: last node")
    require(rejected_at(merged, thresholds[6]) == merged_node, "reject_node_ends: merged")
    require(rejected_at(dead, thresholds[8]) == dead.stop_node, "reject_node_ends: dead")
    require(rejected_at(kept, thresholds[2]) < 0 and rejected_at(kept, thresholds[2] - 1) >= 0,
            "reject_node_ends: kept at the limit")
    s.place(desc)
    s.add_occasion(occasion, "job0")
    s.setup["tail"] = 0
    write_reject(s, thresholds)
    read_reject(s, thresholds)
    s.events.append(("tail", 1))
    s.notes.append(f"thresholds {thresholds}; rejected at node 0 of {first.nodes}, {middle_node} of "
                   f"{middle.nodes}, the last of {last.nodes} with a pass, {merged_node} of {merged.nodes} "
                   f"for the merged decode, {dead.stop_node} of {dead.nodes} where every path dies; "
                   f"candidate 6 kept at a limit equal to its offset {kept.offsets[-1]}")


def middle_threshold(trial):
    """A threshold that rejects the decode at the rise of its offset nearest the middle of its
    program, or None."""
    rises = [k for k in trial.rises() if trial.thresholds_for(k) is not None]
    if not rises:
        return None
    node = min(rises, key=lambda k: abs(2 * k - trial.nodes))
    return sum(trial.thresholds_for(node)) // 2


# EVERY CLASS AT 0 AND 0xFFFF
def class_job(s, name, **fields):
    """Every class, 40 and 60 bits at each level, with DCIs on some and noise on the others."""
    rntis = rnti_list(s, 2, name)
    entries = []
    for size, base in ((40, 0), (60, 32)):
        entries += [(base, 4, size, 0x3), (base + 16, 3, size, 0x1), (base + 24, 2, size, 0x2),
                    (base + 28, 1, size, 0x3), (base + 30, 0, size, 0x1), (base + 31, 0, size, 0x2)]
    desc = s.descriptor(64, entries, rntis, **fields)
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


@scenario
def reject_thresholds(s):
    # Every class at threshold 0 in a job with the bit, at 0xFFFF in the next, and at 0 again in a
    # job without the bit. The reset values are read first, the thresholds are written between the
    # jobs and read back, and
    # CNT_REJECTIONS is read after each job against counts formed here from the decoder alone.
    zero = dict.fromkeys(range(RATIO_CLASSES), 0)
    off = dict.fromkeys(range(RATIO_CLASSES), 0xFFFFFFFF)
    first, first_occasion = class_job(s, "job0", early_reject=1)
    second, second_occasion = class_job(s, "job1", early_reject=1)
    third, _ = class_job(s, "job2", early_reject=0)
    low = rejections(first, first_occasion.values, zero)
    high = rejections(second, second_occasion.values, dict.fromkeys(range(RATIO_CLASSES), REJECT_OFF))
    require(low >= 8 and high == 0, f"reject_thresholds: {low} and {high} rejections")
    s.setup["tail"] = 0
    read_reject_thresholds(s, dict(enumerate(REJECT_THRESHOLD_RESET)))
    s.events.append(("read_reg", REG_CNT_REJECTIONS, 0))
    write_reject(s, zero)
    read_reject(s, zero)
    s.events += [("tail", 1), ("wait_head", 1), ("wait_cycles", 20), ("read_reg", REG_CNT_REJECTIONS, low)]
    write_reject(s, off)
    read_reject(s, off)
    s.events += [("tail", 2), ("wait_head", 2), ("wait_cycles", 20), ("read_reg", REG_CNT_REJECTIONS, low)]

    # byte lanes, then threshold 0 for the job without the bit
    s.events += [("write_strb", reg_reject_threshold(3), 0x0000_1200, 0x2),
                 ("write_strb", reg_reject_threshold(7), 0x5A5A_5A34, 0x5),
                 ("read_reg", reg_reject_threshold(3), 0xFFFF_12FF),
                 ("read_reg", reg_reject_threshold(7), 0xFF5A_FF34)]
    write_reject(s, zero)
    s.events += [("tail", 3), ("wait_head", 3), ("wait_cycles", 20), ("read_reg", REG_CNT_REJECTIONS, low)]
    s.notes.append(f"job 0 rejects {low} decodes at threshold 0, job 1 none at 0xFFFF, job 2 has no "
                   "early_reject bit and rejects none at 0")


# LIMITS OF EVERY CLASS
@scenario
def reject_limits(s):
    # One noise decode per class on one occasion, in two jobs. Job 0 sets each class's threshold to
    # the lowest that keeps its decode, where offset * 2**16 <= threshold * S holds with the largest
    # offset, and job 1 sets it one lower, which rejects every decode. The AL16 60-bit candidate
    # holds values of -32 and +31 only, so its S is near the largest (1,728 x 32) and its offset
    # passes 4,095.
    rntis = rnti_list(s, 2)
    entries = [(0, 4, 40, 0x3), (16, 4, 60, 0x1), (32, 3, 40, 0x2), (40, 3, 60, 0x3), (48, 2, 40, 0x1),
               (52, 2, 60, 0x2), (56, 1, 40, 0x3), (58, 1, 60, 0x1), (60, 0, 40, 0x2), (61, 0, 60, 0x3)]
    descs = [s.descriptor(62, entries, rntis, early_reject=1) for _ in range(2)]
    desc = descs[0]
    occasion = s.occasion(62, 0.0, "shared")
    rng = s.rng("extreme")
    code = build_code(60, 4)
    span = slice(16 * CCE_VALUES, 16 * CCE_VALUES + code.e_size)
    occasion.values[span] = np.where(rng.random(code.e_size) < 0.5, -32, 31)

    def limited(trial):
        return trial.offsets[-1] > 0 and trial.ratio() < REJECT_OFF

    kept = {}
    for cand in range(len(entries)):
        if cand == 1:
            trial = eight_path_trial(occasion.values, desc, [cand])
            require(limited(trial) and trial.offsets[-1] > 4095, "reject_limits: the extreme AL16 decode")
        else:
            trial = fill_trial(s, occasion, desc, cand, limited, "shared")
        kept[reject_class(desc, cand)] = (trial.ratio(), trial)
    for klass, (threshold, trial) in kept.items():
        require(rejected_at(trial, threshold) < 0 and rejected_at(trial, threshold - 1) >= 0,
                f"reject_limits: class {klass} at {threshold}")
    for job, item in enumerate(descs):
        s.place(item)
        s.add_occasion(occasion, f"job{job}")
    s.setup["tail"] = 0
    write_reject(s, {c: value for c, (value, _) in kept.items()})
    s.events += [("tail", 1), ("wait_head", 1)]
    write_reject(s, {c: value - 1 for c, (value, _) in kept.items()})
    s.events += [("tail", 2), ("wait_head", 2), ("wait_cycles", 20),
                 ("read_reg", REG_CNT_REJECTIONS, len(entries))]
    extreme = kept[9][1]
    s.notes.append(f"thresholds {dict((c, v) for c, (v, _) in sorted(kept.items()))} keep every decode in "
                   f"job 0, one less rejects each in job 1; the AL16 60-bit decode has S = "
                   f"{extreme.soft_sum} and a largest offset of {extreme.offsets[-1]}")


# S = 0
@scenario
def reject_zero_sum(s):
    # Candidates on all-zero CCEs have S = 0, so a limit of 0 at any threshold, and keep an offset
    # of 0, so threshold 0 never rejects them, a merged decode of two members included. The AL8
    # candidate over the same CCEs and one noise CCE has S > 0 and is rejected at 0, and a clean
    # AL8 DCI of the same class keeps an offset of 0 and passes at 0.
    reject_descriptors(s)
    rntis = rnti_list(s, 2)
    entries = [(0, 0, 40, 0x1), (2, 1, 40, 0x3), (4, 2, 56, 0x1), (0, 3, 40, 0x2), (8, 3, 40, 0x1),
               (4, 2, 56, 0x2)]
    desc = s.descriptor(16, entries, rntis)
    occasion = s.occasion(16, 0.0, "job0")
    s.send_dci(occasion, desc.job_tag, 8, 3, 40, rntis[0], 12.0)
    for cce in (0, 2, 3, 4, 5, 6, 7):
        occasion.set_cce(cce, np.zeros(CCE_VALUES, dtype=np.int64))
    thresholds = {0: 0, 2: 0, 5: 0, 6: 0}
    trials = [eight_path_trial(occasion.values, desc, members_of(desc, cand)) for cand in range(5)]
    require(all(t.soft_sum == 0 and rejected_at(t, 0) < 0 for t in trials[:3]),
            "reject_zero_sum: an all-zero candidate is rejected")
    require(trials[3].soft_sum > 0 and rejected_at(trials[3], 0) >= 0,
            "reject_zero_sum: the AL8 candidate over the zero CCEs is kept")
    require(trials[4].records[0].outcome == PASS and rejected_at(trials[4], 0) < 0,
            "reject_zero_sum: the clean DCI is rejected")
    s.place(desc)
    s.add_occasion(occasion, "job0")
    s.setup["tail"] = 0
    write_reject(s, thresholds)
    s.events.append(("tail", 1))
    s.notes.append(f"candidates 0, 1, 2 and 5 on all-zero CCEs at threshold 0, candidate 3 with S = "
                   f"{trials[3].soft_sum} rejected at node {rejected_at(trials[3], 0)}, and a clean AL8 "
                   "DCI kept at 0")


# RECORDS THAT NO DECODE GIVES
@scenario
def reject_invalid_underrun(s):
    # A job with the bit and every threshold 0 whose occasion ends with tlast after 6 of its 16
    # CCEs. Noise on the CCEs that arrived is rejected, while INVALID candidates (a K over E and a
    # fifth DCI size) and UNDERRUN candidates on the missing CCEs carry no rejected flag.
    rntis = rnti_list(s, 2)
    entries = [(0, 0, 40, 0x1), (1, 0, 88, 0x1), (2, 1, 40, 0x3), (4, 0, 24, 0x2), (5, 0, 60, 0x1),
               (0, 1, 30, 0x1), (8, 2, 40, 0x1), (12, 0, 40, 0x2), (4, 1, 24, 0x1), (3, 0, 20, 0x1)]
    desc = s.descriptor(16, entries, rntis, early_reject=1)
    occasion = s.occasion(16, 0.0, "job0")
    for cand in (0, 2, 3, 4, 5, 8):
        fill_trial(s, occasion, desc, cand, lambda t: rejected_at(t, 0) >= 0, "job0")
    s.place(desc)
    beats = s.beats_for(occasion.values, "job0")[: -(-6 * CCE_VALUES // 16)]
    beats[-1].tlast = 1
    s.add_beats(beats)
    s.setup["tail"] = 0
    write_reject(s, dict.fromkeys(range(RATIO_CLASSES), 0))
    s.events.append(("tail", 1))
    s.notes.append("6 of 16 CCEs arrive; candidates 0, 2, 3, 4, 5 and 8 are rejected at threshold 0, 1 (K "
                   "over E) and 9 (a fifth size) are INVALID and 6 and 7 UNDERRUN")


# ADAPTIVE JOBS
def lane_trial(occasion, desc, cand):
    return eight_path_trial(occasion.values, desc, members_of(desc, cand))


@scenario
def reject_adaptive_two_path(s):
    # An adaptive job with every threshold 0. Two-path lanes are never tested, so a DCI that
    # passes at two paths and noise that fails there without escalating keep their two-path
    # records although their offsets rose. Escalations are tested: a noise lane and a DCI that
    # would pass at eight paths are both rejected. ESC_THRESHOLD[0] lies between the escalated
    # lanes' best metrics and the failed lane's, and ESC_THRESHOLD[2] is 0.
    adaptive_descriptors(s)
    reject_descriptors(s)
    rntis = rnti_list(s, 2)
    entries = [(i, 0, 40, 0x1) for i in range(4)] + [(4, 1, 40, 0x1), (6, 1, 40, 0x2)]
    desc = s.descriptor(8, entries, rntis)
    occasion = s.occasion(8, 0.0, "job0")

    def escalates_rejected(limit, passing):
        def wanted(lane):
            if not lane.escalated or lane.best > limit:
                return False
            trial = lane_trial(occasion, desc, 2 if not passing else 3)
            return (rejected_at(trial, 0) >= 0
                    and (trial.records[0].outcome == PASS) == passing)
        return wanted

    fill_lane(s, occasion, desc, 0, lambda lane: (not lane.escalated and lane.records[0].outcome == PASS
                                                  and lane.two_path.offset > 0),
              ESC_LIMIT, "job0", rntis[0], (MARGINAL_DB[0], MARGINAL_DB[0] + 3.0), draws=2000)
    noise = fill_lane(s, occasion, desc, 2, escalates_rejected(16, False), ESC_LIMIT, "job0", draws=2000)
    weak = fill_lane(s, occasion, desc, 3, escalates_rejected(16, True), ESC_LIMIT, "job0", rntis[0],
                     MARGINAL_DB[0], draws=2000)
    esc_threshold = max(noise.best, weak.best)
    failed = fill_lane(s, occasion, desc, 1, lambda lane: (not lane.escalated and lane.best > esc_threshold
                                                           and lane.two_path.offset > 0), esc_threshold,
                       "job0", draws=2000)
    fill_lane(s, occasion, desc, 4, lambda lane: not lane.escalated and lane.two_path.offset > 0, 0, "job0",
              draws=2000)
    fill_lane(s, occasion, desc, 5, lambda lane: (not lane.escalated and lane.records[0].outcome == PASS
                                                  and lane.two_path.offset > 0),
              0, "job0", rntis[1], (MARGINAL_DB[1], MARGINAL_DB[1] + 3.0), draws=2000)
    require(rejected_at(lane_trial(occasion, desc, 1), 0) >= 0,
            "reject_adaptive_two_path: the failed lane would not be rejected at eight paths")
    s.place(desc)
    s.add_occasion(occasion, "job0")
    s.setup["tail"] = 0
    write_thresholds(s, {0: esc_threshold, 2: 0})
    write_reject(s, dict.fromkeys(range(RATIO_CLASSES), 0))
    s.events += [("tail", 1), ("wait_head", 1), ("wait_cycles", 20), ("read_reg", REG_CNT_REJECTIONS, 2),
                 ("read_reg", REG_CNT_ESCALATIONS, 2)]
    s.notes.append(f"ESC_THRESHOLD[0] = {esc_threshold}, every REJECT_THRESHOLD 0; AL1 group: lane 0 passes "
                   f"and lane 1 fails (best {failed.best}) at two paths, lanes 2 (noise, best {noise.best}) "
                   f"and 3 (DCI, best {weak.best}) escalate and are rejected; AL2 group: noise fails and a "
                   "DCI passes at two paths")


def verdict(trial, threshold, soft_sum):
    """Whether the decode is rejected when tested with the given S."""
    return decode(trial.code, trial.channel, trial.rntis, trial.union, reject=(threshold, soft_sum)).rejected


# lanes whose soft values are halved, by lane of the two groups of reject_lane_sums
HALVED_LANES = (False, True, False, True, True, False, True, False)


@scenario
def reject_lane_sums(s):
    # Two AL1 groups of four noise lanes that all escalate, one in each channel half. The soft
    # values of half the lanes are halved, so that their S is about half that of the others, and
    # lane g of one group is halved where lane g of the other is not. The class threshold is the
    # lowest that keeps lane 0. Every full lane is kept and every halved lane rejected, and each
    # verdict would turn with the S of any lane of the other kind, so each escalation must take
    # the S of its own lane and half.
    adaptive_descriptors(s)
    reject_descriptors(s)
    rntis = rnti_list(s, 1)
    entries = [(i, 0, 40, 0x1) for i in range(len(HALVED_LANES))]
    desc = s.descriptor(8, entries, rntis)
    occasion = s.occasion(8, 0.0, "job0")
    trials = {}
    threshold = None

    def fits(cand, trial):
        if threshold is None:
            return trial.ratio() < REJECT_OFF
        if verdict(trial, threshold, trial.soft_sum) != HALVED_LANES[cand]:
            return False
        others = [c for c in trials if HALVED_LANES[c] != HALVED_LANES[cand]]
        return all(verdict(trial, threshold, trials[c].soft_sum) != HALVED_LANES[cand]
                   and verdict(trials[c], threshold, trial.soft_sum) != HALVED_LANES[c] for c in others)

    for cand in range(len(entries)):
        span = slice(CCE_VALUES * cand, CCE_VALUES * (cand + 1))
        for number in range(20000):
            values = s.occasion(8, 0.0, "lane", cand, number).values[span]
            occasion.values[span] = values // 2 if HALVED_LANES[cand] else values
            if not lane_outcome(occasion.values, desc, [cand], ESC_LIMIT).escalated:
                continue
            trial = lane_trial(occasion, desc, cand)
            if trial.offsets[-1] > 0 and fits(cand, trial):
                trials[cand] = trial
                break
        else:
            raise RuntimeError(f"reject_lane_sums: no draw for lane {cand}")
        if threshold is None:
            threshold = trial.ratio()
    s.place(desc)
    s.add_occasion(occasion, "job0")
    s.setup["tail"] = 0
    write_thresholds(s, {0: ESC_LIMIT})
    write_reject(s, {0: threshold})
    s.events.append(("tail", 1))
    s.notes.append(f"REJECT_THRESHOLD[0] = {threshold}; lane S {[trials[c].soft_sum for c in range(len(entries))]}, "
                   "full lanes kept and halved lanes rejected, each verdict turned by the S of a lane of the "
                   "other kind")


@scenario
def reject_escalations(s):
    # An adaptive job with early_reject at the reset ESC_THRESHOLD values, where noise lanes
    # escalate. Their escalations are rejected and carry both flags, while a weak DCI that
    # escalates passes at eight paths below its class's rejection threshold. The AL2 group
    # escalates and is rejected in both lanes, the AL4 escalation is a merged decode of two
    # members, and the AL1 56-bit escalation is not tested because its class is at 0xFFFF.
    adaptive_descriptors(s)
    reject_descriptors(s)
    rntis = rnti_list(s, 2)
    entries = ([(i, 0, 40, 0x1) for i in range(4)] + [(4, 0, 56, 0x1)] + [(6, 1, 40, 0x1), (8, 1, 40, 0x3)]
               + [(12, 2, 40, 0x1), (12, 2, 40, 0x2)])
    desc = s.descriptor(16, entries, rntis)
    occasion = s.occasion(16, 0.0, "job0")
    thresholds = {1: REJECT_OFF}

    fill_lane(s, occasion, desc, 0, passes_two, ESC_RESET[0], "job0", rntis[0], CLEAN_DB[0] + 1.0)
    weak = None

    def weak_kept(lane):
        return escalates_and_passes(lane) and lane_trial(occasion, desc, 2).ratio() <= 2048

    fill_lane(s, occasion, desc, 2, weak_kept, ESC_RESET[0], "job0", rntis[0],
              (MARGINAL_DB[0] - 1.0, MARGINAL_DB[0] + 2.0), draws=4000)
    weak = lane_trial(occasion, desc, 2)
    thresholds[0] = weak.ratio()
    for cand in (1, 3):
        fill_lane(s, occasion, desc, cand, lambda lane, cand=cand: (
            lane.escalated and rejected_at(lane_trial(occasion, desc, cand), thresholds[0]) >= 0),
            ESC_RESET[0], "job0", draws=2000)
    fill_lane(s, occasion, desc, 4, lambda lane: lane.escalated, ESC_RESET[1], "job0", draws=2000)

    first = fill_lane(s, occasion, desc, 5, lambda lane: (
        lane.escalated and middle_threshold(lane_trial(occasion, desc, 5)) is not None),
        ESC_RESET[2], "job0", draws=2000)
    thresholds[2] = middle_threshold(lane_trial(occasion, desc, 5))
    fill_lane(s, occasion, desc, 6, lambda lane: (
        lane.escalated and rejected_at(lane_trial(occasion, desc, 6), thresholds[2]) >= 0),
        ESC_RESET[2], "job0", draws=2000)
    fill_lane(s, occasion, desc, 7, lambda lane: (
        lane.escalated and middle_threshold(lane_trial(occasion, desc, 7)) is not None),
        ESC_RESET[4], "job0", draws=2000)
    thresholds[4] = middle_threshold(lane_trial(occasion, desc, 7))

    require(first.escalated and rejected_at(weak, thresholds[0]) < 0, "reject_escalations: the weak DCI")
    count = rejections(desc, occasion.values, [thresholds.get(c, REJECT_OFF) for c in range(RATIO_CLASSES)],
                       adaptive=True)
    escalated = escalations(desc, occasion.values, lambda c: ESC_RESET[c])
    require(count == 5 and escalated == 7, f"reject_escalations: {count} rejections, {escalated} escalations")
    s.place(desc)
    s.add_occasion(occasion, "job0")
    s.setup["tail"] = 0
    write_reject(s, thresholds)
    s.events += [("tail", 1), ("wait_head", 1), ("wait_cycles", 20), ("read_reg", REG_CNT_REJECTIONS, count),
                 ("read_reg", REG_CNT_ESCALATIONS, escalated)]
    s.notes.append(f"REJECT_THRESHOLD {thresholds}, ESC_THRESHOLD at reset; AL1 group: lane 0 passes at two "
                   "paths, lanes 1 and 3 (noise) escalate and are rejected, lane 2 (DCI) escalates and "
                   "passes at eight paths; AL1 56-bit noise escalates untested; AL2 group and the merged "
                   "AL4 decode escalate and are rejected")


# OSD
def osd_final(desc, trial, members):
    """The members' records after the decode's OSD attempt, from the records without the test."""
    entry = desc.candidates[members[0]]
    masks = [desc.candidates[i].rnti_mask for i in members]
    attempted, _ = osd_records(desc, entry.dci_size, entry.al_log2, trial.channel, masks, trial.records,
                               UNIFORM_ACCEPT)
    return attempted


def osd_passes(desc, trial, members):
    attempted = osd_final(desc, trial, members)
    return attempted is not None and any(r is not None and r.outcome == PASS for r in attempted)


@scenario
def reject_osd(s):
    # One occasion for three jobs with early_reject. A 56-bit AL1 frame that list decoding loses
    # is rejected partway and recovered by OSD, and a noise candidate of the same class is
    # rejected and fails OSD. Job 0 has an open budget, job 1 a budget of 1,000 cycles, below the
    # cost of one attempt with the reserve (1,216), so both attempts are skipped for sure. Job 2
    # is adaptive with ESC_THRESHOLD[1] at 65,535, so both decodes escalate and are rejected, and
    # OSD recovers the frame again.
    rntis = rnti_list(s, 2)
    entries = [(0, 0, 56, 0x1), (1, 0, 56, 0x1), (4, 2, 40, 0x2)]
    fields = dict(early_reject=1, osd_enable=1, osd_rnti_mask=0x1)
    descs = [s.descriptor(8, entries, rntis, cycle_budget=OPEN_BUDGET, **fields),
             s.descriptor(8, entries, rntis, cycle_budget=1000, **fields),
             s.descriptor(8, entries, rntis, cycle_budget=OPEN_BUDGET, adaptive=1, **fields)]
    desc = descs[0]
    occasion = s.occasion(8, 2.0, "shared")
    s.send_dci(occasion, desc.job_tag, 4, 2, 40, rntis[1], CLEAN_DB[2] + 2.0)
    code = build_code(56, 0)
    for number in range(4000):
        draw = s.occasion(8, RECOVERY_DB, "frame", number)
        payload = s.rng("payload", "frame", number).integers(0, 2, 56).astype(np.uint8)
        draw.place_dci(0, 0, payload, rntis[0], RECOVERY_DB)
        occasion.values[: code.e_size] = draw.values[: code.e_size]
        trial = eight_path_trial(occasion.values, desc, [0])
        if trial.records[0].outcome != FAIL or middle_threshold(trial) is None:
            continue
        attempted = osd_final(desc, trial, [0])
        two = decode(trial.code, trial.channel, rntis, 0x1, list_size=2)
        if (attempted[0] is not None and attempted[0].osd and np.array_equal(attempted[0].payload, payload)
                and not any(int(mask) & 0x1 for mask in two.alive)):
            break
    else:
        raise RuntimeError("reject_osd: no frame that list decoding loses and OSD recovers")
    threshold = middle_threshold(trial)
    noise = fill_trial(s, occasion, desc, 1, lambda t: (rejected_at(t, threshold) >= 0
                                                        and not osd_passes(desc, t, [1])),
                       "shared", draws=2000)
    require(rejected_at(trial, threshold) >= 0 and noise.records[0].outcome == FAIL, "reject_osd: rejections")
    sent = s.sent[desc.job_tag] + [(0, 0, 56, rntis[0], payload)]
    for job, item in enumerate(descs):
        s.sent[item.job_tag] = list(sent)
        s.place(item)
        s.add_occasion(occasion, f"job{job}")
    osd_defaults(s)
    s.setup["tail"] = 0
    write_reject(s, {1: threshold})
    write_thresholds(s, {1: ESC_LIMIT})
    s.events.append(("tail", 3))
    s.notes.append(f"REJECT_THRESHOLD[1] = {threshold}: candidate 0 (frame draw {number}) rejected at node "
                   f"{rejected_at(trial, threshold)} and recovered by OSD, candidate 1 (noise) rejected at "
                   f"node {rejected_at(noise, threshold)}; budgets open, 1,000 and open (adaptive)")


# THRESHOLD WRITES AND JOBS WITHOUT THE BIT
@scenario
def reject_between(s):
    # Four jobs on one occasion, with OSD and duplicate removal: without the bit, with it, without
    # it again and with it again. The thresholds are written before the first job and rewritten
    # after the second, so the two jobs with the bit reject different decodes. The job without the
    # bit after a job with it must equal the first record for record.
    rntis = rnti_list(s, 4)
    entries = ([(0, 3, 40, 0x3), (8, 2, 60, 0xF), (12, 1, 40, 0x5), (14, 1, 40, 0x2)]
               + [(16 + i, 0, 24, 0x1 << (i % 4)) for i in range(8)] + [(0, 4, 60, 0x8), (16, 2, 24, 0x1)])
    occasion = s.occasion(24, 0.0, "shared")
    rng = s.rng("dcis")
    descs = [s.descriptor(24, entries, rntis, early_reject=bit, osd_enable=1, osd_rnti_mask=0x3,
                          cycle_budget=OPEN_BUDGET, dup_enable=1) for bit in (0, 1, 0, 1)]
    for cand, (first, level, size, mask) in enumerate(entries):
        if cand % 3 == 0:
            rnti = rntis[(mask & -mask).bit_length() - 1]
            snr = MARGINAL_DB[level] + float(rng.uniform(0.0, 3.0))
            payload = s.rng("payload", cand).integers(0, 2, size).astype(np.uint8)
            occasion.place_dci(first, level, payload, rnti, snr)
            for desc in descs:
                s.sent.setdefault(desc.job_tag, []).append((first, level, size, rnti, payload))

    # each class's threshold from its first decode: its middle rise, or 0 in the first set and
    # 0xFFFF in the second
    first_set = {}
    second_set = {}
    for cand, (first, level, size, mask) in enumerate(entries):
        klass = esc_class(size, level)
        if klass in first_set:
            continue
        trial = eight_path_trial(occasion.values, descs[1], members_of(descs[1], cand))
        middle = middle_threshold(trial)
        first_set[klass] = middle if middle is not None else 0
        second_set[klass] = REJECT_OFF if klass % 2 else (middle or 0) // 2
    before = rejections(descs[1], occasion.values, [first_set.get(c, REJECT_OFF) for c in range(RATIO_CLASSES)])
    after = rejections(descs[3], occasion.values, [second_set.get(c, REJECT_OFF) for c in range(RATIO_CLASSES)])
    plain = [decode_job(desc, occasion.values, 24, 0, 0, UNIFORM_ACCEPT) for desc in (descs[0], descs[2])]
    require([r.to_bytes() for r in plain[0].records] == [r.to_bytes() for r in plain[1].records],
            "reject_between: the jobs without the bit differ")
    require(before != after and before and after, f"reject_between: {before} and {after} rejections")
    for job, desc in enumerate(descs):
        s.place(desc)
        s.add_occasion(occasion, f"job{job}")
    osd_defaults(s)
    s.setup["tail"] = 0
    write_reject(s, first_set)
    s.events += [("tail", 2), ("wait_head", 2)]
    write_reject(s, second_set)
    read_reject(s, second_set)
    s.events += [("tail", 4), ("wait_head", 4), ("wait_cycles", 20),
                 ("read_reg", REG_CNT_REJECTIONS, before + after)]
    s.notes.append(f"jobs 1 and 3 have the bit and reject {before} and {after} decodes, at {first_set} and "
                   f"then {second_set}; jobs 0 and 2 have no bit and equal records")


# SECOND OSD ADMISSION CHECK
# Budgets in cycles from the first beat, with no stall anywhere. The eligible decode's list
# decoding ended 673 cycles after the first beat (834 adaptive), where its attempt leaves the OSD
# queue, and its re-fetch was granted at 2,129 (2,087). With the attempt's cost of 2,368 the
# first check admits it from a budget of 3,041 (3,202) and the check at the grant from 4,497
# (4,455). With an open budget the job's status write request came at 3,464 (3,423), so a budget
# between that and the first check's bound is missed by a block that runs the attempt and met by
# one that skips it while its re-fetch waits.
RECHECK_BUDGET = 3250
RECHECK_BUDGET_ADAPTIVE = 3310
RECHECK_DECODES = 47
RECHECK_TWO_PATH_END = 8


def recheck_job(s, adaptive):
    """An eligible AL1 40-bit noise decode of seven OSD RNTIs first in decode order, then 47 AL1
    40-bit noise decodes of RNTI 0 alone, which OSD does not take. Plain, they are rejected at
    the end of node 0 at threshold 0, and adaptive, they run in four-lane groups whose lanes all
    die at node 8 without escalating. Either way every decode after the first is shorter than
    its rate recovery, so list recovery keeps rate recovery busy and the first decode's re-fetch
    waits for all of them. One pair keeps the recoveries back to back, with no construction
    between."""
    rntis = rnti_list(s, 8)
    entries = [(0, 0, 40, 0xFF)] + [(1 + i, 0, 40, 0x01) for i in range(RECHECK_DECODES)]
    budget = RECHECK_BUDGET_ADAPTIVE if adaptive else RECHECK_BUDGET
    desc = s.descriptor(48, entries, rntis, early_reject=int(not adaptive), adaptive=int(adaptive),
                        osd_enable=1, osd_rnti_mask=0xFE, cycle_budget=budget)
    occasion = s.occasion(48, 0.0, "job0")
    for cand in range(len(entries)):
        if adaptive:
            fill_lane(s, occasion, desc, cand, lambda lane, cand=cand: (
                not lane.escalated and two_path_end(lane, desc, cand) == RECHECK_TWO_PATH_END),
                0, "job0", draws=400)
        else:
            fill_trial(s, occasion, desc, cand, lambda t: rejected_at(t, 0) == 0, "job0", draws=400)
    s.place(desc)
    s.add_occasion(occasion, "job0")
    for key in ("stream_stall", "ar_stall", "aw_stall", "w_stall", "b_stall", "r_stall"):
        s.setup[key] = 0
    s.setup.update(mem_latency_min=8, mem_latency_max=8)
    osd_defaults(s)
    s.setup["tail"] = 0
    if adaptive:
        write_thresholds(s, {0: 0})
    else:
        write_reject(s, {0: 0})
    s.events.append(("tail", 1))
    s.check_budget_end(0)
    return desc


@scenario
def reject_osd_recheck(s):
    desc = recheck_job(s, adaptive=False)
    s.notes.append(f"budget {desc.cycle_budget}: the attempt of candidate 0 (cost 2,368 with the reserve) "
                   "fits when it leaves the queue and no longer when its re-fetch is granted after 47 "
                   "AL1 decodes rejected at node 0; the job must end within its budget")


@scenario
def reject_osd_recheck_adaptive(s):
    desc = recheck_job(s, adaptive=True)
    s.notes.append(f"budget {desc.cycle_budget}: as reject_osd_recheck in an adaptive job without "
                   "early_reject, with 12 four-lane groups behind the eligible decode")


# ABORT AND RESET
def reject_abort_job(s, name, adaptive):
    """Five noise decodes at N = 512 that early rejection ends partway (two AL4 40-bit, three AL8
    60-bit), then an AL2 DCI. Adaptive, the noise decodes escalate at the reset ESC_THRESHOLD
    values, and their escalations are rejected. Returns the thresholds and the beat count."""
    rntis = rnti_list(s, 2)
    entries = [(0, 2, 40, 0x1), (4, 2, 40, 0x3), (8, 3, 60, 0x1), (16, 3, 60, 0x2), (24, 3, 60, 0x1),
               (32, 1, 40, 0x1)]
    desc = s.descriptor(34, entries, rntis, early_reject=1, adaptive=int(adaptive))
    occasion = s.occasion(34, 0.0, name)
    thresholds = {}
    for cand in range(5):
        klass = reject_class(desc, cand)

        def wanted(trial, klass=klass):
            if klass not in thresholds:
                return middle_threshold(trial) is not None
            node = rejected_at(trial, thresholds[klass])
            return trial.nodes // 4 <= node <= 3 * trial.nodes // 4

        if adaptive:
            fill_lane(s, occasion, desc, cand, lambda lane, cand=cand, wanted=wanted: (
                lane.escalated and wanted(lane_trial(occasion, desc, cand))), ESC_RESET[klass], name,
                draws=2000)
        else:
            fill_trial(s, occasion, desc, cand, wanted, name, draws=2000)
        thresholds.setdefault(klass, middle_threshold(lane_trial(occasion, desc, cand)))
    s.send_dci(occasion, desc.job_tag, 32, 1, 40, rntis[0], CLEAN_DB[1] + 2.0)
    s.place(desc)
    beats = len(s.add_occasion(occasion, name))
    return thresholds, beats


def job_after(s, name, place=True, **fields):
    """The job after the event: an AL4 DCI, an AL4 noise candidate and an AL2 60-bit candidate."""
    after = s.descriptor(16, [(0, 2, 40, 0x1), (8, 2, 40, 0x2), (4, 1, 60, 0x1)], rnti_list(s, 3, "after"),
                         **fields)
    occasion = s.occasion(16, 4.0, name)
    s.send_dci(occasion, after.job_tag, 0, 2, 40, after.rnti[0])
    if place:
        s.place(after)
    return after, occasion


# Delays from the last beat. Seeds up to 100 step across the job's decodes, 150 cycles apart from
# 100, and seeds from 101 step cycle by cycle from the delay given for each scenario. Without
# stream stalls the decodes sit at fixed cycles after the last beat (see the test plan).
ABORT_COARSE = (100, 150)
ABORT_FINE = 620
ABORT_FINE_ESCALATION = 820


def abort_delay(s, fine):
    if s.seed <= 100:
        return ABORT_COARSE[0] + ABORT_COARSE[1] * (s.seed - 1)
    return fine + (s.seed - 101)


def abort_scenario(s, adaptive):
    # Every seed has the jobs of seed 1, so that the decodes sit at the same cycles after the last
    # beat and the seed moves only the abort.
    seed, s.seed = s.seed, 1
    thresholds, beats = reject_abort_job(s, "job0", adaptive)
    _, occasion = job_after(s, "job1", early_reject=0, adaptive=0)
    s.seed = seed
    s.add_occasion(occasion, "job1")
    delay = abort_delay(s, ABORT_FINE_ESCALATION if adaptive else ABORT_FINE)
    s.setup.update(stream_stall=0, ar_stall=0, r_stall=0, mem_latency_min=8, mem_latency_max=8)
    s.setup["tail"] = 0
    s.setup["abortable_jobs"] = 0x1
    write_reject(s, thresholds)
    s.events += [("tail", 1), ("wait_stream", beats), ("wait_cycles", delay),
                 ("write_reg", REG_CTRL, CTRL_ABORT_ENABLE), ("wait_head", 1), ("tail", 2)]
    s.model_events = [event for event in s.events if event[0] == "write_reg" and event[1] != REG_CTRL]
    s.model_events.append(("tail", 2))
    s.register_masks[COUNTERS["passes"]] = 0
    s.register_masks[REG_CNT_REJECTIONS] = 0
    s.register_masks[REG_CNT_ESCALATIONS] = 0
    return thresholds, delay


@scenario
def reject_abort(s):
    thresholds, delay = abort_scenario(s, adaptive=False)
    s.notes.append(f"abort {delay} cycles after job 0's last beat, with no stream stall; five noise "
                   f"decodes at N = 512 rejected partway at {thresholds}; job 1 has no early_reject bit")


@scenario
def reject_abort_escalation(s):
    adaptive_descriptors(s)
    thresholds, delay = abort_scenario(s, adaptive=True)
    from .adaptive_scenarios import with_groups
    with_groups(s)
    s.notes.append(f"abort {delay} cycles after job 0's last beat, with no stream stall; five noise "
                   f"decodes at N = 512 escalate and are rejected partway at {thresholds}; job 1 has no "
                   "adaptive or early_reject bit")


# Delays from the last beat, measured with no stream or read stall: seed 1 lands in the first
# rejected decode, seed 2 in the first rejected escalation, seed 3 in the third rejected decode and
# seed 4 in the second rejected escalation.
RESET_DELAYS = (550, 750, 1000, 1200)


@scenario
def reject_reset(s):
    # The first cycle after the reset carries a register read, a stream beat and ready memory
    # channels, which the testbench drives after every reset. The thresholds are back at their
    # reset values after it, so they are written again before the next job with the bit.
    seed, s.seed = s.seed, 1
    thresholds, beats = reject_abort_job(s, "job0", adaptive=seed % 2 == 0)
    after, occasion = job_after(s, "job1", place=False, early_reject=0, adaptive=0)
    again, again_occasion = job_after(s, "job2", place=False, early_reject=1, adaptive=0)
    s.seed = seed
    noise = eight_path_trial(again_occasion.values, again, [1])
    require(rejected_at(noise, thresholds[4]) >= 0, "reject_reset: job 2's noise candidate is kept")
    s.gap(RESET_DELAYS[-1] + 3000)
    s.add_occasion(occasion, "job1")
    s.add_occasion(again_occasion, "job2")
    delay = RESET_DELAYS[(s.seed - 1) % len(RESET_DELAYS)]
    s.setup.update(stream_stall=0, ar_stall=0, r_stall=0, mem_latency_min=8, mem_latency_max=8)
    s.setup["tail"] = 0
    write_reject(s, thresholds)
    s.events += [("tail", 1), ("wait_stream", beats), ("wait_cycles", delay)]
    rewrite = [("write_mem", addr, data) for addr, data in s.descriptor_lines(after, 0)]
    rewrite += [("write_mem", addr, data) for addr, data in s.descriptor_lines(again, 1)]
    write_reject(s, thresholds, rewrite)
    s.model_events = s.events + [("hold", "cut"), ("reset",)] + rewrite + [("tail", 2)]
    s.events += [("reset",)] + rewrite + [("tail", 2)]
    s.notes.append(f"reset {delay} cycles after job 0's last beat, in its rejected decodes "
                   f"({'adaptive' if s.seed % 2 == 0 else 'eight paths'}); a job without the bit and "
                   "one with it follow from slot 0, with the thresholds written again")


# RANDOM TRAFFIC
# Thresholds drawn per class, spread over the offset-to-S ratios of noise and weak DCIs, which lie
# between about 0.03 (AL1) and 0.25 (AL4) of S
TRAFFIC_THRESHOLDS = (0, 2000, 4000, 8000, 12000, 16000, REJECT_OFF)


def reject_traffic(base):
    def run(s):
        reject_descriptors(s, 0.5, s.rng("early_reject"))
        draw = s.rng("reject_thresholds")
        values = {c: int(draw.choice(TRAFFIC_THRESHOLDS)) for c in range(RATIO_CLASSES)}
        SCENARIOS[f"adaptive_{base}"](s)

        # the testbench writes them before the first post and again after every reset
        for r, value in spread(values).items():
            s.setup[f"reject_threshold_{r}"] = value
        if s.setup.get("abortable_jobs"):
            s.register_masks[REG_CNT_REJECTIONS] = 0
        s.notes.append(f"early_reject share 0.5, REJECT_THRESHOLD {values}")
    return run


for _base in ("traffic_jobs", "traffic_abort", "traffic_reset"):
    SCENARIOS[f"reject_{_base}"] = reject_traffic(_base)


# PERFORMANCE
@scenario
def perf_job_reject(s):
    reject_descriptors(s)
    test_plan_job(s, osd_enable=1)


@scenario
def perf_job_adaptive_reject(s):
    adaptive_descriptors(s)
    reject_descriptors(s)
    test_plan_job(s, osd_enable=1)


# Noise-only job at the setting where the reset thresholds reject most: AL4 with 41 bits, the
# smallest size of class 5, at twice the nominal soft-value scale. In the model about half of such
# candidates are rejected, at the ends of nodes 21 to 27 of 29, about two node ends before their
# paths die at the CRC bits.
NOISE_JOB_CANDIDATES = 48
NOISE_JOB_SIZE = 41
NOISE_JOB_LEVEL = 2
NOISE_JOB_CCES = 128
NOISE_JOB_DB = -5.0
NOISE_JOB_SCALE = 2


def noise_job(s, early_reject):
    """48 AL4 41-bit noise candidates spread over 128 CCEs, eight RNTIs tested on each, OSD off
    and no stalls. Both scenarios draw under one name, so that their jobs differ in the bit
    alone. Returns a note on the decodes that the reset thresholds reject."""
    name, s.name = s.name, "perf_noise"
    s.junk_bits = False
    rntis = rnti_list(s, 8)
    span = NOISE_JOB_CCES - (1 << NOISE_JOB_LEVEL)
    entries = [(span * k // (NOISE_JOB_CANDIDATES - 1), NOISE_JOB_LEVEL, NOISE_JOB_SIZE, 0xFF)
               for k in range(NOISE_JOB_CANDIDATES)]
    desc = s.descriptor(NOISE_JOB_CCES, entries, rntis, early_reject=early_reject, osd_enable=0,
                        cycle_budget=24000)
    occasion = s.occasion(NOISE_JOB_CCES, NOISE_JOB_DB, "job0")
    received = noise_only(occasion.values.size, NOISE_JOB_DB, s.rng("noise", "job0"))
    occasion.values[:] = quantize(received, NOISE_JOB_DB, NOISE_JOB_SCALE * SOFT_RMS)
    s.place(desc)
    s.add_occasion(occasion, "job0")
    s.name = name

    s.setup["tail"] = 1
    for key in ("ar_stall", "aw_stall", "w_stall", "b_stall", "r_stall", "stream_stall"):
        s.setup[key] = 0
    s.setup["mem_latency_min"] = s.setup["mem_latency_max"] = 16

    # rejected node and the node where the decode stops without the test
    threshold = REJECT_THRESHOLD_RESET[boundary_class(NOISE_JOB_LEVEL, NOISE_JOB_SIZE)]
    ends = []
    for cand in range(NOISE_JOB_CANDIDATES):
        trial = eight_path_trial(occasion.values, desc, [cand])
        node = rejected_at(trial, threshold)
        if node >= 0:
            ends.append((node, trial.stop_node))
    require(len(ends) >= NOISE_JOB_CANDIDATES // 4, f"{name}: {len(ends)} rejections at the reset thresholds")
    return (f"{len(ends)} of {NOISE_JOB_CANDIDATES} decodes rejected at REJECT_THRESHOLD {threshold}, at the "
            f"ends of nodes {min(node for node, _ in ends)} to {max(node for node, _ in ends)} of "
            f"{trial.nodes}, {sum(stop - node for node, stop in ends)} node ends in all before they would "
            "stop without the test")


@scenario
def perf_noise_reject(s):
    s.notes.append(noise_job(s, early_reject=1))


@scenario
def perf_noise_no_reject(s):
    note = noise_job(s, early_reject=0)
    s.notes.append(f"the job of perf_noise_reject without early_reject, which with the bit has {note}")
