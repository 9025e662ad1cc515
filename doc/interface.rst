Interface
=========

The block takes one job per PDCCH monitoring occasion. Software places a
256-byte descriptor in a ring in memory and writes the ring's tail index. The
block fetches the descriptor, receives the occasion's soft values on the
stream port, decodes every candidate and writes one 32-byte record per
candidate and then one 32-byte status record to memory. The ring's head index
then advances and the interrupt is raised.

Everything runs on ``clk``. All multi-byte fields in memory are little-endian,
and bit 0 of a word is its least significant bit.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Notes
   * - ``clk``
     - in
     - 1
     - 425 MHz
   * - ``rst_n``
     - in
     - 1
     - asynchronous assert, release synchronized inside
   * - ``s_axil_awaddr``, ``s_axil_awvalid``, ``s_axil_awready``
     - in, in, out
     - 12, 1, 1
     - register write address
   * - ``s_axil_wdata``, ``s_axil_wstrb``, ``s_axil_wvalid``, ``s_axil_wready``
     - in, in, in, out
     - 32, 4, 1, 1
     - register write data
   * - ``s_axil_bresp``, ``s_axil_bvalid``, ``s_axil_bready``
     - out, out, in
     - 2, 1, 1
     - always OKAY
   * - ``s_axil_araddr``, ``s_axil_arvalid``, ``s_axil_arready``
     - in, in, out
     - 12, 1, 1
     - register read address
   * - ``s_axil_rdata``, ``s_axil_rresp``, ``s_axil_rvalid``, ``s_axil_rready``
     - out, out, out, in
     - 32, 2, 1, 1
     - always OKAY
   * - ``s_axis_tdata``, ``s_axis_tvalid``, ``s_axis_tready``
     - in, in, out
     - 128, 1, 1
     - soft values, lane i in ``tdata[8i+5:8i]``
   * - ``s_axis_tlast``
     - in
     - 1
     - last beat of an occasion
   * - ``s_axis_tuser``
     - in
     - 9
     - [0] first beat of an occasion, [8:1] occasion number on that beat
   * - ``m_axi_awid``, ``m_axi_awaddr``, ``m_axi_awlen``, ``m_axi_awsize``,
       ``m_axi_awburst``, ``m_axi_awvalid``, ``m_axi_awready``
     - out (ready in)
     - ``ID_W``, ``ADDR_W``, 8, 3, 2, 1, 1
     - record and status writes
   * - ``m_axi_wdata``, ``m_axi_wstrb``, ``m_axi_wlast``, ``m_axi_wvalid``,
       ``m_axi_wready``
     - out (ready in)
     - 128, 16, 1, 1, 1
     - full strobes on every beat
   * - ``m_axi_bid``, ``m_axi_bresp``, ``m_axi_bvalid``, ``m_axi_bready``
     - in (ready out)
     - ``ID_W``, 2, 1, 1
     - write responses
   * - ``m_axi_arid``, ``m_axi_araddr``, ``m_axi_arlen``, ``m_axi_arsize``,
       ``m_axi_arburst``, ``m_axi_arvalid``, ``m_axi_arready``
     - out (ready in)
     - ``ID_W``, ``ADDR_W``, 8, 3, 2, 1, 1
     - descriptor reads
   * - ``m_axi_rid``, ``m_axi_rdata``, ``m_axi_rresp``, ``m_axi_rlast``,
       ``m_axi_rvalid``, ``m_axi_rready``
     - in (ready out)
     - ``ID_W``, 128, 2, 1, 1, 1
     - descriptor data
   * - ``irq``
     - out
     - 1
     - level, the OR of the enabled bits of ``IRQ_STATUS``, registered, so
       it follows them one cycle later

The parameters are ``ADDR_W`` (default 40) and ``ID_W`` (default 4). Every
AXI4 transfer uses ID 0, ``AxSIZE`` = 4 (16 bytes) and INCR bursts of at most
16 beats. No burst crosses a 4 KiB boundary. The master may have several write
bursts outstanding, and a descriptor read is one 16-beat burst.

The split of a job's records into bursts is fixed. The first burst starts at
``result_addr``, and each burst takes 16 beats (eight records) or fewer where
the job's last record or the next 4 KiB boundary comes first. The next burst
starts where the previous one ended. Because ``result_addr`` is 32-byte
aligned, no record is split between two bursts. The status record is one
burst of two beats. The W beats of a burst are sent only after its AW
handshake.

The stream carries 6-bit two's complement soft values. Bits 7:6 of each byte
are ignored. A positive value means bit 0. An occasion of ``num_cce`` CCEs is
``108*num_cce`` values in CCE order, 16 per beat, so it takes
``ceil(108*num_cce/16)`` beats and the last beat may carry 4, 8 or 12 valid
lanes (the low lanes). ``tuser[0]`` is set on the first beat of an occasion
and ``tlast`` on its last beat. On the first beat ``tuser[8:1]`` carries the
occasion's 8-bit sequence number, and on other beats it is ignored.

Registers
---------

The register window is 4 KiB on AXI4-Lite with 32-bit data. Writes honour
``wstrb`` byte by byte. Reads of unlisted offsets return 0, writes to them and
to read-only registers are ignored, and every response is OKAY. The slave
serves one read and one write at a time. Address bits 1:0 are ignored.

