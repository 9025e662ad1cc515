from dataclasses import dataclass, field, replace

import numpy as np

from .construct import CCE_VALUES, MAX_DCI_SIZE, build_code, info_size, rate_matched_size
from .decoder import METRIC_LIMIT, decode
from .escalation import (ESC_THRESHOLD_RESET, TWO_PATHS, escalates, escalation_class, form_groups,
                         lanes_for)
from .duplicates import remove_duplicates
from .fast_decoder import code_program_arrays
from .layout import (ABORTED, COMPLETION_ABORTED, COMPLETION_MALFORMED, COMPLETION_OK, FAIL, INVALID,
                     MAX_CANDIDATES, MAX_CCES, MAX_RNTIS, PASS, UNDERRUN, Record, Status)
from .osd import osd_records, uniform_accept
from .pbch import PBCH_FLOOR_RESET, pbch_checks, pbch_code, pbch_member_record, pbch_osd_records
from .rate_recovery import recover_fixed, soft_sum
from .rejection import REJECT_THRESHOLD_RESET, reject_class, reject_test, rejected_record

# header fault codes
HEADER_NUM_CAND = 0x01
HEADER_NUM_RNTI = 0x02
HEADER_NUM_CCE = 0x03
HEADER_RESULT_ADDR = 0x04

# candidate check codes
CHECK_LEVEL = 0x10
CHECK_SIZE = 0x11
CHECK_CCE_RANGE = 0x12
CHECK_RNTI_MASK = 0x13
CHECK_K_OVER_E = 0x14
CHECK_FIFTH_SIZE = 0x15

MAX_SIZES = 4
PATH_METRIC_LIMIT = 65535


class ScenarioError(Exception):
    """The scenario's outcome would depend on timing."""


def header_fault(desc):
    if desc.num_cand == 0 or desc.num_cand > MAX_CANDIDATES:
        return HEADER_NUM_CAND
    if not desc.pbch and (desc.num_rnti == 0 or desc.num_rnti > MAX_RNTIS):
        return HEADER_NUM_RNTI
    if desc.num_cce == 0 or desc.num_cce > MAX_CCES:
        return HEADER_NUM_CCE
    if desc.result_addr & 0x1F:
        return HEADER_RESULT_ADDR
    return 0


def candidate_checks(desc):
    if desc.pbch:
        return pbch_checks(desc)
    codes = []
    sizes = []
    for entry in desc.candidates[: desc.num_cand]:
        code = 0
        if entry.al_log2 > 4:
            code = CHECK_LEVEL
        elif entry.dci_size == 0 or entry.dci_size > MAX_DCI_SIZE:
            code = CHECK_SIZE
        elif entry.first_cce + (1 << entry.al_log2) > desc.num_cce:
            code = CHECK_CCE_RANGE
        elif entry.rnti_mask == 0 or (entry.rnti_mask >> desc.num_rnti) != 0:
            code = CHECK_RNTI_MASK
        elif info_size(entry.dci_size) > rate_matched_size(entry.al_log2):
            code = CHECK_K_OVER_E
        elif entry.dci_size not in sizes:
            if len(sizes) == MAX_SIZES:
                code = CHECK_FIFTH_SIZE
            else:
                sizes.append(entry.dci_size)
        codes.append(code)
    return codes


@dataclass
class JobResult:
    records: list = field(default_factory=list)
    status: Status = None
    decodes: int = 0
    alternatives: dict = field(default_factory=dict)  # candidate index: (record, decode number)
    loose: bool = False                                # status counts depend on the OSD budget
    loose_duplicates: bool = False                     # and so does the duplicate count
    attempt_cycles: list = field(default_factory=list)  # admission cost of each attempt run
    decode_of: dict = field(default_factory=dict)      # candidate index: (final place, kind)
    decode_info: list = field(default_factory=list)    # DecodeInfo in decode order
    final_order: list = field(default_factory=list)    # decode numbers in the order of final outcomes
    abort_points: list = field(default_factory=list)   # final places at which an abort can fall


