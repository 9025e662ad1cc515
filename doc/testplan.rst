Test plan
=========

Every test is self-checking. Expected values come from the reference model
or from the specification, and a test that cannot run fails. ``make test``
runs all of the tests below with fixed seeds and assertions on, and each
top-level run adds random stalls on every port unless the scenario turns
them off.

Model self-tests
----------------

``make test-model`` runs the model's pytest suite (``dv/model/tests``):

- construction, rate matching and the CRC against py3gpp at every level and
  on both sides of the puncturing and shortening switch;
- the fixed-point and floating-point decoders against py3gpp's decoder at
  high SNR, and the fixed-point decoder against a plain transcription of the
  decoder specification, path by path;
- encode and decode round trips, record and status packing;
- the noise-only false-alarm check and the all-zero rule.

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
   * - ``smoke``, ``random_jobs``
     - random jobs of 1 to 48 candidates over all five levels, up to four
       DCI sizes and one to eight RNTIs, DCIs and noise, every record field
   * - ``two_jobs_held``, ``ring_wrap``, ``three_short_jobs_wstall``
     - job ownership and ring order (R2)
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
     - reset in mid-traffic, outstanding requests dropped, an access on each
       port in the first cycle after release (R3, R5)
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
   * - ``perf_candidate``, ``perf_job``
     - the latency targets, also run by ``make perf``

Runs marked ``random-init`` in ``dv/tests/top_tests.txt`` start the block
from a random state, and runs marked ``verilator`` also run in the second
simulator.

Planned with the units that are not built
-----------------------------------------

- OSD: every accepted output satisfies all parity checks, the
  false-alarm rate per level on noise-only candidates (R7), an all-zero CCE
  candidate through the OSD (R7), the unit bench against a galois row
  reduction (R9) and its one-column-per-cycle throughput (R10).
- OSD budget: a prefetched job whose occasion arrives late still runs its
  OSD attempts within its budget, counted from its first beat or the
  decoder's release (S3), and the test plan's job with OSD enabled and
  budget 24,000 (R11).
- OSD table store: two held jobs with 20 eligible pairs each, so every
  retry reads its own code's table (S5).
- Sorter: ties among reliabilities keep ascending index order, and its
  table elaborates as two halves (R12).
- Fast nodes and duplicate removal, against the model's extended rules.
