Verification
============

The top-level testbench (``dv/tb``) drives the block through three bus
models: an AXI4-Lite master, an AXI4-Stream source and an AXI4 memory. It
reads a test's vector folder, written by the Python reference model
(``dv/model``), runs the jobs and compares memory and registers with the
model's expectations. The model is written from the Interface
specification and the Decoder algorithm alone.

Every run of ``dv/tests/top_tests.txt`` (278 runs of 147 scenarios, each
given with its seed in the Test plan) runs in the simulator with the
checkers of ``rtl/assert`` bound in and the 78 cover points of ``dv/tb``.
The 38 runs marked ``verilator`` also run in Verilator, and the 22 runs
marked ``random-init`` start the block from a random state. The eleven unit
benches under ``dv/unit`` check single units against the model or, where
the Test plan says so, against references of their own. ``make coverage`` runs every test and bench in
Verilator for line, branch and cover point counts (Coverage), and the
proofs of ``make formal`` cover what the Formal proofs list.

Vector folder
-------------

The model writes one folder per test into the build folder with
``python3 dv/model/gen_vectors.py --scenario NAME --seed N --out DIR``, and
``--list`` prints the scenario names. The same name and seed always give the
same folder. Every file is text, numbers are hexadecimal without prefix unless
a key says otherwise, and ``#`` starts a comment.

``setup.txt``
   One ``key value`` pair per line, values in decimal. Register settings:
   ``ring_base`` (hex), ``ring_size``, ``stream_timeout``, ``irq_enable``
   (hex), ``tail`` (the ring tail to post, after enabling). Bus model settings: ``mem_latency_min``, ``mem_latency_max``,
   ``ar_stall``, ``aw_stall``, ``w_stall``, ``b_stall``, ``r_stall``,
   ``stream_stall`` (percent of cycles a ready or valid is held low),
   ``watchdog`` (cycles). Unknown keys are an error. A ``tail`` of 0 posts
   nothing, so that events can arm errors before the first fetch.

   The other keys are optional and written only by the tests that need them.
   ``register_setup 0`` stops the testbench from writing the register
   setup after the first reset and after a ``reset`` step, so that the
   events can read reset values and write every register themselves.
   ``abortable_jobs`` and ``aborted_jobs`` (hex, bit i for ring index i)
   turn on the abort rules described below. A job in ``aborted_jobs`` must
   end ABORTED, and ``aborted_jobs`` is a subset of ``abortable_jobs``.
   ``cce_check`` (hex, bit i for ring index i) turns on the check of CCEs
   arrived at an abort, described under Abort timing.
   ``osd_threshold`` and ``osd_floor`` write ``OSD_THRESHOLD[c]`` and
   ``OSD_FLOOR[c]`` of every class c, and then ``osd_threshold_C`` and
   ``osd_floor_C`` (C = 0 to 9) write class C alone. An OSD register
   without a key keeps its reset value. ``esc_threshold`` and
   ``esc_threshold_C`` write ``ESC_THRESHOLD`` in the same way, and
   ``reject_threshold`` and ``reject_threshold_C`` write
   ``REJECT_THRESHOLD``. A scenario can also write these registers with
   ``write_reg`` steps before its first ``tail`` step. A decode takes
   ``REJECT_THRESHOLD`` of its class when it starts, so a scenario may also
   write it between jobs, after a ``wait_head`` that leaves no job posted.
   The model refuses a write while a job is posted. ``budget_check`` (hex, bit i for ring index i)
   turns on the budget end check described below for those jobs.

``memory.hex``
   The memory image before the run: ``ADDR DATA`` per line, ADDR a 16-byte
   aligned byte address and DATA 32 digits (128 bits, byte 0 rightmost).
   Addresses use the full 40 bits. Every record and status area of the test
   is filled with the byte 0xA5, so a record that is never written shows up.