@dataclass
class DecodeInfo:
    """One decode of an accepted job. In a job without adaptive every decode is a group of its
    own in lane 0, two_path is None and result is the eight-path result.

    final_place is the decode's place in the order of final outcomes, which is also its place in
    the OSD queue when it is eligible. list_records are its members' records as list decoding
    leaves them, with the two_path or escalated flag, and records those of the job's result."""
    number: int             # place in decode order
    members: list           # candidate indices, ascending
    key: tuple              # (first_cce, al_log2, dci_size)
    group: int              # in decode order over the job
    lane: int
    escalated: bool = False
    two_path: object = None  # DecodeResult of the two-path decode
    eight_path: object = None  # DecodeResult of the eight-path decode, None when it never ran
    final_place: int = 0
    eligible: bool = False  # queues for OSD
    list_records: list = field(default_factory=list)
    records: list = field(default_factory=list)
    channel: np.ndarray = None
    code: object = None
    soft_sum: int = None    # S of an eight-path decode tested for early rejection, else None
    reject_class: int = None
    reject_threshold: tuple = None  # (BASE, SLOPE) of the test
    block_sum: int = None   # S of a PBCH block
    floor_passed: bool = True  # a PBCH block's S is at least PBCH_FLOOR

    @property
    def result(self):
        """The list result that gives the members' records."""
        return self.eight_path if self.eight_path is not None else self.two_path

    @property
    def tested(self):
        """Whether the eight-path decode was tested for early rejection."""
        return self.soft_sum is not None

    @property
    def reject_node(self):
        """Node of the program at whose end the decode was rejected, or -1."""
        return self.eight_path.reject_node if self.eight_path is not None else -1

    @property
    def rejected(self):
        return self.reject_node >= 0

    @property
    def nodes(self):
        """Nodes in the code's program, so the last node is nodes - 1."""
        return int(code_program_arrays(self.code)[0].size)


def malformed_status(desc, fault, ring_index):
    return Status(job_tag=desc.job_tag, completion=COMPLETION_MALFORMED, check_code=fault,
                  check_index=0xFF, num_cand=0, cces_arrived=0, ring_index=ring_index)


def select_member(result, member_mask, rnti_values, dci_size):
    """Record fields of one member of a decode, from the final path order."""
    record = Record(outcome=FAIL)
    base = result.offset
    if not result.early_end:
        for position, mask in enumerate(result.alive):
            if int(mask) & member_mask:
                matched = int(mask) & member_mask
                others = any(int(m) & member_mask for q, m in enumerate(result.alive) if q != position)
                index = (matched & -matched).bit_length() - 1
                record.outcome = PASS
                record.rnti_index = index
                record.rnti_value = rnti_values[index]
                record.multiple_match = int(bin(matched).count("1") > 1 or others)
                record.payload = result.payloads[position][:dci_size].copy()
                record.metric = int(min(PATH_METRIC_LIMIT, base + result.metrics[position]))
                if position == 0:
                    if len(result.metrics) > 1:
                        gap = result.metrics[1] - result.metrics[0]
                        record.confidence = int(min(METRIC_LIMIT, gap))
                    else:
                        record.confidence = METRIC_LIMIT
                return record
    record.metric = int(min(PATH_METRIC_LIMIT, base + result.metrics[0]))
    return record


def candidate_values(values, entry):
    start = CCE_VALUES * entry.first_cce
    return values[start: start + rate_matched_size(entry.al_log2)]


def decode_order(desc, groups):
    """Decodes by (size, level) pair in order of first appearance, then by lowest member."""
    pairs = []
    for entry in desc.candidates[: desc.num_cand]:
        if (entry.dci_size, entry.al_log2) not in pairs:
            pairs.append((entry.dci_size, entry.al_log2))
    return sorted(groups, key=lambda key: (pairs.index((key[2], key[1])), groups[key][0]))


def job_code(desc, key):
    return pbch_code() if desc.pbch else build_code(key[2], key[1])


