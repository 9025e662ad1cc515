Formal proofs
=============

We prove the properties of fourteen bound checkers with SymbiYosys, at the
parameters listed below, in twenty-three proofs. Twelve of them take one unit
each (the scheduler twice), and eleven take a group of units: the whole OSD
engine, the list decoder with its node sequencer (three proofs), the list
decoder with the list manager (two), the list manager with its node
preparation and node end (three), and the scheduler with the duplicate
filter, the OSD queue and the result buffer (two). Seven of them cover
two-path decoding or adaptive jobs. Nine take early rejection in: the five
proofs that contain the list manager take the rejection flag and limit of
every start free (the flag low at two paths), and the four record proofs
take the job's ``early_reject`` bit and every rejection verdict free. The
``osd_queue`` proof covers the second OSD admission check. Every proof but
the two joined list proofs (``list`` and ``list_lanes_joined``) holds for
traces of any length. ``make formal`` runs ``dv/formal/run.sh``, which reads and prepares
each proof's design once and then runs the proof and a reachability run
beside it on that model. It prints one line per step and fails unless every
step passes. A design that does not read, and a run that cannot start, ends
in an error or ends undecided, count as failures. The files are
in ``dv/formal`` and the work folders in ``$(BUILD)/formal``.

Properties and their twins
--------------------------

Every property proved here is written twice. The concurrent SVA form sits in
the unit's checker in ``rtl/assert`` and runs in every simulation. The formal
form sits in ``dv/formal/NAME_props.sv`` under the same label, as history
registers and an immediate ``assert``, ``assume`` or ``cover``. We write the
second form by hand because the formal front end (Yosys with its slang reader)
does not take SVA sequences, implications or sampled-value functions. A label
that appears in both places names one property, so a failure in either flow
can be traced to its twin.

The formal forms follow a few rules.

- ``$past`` and ``$stable`` become a flop of the sampled value.
- ``disable iff (!rst_n)`` becomes a condition that ``rst_n`` is high in the
  current cycle and, for a property that spans two cycles, in the cycle
  before. An attempt that overlaps a reset is dropped, as in simulation.
- ``a_quiet_in_reset`` and ``a_assert_follows`` skip the first sample in
  simulation, where a two-state start may see no reset edge. The formal form
  also checks that first cycle.
- Checks for unknown values stay in simulation (see below).

Every trace starts with ``rst_n`` low for one cycle. After that ``rst_n``
and every input are free, so a reset in mid-traffic is part of every proof.
The asynchronous reset is modelled with ``async2sync``. A flop reads as its
reset value in every cycle in which ``rst_n`` is low, and release is seen at
a clock edge.

Proofs
------

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit and parameters
     - Engine
     - Checker properties proved
     - Formal-only assertions
   * - ``fifo_d2``, ``fifo_d4``, ``fifo_d5``
     - ``rwb_fifo``, ``WIDTH`` 8, ``DEPTH`` 2, 4 and 5
     - PDR
     - 9 of ``rwb_fifo_chk``, with ``a_out_data_order``
     - entry order (3), pointer and level invariants (5)
   * - ``skid_buffer``
     - ``rwb_skid_buffer``, ``WIDTH`` 8
     - PDR
     - 6 of ``rwb_skid_buffer_chk``
     - entry order (3)
   * - ``reset_sync``
     - ``rwb_reset_sync``
     - PDR
     - all 3 of ``rwb_reset_sync_chk``
     -
   * - ``regs``
     - ``rwb_regs``, ``ADDR_W`` 40
     - PDR
     - 26 of ``rwb_regs_chk``
     -
   * - ``result_writer``
     - ``rwb_result_writer``, ``ADDR_W`` 40, ``ID_W`` 4, with its two
       ``rwb_fifo`` instances
     - k-induction, depth 4
     - 11 of ``rwb_result_writer_chk``, and 10 of ``rwb_fifo_chk`` in each
       FIFO
     - status order (1), FIFO invariants (10), writer invariants (23)
   * - ``osd_basis``
     - ``rwb_osd_basis``, ``MsgRows`` 4
     - k-induction, depth 3
     - 17 of ``rwb_osd_basis_chk``
     - pipeline invariants (8)
   * - ``osd``
     - ``rwb_osd`` with its sort, column, basis and score units,
       ``MsgRows`` 4, eight positions
     - k-induction, depth 3
     - ``a_winner_parity`` of ``rwb_osd_chk``, and 18 of
       ``rwb_osd_basis_chk`` in the basis unit
     - engine, stream and record invariants (46), pipeline invariants of
       the basis (8)
   * - ``list``
     - ``rwb_list_decoder`` and ``rwb_list_manager`` in ``rwb_list_env``,
       eight paths, N = 32, rejection verdict free
     - bounded, 22 cycles
     - 10 of ``rwb_list_manager_chk`` and 5 of ``rwb_list_decoder_chk``,
       and the 12 rejection properties of ``rwb_list_manager_chk``
     - rejection aids (4)
   * - ``list_lanes``
     - ``rwb_list_manager`` with its node preparation and node end in
       ``rwb_list_lanes_env``, two paths in one to four lanes, the datapath
       free, rejection products free
     - k-induction, depth 2
     - ``a_paths_distinct``, ``a_lane_full_ranks``, ``a_lane_one_rank``,
       ``a_lane_stays_full``, ``a_lane_grows``, ``a_lane_sources`` and
       ``a_lane_clone_sources`` of ``rwb_list_manager_chk``, and the port
       forms of 4 of ``rwb_list_decoder_chk``, and the 12 rejection
       properties of ``rwb_list_manager_chk``
     - node, split, path, rejection and lane invariants (39), rejection
       aids (4)
   * - ``list_lanes_joined``
     - ``rwb_list_decoder`` and ``rwb_list_manager`` in
       ``rwb_list_lanes_joined_env``, two paths in one to four lanes, N = 32,
       rejection products free
     - bounded, 23 cycles
     - the same 7 of ``rwb_list_manager_chk``, its 3 clone rules, and the
       port forms of ``a_node_after_clone`` and ``a_node_kind_size`` of
       ``rwb_list_decoder_chk``, and the 12 rejection properties of
       ``rwb_list_manager_chk``
     - rejection aids (4)
   * - ``list_pointer``
     - ``rwb_list_decoder`` with its node sequencer in
       ``rwb_list_pointer_env``, eight paths, N = 32 to 512, clone commands
       free under the list manager's contract
     - k-induction, depth 3
     - 5 of ``rwb_list_decoder_chk``
     - walk and pointer invariants (19)
   * - ``list_pointer_lanes``
     - ``rwb_list_decoder`` with its node sequencer in
       ``rwb_list_pointer_lanes_env``, two and eight paths, N = 32 to 512,
       lane holds and clone commands free under the list manager's contract
     - k-induction, depth 3
     - 8 of ``rwb_list_decoder_chk``
     - walk, pointer and lane invariants (21)
   * - ``list_root_lanes``
     - ``rwb_list_decoder`` with its node sequencer in
       ``rwb_list_pointer_lanes_root_env``, two and eight paths, N = 32 to
       512, channel words free
     - k-induction, depth 1
     - ``a_root_region`` of ``rwb_list_decoder_chk``
     - walk and root invariants (14)
   * - ``list_manager``
     - ``rwb_list_manager`` with its node preparation and node end in
       ``rwb_list_manager_env``, the datapath free, rejection verdict free
     - k-induction, depth 2
     - ``a_one_split``, ``a_place_from_live`` and ``a_stop_is_early_end``
       of ``rwb_list_manager_chk``, and the port forms of 4 of
       ``rwb_list_decoder_chk``, and the 12 rejection properties of
       ``rwb_list_manager_chk``
     - node, split, path and rejection invariants (29), the eight-path
       aid of the environment (1), rejection aids (4)
   * - ``list_manager_lanes``
     - ``rwb_list_manager`` with its node preparation and node end in
       ``rwb_list_manager_lane_env``, two or eight paths at each start with
       lanes and lane masks free, the datapath free, rejection verdict
       free at eight paths
     - k-induction, depth 2
     - 15 lane properties of ``rwb_list_manager_chk`` besides the three of
       ``list_manager``, the port forms of 4 of ``rwb_list_decoder_chk``,
       and the 12 rejection properties of ``rwb_list_manager_chk``
     - node, split, path and rejection invariants (29), lane invariants
       (13), rejection aids (4)
   * - ``budget_origin``
     - ``rwb_budget_origin`` in ``rwb_budget_origin_env``
     - k-induction, depth 2
     - ``a_origin_later`` of ``rwb_budget_origin_chk`` (its other property,
       ``a_exit_apart``, is assumed)
     - event age and order invariants (7)
   * - ``record_once``
     - ``rwb_scheduler``, 48 candidates, ``early_reject`` and the
       rejection verdicts free
     - k-induction, depth 3
     - 3 of ``rwb_record_once_chk``, and the 6 rejection properties of
       ``rwb_scheduler_chk`` (Early rejection, below)
     - scheduler invariants (55)
   * - ``record_path``
     - ``rwb_scheduler``, ``rwb_dup_filter``, ``rwb_osd_queue`` and
       ``rwb_result_buffer`` in ``rwb_record_env``, up to 4 candidates and
       2 RNTIs, rejection as in ``record_once``
     - k-induction, depth 3
     - 3 of ``rwb_record_once_chk``, the same 6 of ``rwb_scheduler_chk``,
       and 5 of ``rwb_record_update_chk``
     - scheduler invariants (55), record path invariants (58), FIFO
       invariants (5)
   * - ``record_once_adaptive``
     - ``rwb_scheduler``, 48 candidates, ``adaptive``, ``early_reject``
       and the verdicts free
     - k-induction, depth 3
     - all 6 of ``rwb_record_once_chk``, and ``a_flags_list_only``,
       ``a_escalation_order``, ``a_escalation_only_escalated``,
       ``a_member_lane``, ``a_done_escalations`` and the 6 rejection
       properties of ``rwb_scheduler_chk``
     - scheduler invariants (47), escalation invariants (39)
   * - ``record_path_adaptive``
     - as ``record_path``, with ``adaptive`` free
     - k-induction, depth 3
     - all 6 of ``rwb_record_once_chk``, the same 11 of
       ``rwb_scheduler_chk`` and 5 of ``rwb_record_update_chk``
     - scheduler invariants (47), escalation invariants (39), record path
       invariants (58), FIFO invariants (5)
   * - ``osd_queue``
     - ``rwb_osd_queue`` with its ``rwb_fifo``, the head entry, the member
       walk and the OSD results free
     - k-induction, depth 2
     - ``a_refetch_fits`` of ``rwb_osd_queue_chk``
     - budget and queue invariants (15), FIFO invariants (5)

The three FIFO depths give a body of one entry with a one-bit pointer, a
body of three that wraps short of a power of two (the depth in the result
writer and the soft gather), and a body of four. No control decision looks
at the data, and every data bit is checked on its own, so a width of 8
stands for any width.

PDR needs no depth, because it either finds an inductive invariant or a
trace from reset. Its proofs hold for traces of any length. It did not close
the result writer in a 10-minute trial, because that proof rests on
equalities between counters: the AW, W and B handshakes, the writer's
pending and open burst counts and the two FIFO levels. We state these
equalities as invariants in ``rwb_result_writer_env.sv`` and
``rwb_fifo_inv.sv``, where they are proved together with the rest. With them
the set is inductive at depth 2 (depth 1 fails on ``f_idle``). We run at
depth 4 to leave a margin for small RTL changes, and the base case then also
covers the first four cycles from reset. A passing k-induction proof also
holds for traces of any length.

FIFO data order
---------------

``a_out_data_order`` requires every pop to return the oldest entry that was
pushed and not yet popped. The checker keeps a copy of the contents, DEPTH
entries deep with the oldest at entry 0, and compares on each pop. The FIFOs
in the design and the library bench are 2 to 8 entries deep, so the copy
stays small.

The formal form follows one freely chosen push (``rwb_stream_order.sv``) and
requires that its pop returns its own data, and that no pop comes from an
empty queue. The solver picks the followed push, so the proof covers every
entry. The helpers ``f_tracked_inside`` and ``f_tracked_at_head`` state
where the followed entry is between its push and its pop.

A read pointer that wraps one entry early passes every other
``rwb_fifo_chk`` property. We checked that it fails ``a_out_data_order`` in
the library bench, in the simulator, and in all three FIFO proofs once the
pointer invariants and the order helpers are taken out.

Assumptions
-----------

A checker property that constrains a neighbour of the unit is an assumption
in that unit's proof and stays an assertion everywhere else.

.. list-table::
   :header-rows: 1

   * - Proof
     - Assumption
     - Reason
   * - FIFO and skid buffer
     - ``a_in_valid_held``, ``a_in_data_stable``
     - They constrain the upstream unit. In the result writer proof both
       are assertions for its two FIFOs, whose upstream is the writer.
   * - result writer
     - ``a_job_held``
     - It constrains the job engine.
   * - result writer
     - ``a_b_expected``
     - It constrains the memory, which answers only a burst whose last beat
       it has taken.
   * - OSD basis
     - ``a_msg_bits_held``
     - It constrains the OSD engine, which sets ``M_b`` before the first
       column after a clear and holds it to the next clear.
   * - result writer
     - ``f_result_aligned``, ``f_status_aligned``
     - ``result_addr`` and ``status_addr`` are 32-byte aligned, because the
       descriptor checks refuse any other (Interface, Descriptor checks).
       These two are not in the checker.

The checker's burst tracking keeps burst lengths in an unbounded queue.
``rwb_result_writer_env.sv`` restates it in bounded form with the same
labels and the same rules, including an AW that counts from its own cycle.
``a_w_after_aw`` uses a count of bursts whose AW was taken and whose last
beat was not. ``a_w_length`` follows one AW, which the solver chooses
freely, to its last beat, so it covers every burst without a queue.

OSD first pass
--------------

The basis proof runs ``rwb_osd_basis`` with four message rows, so columns
are 4-bit vectors. ``M_b`` takes every value of its 3-bit port, and a value
above 4 leaves every row open. The columns, their hard decisions,
``M_b``, the clear and the pass select are free inputs, and any number of
columns may follow a clear. The requirements' four rows and eight columns
are therefore one case of the proof. No column is assumed to come from a
real code, so a pass may also end short of ``M_b`` pivots.

The checker records every pivot row reported since the last clear with the
column and hard decision that made it. A column leaves the basis two cycles
after it is given, and the checker delays its own copy to match. The
properties follow the rules of the Decoder algorithm, section OSD (Basis).

