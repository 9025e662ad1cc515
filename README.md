# Rowanberry-SCL

Rowanberry-SCL is a 5G NR PDCCH blind decoder written in SystemVerilog for
ASAP7 at 425 MHz. It takes one job per monitoring occasion: a 256-byte
descriptor from a ring in memory, the occasion's 6-bit soft values on a
128-bit AXI4-Stream, and CRC-aided list-8 polar decoding of up to 48
candidates against up to eight RNTIs, with an order-1 OSD retry for failed
candidates of up to 56 payload bits. A job can ask for adaptive decoding,
which decodes every candidate with two paths first, up to four candidates at
once, and decodes again with eight paths only the failures whose metric is
within their class's escalation threshold. A job can also ask for early
rejection, which ends an eight-path decode at the first node end where its
accumulated metric offset, against the sum of its soft-value magnitudes,
shows noise. It writes one 32-byte record per candidate and one status
record through a 128-bit AXI4 master.

This is release 1.2, which adds early rejection of noise-only candidates
to release 1.1 (release 1.0 with adaptive list escalation), with two
features built since and not yet released: PBCH decoding, and early
rejection by a sequential boundary in twenty classes, which replaces
release 1.2's ratio test. Their closure as a release (new proof
properties and fault copies, mutant rows over their lines, and every
model figure rerun) is not done, as Known issues says. It holds
the RTL of the whole block (`rtl/`), its testbench, bus models, Python
reference model and unit benches (`dv/`), the specifications and notes
(`doc/`), the constraints and layout settings (`syn/`), the register header
(`include/`) and the scripts that build and check it. Every feature of
the requirements is in it. The misses and limits that remain are listed
under Known issues below.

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
- Early rejection, by the descriptor bit `early_reject`: rate recovery
  sums the magnitudes of each decode's soft values (`S`), and an eight-path
  decode, an escalation included, ends as a FAIL record with `rejected` at
  the first node end j where `offset_j * 2^22 > S * (BASE * 2^6 + SLOPE *
  F_j)`, with `F_j` the frozen positions up to that node that can carry a
  penalty and (`BASE`, `SLOPE`) the `REJECT_THRESHOLD[r]` of one of twenty
  classes by level and size band, reset to the pairs that the threshold
  run recommends. `SLOPE = 0` is release 1.2's ratio test. Two-path lanes
  are never rejected, which the list manager and the CRC check each
  enforce, a rejected candidate stays eligible for OSD, and the status
  record and `CNT_REJECTIONS` count rejections. Jobs without the bit
  decode as in release 1.2, record for record and cycle for cycle.
- PBCH decoding, by the descriptor bit `pbch`: entries give a first slot,
  a cell ID and an L_max flag, and each block is decoded as the 32-bit
  code at AL8 with a zero CRC preset and the single RNTI 0, with
  adaptive decoding, early rejection and OSD as for that pair. A block
  passes only when its `S` is at least `PBCH_FLOOR`, entries that repeat a
  slot with another cell ID or L_max are INVALID (0x17), and a pass's
  payload is descrambled and deinterleaved by `rwb_pbch_payload` from a
  generated table of the Gold sequence's parts.
- An OSD attempt is checked against the budget again in every cycle until
  its re-fetch through rate recovery is granted, so a wait for later list
  recoveries can no longer take a job past its budget.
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
- `make coverage` runs the top-level tests and the unit benches in
  Verilator with coverage on, taking over the runs of `make test` whose
  inputs are the same, and fails under 90% of the line or of the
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
  send clone commands only as the datapath expects them. At two paths the
  list manager's lane rules and the list invariant of each lane (two
  distinct paths once the lane fills, ranks 0 and 1, no survivor or clone
  from another lane) are proved for traces of any length with the lanes and
  list size free, and with the list decoder joined to a bound of 23 cycles.
  The list decoder's pointer, hold and root rules are proved at two and
  eight paths. The record proofs are repeated with `adaptive` and the
  escalation verdicts free, which proves one record per candidate from its
  final decode, the `two_path` and `escalated` flags and the escalation
  count. The list and record proofs take the early rejection verdict free,
  which proves that a rejection ends only an eight-path decode at a node
  end past its limit and that the `rejected` flag and count follow it, and
  a proof of the OSD queue alone shows that no re-fetch starts past the
  budget.
- `make mutants` reruns every deliberate one-line fault of
  `dv/mutants/table.tsv` recorded as killed or equivalent, and fails unless
  each still is.

`make accuracy`, `make osd-targets`, `make osd-targets-48`, `make osd-other-rnti`,
`make esc-thresholds`, `make accuracy-adaptive`, `make osd-targets-adaptive`,
`make reject-thresholds`, `make accuracy-reject`, `make osd-targets-reject`,
`make synth`, `make pnr`, `make equiv` and `make gate` run outside CI.

- `make reject-thresholds` measures the recommended `REJECT_THRESHOLD` of
  each class on the model, with the noise-only candidates rejected at it,
  and `make accuracy-reject` and `make osd-targets-reject` measure accuracy
  and the OSD targets with early rejection at given thresholds
  (`REJECT_THRESHOLDS`, the reset values by default).

- `make esc-thresholds` measures the recommended `ESC_THRESHOLD` of each
  class on the model, and `make accuracy-adaptive` and
  `make osd-targets-adaptive` measure accuracy and OSD false alarms with
  adaptive decoding at given thresholds (`ESC_THRESHOLDS`, the reset values
  by default).

- `make pbch-floor` measures the recommended `PBCH_FLOOR` on the model, and
  `make accuracy-pbch` and `make osd-targets-pbch` measure PBCH accuracy and
  the OSD targets on PBCH blocks. `make accuracy` and `make osd-targets` run
  them too, and all three run outside CI.