def list_outcomes(desc, values, cces_arrived, esc_thresholds=None, reject_thresholds=None,
                  pbch_floor=None):
    """List decoding of an accepted job. Returns the check codes, the records that list decoding
    never reaches (INVALID and UNDERRUN, None elsewhere), the DecodeInfo of every decode in decode
    order and the decode numbers in the order of final outcomes. esc_thresholds holds
    ESC_THRESHOLD and reject_thresholds REJECT_THRESHOLD by class, the reset values when not
    given, and pbch_floor PBCH_FLOOR."""
    codes = candidate_checks(desc)
    records = [None] * desc.num_cand
    groups = {}
    for i, entry in enumerate(desc.candidates[: desc.num_cand]):
        if codes[i]:
            records[i] = Record(outcome=INVALID, check_code=codes[i])
        elif entry.first_cce + (1 << entry.al_log2) > cces_arrived:
            records[i] = Record(outcome=UNDERRUN)
        else:
            key = (entry.first_cce, entry.al_log2, entry.dci_size)
            groups.setdefault(key, []).append(i)

    order = decode_order(desc, groups)
    codes_of = {key: job_code(desc, key) for key in order}
    if desc.adaptive:
        places = form_groups([(key[2], key[1]) for key in order],
                             [lanes_for(codes_of[key].n_size) for key in order])
    else:
        places = [(number, 0) for number in range(len(order))]

    infos = []
    for number, key in enumerate(order):
        code = codes_of[key]
        soft = candidate_values(values, desc.candidates[groups[key][0]])
        info = DecodeInfo(number, groups[key], key, *places[number],
                          channel=recover_fixed(code, soft), code=code)
        list_decode(info, desc, soft, esc_thresholds, reject_thresholds, pbch_floor)
        infos.append(info)

    # ORDER OF FINAL OUTCOMES
    final = []
    for group in sorted({info.group for info in infos}):
        lanes = [info for info in infos if info.group == group]
        final += [info.number for info in lanes if not info.escalated]
        final += [info.number for info in lanes if info.escalated]
    for place, number in enumerate(final):
        infos[number].final_place = place
    return codes, records, infos, final


def list_decode(info, desc, soft, esc_thresholds=None, reject_thresholds=None, pbch_floor=None):
    """Decodes one decode of the job as the block does, two paths first in an adaptive job and
    eight paths with the rejection test in a job with early_reject, and fills in its results
    and its members' list records."""
    if esc_thresholds is None:
        esc_thresholds = ESC_THRESHOLD_RESET
    if reject_thresholds is None:
        reject_thresholds = REJECT_THRESHOLD_RESET
    _, al_log2, dci_size = info.key
    rnti_values = [0] if desc.pbch else list(desc.rnti)
    union = 0
    for i in info.members:
        union |= desc.candidates[i].rnti_mask

    if desc.adaptive:
        info.two_path = decode(info.code, info.channel, rnti_values, union, list_size=TWO_PATHS)
        info.escalated = escalates(info.two_path, esc_thresholds[escalation_class(al_log2, dci_size)])
    if info.escalated or not desc.adaptive:
        reject = None
        if desc.early_reject:
            info.reject_class = reject_class(al_log2, dci_size)
            reject = reject_test(reject_thresholds[info.reject_class], soft)
            info.reject_threshold, info.soft_sum = reject
        info.eight_path = decode(info.code, info.channel, rnti_values, union, reject=reject)

    # A PBCH block under the floor passes for no member.
    if desc.pbch:
        info.block_sum = soft_sum(soft)
        info.floor_passed = info.block_sum >= (PBCH_FLOOR_RESET if pbch_floor is None else pbch_floor)

    info.list_records = []
    for i in info.members:
        if info.rejected:
            record = rejected_record(info.eight_path)
        else:
            mask = desc.candidates[i].rnti_mask if info.floor_passed else 0
            record = select_member(info.result, mask, rnti_values, dci_size)
        if desc.pbch:
            pbch_member_record(record, desc.candidates[i])
        if desc.adaptive:
            record.two_path = int(not info.escalated)
            record.escalated = int(info.escalated)
        info.list_records.append(record)
    return info


