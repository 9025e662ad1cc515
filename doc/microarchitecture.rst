Microarchitecture
=================

The block is a chain of units joined by valid/ready handshakes, pulses that
the receiver must always take, and registered read ports with a fixed
latency of one cycle. Unit outputs are registered, so no combinational path
crosses a unit boundary, except through the two update readies of the result
buffer and from the abort pulse. The pulse, a flop in ``rwb_regs``, passes
through the job engine to clear ``s_axis_tready`` in the soft buffer, and
through the scheduler's collect and dispatch sides to withdraw a decode start
at the CRC check and to act in the OSD queue, all in its own cycle. Payload
types are the structs of ``rwb_pkg``.

.. code-block:: text

    s_axil ──> rwb_regs ──cfg──> soft buffer, OSD
                  ^ │
                  │ v cfg, abort, head, events, errors
   m_axi AR/R <─> rwb_job_engine ──bind──> rwb_soft_buffer <── s_axis
                  │  ^  cand table            │ gather
                  │  │                        v
                  │  └── rwb_scheduler ──> rwb_rate_recovery ──OSD LLRs──> rwb_osd
                  │       │ │ │ │ │           │                              ^ ^ │
                  │       │ │ │ │ │           └── 16 LLRs/cycle ──┐          │ │ v
                  │       │ │ │ │ v                               v          │ │ rwb_reliability_sort
                  │       │ │ │ │ rwb_code_construct ──> rwb_decode_path     │ │
                  │       │ │ │ │   │ tables                ^                │ │
                  │       │ │ │ │   v                       │                │ │
                  │       │ │ │ │ rwb_osd_table_store ──────┼── table words ─┘ │
                  │       │ │ │ └──── start, members ───────┘                  │
                  │       │ │ └──> rwb_osd_queue <──── start, results ─────────┘
                  │       │ │        │ updates
                  │       │ v        v
                  │       │ rwb_result_buffer <── updates ── rwb_dup_filter
                  │       │   │                               ^
                  │       └───┼──────── start, keys ──────────┘
                  v           v
              rwb_result_writer ──> m_axi AW/W/B

Memories sit behind two wrappers with a registered read, ``rwb_ram_1p`` with
one port and ``rwb_ram_1r1w`` with a read and a write port. An array of
4,096 bits or fewer is built from flops and a larger one from SRAM macros,
and read data holds until the next read. All units take their reset from
``rwb_reset_sync``, which passes the assertion of ``rst_n`` at once and its
release on ``clk``. ``rwb_skid_buffer`` is a two-entry buffer with registered
ready, valid and data. It keeps order, holds its output while stalled,
passes a word a cycle while ``out_ready`` is high, and is empty after reset.
The block does not instantiate it.

Job life
--------

Each job is known by its parity, which selects its soft-buffer bank and its
result-buffer half.

1. The engine fetches a descriptor when ``ENABLE`` is set, the ring is not
   empty and the next parity's bank and half are free. It checks the header
   and candidates, keeps the header and the checked candidate table
   (``cand_entry_t``) for that parity, and binds the job to the soft buffer
   (``eng_sbuf_bind``).
2. The soft buffer receives the occasion into the bank. It reports
   ``sbuf_eng_first`` when the occasion starts, and ``sbuf_eng_done`` with
   the flags and the number of CCEs that arrived when it ends.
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
       takes a bind only for a bank it does not hold.
       ``eng_sbuf_bind_aborted`` comes with it and marks a job already
       aborted
   * - ``eng_sbuf_abort``, ``eng_sched_abort``
     - pulse
     - the abort, in the cycle of ``regs_eng_abort``. ``eng_sched_abort``
       is repeated for a job taken after it
   * - ``sbuf_eng_first``
     - pulse
     - once per bind, in the cycle after the occasion's first beat started
       it, or with ``sbuf_eng_done`` when the bind ended with no beat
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
   * - ``dec_cc_node_req`` / ``cc_dec_node``
     - read port
     - node program entry of (slot, index) one cycle later. Entries are in
       ascending ``first``, and ``last`` marks the final node
   * - ``dec_cc_pos_req`` / ``cc_dec_pos``
     - read port, two cycles
     - positions 4w to 4w+3 of (slot, word w) two cycles later, lane i
       holding position 4w+i with its entry and row (``r_k`` for PAYLOAD k,
       bit t for CRC t, 0 for FROZEN). One request per cycle
   * - ``cc_otab_wr``
     - valid/ready
     - the pair's OSD table for the store entry ``cc_otab_wr_dest``, only for
       a request with ``osd_write``. ``cc_sched_done`` follows once it is
       taken
   * - ``osd_sort_start`` / ``sort_osd_done``
     - pulse, pulse
     - a start clears the sorter and takes N, abandoning any sort in
       progress. Done follows once the whole rank table is readable
   * - ``osd_sort_mag``
     - valid/ready
     - magnitudes of positions 4b to 4b+3 in beat b, N/4 beats. No beat may
       be offered in the cycle of the start pulse
   * - ``osd_sort_rank_req`` / ``sort_osd_rank_pos``
     - read port
     - the position of rank r one cycle later, rank 0 the most reliable
   * - ``sched_rr_req`` / ``rr_sched_done``
     - valid/ready, pulse
     - recovers the E values arriving on ``sbuf_rr`` into a channel-buffer
       half, or into the OSD buffer when ``osd`` is set. Done follows the
       last LLR write and carries the request's S on ``rr_sched_done_sum``.
       A request is taken only after the previous one's done
   * - ``rr_dec_llr``
     - write, always taken
     - 16 channel LLRs at positions ``16*addr`` to ``16*addr+15`` of a half
   * - ``rr_osd_llr``
     - write, always taken
     - the same words for a request with ``osd`` set, which writes nothing
       on ``rr_dec_llr``. The scheduler sets ``osd`` for an OSD attempt's
       recovery only
   * - ``sched_dec_start``
     - valid/ready
     - one decode from a channel half and a construction slot. Ready only
       when the decode path is idle, and a start ends the previous decode's
       results. ``early_reject`` and ``reject_threshold`` are set only for
       an eight-path decode of a job with ``early_reject`` and are 0
       otherwise. ``soft_sum`` is set for such a decode and for an
       eight-path decode of a PBCH job, and ``lane_soft_sum[g]`` for lane g
       of a two-path decode of a PBCH job. ``pbch`` and ``pbch_floor`` are
       set for every decode of a PBCH job
   * - ``dec_sched_done``
     - pulse
     - the decode is complete (or ended early) and its paths are final
   * - ``sched_dec_member`` / ``dec_sched_result``
     - valid/ready, pulse
     - the result for one member mask of the finished decode. Any number of
       queries may follow one decode, and every member of a rejected decode
       has ``rejected`` set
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
       buffer. Ready only with no list recovery outstanding or about to start.
       The queue withdraws the request without a grant once the attempt no
       longer fits the budget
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

Registers
---------

The register file (``rwb_regs``) holds the configuration, ``ENABLE`` and
``HALTED``, the interrupt status and enable bits, the error latch, the nine
job counters, the ten threshold and floor pairs of the OSD acceptance table,
the escalation and rejection thresholds and ``PBCH_FLOOR``, all in flops. The map and the
timing seen at the port are given in Interface, section Registers.

The AXI4-Lite slave keeps AW and W in separate holding registers, so they
may arrive in either order. A write commits in the cycle in which both are
held, and B is raised in the next. A read registers its address, selects the
value in the following cycle and registers it, so RVALID comes two cycles
after the AR handshake. One write and one read are served at a time, and all
readies and valids are flops.

.. list-table::
   :header-rows: 1

   * - Interface
     - Kind
     - Rule
   * - ``regs_cfg``
     - level
     - the configuration straight from its flops. The engine reads the ring
       fields and ``ENABLE``, the soft buffer the timeout and the OSD engine
       the acceptance table (``regs_osd_accept``)
   * - ``regs_eng_abort``, ``regs_eng_enable_set``
     - pulse
     - a write of ``ABORT`` or of ``ENABLE`` = 1, in the cycle after the
       write commits
   * - ``eng_regs_head``, ``eng_regs_idle``, ``eng_regs_jobs_held``
     - level
     - read back in ``RING_HEAD`` and ``STATUS``
   * - ``eng_regs_job``
     - pulse
     - one completed job (``job_event_t``). The counters and interrupt bits
       hold their new values from the next cycle
   * - ``eng_regs_error``
     - pulse
     - a halting error with its code and ring index

