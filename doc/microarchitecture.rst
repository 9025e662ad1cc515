Microarchitecture
=================

The block is a chain of units joined by valid/ready handshakes, pulses that
the receiver must always take, and registered read ports with a fixed
latency of one cycle. Unit outputs are registered, so no combinational path
crosses a unit boundary. Payload types are the structs of ``rwb_pkg``.

.. code-block:: text

   s_axil ──> rwb_regs ──cfg──> every unit
                 ^
                 │ head, events, errors
   m_axi AR/R <─> rwb_job_engine ──bind──> rwb_soft_buffer <── s_axis
                 │  ^  cand table            │ gather
                 │  │                        v
                 │  └── rwb_scheduler ──> rwb_rate_recovery
                 │        │   │   │            │ 16 LLRs/cycle
                 │        │   │   v            v
                 │        │   │ rwb_code_construct ──map, rows──> rwb_decode_path
                 │        │   └──────────── start, members ──────────^
                 │        v
                 │   rwb_result_buffer
                 v        v
             rwb_result_writer ──> m_axi AW/W/B

Job life
--------

Each job is known by its parity, which selects its soft-buffer bank and its
result-buffer half.

1. The engine fetches a descriptor when ``ENABLE`` is set, the ring is not
   empty and the next parity's bank and half are free. It checks the header
   and candidates, keeps the header and the checked candidate table
   (``cand_entry_t``) for that parity, and binds the job to the soft buffer
   (``eng_sbuf_bind``).
2. The soft buffer receives the occasion into the bank and reports
   ``sbuf_eng_done`` with the flags and the number of CCEs that arrived.
3. An accepted job goes to the scheduler (``eng_sched_job``) once its stream
   is done and the previous job has left the scheduler. The scheduler reads
   candidate entries through ``sched_eng_cand_req`` (data one cycle later),
   writes every record into the job's result half and reports
   ``sched_eng_done`` with its counts. A MALFORMED job skips the scheduler.
4. The engine hands the job to the result writer (``eng_wr_job``) in ring
   order with the status record filled except for the cycle count. The
   writer writes the records and then the status record, and reports
   ``wr_eng_done`` after the status write response.
5. The engine then advances the head, reports the job to the registers and
   frees the parity.

Unit interfaces
---------------

.. list-table::
   :header-rows: 1

   * - Interface
     - Kind
     - Rule
   * - ``eng_sbuf_bind``
     - valid/ready
     - binds the next occasion to a bank, in ring order. The soft buffer
       takes a bind only for a bank it does not hold
   * - ``sbuf_eng_done``
     - pulse
     - once per bind, after the occasion ended by any rule of the stream
       binding table
   * - ``eng_sched_job``
     - valid/ready
     - one accepted job whose stream is done
   * - ``sched_eng_cand_req`` / ``eng_sched_cand``
     - read port
     - entry of (parity, index) one cycle after the request
   * - ``sched_eng_done``
     - pulse
     - after the job's last record is written into the result buffer
   * - ``eng_wr_job``
     - valid/ready
     - write-back of one job, ``num_records`` 0 for MALFORMED
   * - ``wr_eng_done``
     - pulse
     - after the status record's write response
   * - ``sched_sbuf_gather`` / ``sbuf_rr``
     - valid/ready in, valid/ready out
     - a candidate's ``108 * 2**al_log2`` values from its first CCE, 16 per
       beat in value order, lane 0 first, ``last`` on the final beat, whose
       unused high lanes are 0
   * - ``sched_cc_req`` / ``cc_sched_done``
     - valid/ready, pulse
     - builds the pair (size, level) into a slot. The slot must not be in use
       by the decoder
   * - ``dec_cc_map_req`` / ``cc_dec_map``
     - read port
     - per-position entry of (slot, position) one cycle later
   * - ``dec_cc_row_req`` / ``cc_dec_row``
     - read port
     - CRC contribution row ``r_k`` of (slot, k) one cycle later
   * - ``sched_rr_req`` / ``rr_sched_done``
     - valid/ready, pulse
     - recovers the E values arriving on ``sbuf_rr`` into a channel-buffer
       half. Done follows the last LLR write
   * - ``rr_dec_llr``
     - write, always taken
     - 16 channel LLRs at positions ``16*addr`` to ``16*addr+15`` of a half
   * - ``sched_dec_start``
     - valid/ready
     - one decode from a channel half and a construction slot. Ready only
       when the decode path is idle, and a start ends the previous decode's
       results
   * - ``dec_sched_done``
     - pulse
     - the decode is complete (or ended early) and its paths are final
   * - ``sched_dec_member`` / ``dec_sched_result``
     - valid/ready, pulse
     - the result for one member mask of the finished decode. Any number of
       queries may follow one decode
   * - ``sched_rbuf_wr``
     - write, always taken
     - one 256-bit record into (half, index)
   * - ``sched_osdq_job``, ``sched_osdq_member``
     - pulse, pulse
     - the job's RNTIs, budget and parity at the hand-off, then every member
       result with its decode and its OSD mask, empty unless the member
       failed and is eligible. ``last`` marks a decode's last member
   * - ``osdq_sched_recover`` / ``sched_osdq_recover_done``
     - valid/ready, pulse
     - gathers and recovers an admitted decode's values again into the OSD's
       buffer. Ready only with no list recovery outstanding or about to start
   * - ``osdq_sched_idle``
     - level
     - no decode queued, no attempt running and no record update pending
   * - ``sched_dup_start`` / ``dup_sched_done``
     - pulse, pulse
     - runs duplicate removal over the job's half once every record is
       final, and returns the count. Every job passes through it, enabled or
       not, because it clears the key table
   * - ``dup_rbuf_req``, ``osdq_rbuf_req``
     - valid/ready, read data one cycle later
     - read or rewrite one record of the scheduler's half. A scheduler write
       in the same cycle wins, then the OSD queue
   * - ``wr_rbuf_rd`` / ``rbuf_wr_rd_data``
     - read port
     - one record of (half, index) one cycle later

