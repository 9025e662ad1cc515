Coverage
========

We measure line and branch coverage of the RTL with Verilator, because the
simulator counts neither, and count the hits of the test plan's cover points
in the same runs. ``make coverage`` builds the top-level testbench and the
unit benches with ``--coverage-line`` and ``--coverage-user`` (no toggle
coverage), runs them, and merges the results with ``verilator_coverage``.
The coverage runs use the tests and seeds of ``make test``, in Verilator
instead of the simulator. CI runs the target after ``make perf``.

The target fails when:

- any run fails, leaves no data, or a tool or file is missing;
- under 90% of the line points or under 90% of the branch points of
  ``rtl/`` are hit (``MIN_LINE`` and ``MIN_BRANCH``);
- a cover point named ``cp_*`` is never hit and is not listed in
  ``dv/coverage/known_misses.txt``, or that file lists a cover point that
  does not exist.

What runs
---------

- Every line of ``dv/tests/top_tests.txt``, through the top-level runner of
  ``make test``, with the seed from the list and from a random start state
  where the line says ``random-init``. Every test runs in Verilator alone
  here, whether or not it carries the ``verilator`` flag. A test listed in
  ``dv/tests/known_failing.txt`` runs, but its data is not merged.
- Every unit bench whose folder holds a ``verilator`` options file, with
  seed 1 and those options. Today these are ``bfm``, ``construct``,
  ``decode``, ``dup_filter``, ``lib``, ``osd``, ``osd_queue``, ``otab``,
  ``soft_buffer`` and ``sort``, so every unit bench.

Each unit bench is built and run as one task in the background, the
decode, construct and OSD benches first, while the top-level runner
generates its vectors, builds the testbench and runs its tests. ``JOBS``
sets the top-level runner's parallel jobs (one less than the cores by
default) and ``UNIT_JOBS`` how many bench tasks run at once (``JOBS`` by
default). ``TEST_LIST`` and ``COVERAGE_UNITS`` can be set to run a subset.

A run counts only when it passes by the rules of ``make test`` and leaves its
data. The top-level runner judges the top-level tests, and a unit bench must
exit 0 with a ``N passed, 0 failed`` line.

Runs taken over from make test
------------------------------

``make test`` builds its Verilator runs with the same coverage
configuration: the 27 top-level tests marked ``verilator`` and the ten
unit benches. Each passing run leaves its coverage data and a stamp of its
inputs (``dv/tests/stamp.sh``), a hash of every file of the Makefile,
``rtl/``, ``dv/``, ``include/`` and ``tools/``, of the versions of the
simulators, the compiler and the Python packages, and of the run's options,
seed and arguments, with the vector folder replaced by a hash of its files.
``make coverage`` takes over a run whose stamp equals the one it would
give: it copies that run's log and data, judges the log by the rules
above, and does not run it again. Every other run it makes itself, so a
missing or different stamp, a failed run or a clean build folder costs
time but never changes a verdict. Both targets build the top-level
testbench with coverage in one object folder
(``BUILD/verilator/tb_top_coverage``), which a later build with the same
stamp skips. The target prints how many top-level runs and benches it took
over.

The run writes into ``BUILD/coverage``:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``summary.txt``
     - Line and branch points hit and total for every design file, and a
       ``FAIL`` line for each limit that is not met
   * - ``covers.txt``
     - Every cover point with its hit count and status
   * - ``misses.txt``
     - Every point never hit, as file, line, type and kind
   * - ``annotated/``
     - The design source with the count of every point, a miss marked
       ``%000000``
   * - ``coverage.dat``
     - The merged data of all runs
   * - ``top.log``
     - The verdicts of the top-level runner
   * - ``top/``, ``unit/``
     - Builds, vectors, logs and data of each run

Points
------

The line and branch points are Verilator's own. A line point is a statement
block or a case item, and a branch point is one arm of an ``if`` or of
``?:``. An ``if`` without ``else`` has an arm for the condition being false.
A point is hit when any instance of its module reached it in any run,
because counts are summed over instances, parameter sets and runs.
``verilator_coverage`` prints its own totals per instance in
``annotate.log``, and these differ from the table.

