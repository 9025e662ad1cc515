import pickle
import sys

import numpy as np
import pytest

import osd_targets
from osd_targets import (CHUNK, FRESH_SET, NONE, RNTIS, THRESHOLD_STEP, TUNING_SET, alarm_target,
                         false_alarms, largest_threshold)
from rwb_model.osd import RESET_ACCEPT, THRESHOLD_ONE, osd_class

PAIR = (0, 40)


def noise_set(trials, needs):
    """Noise-only arrays whose candidates k < len(needs) need threshold needs[k] on RNTI 0."""
    list_pass = np.zeros(trials, dtype=bool)
    totals = np.full(trials, THRESHOLD_ONE, dtype=np.int64)
    scores = np.zeros((trials, RNTIS), dtype=np.int64)
    crc_ok = np.zeros((trials, RNTIS), dtype=bool)
    consistent = np.full((trials, RNTIS), NONE, dtype=np.int64)
    scores[: len(needs), 0] = needs
    crc_ok[: len(needs), 0] = True
    return list_pass, totals, scores, crc_ok, consistent


def chunks(arrays):
    empty = np.zeros(arrays[0].size, dtype=bool)
    whole = tuple(arrays) + (empty, empty, empty, arrays[0])
    return {c: tuple(a[c * CHUNK:(c + 1) * CHUNK] for a in whole)
            for c in range(arrays[0].size // CHUNK)}


def settings_at(threshold):
    return {PAIR: {"design": (threshold, 128, 0)}}


# THRESHOLD CHOICE
def test_tuning_set_keeps_half_the_limit():
    tuning = noise_set(40000, [1000, 2000, 3000, 4000])
    chosen = largest_threshold(tuning, 128, RNTIS)
    assert chosen == 2944
    assert chosen % THRESHOLD_STEP == 0
    assert false_alarms(tuning, chosen, 128, RNTIS) == 2
    assert false_alarms(tuning, chosen + THRESHOLD_STEP, 128, RNTIS) == 3


# FRESH COUNT
def test_fresh_count_against_the_limit():
    within = alarm_target({PAIR: noise_set(100000, [500] * 10)}, settings_at(600))
    over = alarm_target({PAIR: noise_set(100000, [500] * 11)}, settings_at(600))
    assert within[PAIR] == (100000, 10, 10)
    assert over[PAIR] == (100000, 11, 10)


def test_small_fresh_set_is_not_counted():
    rows = alarm_target({PAIR: noise_set(97500, [])}, settings_at(600))
    assert rows[PAIR][1] is None
    assert alarm_target({}, settings_at(600))[PAIR] == (0, None, 0)


@pytest.mark.parametrize("alarms,fails", [(10, False), (11, True)])
def test_miss_ends_the_run(tmp_path, monkeypatch, capsys, alarms, fails):
    threshold = RESET_ACCEPT[osd_class(*PAIR)][0]
    data = {"points": {PAIR: 2.0}, "frames": {PAIR: (CHUNK, [])}, "thresholds": None,
            "rejection": None,
            "sets": {TUNING_SET: {PAIR: chunks(noise_set(CHUNK, []))},
                     FRESH_SET: {PAIR: chunks(noise_set(100000, [threshold] * alarms))}}}
    path = tmp_path / "trials.pkl"
    path.write_bytes(pickle.dumps(data))
    monkeypatch.setattr(sys, "argv", ["osd_targets.py", "--processes", "1", "--load", str(path),
                                      "--trials", str(CHUNK), "--fresh", "100000", "--levels", "0",
                                      "--sizes", "40",
                                      "--reset-values"])
    if fails:
        with pytest.raises(SystemExit) as ended:
            osd_targets.main()
        assert "false-alarm target" in str(ended.value)
        assert "target missed: 1   40  11 false alarms" in capsys.readouterr().out
    else:
        osd_targets.main()
        assert "target missed" not in capsys.readouterr().out
