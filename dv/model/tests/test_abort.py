import numpy as np
import pytest

from rwb_model.block import ScenarioError
from rwb_model.duplicates import remove_duplicates
from rwb_model.job import decode_job, duplicates_of_other_forms
from rwb_model.osd import uniform_accept
from rwb_model.layout import (ABORTED, COMPLETION_ABORTED, COMPLETION_OK, FAIL, PASS, CandidateEntry,
                              Descriptor, Record)
from rwb_model.scenario import Scenario
from rwb_model.scenarios import SCENARIOS
from rwb_model.vectors import read_folder, write_folder

OPEN = 0xFFFF_FFFF


def osd_job(entries, rnti_count=8):
    desc = Descriptor(job_tag=0x1234, num_cce=8, num_rnti=rnti_count, osd_enable=1, dup_enable=1,
                      osd_rnti_mask=0xFF, cycle_budget=OPEN)
    desc.candidates = [CandidateEntry(*e) for e in entries]
    desc.num_cand = len(desc.candidates)
    desc.rnti = [0x100 + 7 * r for r in range(rnti_count)] + [0] * (8 - rnti_count)
    return desc


def noise(seed=1):
    return np.random.default_rng(seed).integers(-8, 8, 108 * 8)


# ABORT IN AN OSD ATTEMPT
def test_abort_in_attempt_keeps_final_records():
    desc = osd_job([(4, 1, 60, 0x01), (0, 2, 40, 0x0F)])
    values = noise()
    plain = decode_job(desc, values, 8, 0, 0, uniform_accept(1664, 128))
    aborted = decode_job(desc, values, 8, 0, 0, uniform_accept(1664, 128), abort_attempt=1)
    assert plain.records[1].outcome in (FAIL, PASS) and plain.status.osd_attempts == 1
    assert aborted.records[0].to_bytes() == plain.records[0].to_bytes()
    assert aborted.records[1].outcome == ABORTED
    assert aborted.records[1].payload is None and aborted.records[1].metric == 0
    assert (aborted.records[1].dci_size, aborted.records[1].al_log2) == (40, 2)
    status = aborted.status
    assert status.completion == COMPLETION_ABORTED
    assert (status.osd_attempts, status.osd_passes, status.passes) == (1, 0, 0)


def test_abort_in_attempt_needs_later_decodes_all_eligible():
    desc = osd_job([(0, 2, 40, 0x0F), (4, 1, 60, 0x01)])
    with pytest.raises(ScenarioError):
        decode_job(desc, noise(), 8, 0, 0, uniform_accept(1664, 128), abort_attempt=1)


def test_abort_in_attempt_aborts_queued_decodes_uncounted():
    desc = osd_job([(0, 2, 40, 0x0F), (4, 1, 24, 0x03)])
    plain = decode_job(desc, noise(3), 8, 0, 0, uniform_accept(1664, 128))
    aborted = decode_job(desc, noise(3), 8, 0, 0, uniform_accept(1664, 128), abort_attempt=1)
    assert plain.status.osd_attempts == 2
    assert [r.outcome for r in aborted.records] == [ABORTED, ABORTED]
    assert aborted.status.osd_attempts == 1


def test_abort_in_attempt_needs_a_sure_budget():
    desc = osd_job([(4, 1, 60, 0x01), (0, 2, 40, 0x0F)])
    desc.cycle_budget = 12000
    with pytest.raises(ScenarioError):
        decode_job(desc, noise(), 8, 0, 0, uniform_accept(1664, 128), abort_attempt=1)


def test_abort_after_the_last_outcome_changes_only_completion():
    desc = osd_job([(4, 1, 60, 0x01), (0, 2, 40, 0x0F)])
    plain = decode_job(desc, noise(2), 8, 0, 0, uniform_accept(1664, 128))
    late = decode_job(desc, noise(2), 8, 0, 0, uniform_accept(1664, 128), abort_attempt=0)
    assert [r.to_bytes() for r in late.records] == [r.to_bytes() for r in plain.records]
    assert plain.status.completion == COMPLETION_OK
    late.status.completion = COMPLETION_OK
    assert late.status.to_bytes() == plain.status.to_bytes()


def test_held_reset_writes_nothing_and_abort_writes_aborted():
    for name in ("abort_in_osd", "reset_in_osd"):
        s = Scenario(name, 1)
        SCENARIOS[name](s)
        model = s.run_model()
        first = model.log[0]
        assert first.outcome == ("ABORTED" if name == "abort_in_osd" else "CUT_BEFORE_WRITEBACK")
        if name == "reset_in_osd":
            assert first.descriptor.result_addr not in model.written
            assert first.descriptor.status_addr not in model.written
        else:
            assert [r.outcome for r in first.records] == [PASS, ABORTED, PASS, ABORTED]
        assert model.log[-1].outcome == "OK" and model.head == (2 if name == "abort_in_osd" else 1)


def test_hold_without_abort_or_reset_is_refused():
    s = Scenario("abort_in_dup", 1)
    SCENARIOS["abort_in_dup"](s)
    s.model_events = [e for e in s.model_events if e[0] != "write_reg"]
    with pytest.raises(ScenarioError):
        s.run_model()


# BOTH FORMS OF A BUDGET-DEPENDENT RECORD
def passed(payload=(1, 0, 1, 1), confidence=100, osd=0):
    return Record(outcome=PASS, payload=np.array(payload, dtype=np.uint8), confidence=confidence, osd=osd)