``stream.hex``
   One beat per line: ``TUSER TLAST DATA``, where TUSER is the 9-bit
   ``tuser`` (bit 0 marks a first beat, bits 8:1 carry its occasion
   number and are random on other beats). A line ``gap N`` (N decimal)
   holds the stream idle for N cycles before the next beat, on top of the
   random stalls. A line ``hold`` holds the next beat back until a
   ``release_after_abort`` step lets it go. Bits 7:6 of each lane and the lanes past the end of an
   occasion carry random values, which the block must ignore. The source
   keeps its place in the file across a reset.

``events.txt``
   Optional scenario steps, one per line, run in order by the testbench:
   ``wait_beats N`` (until N beats have been taken since the last step),
   ``wait_head N``, ``wait_cycles N``, ``wait_writes N`` (until N writes are
   open in the memory model), ``wait_answers N`` (until N writes have all
   their data and wait only for B), ``wait_reads N`` (until N reads are
   open), ``reset`` (assert ``rst_n`` for 4
   cycles with the bus models dropping their outstanding requests, then
   re-run the register setup), ``write_reg OFFSET VALUE``,
   ``read_reg OFFSET VALUE`` (compare), ``write_strb OFFSET VALUE STROBE``
   (a write with the 4-bit ``wstrb`` in hex), ``wait_stream N`` (until N
   beats of ``stream.hex`` have been taken since the start of the run),
   ``forbid_fetch`` and ``allow_fetch`` (a descriptor read issued between
   the two fails the test), ``read_error ADDR`` and
   ``write_error ADDR`` (the memory answers SLVERR for the beat at that
   address from then on), ``slow_read ADDR CYCLES`` (the memory answers a
   read burst that starts at ADDR CYCLES cycles after its AR handshake,
   CYCLES decimal), ``tail N``, and ``write_mem ADDR DATA`` (the
   testbench writes one 16-byte line into the memory model, in the format of
   ``memory.hex``, as software rewrites a ring entry).

   Two steps place the stream against an abort, with w the cycle of the
   later of the AW and W handshakes of a ``CTRL`` write with ``ABORT``
   set. ``release_after_abort K`` offers the held beat from cycle w + K of
   the next such write. ``abort_before_beat BEAT K`` writes ``CTRL`` = 0x3
   with its valids driven from the cycle after beat BEAT - K - 2 of the run
   is taken. With the stream at full rate, beat BEAT - K + 1 is then taken
   in w + 1 and beat BEAT is offered in w + K. A ``wait_reads`` step before
   an abort asks that many reads to be open in w + 2.

   Three steps place register reads against a job's end, with INDEX the
   job's ring index, CYCLE decimal and OFFSET and VALUE in hex.
   ``read_at_status INDEX CYCLE OFFSET VALUE`` waits for the status write
   response of job INDEX and drives the read so that its AR handshake falls
   exactly CYCLE cycles after the response, CYCLE being 1 or more. The test
   fails if INDEX is not the running job when the step starts, or if the
   handshake misses its cycle. ``read_held INDEX OFFSET VALUE`` reads while
   job INDEX runs and fails if the job's status response came at or before
   the read's AR handshake. ``wait_responses N`` waits until N record bursts
   of the job in write-back have their write response, and fails if the job
   ends first. The model gives each value from the registers before and
   after the job's end and the cycles of the interface specification. It
   refuses a placed read of any register other than ``RING_HEAD``,
   ``IRQ_STATUS`` and the counters, a read against a job that halts the
   engine, and a read that could fall against another job's end.

