Design review
=============

The plan was reviewed before design work by reading it against the
requirements and working concrete cases through it. Each fault below was
shown with a failing case and the plan was fixed. The last column names the
test or run that covers the fix, and says so plainly where that covers the
fix only in part. Scenario names refer to the top-level tests
(``dv/tests/top_tests.txt``), bench cases to the unit benches under
``dv/unit``, and make targets to the runs that give the figures in the
README.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A noise-only candidate with one RNTI. CRC-inconsistent children were
       ranked after consistent ones before the selection, so every CRC bit
       became a frozen bit chosen on the fly and every noise candidate
       passed.
     - wrong result
     - The CRC test is applied to the survivors after the selection. A
       failing survivor is marked dead, and the candidate ends when every
       path is dead. The ranking of dead children after live ones that
       this fix first used is replaced by R13.
     - ``all_zero_cce``, the model's noise false-alarm self-test, and the
       decode unit bench cases ``crc_kills_survivor`` and
       ``noise_one_rnti``. Covered in part: the false-alarm rate is
       measured on the model only. The RTL is held to the model on every
       noise-only candidate of ``random_jobs`` and of the decode bench, but
       no top-level run counts its false alarms
   * - R2
     - Job A in write-back, job B decoding and job C fetched on A's parity.
       C's outcomes overwrote result half 0 while A's writer still read it
       under W backpressure.
     - data corruption
     - A job holds its bank and result half until its status write
       response, and a descriptor is fetched only when both are free.
     - ``three_short_jobs_wstall``, ``two_jobs_held`` and ``one_job_held``
   * - R3
     - A timeout in mid-occasion, or a reset in mid-stream, left the tail of
       occasion j to bind to job j+1, and every later job decoded the
       previous occasion.
     - wrong result
     - ``tuser`` marks each occasion's first beat, and after a reset,
       timeout or abort beats are dropped up to the next ``tuser`` beat.
     - ``timeout_mid_occasion``, ``reset_mid_stream``, and for the abort
       ``abort``, ``abort_idle`` and ``occasion_kept_over_abort``
   * - R4
     - A descriptor read answered SLVERR, and a MALFORMED status was written
       to a status address taken from undefined data. A misaligned status
       address was written the same way.
     - data corruption
     - No status is written. The error and ring index are latched and the
       engine halts on that descriptor.
     - ``desc_read_error``, ``status_addr_misaligned``
   * - R5
     - Reset with a record burst waiting for B and descriptor beats in
       flight. After release the stale responses were taken for new
       traffic on the single ID.
     - data corruption
     - A block reset loses outstanding requests, and the integration resets
       or drains those paths with the block. ``ENABLE`` and ``IDLE`` give a
       quiet stop. The bus models drop outstanding requests on reset.
     - ``reset_in_writeback`` (three record writes open, one waiting only
       for B, and a descriptor read in flight), ``reset_in_fetch`` and
       ``reset_mid_stream``, each with a register read, a stream beat and
       ready memory channels in the first cycle after release. The memory
       model fails a test on any response to a request from before the
       reset. ``reset_in_osd`` and ``reset_in_dup`` reset the block in an OSD
       attempt and in duplicate removal, and the next job must run as after
       the first reset
   * - R6
     - An AL1 candidate for an 88-bit DCI has K = 112 > E = 108 and made the
       whole descriptor malformed, so a decodable DCI elsewhere in the job
       was lost.
     - wrong result
     - Candidate-entry faults give only that candidate an INVALID record.
     - ``invalid_mixed``
   * - R7
     - At AL1 the shortened positions at +127 entered the OSD total, so the
       threshold was twice as loose as at AL4, and an all-zero candidate
       passed with score 0 against total 0.
     - target miss
     - Score and total run over the E transmitted positions only, with a
       programmable floor on the total.
     - ``osd_all_zero_floor`` and ``osd_threshold_reject``, the model's
       all-zero self-test, and the per-level false-alarm run of ``make
       osd-targets``
   * - R8
     - Frozen leaves after the last split changed metrics with no selection,
       so the best-ranked passing path was not the best-metric one and the
       confidence came out negative.
     - wrong result
     - The paths are re-ranked by final metric before the CRC selection and
       the confidence.
     - ``rerank_tail``, whose trailing RATE0 nodes change a record unless
       the paths are re-ranked, the decode unit bench case
       ``rerank_frozen_tail``, and every bench case, which compares metrics
       and selection in re-rank order with the model. The top-level case
       scales its soft values by ten, because at the usual scale no draw
       reorders the paths
   * - R9
     - The OSD first pass did the product, pivot search and update of the
       64x64 register in one cycle, about 3.3 ns.
     - target miss
     - The product is computed one cycle ahead and corrected with the pivot
       taken meanwhile.
     - synthesis of ``rwb_osd_basis`` alone (``make synth
       UNIT=rwb_osd_basis``, +465 ps setup slack as last given on commit
       7561ade, not rerun since), the layout of ``rwb_osd`` at both corners (``make pnr
       UNIT=rwb_osd``, +692.6 ps setup at WC on commit 3d6cd88), the OSD
       unit bench against galois-checked model pivots
       at one column a cycle, and the proof of the first pass in
       ``make formal``
   * - R10
     - The OSD column engine needed all table rows every cycle from a
       one-port SRAM, so an N = 512 attempt overran the budget.
     - target miss
     - A compact flop copy of the pair's table is loaded at the start of
       each attempt.
     - the OSD unit bench, which checks one column a cycle and the attempt's
       cycle bound, and ``a_cycle_bound`` of ``rwb_osd_chk`` in every run
   * - R11
     - The budget counted from activation and the job target from the
       descriptor read, so OSD packed to the budget pushed the test job past
       24,000 cycles.
     - target miss
     - The reserve covers the write-back and one descriptor fetch and is
       charged before each attempt. The budget start of this fix is replaced
       by R15.
     - ``make perf``, the test plan's job with OSD enabled and a budget of
       24,000, measured end to end
   * - R12
     - The sorter's 512 x 9-bit table needs four writes per cycle, so it is
       flops, and it is over the 4,096-bit limit.
     - minor
     - Split into two halves of 256 entries.
     - ``dv/unit/sort``, and synthesis of ``rwb_reliability_sort`` alone
       (``make synth UNIT=rwb_reliability_sort``)