AW and W may arrive in either order or in the same cycle. A write takes
effect in the cycle after both have been accepted, so the register holds the
new value from the following cycle, in which B also becomes valid. The read
and write channels are independent. A read returns the register state of the
cycle after its AR handshake. A read accepted in the same cycle as the later
of a write's AW and W handshakes, or earlier, therefore returns the value
before that write, and a read accepted in any later cycle returns the written
value.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x52574231
     - block identifier
   * - 0x004
     - ``CTRL``
     - RW
     - 0
     - [0] ``ENABLE``, [1] ``ABORT`` (write 1, reads 0)
   * - 0x008
     - ``STATUS``
     - RO
     - 1
     - [0] ``IDLE``, [1] ``HALTED``, [3:2] ``JOBS_HELD`` (0 to 2)
   * - 0x010
     - ``RING_BASE_LO``
     - RW
     - 0
     - [31:8] ring base address bits 31:8, bits 7:0 read 0
   * - 0x014
     - ``RING_BASE_HI``
     - RW
     - 0
     - [ADDR_W-33:0] ring base address bits ADDR_W-1:32
   * - 0x018
     - ``RING_SIZE``
     - RW
     - 0
     - [3:0] log2 of the number of ring entries (1 to 32,768 entries).
       With 0 the ring is always empty and no descriptor is fetched
   * - 0x01C
     - ``RING_HEAD``
     - RO
     - 0
     - [15:0] index of the next descriptor to complete
   * - 0x020
     - ``RING_TAIL``
     - RW
     - 0
     - [15:0] index one past the last posted descriptor
   * - 0x024
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] ``JOB_DONE``, [1] ``ERROR``, [2] ``STREAM``, [3] ``MALFORMED``
   * - 0x028
     - ``IRQ_ENABLE``
     - RW
     - 0
     - same bits as ``IRQ_STATUS``
   * - 0x02C
     - ``STREAM_TIMEOUT``
     - RW
     - 0
     - [23:0] cycles without a beat inside an occasion, 0 turns it off
   * - 0x030
     - ``ERROR``
     - RO
     - 0
     - [3:0] error code, [31:16] ring index of the offending descriptor
   * - 0x040
     - ``CNT_JOBS``
     - RO
     - 0
     - jobs whose status record was written
   * - 0x044
     - ``CNT_RECORDS``
     - RO
     - 0
     - candidate records written
   * - 0x048
     - ``CNT_PASSES``
     - RO
     - 0
     - records with outcome PASS
   * - 0x04C
     - ``CNT_MALFORMED``
     - RO
     - 0
     - jobs completed as MALFORMED
   * - 0x050
     - ``CNT_STREAM_ERRORS``
     - RO
     - 0
     - jobs completed with any stream flag set
   * - 0x054
     - ``CNT_OSD_ATTEMPTS``
     - RO
     - 0
     - OSD attempts started
   * - 0x058
     - ``CNT_OSD_PASSES``
     - RO
     - 0
     - candidates passed by OSD
   * - 0x05C
     - ``CNT_ESCALATIONS``
     - RO
     - 0
     - decodes escalated from two to eight paths
   * - 0x060
     - ``CNT_REJECTIONS``
     - RO
     - 0
     - eight-path decodes ended by early rejection
   * - 0x080 + 8c
     - ``OSD_THRESHOLD[c]``
     - RW
     - see below
     - [15:0] acceptance fraction of class c, unsigned 0.16
   * - 0x084 + 8c
     - ``OSD_FLOOR[c]``
     - RW
     - see below
     - [19:0] minimum total magnitude of class c
   * - 0x100 + 4c
     - ``ESC_THRESHOLD[c]``
     - RW
     - see below
     - [15:0] largest best metric at which a failed two-path decode of
       class c escalates
   * - 0x140 + 4r
     - ``REJECT_THRESHOLD[r]``
     - RW
     - see below
     - [15:0] ``BASE``, unsigned 0.16, [31:16] ``SLOPE``, unsigned 0.22,
       of rejection class r (0 to 19)
   * - 0x190
     - ``PBCH_FLOOR``
     - RW
     - see below
     - [15:0] smallest ``S`` at which a PBCH block can pass

Counters
~~~~~~~~

Counters are 32 bits, wrap, and are cleared only by reset. They move once
per job, all in the same cycle, when the job's status record has its write
response. Each then adds what the job's status record reports, so between
jobs the counters always agree with the status records written since the
reset. Nothing is counted while a job runs: an OSD attempt, a record's write
response or a PASS record adds nothing until the job's status write has been
answered.

.. list-table:: What a job adds to each counter
   :header-rows: 1

   * - Counter
     - Added at the job's end
   * - ``CNT_JOBS``
     - 1, whatever the completion
   * - ``CNT_RECORDS``
     - ``num_cand`` as decoded (status word 1, bits [23:16]), 0 for
       MALFORMED
   * - ``CNT_PASSES``
     - PASS records (status word 2, bits [7:0]), 0 for MALFORMED
   * - ``CNT_MALFORMED``
     - 1 for completion MALFORMED, else 0, so an aborted job with a
       malformed header is not counted
   * - ``CNT_STREAM_ERRORS``
     - 1 if the status record has any of the stream flags ``UNDERRUN``,
       ``TIMEOUT``, ``OVERRUN`` and ``SYNC`` and the job's header passed its
       checks, else 0. ``WRITE_ERROR`` is not counted
   * - ``CNT_OSD_ATTEMPTS``
     - OSD attempts (status word 2, bits [15:8]), 0 for MALFORMED
   * - ``CNT_OSD_PASSES``
     - OSD passes (status word 2, bits [23:16]), 0 for MALFORMED
   * - ``CNT_ESCALATIONS``
     - escalations (status word 4, bits [23:16]), 0 for MALFORMED and for
       a job without ``adaptive``
   * - ``CNT_REJECTIONS``
     - rejections (status word 4, bits [31:24]), 0 for MALFORMED and for
       a job without ``early_reject``