``expect.hex``
   Memory after the run: ``ADDR DATA MASK`` per 16-byte line, compared where
   MASK has a 1. Every line of every record and status area of the test is
   listed, written or not, so lines that must keep the 0xA5 fill are checked
   too. The cycle count of the status record is masked out. A record line
   whose decode may or may not get its OSD attempt within the budget carries
   two more fields, ``OTHER GROUP``: the line of the skipped form and the
   decode's group number. The line must equal DATA or OTHER under MASK, and
   every line of one group must take the same form. The model applies
   duplicate removal to each form, with the other decodes as given, and
   refuses a scenario where a record outside the decode changes with the
   decode's form. The status record's passes, OSD attempts and OSD passes of
   such a job are masked out, and so are ``CNT_PASSES``,
   ``CNT_OSD_ATTEMPTS`` and ``CNT_OSD_PASSES``. Its duplicates removed are
   masked too where the form decides whether a record is removed. The
   testbench instead checks these counts against the job's records as found,
   with one OSD attempt for each group in the attempted form. It compares
   the counters with the status records in memory, as for an aborted job.
   A line of
   a job that a reset may cut in write-back carries the word ``cut`` as its
   fourth field. It must equal DATA under MASK where the memory model
   stored a W beat in it, and its value in ``memory.hex`` everywhere else.

``decodes.txt``
   Written when ``abortable_jobs`` is set: ``INDEX CANDIDATE DECODE KIND``
   for every decoded candidate of those jobs, with the ring index, the
   decode's place in the order in which list outcomes become final, and
   ``osd`` for a member that OSD decides (failed with a mask that meets
   ``osd_rnti_mask`` in an eligible decode) or ``list`` for the others. In
   a job without ``adaptive`` that order is the order decodes run. A fifth
   field, where present, gives the decode's two-path group in an adaptive
   job.

``rejections.txt``
   Written when a job has ``early_reject``: ``INDEX CANDIDATE NODE NODES``
   for every candidate whose eight-path decode was tested for early
   rejection, from the last job at each ring index. NODE is the node of the
   decode's program at whose end it was rejected, counted from 0, or -1
   when it was not rejected, and NODES is the length of the program, so
   NODE = NODES - 1 is the last node end. Candidates decided at two paths
   are not listed. The testbench checks that each listed record, unless it
   is ABORTED or a reset may have cut it, carries ``rejected`` exactly when
   NODE is 0 or more, and reports how many were rejected at the first and
   the last node end.

``expect_regs.txt``
   ``OFFSET VALUE MASK`` per line, read and compared at the end of the run.
   ``REJECT_THRESHOLD`` is listed only in a run that uses early rejection
   (a job with ``early_reject``, or a write or setting of the register),
   and the ``registers`` test reads its reset values.

``summary.txt``
   The expected outcome of every job and candidate in readable form, with the
   DCIs that the scenario sent. The testbench does not read it.

Aborted jobs
------------

Which candidates of an aborted job end ABORTED depends on timing, so the
model cannot write their records. An abort test instead describes the run
without the aborts, and the testbench checks the jobs in
``abortable_jobs`` by the interface specification's rules. Each record of
such a job must either equal the model's record, in either form where the
budget decides, or be ABORTED, with words 0 to 6 zero apart from the
outcome (4) and word 7 holding only ``dci_size`` and ``al_log2`` from the
descriptor. An outcome that was final when the abort took effect must be
kept, and the testbench holds the records to the order in which outcomes
become final:

- INVALID is never ABORTED, and UNDERRUN only where the status shows fewer
  CCEs arrived than the model, because the abort ended the occasion.
- The list members of one decode are all kept or all ABORTED, and so are its
  members that OSD decides. These are never kept while the list members are
  ABORTED, and kept members that OSD decides all take one form.
- A decode whose records show it ended its list decoding (any member kept)
  has no decode before it with an ABORTED list member.
- A decode whose OSD members are kept has no eligible decode before it with
  ABORTED OSD members.
- In an adaptive job, the decodes of one group whose model records are not
  ``escalated`` are all kept or all ABORTED in list decoding.

