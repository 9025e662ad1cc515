# Rowanberry-SCL

Rowanberry-SCL is a 5G NR PDCCH blind decoder written in SystemVerilog for
ASAP7 at 425 MHz. It takes one job per monitoring occasion: a 256-byte
descriptor from a ring in memory, the occasion's 6-bit soft values on a
128-bit AXI4-Stream, and CRC-aided list-8 polar decoding of up to 48
candidates against up to eight RNTIs, with an order-1 OSD retry for failed
candidates of up to 56 payload bits. A job can ask for adaptive decoding,
which decodes every candidate with two paths first, up to four candidates at
once, and decodes again with eight paths only the failures whose metric is
within their class's escalation threshold. It writes one 32-byte record per
candidate and one status record through a 128-bit AXI4 master.

This is release 1.0 with adaptive list escalation added. It holds the RTL of the whole block (`rtl/`), its
testbench, bus models, Python reference model and unit benches (`dv/`), the
specifications and notes (`doc/`), the constraints and layout settings
(`syn/`), the register header (`include/`) and the scripts that build and
check it. Every feature of the requirements is in it. The misses and limits
that remain are listed under Known issues below.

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
  and a threshold and floor for each of ten code classes (aggregation level,
  and A up to 40 bits or 41 to 56), reset to the recommended settings.
  Attempts overlap list decoding and are admitted by the job's cycle budget,
  counted from the later of the job's first stream beat and the cycle the
  previous job left the scheduler.
- Duplicate removal of a DCI found at two levels on overlapping CCEs.
- Adaptive list escalation, by the descriptor bit `adaptive`: two-path
  decodes in four lanes of two slots (four decodes at N = 128, two at 256,
  one at 512) that share one node program and run in lockstep, each lane
  with its own selection, metrics, offset, alive masks and early end.
  A lane whose paths all died with a best metric within `ESC_THRESHOLD` of
  its class is decoded again with eight paths from the same channel half.
  Records carry `two_path` or `escalated`, and the status record and
  `CNT_ESCALATIONS` count escalations. Jobs without the bit decode as
  before, record for record.
- Result writer with several INCR bursts outstanding, never across 4 KiB.

## Documents

- `doc/interface.rst`: ports, registers, descriptor, records, ordering,
  errors and reset.
- `doc/decoder.rst`: the decoder's bit-exact algorithm, node rules, OSD,
  budget and duplicate removal.
- `doc/microarchitecture.rst`: units and the interfaces between them.
- `doc/verification.rst`: testbench and vector files.
- `doc/testplan.rst`: what each test covers and what is not done.
- `doc/quantization.rst`: fixed-point choices and their measured loss, the
  OSD threshold and floor per class, where the frames that list decoding
  loses go, and the escalation thresholds with adaptive decoding's accuracy.
- `doc/coverage.rst` and `doc/formal.rst`: line and branch coverage, and
  what the proofs cover.
- `doc/design_review.rst`: review findings and the test that covers each.
- `dv/mutants/README.rst`: the deliberate test bugs and how they are run.
- `include/rwb_pdcch_regs.h`: register and memory layouts for software.

## Building and testing

The test command, which CI runs through `.ci/run`, is

```
make ci
```

which runs `make lint test elab perf coverage mutants` in that order, with
`make formal` beside them (see "How CI uses the cores" below).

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
  synchronizer, registers, result writer and OSD first pass, the winner
  parity of the whole OSD engine, the budget origin after idle gaps of any
  length, and one record per candidate in the scheduler alone and together
  with the duplicate filter, OSD queue and result buffer. It checks the
  list invariant of the list decoder and list manager to a bound of 22
  cycles from reset at N = 32. The list decoder's pointer rule is also
  proved for traces of any length at every N, on the decoder and its node
  sequencer with the list manager's clone commands free under the
  manager's contract. The list manager alone, with the datapath free under
  the rules that its checker asserts, is proved to keep one split at a
  time, to place from live parents, to stop only with an early end and to
  send clone commands only as the datapath expects them. The list and
  record proofs tie two-path decoding and `adaptive` to 0.
