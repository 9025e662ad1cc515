import numpy as np

from .block import COUNTERS, REG_CTRL
from .channel import quantize, transmit
from .construct import CCE_VALUES
from .encode import encode_dci
from .layout import DESCRIPTOR_BYTES, FAIL, PASS
from .osd_scenarios import OPEN_BUDGET, RECOVERY_DB, after_osd, osd_defaults
from .scenarios import decode_members, dup_members, rnti_list, scenario

CTRL_ABORT_ENABLE = 3

# Job 0's first OSD attempt, seven RNTIs at N = 512, streams at least 7 * 512 positions after
# the second of its list decodes. Those list decodes and their construction end well within 3,000
# cycles of the last beat, so an abort or reset 3,000 cycles after it meets the attempt. The
# third decode is noise on an eligible candidate, ABORTED whether it is in list decoding or
# queued for OSD at that point.
OSD_HOLD_CYCLES = 3000

# Job 0 of the duplicate runs is 48 merged members on one DCI at AL8 and AL16, and its duplicate
# removal walks 48 PASS records and reads 24 kept payloads, at least 336 cycles. With no stream
# stall the decodes sit at a fixed distance from the last beat. The first record write came 1,939
# cycles after it, and a sweep of the abort gave these records from 1,100 to 1,925 cycles, so
# 1,750 lies in the walk with margin on both sides.
DUP_HOLD_CYCLES = 1750


def recovered_at(s, occasion, desc, cand, rnti, payload, name):
    """Noise on the candidate's codeword until list decoding loses it and OSD recovers it."""
    entry = desc.candidates[cand]
    start = CCE_VALUES * entry.first_cce
    bits = encode_dci(payload, rnti, entry.al_log2)
    for number in range(2000):
        received = transmit(bits, RECOVERY_DB, s.rng("recover", name, cand, number))
        occasion.values[start: start + bits.size] = quantize(received, RECOVERY_DB)
        listed, final, _ = after_osd(occasion.values, desc, [cand])
        if (listed[0].outcome == FAIL and final[0].osd
                and np.array_equal(final[0].payload, payload)):
            key = (entry.first_cce, entry.al_log2, entry.dci_size)
            s.sent.setdefault(desc.job_tag, []).append(key + (rnti, payload))
            return
    raise RuntimeError(f"{name}: no draw that only OSD recovers")


def osd_held_job(s, rntis):
    """Job 0: a list pass at AL2, one decode at AL4 with a list pass for RNTI 0 and an attempt
    over RNTIs 1 to 7, and a noise candidate that queues behind that attempt. Returns the two
    DCIs and the occasion's beat count."""
    entries = [(4, 1, 40, 0x01), (0, 2, 56, 0xFE), (0, 2, 56, 0x01), (6, 1, 24, 0x06)]
    desc = s.descriptor(8, entries, rntis, osd_enable=1, dup_enable=1, osd_rnti_mask=0xFF,
                        cycle_budget=OPEN_BUDGET)
    occasion = s.occasion(8, 3.0, "job0")
    second = s.send_dci(occasion, desc.job_tag, 4, 1, 40, rntis[0])
    first = s.send_dci(occasion, desc.job_tag, 0, 2, 56, rntis[0])
    _, records = decode_members(occasion.values, desc, [1, 2])
    if [r.outcome for r in records] != [FAIL, PASS]:
        raise RuntimeError("job0: the AL4 decode must pass for RNTI 0 alone")
    s.place(desc)
    return first, second, len(s.add_occasion(occasion, "job0"))


def osd_next_job(s, rntis, first, second):
    """The job after the abort or reset: job 0's AL4 DCI at AL1, which only OSD recovers, and its
    AL2 DCI at AL4. A key of job 0 left in the duplicate filter would flag the AL1 record."""
    entries = [(0, 0, 56, 0x01), (4, 2, 40, 0x01)]
    desc = s.descriptor(8, entries, rntis, osd_enable=1, dup_enable=1, osd_rnti_mask=0x01,
                        cycle_budget=OPEN_BUDGET)
    occasion = s.occasion(8, 3.0, "job1")
    occasion.place_dci(4, 2, second, rntis[0])
    s.sent.setdefault(desc.job_tag, []).append((4, 2, 40, rntis[0], second))
    recovered_at(s, occasion, desc, 0, rntis[0], first, "job1")
    s.add_occasion(occasion, "job1")
    return desc