Only ``rtl/`` is measured. The testbench (``dv/``), the bound checkers
(``rtl/assert``) and the macro models (``rtl/macros``) are verification code or
stand-ins for the memory macros, so ``dv/coverage/coverage.vlt`` turns their
instrumentation off. Code in a generate branch that no bench elaborates has no
points and is not counted.

The 78 cover points are the ``cp_*`` labels of ``dv/tb/tb_cover.sv``,
``dv/tb/tb_list_cover.sv`` and ``dv/tb/tb_top.sv``, listed in the test
plan. Verilator counts a cover property as a user point whatever
``coverage.vlt`` says, and a label's count is the sum over all runs. The
unlabelled cover properties of the bound checkers are not reported.

Nineteen of them are points of PBCH jobs and the rejection boundary
(``cp_pbch_*``, ``cp_abort_pbch_*``, ``cp_reject_by_base``,
``cp_reject_by_slope`` and ``cp_reject_exempt_decode``). The tests that
aim at them are ``pbch_lmax`` and ``pbch_blocks`` for the v points,
``pbch_floor``, ``pbch_checks``, ``pbch_osd``,
``pbch_adaptive``, ``pbch_early_reject``, ``pbch_abort``,
``boundary_node_ends``, ``boundary_escalations`` and ``boundary_limits``.
They are not yet in the counts below, which were taken before the two
features.

Exclusions
----------

Exclusions are only for code that no input can reach, never to lift a
figure.

- ``rwb_construct_rom.sv``, in ``coverage.vlt``. Every entry of the generated
  tables is a case item whose statement is a ``return``, and Verilator 5.052
  never counts such an item. We checked this on a small function, where the
  same case written with an assignment and a single ``return`` was counted.
  The construct bench reads the tables through the frozen sets and
  interleavers that it compares with the model.
- The macro selection functions of ``rwb_ram_1p.sv`` and ``rwb_ram_1r1w.sv``
  (``macro_depth`` to ``pick_macro``), by ``coverage_off`` comments around
  them. They only set parameters, so they run at elaboration and never in
  simulation.

Results
-------

``make coverage`` ran in both CI runs of release 1.2's code, commit
a673786 (README, How CI uses the cores), over the 199 top-level tests and
the ten unit benches, all passing. Each run took over the 27 Verilator
top-level runs and the ten bench runs of ``make test`` by their stamps.
Restricted to two cores (``JOBS`` at its default, one less than the cores,
so one) it took 540 s (518 s of CPU time), and on eight cores 114 s. Both
runs gave the figures below, file by file, and so did the two-core run of
commit 38060c8.

===========================  ========  =====  =====  ==========  =====  =====
File                         Line hit  Total      %  Branch hit  Total      %
===========================  ========  =====  =====  ==========  =====  =====
rwb_budget_origin.sv                5      5  100.0           8      8  100.0
rwb_code_construct.sv              37     37  100.0          53     54   98.1
rwb_construct_interleave.sv         9      9  100.0          20     20  100.0
rwb_construct_walk.sv              33     33  100.0          40     40  100.0
rwb_crc_check.sv                   49     49  100.0          75     78   96.2
rwb_desc_check.sv                  45     45  100.0          48     48  100.0
rwb_dup_filter.sv                  44     45   97.8          49     52   94.2
rwb_fifo.sv                        14     14  100.0          20     20  100.0
rwb_job_engine.sv                  73     74   98.6         112    116   96.6
rwb_list_decoder.sv                94     97   96.9          79     82   96.3
rwb_list_manager.sv               112    112  100.0         121    122   99.2
rwb_node_classify.sv               22     24   91.7          22     22  100.0
rwb_node_end.sv                    49     49  100.0          51     52   98.1
rwb_node_prep.sv                   31     31  100.0          14     14  100.0
rwb_node_sequencer.sv              31     31  100.0          38     38  100.0
rwb_osd.sv                         40     41   97.6          68     70   97.1
rwb_osd_basis.sv                   18     18  100.0          20     20  100.0
rwb_osd_columns.sv                 26     26  100.0          36     36  100.0
rwb_osd_queue.sv                   71     72   98.6          78     82   95.1
rwb_osd_score.sv                   41     45   91.1          49     52   94.2
rwb_osd_table_build.sv              9      9  100.0          10     10  100.0
rwb_osd_table_store.sv             16     16  100.0          16     16  100.0
rwb_pkg.sv                         12     12  100.0           2      2  100.0
rwb_position_store.sv               8      8  100.0           8      8  100.0
rwb_ram_1p.sv                       6      6  100.0           8      8  100.0
rwb_ram_1r1w.sv                     6      6  100.0          10     10  100.0
rwb_rate_recovery.sv               55     56   98.2          72     74   97.3
rwb_regs.sv                        64     64  100.0          56     56  100.0
rwb_reliability_sort.sv            45     45  100.0          52     52  100.0
rwb_reset_sync.sv                   1      1  100.0           2      2  100.0
rwb_result_buffer.sv                6      6  100.0           8      8  100.0
rwb_result_writer.sv               41     42   97.6          68     68  100.0
rwb_sched_collect.sv               66     66  100.0          80     80  100.0
rwb_sched_dispatch.sv              69     69  100.0         118    118  100.0
rwb_skid_buffer.sv                  7      7  100.0          12     12  100.0
rwb_soft_buffer.sv                 32     32  100.0          64     64  100.0
rwb_soft_gather.sv                 24     24  100.0          26     26  100.0
Total                            1311   1326   98.9        1613   1640   98.4
===========================  ========  =====  =====  ==========  =====  =====

