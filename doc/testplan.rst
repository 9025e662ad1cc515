Test plan
=========

Every test is self-checking. Expected values come from the reference model
or from the specification, and a test that cannot run fails. ``make test``
runs the model self-tests, the unit benches and the top-level scenarios
below with fixed seeds and assertions on, and each top-level run adds random
stalls on every port unless the scenario turns them off. The top-level list
(``dv/tests/top_tests.txt``) holds 278 runs of 147 scenarios, 44 of them
in the adaptive scenarios, 46 in those of early rejection, 25 in the PBCH
scenarios and 28 in those of the rejection boundary. The tables
below give every run by its seed. Nine more scenarios run only in
``make perf``. The checks listed under Not done are not in this release.

Model self-tests
----------------

``make test-model`` runs the model's pytest suite (``dv/model/tests``):

- the RNTI-masked CRC against py3gpp's CRC encoder for 18 sizes from 1 to
  140 bits;
- at AL8 and AL16 only, where rate matching repeats, the information set
  against py3gpp's reliability ranking, the encoder and rate matching
  against py3gpp's, and the floating-point rate recovery against py3gpp's;
- at every level, for each of those sizes with K no larger than E, the
  polar transform against py3gpp's encoder, and a noise-free codeword
  through our rate matching and recovery decoded by py3gpp's SC decoder with
  our frozen set;
- the floating-point and bit-exact decoders against py3gpp's polar decoder
  at an Es/N0 of 6 dB for four size and level pairs at AL8 and AL16, three
  trials each. py3gpp's decoder is plain successive cancellation and
  ignores the list size it is given, so this shows only that all three
  return the sent word at high SNR. Accuracy is measured against the
  model's own double-precision CRC-aided list-8 decoder;
- the frozen set at every level against our own reliability-sequence rule,
  and the puncturing and shortening switch at AL1 and AL2, without py3gpp;
- the occasion-number comparison: an ahead number ending the waiting job and
  a MALFORMED one, behind occasions dropped to their ``tlast`` or to the next
  first beat, the wrap from 255 to 0, the split between 127 and 128, and a
  first beat kept after a timeout;
- the duplicate-removal rule on record pairs: confidence, index and OSD
  order, the lowest winning index, and pairs that differ in level, CCE
  range, size, payload, RNTI or outcome;
- the node program of every allowed (A, AL) pair: the nodes tile the code
  in ascending order, each node holds its rule and is no larger than its
  limit, its parent matches no rule, a node of size 1 is a leaf, padding
  counts as frozen, and the longest program has 50 nodes. The same checks
  run on 2,100 random information sets of 1 to 128 positions;
- the bit-exact fast-node decoder against a slow implementation written
  from the node rules (``dv/model/tests/reference_fast_decoder.py``), every
  path's metric, alive mask and payload and the offset and early end, on 360
  random codes of 4 to 128 positions and on six PDCCH codes at AL1 and AL2
  from -3 to 6 dB. The random channels include all-zero and small-integer
  LLRs, so that ties in the order and zero magnitudes occur;
- metric saturation at 4,095 ahead of the first split;
- the bit-level decoder (one leaf at a time, kept for the accuracy
  comparison) against a plain transcription, path by path, at AL1 and AL2;
- encode and decode round trips at 12 dB and at 10 dB, the latter through
  py3gpp's encoder and rate matching at AL8 and AL16, record, status and
  descriptor packing, the descriptor checks and the stream binding rules of
  the block model;
- the noise-only false-alarm checks with one RNTI (at most 2 passes in
  2,000 candidates at AL1 to AL8) and, for the fast nodes, with one and with
  eight RNTIs (no pass in 3,000 candidates each, at all five levels with 20 to
  140 bits), so that CRC bits cannot steer the selection (R13). The
  all-zero rule;
- OSD: the basis and transform against galois' reduced row echelon form of
  the sorted generator columns and ``R * G_B = I``, every winner re-encoded
  through the polar transform with frozen bits 0 and a consistent CRC, every
  score of one attempt against order 0 and all single flips re-encoded one by
  one, a frame at 8 dB recovered exactly, a flipped most reliable position
  repaired by order 1, all-zero soft values rejected by the floor, the
  stable sort on tied reliabilities, and the job rules (eligibility, the
  member's lowest passing score, budget 0, a budget that fits, both
  forms in between, and an attempt that costs more than the whole budget
  refused for sure);
- held jobs: an abort in the n-th OSD attempt keeps the final records and
  makes the eligible members of that decode and of the queued ones ABORTED,
  an abort after the last outcome changes only the completion, and a reset
  in list decoding, OSD or duplicate removal writes nothing. Runs are
  refused where the held job is not the only one posted, where its occasion
  does not end at the ``wait_stream`` beat, or where a reset after the
  occasion has no hold. A cut hold, and a reset in write-back placed by the
  bus, mark every record and status line of the job as a line that may keep
  its earlier contents;
- the decodes of an abortable job numbered in the order they run, with the
  members that OSD decides, and the reset probe's vectors equal to those of
  its reset run up to the event;
- the abort timing scenarios: held beats and the new steps kept through the
  vector folder, a waiting job that takes the first beat only when it is
  offered in w + 1, and seeds outside the sweep refused;
- duplicate removal applied to both forms of a budget-dependent record, an
  OSD form in a pair taking its own flag, and a scenario refused where one
  decode's form would change another decode's flag;
- the counters: what a job adds from its status record (each stream flag
  once, ``WRITE_ERROR`` never, a header that failed its checks adding only
  the job and, for completion MALFORMED alone, the malformed count, an
  abandoned OSD attempt counted once), a MALFORMED job aborted while it
  waits for its occasion, the 32-bit wrap, every counter at 0
  after a reset with the cut job adding nothing, and the counters of every
  counter scenario equal to the sum over its status records. The values of
  reads placed 1, 2 and 5 cycles after a status response and during a job,
  and the refusal of placed reads that depend on timing;
- adaptive decoding (``test_adaptive.py``): the lanes per code length and
  the groups of a job, each two-path lane against its decode alone and the
  two-path decoder against a slow implementation, the escalation rule at
  thresholds 0, 65,535 and the boundary, class by class, the flags and the
  escalation count, the order of final outcomes, the OSD queue in that
  order and the abort points as prefixes of it;
- early rejection (``test_reject.py``): the limit as the floor of the
  product, S taken over the soft values before repetition, the rule at a
  node end, rejection at the last node over a pass and together with an
  all-dead end, thresholds 0 and 0xFFFF, S = 0, each class's own threshold,
  no test at two paths, both flags on a rejected escalation, one rejection
  for merged members, jobs without the bit unchanged in both modes, OSD of
  a rejected decode with the flag kept, the budget rules, rejections counted
  once per decode (aborts included), the register table and its reset
  values, the layout of the new fields, the refusal of a threshold write
  while a job is posted, and ``rejections.txt``;
- PBCH (``test_pbch.py``). Against py3gpp: the Gold sequence against its
  PBCH sequence for seven cell IDs, the interleaver pattern against the one
  in its BCH encoder, CRC-24C with the zero preset against its CRC encoder,
  and the model's PBCH encoder against its BCH encoding, bit for bit over
  the 864 coded bits, for L_max 4, 8 and 64 with the three last bits at
  zero, the only case py3gpp encodes. The payload stage against py3gpp's
  BCH decoding on noise-free blocks at L_max 8, the only L_max it
  descrambles: the BCCH-BCH bits, the SFN's four LSBs and the half-frame
  bit. Without py3gpp: the payload stage as the inverse of the encoder for
  both L_max flags and random last bits, the unscrambled positions, the
  scrambling offsets ``v * M``, and the zero-preset code. The job rules:
  checks 0x12, 0x16 and 0x17 (against earlier valid entries only), a
  header with any ``num_rnti``, merging by slot with identical records,
  payload, RNTI, size and level fields of the records, no duplicate
  removal, a block of zero soft values that passes with metric 0 at floor 0
  and fails at the reset floor, the floor at S and S + 1, OSD of every
  failed block whatever ``osd_rnti_mask`` holds and with the floor, the
  adaptive and rejection modes, the ``PBCH_FLOOR`` register and its reset
  value against the package;
- the floating-point OSD (``test_osd_float.py``) against galois and a
  brute-force order-1 search, and the accuracy script's SNR grid
  (``test_accuracy.py``).

Unit benches
------------

