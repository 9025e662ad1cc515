import os
import re

import numpy as np
import pytest

from rwb_model.block import (COUNTERS, ESC_THRESHOLD_REGS, Block, ScenarioError, job_counts,
                             reg_esc_threshold)
from rwb_model.channel import Occasion, named_rng, quantize, transmit
from rwb_model.construct import build_code
from rwb_model.crc import rnti_mask_word
from rwb_model.decoder import decode
from rwb_model.encode import encode_dci
from rwb_model.escalation import (ESC_THRESHOLD_RESET, best_metric, escalates, form_groups,
                                  lanes_for)
from rwb_model.job import abort_outcomes, candidate_values, decode_job, select_member
from rwb_model.layout import (ABORTED, COMPLETION_ABORTED, COMPLETION_MALFORMED, FAIL, INVALID, PASS,
                              UNDERRUN, CandidateEntry, Descriptor, Record, Status)
from rwb_model.osd import uniform_accept
from rwb_model.rate_recovery import recover_fixed

from test_fast_decoder import compare, random_channel, random_code

RNTIS = [0x4601, 0x1234, 0xBEEF]
OPEN = 0xFFFF_FFFF
ACCEPT = uniform_accept(1664, 128)
ALWAYS = [65535] * 10
NEVER_BUT_ZERO = [0] * 10
SIZE = 24  # N = 128 at AL1, 256 at AL2, 512 at AL4 and up


def job(entries, adaptive=1, num_cce=16, **fields):
    desc = Descriptor(job_tag=0x2A, num_cce=num_cce, num_rnti=len(RNTIS), adaptive=adaptive,
                      cycle_budget=OPEN)
    desc.candidates = [CandidateEntry(*e) for e in entries]
    desc.num_cand = len(desc.candidates)
    desc.rnti = RNTIS + [0] * (8 - len(RNTIS))
    for key, value in fields.items():
        setattr(desc, key, value)
    return desc


def noise(seed, num_cce=16):
    return Occasion(num_cce, -2.0, named_rng("adaptive", "noise", seed)).values