A second reading of the plan found five more faults. Two of them correct
fixes above: R13 replaces the ranking rule of R1, and R15 replaces the
budget start of R11.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R13
     - With the dead flag in the selection key, an all-zero candidate with
       one RNTI keeps four live paths at every CRC bit, because the live
       parents' children outrank every dead child. Four paths pass and a
       false DCI is reported. Noise behaves the same way.
     - wrong result
     - The key is (metric, parent rank, child bit). Dead paths compete on
       metric alone, and the alive masks only decide the verdict and the
       early end.
     - ``all_zero_cce``, the model's all-zero self-test (eight sizes from 1
       to 140 bits at every level where K is no larger than E, each decoded
       with eight random RNTIs, one RNTI per decode), the model's noise-only
       checks with one and eight RNTIs, and the decode unit bench case
       ``all_zero_one_rnti``. With fast nodes a model that ranks dead paths
       last passed the noise-only and all-zero checks too, so the fault is
       caught by the decode bench's path-by-path comparison of metrics and
       alive masks with the model, not by the false-alarm counts
   * - R14
     - The timeout expired before a late occasion's first beat. The block
       then dropped up to the next ``tuser`` beat, which was the late
       occasion itself, so it bound to the next descriptor and every later
       job slipped by one.
     - wrong result
     - ``tuser[8:1]`` carries the occasion number on the first beat and the
       descriptor gives the number it expects. A behind occasion is dropped,
       and an ahead one ends the waiting job as UNDERRUN. The timeout counts
       only after an occasion's first beat.
     - ``late_occasion``, ``occasion_late_after_timeout``,
       ``occasion_skipped``, ``occasion_behind``, ``occasion_wrap`` and the
       soft buffer bench's occasion cases
   * - R15
     - A prefetched job's OSD budget ran while it waited about 200,000
       cycles for its occasion, so every OSD attempt was refused.
     - target miss
     - The budget counts from the later of the job's first beat and the
       cycle the previous job left the scheduler (Decoder algorithm, section
       OSD).
     - ``osd_late_occasion``, whose occasion comes 60,000 cycles after the
       previous job with a budget of 20,000 that fits only from its first
       beat, ``osd_budget_behind_job``, whose budget of 12,000 fits only
       from the exit of a job of four long attempts, and ``make perf`` for
       the test plan's job end to end
   * - R16
     - The expected last beat came without ``tlast`` and the next beat was
       the next occasion's ``tuser`` beat. Dropping up to ``tlast`` threw
       that occasion away and shifted every later job by one.
     - wrong result
     - Dropping ends at a ``tlast`` beat or just before a ``tuser`` beat,
       which starts the next occasion.
     - ``missing_tlast``, ``missing_tlast_extra``, ``missing_tlast_numbered``
       and the soft buffer bench case of a missing ``tlast`` followed by the
       next first beat
   * - R17
     - Two held jobs with 20 OSD-eligible pairs each need 40 table entries,
       but the store had 20, so a retry could read another code's table.
     - data corruption
     - The store has 40 entries, 20 for each job parity (Decoder
       algorithm, section OSD).
     - ``osd_two_jobs_held`` and the table store bench. ``abort_in_osd``
       and ``reset_in_osd`` cut an attempt of job 0 and then recover a frame
       by OSD in the next job, which must not read job 0's table