.. list-table::
   :header-rows: 1

   * - Bench
     - Covers
   * - ``dv/unit/decode``
     - the decode path against the model, path by path and metric by
       metric, at N = 32 to 512, with the node program in the vector file:
       clones sharing pointers, slot reuse, a CRC bit that kills a survivor,
       the early end, all-zero LLRs with one and eight RNTIs, noise with one
       and eight RNTIs, two RNTIs on one path, metric saturation, the
       re-rank after a frozen tail, reset in mid-decode. Every node type at
       its smallest and largest size, CRC bits inside RATE1 and SPC nodes,
       an SPC node with even and with odd parity, a RATE1 node whose splits
       overflow the list, and random codes over every allowed (A, AL) pair.
       Two-path decodes in groups of one, two and four lanes, with passes,
       noise, early ends, merged members, escalations that pass and fail,
       thresholds 0, 65,535 and between, wide RATE1 and SPC nodes
       (``rate1_spc_n128``, ``al1_a84_k108``, ``tiled_rate1_spc``), back to
       back groups and random groups. Early rejection at the first node end,
       partway in one decode and in three merged members, at the last node
       over a CRC pass, together with an all-dead end, at thresholds 0,
       0xFFFE and 0xFFFF, with the bit clear, with S = 0, with the limit at
       the final offset and one below, and in a four-lane group whose
       two-path lanes must ignore threshold 0 while one escalation is
       rejected (``reject_escalation``). A decode must end rejected exactly
       when the model rejects it, after the model's count of node ends.
       Prints the latency of the N = 512, K = 164 candidate, of the ten
       candidate types of the test plan's job, of an escalated N = 512
       candidate (``perf_escalated_lane0``) and of a four-lane group at
       N = 128
   * - ``dv/unit/construct``
     - construction and rate recovery at every level, the puncturing and
       shortening switch, the smallest padded DCI, K = E, and the soft-value
       sum S of every recovery against the model. Every allowed pair is
       built and read back while the other slot builds: its
       parameters, its node program against the model, every position word
       with its CRC rows, and for A <= 56 its OSD table under random ready.
       A reset cuts a build
   * - ``dv/unit/sort``
     - the reliability sorter against a stable sort at N = 32 to 512, with
       all magnitudes equal, all zero or all 127 and with three-level ties.
       Four positions per cycle, random input and read stalls, a new start
       in mid-input and in mid-placement, reset in mid-sort
   * - ``dv/unit/soft_buffer``
     - every row of the stream binding table, abort, reset in mid-stream,
       gather at every CCE offset and level
   * - ``dv/unit/osd``
     - the OSD against the model's sorted order, pivots and per-RNTI pass,
       score and payload: every size up to 56 bits at every level, a clean
       codeword, all-zero values with and without a floor, two tie cases of
       two magnitudes and two of one, noise with eight RNTIs, a threshold
       rejection, a saturated AL16 candidate and two equal RNTIs. Every
       class entry other than the attempt's own holds the complements of its
       threshold and floor, and the whole table changes after the first
       result, which the attempt must not see
   * - ``dv/unit/lib``
     - FIFO, skid buffer and RAM wrappers under random backpressure
   * - ``dv/unit/bfm``
     - the bus models and the testbench's own checks, the burst split
       included, with cases that must fail
   * - ``dv/unit/dup_filter``
     - duplicate removal with the result buffer against a behavioural
       reference of the pairwise rule, over 300 jobs: small pools of sizes,
       payloads, CCEs and confidences so that duplicates and ties are
       common, two payloads with the same key, OSD rewrites through the OSD
       queue's port, and jobs with removal disabled. Every record is
       written before the filter starts, so its requests are never refused
   * - ``dv/unit/osd_queue``
     - the OSD queue with the result buffer against a behavioural OSD
       engine and the budget and record rules, over 160 jobs: budgets of 0,
       all ones and in between, aborts, resets in mid-job, stalled rate
       recovery, and attempt, skip and abort records checked field by field.
       Two directed jobs hold one decode of two rejected members at
       N = 512 with a budget that fits its attempt at the admission. In one
       the re-fetch grant comes 600 cycles late, so the attempt stops
       fitting and its request is withdrawn (the second admission check,
       R26), and the records keep ``rejected``
   * - ``dv/unit/otab``
     - the OSD table store against a copy of the tables written: every
       entry of both parities written and read back, writes and reads that
       always wait on each other with neither waiting more than 24 cycles,
       random traffic with gaps, a reset in a write and in a read, and a
       write and a read of one entry in the first cycle after the release

Rejection boundary and PBCH
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The decode bench gives every node of its program the model's ``F_node``
and every start a (``BASE``, ``SLOPE``) pair, S, the ``pbch`` bit and the
floor. The vector writer checks each decode's verdict against the rule
applied to the model's offset and ``F_j`` trajectory, and at ``SLOPE`` = 0
also against release 1.2's ratio. Each case compares outcome, payload,
metric, confidence and the ``rejected`` flag of every member. A case
marked as the twin of another runs the same values with a test that
rejects nothing, or with another floor, and must take as many cycles.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus and check
   * - ``reject_first_node``
     - rejected at the first node end by ``BASE`` alone
   * - ``reject_after_rate0``, ``reject_after_rate0_kept``
     - noise whose first information node after its largest RATE0 node
       (16 or more counted positions) raises the offset. One pair rejects
       there but would not with ``F_j + 1``, the other passes there but
       would not with ``F_j - 1``
   * - ``reject_last_node_pass``, ``reject_last_node_slope``
     - rejected at the last node end over a path that passes the CRC, at
       ``SLOPE`` = 0 and with a tight pair
   * - ``reject_slope_zero_0`` to ``_3``
     - AL16 decodes at a random ``BASE`` with ``SLOPE`` = 0
   * - ``reject_base_off_slope_ones``
     - ``BASE`` = 0xFFFF and ``SLOPE`` = 0xFFFF never reject, twin of the
       bit clear
   * - ``reject_zero_values_slope``, ``reject_s_zero_noise``
     - S = 0: all-zero values are never rejected, noise with S = 0 is
       rejected at its first rising node end
   * - ``reject_exempt_al1_a84``
     - AL1 at A = 84 (fewer than 32 counted positions) at ``BASE`` = 0 and
       ``SLOPE`` = 0 is never rejected, twin of the bit clear
   * - ``reject_widest_limit``, ``reject_widest_saturation``
     - S = 65,535, ``BASE`` = 0xFFFE, ``SLOPE`` = 0xFFFF on A = 12 at AL16,
       whose last limit needs 42 bits, and on the saturating code. Nothing
       is rejected, twins of the bit clear
   * - ``reject_escalation``
     - a four-lane group whose lane 0 escalation is rejected by a tight
       pair and whose lane 2 escalation has its limit at its offset
   * - ``pbch_pass``, ``pbch_floor_equal``, ``pbch_floor_under``
     - a PBCH block from the model's encoder with the zero preset and the
       single RNTI 0, two identical members, floor at the reset value, at S
       (PASS) and at S + 1 (FAIL, same cycles)
   * - ``pbch_all_zero``, ``pbch_all_zero_floor0``
     - an all-zero block fails under the floor and passes with metric 0 at
       floor 0
   * - ``pbch_noise_*``, ``pbch_snr_*``, ``pbch_reject``
     - noise, which all 24 CRC bits prune, blocks between -11 and -7 dB,
       and a rejected block
   * - ``pbch_two_path_*``
     - one-lane two-path decodes of a passing, an escalated, a noise and
       an all-zero block, at floor 0

The construction bench compares ``frozen_count`` of every node of every
allowed pair with the model, and builds A = 32 at AL8 with
``zero_preset``, after the named pairs and again at the end between builds
of the same pair with the ones preset. Its parameters and its OSD table
must carry an offset of 0.

The ``dv/unit/pbch_payload`` bench drives the payload stage with every
cell ID from 0 to 1,007 under every ``v`` and both L_max flags, corner
words, and 4,000 random inputs, first one per cycle and then with random
gaps. Every output must match the model's payload stage and come a fixed
number of cycles after its input, which the bench prints. Inputs in
flight at a reset give no output. The vector writer also checks the model
against the decoder notes' own reading of the descrambling and the
interleaver.

Top-level scenarios
-------------------

