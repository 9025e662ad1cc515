Test plan
=========

Every test is self-checking. Expected values come from the reference model
or from the specification, and a test that cannot run fails. ``make test``
runs the model self-tests, the unit benches and the top-level scenarios
below with fixed seeds and assertions on, and each top-level run adds random
stalls on every port unless the scenario turns them off. The checks listed
under Planned are not implemented yet.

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
- the floating-point and fixed-point decoders against py3gpp's list-8
  decoder at an Es/N0 of 6 dB for four size and level pairs at AL8 and
  AL16, three trials each;
- the frozen set at every level against our own reliability-sequence rule,
  and the puncturing and shortening switch at AL1 and AL2, without py3gpp;
- the fixed-point decoder against a plain transcription of the decoder
  specification, path by path, at AL1 and AL2;
- encode and decode round trips at 12 dB, record, status and descriptor
  packing, the descriptor checks and the stream binding rules of the block
  model;
- the noise-only false-alarm check (at most 2 passes in 2,000 candidates
  with one RNTI) and the all-zero rule;
- OSD: the basis and transform against galois' reduced row echelon form of
  the sorted generator columns and ``R * G_B = I``, every winner re-encoded
  through the polar transform with frozen bits 0 and a consistent CRC, every
  score of one attempt against order 0 and all single flips re-encoded one by
  one, a frame at 8 dB recovered exactly, a flipped most reliable position
  repaired by order 1, all-zero soft values rejected by the floor, the
  stable sort on tied reliabilities, and the job rules (eligibility, the
  member's lowest passing score, budget 0, a budget that fits, and both
  forms in between).

Unit benches
------------

.. list-table::
   :header-rows: 1

   * - Bench
     - Covers
   * - ``dv/unit/decode``
     - the decode path against the model, path by path and metric by
       metric, at N = 32 to 512: clones sharing pointers, slot reuse, a CRC
       bit that kills a survivor, the early end, all-zero LLRs with one RNTI,
       two RNTIs on one path, metric saturation, the re-rank after a frozen
       tail, reset in mid-decode. Prints the candidate latency
   * - ``dv/unit/construct``
     - construction and rate recovery at every level, the puncturing and
       shortening switch, the smallest padded DCI, K = E
   * - ``dv/unit/soft_buffer``
     - every row of the stream binding table, abort, reset in mid-stream,
       gather at every CCE offset and level
   * - ``dv/unit/osd``
     - the OSD against the model's sorted order, pivots and per-RNTI pass,
       score and payload: every size up to 56 bits at every level, a clean
       codeword, all-zero values with and without a floor, two tie cases of
       two magnitudes and two of one, noise with eight RNTIs, a threshold
       rejection, a saturated AL16 candidate and two equal RNTIs
   * - ``dv/unit/lib``
     - FIFO, skid buffer and RAM wrappers under random backpressure
   * - ``dv/unit/bfm``
     - the bus models and the testbench's own checks, including cases that
       must fail

Top-level scenarios
-------------------