- `make mutants` reruns every deliberate one-line fault of
  `dv/mutants/table.tsv` recorded as killed or equivalent, and fails unless
  each still is.

`make accuracy`, `make osd-targets`, `make osd-targets-48`, `make osd-other-rnti`,
`make esc-thresholds`, `make accuracy-adaptive`, `make osd-targets-adaptive`,
`make synth`, `make pnr`, `make equiv` and `make gate` run outside CI.

- `make esc-thresholds` measures the recommended `ESC_THRESHOLD` of each
  class on the model, and `make accuracy-adaptive` and
  `make osd-targets-adaptive` measure accuracy and OSD false alarms with
  adaptive decoding at given thresholds (`ESC_THRESHOLDS`, the reset values
  by default).

- `make pnr` synthesizes and lays out each unit below the top alone, from
  `syn/config.mk` and `syn/rwb_pdcch_top.sdc`, at the slow (WC) and fast
  (BC) corners, and `syn/check_layout.py` checks the results.
  `make pnr UNIT=rwb_scheduler` lays out one unit.
- `make equiv` proves each routed netlist equal to its RTL.
- `make gate` synthesizes the top and runs the smoke test on its netlist
  from X, and fails if a control output is unknown after the reset.

Which tool runs each step, and its version, is in
`tools/README.rst`. The Python model needs numpy, py3gpp, numba, galois and
pytest, at the versions that `.ci/run` installs.

### How CI uses the cores

In a clean clone on this machine (8 cores), the whole of `.ci/run`,
installs included, took 19 minutes against an aim of 30 on an earlier
commit with three proofs fewer, and 29 minutes with two other jobs of about
two cores each running beside it. With the three proofs added since, a run
alone on the machine took 39 minutes, and the release candidate's run took
53 minutes while layout, synthesis and equivalence runs used most of the
cores. With the 44 adaptive top-level tests and the two-path bench cases, a
run alone on the machine took 45 minutes up to its last check.
Before the checks were spread over the cores it took 36 minutes.

`make formal` keeps one or two cores busy for most of its time, in the list
proof, so `make ci` runs it beside the other checks. These follow one
another, and each spreads its own work over every core. `JOBS` sets how many
jobs a target runs at once and defaults to the number of cores, as do
`FORMAL_JOBS` and `MUTANT_JOBS`. The output of each target is printed whole
when the target ends.

- `make lint` runs the two Verilator reads (without and with the checkers)
  and slang at once.
- `make test` runs the top-level runner, the unit benches and the model's
  self-tests side by side. The decode, OSD and construct benches start
  first, and each bench builds on two cores.
- The top-level runner builds the testbench in Verilator while the model
  writes the vector files, then runs the simulator's batch and the Verilator
  tests at once. Tests that start from a random state start first, and then
  those with the most vector data.
- `make perf` runs the decode bench beside the two job runs.
- `make coverage` runs the top-level tests on all cores but one, with the
  unit benches beside them.
- `make formal` runs one proof per core, the bounded list proof first. That
  proof runs its proof and its reachability run one after the other, and
  sets the length of the target.
- `make mutants` runs one row per core, the eqy and lemma proofs first.
- Verilator's C++ builds go through ccache when it is installed (`.ci/run`
  installs it), with the cache in `build/ccache`. The Verilator runtime is
  then compiled once for each set of options, and a mutant's bench compiles
  only the objects that its fault changes.

Each test, bench, proof and mutant row is judged as when it runs alone, and
any failure fails its target and the run.

## Measured results