A job whose header failed its checks adds 0 to the counts of records,
passes and OSD attempts and passes, also when it ends ABORTED.

The cycles are counted from the one in which the status record's write
response is taken (``m_axi_bvalid`` and ``m_axi_bready`` both high), as
cycle 0:

- ``RING_HEAD`` holds the advanced index from cycle 2.
- The counters and ``IRQ_STATUS.JOB_DONE``, ``STREAM`` and ``MALFORMED``
  hold their new values from cycle 3.
- A register read returns the values held in the cycle after its AR
  handshake. A read whose AR handshake is in cycle 2 or later therefore
  returns the new counts, and one in cycle 1 returns the new head with the
  old counts.

An aborted job adds what its status record reports, in the same cycles: its
records, including the ABORTED ones, its PASS records and OSD passes, an
abandoned OSD attempt as one attempt, its escalations whose eight-path
decode ended (an escalation cut by the abort adds nothing) and its rejected
decodes. A reset clears every counter, and a job
that the reset cuts, in write-back or earlier, adds nothing, even where some
of its records reached memory.

OSD acceptance
~~~~~~~~~~~~~~

The OSD accepts or rejects its winner with the threshold and floor of the
candidate's code class (acceptance rule in ``doc/decoder.rst``). The class,
0 to 9, depends only on the aggregation level and the DCI size A:

.. code-block:: text

   c = 2 * log2(AL) + (A > 40 ? 1 : 0)

.. list-table:: OSD acceptance table and reset values
   :header-rows: 1

   * - Class
     - AL
     - A
     - ``OSD_THRESHOLD[c]`` offset
     - ``OSD_FLOOR[c]`` offset
     - Reset threshold
     - Reset floor
   * - 0
     - 1
     - 1 to 40
     - 0x080
     - 0x084
     - 3,776
     - 128
   * - 1
     - 1
     - 41 to 56
     - 0x088
     - 0x08C
     - 1,344
     - 128
   * - 2, 3
     - 2
     - 1 to 40, 41 to 56
     - 0x090, 0x098
     - 0x094, 0x09C
     - 11,264, 8,576
     - 128
   * - 4, 5
     - 4
     - 1 to 40, 41 to 56
     - 0x0A0, 0x0A8
     - 0x0A4, 0x0AC
     - 18,048, 16,128
     - 128
   * - 6, 7
     - 8
     - 1 to 40, 41 to 56
     - 0x0B0, 0x0B8
     - 0x0B4, 0x0BC
     - 19,136, 17,344
     - 128
   * - 8, 9
     - 16
     - 1 to 40, 41 to 56
     - 0x0C0, 0x0C8
     - 0x0C4, 0x0CC
     - 19,456, 17,792
     - 128

The reset values are the settings that the OSD target run recommends, so a
block whose software never writes the table accepts OSD winners at the
false-alarm target. Each is chosen on the longest DCI of its class (40 or
56 bits) with eight RNTIs, as the largest threshold that keeps a tuning set
of noise-only candidates within half the limit of one false alarm in
10,000, and the limit itself is checked on fresh candidates (Quantization,
OSD). A shorter DCI of the same class
raises fewer false alarms at the same threshold.

An attempt takes its class's threshold and floor once, a few cycles after it
starts, when its code parameters arrive from the OSD table store, and uses
them for every RNTI of the attempt. A write therefore takes effect as
follows:

- A write whose B response came before software posted the job applies to
  every attempt of that job.
- A write that lands while an attempt of its class is running applies
  either to that attempt or from the next attempt of the class on.
- Threshold and floor are separate registers, so an attempt that starts
  while software is between the two writes can take the new threshold with
  the old floor.
- An attempt never changes its threshold or floor once it has taken them.

Software that needs exact settings for a job writes the table while
``STATUS.IDLE`` is set, or before it posts the job.

Escalation thresholds
~~~~~~~~~~~~~~~~~~~~~

``ESC_THRESHOLD[c]`` decides, for a job with ``adaptive`` set, which failed
two-path decodes of class c are decoded again with eight paths (Decoder
algorithm, Adaptive list escalation). The class is that of the OSD table.
The reset values are the recommended settings, each the smallest threshold
at which adaptive decoding loses at most one frame in 1,000 that eight-path
decoding decodes, on the model's trials at the SNRs of eight-path
decoding's 1% and 10% block error rates for the smallest and the test size
of the class, at the nominal soft-value scale and at twice it (``make
esc-thresholds``). The best metric grows with the scale, so at the nominal
scale alone about half of each value would do.

.. list-table::
   :header-rows: 1

   * - Class c
     - Level
     - A
     - Offset
     - Reset
   * - 0, 1
     - 1
     - 1 to 40, 41 to 140
     - 0x100, 0x104
     - 155, 66
   * - 2, 3
     - 2
     - 1 to 40, 41 to 140
     - 0x108, 0x10C
     - 448, 308
   * - 4, 5
     - 4
     - 1 to 40, 41 to 140
     - 0x110, 0x114
     - 1,128, 923
   * - 6, 7
     - 8
     - 1 to 40, 41 to 140
     - 0x118, 0x11C
     - 1,826, 1,557
   * - 8, 9
     - 16
     - 1 to 40, 41 to 140
     - 0x120, 0x124
     - 2,654, 2,300

A group of decodes takes the thresholds of its class once, in the cycle its
two-path decode starts, so a write whose B response came before software
posted the job applies to every decode of that job, and a write during an
adaptive job's decoding applies from a group whose two-path decode starts
after the write, which depends on timing. Software that needs exact
settings writes them while ``STATUS.IDLE`` is set, or before it posts the
job.