- `make pnr` synthesizes and lays out each unit below the top alone, from
  `syn/config.mk` and `syn/rwb_pdcch_top.sdc`, at the slow (WC) and fast
  (BC) corners, and `syn/check_layout.py` checks the results, including
  that every unit of the top has a layout. `make pnr UNIT=rwb_scheduler`
  lays out one unit.
- `make equiv` proves each routed netlist equal to its RTL.
- `make gate` synthesizes the top and runs the smoke test on its netlist
  from X, and fails if a control output is unknown after the reset.

Which tool runs each step, and its version, is in
`tools/README.rst`. The Python model needs numpy, py3gpp, numba, galois and
pytest, at the versions that `.ci/run` installs.

### How CI uses the cores

`.ci/run` must finish within 120 minutes on the machine that CI gives,
which may have only two cores, and we aim for 100 there. We measure it in a
clean clone with an empty `HOME`, restricted to two cores with
`taskset -c 0,1`, so that `nproc`, and with it `JOBS`, `FORMAL_JOBS` and
`MUTANT_JOBS`, follows the cores that the run may use. Both runs below
were made on release 1.2's code (commit a673786) on a machine of 8 cores
and 23 GB, one after the other and with no other work on it: the
eight-core run from a load average of 0.15, and the two-core run, with the
other six cores idle, from 2.35 as the first run's load decayed. CPU is
user plus system time.

| Target | Two cores: wall (CPU) | Eight cores: wall (CPU) |
| --- | --- | --- |
| `make lint` | 32 s (33 s) | 27 s (36 s) |
| `make test` | 1,890 s (2,307 s) | 627 s (2,918 s) |
| `make elab` | 3 s (1 s) | 1 s (1 s) |
| `make perf` | 79 s (85 s) | 17 s (93 s) |
| `make coverage` | 540 s (518 s) | 114 s (540 s) |
| `make mutants` | 643 s (1,278 s) | 210 s (1,585 s) |
| `make formal`, beside the others | 2,192 s (1,789 s) | 686 s (1,971 s) |
| `.ci/run`, installs included | 53 min 12 s (100 min) | 16 min 43 s (119 min) |

On two cores `make test` and `make formal` beside it set the pace, and the
longest proof runs were the bounded list proof (523 s) and its
reachability run (364 s). In both runs `make coverage` took over the 27
Verilator top-level runs and the ten bench runs of `make test` by their
stamps. An earlier two-core run, on commit 38060c8, took 74 min 33 s,
because that commit wrote the testbench's build stamp before the build and
`make coverage` built the testbench again and ran all 199 top-level tests
itself.

Before this work `make test` and `make coverage` each generated every vector folder, built the top-level testbench in
Verilator and ran its 27 Verilator tests, `make perf` ran the decode bench
again, every mutant row on a bench built it in Verilator as well, and each
proof read its design twice. A run of the earlier commit 197c12e's
targets one after another on 8 cores, with six other runs loading the
machine, spent 41 CPU-minutes in `make test` and 45 in `make coverage`.

`make formal` keeps a few cores busy for most of its time, in the bounded
list proofs and the two-path root proof, so `make ci` runs it beside the
other checks. These follow one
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
- `make perf` runs the decode bench beside the eight job runs.
- `make coverage` runs the top-level tests on all cores but one, with the
  unit benches beside them.
- `make formal` runs one proof per core, the bounded list proof first. That
  proof runs its proof and its reachability run one after the other, and
  sets the length of the target.
- `make mutants` runs one row per core, the eqy and lemma proofs first. A
  row on a unit bench builds and runs it in the simulator first, stopped at
  its first failed case, and builds it in Verilator only when the simulator
  passes. Its copies share the main build folder's ccache and vector
  folders. The base runs of the unchanged RTL build each test once.
- `make formal` reads and prepares each proof's design once, for its proof
  and its reachability run.
- Verilator's C++ builds go through ccache when it is installed (`.ci/run`
  installs it), with the cache in `build/ccache`. The Verilator runtime is
  then compiled once for each set of options.
- `make ci` prints the wall and CPU time of each target when it ends.

We also avoid doing the same simulation work twice in one CI run.

- The model writes each vector folder once. The folders are kept in
  `build/vectors` (or the folder that `VECTORS` names), each under a hash
  of the model's Python sources, the versions of Python and its packages,
  the scenario and the seed, and every target links its tests to them.
  A mutant copy can point `VECTORS` at the main build folder.
- `make test` builds its Verilator runs, top-level and bench, with coverage
  on, and each passing run leaves its coverage data and a stamp of its
  inputs (`dv/tests/stamp.sh`). The stamp is a hash of every file of the
  Makefile, `rtl/`, `dv/`, `include/` and `tools/`, the versions of the
  simulators, the compiler and the Python packages, and the run's options,
  seed and arguments, with the vector folder replaced by a hash of its
  files.
- `make coverage` takes over a passing run of `make test` with the same
  stamp, copies its log and data and judges it by its own rules, and runs
  every other test and bench itself. It prints how many runs it took over.
  The top-level testbench with coverage is built in one object folder,
  `build/verilator/tb_top_coverage`, which both targets use.
- `make perf` takes over the decode bench's run in the simulator from
  `make test` when the stamps are the same.

A missing or different stamp, or a failed run, makes the target run the
work itself, so a target run alone or from a clean build folder does all
of it.

Each test, bench, proof and mutant row is judged as when it runs alone, and
any failure fails its target and the run.

## Measured results