The status record must either equal the model's, with no ABORTED record in
the job, or have completion ABORTED. An ABORTED status keeps the model's tag,
flags, check code, check index and ``num_cand``, counts exactly the PASS
records, the OSD passes and the duplicates that were written, and may show
fewer CCEs arrived than the model. Its OSD attempts are the kept decodes in
the attempted form plus at most one abandoned attempt, and an abandoned one
needs a first eligible decode with ABORTED OSD members and no ABORTED list
member at or before it. The testbench reports each aborted job with the
decodes that ended, the attempts reported and abandoned, and counts an
abandoned attempt in ``cp_abort_abandons_attempt``. An ABORTED status of an
adaptive job counts at least the escalated decodes whose records were kept
and at most the model's escalations, because an escalation cut by the abort
adds nothing. In the same way it counts at least the rejected decodes whose
records were kept and at most the model's rejections, because a rejected
decode whose members OSD decides can have them ABORTED.

ABORTED records take no part in duplicate removal, so a kept record that
ends ABORTED clears its partner's flag. The testbench therefore compares the
``duplicate`` flag and kept index of such a job's records with the
duplicate removal that it redoes over the PASS records left, and every
other field with the model. It reports a PASS record whose partner, kept
over it without the abort, ended ABORTED, and counts it in
``cp_abort_kept_duplicate``. ``CNT_PASSES`` is masked in ``expect_regs.txt``
for these tests, and so are ``CNT_OSD_ATTEMPTS`` and ``CNT_OSD_PASSES``
where an abort can meet an OSD attempt, and ``CNT_ESCALATIONS`` where it
can meet an escalation. ``CNT_REJECTIONS`` is masked in every abort test that
uses early rejection. The testbench compares every
counter with the status records found in memory for the jobs completed
since the last reset, by the interface specification's rules for what each
job adds. Every other job is compared line by line as
usual, so a job that follows an abort shows whether the stream was dropped
up to the next ``tuser`` beat.

A scenario may instead hold a job at a known point of its decode, and then
the model writes its exact records. The testbench places the abort or reset
by ``wait_stream`` on the job's last beat and ``wait_cycles``, and the model
is told where that lands: in the job's n-th OSD attempt, which must be long
enough to cover the spread of the list decodes before it, or after every
outcome is final and before write-back. Every decode after the attempt's
own must consist of failed members that OSD would take, because such a
member is ABORTED whether its list decode or its place in the OSD queue
meets the abort. An abort there gives the records of the interface
specification's abort rules, and a reset leaves every line of the job at its
fill. A cut hold places a reset anywhere after the occasion, in write-back
and past the job's end included. The model then writes the job's records as
without the reset and marks its lines ``cut``. The model checks that the job is
the only one posted and that its occasion ends exactly at the ``wait_stream``
beat. The next occasion may be sent before the event, since its beats wait
while ``tready`` is low with no bound job waiting. The scenario says how the
point was chosen.

A job whose header fails its checks can also be held while it waits for the
first beat of its occasion. The model then requires that the job has taken
no beat at the ``wait_stream`` point and that the next beat is a first beat
after a gap of at least 20,000 cycles, so that the abort comes first. The
job writes its status with completion ABORTED, its header code and no flag,
and the next occasion is bound to the next job.

The model predicts results from the order of beats and events alone. A
scenario keeps every ``gap`` inside an occasion either below half of
``STREAM_TIMEOUT`` or above twice it, never resets while a job could be
completing, and posts a tail only after the errors and memory writes that the
fetch must see. The exceptions are the held jobs above and a reset during
write-back, which is placed by ``wait_writes`` and ``wait_answers`` on the
first job to write its records. That job's record and status lines are
marked ``cut``, and every later job is compared in full. At each ``reset``
step the testbench prints the writes and reads open in the memory model and
where the reset fell in the job at the head (none held, held before its
write-back, or in write-back with the record lines issued), and fails the
test when fewer are open than the preceding wait steps asked for, so a reset
that misses its window cannot pass. A reset after a record or status
address of the held job was taken counts in ``cp_reset_cuts_writeback``,
and a ``cut`` line that holds a stored beat in ``cp_reset_leaves_lines``.
The model refuses to write a folder that breaks these rules.