Rejection thresholds
~~~~~~~~~~~~~~~~~~~~

``REJECT_THRESHOLD[r]`` decides, for a job with ``early_reject`` set, when
an eight-path decode of rejection class r is ended as noise (Decoder
algorithm, Early rejection). The class depends on the aggregation level and
the padded DCI size ``A' = max(A, 12)``:

.. code-block:: text

   r = 4 * al_log2 + band(A'),  band = 0 (12 to 24), 1 (25 to 40),
                                       2 (41 to 72), 3 (73 to 140)

A decode is rejected at a node end where its accumulated offset, times
2\ :sup:`22`, exceeds ``S * (BASE * 2**6 + SLOPE * F_j)``. ``BASE`` is an
unsigned fraction with 16 fraction bits and ``SLOPE`` one with 22, so
``BASE`` = 65,536 would be a ratio of 1 and ``SLOPE`` = 4,194,304 a ratio of
1 per counted frozen position. ``BASE`` = 0xFFFF turns the test off for its
class, whatever ``SLOPE`` holds, and ``SLOPE`` = 0 gives release 1.2's
constant ratio. The reset values are the recommended settings of ``make
reject-thresholds``.

.. list-table::
   :header-rows: 1

   * - Level
     - Classes (bands 0 to 3)
     - Offsets
     - Reset ``BASE``
     - Reset ``SLOPE``
   * - 1
     - 0 to 3
     - 0x140 to 0x14C
     - 3,988, 933, 1,356, 269
     - 8,226, 6,500, 4,058, 4,058
   * - 2
     - 4 to 7
     - 0x150 to 0x15C
     - 242, 2,638, 3,449, 1,378
     - 11,713, 6,500, 4,058, 2,533
   * - 4
     - 8 to 11
     - 0x160 to 0x16C
     - 3,496, 5,002, 3,544, 3,525
     - 3,607, 2,850, 2,850, 2,252
   * - 8
     - 12 to 15
     - 0x170 to 0x17C
     - 253, 737, 1,319, 5,929
     - 2,252, 2,002, 1,779, 780
   * - 16
     - 16 to 19
     - 0x180 to 0x18C
     - 741, 1,203, 8,034, 3,924
     - 1,581, 1,406, 304, 693

An eight-path decode, an escalation included, takes the register of its
class once, in the cycle the decode starts. A write whose B response came
before software posted the job therefore applies to every decode of that
job, and a write during the job's decoding applies from a decode that
starts after the write, which depends on timing.

PBCH floor
~~~~~~~~~~

``PBCH_FLOOR`` is the smallest sum of soft-value magnitudes ``S`` at which a
PBCH block can pass, by list decoding or OSD (Decoder algorithm, PBCH
decoding). Its reset value, 3,123, is the setting that ``make pbch-floor``
recommends: at most one block in 10,000 at eight-path decoding's 10% block
error rate falls under it at the nominal soft-value scale. S grows with the
demapper's gain, so software that runs the demapper at another scale scales
the floor with it. A PBCH decode
reads the floor when it starts and an OSD attempt when it takes its
acceptance settings, so a write applies as a rejection threshold's does.

Ring indices run modulo ``2**RING_SIZE``, so the ring is empty when
``RING_HEAD`` equals ``RING_TAIL`` and software may post at most
``2**RING_SIZE - 1`` descriptors. Descriptor ``i`` sits at
``ring_base + 256*i``. ``RING_TAIL`` keeps and reads back all 16 bits
written, but only its bits ``RING_SIZE-1:0`` are used, so a tail at or above
``2**RING_SIZE`` acts as its value modulo ``2**RING_SIZE``.
Software must not change ``RING_BASE_*`` or ``RING_SIZE`` unless
``STATUS.IDLE`` is set and ``ENABLE`` is clear.

``ENABLE`` lets the engine fetch descriptors while ``RING_HEAD`` differs from
``RING_TAIL``. Clearing it stops further fetches, and jobs already held still
complete. ``IDLE`` is set when no job is held and no bus request is
outstanding. Clearing ``ENABLE`` and waiting for ``IDLE`` is the quiet way to
stop before a reset.

An error that halts the engine (codes below) clears ``ENABLE``, sets
``HALTED`` and ``IRQ_STATUS.ERROR``, and latches the code and ring index in
``ERROR``. ``ERROR`` keeps the first error until software clears
``IRQ_STATUS.ERROR``. The clear does not zero ``ERROR``, it lets the next
error be latched, and an error in the same cycle as the clear is latched. An
error in the same cycle as a write of ``ENABLE`` = 1 wins, so the engine
stays halted. Writing ``ENABLE`` = 1 clears ``HALTED``, and fetching resumes
at the first descriptor that no held job holds (``RING_HEAD`` when none is
held).

.. list-table:: Engine error codes
   :header-rows: 1

   * - Code
     - Name
     - Cause
   * - 1
     - ``DESC_READ``
     - a descriptor read beat returned SLVERR or DECERR
   * - 2
     - ``STATUS_ADDR``
     - the descriptor's status address is not 32-byte aligned
   * - 3
     - ``WRITE``
     - a record or status write returned SLVERR or DECERR

Interrupt bits are set as follows. ``JOB_DONE`` is set for every job whose
status record write has been answered, ``STREAM`` when that job's status has
any stream flag, and ``MALFORMED`` when its completion code is MALFORMED.
``ERROR`` is set with each halting error. A set and a W1C write of the same
bit that take effect in the same cycle leave the bit 1, so no event is lost.
The set of a job's bits takes effect in cycle 2, counted as in Counters
from the status write response, so a W1C whose later handshake is in cycle 1
or earlier leaves them 1, and one in cycle 2 or later clears them.

Descriptor
----------

A descriptor is a 64-byte header followed by 48 four-byte candidate entries.

.. list-table:: Header
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [15:0]
     - ``job_tag``, copied to the status record
   * - 0
     - [23:16]
     - ``num_cce``, 1 to 128
   * - 0
     - [31:24]
     - ``num_cand``, 1 to 48
   * - 1
     - [3:0]
     - ``num_rnti``, 1 to 8
   * - 1
     - [8]
     - ``osd_enable``, lets failed candidates of up to 56 bits take an OSD
       attempt (Decoder algorithm, OSD)
   * - 1
     - [9]
     - ``dup_enable``, turns on duplicate removal (Decoder algorithm,
       Duplicate removal)
   * - 1
     - [10]
     - ``adaptive``, decodes with two paths first and escalates to eight
       (Decoder algorithm, Adaptive list escalation)
   * - 1
     - [11]
     - ``early_reject``, ends an eight-path decode as soon as its metric
       shows noise (Decoder algorithm, Early rejection)
   * - 1
     - [12]
     - ``pbch``, the entries are PBCH blocks (Decoder algorithm, PBCH
       decoding)
   * - 1
     - [23:16]
     - ``osd_rnti_mask``, bit r lets OSD test ``rnti[r]``
   * - 2
     - [31:0]
     - ``cycle_budget``, the job's cycle budget, against which each OSD
       attempt is admitted (Decoder algorithm, OSD, Budget). 0 admits no
       attempt
   * - 3
     - [7:0]
     - ``occasion``, number of the occasion this job expects
   * - 4, 5
     - [63:0]
     - ``result_addr``, 32-byte aligned
   * - 6, 7
     - [63:0]
     - ``status_addr``, 32-byte aligned
   * - 8 to 11
     - [15:0], [31:16]
     - ``rnti[0]`` to ``rnti[7]``, two per word, even index in the low half

Words 12 to 15 and the unlisted bits of words 1 and 3 are ignored. Address
bits at and above ``ADDR_W`` are ignored.

.. list-table:: Candidate entry ``i`` (byte ``64 + 4*i``)
   :header-rows: 1

   * - Bits
     - Field
   * - [7:0]
     - ``first_cce``
   * - [10:8]
     - ``al_log2``, aggregation level ``2**al_log2``, 0 to 4
   * - [23:16]
     - ``dci_size`` A in bits, 1 to 140
   * - [31:24]
     - ``rnti_mask``, bit r tests ``rnti[r]``

Bits 15:11 of an entry are ignored, and so are entries at and above
``num_cand``. ``first_cce`` need not be a multiple of the aggregation level.
A candidate covers CCEs ``first_cce`` to ``first_cce + 2**al_log2 - 1``, and
the only check on its position is 0x12 below.

In a PBCH job each entry is one PBCH block of 864 soft values in the eight
CCE slots from its first:

.. list-table:: PBCH entry ``i`` (byte ``64 + 4*i``)
   :header-rows: 1

   * - Bits
     - Field
   * - [7:0]
     - ``first_slot``, first of the block's eight 108-value slots
   * - [25:16]
     - ``cell_id``, the physical cell ID, 0 to 1007
   * - [31]
     - ``lmax64``, 1 for L_max 64, 0 for L_max 4 or 8

Bits 15:8 and 30:26 of a PBCH entry are ignored. A PBCH job does not use
``num_rnti``, ``dup_enable``, ``osd_rnti_mask`` or the RNTI list, which are
ignored and not checked. An occasion of up to 128 slots holds up to 16
blocks, and blocks may overlap. A job never mixes blocks and candidates.

Descriptor checks
~~~~~~~~~~~~~~~~~

The header is checked first. A header fault makes the job MALFORMED: no
candidate record is written, the occasion's stream is still received and
dropped, and the status record carries the fault code. The header checks, in
this order, are:

.. list-table::
   :header-rows: 1

   * - Code
     - Check
   * - 0x01
     - ``num_cand`` is 0 or over 48
   * - 0x02
     - ``num_rnti`` is 0 or over 8, not checked in a PBCH job
   * - 0x03
     - ``num_cce`` is 0 or over 128
   * - 0x04
     - ``result_addr`` is not 32-byte aligned

A misaligned ``status_addr`` is not a header fault but a halting error
(``STATUS_ADDR``), checked before the header, because a status record cannot
be written to an address that is not trusted. The job then ends with no
record and no status, and the head stays on it.

Each candidate entry below ``num_cand`` of an accepted header is checked next,
in candidate order. The first failing check gives the candidate an INVALID
record with that code, and the other candidates decode. With
``A' = max(A, 12)``, ``K = A' + 24`` and ``E = 108 * 2**al_log2``:

.. list-table::
   :header-rows: 1

   * - Code
     - Check
   * - 0x10
     - ``al_log2`` over 4
   * - 0x11
     - ``dci_size`` 0 or over 140
   * - 0x12
     - ``first_cce + 2**al_log2`` over ``num_cce``
   * - 0x13
     - ``rnti_mask`` is 0 or has a bit at or above ``num_rnti``
   * - 0x14
     - ``K`` over ``E``
   * - 0x15
     - a fifth distinct ``dci_size``

Distinct sizes are counted in candidate order over the candidates that passed
checks 0x10 to 0x14, so the first four sizes seen are accepted.

The entries of a PBCH job are checked in entry order by these checks alone,
and the first failing one gives the INVALID code:

.. list-table::
   :header-rows: 1

   * - Code
     - Check
   * - 0x12
     - ``first_slot + 8`` over ``num_cce``
   * - 0x16
     - ``cell_id`` over 1007
   * - 0x17
     - an earlier valid entry has the same ``first_slot`` with another
       ``cell_id`` or ``lmax64``

Valid entries with the same ``first_slot`` therefore have the same cell ID
and L_max flag, form one decode and get identical records.

Stream binding
--------------

Occasions are bound to descriptors by occasion number. A descriptor is bound
once it has been fetched and its header checked, whether it is MALFORMED or
not, and bound descriptors wait for their occasions in ring order. With no
bound descriptor waiting for its occasion, ``tready`` is low.

A beat with ``tuser[0]`` set is a first beat. A first beat that arrives while
a descriptor waits is compared with that descriptor's ``occasion`` field,
with ``d = (tuser[8:1] - occasion) mod 256``:

.. list-table::
   :header-rows: 1

   * - ``d``
     - Meaning
     - Effect
   * - 0
     - the waiting job's occasion
     - the occasion starts
   * - 1 to 127
     - ahead, the waiting job's occasion was never sent
     - the waiting job ends with the ``UNDERRUN`` flag (none if MALFORMED)
       and 0 CCEs arrived. The beat is kept and compared in the same way
       with the next bound descriptor, and ``tready`` stays low until that
       comparison
   * - 128 to 255
     - behind, the occasion of a job that has already ended
     - the beat is dropped, and so is the rest of its occasion, up to and
       including a ``tlast`` beat or up to the next first beat, which is
       compared in turn

With every occasion number and every ``occasion`` field 0, each first beat
matches and occasions bind in ring order. Numbers wrap, so 0 is one ahead of
255. MALFORMED jobs are compared in the same way.

While a bound descriptor waits for its first beat, a beat that is not a first
beat is discarded and sets the job's ``SYNC`` flag. Once the occasion has
started it ends in one of these ways:

.. list-table::
   :header-rows: 1

   * - Event
     - Effect on the job
     - Stream afterwards
   * - ``tlast`` on the expected last beat
     - complete
     - next beat belongs to the next occasion
   * - ``tlast`` before the expected last beat
     - ``UNDERRUN`` flag
     - as above
   * - first beat after the first
     - ``UNDERRUN`` and ``SYNC`` flags. That beat is not taken and is compared
       with the next bound descriptor
     - as above
   * - expected last beat without ``tlast``
     - ``OVERRUN`` flag, the occasion is complete at that beat
     - beats are dropped up to and including a ``tlast`` beat, or up to the
       next first beat, which is kept and compared
   * - no beat for ``STREAM_TIMEOUT`` cycles after the first beat
     - ``UNDERRUN`` and ``TIMEOUT`` flags
     - beats are dropped up to the next first beat, which is kept and compared

The timeout counts only after an occasion's first beat, so a late occasion is
still bound to its own descriptor. It fires in the ``STREAM_TIMEOUT``-th
consecutive cycle without a beat, so a gap of ``STREAM_TIMEOUT - 1`` cycles
passes and a gap of ``STREAM_TIMEOUT`` ends the occasion. ``tready`` stays
high while an occasion runs. A job whose occasion never comes ends at the
first beat of a later occasion, and with none it waits until software aborts
it or resets the block. For a MALFORMED job the occasion ends at ``tlast``,
at a first beat or at the timeout, with no length check, and its status
record shows no stream flags and 0 CCEs arrived.

A CCE has arrived when all 108 of its values have been taken. After an early
end, candidates whose CCEs all arrived are decoded and the others get
UNDERRUN records. After a reset, beats are dropped up to the next first beat.
An abort ends the occasion of every held job with no flag, and beats are then
dropped up to the next first beat. A first beat kept from before the abort
is compared with the next bound descriptor.
Beats dropped after a reset, a timeout, an abort or an overrun, and the beats
of a behind occasion, belong to no job and set no flag. ``SYNC`` is set only
for a beat that a waiting descriptor discards.

Result record
-------------

Record ``i`` is written at ``result_addr + 32*i`` for every candidate
``i < num_cand`` of an accepted job.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0 to 4
     - 
     - payload, DCI bit ``a_j`` (the first bit of the DCI is ``a_0``) at word
       ``j/32``, bit ``j%32``. Bits at and above A are 0, and the whole
       payload is 0 unless the outcome is PASS
   * - 5
     - [3:0]
     - outcome
   * - 5
     - [4]
     - ``osd``, the payload came from OSD
   * - 5
     - [5]
     - ``duplicate``
   * - 5
     - [6]
     - ``multiple_match``
   * - 5
     - [7]
     - ``osd_skipped``, queued for OSD but not started within the budget
   * - 5
     - [10:8]
     - matched RNTI index
   * - 5
     - [11]
     - ``two_path``, the list outcome came from a two-path decode
   * - 5
     - [12]
     - ``escalated``, the list outcome came from an eight-path decode
       after escalation
   * - 5
     - [13]
     - ``rejected``, the list decode was ended by early rejection
   * - 5
     - [31:16]
     - matched RNTI value
   * - 6
     - [15:0]
     - path metric, saturated at 65,535
   * - 6
     - [27:16]
     - confidence
   * - 7
     - [5:0]
     - index of the kept candidate when ``duplicate`` is set
   * - 7
     - [15:8]
     - check code for an INVALID candidate, else 0
   * - 7
     - [23:16]
     - ``dci_size`` as in the descriptor
   * - 7
     - [26:24]
     - ``al_log2`` as in the descriptor

Unlisted bits are 0. The RNTI, metric and confidence
fields are 0 for INVALID, UNDERRUN and ABORTED records. A FAIL record carries
the metric of the best path and confidence 0, and its RNTI fields and
``multiple_match`` are 0. A FAIL record with ``rejected`` carries the
accumulated offset at the rejection as its metric.

A record of a PBCH job has ``dci_size`` 32 and ``al_log2`` 3 in word 7, RNTI
index and value 0, and as its payload the 32 bits ``ā_0`` to ``ā_31`` of the
descrambled PBCH payload (Decoder algorithm, PBCH decoding): the 24
BCCH-BCH bits at bits 0 to 23 of word 0, the SFN's four least significant
bits at bits 24 to 27 (fourth least significant first), the half-frame bit
at bit 28 and the three last bits at bits 29 to 31. A block whose ``S`` is
under ``PBCH_FLOOR`` gets FAIL.
How the metric, confidence and multiple-match flag are formed is given in the
decoder specification.

.. list-table:: Outcome codes
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 0
     - FAIL
     - decoded, no path passed the CRC for any RNTI of the mask
   * - 1
     - PASS
     - a path passed the CRC for an RNTI of the mask
   * - 2
     - INVALID
     - the candidate entry failed a check
   * - 3
     - UNDERRUN
     - not all of the candidate's CCEs arrived
   * - 4
     - ABORTED
     - the job was aborted before the candidate's outcome was final

Status record
-------------

The status record is written at ``status_addr`` after every record of the job
has received its write response.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [15:0]
     - ``job_tag``
   * - 0
     - [18:16]
     - completion: 0 OK, 1 MALFORMED, 2 ABORTED
   * - 0
     - [24]
     - ``UNDERRUN``
   * - 0
     - [25]
     - ``TIMEOUT``
   * - 0
     - [26]
     - ``OVERRUN``
   * - 0
     - [27]
     - ``SYNC``
   * - 0
     - [28]
     - ``WRITE_ERROR``, a record write of this job returned an error
   * - 1
     - [7:0]
     - check code: the header fault of a MALFORMED job, else the code of the
       lowest-index INVALID candidate, else 0
   * - 1
     - [15:8]
     - index of that candidate, 0xFF for a header fault or none
   * - 1
     - [23:16]
     - ``num_cand`` as decoded, 0 when the header failed its checks,
       whether or not the job ends ABORTED
   * - 1
     - [31:24]
     - CCEs arrived when the occasion ended, an abort included, 0 when the
       header failed its checks
   * - 2
     - [7:0]
     - PASS records
   * - 2
     - [15:8]
     - OSD attempts
   * - 2
     - [23:16]
     - OSD passes
   * - 2
     - [31:24]
     - duplicates removed
   * - 3
     - [31:0]
     - cycles from the descriptor's read request to the status write request
   * - 4
     - [15:0]
     - ring index of the descriptor
   * - 4
     - [23:16]
     - escalations: decodes escalated from two to eight paths whose
       eight-path decode ended, 0 for a job without ``adaptive``
   * - 4
     - [31:24]
     - rejections: eight-path decodes ended by early rejection, escalations
       included, 0 for a job without ``early_reject``

Words 5 to 7 are 0. The cycle count depends on bus timing and is the only
field that a testbench cannot predict.

Ordering
--------

- Jobs complete in ring order. At most two jobs are held: one decoding and
  one whose stream is being received, or one in write-back and one decoding.
  A job holds its soft-buffer bank and result-buffer half from its
  descriptor fetch to its status write response, and the next descriptor is
  fetched only when a bank and a half are both free.
- Records of a job are written in candidate order after the job's last
  outcome is final. Bursts may be outstanding together, and the status
  record is issued only after every record's write response.
- ``RING_HEAD`` advances and ``IRQ_STATUS.JOB_DONE`` is set only after the
  status record's write response.
- A record write error sets the job's ``WRITE_ERROR`` flag, the job still
  writes its status record and advances the head, and the engine halts with
  code ``WRITE`` so no further descriptor is fetched. A status write error
  halts the engine the same way after the head has advanced.
- A descriptor read error halts the engine, and no record or status is
  written for that descriptor. The head reaches it once the jobs held before
  it have completed.
- ``ABORT`` ends every held job that has not yet been handed to write-back.
  Candidates whose outcome is not yet final get ABORTED records, and each
  such job writes its status record with completion ABORTED (an aborted
  MALFORMED job keeps its header code and is not counted as MALFORMED). A
  job already in write-back completes as it was. A descriptor read in flight
  is completed and bound first. Which candidates are ABORTED depends on
  timing, and the rules for a job in OSD or duplicate removal are given
  below.
- Every write of ``CTRL`` with ``wstrb[0]`` set also writes ``ENABLE``.
  Software writes 0x3 to abort and keep fetching, and 0x2 to abort and stop
  fetching. Like any write of ``ENABLE`` = 1, 0x3 also clears ``HALTED``.
- With no job held (``STATUS.JOBS_HELD`` = 0), ``ABORT`` ends no job and
  writes nothing. The stream is still dropped up to the next first beat, so
  beats before the next occasion's first beat are dropped without setting
  ``SYNC``. A descriptor posted after the write response of the abort is
  fetched and decoded as usual. The exception is a write of 0x3 while
  descriptors are posted but not fetched because ``ENABLE`` was clear. It
  may fetch the first of them before the abort takes effect, and that job
  then ends ABORTED.

Abort during OSD and duplicate removal
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An abort takes effect in the cycle after its ``CTRL`` write takes effect.
What it leaves of a job depends only on which outcomes were final at that
point. INVALID outcomes are final from the header check, and UNDERRUN
outcomes when the occasion ends. An occasion ended by an abort makes no
outcome final, so candidates whose CCEs had not all arrived get ABORTED
records. A member's FAIL or PASS is final when its decode's list decoding
ends, except for a member that failed with a mask that meets
``osd_rnti_mask`` in an eligible decode. That member's outcome is
final when the decode's OSD attempt has reported or the budget has skipped
it.

List outcomes become final in a fixed order, which the decoder
specification gives (Adaptive list escalation, Order of final outcomes).
In a job without ``adaptive`` it is decode order. In an adaptive job it is
group by group, and in a group first the decodes that do not escalate, in
lane order, at the end of the group's two-path decode, then each escalated
decode in lane order as its eight-path decode ends. Eligible decodes queue
for OSD in the same order. At the abort, the decodes whose list outcome is
final are the first ones in that order, and the eligible decodes whose
attempt has reported or been skipped are the first ones in queue order, all
among those. The attempt in flight, if any, belongs to the next eligible
decode in the queue.

A list decode that runs when the abort takes effect, at two or at eight
paths, runs to its end, and the outcomes that its end makes final are kept.
No decode or escalation starts after the abort. In an adaptive job an abort
during a group's two-path decode therefore keeps the group's decodes that do
not escalate, and an abort during an escalation keeps that escalated decode.
Every escalation that had not started is cancelled and its decode gets
ABORTED records, which carry neither ``two_path`` nor ``escalated``.

For a job that the abort ends:

- An OSD attempt in flight is abandoned and reports nothing. Its eligible
  failed members get ABORTED records, and so do those of every decode still
  queued for OSD. Other members of the same decodes keep their list records,
  and a member of a skipped decode keeps its FAIL record with
  ``osd_skipped``.
- The abandoned attempt counts once in the status record's OSD attempts and
  in ``CNT_OSD_ATTEMPTS``, because it was started, and adds no OSD pass.
  Queued decodes count in neither.
- The job keeps its table store entries, as it keeps its bank and result
  half, until its status write response. An abandoned attempt's table read
  stops there. Every job builds the tables of its own pairs before its
  first attempt reads one, so no later job reads a table of the aborted job.
- Duplicate removal runs over the job's records as for any job, and ABORTED
  records take no part in it. The status record counts the records as
  written: PASS records, OSD passes and duplicates removed.

An abort that meets duplicate removal, that is, after every outcome of the
job is final but before the job is handed to write-back, still ends the job.
The walk finishes, so every record is the one the job would have written
without the abort, and only the status record's completion becomes ABORTED.
A job in write-back completes as it was.

.. list-table:: What an abort or reset leaves of a job past its occasion
   :header-rows: 1

   * - Event
     - Records
     - Status
     - OSD attempt and table entry
   * - abort before the last outcome is final
     - final outcomes kept, the others ABORTED, duplicates removed among the
       kept PASS records
     - ABORTED, the attempt in flight counted
     - attempt abandoned, entry held to the status response
   * - abort in duplicate removal
     - as without the abort
     - ABORTED, counts as without the abort
     - no attempt left, entry held to the status response
   * - abort in write-back
     - as without the abort
     - as without the abort
     - as without the abort
   * - reset before write-back
     - none written
     - none written
     - attempt cleared, entry contents never read again
   * - reset in write-back
     - each line holds the job's line if the memory stored a W beat of the
       job in it before the reset, and its earlier contents otherwise
     - as the records
     - no attempt left, entry contents never read again

Duplicate removal compares the records of one job only. No record of an
earlier job, whether complete, aborted or lost to a reset, can mark a record
of a later job, so the filter's key table holds no key of an earlier job
when the next job's first outcome arrives. A descriptor posted after the
abort's write response is fetched and decoded as usual, and its OSD
attempts and duplicate removal are those of a job with no abort before it.

Reset
-----

``rst_n`` returns every flop to its reset state, registers included, and its
release is synchronized to ``clk``. While the block is in reset every ready
output (``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``,
``s_axis_tready``, ``m_axi_bready``, ``m_axi_rready``) and every valid output
is low. The first access after release is served.

Requests outstanding on ``m_axi`` or ``s_axil`` when reset is asserted are lost
with the block's state. A response that arrives after the release for a
request made before it would be taken for new traffic on the single ID, so
the integration must reset or drain those paths together with the block.
After a reset the stream is dropped up to the next first beat.

A reset during an OSD attempt or during duplicate removal loses the job like
any other held job. No record and no status of it is written, the head is 0
after the reset, and the counters restart from 0. The attempt and the
filter's key table are cleared with the rest of the state. The table store
keeps its SRAM contents through a reset, and an entry whose write was cut is
undefined, but no job reads a table that it did not build itself, so nothing
written before the reset is used. The first job fetched after the reset runs
as it would after the first reset.

A reset during write-back cuts the job's writes, and the job is lost like
any other held job: the head is 0 after the reset and no counter keeps it.
Every W beat of the job that the memory accepted before the reset carries
the line that the job writes without the reset. The beats go out in the
order of the write-back, records in candidate order and then the status
record once every record has its response, so the accepted lines form a
prefix of that order and the block writes no other line of the job. Which
accepted lines the memory keeps when their response is lost depends on the
memory. A line of the job therefore holds the job's line where the memory
stored a W beat of the job in it, and its earlier contents everywhere else.
The rule covers a reset at any point, because before write-back no beat has
been sent, and once the status response has arrived every line is written.
Software must treat the records and status of every job at or past
``RING_HEAD`` as lost after a reset, even where its status record reached
memory.