The figures of the first table were measured on commit 379a6de, which adds
adaptive decoding, in its run of `.ci/run` and in the make targets named,
except the synthesis of `rwb_decode_path`, run on commit f2802ab, whose RTL
of that unit is the same.
The model runs (`make esc-thresholds`, `make accuracy-adaptive`,
`make osd-targets-adaptive`) were run on commit 01d1363, whose model and
decoding rules are those of 379a6de.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| One candidate, N = 512, K = 164, decoder start to verdict, eight paths | 1,100 cycles | 645 cycles | `make perf` |
| Escalated candidate, N = 512, K = 164, two-path start to eight-path verdict | 1,100 cycles | 1,063 cycles | `make perf` |
| Test plan job of 48 candidates, OSD enabled, budget 24,000, descriptor request to status response | 24,000 cycles | 22,336 cycles (16,773 with OSD disabled) | `make perf` |
| The same job with `adaptive` set, reset thresholds | 24,000 cycles | 22,707 cycles (22,953 with OSD disabled) | `make perf` |
| Four-lane two-path decode at N = 128, start to done | none | 156 cycles | `make perf` |
| Adaptive decoding at the reset thresholds against floating-point list-8 at 1% BLER (AL 1, 4, 16; 40 and 60 bits) | within 0.2 dB | 0.04 to 0.09 dB, at most 0.02 dB more than eight-path decoding | `make accuracy-adaptive` |
| OSD false alarms in adaptive mode, noise-only candidates with eight RNTIs, 20,000 per pair | at most 1 in 10,000 | 0 to 3 per pair. AL1: 2 (40 bits), 2 (56 bits). AL2: 3, 1. AL4: 1, 0. AL8: 2, 2. AL16: 1, 1. Missed at AL2 with 40 bits on this count (known issues) | `make osd-targets-adaptive OSD_ADAPTIVE_TRIALS=20000` |
| Recommended `ESC_THRESHOLD`, 100,000 frames at each of eight-path decoding's 10% and 1% points, at most 1 lost in 1,000 | reset values | 33, 17, 157, 118, 466, 409, 785, 704, 1,158, 1,057 (classes 0 to 9). Every noise-only candidate escalates at these values (known issues) | `make esc-thresholds` |
| Worst setup slack at 2,353 ps, slow corner, `rwb_decode_path` alone, synthesis only | 0 ps or more | +127.5 ps with an ideal clock and +17 ps against the layout estimate (499,952 cells). Worst path `u_list_manager.metric_q` to `ahead_m2`, 26 levels | `make synth UNIT=rwb_decode_path` |
| Worst setup slack at 2,353 ps, slow corner, whole design, synthesis only | 0 ps or more | +58.6 ps with an ideal clock and +43 ps against the layout estimate (803,006 cells). Worst path `u_code_construct.u_position_store.pos_slot_p1` to `cc_dec_pos`, 23 levels | `make synth` |
| Top-level tests against the model | all pass | 153 of 153 in the simulator (44 of them adaptive), and the 19 of them that also run in Verilator pass there | `make test-top` |
| Line and branch coverage of `rtl/`, 153 top-level tests and ten unit benches | 90% each | 98.8% of lines, 98.2% of branches | `make coverage` |
| Test plan cover points | each hit, or listed as a known miss | 52 of 52 hit (8 of them for two-path lanes and escalations) | `make coverage` |
| Formal proofs (15 proofs and their cover runs, the list proof bounded at 22 cycles at N = 32), with two-path decoding tied off | all pass | all pass, 1,349 s wall; the list proof took 1,066 s | `make formal` |
| Mutants | each killed or proved equivalent, at most 2 waived | 42 rows: 35 killed, 5 proved equivalent (M004, M005 and M046 by eqy, M045 and M015 by lemmas), 2 waived (M013, M048). All 40 that run behave as recorded in `make mutants` run alone on commit f68c1b6, after the `.ci/run` below found M015 no longer proved by eqy | `make mutants` |
| The whole check, `.ci/run` in a clean clone with an empty `HOME` | passes, about 30 minutes | failed on commit 379a6de in 45 minutes (2,704 s), at `make mutants` alone: M015 was no longer proved equivalent by eqy. Every other check passed. The row now has a lemma and `make mutants` passes alone, but the whole `.ci/run` was not rerun on the final commit | `.ci/run` (`make ci`) |