def osd_events(s, beats, action):
    s.events += [("wait_stream", beats), ("wait_cycles", OSD_HOLD_CYCLES)]
    s.model_events = s.events + [("hold", "osd", 1)]
    s.events.append(action)
    s.model_events.append(action)


@scenario
def abort_in_osd(s):
    rntis = rnti_list(s, 8)
    first, second, beats = osd_held_job(s, rntis)
    s.place(osd_next_job(s, rntis, first, second))
    osd_defaults(s)
    s.setup["tail"] = 1
    osd_events(s, beats, ("write_reg", REG_CTRL, CTRL_ABORT_ENABLE))
    s.events.append(("tail", 2))
    s.model_events.append(("tail", 2))
    s.notes.append(f"abort {OSD_HOLD_CYCLES} cycles after job 0's last beat, in the OSD attempt of "
                   "candidate 1, so candidates 0 and 2 keep their list passes and candidates 1 and "
                   "3 are ABORTED; job 1 is posted right after and must flag no duplicate")


@scenario
def reset_in_osd(s):
    rntis = rnti_list(s, 8)
    first, second, beats = osd_held_job(s, rntis)
    after = osd_next_job(s, rntis, first, second)
    osd_defaults(s)
    s.setup["tail"] = 0
    s.events.append(("tail", 1))
    osd_events(s, beats, ("reset",))
    after_events = [("write_mem", addr, data) for addr, data in s.descriptor_lines(after, 0)]
    after_events.append(("tail", 1))
    s.events += after_events
    s.model_events += after_events
    s.notes.append(f"reset {OSD_HOLD_CYCLES} cycles after job 0's last beat, in its OSD attempt, so "
                   "job 0 writes nothing; a new descriptor in slot 0 runs on the next occasion")


def dup_held_job(s, rntis):
    """Job 0: 24 merged members at AL16 and 24 at AL8 on CCE 0, one DCI found at both levels,
    AL16 with the higher confidence. Returns the payload and the occasion's beat count."""
    entries = [(0, 4 - (i % 2), 40, 0x01) for i in range(48)]
    desc = s.descriptor(32, entries, rntis, dup_enable=1)
    for attempt in range(200):
        occasion = s.occasion(32, 2.0, "job0", attempt)
        payload = s.rng("payload", "job0", attempt).integers(0, 2, 40).astype(np.uint8)
        occasion.place_dci(0, 4, payload, rntis[0], -2.0)
        records = dup_members(s, desc, occasion.values, [0, 1])
        if all(r.outcome == PASS for r in records) and records[1].confidence < records[0].confidence:
            break
    else:
        raise RuntimeError("job0: no draw decodes at both levels")
    s.sent.setdefault(desc.job_tag, []).append((0, 4, 40, rntis[0], payload))
    s.place(desc)
    return payload, len(s.add_occasion(occasion, "job0"))


def dup_next_job(s, rntis, payload):
    """The job after the abort or reset: the same DCI at AL8 alone. Any key of job 0 left in the
    duplicate filter would flag it."""
    entries = [(0, 3, 40, 0x01), (16, 2, 60, 0x01)]
    desc = s.descriptor(32, entries, rntis, dup_enable=1)
    occasion = s.occasion(32, 3.0, "job1")
    occasion.place_dci(0, 3, payload, rntis[0])
    s.sent.setdefault(desc.job_tag, []).append((0, 3, 40, rntis[0], payload))
    s.add_occasion(occasion, "job1")
    return desc


def dup_events(s, beats, action):
    # No stream stall and a fixed memory latency, so that the walk sits at a fixed distance from
    # the last beat. The gap lets job 0's construction end before its occasion starts.
    s.setup.update(stream_stall=0, mem_latency_min=8, mem_latency_max=8)
    s.events += [("wait_stream", beats), ("wait_cycles", DUP_HOLD_CYCLES)]
    s.model_events = s.events + [("hold", "final")]
    s.events.append(action)
    s.model_events.append(action)