.. list-table::
   :header-rows: 1

   * - Rule
     - Properties
   * - The transform maps every pivot column to the unit vector of its
       pivot row, in every cycle.
     - ``a_pivot_unit`` for the pivot reported in the cycle,
       ``a_basis_inverse`` for the earlier ones
   * - Pivot rows are distinct and below ``M_b``. The pivot is the lowest
       unpivoted row with a 1 in the column's transformed value.
     - ``a_pivot_new``, ``a_pivot_row``, ``a_pivot_lowest``,
       ``a_pivots_reported``
   * - The pass takes no pivot beyond ``M_b`` and raises ``bas_osd_full``
       with the ``M_b``-th.
     - ``a_pivot_stop``, ``a_count_limit``, ``a_full_flag``
   * - A first-pass column that is not a pivot has no 1 in an unpivoted row
       below ``M_b``, so no column that could pivot is passed over.
     - ``a_nonbasis_closed``
   * - The order-0 message re-encodes to the hard decisions on the basis
       positions, and flipping pivot p changes position ``b_p`` alone.
     - ``a_order0_codeword``, ``a_flip_codeword``

Together these give the codeword property of the first pass. The order-0
and flipped messages formed from the transform agree with the hard
decisions on every basis position, as the score unit reads them. The
constants ``Q_j`` cancel in that comparison, so the hard decisions stand
for ``y'``.

The simulation checker tests every recorded pivot in each cycle. The
formal form follows one pivot row, which the solver picks at the start and
never changes, and keeps only that row's column. Every check on a basis
position reads that position's column alone, so this covers every row.
With the columns of all four rows kept, PDR without the proof aids did not
close in 5 minutes, nor did k-induction with them in 3 minutes, and bounded
runs stalled at the fifth step. With one followed row, PDR also closes the
proof, in about a minute.

The proof aids restate the pipeline in terms of the transform as it
stands. The corrected product of the column in the pivot stage, and the
product of a column at the output that took no pivot, equal the transform
times that column. They also state the pending row update, the registered
row limit, and the quiet state between a clear and the next column. With
them the set is inductive at depth 1. Without them induction fails on
``a_nonbasis_closed`` at depth 6. We run at depth 3 for margin.

We checked the proof against five one-line faults in a copy of the unit:
no correction of the product, a row update from the uncorrected product,
a pivot search that ignores pivoted rows, a row update set that includes
the pivot row, and a search that ignores ``M_b``. Each fails induction in
the proof and gives a trace from reset in a bounded run of 10 cycles. With
the proof aids removed, the first, second and fourth still fail
``a_pivot_unit``, and the other two fail ``a_pivot_row`` and
``a_pivot_lowest``. Dropping the pivot count from the pivot condition
passes, and that fault is equivalent. Pivots are confined to rows below ``M_b``, so none is left
open once ``M_b`` are taken.

``a_msg_bits_held`` is assumed from the first cycle after reset, because
``$past`` in simulation reads the reset cycle.

OSD engine
----------

The ``osd`` proof runs the whole engine, ``rwb_osd`` with its sort,
column, basis and score units, at four message rows and a code of eight
positions (``n_log2`` 3). The first pass, the drain, the set-up and second
pass of every RNTI and the flush are all in the model. ``M_b`` takes every
value of its 3-bit port, as in the basis proof.

Winner parity
~~~~~~~~~~~~~

For a winner with message ``m`` and index ``c`` (0 for order 0, p + 1 for
the flip of pivot p), the score unit counts a discrepancy ``e_j`` at every
position j of the code. At a non-basis position it is ``d_j`` for order 0
and ``d_j XOR v_j[p]`` for a flip, and at a basis position it is 1 only at
``b_p``, the flipped pivot's own position. ``a_winner_parity`` requires, for every position j, that

``parity(m & G_j) XOR Q_j XOR y_j = e_j``

where ``G_j``, ``Q_j`` and ``y_j`` are the column, the constant and the hard
decision fed for j in that RNTI's second pass. It also requires that every
position reached the score unit, and that a position it did not count is a
basis position. The word ``y XOR e`` that the score measures is therefore
the re-encoding ``x_j = parity(m & G_j) XOR Q_j`` of the winner through the
columns fed in. It is a word of the code those columns span, offset by the
RNTI's constants, so it satisfies every parity check of the candidate's
code, and the score is the weighted distance from the hard decisions to that
word. The check is made at every result the engine reports, accepted or not,
and the winner index is read from the score unit's first accumulator. The
property also requires the reported payload to be the winner's message
bits below A, with 0 above, so it speaks of the result at the port.

The rule holds position by position for any weights, so it is the
weight-free form of the score check in ``a_codeword``. The simulation form
in ``rwb_osd_chk`` records the fed columns and the counted discrepancies of
every position and checks all of them at each result. The formal form
follows one position, which the solver picks at the start and never
changes, so it covers every position of the code. It reads the column,
hits and sign of that position from the environment's generator (below),
which is what the column unit feeds in every pass.

Environment and cut wires
~~~~~~~~~~~~~~~~~~~~~~~~~

The column unit's table copy, the LLR buffer and the sorter's rank table
are replaced by free values, and ``rwb_osd_env.sv`` states what the engine
may rely on. The cuts are listed in ``run.sh``.

.. list-table::
   :header-rows: 1

   * - Cut wires
     - Model
     - Why the cut is sound
   * - ``col_osd_column``, ``col_osd_hits``, ``col_osd_constant``
     - A free generator: one 4-bit column and 16 CRC hit bits for each
       position, drawn at every clear and held to the next. The answer
       comes a cycle after the request, from the generator as it stood at
       the request, and its constant is the parity of the hits and the
       requested constant.
     - The property is stated against the columns fed in, so any
       generator will do, and the columns of a real table are one case.
       Rows at or above ``M_b``, which a real column never sets, are free
       too.
   * - ``col_osd_params``, ``col_osd_params_valid``, ``col_osd_ready``
     - Free parameters with ``n_log2`` 3. They change only with
       ``col_osd_params_valid``, which comes once after a clear and only
       while a table request is open. Ready comes only after the
       parameters and after the last table word.
     - This is how the column unit loads its table, and every other field
       (size, padding, E, the rate-matching mode, the CRC offset and the
       level) stays free.
   * - ``read_llr``, ``osd_sort_mag``
     - The sign of each position's LLR is a free bit held through an
       attempt, as the LLR buffer is. The magnitudes are free at every
       read.
     - The weights and so the scores are free. Scores decide only which
       candidate wins, and the property must hold for any winner.
   * - ``sort_osd_rank_pos``, ``sort_osd_done_valid``,
       ``osd_sort_mag_ready``
     - Any position below eight for every rank, not even a permutation,
       and a free done and ready.
     - The order decides only which columns form the basis, and the
       property must hold for any basis the first pass finds. The sort
       itself is checked by ``rwb_reliability_sort_chk`` and its unit
       bench.

.. list-table::
   :header-rows: 1

   * - Assumption
     - Contract
   * - ``f_column_fed``, ``f_hits_fed``, ``f_constant_fed``
     - The column unit answers from the generator.
   * - ``f_sign_fed``
     - Every read of a position's LLR has the same sign within an attempt.
   * - ``f_eight_columns``, ``f_params_held``, ``f_params_loaded``,
       ``f_ready_after_table``
     - The table load, as above.
   * - ``f_rank_in_code``
     - The sorter returns a position of the code.

The basis transform is not assumed. The basis proof's properties and proof
aids are bound into the engine's basis unit and proved again here, and
``a_msg_bits_held``, an assumption in the basis proof, is an assertion
here, so the engine is shown to hold ``M_b`` through every attempt.

Induction
~~~~~~~~~

The first report of a flip winner comes 40 cycles after reset, too far
for a bounded proof in the time of a run. We prove the property by
k-induction with 46 proof aids in ``rwb_osd_props.sv``:

- The table request, the load and the sort start lie between a clear and
  the first column, so ``M_b`` changes only while the basis is quiet.
- In the first pass the in-flight count equals the ranks, columns and
  products in the pipeline. Between RNTIs and after the last one the
  pipeline is empty, so no pivot lands after an RNTI's set-up.
- The engine and the score unit are in step, and every column of the
  second pass is at its place in a gapless stream in ascending position,
  with the last flag on position 7.
- Every column in flight carries the generator's column, hits, sign and
  constant for its position, and the score unit's discrepancy is the
  parity of ``z`` and the transformed column, with the hard decision and
  constant.
- The followed position, once a pivot, keeps the unit vector of its row
  under the transform, its row's hard decision and hits in the score unit,
  its basis map bit and its order-0 value in ``z``.
- The order-0 message is the transform times ``z`` from the end of the
  stream, the winner is that message with the winner's row, and the
  aligned and reported payloads are the winner's bits below A.

The stage aids also cover the basis unit's second pass, which the basis
proof reaches only through the shared properties: every second-pass
product is the held transform times the column fed.

The set is inductive at depth 2, and at depth 1 induction fails on
``f_load_empty``. We run at depth 3 for margin. Bitwuzla closes the
induction step in about 20 s where Yices took over three minutes, so this
proof names Bitwuzla in ``run.sh``.

We checked the proof against six one-line faults in copies of the units:
the winner taking the row above its own, a discrepancy without the
order-0 term, ``z`` without the RNTI's constants, second-pass columns
without their constants, a drain that does not wait for columns in flight,
and an order-0 message taken at set-up. Each fails induction, on
``f_message``, ``f_score_stage``, ``f_base_pivot``, ``f_feed_stage``,
``f_flight_empty`` and ``f_message0`` in turn. A bounded run from reset
with the proof aids turned into cover statements, which would show
``a_winner_parity`` failing on its own, slowed to over a minute a step by
cycle 20 and was stopped. In the unit bench (``make unit-osd``) the first
fault fails ``a_winner_parity`` in the simulator, beside ``a_codeword``.

The cover run reaches, within 46 cycles from reset, a reported order-0
winner that is accepted and one that is not (``c_order0_accepted`` and
``c_order0_rejected``), and a reported flip winner that is accepted and one
that is not (``c_flip_accepted`` and ``c_flip_rejected``), all four at cycle
40, and a report with all four message rows (``f_four_rows``) at cycle 43.
The formal order-0 cover points also require ``M_b`` above 0, because an
order-0 winner with no message row is empty, and ``M_b`` is at least 8 in
use. The same four cover points are in ``rwb_osd_chk``.

.. list-table::
   :header-rows: 1

   * - Proof
     - Proof run
     - Seconds
     - Reachability run
     - Seconds
   * - ``osd``
     - PASS, k-induction depth 3
     - 32
     - PASS, depth 46
     - 106

The times are from one run of ``FORMAL_ONLY="osd_basis osd" make formal``,
which took 138 s in all, on a shared machine. Under a load average of
about 17 on the eight cores, an earlier form of the proof with the same
engine took 73 s and 207 s.

List invariant
--------------

The list proof joins ``rwb_list_decoder``, with its node sequencer, and
``rwb_list_manager``, with its node preparation and node end, as
``rwb_decode_path`` does (``rwb_list_env.sv``). The environment takes the
place of the CRC check and of construction. It keeps eight paths and 32
processing elements, and starts every decode with N = 32, the shortest code
the decoder takes, so the root is one chunk and every stage below it is one
word in flops. The widths stay those of N = 512. Nodes of N = 32 are at most
16 bits, which still allows a RATE1 or SPC node with seven splits, so one
node can fill the list. The list fills in the same cycle as at N = 64, and
each bounded step costs about a third of the time.

The proof follows the invariant as the architecture states it:

.. list-table::
   :header-rows: 1

   * - Rule
     - Properties
   * - Once the list has filled, all eight slots stay active until the next
       start or reset.
     - ``a_full_stays_full``, with ``a_list_grows`` for the growth
       1, 2, 4, 8
   * - The active slots hold the ranks 0 to L-1, one each.
     - ``a_ranks_distinct``
   * - No two active slots hold the same path. Within a node two slots
       that come from the same node-start slot differ in their decided bits,
       and no placement gives a parent's slot or a free slot twice.
     - ``a_paths_distinct`` (new), ``a_place_from_live``, ``a_one_split``
   * - Every read of a stage goes through a pointer whose entry still holds
       the data the pointer was set to, so no pointer in use names a freed
       or overwritten entry.
     - ``a_pointer_current``, ``a_pointer_held`` (new), also proved for
       any length by ``list_pointer`` (below)
   * - Clone commands come only while the datapath waits on a node, take
       every slot from exactly one source slot, and read as the identity
       between them. No node event comes while a node waits.
     - ``a_clone_answers_node``, ``a_clone_onehot`` and
       ``a_clone_idle_identity`` on the manager's ports,
       ``a_clone_when_waiting``, ``a_node_after_clone`` and
       ``a_update_exclusive`` in the decoder
   * - The datapath is stopped only together with an early final list.
     - ``a_stop_is_early_end``

``a_paths_distinct`` reads the manager's origin and decided bits. A path
is its node-start path with its node's decisions, so distinct pairs of
origin and bits at every node end give distinct paths at every node start.

The simulation checker of the list decoder stamps every stage write and
gives each pointer a shadow with the slot and stamp of the data it names.
Every write of a stage covers all eight slots at once, so the formal form
keeps one bit per pointer in place of the stamp. The bit is set when a step
moves the pointers of its stage to their own slots, copied with the pointer
on a clone, and cleared when a node writes its own stage, which moves no
pointer, and at a start. ``a_pointer_current`` requires the bit, the
pointer and the operand select to agree at every read, and
``a_pointer_held`` requires every pointer with its bit set to name its
shadow slot in every cycle. The stamp check covers all eight lanes, so it
holds for the active slots in particular.

Four groups of wires are cut to free values in every cycle, and the logic
that fed only them is dropped. The invariants do not depend on these
values:

- the step results (``lane_out``) and the preparation's hard decisions and
  magnitudes, so the node LLRs and every decided bit are free,
- the preparation's order and sorted magnitudes, under the order contract
  below,
- the child metrics of every split, so any order of the 16 keys that the
  (metric, rank, child) rule allows can be chosen,
- the all-dead verdict of the node end, so the stop can come at the end of
  any node.

Assumptions
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Assumption
     - Reason
   * - ``f_program_first``, ``f_program_size``, ``f_program_aligned``,
       ``f_program_last``, ``f_program_kind``
     - Construction gives the fast nodes in ascending ``first`` with no gap,
       each aligned to its size and below N, within its kind's sizes
       (RATE1 up to 32, REP 2 to 32, SPC 4 to 32), and marks the node that
       ends at N as last (Decoder algorithm, Node program). The environment
       answers every request a cycle later, and the position port two
       cycles later, as the read ports do. Kinds, sizes and positions are
       otherwise free, and so are the position rows.
   * - ``f_start_idle``
     - The CRC check starts a decode only after the previous one has given
       its final list (Microarchitecture, ``sched_dec_start``), which
       ``a_list_start_idle`` of ``rwb_crc_check_chk`` asserts in simulation.
       A start between the two would let the clone of the old decode's last
       node reach the new one.
   * - ``f_prep_order``
     - Node preparation keeps the first ``min(8, m)`` places of each path's
       order one-hot over distinct lanes of the node (Microarchitecture,
       Decode path). The proof fixes that order to the node's lanes in
       ascending order. The properties compare decided bits only between
       slots that share a node-start slot, and so an order, within the node,
       so any other order renames lanes and gives the same verdicts. With
       the order free, the solver stalled at the first split. The sort
       itself is checked by ``rwb_node_prep_chk`` and the decode bench.