Each figure names the make target that gave it. Where a figure names
commit 197c12e, its design RTL and decoder model are this release's, and
only checker assertions, test scenarios, proof environments and notes
changed since. Figures without a commit come from the runs on earlier
commits that the table names or, for the coverage, proof and mutant
figures, from the CI runs in How CI uses the cores. The `make perf` figures
are those of the CI run on commit 1380386 (this RTL).

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| One candidate, N = 512, K = 164, decoder start to verdict, eight paths | 1,100 cycles | 645 cycles | `make perf` |
| Escalated candidate, N = 512, K = 164, two-path start to eight-path verdict | 1,100 cycles | 1,063 cycles | `make perf` |
| Test plan job of 48 candidates, OSD enabled, budget 24,000, descriptor request to status response | 24,000 cycles | 22,336 cycles (16,773 with OSD disabled) | `make perf` |
| The same job with `adaptive` set, reset thresholds | 24,000 cycles | 23,256 cycles (23,253 with OSD disabled) | `make perf` |
| The same job with `early_reject` set, reset thresholds | 24,000 cycles | 22,299 cycles, 11 OSD attempts and 12 `osd_skipped` records as without the bit (known issues), and 16,203 cycles with OSD disabled against 16,773 without the bit | `make perf` |
| The same job with `adaptive` and `early_reject` set | 24,000 cycles | 22,914 cycles, 11 OSD attempts and 12 `osd_skipped` records, and 22,761 cycles with OSD disabled against 23,253 without the bit | `make perf` |
| One PBCH block, N = 512, K = 56, decoder start to verdict, eight paths | 1,100 cycles | 339 cycles | `make perf` |
| PBCH job of 16 blocks, descriptor request to status response | none | 6,736 cycles | `make perf` |
| Noise-only jobs of 24 candidates at 40 and 60 bits with thresholds written to reject noise | none | 4,053 and 4,326 cycles, 22 of 24 records rejected in each | `make perf` |
| Four-lane two-path decode at N = 128, start to done | none | 156 cycles | `make perf` |
| Job of 48 noise-only AL4 candidates of 41 bits at twice the nominal soft-value scale, OSD disabled, with and without `early_reject` at the reset thresholds | none | 16,830 cycles with the bit (17 of 48 decodes rejected) and 17,785 cycles without it, 955 cycles saved | `make perf` |
| Bit-exact against floating-point list-8 at 1% BLER (AL 1, 4, 16; 40 and 60 bits), eight paths | within 0.2 dB | 0.03 to 0.08 dB in `make accuracy` on commit 197c12e, whose model is this commit's, and the same in `make accuracy-reject` on the same grid and seeds (also 0.03 to 0.05 dB at 12 and 41 bits) | `make accuracy`, `make accuracy-reject` |
| Adaptive decoding at the reset thresholds against floating-point list-8 at 1% BLER, same conditions and also 12 and 41 bits | within 0.2 dB | 0.03 to 0.08 dB at 40 and 60 bits in `make accuracy-adaptive` on commit 197c12e, and 0.02 to 0.08 dB at 12, 40, 41 and 60 bits in `make accuracy-reject`. At release 1.1's `ESC_THRESHOLD` the loss was 0.14 to 0.92 dB at 12 and 41 bits (known issues) | `make accuracy-adaptive`, `make accuracy-reject` |
| Early rejection at the reset thresholds against floating-point list-8 at 1% BLER, same conditions and 12 and 41 bits, alone and with `adaptive` | within 0.2 dB | 0.03 to 0.08 dB alone, 0.02 to 0.08 dB with `adaptive`, at most 0.01 dB more than without rejection, in `make accuracy-reject` on commit 197c12e (1,077 s on 4 processes), which gave the same crossings as the run before it | `make accuracy-reject` |
| OSD false alarms on noise-only candidates with eight RNTIs, reset values, counted on a fresh set of 200,000 per pair whose seeds differ from those of the tuning set that chose the thresholds | at most 1 in 10,000 | 2.0 to 7.0 per 100,000 (4 to 14 per 200,000, limit 20). AL1: 14 (40 bits), 11 (56 bits). AL2: 10, 10. AL4: 4, 12. AL8: 9, 6. AL16: 5, 10. The previous reset values gave 12 to 35 per 200,000 on the same fresh set (35 at AL1/40, over the limit) | `make osd-targets` (2,663 s on 3 processes) |
| The same in adaptive mode at the reset thresholds, 100,000 per pair in each set | at most 1 in 10,000 | 0 to 8 per 100,000 on the fresh set (limit 10), 1 to 6 on the tuning set, on commit bc3f84e. AL1: 7 (40 bits), 8 (56 bits). AL2: 5, 5. AL4: 0, 6. AL8: 6, 3. AL16: 5, 7 | `make osd-targets-adaptive` (2,910 s on 2 processes) |
| The same with `early_reject` at the reset rejection thresholds, 100,000 per pair, with and without `adaptive` | at most 1 in 10,000 | 0 at 12 and 41 bits without `adaptive`, in the tuning and the fresh set of 100,000 (limit 10), with and without the bit, on commit bc3f84e. At 40 and 56 bits the same as without the bit, 1 to 6 on the tuning set and 0 to 8 on the fresh set. In adaptive mode not rerun at the present values (known issues) | `make osd-targets-reject OSD_REJECT_SIZES="12 41"` (2,586 s on 2 processes) |
| Frames lost by list decoding that OSD recovers, at list decoding's 10% BLER, reset values | at least 20% | met at AL1 with 40 bits only, on 20,000 frames per pair. AL1: 40.3% (40 bits), 4.8% (56 bits). AL2: 15.3%, 15.8%. AL4: 1.6%, 0.7%. AL8: 1.0%, 0.2%. AL16: 0.9%, 0.2%. In adaptive mode, on 2,500 frames per pair, AL1/40 recovers 44.8% and the other pairs 0.4% to 17.1% (`make osd-targets-adaptive`). With `early_reject` at 12 and 41 bits at most 6.8% (`make osd-targets-reject`), and at 40 and 56 bits as without the bit | `make osd-targets` |
| Recommended `ESC_THRESHOLD`, 100,000 frames at each of eight-path decoding's 10% and 1% points, at the smallest (12 or 41 bits) and test sizes, at RMS 5 and 10, at most 1 lost in 1,000 | reset values | 155, 66, 448, 308, 1,128, 923, 1,826, 1,557, 2,654, 2,300 (classes 0 to 9), set by the smallest size at RMS 10, equal to the reset values, in the rerun on commit 197c12e (2,505 s on 3 processes), which gave the same figures as the run before it (release 1.1's values, measured at 40 and 60 bits at RMS 5, were 33 to 1,158). At least 49,899 of 50,000 noise-only candidates escalate per size and scale (known issues) | `make esc-thresholds` |
| Recommended `REJECT_THRESHOLD` (`BASE`, `SLOPE`) of the twenty classes, 20,000 frames per condition at eight-path decoding's 10% and 1% points, smallest and largest size of each band, nominal and twice the scale, with and without `adaptive`, at most 1 lost in 1,000 | reset values | the pairs in `doc/interface.rst`, equal to the reset values (1,814 s on 4 processes, AL1 rerun in 292 s). Noise-only candidates rejected before position N/2: at most 2.8% of any size, so no class meets the aim of half (known issues). Exempt sizes: AL1 at 72, 73 and 84 bits | `make reject-thresholds` |
| Recommended `PBCH_FLOOR`, 200,000 blocks at eight-path decoding's 10% point (-8.82 dB), nominal scale, at most 1 in 10,000 under it | reset value | 3,123 (S mean 3,446, standard deviation 89), equal to the reset value | `make pbch-floor` |
| PBCH bit-exact against the model's floating-point CRC-aided list-8 with the zero preset at 1% BLER, plain, `adaptive`, `early_reject` and both | within 0.2 dB | 0.02 dB in every mode (83,500 blocks), with release 1.2's rejection rule (known issues) | `make accuracy-pbch` |
| PBCH OSD false alarms on 100,000 noise-only blocks, and lost blocks recovered at list-8's 10% point | at most 1 in 10,000; recovery reported | at the present AL8 threshold of 19,136: 0 false alarms, 32 of 1,889 lost blocks recovered (1.7%). With `adaptive` and `early_reject`: 0 false alarms, 490 blocks rejected, 32 of 1,884 recovered | `make osd-targets-pbch` |
| Worst setup slack at 2,353 ps, slow corner, whole design, synthesis only | 0 ps or more | met on commit 1380386: +69.2 ps with an ideal clock, no failing endpoint, and +10 ps against the layout estimate (845,551 cells). Worst path `u_list_decoder.node_size_q` to `ld_lm_node`, 31 levels. At high effort missed on the same RTL: -114.7 ps and +3 ps (827,892 cells), worst path `u_regs.read_word_q` to `s_axil_rdata`, 17 levels, the register read mux (known issues) | `make synth`, `make synth SYNTH_EFFORT=high` |
| Worst setup slack at 2,353 ps, slow corner, `rwb_decode_path` alone, synthesis only | 0 ps or more | met on the RTL of commit 1380386: +160.2 ps with an ideal clock and +11 ps against the layout estimate (509,890 cells), worst path `u_list_manager.metric_q` to `ahead_m2`, 25 levels. At high effort +157.6 ps (492,339 cells), worst path `u_list_decoder.node_size_q` to `ld_lm_node`, 31 levels | `make synth UNIT=rwb_decode_path` |
| Layout at 2,353 ps, WC and BC, unit by unit (below) | routed, no DRC violation, setup, hold, recovery and removal slack 0 ps or more | met by all 14 units in one plain `make pnr` on commit 2175d48, at worst +284.1 ps setup and recovery (WC, `rwb_decode_path`), +5.7 ps hold (BC, `rwb_decode_path`) and +8.0 ps removal (WC, `rwb_result_buffer`) | `make pnr` |
| Routed netlists against their RTL | all proved | `rwb_decode_path` proved on the layout of that run, and the other 13 units on the layouts of a plain `make pnr` on commit 479c3a8, whose RTL of those units is this commit's and whose figures were the same | `make equiv` |
| Synthesized top, `smoke` from X, control outputs after the reset | passes, all known | passes on the netlist of commit 1380386 (845,551 cells, 199 s with the synthesis) | `make gate` |
| Top-level tests against the model | all pass | 314 runs passed (276 in the simulator, 38 also in Verilator) and the 2 known failing ones failed, in a `.ci/run` on commit 1380386 on eight cores with a layout beside it (36 min 12 s). Two earlier `.ci/run`s lost `osd_budget_slow_occasion` to a hang in the simulator (known issues) | `make test` |
| Line and branch coverage of `rtl/`, top-level tests and ten unit benches | 90% each | 98.8% of lines, 98.4% of branches, in the same run on commit 1380386 | `make coverage` |
| Test plan cover points | each hit, or listed as a known miss | 78 of 78 hit, in the same run | `make coverage` |
| Formal proofs (23 proofs and their cover runs, 7 of them on two-path decoding or adaptive jobs, 9 with the rejection verdict free and 1 of the second OSD admission check) | all pass | all pass in the same run on commit 1380386 (1,590 s beside the other checks on eight cores). Every fault copy of `dv/formal/faults.tsv` was found with a trace when its proof was run on it, on release 1.2's code (F2 and F4 left the table, their lines gone, and F15 and F16 plant the same faults) | `make formal` |
| Mutants (deliberate test bugs) | each killed or proved equivalent, at most 2 waived | 61 rows: 50 killed, 9 proved equivalent (M004, M005, M046 and M058 by eqy, M015, M045, M068, M073 and M074 by lemmas), 2 waived (M013, M048). Ten rows (M064 to M074, M069 removed because it did not build, M071 removed with its line) were drawn over the lines that early rejection added or changed, half in control logic, as the ten before them were for adaptive decoding. Every row behaved as recorded in the same run on commit 1380386 | `make mutants` |
| The whole check, `.ci/run` in a clean clone with an empty `HOME` | passes within 100 minutes on two cores | passed on commit 1380386 in 36 min 12 s on eight cores with a layout and a synthesis beside it, and on commit df012a8 in 50 min 15 s, in the CI run on the landing machine, whose core count the run did not record. On commit bc3f84e, on eight cores with two OSD runs beside it, every check passed but `make mutants` (row M053, mended since) in 58 min 51 s. On release 1.2's code (commit a673786) it passed in 53 min 12 s on two cores and in 16 min 43 s on eight, alone on the machine (How CI uses the cores) | `.ci/run` (`make ci`) |