A halting error clears ``ENABLE`` and sets ``HALTED``. When it meets a write
of ``ENABLE`` = 1 in the same cycle the error wins and no enable pulse is
sent, so the engine stays halted together with ``HALTED``. The engine also
halts itself when it reports the error, because ``ENABLE`` falls only two
cycles after the error. ``irq`` is registered from the status and enable
bits.

Escalation registers
~~~~~~~~~~~~~~~~~~~~

The ten ``ESC_THRESHOLD`` registers sit in flops beside the OSD acceptance
table, word c at 0x100 + 4c, and reset to ``EscThresholdReset`` of the
package. A write honours the byte strobes of bits 15:0 like every other RW
field, and a read returns the 16-bit value with the upper bits 0. The values
reach the scheduler unregistered as ``regs_cfg.esc_threshold``, and the
scheduler samples its class when a two-path decode starts.

``CNT_ESCALATIONS`` (0x05C) is the eighth counter. It is updated in the same
flop enable as the other counters, by ``eng_regs_job.escalations``, so all
counters move in the same cycle and wrap alike.

The checker and the register proof (``dv/formal/rwb_regs_props.sv``) cover
the reset values, a write under its strobes, hold without a write, and the
read path of every threshold and of the counter. The counter step is
asserted in simulation only, because the 32-bit sum took the proof engine
about eight minutes, against 18 seconds for the rest.

Rejection registers
~~~~~~~~~~~~~~~~~~~

The twenty ``REJECT_THRESHOLD`` registers (word r at 0x140 + 4r) hold a
``reject_threshold_t`` each, ``BASE`` in bits 15:0 and ``SLOPE`` in bits
31:16. They reset to ``RejectThresholdReset`` of the package, honour all four
byte strobes and read back whole. They reach the scheduler unregistered as
``regs_cfg.reject_threshold``, and the scheduler takes the pair of a decode's
rejection class when the decode starts.

``PBCH_FLOOR`` (0x190) is a 16-bit RW field in flops, reset to
``PbchFloorReset``, with the strobes of bits 15:0. It reaches the scheduler
as ``regs_cfg.pbch_floor``.

``CNT_REJECTIONS`` (0x060) is the ninth counter and adds
``eng_regs_job.rejections`` in the same flop enable as the others. The
checker and the register proof cover the rejection thresholds and the
counter as they cover the escalation ones, with the counter step again
asserted in simulation only, and ``PBCH_FLOOR`` in the same way.

Job engine
----------

The job engine (``rwb_job_engine``) keeps two job contexts in flops, one for
each parity. A context holds the job state, the header (``desc_header_t``),
the check code and index, the ring index, the start and first-beat cycles,
the stream's flags and CCE count, and the scheduler's result. The checked
candidates of both contexts sit in one table of 24 rows of four
``cand_entry_t`` (140 bits a row) in flops. The row address is the candidate
row with the parity as its low bit, so no adder sits on the scheduler's read
address. The engine also keeps the free-running 32-bit cycle counter
(``eng_wr_cycle``) that the scheduler, the OSD queue and the result writer
read.

Three parity pointers, for fetch, scheduler and writer, each toggle once per
job, which keeps the hand-offs in ring order. A context leaves each state
(``job_state_e``) as follows:

.. list-table::
   :header-rows: 1

   * - State
     - Left when
   * - ``JOB_FREE``
     - a fetch starts for its parity
   * - ``JOB_FETCH``
     - the descriptor is checked. A read error or a misaligned status
       address frees the context again
   * - ``JOB_BIND``
     - the soft buffer takes the bind
   * - ``JOB_STREAM``
     - ``sbuf_eng_done`` reports its bank
   * - ``JOB_READY``
     - the job is loaded for the scheduler. A MALFORMED job goes straight
       to ``JOB_DONE``
   * - ``JOB_SCHED``
     - ``sched_eng_done`` reports its parity
   * - ``JOB_DONE``
     - the job is loaded for the writer
   * - ``JOB_WRITE``
     - ``wr_eng_done`` reports its parity

The fetch is one 16-beat read, and its beats go to ``rwb_desc_check``, which
registers each beat. The engine takes the header fields from that register,
and the header checks are made there as the header beats arrive. The twelve
candidate beats then pass two stages. The first checks the four entries of
a beat (codes 0x10 to 0x14). The second keeps the set of up to four distinct
sizes and compares the beat's four sizes with the set and with the earlier
lanes of the beat in one cycle, which gives code 0x15, and the row is written
into the table. In a PBCH job the first stage gives codes 0x12 and 0x16 and
the second gives 0x17 (see PBCH jobs below). The result (``desc_check_t``) comes three cycles after the
last beat, and the bind is offered two cycles later.

- The abort pulse from the registers passes straight through as
  ``eng_sbuf_abort`` and ``eng_sched_abort``, so the soft buffer and the
  scheduler act on it in its own cycle. In the same cycle the engine marks
  each held job that is not in write-back or entering it, a job whose
  descriptor read is in flight included. Such a read still completes on the
  bus, and the job binds with ``eng_sbuf_bind_aborted`` set. A bind offered
  before the pulse carries the mark from the next cycle, and the soft buffer
  marks one taken in the pulse cycle itself. A fetch may start in the pulse
  cycle, and that job is marked too.
- A marked job that was not yet past its stream, and whose stream did not
  report done in the pulse cycle, had its occasion ended by the abort. Such
  an occasion makes no UNDERRUN final, so the engine hands the job to the
  scheduler with ``cce_arrived`` at its maximum and the sweep writes ABORTED
  for those candidates. The status record keeps the CCEs that arrived.
- A marked job that the scheduler takes after the pulse, having been loaded
  for it before, gets ``eng_sched_abort`` again in the cycle after its
  hand-off. The scheduler is then still loading candidates, so no decode of
  the job can have started.
- A write error reported in the same cycle as a fetch error holds the fetch
  result back for one cycle, because the error port carries one report at a
  time.
- A MALFORMED job never reaches the scheduler, so its result fields are
  stale. They are masked in its status record and its job event.

Adaptive bit and escalation count
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Header word 1 bit 10 is stored as ``desc_header_t.adaptive`` with the other
flags of the header beat and is passed to the scheduler in
``job_ctx_t.adaptive``. The engine does nothing else with it, so a job
without the bit is handled exactly as before.

The scheduler's ``job_result_t.escalations`` is kept with the rest of the
job's result. It is written to status word 4 bits 23:16 and sent in
``job_event_t.escalations``, both masked to 0 for a MALFORMED job like the
other result fields. The scheduler reports 0 for a job without
``adaptive``, so the engine does not test the bit again.

Early rejection bit and rejection count
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Header word 1 bit 11 is kept as ``desc_header_t.early_reject`` beside
``adaptive`` and reaches the scheduler in ``job_ctx_t.early_reject``. The
scheduler's ``job_result_t.rejections`` goes to status word 4 bits 31:24 and
to ``job_event_t.rejections``, and is masked to 0 for a MALFORMED job like
the escalation count. An aborted job keeps its count. As with escalations,
the scheduler reports 0 for a job without the bit.

PBCH jobs
~~~~~~~~~

Header word 1 bit 12 is kept as ``desc_header_t.pbch`` and reaches the
scheduler in ``job_ctx_t.pbch``. As the header and RNTI beats of a PBCH job
are captured, the engine replaces ``num_rnti`` by 1, ``osd_rnti_mask`` by
0x01, ``dup_enable`` by 0 and the RNTI list by zeros. The scheduler, the
duplicate filter and the OSD queue therefore see a job with the single RNTI
0, and every failed block of a job with ``osd_enable`` is eligible.

``rwb_desc_check`` skips check 0x02 in a PBCH job. Its first stage reads
each entry as ``cand_entry_t`` with ``first_cce`` the block's first slot,
``al_log2`` 3, ``dci_size`` 32, ``rnti_mask`` 0x01 and the block's
``cell_id`` and ``lmax64``, and gives 0x12 or 0x16. The PDCCH codes 0x10,
0x11, 0x13 and 0x14 are not formed, and 0x15 cannot occur with one size.
For 0x17 the second stage keeps every valid block of the job, its slot,
cell ID and L_max flag, in flops by entry index (48 x 20 bits, valid bits
cleared at the fetch start). Each entry of a beat is compared with all of
them in parallel and with the blocks of the earlier lanes of its beat that
were kept, in the same cycle as the size set, so the stage needs no search
loop. An entry of a PDCCH job has ``cell_id`` and ``lmax64`` 0.

The candidate table keeps its 35-bit entry. A block has a constant level,
size and RNTI mask, so the table holds its cell ID and L_max flag in the
place of those 19 bits, and the engine restores the entry from the job's
``pbch`` bit on the scheduler's read.

Soft buffer
-----------