def forms_job(shapes):
    desc = Descriptor(num_cand=len(shapes))
    desc.candidates = [CandidateEntry(first, level, 4, 1) for first, level in shapes]
    return desc


def test_other_form_of_an_osd_pass_beaten_by_a_list_pass():
    desc = forms_job([(0, 2), (0, 0)])
    records = [passed(confidence=50), passed(confidence=0, osd=1)]
    removed = remove_duplicates(records, desc.candidates)
    skipped = Record(outcome=FAIL, osd_skipped=1)
    alternatives = {1: (skipped, 1)}
    assert removed == 1 and records[1].duplicate == 1
    assert duplicates_of_other_forms(desc, records, alternatives, removed)
    assert skipped.duplicate == 0


def test_other_form_that_is_itself_removed():
    desc = forms_job([(0, 2), (0, 0)])
    records = [passed(confidence=50), Record(outcome=FAIL, osd_skipped=1)]
    removed = remove_duplicates(records, desc.candidates)
    attempted = passed(confidence=0, osd=1)
    assert duplicates_of_other_forms(desc, records, {1: (attempted, 1)}, removed)
    assert (attempted.duplicate, attempted.kept_index) == (1, 0)


def test_flag_that_depends_on_another_decode_is_refused():
    desc = forms_job([(0, 0), (0, 1)])
    records = [passed(confidence=0, osd=1), passed(confidence=0, osd=1)]
    removed = remove_duplicates(records, desc.candidates)
    alternatives = {0: (Record(outcome=FAIL, osd_skipped=1), 1), 1: (Record(outcome=FAIL, osd_skipped=1), 2)}
    with pytest.raises(ScenarioError):
        duplicates_of_other_forms(desc, records, alternatives, removed)


# ORDER OF FINAL OUTCOMES
def test_decodes_are_numbered_in_order_with_their_osd_members():
    desc = osd_job([(4, 1, 60, 0x01), (0, 2, 40, 0x0F), (0, 2, 40, 0x30), (6, 1, 24, 0x01)])
    result = decode_job(desc, noise(4), 8, 0, 0, uniform_accept(1664, 128))
    numbers = {i: number for i, (number, _) in result.decode_of.items()}
    assert numbers == {0: 0, 1: 1, 2: 1, 3: 2}
    kinds = {i: kind for i, (_, kind) in result.decode_of.items()}
    assert kinds[0] == "list"
    for i in (1, 2, 3):
        assert kinds[i] == ("osd" if result.records[i].outcome != PASS or result.records[i].osd
                            else "list")


def test_abortable_runs_write_the_decodes():
    s = Scenario("traffic_abort", 1)
    SCENARIOS["traffic_abort"](s)
    s.build()
    index = s.setup["abortable_jobs"].bit_length() - 1
    decodes = s.decodes()
    cut = next(entry for entry in reversed(s.model.log) if entry.ring_index == index)
    assert {cand for i, cand, _, _ in decodes if i == index} == set(range(len(cut.records)))
    assert {kind for *_, kind in decodes} == {"list", "osd"}


def test_reset_probe_shares_the_run_up_to_the_event():
    runs = {}
    for name in ("traffic_reset", "traffic_reset_probe"):
        s = Scenario(name, 2)
        SCENARIOS[name](s)
        setup, memory, beats, events, _, _ = s.build()
        runs[name] = (memory, beats, events)
    reset, probe = runs["traffic_reset"], runs["traffic_reset_probe"]
    assert reset[0] == probe[0] and reset[1] == probe[1]
    point = reset[2].index(("reset",))
    assert reset[2][:point] == probe[2][:point] and probe[2][point][0] == "write_reg"


# ABORT TIMING
def test_timing_folders_keep_the_held_beat_and_the_new_steps(tmp_path):
    for name, seed in (("abort_waiting", 3), ("abort_streaming", 2), ("abort_in_read", 2),
                       ("abort_decoding_read_held", 1)):
        s = Scenario(name, seed)
        SCENARIOS[name](s)
        setup, memory, beats, events, lines, regs = s.build()
        folder = tmp_path / f"{name}_{seed}"
        write_folder(str(folder), setup, memory, beats, events, lines, regs, decodes=s.decodes())
        read_setup, _, read_beats, read_events, _, _ = read_folder(str(folder))
        assert [beat.hold for beat in read_beats] == [beat.hold for beat in beats]
        assert read_events == events
        assert read_setup["cce_check"] == setup["aborted_jobs"] == setup["abortable_jobs"]


def test_waiting_job_takes_the_first_beat_only_in_the_cycle_after_the_handshake():
    outcomes = {}
    for delay in (1, 2):
        s = Scenario("abort_waiting", delay)
        SCENARIOS["abort_waiting"](s)
        s.build()
        outcomes[delay] = [entry.status.cces_arrived for entry in s.model.log]
        assert s.beats[0].hold and sum(beat.hold for beat in s.beats) == 1
    assert outcomes[1] == [8, 0, 8] and outcomes[2] == [8, 8, 8]


def test_timing_seeds_outside_the_sweep_are_refused():
    for name in ("abort_waiting", "abort_waiting_other", "abort_streaming"):
        with pytest.raises(RuntimeError):
            SCENARIOS[name](Scenario(name, 7))
