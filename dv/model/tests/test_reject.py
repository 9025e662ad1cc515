import os
import re
from dataclasses import replace

import numpy as np
import pytest

from rwb_model.block import COUNTERS, Block, ScenarioError, job_counts
from rwb_model.channel import Occasion, named_rng
from rwb_model.construct import CCE_VALUES, build_code
from rwb_model.crc import rnti_mask_word
from rwb_model.decoder import REJECT_OFF, decode
from rwb_model.job import (SURE_OSD_BUDGET, abort_outcomes, attempt_cost, candidate_values,
                           decode_alone, decode_job, select_member)
from rwb_model.layout import (COMPLETION_ABORTED, COMPLETION_MALFORMED, FAIL, PASS, CandidateEntry,
                              Descriptor, Record, Status)
from rwb_model.osd import uniform_accept
from rwb_model.rate_recovery import recover_fixed, soft_sum
from rwb_model.rejection import (REG_CNT_REJECTIONS, REJECT_CLASSES, REJECT_THRESHOLD_REGS,
                                 REJECT_THRESHOLD_RESET, REJECT_THRESHOLD_RESET_VALUES, exempt,
                                 first_rejection, frozen_counts, frozen_totals, reg_reject_threshold,
                                 reject_class, rejected_record, rejects, threshold_pair,
                                 threshold_value)
from rwb_model.scenario import Scenario
from rwb_model.vectors import read_folder, write_folder

from reference_fast_decoder import program, reference_fast_decode

RNTIS = [0x4601, 0x1234, 0xBEEF]
OPEN = 0xFFFF_FFFF
OFF = [REJECT_OFF] * REJECT_CLASSES
ZERO = [0] * REJECT_CLASSES
ALWAYS = [65535] * 10
ACCEPT = uniform_accept(1664, 128)
FIRST_SPLITS = (31, 0)  # AL1 with 31 bits, whose program starts with a REP node


def job(entries, num_cce=16, early_reject=1, **fields):
    desc = Descriptor(job_tag=0x5A, num_cce=num_cce, num_rnti=len(RNTIS), early_reject=early_reject,
                      cycle_budget=OPEN)
    desc.candidates = [CandidateEntry(*e) for e in entries]
    desc.num_cand = len(desc.candidates)
    desc.rnti = RNTIS + [0] * (8 - len(RNTIS))
    for key, value in fields.items():
        setattr(desc, key, value)
    return desc


def noise(seed, num_cce=16, es_n0_db=-2.0):
    return Occasion(num_cce, es_n0_db, named_rng("reject", "noise", seed)).values