@scenario
def abort_in_dup(s):
    rntis = rnti_list(s, 2)
    s.gap(2000)
    payload, beats = dup_held_job(s, rntis)
    s.place(dup_next_job(s, rntis, payload))
    s.setup["tail"] = 1
    dup_events(s, beats, ("write_reg", REG_CTRL, CTRL_ABORT_ENABLE))
    s.events.append(("tail", 2))
    s.model_events.append(("tail", 2))
    s.notes.append(f"abort {DUP_HOLD_CYCLES} cycles after job 0's last beat, in its duplicate "
                   "removal, so every record is as without the abort and the status is ABORTED; "
                   "job 1 is posted right after and must flag no duplicate")


@scenario
def reset_in_dup(s):
    rntis = rnti_list(s, 2)
    s.gap(2000)
    payload, beats = dup_held_job(s, rntis)
    after = dup_next_job(s, rntis, payload)
    s.setup["tail"] = 0
    s.events.append(("tail", 1))
    dup_events(s, beats, ("reset",))
    after_events = [("write_mem", addr, data) for addr, data in s.descriptor_lines(after, 0)]
    after_events.append(("tail", 1))
    s.events += after_events
    s.model_events += after_events
    s.notes.append(f"reset {DUP_HOLD_CYCLES} cycles after job 0's last beat, in its duplicate "
                   "removal, so job 0 writes nothing; a new descriptor in slot 0 runs on the next "
                   "occasion and must flag no duplicate")


# KEPT DUPLICATE ABORTED
# Job 0 decodes an AL8 candidate first, then seven AL16 fillers at N = 512, then the AL16 candidate
# that is kept over the AL8 one. The fillers hold the two list decodes about seven decodes apart,
# and the abort falls after the last beat at a delay drawn across that stretch, so the AL8 record
# is final and its kept partner is ABORTED in most seeds. Where the abort lands is reported by the
# testbench, and the records are checked by the abort rules in every case.
KEPT_DUPLICATE_DELAYS = (1500, 4500)


@scenario
def abort_kept_duplicate(s):
    rntis = rnti_list(s, 2)
    fillers = [(16 * k, 4, 100, 0x01) for k in range(1, 8)]
    entries = [(0, 3, 40, 0x01)] + fillers + [(0, 4, 40, 0x01)]
    desc = s.descriptor(128, entries, rntis, dup_enable=1)
    for attempt in range(200):
        occasion = s.occasion(128, 2.0, "job0", attempt)
        payload = s.rng("payload", "job0", attempt).integers(0, 2, 40).astype(np.uint8)
        occasion.place_dci(0, 4, payload, rntis[0], -2.0)
        records = dup_members(s, desc, occasion.values, [0, len(entries) - 1])
        if (all(r.outcome == PASS and np.array_equal(r.payload, payload) for r in records)
                and records[1].confidence > records[0].confidence):
            break
    else:
        raise RuntimeError("job0: no draw where the AL16 record is kept over the AL8 one")
    s.sent.setdefault(desc.job_tag, []).append((0, 4, 40, rntis[0], payload))
    for k, (first, level, size, mask) in enumerate(fillers):
        if k % 2 == 0:
            s.send_dci(occasion, desc.job_tag, first, level, size, rntis[0])
    s.place(desc)
    beats = len(s.add_occasion(occasion, "job0"))
    s.place(dup_next_job(s, rntis, payload))

    delay = int(s.rng("delay").integers(*KEPT_DUPLICATE_DELAYS))
    s.setup["tail"] = 1
    s.setup["abortable_jobs"] = 1
    s.events += [("wait_stream", beats), ("wait_cycles", delay), ("write_reg", REG_CTRL, CTRL_ABORT_ENABLE),
                 ("wait_head", 1), ("tail", 2)]
    s.model_setup = {"tail": 2}
    s.model_events = []
    s.register_masks[COUNTERS["passes"]] = 0
    s.notes.append(f"abort {delay} cycles after job 0's last beat, between the list decodes of the "
                   "AL8 record and of the AL16 record kept over it; job 1 sends the DCI again at AL8")