OSD queue
---------

The OSD queue (``rwb_osd_queue``) sits behind the scheduler and runs one
attempt at a time while list decoding goes on. It keeps a wait bit, an OSD
mask and the decode's leader for every candidate, and a FIFO of eligible
decodes in the order their last member result arrived. The leader is the
decode's lowest member index and names the decode.

For the head of the FIFO the queue works out the attempt cost from N and the
number of attempt RNTIs with shifts, and compares the elapsed count plus the
cost with the budget in the next cycle. The scheduler hands over the budget's
origin with the job. It is the later of the job's descriptor fetch and the
cycle the previous job left the scheduler, both taken from the job engine's
cycle counter. The fetch stands in for the first stream beat, which it never
follows, so the queue can skip an attempt that the rule would admit but never
the reverse. An admitted decode then takes these steps:

1. Its values are gathered and recovered again through the scheduler's
   request registers. The list side keeps priority, and no list dispatch
   starts until this recovery's done arrives, so the done is never mistaken
   for a half's.
2. The start handshake hands the OSD its table entry, parity and RNTIs.
3. The per-RNTI results are kept until done. Each waiting member then gets
   the lowest-scoring passing RNTI of its mask, with a cycle each for the
   pick, the member's mask and the two halves of the comparison tree.
   A passing member's record is written whole.

A skipped member is read and written back with ``osd_skipped``, so that its
FAIL metric is kept. At an abort the running attempt is flushed and every
member of it and of the decodes still queued is written ABORTED. The
scheduler leaves a job only once the queue is idle, after the abort sweep
where there is one.

Duplicate removal
-----------------

The duplicate filter (``rwb_dup_filter``) keeps a compact key for every
record the scheduler writes: outcome, OSD flag, size, level, CCE range,
RNTI index, confidence and a 16-bit fold of the payload. The OSD queue's
rewrites update the key. When the job's records are final, the filter walks
the PASS records in index order. For each one it compares the key against
all 48 keys in one cycle, which gives the set of records that would beat it
if their payloads are equal. The lowest of them is read and its payload
compared with the row's own. A match rewrites the row with ``duplicate`` and
``kept_index``, and a fold collision drops that record from the set and
tries the next. A job costs four cycles per PASS record plus about six per
payload read, so 48 PASS records with no duplicate take about 200 cycles.

The scheduler and the writer never use the same result half at once, because
a half belongs to one job from fetch to status response and the job is
either in the scheduler or in write-back. The result buffer checks this with
an assertion.

Overlap
-------

The scheduler keeps construction, rate recovery and decoding busy together.
Construction has two slots, so the next pair is built while the current pair
decodes. The channel buffer has two halves, so the next candidate's values
are gathered and recovered while the current candidate decodes. A decode
starts when its slot and half are both ready, and the half is free again at
``dec_sched_done``.

OSD engine
----------

The OSD engine (``rwb_osd``) runs one attempt at a time, as the Decoder
algorithm, section OSD, defines it. It holds the attempt's channel LLRs in a
512 x 8 flop buffer, which rate recovery writes while the engine is idle,
and it keeps a flop copy of the pair's table that is loaded at the start of
every attempt (R10). Four units do the work:

.. list-table::
   :header-rows: 1

   * - Unit
     - Work
   * - ``rwb_osd_columns``
     - table copy, and one generator column ``G_j`` with its constant
       ``Q_j`` a cycle, one cycle after the request
   * - ``rwb_reliability_sort``
     - order of the N reliabilities, read by rank one cycle after the
       request
   * - ``rwb_osd_basis``
     - the 64 x 64 transform ``R``. It finds the pivots in the first pass
       and gives ``R * G_j`` for every column in the second
   * - ``rwb_osd_score``
     - pivot store, basis map, the 65 scores, the minimum, the winning
       message and the acceptance test

The engine's interfaces follow the rules of the unit interfaces above:

