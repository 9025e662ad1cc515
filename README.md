# Rowanberry-SCL

Rowanberry-SCL is a 5G NR PDCCH blind decoder written in SystemVerilog for
ASAP7 at 425 MHz. It takes one job per monitoring occasion: a 256-byte
descriptor from a ring in memory, the occasion's 6-bit soft values on a
128-bit AXI4-Stream, and CRC-aided list-8 polar decoding of up to 48
candidates against up to eight RNTIs, with an order-1 OSD retry for failed
candidates of up to 56 payload bits. It writes one 32-byte record per
candidate and one status record through a 128-bit AXI4 master.

```
 s_axil ──> rwb_regs ──────────── cfg, irq
               ^
 m_axi AR/R <─> rwb_job_engine ──> rwb_soft_buffer <── s_axis (first beat, occasion number)
               │      ^                │ gather
               │      │                v
               │   rwb_scheduler ──> rwb_rate_recovery ──────────────┐
               │    │  │   │            │ channel LLRs               │ OSD LLRs
               │    │  │   v            v                            v
               │    │  │ rwb_code_construct ──> rwb_decode_path    rwb_osd
               │    │  │   │ node program,    (node sequencer,     (column engine,
               │    │  │   │ position rows     list decoder,        rwb_reliability_sort,
               │    │  │   v                   list manager,        basis, score)
               │    │  │ rwb_osd_table_store   node end, CRC check)  ^  │
               │    │  │   └───────────────────────────────────────────┘  │
               │    │  rwb_osd_queue (admission, budget) <────────────────┘
               │    rwb_dup_filter
               │      v
               │   rwb_result_buffer
               v      v
           rwb_result_writer ──> m_axi AW/W/B
```

## Features

- Descriptor ring with doorbell, two held jobs, in-order completion, status
  record, interrupt, enable and idle for a quiet stop, and abort.
- Header checks (MALFORMED) and candidate checks (INVALID records, including
  K > E and a fifth DCI size).
- Soft-value stream bound to descriptors by an 8-bit occasion number on the
  first beat, with `tlast`, UNDERRUN, OVERRUN, timeout and resynchronisation
  rules. A late, skipped or stale occasion never shifts later jobs.
- Code construction per TS 38.212 (reliability sequence, rate-matching
  pre-freezing, DCI interleaver, CRC-24C rows) with a node program of
  RATE0, RATE1, REP and SPC nodes, and rate recovery with repetition,
  puncturing and shortening.
- CRC-aided list-8 decoding by fast nodes (Fast-SSCL splits on the least
  reliable positions, a three-cycle split loop), lazy path copies, per-path
  CRC syndromes and RNTI alive masks tested at the end of every node, merged
  decodes of identical candidates, multiple-match flag and confidence.
- Order-1 OSD for failed candidates of up to 56 bits: stable counting sort
  of the reliabilities, basis by a 64 x 64 GF(2) transform at one column per
  cycle, 65 scores in parallel over the transmitted positions, free CRC bits,
  threshold and floor. Attempts overlap list decoding and are admitted by the
  job's cycle budget, counted from the first stream beat.
- Duplicate removal of a DCI found at two levels on overlapping CCEs.
- Result writer with several INCR bursts outstanding, never across 4 KiB.

## Documents

- `doc/interface.rst`: ports, registers, descriptor, records, ordering,
  errors and reset.
- `doc/decoder.rst`: the decoder's bit-exact algorithm, node rules, OSD,
  budget and duplicate removal.
- `doc/microarchitecture.rst`: units and the interfaces between them.
- `doc/verification.rst`: testbench and vector files.
- `doc/testplan.rst`: what each test covers and what is still planned.
- `doc/quantization.rst`: fixed-point choices and their measured loss, and
  the OSD threshold and floor.
- `doc/coverage.rst` and `doc/formal.rst`: line and branch coverage, and
  what the proofs cover.
- `doc/design_review.rst`: review findings and the test that covers each.
- `dv/mutants/README.rst`: the deliberate test bugs and how they are run.
- `include/rwb_pdcch_regs.h`: register and memory layouts for software.

## Building and testing

The test command, which CI runs through `.ci/run`, is

```
make lint test elab perf coverage formal mutants
```

- `make lint` runs Verilator `-Wall` and slang on the whole design.
- `make test` runs the model's self-tests, the unit benches and the
  top-level tests against the model's vector files.
- `make elab` reads the design in synthesis and fails on a latch, loop,
  undriven or multiply driven net.
- `make perf` prints the latency figures against their targets, and fails
  when a run fails, a figure cannot be read or either figure is over its
  target.
- `make coverage` reruns the top-level tests and the unit benches in
  Verilator with coverage on, and fails under 90% of the line or of the
  branch points of `rtl/`, or on a cover point of the test plan that no
  test hits and that `dv/coverage/known_misses.txt` does not list.
- `make formal` proves the properties of the FIFO, skid buffer, reset
  synchronizer, registers, result writer and OSD first pass.
- `make mutants` reruns every deliberate one-line fault of
  `dv/mutants/table.tsv` recorded as killed or equivalent, and fails unless
  each still is.