Line points are 98.9% hit and branch points 98.4%, against the target
of 90% for each, and all 59 cover points are hit (``make coverage``). ``rwb_construct_rom.sv``, ``rwb_decode_path.sv``,
``rwb_scheduler.sv`` and ``rwb_pdcch_top.sv`` have no points (the first by
exclusion, the others hold only declarations, instances and plain
assignments).

Every cover point was hit, with these counts.

=======================================  =======  ======
Cover point                                 Hits  Status
=======================================  =======  ======
``cp_abort_abandons_attempt``               4659  hit
``cp_abort_decoding``                         34  hit
``cp_abort_during_escalation``                13  hit
``cp_abort_during_osd``                       36  hit
``cp_abort_idle``                              7  hit
``cp_abort_kept_duplicate``                  283  hit
``cp_abort_mid_stream``                        3  hit
``cp_desc_read_error``                         1  hit
``cp_disable_with_job_held``                7045  hit
``cp_dup_disabled_job``                      360  hit
``cp_dup_removed``                           131  hit
``cp_escalate_lane0``                        233  hit
``cp_escalate_lane1``                         75  hit
``cp_escalate_lane2``                         45  hit
``cp_escalate_lane3``                         18  hit
``cp_group_all_escalate``                     50  hit
``cp_invalid_candidate``                      65  hit
``cp_invalid_fifth_size``                      2  hit
``cp_invalid_k_over_e``                       56  hit
``cp_job_48_candidates``                      22  hit
``cp_lane_ends_early_while_other_runs``      176  hit
``cp_malformed_header``                       34  hit
``cp_merged_decode``                         264  hit
``cp_multiple_match``                          3  hit
``cp_node_rate0``                          21096  hit
``cp_node_rate1``                          10567  hit
``cp_node_rep``                            23322  hit
``cp_node_spc``                            18205  hit
``cp_occasion_wrap``                           1  hit
``cp_osd_admitted``                          657  hit
``cp_osd_budget_zero``                        24  hit
``cp_osd_pass``                              101  hit
``cp_osd_refetch_withdrawn``                   4  hit
``cp_osd_refused_budget``                    298  hit
``cp_overrun``                                25  hit
``cp_puncture``                             1493  hit
``cp_records_cross_4k``                        3  hit
``cp_reject_escalation``                      38  hit
``cp_reject_first_node_end``                 113  hit
``cp_reject_last_node_end``                    2  hit
``cp_reject_osd_pass``                         4  hit
``cp_repetition``                            595  hit
``cp_reset_cuts_writeback``                60273  hit
``cp_reset_during_osd``                       32  hit
``cp_reset_in_fetch``                         20  hit
``cp_reset_in_writeback``                     24  hit
``cp_reset_leaves_lines``                    773  hit
``cp_reset_mid_stream``                       12  hit
``cp_ring_wrap``                               3  hit
``cp_shorten``                              1022  hit
``cp_status_addr_misaligned``                  1  hit
``cp_stream_sync``                             3  hit
``cp_stream_timeout``                          3  hit
``cp_two_jobs_held``                      602820  hit
``cp_two_path_four_lanes``                    67  hit
``cp_two_path_one_lane``                     311  hit
``cp_two_path_two_lanes``                     73  hit
``cp_underrun``                               12  hit
``cp_write_error``                             2  hit
=======================================  =======  ======