A reading of the later changes
------------------------------

Three changes to the architecture came after the readings above: the
fast-node list decoder, the OSD class table, and the split of the scheduler
with the OSD queue's admission by budget. We read them in the same way,
against the requirements and the plan as it stands, and found one fault:

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R18
     - Job j leaves the scheduler at cycle 0xFFFF_0000 of the 32-bit
       counter, and job j+1's first beat starts its occasion 425,000 cycles
       (1 ms) later, at 0x0005_7C28 after the wrap. Taken as the larger
       value, the later of the two is the exit, so the budget counts from
       1 ms before the occasion and a budget of 24,000 skips every attempt
       of the job. A compare modulo 2\ :sup:`32` fails in the same way when
       the gap passes 2\ :sup:`31` cycles (5.05 s), as after an idle
       carrier.
     - minor
     - Fixed. ``rwb_budget_origin`` compares modulo 2\ :sup:`32` while the
       exit is less than 2\ :sup:`30` cycles old, which the 1 ms case
       above is. A stale flag, set 2\ :sup:`30` cycles after the exit and
       at reset, then makes the first beat the origin. A first beat
       precedes the exit by the previous job's decode time at most
       (Microarchitecture, Cycle budget)
     - the ``budget_origin`` proof, from a free counter value with gaps of
       any length by k-induction, and ``a_origin_later`` of
       ``rwb_budget_origin_chk`` in every simulation. No simulation comes
       near a gap of 2\ :sup:`30` cycles

The fast-node decoder showed no fault. We worked a full list into every node
kind at its smallest and largest size, a stop at the end of a node that is
followed by a RATE0 node, CRC bits inside RATE1 and SPC nodes, more RATE1
splits than the list needs, saturated metrics, and an abort or a reset in a
split loop. The node program has at most 50 nodes over every allowed pair
(140 bits at AL8 and AL16), within its 64 entries. The largest RATE1 and SPC
nodes read eight position words, which are in ten cycles after their LLRs,
while their preparation and splits take 24 cycles. The plan's figure of 645
cycles for N = 512 and K = 164 (48 nodes, 126 steps and 112 splits) is the
AL4 code. The AL8 and AL16 codes of that size have 50 nodes and 132 steps,
which the plan's costs put at about 656 cycles, well within 1,100. These
cases are covered by ``stop_before_rate0``, by the decode bench cases
``smallest_nodes``, ``largest_nodes_crc_in_rate1``,
``largest_rate0_smallest_dci``, ``crc_in_spc_even``, ``crc_in_spc_odd``,
``rate1_splits_exceed_list``, ``all_dead_early_end`` and
``metric_saturation``, by the list proof with its covers of a stop and a
reset of a full list, by the model's check of every allowed pair, and by
``abort_decoding``, ``traffic_reset`` and ``make perf``.