Starts after the first, stops and resets are free otherwise, so a trace can
fill the list, stop at any node end, start again and reset in mid-decode.

The proof is bounded at 22 cycles from reset (cycles 0 to 21), with
Bitwuzla as the solver. The first node's LLRs reach the manager in cycle 8
at the earliest, and its splits compare in cycles 13, 16 and 19 and place
survivors in cycles 14, 17 and 20. The list is full from cycle 21 at the
earliest. The bound therefore covers the program fetch, the first steps and
their pointer reads, all three splits up to the placement that fills the
list (one path to two, two to four and four to eight), the first cycle of a
full list with the ranks, paths and pointers of all eight slots, and every
stop, reset and second start that fits in 22 cycles. A split on a full list
compares in cycle 22 at the earliest, and a node end on a full list clones
in cycle 24, so both lie past the bound. The reachability run shows the
list full from cycle 21, a split on a full list that places in cycle 23, a
node end on a full list with its clone in cycle 24, a reset of a full list
in cycle 22, a stop after a full list in cycle 26, a second start after a
finished decode and a reset in mid-decode, all within 27 cycles.

We checked the proof against two faults in a copy of the list manager. A
placement that gives a surviving second child the same decision as its
sibling fails ``a_paths_distinct`` in cycle 15. A survivor limit of seven
in place of eight, which drops a child only in the split that fills the
list, fails ``a_list_grows`` in cycle 19. The earlier bound of 18 cycles at
N = 64 ended before that split. During the development of the environment
the proof also found the clone that a start in mid-decode lets through,
which is why ``f_start_idle`` is assumed.

Neither induction nor a longer bound fits the time limit of a run. We wrote
an inductive set of about 60 proof aids for this model: the node walk from
the sequencer's queue to execute, the place of each information node
between its leaf step and its clone, the split loop's registered compares
and placement against the held keys, and the decided and undecided lanes of
slots that share a node-start slot. The first induction step at depth 2
gave no answer in 12 minutes. PDR gave no answer in six minutes with only
``a_paths_distinct`` asserted, nor with only ``a_ranks_distinct``. In a
bounded run the aids made every step from cycle 10 on twenty or more times
slower, so they are not part of the proof.

Without them a bounded step takes a few seconds up to cycle 16, and each
later step takes longer. With yices, cycle 20 took 95 s and cycle 21, the
first with a full list, gave no answer in five minutes, where the solver has
to show that the counted ranks of eight survivors are distinct. Bitwuzla
takes cycle 21 in one to one and a half minutes, but gave no answer on
cycle 22, the compares of a split on a full list, in eight minutes.
``a_list_grows`` and ``a_place_from_live`` hold it there, since they count
the survivors of 16 children. Without them cycles 22 and 23 take under a
minute and a half each, and cycle 24, the first after a placement on a full
list, gave no answer in five minutes. Boolector and ABC's ``bmc3`` grew at
the same rate as yices over the first 18 cycles.

We also ran the proof without those two properties to a bound of 24 cycles,
which passed in 327 s. It did not find a fault in a copy of the list manager
that keeps only seven survivors in a split on a full list, because that
split's placement reaches the active slots in cycle 24, past the bound. The
run adds no checked cycle after a placement on a full list, so it is not
part of ``make formal``.

Two-path lanes
~~~~~~~~~~~~~~

A two-path decode runs up to four lanes side by side, lane g in slots 2g
and 2g+1 (Decoder algorithm, Adaptive list escalation). A lane splits only
among its own four children and ends on its own. Two proofs cover the list
invariant at L = 2 in each lane. Both start every decode with two paths,
with the used lanes any set the dispatcher can give (lane 0 and the lanes
above it without a gap) and with free lane masks.

- ``list_lanes`` takes the list manager with its node preparation and node
  end alone (``rwb_list_lanes_env.sv``), with the datapath free under the
  contract of the ``list_manager`` proof (Split by assume-guarantee,
  below). The manager sees no code length, and its node events are free
  under that contract. The rejection flag and the products are free at
  every start, and the manager keeps the test off at two paths.
- ``list_lanes_joined`` joins the list decoder as the ``list`` proof does
  (``rwb_list_lanes_joined_env.sv``), at N = 32. This is the shortest code,
  and it gives ``lanes = min(4, 512 / N) = 4``, all the lanes the decoder
  has. N = 256 would give two lanes and N = 512 one.

.. list-table::
   :header-rows: 1

   * - Rule
     - Properties
   * - Once a lane has split, both of its slots stay active until the next
       start or reset, also after the lane has ended.
     - ``a_lane_stays_full``, with ``a_lane_grows`` for the growth 1, 2
   * - The two slots of a full lane hold the ranks 0 and 1, one each, and a
       lane of one path holds rank 0.
     - ``a_lane_full_ranks``, ``a_lane_one_rank``
   * - The two slots of a lane never hold the same path.
     - ``a_paths_distinct``, compared within each lane
   * - No slot of a lane is placed or cloned from a slot of another lane.
     - ``a_lane_sources``, ``a_lane_clone_sources``

All seven are properties of ``rwb_list_manager_chk`` and run in every
simulation. Their formal forms are in ``rwb_list_lanes_props.sv``.

The ``list_lanes`` proof cuts the wires of the ``list_manager`` proof except
the stage 1 compares and the stage 2 ranks, which the rank properties rest
on. It also cuts each lane's dead verdict (``end_lm_lane_dead``), so any
lane can end at any node end. The datapath contract, the port forms of
the clone properties and the node, split and rejection aids are those of
the ``list_manager`` proof (``rwb_list_manager_inv.sv``), which allow one
split per node at two paths. ``rwb_list_lanes_inv.sv`` adds the lane aids,
which state that:

- the stage 2 compares and keep bits are those of the held child metrics
  and ranks, compared within the lane,
- each placement takes a child of an active parent in the slot's own lane,
  and a running lane with a path places two children of ranks 0 and 1,
- a running lane has a path in its first slot, and the second slot is
  active only with the first,
- every origin lies in the slot's own lane during a node, and the slots of
  a held lane keep their own origins.

Because a lane splits once per node, ``a_paths_distinct`` carries a pair of
slots from its placement to the next node start by itself, and the proof
needs no counterpart of ``f_histories`` (Split by assume-guarantee). The
first two runs failed induction on ``f_paths``: once for a held lane, whose
slots keep the hard decisions of the node start past the split, and once
for an SPC node of one bit in the node registers. Both were missing aids.
The set is inductive at depth 2, and depth 1 fails on ``f_one_node``. We
run at depth 2.

The proof took 75 s and its reachability run 153 s, one run at a time on a
machine with a load average of about 20. Within 36 cycles from reset the
reachability run reaches lane 0 full in cycle 9 and a placement on the full
lane in cycles 17, 26 and 35, which are its first, second and third split
after it filled. It also reaches lanes 0 and 1 placing on full lanes in the
same cycle, lane 1 ended and full while lane 0 runs on, and a stop and a new
start after lane 0 filled.

``list_lanes_joined`` is bounded at 23 cycles (cycles 0 to 22), with
Bitwuzla. A lane fills in cycle 15 at the earliest, its clone goes through
the decoder in cycle 16, and the next split compares in cycle 22. The bound
therefore covers the fill, the clone of a full lane and the compares of the
next split, but not that split's placement, which ``list_lanes`` covers.
The environment adds the port forms of ``a_node_after_clone`` and
``a_node_kind_size`` as assertions, so the rules that ``list_lanes``
assumes of the datapath are checked against the decoder at two paths within
the bound. Beyond it, the decoder's side of the contract at two paths is
checked in simulation by ``rwb_list_decoder_chk``. The proof took 239 s and
its reachability run 104 s under the same load. A bound of 25 cycles, which
takes in the placement, took 640 s.

Fault F7 of ``dv/formal/faults.tsv`` keeps one survivor in a lane in place
of two. It fails the induction step of ``list_lanes`` on ``a_lane_grows``,
and a bounded run of the same model from reset fails ``a_lane_grows`` in
cycle 7, at the first split. ``list_lanes_joined`` fails it in cycle 13. We also tried a placement that gives the
second slot of a lane the same decision as its sibling, in a copy of the
list manager. A bounded run from reset fails ``f_places`` in cycle 8, and
with that aid turned into a cover statement it fails ``a_paths_distinct``
in cycle 9.

Split by assume-guarantee
~~~~~~~~~~~~~~~~~~~~~~~~~

We split the list proof in two at the ports between the list decoder and
the list manager. The first part takes the list manager with its node
preparation and node end alone, and leaves the datapath free under the rules
that the list decoder's checker asserts. The second part takes the list
decoder with its pointer memory and stage banks, and leaves the clone and
stop commands free under the list manager's rules. Each assumption of one
part is an assertion of the other side's checker, so the decode bench checks
every assumption in simulation, and a part that proves the other's
assumptions closes the loop. A violation at the ports in cycle t needs a
violation by the other side before t, so the circular argument holds.

The datapath's wait on a placement is internal to the list decoder
(``node_wait_q``). The list manager sees it at its ports as a wait that
starts with the LLRs of an information node and ends with the clone, a
start or a stop. The decoder checker keeps the same port view and asserts
that it equals ``node_wait_q``, and that the pending RATE0 update equals the
LLRs of a RATE0 node's last chunk (``a_wait_at_port``). The manager's clone
properties are proved against the port view, so with ``a_wait_at_port`` they
give the properties in terms of the decoder's own state.

.. list-table::
   :header-rows: 1

   * - Assumed by
     - Assumption
     - Asserted in simulation by
   * - list manager
     - ``a_list_start_idle``
     - ``rwb_crc_check_chk``
   * - list manager
     - ``a_node_after_clone``, no node LLRs while the datapath waits and no
       clone has come
     - ``rwb_list_decoder_chk``, with ``a_wait_at_port``
   * - list manager
     - ``a_node_kind_size``, the program's node kinds and sizes
     - ``rwb_list_decoder_chk``
   * - list manager
     - ``f_prep_order``, the order fixed where the sort is cut
     - ``rwb_node_prep_chk`` (``a_order``), see ``f_prep_order`` above
   * - list decoder
     - ``a_clone_when_waiting``, ``a_clone_onehot``,
       ``a_clone_idle_identity``, ``a_update_exclusive``
     - ``rwb_list_decoder_chk``, port forms in
       ``rwb_list_manager_inv.sv``
   * - list decoder
     - ``a_stop_is_early_end``
     - ``rwb_list_manager_chk``

The list decoder proof adds its own rows to this table.

The environment of the first part (``rwb_list_manager_env.sv``) drives any
sequence of starts, node LLRs, stops and resets that these rules allow, and
answers the position port two cycles after each request. It gives every
start a free rejection flag and limit (Early rejection, below).
``rwb_list_manager_inv.sv``, bound to the list manager, holds the port view
of the wait, the three assumptions, the port forms of the clone properties
and the proof aids:

- one information node in flight from its LLRs to its clone, in one stage at
  a time, with nothing behind it in the preparation,
- the node's kind, size, split range and flip lanes held from its start to
  its end,
- each active slot's bits against the hard decisions of its origin, with
  only the lanes of the splits so far changed, and for SPC the parity flip
  equal to lane 0 and to the parity of the other changed lanes,
- the placement in stage 3, where every placed slot takes one distinct
  child of an active parent,
- the rejection state against the offset and the limit (Early rejection,
  below).

The stage 1 compares (``ahead``) and the stage 2 ranks (``child_rank``) are
cut to free values, so any set of children may survive. Every property of
the ``list_manager`` proof holds for any survivor set, so the cut only adds
behaviour. The proof covers the manager's side of the contract and the
split and placement rules, but not yet the list invariant itself:

- ``a_paths_distinct`` needs one more aid, ``f_histories``: two active slots
  of one node-start slot differ in the lanes decided by the node's splits
  so far. Given it as an assumption, the set with ``a_paths_distinct`` is
  inductive at depth 1 in 65 s with Bitwuzla, but ``f_histories`` itself
  gave no answer in 3 to 5 minutes, nor ``a_paths_distinct`` without it in
  10 minutes.
- ``a_ranks_distinct``, ``a_list_grows`` and ``a_full_stays_full`` rest on
  the ranks of 16 children being a permutation. The stage 2 count alone,
  taken out of the design with 16 free keys and the ranks of a full list,
  gave no answer in 4 to 10 minutes with Bitwuzla, nor with 1-bit or 2-bit
  metrics, nor with an abstract transitive order in place of the keys
  (Bitwuzla and ABC PDR). Given distinct ranks that cover 0 to 15, the
  survivor count alone gave no answer in 4 minutes. Bit-level solvers do not
  find this counting argument, so these three properties need a proof of the
  count by other means.
- A bounded run of the manager alone with every property gave no answer on
  cycle 16, the first with a full list, in 15 minutes. With the cuts above
  it reached cycle 16 in about 3 minutes and stalled there.

These four properties therefore stay in the bounded ``list`` proof
(``rwb_list_invariant_props.sv``) and in simulation.

The ``list_manager`` set is inductive at depth 1, and we run at depth 2 for
margin. The proof took 77 s and its reachability run 63 s, with the
``list`` proof running beside them. The reachability run reaches, within 24
cycles from reset, the last split of a node pending on a full list in cycle
15, a clone on a full list in cycle 16, a split on a full list in cycle 17,
a stop after a full list in cycle 18, a new start after a full list in
cycle 19, a second split on a full list in cycle 20 and a split after a
clone on a full list in cycle 23. The list fills about six cycles earlier
than in the joined model, because the datapath answers at once. All times
here are from a machine shared with other work, two runs at a time, so they
are pessimistic.

