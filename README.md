# Rowanberry-SCL

Rowanberry-SCL is a 5G NR PDCCH blind decoder written in SystemVerilog for
ASAP7 at 425 MHz. It takes one job per monitoring occasion: a 256-byte
descriptor from a ring in memory, the occasion's 6-bit soft values on a
128-bit AXI4-Stream, and CRC-aided list-8 polar decoding of up to 48
candidates against up to eight RNTIs. It writes one 32-byte record per
candidate and one status record through a 128-bit AXI4 master.

```
 s_axil ──> rwb_regs ─────────────── cfg, irq
               ^
               │
 m_axi AR/R <─> rwb_job_engine ──> rwb_soft_buffer <── s_axis
               │      ^               │ gather
               │      │               v
               │   rwb_scheduler ─> rwb_rate_recovery
               │      │    │            │
               │      │    v            v
               │      │ rwb_code_construct ──> rwb_decode_path
               │      │                        (list decoder, list manager,
               │      v                         CRC and RNTI check)
               │   rwb_result_buffer
               v      v
           rwb_result_writer ──> m_axi AW/W/B
```

## Features

- Descriptor ring with doorbell, two held jobs, in-order completion, status
  record, interrupt, enable and idle for a quiet stop, and abort.
- Header checks (MALFORMED) and candidate checks (INVALID records, including
  K > E and a fifth DCI size).
- Soft-value stream bound to descriptors in ring order with `tuser` and
  `tlast`, UNDERRUN, OVERRUN, timeout and resynchronisation rules.
- Code construction per TS 38.212 (reliability sequence, rate-matching
  pre-freezing, DCI interleaver, CRC-24C rows), rate recovery with
  repetition, puncturing and shortening.
- Bit-level CRC-aided list-8 successive-cancellation decoding with lazy path
  copies, per-path CRC syndromes and RNTI alive masks that end a candidate
  once every path has failed, merged decodes of identical candidates,
  multiple-match flag and confidence.
- Result writer with several INCR bursts outstanding, never across 4 KiB.

Not built yet: the fast nodes (rate-0, rate-1, repetition, SPC), OSD with
its sorter and budget, and duplicate removal.

## Documents

- `doc/interface.rst`: ports, registers, descriptor, records, ordering,
  errors and reset.
- `doc/decoder.rst`: the decoder's bit-exact algorithm.
- `doc/microarchitecture.rst`: units and the interfaces between them.
- `doc/verification.rst`: testbench and vector files.
- `doc/testplan.rst`: what each test covers and what is still planned.
- `doc/quantization.rst`: fixed-point choices and their measured loss.
- `doc/coverage.rst` and `doc/formal.rst`: line and branch coverage, and
  what the proofs cover.
- `doc/design_review.rst`: review findings and the test that covers each, or
  why none does yet.
- `dv/mutants/README.rst`: the deliberate test bugs and how they are run.
- `include/rwb_pdcch_regs.h`: register and memory layouts for software.

## Building and testing

The test command, which CI runs through `.ci/run`, is

```
make lint test elab perf formal mutants
```

- `make lint` runs Verilator `-Wall` and slang on the whole design.
- `make test` runs the model's self-tests, the unit benches and the
  top-level tests against the model's vector files.
- `make elab` reads the design in synthesis and fails on a latch, loop,
  undriven or multiply driven net.
- `make perf` prints the two latency figures against their targets and fails
  only if a run fails.
- `make formal` proves the properties of the FIFO, skid buffer, reset
  synchronizer, registers and result writer.
- `make mutants` reruns every deliberate one-line fault of
  `dv/mutants/table.tsv` recorded as killed or equivalent, and fails unless
  each still is.

`make coverage`, `make accuracy` and `make synth` run outside CI. Which tool
runs each step, and its version, is in `tools/README.rst`. The Python model
needs numpy, py3gpp, numba and pytest, at the versions that `.ci/run`
installs.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| One candidate, N = 512, K = 164, decoder start to verdict | 1,100 cycles | 1,403 cycles | `make perf` |
| Test plan job of 48 candidates, descriptor request to status response | 24,000 cycles | 39,370 cycles | `make perf` |
| Bit-exact against floating-point list-8 at 1% BLER (AL 1, 4, 16; 40 and 60 bits) | within 0.2 dB | 0.05 to 0.10 dB | `make accuracy` |
| Worst setup slack at 2,353 ps, slow corner, synthesis only | 0 ps or more | +53.5 ps with an ideal clock, +2 ps against the synthesis layout estimate (423,196 cells) | `make synth` |
| Top-level tests against the model | all pass | 50 of 50 (45 in the simulator, 5 also in Verilator) | `make test` |
| Line and branch coverage of `rtl/` | 90% each | 99.2% of lines, 97.5% of branches | `make coverage` |
| Formal proofs (5 units, 7 proofs and their cover runs) | all pass | all pass | `make formal` |
| Mutants | 30, each killed or proved equivalent, at most 2 waived | 24 killed, 4 proved equivalent by eqy, 1 (M030) shown equivalent by a SymbiYosys lemma and a reading of its readers, 1 (M013) waived | `make mutants` |

The accuracy figures and the quantizer choice are in `doc/quantization.rst`.
Layout and the equivalence check of a netlist have no make target yet and
have not been run.

## Known issues

- The candidate latency misses its target (1,403 against 1,100 cycles,
  `make perf`). The bit-level decoder takes one cycle for each f or g step
  and a few for each leaf, and the fast nodes that remove most of these steps
  are not built yet.
- The test plan's job misses its target (39,370 against 24,000 cycles,
  `make perf`) for the same reason, because the bit-level decoding of its 48
  candidates makes up most of the job.
- OSD (reliability sorter, both passes, budget), the fast nodes and duplicate
  removal are not built. `osd_enable`, `dup_enable`, `cycle_budget`,
  `OSD_THRESHOLD` and `OSD_FLOOR` are accepted and have no effect, and the
  OSD and duplicate fields of every record and status are 0. The OSD targets
  of the requirements (false alarms and recovered frames) are not measured.
- Timing is known only from synthesis (slow corner, ideal clock, estimated
  wires). Layout, hold timing and the equivalence check of a netlist have not
  been run.
- py3gpp 0.6.0 has no DCI encoder and only repetition rate matching, so the
  model checks puncturing, shortening and pre-freezing against its own
  reading of TS 38.212 section 5.4.1.1, and the full encode chain against
  py3gpp only at AL8 and AL16.
- The final re-rank after frozen leaves (design review R8) is covered only in
  the decode unit bench. With single-bit leaves no top-level test has yet
  produced a frozen tail that reorders the paths.
- Abort is checked by properties, not against exact records, because which
  candidates end ABORTED depends on timing.
- Coverage has no cover points for the test plan yet, and runs outside CI.
  The formal proofs do not yet cover the list invariants, ownership or the
  one-record-per-candidate rule.
- Two mutants are not proved equivalent by eqy, and they take up both
  waivers that the requirements allow. M030 differs at the node sequencer's
  port before the first request, and its readers are in another unit, so it
  is shown by a lemma on the unit and a reading of those readers. M013 is
  waived with the reason in `dv/mutants/README.rst`.
- The memory model checks every burst against the AXI rules and the 4 KiB
  limit, but not the split of records into bursts that the interface
  specifies.
