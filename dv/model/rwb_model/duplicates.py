import numpy as np

from .layout import PASS


def cce_range(entry):
    return entry.first_cce, entry.first_cce + (1 << entry.al_log2)


def is_duplicate_pair(first, second, first_entry, second_entry):
    """Two PASS records of one DCI found at two levels on overlapping CCEs."""
    if first.outcome != PASS or second.outcome != PASS:
        return False
    if first_entry.dci_size != second_entry.dci_size or first_entry.al_log2 == second_entry.al_log2:
        return False
    if first.rnti_index != second.rnti_index:
        return False
    if not np.array_equal(first.payload, second.payload):
        return False
    first_start, first_end = cce_range(first_entry)
    second_start, second_end = cce_range(second_entry)
    return first_start < second_end and second_start < first_end


def keep_rank(record, index):
    """Lower ranks are kept: a list pass before an OSD pass, then confidence, then index."""
    return (record.osd, -record.confidence, index)


def remove_duplicates(records, entries):
    """Flag every record that loses a duplicate pair; returns the number flagged."""
    removed = 0
    for i, record in enumerate(records):
        winners = [j for j, other in enumerate(records)
                   if j != i and is_duplicate_pair(record, other, entries[i], entries[j])
                   and keep_rank(other, j) < keep_rank(record, i)]
        if winners:
            record.duplicate = 1
            record.kept_index = min(winners)
            removed += 1
    return removed