.. list-table::
   :header-rows: 1

   * - Scenario
     - Seeds
     - Covers
   * - ``smoke``
     - 1 (also in Verilator)
     - one fixed job of four 40-bit candidates at AL1 to AL8 on 16 CCEs with
       one RNTI and one DCI
   * - ``random_jobs``
     - 1 to 5 (2 and 4 from a random state, 2 also in Verilator)
     - three random jobs per seed (seeds 1 to 5) over all five levels, up to
       four DCI sizes and one to eight RNTIs, DCIs and noise, random ring
       base and size and random stalls, every record field. A job has 1 to
       12 candidates, and the first job at seed 4 has 1 to 48. The jobs
       carry running occasion numbers from a random start
   * - ``two_jobs_held``, ``ring_wrap``, ``three_short_jobs_wstall``
     - ``two_jobs_held`` 1, ``ring_wrap`` 1 and 2, ``three_short_jobs_wstall``
       1 and 2
     - job ownership and ring order (R2)
   * - ``one_job_held``
     - 1
     - one job held alone, first on parity 0 and then on parity 1, each
       waiting behind a long stream gap, with ``STATUS`` read as one job
       held and not idle both times
   * - ``desc_read_error``, ``status_addr_misaligned``
     - 1 each
     - halting errors (R4)
   * - ``malformed_header``, ``invalid_mixed``
     - 1 each
     - header and candidate checks (R6)
   * - ``early_tlast``, ``tuser_mid_occasion``, ``timeout_mid_occasion``
     - ``early_tlast`` 1, ``tuser_mid_occasion`` 1, ``timeout_mid_occasion`` 1
       and 2
     - UNDERRUN and resynchronisation (R3)
   * - ``missing_tlast``, ``missing_tlast_extra``
     - 1 each
     - OVERRUN, and the next occasion kept with its own descriptor (R16)
   * - ``missing_tlast_numbered``
     - 1
     - occasion 41 without ``tlast`` directly followed by the first beat of
       42, each decoded by its own descriptor
   * - ``occasion_wrap``
     - 1
     - five jobs numbered 253 to 1, with junk in ``tuser[8:1]`` of every
       beat but the first
   * - ``occasion_skipped``
     - 1 and 2 (2 from a random state)
     - ahead numbers: jobs 11 and 12 (MALFORMED) end at the first beat of
       13, job 11 after a stray beat (``UNDERRUN`` and ``SYNC``), and job 20
       ends at 147, which is 127 ahead
   * - ``occasion_behind``
     - 1 and 2 (2 from a random state, 1 also in Verilator)
     - behind numbers: a repeated occasion dropped to its ``tlast``, one
       without ``tlast`` dropped to the next first beat, one 128 behind, and
       one before a MALFORMED job, all without flags
   * - ``occasion_late_after_timeout``
     - 1
     - two jobs held with the timeout on: occasion 0 times out, its rest and
       a resent copy are dropped, and occasion 1 arrives 30,000 cycles late
       and is still decoded by job 1
   * - ``occasion_kept_over_abort``
     - 1
     - the first beat of occasion 2 ends job 1, waits through an abort with
       no job held, and is decoded by job 2, posted after the abort
   * - ``late_occasion``
     - 1
     - an occasion that starts long after the timeout value (R14)
   * - ``reset_mid_stream``, ``reset_in_fetch``
     - ``reset_mid_stream`` 1 and 2 (2 from a random state, 1 also in
       Verilator), ``reset_in_fetch`` 1
     - a reset 20 beats into an occasion (``reset_mid_stream``), and a
       reset while descriptor 0 is read and another in the occasion of job
       1 (``reset_in_fetch``). Descriptor reads are the only requests that
       can be outstanding at these resets, and the stream resynchronises at
       the next ``tuser`` beat (R3, R5)
   * - ``reset_in_writeback``
     - 1 and 2 (1 also in Verilator)
     - a reset while job 0 writes its records under heavy B and W
       backpressure, with three writes open, one of them waiting only for
       B, and a descriptor read in flight. Each line of job 0 must hold its
       record where the memory stored a W beat and the fill elsewhere, the
       next jobs must complete exactly, and no response from before the
       reset may be taken (R5)
   * - ``all_zero_cce``
     - 1
     - an all-zero CCE inside a candidate and as a whole AL1 candidate (R1,
       R13). The generator requires both DCIs to pass and the all-zero
       candidates to fail
   * - ``two_rnti_match``, ``merged``
     - 1 each
     - multiple-match flag and per-member selection, each drawn until the
       model gives the case it names
   * - ``rerank_tail``
     - 1
     - the final re-rank (R8). A shortened 71-bit AL2 candidate ends in
       RATE0 nodes, and its soft values are scaled by ten and clipped so
       that those nodes add penalties. The generator draws until skipping
       the re-rank would change a record of the decode's three members.
       Shortened tails add nothing at the usual soft-value scale, so no
       other scenario reaches this
   * - ``stop_before_rate0``
     - 1
     - 16 noise candidates of one RNTI over all five levels, each drawn until
       its decode ends early at a node that a RATE0 node follows and whose
       FAIL metric that node's penalty would change. The generator compares
       the model with a copy of it that lets the RATE0 node's metric update
       through after the stop
   * - ``repetition``, ``punct_short_switch``, ``smallest_dci``
     - 1 each
     - rate-matching corner cases of the requirements. The generator
       requires repetition for every candidate of ``repetition``, the mode
       switch and a changed node program across it in
       ``punct_short_switch``, and a node program that the padding changes
       for every size below 12 in ``smallest_dci``
   * - ``write_error``, ``disable_idle``, ``registers``
     - ``write_error`` 1, ``disable_idle`` 1, ``registers`` 1 (also in
       Verilator)
     - write errors, the quiet stop, the register map and counters, and in
       ``registers`` the reset value and read-back of every register, the
       OSD class, ``ESC_THRESHOLD`` and ``REJECT_THRESHOLD`` tables and
       ``CNT_ESCALATIONS`` and ``CNT_REJECTIONS`` included
   * - ``abort``, ``abort_decoding``
     - ``abort`` 1, ``abort_decoding`` 1 and 2
     - abort during the stream and during decoding, checked by properties
       because which candidates end ABORTED depends on timing
   * - ``abort_in_osd``, ``reset_in_osd``
     - ``abort_in_osd`` 1, ``reset_in_osd`` 1 and 2 (2 from a random state, 1
       also in Verilator)
     - an abort, and a reset, 3,000 cycles after the last beat of a job
       whose second decode has a list pass for RNTI 0 and an OSD attempt
       over RNTIs 1 to 7 at N = 512, followed by a noise decode that queues
       for OSD. The list decodes before the attempt end well before that
       point and the attempt streams at least 3,584 positions after them, so
       the event meets the attempt. The abort leaves both list passes and
       ABORTED records for the attempted member and the queued one, with one
       OSD attempt and no OSD pass in the status. The reset leaves every
       line of the job at its fill. The next job is posted right after the
       abort's response, or after the reset, and must recover job 0's AL4
       DCI at AL1 by OSD without flagging it as a duplicate of job 0's AL4
       record
   * - ``abort_in_dup``, ``reset_in_dup``
     - ``abort_in_dup`` 1, ``reset_in_dup`` 1 and 2 (2 from a random state)
     - an abort, and a reset, in the duplicate removal of a job of 48 merged
       AL8 and AL16 passes of one DCI, placed 1,750 cycles after its last
       beat with no stream stall. The abort leaves the records of the plain
       run with 24 duplicates and an ABORTED status, the reset leaves the
       job's lines at their fill, and the next job's AL8 pass of the same
       DCI must not be flagged. In the run that placed the event, records
       and status were as specified for an abort from 1,100 to 1,925 cycles
       and the first record write came at 1,939. Seed 2 of both reset cases
       starts from a random state
   * - ``records_cross_4k``
     - 1
     - three jobs of 20 records that start five records below a 4 KiB
       boundary, end exactly on one, and start on one, so the record bursts
       are cut at the boundary
   * - ``osd_recovers``
     - 1
     - two 56-bit AL1 frames that list decoding loses and OSD recovers,
       next to a list pass
   * - ``osd_threshold_reject``
     - 1
     - an OSD winner with matching free bits but a score over
       ``OSD_THRESHOLD``
   * - ``osd_all_zero_floor``
     - 1
     - four candidates on all-zero CCEs, attempted and rejected by
       ``OSD_FLOOR`` (R7)
   * - ``osd_ties``
     - 1
     - soft values of two magnitudes, so the sort orders most positions by
       index, with a frame that only OSD recovers
   * - ``osd_two_jobs_held``
     - 1
     - two held jobs with 20 OSD-eligible pairs each, all attempted, with a
       frame that only OSD recovers in each (R17)
   * - ``osd_budget_zero``, ``osd_budget_fits``
     - 1 each
     - budget 0, where every eligible member gets ``osd_skipped``, and a
       budget that fits every attempt, both with exact records
   * - ``osd_late_occasion``
     - 1
     - a job whose occasion comes 60,000 cycles after the previous job has
       left, with a budget of 20,000 cycles that its attempts fit only when
       counted from its first beat (R15)
   * - ``osd_budget_partial``
     - 1
     - a budget of 12,000 cycles, where each eligible decode's records may
       take the attempted or the skipped form
   * - ``osd_class_thresholds``
     - 1
     - an AL1 40-bit and an AL1 56-bit frame lost by list decoding whose OSD
       winners lie between 1,664 and 3,500, with class 0 at 3,500, class 1
       at 1,664 and every other class at 0, so only the 40-bit frame is
       accepted, and each outcome would turn with the other class's entry
   * - ``osd_reset_values``
     - 1
     - no OSD register written, with an AL1 40-bit frame that OSD recovers
       only through class 0's reset threshold of 4,096 and an AL1 56-bit
       frame recovered at class 1's reset threshold of 1,536
   * - ``osd_write_in_attempt``
     - 1
     - an AL1 56-bit frame lost by list decoding that OSD recovers only for
       RNTI 7 of eight, with class 1 loose (threshold 65,535, floor 0). Class
       1 is made strict 1,100 cycles after the last beat, after the attempt
       has taken its setting and before its last RNTI is scored, so the
       frame must still pass. The next job repeats the frame and must fail
   * - ``osd_queue_full``
     - 1
     - 48 AL1 decodes of eight RNTIs on 48 CCEs, all eligible, with an open
       budget. The list decodes end several times faster than the attempts,
       so most of the decodes wait in the queue at once, and all 48 are
       attempted. The last one queued recovers a frame that list decoding
       lost
   * - ``osd_budget_wide``, ``osd_budget_behind_job``
     - 1 each
     - four jobs with budgets of 2\ :sup:`25`, 2\ :sup:`28`, 2\ :sup:`31`
       and 0xC000_0000, each with a frame that only OSD recovers, and a job
       with a budget of 12,000 cycles held behind four attempts of about
       5,000 cycles each, so that its attempt fits only when the budget
       counts from the previous job's exit
   * - ``osd_budget_slow_occasion``
     - 1
     - a job whose occasion pauses 140,000 cycles (over 2\ :sup:`17`) after
       its first beat, with a budget of 100,000, so its attempt must be
       skipped, after a job that recovers the same frame with an open budget
   * - ``dup_al8_al16``
     - 1
     - one DCI sent at AL16 and found again by two AL8 candidates on the
       same first CCE, which form one decode and are not duplicates of each
       other. AL16 has the higher confidence and is kept
   * - ``dup_three_levels``
     - 1
     - one DCI found at AL4, AL8 and AL16 on overlapping CCEs with rising
       confidence, so the AL4 record names the AL8 record, itself a
       duplicate
   * - ``dup_equal_confidence``
     - 1
     - two AL8 and AL16 pairs whose LLRs are equal, so the lower index is
       kept in each
   * - ``dup_disabled``
     - 1
     - the occasions of the three runs above under ``dup_enable`` = 0, with
       no record flagged
   * - ``dup_list_and_osd``
     - 1 and 2
     - one 56-bit DCI passed by list decoding at AL4 and by OSD at AL1 on
       the AL4 candidate's last CCE, so the OSD record is the duplicate. In
       two more jobs the budget of 2,600 cycles (most likely attempted) and
       1,300 cycles (too few for the attempt) may skip it, and the OSD
       record's line is checked in the form the timing gives, with the
       duplicate count of the status left open
   * - ``traffic_jobs``
     - 1 to 3, 11 and 12 (1 also in Verilator)
     - four random jobs per seed (seeds 1 to 3, 11 and 12) with OSD enabled at the
       threshold 1,664 and floor 128, ``dup_enable`` set, random stalls on
       every channel and random memory latency. Each seed has a budget of
       0 or under 4,000 cycles, where most attempts cost more than the whole
       budget, one between 4,000 and 30,000, and one open budget whose job
       also holds an AL1 DCI of 56 bits that only OSD recovers. One job has 48 candidates, and at least one holds a DCI at
       AL16 that its AL8 candidate on the same first CCE also decodes.
       Seeds 11 and 12 draw a place for that pair past the end of the
       entries, and a job of 16 CCEs that also holds the OSD-only DCI,
       which then takes 32 CCEs
   * - ``traffic_abort``
     - 1, 2 and 5 (1 also in Verilator)
     - up to two random jobs, then a job of eight RNTIs and short DCIs with an
       open budget, aborted at a random delay after its last beat, from 0 to
       2,500 cycles past the admission cost of its attempts, then one or two
       jobs compared exactly. The aborted job and the jobs after it each hold
       a DCI at AL8 and AL16, and the aborted one is checked by the abort
       rules. Seeds 1 and 2 and seed 5, whose abort meets both list decoding
       and an OSD attempt
   * - ``traffic_reset``
     - 1 to 3 and 6 (1 from a random state, 3 also in Verilator)
     - as ``traffic_abort`` with a reset in place of the abort, then one or
       two new jobs from slot 0. On a third of the seeds the reset is placed
       by the bus instead: once the first record burst's address is taken,
       and on half of those once its data is in. Every line of the cut job
       must hold its record where the memory stored a W beat and its fill
       elsewhere. Seed 1 resets after the job completed, seed 2 in an OSD
       attempt (see ``traffic_reset_probe``), seed 3 with the first record
       burst stored and seed 6 with only its address taken
   * - ``traffic_reset_probe``
     - 2
     - ``traffic_reset`` of the same seed with an abort in place of the reset
       and no job after it. The vectors and stalls are the same up to the
       event, so the abort falls within a few cycles of the reset, and its
       status record shows whether the reset met an OSD attempt. On seed 2
       the attempt in flight is abandoned
   * - ``counter_timing``
     - 1 (also in Verilator)
     - job 0 of 48 AL1 candidates, with ``CNT_RECORDS``, ``CNT_PASSES`` and
       ``CNT_JOBS`` read after its first record write response and before
       its status response. Then 54 jobs posted one at a time, in turn a
       clean job (an AL4 list pass and an AL1 56-bit frame that only OSD
       recovers), the same job with OVERRUN, and a MALFORMED job whose
       occasion ends early at ``tlast``. ``IRQ_STATUS`` is cleared before
       each job, and every counter, ``RING_HEAD`` and ``IRQ_STATUS`` is read
       with its AR handshake 1 cycle (new head, old counts and interrupt
       bits) and 2 cycles (new counts and bits) after the status write
       response of each kind of job. ``CNT_RECORDS`` is also read after the
       last beat of each OSD job
   * - ``counter_abort``
     - 1
     - a counted job, then two MALFORMED jobs aborted while they wait for an
       occasion that comes 20,000 cycles later, with ``CNT_MALFORMED`` and
       ``IRQ_STATUS`` read 2 cycles after their status responses, which
       must show neither counted as MALFORMED. Then 18 jobs aborted in their
       first OSD attempt as in ``abort_in_osd``. ``CNT_OSD_ATTEMPTS`` and ``CNT_RECORDS`` are read in
       the attempt before each abort, and after it one register of
       ``counter_timing`` is read 1 or 2 cycles after the status response.
       The abandoned attempt counts once in the status and the counter
   * - ``counter_reset``
     - 1 (also in Verilator)
     - two counted jobs, then a reset in the OSD attempt of a third as in
       ``reset_in_osd``, after which every counter and ``RING_HEAD`` read 0.
       Two jobs then count from 0, one read 1 cycle and one 2 cycles after
       its status response. A reset follows in the write-back of a job of
       48 records, placed by ``wait_writes``, and one more job counts from 0
   * - ``abort_kept_duplicate``
     - 1 (also in Verilator)
     - a DCI found at AL8 and AL16, with the AL16 record kept, and seven
       AL16 decodes at N = 512 between the two in decode order. The abort
       falls 1,500 to 4,500 cycles after the last beat, so the AL8 record is
       final and the AL16 record ABORTED, and the AL8 record must then lose
       its duplicate flag. The next job sends the DCI again at AL8
   * - ``abort_in_osd_recovery``, ``reset_in_osd_recovery``
     - ``abort_in_osd_recovery`` 10, 20, 29 and 30, ``reset_in_osd_recovery``
       13 and 29
     - an abort, and a reset, after the last beat of a job whose first
       decode is an eligible AL16 noise candidate of eight RNTIs, followed by
       three AL16 list passes. Seed n places the event 400 + 20(n - 1)
       cycles after the last beat. The eligible decode's list decoding has
       ended at 400 and its attempt starts between 960 and 980, so the
       recovery, during which list dispatch waits for its done, lies between.
       The abort runs seeds 10, 20, 29 and 30 (580 to 980 cycles) and the
       reset seeds 13 and 29. The next job decodes four AL16 DCIs
   * - ``abort_at_osd_report``
     - 115, 116 and 144
     - an abort about the report of the only attempt of a job, which
       recovers an AL1 56-bit frame, checked by the abort rules, with the
       frame repeated by the next job. Seed n above 100 places the abort
       895 + (n - 101) cycles after the last beat. Seed 115 meets the attempt
       just before its report, seed 116 keeps its PASS record with an
       ABORTED status, and seed 144 lands in the last cycle before write-back
   * - ``abort_idle``
     - 1
     - abort with no job held, while enabled and while disabled with a
       descriptor posted, each followed by stray beats (one with ``tlast``)
       that must be dropped up to the next ``tuser`` beat without ``SYNC``
   * - ``abort_in_read``, ``abort_in_read_other``
     - 1 and 2 each
     - an abort while job 0's descriptor read is open, with the first beat of
       occasion 0 offered from the start and not taken. Seed 1 answers every
       memory request 60 cycles late, seed 2 only that read, 200 cycles
       late, and the testbench checks that the read is still open when the
       abort takes effect. Job 0 binds as an aborted job, with 0 CCEs and
       every record ABORTED. Job 1, posted after the abort's write response,
       must decode occasion 0, or in ``abort_in_read_other`` drop it as
       behind without ``SYNC`` and decode occasion 1
   * - ``abort_waiting``, ``abort_waiting_other``
     - 1 to 6 each (``abort_waiting`` 3 also in Verilator)
     - job 0 bound and waiting for occasion 5, whose first beat the stream
       source holds back and offers from cycle w + k, where k is the seed
       and w the cycle of the later ``CTRL`` handshake. In ``abort_waiting``
       job 1 (occasion 5) and job 2 (occasion 6) are posted after the
       abort's response. For k = 1 job 0 takes the first beat, the abort
       drops the rest of the occasion, and job 1 ends UNDERRUN at occasion 6.
       From k = 2 on job 1 decodes occasion 5. In ``abort_waiting_other``
       job 1 waits for occasion 6 and must drop occasion 5 without ``SYNC``
       for every k
   * - ``abort_streaming``
     - 1 to 6 (2 also in Verilator)
     - a 24-CCE occasion at full rate, with the abort placed so that beat
       108, which completes the 16th CCE, is offered in w + k, where k is the
       seed. Job 0 ends ABORTED and its status must report the CCEs of the
       beats taken before w + 2, 16 for k = 1 and 15 from k = 2 on. Job 1,
       posted after the abort's response, decodes the next occasion
   * - ``abort_decoding_read_held``
     - 1 and 2
     - job 0, with 24 decodes of 41 to 140 bits at AL1 and AL2, aborted 1,138
       cycles after its last beat. In seed 1 the next descriptor is posted as
       that occasion ends and the memory holds its read for 9,000 cycles, so
       the read is in flight at the abort. Both jobs must end ABORTED, job 0
       with its kept decodes a prefix in decode order and the late job with
       0 CCEs. Seed 2 aborts job 0 alone at the same point. The last job,
       posted after the abort's response, drops occasion 1 as behind and
       decodes occasion 2
   * - ``abort_underrun_waiting``
     - 1 and 2
     - job 1's occasion ends early at ``tlast`` while job 0 decodes 15
       candidates up to AL16, and the abort comes 20 (seed 1) or 200 (seed 2)
       cycles after that ``tlast``, with job 1 waiting for the scheduler. Its
       occasion ended before the abort, so job 1 must keep its UNDERRUN
       records and status flag and report its 4 CCEs, with its other record
       ABORTED. Job 2, posted after the abort's response, decodes occasion 2
   * - ``tail_high_bits``
     - 1
     - ``RING_TAIL`` written with bits above ``RING_SIZE``, including a
       byte-lane write, with the head wrapping and the empty ring holding
   * - ``perf_candidate``
     - 1
     - one N = 512, K = 164 candidate with no stalls. Its records are
       compared as in any run, and its latency is not reported
   * - ``perf_job``
     - 1
     - the test plan's job: 48 candidates of 40 and 60 bits over all five
       levels on 128 CCEs, eight RNTIs tested on every candidate, three
       DCIs, no stalls and a fixed memory latency of 16 cycles. Its
       descriptor enables OSD with a budget of 24,000 cycles.
       ``perf_job_no_osd``, the same job with OSD disabled, runs only in
       ``make perf``