.. list-table::
   :header-rows: 1

   * - Interface
     - Kind
     - Rule
   * - ``rr_osd_llr``
     - write, always taken
     - 16 channel LLRs at positions ``16*addr`` to ``16*addr+15``, only while
       the engine is idle
   * - ``sched_osd_start``
     - valid/ready
     - one attempt, with the table entry, the job parity
       (``sched_osd_start_parity``), the RNTIs, the attempt mask, the
       threshold and the floor
   * - ``osd_otab_req`` / ``otab_osd_word``
     - valid/ready, then words
     - the pair's table as ten 256-bit words, one a cycle, word i holding
       bits ``256*i`` upwards of the packed ``osd_table_t``
   * - ``osd_sched_rnti``
     - pulse
     - the result of one attempt RNTI, in ascending index
   * - ``osd_sched_done``
     - pulse
     - after the last result of the attempt
   * - ``sched_osd_flush``
     - pulse
     - abandons the attempt at once

An attempt goes through these steps:

1. The start is taken when the engine is idle. The engine then asks the
   table store for the entry and parity.
2. Word 0 of the table carries the code parameters, so the sort starts in
   the cycle after it and takes N/4 beats of four magnitudes. Meanwhile the
   column engine turns the K information entries into a compact form, one
   entry a cycle. For every message bit it keeps the position that carries
   it, and for each of the 16 dense CRC rows the position of that CRC bit.
3. When the sort and the conversion are both done, the first pass asks the
   sorter for one rank a cycle. The position comes back a cycle later and
   goes to the column engine and the LLR buffer together. The pass stops
   asking when the basis holds ``M_b`` pivots or every rank has been asked,
   and the columns still in flight are dropped.
4. Each attempt RNTI, in ascending index, gets a second pass. One setup
   cycle forms ``z`` from the pivot store, then positions 0 to N-1 stream
   through the column engine and the transform one a cycle. The score unit
   skips the basis columns by a 512-bit map. Seven rounds find the minimum
   and three stages form the message, check the free CRC bits and apply the
   threshold. An RNTI costs about N + 16 cycles.
5. The result of each RNTI is reported as it is found, and the done pulse
   follows the last one.

Column engine
~~~~~~~~~~~~~

Payload and free CRC rows of the message are unit vectors, so bit m of
``G_j`` is 1 when the position that carries message bit m contains j
(``(i & j) == j``), XOR the dense rows of the CRC bits below 16 whose
positions contain j. The same containment bits, ANDed with ``offset XOR
mask_r`` of the current RNTI, give ``Q_j`` by one parity. The dense rows are
masked to the A payload bits.

First pass
~~~~~~~~~~

The product ``v = R * G_j``, the pivot search and the row update do not fit
in one cycle together (R9). The product is therefore taken in the cycle the
column arrives, with ``R`` as it stands, and registered. In the next cycle
the pivot taken meanwhile for the previous column (row p, applied to the
set S of rows) is folded in: ``v[i] ^= S[i] & v[p]``. This is exact, because
row p itself is not changed by its own update. The lowest open row is
searched for both values of ``v[p]`` while ``v[p]`` is selected, which keeps
the correction off the critical path. The update XORs row p into every
other row with a 1 in ``v``.

In the second pass no pivot is taken, so the same stage passes ``R * G_j``
on to the score unit unchanged.

Second pass
~~~~~~~~~~~

The weight of a column is forced to 0 when its position is not
transmitted, so every sum runs over T alone (R7). For each non-basis column
the score unit forms ``d_j`` and adds ``w_j`` to the order-0 score when
``d_j`` is 1 and to score ``p + 1`` when ``d_j XOR v_j[p]`` is 1, in one
cycle for all 65 scores. The flip scores start from the stored weight of
their pivot column. The minimum is found in place by halving the 65 entries
each round, and a tie keeps the left entry, which is order 0 or the lower
row.

The free CRC bits of the winning payload come from a constant 8 x 56 matrix
of ``D^(24+d) mod g(D)``, applied to the payload bit-reversed and shifted to
end at degree 0. The limit ``threshold * total`` is built four threshold
bits a round during the minimum search, with each digit's product
registered before it is added.

Flush and reset
~~~~~~~~~~~~~~~

A flush clears every unit at once, and nothing is reported for the attempt
after the cycle of the flush. A flush in the cycle of a start ends only the
attempt before it. Table words of a flushed load that are still due are
absorbed before the next start is taken. The start is held off in reset and
in the first cycle after it.

Cycles and timing
~~~~~~~~~~~~~~~~~

The checker asserts the budget's bound of ``256 + 2N + R * (N + 64)``
cycles from the start handshake. Over the unit bench's 331 attempts the
longest took 4,600 cycles (N = 512, R = 8) and the smallest margin to the
bound was 389 cycles. At N = 512 the table load and the sort take about 290
cycles before the first pass starts.

Each unit was synthesized alone at 2,353 ps at the slow corner, and the
whole engine as one unit:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Registers
     - Slack (ps)
   * - ``rwb_osd_columns``
     - 13,291
     - 3,436
     - 774
   * - ``rwb_osd_basis``
     - 32,155
     - 4,565
     - 465
   * - ``rwb_osd_score``
     - 27,362
     - 4,004
     - 574
   * - ``rwb_osd`` with the sorter and the LLR buffer
     - 144,845
     - 25,951
     - 351
