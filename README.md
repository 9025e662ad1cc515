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
  and a threshold and floor for each of ten code classes (aggregation level,
  and A up to 40 bits or 41 to 56), reset to the recommended settings.
  Attempts overlap list decoding and are admitted by the job's cycle budget,
  counted from the later of the job's first stream beat and the cycle the
  previous job left the scheduler.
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
- `doc/quantization.rst`: fixed-point choices and their measured loss, the
  OSD threshold and floor per class, and where the frames that list
  decoding loses go.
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
  length, and one record per candidate in the
  scheduler alone and together with the duplicate filter, OSD queue and
  result buffer, and checks the list invariant of the list decoder and list
  manager to a bound of 22 cycles from reset at N = 32. The list decoder's
  pointer rule is also proved for traces of any length at every N, on the
  decoder and its node sequencer with the list manager's clone commands
  free under the manager's contract. The list manager
  alone, with the datapath free under the rules that its checker asserts,
  is proved to keep one split at a time, to place from live parents, to
  stop only with an early end and to send clone commands only as the
  datapath expects them.
- `make mutants` reruns every deliberate one-line fault of
  `dv/mutants/table.tsv` recorded as killed or equivalent, and fails unless
  each still is.

`make accuracy`, `make osd-targets`, `make osd-targets-48`, `make osd-other-rnti`,
`make synth`, `make pnr`, `make equiv` and `make gate` run outside CI.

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
installs included, took 19 minutes against an aim of 30, and 29 minutes
with two other jobs of about two cores each running beside it. Before the
checks were spread over the cores it took 36 minutes.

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

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| One candidate, N = 512, K = 164, decoder start to verdict | 1,100 cycles | 645 cycles | `make perf` |
| Test plan job of 48 candidates, OSD enabled, budget 24,000, descriptor request to status response | 24,000 cycles | 22,438 cycles (16,789 with OSD disabled) | `make perf` |
| Bit-exact against floating-point list-8 at 1% BLER (AL 1, 4, 16; 40 and 60 bits) | within 0.2 dB | 0.03 to 0.08 dB | `make accuracy` |
| OSD false alarms on noise-only candidates with eight RNTIs, 100,000 per pair, reset values | at most 1 in 10,000 | AL1: 9 in 100,000 (40 bits), 10 (56 bits). AL4: 9, 8. AL16: 10, 8 | `make osd-targets` |
| Frames lost by list decoding that OSD recovers, at list decoding's 10% BLER, reset values | at least 20% | AL1: 52.1% (40 bits), 12.8% (56 bits). AL4: 1.6%, 0.7%. AL16: 0.9%, 0.2% | `make osd-targets` |
| Worst setup slack at 2,353 ps, slow corner, whole design, synthesis only | 0 ps or more | -16.6 ps with an ideal clock (`u_osd_queue` `head_q` to `charge_q`, 40 levels), +20 ps against the synthesis layout estimate (776,517 cells) | `make synth` |
| Layout at 2,353 ps, WC and BC, unit by unit (below) | routed, no DRC violation, setup and hold slack 0 ps or more | all 14 units meet it, at worst +259.0 ps setup (WC, `rwb_result_writer`) and +12.5 ps hold (BC, `rwb_osd_table_store`) | `make pnr` |
| Routed netlists against their RTL | all proved | 14 of 14 proved | `make equiv` |
| Synthesized top, `smoke` from X, control outputs after the reset | passes, all known | passes, none unknown | `make gate` |
| Top-level tests against the model | all pass | 91 of 91 in the simulator, and the 11 of them that also run in Verilator pass there | `make test-top` |
| Line and branch coverage of `rtl/`, 91 top-level tests and ten unit benches | 90% each | 98.7% of lines, 97.9% of branches | `make coverage` |
| Test plan cover points | each hit, or listed as a known miss | 44 of 44 hit | `make coverage` |
| Formal proofs (12 checkers, 14 proofs and their cover runs, the list proof bounded at 22 cycles at N = 32) | all pass | all pass | `make formal` |
| Mutants | each killed or proved equivalent, at most 2 waived | 42 rows: 35 killed, 5 proved equivalent (4 by eqy, M045 by a lemma under the scheduler's order), 2 waived (M013, M048) | `make mutants` |

The accuracy figures, the node sizes and the OSD settings are in
`doc/quantization.rst`.

### Layout

The whole top (about 775,000 cells) is far past 40,000 cells, so every unit
below the top is laid out alone at its full size, from the same
`syn/config.mk` and `syn/rwb_pdcch_top.sdc`, at 2,353 ps. A unit's ports
carry the SDC's port delays (a fifth of the period for maximum delays, 50 ps
and 0 ps for minimum delays on inputs and outputs), so the paths between
units are budgeted rather than measured. Every layout below has every net
routed, no router DRC violation and a minimum and a maximum delay on every
port, and its routed netlist is proved equal to its RTL. Where the reference
holds an x constant, the proof lets it take any value. Cells exclude fill
and tap cells. Area is the placed cells' area, macros included. The
construction unit is placed at 30% utilization, because at 40% the router
left about 270 spacing and short faults on M4 after the unit was split into
its walk and interleaver parts.