# LIST PASS AGAINST OSD PASS
def list_and_osd_job(s, rntis, name, budget):
    """One 56-bit DCI at AL4 on CCEs 0 to 3, whose last CCE carries the AL1 codeword of the same
    DCI instead. The AL4 candidate passes by list decoding, the AL1 one only by OSD."""
    entries = [(3, 0, 56, 0x01), (0, 2, 56, 0x01), (4, 1, 40, 0x02)]
    desc = s.descriptor(8, entries, rntis, osd_enable=1, dup_enable=1, osd_rnti_mask=0x01,
                        cycle_budget=budget)
    payload = s.rng("payload", name).integers(0, 2, 56).astype(np.uint8)
    al1_bits = encode_dci(payload, rntis[0], 0)
    al4_bits = encode_dci(payload, rntis[0], 2)
    for number in range(1000):
        occasion = s.occasion(8, 3.0, name, number)
        rng = s.rng("draw", name, number)
        occasion.values[: al4_bits.size] = quantize(transmit(al4_bits, 6.0, rng), 6.0)
        start = 3 * CCE_VALUES
        occasion.values[start: start + al1_bits.size] = quantize(
            transmit(al1_bits, RECOVERY_DB, rng), RECOVERY_DB)
        _, (al4,) = decode_members(occasion.values, desc, [1])
        listed, final, _ = after_osd(occasion.values, desc, [0])
        if (al4.outcome == PASS and listed[0].outcome == FAIL and final[0].osd
                and np.array_equal(final[0].payload, payload)):
            break
    else:
        raise RuntimeError(f"{name}: no draw with a list pass at AL4 and an OSD pass at AL1")
    s.sent.setdefault(desc.job_tag, []).append((0, 2, 56, rntis[0], payload))
    s.send_dci(occasion, desc.job_tag, 4, 1, 40, rntis[1])
    s.place(desc)
    s.add_occasion(occasion, name)


@scenario
def dup_list_and_osd(s):
    # The AL1 attempt costs 1,216 cycles with the reserve. Job 1's budget of 2,600 cycles leaves
    # about 1,400 for the stream and the first list decode, so it is most likely attempted, and
    # job 2's 1,300 cycles leave too few, so it is skipped. The model cannot tell, so both give
    # two forms and leave the duplicate count open.
    rntis = rnti_list(s, 2)
    list_and_osd_job(s, rntis, "job0", OPEN_BUDGET)
    list_and_osd_job(s, rntis, "job1", 2600)
    list_and_osd_job(s, rntis, "job2", 1300)
    osd_defaults(s)
    s.setup["tail"] = 3
    s.notes.append("one DCI passed by list decoding at AL4 and by OSD at AL1 on an overlapping CCE; "
                   "the OSD record is the duplicate, and in jobs 1 and 2 it may be skipped by the budget")


# ABORT IN AN OSD RECOVERY
# Job 0's eligible AL16 decode comes first, and its attempt's 1,728 values are gathered and
# recovered again while the list decodes behind it wait for the recovery's done. The seed sets
# the abort's delay after the last beat in steps of 20 cycles from 400. In a sweep of seeds 1 to
# 80 the eligible decode's list decoding had ended at 400, no attempt had started up to 960 and
# one was abandoned from 980 on, so the recovery lies between 400 and 980.
RECOVERY_ABORT_FIRST = 400
RECOVERY_ABORT_STEP = 20