The whole run does not say which test hit a point. For the ten points of
two-path lanes and escalations, a run of ``dv/coverage/run.sh`` made before
early rejection, with release 1.1's reset values of ``ESC_THRESHOLD``, and
restricted to 26 adaptive tests (``adaptive_lanes`` seeds 1 and 2,
``adaptive_construction_wait``, ``adaptive_lane_mix`` and
``adaptive_thresholds`` seed 1, every seed of ``adaptive_abort`` and
``adaptive_traffic_abort`` seeds 1 and 2), summed over the runs, gave:

=======================================  ====  ======================================
Cover point                              Hits  Tests that hit it
=======================================  ====  ======================================
``cp_two_path_one_lane``                   60  6, among them ``adaptive_lanes``
``cp_two_path_two_lanes``                  21  10, among them ``adaptive_lanes``
``cp_two_path_four_lanes``                 21  21, among them ``adaptive_lanes``
``cp_escalate_lane0``                      56  23, among them ``adaptive_lanes``
``cp_escalate_lane1``                      16  9, among them ``adaptive_lane_mix``
``cp_escalate_lane2``                      21  21, among them ``adaptive_lane_mix``
``cp_escalate_lane3``                       1  ``adaptive_construction_wait`` seed 1
``cp_group_all_escalate``                  10  7, among them ``adaptive_lanes`` and
                                                 ``adaptive_construction_wait``
``cp_lane_ends_early_while_other_runs``    66  23, among them ``adaptive_lanes`` and
                                                 ``adaptive_lane_mix``
``cp_abort_during_escalation``              9  ``adaptive_abort`` seeds 9 to 17
=======================================  ====  ======================================

In ``adaptive_lanes`` seed 1 the model's records show exactly one group of
two or more lanes in which every lane escalates (candidates 10 and 11 at
AL1), and ``cp_group_all_escalate`` was hit once there.

The five points of early rejection were counted in a run of
``dv/coverage/run.sh`` restricted to the top-level tests
``reject_node_ends``, ``reject_escalations``, ``reject_osd``,
``reject_osd_recheck`` and ``reject_osd_recheck_adaptive``, seed 1 each,
and the ``lib`` bench (``TEST_LIST`` of those lines,
``COVERAGE_UNITS=lib``, ``JOBS=2``, ``MIN_LINE=0``, ``MIN_BRANCH=0``). All
five passed and each point was hit by an existing test, so no scenario was
added for them. The run took 756 s, 686 s of it CPU time, nearly all in the
build.

=================================  ====  ======================================
Cover point                        Hits  Tests that hit it
=================================  ====  ======================================
``cp_reject_first_node_end``         49  ``reject_node_ends`` (1) and
                                           ``reject_osd_recheck`` (48)
``cp_reject_last_node_end``           1  ``reject_node_ends``
``cp_reject_escalation``              8  ``reject_escalations`` (6) and
                                           ``reject_osd`` (2)
``cp_reject_osd_pass``                2  ``reject_osd``
``cp_osd_refetch_withdrawn``          2  ``reject_osd_recheck`` and
                                           ``reject_osd_recheck_adaptive``
=================================  ====  ======================================

The hits match the model's records. In ``reject_node_ends`` one decode is
rejected at node 0 and one, a DCI that would pass, at its last node, and
every one of the 47 decodes behind the eligible one in
``reject_osd_recheck`` is rejected at node 0. ``reject_escalations``
rejects five escalations, one of them a merged decode of two members.
``reject_osd`` rejects both escalations of its adaptive job, and OSD passes
the rejected frame in its first and third jobs.

Points not hit
--------------

The 42 points of ``misses.txt`` in the eight-core CI run on commit
a673786 fall into the groups below, point by point. The same run on
commit 38060c8 gave the same totals. The whole run before the CI runs, on
commit 02f2cfe, missed three branch points more: the dispatcher's class
clamp (``rwb_sched_dispatch.sv``, now 118 of 118), one of the OSD queue and
one of the job engine. The waits and the saturations are logic that no test
reaches. The other groups either cannot be reached or run where Verilator
does not count them.