The OSD class table showed no fault. A write of a class's threshold and
floor was placed inside an attempt of that class, after the attempt had
taken its setting and before its last RNTI, the only one that passes, was
scored. The attempt kept the setting it had taken. Placed before the
attempt, the same write took effect for it, and the next job's attempt took
it too. The acceptance test stays within 32 bits, because score and total
are at most 512 x 127 = 65,024, so a floor above that rejects every attempt.
Covered by ``osd_write_in_attempt``, ``osd_class_thresholds``,
``osd_reset_values``, ``registers``, ``abort_in_osd`` and ``reset_in_osd``.

Apart from R18 the scheduler split showed no fault. We worked these cases:

- 48 eligible decodes of eight RNTIs, whose list decodes end several times
  faster than their attempts, so that most of them wait in the queue at once
  (``osd_queue_full``, all 48 attempted);
- a finite budget held behind a long job (``osd_budget_behind_job``);
- budgets with only high bits set (``osd_budget_wide``) and a pause of
  140,000 cycles after a first beat that must spend a budget of 100,000
  (``osd_budget_slow_occasion``). An attempt costs at most 6,400 cycles with
  the reserve, so the elapsed count plus the cost fits in the budget's 32
  bits unless the origin is wrong as in R18;
- an abort swept in 20-cycle steps over 80 runs, and a reset over 20, from
  the eligible decode's list end through the OSD recovery, while list
  dispatch waits for the recovery's done, to the attempt
  (``abort_in_osd_recovery``, ``reset_in_osd_recovery``), each followed by a
  job whose decodes would show a stray done;
- an abort swept cycle by cycle over 61 runs across the report of an
  attempt that passes, its record update and the job's hand-off to
  write-back (``abort_at_osd_report``);
- the 40 table entries, which hold two jobs of 20 eligible pairs, the most
  that four sizes of up to 56 bits at five levels give
  (``osd_two_jobs_held``).


Adaptive list escalation
------------------------

Adaptive list escalation changes the decode path, the scheduler, the
descriptor, the records and the registers. Its plan was read in the same way
before design work, against the requirements and the specifications of
release 1.0, and four faults were shown. The lanes' lockstep, the lane count
per N and the time of four AL1 recoveries were found as planned.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R19
     - Pair P of six AL1 decodes in slot 0, pair Q built in slot 1 and pair
       R waiting. The last group's decode d5 escalates. The slot was freed
       when that escalation started, and R's scan overwrote slot 0's
       position rows while d5's eight-path decode still read them, so d5's
       syndrome, payload and record were wrong.
     - data corruption
     - A pair's construction slot is held until its last decode is done,
       escalations included. An abort that cancels pending escalations
       frees their half and slot in its sweep.
     - ``adaptive_construction_wait`` (seeds 1 and 2, the second from a
       random state), in which most pairs' last decode escalates while the
       pair after next waits for a slot, and the slot checks of
       ``rwb_sched_dispatch_chk`` (``a_start_slot_held``,
       ``a_escalation_slot_held``, ``a_build_not_escalating``) in every
       run. ``adaptive_abort`` cancels
       pending escalations. The proofs ``record_once_adaptive`` (scheduler
       alone, 48 candidates) and ``record_path_adaptive`` (with the
       duplicate filter, OSD queue and result buffer, up to 4 candidates)
       prove one record per candidate from its final decode with
       ``adaptive`` free
   * - R20
     - AL1 with A = 84 (K = 108 = E, N = 128) has 32-wide RATE1 nodes. At
       two paths such a node has one split, so its node end came two cycles
       before the node's last position word, and the unread positions
       counted as frozen, which dropped payload and CRC bits.
     - wrong result
     - At two paths the node end waits for the node's last position word,
       and the two-path cycle counts include the wait.
     - ``adaptive_fast_nodes`` (AL1 with A = 84 and 76, AL2 with 60 and
       AL4 with 120 bits) at the top level, the decode bench cases
       ``al1_a84_k108``, ``rate1_spc_n128`` and ``tiled_rate1_spc`` path by
       path against the model, and ``a_end_after_rows`` of
       ``rwb_list_manager_chk``
   * - R21
     - One group d0 to d3, d1 escalates, d2 failed and is queued for OSD,
       and an abort lands during d1's eight-path decode. The abort rules of
       release 1.0 take the final decodes as a prefix of decode order, which
       this outcome is not, so a correct design fails the testbench or final
       outcomes are thrown away. The OSD queue order is no longer decode
       order either.
     - wrong result
     - The grouping depends on the candidate table alone. Outcomes become
       final group by group, first the lanes that do not escalate in lane
       order, then each escalation in lane order (Decoder algorithm,
       Adaptive list escalation). The abort rule and the OSD queue follow
       that order, and the model gives each decode's group, lane and
       escalation flag.
     - ``adaptive_abort`` (seeds 1 to 19, across the first group's
       two-path decode, each escalation, the OSD attempts and the next
       groups), ``adaptive_lane_mix`` (OSD queue in the order of final
       outcomes), ``adaptive_traffic_abort`` and the model's self-tests of
       the final order and the abort points. Covered in part: aborts land
       where their cycle counts put them, not at chosen points of the order
   * - R22
     - The candidate target was taken at eight paths only. An escalated
       N = 512, K = 164 candidate takes about 417 cycles at two paths and
       645 at eight, plus the hand-over, about 1,070 cycles against 1,100.
     - target miss
     - The candidate target holds in adaptive mode for an escalated
       candidate, from its two-path start to its eight-path verdict, and the
       escalation verdict is formed in the CRC check's ranking cycle.
     - ``make perf``: 1,063 cycles for the decode bench's
       ``perf_escalated_lane0`` case (``PERF escalated_cycles``), from the
       two-path start to the eight-path verdict, against 1,100