def recovery_jobs(s, rntis):
    """Job 0 with the eligible AL16 decode first and three list decodes behind it, and the job
    after the event with four AL16 DCIs. Returns job 0's beat count and the next descriptor."""
    entries = [(0, 4, 56, 0xFF)] + [(16 * k, 4, 100, 0x01) for k in range(1, 4)]
    desc = s.descriptor(64, entries, rntis, osd_enable=1, osd_rnti_mask=0xFF,
                        cycle_budget=OPEN_BUDGET)
    occasion = s.occasion(64, 2.0, "job0")
    for k in range(1, 4):
        s.send_dci(occasion, desc.job_tag, 16 * k, 4, 100, rntis[0])
    s.place(desc)
    beats = len(s.add_occasion(occasion, "job0"))

    after = s.descriptor(64, [(16 * k, 4, 100, 0x01) for k in range(4)], rntis)
    occasion = s.occasion(64, 2.0, "job1")
    for k in range(4):
        s.send_dci(occasion, after.job_tag, 16 * k, 4, 100, rntis[0])
    s.add_occasion(occasion, "job1")
    osd_defaults(s)
    s.setup.update(stream_stall=0, mem_latency_min=8, mem_latency_max=8)
    return beats, after


def recovery_delay(s):
    return RECOVERY_ABORT_FIRST + RECOVERY_ABORT_STEP * ((s.seed - 1) % 100)


@scenario
def abort_in_osd_recovery(s):
    rntis = rnti_list(s, 8)
    beats, after = recovery_jobs(s, rntis)
    s.place(after)
    delay = recovery_delay(s)
    s.setup["tail"] = 1
    s.setup["abortable_jobs"] = 1
    s.events += [("wait_stream", beats), ("wait_cycles", delay), ("write_reg", REG_CTRL, CTRL_ABORT_ENABLE),
                 ("wait_head", 1), ("tail", 2)]
    s.model_setup = {"tail": 2}
    s.model_events = []
    s.register_masks[COUNTERS["passes"]] = 0
    s.register_masks[COUNTERS["osd_attempts"]] = 0
    s.register_masks[COUNTERS["osd_passes"]] = 0
    s.notes.append(f"abort {delay} cycles after job 0's last beat, about its OSD recovery; job 1 "
                   "decodes four AL16 DCIs right after and must see no done of job 0's recovery")


@scenario
def reset_in_osd_recovery(s):
    rntis = rnti_list(s, 8)
    beats, after = recovery_jobs(s, rntis)
    delay = recovery_delay(s)
    s.setup["tail"] = 0
    s.events += [("tail", 1), ("wait_stream", beats), ("wait_cycles", delay)]
    s.model_events = s.events + [("hold", "osd", 1), ("reset",)]
    s.events.append(("reset",))
    after_events = [("write_mem", addr, data) for addr, data in s.descriptor_lines(after, 0)]
    after_events.append(("tail", 1))
    s.events += after_events
    s.model_events += after_events
    s.notes.append(f"reset {delay} cycles after job 0's last beat, about its OSD recovery, so job 0 "
                   "writes nothing; a new descriptor in slot 0 decodes four AL16 DCIs")


# ABORT AT AN OSD REPORT
# Seeds up to 100 place the abort in steps of 50 cycles from 300 after job 0's last beat, and
# seeds from 101 cycle by cycle from 895. With no stream stall the attempt ran from about 550, and
# the job went to write-back between 916 and 945, so seeds 101 to 161 cover the report, the record
# update and the hand-off. Seed 115 aborts just before the report, 116 just after it and 144 in
# the last cycle before the hand-off.
REPORT_ABORT_COARSE = (300, 50)
REPORT_ABORT_FINE = 895