The soft buffer (``rwb_soft_buffer``) holds two banks, one for each parity,
each a single-port SRAM of 864 words of 96 bits. Word w of a bank holds
values 16w to 16w+15 of the occasion, so a bank takes 128 CCEs of 108
values. Only bits 5:0 of each stream byte are kept.

Binds wait in a queue of two entries (head and next), and
``eng_sbuf_bind_ready`` is high while the next entry is free. An entry holds
its ``bind_t``, the index of its expected last beat,
``(27 * num_cce - 1) / 4``, and an aborted bit. The head's occasion state is
a running bit, the beat count, the CCE count and the phase within the
current CCE (0 to 107), so a CCE counts as arrived once its last value is
taken. A 24-bit counter measures the gap since the last beat against
``STREAM_TIMEOUT - 1``, which is registered, so the occasion ends in the
cycle that completes the timeout. Two drop modes, up to a first beat and up
to a ``tlast`` beat or a first beat, cover the stream between occasions.

A beat that is taken is registered with its bank and address and written
into the bank in the next cycle. A first beat that ends the head's occasion
or arrives ahead of it is kept in a pending register, with its ``tlast``
and occasion number, until a bind that is not aborted is at the head. It is
then used before the port, and ``s_axis_tready`` is low meanwhile.

- Both readies are formed from flops, so neither depends on the port's
  inputs in the same cycle. They are formed as if there were no abort and
  then cleared by it, so the abort adds one gate to them. ``s_axis_tready`` is also
  cleared in the cycle of the abort pulse itself, so the port takes no beat
  then, and a first beat offered in that cycle stays on the bus for the next
  bind that is not aborted.
- An abort marks every held bind, one taken in the same cycle included, and
  a bind that arrives with ``eng_sbuf_bind_aborted`` set is marked as well.
  A marked bind takes no beat, and the marked binds report done from the
  head, one a cycle. A kept first beat that the head uses in the pulse cycle
  stays in the pending register.
- ``sbuf_eng_done`` carries the bank, the stream flags and the CCEs arrived,
  a cycle after the occasion ends.

The gather (``rwb_soft_gather``) reads one candidate at a time and holds one
more request, so ``sched_sbuf_gather_ready`` is high while its hold register
is free. A candidate starts at word ``27 * first_cce / 4``, and the remainder
puts its first value at lane 0, 4, 8 or 12 of that word. The gather reads
7, 14, 27, 54 or 108 words by level and builds each beat from the word just
read and the upper lanes of the word before, so a candidate that does not
start at lane 0 takes one read more to prime the realigner. A read past the
top of the bank is skipped and gives zeros. Lanes past the candidate's last
value are cleared on its final beat, which leaves 12 lanes at AL1 and 8 at
AL2.

Beats leave through a four-entry FIFO. A read is issued only while fewer
than four beats are issued and not yet taken by rate recovery, so the FIFO
cannot overflow and the gather keeps one beat a cycle. The first beat
is offered four cycles after the request is taken, or five when the
realigner is primed.

The stream and the gather do not use one bank in the same cycle, because the
scheduler gathers only from a job whose occasion has ended. The checker
asserts it, and a write would win.

Scheduler
---------

The scheduler (``rwb_scheduler``) is two parts joined by the packed structs
of ``rwb_pkg``, and keeps its unit ports.

- ``rwb_sched_dispatch`` loads the candidates, picks pairs for
  construction, dispatches decodes into the channel halves, offers the OSD
  queue its recovery slot and starts decodes.
- ``rwb_sched_collect`` holds the job state and context, reads the
  candidate entries, queries the member results of each decode, sweeps an
  aborted job, writes every record and hands the job and its member results
  to the OSD queue and the duplicate filter.

.. list-table::
   :header-rows: 1

   * - Signal
     - Struct
     - Contents
   * - ``collect_dispatch_job``
     - ``sched_job_t``
     - hand-off pulse, load and run states, abort, and the job's parity,
       OSD settings, candidate count, CCEs and RNTIs
   * - ``collect_dispatch_state``
     - ``sched_collect_t``
     - no member left to query, last member taken, and the slot freed by
       the pair's last decode
   * - ``dispatch_collect_load``
     - ``sched_load_t``
     - every candidate loaded, and the INVALID or UNDERRUN record of the
       candidate just loaded
   * - ``dispatch_collect_table``
     - ``sched_table_t``
     - RNTI mask, pair and first CCE of every candidate
   * - ``dispatch_collect_decode``
     - ``sched_decode_t``
     - dispatch work outstanding, decode start, busy and done, and the
       started half's members, slot, last flag and leader
   * - ``dispatch_collect_slots``
     - ``sched_slots_t``
     - OSD table entry and code parameters of each construction slot

The job's RNTIs, budget, origin and parity are registered once, at the
hand-off, in ``rwb_sched_collect``. ``sched_osdq_job`` is driven from these
registers, and the OSD queue reads them there for the whole job.

Adaptive groups and escalations
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In a job with ``adaptive`` set, dispatch fills a channel half with a group
of decodes instead of one. The decodes of the dispatch slot's pair are taken
in the usual order, and decode g of the group is recovered at LLR index g*N
of the half (``recover_req_t.lane`` = g). The group closes when it holds
``min(4, 512/N)`` decodes or when the pair has no decode left, so a half
never holds two pairs. Only then does dispatch move on to the other half.
The half counts its recoveries in flight and becomes ready when the group
is closed and the count is 0. A job without ``adaptive`` closes the group at
every decode, which is the release 1.0 behaviour cycle for cycle.

Each half keeps, per lane, the decode's members, union mask and leader. The
start of a ready half is a two-path decode with ``lane_valid`` and
``lane_mask`` from these lanes, and ``esc_threshold`` read from
``regs_sched_esc_threshold`` for the pair's class at that point. The
collect side copies the lane members at the start, because the half may be
refilled while its lanes are still being queried.

The two parts exchange these signals besides the structs of the
Scheduler section.

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Contents
   * - ``collect_dispatch_adaptive``
     - collect to dispatch
     - the job's ``adaptive`` bit
   * - ``dispatch_collect_two_path``
     - dispatch to collect
     - the decode being started is a two-path decode
   * - ``dispatch_collect_escalation``, ``dispatch_collect_lane``
     - dispatch to collect
     - the decode being started is the escalation of that lane
   * - ``dispatch_collect_lane_used``, ``dispatch_collect_lane_members``,
       ``dispatch_collect_lane_leaders``
     - dispatch to collect
     - the used lanes of the started half, with each lane's members and
       leader

At the two-path done, ``dec_sched_done_escalate`` (masked with the used
lanes) is kept in two places:

