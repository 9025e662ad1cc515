Coverage
========

We measure line and branch coverage of the RTL with Verilator, because the
simulator counts neither. ``make coverage`` builds the top-level testbench and
the unit benches with ``--coverage-line`` (no toggle coverage), runs them, and
merges the results with ``verilator_coverage``. The coverage runs use the
tests and seeds of ``make test``, in Verilator instead of the simulator.

What runs
---------

- Every line of ``dv/tests/top_tests.txt``, through the top-level runner of
  ``make test``, with the seed from the list and from a random start state
  where the line says ``random-init``. Every test runs in Verilator alone
  here, whether or not it carries the ``verilator`` flag. A test listed in
  ``dv/tests/known_failing.txt`` runs, but its data is not merged.
- The unit benches ``construct``, ``decode``, ``soft_buffer``, ``sort``,
  ``osd``, ``otab``, ``lib`` and ``bfm`` with seed 1, each with the options
  in its own ``verilator`` file. The ``dup_filter`` and ``osd_queue`` benches
  do not run in Verilator yet, so those units count only from the top-level
  tests.

A run counts only when it passes by the rules of ``make test`` and leaves its
data. The top-level runner judges the top-level tests, and a unit bench must
exit 0 with a ``N passed, 0 failed`` line. Any failure, a missing tool or
data that cannot be read fails the target, and no summary is written.
``JOBS`` (default 3), ``TEST_LIST`` and ``UNITS`` can be set to run a subset.

The run writes into ``BUILD/coverage``:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``summary.txt``
     - Line and branch points hit and total for every design file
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

The points are Verilator's own. A line point is a statement block or a case
item, and a branch point is one arm of an ``if`` or of ``?:``. An ``if``
without ``else`` has an arm for the condition being false. A point is hit when
any instance of its module reached it in any run, because counts are summed
over instances, parameter sets and runs. ``verilator_coverage`` prints its own
totals per instance in ``annotate.log``, and these differ from the table.

Only ``rtl/`` is measured. The testbench (``dv/``), the bound checkers
(``rtl/assert``) and the macro models (``rtl/macros``) are verification code or
stand-ins for the memory macros, so ``dv/coverage/coverage.vlt`` turns their
instrumentation off. Code in a generate branch that no bench elaborates has no
points and is not counted.

Exclusions
----------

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

Measured by ``make coverage`` with 45 top-level tests and the five unit
benches, all passing. The run took 6 minutes with four jobs.

==========================  ========  =====  ==========  =====  =======  =====  =====
File                        Line hit  Total  Branch hit  Total  All hit  Total  %
==========================  ========  =====  ==========  =====  =======  =====  =====
rwb_ram_1r1w.sv                    6      6           8     10       14     16   87.5
rwb_list_decoder.sv               76     79          87     94      163    173   94.2
rwb_job_engine.sv                 72     73         108    114      180    187   96.3
rwb_crc_check.sv                  31     31          51     54       82     85   96.5
rwb_rate_recovery.sv              42     43          52     54       94     97   96.9
rwb_code_construct.sv             77     77         110    112      187    189   98.9
rwb_result_writer.sv              41     42          66     66      107    108   99.1
rwb_list_manager.sv               58     58          63     64      121    122   99.2
rwb_scheduler.sv                 102    102         114    114      216    216  100.0
rwb_regs.sv                       59     59          44     44      103    103  100.0
rwb_desc_check.sv                 45     45          48     48       93     93  100.0
rwb_soft_buffer.sv                29     29          48     48       77     77  100.0
rwb_node_sequencer.sv             31     31          36     36       67     67  100.0
rwb_soft_gather.sv                24     24          26     26       50     50  100.0
rwb_fifo.sv                       14     14          20     20       34     34  100.0
rwb_skid_buffer.sv                 7      7          12     12       19     19  100.0
rwb_ram_1p.sv                      6      6           8      8       14     14  100.0
rwb_result_buffer.sv               2      2           2      2        4      4  100.0
rwb_reset_sync.sv                  1      1           2      2        3      3  100.0
Total                            723    729         905    928     1628   1657   98.2
==========================  ========  =====  ==========  =====  =======  =====  =====

Line points are 99.2% hit and branch points 97.5%, against the target of
90% for each. ``rwb_pkg.sv``, ``rwb_decode_path.sv`` and ``rwb_pdcch_top.sv``
hold only declarations, instances and plain assignments, so they have no
points. The cover points of the test plan are not written yet.

Points not hit
--------------

The default arm of a state case that names every state cannot be reached once
the block is out of reset. Nine of the misses are ``return`` arms of small
functions, which Verilator cannot count, as above.

- ``rwb_ram_1r1w.sv``: the single-row arm of ``write_row`` and ``read_row``,
  because every 1R1W instance that maps onto macros is deeper than one macro.
- ``rwb_list_decoder.sv``: the clamp of a -128 input in ``pe_f``, which rate
  recovery never produces, the magnitude clamp of ``leaf_llr``, and seven
  ``return`` arms in ``bank_base``, ``pe_f``, ``saturate`` and ``leaf_llr``.
- ``rwb_job_engine.sv``: the cycles where a state waits (``FETCH_END`` with
  neither error nor accept, ``FETCH_BIND`` and ``JOB_BIND`` without
  ``bind_take``, ``JOB_FETCH`` and ``JOB_READY`` while the other bank holds
  the parity, ``JOB_READY`` with neither skip nor load), and the default arm
  of the job state.
- ``rwb_crc_check.sv``: ``CHECK_DRAIN`` waiting for ``launch``, the record
  metric clamp at 0xFFFF, and the confidence given when ``path_count_q`` is 1.
- ``rwb_rate_recovery.sv``: the default arm of the state case and the two
  saturating ``return`` arms of ``saturating_add``.
- ``rwb_code_construct.sv``: ``BUILD_FINISH`` waiting for ``build_finish``,
  and the reduction of ``n1`` in TS 38.212 section 5.3.1, which no PDCCH
  length meets (E = 108 AL gives E / 2^(n-1) = 1.69, above 9/8).
- ``rwb_result_writer.sv``: the default arm of the state case.
- ``rwb_list_manager.sv``: the saturation of the metric offset.