Faults of ``dv/formal/faults.tsv`` act on the list manager, and
``dv/formal/faults.sh ID PROOF...`` runs the named proofs on a copy of the
RTL with one of them (``BUILD=build dv/formal/faults.sh F15 list_manager``).
F15 gives a sibling the same decision and F3 keeps seven survivors in the
split that fills the list. F16 acts only on a full list, where a slot freed
by a split takes itself as its source, so the clone copies a path that the
same split dropped. F3 changes only the count, which the ``list_manager``
proof cuts, so only the list proof finds it. F15 fails
``a_paths_distinct`` in the ``list`` proof and ``f_places`` in the
``list_manager`` proof at 16 cycles. F16 fails ``f_places`` in the
``list_manager`` proof at 20 cycles, which reach a split on a full list.
F15 and F16 replace the earlier rows F2 and F4, which planted the same two
faults in lines that are gone since the placement became one struct per
slot for the list and one for the lanes. F1, F3, F5, F6 and F7 are still
found.

Lanes of the list manager
~~~~~~~~~~~~~~~~~~~~~~~~~

The ``list_manager_lanes`` proof runs the list manager of the proof above
with two-path decoding free. Its environment
(``rwb_list_manager_lane_env.sv``) gives every start a free
``crc_lm_start_two_path``, ``crc_lm_start_lane_valid`` and
``crc_lm_start_lane_mask``, so one trace can run two-path and eight-path
decodes in any order, and it covers both list sizes. The rejection flag and
limit are free at eight paths (Early rejection, above). The datapath, the
position port and the other rules are those of the ``list_manager`` proof.
One assumption is added, the dispatcher's rule that a group fills its lanes
from lane 0: the lanes in use at two paths are lane 0 and the lanes after it
up to some lane (``a_lanes_prefix``). With no lane in use, a two-path decode
would reach its stop with no lane ended early, so the stop rules below need
this assumption.

The proof shares the preparation order, the properties and the aids of the
``list_manager`` proof, and adds ``rwb_list_manager_lane_props.sv`` (the
formal forms of the lane properties, under the labels of
``rwb_list_manager_chk``) and ``rwb_list_manager_lane_inv.sv`` (its proof
aids). The table below lists
what is proved in each lane at two paths. The three properties of the
``list_manager`` proof and the port forms of the clone rules hold as well,
at both list sizes.

.. list-table::
   :header-rows: 1

   * - Property
     - Rule
   * - ``a_lane_one_split``
     - no split follows the first split of a node at two paths
   * - ``a_lane_sources``
     - every placed child of a lane comes from a parent of the same lane
   * - ``a_lane_clone_sources``
     - a clone names sources of the same lane only
   * - ``a_lane_held_identity``
     - the slots of an ended or unused lane take identity clones with zero
       bits
   * - ``a_lane_grows``, ``a_lane_stays_full``
     - a split of a lane in use fills both its slots, and a full lane stays
       full until the next start
   * - ``a_lane_full_ranks``, ``a_lane_one_rank``
     - a full lane holds ranks 0 and 1, and a lane with one path rank 0
   * - ``a_lane_hold_stays``
     - ``lm_ld_lane_hold`` of a lane, once set, stays set until the next
       start
   * - ``a_lane_early_dead``
     - a lane marked early has ended and has no live RNTI
   * - ``a_lane_stop_all_ended``
     - at a stop, the early lanes are exactly the lanes in use
   * - ``a_lane_final_on_end``
     - the final list and the stop come in the cycle in which the last lane
       in use ends early
   * - ``a_lane_final_all_ended``
     - at the final list every lane is held
   * - ``a_eight_no_hold``, ``a_eight_one_offset``
     - an eight-path decode holds no lane and uses only offset and early
       flag 0

``f_final_idle`` of the shared aids gives one final list per start at both
list sizes.

Only the preparation outputs and the child metrics are cut. Unlike the
``list_manager`` proof, the stage 1 compares and the stage 2 ranks are kept,
because a lane fills and stays full only when the ranks of its children
follow one strict order. Node end is kept whole, because the stop and the
final list at two paths depend on its per-lane dead flags.

The aids of the shared file now allow two paths: one split per node, and
no path check on the slots of a held lane. They also hold a node's kind and
size to the program's rules while the node is in flight. Without that, the
induction step starts from an SPC node of size 1 at two paths, which the
datapath never sends. The aid that ties the ``list_manager`` proof to eight
paths moved to its environment. The lane aids are:

- lane 0 in use while busy, and at two paths the held lanes equal the
  unused lanes and the lanes ended early,
- the first slot of a lane in use active, an unused lane empty, and no live
  RNTI in a held lane,
- the whole-list dead flag of node end equal to the AND of its lane flags,
  and each lane flag equal to the lane's alive masks after an update,
- origins and stage 3 sources within the slot's own lane,
- in stage 2, the compares over each lane's valid children a strict total
  order, and the keep bit equal to the compare of the two siblings,
- in stage 3, both slots placed in every lane in use that has not ended,
  with ranks 0 and 1.

The set is inductive at depth 2. The proof took 163 s and its reachability
run 199 s, with a load average of about 21 on the machine's 8 cores from
other runs. On the same machine the ``list_manager`` proof took 130 s and
its reachability run 256 s. Within 24 cycles from reset the reachability
run reaches, in cycle 10, a clone with all four lanes full, in cycle 12 a
lane ended early while the decode runs on, a stop with lanes 0 and 1 ended
early and a final list at the last node with only lane 1 ended early, in
cycle 13 an eight-path start after a two-path decode with an early lane, in
cycle 17 a split of a full lane 3, a split while lane 0 is held and a split
on a full eight-path list, and in cycle 18 a stop on a full eight-path list.

Fault F5 picks the parent of a lane's extra child from the next lane
(``(LaneSlots * lane + 2) % Paths`` in place of ``LaneSlots * lane``), so the
free slot of a lane can take a survivor of another lane.
``BUILD=build dv/formal/faults.sh F5`` reports it found, because the
induction step fails on ``a_lane_grows``. The base case of a depth-2 proof
does not reach a split, so we also ran the fault copy's proof as a bounded
proof of 16 cycles, which fails ``a_lane_sources`` in cycle 7, at the first split of a decode
with all four lanes in use.

Early rejection
~~~~~~~~~~~~~~~

The five proofs that contain the list manager (``list``, ``list_lanes``,
``list_lanes_joined``, ``list_manager`` and ``list_manager_lanes``) take the
rejection verdict free. Their environments hook up the manager through one
include, ``rwb_list_manager_hookup.svh``, which also holds the formal start,
the two-cycle answer of the position port and the registers of the free
products. An environment that runs only one list size ties
``crc_lm_start_two_path`` (and at eight paths the lane inputs) to a
constant before the include. Each environment gives every start a free
``crc_lm_start_reject``, also at two paths, and the include loads free
32-bit values of ``S * BASE`` and ``S * SLOPE`` into registers at the
start, which drive ``crc_lm_start_reject_base`` and
``crc_lm_start_reject_slope``. They therefore change in the cycle after a
start and hold until the next start, as the CRC check drives them. Each
node's ``frozen_count`` is free in its leaf events, so the limit grows by
any amount at any node. The list manager keeps the test off at two paths by
itself, so two-path starts with the flag set are in every proof that runs
two paths, and ``a_reject_two_path_never`` holds for them. A rejection is
one more early end, and every other property of these proofs holds with it.

The formal forms are in ``rwb_list_reject_props.sv``, under the labels of
``rwb_list_manager_chk``, and every one of the five proofs has all of them.

.. list-table::
   :header-rows: 1

   * - Property
     - Rule
   * - ``a_reject_off``
     - a start with the flag low leaves the test off
   * - ``a_reject_asked``, ``a_reject_only_on``
     - a rejected decode was started with the flag, at eight paths
   * - ``a_reject_two_path_never``
     - a two-path decode is never rejected
   * - ``a_reject_limit_taken``
     - no node end comes in the cycle after a start, before the products
       are taken
   * - ``a_reject_limit_ready``
     - at a node end of a tested decode no growth of the limit is in
       flight
   * - ``a_reject_verdict``
     - at the final list of a decode started with the flag,
       ``lm_crc_final_rejected`` is set exactly when ``lm_crc_offset[0]``
       is over the limit
   * - ``a_reject_at_node_end``
     - a node end whose offset is over the limit gives the final list,
       rejected, two cycles after its clone
   * - ``a_reject_node_end_only``
     - a rejected final list comes two cycles after a clone
   * - ``a_reject_stops``
     - a rejected final list comes with the stop and
       ``lm_crc_final_early`` equal to 1, as an early end does
   * - ``a_reject_no_later_node``
     - after a rejected final list the manager is idle, with no clone and no
       stop, until the next start
   * - ``a_reject_held``
     - ``lm_crc_final_rejected`` holds while the manager is idle

Together they give the rule of the Decoder algorithm (Early rejection) as
the list manager sees it: a decode with the flag ends rejected at the first
node end whose offset is over the limit, and at no other time. The node end
is seen at the ports, as the clone command that follows it, and the offset
and limit are the port values, so a limit taken in the wrong cycle fails the
proof. The offset at the clone is the accumulated offset after the node's
last renormalization, since no split runs between a node end and the end
of the decode. The simulation forms read the manager's registered limit and
the offset at the node end instead. ``a_reject_asked``,
``a_reject_two_path_never``, ``a_reject_node_end_only`` and
``a_reject_no_later_node`` were added to the checker with the proofs.

The aid ``f_reject_off`` is gone. Its place in ``rwb_list_manager_inv.sv``
is taken by these aids:

- the test flag only at eight paths, and a registered verdict only with the
  flag,
- a verdict while busy only in the two cycles after a node end, and
  ``lm_crc_final_rejected`` only with the verdict, once the manager is idle,
- the taken ``S * SLOPE`` equal to the port value in an open decode from
  the second cycle after its start,
- no growth of the limit in flight inside a node, while a rejected decode
  stops, or in the cycle of its final list,
- an open decode that is no longer busy only in the cycle of its final
  list,
- outside a node, the registered verdict equal to the compare of the offset
  with bits 41:22 of the limit, which holds because the limit only grows.

``rwb_list_reject_props.sv`` adds four more: its copies of the start flags
equal to the manager's, a clone only while busy, the update in the cycle
after a clone, and the registered verdict set in the cycle after a clone
over the limit. With them ``list_lanes``, ``list_manager`` and
``list_manager_lanes`` stay inductive at depth 2.

The cover statement ``f_reject_end`` (a rejected final list) is in the
environments of ``list``, ``list_manager`` and ``list_manager_lanes``.
The reachability runs reach it in cycle 12 in ``list_manager`` and
``list_manager_lanes`` and in cycle 18 in ``list``, at the first node end
of a decode.

Rows F9 to F14 of ``dv/formal/faults.tsv`` each plant one rejection fault
in a copy of ``rwb_list_manager.sv``, and each row runs its proofs bounded
from reset at 16 cycles. ``dv/formal/faults.sh`` finds every one of them
with a trace. The table gives the first failures that the bounded runs
report. A run stops at its first failing cycle, so a property that fails
later in the same trace is not listed. For F9 we also ran ``list_lanes``
with the engine's ``--keep-going`` option, which goes on past failures.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Proofs
     - First failures
   * - F9
     - the flag dropped from the node-end test, so a two-path lane is
       tested against the limit with lane 0's offset
     - ``list_lanes``, ``list_manager_lanes``
     - ``f_reject_hit_on`` in both, and in the run past failures
       ``a_reject_two_path_never``, ``a_reject_asked`` and
       ``a_reject_only_on`` at the rejected final list
   * - F10
     - ``>=`` in place of ``>`` in the test
     - ``list_manager``
     - ``f_reject_offset``
   * - F11
     - a rejection no longer ends the decode, only the stop is sent
     - ``list_manager``
     - ``a_stop_is_early_end``, ``a_reject_at_node_end``,
       ``a_reject_no_later_node``, ``f_reject_hit_end``, ``f_rejected_hit``
   * - F12
     - the limit taken with the start, a cycle before the CRC check has it
     - ``list_manager``
     - ``f_reject_limit``
   * - F13
     - the test on at every start
     - ``list_manager``
     - ``a_reject_off``, ``f_asked_on``
   * - F14
     - no rejected flag when every path dies at the same node end
     - ``list_manager``
     - ``a_reject_verdict``, ``a_reject_at_node_end``

We ran each row with ``BUILD=build FORMAL_JOBS=1 bash dv/formal/faults.sh
ID``, one at a time. The runs took 32 to 140 s of CPU time each.

We ran each of the five proofs on commit 197c12e and with the rejection
free, with ``FORMAL_ONLY=NAME FORMAL_JOBS=1 make formal``, two or three
proofs at a time on the 8-core machine while other work kept its load
average at about 20 to 30. The CPU times below are user and system
time of the whole target, which then read and prepared the design once for
each of its two runs, and
the split into proof and reachability run is the process time that the
formal tool reports for each.

Four of the proofs cost about the same or a little less with the rejection
free, within the spread of runs on a loaded machine. The ``list`` proof
costs about 10% more, 14 s in its proof run and 26 s in its reachability
run, which now also reaches ``f_reject_end``.

.. list-table::
   :header-rows: 1

   * - Proof
     - CPU s before (proof, reachability)
     - CPU s with the rejection free (proof, reachability)
   * - ``list``
     - 398 (246, 150)
     - 438 (260, 176)
   * - ``list_lanes``
     - 156 (40, 114)
     - 144 (43, 99)
   * - ``list_lanes_joined``
     - 247 (178, 68)
     - 234 (160, 73)
   * - ``list_manager``
     - 161 (42, 117)
     - 154 (55, 98)
   * - ``list_manager_lanes``
     - 165 (64, 99)
     - 156 (62, 93)

We also tried other engines, and kept the ones in the table. Yices in place
of Bitwuzla in the ``list_manager`` proof had not finished its induction
step after 10 minutes, where Bitwuzla takes under a minute. Bitwuzla
in place of Yices in the ``list_manager`` reachability run took 45 s to
reach cycle 15 and did not reach cycle 16 in the next two minutes, where
Yices finishes the whole run in about 100 s. ABC's ``bmc3`` in place of
Bitwuzla in the ``list`` proof took 639 s to reach cycle 19 of 22. Yices
in place of Bitwuzla took 272 s of process time in the
``list_lanes_joined`` proof run, against 160 s, and had not finished the
induction step of ``list_root_lanes`` after 5 minutes, where Bitwuzla
finishes that proof run in 227 s. The
cover depth costs nothing past the last cover statement reached, because
the reachability run stops once every statement is reached.

Pointers by assume-guarantee
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The pointer rule is proved for traces of any length in a proof of its own,
``list_pointer``, on the list decoder without the list manager
(``rwb_list_pointer_env.sv``). The decoder keeps its node sequencer, so the
walk of the tree is the real one. The list manager's clone commands are free
inputs under the manager's contract below, and so are its stop, every start,
the start's code size and the node program entries under the sequencer
checker's rules. A clone can therefore name any one-hot sources at the end
of any information node, which includes every clone that a full list can
give, where a slot takes another path's pointers and the entry it held is
freed. A single proof covers N = 32 to 512, because each start takes a free
code size. Stages 6 to 8 of the larger codes sit in the banks and take two
to eight chunks a step, which N = 32 never reaches.