- Dispatch holds the escalated lanes as pending. While any is pending, the
  next start is an eight-path decode of the lowest pending lane from the
  same half and slot (``two_path`` = 0, ``lane`` = g, the lane's union mask).
  Nothing else starts, and the half stays in its decode state until the done
  of the last escalation.
- The collect side queries the lanes that did not escalate, one lane at a
  time in lane order, with ``sched_dec_member_lane`` = g. Their records get
  ``two_path``. It then takes each escalation as an ordinary decode with
  lane 0, and those records get ``escalated``.

A start still waits for the last member query of the decode before it, so the
outcomes become final, and reach the OSD queue, in the order of Decoder
algorithm, Adaptive list escalation. The OSD queue needed one change only.
An OSD pass is written as a whole record, so the decode's two flags travel
with it in ``osd_decode_t``. A skipped member and the duplicate filter read
the record back and keep the flags anyway.

The pair's construction slot is freed by the last member result of the
pair's last group only when no escalation of that group is left, because an
escalation reads the slot's node program and position rows to its last node.
With two slots, a third pair waits for the slot until then.

At an abort no further decode starts. The collect side passes the abort
pulse on to dispatch and to the OSD queue in its own cycle, together with its
registered abort. A start offered in the pulse cycle is withdrawn, so
``sched_dec_start_valid`` is the start register gated by the abort. This is
safe because the decode path takes every start in the first cycle it is
offered, which the scheduler's checker asserts. A withdrawn escalation goes
back to the pending lanes and is cancelled with them in the next cycle.
A group that is still filling is
closed once no decode is on its way into it, so its half can become ready
and leave the way clear for the sweep. A decode in flight finishes and its
members are queried as for a job without ``adaptive``. This covers the lanes
of a two-path decode that did not escalate and an escalation already
running. Escalations not yet started are cancelled once the decode path is
idle. That frees the half, and the slot as well when the group held the
pair's last decode. The sweep then writes ABORTED records, without flags,
for the escalated decodes and every other decode that has no record.

The collect side counts one escalation at the done of each eight-path decode
of an adaptive job, however many members it has, and reports the count in
``job_result_t.escalations``. A cancelled escalation has no done and is not
counted.

Early rejection
~~~~~~~~~~~~~~~

The job's ``early_reject`` bit is registered at the hand-off on the collect
side and reaches dispatch as ``collect_dispatch_early_reject``. Dispatch
keeps S for every lane of both halves, 2 x 4 x 16 bits in flops. The lane of
a list recovery is registered when rate recovery takes the request, and the
done writes ``rr_sched_done_sum`` into that lane of its half. This relies on
rate recovery taking one request at a time, which ``a_rr_one_open`` checks.
The S of an OSD recovery is not kept. A lane's S stays until the half is
dispatched into again, which happens only after the last escalation from the
half has ended.

Each decode start takes its rejection fields in its launch cycle, the cycle
in which ``esc_threshold`` is sampled. A start and an escalation never
launch in the same cycle, so dispatch forms one rejection class
(``reject_class()`` of the launching pair) and one select of
``regs_sched_reject_threshold`` for both:

.. list-table::
   :header-rows: 1

   * - Start
     - ``early_reject``
     - ``reject_threshold``
     - ``soft_sum``
   * - eight-path, job with ``early_reject``
     - 1
     - ``BASE`` and ``SLOPE`` of the rejection class of the half's pair
     - S of lane 0 of the half
   * - escalation of lane g, job with ``early_reject``
     - 1
     - ``BASE`` and ``SLOPE`` of the rejection class of the decoding
       half's pair
     - S of lane g of the decoding half
   * - two-path, or any job without ``early_reject``
     - 0
     - 0
     - 0, or in a PBCH job the S of the lane

A class index past 19 reads class 19. A job without the bit therefore starts
its decodes, and times them, as before.

The collect side takes ``member_result_t.rejected`` as the decode path
gives it and writes it into the record's ``rejected`` flag and into
``osd_decode_t.rejected`` of the OSD queue entry, beside ``two_path`` and
``escalated``. It does not repeat the decode path's condition (an eight-path
decode of a job with the bit), so a rejection where none may happen shows in
the records, and the scheduler's checker flags it
(``a_result_rejected``). It counts a rejected decode once, at its last
member result, and reports the count in ``job_result_t.rejections``. After an
abort the members of a decode that ended are still queried, so an aborted
job counts every rejected decode that ended. A rejected decode ends with
``dec_sched_done`` like any early end, so dispatch, the order of outcomes and
the OSD queue need nothing else.

PBCH starts
~~~~~~~~~~~

In a PBCH job every start, two-path, eight-path or escalation, carries
``pbch`` = 1 and the value of ``regs_sched_pbch_floor`` in its launch cycle
as ``pbch_floor``, and both are 0 in other jobs. A PBCH pair has N = 512, so
a two-path group holds one lane and lane 0's S is the block's. Every
construction request of the job has ``zero_preset`` set, from
``collect_dispatch_pbch``. Dispatch keeps each candidate's ``cell_id`` and
``lmax64`` at load and exports them in ``sched_table_t``. A candidate joins
the leader's decode when its first CCE matches and, in a PBCH job, its cell
ID and L_max flag match too. The descriptor checks already make valid blocks
of one slot agree, so this compare only guards the rule.
``sched_decode_t.soft_sum`` gives the collect side the S of every lane of the
started decode's half, so that an OSD pass of a PBCH block can be held
against the floor.

PBCH payload stage
~~~~~~~~~~~~~~~~~~

A passing PBCH outcome carries the scrambled, interleaved bits ``a'``, and
its record must carry the payload as the base station formed it (Decoder
algorithm, PBCH decoding). The stage ``rwb_pbch_payload`` does this in one
registered step. It reads ``v`` from ``a'_6`` and ``a'_24``, forms each
scrambling bit as the parity of ``{cell_id, 1}`` and a constant word for the
position, ``v`` and L_max flag, XORs the bits and reorders them by the
inverse of the interleaver pattern. The words are the constant part and the
ten per-bit parts of ``c(v * M + j)``, which is linear in the cell ID. They
are generated into the package ``rwb_pbch_rom`` by
``rtl/gen/gen_pbch_tables.py``, so no sequence generator runs in the block.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``in_valid``
     - 1
     - one outcome, taken in any cycle
   * - ``in_payload``
     - 32
     - ``a'_i`` at bit i
   * - ``in_cell_id``
     - 10
     - the block's cell ID
   * - ``in_lmax64``
     - 1
     - the block's L_max flag
   * - ``out_valid``
     - 1
     - ``in_valid`` one cycle later
   * - ``out_payload``
     - 32
     - payload bit i at bit i, held until the next input

There is one stage in the collect side and one in the OSD queue, and each is
placed so that it adds no cycle to any record:

- The collect side feeds its stage in the cycle it takes a PASS member
  result of a PBCH job. The stage's output register stands beside the
  record register, and ``out_valid`` selects its payload into
  ``sched_rbuf_wr_record`` in the write cycle.
- The OSD queue feeds its stage in the decide cycle of a PBCH OSD pass. The
  output is held while the request waits for the result buffer, and a flag
  registered with the request selects it into ``osdq_rbuf_req_record``.

A record of a job without ``pbch`` never enters a stage, and its record
registers and timing are those of release 1.2. The record ports are then a
multiplexer behind registers, so no path from a unit input reaches them.

The cell ID and L_max flag of every candidate come from dispatch in
``sched_table_t`` (``cell_id``, ``lmax64``). The collect side registers the
member's with its pair in its pick cycle, ahead of the result, and hands them to the OSD queue with the member result
(``sched_osdq_member_cell_id``, ``sched_osdq_member_lmax64``). The members of
a decode share both, so the queue keeps them with the decode in its FIFO,
beside the decode's S (``osd_decode_t.soft_sum``). The collect side takes S
from ``sched_decode_t.soft_sum`` in the decode's start cycle, for every lane,
and gives each member the S of its lane: the queried lane of a two-path
decode, the escalated lane of an escalation (``dispatch_collect_lane``) and
lane 0 otherwise.

OSD queue
---------

The OSD queue (``rwb_osd_queue``) sits behind the scheduler and runs one
attempt at a time while list decoding goes on. It keeps a wait bit, an OSD
mask and the decode's leader for every candidate, and a FIFO of eligible
decodes in the order their last member result arrived. The leader is the
decode's lowest member index and names the decode.

The attempt cost is worked out from N and the number of attempt RNTIs with
shifts. It is taken from the FIFO's output register and loaded together with
the head, so that the count of the RNTI mask and the shifts have a cycle of
their own. The cycle after the pop adds the lag to the cost, and the next one
compares the elapsed count plus that charge with the budget. The admission
decision therefore comes three cycles after the pop.

The scheduler hands over the budget's origin with the job. It is the later
of the job's first stream beat and the cycle the previous job left the
scheduler, both taken from the job engine's cycle counter. The queue counts
from the hand-off and adds the lag from the origin to every attempt's cost,
so the count needs no load from the counter. The origin and the counter are
both registered at the hand-off and the lag is taken from these registers a
cycle later, because a 32-bit subtract from the ports leaves little margin
when the queue is synthesized alone (``make synth UNIT=rwb_osd_queue``). An
admitted decode then takes these steps:

1. Its values are gathered and recovered again through the scheduler's
   request registers. The list side keeps priority. The scheduler offers the
   slot a cycle ahead with a registered ready and holds list dispatch until
   this recovery's done arrives, so the done is never mistaken for a half's.
2. The start handshake hands the OSD its table entry, parity and RNTIs.
3. The per-RNTI results are kept until done. Each waiting member then gets
   the lowest-scoring passing RNTI of its mask, with a cycle each for the
   pick, the member's mask and the two halves of the comparison tree.
   A passing member's record is written whole, with the ``two_path``,
   ``escalated`` and ``rejected`` flags of the list decode.

The budget is checked again while the re-fetch waits, because list
recoveries keep priority and the grant can come after every later list
recovery of the job. The compare of the elapsed count plus the charge
(``fits_q``) is registered in every cycle from the admission until the grant,
and the request (``osdq_sched_recover_valid``) is raised only while it holds.
The compare made in the admission cycle serves the first request cycle, so
an attempt that fits at its grant is requested and timed exactly as with a
single check. The elapsed count steps by one a cycle, so an attempt that
stops fitting never fits again. The queue then withdraws the request without
a grant and handles the decode as one refused at admission: no start, no
attempt counted, and each waiting member read and written back with
``osd_skipped``, or written ABORTED when an abort is pending. The
scheduler's registered ready may be high in the cycle of the withdrawal.
Nothing is taken then, and the scheduler offers the slot again only to a new
request.

