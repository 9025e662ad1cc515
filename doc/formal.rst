Formal proofs
=============

We prove the bound checker properties of five units for every reachable
state, at the parameters listed below, with SymbiYosys. ``make formal`` runs
``dv/formal/run.sh``, which runs each proof and a reachability run beside it,
prints one line per run and fails unless every run passes. A run that cannot
start, ends in an error or ends undecided counts as a failure. The files are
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
     - 12 of ``rwb_regs_chk``
     -
   * - ``result_writer``
     - ``rwb_result_writer``, ``ADDR_W`` 40, ``ID_W`` 4, with its two
       ``rwb_fifo`` instances
     - k-induction, depth 4
     - 11 of ``rwb_result_writer_chk``, and 10 of ``rwb_fifo_chk`` in each
       FIFO
     - status order (1), FIFO invariants (10), writer invariants (23)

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
  ``rwb_fifo_inv.sv`` and ``rwb_result_writer_env.sv``) are proof aids. They
  describe internal state and have no twin in the checkers.
- Cover statements show that the assumptions leave the traffic that matters
  reachable: a full queue with the followed entry at its tail, write and
  read responses, an interrupt, a halt, reset release and assertion, a
  finished job and a finished job of two record bursts. The reachability
  runs search from reset to the depth given in ``run.sh``.

Not proved
----------

- The requirements' invariants are not proved yet. These are exactly eight
  distinct live paths once the list fills, no pointer to a freed entry (the
  ownership of path memory), every OSD output meeting its code's parity
  checks, and exactly one result per candidate. They need the list decoder,
  the list manager, the OSD unit and the scheduler at small sizes.
- The other fourteen checkers have no formal form and run in simulation
  only.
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

Measured by ``make formal`` with two proofs at a time. The times are per
run, and the whole target took 16 s.

.. list-table::
   :header-rows: 1

   * - Proof
     - Proof run
     - Seconds
     - Reachability run
     - Seconds
   * - ``fifo_d2``
     - PASS
     - 1.0
     - PASS, depth 8
     - 1.1
   * - ``fifo_d4``
     - PASS
     - 3.9
     - PASS, depth 10
     - 0.9
   * - ``fifo_d5``
     - PASS
     - 4.9
     - PASS, depth 12
     - 1.0
   * - ``skid_buffer``
     - PASS
     - 0.9
     - PASS, depth 8
     - 0.9
   * - ``reset_sync``
     - PASS
     - 0.7
     - PASS, depth 8
     - 0.7
   * - ``regs``
     - PASS
     - 1.9
     - PASS, depth 10
     - 2.0
   * - ``result_writer``
     - PASS
     - 3.4
     - PASS, depth 24
     - 4.3

Running the proofs
------------------

``FORMAL_ONLY`` takes a list of proof names, ``FORMAL_JOBS`` the number of
proofs run at once (2), and ``FORMAL_TIMEOUT`` the limit in seconds for each
run (300), after which the run is undecided. Each proof leaves its ``.sby``
file and the logs in its work folder, and a failed proof leaves its trace in
the engine folder there. An undecided result from the result writer means
that induction failed. Raising its depth in the table of ``run.sh`` searches
further from reset for a real trace.

A new property goes into the unit's checker as SVA and into
``dv/formal/NAME_props.sv`` under the same label. A new proof is one line of
the table in ``run.sh``.