The release 1.0 figures below were measured on commit 3569b55, the release
candidate of release 1.0, except where a row says otherwise, and were not
rerun after adaptive decoding was added. Its 13 units other than the
construction unit were synthesized, laid out and checked for equivalence
on commit 1f0487a, whose RTL of those units is that of the release
candidate.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Bit-exact against floating-point list-8 at 1% BLER (AL 1, 4, 16; 40 and 60 bits) | within 0.2 dB | 0.03 to 0.08 dB, on commit 33207f8, whose decoding model is that of the release | `make accuracy` |
| OSD false alarms on noise-only candidates with eight RNTIs, 100,000 per pair, reset values | at most 1 in 10,000 | 8 to 10 in 100,000 at every pair. AL1: 9 (40 bits), 10 (56 bits). AL2: 10, 9. AL4: 9, 8. AL8: 9, 9. AL16: 10, 8. On commit 33207f8, as above | `make osd-targets` |
| Frames lost by list decoding that OSD recovers, at list decoding's 10% BLER, reset values | at least 20% | met at AL1 with 40 bits only. AL1: 52.1% (40 bits), 12.8% (56 bits). AL2: 15.4%, 15.8%. AL4: 1.6%, 0.7%. AL8: 1.0%, 0.2%. AL16: 0.9%, 0.2%. On commit 33207f8, as above | `make osd-targets` |
| Worst setup slack at 2,353 ps, slow corner, whole design, synthesis only, release 1.0 | 0 ps or more | +71.9 ps with an ideal clock and +63 ps against the synthesis layout estimate (777,663 cells). Worst path `u_job_engine.eng_wr_cycle` to `u_result_writer.status_cycles_q`, 37 levels | `make synth`, run through `make gate` |
| Worst setup slack at 2,353 ps, slow corner, `rwb_decode_path` alone, synthesis only, release 1.0 | 0 ps or more | +75.6 ps with an ideal clock and +5 ps against the layout estimate (482,236 cells). Worst path `u_list_manager.u_node_end.answer_word_q` to `row_q`, 24 levels | `make synth UNIT=rwb_decode_path`, run through `make pnr` |
| Layout at 2,353 ps, WC and BC, unit by unit (below) | routed, no DRC violation, setup and hold slack 0 ps or more | all 14 units meet it, at worst +229.3 ps setup (WC, `rwb_decode_path`) and +12.5 ps hold (BC, `rwb_osd_table_store`) | `make pnr` |
| Routed netlists against their RTL | all proved | 14 of 14 proved | `make equiv` |
| Synthesized top, `smoke` from X, control outputs after the reset | passes, all known | passes, none unknown | `make gate` |

The accuracy figures, the node sizes and the OSD settings are in
`doc/quantization.rst`.

### Layout

The whole top (about 778,000 cells) is far past 40,000 cells, so every unit
below the top is laid out alone at its full size, from the same
`syn/config.mk` and `syn/rwb_pdcch_top.sdc`, at 2,353 ps. A unit's ports
carry the SDC's port delays (a fifth of the period for maximum delays, 50 ps
and 0 ps for minimum delays on inputs and outputs), so the paths between
units are budgeted rather than measured. Every layout below has every net
routed, no router DRC violation and a minimum and a maximum delay on every
port, and its routed netlist is proved equal to its RTL. Where the reference
holds an x constant, the proof lets it take any value. Cells exclude fill
and tap cells. Area is the placed cells' area, macros included. The
construction unit is placed at 25% utilization and a density of 0.40,
because at 40%, and at 30% once its code size was registered, the router
left about 270 to 280 spacing and short faults.

