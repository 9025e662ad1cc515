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
tries the next. A job costs two cycles per PASS record plus about six per
payload read, far below the write-back.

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
