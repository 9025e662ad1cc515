import os

import numpy as np
import pytest

from rwb_model.block import Beat, Block, ScenarioError, record_bursts
from rwb_model.job import candidate_checks, header_fault
from rwb_model.layout import (FLAG_OVERRUN, FLAG_SYNC, FLAG_TIMEOUT, FLAG_UNDERRUN, FLAG_WRITE_ERROR, INVALID,
                              PASS, UNDERRUN, CandidateEntry, Descriptor, Record, Status)
from rwb_model.scenario import DEFAULT_SETUP, RESULT_BASE, STATUS_BASE, Scenario
from rwb_model.scenarios import SCENARIOS
from rwb_model.vectors import CUT, read_folder, write_folder

RING = 0x10000
RESULT = 0x20000
STATUS = 0x30000


def descriptor(num_cce=2, entries=((0, 0, 40, 1),), **fields):
    desc = Descriptor(job_tag=0x55AA, num_cce=num_cce, num_rnti=1, result_addr=RESULT, status_addr=STATUS)
    desc.candidates = [CandidateEntry(*e) for e in entries]
    desc.num_cand = len(desc.candidates)
    desc.rnti[0] = 0x1234
    for key, value in fields.items():
        setattr(desc, key, value)
    return desc


def occasion_beats(num_cce, first=1, last=1):
    count = -(-108 * num_cce // 16)
    beats = [Beat(0, 0, bytes(16)) for _ in range(count)]
    beats[0].tuser = first
    beats[-1].tlast = last
    return beats


def run(descs, beats, events=(), timeout=0, tail=None):
    memory = {}
    for slot, desc in enumerate(descs):
        image = desc.to_bytes()
        for offset in range(0, 256, 16):
            memory[RING + 256 * slot + offset] = image[offset: offset + 16]
    tail = len(descs) if tail is None else tail
    setup = dict(ring_base=RING, ring_size=4, stream_timeout=timeout, tail=tail)
    return Block(setup, memory, beats, list(events)).run()


def status_of(block, index=0):
    return block.log[index].status


def test_record_packing():
    record = Record(outcome=PASS, payload=np.array([1, 0, 1] + [0] * 28 + [1], dtype=np.uint8),
                    multiple_match=1, rnti_index=5, rnti_value=0xBEEF, metric=0x1234,
                    confidence=0xABC, kept_index=0x2A, check_code=0x13, dci_size=32, al_log2=4)
    image = record.to_bytes()
    words = [int.from_bytes(image[4 * i: 4 * i + 4], "little") for i in range(8)]
    assert words[0] == 0x80000005
    assert words[5] == 0xBEEF0541
    assert words[6] == 0x0ABC1234
    assert words[7] == 0x0420132A
    again = Record.from_bytes(image)
    assert again.rnti_value == 0xBEEF and again.confidence == 0xABC and list(again.payload[:3]) == [1, 0, 1]


def test_status_and_descriptor_packing():
    status = Status(job_tag=0xCAFE, completion=1, flags=FLAG_SYNC | FLAG_OVERRUN, check_code=0x15,
                    check_index=7, num_cand=48, cces_arrived=128, passes=3, ring_index=0x1FF)
    words = [int.from_bytes(status.to_bytes()[4 * i: 4 * i + 4], "little") for i in range(8)]
    assert words[:5] == [0x0C01CAFE, 0x80300715, 3, 0, 0x1FF] and words[5:] == [0, 0, 0]
    desc = descriptor(num_cce=128, entries=((127, 0, 140, 0x80),), num_rnti=8, osd_enable=1,
                      osd_rnti_mask=0x81, result_addr=0xFF_1234_5678_9AE0)
    desc.rnti = list(range(0x1000, 0x1008))
    again = Descriptor.from_bytes(desc.to_bytes())
    assert again.result_addr == desc.result_addr and again.rnti == desc.rnti
    assert again.candidates[0] == CandidateEntry(127, 0, 140, 0x80)
    image = desc.to_bytes()
    assert int.from_bytes(image[:4], 'little') == 0x018055AA
    assert int.from_bytes(image[4:8], 'little') == 0x00810108
    assert int.from_bytes(image[64:68], "little") == 0x808C007F


def test_header_checks_in_order():
    assert header_fault(descriptor()) == 0
    assert header_fault(descriptor(num_cand=0)) == 1
    assert header_fault(descriptor(num_cand=49, num_rnti=0)) == 1
    assert header_fault(descriptor(num_rnti=9, num_cce=0)) == 2
    assert header_fault(descriptor(num_cce=129)) == 3
    assert header_fault(descriptor(result_addr=RESULT + 8)) == 4


def test_candidate_checks():
    entries = [(0, 5, 200, 0), (0, 0, 0, 1), (1, 1, 40, 1), (0, 0, 40, 2), (0, 0, 85, 1),
               (0, 0, 84, 1), (0, 1, 10, 1), (0, 1, 20, 1), (0, 1, 30, 1), (0, 0, 40, 1), (0, 0, 84, 1)]
    desc = descriptor(num_cce=2, entries=entries)
    assert candidate_checks(desc) == [0x10, 0x11, 0x12, 0x13, 0x14, 0, 0, 0, 0, 0x15, 0]


def test_beats_before_first_tuser_after_reset_set_no_flag():
    beats = [Beat(0, 0, bytes(16))] + occasion_beats(2) + occasion_beats(2)
    block = run([descriptor(), descriptor()], beats)
    assert status_of(block, 0).flags == 0 and status_of(block, 0).cces_arrived == 2
    assert status_of(block, 1).flags == 0


def test_stray_beat_between_occasions_is_sync():
    beats = occasion_beats(2) + [Beat(0, 1, bytes(16))] + occasion_beats(2)
    block = run([descriptor(), descriptor()], beats)
    assert status_of(block, 0).flags == 0 and status_of(block, 1).flags == FLAG_SYNC


def test_early_tlast():
    first = occasion_beats(2)[:8]
    first[-1].tlast = 1
    block = run([descriptor(entries=((0, 0, 40, 1), (1, 0, 40, 1))), descriptor()],
                first + occasion_beats(2))
    status = status_of(block)
    assert status.flags == FLAG_UNDERRUN and status.cces_arrived == 1
    assert [r.outcome for r in block.log[0].records][1] == UNDERRUN
    assert status_of(block, 1).flags == 0


def test_tuser_mid_occasion():
    block = run([descriptor(), descriptor()], occasion_beats(2)[:5] + occasion_beats(2))
    assert status_of(block).flags == FLAG_UNDERRUN | FLAG_SYNC and status_of(block).cces_arrived == 0
    assert status_of(block, 1).flags == 0 and status_of(block, 1).cces_arrived == 2


def test_missing_tlast():
    extra = [Beat(0, 0, bytes(16)), Beat(0, 1, bytes(16))]
    block = run([descriptor(), descriptor()], occasion_beats(2, last=0) + extra + occasion_beats(2))
    assert status_of(block).flags == FLAG_OVERRUN and status_of(block, 1).flags == 0
    block = run([descriptor(), descriptor()], occasion_beats(2, last=0) + occasion_beats(2))
    assert status_of(block).flags == FLAG_OVERRUN and status_of(block, 1).flags == 0


def test_timeout_only_after_first_beat():
    late = occasion_beats(2)
    late[0].gap_before = 50000
    stalled = occasion_beats(2)
    stalled[6].gap_before = 5000
    block = run([descriptor(), descriptor(), descriptor()], late + stalled + stalled[3:] + occasion_beats(2),
                timeout=1000)
    assert status_of(block, 0).flags == 0
    assert status_of(block, 1).flags == FLAG_UNDERRUN | FLAG_TIMEOUT
    assert status_of(block, 1).cces_arrived == 0
    assert status_of(block, 2).flags == 0


def test_gap_near_timeout_is_refused():
    beats = occasion_beats(2)
    beats[3].gap_before = 1000
    with pytest.raises(ScenarioError):
        run([descriptor()], beats, timeout=1000)


def test_malformed_drops_its_occasion_without_flags():
    beats = [Beat(0, 0, bytes(16))] + occasion_beats(5) + occasion_beats(2)
    block = run([descriptor(num_rnti=0), descriptor()], beats)
    status = status_of(block)
    assert status.completion == 1 and status.check_code == 2 and status.flags == 0
    assert block.log[0].records == [] and status_of(block, 1).flags == 0
    assert block.read_reg(0x04C) == 1 and block.read_reg(0x024) == 0x9


def test_reset_drops_to_next_tuser():
    beats = occasion_beats(2) + occasion_beats(2)
    block = run([descriptor()], beats, events=[("wait_beats", 5), ("reset",)])
    assert [entry.outcome for entry in block.log] == ["RESET", "OK"]
    assert status_of(block, 1).flags == 0 and block.read_reg(0x040) == 1


# RESET IN WRITE-BACK
def writeback_jobs():
    cut = descriptor(entries=((0, 0, 40, 1), (1, 0, 40, 1)))
    fetched = descriptor(job_tag=0x0102, result_addr=RESULT + 0x100, status_addr=STATUS + 32)
    after = descriptor(job_tag=0x0201, result_addr=RESULT + 0x200, status_addr=STATUS + 64)
    image = after.to_bytes()
    rewrite = [("write_mem", RING + offset, image[offset: offset + 16]) for offset in range(0, 256, 16)]
    return cut, fetched, rewrite


def writeback_run(events, descs=None):
    cut, fetched, _ = writeback_jobs()
    beats = occasion_beats(2) + occasion_beats(2) + occasion_beats(2)
    return run(descs or [cut, fetched], beats, events=events, tail=0)


def test_reset_in_writeback_marks_the_cut_job_lines():
    _, _, rewrite = writeback_jobs()
    events = [("tail", 1), ("wait_writes", 1), ("tail", 2), ("wait_reads", 1), ("wait_answers", 1),
              ("reset",)] + rewrite + [("tail", 2)]
    block = writeback_run(events)
    assert [entry.outcome for entry in block.log] == ["CUT_IN_WRITEBACK", "RESET", "OK", "OK"]
    assert [status_of(block, i).job_tag for i in (2, 3)] == [0x0201, 0x0102]
    assert status_of(block, 2).flags == 0 and status_of(block, 2).cces_arrived == 2
    cut_lines = [RESULT + 16 * i for i in range(4)] + [STATUS, STATUS + 16]
    assert block.cut_lines == set(cut_lines)
    records = block.log[0].records
    assert block.memory[RESULT + 32] == records[1].to_bytes()[:16]
    assert block.memory[STATUS] == block.log[0].status.to_bytes()[:16]
    assert block.written[RESULT + 0x200] is not None and block.written[STATUS + 32] is not None
    assert block.read_reg(0x01C) == 2 and block.read_reg(0x040) == 2 and block.read_reg(0x044) == 2


def test_reset_in_writeback_scenario_marks_the_cut_job_lines():
    s = Scenario("reset_in_writeback", 1)
    SCENARIOS["reset_in_writeback"](s)
    _, _, _, events, lines, _ = s.build()
    cut = {line[0] for line in lines if line[3:] == (CUT,)}
    assert cut == {RESULT_BASE + 16 * i for i in range(48)} | {STATUS_BASE, STATUS_BASE + 16}
    assert len(lines) - len(cut) == 16
    assert events.index(("wait_answers", 1)) < events.index(("reset",))


@pytest.mark.parametrize("events", [
    [("tail", 1), ("wait_stream", 14), ("hold", "cut"), ("wait_cycles", 300), ("reset",)],
    [("tail", 1), ("wait_stream", 14), ("hold", "cut"), ("wait_writes", 1), ("wait_answers", 1),
     ("reset",)],
])
def test_cut_hold_marks_every_line_of_the_job(events):
    block, lines = decode_cut_run(events)
    assert [entry.outcome for entry in block.log] == ["OK", "RESET", "OK"]
    assert block.cut_lines == set(lines)
    assert block.memory[RESULT] == block.log[0].records[0].to_bytes()[:16]
    assert status_of(block, 2).job_tag == 0x0201 and block.read_reg(0x01C) == 1


def test_cut_hold_is_refused_for_an_abort():
    events = [("tail", 1), ("wait_stream", 14), ("hold", "cut"), ("write_reg", 0x004, 3)]
    with pytest.raises(ScenarioError):
        decode_cut_run(events)


@pytest.mark.parametrize("events", [
    [("tail", 2), ("wait_writes", 1), ("reset",)],
    [("tail", 1), ("wait_writes", 2), ("reset",)],
    [("tail", 1), ("wait_writes", 1), ("wait_answers", 2), ("reset",)],
    [("tail", 1), ("wait_answers", 1), ("reset",)],
    [("tail", 1), ("wait_writes", 1), ("tail", 2), ("reset",)],
    [("tail", 1), ("wait_writes", 1), ("wait_reads", 1), ("reset",)],
    [("tail", 1), ("wait_writes", 1), ("tail", 2), ("wait_reads", 2), ("reset",)],
    [("tail", 1), ("wait_writes", 1), ("wait_head", 1), ("reset",)],
    [("tail", 1), ("wait_writes", 1), ("wait_beats", 5), ("reset",)],
    [("tail", 1), ("wait_beats", 5), ("wait_writes", 1), ("reset",)],
    [("tail", 1), ("wait_writes", 1)],
    [("tail", 1), ("reset",)],
    [("wait_writes", 1), ("tail", 1), ("reset",)],
])
def test_reset_in_writeback_timing_dependent_runs_are_refused(events):
    with pytest.raises(ScenarioError):
        writeback_run(events)


# RESET IN DECODE
def decode_cut_run(events, gap=2000, descs=None):
    cut = descriptor(entries=((0, 0, 40, 1), (1, 0, 40, 1)))
    after = descriptor(job_tag=0x0201, result_addr=RESULT + 0x200, status_addr=STATUS + 64)
    image = after.to_bytes()
    rewrite = [("write_mem", RING + offset, image[offset: offset + 16]) for offset in range(0, 256, 16)]
    later = occasion_beats(2)
    later[0].gap_before = gap
    memory_areas = [RESULT + 16 * i for i in range(4)] + [STATUS, STATUS + 16]
    block = run(descs or [cut], occasion_beats(2) + later, events=list(events) + rewrite + [("tail", 1)],
                tail=0)
    return block, memory_areas


@pytest.mark.parametrize("delay, gap", [(500, 2000), (1500, 200)])
def test_reset_in_decode_writes_nothing(delay, gap):
    events = [("tail", 1), ("wait_stream", 14), ("wait_cycles", delay), ("hold", "final"), ("reset",)]
    block, lines = decode_cut_run(events, gap)
    assert [entry.outcome for entry in block.log] == ["CUT_BEFORE_WRITEBACK", "RESET", "OK"]
    assert status_of(block, 2).job_tag == 0x0201 and status_of(block, 2).flags == 0
    assert not any(line in block.memory or line in block.alternatives for line in lines)
    assert block.read_reg(0x01C) == 1 and block.read_reg(0x040) == 1


@pytest.mark.parametrize("events, gap", [
    ([("tail", 1), ("wait_stream", 10), ("hold", "final"), ("reset",)], 2000),
    ([("tail", 1), ("wait_stream", 28), ("hold", "final"), ("reset",)], 2000),
    ([("tail", 1), ("hold", "final"), ("reset",)], 2000),
    ([("tail", 1), ("wait_stream", 14), ("reset",)], 2000),
    ([("wait_stream", 14), ("hold", "final"), ("reset",)], 2000),
])
def test_reset_in_decode_timing_dependent_runs_are_refused(events, gap):
    with pytest.raises(ScenarioError):
        decode_cut_run(events, gap)


def test_reset_in_decode_needs_the_cut_job_alone():
    second = descriptor(job_tag=0x0102, result_addr=RESULT + 0x100, status_addr=STATUS + 32)
    events = [("tail", 2), ("wait_stream", 14), ("hold", "final"), ("reset",)]
    with pytest.raises(ScenarioError):
        decode_cut_run(events, descs=[descriptor(), second])


def test_record_bursts_split_at_the_last_record_and_4_kib():
    assert record_bursts(0x2000, 9) == [(0x2000, 16), (0x2100, 2)]
    assert record_bursts(0x2FC0, 10) == [(0x2FC0, 4), (0x3000, 16)]
    assert record_bursts(0x2000, 0) == []


def test_writeback_steps_round_trip(tmp_path):
    events = [("wait_writes", 2), ("wait_answers", 1), ("wait_reads", 1), ("reset",)]
    write_folder(tmp_path, DEFAULT_SETUP, {}, [], events, [], [])
    assert read_folder(tmp_path)[3] == events



def test_tail_uses_only_ring_size_bits():
    descs = [descriptor(job_tag=0x100 + slot, status_addr=STATUS + 32 * slot) for slot in range(2)]
    memory = {}
    for slot, desc in enumerate(descs):
        image = desc.to_bytes()
        for offset in range(0, 256, 16):
            memory[RING + 256 * slot + offset] = image[offset: offset + 16]
    setup = dict(ring_base=RING, ring_size=1, tail=0xFFFD)
    events = [("wait_head", 1), ("read_reg", 0x020, None),
              ("tail", 0x0007), ("read_reg", 0x01C, None),
              ("tail", 0x8001_2346), ("wait_head", 0), ("read_reg", 0x020, None),
              ("tail", 0x0005), ("wait_head", 1)]
    beats = occasion_beats(2) + occasion_beats(2) + occasion_beats(2)
    block = Block(setup, memory, beats, events).run()
    assert [(entry.ring_index, entry.status.job_tag) for entry in block.log] == [
        (0, 0x100), (1, 0x101), (0, 0x100)]
    assert block.events[1] == ("read_reg", 0x020, 0xFFFD)
    assert block.events[3] == ("read_reg", 0x01C, 1)
    assert block.events[6] == ("read_reg", 0x020, 0x2346)
    assert block.read_reg(0x01C) == 1 and block.read_reg(0x020) == 0x0005


def test_tail_equal_to_head_modulo_ring_is_empty():
    setup = dict(ring_base=RING, ring_size=2, tail=0x0004)
    block = Block(setup, {}, occasion_beats(2), []).run()
    assert block.log == [] and block.read_reg(0x020) == 4 and block.read_reg(0x01C) == 0


def abort_idle_beats():
    stray = [Beat(0, 0, bytes(16)), Beat(0, 1, bytes(16)), Beat(0, 0, bytes(16))]
    return occasion_beats(2) + stray + occasion_beats(2)


def test_abort_with_no_job_held_drops_to_tuser():
    second = descriptor(status_addr=STATUS + 32)
    events = [("tail", 1), ("wait_head", 1), ("write_reg", 0x004, 3), ("tail", 2)]
    block = run([descriptor(), second], abort_idle_beats(), events=events, tail=0)
    assert status_of(block, 0).flags == 0 and status_of(block, 1).flags == 0
    assert status_of(block, 1).cces_arrived == 2 and block.read_reg(0x004) == 1
    assert block.read_reg(0x050) == 0

    # same stream without the abort
    block = run([descriptor(), second], abort_idle_beats(), events=events[:2] + events[3:], tail=0)
    assert status_of(block, 1).flags == FLAG_SYNC


def test_abort_and_stop_with_descriptor_posted_while_disabled():
    second = descriptor(status_addr=STATUS + 32)
    events = [("tail", 1), ("wait_head", 1), ("write_reg", 0x004, 0), ("tail", 2),
              ("write_reg", 0x004, 2), ("read_reg", 0x004, None), ("write_reg", 0x004, 1)]
    block = run([descriptor(), second], abort_idle_beats(), events=events, tail=0)
    assert block.events[5] == ("read_reg", 0x004, 0)
    assert status_of(block, 1).flags == 0 and block.read_reg(0x01C) == 2


def test_abort_that_may_meet_a_job_is_refused():
    second = descriptor(status_addr=STATUS + 32)
    with pytest.raises(ScenarioError):
        run([descriptor(), second], abort_idle_beats(), events=[("write_reg", 0x004, 3)], tail=1)
    events = [("tail", 1), ("wait_head", 1), ("write_reg", 0x004, 0), ("tail", 2), ("write_reg", 0x004, 3)]
    with pytest.raises(ScenarioError):
        run([descriptor(), second], abort_idle_beats(), events=events, tail=0)
    events = [("tail", 2), ("wait_head", 1), ("write_reg", 0x004, 0), ("write_reg", 0x004, 2)]
    with pytest.raises(ScenarioError):
        run([descriptor(), second], abort_idle_beats(), events=events, tail=0)

def test_invalid_records_and_status():
    desc = descriptor(entries=((0, 0, 40, 1), (0, 0, 120, 1)))
    block = run([desc], occasion_beats(2))
    assert block.log[0].records[1].outcome == INVALID and block.log[0].records[1].check_code == 0x14
    assert status_of(block).check_code == 0x14 and status_of(block).check_index == 1


def test_osd_accept_registers():
    block = Block({"register_setup": 0}, {}, [], []).run()
    thresholds = [3776, 1344, 11264, 8576, 18048, 16128, 19136, 17344, 19456, 17792]
    assert [block.read_reg(0x080 + 4 * i) for i in range(20)] == \
        [value for threshold in thresholds for value in (threshold, 128)]
    assert block.read_reg(0x034) == 0 and block.read_reg(0x038) == 0 and block.read_reg(0x0D0) == 0
    block.write_reg(0x0A8, 0xFFFFFFFF)
    block.write_reg(0x0AC, 0xFFFFFFFF)
    assert block.read_reg(0x0A8) == 0xFFFF and block.read_reg(0x0AC) == 0xFFFFF
    assert block.osd_accept[5] == [0xFFFF, 0xFFFFF] and block.osd_accept[4] == [18048, 128]


def test_strobe_writes():
    block = Block({"register_setup": 0}, {}, [], []).run()
    block.write_reg(0x080, 0x1234A5C3, 0x1)
    block.write_reg(0x080, 0x12345678, 0x2)
    block.write_reg(0x02C, 0xAABBCCDD, 0xA)
    block.write_reg(0x004, 0x1, 0xE)
    assert block.read_reg(0x080) == 0x56C3 and block.read_reg(0x02C) == 0xCC00 and block.read_reg(0x004) == 0
    block.irq_status = 0xD
    block.write_reg(0x024, 0xF, 0x2)
    assert block.read_reg(0x024) == 0xD
    block.write_reg(0x027, 0x8)
    assert block.read_reg(0x024) == 0x5


def test_write_error_halts_after_the_status():
    events = [("write_error", RESULT), ("wait_head", 1), ("read_reg", 0x008, None),
              ("read_reg", 0x030, None), ("write_reg", 0x004, 1)]
    second = descriptor(result_addr=RESULT + 0x100, status_addr=STATUS + 32)
    block = run([descriptor(), second], occasion_beats(2) + occasion_beats(2),
                events=events)
    assert status_of(block).flags == FLAG_WRITE_ERROR and status_of(block, 1).flags == 0
    assert block.events[2] == ("read_reg", 0x008, 3) and block.events[3] == ("read_reg", 0x030, 3)
    assert block.read_reg(0x01C) == 2 and block.read_reg(0x040) == 2


def test_optional_setup_keys_round_trip(tmp_path):
    setup = dict(DEFAULT_SETUP, register_setup=0, abortable_jobs=0x7, aborted_jobs=0x5)
    write_folder(tmp_path, setup, {}, [], [("write_strb", 0x34, 0x1234, 0x2), ("wait_stream", 60),
                                           ("forbid_fetch",), ("allow_fetch",)], [], [])
    setup2, _, _, events, _, _ = read_folder(tmp_path)
    assert setup2 == setup
    assert events == [("write_strb", 0x34, 0x1234, 0x2), ("wait_stream", 60), ("forbid_fetch",), ("allow_fetch",)]
    with open(tmp_path / "setup.txt") as handle:
        assert "abortable_jobs 7\n" in handle.read()


def known_failing():
    """Seed-1 scenarios of the top-level known failing list, with their reasons."""
    path = os.path.join(os.path.dirname(__file__), "..", "..", "tests", "known_failing.txt")
    known = {}
    for line in open(path):
        fields = line.split(None, 2)
        if len(fields) == 3 and not line.startswith("#") and fields[1] == "1":
            known[fields[0]] = fields[2].strip()
    return known


KNOWN_FAILING = known_failing()


@pytest.mark.parametrize("name", [
    pytest.param(name, marks=pytest.mark.xfail(strict=True, reason=KNOWN_FAILING[name]))
    if name in KNOWN_FAILING else name
    for name in sorted(set(SCENARIOS) - {"random_jobs", "perf_job"})])
def test_scenario_builds(name):
    s = Scenario(name, 1)
    SCENARIOS[name](s)
    s.build()


@pytest.mark.parametrize("seed", [1, 2, 3, 4])
def test_random_jobs_build(seed):
    s = Scenario("random_jobs", seed)
    SCENARIOS["random_jobs"](s)
    s.build()


def test_folder_round_trip(tmp_path):
    s = Scenario("missing_tlast_extra", 3)
    SCENARIOS["missing_tlast_extra"](s)
    setup, memory, beats, events, lines, regs = s.build()
    write_folder(tmp_path, setup, memory, beats, events, lines, regs)
    setup2, memory2, beats2, events2, lines2, regs2 = read_folder(tmp_path)
    block = Block(setup2, memory2, beats2, events2).run()
    for addr, data, mask in lines2:
        got = block.memory.get(addr, bytes(16))
        assert all((a ^ b) & m == 0 for a, b, m in zip(got, data, mask))
    assert [(o, block.read_reg(o), m) for o, _, m in regs2] == regs2


# OCCASION NUMBERS
def numbered(number, num_cce=2, last=1):
    beats = occasion_beats(num_cce, last=last)
    beats[0].number = number
    for beat in beats[1:]:
        beat.number = 0xA5
    return beats


def test_occasion_number_ahead_ends_the_waiting_job():
    descs = [descriptor(occasion=7), descriptor(occasion=8), descriptor(occasion=9, num_rnti=0),
             descriptor(occasion=10)]
    block = run(descs, numbered(7) + numbered(10))
    assert status_of(block, 0).flags == 0
    assert status_of(block, 1).flags == FLAG_UNDERRUN and status_of(block, 1).cces_arrived == 0
    assert [r.outcome for r in block.log[1].records] == [UNDERRUN]
    assert status_of(block, 2).completion == 1 and status_of(block, 2).flags == 0
    assert status_of(block, 3).flags == 0 and status_of(block, 3).cces_arrived == 2


def test_occasion_number_behind_is_dropped_without_flags():
    stale = numbered(3, last=0)[:4]
    beats = numbered(4) + numbered(4) + stale + numbered(5) + numbered(134)[:1] + numbered(6)
    block = run([descriptor(occasion=n) for n in (4, 5, 6)], beats)
    assert [status_of(block, i).flags for i in range(3)] == [0, 0, 0]
    assert [status_of(block, i).cces_arrived for i in range(3)] == [2, 2, 2]


def test_occasion_numbers_wrap_and_split_at_128():
    block = run([descriptor(occasion=255), descriptor(occasion=0)], numbered(255) + numbered(0))
    assert [status_of(block, i).flags for i in range(2)] == [0, 0]
    block = run([descriptor(occasion=10), descriptor(occasion=137)], numbered(137))
    assert status_of(block, 0).flags == FLAG_UNDERRUN and status_of(block, 1).cces_arrived == 2
    block = run([descriptor(occasion=10)], numbered(138) + numbered(10))
    assert status_of(block, 0).flags == 0 and status_of(block, 0).cces_arrived == 2


def test_first_beat_after_a_timeout_is_compared():
    first = numbered(1)
    first[5].gap_before = 5000
    block = run([descriptor(occasion=1), descriptor(occasion=2)], first + numbered(1) + numbered(2),
                timeout=1000)
    assert status_of(block, 0).flags == FLAG_UNDERRUN | FLAG_TIMEOUT
    assert status_of(block, 1).flags == 0 and status_of(block, 1).cces_arrived == 2


def test_stream_file_carries_the_number(tmp_path):
    beats = numbered(0x5A)
    write_folder(tmp_path, DEFAULT_SETUP, {}, beats, [], [], [])
    with open(tmp_path / "stream.hex") as handle:
        assert handle.readline().startswith("b5 0 ")
    again = read_folder(tmp_path)[2]
    assert again[0].tuser == 1 and again[0].number == 0x5A and again[1].tuser == 0