| Unit | Size | Cells | Area (um²) | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) | Equivalence (`make equiv`) | Make target |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `rwb_reset_sync` | full | 10 | 5 | +1732.4 | +67.0 | +1813.8 | +31.1 | proved | `make pnr UNIT=rwb_reset_sync` |
| `rwb_result_buffer` | full | 3,168 | 3,452 | +1348.2 | +52.2 | +1378.4 | +18.6 | proved | `make pnr UNIT=rwb_result_buffer` |
| `rwb_osd_table_store` | full | 4,646 | 6,096 | +1112.5 | +69.6 | +1520.5 | +12.5 | proved (x free) | `make pnr UNIT=rwb_osd_table_store` |
| `rwb_regs` | full | 4,151 | 618 | +689.8 | +27.5 | +1309.2 | +25.9 | proved | `make pnr UNIT=rwb_regs` |
| `rwb_soft_buffer` | full | 5,673 | 12,016 | +1029.2 | +65.5 | +1496.0 | +26.3 | proved (x free) | `make pnr UNIT=rwb_soft_buffer` |
| `rwb_result_writer` | full | 8,279 | 1,088 | +259.0 | +26.6 | +1093.6 | +20.4 | proved (x free) | `make pnr UNIT=rwb_result_writer` |
| `rwb_scheduler` | full | 18,095 | 2,323 | +791.1 | +38.3 | +1357.7 | +24.4 | proved | `make pnr UNIT=rwb_scheduler` |
| `rwb_dup_filter` | full | 20,382 | 2,836 | +569.6 | +34.8 | +1468.9 | +26.6 | proved (x free) | `make pnr UNIT=rwb_dup_filter` |
| `rwb_osd_queue` | full | 21,753 | 2,990 | +394.6 | +40.0 | +1324.2 | +26.5 | proved (x free) | `make pnr UNIT=rwb_osd_queue` |
| `rwb_job_engine` | full | 21,185 | 2,984 | +634.1 | +54.4 | +1288.4 | +25.1 | proved | `make pnr UNIT=rwb_job_engine` |
| `rwb_rate_recovery` | full | 20,236 | 2,888 | +1233.6 | +67.3 | +1600.8 | +31.3 | proved | `make pnr UNIT=rwb_rate_recovery` |
| `rwb_code_construct` | full, 25% utilization | 44,911 | 6,568 | +948.6 | +65.7 | +1471.7 | +22.9 | proved | `make pnr UNIT=rwb_code_construct` |
| `rwb_osd` | full | 161,027 | 21,412 | +760.9 | +71.3 | +1397.0 | +29.2 | proved (x free) | `make pnr UNIT=rwb_osd` |
| `rwb_decode_path` | full | 583,809 | 74,902 | +229.3 | +42.0 | +1182.7 | +16.6 | proved (x free) | `make pnr UNIT=rwb_decode_path` |

## Known issues

No test fails and no test plan cover point is missed (`dv/tests/known_failing.txt`
and `dv/coverage/known_misses.txt` are empty). Each line below gives the
issue, then its reason.

Missed targets

- **OSD recovery is met at 1 of 10 pairs.** Only AL1 with 40 bits recovers
  a fifth of the lost frames (52.1%); AL1/56 gives 12.8%, AL2 15.4% and
  15.8%, AL4 1.6% and 0.7%, AL8 1.0% and 0.2%, AL16 0.9% and 0.2%
  (`make osd-targets`). At AL2 and above most lost frames have several
  wrong basis decisions (3.0 to 6.8 on average), which order 1 cannot
  repair, and a floating-point OSD does no better. At AL1/56 the
  false-alarm limit holds the threshold at 1,536, although the sent word is
  the winner in 82% of the lost frames.
- **OSD false alarms in adaptive mode were counted on 20,000 noise-only
  candidates per pair, not 100,000** (`make osd-targets-adaptive`), for
  lack of time. AL2 with 40 bits gave 3, over the 2 that the limit allows
  at that count. Every candidate but one escalated and ended with the
  eight-path outcome, so these are the candidates of `make osd-targets`,
  whose 100,000 per pair give 10 for that pair, at the limit.