The step results are cut as in the ``list`` proof, and so are the partial
sums and decided bits (``beta_q``, ``decision_q``), which feed only the step
results. The pointer rule does not read any of them, nor the operand select
(``parent_select_e``). It reads the pointers, the one-hot parent pointers
taken on entry to execute, the clone sources and the step fields.

The proof proves ``a_pointer_current`` and ``a_pointer_held``, and
``a_clone_when_waiting``, ``a_node_after_clone`` and ``a_update_exclusive``
of ``rwb_list_decoder_chk``, which follow from the contract and the
decoder's own state. ``a_node_after_clone`` is the decoder's side of the
contract, because no node event reaches the manager while a node waits for
its placement. Together with ``f_wait_tracked``, which makes ``node_wait_q``
the manager's view of a waiting node, it can stand for an assumption on the
decoder's node events in a proof of the manager alone. The contract is assumed in the form that
``rwb_list_manager_chk`` checks on the manager's ports. It follows the
manager's view of a node, which waits for its clone from the event of its
last chunk, unless a start or stop in the cycle before that event has
already ended it in the datapath.

.. list-table::
   :header-rows: 1

   * - Assumption of ``list_pointer``
     - Rule
     - Discharged by
   * - ``a_clone_answers_node``
     - A clone comes only while an information node waits for it.
     - ``a_clone_answers_node`` of ``rwb_list_manager_chk``
   * - ``a_clone_onehot``
     - Every slot of a clone takes exactly one source.
     - ``a_clone_onehot`` of ``rwb_list_manager_chk``
   * - ``a_clone_idle_identity``
     - Between clones the command reads as the identity with zero bits.
     - ``a_clone_idle_identity`` of ``rwb_list_manager_chk``
   * - ``a_start_code_size``
     - A start gives N from 32 to 512.
     - ``a_start_code_size`` of ``rwb_node_sequencer_chk``
   * - ``a_node_answered``, ``a_node_in_code``, ``a_nodes_contiguous``,
       ``a_last_ends_code``
     - Construction answers every request a cycle later with the next node
       of a valid program.
     - the same labels of ``rwb_node_sequencer_chk``

The stop needs no assumption, because it only flushes the sequencer and
the datapath, so ``a_stop_is_early_end`` is not used. A start may come at
any time, even in mid-node, so ``f_start_idle`` of the ``list`` proof is not
needed either. The first three
rules were in ``rwb_list_decoder_chk`` before, stated against the decoder's
``node_wait_q``. They now sit in the manager's checker on its ports, and
their formal forms are in ``rwb_clone_contract_props.sv``, which the
``list`` proof asserts on the manager and ``list_pointer`` assumes. The
decoder's checker keeps ``a_clone_when_waiting`` on ``node_wait_q``, which
``list_pointer`` proves equal to the manager's view.

The proof aids are in ``rwb_list_pointer_env.sv``:

- Every stage is written for all eight slots at once, so the shadow bit of
  a stage is the same in every slot. No stage at or above the code's top
  stage is current, and every pointer whose bit is set names its shadow
  slot, also in the first cycle after a reset.
- The step in execute, the step in the read stage and the sequencer's open
  node have well-formed fields (stage below the top, root and leaf flags,
  chunk in range, node no larger than the stage). The queued nodes are
  aligned, follow one another without a gap up to the next node to be
  fetched, and carry the entry stage of their first position. The queue
  and the requests in flight hold at most four nodes.
- Each of those steps, and the first step of the next node while no node
  is open, finds every stage above its own current once the steps ahead of
  it have run. After the first chunk of a stage it also finds its own stage
  current with the shadows on the slots' own entries, and a later chunk of
  a leaf finds its own stage stale.
- The one-hot parent pointer taken on entry to execute equals each slot's
  pointer at the parent stage.
- ``node_wait_q`` equals the manager's view of a waiting node, and the step
  that waits, or that follows a RATE0 node, is the first chunk of its node.

The walk aids hold across a node end because a node that ends at stage k
leaves every stage above k current, and the next node enters at the
trailing zeros of its first position, which is at least k since nodes are
aligned to their size.

The set is inductive at depth 2. Depth 1 fails on ``f_read_current`` and
``f_walk_current``. We run at depth 3 for margin, with Bitwuzla, because
yices did not close the induction step of an earlier form of the set, at
N = 32 and depth 2, in ten minutes. The reachability run reaches within 18
cycles a clone that frees a slot, in execute with the first step of the
next node (``f_clone_frees_slot``, cycle 8), a second such clone (cycle 9),
two slots reading one parent entry after a clone (cycle 11), a
read from a banked stage after a clone (cycle 11) and a read in a later
chunk of a stage (cycle 12).

.. list-table::
   :header-rows: 1

   * - Proof
     - Proof run
     - Seconds
     - Reachability run
     - Seconds
   * - ``list_pointer``
     - PASS, k-induction depth 3
     - 86
     - PASS, depth 18
     - 58

The times are from one run of ``FORMAL_ONLY=list_pointer make formal`` on
one core, on a machine with a load average of about 20 from other work, so
they are pessimistic. About 40 s of each run went to reading the design. An
earlier run at a load average of 30 to 40 took 169 s and 83 s.

We checked the proof against a fault copy of the list decoder, row F1 of
``dv/formal/faults.tsv``, in which the last slot keeps its own pointers on a
clone. The manager fills free slots in slot order and the list grows 1, 2,
4 and 8, so slot 7 takes another slot's pointers only in a clone of a full
list, and the fault acts there alone. With it, ``list_pointer`` fails
induction on ``a_pointer_current`` at depth 3, and a bounded run of the same
model from reset fails ``a_pointer_current`` in cycle 9 (N = 64), in the
first clone that gives slot 7 another slot's pointers, while the first step
of the next node reads through them. The ``list`` proof passes with the
fault (``dv/formal/faults.sh F1 list``), because the first clone of a full
list comes in cycle 24, past its bound.

Pointers and root reads at two paths
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two more proofs take the list decoder of ``list_pointer`` into adaptive
decoding. Every start takes a free list size (``crc_ld_start_two_path``), a
free start lane and a free half, and the lane holds (``lm_ld_lane_hold``)
are free inputs under the manager's rules at two paths. The code size stays
free from 32 to 512, so the lanes used at two paths are any subset of the
``min(4, 512 / N)`` lanes (Decoder algorithm, Adaptive list escalation).
``list_pointer_lanes`` (``rwb_list_pointer_lanes_env.sv``) proves the
pointer and hold rules, and ``list_root_lanes``
(``rwb_list_pointer_lanes_root_env.sv``) proves where each slot reads its
root. The ``list_pointer`` row is unchanged.

.. list-table::
   :header-rows: 1

   * - Property
     - Rule
   * - ``a_pointer_current``, ``a_pointer_held``
     - The rules of ``list_pointer`` at both list sizes, for every slot that
       is not held. No pointer in use names a freed or overwritten entry.
   * - ``a_pointer_in_lane`` (new)
     - At two paths every pointer of slot s names slot 2g or 2g+1 of its
       own lane g = s/2.
   * - ``a_held_state``, ``a_held_no_bank_write``
     - From the cycle after a lane's hold rises until the next start, its
       slots keep their pointers, partial sums, decided bits, stage words
       in flops (stages 1 to 5) and their lane's root operands, and write no
       bank word.
   * - ``a_root_region`` (new)
     - A root step in execute gives every slot that is not held the words of
       its region, taken as the step entered execute: lane g = s/2 at two
       paths and the start lane at eight paths. The lower word is LLR
       ``region * N + 32c`` of the half onward for chunk c, the upper word
       lies N/2 further on, and at N = 32 each is one group of 16 values with
       zeros above. The region must also fit the half.

``list_pointer_lanes`` also proves ``a_clone_when_waiting``,
``a_node_after_clone`` and ``a_update_exclusive`` at both list sizes.

The manager's rules are assumed as ``rwb_list_manager_chk`` checks them on
its ports, beside the clone contract of ``list_pointer``:

.. list-table::
   :header-rows: 1

   * - Assumption
     - Rule
     - Discharged by
   * - ``a_hold_two_path``
     - An eight-path decode holds no lane.
     - ``a_eight_no_hold`` of ``rwb_list_manager_chk``, ``a_hold_two_path``
       of ``rwb_list_decoder_chk``
   * - ``a_lane_hold_stays``
     - A lane's hold stays set until the next start.
     - the same label of ``rwb_list_manager_chk``
   * - ``a_lane_clone_sources``
     - At two paths every slot takes its source within its own lane.
     - the same label of ``rwb_list_manager_chk``
   * - ``a_lane_held_identity``
     - A held lane's slots get identity clones with zero bits.
     - the same label of ``rwb_list_manager_chk``
   * - ``f_unused_lane_held`` (root proof only)
     - At two paths a lane g with (g + 1) N > 512 is held from the cycle
       after the start.
     - ``a_root_in_range`` of ``rwb_list_decoder_chk`` in simulation
   * - ``f_start_lane_fits`` (root proof only)
     - An eight-path start names a lane with (lane + 1) N <= 512.
     - ``a_root_in_range`` of ``rwb_list_decoder_chk`` in simulation

In both proofs the channel words (``channel_group``) are free in every
cycle, which stands for any writes by rate recovery. In
``list_pointer_lanes`` the step results, the operands taken through each
path's parent pointer (``source_lower_e``, ``source_upper_e``) and the new
partial sums (``beta_effective``) are cut as well. The partial sums, decided
bits, stage words and root operands therefore stay in the model with free
contents, so ``a_held_state`` speaks of every value they can hold. In
``list_root_lanes`` the step results, the operands taken through the
parent pointers, the partial sums and the decided bits are cut, because the
root read uses none of them.

A held slot writes no stage, so the formal form of the pointer rule in
``rwb_list_decoder_props.sv`` now keeps its bits per slot and leaves a held
slot's bits alone until the next start, as the simulation checker does with
its stamps. This is sound because at two paths a pointer names a slot of its
own lane, which is held with it, and an eight-path decode holds no lane.
``list_pointer`` passes with this form in 111.6 s and 64.0 s. The proof aids of ``list_pointer`` carry
over with the first running slot standing for all running slots, and say
nothing once every lane is held. The new aids state that the decoder's
list size and hold equal the copies made from the starts and the hold
input, that the hold is within the hold input and is zero at eight paths,
that an unused lane is held, that the root base word is ``lane * N / 32`` at
eight paths and 0 at two paths, and that a root step in execute already
holds its region's words while it waits.

``list_pointer_lanes`` is inductive at depth 3, the depth of
``list_pointer``, and ``list_root_lanes`` at depth 1. In one model, with
the root words next to the pointer rules, the proof passed at depth 3 but
took 949 s, so the two are separate proofs. The reachability runs reach, within 20 cycles,
a clone at two paths that gives slot 3 the pointers of slot 2 beside a held
lane (cycle 8), a clone at eight paths (cycle 8), steps of a held lane's
decode (cycle 9) and a read through the new pointer of slot 3 (cycle 11),
and, within 16 cycles, a root read of lane 3 at two paths, a root read of
a later region at eight paths and a root read beside a held lane (all cycle
7), and a later chunk of a root at two paths (cycle 8).

.. list-table::
   :header-rows: 1

   * - Proof
     - Proof run
     - Seconds
     - Reachability run
     - Seconds
   * - ``list_pointer_lanes``
     - PASS, k-induction depth 3
     - 166.5
     - PASS, depth 20
     - 91.1
   * - ``list_root_lanes``
     - PASS, k-induction depth 1
     - 477.2
     - PASS, depth 16
     - 110.2

The times are from one run of each with ``FORMAL_ONLY``, the two side by
side on one core each, on a machine with a load average of about 20 to 25
from other work. About a minute and a half of each run went to reading and
preparing the design, which is now done once for both runs.

Row F6 of ``dv/formal/faults.tsv`` makes a step at two paths point each
slot's stage at the same slot of the neighbouring lane (``slot ^ 2``) in
place of its own. It acts only at two paths, which ``list_pointer`` ties
off. With it, ``list_pointer_lanes`` fails induction at depth 3
on ``a_pointer_held``, ``a_pointer_in_lane`` and the aid
``f_pointers_held``. ``dv/formal/faults.sh F6`` runs the proof bounded at
10 cycles from reset, which fails ``a_pointer_held`` and
``a_pointer_in_lane`` in cycle 8 with a trace (144 s). There the first
step of a two-path decode at N = 512 writes its stage while only lane 3
runs, and slots 6 and 7 take pointers to slots 4 and 5. In the decode bench the same copy fails ``a_pointer_in_lane``,
``a_pointer_held`` and ``a_pointer_current``.

We also tried a copy of the list decoder in which lanes 1 to 3 read the
first root word for both chunks at N = 128. A bounded run of the
``list_root_lanes`` model from reset fails ``f_root_words`` in cycle 8, as
the second chunk enters execute, and the decode bench fails
``a_root_region``. This copy is not a row of the fault table.

Formal-only checks
------------------

- ``rwb_stream_order.sv`` also follows one entry through the skid buffer.
  ``rwb_skid_buffer_chk`` has no data order property, so this check has no
  twin in simulation.
- ``f_status_after_responses`` counts AW and B handshakes at the ports and
  requires none outstanding when the status AW is taken. The checker's
  ``a_status_after_records`` reads the writer's own ``open_bursts_q``, so
  this is the independent form of the rule.
- The pointer, level and writer invariants (``f_`` labels in
  ``rwb_fifo_inv.sv`` and ``rwb_result_writer_env.sv``) and the basis
  pipeline invariants (``rwb_osd_basis_props.sv``) are proof aids. They
  describe internal state and have no twin in the checkers.
- Cover statements show that the assumptions leave the traffic that matters
  reachable: a full queue with the followed entry at its tail, write and
  read responses, an interrupt, a halt, reset release and assertion, a
  finished job and a finished job of two record bursts. In the basis proof
  they reach a full basis of all four rows, back-to-back pivots, a first-pass
  column that takes no pivot before the basis is full, and a second-pass
  column after a full basis. The reachability
  runs search from reset to the depth given in ``run.sh``.

Not proved
----------

- The list properties of the manager are proved only to the bound of the
  ``list`` proof, which takes in the split that fills the list and the
  first cycle of a full list. The full list kept through later splits, node
  ends, stops and new starts is therefore checked in simulation alone, by
  the same properties in the two checkers. The cover run shows it
  reachable. The pointer rule holds for any length (``list_pointer``), but
  only as long as the manager keeps its clone contract, which the manager's
  checker tests in simulation and the ``list`` proof to its bound.
  ``a_renormalized``, ``a_alive_only_live``,
  ``a_rows_ahead`` and the end-of-decode properties of the list manager are
  not in the proof, because the cut metrics and verdicts make them free.
