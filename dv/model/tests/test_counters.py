import pytest

from rwb_model.block import COUNTERS, WAITING_GAP, Beat, Block, ScenarioError, job_counts
from rwb_model.job import header_fault
from rwb_model.layout import (COMPLETION_ABORTED, COMPLETION_MALFORMED, COMPLETION_OK, FLAG_OVERRUN,
                              FLAG_SYNC, FLAG_TIMEOUT, FLAG_UNDERRUN, FLAG_WRITE_ERROR, CandidateEntry,
                              Descriptor, Status)
from rwb_model.scenario import Scenario
from rwb_model.scenarios import SCENARIOS
from rwb_model.vectors import read_folder, write_folder

RING = 0x10000
RESULT = 0x20000
STATUS = 0x30000
REG_RING_HEAD = 0x01C
REG_IRQ_STATUS = 0x024


def descriptor(slot, entries=((0, 0, 40, 1), (1, 0, 40, 1)), **fields):
    desc = Descriptor(job_tag=0x100 + slot, num_cce=2, num_rnti=1, result_addr=RESULT + 0x400 * slot,
                      status_addr=STATUS + 0x40 * slot)
    desc.candidates = [CandidateEntry(*e) for e in entries]
    desc.num_cand = len(desc.candidates)
    desc.rnti[0] = 0x1234
    for key, value in fields.items():
        setattr(desc, key, value)
    return desc