def decode_alone(desc, values, members, esc_thresholds=None, reject_thresholds=None, pbch_floor=None):
    """The DecodeInfo of one decode of desc, members being its candidate indices, as a job with
    those values decodes it. The place in the job is not set."""
    entry = desc.candidates[members[0]]
    key = (entry.first_cce, entry.al_log2, entry.dci_size)
    code = job_code(desc, key)
    soft = candidate_values(values, entry)
    info = DecodeInfo(0, list(members), key, 0, 0, channel=recover_fixed(code, soft), code=code)
    return list_decode(info, desc, soft, esc_thresholds, reject_thresholds, pbch_floor)


def abort_points(infos):
    """Counts of decodes, first in the order of final outcomes, that can be final at an abort.
    The decodes of a group that do not escalate become final together at the end of the group's
    two-path decode, so no abort leaves only some of them final."""
    points = {0}
    for group in sorted({info.group for info in infos}):
        lanes = [info for info in infos if info.group == group]
        start = min(info.final_place for info in lanes)
        settled = start + sum(1 for info in lanes if not info.escalated)
        points.update(range(settled, start + len(lanes) + 1))
        points.add(start)
    return sorted(points)


def decode_job(desc, values, cces_arrived, flags, ring_index, osd_accept=None, sure_budget=None,
               abort_attempt=None, elapsed_floor=0, esc_thresholds=None, abort_after_final=None,
               reject_thresholds=None, pbch_floor=None):
    """Records and status of an accepted job, given the values that arrived. osd_accept holds the
    OSD (threshold, floor) by class, all 0 when not given, and esc_thresholds ESC_THRESHOLD and
    reject_thresholds REJECT_THRESHOLD by class, the reset values when not given. elapsed_floor is a count of cycles that the budget has
    surely spent before any attempt, such as a gap inside the occasion.

    Aborts. With abort_attempt n, the job is aborted while its n-th OSD attempt runs, and with 0
    once every outcome is final but before its write-back. With abort_after_final k, the job is
    aborted when exactly the first k decodes in the order of final outcomes (JobResult.final_order)
    have their list outcomes final. Those keep their records, with every OSD attempt among them
    reported or skipped, unless abort_attempt n names an attempt of theirs that is then in flight;
    the later decodes get ABORTED records. k must be one of JobResult.abort_points."""
    codes, records, infos, final = list_outcomes(desc, values, cces_arrived, esc_thresholds,
                                                 reject_thresholds, pbch_floor)
    return finish_job(desc, cces_arrived, flags, ring_index, codes, records, infos, final,
                      osd_accept, sure_budget, abort_attempt, elapsed_floor, abort_after_final)


def abort_outcomes(desc, values, cces_arrived, flags, ring_index, osd_accept=None, sure_budget=None,
                   elapsed_floor=0, esc_thresholds=None, reject_thresholds=None, pbch_floor=None):
    """JobResult of an abort at every point of the order of final outcomes, by the count of final
    decodes k, with no OSD attempt in flight. The job's list decoding runs once."""
    codes, records, infos, final = list_outcomes(desc, values, cces_arrived, esc_thresholds,
                                                 reject_thresholds, pbch_floor)
    return {k: finish_job(desc, cces_arrived, flags, ring_index, codes, records, infos, final,
                          osd_accept, sure_budget, None, elapsed_floor, k)
            for k in abort_points(infos)}