| Unit | Size | Cells | Area (um²) | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) | Equivalence (`make equiv`) | Make target |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `rwb_reset_sync` | full | 10 | 5 | +1732.4 | +67.0 | +1813.8 | +31.1 | proved | `make pnr UNIT=rwb_reset_sync` |
| `rwb_result_buffer` | full | 3,168 | 3,452 | +1348.2 | +52.2 | +1378.4 | +18.6 | proved | `make pnr UNIT=rwb_result_buffer` |
| `rwb_osd_table_store` | full | 4,646 | 6,096 | +1112.5 | +69.6 | +1520.5 | +12.5 | proved (x free) | `make pnr UNIT=rwb_osd_table_store` |
| `rwb_regs` | full | 4,151 | 618 | +689.8 | +27.5 | +1309.2 | +25.9 | proved | `make pnr UNIT=rwb_regs` |
| `rwb_soft_buffer` | full | 5,880 | 12,030 | +879.3 | +75.2 | +1420.8 | +34.1 | proved (x free) | `make pnr UNIT=rwb_soft_buffer` |
| `rwb_result_writer` | full | 8,279 | 1,088 | +259.0 | +26.6 | +1093.6 | +20.4 | proved (x free) | `make pnr UNIT=rwb_result_writer` |
| `rwb_scheduler` | full | 18,095 | 2,323 | +791.1 | +38.3 | +1357.7 | +24.4 | proved | `make pnr UNIT=rwb_scheduler` |
| `rwb_dup_filter` | full | 20,382 | 2,836 | +569.6 | +34.8 | +1468.9 | +26.6 | proved (x free) | `make pnr UNIT=rwb_dup_filter` |
| `rwb_osd_queue` | full | 21,753 | 2,990 | +394.6 | +40.0 | +1324.2 | +26.5 | proved (x free) | `make pnr UNIT=rwb_osd_queue` |
| `rwb_job_engine` | full | 20,968 | 2,977 | +641.1 | +44.4 | +1285.0 | +24.6 | proved | `make pnr UNIT=rwb_job_engine` |
| `rwb_rate_recovery` | full | 20,236 | 2,888 | +1233.6 | +67.3 | +1600.8 | +31.3 | proved | `make pnr UNIT=rwb_rate_recovery` |
| `rwb_code_construct` | full, 30% utilization | 44,567 | 6,540 | +955.0 | +73.3 | +1546.7 | +31.2 | proved | `make pnr UNIT=rwb_code_construct` |
| `rwb_osd` | full | 161,027 | 21,412 | +760.9 | +71.3 | +1397.0 | +29.2 | proved (x free) | `make pnr UNIT=rwb_osd` |
| `rwb_decode_path` | full | 583,809 | 74,902 | +229.3 | +42.0 | +1182.7 | +16.6 | proved (x free) | `make pnr UNIT=rwb_decode_path` |

## Known issues

- OSD recovers at least a fifth of the frames that list decoding loses only
  at AL1 with 40 bits (52.1% at the reset threshold of 4,096). Five of the
  six required pairs miss it at their reset values, which are the largest
  thresholds within the false-alarm limit (`make osd-targets`):
  - AL4 with 40 and 56 bits (1.6%, 0.7%) and AL16 with 40 and 56 bits
    (0.9%, 0.2%). At least 98% of these lost frames have more than one
    wrong decision among the basis positions, which order 1 cannot repair,
    and a floating-point OSD does no better.
  - AL1 with 56 bits (12.8%). The sent word is the winner in 82% of the
    lost frames, but with eight RNTIs and only eight free CRC bits noise
    finds a matching winner so often that the threshold must stay at 1,536
    to hold the false-alarm limit. The lowest winner among the words whose
    free bits match gains nothing.
- The false-alarm requirement covers noise-only candidates. DCIs sent to
  another RNTI and tested against eight others were accepted by OSD at the
  reset values in 0 to 6 of 5,000 per pair (`make osd-other-rnti`),
  up to 12 times the noise-only limit and about as often as list decoding
  itself passed them (0 to 4).