def occasion_beats(num_cce=2, last=1):
    count = -(-108 * num_cce // 16)
    beats = [Beat(0, 0, bytes(16)) for _ in range(count)]
    beats[0].tuser = 1
    beats[-1].tlast = last
    return beats


def run(descs, beats, events=(), tail=None):
    memory = {}
    for slot, desc in enumerate(descs):
        image = desc.to_bytes()
        for offset in range(0, 256, 16):
            memory[RING + 256 * slot + offset] = image[offset: offset + 16]
    tail = len(descs) if tail is None else tail
    setup = dict(ring_base=RING, ring_size=4, tail=tail)
    return Block(setup, memory, beats, list(events)).run()


def counters(block):
    return {name: block.read_reg(offset) for name, offset in COUNTERS.items()}


def summed(block):
    """Counts of every job in the log, from its status record and header alone."""
    total = dict.fromkeys(COUNTERS, 0)
    for entry in block.log:
        if entry.outcome == "RESET":
            total = dict.fromkeys(COUNTERS, 0)
        elif entry.status is not None and not entry.outcome.startswith("CUT"):
            for name, count in job_counts(entry.status, not header_fault(entry.descriptor)).items():
                total[name] += count
    return total


# WHAT A JOB ADDS
def test_accepted_job_adds_its_status_counts():
    status = Status(num_cand=12, passes=3, osd_attempts=2, osd_passes=1, duplicates=1)
    assert job_counts(status, True) == dict(jobs=1, records=12, passes=3, malformed=0, stream_errors=0,
                                            osd_attempts=2, osd_passes=1, escalations=0, rejections=0)


@pytest.mark.parametrize("flag", [FLAG_UNDERRUN, FLAG_TIMEOUT, FLAG_OVERRUN, FLAG_SYNC])
def test_each_stream_flag_counts_once(flag):
    status = Status(num_cand=4, flags=flag | FLAG_UNDERRUN)
    assert job_counts(status, True)["stream_errors"] == 1


def test_write_error_is_no_stream_error():
    status = Status(num_cand=4, flags=FLAG_WRITE_ERROR)
    assert job_counts(status, True)["stream_errors"] == 0


def test_malformed_job_counts_only_as_a_job_and_malformed():
    status = Status(completion=COMPLETION_MALFORMED, check_code=2, num_cand=0)
    assert job_counts(status, False) == dict(jobs=1, records=0, passes=0, malformed=1, stream_errors=0,
                                             osd_attempts=0, osd_passes=0, escalations=0, rejections=0)


def test_aborted_malformed_job_is_not_malformed():
    # fields that a header-failed job never fills are ignored all the same
    status = Status(completion=COMPLETION_ABORTED, check_code=2, num_cand=5, passes=1, osd_attempts=1,
                    osd_passes=1, flags=FLAG_SYNC)
    assert job_counts(status, False) == dict(jobs=1, records=0, passes=0, malformed=0, stream_errors=0,
                                             osd_attempts=0, osd_passes=0, escalations=0, rejections=0)


def test_aborted_job_adds_its_abandoned_attempt():
    status = Status(completion=COMPLETION_ABORTED, num_cand=4, passes=2, osd_attempts=1)
    counts = job_counts(status, True)
    assert (counts["records"], counts["passes"], counts["osd_attempts"], counts["osd_passes"]) == (4, 2, 1, 0)
    assert counts["malformed"] == 0


# COUNTERS OF A RUN
def test_counters_follow_the_status_records():
    descs = [descriptor(0), descriptor(1, num_rnti=9), descriptor(2), descriptor(3)]
    early_end = occasion_beats()[:5]
    early_end[-1].tlast = 1
    beats = occasion_beats() + occasion_beats()[:3] + early_end + occasion_beats()
    block = run(descs, beats, events=[("write_error", RESULT + 0x400 * 3)])
    statuses = [entry.status for entry in block.log]
    assert [s.completion for s in statuses] == [COMPLETION_OK, COMPLETION_MALFORMED, COMPLETION_OK,
                                                 COMPLETION_OK]
    assert statuses[2].flags == FLAG_UNDERRUN and statuses[3].flags == FLAG_WRITE_ERROR
    assert counters(block) == summed(block) == dict(jobs=4, records=6, passes=0, malformed=1,
                                                    stream_errors=1, osd_attempts=0, osd_passes=0, escalations=0, rejections=0)
    assert block.read_reg(REG_IRQ_STATUS) == 0xF


def test_counters_wrap_at_32_bits():
    block = run([descriptor(0)], occasion_beats(), tail=0)
    block.counters = dict.fromkeys(COUNTERS, 0xFFFFFFFF)
    block.write_reg(0x020, 1)
    block._run_until()
    assert counters(block)["jobs"] == 0 and counters(block)["records"] == 1


def test_reset_clears_every_counter_and_the_cut_job_adds_nothing():
    first, cut, after = descriptor(0), descriptor(1), descriptor(2)
    image = after.to_bytes()
    rewrite = [("write_mem", RING + offset, image[offset: offset + 16]) for offset in range(0, 256, 16)]
    events = ([("tail", 1), ("wait_head", 1), ("read_reg", COUNTERS["jobs"], None), ("tail", 2),
               ("wait_writes", 1), ("reset",), ("read_reg", COUNTERS["records"], None)]
              + rewrite + [("tail", 1)])
    block = run([first, cut], [beat for _ in range(3) for beat in occasion_beats()], events=events, tail=0)
    assert [entry.outcome for entry in block.log] == ["OK", "CUT_IN_WRITEBACK", "RESET", "OK"]
    assert block.events[2][2] == 1 and block.events[6][2] == 0
    assert counters(block) == summed(block) == dict(jobs=1, records=2, passes=0, malformed=0,
                                                    stream_errors=0, osd_attempts=0, osd_passes=0, escalations=0, rejections=0)


def waiting_run(desc, gap=WAITING_GAP):
    after = occasion_beats()
    after[0].gap_before = gap
    events = [("tail", 1), ("wait_head", 1), ("tail", 2), ("wait_stream", 14), ("hold", "waiting"),
              ("write_reg", 0x004, 3), ("read_at_status", None, 2, COUNTERS["malformed"], None),
              ("tail", 3)]
    return run([descriptor(0), desc, descriptor(2)], occasion_beats() + after, events=events, tail=0)


def test_aborted_malformed_job_waiting_for_its_occasion():
    block = waiting_run(descriptor(1, num_rnti=9))
    assert [entry.outcome for entry in block.log] == ["OK", "ABORTED", "OK"]
    status = block.log[1].status
    assert (status.completion, status.check_code, status.check_index, status.num_cand) == (
        COMPLETION_ABORTED, 2, 0xFF, 0)
    assert block.events[6] == ("read_at_status", 1, 2, COUNTERS["malformed"], 0)
    assert block.log[2].status.flags == 0 and block.log[2].status.cces_arrived == 2
    assert counters(block) == summed(block) == dict(jobs=3, records=4, passes=0, malformed=0,
                                                    stream_errors=0, osd_attempts=0, osd_passes=0, escalations=0, rejections=0)
    assert block.read_reg(REG_IRQ_STATUS) == 0x1


@pytest.mark.parametrize("desc, gap", [(descriptor(1), WAITING_GAP), (descriptor(1, num_rnti=9), 100)])
def test_waiting_hold_needs_a_bad_header_and_a_late_occasion(desc, gap):
    with pytest.raises(ScenarioError):
        waiting_run(desc, gap)


def test_abort_in_an_attempt_counts_the_abandoned_attempt():
    s = Scenario("abort_in_osd", 1)
    SCENARIOS["abort_in_osd"](s)
    model = s.run_model()
    aborted, after = model.log
    assert aborted.status.completion == COMPLETION_ABORTED and aborted.status.osd_attempts == 1
    assert counters(model) == summed(model)
    assert counters(model)["osd_attempts"] == 1 + after.status.osd_attempts
    assert counters(model)["osd_passes"] == after.status.osd_passes


def test_reset_in_an_attempt_leaves_counts_of_the_next_job_only():
    s = Scenario("reset_in_osd", 1)
    SCENARIOS["reset_in_osd"](s)
    model = s.run_model()
    assert [entry.outcome for entry in model.log] == ["CUT_BEFORE_WRITEBACK", "RESET", "OK"]
    assert counters(model) == job_counts(model.log[-1].status, True)


# READS PLACED AGAINST A JOB'S END
def placed_run(events, descs=None, beats=None):
    descs = descs or [descriptor(0), descriptor(1)]
    return run(descs, beats or occasion_beats() * len(descs), events=events, tail=0)


@pytest.mark.parametrize("cycle, head, jobs, irq", [(1, 1, 0, 0), (2, 1, 1, 1), (5, 1, 1, 1)])
def test_read_at_status_values_by_cycle(cycle, head, jobs, irq):
    for offset, value in ((REG_RING_HEAD, head), (COUNTERS["jobs"], jobs), (COUNTERS["records"], 2 * jobs),
                          (REG_IRQ_STATUS, irq)):
        block = placed_run([("tail", 1), ("read_at_status", None, cycle, offset, None)])
        assert block.events[1] == ("read_at_status", 0, cycle, offset, value)


def test_read_at_status_follows_an_abort_that_ended_the_job():
    s = Scenario("abort_in_osd", 1)
    SCENARIOS["abort_in_osd"](s)
    s.model_events.insert(s.model_events.index(("tail", 2)),
                          ("read_at_status", None, 2, COUNTERS["osd_attempts"], None))
    model = s.run_model()
    assert ("read_at_status", 0, 2, COUNTERS["osd_attempts"], 1) in model.events


def test_read_held_after_an_unseen_end_is_refused():
    s = Scenario("abort_in_osd", 1)
    SCENARIOS["abort_in_osd"](s)
    s.model_events.insert(s.model_events.index(("tail", 2)), ("read_held", None, COUNTERS["jobs"], None))
    with pytest.raises(ScenarioError):
        s.run_model()


def test_read_held_shows_the_counts_before_the_job():
    events = [("tail", 1), ("wait_head", 1), ("tail", 2), ("read_held", None, COUNTERS["records"], None),
              ("read_at_status", None, 1, COUNTERS["records"], None)]
    block = placed_run(events)
    assert block.events[3] == ("read_held", 1, COUNTERS["records"], 2)
    assert block.events[4] == ("read_at_status", 1, 1, COUNTERS["records"], 2)
    assert block.read_reg(COUNTERS["records"]) == 4


@pytest.mark.parametrize("events", [
    [("read_at_status", None, 1, COUNTERS["jobs"], None)],
    [("tail", 1), ("read_at_status", None, 0, COUNTERS["jobs"], None)],
    [("tail", 1), ("read_at_status", None, 2, 0x008, None)],
    [("tail", 1), ("read_at_status", None, 2, 0x030, None)],
    [("read_held", None, COUNTERS["jobs"], None)],
    [("tail", 1), ("wait_head", 1), ("read_held", None, COUNTERS["jobs"], None)],
])
def test_placed_reads_that_depend_on_timing_are_refused(events):
    with pytest.raises(ScenarioError):
        placed_run(events)


def test_read_at_status_refuses_a_job_that_halts():
    events = [("write_error", STATUS), ("tail", 1), ("read_at_status", None, 2, COUNTERS["jobs"], None)]
    with pytest.raises(ScenarioError):
        placed_run(events)


def test_placed_reads_round_trip(tmp_path):
    events = [("wait_responses", 2), ("read_at_status", 3, 2, 0x54, 0x1F), ("read_held", 5, 0x44, 0x20)]
    write_folder(tmp_path, dict(ring_base=0, ring_size=4, stream_timeout=0, irq_enable=0, tail=0,
                                mem_latency_min=1, mem_latency_max=1, ar_stall=0, aw_stall=0, w_stall=0,
                                b_stall=0, r_stall=0, stream_stall=0, watchdog=1000),
                 {}, [], events, [], [])
    assert read_folder(tmp_path)[3] == events
    with open(tmp_path / "events.txt") as handle:
        assert handle.read().splitlines()[1:] == ["read_at_status 3 2 54 1f", "read_held 5 44 20"]


@pytest.mark.parametrize("name", ["counter_timing", "counter_abort", "counter_reset"])
def test_counter_scenarios_place_every_read(name):
    s = Scenario(name, 1)
    SCENARIOS[name](s)
    _, _, _, events, _, _ = s.build()
    placed = [e for e in events if e[0] == "read_at_status"]
    assert all(None not in e for e in placed) and not any(e[0] == "hold" for e in events)
    if name != "counter_reset":
        assert {(e[2], e[3]) for e in placed} == {(cycle, offset) for cycle in (1, 2)
                                                  for offset in list(COUNTERS.values()) + [0x01C, 0x024]}
    assert counters(s.model) == summed(s.model)