def finish_job(desc, cces_arrived, flags, ring_index, codes, list_records, infos, final,
               osd_accept=None, sure_budget=None, abort_attempt=None, elapsed_floor=0,
               abort_after_final=None):
    """OSD, aborts, duplicate removal and status after list_outcomes. The inputs are not changed."""
    if osd_accept is None:
        osd_accept = uniform_accept(0, 0)
    if abort_after_final is not None and abort_after_final not in abort_points(infos):
        raise ScenarioError(f"no abort leaves exactly {abort_after_final} decodes final")
    records = [None if record is None else replace(record) for record in list_records]
    infos = [replace(info, list_records=list(info.list_records), records=[]) for info in infos]
    rnti_values = list(desc.rnti)
    osd = OsdTally(SURE_OSD_BUDGET if sure_budget is None else sure_budget, elapsed_floor)
    decode_of = {}
    aborted = False
    aborted_place = None
    for number in final:
        info = infos[number]
        members = info.members
        _, al_log2, dci_size = info.key
        for i, record in zip(members, info.list_records):
            records[i] = replace(record)
        masks = [desc.candidates[i].rnti_mask for i in members]
        if desc.pbch:
            attempted, skipped = pbch_osd_records(desc, info.channel, members,
                                                  [records[i] for i in members], osd_accept,
                                                  info.floor_passed)
        else:
            attempted, skipped = osd_records(desc, dci_size, al_log2, info.channel, masks,
                                             [records[i] for i in members], osd_accept)
        info.eligible = attempted is not None
        for k, i in enumerate(members):
            decode_of[i] = (info.final_place,
                            "osd" if skipped is not None and skipped[k] is not None else "list")
        if abort_after_final is not None and info.final_place >= abort_after_final:
            for i in members:
                records[i] = Record(outcome=ABORTED)
            continue
        if aborted:
            # Later list decodes may end either side of the abort, which is why every member of
            # them must be one that an attempt would take.
            if abort_after_final is None and (skipped is None or any(r is None for r in skipped)):
                raise ScenarioError("a decode after an aborted OSD attempt needs every member "
                                    "failed and eligible, or its records depend on timing")
            for i, record in zip(members, skipped or [None] * len(members)):
                if record is not None:
                    records[i] = Record(outcome=ABORTED)
            continue
        if abort_attempt is not None and attempted is not None and osd.attempts + 1 == abort_attempt:
            if desc.cycle_budget < osd.sure_budget:
                raise ScenarioError("an abort in an OSD attempt needs a budget that fits every attempt")
            osd.attempts += 1
            aborted = True
            aborted_place = info.final_place
            for i, record in zip(members, skipped):
                if record is not None:
                    records[i] = Record(outcome=ABORTED)
            continue
        osd.add(members, records, attempted, skipped, desc.cycle_budget,
                attempt_cost(desc, info.code.n_size, masks,
                             [records[i] for i in members]))
    if abort_attempt is not None and osd.attempts < abort_attempt:
        raise ScenarioError(f"the job has no OSD attempt {abort_attempt} to abort")

    # An escalation or a rejection ends with its eight-path decode, so the counts are fixed only
    # where the decodes final at the abort are.
    ended = len(final) if abort_after_final is None else abort_after_final
    if aborted and abort_after_final is None and any(
            infos[number].escalated for number in final[aborted_place + 1:]):
        raise ScenarioError("an escalated decode after an aborted OSD attempt may or may not end "
                            "its eight-path decode before the abort")
    if aborted and abort_after_final is None and any(
            infos[number].rejected for number in final[aborted_place + 1:]):
        raise ScenarioError("a rejected decode after an aborted OSD attempt may or may not run "
                            "before the abort")
    escalations = sum(1 for number in final[:ended] if infos[number].escalated)
    rejections = sum(1 for number in final[:ended] if infos[number].rejected)

    for i, entry in enumerate(desc.candidates[: desc.num_cand]):
        alternative = osd.alternatives.get(i)
        for record in [records[i]] + ([alternative[0]] if alternative else []):
            record.dci_size = entry.dci_size
            record.al_log2 = entry.al_log2

    first_invalid = next((i for i, c in enumerate(codes) if c), None)
    aborting = abort_attempt is not None or abort_after_final is not None
    status = Status(job_tag=desc.job_tag,
                    completion=COMPLETION_ABORTED if aborting else COMPLETION_OK,
                    flags=flags,
                    check_code=codes[first_invalid] if first_invalid is not None else 0,
                    check_index=first_invalid if first_invalid is not None else 0xFF,
                    num_cand=desc.num_cand, cces_arrived=cces_arrived,
                    passes=sum(1 for r in records if r.outcome == PASS), ring_index=ring_index,
                    osd_attempts=osd.attempts, osd_passes=osd.passes,
                    escalations=escalations if desc.adaptive else 0,
                    rejections=rejections if desc.early_reject else 0)
    loose_duplicates = False
    if desc.dup_enable and not desc.pbch:
        status.duplicates = remove_duplicates(records, desc.candidates[: desc.num_cand])
        loose_duplicates = duplicates_of_other_forms(desc, records, osd.alternatives, status.duplicates)
    for info in infos:
        info.records = [records[i] for i in info.members]
    return JobResult(records, status, len(infos), osd.alternatives, bool(osd.alternatives),
                     loose_duplicates, osd.cycles, decode_of, infos, list(final), abort_points(infos))