@scenario
def abort_at_osd_report(s):
    rntis = rnti_list(s, 2)
    frame = None
    for job in range(2):
        desc = s.descriptor(4, [(0, 0, 56, 0x01)], rntis, osd_enable=1, osd_rnti_mask=0x01,
                            cycle_budget=OPEN_BUDGET)
        occasion = s.occasion(4, 2.0, "report")
        if frame is None:
            recovered_at(s, occasion, desc, 0, rntis[0],
                         s.rng("payload", "report").integers(0, 2, 56).astype(np.uint8), "report")
            frame = occasion.values.copy()
            sent = s.sent[desc.job_tag]
        else:
            occasion.values[:] = frame
            s.sent[desc.job_tag] = list(sent)
        s.place(desc)
        beats = len(s.add_occasion(occasion, f"job{job}"))
        if job == 0:
            first_beats = beats
    if s.seed <= 100:
        delay = REPORT_ABORT_COARSE[0] + REPORT_ABORT_COARSE[1] * (s.seed - 1)
    else:
        delay = REPORT_ABORT_FINE + (s.seed - 101)
    osd_defaults(s)
    s.setup.update(stream_stall=0, mem_latency_min=8, mem_latency_max=8)
    s.setup["tail"] = 1
    s.setup["abortable_jobs"] = 1
    s.events += [("wait_stream", first_beats), ("wait_cycles", delay),
                 ("write_reg", REG_CTRL, CTRL_ABORT_ENABLE), ("wait_head", 1), ("tail", 2)]
    s.model_setup = {"tail": 2}
    s.model_events = []
    s.register_masks[COUNTERS["passes"]] = 0
    s.register_masks[COUNTERS["osd_attempts"]] = 0
    s.register_masks[COUNTERS["osd_passes"]] = 0
    s.notes.append(f"abort {delay} cycles after job 0's last beat, near the report of its only "
                   "attempt, which recovers a frame; job 1 repeats the frame")


# ABORT TIMING
# With the later of the CTRL handshakes in cycle w an abort takes effect in w + 2, so a beat taken
# in w + 2 or later belongs to no aborted job. The model describes each run without the abort,
# with the occasions that the jobs after it decode, and the testbench checks the aborted jobs by
# the abort rules and their CCEs arrived by the beats it saw taken before w + 2.
SHORT_ENTRIES = [(0, 2, 40, 1), (4, 1, 60, 2), (6, 0, 24, 4)]
# The 108th beat of the occasion completes its 16th CCE, which only candidate 4 needs
STREAMING_ENTRIES = [(0, 3, 60, 1), (8, 2, 40, 2), (12, 1, 56, 1), (14, 0, 24, 4), (15, 0, 40, 2),
                     (16, 3, 60, 1)]
STREAMING_CCES = 24
STREAMING_BEAT = 108
# Job 0's 24 decodes at AL1 and AL2, over the four sizes a job may have, keep the scheduler busy
# for thousands of cycles after its occasion
DECODING_ENTRIES = ([(i, 0, (41, 60)[i % 2], 1) for i in range(12)]
                    + [(2 * i, 1, (100, 140)[i % 2], 1) for i in range(12)])
DECODING_DELAY = 1138
# Seed 1 answers every read and write 60 cycles late, seed 2 only job 0's descriptor read, 200
# cycles late
READ_LATENCY = 60
READ_HELD_CYCLES = 200
NEXT_READ_HELD_CYCLES = 9000
WAITING_NUMBER = 5


def timing_job(s, rntis, name, number, num_cce, entries):
    """A job for occasion number with a DCI on every other candidate, and the beats of its
    occasion."""
    desc = s.descriptor(num_cce, entries, rntis, occasion=number)
    occasion = s.occasion(num_cce, 3.0, name)
    for first, level, size, mask in entries[::2]:
        s.send_dci(occasion, desc.job_tag, first, level, size, rntis[(mask & -mask).bit_length() - 1])
    return desc, s.beats_for(occasion.values, name, number=number)


def timing_setup(s, aborted, model_beats, model_tail):
    s.setup.update(stream_stall=0, mem_latency_min=8, mem_latency_max=8, r_stall=0)
    s.setup["abortable_jobs"] = aborted
    s.setup["aborted_jobs"] = aborted
    s.setup["cce_check"] = aborted
    s.model_setup = {"tail": model_tail}
    s.model_beats = model_beats
    s.model_events = []
    s.register_masks[COUNTERS["passes"]] = 0