No port shows a running OSD attempt, and a reset clears the job and the
counters, so a reset run cannot tell by itself whether it met an attempt.
``traffic_reset_probe`` repeats a ``traffic_reset`` seed with an abort at the
same step, and the testbench prints the cycle of each event. Both runs
take the same steps and stalls up to the event, so the abort's status
record tells what the reset met, within the few cycles that the ``CTRL``
write takes.

Abort timing
~~~~~~~~~~~~

The testbench records w for every ``CTRL`` write with ``ABORT`` set, so the
abort takes effect in w + 2. It prints w and the reads open, and checks at
the end of the run:

- that every held beat was first offered in the cycle its
  ``release_after_abort`` step asked for, and that for each
  ``abort_before_beat`` step beat BEAT - K + 1 was taken in w + 1;
- that a read asked for by ``wait_reads`` was still open in w + 2;
- for every abort, that the first beat with ``tuser[0]`` set taken in w + 2
  or later is taken after a descriptor read issued in w + 2 or later. Every
  job held at the abort is ended, a read in flight included, so no job held
  then may take or compare that beat;
- for every job in ``cce_check``, the CCEs arrived in its status record.
  The job's beats are the run that starts with the first beat of its
  occasion number taken after its descriptor read request, up to its
  ``tlast`` or the next first beat. Only the beats taken before the first
  abort after that request takes effect count, and the status must report
  exactly the CCEs they complete, at most ``num_cce``.

The checks read only the ports and the memory. The CCE check needs a
scenario that sends no other occasion with the job's number between the
job's descriptor read request and the abort.

Budget end
----------

The model gives both forms of a record wherever timing decides whether an
OSD attempt fits its budget, so the records alone do not show that an
attempt ended within it. A test can therefore ask, with ``budget_check``,
that a job's status write request (the first valid cycle of the status
record's AW or W) comes no later than ``cycle_budget`` cycles after the
budget's origin. The origin is the cycle in which the first beat of the
job's occasion is taken, the first beat with the job's occasion number
after its descriptor read request. Because the reserve in the admission
cost covers the write-back, the check holds when every attempt ended
within its cost, and it fails when an attempt admitted early waited too
long for its re-fetch.

The cycle in which the previous job left the scheduler is not seen at the
ports. Where the previous job's first write request came after the first
beat, the testbench takes that request as the origin, because the job left
the scheduler before it. The check is then looser by that job's write-back,
and the testbench prints which origin it used. A scenario that asks for the
check must:

- end the job's list decoding well inside the budget, because the budget
  never cuts list decoding;
- give the job a first beat that is taken as its occasion starts, not one
  kept from an earlier occasion or a skipped job;
- make the job write its status record, since a check that never runs
  fails the test, as does a check of a job whose header failed its checks.

The testbench prints the distance from the origin for every checked job.

A run ends when ``RING_HEAD`` equals the expected head in
``expect_regs.txt`` and ``STATUS.IDLE`` is set, or when the watchdog
expires, which fails the test. Beyond the model's expectations the testbench
checks on its own that no write falls outside the job's record and status
areas, that the status record is written after the last record's response,
that every burst stays within 4 KiB, that the records are split into bursts
as the interface fixes it and the status record is one two-beat burst, and
the AXI handshake rules. The level
of ``irq`` is checked against ``IRQ_STATUS & IRQ_ENABLE`` at every read of
``IRQ_STATUS``. Every ready and valid output must be low in reset. For a
``reset`` step this is checked from just after ``rst_n`` falls, and for the
first reset from the second clock edge on, because a run from a random state
may see no reset edge before that. In the first cycle after every release
the testbench drives a register read, holds the memory model's AR, AW and W
readies high and offers a stream beat where one is due, and the test fails
if any of these is missing. After a reset the memory model fails the test on
a B or R beat for a request from before the reset, and on a W beat that comes
before its AW.