- Early rejection is proved in the list manager only, from the flag and
  limit at its ports (Early rejection, above). How the CRC check forms them
  (the guard on two paths and on a threshold of 0xFFFF, and the two-stage
  multiply), and the member results of a rejected decode, are checked in
  simulation by ``rwb_crc_check_chk`` and against the model by the decode
  bench. That a two-path lane is never rejected rests on the assumption
  ``a_reject_eight_path``, which only simulation checks.
- At two paths the lane invariants hold for traces of any length
  (``list_lanes``) under the datapath contract, which ``list_lanes_joined``
  checks against the list decoder to 23 cycles and simulation checks
  beyond.
- At two paths the root proof assumes that a lane beyond the half is held
  and that an eight-path start lane fits the half. These follow from the
  grouping of the scheduler and are checked in simulation only, by
  ``a_root_in_range``.
- The record proofs take the decode path's verdicts, escalation bits and
  rejection verdicts free, so they do not show that an escalation or a
  rejection is right. The decode bench and the top-level tests check both
  against the model.
- ``a_osdq_flags`` and ``a_dup_flags`` of ``rwb_record_update_chk`` (an OSD
  or duplicate rewrite keeps the record's ``two_path``, ``escalated`` and
  ``rejected`` flags) are not in the record path proofs, because the OSD
  queue's head entry, which carries the flags of an OSD record, is cut
  there. The proofs show that the queue's entry gets the flags of the
  decode's records (``a_osdq_member_flags``). Simulation checks the rest.
- ``a_recover_held`` of ``rwb_osd_queue_chk`` is not in the ``osd_queue``
  proof. Its elapsed count wraps after 2\ :sup:`32` cycles, while the
  queue's count saturates and withdraws the request, so the property fails
  for a job that runs that long, which no simulation reaches.
- One record per candidate is proved with the duplicate filter, OSD queue
  and result buffer for jobs of up to four candidates and two RNTIs only.
  At 48 candidates it is proved for the scheduler's own writes, with its
  neighbours free. The time from the last record to the status is bounded
  in counted cycles, so a neighbour that never answers is outside the
  bound, and no bound is proved on the list decoding before the last
  record.
- The OSD invariant is proved at four message rows and eight positions,
  and only in its weight-free form. The scores, the choice of the lowest
  one, the free CRC bits and the threshold are free in the ``osd`` proof.
  They are checked in simulation by ``a_codeword`` of ``rwb_osd_chk``,
  which re-encodes every winner through generator columns built from the
  table and checks every frozen position, the score and, for a pass, the
  CRC. So are the column unit's table conversion and the sort order, and
  the engine's request loop, which stops asking for columns when
  ``bas_osd_full`` rises or every rank has been asked.
- ``rwb_node_sequencer_chk`` and ``rwb_crc_check_chk`` give only
  assumptions of the list proofs (the node program rules and
  ``a_list_start_idle``). These two and the other 18 checkers are not
  proved and run in simulation only.
- Checks for unknown values have no meaning in a two-valued proof. The
  ``a_known`` properties, ``a_out_data_known`` and ``a_rdata_known`` have no
  formal form, and the unknown-value terms are left out of ``a_aw_fields``
  and ``a_w_fields``. Simulation runs all of them.
- The result writer proof leaves out ``a_out_data_order`` for its two FIFOs.
  The FIFO proof at depth 4 covers their shape.
- Reset recovery and removal timing, and the metastability that the reset
  synchronizer filters, are outside the model.
- The input-side properties of the soft gather's FIFO are assumed in the
  FIFO proofs and are not proved for that instance.

Results
-------

All 23 proofs and their reachability runs passed in both CI runs of
release 1.2's code, commit a673786, beside the other checks of ``make ci``
in a clean clone with nothing else on the machine (README, How CI uses the
cores). On eight cores the target took 686 s of wall time and 1,971 s of
CPU time, and restricted to two cores 2,192 s of wall time and 1,789 s of
CPU time. The table gives each proof's time in both runs: the reading and
preparation of its model, then its proof run and its reachability run on
that model. On two cores the bounded list proof
(523 s) and its reachability run (364 s) were the longest runs. In an
earlier CI run of commit 1a320e4, with model runs and other proof runs
loading the machine to a load average of 30 to 50, the bounded list proof
took 1,711 s and the two-path root proof 1,753 s.

.. list-table:: Proof times in the CI runs of commit a673786, seconds on eight cores / on two cores
   :header-rows: 1

   * - Proof
     - Proof run
     - Model
     - Proof
     - Reachability run
     - Reachability
   * - ``fifo_d2``
     - PASS
     - 0.2 / 0.1
     - 1.0 / 1.0
     - PASS, depth 8
     - 1.0 / 0.9
   * - ``fifo_d4``
     - PASS
     - 0.2 / 0.1
     - 3.1 / 2.6
     - PASS, depth 10
     - 0.9 / 0.9
   * - ``fifo_d5``
     - PASS
     - 0.1 / 0.1
     - 3.7 / 1.8
     - PASS, depth 12
     - 1.0 / 0.5
   * - ``skid_buffer``
     - PASS
     - 0.1 / 0.1
     - 0.8 / 0.9
     - PASS, depth 8
     - 0.5 / 0.7
   * - ``reset_sync``
     - PASS
     - 0.1 / 0.1
     - 0.7 / 0.6
     - PASS, depth 8
     - 0.8 / 0.7
   * - ``regs``
     - PASS
     - 0.7 / 0.5
     - 23.9 / 19.3
     - PASS, depth 10
     - 2.6 / 2.6
   * - ``result_writer``
     - PASS, k-induction depth 4
     - 0.3 / 0.8
     - 2.3 / 2.8
     - PASS, depth 24
     - 2.1 / 5.2
   * - ``osd_basis``
     - PASS, k-induction depth 3
     - 0.2 / 0.3
     - 20.6 / 39.8
     - PASS, depth 12
     - 0.9 / 1.4
   * - ``osd``
     - PASS, k-induction depth 3
     - 7.1 / 21.9
     - 12.3 / 34.5
     - PASS, depth 46
     - 178.9 / 215.4
   * - ``list``
     - PASS, 22 cycles
     - 71.3 / 93.8
     - 507.1 / 522.6
     - PASS, depth 27
     - 107.8 / 363.5
   * - ``list_lanes``
     - PASS, k-induction depth 2
     - 20.3 / 75.0
     - 69.4 / 97.2
     - PASS, depth 36
     - 335.0 / 324.6
   * - ``list_lanes_joined``
     - PASS, 23 cycles
     - 65.8 / 86.3
     - 426.7 / 272.1
     - PASS, depth 23
     - 39.0 / 67.1
   * - ``list_pointer``
     - PASS, k-induction depth 3
     - 23.2 / 53.7
     - 67.4 / 55.8
     - PASS, depth 18
     - 21.4 / 17.1
   * - ``list_pointer_lanes``
     - PASS, k-induction depth 3
     - 54.1 / 90.8
     - 149.7 / 118.6
     - PASS, depth 20
     - 18.0 / 18.9
   * - ``list_root_lanes``
     - PASS, k-induction depth 1
     - 87.4 / 104.9
     - 479.4 / 290.1
     - PASS, depth 16
     - 2.9 / 9.7
   * - ``list_manager``
     - PASS, k-induction depth 2
     - 51.8 / 45.8
     - 135.9 / 60.7
     - PASS, depth 24
     - 271.4 / 153.8
   * - ``list_manager_lanes``
     - PASS, k-induction depth 2
     - 72.8 / 52.4
     - 196.2 / 94.4
     - PASS, depth 24
     - 164.6 / 111.8
   * - ``budget_origin``
     - PASS, k-induction depth 2
     - 0.2 / 0.2
     - 5.9 / 5.3
     - PASS, depth 12
     - 1.9 / 1.8
   * - ``record_once``
     - PASS, k-induction depth 3
     - 7.0 / 5.8
     - 124.9 / 39.5
     - PASS, depth 40
     - 117.5 / 58.8
   * - ``record_path``
     - PASS, k-induction depth 3
     - 29.4 / 15.8
     - 154.3 / 63.7
     - PASS, depth 28
     - 192.3 / 163.2
   * - ``record_once_adaptive``
     - PASS, k-induction depth 3
     - 10.0 / 4.0
     - 66.6 / 55.0
     - PASS, depth 40
     - 72.1 / 103.9
   * - ``record_path_adaptive``
     - PASS, k-induction depth 3
     - 16.4 / 12.2
     - 77.8 / 56.9
     - PASS, depth 28
     - 125.7 / 118.6
   * - ``osd_queue``
     - PASS, k-induction depth 2
     - 1.0 / 0.7
     - 24.5 / 13.8
     - PASS, depth 12
     - 2.2 / 1.9

A bound of 23 cycles for the list proof gave no answer in eight minutes
(see List invariant).

Running the proofs
------------------

``FORMAL_ONLY`` takes a list of proof names, ``FORMAL_JOBS`` the number of
proofs run at once (the number of cores), and ``FORMAL_TIMEOUT`` the limit
in seconds for each run (3,000), after which the run is undecided. In a CI
run beside layout and model runs that loaded the machine to a load average
of 30 to 50, the bounded list proof took 1,711 s and the two-path root
proof 1,753 s, so the limit was raised from 1,800 s to leave room for a
loaded or slower machine. Each proof leaves ``model.ys``, ``model.il``,
its ``.sby`` file and the logs in its work folder, and a failed proof
leaves its trace in the engine folder there. An undecided result from a
k-induction proof (every proof whose engine field is ``smtbmc`` with a
depth) means that induction failed. Raising its depth in the table of
``run.sh`` searches further from reset for a real trace. A bounded proof
(``bmc`` and its depth in the engine field) that runs out of time is
undecided too, and fails the target.

The last field of a table line lists wires that become free values in the
proof. The script cuts them after ``proc`` and drops the logic that only
fed them before ``prep``, so the list proof never builds the LLR datapath
or the sort. The list proof reads the decoder in full first.

Each proof starts with one Yosys run (``model.ys`` in its work folder) that
reads the sources, applies the cuts, and runs ``prep`` and ``async2sync``.
It writes the prepared design to ``model.il``, and the ``.sby`` file of the
proof and of its reachability run only reads that file, so both runs see
the same netlist and the design is elaborated once. The report shows this
step as the proof's ``model`` line with its wall time. If the design does
not read, the ``model`` line and both runs are reported as ERROR. A run
that ends without a verdict is reported as ERROR as well, never as FAIL, so
``faults.sh`` does not count a fault copy that does not build as found.

We measured the saving with ``FORMAL_ONLY="list_manager record_path osd
fifo_d4" FORMAL_JOBS=1 make formal`` on commit 001bec1 and with the shared
model, one run each, side by side on one core each, on the 8-core machine
at a load average of about 15 to 20. The user and system time of the target
fell from 433 s to 393 s. The model step took 30.0 s of wall time for
``list_manager``, 15.9 s for ``record_path``, 6.6 s for ``osd`` and 0.1 s
for ``fifo_d4``, and is now paid once per proof. The prepared netlists that
the formal tool builds for each run (``design_prep.il``) are the same as
before, apart from the relative source paths in their attributes.
A whole ``make formal FORMAL_JOBS=3`` with the shared model then passed
every line in 888 s of wall time and 2,266 s of user and system time, of
which the 23 model steps took 298 s.

A reachability run stops as soon as every cover statement is reached, so
it seldom runs to its depth. It does write a trace for each cover it
reaches, and in the runs above the VCD files took 14 s of the
``list_manager`` run, 18 s of the ``osd`` run and 33 s of the
``record_path`` run. In the whole ``make formal`` they took 200 s of wall
time over all reachability runs. Leaving them out would save that time, but would
leave only the witness files, which must be replayed to be read, so we
keep them.

A fault copy checks that a proof can fail. ``dv/formal/faults.sh ID``
copies ``rtl/`` to ``$(BUILD)/formal-faults/ID``, replaces the one line
that row ID of ``dv/formal/faults.tsv`` gives (the old text must occur
exactly once), and runs the row's proof on the copy through ``run.sh``,
whose ``FORMAL_RTL`` names the design folder. The script passes only when a
proof task fails with a trace. An induction step that no longer closes is
reported, but it does not count as found, because it shows no reachable
failure. Where the row's proof is an induction, the row's ``bound`` column
can ask for a bounded run from reset at that depth instead
(``FORMAL_BOUND``), to get a trace. The bound then applies to every proof
of the row. Further arguments name other proofs to run on the same copy. A
fault run has no reachability runs.

The table holds 15 rows. Each row was found with a trace by the proof given
below when ``faults.sh`` ran it, in the runs of the whole table for this
release (README, Measured results). The sections above give each fault in
full. Rows F2 and F4 left the table when their lines were rewritten, and F15
and F16 plant the same faults. There are no rows F17 to F19.

.. list-table::
   :header-rows: 1

   * - Row
     - Proofs, bound
     - Fault
     - Found by
   * - F1
     - ``list_pointer``, 12
     - the last slot keeps its own pointers in a clone
     - ``a_pointer_current`` in cycle 9
   * - F3
     - ``list``, its own 22
     - seven survivors in the split that fills the list
     - ``a_list_grows`` in cycle 19
   * - F5
     - ``list_manager_lanes``, 16
     - a lane's extra child taken from the next lane
     - ``a_lane_sources`` in cycle 7
   * - F6
     - ``list_pointer_lanes``, 10
     - at two paths a step points each slot's stage at slot ``s ^ 2``
     - ``a_pointer_held`` and ``a_pointer_in_lane`` in cycle 8
   * - F7
     - ``list_lanes`` and ``list_lanes_joined``, their own engines
     - one survivor in a lane in place of two
     - ``a_lane_grows`` of ``list_lanes_joined`` in cycle 13.
       ``list_lanes`` fails only its induction step, which does not count
   * - F8
     - ``record_once_adaptive``, 28
     - escalated lanes kept among the lanes to query
     - a trace of the bounded run, whose failing property is not recorded.
       The induction step fails on ``f_final_lanes`` and ``f_lanes_apart``
   * - F9
     - ``list_lanes`` and ``list_manager_lanes``, 16
     - the flag dropped from the node-end test
     - ``f_reject_hit_on`` in both
   * - F10
     - ``list_manager``, 16
     - ``>=`` in place of ``>`` in the node-end test
     - ``f_reject_offset``
   * - F11
     - ``list_manager``, 16
     - a rejection sends the stop but does not end the decode
     - ``a_stop_is_early_end``, ``a_reject_at_node_end`` and others
   * - F12
     - ``list_manager``, 16
     - the limit taken with the start
     - ``f_reject_limit``
   * - F13
     - ``list_manager``, 16
     - the test on at every start
     - ``a_reject_off`` and ``f_asked_on``
   * - F14
     - ``list_manager``, 16
     - no rejected flag when every path dies at the rejecting node end
     - ``a_reject_verdict`` and ``a_reject_at_node_end``
   * - F15
     - ``list`` and ``list_manager``, 16
     - a sibling placed with the same decision
     - ``a_paths_distinct`` of ``list`` in cycle 15, ``f_places`` of
       ``list_manager``
   * - F16
     - ``list_manager``, 20
     - on a full list a freed slot takes itself as its source
     - ``f_places``
   * - F20
     - ``record_once``, 24
     - a rejected member result written as a PASS
     - ``a_record_rejected``
   * - F21
     - ``osd_queue``, 14
     - the fit no longer compared after the admission
     - ``f_fits`` and ``f_fits_count`` at step 8