The reading could not bound the test plan's job in adaptive mode, because
the threshold rule is set for accuracy and does not limit how many
noise-only candidates escalate. With all 45 noise candidates escalated the
estimate is near 24,000 cycles, so the job target in adaptive mode is
measured at the reset thresholds (``make perf``).

Early rejection of noise-only candidates
----------------------------------------

Early rejection changes rate recovery, the list manager's node end, the
CRC check, the scheduler, the OSD queue's admission, the descriptor, the
records and the registers. The plan was read again with it before design
work. The registered multiply and the node-end compare fit the clock, S
fits 16 bits, and a decode of all-zero values is never rejected. Five faults
were shown and the plan was fixed for each.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R23
     - AL1 class 0 holds A = 12 (rate 0.33) and A = 40 (rate 0.59), whose
       1% points are about 3 dB apart. A threshold set in the 1-in-1,000
       tail of correct A = 40 decodes lies in the bulk of correct A = 12
       decodes at their own 1% point, so common short DCIs were rejected.
       ``ESC_THRESHOLD``, measured at 40 and 60 bits, had the same fault.
     - lost grants
     - Each class is measured at its smallest size (12 or 41 bits) and at
       the test sizes, each at its own SNRs, and the largest value holds.
       ``ESC_THRESHOLD`` is measured again the same way, and accuracy with
       the bit is measured at A = 12 and 41 as well.
     - ``make reject-thresholds`` and ``make esc-thresholds`` at 12, 40, 41
       and 60 bits, and ``make accuracy-reject`` at those sizes
   * - R24
     - AL1 with A = 40 at list-8's 10% point. The frames that list-8 loses
       end with noise-like metrics, so the gate rejects most of them, and
       had rejection barred OSD, the attempts that recover them would
       never run.
     - target miss
     - A rejected decode stays eligible for OSD by the usual rules, and the
       OSD targets are measured with the bit set.
     - ``make osd-targets-reject``, and ``reject_osd`` (a rejected
       candidate that passes by OSD and one skipped by the budget)
   * - R25
     - An adaptive job with the bit. A frame that eight paths decode loses
       its correct path early in a two-path lane, whose wrong paths gather
       noise-like metrics until a CRC bit kills them. The gate rejected the
       lane instead of escalating it, and a threshold loose enough to keep
       those frames, shared with eight-path decodes, weakened their gate.
     - weak feature
     - Only eight-path decodes, escalations included, are tested. Two-path
       lanes are never rejected.
     - ``reject_adaptive_two_path`` (threshold 0, no lane rejected),
       ``reject_escalations`` (noise lanes escalate and their escalations
       are rejected with both flags), the decode bench's
       ``reject_escalation`` group (a four-lane two-path decode at threshold
       0 with no lane rejected, and a rejected escalation), the proofs of
       the list manager with two-path lanes (``a_reject_two_path_never``,
       with the flag free at two paths, so the manager's own guard is
       proved), and ``make reject-thresholds`` with and without
       ``adaptive``
   * - R26
     - An adaptive job with OSD and an AL1 pair of noise. Decodes shorter
       than recoveries leave a half free whenever a recovery ends, so list
       recovery, which has priority, never leaves rate recovery idle until
       the job's last group. An attempt admitted early waited for every
       later recovery while its cost allowed for none, and the job ended
       past its budget. Release 1.1 has this fault in four-lane groups.
     - budget overrun
     - An admitted attempt is checked against the budget again in every
       cycle until its re-fetch is granted, with the same cost and the
       elapsed count of that cycle, and skipped with ``osd_skipped``
       records once it no longer fits. This applies to every job.
     - ``reject_osd_recheck`` and ``reject_osd_recheck_adaptive`` with the
       testbench's budget-end check, ``reject_osd_recheck_abort``, the OSD
       queue bench's long re-fetch waits, ``a_refetch_fits`` of
       ``rwb_osd_queue_chk`` in every run, and the ``osd_queue`` proof of
       ``make formal`` with fault row F21
   * - R27
     - AL4 with A = 40 near its 1% point. Doubling the demapper's gain
       clips about a quarter of the 6-bit values, so S grows 1.73 times
       while the offset, made of small wrong-sign values, doubles. The
       ratio of the same frames rose about 16%, and in the 1-in-1,000 tail
       the loss grew several times.
     - lost grants
     - The ratio is not taken as scale-free. Thresholds are measured at the
       nominal soft-value scale and at twice it, and the largest value
       holds.
     - ``make reject-thresholds`` at both scales
   * - R28
     - A PBCH job with one block of 864 zero soft values (a blanked SSB).
       Every metric stays 0, ties keep the all-zero path at rank 0, and with
       the zero preset and no RNTI its syndrome is 0, so it passed with
       metric 0 and the cell's scrambling sequence as its MIB. Early
       rejection cannot catch it (limit 0, offset 0), and the OSD floor
       applies only to OSD.
     - wrong result
     - A PBCH outcome, from list decoding or OSD, passes only when the
       block's S is at least ``PBCH_FLOOR``, whose reset value is set so
       that at most one block in 10,000 at list-8's 10% point falls under
       it.
     - ``pbch_floor`` (an all-zero block, blocks at the floor and one
       under it, the floor written between jobs), the decode bench's PBCH
       floor cases, ``a_pbch_pass_floor`` of the CRC check's checker and
       the OSD queue's floor assertion in every run, and ``make
       pbch-floor``
   * - R29
     - Two PBCH entries at slot 0 with cell IDs 17 and 18. They merged and
       shared one decode, the CRC covers the scrambled payload and passes
       either way, and both records read PASS with different MIBs, of
       which at most one matches the demapper's descrambling.
     - wrong result
     - Entries merge only when slot, cell ID and L_max all match. An entry
       that repeats an earlier valid entry's slot with another cell ID or
       L_max gets INVALID 0x17, and dispatch also compares cell ID and
       L_max when it merges.
     - ``pbch_checks`` (identical repeated entries merged with identical
       records, another cell ID or L_max INVALID, cell IDs 1008 and 1023,
       a block past ``num_cce``), ``pbch_traffic_*``, and the descriptor
       check's and dispatch's checkers
   * - R30
     - The plan took PBCH's floating-point comparison from py3gpp, whose
       polar decoder is plain successive cancellation and ignores the list
       size, about a decibel behind CRC-aided list-8 at K = 56. A
       fixed-point decoder well outside the 0.2 dB target would have
       passed, and the test plan called it a list-8 decoder.
     - target miss undetected
     - The comparison is the model's own double-precision CRC-aided list-8
       mode with the zero preset. py3gpp's decoder serves only as a
       high-SNR check, and the test plan says what each check against
       py3gpp compares.
     - ``make accuracy-pbch`` against the model's floating-point list-8,
       and the test plan's wording
   * - R31
     - The test plan's job with and without ``early_reject``. Its 24
       eligible 40-bit candidates ask for about 40,000 cycles of OSD
       against a budget of 24,000, so both runs end within one attempt of
       the budget, and a shorter job cannot show.
     - weak feature, unshowable aim
     - The saving is shown as more OSD attempts completed and fewer
       ``osd_skipped`` records in the same budget, and with OSD disabled
       the job with the bit must be shorter.
     - ``make perf`` in the four combinations of ``adaptive`` and
       ``early_reject``, with OSD enabled and disabled, with attempt and
       skip counts
   * - R32
     - AL1 at A = 84: K = E = 108, N = 128, and shortening pre-freezes
       exactly the 20 frozen positions, so no node end has a counted frozen
       position and the offset stays 0. No boundary rejects anything there,
       and at A = 73 only 11 positions count.
     - weak feature, unreachable aim
     - A size with fewer than 32 counted frozen positions is exempt from
       the aim and named in the documents.
     - ``make reject-thresholds``, which prints each measured size's count
       and whether it is exempt, and the decode bench's exempt case (AL1
       at A = 84 with the bit, never rejected)