def read_in_flight(s, other):
    rntis = rnti_list(s, 3)
    first, first_beats = timing_job(s, rntis, "job0", 0, 8, SHORT_ENTRIES)
    second, second_beats = timing_job(s, rntis, "job1", int(other), 8, SHORT_ENTRIES)
    s.place(first)
    s.place(second)
    s.add_beats(first_beats + second_beats if other else second_beats)
    timing_setup(s, 0x1, first_beats + second_beats, 2)
    s.setup["tail"] = 0
    if s.seed % 2 == 1:
        s.setup.update(mem_latency_min=READ_LATENCY, mem_latency_max=READ_LATENCY)
    else:
        s.events.append(("slow_read", s.setup["ring_base"], READ_HELD_CYCLES))
    s.events += [("tail", 1), ("wait_reads", 1), ("write_reg", REG_CTRL, CTRL_ABORT_ENABLE), ("tail", 2)]
    return READ_LATENCY if s.seed % 2 == 1 else READ_HELD_CYCLES


@scenario
def abort_in_read(s):
    latency = read_in_flight(s, other=False)
    s.notes.append(f"job 0's descriptor read is answered {latency} cycles late and the "
                   "abort comes while it is open, with the first beat of occasion 0 offered and not "
                   "taken; job 1, posted after the abort's response, must decode occasion 0")


@scenario
def abort_in_read_other(s):
    latency = read_in_flight(s, other=True)
    s.notes.append(f"job 0's descriptor read is answered {latency} cycles late and the "
                   "abort comes while it is open; occasion 0 is behind job 1, posted after the "
                   "abort's response, which must drop it with no SYNC and decode occasion 1")


def waiting_job(s, other):
    delay = s.seed
    if not 1 <= delay <= 6:
        raise RuntimeError(f"{s.name}: seeds 1 to 6 give the first beat's delay after the abort")
    rntis = rnti_list(s, 3)
    number = WAITING_NUMBER
    first, first_beats = timing_job(s, rntis, "job0", number, 8, SHORT_ENTRIES)
    second, second_beats = timing_job(s, rntis, "job1", number + int(other), 8, SHORT_ENTRIES)
    s.place(first)
    s.place(second)
    if other:
        first_beats[0].hold = True
        s.add_beats(first_beats + second_beats)
        timing_setup(s, 0x1, first_beats + second_beats, 2)
        posted = 2
    else:
        third, third_beats = timing_job(s, rntis, "job2", number + 1, 8, SHORT_ENTRIES)
        s.place(third)
        second_beats[0].hold = True
        s.add_beats(second_beats + third_beats)
        # Taken in w + 1, the first beat starts job 0's occasion, and the abort then drops the
        # rest of it, so job 1 meets the next occasion and ends UNDERRUN.
        taken = first_beats + (second_beats if delay >= 2 else []) + third_beats
        timing_setup(s, 0x1, taken, 3)
        posted = 3
    s.setup["tail"] = 1
    s.events += [("wait_cycles", 400), ("release_after_abort", delay),
                 ("write_reg", REG_CTRL, CTRL_ABORT_ENABLE), ("tail", posted)]
    return delay


@scenario
def abort_waiting(s):
    delay = waiting_job(s, other=False)
    s.notes.append(f"job 0 waits for occasion {WAITING_NUMBER}, whose first beat is offered from "
                   f"w + {delay}; job 1 for the same occasion and job 2 for the next are posted "
                   "after the abort's response, and job 1 takes the occasion unless job 0 took its "
                   "first beat in w + 1")


@scenario
def abort_waiting_other(s):
    delay = waiting_job(s, other=True)
    s.notes.append(f"job 0 waits for occasion {WAITING_NUMBER}, whose first beat is offered from "
                   f"w + {delay}; job 1, posted after the abort's response, waits for the next "
                   "occasion and must see no SYNC")


@scenario
def abort_streaming(s):
    delay = s.seed
    if not 1 <= delay <= 6:
        raise RuntimeError("abort_streaming: seeds 1 to 6 give the cycle of beat 108 after the abort")
    rntis = rnti_list(s, 3)
    first, first_beats = timing_job(s, rntis, "job0", 0, STREAMING_CCES, STREAMING_ENTRIES)
    second, second_beats = timing_job(s, rntis, "job1", 1, 8, SHORT_ENTRIES)
    s.place(first)
    s.place(second)
    s.add_beats(first_beats + second_beats)
    timing_setup(s, 0x1, None, 2)
    s.setup["tail"] = 1
    s.events += [("abort_before_beat", STREAMING_BEAT, delay), ("tail", 2)]
    s.notes.append(f"occasion 0 streams at full rate and beat {STREAMING_BEAT}, which completes CCE "
                   f"16, is taken in w + {delay}; job 1 is posted after the abort's response")