Runs marked ``random-init`` in ``dv/tests/top_tests.txt`` (22 runs, given
as from a random state in the tables) start the block from a random state,
and runs marked ``verilator`` (38 runs) also run in Verilator, beside the
simulator that runs every test. In every run, after the first reset and after every ``reset``
step, the testbench drives a register read, offers a stream beat where one
is left, and holds the memory model's AR, AW and W readies high in the
first cycle after release. The read must be served.

The memory model checks every burst for ID 0, 16-byte beats, INCR, at most
16 beats, no 4 KiB crossing and full strobes. The testbench checks the split
of every job's records into bursts and that its status record is one burst
of two beats at ``status_addr``.

``make perf`` runs ``perf_job`` alone at the top level and reports its span
from the first descriptor request to the last write response against the
24,000-cycle target. It takes the candidate figure from the decode bench
case ``perf_n512_k164`` (N = 512, K = 164), timed from the decoder's start
to its verdict, against the 1,100-cycle target. It prints every figure and
then fails when either is over its target or cannot be read. The same job
with OSD disabled (``perf_job_no_osd``) and the decode bench's
``PERF case=NAME`` lines for the job's candidate types
(``perf_n128_k64_al1`` to ``perf_n512_k84_al16``) are printed beside them
with no target.

Adaptive decoding
-----------------

These scenarios set the descriptor bit ``adaptive``. Each draws its soft
values until the two-path and eight-path decodes of the model give the lane
outcome it names, and the run is then compared with the model record for
record, including ``two_path``, ``escalated``, status word 4 and
``CNT_ESCALATIONS``. Thresholds other than the reset values are written to
``ESC_THRESHOLD`` before the job is posted.