In a PBCH job the queue compares the decode's S with ``PBCH_FLOOR`` in the
start cycle, where the OSD takes its acceptance settings, and registers the
result. A winner under the floor is dropped as one that failed the
acceptance rule, so its member keeps the FAIL record of the list decode and
no OSD pass is counted. A PBCH pass goes through the payload stage above,
and its RNTI index and value are 0 because the job's only RNTI is 0 at
index 0.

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
rewrites (``osdq_dup_wr``) update the key, and the CCE range
(``sched_dup_wr_cce``) is taken from the scheduler's write only. When the
job's records are final, the filter walks the PASS records in index order.
For each one it compares the key against all 48 keys in one cycle, which
gives the set of records that would beat it if their payloads are equal.
The row and the lowest of them are read and their payloads compared. A match
rewrites the row with ``duplicate`` and ``kept_index``, and a fold collision
drops that record from the set and reads the row again with the next. A row
takes four cycles and each record read against it five more, when the result
buffer takes each request at once, so 48 PASS records with no duplicate
take about 200 cycles.

The scheduler and the writer never use the same result half at once, because
a half belongs to one job from fetch to status response and the job is
either in the scheduler or in write-back. The result buffer checks this with
an assertion.

Cycle budget
------------

The engine keeps a free-running 32-bit cycle counter and hands the
scheduler two values of it in ``job_ctx_t``:

- ``start_cycle``, the cycle in which the descriptor's read request is
  issued. The status record's cycle count runs from it.
- ``first_beat_cycle``, the cycle in which the soft buffer started the job's
  occasion with its first beat. The engine takes it from ``sbuf_eng_first``,
  one cycle less than the counter at the pulse.

The scheduler counts the job's OSD budget from the later of
``first_beat_cycle`` and the cycle the previous job left it (Decoder
algorithm, section OSD). A first beat that waited in the soft buffer, after
it ended the previous occasion or a skipped job, counts from the cycle it
left the buffer, not the cycle it crossed the port. A job that ended with no
first beat (a skipped occasion or an abort) takes the cycle its stream
ended.

The choice is made in ``rwb_budget_origin``, which keeps the exit cycle and
loads the origin at the hand-off. The counter wraps every 2\ :sup:`32`
cycles (10.1 s), so the difference of the two cycles shows their order only
while they lie less than 2\ :sup:`31` cycles apart. After a longer idle
time, as in a long DRX cycle, a stale exit would be taken as the origin and
every attempt of the next job skipped. The unit therefore keeps a stale
flag, which is set once the counter has moved 2\ :sup:`30` cycles past the
exit and cleared at the next exit. It is also set at reset, when no job has
left. While the flag is set the first beat is the origin, and otherwise the
sign of the 32-bit difference decides.

This is safe because a first beat never precedes the exit by 2\ :sup:`30`
cycles (2.5 s). A job's first beat comes after the previous occasion's last
beat, and the previous job enters the scheduler only after that last beat,
so the first beat can precede the exit by that job's decode time at most.
With every attempt admitted, 48 candidates take under 400,000 cycles. The
job is then handed off when its own occasion ends, while the flag is still
clear. The flag is set when the low 30 bits of the counter equal those of
the exit cycle. Because the counter steps by one every cycle, this first
happens exactly 2\ :sup:`30` cycles after the exit, and an equality costs
less than a subtract.

Note that an occasion whose first beat came before the exit and whose
stream then stalls for more than 2\ :sup:`30` cycles, which only a
disabled stream timeout allows, counts from its first beat. Its origin is
then early by at most the previous job's decode time.

The OSD queue compares every attempt with the budget twice, at its admission
and in the cycle its re-fetch is granted, each time with the elapsed count
of that cycle (OSD queue).

Overlap
-------

The scheduler keeps construction, rate recovery and decoding busy together.
Construction has two slots, so the next pair is built while the current pair
decodes. The channel buffer has two halves, so the next candidate's values
are gathered and recovered while the current candidate decodes. A decode
starts when its slot and half are both ready, and the half is free again at
``dec_sched_done``.

Code construction
-----------------

Code construction (``rwb_code_construct``) keeps the build control, the
code parameters, the CRC rows and the node program and OSD table hook-up.
``rwb_construct_walk`` holds the reliability walk, the information mask and
the position scan, and ``rwb_construct_interleave`` the interleaver
compaction with its even and odd tables, which the scan reads. The walk and
scan take the pair's code as ``construct_code_t`` and hand each scanned pair
of positions back as ``construct_scan_t``.

A build runs in the following steps, one after the other except where noted:

- The code parameters take 4 cycles.
- The reliability walk reads 8 entries of the sequence per cycle, most
  reliable first, and marks positions until K are found. The input
  interleaver is compacted for K in 82 cycles at the same time, and the CRC
  rows and offset are formed one row per cycle.
- The scan takes 2 positions per cycle in ascending order, so N/2 cycles. It
  writes the position words of the slot, the information positions of the
  OSD table, and the class bits of the node program.
  Each scanned position also gets a counted bit, set when it is frozen and
  not pre-frozen by rate matching. Pre-freezing is found again from the
  position through its own two ports of the sub-block table, as the walk
  finds it, and a padding position is counted.
- The node program takes one cycle per node and one more to write the last
  entry. At each step the largest aligned node that starts at the cursor and
  matches a rule is taken, which gives the same program as the top-down split
  of the decoder algorithm. That node is found for every position at once
  when the program starts, from the finished class bits, so each step only
  reads it and moves the cursor. A tree of counts over the counted bits,
  one per aligned block, is read in the same cycle at the chosen size, so
  every node entry takes its ``frozen_count`` with no added step.
- A request with ``osd_write`` then offers its table and waits for it to be
  taken.

The OSD table lists the K information positions in ascending order, each
with its entry, so a padding position appears as FROZEN. Entries past K are
FROZEN at position 0, and bits A and above of every CRC row are 0.

From these step counts we estimate that a pair with N = 512 and K = 164
(48 nodes) builds in about 400 cycles, that is 4 + 82 + 256 + 49 and a cycle
or two between steps. The construction unit bench (``make unit-construct``)
prints the measured build time of each such pair.

A request with ``zero_preset`` (the PBCH pair) starts the offset from 0
instead of the CRC of 24 ones, so the offset stays 0. The code parameters and
the OSD table entry both take it from the same register.

The position port reads the slot's word in the first cycle and looks up
``r_k`` in a table of ``x^(24+d) mod g`` with ``d = A' - 1 - k`` in the
second, so no CRC rows are stored per slot.

Rate recovery
-------------

Rate recovery (``rwb_rate_recovery``) turns the gathered values of one
candidate into the N channel LLRs of a channel-buffer half, or of the OSD
buffer when the request has ``osd`` set. It holds an accumulation array of
32 rows of 16 LLRs of 8 bits (4,096 bits in flops), in which row r holds
``v_16r`` to ``v_16r+15`` in rate-matched order, and it holds the request and
the output word. A request passes these states (``recover_state_e``):

- ``RECOVER_SETUP`` takes one cycle to form N - E for puncturing, the row
  and lane at which ``y_0`` lands, and the shifts for N.
- ``RECOVER_LOAD`` takes one beat a cycle in two stages. The first
  sign-extends the six-bit values, clears the lanes past E, rotates the beat
  so that each value sits in the lane of its k modulo 16, and reads the row
  for a repeated pass. The second writes the row, as the saturating sum for a
  repeated pass and otherwise with the lanes below the rotation taken from
  the previous beat, whose values spilled into this row.
- ``RECOVER_DRAIN`` waits for the last row write, which lands a cycle after
  the last beat.
- ``RECOVER_READ`` reads one block of N/32 positions a cycle, 32 blocks
  whatever N is. Position block q holds k-block ``P^-1(q)``, which a
  32-entry table of the sub-block interleaver gives. The block's punctured values
  (k < N - E) are set to 0, its shortened values (k >= E) to +127, and the
  block is placed in the output word. A word is written once its last block
  is in, so N = 512 writes a word each cycle and N = 32 one every 16 cycles.
- ``RECOVER_FLUSH`` waits for ``rr_sched_done``, which follows the last
  write by a cycle.

Repeated passes over one row are N/16 beats apart, at least two, so the row
read of a repeated pass does not meet the pending write of the same row and no
bypass is needed. With beats at full rate, done comes B + 38 cycles after
the request is taken, where B is the candidate's beat count (7 to 108), so
45 cycles at AL1 and 146 at AL16. ``rr_osd_llr`` shares the address and data
flops of ``rr_dec_llr``, and only the valid differs.