A new property goes into the unit's checker as SVA and into
``dv/formal/NAME_props.sv`` under the same label. A new proof is one line of
the table in ``run.sh``.

One record per candidate
------------------------

The scheduler writes one record for every candidate of an accepted job
before it reports the job done. We prove this rule on ``rwb_scheduler``
(``rwb_sched_dispatch``, and ``rwb_sched_collect`` with its
``rwb_budget_origin``) at full size, with ``MaxCand`` 48 from the package,
so a job may hold 0 to 48 candidates. No parameter is reduced.

The checker ``rwb_record_once_chk`` keeps a 2-bit count of record writes
for every candidate index, which saturates at 3 and is cleared when a job is
accepted. The formal twin (``rwb_record_once_props.sv``, bound by
``rwb_record_once_bind.sv``) keeps the same counts under the same labels.

.. list-table::
   :header-rows: 1

   * - Property
     - Rule
   * - ``a_record_once``
     - A record write goes to an index whose count is 0.
   * - ``a_record_in_job``
     - A record write goes to an index below the job's ``num_cand``.
   * - ``a_record_before_status``
     - With ``sched_eng_done_valid``, no write is in the same cycle and
       exactly the indices below ``num_cand`` have a count of 1.

Together these give one write per candidate between the accept and the
status. The rule covers the scheduler's own write port. The OSD queue's
rewrite of a FAIL record and the duplicate filter's marking change a record
that already exists. The ``record_path`` proof below adds the units that make
those updates.

Scheduler alone
~~~~~~~~~~~~~~~

The duplicate filter, OSD queue and result buffer are left out. Every input
from them and from the job engine, construction, gather, rate recovery and
the decode path is free, apart from the handshake contracts below. This
covers any behaviour of those units that keeps the contracts, which is a
stronger result than a proof with the units in place. In particular these
are free in every cycle:

- ``eng_sched_abort``, the job's ``aborted`` flag and every other job field,
- the candidate entries (check codes, CCE ranges, DCI sizes, RNTI masks),
- every ready, the decode results (pass or fail, and their fields),
- ``osdq_sched_idle``, the OSD recovery requests and the duplicate filter's
  done.

.. list-table::
   :header-rows: 1

   * - Assumption
     - Reason
   * - ``f_job_size``
     - ``num_cand`` is at most ``MaxCand``, because the descriptor checks
       refuse a larger table.
   * - ``a_cand_response_timing``
     - The engine returns a candidate entry only in the cycle after a
       request.
   * - ``a_cc_open``, ``a_rr_open``, ``a_decode_done_expected``,
       ``a_result_expected``
     - Construction, rate recovery and the decode path answer only work
       they have taken.
   * - ``f_cc_slot``
     - Construction reports done for the slot it was asked to build. This
       one is not in the checker.

Each trace starts with one reset cycle, and ``rst_n`` is free after it, so
a reset in mid-job is part of the proof.

Induction of the scheduler proof
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Bounded search does not reach far enough, because a job needs about 35
cycles to reach its status with one candidate. We prove the rule by
k-induction with 55 proof aids (``f_`` labels in the props file), which tie
the counts to the scheduler's own state. Seven of them came with early
rejection and are described there (Early rejection, below). The others
state that:

- The done bit of a candidate equals its count, plus the write in the
  output register.
- Candidates are loaded in order, and the load count, the returned entries
  and the outstanding requests never add up to more than ``num_cand``.
- Outside the run state no member query, decode start, pair pick, leader
  pick or construction is outstanding. In the filter and done states every
  candidate of the job has its done bit.
- In the load and run states every candidate without a record sits in
  exactly one place: pending a pair, in a slot, in a recovering or ready
  half, in the active decode, or in the member query. None of these has a
  done bit.
- A recovering or ready half holds at least one member, so a decode never
  starts empty, and only one decode of a slot carries its last flag.
- A slot is built only while it is taken, and a freed slot has no members
  left.
- The abort sweep picks one candidate of the job without a done bit.

The set is inductive at depth 2, and depth 1 fails on ``f_pair_slot``. We
run at depth 3 to leave a margin for small RTL changes, and the base case
then covers the first three cycles from reset.

We checked the proof against two one-line faults in a copy of the
collect side. A sweep that ignores the done bits fails induction on
``f_sweep_pick``, and a run state that ends the job without waiting for
every record fails on ``f_all_done`` and ``f_quiet_dispatch``. With the
proof aids turned into cover statements and jobs of up to two candidates, a
bounded run from reset also finds each fault through the checker
properties alone:

- The sweep fault fails ``a_record_once`` at step 10. A job of one invalid
  candidate is aborted during the load, the load writes its INVALID record,
  and the sweep writes an ABORTED record for the same index.
- The exit fault fails ``a_record_before_status`` at step 9. A job of one
  decodable candidate leaves the run state before its pair is picked and
  reports done with no record written.