def with_dci(values, first_cce, al_log2, size, rnti, seed, es_n0_db):
    occasion = Occasion(len(values) // CCE_VALUES, es_n0_db, named_rng("reject", "dci", seed))
    occasion.values = values.copy()
    payload = occasion.rng.integers(0, 2, size).astype(np.uint8)
    occasion.place_dci(first_cce, al_log2, payload, rnti, es_n0_db)
    return occasion.values, payload


def run(desc, values, thresholds, **options):
    return decode_job(desc, values, desc.num_cce, 0, 0, ACCEPT, reject_thresholds=thresholds,
                      **options)


def channel_of(entry, values):
    code = build_code(entry.dci_size, entry.al_log2)
    soft = candidate_values(values, entry)
    return code, recover_fixed(code, soft), soft_sum(soft)


def reference(code, channel, union, limit=None):
    """The slow reference decode with its offset at every node end."""
    trace = []
    masks = [rnti_mask_word(r) for r in RNTIS]
    answer = reference_fast_decode(code.kind, code.index, code.payload_rows, code.crc_offset, masks,
                                   union, code.dci_size, [int(v) for v in channel], reject_limit=limit,
                                   trace=trace)
    return answer, trace


def reject_limit(threshold, total):
    """Release 1.2's rule: the largest offset that passes offset * 2**16 > threshold * S, or -1
    with the test off."""
    return -1 if threshold == REJECT_OFF else threshold * total >> 16


def threshold_for(limit, total):
    """The smallest REJECT_THRESHOLD that gives floor(threshold * S / 2**16) == limit, or None."""
    if total == 0:
        return 0 if limit == 0 else None
    threshold = -(-limit * 65536 // total)
    if threshold >= REJECT_OFF or reject_limit(threshold, total) != limit:
        return None
    return threshold


def rising_nodes(trace):
    """Node ends at which the offset grows, where a limit of the offset there less one rejects."""
    return [k for k in range(len(trace)) if trace[k] > (trace[k - 1] if k else 0)]


# LIMIT ARITHMETIC
def test_limit_is_the_floor_of_the_product():
    rng = named_rng("reject", "limit")
    for _ in range(2000):
        threshold = int(rng.integers(0, REJECT_OFF))
        total = int(rng.integers(0, 55297))
        limit = reject_limit(threshold, total)
        assert limit == threshold * total // 65536
        for offset in (limit, limit + 1):
            assert (offset * 65536 > threshold * total) == (offset > limit)
    assert reject_limit(REJECT_OFF, 55296) == -1
    assert reject_limit(0xFFFE, 55296) == 0xFFFE * 55296 >> 16


def test_boundary_arithmetic():
    rng = named_rng("reject", "boundary")
    for _ in range(4000):
        base = int(rng.integers(0, REJECT_OFF))
        slope = int(rng.integers(0, 1 << 16))
        total = int(rng.integers(0, 55297))
        frozen = int(rng.integers(0, 1 << 10))
        limit = total * (base * 64 + slope * frozen)
        assert limit < 1 << 42
        largest = limit >> 22
        for offset in (largest, largest + 1, int(rng.integers(0, 1 << 20))):
            assert rejects(offset, (base, slope), total, frozen) == (offset * 2**22 > limit)
            assert rejects(offset, (base, slope), total, frozen) == (offset > largest)
            assert rejects(offset, threshold_value(base, slope), total, frozen) == (offset > largest)

        # SLOPE 0 is release 1.2's ratio test with BASE as the threshold
        offset = int(rng.integers(0, 1 << 20))
        assert rejects(offset, (base, 0), total, frozen) == (offset > reject_limit(base, total))

    # BASE all ones is off whatever SLOPE holds, and S = 0 keeps an offset of 0
    for slope in (0, 1, 0xFFFF):
        assert not rejects((1 << 20) - 1, (REJECT_OFF, slope), 55296, 1023)
    assert not rejects(0, (0, 0), 0, 0) and rejects(1, (0, 0), 0, 0)


def test_register_value_holds_base_low_and_slope_high():
    assert threshold_value(0x1234, 0xABCD) == 0xABCD_1234
    assert threshold_pair(0xABCD_1234) == (0x1234, 0xABCD)
    assert threshold_pair((7, 9)) == (7, 9)
    assert threshold_pair(3951) == (3951, 0)
    assert REJECT_THRESHOLD_RESET_VALUES == tuple(b | s << 16 for b, s in REJECT_THRESHOLD_RESET)
    assert len(REJECT_THRESHOLD_RESET) == REJECT_CLASSES == 20


# CLASSES
def test_class_is_level_and_band():
    bands = {8: 0, 12: 0, 24: 0, 25: 1, 40: 1, 41: 2, 72: 2, 73: 3, 140: 3}
    for al_log2 in range(5):
        for size, band in bands.items():
            assert reject_class(al_log2, size) == 4 * al_log2 + band
    assert sorted({reject_class(al, size) for al in range(5) for size in range(1, 141)}) == \
        list(range(20))


# COUNTED FROZEN POSITIONS
def independent_counts(code):
    """F_node from the reference's own node program, counting FROZEN positions outside Q_Ftmp."""
    info = [int(k) != 0 for k in code.kind]
    counts = []
    for _, first, size in program(info, 0, code.n_size):
        counts.append(sum(1 for j in range(first, first + size)
                          if not info[j] and j not in code.prefrozen))
    return counts


@pytest.mark.parametrize("al_log2", range(5))
def test_counted_frozen_positions(al_log2):
    for size in (1, 8, 11, 12, 24, 25, 40, 41, 60, 72, 73, 84, 100, 140):
        try:
            code = build_code(size, al_log2)
        except ValueError:
            continue
        counts = frozen_counts(code)
        assert list(counts) == independent_counts(code)
        assert list(frozen_totals(code)) == list(np.cumsum(independent_counts(code)))

        # every position outside Q_Ftmp that carries no payload or CRC bit, padding included
        total = code.n_size - len(code.prefrozen) - (size + 24)
        assert int(counts.sum()) == total
        assert exempt(code) == (total < 32)


def test_exempt_codes():
    # AL1 near K = E: at 84 bits shortening pre-freezes every frozen position
    assert int(frozen_counts(build_code(84, 0)).sum()) == 0
    assert int(frozen_counts(build_code(73, 0)).sum()) == 11
    assert [size for size in range(12, 85) if exempt(build_code(size, 0))][0] > 40
    assert exempt(build_code(72, 0)) and not exempt(build_code(41, 0))
    assert not any(exempt(build_code(size, al)) for al in range(1, 5) for size in (12, 140))


def test_padding_positions_count():
    small, padded = build_code(8, 1), build_code(12, 1)
    assert np.array_equal(small.info_positions, padded.info_positions)
    assert int(frozen_counts(small).sum()) == int(frozen_counts(padded).sum()) + 4


# THE BOUNDARY AGAINST THE REFERENCE
def boundary_limit(code, threshold, total):
    """Per node of the reference program, the largest offset that passes the boundary."""
    base, slope = threshold
    totals = np.cumsum(independent_counts(code))

    def limit(number, node):
        if base == REJECT_OFF:
            return None
        return total * (base * 64 + slope * int(totals[number])) >> 22
    return limit


def random_decode(rng, draw):
    al_log2 = int(rng.integers(0, 4))
    size = int(rng.choice([12, 24, 40, 41, 60]))
    if size + 24 > 108 << al_log2:
        size = 24
    entry = CandidateEntry(0, al_log2, size, 0x3)
    values = noise(draw, es_n0_db=float(rng.uniform(-4.0, 2.0)))
    if rng.random() < 0.5:
        values, _ = with_dci(values, 0, al_log2, size, RNTIS[0], draw, float(rng.uniform(-2.0, 6.0)))
    code, channel, total = channel_of(entry, values)
    return code, channel, total


def test_boundary_matches_the_reference():
    rng = named_rng("reject", "boundary_reference")
    rejected = 0
    for draw in range(40):
        code, channel, total = random_decode(rng, draw)
        plain = decode(code, channel, RNTIS, 0x3)
        top = max(1, int(plain.offset) * 65536 // max(total, 1) + 1)
        base = int(rng.integers(0, min(top, REJECT_OFF)))
        slope = int(rng.integers(0, min(64 * top // max(1, int(frozen_totals(code)[-1])) + 2, 1 << 16)))
        result = decode(code, channel, RNTIS, 0x3, reject=((base, slope), total))
        answer, _ = reference(code, channel, 0x3, boundary_limit(code, (base, slope), total))
        paths, offset, early, _, node = answer
        assert result.reject_node == node
        assert (result.offset, bool(result.early_end)) == (offset, early)
        assert result.reject_node == first_rejection(plain.offsets, plain.frozen, total, base, slope)
        rejected += int(node >= 0)
    assert 5 <= rejected <= 35


def test_slope_0_is_release_1_2_rule():
    # Release 1.2's test, offset * 2**16 > T * S, in the reference against BASE = T, SLOPE = 0
    rng = named_rng("reject", "slope_0")
    rejected = 0
    for draw in range(40):
        code, channel, total = random_decode(rng, draw)
        plain = decode(code, channel, RNTIS, 0x3)
        top = int(plain.offset) * 65536 // max(total, 1) + 1
        threshold = int(rng.integers(0, min(top + top // 4 + 1, REJECT_OFF)))
        old, _ = reference(code, channel, 0x3, reject_limit(threshold, total))
        for value in ((threshold, 0), threshold, threshold_value(threshold, 0)):
            new = decode(code, channel, RNTIS, 0x3, reject=(value, total))
            paths, offset, early, _, node = old
            assert (new.reject_node, new.offset, bool(new.early_end)) == (node, offset, early)
            if node < 0 and not early:
                assert [p.metric for p in paths] == list(new.metrics)
        rejected += int(old[4] >= 0)
    assert 5 <= rejected <= 35


def test_trajectory_is_the_plain_decode_up_to_the_rejection():
    rng = named_rng("reject", "trajectory")
    for draw in range(20):
        code, channel, total = random_decode(rng, draw)
        plain = decode(code, channel, RNTIS, 0x3)
        _, trace = reference(code, channel, 0x3)
        assert list(plain.offsets) == trace
        assert list(plain.frozen) == list(frozen_totals(code)[:len(trace)])
        assert plain.offsets[-1] == plain.offset
        for base, slope in ((0, 0), (int(rng.integers(0, 20000)), int(rng.integers(0, 300)))):
            tested = decode(code, channel, RNTIS, 0x3, reject=((base, slope), total))
            reached = len(tested.offsets)
            assert np.array_equal(tested.offsets, plain.offsets[:reached])
            assert np.array_equal(tested.frozen, plain.frozen[:reached])
            if tested.rejected:
                assert tested.reject_node == reached - 1
            else:
                assert reached == len(plain.offsets)
    two = decode(code, channel, RNTIS, 0x3, list_size=2, reject=((0, 0), total))
    assert two.reject_node == -1


def test_base_all_ones_ignores_the_slope():
    values = noise(13)
    entry = CandidateEntry(0, 1, 40, 0x3)
    code, channel, total = channel_of(entry, values)
    assert decode(code, channel, RNTIS, 0x3).offset > 0
    for slope in (0, 1, 0xFFFF):
        assert not decode(code, channel, RNTIS, 0x3, reject=((REJECT_OFF, slope), total)).rejected
    assert decode(code, channel, RNTIS, 0x3, reject=((0, 0), total)).rejected


def test_slope_rejects_later_at_a_larger_count():
    # With BASE 0 the limit grows with F_j alone, so a larger SLOPE never rejects earlier.
    values = noise(14)
    code, channel, total = channel_of(CandidateEntry(0, 2, 60, 0x3), values)
    nodes = [decode(code, channel, RNTIS, 0x3, reject=((0, slope), total)).reject_node
             for slope in (0, 100, 400, 1600, 6400)]
    kept = [n if n >= 0 else 1 << 10 for n in nodes]
    assert kept == sorted(kept) and kept[0] < kept[-1]


def test_soft_sum_takes_magnitudes_before_repetition():
    values = np.array([-32, 31, 0, -1, 5] * 432)
    assert soft_sum(values) == 69 * 432
    assert soft_sum(np.full(1728, -32)) == 55296 < 1 << 16

    # AL16 repeats into N = 512, and S still counts every value read
    desc = job([(0, 4, 24, 1)], early_reject=1)
    values = np.full(16 * CCE_VALUES, -32)
    info = decode_alone(desc, values, [0], reject_thresholds=OFF)
    assert info.code.e_size == 1728 and info.code.n_size == 512 and info.soft_sum == 55296


# THE RULE AT A NODE END
def rule_case(size, al_log2, values, union, where):
    entry = CandidateEntry(0, al_log2, size, union)
    code, channel, total = channel_of(entry, values)
    (_, _, early, nodes), trace = reference(code, channel, union)
    rising = rising_nodes(trace)
    if where == "first":
        targets = [0] if rising[:1] == [0] else []
    elif where == "last":
        targets = [len(nodes) - 1] if not early and rising[-1:] == [len(nodes) - 1] else []
    else:
        targets = [k for k in rising if 0 < k < len(trace) - 1]
        targets = targets[len(targets) // 2:][:1]
    for node in targets:
        threshold = threshold_for(trace[node] - 1, total)
        if threshold is not None:
            return entry, code, channel, total, trace, node, threshold
    return None


@pytest.mark.parametrize("where,size,al_log2,es_n0_db", [
    ("first", *FIRST_SPLITS, -2.0), ("middle", 40, 1, -2.0), ("middle", 60, 2, -4.0),
    ("last", 60, 1, 0.0), ("last", 60, 1, -2.0)])
def test_rule_at_a_node_end(where, size, al_log2, es_n0_db):
    for seed in range(200):
        values = noise(seed, es_n0_db=-2.0)
        if where == "last":
            values, _ = with_dci(values, 0, al_log2, size, RNTIS[1], seed, es_n0_db)
        case = rule_case(size, al_log2, values, 0x3, where)
        if case is not None:
            break
    assert case is not None, f"no draw rejects at the {where} node end"
    entry, code, channel, total, trace, node, threshold = case

    # rejected exactly there at the limit below the offset, and not at the offset itself
    result = decode(code, channel, RNTIS, 0x3, reject=(threshold, total))
    (_, offset, early, _, reference_node), _ = reference(code, channel, 0x3, trace[node] - 1)
    assert result.reject_node == reference_node == node
    assert result.early_end and early and result.offset == offset == trace[node]
    loose = threshold_for(trace[node], total)
    if loose is not None:
        later = decode(code, channel, RNTIS, 0x3, reject=(loose, total))
        assert later.reject_node != node

    # every member record of the decode, in a job
    desc = job([(0, al_log2, size, 0x1), (0, al_log2, size, 0x2)])
    thresholds = list(OFF)
    thresholds[reject_class(al_log2, size)] = threshold
    result = run(desc, values, thresholds)
    (info,) = result.decode_info
    assert info.tested and info.rejected and info.reject_node == node and info.soft_sum == total
    for record in result.records:
        assert (record.outcome, record.rejected, record.metric, record.confidence) == (
            FAIL, 1, min(65535, trace[node]), 0)
        assert not np.any(record.payload if record.payload is not None else 0)
        assert (record.rnti_index, record.rnti_value, record.multiple_match) == (0, 0, 0)
        assert (record.two_path, record.escalated, record.osd, record.osd_skipped) == (0, 0, 0, 0)
    assert result.status.rejections == 1
    if where == "first":
        assert node == 0
    if where == "last":
        assert node == info.nodes - 1


def test_rejection_at_the_last_node_overrides_a_pass():
    # AL2 with 60 bits ends with an SPC node of 32, whose splits can raise the offset
    for seed in range(300):
        values, payload = with_dci(noise(seed), 0, 1, 60, RNTIS[0], seed, 0.0)
        desc = job([(0, 1, 60, 0x1)])
        plain = run(desc, values, OFF)
        entry = desc.candidates[0]
        code, channel, total = channel_of(entry, values)
        (_, _, early, nodes), trace = reference(code, channel, 0x1)
        if plain.records[0].outcome != PASS or trace[-1] <= trace[-2]:
            continue
        threshold = threshold_for(trace[-1] - 1, total)
        if threshold is None:
            continue
        result = run(desc, values, [threshold] * REJECT_CLASSES)
        record = result.records[0]
        assert result.decode_info[0].reject_node == len(nodes) - 1
        assert (record.outcome, record.rejected, record.metric) == (FAIL, 1, trace[-1])
        assert record.payload is None and record.rnti_value == 0
        return
    pytest.fail("no DCI passes with an offset that grows at the last node end")


def test_rejected_and_dead_at_the_same_node_end_is_rejected():
    for seed in range(300):
        values = noise(seed)
        desc = job([(0, 1, 40, 0x7)])
        code, channel, total = channel_of(desc.candidates[0], values)
        (_, _, early, nodes), trace = reference(code, channel, 0x7)
        plain = decode(code, channel, RNTIS, 0x7)
        dead_at = len(trace) - 1
        if not early or dead_at not in rising_nodes(trace):
            continue
        threshold = threshold_for(trace[dead_at] - 1, total)
        if threshold is None:
            continue
        assert plain.early_end and plain.reject_node == -1
        result = run(desc, values, [threshold] * REJECT_CLASSES)
        info = result.decode_info[0]
        assert info.reject_node == dead_at and info.eight_path.early_end
        assert result.records[0].rejected == 1 and result.records[0].metric == trace[dead_at]
        assert result.status.rejections == 1

        # a limit at the offset there leaves the plain early end
        loose = threshold_for(trace[dead_at], total)
        if loose is not None:
            kept = run(desc, values, [loose] * REJECT_CLASSES)
            assert kept.decode_info[0].reject_node == -1
            assert kept.records[0].to_bytes() == run(job([(0, 1, 40, 0x7)], early_reject=0),
                                                     values, ZERO).records[0].to_bytes()
        return
    pytest.fail("no noise decode dies where its offset grows")


# THRESHOLDS AND S
def test_threshold_all_ones_never_rejects():
    entries = [(0, 0, 24, 0x1), (2, 1, 40, 0x3), (4, 2, 60, 0x7), (8, 3, 100, 0x1)]
    values = np.full(16 * CCE_VALUES, -32)
    values[::3] = 31
    plain = run(job(entries, early_reject=0), values, OFF)
    result = run(job(entries), values, OFF)
    assert all(info.tested and not info.rejected for info in result.decode_info)
    assert max(info.eight_path.offset for info in result.decode_info) > 1000
    assert [r.to_bytes() for r in result.records] == [r.to_bytes() for r in plain.records]
    assert result.status.rejections == 0


def test_threshold_0_rejects_any_offset_and_keeps_a_clean_codeword():
    entries = [(0, 0, 24, 0x1), (1, 0, 24, 0x2), (4, 2, 60, 0x7)]
    values, payload = with_dci(noise(3), 0, 0, 24, RNTIS[0], 3, 30.0)
    result = run(job(entries), values, ZERO)
    clean, noisy, large = result.decode_info
    assert clean.eight_path.offset == 0 and not clean.rejected
    assert result.records[0].outcome == PASS and result.records[0].rejected == 0
    for info in (noisy, large):
        trace = reference(info.code, info.channel, entries[info.members[0]][3])[1]
        assert info.reject_node == rising_nodes(trace)[0]
    assert result.status.rejections == 2


def test_soft_sum_0_is_never_rejected():
    entries = [(0, 0, 24, 0x1), (2, 1, 40, 0x3), (4, 2, 60, 0x7)]
    values = noise(4)
    values[: 8 * CCE_VALUES] = 0
    result = run(job(entries), values, ZERO)
    for info in result.decode_info:
        assert info.soft_sum == 0 and info.eight_path.offset == 0 and not info.rejected
    assert all(r.outcome == FAIL and not r.rejected for r in result.records)


def test_each_class_takes_its_own_threshold():
    entries = [(0, 0, 24, 0x1), (1, 0, 60, 0x1), (2, 1, 24, 0x1), (4, 1, 60, 0x1)]
    values = noise(5)
    for low in range(4):
        classes = [reject_class(e[1], e[2]) for e in entries]
        thresholds = list(OFF)
        thresholds[classes[low]] = 0
        result = run(job(entries), values, thresholds)
        assert [info.rejected for info in result.decode_info] == [k == low for k in range(4)]


# TWO PATHS AND ESCALATIONS
def test_two_path_decodes_are_never_tested():
    entries = [(i, 0, 24, 0x3) for i in range(4)]
    values, _ = with_dci(noise(6), 1, 0, 24, RNTIS[0], 6, 6.0)
    desc = job(entries, adaptive=1)
    result = run(desc, values, ZERO, esc_thresholds=[0] * 10)
    for info in result.decode_info:
        assert not info.escalated and info.eight_path is None and not info.tested
        assert info.two_path.reject_node == -1
    assert all(r.two_path == 1 and r.rejected == 0 for r in result.records)
    assert result.status.rejections == 0

    # the same lanes with a positive offset stay untested at two paths
    assert any(info.two_path.offset > 0 for info in result.decode_info)


def test_rejected_escalation_carries_both_flags():
    entries = [(i, 0, 24, 0x3) for i in range(4)] + [(4, 0, 24, 0x1)]
    values = noise(7)
    result = run(job(entries, adaptive=1), values, ZERO, esc_thresholds=ALWAYS)
    assert all(info.escalated and info.tested for info in result.decode_info)
    rejected = [info for info in result.decode_info if info.rejected]
    assert rejected
    for info in rejected:
        for record in info.list_records:
            assert (record.outcome, record.escalated, record.rejected, record.two_path) == (FAIL, 1, 1, 0)
    assert result.status.escalations == 5 and result.status.rejections == len(rejected)

    # the escalation uses the S of its lane's own values
    for info in result.decode_info:
        entry = job(entries).candidates[info.members[0]]
        assert info.soft_sum == soft_sum(candidate_values(values, entry))


# MERGED MEMBERS
def test_merged_members_share_one_rejection():
    entries = [(2, 1, 40, 0x1), (2, 1, 40, 0x6), (4, 1, 40, 0x2)]
    values = noise(8)
    result = run(job(entries), values, ZERO)
    merged, alone = result.decode_info
    assert merged.members == [0, 1] and merged.rejected and alone.rejected
    assert result.records[0].to_bytes() == result.records[1].to_bytes()
    assert result.records[0].metric == min(65535, merged.eight_path.offset)
    assert result.status.rejections == 2


# JOBS WITHOUT THE BIT
def independent_records(desc, values):
    """Records of a plain job from the eight-path decode alone, with no rejection code path."""
    records = []
    for entry in desc.candidates[: desc.num_cand]:
        union = 0
        for other in desc.candidates[: desc.num_cand]:
            if (other.first_cce, other.al_log2, other.dci_size) == (entry.first_cce, entry.al_log2,
                                                                     entry.dci_size):
                union |= other.rnti_mask
        code, channel, _ = channel_of(entry, values)
        result = decode(code, channel, RNTIS, union)
        record = select_member(result, entry.rnti_mask, RNTIS, entry.dci_size)
        records.append(replace(record, dci_size=entry.dci_size, al_log2=entry.al_log2))
    return records


@pytest.mark.parametrize("seed", range(3))
def test_job_without_the_bit_is_unchanged(seed):
    rng = named_rng("reject", "plain", seed)
    entries = [(int(rng.integers(0, 16 - (1 << al))), int(al), int(rng.choice([12, 24, 40, 60])),
                int(rng.integers(1, 8))) for al in rng.integers(0, 4, 10)]
    values, _ = with_dci(noise(seed + 20), entries[0][0], entries[0][1], entries[0][2], RNTIS[0],
                         seed, 4.0)
    desc = job(entries, early_reject=0)
    plain = run(desc, values, ZERO)
    assert [r.to_bytes() for r in plain.records] == [r.to_bytes() for r in independent_records(desc, values)]
    assert plain.status.rejections == 0
    assert not any(info.tested or info.rejected for info in plain.decode_info)
    assert all(r.rejected == 0 for r in plain.records)

    # the bit with the test off gives the same records
    off = run(job(entries), values, OFF)
    assert [r.to_bytes() for r in off.records] == [r.to_bytes() for r in plain.records]
    assert off.status.to_bytes() == plain.status.to_bytes()


def test_adaptive_job_without_the_bit_ignores_the_thresholds():
    entries = [(i, 0, 24, 0x3) for i in range(6)]
    values = noise(9)
    desc = job(entries, early_reject=0, adaptive=1)
    at_zero = run(desc, values, ZERO, esc_thresholds=ALWAYS)
    at_off = run(desc, values, OFF, esc_thresholds=ALWAYS)
    assert [r.to_bytes() for r in at_zero.records] == [r.to_bytes() for r in at_off.records]
    assert at_zero.status.rejections == 0 and at_zero.status.escalations == 6


# OSD
def test_rejected_decode_stays_eligible_and_its_osd_records_keep_the_flag():
    # A DCI at 4 dB ends its list decode with a positive offset, so threshold 0 rejects it, and
    # OSD then recovers it.
    entries = [(0, 0, 40, 0x3), (1, 0, 40, 0x1)]
    values, payload = with_dci(noise(10), 0, 0, 40, RNTIS[1], 10, 4.0)
    desc = job(entries, osd_enable=1, osd_rnti_mask=0x3)
    result = run(desc, values, ZERO)
    assert all(info.rejected and info.eligible for info in result.decode_info)
    assert result.status.osd_attempts == 2 and result.status.rejections == 2
    assert all(r.rejected == 1 for r in result.records)
    recovered = result.records[0]
    assert (recovered.outcome, recovered.osd, recovered.rejected) == (PASS, 1, 1)
    assert recovered.rnti_index == 1 and np.array_equal(recovered.payload, payload)

    # skipped at budget 0, with the flag kept beside osd_skipped
    desc.cycle_budget = 0
    skipped = run(desc, values, ZERO)
    assert skipped.status.osd_attempts == 0 and not skipped.alternatives
    assert all((r.outcome, r.rejected, r.osd_skipped) == (FAIL, 1, 1) for r in skipped.records)


def test_rejected_record_rule():
    class Result:
        offset = 70000
    record = rejected_record(Result())
    assert (record.outcome, record.rejected, record.metric, record.confidence) == (FAIL, 1, 65535, 0)
    Result.offset = 17
    assert rejected_record(Result()).metric == 17


# SECOND ADMISSION CHECK
def test_budget_exactness_rules():
    # Which attempts fit depends on timing, except at budget 0, at a budget that fits every
    # attempt, and for an attempt whose cost and reserve alone exceed the budget.
    entries = [(0, 0, 40, 0x3), (2, 1, 56, 0x1)]
    values = noise(11)
    desc = job(entries, early_reject=0, osd_enable=1, osd_rnti_mask=0x3)
    costs = [attempt_cost(desc, build_code(e[2], e[1]).n_size, [e[3]], [Record(outcome=FAIL)])
             for e in entries]
    assert costs == [256 + 256 + 2 * (128 + 64) + 512, 256 + 512 + (256 + 64) + 512]

    desc.cycle_budget = 0
    zero = run(desc, values, OFF)
    assert zero.status.osd_attempts == 0 and not zero.alternatives and not zero.loose
    desc.cycle_budget = SURE_OSD_BUDGET
    sure = run(desc, values, OFF)
    assert sure.status.osd_attempts == 2 and not sure.alternatives and not sure.loose
    desc.cycle_budget = min(costs) - 1
    over = run(desc, values, OFF)
    assert over.status.osd_attempts == 0 and not over.alternatives
    assert all(r.osd_skipped for r in over.records)

    # between the two costs the cheaper attempt may or may not run, the other never does
    desc.cycle_budget = max(costs) - 1
    between = run(desc, values, OFF)
    cheap = costs.index(min(costs))
    assert set(between.alternatives) == {cheap} and between.loose
    assert between.records[1 - cheap].osd_skipped == 1
    assert between.alternatives[cheap][0].osd_skipped == 1

    # a budget that the scenario bounds is exact from its bound up
    sure = run(desc, values, OFF, sure_budget=max(costs) - 1)
    assert not sure.alternatives and sure.status.osd_attempts == 1

    # time the budget surely spent counts at both checks
    desc.cycle_budget = max(costs) + 100
    late = run(desc, values, OFF, elapsed_floor=101)
    assert set(late.alternatives) == {cheap}


# ABORTS
def test_aborts_count_only_the_rejections_that_ended():
    entries = [(i, 0, 24, 0x1) for i in range(4)]
    values = noise(12)
    desc = job(entries)
    outcomes = abort_outcomes(desc, values, 16, 0, 0, ACCEPT, reject_thresholds=ZERO)
    rejected = [info.final_place for info in outcomes[0].decode_info if info.rejected]
    assert rejected
    for k, result in outcomes.items():
        assert result.status.completion == COMPLETION_ABORTED
        assert result.status.rejections == sum(1 for place in rejected if place < k)


# STATUS, COUNTER AND REGISTERS
def test_layout_of_the_new_fields():
    desc = job([(0, 0, 24, 1)])
    image = desc.to_bytes()
    assert (int.from_bytes(image[4:8], "little") >> 11) & 1 == 1
    assert Descriptor.from_bytes(image).early_reject == 1
    assert Descriptor.from_bytes(job([(0, 0, 24, 1)], early_reject=0).to_bytes()).early_reject == 0

    record = Record(outcome=FAIL, rejected=1, escalated=1, osd_skipped=1, metric=0x1234, dci_size=24)
    image = record.to_bytes()
    assert int.from_bytes(image[20:24], "little") == (1 << 13) | (1 << 12) | (1 << 7)
    back = Record.from_bytes(image)
    assert (back.rejected, back.escalated, back.osd_skipped) == (1, 1, 1)

    status = Status(ring_index=0x1234, escalations=0x5A, rejections=0xA5)
    assert int.from_bytes(status.to_bytes()[16:20], "little") == 0xA55A1234
    assert Status.from_bytes(status.to_bytes()).rejections == 0xA5


def test_rejections_count_once_per_job_end():
    status = Status(num_cand=4, rejections=3)
    assert job_counts(status, True)["rejections"] == 3
    assert job_counts(Status(completion=COMPLETION_MALFORMED, rejections=3), False)["rejections"] == 0
    assert job_counts(Status(completion=COMPLETION_ABORTED, rejections=2), True)["rejections"] == 2
    assert COUNTERS["rejections"] == REG_CNT_REJECTIONS == 0x060


def test_threshold_registers():
    block = Block({"register_setup": 0}, {}, [], []).run()
    assert [block.read_reg(offset) for offset in REJECT_THRESHOLD_REGS] == \
        list(REJECT_THRESHOLD_RESET_VALUES)
    assert REJECT_THRESHOLD_REGS == [0x140 + 4 * r for r in range(20)]
    assert REJECT_THRESHOLD_REGS[0] not in block.register_offsets()
    block.write_reg(reg_reject_threshold(7), 0x1234_5678)
    assert block.read_reg(0x15C) == 0x1234_5678 and block.reject_threshold[7] == 0x1234_5678
    block.write_reg(reg_reject_threshold(19), 0xFFFF_FFFF)
    assert block.read_reg(0x18C) == 0xFFFF_FFFF
    assert block.read_reg(0x190 - 0x50 - 4) == 0 and block.read_reg(0x060) == 0
    assert set(REJECT_THRESHOLD_REGS) <= set(block.register_offsets())


def test_reset_table_matches_the_package():
    root = os.path.join(os.path.dirname(__file__), "..", "..", "..")
    text = open(os.path.join(root, "rtl", "rwb_pkg.sv")).read()
    table = text[text.index("RejectThresholdReset ="):]
    table = table[: table.index("};")]
    number = r"16'([hd])([0-9A-Fa-f_]+)"
    rows = re.findall(r"(\d+)\s*:\s*'\{\s*slope\s*:\s*" + number + r"\s*,\s*base\s*:\s*" + number, table)
    values = {int(r): (int(b.replace("_", ""), 16 if bk == "h" else 10),
                       int(s.replace("_", ""), 16 if sk == "h" else 10))
              for r, sk, s, bk, b in rows}
    assert sorted(values) == list(range(REJECT_CLASSES))
    assert [values[r] for r in range(REJECT_CLASSES)] == list(REJECT_THRESHOLD_RESET)


def test_block_takes_the_threshold_at_each_job_and_counts():
    # The same job twice, posted one after the other, with every threshold written to 0 between
    # the two, so that only the second job rejects.
    s = Scenario("reject_between", 1)
    entries = [(0, 0, 24, 0x1), (2, 1, 40, 0x3), (4, 2, 60, 0x7)]
    occasion = s.occasion(8, -2.0, "job")
    for number in range(2):
        s.place(s.descriptor(8, entries, RNTIS, early_reject=1))
        s.add_occasion(occasion, f"job{number}")
    s.setup["tail"] = 0
    s.events += [("tail", 1), ("wait_head", 1)]
    s.events += [("write_reg", reg_reject_threshold(r), 0) for r in range(REJECT_CLASSES)]
    s.events += [("tail", 2), ("wait_head", 2)]
    block = s.run_model()
    before, after = (entry.status.rejections for entry in block.log)
    assert before == 0 and after == 3
    assert all(node == -1 for node, _ in block.log[0].rejections.values())
    assert all(node >= 0 for node, _ in block.log[1].rejections.values())
    assert all(r.rejected for r in block.log[1].records)
    assert block.read_reg(COUNTERS["rejections"]) == 3


def test_a_threshold_write_with_a_job_posted_is_refused():
    s = Scenario("reject_during", 1)
    s.place(s.descriptor(8, [(0, 0, 24, 0x1)], RNTIS, early_reject=1))
    s.add_occasion(s.occasion(8, -2.0, "job"), "job")
    s.setup["tail"] = 0
    s.events += [("tail", 1), ("write_reg", reg_reject_threshold(0), 0), ("wait_head", 1)]
    with pytest.raises(ScenarioError):
        s.run_model()


# VECTOR FOLDER
def test_rejections_file(tmp_path):
    s = Scenario("reject_file", 1)
    entries = [(0, 0, 24, 0x1), (0, 0, 24, 0x2), (2, 1, 40, 0x3)]
    desc = s.descriptor(8, entries, RNTIS, early_reject=1)
    occasion = s.occasion(8, -2.0, "job0")
    s.place(desc)
    s.add_occasion(occasion, "job0")
    s.setup["tail"] = 1
    s.setup["reject_threshold"] = 0
    s.check_budget_end(0)
    setup, memory, beats, events, lines, regs = s.build()
    rows = s.rejections()
    info = s.model.log[0].rejections
    assert [(index, cand) for index, cand, _, _ in rows] == [(0, 0), (0, 1), (0, 2)]
    assert all(node == info[cand][0] >= 0 for _, cand, node, _ in rows)
    assert {offset for offset, _, _ in regs} >= set(REJECT_THRESHOLD_REGS) | {0x060}
    write_folder(tmp_path, setup, memory, beats, events, lines, regs, s.summary(), s.decodes(), rows)
    text = (tmp_path / "rejections.txt").read_text().split("\n")
    assert text[0] == f"0 0 {rows[0][2]} {rows[0][3]}"
    setup_back = read_folder(tmp_path)[0]
    assert setup_back["budget_check"] == 1 and setup_back["reject_threshold"] == 0
    assert "rejected at node" in s.summary()