Rate recovery also forms S, the sum of the magnitudes of the request's E soft
values before repetition combining (Decoder algorithm, Early rejection). The
second load stage adds the 16 magnitudes of the registered beat, whose lanes
past E are already 0 and whose rotation leaves the sum unchanged, into a
10-bit beat sum. The next cycle adds that into a 16-bit accumulator, which
``RECOVER_SETUP`` clears. S is complete three cycles after the last beat is
taken, long before the done, so it is simply held on ``rr_sched_done_sum``
and no cycle is added to a recovery. The checker forms its own S from the
beats on ``sbuf_rr`` and compares it at every done, and the construction
unit bench compares it with the model's.

Lanes and paired reads
~~~~~~~~~~~~~~~~~~~~~~

A decoder recovery writes its N LLRs at LLR index ``lane * N`` of the half,
so word w of the codeword goes to word ``lane * N / 16 + w``. The word
offset is formed in ``RECOVER_SETUP`` and added to the output address. An
OSD recovery ignores ``lane`` and writes from word 0.

A two-path group at N = 128 needs four recoveries before it can start, while
the group before it decodes in the other half. The decode unit bench times
a four-lane two-path group at N = 128 at 156 cycles (``make perf``). We
measured four AL1 recoveries (N = 128, E = 108) in the simulator on the
gather and rate recovery alone, in a bench that is not kept in the project
(the figures below were not rerun since), with the soft values ready and each request
offered as soon as the previous one was taken. They took 186 cycles from the
first request to the last done, or 195 when each request waited for the
previous done, so the decoder would have waited for the next group.

Up to N = 256 a block holds at most eight positions, so two blocks fit in one
output word, and ``RECOVER_READ`` now reads blocks 2m and 2m+1 in the same
cycle. The array is split into two banks of 16 rows, even rows in one and
odd rows in the other. For N = 32 to 256 the rows of blocks 2m and 2m+1 are
either the same or differ by 1 or 3, so they never fall in one bank, and
each block is rotated and filled on its own before the two are placed side
by side. The read phase takes 16 cycles for N <= 256 and stays 32 cycles at
N = 512, where a block is already a whole word. Which lanes of a block are
punctured or shortened, the rotation of each block and the place of each
output lane depend only on the blocks read, so they are decided in the
cycle of the read and registered with it. The cycle after the read then
only selects data. Formed there, the block size fanned out to every lane,
and that path missed 2,353 ps by 125 ps in synthesis of the whole design.

.. list-table::
   :header-rows: 1

   * - Case
     - Before
     - After
   * - one AL1 recovery, request to done
     - 48
     - 32
   * - four AL1 recoveries, each offered when the previous is taken
     - 186
     - 122
   * - four AL1 recoveries, each offered after the previous done
     - 195
     - 131
   * - two AL2 recoveries (N = 256), each offered when the previous is taken
     - 108
     - 76
   * - one AL4 or AL16 recovery (N = 512)
     - 68, 149
     - 68, 149

With beats at full rate, done now comes B + 22 cycles after the request is
taken for N <= 256, and B + 38 at N = 512 as before, so four AL1 recoveries
fit in the 156 cycles of a group. Recovery results are unchanged, which we
checked in the simulator against the single-block read over 400 random
requests of every N, mode and lane, OSD included. The test plan's job
without ``adaptive`` went from 22,438 to 22,336 cycles, and the N = 512,
K = 164 candidate stays at 645 cycles.

Reliability sort
----------------

The sorter is a stable counting sort over the 128 magnitude values. One array
of 128 counters serves three passes:

- In the input pass each beat is registered and adds to each bin the number
  of its four lanes that hit it. The beat is also kept in a 512-entry
  magnitude store. The pass takes N/4 cycles at full rate, and 2 more before
  the prefix pass.
- In the prefix pass the eight highest bins take their start ranks in
  descending order each cycle, and the array rotates by eight. The pass
  takes 16 cycles.
- In the placement pass the stored beats are read again in position order. A
  lane takes the next free rank of its bin plus the number of lower lanes of
  the same beat with the same magnitude, so equal magnitudes keep ascending
  position. The pass takes N/4 cycles, and the last ranks are written 4
  cycles later.

With no stalls, done comes N/2 + 22 cycles after the start pulse (278 cycles
for N = 512). The rank table holds 9-bit positions in two halves of 256
entries in flops, because every placement cycle writes four entries.

Decode path
-----------

The decode path walks the node program of its slot. For each node the
sequencer issues the f and g steps from the node's entry stage down to its own
stage, one chunk of 32 values per cycle on all eight path lanes. The steps
that write the node's own stage also carry the node LLRs of every path to the
list manager. After the last chunk of a node other than RATE0 the next step
waits in execute until the list manager places the survivors, and then runs
in the same cycle as the clone command with the new pointers and partial sums
bypassed to it. A RATE0 node never waits, because its partial sums are zero
and its metric update follows in order behind the steps.

The list manager handles a node in four parts:

- Preparation (``rwb_node_prep``) takes three cycles. It forms each path's
  hard decisions and magnitudes, the rank of every lane by (magnitude, lane),
  the sums of the magnitudes of negative and positive LLRs, and the parity.
  It keeps the first eight lanes of the order one-hot with their magnitudes,
  because no node examines more. Its outputs hold until the node ends, so
  the splits read the order there.
- The node start applies the RATE0 sum or the SPC parity penalty to the
  metrics, and sets each slot's origin to itself and its bits to its hard
  decisions.
- Each split takes three cycles. The first adds both children's penalties
  to the metrics and compares all 16 keys, the second counts ranks and
  places the survivors, and the third renormalizes and moves the metric,
  rank, origin and bits of each survivor. The third also reads the next
  split's penalties through each survivor's origin, so the next split starts
  in the following cycle with its penalties in registers.
- The node end sends one clone command for the whole node, with each slot's
  origin as its source and its bits repeated with the node's period. In the
  cycle after, ``rwb_node_end`` gathers the syndromes, payloads and alive
  masks through the same sources and updates them from ``u = x G_m`` and the
  node's position rows in one step. The decode ends a cycle later when every
  path is dead, the decode is rejected or the node was the last.

The splits of a node only move metrics, origins and bits, which are small.
The LLR stages, partial sums, pointers, syndromes and payloads move once per
node, so the lazy pointer copy of the LLR stages is unchanged from a
single-bit decoder. A slot that no survivor names as its origin is free after
the clone.

The position rows of a node are read when its LLRs arrive, one word of four
positions per cycle, and are always in before the node's last split ends
(a REP node reads only the word of its last position). Lanes that were not
read count as frozen.

.. list-table::
   :header-rows: 1

   * - Interface
     - Kind
     - Rule
   * - ``dec_cc_node_req`` / ``cc_dec_node``
     - read port
     - node entry of (slot, index) one cycle later, requested ahead of use
       and dropped after the entry with ``last``
   * - ``dec_cc_pos_req`` / ``cc_dec_pos``
     - read port
     - four positions with their rows two cycles later
   * - ``ld_lm_node``
     - pulse
     - one chunk of node LLRs of every path, for each step that writes the
       node's own stage
   * - ``lm_ld_clone``
     - pulse
     - per slot its source slot and decided bits at a node end. Reads as the
       identity with zero bits at every other cycle
   * - ``lm_ld_stop``
     - pulse
     - every path is dead at a node end. The sequencer and datapath flush

A RATE0 node costs only its steps. Any other node costs its steps, one cycle
for the node event, three for preparation, three per split and one for the
node end, so an N = 512, K = 164 candidate (48 nodes, 126 steps and 112
splits) decodes in 645 cycles from start to verdict (``make perf``).

Two-path lanes in the list manager
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A two-path decode (``crc_list_start.two_path``) splits the eight slots into
four lanes, lane g being slots 2g and 2g+1. Each used lane starts with one
path in slot 2g, of metric 0, syndrome 0 and alive mask ``lane_mask[g]``. The
slots of an unused lane stay inactive with their enables off for the whole
decode. The lanes share the node program, the node steps and ``seen``,
because a group holds decodes of one code.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``crc_lm_start_two_path``
     - 1
     - the decode runs in lanes of two slots
   * - ``crc_lm_start_lane_valid``
     - 4
     - lanes in use
   * - ``crc_lm_start_lane_mask``
     - 4 x 8
     - start alive mask of each lane
   * - ``lm_ld_lane_hold``
     - 4
     - lane ended or unused. Its slots take identity clones with zero bits
   * - ``lm_crc_final_early``
     - 4
     - lane ended early. Only bit 0 is used at eight paths
   * - ``lm_crc_offset``
     - 4 x 20
     - accumulated offset of each lane. Only entry 0 is used at eight paths,
       and the other entries stay at 0