def with_dci(values, first_cce, al_log2, rnti, seed, es_n0_db=20.0, size=SIZE):
    occasion = Occasion(len(values) // 108, es_n0_db, named_rng("adaptive", "dci", seed))
    occasion.values = values.copy()
    payload = occasion.rng.integers(0, 2, size).astype(np.uint8)
    occasion.place_dci(first_cce, al_log2, payload, rnti, es_n0_db)
    return occasion.values, payload


def run(desc, values, thresholds=ALWAYS, **options):
    return decode_job(desc, values, desc.num_cce, 0, 0, ACCEPT, esc_thresholds=thresholds, **options)


def alone(desc, values, member, list_size):
    entry = desc.candidates[member]
    code = build_code(entry.dci_size, entry.al_log2)
    channel = recover_fixed(code, candidate_values(values, entry))
    return decode(code, channel, RNTIS, entry.rnti_mask, list_size=list_size)


# LANES AND GROUPS
def test_lanes_per_code_length():
    assert [lanes_for(n) for n in (32, 64, 128, 256, 512)] == [4, 4, 4, 2, 1]
    assert [build_code(SIZE, al).n_size for al in range(3)] == [128, 256, 512]


def test_groups_never_span_a_pair_and_the_last_may_be_short():
    pairs = ["a"] * 6 + ["b"] * 3 + ["c"] * 2
    lanes = [4] * 6 + [2] * 3 + [1] * 2
    assert form_groups(pairs, lanes) == [(0, 0), (0, 1), (0, 2), (0, 3), (1, 0), (1, 1),
                                         (2, 0), (2, 1), (3, 0), (4, 0), (5, 0)]


def test_job_groups_follow_decode_order():
    entries = ([(i, 0, SIZE, 1) for i in range(6)] + [(0, 1, SIZE, 1), (2, 1, SIZE, 1),
               (4, 1, SIZE, 1)] + [(8, 2, SIZE, 1)] + [(7, 0, SIZE, 2), (6, 0, SIZE, 1)])
    result = run(job(entries), noise(1))
    places = {tuple(info.members): (info.group, info.lane) for info in result.decode_info}
    assert [places[(i,)] for i in range(6)] == [(0, 0), (0, 1), (0, 2), (0, 3), (1, 0), (1, 1)]
    assert places[(10,)] == (1, 2) and places[(11,)] == (1, 3)
    assert [places[(i,)] for i in (6, 7, 8, 9)] == [(2, 0), (2, 1), (3, 0), (4, 0)]


# TWO-PATH DECODES
def test_two_path_decode_of_a_lane_equals_its_decode_alone():
    values, _ = with_dci(noise(2), 1, 0, RNTIS[1], 2, es_n0_db=4.0)
    entries = [(i, 0, SIZE, 0x3) for i in range(4)]
    full = run(job(entries), values)
    single = run(job([entries[1]]), values)
    assert full.decode_info[1].lane == 1 and single.decode_info[0].lane == 0
    reference = alone(job(entries), values, 1, 2)
    for result in (full.decode_info[1].two_path, single.decode_info[0].two_path):
        assert np.array_equal(result.metrics, reference.metrics)
        assert np.array_equal(result.alive, reference.alive)
        assert np.array_equal(result.payloads, reference.payloads)
        assert result.offset == reference.offset and result.early_end == reference.early_end
    assert full.records[1].outcome == PASS and full.records[1].two_path == 1
    assert full.records[1].to_bytes() == single.records[0].to_bytes()


# ESCALATION RULE
def test_every_failed_decode_escalates_at_65535():
    entries = [(i, 0, SIZE, 0x7) for i in range(4)]
    result = run(job(entries), noise(3))
    assert all(info.escalated for info in result.decode_info)
    assert all(r.escalated == 1 and r.two_path == 0 for r in result.records)
    assert result.status.escalations == 4


def test_threshold_0_escalates_only_a_best_metric_of_0():
    # A clean codeword for an RNTI outside the mask keeps the hard-decision path first, so every
    # path dies with a best metric of 0.
    values, _ = with_dci(noise(4), 0, 0, RNTIS[2], 4)
    entries = [(0, 0, SIZE, 0x1), (1, 0, SIZE, 0x1)]
    result = run(job(entries), values, NEVER_BUT_ZERO)
    clean, noisy = result.decode_info
    assert best_metric(clean.two_path) == 0 and clean.escalated
    assert best_metric(noisy.two_path) > 0 and not noisy.escalated
    assert noisy.eight_path is None and result.status.escalations == 1
    assert [r.outcome for r in result.records] == [FAIL, FAIL]


def test_threshold_boundary_is_inclusive():
    desc = job([(0, 0, SIZE, 0x1)])
    values = noise(5)
    metric = best_metric(alone(desc, values, 0, 2))
    assert metric > 0
    at = run(desc, values, [metric] * 10)
    below = run(desc, values, [metric - 1] * 10)
    assert at.decode_info[0].escalated and not below.decode_info[0].escalated
    assert below.records[0].metric == metric and below.records[0].two_path == 1


def test_thresholds_apply_by_class():
    values = noise(6)
    desc = job([(0, 0, SIZE, 0x1), (4, 1, SIZE, 0x1), (0, 0, 60, 0x1)])
    thresholds = [0] * 10
    thresholds[2] = 65535
    result = run(desc, values, thresholds)
    assert [info.escalated for info in result.decode_info] == [False, True, False]
    thresholds = [0] * 10
    thresholds[1] = 65535
    result = run(desc, values, thresholds)
    assert [info.escalated for info in result.decode_info] == [False, False, True]


def test_a_passed_member_keeps_the_decode_from_escalating():
    values, payload = with_dci(noise(7), 0, 0, RNTIS[0], 7)
    desc = job([(0, 0, SIZE, 0x1), (0, 0, SIZE, 0x2)])
    result = run(desc, values)
    info = result.decode_info[0]
    assert info.members == [0, 1] and not info.escalated and info.eight_path is None
    assert not escalates(info.two_path, 65535)
    assert [r.outcome for r in result.records] == [PASS, FAIL]
    assert [r.two_path for r in result.records] == [1, 1]
    assert np.array_equal(result.records[0].payload, payload)
    assert result.status.escalations == 0


def test_escalated_members_take_the_eight_path_records():
    values = noise(8)
    desc = job([(0, 0, SIZE, 0x1), (0, 0, SIZE, 0x6)])
    result = run(desc, values)
    info = result.decode_info[0]
    assert info.escalated and result.status.escalations == 1
    plain = run(job([(0, 0, SIZE, 0x1), (0, 0, SIZE, 0x6)], adaptive=0), values)
    for record, reference in zip(result.records, plain.records):
        assert record.escalated == 1 and record.two_path == 0
        assert record.to_bytes() == Record(**{**reference.__dict__, "escalated": 1}).to_bytes()


# FLAGS AND PACKING
def test_flags_and_fields_pack():
    desc = job([(0, 0, SIZE, 1)])
    image = desc.to_bytes()
    assert (int.from_bytes(image[4:8], "little") >> 10) & 1 == 1
    assert Descriptor.from_bytes(image).adaptive == 1
    assert Descriptor.from_bytes(job([(0, 0, SIZE, 1)], adaptive=0).to_bytes()).adaptive == 0
    for two_path, escalated, bit in ((1, 0, 11), (0, 1, 12)):
        record = Record(outcome=FAIL, two_path=two_path, escalated=escalated, dci_size=SIZE)
        word = int.from_bytes(record.to_bytes()[20:24], "little")
        assert word == 1 << bit
        back = Record.from_bytes(record.to_bytes())
        assert (back.two_path, back.escalated) == (two_path, escalated)
    status = Status(ring_index=0x1234, escalations=0xA5)
    assert int.from_bytes(status.to_bytes()[16:20], "little") == 0x00A5_1234
    assert Status.from_bytes(status.to_bytes()).escalations == 0xA5


def test_flags_on_invalid_underrun_and_osd_records():
    values, _ = with_dci(noise(9), 2, 0, RNTIS[0], 9)
    entries = [(0, 0, SIZE, 0x1), (2, 0, SIZE, 0x1), (4, 0, SIZE, 0x1), (0, 6, SIZE, 0x1),
               (14, 1, SIZE, 0x1)]
    desc = job(entries, osd_enable=1, osd_rnti_mask=0x1, cycle_budget=0)
    result = decode_job(desc, values, 15, 0, 0, ACCEPT, esc_thresholds=NEVER_BUT_ZERO)
    assert [r.outcome for r in result.records] == [FAIL, PASS, FAIL, INVALID, UNDERRUN]
    assert [(r.two_path, r.escalated, r.osd_skipped) for r in result.records] == \
        [(1, 0, 1), (1, 0, 0), (1, 0, 1), (0, 0, 0), (0, 0, 0)]
    desc.cycle_budget = 5000
    result = decode_job(desc, values, 15, 0, 0, ACCEPT, esc_thresholds=ALWAYS)
    assert [(r.two_path, r.escalated) for r in result.records] == \
        [(0, 1), (1, 0), (0, 1), (0, 0), (0, 0)]
    assert all(form.escalated == 1 and form.osd_skipped == 1
               for form, _ in result.alternatives.values())


# STATUS, COUNTER AND REGISTERS
def test_escalations_count_decodes_not_members():
    entries = [(0, 0, SIZE, 0x1), (0, 0, SIZE, 0x2), (0, 0, SIZE, 0x4), (1, 0, SIZE, 0x1)]
    result = run(job(entries), noise(10))
    assert result.decodes == 2 and result.status.escalations == 2
    assert run(job(entries, adaptive=0), noise(10)).status.escalations == 0


def test_counter_follows_the_status_and_skips_malformed():
    status = Status(num_cand=4, escalations=3)
    assert job_counts(status, True)["escalations"] == 3
    assert job_counts(Status(completion=COMPLETION_MALFORMED, escalations=3), False)["escalations"] == 0
    assert job_counts(Status(completion=COMPLETION_ABORTED, escalations=1), True)["escalations"] == 1
    assert COUNTERS["escalations"] == 0x05C


def test_threshold_registers():
    block = Block({"register_setup": 0}, {}, [], []).run()
    assert [block.read_reg(offset) for offset in ESC_THRESHOLD_REGS] == list(ESC_THRESHOLD_RESET)
    assert ESC_THRESHOLD_REGS == [0x100 + 4 * c for c in range(10)]
    block.write_reg(reg_esc_threshold(3), 0xFFFF_FFFF)
    assert block.read_reg(0x10C) == 0xFFFF and block.esc_threshold[3] == 0xFFFF
    assert block.read_reg(0x128) == 0 and block.read_reg(0x05C) == 0


def test_reset_table_matches_the_package():
    root = os.path.join(os.path.dirname(__file__), "..", "..", "..")
    text = open(os.path.join(root, "rtl", "rwb_pkg.sv")).read()
    table = text[text.index("EscThresholdReset"):]
    table = table[: table.index("};")]
    values = {int(c): int(v) for c, v in re.findall(r"(\d+)\s*:\s*16'd(\d+)", table)}
    assert [values[c] for c in range(10)] == list(ESC_THRESHOLD_RESET)


def test_block_counts_escalations():
    from test_counters import RING, descriptor, occasion_beats, run as block_run
    desc = descriptor(0)
    desc.adaptive = 1
    block = block_run([desc], occasion_beats())
    escalations = block.log[0].status.escalations
    assert block.read_reg(COUNTERS["escalations"]) == escalations
    assert RING and escalations == 2 == sum(1 for r in block.log[0].records if r.escalated)


# FINAL ORDER, OSD QUEUE AND ABORTS
def ordered_job():
    """One group of three lanes at N = 128. Lane 0 holds a clean codeword for an RNTI outside its
    mask, so it alone escalates at threshold 0, and all three fail and queue for OSD."""
    values, _ = with_dci(noise(11), 0, 0, RNTIS[2], 11)
    desc = job([(0, 0, SIZE, 0x1), (1, 0, SIZE, 0x1), (2, 0, SIZE, 0x3)], osd_enable=1,
               osd_rnti_mask=0x3)
    return desc, values


def test_final_order_puts_escalated_lanes_last():
    desc, values = ordered_job()
    result = run(desc, values, NEVER_BUT_ZERO)
    assert [info.escalated for info in result.decode_info] == [True, False, False]
    assert result.final_order == [1, 2, 0]
    assert [info.final_place for info in result.decode_info] == [2, 0, 1]
    assert result.abort_points == [0, 2, 3]
    assert {i: place for i, (place, _) in result.decode_of.items()} == {0: 2, 1: 0, 2: 1}
    assert all(info.eligible for info in result.decode_info) and result.status.osd_attempts == 3


def test_osd_queue_follows_the_final_order():
    desc, values = ordered_job()
    third = run(desc, values, NEVER_BUT_ZERO, abort_attempt=3)
    plain = run(desc, values, NEVER_BUT_ZERO)
    assert [r.to_bytes() for r in third.records[1:]] == [r.to_bytes() for r in plain.records[1:]]
    assert third.records[0].outcome == ABORTED
    assert third.status.osd_attempts == 3 and third.status.escalations == 1

    # both forms of a budget-dependent decode are numbered in queue order
    budget = run(job([(0, 0, SIZE, 0x1), (1, 0, SIZE, 0x1), (2, 0, SIZE, 0x3)], osd_enable=1,
                     osd_rnti_mask=0x3, cycle_budget=5000), values, NEVER_BUT_ZERO)
    groups = {i: number for i, (_, number) in budget.alternatives.items()}
    assert groups == {1: 1, 2: 2, 0: 3}


def test_abort_with_an_attempt_in_flight_before_an_escalation_is_refused():
    # the escalated decode after the attempt may or may not have ended its eight-path decode
    desc, values = ordered_job()
    for attempt in (1, 2):
        with pytest.raises(ScenarioError):
            run(desc, values, NEVER_BUT_ZERO, abort_attempt=attempt)


def test_abort_points_give_prefixes_of_the_final_order():
    desc, values = ordered_job()
    plain = run(desc, values, NEVER_BUT_ZERO)
    results = abort_outcomes(desc, values, desc.num_cce, 0, 0, ACCEPT, esc_thresholds=NEVER_BUT_ZERO)
    assert sorted(results) == [0, 2, 3]
    for k, result in results.items():
        final = plain.final_order[:k]
        for info in plain.decode_info:
            for i in info.members:
                record = result.records[i]
                if info.number in final:
                    assert record.to_bytes() == plain.records[i].to_bytes()
                else:
                    assert record.outcome == ABORTED and (record.two_path, record.escalated) == (0, 0)
        assert result.status.completion == COMPLETION_ABORTED
        assert result.status.escalations == (1 if k == 3 else 0)
        assert result.status.osd_attempts == k
    with pytest.raises(ScenarioError):
        run(desc, values, NEVER_BUT_ZERO, abort_after_final=1)


def test_abort_with_an_attempt_in_flight_at_a_point():
    desc, values = ordered_job()
    plain = run(desc, values, NEVER_BUT_ZERO)
    second = run(desc, values, NEVER_BUT_ZERO, abort_after_final=2, abort_attempt=2)
    assert second.records[1].to_bytes() == plain.records[1].to_bytes()
    assert [second.records[i].outcome for i in (0, 2)] == [ABORTED, ABORTED]
    assert second.status.osd_attempts == 2 and second.status.escalations == 0
    with pytest.raises(ScenarioError):
        run(desc, values, NEVER_BUT_ZERO, abort_after_final=2, abort_attempt=3)


def test_abort_keeps_passed_members_of_a_queued_decode():
    values, _ = with_dci(noise(12), 0, 0, RNTIS[0], 12)
    desc = job([(1, 0, SIZE, 0x1), (0, 0, SIZE, 0x1), (0, 0, SIZE, 0x2)], osd_enable=1,
               osd_rnti_mask=0x3)
    result = run(desc, values, ALWAYS, abort_after_final=2, abort_attempt=1)
    assert [info.final_place for info in result.decode_info] == [1, 0]
    assert [r.outcome for r in result.records] == [ABORTED, PASS, ABORTED]
    assert result.records[1].two_path == 1 and result.status.escalations == 1


# JOBS WITHOUT ADAPTIVE
def test_job_without_adaptive_decodes_with_eight_paths():
    values, _ = with_dci(noise(13), 2, 0, RNTIS[1], 13, es_n0_db=2.0)
    entries = [(i, 0, SIZE, 0x3) for i in range(5)] + [(0, 1, SIZE, 0x1), (8, 3, SIZE, 0x7)]
    desc = job(entries, adaptive=0)
    result = run(desc, values, ALWAYS)
    assert result.status.escalations == 0
    assert result.final_order == list(range(result.decodes))
    assert result.abort_points == list(range(result.decodes + 1))
    for info in result.decode_info:
        assert info.two_path is None and not info.escalated and info.lane == 0
        assert info.group == info.number == info.final_place
        for i, record in zip(info.members, info.records):
            reference = select_member(alone(desc, values, i, 8), desc.candidates[i].rnti_mask,
                                      RNTIS, SIZE)
            reference.dci_size, reference.al_log2 = SIZE, desc.candidates[i].al_log2
            assert record.to_bytes() == reference.to_bytes()
            assert (record.two_path, record.escalated) == (0, 0)
    adaptive = run(job(entries), values, ALWAYS)
    for info in adaptive.decode_info:
        for i in info.members:
            if info.escalated:
                assert adaptive.records[i].to_bytes() == \
                    Record(**{**result.records[i].__dict__, "escalated": 1}).to_bytes()


# DUPLICATE REMOVAL
def test_duplicate_between_a_two_path_and_an_eight_path_pass():
    # At -9 dB this draw leaves the AL8 decode of the AL16 DCI failing at two paths and passing
    # at eight, while the AL16 decode passes at two paths.
    occasion = Occasion(16, -9.0, named_rng("adaptive_dup", 9))
    payload = occasion.rng.integers(0, 2, SIZE).astype(np.uint8)
    occasion.place_dci(0, 4, payload, RNTIS[0])
    desc = job([(0, 3, SIZE, 0x1), (0, 4, SIZE, 0x1)], dup_enable=1)
    result = run(desc, occasion.values)
    eight, sixteen = result.records
    assert result.decode_info[0].escalated and not result.decode_info[1].escalated
    assert (eight.outcome, eight.escalated) == (PASS, 1)
    assert (sixteen.outcome, sixteen.two_path) == (PASS, 1)
    assert np.array_equal(eight.payload, payload) and np.array_equal(sixteen.payload, payload)
    assert result.status.duplicates == 1
    kept, removed = (0, 1) if eight.confidence >= sixteen.confidence else (1, 0)
    assert result.records[removed].duplicate == 1 and result.records[removed].kept_index == kept
    assert result.records[kept].duplicate == 0


# TWO-PATH DECODER AGAINST THE NODE-RULE REFERENCE
@pytest.mark.parametrize("n_log2", [3, 5, 7])
def test_two_path_decoder_against_slow_reference(n_log2):
    rng = named_rng("two_path_reference", n_log2)
    early_ends = 0
    for _ in range(25):
        kind, index, dci_size = random_code(rng, n_log2)
        rows = rng.integers(0, 1 << 24, dci_size)
        offset = int(rng.integers(0, 1 << 24))
        masks = [rnti_mask_word(int(r)) for r in rng.integers(0, 1 << 16, 8)]
        union_mask = int(rng.integers(1, 256))
        sender = [r for r in range(8) if (union_mask >> r) & 1][0]
        channel = random_channel(rng, kind, index, rows, offset, masks[sender], dci_size)
        _, early = compare(kind, index, rows, offset, masks, union_mask, dci_size, channel, 2)
        early_ends += early
    assert early_ends > 0


@pytest.mark.parametrize("size,al_log2", [(24, 0), (40, 1), (71, 1)])
def test_two_path_pdcch_codes_against_slow_reference(size, al_log2):
    rng = named_rng("two_path_pdcch", size, al_log2)
    code = build_code(size, al_log2)
    masks = [rnti_mask_word(r) for r in RNTIS]
    for es_n0_db in (-3.0, 0.0, 4.0):
        bits = encode_dci(rng.integers(0, 2, size), RNTIS[1], al_log2)
        channel = recover_fixed(code, quantize(transmit(bits, es_n0_db, rng), es_n0_db))
        compare(code.kind, code.index, code.payload_rows, code.crc_offset, masks, 0x3, size,
                channel, 2)


def test_block_list_hold_aborts_at_a_point_of_the_final_order():
    from test_counters import descriptor, occasion_beats, run as block_run
    beats = occasion_beats()
    desc = descriptor(0, adaptive=1)
    plain = block_run([desc], beats).log[0]
    events = [("wait_stream", len(beats)), ("hold", "list", 1), ("write_reg", 0x004, 3)]
    held = block_run([desc], beats, events).log[0]
    assert held.outcome == "ABORTED" and held.status.completion == COMPLETION_ABORTED
    assert held.records[0].to_bytes() == plain.records[0].to_bytes()
    assert held.records[1].outcome == ABORTED
    assert (plain.status.escalations, held.status.escalations) == (2, 1)