The accuracy figures, the node sizes, the OSD settings and the escalation
thresholds are in `doc/quantization.rst`.

### Layout

The whole top (about 843,000 cells) is too large for one layout on this
machine, so every unit below the top is laid out alone at its full size,
from the same `syn/config.mk` and `syn/rwb_pdcch_top.sdc`, at 2,353 ps and
at both corners (WC and BC). A unit's ports carry the SDC's port delays (a
fifth of the period for maximum delays, 50 ps and 0 ps for minimum delays
on inputs and outputs), so the paths between units are budgeted rather than
measured.

The reset release is budgeted in the same way. The chip's `rst_n` reaches
only the two flops of `rwb_reset_sync`, so it is a false path at the top and
in the synchronizer's own layout. Every other unit takes the synchronized
reset on its `rst_n` port, where it clears the control flops
asynchronously, and its release is timed by recovery and removal checks at
both corners against this budget:

| Point, after the clock edge | Earliest (ps) | Latest (ps) |
| --- | --- | --- |
| `rst_sync_n` at the output of `rwb_reset_sync` | | 470.6 (a fifth of the period) |
| `rst_n` at the port of every other unit | 50 | 1,176.5 (half the period) |

The top's reset tree from the synchronizer to the units therefore has up to
705.9 ps, and must not release any unit earlier than 50 ps after the edge.
That tree is not laid out, because the top is not.