Selection works on the same 16 keys as at eight paths. A compare between
children of two lanes is forced to "not ahead" by a lane term that is
decoded from ``two_path`` at the start, so a child's count of children ahead
is its rank within its lane. The term comes from flops and enters the last
gate of the compare, so the metric add and compare cycle has no extra level.
The first ``min(2P, 2)`` children of each lane survive as its ranks 0 and 1.
The child ahead of its sibling keeps its parent's slot, as at eight paths.
A lane then has at most one other survivor and at most one free slot, and
that survivor takes that slot, so every clone source lies within its lane.
This lane placement is formed beside the list placement and selected after
it, which keeps the lane terms off the free-slot chain.

At two paths REP, RATE1 and SPC nodes all take one split. RATE1 splits on
``σ_0`` and SPC on ``σ_1``, after the parity correction on ``σ_0``. RATE0
nodes are handled as at eight paths. After each split every running lane
subtracts the metric of its own new rank 0 from its survivors and adds it to
its own offset, which saturates at 2\ :sup:`20` - 1.

The alive masks are updated at each node end for every slot as before, and
``rwb_node_end`` also reports which lanes are left with no live path. A
running lane whose two paths are dead then ends early. Its bit of
``lm_crc_final_early`` and of ``lm_ld_lane_hold`` rise two cycles after the
clone command of that node, the cycle in which ``lm_ld_stop`` would come.
From then on its metrics, ranks, live bits, offset, syndromes, alive masks
and payloads hold, its children take no part in selection, and its slots get
identity clones. The other lanes run on. Because the last lane to end leaves
every path dead, the decode ends by the eight-path rule: early, with
``lm_ld_stop``, when every used lane has ended early, and otherwise at the
last node. ``lm_crc_final`` pulses once in either case, and every lane is
held from then until the next start.

With one split a node could end seven cycles after its node event, but the
position rows of a RATE1 or SPC node of size m take ``m / 4`` words, and the
last of them is in ``4 + m / 4`` cycles after the event. The node end
therefore waits for the node's last row word, one cycle for a 16-wide node
and five for a 32-wide node. Without the wait, the unread positions would
count as frozen and drop payload and CRC bits. At eight paths these nodes
split often enough that the rows are always in first.

A RATE0 node costs only its steps at two paths. Any other node costs its
steps and eight cycles (node event, preparation, one split and node end),
plus the row wait of a 16- or 32-wide RATE1 or SPC node. Eight-path decodes
keep their cycle counts.

Early rejection in the list manager
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An eight-path decode whose start has ``early_reject`` set is tested at each of
its node ends against a limit that grows with the node program. The CRC check
forms the test flag and two products from its start register. The flag is set
only for an eight-path decode with the bit and a ``BASE`` other than 0xFFFF,
and it is registered while the start waits in ``CHECK_DRAIN`` so that it is
ready with the launch. The products are ``S * BASE`` and ``S * SLOPE``, 32
bits each. A 16 x 16 multiply in one cycle missed the clock in synthesis of
the decode path, so each is split in two stages. Each byte of the field is
multiplied by each byte of S in ``CHECK_DRAIN``, and the four partial
products are added in the cycle of the launch. Both products are ready a
cycle after the launch.

The list manager keeps its own guard: it ignores the flag of a two-path
start, so no two-path decode is rejected whatever the CRC check sends. It
takes the products a cycle after the start and sets the 42-bit limit to
``S * BASE * 2**6``. Each node's ``frozen_count`` comes with the last chunk of
its leaf event. Each of its bits masks both halves of ``S * SLOPE`` as the
count is registered, the masked rows are summed into the two halves of the
product in the next cycle, and both halves are added to the limit in the
cycle after, so the limit of node j is ready three cycles after the node's
LLRs. The rows are registered because in synthesis the load of each count
bit, and the product in one cycle, missed the clock. The limit's add is
written as a carry-save layer and a prefix carry, because synthesis turned
the plain sum into a ripple carry that missed it too. A node end comes at
least five cycles after them, and the next node's LLRs only after its
clone, so the compare always sees ``S * (BASE * 2**6 + SLOPE * F_j)``.
The first leaf event may come in the cycle after the start, which still
finds both products in place. The limit needs 42 bits because ``F_j`` is
at most 512, so it never wraps. The add saturates all the same, so the
limit only grows whatever counts arrive, which the proofs use, and
``a_reject_limit_no_wrap`` checks in simulation that the saturation is
never reached.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``crc_lm_start_reject``
     - 1
     - the decode is tested, ignored at two paths
   * - ``crc_lm_start_reject_base``
     - 32
     - ``S * BASE``, valid in the cycle after ``crc_list_start_valid``
   * - ``crc_lm_start_reject_slope``
     - 32
     - ``S * SLOPE``, valid in the cycle after ``crc_list_start_valid``
   * - ``ld_lm_node.frozen_count``
     - 10
     - counted frozen positions of the node, with every chunk
   * - ``lm_crc_final_rejected``
     - 1
     - the decode was rejected, valid with ``lm_crc_final`` and held until
       the next start

Each node end registers whether the offset is over bits 41:22 of the limit,
which is the exact test because the offset is an integer. The offset is final
once the node's last split has placed its survivors, so this flag is ready a
cycle before the alive masks. In the cycle after the clone command the decode
ends when the flag is set, exactly as it ends when every path is dead:
``lm_ld_stop`` rises, ``lm_crc_final_early`` is set and the sequencer and
datapath flush. ``lm_crc_final_rejected`` is set as well, also when every
path is dead at the same node end. The last node end is tested like the
others. A RATE0 node has no node end, but it never changes the offset and the
limit only grows, so no rejection is missed. Its count still enters the
limit of the next node end.

The flag, products and limit change nothing else, so a decode that is not
rejected takes the same cycles as without the test, and a rejected decode
ends in the cycle in which an all-dead end at the same node would. With
``SLOPE`` = 0 the limit stays at ``S * BASE * 2**6`` and the test is release
1.2's ratio test.

CRC check
---------

The CRC check (``rwb_crc_check``) starts and ends each decode and answers
the member queries. The syndromes and alive masks are updated at each node
end in ``rwb_node_end``, so this unit only reads the final list from the
list manager: the metric, rank, live bit, alive mask and payload of each
slot, and the decode's offset. These hold until the next start. Its states
(``check_state_e``) are:

- ``CHECK_IDLE`` and ``CHECK_RESULTS`` take a start. A start taken in
  ``CHECK_RESULTS`` waits in ``CHECK_DRAIN`` for the queries in flight,
  because they read the list that the start clears. The start then goes to
  the list decoder and the list manager (``crc_list_start``).
- ``CHECK_RUN`` lasts until the list manager reports the final list
  (``lm_crc_final``). In that cycle each live slot counts the live slots
  ahead of it by (metric, rank), which gives its place in the final order,
  or takes its rank after an early end.
- ``CHECK_RANK`` registers the metrics at places 0 and 1, and
  ``dec_sched_done`` follows.
- ``CHECK_RESULTS`` takes one member query a cycle.

A query runs in two stages. The first finds the paths whose alive mask meets
the member's mask, the first of them in the final order, and their count.
The second takes the lowest matched RNTI index and the number of matches,
adds the offset to the metric with saturation and forms the confidence. The
result is registered, so ``dec_sched_result`` comes three cycles after its
query is taken. The RNTIs and a payload mask of A bits are registered with
the start, so a result needs no look-up.

After a rejected decode (``lm_crc_final_rejected``) the first stage registers
no match and a zero metric at place 0, so every member gets FAIL with
payload, confidence, RNTI fields and ``multiple_match`` at 0, and the second
stage's sum gives ``min(65535, offset)`` as the metric. The result carries
``rejected``, with the same three-cycle latency.

PBCH floor
~~~~~~~~~~

For a start with ``pbch`` the CRC check compares S with ``pbch_floor`` in
``CHECK_DRAIN`` and keeps one verdict per lane. An eight-path decode uses
``soft_sum``, and lane g of a two-path decode uses ``lane_soft_sum[g]``. A
query takes its lane's verdict in the first stage, and a verdict under the
floor masks every path out of the match. The member then gets the FAIL
record of an unmatched member, with ``min(65535, offset + metric(0))`` and
confidence 0. The escalation verdict reads the alive masks, not the floor,
so it is unchanged. Without ``pbch`` every verdict passes and no query
changes.