Faults found in the built block
-------------------------------

Three faults were found after the features above were built, by cases run
against the specification and by recounting a target on fresh trials.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R33
     - An abort with a descriptor read in flight, a job waiting for its
       occasion or an occasion streaming. The job engine held the abort
       until its fetch sequence was idle and registered it once more, so
       the soft buffer and the scheduler saw it two or more cycles late.
       A job whose read was in flight bound unmarked and took the next
       first beat, a waiting job took a first beat offered in w + 3 or
       w + 4, a streaming job counted the beat of w + 3, and a decoding job
       started every decode while the next descriptor's read was held.
     - wrong result
     - Fixed. The register pulse marks every held job outside write-back
       in its own cycle, a read in flight included, whose bind then
       carries the mark and takes no beat. The pulse clears ``tready`` and
       withdraws a decode or escalation start in the same cycle
       (Microarchitecture, Job engine and Soft buffer).
     - ``abort_in_read``, ``abort_in_read_other``, ``abort_waiting`` and
       ``abort_waiting_other`` (first beat from w + 1 to w + 6),
       ``abort_streaming`` (w + 1 to w + 6), ``abort_decoding_read_held``
       and ``abort_underrun_waiting``, 16 of whose 26 runs failed before
       the fix, and the checkers' abort properties. Covered in part: the
       number of decodes kept by an abort is checked only as a prefix
   * - R34
     - A unit laid out alone took the synchronized reset on ``rst_n``,
       which the constraints made a false path for every design, so the
       release to the unit's control flops was timed at recovery and
       removal in no layout.
     - timing unchecked
     - Fixed. ``rst_n`` is a false path only where it reaches the
       synchronizer. In a unit it has an input budget of 50 ps to half the
       period, and the layout check fails a unit without recovery and
       removal slack at both corners.
     - ``make pnr``, whose check failed a layout of ``rwb_result_buffer``
       made with the old constraints. Covered in part: the top's reset tree
       is budgeted, not laid out
   * - R35
     - The OSD target run chose each threshold as the largest within the
       false-alarm limit on its noise trials and counted the target on the
       same trials, so it could not fail. Fresh trials at those thresholds
       gave up to 35 false alarms in 200,000 candidates at AL1/40.
     - target miss undetected
     - Fixed. Thresholds are chosen within half the limit on a tuning set
       of seeds, and the limit is counted on a disjoint fresh set. The
       reset values were lowered to the new choice.
     - ``make osd-targets`` (outside CI), with 200,000 candidates per pair
       in each set