def attempt_cost(desc, n_size, masks, records):
    """Left side of the admission test at elapsed 0, reserve included."""
    attempt_mask = 0
    osd_mask = 1 if desc.pbch else desc.osd_rnti_mask
    for mask, record in zip(masks, records):
        if record.outcome != PASS:
            attempt_mask |= mask & osd_mask
    rntis = bin(attempt_mask).count("1")
    return OSD_START_CYCLES + 2 * n_size + rntis * (n_size + OSD_RNTI_CYCLES) + OSD_RESERVE_CYCLES


def duplicates_of_other_forms(desc, records, alternatives, removed):
    """Flag the other form of every budget-dependent record as duplicate removal would, with its
    decode in that form and every other decode as given. Returns whether the job's duplicate count
    depends on the forms. A record outside the decode whose flags change with the decode's form
    cannot be written as two forms of one group, so the model refuses it."""
    entries = desc.candidates[: desc.num_cand]
    loose = False
    for group in sorted({number for _, number in alternatives.values()}):
        members = [i for i, (_, number) in alternatives.items() if number == group]
        trial = [replace(r, duplicate=0, kept_index=0) for r in records]
        for i in members:
            trial[i] = replace(alternatives[i][0], duplicate=0, kept_index=0)
        count = remove_duplicates(trial, entries)
        for i, record in enumerate(trial):
            if i in members:
                alternatives[i][0].duplicate = record.duplicate
                alternatives[i][0].kept_index = record.kept_index
            elif (record.duplicate, record.kept_index) != (records[i].duplicate, records[i].kept_index):
                raise ScenarioError(f"candidate {i}'s duplicate flag depends on the OSD budget of "
                                    f"candidate {members[0]}'s decode")
        loose |= count != removed
    return loose


# Attempts that fit are charged against a budget the model cannot time, so any budget other than 0
# or at least this one gives both records of every eligible decode. A scenario may lower it for a
# job whose every attempt it can bound.
SURE_OSD_BUDGET = 1 << 24
OSD_START_CYCLES = 256
OSD_RNTI_CYCLES = 64
OSD_RESERVE_CYCLES = 512


class OsdTally:
    """Chooses each eligible decode's records by the budget and counts the attempts."""

    def __init__(self, sure_budget, elapsed_floor=0):
        self.sure_budget = sure_budget
        self.elapsed_floor = elapsed_floor
        self.attempts = 0
        self.passes = 0
        self.alternatives = {}
        self.decodes = 0
        self.cycles = []

    def add(self, members, records, attempted, skipped, budget, cost):
        if attempted is None:
            return
        self.decodes += 1

        # elapsed is never below the floor, so an attempt that costs more than the rest of the
        # budget never starts
        refused = budget == 0 or cost + self.elapsed_floor > budget
        primary, other = (skipped, None) if refused else (attempted, skipped)
        if other is not None and budget < self.sure_budget:
            for i, record in zip(members, other):
                if record is not None:
                    self.alternatives[i] = (record, self.decodes)
        if primary is attempted:
            self.attempts += 1
            self.cycles.append(cost - OSD_RESERVE_CYCLES)
        for i, record in zip(members, primary):
            if record is not None:
                records[i] = record
                self.passes += int(record.osd)


def soft_values_from_beats(beats_data, count):
    """Sign-extended 6-bit lanes of the taken beats, the first count values."""
    if not beats_data:
        return np.zeros(0, dtype=np.int64)
    raw = np.frombuffer(b"".join(beats_data), dtype=np.uint8).astype(np.int64) & 0x3F
    raw = np.where(raw >= 32, raw - 64, raw)
    return raw[:count]