@scenario
def abort_decoding_read_held(s):
    # Odd seeds post the next descriptor as job 0's occasion ends and hold its read in the memory
    # across the abort, even seeds abort job 0 alone at the same point.
    rntis = rnti_list(s, 3)
    held = s.seed % 2 == 1
    first, first_beats = timing_job(s, rntis, "job0", 0, 24, DECODING_ENTRIES)
    s.place(first)
    s.add_beats(first_beats)
    # Occasion 1 waits before the abort and must be dropped as behind the last job's occasion 2
    second, second_beats = timing_job(s, rntis, "job1", 1, 8, SHORT_ENTRIES)
    last, last_beats = timing_job(s, rntis, "last", 2, 8, SHORT_ENTRIES)
    s.add_beats(second_beats + last_beats)
    events = [("wait_stream", len(first_beats))]
    if held:
        address = s.setup["ring_base"] + DESCRIPTOR_BYTES * s.place(second)
        events += [("slow_read", address, NEXT_READ_HELD_CYCLES), ("tail", 2), ("wait_reads", 1)]
    s.place(last)
    posted = 3 if held else 2
    timing_setup(s, 0x3 if held else 0x1, None, posted)
    s.setup["tail"] = 1
    s.events += events + [("wait_cycles", DECODING_DELAY), ("write_reg", REG_CTRL, CTRL_ABORT_ENABLE),
                          ("tail", posted)]
    s.notes.append(f"abort {DECODING_DELAY} cycles after job 0's last beat, among its 24 decodes"
                   + (f", with job 1's descriptor read held {NEXT_READ_HELD_CYCLES} cycles by the "
                      "memory" if held else ", with no job after it")
                   + "; the last job, posted after the abort's response, drops occasion 1 and "
                   "decodes occasion 2")


# UNDERRUN KEPT OVER AN ABORT
# Job 0 decodes 15 candidates up to AL16 for about 4,000 cycles after its occasion, and job 1's
# occasion ends early at tlast meanwhile, so job 1 waits for the scheduler when the abort comes
# 20 (odd seeds) or 200 (even seeds) cycles after its last beat. Its occasion ended before the
# abort, so its UNDERRUN records are final and kept, and its other records are ABORTED.
UNDERRUN_DELAYS = (200, 20)
UNDERRUN_BEATS = 30


@scenario
def abort_underrun_waiting(s):
    rntis = rnti_list(s, 3)
    heavy = ([(0, 4, 140, 7)] + [(8 * i, 3, 100, 3) for i in range(2)]
             + [(4 * i, 2, 60, 5) for i in range(4)] + [(2 * i, 1, 40, 6) for i in range(8)])
    first, first_beats = timing_job(s, rntis, "job0", 0, 16, heavy)
    second, second_beats = timing_job(s, rntis, "job1", 1, 8, SHORT_ENTRIES)
    last, last_beats = timing_job(s, rntis, "job2", 2, 8, SHORT_ENTRIES)
    second_beats = second_beats[:UNDERRUN_BEATS]
    second_beats[-1].tlast = 1
    for desc in (first, second, last):
        s.place(desc)
    s.add_beats(first_beats + second_beats + last_beats)
    timing_setup(s, 0x3, None, 3)
    delay = UNDERRUN_DELAYS[s.seed % 2]
    s.setup["tail"] = 2
    s.events += [("wait_stream", len(first_beats) + len(second_beats)), ("wait_cycles", delay),
                 ("write_reg", REG_CTRL, CTRL_ABORT_ENABLE), ("tail", 3)]
    s.notes.append(f"abort {delay} cycles after job 1's occasion ended early at tlast, with job 0 "
                   "still decoding; job 1 keeps its UNDERRUN records and job 2 is posted after the "
                   "abort's response")