.. list-table::
   :header-rows: 1

   * - Scenario
     - Covers
   * - ``smoke``
     - one fixed job of four 40-bit candidates at AL1 to AL8 on 16 CCEs with
       one RNTI and one DCI
   * - ``random_jobs``
     - three random jobs per seed (seeds 1 to 5) over all five levels, up to
       four DCI sizes and one to eight RNTIs, DCIs and noise, random ring
       base and size and random stalls, every record field. A job has 1 to
       12 candidates, and the first job at seed 4 has 1 to 48
   * - ``two_jobs_held``, ``ring_wrap``, ``three_short_jobs_wstall``
     - job ownership and ring order (R2)
   * - ``one_job_held``
     - one job held alone, first on parity 0 and then on parity 1, each
       waiting behind a long stream gap, with ``STATUS`` read as one job
       held and not idle both times
   * - ``desc_read_error``, ``status_addr_misaligned``
     - halting errors (R4)
   * - ``malformed_header``, ``invalid_mixed``
     - header and candidate checks (R6)
   * - ``early_tlast``, ``tuser_mid_occasion``, ``timeout_mid_occasion``
     - UNDERRUN and resynchronisation (R3)
   * - ``missing_tlast``, ``missing_tlast_extra``
     - OVERRUN, and the next occasion kept with its own descriptor (S4)
   * - ``late_occasion``
     - an occasion that starts long after the timeout value (S2)
   * - ``reset_mid_stream``, ``reset_in_fetch``
     - a reset 20 beats into an occasion (``reset_mid_stream``), and a
       reset while descriptor 0 is read and another in the occasion of job
       1 (``reset_in_fetch``). Descriptor reads are the only requests that
       can be outstanding at these resets, and the stream resynchronises at
       the next ``tuser`` beat (R3, R5)
   * - ``reset_in_writeback``
     - a reset while job 0 writes its records under heavy B and W
       backpressure, with three writes open, one of them waiting only for
       B, and a descriptor read in flight. The next jobs must complete
       exactly, and no response from before the reset may be taken (R5)
   * - ``all_zero_cce``
     - an all-zero CCE inside a candidate and as a whole AL1 candidate (R1,
       S1)
   * - ``two_rnti_match``, ``merged``
     - multiple-match flag and per-member selection
   * - ``repetition``, ``punct_short_switch``, ``smallest_dci``
     - rate-matching corner cases of the requirements
   * - ``write_error``, ``disable_idle``, ``registers``
     - write errors, the quiet stop, the register map and counters
   * - ``abort``, ``abort_decoding``
     - abort during the stream and during decoding, checked by properties
       because which candidates end ABORTED depends on timing
   * - ``records_cross_4k``
     - three jobs of 20 records that start five records below a 4 KiB
       boundary, end exactly on one, and start on one, so the record bursts
       are cut at the boundary
   * - ``osd_recovers``
     - two AL1 frames (40 and 56 bits) that list decoding loses and OSD
       recovers, next to a list pass
   * - ``osd_threshold_reject``
     - an OSD winner with matching free bits but a score over
       ``OSD_THRESHOLD``
   * - ``osd_all_zero_floor``
     - four candidates on all-zero CCEs, attempted and rejected by
       ``OSD_FLOOR`` (R7)
   * - ``osd_ties``
     - soft values of two magnitudes, so the sort orders most positions by
       index, with a frame that only OSD recovers
   * - ``osd_two_jobs_held``
     - two held jobs with 20 OSD-eligible pairs each, all attempted, with a
       frame that only OSD recovers in each (S5)
   * - ``osd_budget_zero``, ``osd_budget_fits``
     - budget 0, where every eligible member gets ``osd_skipped``, and a
       budget that fits every attempt, both with exact records
   * - ``osd_late_occasion``
     - a job whose occasion comes 60,000 cycles after the previous job has
       left, with a budget of 20,000 cycles that its attempts fit only when
       counted from its first beat (S3)
   * - ``osd_budget_partial``
     - a budget of 12,000 cycles, where each eligible decode's records may
       take the attempted or the skipped form
   * - ``abort_idle``
     - abort with no job held, while enabled and while disabled with a
       descriptor posted, each followed by stray beats (one with ``tlast``)
       that must be dropped up to the next ``tuser`` beat without ``SYNC``
   * - ``tail_high_bits``
     - ``RING_TAIL`` written with bits above ``RING_SIZE``, including a
       byte-lane write, with the head wrapping and the empty ring holding
   * - ``perf_candidate``
     - one N = 512, K = 164 candidate with no stalls. Its records are
       compared as in any run, and its latency is not reported
   * - ``perf_job``
     - the test plan's job: 48 candidates of 40 and 60 bits over all five
       levels on 128 CCEs, eight RNTIs tested on every candidate, three
       DCIs, no stalls and a fixed memory latency of 16 cycles. Its
       descriptor enables OSD with a budget of 24,000 cycles, which has no
       effect in this release

Runs marked ``random-init`` in ``dv/tests/top_tests.txt`` start the block
from a random state, and runs marked ``verilator`` also run in the second
simulator. In every run, after the first reset and after every ``reset``
step, the testbench drives a register read, offers a stream beat where one
is left, and holds the memory model's AR, AW and W readies high in the
first cycle after release. The read must be served.

The memory model checks every burst for ID 0, 16-byte beats, INCR, at most
16 beats, no 4 KiB crossing and full strobes. It does not check the split of
records into bursts.

``make perf`` runs ``perf_job`` alone at the top level and reports its span
from the first descriptor request to the last write response against the
24,000-cycle target. It takes the candidate figure from the decode bench
case ``perf_n512_k164`` (N = 512, K = 164), timed from the decoder's start
to its verdict, against the 1,100-cycle target. A missed target is reported
and does not fail.

Planned
-------

With the units that are not built:

- OSD in the RTL: the ``osd_`` scenarios above, which are listed as known
  failing until the OSD and its budget are built, and the unit bench's
  one-column-per-cycle throughput (R10).
- OSD budget: the test plan's job with OSD enabled and budget 24,000
  (R11).
- OSD table store: two held jobs with 20 eligible pairs each, so every
  retry reads its own code's table (S5).
- Sorter: ties among reliabilities keep ascending index order, and its
  table elaborates as two halves (R12).
- Fast nodes and duplicate removal, against the model's extended rules.

For sign-off:

- Formal proofs at small sizes of the requirements' invariants: eight
  distinct live paths once the list fills with no pointer to a freed entry,
  and exactly one result per candidate, with none lost or doubled (the OSD
  parity invariant follows with OSD). Each property is also written as
  concurrent SVA and run in the simulator.
- Line and branch coverage of at least 90% of the RTL, every exclusion with
  a reason, and cover points for the rows of this plan.
- Layout of the block at 425 MHz to every net routed with no router DRC
  violation and no negative setup or hold slack at the slow and fast
  corners.
- Equivalence of each routed netlist with its RTL.
- A gate-level run, in which the synthesized netlist passes one top-level
  test and, started from X, leaves reset with every control output known.