Limits of the measurements

- **The false-alarm margin is small.** The reset values give 8 to 10 false
  alarms in 100,000 against a limit of 10, because each threshold is the
  largest within the limit on the same seeded trials.
- **DCIs sent to other RNTIs are accepted by OSD in up to 6 of 5,000 per
  pair** (`make osd-other-rnti`, last run before this release on the same
  model), about as often as list decoding passes them (up to 4). The
  requirement covers noise-only candidates only.
- **Class settings are measured at 40 and 56 bits, and at 48 bits for AL1
  and AL2 only** (`make osd-targets-48`). Other sizes of a class are taken
  to be no worse.
- **Accuracy, thresholds and the floor assume soft values at an RMS of 5
  LSB.** A real demapper's scaling has not been measured.
- **False alarms are counted on the model only**, not at the top level,
  because 100,000 trials per pair take too long in simulation. The model is
  bit-exact to the RTL on every test.
- **The whole top is not laid out in one piece.** It is about 780,000
  cells, so each unit is laid out alone with budgeted port delays, and the
  paths between units are timed only in synthesis with estimated wires.

- **Escalation thresholds are measured at 40 and 60 bits with one RNTI**,
  at the SNRs of eight-path decoding's 10% and 1% block error rates.
  Other sizes of a class, merged decodes and several RNTIs are taken to be
  no worse.
- **Layout and equivalence were not rerun for adaptive decoding**, nor
  `make gate`. The layout rows are those of release 1.0, and 14 RTL files
  have changed since. Only synthesis (`make synth`, whole design and
  `rwb_decode_path` alone) was run on the new RTL.

Limits of the proofs

- **No proof covers two-path decoding.** The list proofs and the record
  proofs tie `adaptive` and the two-path mode to 0, so the list invariant
  at two paths per lane and one record per candidate with escalations are
  checked only by the checkers' assertions in simulation.

- **The list properties are bounded at 22 cycles from reset at N = 32.**
  Ranks, distinct paths and the growth of the list are proved only up to
  the first cycle of a full list. Later splits, node ends and clones on a
  full list are checked in simulation. The manager's own rules and the
  decoder's pointer rule are proved for any length, but the counting
  properties need the 16 children's ranks to be a permutation, which no
  engine closed by induction, and a bounded run of the manager alone
  stalled at its first full list.
- **The bounded list proof is slow.** It took 937 s in a run of `.ci/run`
  alone and 1,078 s on a heavily loaded machine, where it took 419 s before
  the list manager's contract was added to it. A run may take 1,800 s, so
  it passes, but not well inside the 20 minutes that we aim for. The
  whole `.ci/run` took 45 minutes alone on the machine with adaptive
  decoding's tests (39 before), against an aim of 30.
- **One record per candidate is proved with the duplicate filter, OSD
  queue and result buffer only for jobs of up to 4 candidates and 2
  RNTIs**, because larger models do not close. The scheduler alone is
  proved at 48. Its time bound starts at a job's last record and leaves out
  cycles spent waiting on a neighbour.
- **The OSD parity is proved at 4 rows and 8 positions with the scores, the
  sort order and the tables free.** Scores, the CRC check and the threshold
  of a winner are checked in simulation.
- **The budget origin after an idle gap rests on one assumption**: a first
  beat that came before the previous job's exit is handed off within 2^30
  cycles. Only a stream stalled for 2.5 s with the timeout off breaks it,
  and then the origin is early by at most the previous job's decode time.
- **A few properties have no twin in the other form.** The skid buffer's
  data order and `f_status_after_responses` are checked in proofs only,
  the soft gather FIFO's input-side properties are assumed and not proved
  for that instance, and the result writer proof leaves out
  `a_out_data_order`.

Limits of the tests

- **For a budget between 0 and one that fits every attempt, the testbench
  accepts either form of each OSD-eligible record**, because which attempts
  fit depends on timing. Status counts and counters are then checked
  against the records found in memory.