In the simulator, ``abort_decoding`` with seed 1 fails ``a_record_once``
(and the scheduler checker's ``a_write_once``) with the sweep fault.

The cover run reaches, within 40 cycles from reset, the status of a job of
three candidates, a sweep write in such a job and a member record write in
the run state.

Record path
~~~~~~~~~~~

The ``record_path`` proof joins ``rwb_scheduler``, ``rwb_dup_filter``,
``rwb_osd_queue`` and ``rwb_result_buffer`` in ``rwb_record_env.sv``, wired
as in ``rwb_pdcch_top``. The job engine, gather, construction, rate recovery,
the decode path, the OSD engine and the result writer's read port are free
inputs. The widths stay those of the package (48 candidates, eight RNTIs),
and no RTL parameter was added. Instead the assumptions below limit a job to
four candidates and two RNTIs. Abort, OSD admission and duplicate removal are
free, and so is ``rst_n`` after the first cycle.

The scheduler-alone properties and proof aids (``rwb_record_once_props.sv``)
are proved again in this setting. ``rwb_record_update_chk`` adds the record
updates and two bounds. It is bound to ``rwb_pdcch_top`` in simulation, and
its formal twin is ``rwb_record_update_props.sv``, bound by
``rwb_record_update_bind.sv``.

.. list-table::
   :header-rows: 1

   * - Property
     - Rule
   * - ``a_record_half``
     - A scheduler record write falls between the accept and the status and
       goes to the job's half.
   * - ``a_update_in_job``, ``a_dup_update_in_job``
     - A record rewrite by the OSD queue or the duplicate filter that the
       result buffer takes falls between the accept and the status, goes to
       the job's half, to an index below ``num_cand``, and to a record the
       scheduler has already written.
   * - ``a_status_bound``
     - The status follows the duplicate filter's start within
       4 + n(5n - 1) cycles for a job of n candidates.
   * - ``a_tail_bound``
     - Once every candidate has its record and no record write is in
       flight, the status follows within 5n² + 21n + 8 counted cycles.

With ``a_record_once`` and ``a_record_before_status`` this gives exactly one
record per candidate in the job's half before the status. Any later change
to a record rewrites one that exists, so the record count in the half stays
at ``num_cand``.

Bounds
^^^^^^

The filter bound needs no assumption, because nothing outside the record
path can hold the filter. The scheduler writes nothing and the OSD queue is
idle once the filter runs, so each of its buffer requests is taken at once.
A row takes four cycles and each beater it reads five more, and a row has at
most n - 1 beaters. The filter and the hand-back take four cycles more. For
four candidates the bound is 80 cycles.

The second bound starts in the cycle after the last record write of the job.
This is when every decode outcome has been delivered, or the load or the
abort sweep has written the rest. A cycle does not count while the job waits
on a neighbour:

- a gather or rate recovery request is valid and not ready,
- an OSD recovery has been taken and its rate recovery done has not come,
- an OSD start is valid and not ready,
- an OSD attempt runs (start taken, no done and no flush yet) and the job
  is not aborted.

The bound of 5n² + 21n + 8 counted cycles (172 for four candidates) allows
14 cycles for each queued decode, 8 for each waiting member, two for the run
state, one for each of the two requests that an OSD recovery opens, and the
filter bound. If every neighbour
answers within L cycles, the job therefore leaves the scheduler within that
bound plus 5L for each OSD attempt (gather and recovery taken, recovery
done, start taken and attempt done), and a job has at most n attempts.

The bounds are proved with a potential function. ``f_filter_left`` and
``f_tail_left`` require that the cycles counted so far plus the most cycles
left from the present state stay within the bound, and every counted cycle
lowers the cycles left.

Assumptions and cuts
^^^^^^^^^^^^^^^^^^^^

The assumptions of the scheduler-alone proof hold here too, for the units
that stay free. The record path adds these:

.. list-table::
   :header-rows: 1

   * - Assumption
     - Reason
   * - ``f_job_size`` with ``CANDS`` 4
     - A job holds at most four candidates.
   * - ``f_job_rntis``, ``f_cand_rntis``, ``f_result_rnti``,
       ``f_osd_rnti_index``
     - Only RNTIs 0 and 1 appear in the job's OSD mask, the candidate
       masks and the RNTI index of every list and OSD result.
   * - ``f_osd_start_idle``
     - The OSD engine takes a start only when it is idle (Microarchitecture,
       OSD engine).
   * - ``f_osd_done_expected``, ``f_osd_rnti_expected``
     - The engine gives its RNTI results and its done only for the attempt
       it took, until the done or a flush.

Four groups of wires are cut to free values. No property reads data, so
each cut only adds behaviour:

- ``u_result_buffer.half_read_data``, so every record read by the
  duplicate filter or the OSD queue is free and the two memories drop out.
  The macro is replaced by ``rwb_record_macro_stub.sv``, whose output the
  cut covers.
- ``u_dup_filter.g_key*.record``, the record a key is taken from. Whether a
  written record is a PASS for the filter, and all its key fields, are then
  free, which is the free duplicate removal. The key still changes only on
  a write, so a row never beats itself.
- ``u_osd_queue.fits_q``, so every attempt may be admitted or refused, and
  an admitted one may be withdrawn in any cycle before its re-fetch is
  granted.
- ``u_osd_queue.head_q``, the decode at the head of the queue. Its leader
  picks the members of a walk, which may then be any subset of the waiting
  members, and its other fields only feed the OSD engine and the recovery
  request.

Proof aids
^^^^^^^^^^

The record path adds 58 aids to the 55 of the scheduler:

- A copy of the job (open, parity, size, written records) that equals the
  scheduler's.
- The duplicate filter runs only in the scheduler's filter state, with no
  record write in flight. Its pass bits are a subset of the written records
  and are clear outside the job. Its rows, its row and its beaters are pass
  bits of the job, and the row is not among its beaters.
- The OSD queue is idle with an empty FIFO outside the run and sweep
  states. Its pending and waiting members are written records, and the
  member in its walk is one-hot and waiting. A buffer request is valid only
  in the read and write states and names that member.
- The FIFO keeps the pointer and level invariants of ``rwb_fifo_inv.sv``,
  and its level plus the pops of the job equals the pushes of the job, which
  are never more than the written records.
- The OSD recovery handshake, the attempt and the flush follow the queue's
  states, and after the last record no list work is left in the scheduler.

The set is inductive at depth 3. Without the aid that keeps the walk's
member out of the pending set, induction fails on ``f_pending_wait``.

We checked the proof against three one-line faults in copies of the units.
A filter that does not drop a beater after a payload mismatch fails
induction on ``f_filter_left``, an OSD update to the wrong index fails on
``f_osdq_request_row``, and a filter that never drops a row fails
``a_status_bound``. With the aids turned into cover statements, a bounded
run from reset finds the last fault at step 17. A job of one candidate,
aborted in the load, reaches the filter with one row, which the filter then
picks again and again.

The cover run reaches, within 28 cycles from reset, a reset in mid-job, the
status of an aborted job, the status of a job of four candidates, a
duplicate removed, an OSD attempt refused, and an OSD attempt admitted after
the job's last record, with the scheduler covers of the proof above. Because
the key records are cut, the two records of that duplicate need not come
from passing decodes.

Run time
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Proof
     - Proof run
     - Seconds
     - Reachability run
     - Seconds
   * - ``record_once``
     - PASS, k-induction depth 3
     - 151
     - PASS, depth 40
     - 43
   * - ``record_path``
     - PASS, k-induction depth 3
     - 121
     - PASS, depth 28
     - 230

The times are from one run of ``FORMAL_ONLY="record_once record_path" make
formal`` with both proofs at once, which took 352 s in all, on a machine
with a load average of about 15 from other work. The record path's two runs
took 351 s together, which is over the five minutes we aim for by about a
minute. Each record path run then spent about 45 s reading and preparing
the design, which is now done once for both runs, and its reachability run spends most of its time on the OSD
covers at steps 25 and 26.

Adaptive jobs
~~~~~~~~~~~~~

The ``record_once_adaptive`` and ``record_path_adaptive`` proofs repeat
``record_once`` and ``record_path`` with the job's ``adaptive`` bit free.
The units, sizes, cut wires and other assumptions are those of the two
proofs above, which still tie the bit to 0 with ``f_job_release``. Both bind
``rwb_record_once_props`` with ``ADAPTIVE`` set, through
``rwb_record_adaptive_bind.sv`` and ``rwb_record_adaptive_env_bind.sv``.

The decode path's done and its escalation verdicts are free. The only
assumption added is the decode path's contract ``a_escalate_used``: a done
escalates only lanes that its two-path decode was started with, and an
eight-path done escalates none. Pass or fail, metrics and thresholds are
free, so every pattern of escalations is covered, a group in which every
lane escalates included.

.. list-table::
   :header-rows: 1

   * - Property
     - Rule
   * - ``a_record_final``
     - A PASS or FAIL record goes to a candidate whose final decode has
       ended. It carries ``two_path`` when that decode was a two-path
       decode and ``escalated`` when it was the eight-path decode of an
       adaptive job.
   * - ``a_flags_list_only``
     - Any other record carries neither flag.
   * - ``a_escalation_members``
     - An escalation starts with exactly the members that its lane held at
       the two-path start.
   * - ``a_escalation_order``, ``a_escalation_only_escalated``
     - The escalations of a two-path decode start lowest lane first, from
       its half and slot, before any other decode. An adaptive job starts
       no other eight-path decode.
   * - ``a_member_lane``
     - After a two-path decode only lanes that did not escalate are
       queried.
   * - ``a_done_escalations``
     - The status counts one escalation for every eight-path done of an
       adaptive job.

``a_record_once``, ``a_record_in_job`` and ``a_record_before_status`` are
proved in both proofs as before, and ``record_path_adaptive`` also proves
the five properties of ``rwb_record_update_chk`` with the same bounds. The
time after the last record is unchanged, because every escalation of a
candidate ends before its record is written. The twins of
``a_record_final`` and ``a_escalation_members`` are in
``rwb_record_once_chk``, which reads two nets of the scheduler for them
(``dispatch_collect_decode.members`` and
``dispatch_collect_lane_members``). The others, and ``a_escalate_used`` as
an assertion on the decode path, are in ``rwb_scheduler_chk``.

The checker follows each decode from its start. At a two-path start it
takes the members of every used lane, and at an eight-path start the
members of the decode. At the done of a two-path decode the members of the
lanes that did not escalate become final, marked as two-path. At the done
of an eight-path decode its members become final without the mark. The
members of an escalated lane therefore become final only when their
eight-path decode ends, so a record written from the lane's two-path result
fails ``a_record_final``.

Proof aids
^^^^^^^^^^

Seven aids of the scheduler proof describe the idle adaptive state or a
decode of one lane (``f_adaptive_idle``, ``f_half_release``,
``f_half_pending``, ``f_start_ready``, ``f_decode_busy``,
``f_active_last`` and ``f_dispatch_free``), and ``f_result_kind`` says
that every decode runs at eight paths. These eight are left out, and
39 aids take their place. ``f_result_kind_copy`` makes the formal copy of
the running decode's kind equal the scheduler's, and the others state
that:

- The used lanes of a half are lanes 0 upwards, each holds at least one
  member, no two share one, and together they hold the half's members. A
  filling group's half is recovering, or ready once the job is aborted, and
  uses the lanes below the dispatch lane.
- The collect side's lane copies agree with the dispatch half and with the
  checker for every lane still to query or to escalate. In the load and run
  states each candidate of such a lane is in that lane alone and in no other
  place, and has no record.
- The escalations pending in dispatch, with one being started, are the
  collect side's escalated lanes, unless an abort has cancelled them. A half
  in the decode state is the decoding half, and it is running a decode or
  has escalations left.
- Candidates that wait for a decode, and the members of a running decode,
  are not final. After the done the members still to query are final, with
  the kind of their decode, and the query lane is one that did not escalate.
- The slot of a pair's last decode stays taken while any lane of its group
  is still to query or to escalate. An abort that cancels escalations frees
  the slot at once, while the kept lanes may still be queried, and no pair
  picked before the abort takes that slot.

The set of ``record_once_adaptive`` is inductive at depth 2, and with a
weaker slot aid depth 2 fails on ``f_last_once``. Both proofs
run at depth 3 with Bitwuzla, as the release proofs do with Yices. With
Yices the induction step of an earlier and smaller set of
``record_once_adaptive`` gave no answer in ten minutes, and Bitwuzla closed
that set in two.

Fault F8 of ``dv/formal/faults.tsv`` keeps the escalated lanes among the
lanes to query after the two-path done, so their two-path results are
written as records. On a copy with F8 the induction of
``record_once_adaptive`` fails on ``f_final_lanes`` and ``f_lanes_apart``,
and ``dv/formal/faults.sh F8`` runs that proof bounded at 28 cycles from
reset, which gives a trace.
In the simulator the same copy fails ``a_record_final`` and
``a_member_lane`` in ``adaptive_lane_mix`` with seed 1, where the
escalation then writes a second record (``a_record_once``), and in
``adaptive_abort`` with seed 3, where the abort cancels the escalation and
only ``a_record_final`` and ``a_member_lane`` see the fault.

The reachability run of ``record_once_adaptive`` reaches a two-path record
(``c_two_path_record``) at step 23, an escalated record
(``c_escalated_record``) at step 24 and the status of a job with an
escalation (``c_status_escalations``) at step 26, with the covers of the
release proof. The record path reaches the first two within its depth of
28, but its filter takes the status of such a job further, so that proof
leaves ``c_status_escalations`` out (``STATUS_COVER``).

.. list-table::
   :header-rows: 1

   * - Proof
     - Proof run
     - Seconds
     - Reachability run
     - Seconds
   * - ``record_once_adaptive``
     - PASS, k-induction depth 3
     - 61
     - PASS, depth 40
     - 100
   * - ``record_path_adaptive``
     - PASS, k-induction depth 3
     - 95
     - PASS, depth 28
     - 280

The times are from one run of ``FORMAL_ONLY="record_once_adaptive
record_path_adaptive"`` of ``dv/formal/run.sh`` with both proofs at once,
which took 377 s in all, on a machine with a load average of about 20 from
other work.

Early rejection
~~~~~~~~~~~~~~~

All four record proofs take the job's ``early_reject`` bit and the
``rejected`` bit of every member result free. The only assumptions added
are the decode path's contract as the scheduler checker states it:

.. list-table::
   :header-rows: 1

   * - Assumption
     - Reason
   * - ``a_result_rejected``
     - A rejected member result is a FAIL, from an eight-path decode
       (escalations included) of a job with ``early_reject``.
   * - ``a_result_rejected_all``
     - Every member result of one decode carries the same verdict, because
       the decode ends once for all its members.

Pass or fail, payloads and metrics stay free, so every mix of rejected,
failed and passed decodes is covered, merged decodes and escalations
included. The properties come from ``rwb_scheduler_chk`` and
``rwb_record_once_chk``:

.. list-table::
   :header-rows: 1

   * - Property
     - Rule
   * - ``a_record_rejected``
     - A record with ``rejected`` follows a rejected member result, is a
       FAIL and is not ``two_path``.
   * - ``a_record_rejected_kept``
     - The record written from a rejected member result carries
       ``rejected``.
   * - ``a_record_rejected_off``
     - A job without ``early_reject`` writes no record with ``rejected``.
   * - ``a_record_rejected_final``
     - A record with ``rejected`` is a PASS or FAIL record of a candidate
       whose final decode, an eight-path one, has ended (adaptive proofs
       only, where the final decodes are followed).
   * - ``a_flags_list_only``
     - ABORTED, INVALID and UNDERRUN records carry none of the three flags
       (adaptive proofs only).
   * - ``a_osdq_member_flags``
     - The OSD queue's member entry goes with the record write of the same
       index and carries the record's ``rejected``, ``escalated`` and
       ``two_path`` flags.
   * - ``a_done_rejections``, ``a_done_rejections_off``
     - The status counts one rejection for every decode whose first member
       result was rejected, and none in a job without the bit.

The checker counts a rejection at the first member result of a decode, and
the collect side at the last, so the count aid ``f_rejection_count`` adds
the one decode whose members are still being queried. Six further aids tie
the job bit, the decode kind and the verdict history to the collect side.
The formal copy of the verdict history, like the checker's, is cleared at
each job accept and decode start. All four proofs still close at depth 3.

The cover runs of all four proofs reach a rejected record
(``c_rejected_record``) at step 21 and a second member result of a
rejected decode (``c_rejected_merged``) at step 25, and the adaptive runs a
record that is both escalated and rejected (``c_rejected_escalation``) at
step 24. No cover of the four runs lies beyond step 26.

Fault F20 of ``dv/formal/faults.tsv`` writes a rejected member result as a
PASS. Run bounded from reset at 24 cycles, ``record_once`` fails
``a_record_rejected`` with a trace (``bash dv/formal/faults.sh F20``, 183 s).

.. list-table::
   :header-rows: 1

   * - Proof
     - Proof run
     - Seconds
     - Reachability run
     - Seconds
   * - ``record_once``
     - PASS, k-induction depth 3
     - 57
     - PASS, depth 40
     - 74
   * - ``record_path``
     - PASS, k-induction depth 3
     - 86
     - PASS, depth 28
     - 287
   * - ``record_once_adaptive``
     - PASS, k-induction depth 3
     - 76
     - PASS, depth 40
     - 123
   * - ``record_path_adaptive``
     - PASS, k-induction depth 3
     - 113
     - PASS, depth 28
     - 323
   * - ``osd_queue``
     - PASS, k-induction depth 2
     - 22
     - PASS, depth 12
     - 3

The times are wall seconds from three runs of ``make formal`` with
``FORMAL_JOBS=1`` side by side, with ``FORMAL_ONLY`` set to
``"osd_queue record_once"``, ``record_path`` and ``"record_once_adaptive
record_path_adaptive"``, on a machine loaded by other work. The three runs
took 88 s, 223 s and 372 s of CPU time (user and system).

Re-fetch within the budget
--------------------------

The ``osd_queue`` proof takes ``rwb_osd_queue`` and its FIFO alone, with
the cycle counter, the job, the members and every answer from the
scheduler, the OSD engine and the result buffer free. It proves
``a_refetch_fits``: no re-fetch is granted unless the elapsed count of that
cycle plus the attempt's cost, 256 + 2N + R(N + 64) + 512, fits the budget
(Decoder algorithm, OSD, Budget). The checker's count is the counter minus the
origin taken at the hand-off, and its cost is taken from the head entry,
so the property does not read the queue's own count, lag or charge.

Three groups of wires are cut: the FIFO's output data, so that the head of
every attempt is free apart from its N, the member walk (pending, waiting,
masks and leaders), and the OSD results. The last two only decide how the
members are written back.

.. list-table::
   :header-rows: 1

   * - Assumption
     - Reason
   * - ``f_counter_step``
     - The engine's counter steps by one every cycle.
   * - ``f_job_held``, ``f_job_idle``
     - The scheduler's job registers hold from the hand-off to the next
       job, which it hands over only to an idle queue.
   * - ``f_origin_recent``
     - The origin lies less than 2\ :sup:`30` cycles before the hand-off,
       as in ``budget_origin``.
   * - ``f_member_in_job``, ``f_queue_room``
     - Members follow the hand-off, and a job queues at most one decode per
       candidate, so the queue never overflows (the checker's
       ``a_queue_room``).
   * - ``f_head_size``
     - N of a queued decode is at most 512.

The aids tie the queue's count to the counter and the hand-off (with the
saturated count as the other case), its lag and charge to the origin and
the head's cost, and the registered fit to the count of the next cycle. The
set is inductive at depth 1, and we run at depth 2 (15 s with its cover
run of 2 s, ``FORMAL_ONLY=osd_queue make formal``). The aids
``f_count_origin`` and ``f_fits_count`` restate the count and the fit in
the checker's order of terms. Earlier sets without them gave no answer to
the induction step in 150 s with Yices or 200 s with Bitwuzla, while the
step without ``a_refetch_fits`` closed in 4 s.

Fault F21 stops the compare after the admission, so a request keeps the fit
of its admission however long it waits. A bounded run of 14 cycles fails
with a trace at step 8, on ``f_fits`` and ``f_fits_count``, the aids that
tie the registered fit to the count. With the aids turned into cover
statements, the bounded run had not decided step 8 after two minutes, so
``a_refetch_fits`` itself has not been seen to fail on this fault in a
proof. In the simulator, the ``osd_queue`` unit bench with seed 1 fails
``a_refetch_fits`` ten times on the same copy. The cover run reaches a
granted re-fetch (``c_refetch``) at step 7 and a withdrawn request
(``c_refetch_withdrawn``) at step 8.

Budget origin
-------------

The ``budget_origin`` proof takes ``rwb_budget_origin`` alone, in
``rwb_budget_origin_env.sv``, which adds the next job's first beat as a
free input. The cycle counter starts at a free value and steps by one every
cycle, through reset too. The previous job's exit, the first beat and the
hand-off come at free times, with gaps of any length. ``a_origin_later``
requires that the origin loaded at a hand-off is the cycle of the later of
the exit and the first beat, or the first beat when no job has left since
reset. A beat in the cycle of an exit names the same cycle, so either may
count as the later.

.. list-table::
   :header-rows: 1

   * - Assumption
     - Reason
   * - ``f_counter_step``
     - The engine's counter steps by one every cycle. It restarts at 0 at
       reset, which a free value covers.
   * - ``f_take_after_beat``
     - A job is handed off after its first beat, and ``first_beat_cycle``
       names that beat. The engine hands a job over only once its stream
       has ended, and a job that ended with no first beat names the cycle
       its stream ended, which stands for the beat here.
   * - ``f_beat_recent``
     - A first beat that precedes the exit is handed off less than
       2\ :sup:`30` cycles after that beat (Microarchitecture, Cycle
       budget). It follows the previous occasion's last beat, so it precedes
       the exit by the previous job's decode time at most, and its job is
       handed off when its own occasion ends.
   * - ``a_exit_apart``
     - The scheduler takes a job only in its idle state, so an exit and a
       hand-off never fall in one cycle. It is an assertion in the checker.

The environment keeps the cycle of each event, an age that counts from 1 in
the cycle after the event and stops at 2\ :sup:`30` + 1, and a bit that
says which came last. Stopped ages let induction cover gaps of
2\ :sup:`31` cycles and more, as after a long idle time, and gaps that
span several wraps of the counter. The proof aids state that an age that
has not stopped is the distance from its event to the counter, that the
unit's stored exit cycle is the exit's, that the stale flag is set exactly
when no job has left since reset or the exit's age has stopped, and that
the ages keep the order of the events. With them the set is inductive at
depth 1, and we run at depth 2. Without the aids induction fails on
``a_origin_later`` at depth 6.

With the stale flag taken out of the choice, as the unit was before,
induction fails on ``a_origin_later``. Within four cycles from reset the
cover run reaches a hand-off whose first beat is later, one whose exit is later, one whose later event
has the smaller counter value because the counter wrapped between the two,
and one with no exit since reset. A stale exit lies 2\ :sup:`30` cycles
from reset, beyond any cover depth, so only induction reaches it.

The simulation checker ``rwb_budget_origin_chk`` extends the counter to 64
bits so that it never wraps, takes the first beat to lie less than
2\ :sup:`32` cycles before its hand-off, and checks the same rule under the
same condition. No simulation comes near a gap of 2\ :sup:`30` cycles, so
the stale flag is exercised by the proof alone.