- The whole design misses the clock by 16.6 ps in synthesis with an ideal
  clock (`make synth`, run through `make gate`), on the OSD queue's path
  from `head_q` to `charge_q` through 40 levels, and meets the synthesis
  layout estimate by 20 ps. Before the scheduler split and the OSD class
  table the same path had +30.6 ps. The queue laid out alone meets the
  clock with +168.8 ps at WC, so the miss comes from how synthesis sizes
  the whole design, but the path has not been pipelined.
- The whole top has not been laid out in one piece. Each unit is laid out
  alone with budgeted port delays, so the paths between units are timed
  only in synthesis of the top (ideal clock, estimated wires).
- `rwb_decode_path` misses the clock in synthesis alone (-28.7 ps with an
  ideal clock, 38 register inputs of `u_list_decoder`, from
  `parent_select_e` through 33 levels to `g_small[*].stage_q` and the
  stage banks), although its layout meets it (+339.7 ps). Its layout took
  47 minutes on two cores, and its equivalence check ten minutes.
- The list invariant is proved only to 22 cycles from reset at N = 32,
  which takes in the split that fills the list and the first cycle of a
  full list but no later split or node end, so the full list is checked in
  simulation alone. The pointer rule alone holds for any length, given the
  list manager's clone contract, which is checked in simulation.
  Induction with an inductive set of proof aids, PDR and longer bounds did
  not fit the time of a run (see `doc/formal.rst`). The proof of the list
  manager alone does not take in the list invariant either: distinct paths
  are inductive given one proof aid that gave no answer in five minutes,
  and no solver we tried proves that the ranks of 16 children are a
  permutation. One record per
  candidate is proved on the scheduler alone at 48 candidates, and with
  the duplicate filter, OSD queue and result buffer only for jobs of up to
  four candidates and two RNTIs. The
  bound on a job's time in the scheduler starts at its last record and
  leaves out the cycles spent waiting on a neighbour. The OSD parity
  invariant is proved for the whole engine at four message rows and eight
  positions, with the scores, the sort order and the table contents free,
  so the score values, the CRC check and the threshold of a winner are
  checked in simulation alone.
- For a budget between 0 and one that fits every attempt, the model gives
  both forms of each OSD-eligible record and the testbench accepts either,
  because which attempts fit depends on timing. Only an attempt that costs
  more than the whole budget is known to be refused. Duplicate removal is
  applied to each form, but a scenario where one decode's form changes
  another decode's duplicate flag cannot be written and the model refuses
  it. Where the form decides the job's status counts and counters, the
  testbench checks them against the records found in memory rather than
  against the model. In `dup_list_and_osd` the list pass also has the higher
  confidence, as every list pass does against an OSD pass unless its
  confidence is 0, so no test tells the list-before-OSD rule from the
  confidence rule.
- No port shows a running OSD attempt, and a reset clears the job and the
  counters, so a traffic reset run cannot tell by itself whether it met an
  attempt. `traffic_reset_probe` repeats a reset seed with an abort at the
  same step, and its status record shows that seed 2 meets one, but the two
  runs are paired only by their seed and the abort takes effect a few cycles
  after the reset would have. `CNT_OSD_ATTEMPTS` counts attempts started, but
  the interface specification does not say when a counter moves, and in the
  traffic reset runs it had not moved thousands of cycles into a job's
  attempts, so it cannot place a reset either. Of 35 traffic abort seeds
  tried, none aborted a job in duplicate removal, which only the directed
  `abort_in_dup` test reaches.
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
- Abort in the stream and in list decoding (`abort`, `abort_decoding`) is
  checked by properties, not against exact records, because which candidates
  end ABORTED depends on timing. The exact abort and reset cases in an OSD
  attempt and in duplicate removal are placed by a cycle count after the
  job's last beat. In the OSD cases the event falls about 1,700 cycles
  after the list verdict and 2,300 cycles before the attempt's end, as
  measured on the present RTL. The duplicate-removal cases rest on a distance measured on the
  present RTL, and records and status come out the same for an abort from
  1,100 to 1,925 cycles after the last beat, so a change of decode timing
  beyond that moves the event out of the walk and fails the test.
- Two mutants, M013 and M048, are waived with their reasons in
  `dv/mutants/README.rst`. M045 is proved equivalent only under the
  scheduler's order (a job hand-off before any member result), which the
  scheduler's checker asserts in simulation and no proof covers.