- **Abort and reset cases in an OSD attempt and in duplicate removal are
  placed by cycle counts measured on this RTL.** A change of decode timing
  can move the event out of its window and fail the test. `abort` and
  `abort_decoding` are checked by properties, not exact records.
- **No port shows a running OSD attempt**, and counters move only when a
  job's status write is answered, so a traffic reset run cannot tell by
  itself whether it met an attempt. `traffic_reset_probe` pairs a reset
  seed with an abort only by its seed.
- **No traffic abort seed lands in duplicate removal** (35 tried). Only the
  directed `abort_in_dup` test reaches it.
- **Some waits never happen in any test**: refused result-buffer requests of
  the duplicate filter and OSD queue, the job engine's `FETCH_END`,
  `FETCH_BIND`, `JOB_FETCH`, `JOB_BIND` and `JOB_READY` waits,
  `CHECK_DRAIN` and `BUILD_FINISH`. Their partners are always ready.
- **A counter read with its AR handshake in the cycle of the status
  response is not tested**, because the testbench sees that response only
  during the cycle.
- **In `dup_list_and_osd` the list pass also has the higher confidence**, so
  no test tells the list-before-OSD rule from the confidence rule.
- **The false-alarm counts no longer tell the design review's faulty
  selection key (R13) from the specified one**, because with fast nodes
  both give no false pass. The decode bench's path-by-path comparison with
  the model catches it.
- **The re-rank case (R8) scales its soft values by ten**, because at the
  normal scale trailing RATE0 nodes never reordered the paths in about
  40,000 model decodes.
- **The duplicate filter and OSD queue benches check against their own
  behavioural references.** Both units are checked against the model at
  the top level.
- **py3gpp 0.6.0 has no DCI encoder and only repetition rate matching**, so
  puncturing, shortening and pre-freezing are checked against the model's
  own reading of TS 38.212 section 5.4.1.1, and the whole encode chain
  against py3gpp only at AL8 and AL16.
- **Mutants M013 and M048 are waived**, with their reasons in
  `dv/mutants/README.rst`. M045 is proved equivalent only under the
  scheduler's order, which the scheduler's checker asserts in simulation.

- **No test writes `ESC_THRESHOLD` while an adaptive job decodes**,
  because which groups take the new value depends on timing.
- **Aborts in adaptive jobs land where cycle counts put them**
  (`adaptive_abort`, seeds 1 to 19), not at chosen points of the order of
  final outcomes, and the escalation count of an aborted job is checked
  only between the escalated decodes it kept and the model's count.
- **Repeated code is not factored.** Of the pairs of six or more alike
  lines that touch the lines added for adaptive decoding (208), most are
  port hook-ups of the formal environments, the benches and the top that
  repeat a unit's port list, and scenario builders that repeat those of
  earlier scenarios.
- **No new mutants were drawn over the lines that adaptive decoding added
  or changed.** The existing rows were moved to where their text now
  stands and still run.

Behaviour to note

- **Adaptive decoding saves no decoding time on noise-only candidates.**
  At the recommended thresholds every noise-only candidate escalates
  (`make esc-thresholds`), because a two-path list on noise ends with a
  smaller best metric than the list of a failed codeword (we take it to end
  at an earlier CRC check, which was not measured). A threshold
  that escalates half of them loses 14% to 17% of the frames at the 10%
  point. The test plan's job therefore takes longer in adaptive mode
  (`make perf`, below), and the saving comes only from candidates that pass
  at two paths. The escalation rule is as specified and was not changed.
- **Jobs without `adaptive` decode record for record as before, but not
  cycle for cycle.** Rate recovery now reads two sub-blocks a cycle up to
  N = 256, so the test plan's job takes 22,336 cycles instead of 22,438.
- **A descriptor that lists one RNTI twice can keep a duplicate**, because
  duplicate removal compares matched RNTI indices (Decoder algorithm,
  Duplicate removal), and two candidates can match the same value at
  different indices.