.. list-table::
   :header-rows: 1

   * - Scenario
     - Seeds
     - Covers
   * - ``adaptive_lanes``
     - 1 and 2 (2 also in Verilator)
     - 40-bit pairs at AL4, AL2 and AL1, so groups of one, two and four
       lanes, with short last groups at AL2 (three decodes) and AL1 (six).
       A DCI passes at two paths in lane 0 of each pair, and AL1 noise
       lanes end early at different metrics while DCI lanes run to the last
       node
   * - ``adaptive_fast_nodes``
     - 1 and 2
     - two-path decodes of codes with 32-wide RATE1 and SPC nodes at one,
       two and four lanes: AL1 with A = 84 and 76, AL2 with 60 and AL4 with
       120 bits, with passes and escalations (R20)
   * - ``adaptive_lane_mix``
     - 1 and 2 (1 also in Verilator)
     - one AL1 group of four 56-bit decodes: a pass at two paths, an
       escalation that passes, an escalation that fails and takes OSD, and a
       failure above the threshold that does not escalate and also takes
       OSD, so the OSD queue runs in the order of final outcomes. A second
       group holds a merged decode of two members, one passed and one
       failed, which does not escalate
   * - ``adaptive_thresholds``
     - 1
     - reads of every ``ESC_THRESHOLD`` reset value and of
       ``CNT_ESCALATIONS``, then a job of all ten classes with every
       threshold at 0 and one with every threshold at 65,535, each
       threshold read back. The escalation counts read after each job are
       computed by the scenario from the two-path decodes
   * - ``adaptive_construction_wait``
     - 1 and 2 (2 from a random state)
     - twelve pairs, the second of six AL1 decodes and the others of one or
       two, with every threshold at 65,535 and mostly noise, so the last
       decode of most pairs escalates while the pair after next waits for a
       construction slot (R19)
   * - ``adaptive_abort``
     - 1 to 19 (5 also in Verilator)
     - an adaptive job with OSD (an AL1 group with escalations in lanes 0
       and 2, a non-escalating failure in lane 1 that queues for OSD ahead
       of lane 2, a second AL1 group and an AL2 group) aborted 40 to 3,000
       cycles after its last beat (seeds 1 to 19), across the first group's
       two-path decode, its verdict, each escalation, the OSD attempts and
       the next groups. The job is checked by the abort rules, in the order
       of final outcomes and with the decodes of a group that do not
       escalate final together, and the status may count fewer
       escalations than the model. A job without the bit follows (R21)
   * - ``adaptive_reset``
     - 1 to 6 (2 from a random state, 4 also in Verilator)
     - the job of ``adaptive_abort`` cut by a reset 490 to 620 cycles after
       its last beat, in its escalations (seeds 1 to 6), with the register
       read in the first cycle after the reset. A job without the bit
       follows from slot 0
   * - ``adaptive_dup``
     - 1
     - one DCI at AL16 whose AL8 candidate passes only after escalating and
       whose AL16 candidate passes at two paths, removed as duplicates
   * - ``adaptive_between``
     - 1 (also in Verilator)
     - a job without the bit, an adaptive job with every threshold at
       65,535 and a job without the bit again, on one occasion with OSD and
       duplicate removal. The last job is held to the model's release 1.0
       records, which equal those of the first
   * - ``adaptive_traffic_jobs``, ``adaptive_traffic_abort``,
       ``adaptive_traffic_reset``
     - ``adaptive_traffic_jobs`` 1 to 3 (2 also in Verilator),
       ``adaptive_traffic_abort`` 1 and 2, ``adaptive_traffic_reset`` 1 and 2
       (1 from a random state)
     - the random traffic scenarios with ``adaptive`` set in half of the
       jobs and random thresholds per class (0, 16, 64, the reset value or
       65,535), with OSD, duplicates, stalls, aborts and resets
   * - ``perf_job_adaptive``
     - 1
     - the test plan's job with ``adaptive`` set, OSD on, a budget of
       24,000 cycles and the reset thresholds. ``perf_job_adaptive_no_osd``
       runs only in ``make perf``

``make perf`` also holds ``perf_job_adaptive`` to 24,000 cycles and the
decode bench's ``PERF escalated_cycles`` figure, an escalated N = 512,
K = 164 candidate from its two-path start to its eight-path verdict, to
1,100 cycles (R22). It prints ``perf_job_adaptive_no_osd`` and the bench's
``PERF four_lane_cycles`` with no target. A figure that cannot be read
fails the run.

We do not test a threshold write during an adaptive job, whose effect
depends on timing, nor an abort placed at a known point of the order of
final outcomes (the model can give those records, but the cycle of each
point is not known ahead of the RTL). The escalation count of an aborted
job is checked only between the escalated decodes it kept and the model's
count.

Early rejection
---------------

These scenarios set the descriptor bit ``early_reject``. Each draws its
soft values until the model's eight-path decode gives the case it names,
and picks each class's ``REJECT_THRESHOLD`` from that decode's own
accumulated offset at every node end, which gives the range of thresholds
that rejects it at a chosen node end and at none before. The generator then
checks with the model's decoder that the chosen thresholds give the case.
The thresholds reset to 0xFFFF, which turns the test off, so every scenario
writes them before it posts the job. The run is compared with the model
record for record, including ``rejected``, status word 4 and
``CNT_REJECTIONS``, and the testbench ties each record's ``rejected`` flag
to the node at which the model rejects the decode (``rejections.txt``).

.. list-table::
   :header-rows: 1

   * - Scenario
     - Seeds
     - Covers
   * - ``reject_node_ends``
     - 1 and 2 (1 also in Verilator)
     - one decode per class: AL1 noise rejected at the end of node 0 (a REP
       node) with the limit one below the offset there, AL4 noise rejected
       partway with the limit equal to the offset of the node end before,
       an AL2 56-bit DCI rejected at the last node end although a path
       passes the CRC, a merged AL8 decode of two members whose first
       member would pass, AL16 noise rejected and dead at the same node
       end, and an AL2 DCI kept with the limit equal to its largest offset,
       one below the threshold that would reject it. The thresholds are
       read back
   * - ``reject_thresholds``
     - 1
     - every class at 0 in a job with the bit, at 0xFFFF in the next job
       and at 0 again in a job without the bit, on 12 candidates of 40 and
       60 bits over all levels. The thresholds are written between the jobs
       and read back, two of them by byte lanes, and ``CNT_REJECTIONS`` is
       read after each job against counts that the scenario forms from the
       decoder alone
   * - ``reject_limits``
     - 1 and 2 (2 from a random state)
     - one noise decode per class on one occasion in two jobs, the first
       with each threshold at the lowest value that keeps its decode and the
       second one below it, which rejects every decode. The AL16 60-bit
       candidate holds only -32 and +31, so its S is near the largest
       (about 54,400) and its offset passes 4,095
   * - ``reject_zero_sum``
     - 1 and 3 (all from a random state)
     - AL1, AL2 and AL4 candidates on all-zero CCEs (S = 0, a merged decode
       among them) at threshold 0, which are never rejected, beside an AL8
       candidate over the same CCEs and one noise CCE that is rejected at
       0, and a clean AL8 DCI of the same class whose offset stays 0
   * - ``reject_invalid_underrun``
     - 1
     - every threshold at 0 and an occasion that ends with ``tlast`` after 6
       of its 16 CCEs: the noise decodes that arrived are rejected, and the
       INVALID (K over E, a fifth size) and UNDERRUN records carry no
       ``rejected``
   * - ``reject_adaptive_two_path``
     - 1 and 2 (1 also in Verilator)
     - an adaptive job with every threshold at 0. A two-path pass and a
       two-path failure whose offsets rose keep their ``two_path`` records,
       and a noise escalation and a DCI escalation that would pass at eight
       paths are both rejected, so only eight-path decodes are tested
       (R25)
   * - ``reject_lane_sums``
     - 1 and 2 (2 also in Verilator)
     - two AL1 groups of four noise lanes that all escalate, one in each
       channel half, with the soft values of half the lanes halved so that
       their S is about half the others', and lane g halved in one group
       where it is not in the other. At one class threshold every full lane
       is kept and every halved lane rejected, and each verdict would turn
       with the S of any lane of the other kind, so each escalation must
       take the S of its own lane and half
   * - ``reject_escalations``
     - 1 and 2 (2 from a random state)
     - an adaptive job at the reset ``ESC_THRESHOLD`` values, where noise
       lanes escalate. In an AL1 group two noise escalations are rejected
       and a weak DCI escalates and passes below its class's threshold, both
       lanes of an AL2 group escalate and are rejected, an AL4 escalation of
       two members is rejected, and an AL1 56-bit escalation is not tested
       because its class is at 0xFFFF. Rejected records carry ``escalated``
       and ``rejected``, and ``CNT_ESCALATIONS`` and ``CNT_REJECTIONS`` are
       read after the job (R25)
   * - ``reject_osd``
     - 1
     - one occasion in three jobs: an AL1 56-bit frame that list decoding
       loses, rejected partway and recovered by OSD (PASS with ``osd`` and
       ``rejected``), beside rejected noise of the same class that OSD does
       not pass. The second job's budget of 1,000 cycles is below the cost
       of one attempt with the reserve (1,216), so both decodes are skipped
       with ``osd_skipped`` and ``rejected``. The third job is adaptive with
       ``ESC_THRESHOLD[1]`` at 65,535, so the frame's record also carries
       ``escalated`` (R24)
   * - ``reject_osd_recheck``, ``reject_osd_recheck_adaptive``
     - ``reject_osd_recheck`` 1, ``reject_osd_recheck_adaptive`` 1 (also in
       Verilator)
     - the second OSD admission check, with the budget-end check of the
       testbench. An eligible AL1 40-bit decode of seven OSD RNTIs comes
       first, and 47 AL1 decodes of the same pair follow that OSD does not
       take: rejected at node 0 with threshold 0 in the plain job, and in
       four-lane groups whose lanes all end early at node 8 without
       escalating in the adaptive job, which has no ``early_reject``. Every
       decode is then shorter than its rate recovery, so list recovery keeps
       rate recovery busy and the attempt's re-fetch waits for all of them.
       With no stall anywhere, the eligible decode's list decoding ended
       673 cycles after the first beat (834 adaptive), its re-fetch was
       granted at 2,129 (2,087) and, with an open budget, the status write
       request came at 3,464 (3,423). The budgets of 3,250 and 3,310 cycles
       therefore admit the attempt at the first check (cost 2,368), and a
       block that ran it would miss the budget. The attempt's skipped
       record was written as the elapsed count passed the budget less the
       cost, and the status write request came at 2,277 (2,356) (R26)
   * - ``reject_osd_recheck_abort``
     - 1
     - the plain job of ``reject_osd_recheck`` with the draws of seed 1,
       aborted 864 + (n - 1) cycles after its first beat on seed n, so that
       the abort holds when the eligible attempt stops fitting and the OSD
       queue withdraws its re-fetch request. In runs made cycle by cycle
       from 830 to 889, aborts at 852 and at 855 to 872 did this, and seed 1
       sits in the middle. The run is checked by the abort rules and the
       budget-end check
   * - ``reject_between``
     - 1 (also in Verilator)
     - four jobs on one occasion with OSD and duplicate removal: without the
       bit, with it, without it and with it. The thresholds are written
       before the first job and again after the second, so the two jobs
       with the bit reject different decodes, and the job without the bit
       after a job with it must equal the first record for record
   * - ``reject_abort``
     - 4, 6, 9, 107, 108, 111, 114 and 115 (108 also in Verilator)
     - a job with five noise decodes at N = 512 (two AL4 40-bit and three
       AL8 60-bit) that are rejected partway, and an AL2 DCI, aborted after
       its last beat, followed by a job without the bit. The jobs of every
       seed are those of seed 1 and nothing on the stream or the read
       channels stalls, so the decodes sit at fixed cycles after the last
       beat and the seed moves only the abort: seed n up to 100 aborts
       100 + 150(n - 1) cycles after the last beat, and seed n from 101
       aborts 620 + (n - 101) cycles after it. Seed 4 lands in decode 0,
       seed 6 before the first AL8 decode and seed 9 in decode 3. The
       first decode's rejection ended it 634 cycles after the last beat and
       the next decode started 8 cycles later. Seeds 107, 108, 111, 114 and
       115 take effect 2 cycles before, in, and 1, 4 and 5 cycles after the
       cycle of that rejection, and only seed 115 lets the next decode start.
       Each run is checked by the abort rules, with the kept decode's
       ``rejected`` record
   * - ``reject_abort_escalation``
     - 5, 6, 11, 106, 107, 109, 112 and 116
     - the job of ``reject_abort`` in adaptive mode, where every noise
       decode escalates at the reset ``ESC_THRESHOLD`` values and its
       escalation is rejected. Seeds map to delays as in ``reject_abort``,
       with the fine steps from 820. Seeds 5 and 11 land in the escalations
       of decodes 0 and 2, which run to their end and keep their
       ``escalated`` and ``rejected`` records, and seed 6 in the two-path
       decode of decode 1, whose escalation is cancelled. Seeds 106, 107,
       109, 112 and 116 take effect 2 cycles before, in, and 1, 4 and 11
       cycles after the cycle in which the first escalation is rejected
       (832 cycles after the last beat)
   * - ``reject_reset``
     - 1 to 4 (2 from a random state, 3 also in Verilator)
     - the job of ``reject_abort`` with the draws of seed 1, in adaptive
       mode on even seeds, cut by a reset 550, 750, 1,000 and 1,200 cycles
       after its last beat (seeds 1 to 4), which fell in its first rejected
       decode, its first rejected escalation, its third rejected decode and
       its second rejected escalation. The testbench's access in the first
       cycle after the reset follows as after every reset. A job without
       the bit and one with it follow from slot 0, with the thresholds
       written again because the reset restores 0xFFFF
   * - ``reject_traffic_jobs``, ``reject_traffic_abort``,
       ``reject_traffic_reset``
     - ``reject_traffic_jobs`` 1 and 2 (2 also in Verilator),
       ``reject_traffic_abort`` 1 and 2, ``reject_traffic_reset`` 1 and 2 (1
       from a random state)
     - the random traffic scenarios with ``early_reject`` set in half of
       the jobs and ``adaptive`` in half, random escalation thresholds as in
       the adaptive traffic runs and random rejection thresholds per class
       (0, 2,000, 4,000, 8,000, 12,000, 16,000 or 0xFFFF), written by the
       testbench from the setup so that they also hold after a reset, with
       OSD, duplicates, stalls, aborts and resets
   * - ``perf_job_adaptive_reject``
     - 1
     - the test plan's job with ``adaptive`` and ``early_reject`` set, OSD
       on, a budget of 24,000 cycles and the reset thresholds.
       ``perf_job_reject``, with ``early_reject`` alone, runs only in
       ``make perf``
   * - ``perf_noise_reject``, ``perf_noise_no_reject``
     - 48 noise-only AL4 candidates of 41 bits spread over 128 CCEs, eight
       RNTIs tested on each, soft values at twice the nominal scale (RMS 10
       at the gain of -5 dB), OSD disabled, no stalls and a fixed memory
       latency of 16 cycles. The first job has ``early_reject`` at the
       reset thresholds and the second is the same job without it. Both
       run only in ``make perf``