A layout passes when every net is routed, the router leaves no DRC
violation, every port has a minimum and a maximum delay, and setup, hold,
recovery and removal slack are 0 ps or more at both corners
(`syn/check_layout.py` fails a unit whose report lacks any of these, and
only `rwb_reset_sync` may have no recovery or removal check). The whole run
also fails when a unit of the top has no layout. The setup and hold columns
are the worst late and early slack of all checks, so they equal the
recovery or removal column where that is the worse. Each routed netlist is
proved equal to its RTL by `make equiv`, and where the reference holds an x
constant the proof lets it take any value. Cells exclude fill and tap
cells, and area is the placed cells' area, macros included.

Every row comes from one plain `make synth` and then `make pnr` in a clean
clone of commit 2175d48, on eight cores with four for the flow (the
default), alone on the machine. The layouts passed in 40 min, after the
top's synthesis in 127 s, and left 26 GB in `build/`. A unit's run time is
the time from the previous unit's final report to its own, synthesis
included.

The construction unit's two position store macros (`fakeregfile_128x64`),
whose pins all lie on one edge, are placed by `syn/place_macros_west.tcl`
in one column at the west edge with their pin edges facing the cells. The
macro placer had set them side by side with one pin edge 2 um from the
other macro, and the router left 278 spacing faults at those pins.

| Unit | Cells | Area (um²) | WC setup (ps) | WC hold (ps) | WC recovery (ps) | WC removal (ps) | BC setup (ps) | BC hold (ps) | BC recovery (ps) | BC removal (ps) | DRC | Equivalence | Run time | Commit |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `rwb_reset_sync` | 10 | 5 | +321.4 | +68.4 | none | none | +402.2 | +31.6 | none | none | 0 | proved on 479c3a8 | 1 min | 2175d48 |
| `rwb_result_buffer` | 3,299 | 3,455 | +1200.8 | +8.0 | +1200.8 | +8.0 | +1192.4 | +19.9 | +1192.4 | +19.9 | 0 | proved on 479c3a8 | 1 min | 2175d48 |
| `rwb_osd_table_store` | 4,709 | 6,105 | +1053.8 | +64.3 | +1053.8 | +75.8 | +1123.9 | +37.6 | +1123.9 | +54.2 | 0 | proved on 479c3a8 (x free) | 1 min | 2175d48 |
| `rwb_regs` | 9,717 | 1,357 | +514.5 | +34.3 | +874.7 | +54.3 | +1039.3 | +24.8 | +1039.3 | +36.6 | 0 | proved on 479c3a8 | 1 min | 2175d48 |
| `rwb_soft_buffer` | 5,917 | 12,050 | +971.0 | +74.7 | +973.9 | +78.6 | +1067.9 | +18.9 | +1067.9 | +56.6 | 0 | proved on 479c3a8 (x free) | 1 min | 2175d48 |
| `rwb_result_writer` | 8,183 | 1,077 | +299.2 | +28.3 | +1025.9 | +53.5 | +1109.7 | +22.8 | +1116.9 | +38.8 | 0 | proved on 479c3a8 (x free) | 1 min | 2175d48 |
| `rwb_dup_filter` | 20,426 | 2,839 | +569.5 | +21.0 | +1082.5 | +69.8 | +1144.5 | +19.9 | +1144.5 | +44.1 | 0 | proved on 479c3a8 (x free) | 1 min | 2175d48 |
| `rwb_job_engine` | 30,649 | 4,205 | +532.0 | +41.0 | +760.8 | +65.8 | +989.1 | +25.8 | +989.1 | +38.5 | 0 | proved on 479c3a8 | 1 min | 2175d48 |
| `rwb_scheduler` | 28,894 | 3,755 | +722.9 | +35.4 | +863.3 | +61.2 | +1044.8 | +20.2 | +1044.8 | +37.1 | 0 | proved on 479c3a8 (x free) | 1 min | 2175d48 |
| `rwb_osd_queue` | 28,965 | 3,956 | +355.2 | +46.1 | +913.4 | +50.6 | +1063.3 | +26.5 | +1063.3 | +34.4 | 0 | proved on 479c3a8 (x free) | 1 min | 2175d48 |
| `rwb_rate_recovery` | 30,647 | 3,969 | +1083.1 | +62.8 | +1083.1 | +100.4 | +1143.5 | +30.7 | +1143.5 | +63.5 | 0 | proved on 479c3a8 | 2 min | 2175d48 |
| `rwb_code_construct` | 58,288 | 8,335 | +537.3 | +63.7 | +785.5 | +185.8 | +1004.3 | +31.3 | +1004.3 | +102.7 | 0 | proved on 479c3a8 | 2 min | 2175d48 |
| `rwb_osd` | 161,651 | 21,481 | +692.6 | +66.7 | +772.7 | +158.7 | +1007.1 | +26.1 | +1007.1 | +73.7 | 0 | proved on 479c3a8 (x free) | 4 min | 2175d48 |
| `rwb_decode_path` | 622,866 | 79,542 | +284.1 | +39.1 | +284.1 | +232.6 | +757.0 | +5.7 | +757.0 | +108.8 | 0 | proved (x free) | 19 min | 2175d48 |