Two-path lanes in the datapath and CRC check
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The lanes of a two-path decode run in lockstep on one node sequence, because
the decodes of a group share their code. The sequencer does not know the
list size, since the number of splits is the list manager's.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``crc_ld_start_two_path``
     - 1
     - the decode runs in lanes of two slots
   * - ``crc_ld_start_lane``
     - 2
     - region of the half that an eight-path decode reads
   * - ``lm_ld_lane_hold``
     - 4
     - lane ended or unused
   * - ``dec_sched_done_escalate``
     - 4
     - escalation verdict of each lane, valid with ``dec_sched_done``
   * - ``sched_dec_member_lane``
     - 2
     - lane whose final list answers the query

**Root reads.** Only the root steps read the channel half, so each lane has
its own root operand registers. Lane g of a two-path decode reads at LLR
index g * N. An eight-path decode reads at ``lane * N`` through lane 0, and
the other lanes load lane 0's operands. Lane 0's base word and the N/64 word
distance to the upper operand are registered at the start. The base is a
multiple of N/32 words and a root chunk stays below N/64, so the word
addresses are formed with OR and the read stage has no adder. Lanes 1 to 3
read only at N = 256 and below, within their own regions, so their word muxes
cover only the few words they can reach (N = 256 has lane 1 only). At N = 32
the two operands are the two 16-value groups of the lane's word.

**Held lanes.** The hold of each lane is registered in the list decoder and
cleared by a start. From the cycle after ``lm_ld_lane_hold[g]`` rises, slots
2g and 2g+1 write no small stage, bank word, partial sum, decision or
pointer, and the lane loads no root operand. Their execute results are then
stale, which is harmless because a held lane's results are never stored and
its clones are the identity.

**Final order.** At two paths a slot counts only the live slot of its own
lane ahead of it by (metric, rank), and a lane that ended early keeps its
rank order. The places are registered in the ranking cycle as at eight paths.
Places 0 and 1 and the one-path flag are kept for each lane, and at eight
paths every lane entry sees the whole list and only entry 0 is read.

**Escalation verdict.** The verdict is formed in ``CHECK_RANK``, so it is
registered with ``dec_sched_done``. Each slot's sum of its lane's offset and
its metric is registered with the places, so the ranking cycle only compares
the sums with ``esc_threshold`` and picks the one at the lane's place 0. A
threshold of 65,535 passes every sum, which stands for the saturation of the
sum. Lane g escalates when all of these hold:

- the decode is a two-path decode and ``lane_valid[g]`` is set;
- no live slot of the lane has a non-empty alive mask;
- ``min(65535, offset[g] + metric at place 0)`` is at most
  ``esc_threshold``.

Eight-path decodes and unused lanes give 0.

**Member queries.** The lane of a query is registered with its mask, forced to
0 at eight paths, together with a slot mask of the lane. The first stage
meets only slots of that mask and also registers the lane's offset, its
metrics at places 0 and 1 and its one-path flag. The second stage therefore
has the same adder and subtractor as at eight paths, and a lane that holds one
path gives confidence 4,095. Results still come three cycles after the query.

**Escalation start.** ``sched_dec_start_ready`` is high in the cycle of
``dec_sched_done``. A start that the scheduler offers in the next cycle moves
to ``CHECK_DRAIN``, launches in the cycle after and reaches the list units
(``crc_list_start``) three cycles after ``dec_sched_done``. Queries in flight
still delay the launch as at eight paths, so the scheduler must query the
members of the lanes that keep their results before it starts an escalation.
An escalated N = 512, K = 164 candidate takes 1,063 cycles in the decode unit
bench from its two-path start to its eight-path verdict, and the eight-path
candidate alone still takes 645.

OSD table store
---------------

``rwb_osd_table_store`` keeps the OSD tables (``osd_table_t``) of the pairs
that construction builds for OSD. It has 40 entries, 20 for each job parity,
so two held jobs never share one. An entry is 10 words of 256 bits in one
single-port SRAM. Word ``i`` holds bits ``256*i`` to ``256*i+255`` of the
packed table, and the unused top of word 9 is 0. Entry ``e`` of parity ``p``
starts at word ``10*(20*p + e)``.

.. list-table::
   :header-rows: 1

   * - Interface
     - Kind
     - Rule
   * - ``cc_otab_wr`` with ``cc_otab_wr_dest``
     - valid/ready
     - one table into (entry, parity), entry 0 to 19. The words are written
       from the port while valid is held, and ready comes with the last word
   * - ``osd_otab_req``
     - valid/ready
     - reads the table of (entry, parity). Ready follows the grant by one
       cycle
   * - ``otab_osd_word``
     - pulse
     - words 0 to 9 of the requested table on consecutive cycles, with
       ``otab_osd_word_index``. Word 0 comes in the cycle after the request
       is taken

A write and a read never overlap. When both wait, the side that did not go
last goes first, so each waits for at most one operation of the other (21
cycles). A read accepted after a write's handshake sees the new table, and a
write accepted after a read's last word does not change it. The store keeps
its SRAM through a reset, but a write cut by a reset leaves its entry
undefined.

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
       (``sched_osd_start_parity``), the RNTIs and the attempt mask
   * - ``regs_osd_accept``
     - level
     - the ten threshold and floor pairs from the registers, of which the
       attempt registers its class's pair when word 0 arrives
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
cycles from the start handshake. Over the 331 attempts of the OSD unit bench
(``make unit-osd``) the longest took 4,600 cycles (N = 512, R = 8) and the
smallest margin to the bound was 389 cycles. By the cycle counts above, the
table load and the sort take about 290 cycles at N = 512 before the first
pass starts.

Each unit was synthesized alone at 2,353 ps at the slow corner, and the
whole engine as one unit (``make synth UNIT=NAME``). These figures were
last given on commit 7561ade and were not rerun after the OSD class table
and the message row parameter changed the engine's RTL. The layout of
``rwb_osd`` on the present RTL is in the README.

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

Result buffer
-------------

The result buffer (``rwb_result_buffer``) holds two halves of 48 records of
256 bits, one for each parity, each in a single-port SRAM. Four units use
it:

.. list-table::
   :header-rows: 1

   * - Port
     - Kind
     - Use
   * - ``sched_rbuf_wr``
     - write, always taken
     - each record of the job, once
   * - ``osdq_rbuf_req``
     - valid/ready, read or write
     - OSD results and skips of failed members, and the abort sweep
   * - ``dup_rbuf_req``
     - valid/ready, read or write
     - payload reads and duplicate rewrites
   * - ``wr_rbuf_rd``
     - read, always taken
     - write-back of the job in the other half

A scheduler write wins over both updates, and the OSD queue wins over the
filter, although the two do not work on one job at the same time. The two
update readies are decoded from ``sched_rbuf_wr_valid`` and
``osdq_rbuf_req_valid`` without a flop. Both are flops in the units that drive
them, so the path is short.

The writer's reads are not arbitrated against the updates. The scheduler
side and the writer use different halves, because the job in the scheduler
and the job in write-back have different parities, and the checker asserts
this. If they met on one half, the update would take the port and the writer
would read the wrong row. Read data comes a cycle after the read and holds
until the next read of that half. The OSD queue and the filter share one
read select, which is safe because the filter runs only once the queue is
idle.

Result writer
-------------

The result writer (``rwb_result_writer``) writes one job at a time, through
the states ``WR_IDLE``, ``WR_RECORDS``, ``WR_STATUS_AW`` and
``WR_STATUS_RESP``. It holds the job's status record, status address and
start cycle, a four-entry FIFO of prefetched records (256 bits each) and a
four-entry FIFO of bursts whose address has been taken (status flag and last
beat index).

- Records are read from the job's half one a cycle while fewer than four
  are in flight or queued, so the record FIFO cannot overflow.
- A record burst is loaded into AW when the AW register is free and fewer
  than four bursts wait for their W beats. Its length is the least of 16
  beats, the beats left and the beats to the next 4 KiB boundary.
- A burst enters the burst FIFO at its AW handshake, so W never leads AW. W
  sends each record as two beats, low half first, one beat a cycle while
  ``m_axi_wready`` is high.
- ``m_axi_bready`` is high from the first cycle after reset. Responses before
  the status AW count down the open record bursts, at most seven, and an
  error response sets the job's ``WRITE_ERROR``.
- The status AW is loaded once all record AWs have been taken and all
  record responses have arrived. The cycle count is taken in its first valid
  cycle, from ``eng_wr_cycle`` and ``start_cycle``, and the status record
  follows as one burst of two beats.
- ``wr_eng_done`` follows the status response, with both error flags and
  the parity.

The next burst's address is formed beside the length logic. Its page number
is incremented in parallel and picked by the carry out of the beat offset,
so the burst length does not feed a carry chain as wide as the address.