- The default arm of a state case that names every state, in the job
  engine, dup filter, OSD queue, OSD, OSD score, rate recovery and result
  writer. No state is left unnamed, so these cannot be reached once the
  block is out of reset.
- Functions that only set parameters, so they run at elaboration:
  ``tail_rows`` in ``rwb_osd_score.sv`` and ``trailing_zeros`` in
  ``rwb_node_classify.sv``. We do not exclude them, because an exclusion by
  line number in ``coverage.vlt`` would move with every edit.
- ``return`` arms of small functions, which Verilator cannot count: the
  ``better`` pick in ``rwb_osd_queue.sv`` and ``rwb_osd_score.sv``,
  ``bank_base``, ``pe_f`` and ``saturate`` in ``rwb_list_decoder.sv``,
  ``saturating_add`` in ``rwb_rate_recovery.sv`` and ``word_count`` in
  ``rwb_node_end.sv``.
- Waits that no run makes. The duplicate filter's result buffer requests
  and the OSD queue's reads of it are never refused, because the unit
  benches write every record before the job starts and the top level
  finishes the records first. The job engine's ``FETCH_END`` and
  ``FETCH_BIND`` always find their partner ready, a job in ``JOB_FETCH``
  or ``JOB_READY`` always holds the parity whose turn it is, and
  ``CHECK_DRAIN`` in the CRC check never waits. The logic of these waits is therefore not tested, and a change of
  timing in a neighbouring unit can make it run.
- Saturations that the inputs never reach: the OSD queue's elapsed-cycle
  counter (2^32 cycles), the list manager's metric offset, the record metric
  at 0xFFFF and the confidence of a single live path in the CRC check, and
  the clamps of -128 in ``pe_f`` and in ``rwb_osd.sv``, which rate recovery
  never produces.
- An OSD attempt with no RNTI left after its first pass (``OSD_DRAIN`` in
  ``rwb_osd.sv``), because the queue starts an attempt only with at least
  one RNTI.
- An admitted OSD attempt that stops fitting its budget while an abort
  holds (``rwb_osd_queue.sv``), which no test placed on commit 02f2cfe.
  ``reject_osd_recheck_abort``, added since, places it, and the
  restricted runs below hit it.
- The class clamp of the rejection threshold's select in the dispatcher.
  No valid level gives a class above 9, but the select is formed in every
  cycle from the slot that the next start would read, so a run from a
  random state takes the clamp while that slot still holds a random level
  above 4. No run from a random state with early rejection did so on
  commit 02f2cfe. ``reject_zero_sum`` seed 3, added since, does (below),
  and the run on commit 38060c8 hit every branch of the dispatcher. Seeds
  4, 6 and 7 of that scenario from a random state took the escalation
  threshold's clamp the same way.
- The reduction of ``n1`` in TS 38.212 section 5.3.1, which no PDCCH length
  meets (E = 108 AL gives E / 2^(n-1) = 1.69, above 9/8).

The two lines added for these misses were run in the coverage build of the
restricted run above, one test at a time with the testbench's own options,
and their data read for the two branches. ``reject_osd_recheck_abort`` was
run with its abort 830 to 889 cycles after the first beat, and the OSD
queue took its abort arm as the fit was lost at 852 and at 855 to 872
cycles, so seed 1 aborts at 864. ``reject_zero_sum`` from a random state
took the class clamp of the rejection threshold's select on seeds 3, 4
and 8 of seeds 3 to 9 (235 times on seed 3), and every run passed. A
second restricted run of ``dv/coverage/run.sh``, with the same options
over the five tests above and the two new lines, passed all seven and hit
both branches from those lines, and took 1,438 s (1,368 s CPU time) on
the loaded machine. Both branches depend on timing or on the random start
state, so a change of decode timing or of the registers without a reset
can lose them, and the next whole coverage run will show it.

Known misses
------------

A cover point that no test hits fails the target unless
``dv/coverage/known_misses.txt`` lists it with its reason. The list is
empty today. The target notes a listed point that is hit.