## Known issues

Two top-level tests fail and are listed in `dv/tests/known_failing.txt`
(`boundary_noise_reset_40` and `_60`, below). No known data corruption or
hang is open. Each line gives the issue, then its reason.

- **OSD recovery is met at 1 of 10 pairs** (only AL1 with 40 bits recovers a fifth of the lost frames, 40.3%
  at the present reset values; the other pairs 0.2% to 15.8%, and at most
  8.7% at 12 and 41 bits, whose classes' thresholds are set at 40 and 56
  bits) (`make osd-targets`, `make osd-targets-reject`).
  At AL2 and above most lost frames have several wrong basis decisions,
  which order 1 cannot repair, and at AL1/56 the false-alarm limit holds
  the threshold at 1,344.
- **A top-level run hung in the simulator's batch without a cause found**:
  `osd_budget_slow_occasion` seed 1, the last row of the batch, printed
  nothing and ran into the 900 s row time-out in two `.ci/run`s on commits
  f522208 and bc3f84e, and passed in a third on bc3f84e, alone, in 24
  copies and in a full batch beside other work (12 to 30 s). Since then
  every row runs on one thread along one repeatable path (`tools/`), which
  was tried on 24 copies of that row and in one passing CI run on commit
  df012a8. The hang came in two of three runs before, so it is not shown
  gone.
- **Synthesis at high effort misses the clock in the register read mux**
  (`make synth SYNTH_EFFORT=high`: -114.7 ps with an ideal clock, from
  `u_regs.read_word_q` to `s_axil_rdata`, 17 levels). Synthesis leaves the
  read address's nets of 33 to 65 loads unbuffered for the layout to
  repair, and its own layout estimate meets the clock (+3 ps). `make synth`
  at its default medium effort meets it (+69.2 ps), and the routed
  `rwb_regs` meets it with +514.5 ps at WC. The mux was not restructured.
- **The rejection OSD runs with `adaptive` were not repeated at the new
  OSD reset thresholds** (`make osd-targets-reject ADAPTIVE=1`, at 40 and
  56 bits and at 12 and 41 bits), because they did not fit in the time of
  the last measurement on the shared machine. At the new values `make
  osd-targets-adaptive` and `make osd-targets-reject` meet the false-alarm
  limit on the fresh set, and `make osd-targets-48` gave 0 false alarms in
  both sets at AL1 and AL2.
