from dataclasses import replace

import numpy as np

from rwb_model.duplicates import remove_duplicates
from rwb_model.job import duplicates_of_other_forms
from rwb_model.layout import FAIL, PASS, CandidateEntry, Descriptor, Record


def passed(payload=(1, 0, 1, 1), confidence=100, rnti_index=0, osd=0, outcome=PASS):
    return Record(outcome=outcome, payload=np.array(payload, dtype=np.uint8), rnti_index=rnti_index,
                  confidence=confidence, osd=osd)


def entries(*shapes):
    return [CandidateEntry(first, level, size, 1) for first, level, size in shapes]


def test_pair_keeps_the_higher_confidence():
    records = [passed(confidence=40), passed(confidence=90)]
    assert remove_duplicates(records, entries((0, 3, 4), (0, 4, 4))) == 1
    assert (records[0].duplicate, records[0].kept_index) == (1, 1)
    assert records[1].duplicate == 0


def test_equal_confidence_keeps_the_lower_index():
    records = [passed(), passed()]
    assert remove_duplicates(records, entries((0, 4, 4), (0, 3, 4))) == 1
    assert records[0].duplicate == 0 and (records[1].duplicate, records[1].kept_index) == (1, 0)


def test_list_pass_beats_osd_pass():
    records = [passed(confidence=0, osd=0), passed(confidence=500, osd=1)]
    remove_duplicates(records, entries((0, 2, 4), (0, 3, 4)))
    assert records[0].duplicate == 0 and records[1].duplicate == 1


def test_kept_index_is_the_lowest_winner():
    records = [passed(confidence=10), passed(confidence=50), passed(confidence=90)]
    assert remove_duplicates(records, entries((4, 2, 4), (0, 3, 4), (0, 4, 4))) == 2
    assert [(r.duplicate, r.kept_index) for r in records] == [(1, 1), (1, 2), (0, 0)]


def test_pairs_that_are_not_duplicates():
    shapes = [
        ((0, 3, 4), (0, 3, 4)),    # same level
        ((0, 3, 4), (8, 4, 4)),    # CCEs 0-7 and 8-23 do not overlap
        ((0, 3, 4), (0, 4, 5)),    # different size
    ]
    for shape in shapes:
        records = [passed(confidence=10), passed(confidence=90)]
        assert remove_duplicates(records, entries(*shape)) == 0
    for second in (passed(payload=(1, 0, 1, 0)), passed(rnti_index=1), passed(outcome=FAIL)):
        records = [passed(confidence=10), second]
        assert remove_duplicates(records, entries((0, 3, 4), (0, 4, 4))) == 0
        assert records[0].duplicate == 0


def test_an_osd_form_in_a_pair_gets_its_own_flag():
    shapes = entries((0, 3, 4), (0, 4, 4), (8, 0, 4))
    desc = Descriptor(num_cand=3, dup_enable=1, candidates=shapes)
    osd_pass = passed(confidence=0, osd=1)

    # a record in no pair in either form leaves the count fixed
    alone = [passed(), passed(payload=(0, 0, 0, 1)), osd_pass]
    skipped = Record(outcome=FAIL, osd_skipped=1)
    removed = remove_duplicates(alone, shapes)
    assert removed == 0
    assert not duplicates_of_other_forms(desc, alone, {2: (skipped, 1)}, removed)
    assert skipped.duplicate == 0

    # the OSD pass at AL16 loses to both list passes it overlaps, its skipped form to none
    paired = [passed(), replace(osd_pass), passed()]
    skipped = Record(outcome=FAIL, osd_skipped=1)
    removed = remove_duplicates(paired, shapes)
    assert removed == 1 and (paired[1].duplicate, paired[1].kept_index) == (1, 0)
    assert duplicates_of_other_forms(desc, paired, {1: (skipped, 1)}, removed)
    assert skipped.duplicate == 0 and paired[0].duplicate == paired[2].duplicate == 0