``make perf`` holds the test plan's job to 24,000 cycles in the four
combinations of ``adaptive`` and ``early_reject``, at the reset thresholds
with OSD on, and prints the candidate figures of the decode bench as
before. No decode of that job is rejected, because its DCIs are 40 and 60
bits long, where the reset thresholds never reject noise.

The noise-only job shows what early rejection saves where it acts. AL4
with 41 bits at RMS 10 is the condition in which the rejection threshold
run (``make reject-thresholds``, quantization notes, "Rejection
thresholds") found the largest share of noise-only candidates rejected at
the recommended values, which are the reset values (52%). ``make perf``
prints the spans of both jobs, the records of the first that carry
``rejected`` as the testbench counts them, and the difference, with no
target. Every record, its ``rejected`` flag and the status record's
rejection count are checked against the model in both runs. A figure that
cannot be read fails the run.

.. list-table:: Noise-only job of 48 AL4 41-bit candidates, OSD disabled, ``make perf JOBS=1`` on commit 7096a81
   :header-rows: 1

   * - Run
     - Span, descriptor request to status response
     - Rejected records
   * - ``perf_noise_no_reject``
     - 17,785 cycles
     - none (no bit)
   * - ``perf_noise_reject``
     - 16,960 cycles
     - 19 of 48
   * - Saved by early rejection
     - 825 cycles (4.6%)
     - 43 cycles per rejected decode

In the model (the scenario's summary) the 19 decodes are rejected at the
ends of nodes 22 to 27 of their 29, counted from 0, which is 40 node ends
in all before the same decodes end without the test. Without the bit each
decode takes about 370 cycles, as the decode bench's N = 512, K = 64 case
at AL4 (369 cycles), so list decoding sets the job's length and the saving
shows in full. The other figures of ``make perf`` were the same as before
the two jobs were added.

Each part of early rejection is checked by these tests, with the cover
points below and the proofs of the formal notes (Formal proofs, Early
rejection):

.. list-table::
   :header-rows: 1

   * - Feature
     - Tests
   * - The test at node ends: the first, one partway, the last over a CRC
       pass, an end that is also all dead, and limits at and one below the
       offset
     - ``reject_node_ends``, ``reject_limits``, the decode bench's
       rejection cases and ``test_reject.py``. Cover points
       ``cp_reject_first_node_end`` and ``cp_reject_last_node_end``
   * - S and the class thresholds: S = 0, the S of each lane and channel
       half, an offset past 4,095, each class its own threshold
     - ``reject_zero_sum``, ``reject_lane_sums``, ``reject_limits``,
       ``reject_node_ends``, and the construct bench for S
   * - Escalations: two-path lanes never tested, rejected escalations with
       ``escalated`` and ``rejected``
     - ``reject_adaptive_two_path``, ``reject_escalations``,
       ``reject_lane_sums``, ``reject_osd`` (third job) and the decode
       bench's ``reject_escalation`` group. Cover point
       ``cp_reject_escalation``
   * - OSD of rejected decodes: eligible as any FAIL, the OSD record and a
       skipped record keep ``rejected``
     - ``reject_osd`` and the OSD queue bench. Cover point
       ``cp_reject_osd_pass``
   * - The second admission check, in every job
     - ``reject_osd_recheck`` and ``reject_osd_recheck_adaptive`` with the
       budget-end check, ``reject_osd_recheck_abort`` and the OSD queue
       bench's directed jobs. Cover point ``cp_osd_refetch_withdrawn``
   * - Records: ``rejected`` only on FAIL records of tested decodes, tied
       to the model's rejecting node (``rejections.txt``), never on INVALID
       or UNDERRUN records
     - every scenario of this section, and ``reject_invalid_underrun``
   * - Aborts
     - ``reject_abort``, ``reject_abort_escalation``,
       ``reject_osd_recheck_abort`` and ``reject_traffic_abort``
   * - Resets
     - ``reject_reset`` and ``reject_traffic_reset``, each with the access
       in the first cycle after the reset
   * - Random traffic
     - ``reject_traffic_jobs``, ``reject_traffic_abort`` and
       ``reject_traffic_reset``
   * - ``REJECT_THRESHOLD``: reset values, read-back, byte lanes, writes
       between jobs, 0xFFFF restored by a reset
     - ``registers``, ``reject_thresholds``, ``reject_node_ends``,
       ``reject_between`` and ``reject_reset``
   * - ``CNT_REJECTIONS``
     - ``registers`` (reset value), ``reject_thresholds`` and
       ``reject_escalations`` (read after each job), and the end-of-run
       register check of every scenario without an abort
   * - Status counts (rejections in status word 4)
     - every scenario of this section, compared with the model, and for
       aborted jobs held between the rejected records kept and the model's
       count
   * - Jobs without the bit, before and after jobs with it
     - ``reject_between``, ``reject_thresholds`` (third job) and
       ``reject_osd_recheck_adaptive``
   * - The test plan's job with the bit
     - ``perf_job_adaptive_reject``, and ``perf_job_reject`` in
       ``make perf``

The abort and fine placements above were measured on this RTL with a
probe of the decoder's start and done and the list manager's final
report, which is not part of the testbench, so a change of decode timing or
of the testbench's random stalls can move them. We do not test a
``REJECT_THRESHOLD`` write while a job is posted, whose effect depends on
which decodes have started.

PBCH jobs
---------

These scenarios set the descriptor bit ``pbch``. A block's soft values come
from the model's own PBCH encoder, which scrambles and interleaves a payload
``ā`` for the block's cell ID and L_max flag (Decoder algorithm, PBCH
decoding). The generator checks with the model that every block it calls
clean passes with its payload and every noise block fails, and the run is
compared with the model record for record, payload included, so each PASS
also checks descrambling and deinterleaving. The testbench accepts a PBCH
header whatever its RNTI count.

.. list-table::
   :header-rows: 1

   * - Scenario
     - Seeds
     - Covers
   * - ``pbch_blocks``
     - 1 (also in Verilator) and 2
     - one job of 16 blocks over 128 slots with no stall, so the stream
       runs at one beat per cycle. Eight blocks pass at Es/N0 -7 dB, one
       for each v and L_max, among four noise blocks and four weak ones at
       -10.5 dB. Cell IDs 0 and 1007 are among the passes, and blocks with
       v of 1 and 2 carry the three last bits set (SSB index bits for L_max
       64, the top bit of k_SSB for L_max 8)
   * - ``pbch_lmax``
     - 1
     - a job of eight L_max 8 blocks and a job of eight L_max 64 blocks,
       each v on two blocks, one with the three last bits set
   * - ``pbch_floor``
     - 1
     - four jobs on one occasion: an all-zero block, noiseless blocks whose
       S is one under the reset floor and exactly at it, and a block at
       -7 dB. The floor is read at reset and written before the later jobs
       (1,000, 0 and 0xFFFF) and read back. The all-zero block passes, with
       metric 0, only at floor 0, and no block passes at 0xFFFF
   * - ``pbch_checks``
     - 1 (also in Verilator)
     - identical repeated entries (merged, identical records), a repeated
       slot with another cell ID and with another L_max (INVALID 0x17),
       cell IDs 1008 and 1023 (0x16), blocks past ``num_cce`` (0x12, also
       one that is past it and over 1007), an entry on the slot of an
       earlier INVALID entry, which decodes, and a block in slots 120 to
       127. The header's RNTI count is 9
   * - ``pbch_osd``
     - 1
     - a block that list decoding loses and OSD recovers at the reset
       settings, with L_max 64 and cell ID 1007 so that its payload must be
       descrambled, and a noise block whose attempt fails, in a job with
       ``osd_rnti_mask`` 0 and an open budget. The same job with a budget of
       1,000 cycles skips both attempts (cost 2,368 with the reserve)
   * - ``pbch_adaptive``, ``pbch_early_reject``,
       ``pbch_adaptive_reject``
     - 1 each (``pbch_adaptive_reject`` also in Verilator)
     - the job of ``pbch_blocks`` with ``adaptive``, ``early_reject`` or
       both. With ``early_reject``, ``REJECT_THRESHOLD[13]`` takes the lowest
       BASE (SLOPE 0) that keeps every clean block, which must reject at
       least one noise block
   * - ``pbch_between``
     - 1 (also in Verilator)
     - PDCCH, PBCH, PDCCH and PBCH jobs with OSD on an open budget. Both
       PDCCH jobs hold a 32-bit DCI at AL8 and a failed AL8 32-bit candidate
       that OSD takes, on the same values, so the second comes right after a
       PBCH job and the first right before one. Each pair of jobs must give
       the same records, so no zero preset or OSD table is carried over
   * - ``pbch_abort``
     - 1, 3, 5, 101 and 103
     - a job of four blocks, two clean and two noise, aborted after its last
       beat with no stall, then a PDCCH job with an AL8 32-bit DCI and a PBCH
       job. Seeds n up to 100 abort 100 + 250(n - 1) cycles after the last
       beat, across the decodes of the job without OSD, and seeds from 101
       abort 1,500 + 400(n - 101) cycles after it, in the OSD attempts of the
       noise blocks of the same job with OSD. Checked by the abort rules
   * - ``pbch_reset``
     - 1 to 4 (2 from a random state, 3 also in Verilator)
     - the job of ``pbch_abort`` with the floor written to 1,000, cut by a
       reset 300 and 800 cycles after its last beat (seeds 1 and 3, in its
       decodes) or 1,800 and 3,500 cycles after it with OSD (seeds 2 and 4),
       with the testbench's access in the first cycle after the reset. A
       PDCCH and a PBCH job follow from slot 0 at the reset floor
   * - ``pbch_traffic_jobs``, ``pbch_traffic_abort``,
       ``pbch_traffic_reset``
     - ``pbch_traffic_jobs`` 1 and 2 (2 also in Verilator),
       ``pbch_traffic_abort`` 2 and 3, ``pbch_traffic_reset`` 1 (from a
       random state) and 2
     - the random traffic scenarios with each job a PBCH job with
       probability 0.7, except the job that an abort or reset cuts: up to
       16 blocks on random slots, some overlapping, repeated with the same or
       another cell ID, now and then a cell ID over 1007 or a block past
       ``num_cce``, with OSD, random budgets and stalls

Rejection boundary
------------------

These scenarios test the rule ``offset_j * 2**22 > S * (BASE * 2**6 +
SLOPE * F_j)`` in the twenty classes. The generator takes each decode's
offset and ``F_j`` at every node end from the model's decode without the
test, and forms from them the range of BASE for a given SLOPE, or of SLOPE
for a given BASE, that rejects the decode at a chosen node end and at none
before. It then checks the chosen pairs against the model's rule.
Release 1.2's scenarios (``reject_*``) keep their thresholds by ratio class
and write each as BASE with SLOPE 0 into the two rejection classes that
cover it. Their vectors were generated before and after the change and are
the same, memory and records included.

.. list-table::
   :header-rows: 1

   * - Scenario
     - Seeds
     - Covers
   * - ``boundary_node_ends``
     - 1 (also in Verilator) and 2
     - AL1 noise rejected at the first node end by BASE alone (SLOPE 0, the
       highest BASE that rejects there), AL4 noise rejected at the node end
       after a RATE0 node of 8 or more positions by a pair whose SLOPE term
       decides (the highest SLOPE that rejects there, so one more keeps it),
       an AL2 56-bit DCI rejected at the last node end although a path
       passes the CRC, a merged AL8 decode of two members rejected partway,
       and an AL16 DCI kept at the lowest BASE that keeps it. The offset does
       not move at the end of a RATE0 node itself, so a rejection after one
       comes at the next node end
   * - ``boundary_slope_zero``
     - 1
     - one noise decode per level at 40 and 60 bits in two jobs with SLOPE 0:
       the lowest BASE that keeps each decode by release 1.2's ratio rule,
       then one less. The generator forms each rejecting node by the ratio
       rule and requires the model's node to be the same
   * - ``boundary_classes``
     - 1
     - a candidate in every one of the twenty classes, DCIs on some, in
       three jobs: every register 0 with the bit, all ones with it and 0
       without it. The registers are read at reset, written between jobs and
       read back, and ``CNT_REJECTIONS`` is read after each job
   * - ``boundary_limits``
     - 1 (from a random state)
     - all-zero candidates (S = 0, a merged decode among them) at (0, 0)
       and (0, 0xFFFF), AL1 candidates of 84 bits (K = E, no counted
       position) at threshold 0, and AL16 candidates of 60 and 100 bits
       holding only -32 and +31 at BASE 0xFFFE and SLOPE 0xFFFF, whose limit
       passes 2\ :sup:`32`. No decode is rejected
   * - ``boundary_escalations``
     - 1
     - an adaptive job of eight AL1 40-bit noise lanes that all escalate,
       with BASE 0 and the SLOPE that rejects the first escalation in the
       middle of its program
   * - ``boundary_abort``
     - 4, 6, 101, 104, 107, 110, 113 and 116
     - the job of ``reject_abort`` with (BASE, SLOPE) pairs that reject the
       five noise decodes partway, aborted at the same delays as
       ``reject_abort`` (coarse from 100, fine from 620)
   * - ``boundary_reset``
     - 1 to 4 (2 from a random state, 3 also in Verilator)
     - the same job cut by a reset 550, 800, 1,000 and 1,200 cycles after its
       last beat, with the pairs written again after the reset
   * - ``boundary_traffic_jobs``, ``boundary_traffic_abort``,
       ``boundary_traffic_reset``
     - 1 and 2 each (``boundary_traffic_jobs`` 2 also in Verilator,
       ``boundary_traffic_reset`` 1 from a random state)
     - the adaptive traffic scenarios with ``early_reject`` in half the jobs
       and a pair per class drawn from (0, 0), (2,000, 0), (0, 300),
       (2,000, 600), (6,000, 1,500), (0, 3,000), (12,000, 0) and BASE off
   * - ``boundary_noise_40``, ``boundary_noise_60``
     - 1 each
     - 24 noise-only candidates of one size (40 or 60 bits) in the test
       plan's layout over 128 CCEs, with each class at the highest BASE
       (SLOPE 0) that rejects half its decodes before position N/2. The
       generator requires that every class that is not exempt rejects at
       least half its decodes at a node end before N/2
   * - ``boundary_noise_reset_40``, ``boundary_noise_reset_60``
     - 1 each
     - the same jobs at the reset values. They are known failing, because
       at the reset pairs fewer than half of the noise-only decodes are
       rejected before N/2, so the generator stops on the aim

The abort and reset delays of ``pbch_abort``, ``pbch_reset``,
``boundary_abort`` and ``boundary_reset`` are placed by the model's decode
lengths, not yet by a probe of the integrated RTL, so the fine seeds of
``boundary_abort`` still have to be measured against the cycle of the first
rejection before they can be said to fall in it.

Cover points
------------

The rows of the top-level tables are also written as 78 SVA cover points,
19 of them for PBCH and the rejection boundary (listed in their own table
below). Most of them (71) are in ``dv/tb/tb_cover.sv``, which is bound
into the block and watches its ports and the links between its units. Both
simulators compile them, and ``make coverage`` counts their hits in
Verilator and fails on a point that no test hits unless the known misses
list it (Coverage).
A reset cover point is hit when ``rst_n`` falls while the event is in
flight. ``cp_lane_ends_early_while_other_runs`` needs the lanes of the list
manager, so it sits in ``dv/tb/tb_list_cover.sv``, which is bound into
``rwb_list_manager``. A lane ends early there when its bit of
``lm_crc_final_early`` rises, and another used lane runs on while its bit
of ``lm_ld_lane_hold`` is low. The two points on the node end at which a
decode is rejected sit there too, because only the list manager sees its
node ends. They count the node ends since the decode's start and take the
program's last node from the flag that the node carries. The four points from
``cp_abort_abandons_attempt`` to ``cp_reset_leaves_lines`` sit in
``dv/tb/tb_top.sv`` and count what the testbench's own checks found at the
ports, so they show that a case was checked, where the others show that
the design saw it.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Hit when
   * - ``cp_two_jobs_held``
     - two jobs are held at once
   * - ``cp_ring_wrap``
     - ``RING_HEAD`` wraps to 0
   * - ``cp_job_48_candidates``
     - a job of 48 candidates is handed to the scheduler
   * - ``cp_disable_with_job_held``
     - the block is disabled while it holds a job
   * - ``cp_desc_read_error``, ``cp_status_addr_misaligned``,
       ``cp_write_error``
     - the engine reports that halting error
   * - ``cp_malformed_header``
     - a job completes MALFORMED
   * - ``cp_invalid_candidate``, ``cp_invalid_k_over_e``,
       ``cp_invalid_fifth_size``
     - a candidate fails its checks, for any reason, for K > E, and for a
       fifth DCI size
   * - ``cp_underrun``, ``cp_overrun``, ``cp_stream_timeout``,
       ``cp_stream_sync``
     - an occasion ends with that stream flag
   * - ``cp_occasion_wrap``
     - occasion 0 is bound right after occasion 255
   * - ``cp_abort_idle``, ``cp_abort_mid_stream``, ``cp_abort_decoding``
     - an abort arrives with no job held, inside an occasion, and while a
       decode runs
   * - ``cp_reset_mid_stream``, ``cp_reset_in_fetch``,
       ``cp_reset_in_writeback``
     - a reset inside an occasion, with a read open, and with a write open
   * - ``cp_repetition``, ``cp_puncture``, ``cp_shorten``
     - rate recovery runs in that mode for list decoding
   * - ``cp_node_rate0``, ``cp_node_rate1``, ``cp_node_rep``,
       ``cp_node_spc``
     - the decoder reads a node of that kind
   * - ``cp_merged_decode``
     - a decode of two or more members ends
   * - ``cp_multiple_match``
     - a member passes with the multiple-match flag
   * - ``cp_records_cross_4k``
     - a write burst ends exactly on a 4 KiB boundary
   * - ``cp_osd_budget_zero``
     - a job with OSD enabled and a budget of 0 is handed over
   * - ``cp_osd_admitted``
     - an OSD attempt starts
   * - ``cp_osd_refused_budget``
     - an OSD-eligible failed record is written with ``osd_skipped``
   * - ``cp_osd_pass``
     - an OSD pass is written
   * - ``cp_abort_during_osd``, ``cp_reset_during_osd``
     - an abort arrives, or a reset falls, while an OSD attempt is in
       flight
   * - ``cp_abort_abandons_attempt``
     - the testbench finds an aborted job whose status counts one OSD
       attempt more than its records show reported
   * - ``cp_abort_kept_duplicate``
     - the testbench finds a PASS record whose kept partner without the
       abort ended ABORTED
   * - ``cp_reset_cuts_writeback``
     - a reset falls after the address of the held job's first record burst
       was taken and before its status response, as the bus log shows
   * - ``cp_reset_leaves_lines``
     - a line of a job cut by a reset holds a W beat that the memory stored
       before the reset
   * - ``cp_two_path_one_lane``, ``cp_two_path_two_lanes``,
       ``cp_two_path_four_lanes``
     - a two-path decode starts with lane 0 alone, lanes 0 and 1, or all
       four lanes
   * - ``cp_escalate_lane0``, ``cp_escalate_lane1``,
       ``cp_escalate_lane2``, ``cp_escalate_lane3``
     - a two-path decode ends with that lane escalating
   * - ``cp_group_all_escalate``
     - a two-path decode of two or more lanes ends with every used lane
       escalating
   * - ``cp_lane_ends_early_while_other_runs``
     - a lane of a two-path decode ends early while another used lane of
       the decode runs on
   * - ``cp_abort_during_escalation``
     - an abort arrives while the eight-path decode of an escalation runs
   * - ``cp_reject_first_node_end``, ``cp_reject_last_node_end``
     - an eight-path decode is rejected at the first node end of its
       program, and at its last
   * - ``cp_reject_escalation``
     - a record of an escalation is written with ``rejected``
   * - ``cp_reject_osd_pass``
     - an OSD pass is written with ``rejected``, for a decode that early
       rejection ended
   * - ``cp_osd_refetch_withdrawn``
     - the OSD queue withdraws an admitted attempt's re-fetch request
       before its grant, because the attempt no longer fits the budget
   * - ``cp_dup_removed``
     - a duplicate is marked in the result buffer
   * - ``cp_dup_disabled_job``
     - duplicate removal starts for a job that does not enable it

Cover points of PBCH and the rejection boundary
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Nineteen points in ``dv/tb/tb_cover.sv`` watch the two features. The job
flags follow the scheduler's job, and L_max is known only per job, so the
v points count a pass in a job whose valid blocks all share one L_max.
Rejection by BASE or by SLOPE is told from the pair that the decode took at
its start.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Hit when
   * - ``cp_pbch_v0_lmax8`` to ``cp_pbch_v3_lmax8``,
       ``cp_pbch_v0_lmax64`` to ``cp_pbch_v3_lmax64``
     - a PBCH pass from list decoding is written with that v (record bits
       25 and 26) in a job of L_max 8 or L_max 64 blocks only
   * - ``cp_pbch_floor_fail``
     - a PBCH decode that started with S under its floor gives a FAIL
       result without ``rejected``
   * - ``cp_pbch_invalid_cell_id``, ``cp_pbch_invalid_repeat``
     - an entry fails check 0x16 or 0x17
   * - ``cp_pbch_osd_pass``
     - an OSD pass of a PBCH job is written
   * - ``cp_pbch_escalation``, ``cp_pbch_rejected``
     - an escalation of a PBCH decode starts, a PBCH record is written
       with ``rejected``
   * - ``cp_abort_pbch_decode``, ``cp_abort_pbch_osd``
     - an abort arrives while a PBCH decode runs, or while an OSD attempt
       of a PBCH job runs
   * - ``cp_reject_by_base``
     - a record is written with ``rejected`` from a decode whose SLOPE is 0
       and BASE neither 0 nor off
   * - ``cp_reject_by_slope``
     - a record is written with ``rejected`` from a decode whose BASE is 0
       and SLOPE is not, so its limit is the SLOPE term alone
   * - ``cp_reject_exempt_decode``
     - an eight-path AL1 decode with ``early_reject`` starts whose E - K is
       under 32, which leaves fewer than 32 counted positions

Performance runs of PBCH and the rejection boundary
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make perf`` adds these runs, each alone and with no stall:

- ``perf_pbch_block``, one block at eight paths. The cover module prints the
  cycles from the decode's start to its verdict, held to the candidate
  target of 1,100 cycles.
- ``perf_pbch_job``, the 16 blocks of ``pbch_blocks``, printed with no
  target.
- The test plan's job in the four combinations of ``adaptive`` and
  ``early_reject`` with OSD on (``perf_job``, ``perf_job_adaptive``,
  ``perf_job_reject``, ``perf_job_adaptive_reject``), each held to 24,000
  cycles, with its OSD attempts and ``osd_skipped`` records printed from the
  testbench's job line.
- The same job with OSD disabled, in the same four combinations
  (``perf_job_no_osd``, ``perf_job_adaptive_no_osd``,
  ``perf_job_reject_no_osd``, ``perf_job_adaptive_reject_no_osd``). Each job
  with ``early_reject`` must be shorter than the same job without it, and a
  job that is not counts as a missed target.
- ``boundary_noise_40`` and ``boundary_noise_60``, printed with their
  rejected records.


Sign-off runs
-------------

These run outside CI.

- ``make pnr`` lays out every unit below the top alone, from its own
  synthesis with the same configuration and SDC, at the slow (WC) and fast
  (BC) corners. ``syn/check_layout.py`` then fails unless every net is
  routed, the router reports no DRC violation, setup, hold, recovery and
  removal slack are 0 ps or more at both corners, and every port but the
  clock has its own minimum and maximum delay. Only ``rwb_reset_sync``,
  whose ``rst_n`` is a false path, may have no recovery or removal check. A missing report, a
  missing section or a line that the script cannot read fails as well. The whole run, with no
  unit named, also fails when a unit that the top instantiates has no layout.
- ``make equiv`` proves each routed netlist equal to the RTL of its unit.
  Only a proof passes, and an undecided run fails.
- ``make gate`` runs ``smoke`` on the synthesized netlist of the top in the
  simulator. Every register starts at X, and a check bound to the testbench
  fails the run if any AXI valid or ready output, or ``irq``, is unknown at
  a clock edge once the reset has fallen.

We also ran the randomized rejection scenarios with seeds outside the list,
one at a time in the simulator on commit 814aea2, 108 runs in all:
``reject_traffic_jobs``, ``reject_traffic_abort`` and
``reject_traffic_reset`` with seeds 3 to 12, ``reject_escalations``,
``reject_lane_sums``, ``reject_limits`` and ``reject_osd_recheck`` with
seeds 3 to 8, and ``reject_abort`` and ``reject_abort_escalation`` with
seeds 120 to 140, 16 of them also from a random state. Every run passed.
Note that the abort write of ``reject_abort`` is answered 4 to 8 cycles
after it is issued, and the delay changes from seed to seed, so the cycle
in which an abort takes effect is not strictly in seed order. The effect cycles given
above for the fine steps are measured ones.

Not done
--------

These items are not in this release. Each is a line of the README's Known
issues, with its reason.

- The list properties (eight distinct live paths, ranks and growth) kept
  through later splits, node ends, stops and new starts once the list has
  filled, past the bound of 22 cycles at N = 32. The manager's own rules
  and the decoder's pointer rule are proved for any length.
- The two-path lane invariant with the list decoder joined past 23 cycles
  at N = 32. With the datapath under its contract it is proved for any
  length.
- The OSD invariant with the scores, the CRC check and the threshold in the
  proof, which are free today.
- One result per candidate for jobs of more than four candidates with the
  duplicate filter, the OSD queue and the result buffer in the composition,
  and a bound on a job's time in the scheduler that counts the cycles spent
  waiting on a neighbour.
- A proof of how the CRC check forms the rejection flag and limit (no test
  at two paths, a threshold of 0xFFFF, the two-stage multiply), and of an
  OSD or duplicate rewrite that keeps a record's ``rejected`` flag. Checker
  assertions and the comparison with the model check both.
- A proof of the second OSD admission check with the scheduler in the
  model. The ``osd_queue`` proof assumes the scheduler's side.
- A write of ``REJECT_THRESHOLD`` while a job is posted, or of
  ``ESC_THRESHOLD`` while an adaptive job decodes, whose effect depends on
  timing.
- A layout of the whole top in one piece, so that the paths between units
  are timed after placement.