`make accuracy`, `make osd-targets` and `make synth` run outside CI. Which
tool runs each step, and its version, is in `tools/README.rst`. The Python
model needs numpy, py3gpp, numba, galois and pytest, at the versions that
`.ci/run` installs.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| One candidate, N = 512, K = 164, decoder start to verdict | 1,100 cycles | 645 cycles | `make perf` |
| Test plan job of 48 candidates, OSD enabled, budget 24,000, descriptor request to status response | 24,000 cycles | 22,438 cycles (16,789 with OSD disabled) | `make perf` |
| Bit-exact against floating-point list-8 at 1% BLER (AL 1, 4, 16; 40 and 60 bits) | within 0.2 dB | 0.03 to 0.08 dB | `make accuracy` |
| OSD false alarms on noise-only candidates, 100,000 per pair, AL 1, 4, 16, 40 and 56 bits | at most 1 in 10,000 | at most 8 in 100,000 (AL1, 56 bits, eight RNTIs), 0 elsewhere | `make osd-targets` |
| Frames lost by list decoding that OSD recovers, at list decoding's 10% BLER | at least 20% | 21.7% at AL1 with 56 bits, 0% at the other five pairs | `make osd-targets` |
| Worst setup slack at 2,353 ps, slow corner, whole design, synthesis only | 0 ps or more | +30.6 ps with an ideal clock, +3 ps against the synthesis layout estimate (774,962 cells) | `make synth` |
| Top-level tests against the model | all pass | 73 of 73 (67 in the simulator, 6 also in Verilator) | `make test` |
| Line and branch coverage of `rtl/`, 67 top-level tests and ten unit benches | 90% each | 98.7% of lines, 97.8% of branches | `make coverage` |
| Test plan cover points | each hit, or listed as a known miss | 38 of 40 hit, 2 known misses | `make coverage` |
| Formal proofs (6 units, 8 proofs and their cover runs) | all pass | all pass | `make formal` |
| Mutants | each killed or proved equivalent, at most 2 waived | 42 rows: 35 killed, 4 proved equivalent by eqy, 2 waived (M013, M048), 1 open (M045) | `make mutants` |

The accuracy figures, the node sizes and the OSD settings are in
`doc/quantization.rst`. Layout and the equivalence check of a netlist have
no make target yet and have not been run.

## Known issues

- OSD recovers at least a fifth of the frames that list decoding loses only
  at AL1 with 56 bits (21.7%). It recovers none at AL1 with 40 bits, at AL4
  and at AL16 (`make osd-targets`). At AL4 and AL16 the most reliable basis
  positions already hold several wrong decisions at that SNR, which a single
  flip cannot repair, and at AL1 one threshold cannot serve both sizes. Two
  settings of the threshold were tried.
- OSD_THRESHOLD and OSD_FLOOR reset to 0, which accepts only an OSD winner
  with score 0. Software programs the values that `doc/quantization.rst`
  gives (1,664 and 128). At those values the AL1, 56-bit false-alarm count
  (8 in 100,000 with eight RNTIs) is close to the limit of 10.
- Timing is known only from synthesis (slow corner, ideal clock, estimated
  wires). Layout, hold timing and the equivalence check of a netlist have not
  been run.
- The formal proofs do not yet cover the list invariant, the
  one-record-per-candidate rule or the OSD score unit. The OSD parity
  invariant is proved only for the first pass, at four message rows.
- For a budget between 0 and one that fits every attempt, the model gives
  both forms of each OSD-eligible record and the testbench accepts either,
  because which attempts fit depends on timing. The model applies duplicate
  removal to the attempted form only, and has no rule for an abort that
  meets an OSD attempt or duplicate removal, so no test combines these.
- The noise-only and all-zero false-alarm counts no longer tell a
  selection key that ranks dead paths last (design review R13) from the
  specified one, because with fast nodes both give no false pass. The decode
  bench's path-by-path comparison with the model is what catches it.
- The top-level re-rank case (design review R8) scales the DCI's soft values
  by ten, because at the normal scale trailing RATE0 nodes never reordered
  the paths in about 40,000 model decodes.
- The duplicate filter and OSD queue unit benches check against their own
  behavioural references. Both units are checked against the model at the
  top level.
- py3gpp 0.6.0 has no DCI encoder and only repetition rate matching, so the
  model checks puncturing, shortening and pre-freezing against its own
  reading of TS 38.212 section 5.4.1.1, and the full encode chain against
  py3gpp only at AL8 and AL16.
- Abort is checked by properties, not against exact records, because which
  candidates end ABORTED depends on timing.
- No test places an abort or a reset while an OSD attempt is in flight, so
  the cover points `cp_abort_during_osd` and `cp_reset_during_osd` are listed
  as known misses in `dv/coverage/known_misses.txt` and `doc/coverage.rst`.
- `make coverage` took 49 minutes with `JOBS=2` on this machine under a
  load average near 25, and 28 minutes near 16, nearly all of it in Verilator's C++ builds of the
  testbench and the unit benches (`doc/coverage.rst`). It runs them in
  parallel, but a build of one bench cannot be split further. The whole CI
  command has not been timed with coverage in it, so the 30-minute aim is
  not shown to hold.
- Two mutants, M013 and M048, are waived with their reasons in
  `dv/mutants/README.rst`, and M045 in the OSD queue is neither killed nor
  proved equivalent. We expect it to be equivalent at the top, because every
  job is handed to the queue before its member results.