- **The abort pulse crosses three units without a register** (Microarchitecture).
  From its flop in `rwb_regs` it clears `s_axis_tready` through the job
  engine and the soft buffer, and withdraws a decode start at the CRC check
  through the scheduler, in one cycle. The unit layouts budget each
  crossing alone, so only the whole design's synthesis times the chain,
  with an ideal clock and no wires: +1,236.6 ps at worst (to the soft
  buffer's head flops), +1,669.7 ps to `s_axis_tready` and +1,747.6 ps to
  `crc_list_start` (static timing of the `make synth` netlist of commit
  bc3f84e). A copy of the abort registered a cycle earlier, from the CTRL
  write, would keep both as plain flops and is not built.
- **An OSD attempt can start in the cycle the abort takes effect**, because
  the OSD queue's start is not withdrawn as decode starts are. It is then
  abandoned at once and counted as an attempt. No test places an abort on
  that cycle, and the testbench accepts either count.
- **A descriptor fetched in the cycle the abort takes effect ends ABORTED**,
  although it was posted before the abort's write response, because its
  slot was freed a cycle before. The specification states only descriptors
  posted after that response, which are decoded.
- **Three abort rules are checked only in simulation**: the job engine's
  checker does not cover a fetch that starts in the pulse cycle, no
  property ties a kept UNDERRUN to an occasion that ended before the pulse,
  and the record proofs assume that the decode path takes every start at
  once instead of proving it.
- **An aborted job's candidates whose CCEs had not all arrived are checked
  loosely**: the testbench accepts UNDERRUN or ABORTED for them, so no
  top-level test tells an UNDERRUN made final before the abort
  (`abort_underrun_waiting` checks the records of a job whose occasion
  ended early) from one the abort should end.
- **`abort_decoding_read_held` checks only that the decodes kept by an
  abort are a prefix of the job's**, because how many decodes were final in
  the cycle the abort took effect depends on timing that the ports do not
  show.
- **Release 1.1's `ESC_THRESHOLD` reset values were too small at the
  smallest sizes** (adaptive decoding lost 0.14 to 0.92 dB at 12 and 41
  bits, and 2.3% to 17% of the frames at their 10% point). The reset values
  are now the largest over the smallest and test sizes at RMS 5 and 10, so
  at RMS 5 they escalate more failed codewords than needed.
- **OSD accepts DCIs sent to other RNTIs in up to 5 of 5,000 per pair**
  (`make osd-other-rnti` at the present reset values), about as often as
  list decoding passes them, and the requirement covers noise-only
  candidates only.
- **OSD class settings are measured at 40 and 56 bits, and at 48 bits for
  AL1 and AL2 only** (`make osd-targets-48` at the present reset values),
  so other sizes of a class are taken to be no worse.
- **Escalation and rejection thresholds are measured at each class's
  smallest and test sizes (12 or 41, and 40 or 60 bits) with one RNTI**,
  so other sizes, merged decodes and several RNTIs are taken to be no
  worse.
- **The rejection boundary misses its aim in every class** (`make
  reject-thresholds`: at most 2.8% of the noise-only candidates of any
  measured size are rejected before position N/2, none at AL8 and AL16).
  In the first half of the program the offsets of correct decodes of a
  band's smallest size at its 10% point overlap those of noise, so a line
  that keeps 999 of 1,000 of them passes nearly all noise, and noise
  decodes without the test already stop at 0.66 N to 0.98 N.
  `boundary_noise_reset_40` and `_60` fail for this reason. This is the
  first search of the boundary.
- **With OSD enabled the test plan's job shows no saving from rejection**
  (11 attempts and 12 `osd_skipped` records in all four combinations of
  `adaptive` and `early_reject`, `make perf`), because almost none of its
  noise decodes is rejected at the reset pairs. With OSD disabled the job
  with the bit is 570 cycles shorter (492 with `adaptive`).
- **Rejection accuracy at the new reset pairs is not measured**: `make
  accuracy-reject` was not rerun on them, and the PBCH accuracy figure
  with `early_reject` was measured with release 1.2's ratio rule. At 12 and 41 bits `make
  osd-targets-reject` loses 9 to 30 of 20,000 frames at the 10% point to
  rejection, more than one in 1,000 of the frames that eight-path decoding
  decodes at five of the ten pairs (at most 1.7 in 1,000, AL16 with 41
  bits). The accuracy figures for `early_reject` in the table above are
  release 1.2's.
- **`PBCH_FLOOR` is close to the bulk of good blocks**: at the 10% point
  the floor is 3.7 standard deviations under the mean S, so a demapper
  gain of 0.95 of the nominal scale puts 3.7% of good blocks under it and
  0.9 puts 61%. Software must scale the floor with its demapper's gain
  (`doc/interface.rst`).
- **PBCH decoding and the rejection boundary are not closed as a
  release**: the proofs only keep their hook-ups (the list proofs now
  prove the list manager's own two-path guard instead of assuming the CRC
  check's, and the record proofs take the new ports), and no fault copies
  or mutant rows were drawn over their lines. `make synth` at its default
  effort and every unit's layout pass with both features built (Measured
  results, Layout).
- **An OSD or duplicate rewrite keeping a record's `rejected` flag is not
  proved**, because the record proofs cut the OSD queue's head entry. They
  prove the flag only on a record whose decode ended by rejection and on
  the queue entry written from it. The rewrite is checked by checker
  assertions and against the model.
- **The OSD queue's budget property closes only with two aids that restate
  the sum**, and its proof assumes the scheduler's side (a held job, a job
  handed only to an idle queue, N of 512 or less, an origin under 2^30
  cycles old). Fault copy F21 fails the aids before the property itself,
  as F10 and F12 fail aids of the list proofs first.
- **An OSD attempt that stops fitting is skipped as soon as it does**, not
  in the cycle a grant would have come, so its `osd_skipped` records can be
  final a few cycles earlier than the specification's first wording gave.
  Records and counts are the same, because the elapsed count only grows.
- **The testbench's budget-end check takes the origin from the port**, the
  later of the occasion's first beat and the previous job's first record
  write, which is looser than the scheduler's exit by that job's
  write-back. Its scenarios keep list decoding inside the budget.
- **No test writes `REJECT_THRESHOLD` while a job is posted**, because the
  model refuses a write at that point, which timing decides.
- **Accuracy, thresholds and the floor assume soft values at an RMS of 5
  LSB**, because a real demapper's scaling has not been measured.
- **False alarms are counted on the model only**, because 100,000 trials
  per pair take too long in simulation. The model is bit-exact to the RTL
  on every test.
- **The whole top is not laid out in one piece**, because at about 843,000
  cells each unit is laid out alone with budgeted port delays, so the paths
  between units are timed only in synthesis with estimated wires.
- **Adaptive decoding saves no decoding time on noise-only candidates**,
  because at the recommended thresholds every noise-only candidate
  escalates (a two-path list on noise ends with a smaller best metric than
  a failed codeword's). The test plan's job is therefore slower in adaptive
  mode (`make perf`), and a threshold that escalates half of them loses 14%
  to 17% of the frames at the 10% point.
- **Jobs without `adaptive` decode record for record as in release 1.0, but
  not cycle for cycle**, because rate recovery now reads two sub-blocks a
  cycle up to N = 256 (the test plan's job takes 22,336 cycles, 22,438 in
  release 1.0).
- **A descriptor that lists one RNTI twice can keep a duplicate**, because
  duplicate removal compares matched RNTI indices (Decoder algorithm,
  Duplicate removal).
- **The eight-path list properties (ranks, distinct paths, growth) are
  proved only to 22 cycles from reset at N = 32**, because the counting
  properties need the 16 children's ranks to be a permutation, which no
  engine closed by induction. Later splits on a full list are checked in
  simulation.
- **On two cores `make test` and the proofs beside it take most of the
  run** (1,890 s and 2,192 s of a 53-minute run on commit a673786),
  because the Verilator build of the top-level testbench with coverage
  shares the two cores with the simulator's batch and the proofs, and the
  bounded list proof and the two-path root proof are the longest proofs.
  The margin to the 100-minute aim was about 47 minutes on that commit.
  After the top-level list grew from 199 to 278 runs, no run was timed on
  two cores. The CI run on commit df012a8 took 50 min 15 s on a machine
  whose core count it did not record.
- **`make test` on eight cores peaks at about 20 GB of the machine's 24**
  (19.7 GB in the run on commit 7814993), because the simulator's run of
  the OSD bench alone takes 8 to 15 GB while the testbench builds in
  Verilator beside it. A run with other work beside it (model runs of
  about 2 GB) lost that bench to the kernel's out-of-memory killer.
- **The two-path list invariant holds for any length only under the
  datapath contract**, which `list_lanes_joined` checks against the list
  decoder to 23 cycles (a bound of 25 took 640 s) and simulation beyond.
- **The two-path root proof closes only at induction depth 1**, so a small
  RTL change can need new aids, and it assumes two rules of the
  scheduler's grouping (a lane past the half is held, an eight-path start
  lane fits the half) that only `a_root_in_range` checks in simulation.
- **The adaptive record proofs take the escalation verdicts free**, so
  whether a verdict is right is checked only against the model in the
  decode bench and at the top level.
- **One record per candidate is proved with the duplicate filter, OSD queue
  and result buffer only for jobs of up to 4 candidates and 2 RNTIs**,
  because larger models do not close. The scheduler alone is proved at 48.
- **The OSD parity is proved at 4 rows and 8 positions with scores, sort
  order and tables free**, because larger models do not close. Scores, the
  CRC check and the threshold of a winner are checked in simulation.
- **The budget origin after an idle gap assumes a first beat is handed off
  within 2^30 cycles**, which only a stream stalled for 2.5 s with the
  timeout off breaks.
- **A few properties have no twin in the other form** (the skid buffer's
  data order, `f_status_after_responses`, the soft gather FIFO's input
  side, the result writer's `a_out_data_order`), because their forms are
  written for one flow only.
- **For a budget between 0 and one that fits every attempt, the testbench
  accepts either form of each OSD-eligible record**, because which attempts
  fit depends on timing. Status counts and counters are checked against the
  records found.
- **Abort and reset cases in OSD attempts, duplicate removal, adaptive
  jobs and rejected decodes are placed by cycle counts measured on this
  RTL** (`reject_osd_recheck_abort`, which reaches the OSD queue's
  withdrawal in the cycle of an abort, among them), so a change of
  decode timing can move an event out of its window. Adaptive aborts
  (`adaptive_abort`, seeds 1 to 19) are not placed at chosen points of the
  order of final outcomes.
- **The dispatcher's class clamp of the threshold select is reached only
  from a random start state** (`reject_zero_sum` seed 3), because no valid
  aggregation level reaches it.
- **No test writes `ESC_THRESHOLD` while an adaptive job decodes**, because
  which groups take the new value depends on timing.
- **No port shows a running OSD attempt**, so a traffic reset run cannot
  tell by itself whether it met one (`traffic_reset_probe` pairs a reset
  seed with an abort by its seed).
- **No traffic abort seed lands in duplicate removal** (35 tried), so only
  the directed `abort_in_dup` test reaches it.
- **Some waits never happen in any test** (refused result-buffer requests
  of the duplicate filter and refused reads of the OSD queue, the job
  engine's `FETCH_END` and `FETCH_BIND` waits and its `JOB_FETCH` and
  `JOB_READY` waits for the other parity's turn, `CHECK_DRAIN`), because their
  partners are always ready (`make coverage`).
- **A counter read with its AR handshake in the cycle of the status
  response is not tested**, because the testbench sees that response only
  during the cycle.
- **`cp_escalate_lane3` is thin** (18 hits in the whole coverage run, and
  of the adaptive tests only `adaptive_construction_wait` seed 1 hit it in
  a run with release 1.1's escalation thresholds),
  because four-lane groups with an escalation in the last lane are rare in
  the scenarios.
- **In `dup_list_and_osd` the list pass also has the higher confidence**, so
  no test tells the list-before-OSD rule from the confidence rule.
- **The false-alarm counts no longer tell the review's faulty selection key
  (R13) from the specified one**, because with fast nodes both give no
  false pass. The decode bench's path-by-path comparison catches it.
- **The re-rank case (R8) scales its soft values by ten**, because at the
  normal scale trailing RATE0 nodes never reordered the paths in about
  40,000 model decodes.
- **The duplicate filter and OSD queue benches check against their own
  behavioural references**, so both units are checked against the model
  only at the top level.
- **py3gpp 0.6.0 has no DCI encoder and only repetition rate matching**, so
  puncturing, shortening and pre-freezing are checked against the model's
  own reading of TS 38.212 section 5.4.1.1, and the whole encode chain
  against py3gpp only at AL8 and AL16.
- **Mutants M013 and M048 are waived, and M045 is proved equivalent only
  under the scheduler's order**, for the reasons in `dv/mutants/README.rst`.
- **Mutants M055, M062, M065 and M067 are caught only by checker
  assertions**, because with any of these faults the records still match
  the model. M074 is proved equivalent under the CRC check's rule that a
  list decode starts only after the last one's final list, which only
  `a_list_start_idle` checks in simulation.
- **Some code repeats in the formal environments**, most of it port
  hook-ups of the list decoder in the joined and pointer environments and
  the formal twins of checker properties, which every property has by rule
  (`duplicates --change --base 852dd9c` lists 377 pairs on this
  release's code, 190 of them marked boilerplate). The
  five list environments that hold the list manager share its hook-up in
  one include.
