Quantization
============

The list decoder works on 6-bit soft values, 8-bit LLRs and 12-bit path
metrics, and it decodes the code as a program of fast nodes (RATE0, RATE1,
REP and SPC). We trace each of these choices against the floating-point mode
of the reference model, which runs a bit-level list-8 decoder, one leaf at a
time, with the same CRC pruning, selection and tie rules in double
precision. The floating-point mode takes its channel LLRs from the
unquantized received values (``2*sqrt(2)*y/N0`` for QPSK with unit symbol
energy), uses the exact check node ``f(a, b) = 2 atanh(tanh(a/2)
tanh(b/2))``, an unsaturated ``g``, and adds ``ln(1 + exp(-(1-2u)λ))`` to
the path metric for a decision ``u``. A third mode, min-sum float, keeps the
unquantized LLRs but uses the min-sum ``f`` and the ``|λ|`` penalty without
any saturation, so it separates the loss of the min-sum approximation from
the loss of the quantization. A fourth mode, bit-level, runs the bit-exact
arithmetic on the bit-level decoder, so the gap between it and the
bit-exact decoder is the cost of the fast nodes alone.

Soft values
-----------

The demapper is outside the block, so the test stimulus stands in for it. A
received value ``y`` (one QPSK component, amplitude ``1/sqrt(2)`` plus noise
of variance ``N0/2``) becomes the soft value

``s = clip(round(g*y), -32, 31)`` with ``g = 5 / sqrt(1/2 + N0/2)``

so the received values have an RMS of 5 LSB at every Es/N0 and the clipping
level sits at 6.4 times the RMS. A positive value means bit 0. Noise-only
CCEs of an occasion use the gain of the occasion, and each DCI placed in a
test uses the gain of its own Es/N0.

The RMS is a compromise between resolution and headroom. The decoder takes a
soft value into the LLR domain with a scale of 1 and saturates every LLR at
±127, so a large RMS makes the sums in ``g`` saturate at the high levels,
where repetition and many ``g`` stages add up large magnitudes. A small RMS
loses resolution at AL1. The sweep below decodes the same soft values with
the bit-exact decoder and with min-sum float, so a gap between the two is the
cost of the 8-bit saturation alone. ``make accuracy`` runs it first, with
4,000 trials per cell (``--sweep-trials``).

.. list-table:: Block errors in 4,000 trials against the quantizer RMS, bit-exact / min-sum float
   :header-rows: 1

   * - AL, A, Es/N0
     - RMS 3
     - RMS 4
     - RMS 5
     - RMS 6
     - RMS 8
     - RMS 11
   * - 1, 40, 3 dB
     - 85 / 81
     - 78 / 77
     - 81 / 81
     - 74 / 72
     - 74 / 72
     - 69 / 68
   * - 4, 40, -4.5 dB
     - 102 / 103
     - 90 / 92
     - 92 / 91
     - 92 / 92
     - 94 / 94
     - 87 / 87
   * - 16, 40, -10 dB
     - 12 / 12
     - 13 / 13
     - 12 / 12
     - 15 / 15
     - 15 / 13
     - 19 / 12

With fast nodes the saturation costs little even at RMS 11, where AL16
loses 19 frames against 12. Before the fast nodes, when the bit-exact
decoder took one leaf at a time, the same sweep with 8,000 trials per cell
lost 121 frames against 27 at AL16 and RMS 8. We expect the difference
comes from the ``g`` stages below each node, which the fast nodes skip and
where the sums saturate, but we have not measured that alone. We keep RMS
5, which costs nothing at AL16 and leaves AL1 within 0.1 dB of the
floating-point decoder. A demapper that scales its output differently must
be checked against this table.

Fixed-point choices
-------------------

.. list-table::
   :header-rows: 1

   * - Choice
     - Bit-exact decoder
     - Floating-point reference
     - Measured effect
   * - Soft-value scale into the LLR domain
     - 1, a soft value is an LLR
     - ``2*sqrt(2)*y/N0``
     - part of the total loss below
   * - LLR width
     - 8 bits, saturated at ±127 after every repetition addition and every
       ``g``
     - unbounded
     - none at AL1 and AL16, 1 frame in 92 at AL4 (sweep, RMS 5)
   * - Punctured and shortened positions
     - 0 and +127
     - 0 and 10\ :sup:`6`
     - none expected, not measured alone
   * - Check node
     - min-sum
     - exact ``f``
     - -0.01 to 0.05 dB (min-sum float column)
   * - Path metric update
     - ``|λ|`` when the decision disagrees with ``h(λ)``
     - ``ln(1 + exp(-(1-2u)λ))``
     - included in the min-sum column
   * - Path metric width
     - 12 bits, saturated at 4,095, renormalized to rank 0 after every
       split
     - unbounded double
     - not measured alone, part of the total loss
   * - Fast nodes
     - RATE0 of any size, RATE1 and REP up to 32 positions, SPC of 4 to 32
       positions. A RATE1 node takes at most seven splits on its least
       reliable positions and an SPC node examines at most eight
     - one leaf at a time
     - node loss column below
   * - Accumulated offset
     - 20 bits, saturated
     - unbounded
     - reporting only, no effect on the outcome
   * - Record metric and confidence
     - 16 and 12 bits, saturated
     - none
     - reporting only

Accuracy
--------

The table gives the Es/N0 at 1% block error rate for a 40-bit and a 60-bit
DCI at AL1, AL4 and AL16 over AWGN with QPSK, with one RNTI. A block error is
any outcome other than PASS with the transmitted payload. The figures were
measured by ``make accuracy``, which runs ``python3 dv/model/accuracy.py``
with its defaults on four processes and prints its run time, seeds and trial
counts with the table. The last run, on commit 197c12e, took 4,796 s on 4
processes on a heavily loaded machine, with 441,000 trials on the grid.

The script first places a grid for each case. A coarse pass of seven points
1 dB apart runs each point until every decoder has 20 block errors or the
point has 1,000 trials. The grid is ten points 0.25 dB apart, starting four
steps below the coarse crossing of the floating-point decoder. Each grid
point then runs in chunks of 500 trials and stops at the first of these:

- every decoder (float, min-sum float, bit-level and bit-exact) has at
  least 100 block errors;
- the point has 20,000 trials;
- the point has at least 4,000 trials and every decoder's block error rate
  is at most 0.125%, an eighth of the target.

A grid whose first point is already below 1%, or whose last point is still
at or above it, for any decoder is extended by three points at that end,
and the new points run by the same rule, in at most four rounds. The 1%
crossing is interpolated in log BLER between the two grid points around it.
From the error counts of the two points around it, the standard deviation
of each crossing is about 0.05 dB. Every decoder sees the same received
values, so the differences between columns are known better than the
crossings themselves.

.. list-table:: Es/N0 (dB) at 1% BLER, list size 8
   :header-rows: 1

   * - AL
     - A
     - Float
     - Min-sum float
     - Bit-level
     - Bit-exact
     - Node loss (dB)
     - Loss (dB)
   * - 1
     - 40
     - 3.05
     - 3.05
     - 3.13
     - 3.13
     - 0.00
     - 0.08
   * - 1
     - 60
     - 5.05
     - 5.04
     - 5.13
     - 5.13
     - -0.01
     - 0.08
   * - 4
     - 40
     - -4.32
     - -4.27
     - -4.25
     - -4.25
     - 0.00
     - 0.06
   * - 4
     - 60
     - -3.06
     - -3.04
     - -3.01
     - -3.01
     - 0.00
     - 0.05
   * - 16
     - 40
     - -10.37
     - -10.35
     - -10.29
     - -10.34
     - -0.05
     - 0.03
   * - 16
     - 60
     - -9.21
     - -9.16
     - -9.11
     - -9.14
     - -0.04
     - 0.07

The rerun on commit 197c12e gave the same crossings and the same RMS sweep
as the run before it.

The loss is the bit-exact decoder against the floating-point decoder, and
every loss is within the 0.2 dB target of the requirements. The node loss
is the bit-exact decoder against the bit-level decoder with the same
arithmetic, so it is the cost of the fast nodes alone. It is nil at AL1 and
AL4, and at AL16 the fast nodes gain about 0.05 dB, in line with the
sweep above. At AL1 the loss comes from the 6-bit input,
because min-sum alone costs nothing there.

The floating-point decoder agrees with py3gpp's polar decoder at high SNR on
the repetition levels, where py3gpp builds the same frozen set. py3gpp's
decoder is plain successive cancellation whatever list size it is given,
so it serves as a high-SNR check only and never as the reference of a loss. The
bit-exact decoder agrees path by path with a slow implementation of the node
rules, and the bit-level decoder with a plain transcription of the leaf
rules. These checks run in ``make test``.

OSD
---

The OSD accepts its winner for an RNTI when the free CRC bits match,
``score * 65536 <= OSD_THRESHOLD[c] * total`` and ``total >= OSD_FLOOR[c]``,
where c is the class of the code, ``2 * log2(AL) + (A > 40 ? 1 : 0)``. The
two DCI sizes of the OSD target run, 40 and 56 bits, therefore fall in
different classes at every level. Each class has its own pair of
registers, and they reset to the settings we recommend:

.. list-table:: Reset values of the OSD acceptance registers
   :header-rows: 1

   * - AL
     - OSD_THRESHOLD, A <= 40
     - OSD_THRESHOLD, A = 41 to 56
     - OSD_FLOOR
   * - 1
     - 3,776
     - 1,344
     - 128
   * - 2
     - 11,264
     - 8,576
     - 128
   * - 4
     - 18,048
     - 16,128
     - 128
   * - 8
     - 19,136
     - 17,344
     - 128
   * - 16
     - 19,456
     - 17,792
     - 128

The values sit in one table of the RTL package (``OsdAcceptReset``), of the
model (``RESET_ACCEPT``) and of the register header
(``RWB_OSD_ACCEPT_RESET``), and a new target run changes all three. A
threshold must hold the false-alarm limit for the longest DCI of its class,
because a shorter payload gives a sparser code that tolerates a higher
threshold at the same level. Each value is therefore chosen on the 40-bit
or the 56-bit code, by the rule given under Measurement.

We first split the classes at 48 bits. There the 48-bit code set the AL1
threshold of the lower class to 2,560 (chosen at the full limit on 100,000
candidates), where the 40-bit DCI recovers 2.0% of its lost frames. With
the split at 40 bits a 48-bit DCI takes the setting of the 56-bit code, and
``make osd-targets-48`` checks that it stays within the limit there, with
100,000 candidates in each set:

.. list-table:: 48-bit DCIs at the reset values of their class, ``make osd-targets-48``, 5,000 frames per pair
   :header-rows: 1

   * - AL
     - Es/N0 (dB)
     - OSD_THRESHOLD
     - False alarms, 8 RNTIs (tuning, fresh)
     - Lost frames
     - Recovered
     - Fraction
   * - 1
     - 3.03
     - 1,344
     - 0, 0
     - 517
     - 3
     - 0.006
   * - 2
     - -1.09
     - 8,576
     - 0, 0
     - 533
     - 86
     - 0.161

The last run took 181 s on 3 processes on a shared machine. The largest
threshold by the rule for 48 bits is 2,432 at AL1 and 10,176 at AL2, so
the margin is wide.

Measurement
~~~~~~~~~~~

``make osd-targets`` runs ``python3 dv/model/osd_targets.py`` on the
bit-exact model with its fast-node list decoder, at every level with DCI
sizes of 40 and 56 bits. Thresholds are chosen on one set of noise-only
candidates (the tuning set) and the false-alarm target is counted on
another (the fresh set), whose seeds differ in name, so that no count of
the target comes from the trials that set the threshold. The rule is:

- The recommended threshold of a pair is the largest multiple of 64 whose
  false alarms with eight RNTIs on the tuning set are at most half the
  limit, 10 in 200,000 candidates, at the class's floor.
- The target is met at a pair when its false alarms with eight RNTIs on
  the fresh set, at the pair's threshold, are at most the limit itself,
  20 in 200,000 candidates. A pair over the limit, or a fresh set under
  100,000 candidates, fails the run with a non-zero exit.

Half the limit leaves room for the spread of the counts. The largest
threshold that meets a count is one where that set happened to fall low,
so fresh trials at it give more false alarms than the set that chose it.
The thresholds chosen at the full limit on the first 100,000 tuning
candidates (4,096, 1,536, 11,648, 8,832, 18,368, 16,384, 19,328, 17,536,
19,648 and 17,920) gave 12 to 35 false alarms in the 200,000 fresh
candidates, over the limit at AL1 with 40 and 56 bits, AL2 with 40 bits
and AL4 with 56 bits (``make osd-targets`` on commit 3b2d25f).

The last run on commit 3b2d25f added 100,000 tuning candidates and the
200,000 fresh candidates per pair (``--load``) to the saved trials of a run
on commit dedd92d, which holds the same seeds, frames and 10% points with
100,000 tuning candidates. The first part took 1,296 s and the second
2,669 s, both on 3 processes on a machine shared with other jobs (load
average 15 to 24 on 8 cores), so a whole run takes about 65 minutes there.

``--load`` reprints the tables from the trials kept in the build folder, and
adds the chunks of either set that a saved run lacks, so ``--trials`` and
``--fresh`` can grow a set without redoing it. ``--levels`` and ``--sizes``
restrict the run. By default each pair is reported at its recommended
threshold at its class's floor, ``--reset-values`` reports it at its
class's reset values, and ``--threshold`` and ``--floor`` at one setting for
all. The target is counted on the fresh set in every mode. The run also
prints, by class, the largest threshold by the rule with one and with
eight RNTIs beside the reset values and their recovery and false alarms on
both sets. For each pair the run contains:

- A search for the Es/N0 where list-8 decoding alone has a 10% block error
  rate, with one RNTI. That point is interpolated in log BLER from nine
  points 0.25 dB apart with 1,500 frames each.
- 200,000 noise-only candidates in the tuning set and 200,000 in the fresh
  set, quantized with the gain of the pair's own 10% point, so their energy
  is that of an empty CCE next to a DCI at that point. Each candidate is
  checked against eight random RNTIs. List decoding runs first, and OSD
  then runs over all eight RNTIs on every candidate that list decoding
  failed. A false alarm is a candidate with an accepted RNTI.
- 20,000 frames at the 10% point with one RNTI. A frame that list decoding
  loses is recovered when OSD accepts the sent payload. Every lost frame
  also runs through the floating-point OSD below.

The seeds are named ``osd_targets/noise/AL/A/CHUNK`` for the tuning set,
``osd_targets/fresh/AL/A/CHUNK`` for the fresh set and
``osd_targets/frames/AL/A/CHUNK`` for the frames (chunks of 2,500 trials),
and ``osd_targets/search/AL/A/ES_N0`` for the search. The floor is 128 in
every figure below unless a table says otherwise. At the 40- and 56-bit
pairs the reset values are the recommended thresholds, so the figures
below hold both for the run's choice and for the reset values.

.. list-table:: Noise-only candidates at the reset values, ``make osd-targets``, 200,000 per pair in each set
   :header-rows: 1

   * - AL
     - A
     - Es/N0 (dB)
     - List decoding passes (tuning, fresh)
     - Tuning false alarms, 1 RNTI
     - Tuning false alarms, 8 RNTIs
     - Fresh false alarms, 8 RNTIs
     - Fresh, per 100,000
     - Lowest total (tuning)
   * - 1
     - 40
     - 2.12
     - 2, 0
     - 1
     - 8
     - 14
     - 7.0
     - 183
   * - 1
     - 56
     - 3.91
     - 4, 0
     - 1
     - 9
     - 11
     - 5.5
     - 160
   * - 2
     - 40
     - -1.79
     - 2, 0
     - 0
     - 10
     - 10
     - 5.0
     - 517
   * - 2
     - 56
     - -0.58
     - 2, 1
     - 1
     - 6
     - 10
     - 5.0
     - 487
   * - 4
     - 40
     - -5.24
     - 0, 1
     - 3
     - 10
     - 4
     - 2.0
     - 1,278
   * - 4
     - 56
     - -4.12
     - 0, 0
     - 2
     - 9
     - 12
     - 6.0
     - 1,221
   * - 8
     - 40
     - -8.30
     - 1, 3
     - 0
     - 8
     - 9
     - 4.5
     - 2,088
   * - 8
     - 56
     - -7.14
     - 1, 1
     - 5
     - 9
     - 6
     - 3.0
     - 2,056
   * - 16
     - 40
     - -11.23
     - 0, 0
     - 1
     - 10
     - 5
     - 2.5
     - 3,091
   * - 16
     - 56
     - -10.18
     - 0, 1
     - 2
     - 8
     - 10
     - 5.0
     - 3,071

Every pair meets the target on the fresh set, with 4 to 14 false alarms
against the limit of 20 (2.0 to 7.0 per 100,000). The run ends with a
non-zero exit when a pair does not.

.. list-table:: Frames that list decoding loses at its 10% BLER, recovered by OSD at the reset values, ``make osd-targets``
   :header-rows: 1

   * - AL
     - A
     - Es/N0 (dB)
     - Lost of 20,000
     - OSD_THRESHOLD
     - Recovered
     - Fraction
   * - 1
     - 40
     - 2.12
     - 2,065
     - 3,776
     - 832
     - 0.403
   * - 1
     - 56
     - 3.91
     - 1,806
     - 1,344
     - 87
     - 0.048
   * - 2
     - 40
     - -1.79
     - 2,088
     - 11,264
     - 319
     - 0.153
   * - 2
     - 56
     - -0.58
     - 2,240
     - 8,576
     - 354
     - 0.158
   * - 4
     - 40
     - -5.24
     - 2,251
     - 18,048
     - 36
     - 0.016
   * - 4
     - 56
     - -4.12
     - 2,065
     - 16,128
     - 15
     - 0.007
   * - 8
     - 40
     - -8.30
     - 2,248
     - 19,136
     - 22
     - 0.010
   * - 8
     - 56
     - -7.14
     - 1,863
     - 17,344
     - 4
     - 0.002
   * - 16
     - 40
     - -11.23
     - 1,820
     - 19,456
     - 17
     - 0.009
   * - 16
     - 56
     - -10.18
     - 1,854
     - 17,792
     - 4
     - 0.002

No lost frame was accepted with a wrong payload. The recovery target of one
fifth is met at AL1 with 40 bits only. The rule costs recovery at AL1,
where the thresholds fell furthest. There the former thresholds of 4,096
and 1,536, the largest within the full limit on the first 100,000 tuning
candidates, recovered 52.1% and 12.8% of the lost frames, but gave 35 and
26 false alarms on the fresh set, over the limit of 20 (on commit 3b2d25f).
At the other pairs the recovery is within 0.2 points of those thresholds.

An earlier run quantized the noise of both sizes with the gain of the
40-bit point (2.0 dB at AL1). There a shared threshold of 1,664 gave 8
false alarms at AL1 with 56 bits and recovered 21.7% of its lost frames.
With the gain of the 56-bit pair's own point (3.91 dB) the same threshold
gives 21 false alarms on 100,000 candidates.

Where the lost frames go
~~~~~~~~~~~~~~~~~~~~~~~~

For every lost frame the run compares the sent codeword with the 65 test
words of the attempt (order 0 and the 64 single flips of the basis). The
sent word is a test word exactly when at most one basis decision is wrong.

.. list-table:: Lost frames by cause at the reset values, ``make osd-targets``
   :header-rows: 1

   * - AL
     - A
     - Lost
     - Sent word not a test word
     - A test word, not the winner
     - The winner, over the threshold
     - Recovered
   * - 1
     - 40
     - 2,065
     - 656
     - 11
     - 566
     - 832
   * - 1
     - 56
     - 1,806
     - 327
     - 0
     - 1,392
     - 87
   * - 2
     - 40
     - 2,088
     - 1,766
     - 0
     - 3
     - 319
   * - 2
     - 56
     - 2,240
     - 1,884
     - 0
     - 2
     - 354
   * - 4
     - 40
     - 2,251
     - 2,215
     - 0
     - 0
     - 36
   * - 4
     - 56
     - 2,065
     - 2,050
     - 0
     - 0
     - 15
   * - 8
     - 40
     - 2,248
     - 2,226
     - 0
     - 0
     - 22
   * - 8
     - 56
     - 1,863
     - 1,859
     - 0
     - 0
     - 4
   * - 16
     - 40
     - 1,820
     - 1,803
     - 0
     - 0
     - 17
   * - 16
     - 56
     - 1,854
     - 1,850
     - 0
     - 0
     - 4

Two more causes are counted and were empty at every pair: list decoding
passing a wrong payload, which keeps the frame from OSD, and a winner whose
free bits fail. The second cannot happen when the winner is the sent word,
whose CRC is right. No frame failed the floor.

- At AL4, AL8 and AL16 at least 98% of the lost frames have two or more
  wrong decisions among the basis positions, 5.4 to 6.8 on average. The
  basis is the 48 or 64 most reliable of 432 or 512 positions, and at these
  low rates the most reliable positions still carry wrong decisions that a
  single flip cannot repair. At AL2 this holds for 84% of them, with 3.0 on
  average.
- At AL1 the sent word is a test word in 68% (40 bits) and 82% (56 bits)
  of the lost frames and almost always the winner. At 56 bits the threshold
  is the limit: 1,392 frames have the sent word as the winner but a score
  over 1,344/65,536 of the total. The code of rate 80/108 is dense, and with
  65 test words, eight RNTIs and only eight free CRC bits about 3% of
  noise-only candidates have a winner with matching free bits, so the
  threshold alone must reject nearly all of them.

Floating-point OSD
~~~~~~~~~~~~~~~~~~

``dv/model/rwb_model/osd_float.py`` is a separate order-1 OSD in floating
point. It builds the generator from the encoder (payload unit vectors with
the CRC bits they cause, and the last eight CRC bits as free message bits),
sorts the unquantized channel LLRs ``2*sqrt(2)*y/N0`` after rate recovery
(repetitions add, punctured and shortened positions are 0), and reduces the
sorted generator beside an identity with galois. It scores the 65 test words
over every position and checks the free bits of each. Its self-tests check
the generator against the encoder, the reduction against galois, the test
words and the winner against a brute-force decode of a 5 by 12 code, and the
sort, basis and scores against the bit-exact OSD on the same integer LLRs.

.. list-table:: Bit-exact and floating-point OSD on the same lost frames, as fractions of the lost frames
   :header-rows: 1

   * - AL
     - A
     - Sent word a test word, bit-exact
     - Same, float
     - Recovered, bit-exact
     - Recovered, float
   * - 1
     - 40
     - 0.682
     - 0.699
     - 0.403
     - 0.410
   * - 1
     - 56
     - 0.819
     - 0.853
     - 0.048
     - 0.047
   * - 2
     - 40
     - 0.154
     - 0.160
     - 0.153
     - 0.159
   * - 2
     - 56
     - 0.159
     - 0.166
     - 0.158
     - 0.164
   * - 4
     - 40
     - 0.016
     - 0.015
     - 0.016
     - 0.015
   * - 4
     - 56
     - 0.007
     - 0.008
     - 0.007
     - 0.008
   * - 8
     - 40
     - 0.010
     - 0.008
     - 0.010
     - 0.008
   * - 8
     - 56
     - 0.002
     - 0.002
     - 0.002
     - 0.002
   * - 16
     - 40
     - 0.009
     - 0.006
     - 0.009
     - 0.006
   * - 16
     - 56
     - 0.002
     - 0.001
     - 0.002
     - 0.001

A floating-point winner is accepted at the same threshold as a fraction of
its own total, with the bit-exact total against the floor. This OSD recovers
a fifth at no pair where the bit-exact OSD does not, so the misses are not
a defect of the design. The small gap at AL1 and AL2 (up to 3.4 points of
test-word hits at AL1 with 56 bits) comes from the quantized weights alone.
Given the same integer LLRs, the two OSDs have the same sort, basis and
scores (a self-test in ``make test-model``), so nothing in the algorithm
differs. The unquantized LLRs order positions of nearly equal reliability
differently from the 6-bit soft values, which can change the basis.

Winner among the CRC-consistent words
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The second pass checks the free bits of the overall minimum only. As an
alternative we take the lowest score among the test words whose free bits
match. Each flip changes the free-bit syndrome by a constant of its
transform row, so the syndrome of every test word is one XOR away. The
bit-exact model keeps this behind an option of ``attempt`` that is off by
default, and the run chooses its threshold by the same rule.

.. list-table:: Lowest CRC-consistent winner at its own recommended threshold, ``make osd-targets``
   :header-rows: 1

   * - AL
     - A
     - OSD_THRESHOLD
     - Recovered
     - Fraction
     - Design's fraction
     - Tuning false alarms, 8 RNTIs
   * - 1
     - 40
     - 3,776
     - 834
     - 0.404
     - 0.403
     - 8
   * - 1
     - 56
     - 1,344
     - 87
     - 0.048
     - 0.048
     - 9
   * - 2
     - 40
     - 11,200
     - 319
     - 0.153
     - 0.153
     - 8
   * - 2
     - 56
     - 8,576
     - 354
     - 0.158
     - 0.158
     - 6
   * - 4, 8, 16
     - 40, 56
     - as the design
     - as the design
     - as the design
     - as the design
     - 8 to 10

It recovers 2 more frames at AL1 with 40 bits and the same elsewhere. The
sent word is a test word but not the winner in only 11 lost frames in all,
while the alternative gives noise a matching word far more often: at AL1
with 56 bits and a threshold of 3,500 it has 21,881 false alarms in
200,000 tuning candidates against 4,909 for the design. We do not recommend it.

The floor
~~~~~~~~~

The run also searches the floor with the threshold. Noise-only candidates
carry less energy than a DCI at the same gain (the lowest total of a lost
frame is 349 at AL1 with 40 bits, against a median of 264 for noise), so a
floor between the two lets the threshold rise:

.. list-table:: Settings with the floor searched as well, ``make osd-targets``
   :header-rows: 1

   * - AL
     - A
     - OSD_THRESHOLD
     - OSD_FLOOR
     - Recovered fraction
     - Wrong accepts
     - Tuning false alarms, 8 RNTIs
   * - 1
     - 40
     - 6,784
     - 320
     - 0.677
     - 1
     - 9
   * - 1
     - 56
     - 65,472
     - 288
     - 0.819
     - 1
     - 4
   * - 2
     - 40
     - 12,032
     - 688
     - 0.154
     - 0
     - 9
   * - 2
     - 56
     - 9,344
     - 640
     - 0.159
     - 0
     - 10

At AL4 and above the floor gains nothing. We keep the floor at 128, because
a high floor protects only against empty CCEs, and it depends on the
demapper's scaling, which is outside the block. A DCI sent to another RNTI
has full energy, so there the threshold alone decides (see below). The floor
of 128 rejects the all-zero candidate, whose score and total are both 0
(R7), and candidates with almost no energy.

DCIs for other RNTIs
~~~~~~~~~~~~~~~~~~~~

The requirement counts noise-only candidates. A DCI sent to another RNTI is
a codeword, which comes closer to an accepted word than noise does.
``make osd-other-rnti`` sends 5,000 such DCIs per pair at the pair's 10%
point, tests each against eight other RNTIs, and reports at the reset
values and at the searched floor of the last ``make osd-targets`` run. The
last run took 85 s on 3 processes on a shared machine.

.. list-table:: DCIs sent to another RNTI, ``make osd-other-rnti``, 5,000 per pair, each tested against eight other RNTIs
   :header-rows: 1

   * - AL
     - A
     - List decoding passes
     - OSD accepts, reset values
     - OSD accepts, floor searched
     - Lowest threshold that accepts one
   * - 1
     - 40
     - 1
     - 1
     - 36
     - 3,716
   * - 1
     - 56
     - 0
     - 0
     - 142
     - 2,405
   * - 2
     - 40
     - 0
     - 2
     - 9
     - 9,752
   * - 2
     - 56
     - 0
     - 1
     - 3
     - 8,365
   * - 4
     - 40
     - 4
     - 2
     - 2
     - 16,979
   * - 4
     - 56
     - 1
     - 1
     - 1
     - 14,255
   * - 8
     - 40
     - 0
     - 3
     - 3
     - 18,818
   * - 8
     - 56
     - 1
     - 2
     - 2
     - 16,680
   * - 16
     - 40
     - 1
     - 1
     - 1
     - 18,538
   * - 16
     - 56
     - 3
     - 5
     - 5
     - 16,836

OSD at the reset values accepted 0 to 5 of 5,000 of these DCIs
(up to 10 in 10,000), as often as the noise-only limit allows and about as
often as list decoding itself passed them (0 to 4). The searched floor
would have accepted 36 and 142 at AL1, so we do not use it. Where OSD
recovers little (AL4 and above, under 2% of the lost frames), software may
prefer a threshold below the last column, or leave OSD off for those
classes. The counts are too small to set a threshold from them.

Escalation thresholds
---------------------

A two-path decode of an adaptive job is decoded again with eight paths when
every path of its list died and its best metric ``min(65535, offset +
metric(0))`` is at most ``ESC_THRESHOLD[c]``. A frame is lost to adaptive
decoding when eight-path decoding gives the sent payload, the two-path
decode does not, and the decode does not escalate, because the two-path
decode passed a wrong payload, kept a path alive or failed with a metric
over the threshold. We recommend for each class the smallest threshold at
which adaptive decoding loses at most one frame in 1,000 of those that
eight-path decoding decodes. The rule must hold at each of two SNRs, those
of eight-path decoding's 10% and 1% block error rates, at the class's
smallest and test sizes and at both soft-value scales below, so the
recommended value is the largest of the thresholds found there. These
values are the reset values of ``ESC_THRESHOLD`` (Smallest sizes and twice
the scale, below).

Method
~~~~~~

``make esc-thresholds`` runs ``python3 dv/model/esc_thresholds.py --full``
on 3 processes on the bit-exact model and keeps its trials in the build
folder, from which ``--load`` reprints the tables. Each class is measured
at two DCI sizes, its smallest (12 bits for the lower class and 41 for the
upper) and the size of the accuracy table (40 or 60 bits), and at two
soft-value scales, RMS 5 and RMS 10. For each class the run contains:

- A search for the Es/N0 of eight-path decoding's 10% and 1% block error
  rates at each size, with one RNTI, at RMS 5. Eleven points 0.25 dB apart
  run 4,000 frames each, and each crossing is interpolated in log BLER
  between its two neighbours.
- 100,000 frames at each of the two points of each size and scale, with a
  random payload and a random RNTI, tested against that RNTI only. Every
  frame is decoded at two and at eight paths from the same soft values.
  The run keeps the two-path outcome (PASS with the sent payload, PASS with
  another payload, FAIL), the best metric of a failed decode and whether
  every path was dead, and the eight-path outcome. Both scales quantize the
  same received values.
- 50,000 noise-only candidates per size and scale, quantized with the gain
  of the size's 10% point as in the OSD target run, each decoded at two
  paths against eight random RNTIs.

The seeds are named ``esc_thresholds/search/AL/A/ES_N0/CHUNK``,
``esc_thresholds/frames/AL/A/ES_N0/CHUNK`` and
``esc_thresholds/noise/AL/A/CHUNK``, in chunks of 2,500 trials, so the
frames of the 40- and 60-bit codes at RMS 5 are those of the release's run.
The last run took 1,506 s on 3 processes on a shared machine, and gave the
release's thresholds and losses for those codes. A rerun on commit 197c12e,
whose decoder model is release 1.2's, gave every figure below again (the
same thresholds, frame counts, losses and escalations), in 2,505 s on 3
processes beside other runs. ``make esc-thresholds
QUICK=1`` runs 5,000 frames per point, 1,000 per search point and 2,500
noise-only candidates, in a few minutes, for a first look. It is not part
of CI.

Results
~~~~~~~

.. list-table:: Escalation thresholds of the 40- and 60-bit codes at RMS 5, ``make esc-thresholds``, 100,000 frames per point
   :header-rows: 1

   * - Class
     - AL
     - A
     - Es/N0 at 10% (dB)
     - Es/N0 at 1% (dB)
     - Smallest threshold at 1%
     - Threshold at 40 or 60 bits
     - Lost at 10%
     - Lost at 1%
     - Noise-only candidates escalated
   * - 0
     - 1
     - 40
     - 2.17
     - 3.02
     - 30
     - 33
     - 87 of 90,262
     - 30 of 98,647
     - 1.000
   * - 1
     - 1
     - 60
     - 4.25
     - 5.12
     - 16
     - 17
     - 69 of 89,707
     - 23 of 98,913
     - 1.000
   * - 2
     - 2
     - 40
     - -1.77
     - -0.86
     - 144
     - 157
     - 80 of 90,265
     - 14 of 98,912
     - 1.000
   * - 3
     - 2
     - 60
     - -0.23
     - 0.64
     - 107
     - 118
     - 81 of 89,414
     - 7 of 98,929
     - 1.000
   * - 4
     - 4
     - 40
     - -5.19
     - -4.26
     - 444
     - 466
     - 89 of 89,948
     - 17 of 98,919
     - 1.000
   * - 5
     - 4
     - 60
     - -3.89
     - -3.09
     - 391
     - 409
     - 81 of 89,485
     - 15 of 98,737
     - 1.000
   * - 6
     - 8
     - 40
     - -8.27
     - -7.37
     - 759
     - 785
     - 87 of 89,510
     - 16 of 98,730
     - 1.000
   * - 7
     - 8
     - 60
     - -6.97
     - -6.12
     - 683
     - 704
     - 87 of 89,323
     - 30 of 98,918
     - 1.000
   * - 8
     - 16
     - 40
     - -11.29
     - -10.36
     - 1,135
     - 1,158
     - 89 of 89,609
     - 36 of 98,905
     - 1.000
   * - 9
     - 16
     - 60
     - -10.02
     - -9.10
     - 1,025
     - 1,057
     - 85 of 89,033
     - 23 of 99,078
     - 1.000

The losses are counted at the threshold of the 40- or 60-bit code, against
the frames that eight-path decoding decodes at that point. The 10% point
sets the threshold of every class, because its failed two-path decodes reach higher
metrics. At AL1 the metrics are small integers, so one step of the
threshold moves the loss by far more than elsewhere (87 frames at 33 and 137
at 32 with 40 bits). No two-path decode passed a wrong payload and no
failed one kept a path alive, so every loss is a failed two-path decode
whose metric is over the threshold. Adaptive decoding also gains a few frames, which pass at two
paths and fail at eight (39 to 64 per 100,000 at the 10% point, 4 to 11 at
the 1% point).

Every noise-only candidate escalates at these thresholds, so the
metric does not tell noise from a codeword here. A two-path list on noise
ends early with less metric than the list of a failed codeword. We expect
that noise lists die at an earlier CRC check, but we have not measured where
the lists end. The table below gives the metrics of the noise-only
candidates and the losses at the threshold that escalates half of them:

.. list-table:: Two-path metrics of noise-only candidates against the losses
   :header-rows: 1

   * - Class
     - Median noise metric
     - Largest noise metric
     - Threshold at 40 or 60 bits
     - Lost at the median, 10% / 1% point
   * - 0
     - 12
     - 25
     - 33
     - 13,573 / 4,389
   * - 1
     - 3
     - 10
     - 17
     - 15,553 / 4,903
   * - 2
     - 96
     - 145
     - 157
     - 14,356 / 3,840
   * - 3
     - 67
     - 106
     - 118
     - 15,428 / 4,304
   * - 4
     - 361
     - 459
     - 466
     - 14,270 / 3,908
   * - 5
     - 303
     - 391
     - 409
     - 15,396 / 4,433
   * - 6
     - 631
     - 778
     - 785
     - 13,653 / 3,811
   * - 7
     - 549
     - 690
     - 704
     - 13,682 / 3,568
   * - 8
     - 938
     - 1,150
     - 1,158
     - 12,856 / 3,649
   * - 9
     - 826
     - 1,046
     - 1,057
     - 13,635 / 3,077

At a threshold that escalates half the noise-only candidates, adaptive
decoding loses 14% to 17% of the frames at the 10% point and 3% to 5% at the
1% point. In adaptive mode an empty candidate therefore costs a two-path and
an eight-path decode at any threshold that meets the loss limit, and the
saving comes from the candidates that pass at two paths.

Smallest sizes and twice the scale
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Release 1.1's reset values were set at 40 and 60 bits, and every class
needs more at its smallest size (12 or 41 bits). The short code is decoded at a lower SNR,
where a failed two-path list of a good frame ends with a larger metric. The
table gives, by class, the smallest threshold over the smallest size's two
points at RMS 5, its excess over release 1.1's value, the frames of that
size that adaptive decoding loses at that value (against those that
eight-path decoding decodes), and the largest threshold over both sizes at
RMS 10. The 10% point of the smallest size sets every value.

.. list-table:: Escalation thresholds at the smallest sizes and at RMS 10, ``make esc-thresholds``, 100,000 frames per point
   :header-rows: 1

   * - Class
     - AL
     - ESC_THRESHOLD, release 1.1
     - Smallest size, RMS 5
     - Excess
     - Lost at release 1.1's value, 10% point
     - Lost at release 1.1's value, 1% point
     - Both sizes, RMS 10
   * - 0
     - 1
     - 33
     - 77
     - 44
     - 15,343 of 90,319
     - 5,143 of 98,853
     - 155
   * - 1
     - 1
     - 17
     - 33
     - 16
     - 8,639 of 90,107
     - 2,043 of 98,984
     - 66
   * - 2
     - 2
     - 157
     - 224
     - 67
     - 12,787 of 90,463
     - 3,629 of 98,941
     - 448
   * - 3
     - 2
     - 118
     - 154
     - 36
     - 4,979 of 89,785
     - 1,101 of 98,872
     - 308
   * - 4
     - 4
     - 466
     - 562
     - 96
     - 10,279 of 90,294
     - 2,648 of 98,749
     - 1,128
   * - 5
     - 4
     - 409
     - 460
     - 51
     - 3,311 of 89,695
     - 701 of 98,926
     - 923
   * - 6
     - 8
     - 785
     - 916
     - 131
     - 8,311 of 90,230
     - 1,565 of 99,249
     - 1,826
   * - 7
     - 8
     - 704
     - 775
     - 71
     - 2,643 of 90,512
     - 722 of 98,854
     - 1,557
   * - 8
     - 16
     - 1,158
     - 1,334
     - 176
     - 7,440 of 89,958
     - 1,759 of 98,999
     - 2,654
   * - 9
     - 16
     - 1,057
     - 1,156
     - 99
     - 2,110 of 89,916
     - 492 of 99,120
     - 2,300

At release 1.1's values adaptive decoding loses 2.3% to 17% of the frames of
the smallest size at its 10% point, against a limit of 0.1%. The metric
grows with the soft-value scale, so at RMS 10 every class needs about twice
its RMS 5 value, and at release 1.1's values adaptive decoding loses 9% to 23%
of the test-size frames at the 10% point. Nearly every noise-only candidate
escalates at the RMS 5 values at RMS 5 and at the RMS 10 values at RMS 10
(at least 49,899 of 50,000 per size and scale), so a larger threshold costs
noise-only candidates almost nothing more. A larger reset value is needed in every
class, by 16 (class 1) to 176 (class 8) at RMS 5 and by 49 to 1,496 at RMS
10. As for the rejection thresholds, the largest value over both sizes and
both scales holds, so the reset values are now those of the last column:
155, 66, 448, 308, 1,128, 923, 1,826, 1,557, 2,654 and 2,300 for classes 0
to 9. At RMS 5 they escalate more failed two-path decodes of codewords than
needed, which costs time on those failures only.

Accuracy in adaptive mode
~~~~~~~~~~~~~~~~~~~~~~~~~

``make accuracy-adaptive`` runs ``python3 dv/model/accuracy.py --adaptive``
at the thresholds of ``ESC_THRESHOLDS`` (the model's reset values when
empty). Each frame is decoded at two paths and takes the eight-path result
when it escalates. The run decodes in floating point, at eight paths
bit-exact and in adaptive mode only, with the grid, seeds and stopping
rules of the accuracy run, so it sees the same received values as the table
in Accuracy and repeats its float and bit-exact crossings. The last run, on
commit 197c12e at the reset values, took 521 s on 3 processes, with 439,500
trials on the grid.

.. list-table:: Es/N0 (dB) at 1% BLER in adaptive mode at the reset values of ESC_THRESHOLD, ``make accuracy-adaptive``
   :header-rows: 1

   * - AL
     - A
     - ESC_THRESHOLD
     - Float, list 8
     - Bit-exact, list 8
     - Adaptive
     - Loss, list 8 (dB)
     - Loss, adaptive (dB)
     - Escalated frames near the crossing
   * - 1
     - 40
     - 155
     - 3.05
     - 3.13
     - 3.13
     - 0.07
     - 0.07
     - 0.042 at 3.25 dB
   * - 1
     - 60
     - 66
     - 5.05
     - 5.13
     - 5.13
     - 0.08
     - 0.08
     - 0.049 at 5.25 dB
   * - 4
     - 40
     - 1,128
     - -4.32
     - -4.25
     - -4.25
     - 0.06
     - 0.06
     - 0.074 at -4.25 dB
   * - 4
     - 60
     - 923
     - -3.06
     - -3.01
     - -3.01
     - 0.05
     - 0.05
     - 0.075 at -3.00 dB
   * - 16
     - 40
     - 2,654
     - -10.37
     - -10.34
     - -10.34
     - 0.03
     - 0.03
     - 0.061 at -10.25 dB
   * - 16
     - 60
     - 2,300
     - -9.21
     - -9.14
     - -9.14
     - 0.07
     - 0.06
     - 0.091 at -9.25 dB

Every adaptive loss is within the 0.2 dB target, and adaptive decoding
costs nothing against eight-path decoding to two decimals. At AL16 with
60 bits it gains 0.01 dB from the few frames that pass at two paths and
fail at eight. The losses here are taken from the unrounded crossings, so
they can differ by 0.01 dB from the table in Accuracy.

The last column gives the fraction of frames that escalated at the grid
point nearest the adaptive crossing. Both AL1 crossings lie midway between
two grid points, and the column gives the upper one. At the lower one
(3.00 and 5.00 dB) 0.072 and 0.082 of the frames escalated.

At release 1.1's values (33 to 1,158) the adaptive crossings were up to
0.01 dB higher and cost up to 0.02 dB against eight-path decoding. The
escalated fractions near the crossings were the same to three decimals, so
the larger reset values add few escalations there.

OSD in adaptive mode
~~~~~~~~~~~~~~~~~~~~

``make osd-targets-adaptive`` runs the OSD target run with ``--adaptive``
at the thresholds of ``ESC_THRESHOLDS`` (the model's reset values when
empty) and at the reset OSD values. Every noise-only candidate takes the
two-path decode, the eight-path decode when it escalates, and OSD on the
final outcome when that fails, as an adaptive job does. The frames at each
pair's 10% point are decoded the same way. The candidates and frames of a
pair share their seeds with the OSD target run, with 100,000 candidates in
each of the tuning and fresh sets and 2,500 frames per pair, so the
false-alarm limit on the fresh set is 10. The last run, on commit bc3f84e, took
2,910 s on 2 processes beside another run of two processes and a CI run,
and met the false-alarm target.

.. list-table:: Noise-only candidates in adaptive mode at the reset values, ``make osd-targets-adaptive``, 100,000 per pair in each set, 8 RNTIs
   :header-rows: 1

   * - AL
     - A
     - ESC_THRESHOLD
     - Escalated (tuning, fresh)
     - List passes, adaptive (tuning, fresh)
     - List passes, eight paths alone (tuning, fresh)
     - OSD false alarms (tuning, fresh)
   * - 1
     - 40
     - 155
     - 100,000, 100,000
     - 0, 0
     - 0, 0
     - 1, 7
   * - 1
     - 56
     - 66
     - 100,000, 100,000
     - 3, 0
     - 3, 0
     - 3, 8
   * - 2
     - 40
     - 448
     - 100,000, 100,000
     - 1, 0
     - 1, 0
     - 5, 5
   * - 2
     - 56
     - 308
     - 100,000, 100,000
     - 0, 0
     - 0, 0
     - 3, 5
   * - 4
     - 40
     - 1,128
     - 100,000, 100,000
     - 0, 1
     - 0, 1
     - 4, 0
   * - 4
     - 56
     - 923
     - 100,000, 100,000
     - 0, 0
     - 0, 0
     - 4, 6
   * - 8
     - 40
     - 1,826
     - 99,999, 100,000
     - 2, 1
     - 1, 1
     - 6, 6
   * - 8
     - 56
     - 1,557
     - 100,000, 100,000
     - 1, 1
     - 1, 1
     - 6, 3
   * - 16
     - 40
     - 2,654
     - 100,000, 100,000
     - 0, 0
     - 0, 0
     - 5, 5
   * - 16
     - 56
     - 2,300
     - 100,000, 100,000
     - 0, 1
     - 0, 1
     - 4, 7

Every candidate but one escalates. That one, at AL8 with 40 bits in the
tuning set, passed at two paths, where eight paths alone does not pass it.
OSD therefore sees nearly the same candidates as in a job without
``adaptive``. Every pair meets the target on the fresh set, with 0 to 8
false alarms against the limit of 10, and the tuning set gives 1 to 6.

.. list-table:: Frames lost in adaptive mode at the 10% point, recovered by OSD at the reset values, ``make osd-targets-adaptive``, 2,500 frames per pair
   :header-rows: 1

   * - AL
     - A
     - Es/N0 (dB)
     - Lost of 2,500
     - Recovered
     - Fraction
     - Fraction in the OSD target run
   * - 1
     - 40
     - 2.12
     - 239
     - 107
     - 0.448
     - 0.403
   * - 1
     - 56
     - 3.91
     - 212
     - 8
     - 0.038
     - 0.048
   * - 2
     - 40
     - -1.79
     - 234
     - 40
     - 0.171
     - 0.153
   * - 2
     - 56
     - -0.58
     - 260
     - 36
     - 0.138
     - 0.158
   * - 4
     - 40
     - -5.24
     - 287
     - 5
     - 0.017
     - 0.016
   * - 4
     - 56
     - -4.12
     - 251
     - 1
     - 0.004
     - 0.007
   * - 8
     - 40
     - -8.30
     - 280
     - 4
     - 0.014
     - 0.010
   * - 8
     - 56
     - -7.14
     - 235
     - 1
     - 0.004
     - 0.002
   * - 16
     - 40
     - -11.23
     - 226
     - 6
     - 0.027
     - 0.009
   * - 16
     - 56
     - -10.18
     - 219
     - 2
     - 0.009
     - 0.002

No lost frame was accepted with a wrong payload. With 212 to 287 lost
frames per pair the fractions are coarse, and above AL2 they rest on one to
six frames. As in the OSD target run, the recovery target of one fifth is
met at AL1 with 40 bits only (44.8%), and the run prints the recovery miss
at the other required pairs.

Rejection thresholds
--------------------

A job with ``early_reject`` ends an eight-path decode at the first node end
j where ``offset_j * 2**22 > S * (BASE * 2**6 + SLOPE * F_j)`` (Decoder
algorithm, Early rejection), with ``BASE`` and ``SLOPE`` those of the
decode's rejection class. A frame is lost to rejection when eight-path
decoding gives the sent payload and the test rejects the decode.

A decode with the test is the decode without it up to the node end where it
is rejected, so we decode every frame once without the test and keep its
offset at every node end. At a given ``SLOPE`` the frame is kept exactly
when ``BASE`` is at least the largest, over its node ends, of
``ceil((offset_j * 2**22 - S * SLOPE * F_j) / (S * 2**6))``. One decode
therefore gives the ``BASE`` that the frame needs at every ``SLOPE``.

For each ``SLOPE`` of a grid we take the smallest ``BASE`` at which
rejection loses at most one frame in 1,000 of those that eight-path
decoding decodes, in every one of the class's 16 conditions:

- the smallest size of the band and the largest that the level carries
  (``A' + 24 <= 108 * AL``, so 84 bits at AL1 and 140 above it);
- the SNRs of eight-path decoding's 10% and 1% block error rates, each size
  at its own;
- the nominal soft-value scale (RMS 5) and twice it (RMS 10);
- without and with ``adaptive``. With ``adaptive`` only the frames that
  escalate at the reset ``ESC_THRESHOLD`` reach an eight-path decode.

Of these pairs we recommend the one whose noise-only candidates stop
earliest on average. A decode stops at the end of the node where it is
rejected, dies or ends, and we measure that position (the node's first
position plus its size) as a fraction of N, averaged over the class's sizes
and scales. A candidate is rejected before N/2 when the node where it is
rejected ends at or before position N/2.

The aim of the feature is that at least half of the noise-only candidates
of every measured size are rejected before N/2. A size with fewer than 32
counted frozen positions is exempt, because no boundary can reject much of
its noise.

Method
~~~~~~

``make reject-thresholds`` runs ``python3 dv/model/reject_thresholds.py
--full`` on 4 processes (``REJECT_PROCESSES``) on the bit-exact model and
keeps its trials in ``reject_thresholds.pkl`` in the build folder, from
which ``--load`` reprints the report. It measures 40 codes, the two sizes of
each of the 20 classes, and contains:

- A scan of eight-path decoding's block error rate at RMS 5 with one RNTI,
  300 frames at every 1 dB from -16 to 16 dB. Around each of its 10% and 1%
  crossings a finer grid of nine points 0.25 dB apart runs 1,000 frames
  each, on new seeds, and the points are interpolated in log BLER on it.
  The RMS 10 conditions use the same points.
- 20,000 frames at each point and scale, each decoded at two and at eight
  paths from the same soft values. The run keeps the two-path outcome, its
  metric and whether every path died, and the eight-path outcome, S and the
  offset at every node end. Both scales quantize the same received values.
  A condition thus allows about 18 losses at the 10% point and 19 at the 1%
  point.
- 4,000 noise-only candidates per size and scale, with eight random RNTIs,
  quantized with the gain of the size's 10% point, each decoded at eight
  paths without the test with its offsets kept.
- A check of the trajectories: 200 frames per code and scale are decoded
  again with the test at their class's recommended pair, and the run fails
  unless each is rejected at the node end, or kept, as its trajectory says.

The ``SLOPE`` grid holds 0 and 72 values about 12% apart from 16 to 65,535.
``make reject-thresholds QUICK=1`` runs 2,000 frames per condition, 150 per
scan point, 400 per search point and 500 noise-only candidates, for a first
look. The seeds are ``reject_thresholds/scan`` and
``reject_thresholds/search/AL/A/ES_N0/CHUNK`` for the SNR points, the
escalation run's ``esc_thresholds/frames/AL/A/ES_N0/CHUNK`` for the frames,
and ``reject_thresholds/noise/AL/A/CHUNK`` for the noise-only candidates,
in chunks of 2,500 trials.

Results
~~~~~~~

The run took 1,814 s on 4 processes on a shared machine. Its scan placed
the 10% point of AL1 with 73 bits at a coarse crossing taken at a point
with no errors, 7.00 dB, where the block error rate is below 1%. We fixed
the search to grow the fine grid on the side that it fails to bracket, and
ran AL1 again (``--levels 0``, 292 s). That run gave the same points and
pairs for classes 0 to 2, and for class 3 the 10% point 5.96 dB and the pair
(269, 4,058) in place of (386, 2,533). The reset values are the pairs below.

The 10% point of the band's smallest size sets every class. There the
recommended pair loses up to the allowed 17 or 18 of about 18,000 decoded
frames, and at the 1% points at most 12 of about 19,800. At the largest
size of a band at most 16 frames of a condition are lost (AL2 with 40
bits), and none at 72 and 140 bits.

.. list-table:: Recommended (BASE, SLOPE) and noise-only candidates with eight RNTIs, ``make reject-thresholds``, 4,000 candidates per size and scale
   :header-rows: 1

   * - Class
     - AL
     - A
     - Counted
     - BASE
     - SLOPE
     - Rejected, RMS 5 / 10
     - Before N/2, RMS 5 / 10
     - Mean stop (N), RMS 5
     - Rejected at release 1.2's value, RMS 5
   * - 0
     - 1
     - 12
     - 50
     - 3,988
     - 8,226
     - 0.033 / 0.040
     - 0.009 / 0.009
     - 0.831
     - 0.033
   * - 0
     - 1
     - 24
     - 60
     - 3,988
     - 8,226
     - 0 / 0
     - 0 / 0
     - 0.683
     - 0
   * - 1
     - 1
     - 25
     - 59
     - 933
     - 6,500
     - 0.045 / 0.063
     - 0.007 / 0.007
     - 0.679
     - 0
   * - 1
     - 1
     - 40
     - 44
     - 933
     - 6,500
     - 0 / 0
     - 0 / 0
     - 0.722
     - 0
   * - 2
     - 1
     - 41
     - 43
     - 1,356
     - 4,058
     - 0.007 / 0.009
     - 0.001 / 0.003
     - 0.687
     - 0.007
   * - 2
     - 1
     - 72
     - 12 (exempt)
     - 1,356
     - 4,058
     - 0 / 0
     - 0 / 0
     - 0.664
     - 0
   * - 3
     - 1
     - 73
     - 11 (exempt)
     - 269
     - 4,058
     - 0 / 0.000
     - 0 / 0.000
     - 0.659
     - 0
   * - 3
     - 1
     - 84
     - 0 (exempt)
     - 269
     - 4,058
     - 0 / 0
     - 0 / 0
     - 0.689
     - 0
   * - 4
     - 2
     - 12
     - 136
     - 242
     - 11,713
     - 0.013 / 0.013
     - 0.013 / 0.013
     - 0.899
     - 0.089
   * - 4
     - 2
     - 24
     - 124
     - 242
     - 11,713
     - 0.004 / 0.004
     - 0.004 / 0.004
     - 0.907
     - 0
   * - 5
     - 2
     - 25
     - 123
     - 2,638
     - 6,500
     - 0.021 / 0.021
     - 0.021 / 0.021
     - 0.898
     - 0
   * - 5
     - 2
     - 40
     - 108
     - 2,638
     - 6,500
     - 0.006 / 0.007
     - 0.006 / 0.007
     - 0.897
     - 0
   * - 6
     - 2
     - 41
     - 107
     - 3,449
     - 4,058
     - 0.215 / 0.270
     - 0.018 / 0.028
     - 0.889
     - 0.268
   * - 6
     - 2
     - 72
     - 120
     - 3,449
     - 4,058
     - 0 / 0
     - 0 / 0
     - 0.705
     - 0
   * - 7
     - 2
     - 73
     - 119
     - 1,378
     - 2,533
     - 0.106 / 0.162
     - 0.002 / 0.002
     - 0.696
     - 0
   * - 7
     - 2
     - 140
     - 52
     - 1,378
     - 2,533
     - 0 / 0
     - 0 / 0
     - 0.672
     - 0
   * - 8
     - 4
     - 12
     - 308
     - 3,496
     - 3,607
     - 0.065 / 0.074
     - 0.006 / 0.007
     - 0.949
     - 0.133
   * - 8
     - 4
     - 24
     - 296
     - 3,496
     - 3,607
     - 0.003 / 0.002
     - 0.003 / 0.002
     - 0.955
     - 0
   * - 9
     - 4
     - 25
     - 295
     - 5,002
     - 2,850
     - 0.428 / 0.474
     - 0 / 0.000
     - 0.942
     - 0
   * - 9
     - 4
     - 40
     - 280
     - 5,002
     - 2,850
     - 0 / 0.000
     - 0 / 0
     - 0.956
     - 0
   * - 10
     - 4
     - 41
     - 279
     - 3,544
     - 2,850
     - 0.385 / 0.436
     - 0.008 / 0.010
     - 0.940
     - 0.464
   * - 10
     - 4
     - 72
     - 248
     - 3,544
     - 2,850
     - 0 / 0
     - 0 / 0
     - 0.977
     - 0
   * - 11
     - 4
     - 73
     - 247
     - 3,525
     - 2,252
     - 0.706 / 0.773
     - 0.015 / 0.017
     - 0.895
     - 0
   * - 11
     - 4
     - 140
     - 180
     - 3,525
     - 2,252
     - 0 / 0
     - 0 / 0
     - 0.902
     - 0
   * - 12
     - 8
     - 12
     - 476
     - 253
     - 2,252
     - 0.029 / 0.032
     - 0 / 0
     - 0.952
     - 0.022
   * - 12
     - 8
     - 24
     - 464
     - 253
     - 2,252
     - 0 / 0
     - 0 / 0
     - 0.956
     - 0
   * - 13
     - 8
     - 25
     - 463
     - 737
     - 2,002
     - 0.093 / 0.093
     - 0 / 0
     - 0.955
     - 0
   * - 13
     - 8
     - 40
     - 448
     - 737
     - 2,002
     - 0 / 0.000
     - 0 / 0
     - 0.956
     - 0
   * - 14
     - 8
     - 41
     - 447
     - 1,319
     - 1,779
     - 0.049 / 0.047
     - 0 / 0
     - 0.958
     - 0.082
   * - 14
     - 8
     - 72
     - 416
     - 1,319
     - 1,779
     - 0 / 0
     - 0 / 0
     - 0.978
     - 0
   * - 15
     - 8
     - 73
     - 415
     - 5,929
     - 780
     - 0.130 / 0.134
     - 0 / 0
     - 0.968
     - 0
   * - 15
     - 8
     - 140
     - 348
     - 5,929
     - 780
     - 0 / 0
     - 0 / 0
     - 0.901
     - 0
   * - 16
     - 16
     - 12
     - 476
     - 741
     - 1,581
     - 0.010 / 0.009
     - 0 / 0
     - 0.953
     - 0.006
   * - 16
     - 16
     - 24
     - 464
     - 741
     - 1,581
     - 0 / 0
     - 0 / 0
     - 0.956
     - 0
   * - 17
     - 16
     - 25
     - 463
     - 1,203
     - 1,406
     - 0.010 / 0.007
     - 0 / 0
     - 0.958
     - 0
   * - 17
     - 16
     - 40
     - 448
     - 1,203
     - 1,406
     - 0 / 0
     - 0 / 0
     - 0.956
     - 0
   * - 18
     - 16
     - 41
     - 447
     - 8,034
     - 304
     - 0.014 / 0.015
     - 0 / 0
     - 0.959
     - 0.009
   * - 18
     - 16
     - 72
     - 416
     - 8,034
     - 304
     - 0 / 0
     - 0 / 0
     - 0.977
     - 0
   * - 19
     - 16
     - 73
     - 415
     - 3,924
     - 693
     - 0.006 / 0.005
     - 0 / 0
     - 0.977
     - 0
   * - 19
     - 16
     - 140
     - 348
     - 3,924
     - 693
     - 0 / 0
     - 0 / 0
     - 0.899
     - 0

"Counted" is the number of counted frozen positions of the code. No class
meets the aim, and every class outside the exempt sizes misses it:

- At most 2.8% of any size's noise-only candidates are rejected before
  N/2 (AL2 with 41 bits, RMS 10), and none at AL8 and AL16.
- Rejection happens late in the program. It ends 71% and 77% of the
  candidates of AL4 with 73 bits (RMS 5 and 10) and 38% to 47% at AL4 with
  25 and 41 bits, but at most 0.7% at the largest size of any band.
- Without rejection a noise-only candidate already stops at 0.66 N to
  0.98 N on average, when its paths die at the CRC bits, so the mean stop
  position moves by at most 0.1 N (AL4 with 73 bits).
- In the first half of the program the offsets of frames decoded at the
  smallest size's 10% point overlap those of noise, so any boundary that
  keeps 999 of 1,000 of those frames lets nearly all noise through there.
  The grid shows this as well: at every ``SLOPE`` the mean stop of a class
  is within 0.05 N of the best.

Exempt sizes are AL1 with 72 bits (12 counted positions), 73 bits (11) and
84 bits (0), so class 3 is exempt at both measured sizes. Against release
1.2's values (the last column), classes that start a band at 25 and 73
bits now reject noise that the shared ratio never reached, because each
band has its own pair. Some 12- and 41-bit sizes reject less (AL2 with 12
bits 1.3% against 8.9%, AL4 with 12 bits 6.5% against 13.3%), because the
pair with the earliest mean stop is recommended rather than the one that
rejects most.

Accuracy with early rejection
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make accuracy-reject`` runs ``python3 dv/model/accuracy.py
--early-reject V0 ... V19 --adaptive`` at the register values of
``REJECT_THRESHOLDS`` (``BASE | SLOPE << 16`` of classes 0 to 19, the
model's reset values when empty) and ``ESC_THRESHOLDS``. Each frame is
decoded in floating point, at eight paths bit-exact without and with
rejection, and in adaptive mode without and with rejection, from the same
received values. The run covers the accuracy sizes and 12, 24, 41 and 72
bits at AL1, AL4 and AL16, with the grid, seeds and stopping rules of the
accuracy run.

The figures below were measured at release 1.2's ratio thresholds, which
are the pairs with ``SLOPE`` 0 and ``BASE`` the ratio of the class's old
ten-class value, at the accuracy sizes and at 12 and 41 bits. We ran it
twice at those thresholds, once at release 1.1's
``ESC_THRESHOLD`` (791 s on 4 processes, 1,081,500 trials on the grid) and
once at the escalation thresholds measured at RMS 5 (77, 33, 224, 154,
562, 460, 916, 775, 1,334 and 1,156 for classes 0 to 9, 673 s, 939,500
trials). Both runs gave the same crossings for the three eight-path
columns.

.. list-table:: Es/N0 (dB) at 1% BLER with early rejection at the recommended thresholds, ``make accuracy-reject``
   :header-rows: 1

   * - AL
     - A
     - REJECT_THRESHOLD
     - Float, list 8
     - Bit-exact, list 8
     - Rejection
     - Loss, list 8 (dB)
     - Loss, rejection (dB)
     - Loss, adaptive at release 1.1's ESC_THRESHOLD, without / with rejection (dB)
     - ESC_THRESHOLD measured at RMS 5
     - Loss, adaptive at it, without / with rejection (dB)
   * - 1
     - 40
     - 10,135
     - 3.05
     - 3.13
     - 3.13
     - 0.07
     - 0.07
     - 0.08 / 0.08
     - 77
     - 0.07 / 0.07
   * - 1
     - 60
     - 3,951
     - 5.05
     - 5.13
     - 5.13
     - 0.08
     - 0.08
     - 0.09 / 0.09
     - 33
     - 0.08 / 0.08
   * - 4
     - 40
     - 20,520
     - -4.32
     - -4.25
     - -4.25
     - 0.06
     - 0.06
     - 0.08 / 0.08
     - 562
     - 0.06 / 0.06
   * - 4
     - 60
     - 15,763
     - -3.06
     - -3.01
     - -3.01
     - 0.05
     - 0.05
     - 0.06 / 0.06
     - 460
     - 0.05 / 0.05
   * - 16
     - 40
     - 12,519
     - -10.37
     - -10.34
     - -10.34
     - 0.03
     - 0.03
     - 0.04 / 0.04
     - 1,334
     - 0.03 / 0.03
   * - 16
     - 60
     - 10,209
     - -9.21
     - -9.14
     - -9.14
     - 0.07
     - 0.07
     - 0.07 / 0.07
     - 1,156
     - 0.06 / 0.06
   * - 1
     - 12
     - 10,135
     - -0.27
     - -0.22
     - -0.22
     - 0.05
     - 0.05
     - 0.92 / 0.92
     - 77
     - 0.06 / 0.06
   * - 1
     - 41
     - 3,951
     - 3.19
     - 3.25
     - 3.25
     - 0.05
     - 0.06
     - 0.46 / 0.46
     - 33
     - 0.06 / 0.06
   * - 4
     - 12
     - 20,520
     - -6.84
     - -6.81
     - -6.81
     - 0.03
     - 0.03
     - 0.58 / 0.58
     - 562
     - 0.02 / 0.02
   * - 4
     - 41
     - 15,763
     - -4.23
     - -4.17
     - -4.17
     - 0.06
     - 0.06
     - 0.24 / 0.25
     - 460
     - 0.06 / 0.06
   * - 16
     - 12
     - 12,519
     - -12.87
     - -12.83
     - -12.82
     - 0.03
     - 0.04
     - 0.45 / 0.45
     - 1,334
     - 0.05 / 0.06
   * - 16
     - 41
     - 10,209
     - -10.23
     - -10.20
     - -10.19
     - 0.03
     - 0.03
     - 0.14 / 0.14
     - 1,156
     - 0.04 / 0.04

Rejection costs at most 0.01 dB at every size, and every loss with
rejection alone is within the 0.2 dB target. At 40 and 60 bits no frame of
the grid was rejected. At 12 and 41 bits at most 0.3% of the frames of a
grid point were rejected, at the lowest points. Adaptive decoding at
release 1.1's ``ESC_THRESHOLD`` misses the target at the smallest sizes, by up to
0.72 dB at AL1 with 12 bits, with and without rejection, because those
values are too small there (Escalation thresholds). At the escalation
thresholds measured at RMS 5 every adaptive loss, with and without
rejection, is within 0.08 dB.

A third run, at the reset values of both tables (``make accuracy-reject``
with no variables, 3 processes beside other runs), gave on the same grid
losses of 0.03 to 0.08 dB for eight paths with and without rejection and
0.02 to 0.08 dB in adaptive mode with and without rejection, at all twelve
codes of the table. At 40 and 60 bits no frame was rejected, and at 12 and
41 bits at most 0.3% of a grid point's frames.

OSD with early rejection
~~~~~~~~~~~~~~~~~~~~~~~~

``make osd-targets-reject`` runs ``python3 dv/model/osd_targets.py
--reset-values --early-reject V0 ... V19`` at the reset OSD values, with
every eight-path decode tested at ``REJECT_THRESHOLDS`` (the reset
``BASE`` and ``SLOPE`` pairs when empty). A rejected decode goes to OSD as
any failed one. The candidates and frames are those of the OSD target run,
with its seeds, 100,000 noise-only candidates in each of the tuning and
fresh sets and 20,000 frames per pair, so the false-alarm limit on the
fresh set is 10. Each rejected noise-only candidate and each rejected lost
frame is also decoded without rejection, so the run gives the false alarms
and the recovery without the bit on the same trials. ``ADAPTIVE=1`` decodes in
adaptive mode at ``ESC_THRESHOLDS``, and ``OSD_REJECT_SIZES`` sets the
sizes (40 and 56 bits by default).

``make osd-targets-reject OSD_REJECT_SIZES="12 41"`` on commit bc3f84e
took 2,586 s on 2 processes beside another run of two processes and a CI
run, and met the false-alarm target.

.. list-table:: OSD at 12 and 41 bits with early rejection, reset OSD and rejection values, ``make osd-targets-reject OSD_REJECT_SIZES="12 41"``, 100,000 noise-only candidates per set and 20,000 frames per pair
   :header-rows: 1

   * - AL
     - A
     - BASE, SLOPE
     - Noise-only candidates rejected (tuning, fresh)
     - OSD false alarms, 8 RNTIs (tuning, fresh), with / without rejection
     - Lost frames, with / without rejection
     - Lost frames rejected
     - Recovered, of all lost / of those lost without rejection
   * - 1
     - 12
     - 3,988, 8,226
     - 3,152, 3,262
     - 0, 0 / 0, 0
     - 2,123 / 2,104
     - 51
     - 0.000 / 0.000
   * - 1
     - 41
     - 1,356, 4,058
     - 615, 587
     - 0, 0 / 0, 0
     - 1,884 / 1,875
     - 35
     - 0.000 / 0.000
   * - 2
     - 12
     - 242, 11,713
     - 1,333, 1,242
     - 0, 0 / 0, 0
     - 2,073 / 2,062
     - 17
     - 0.000 / 0.000
   * - 2
     - 41
     - 3,449, 4,058
     - 20,771, 21,038
     - 0, 0 / 0, 0
     - 1,998 / 1,976
     - 139
     - 0.068 / 0.068
   * - 4
     - 12
     - 3,496, 3,607
     - 6,486, 6,415
     - 0, 0 / 0, 0
     - 2,125 / 2,115
     - 27
     - 0.004 / 0.003
   * - 4
     - 41
     - 3,544, 2,850
     - 39,341, 39,168
     - 0, 0 / 0, 0
     - 2,007 / 1,993
     - 180
     - 0.011 / 0.012
   * - 8
     - 12
     - 253, 2,252
     - 2,891, 2,882
     - 0, 0 / 0, 0
     - 1,920 / 1,900
     - 61
     - 0.004 / 0.004
   * - 8
     - 41
     - 1,319, 1,779
     - 4,760, 4,543
     - 0, 0 / 0, 0
     - 1,861 / 1,852
     - 125
     - 0.009 / 0.009
   * - 16
     - 12
     - 741, 1,581
     - 984, 951
     - 0, 0 / 0, 0
     - 1,994 / 1,975
     - 52
     - 0.006 / 0.006
   * - 16
     - 41
     - 8,034, 304
     - 1,235, 1,247
     - 0, 0 / 0, 0
     - 2,006 / 1,976
     - 180
     - 0.007 / 0.008

No noise-only candidate of either set gave a false alarm with or without
rejection. Rejection loses 9 to 30 of the 20,000 frames at the 10% point
that eight-path decoding decodes. That is more than one in 1,000 of the
decoded frames at AL1 and AL8 with 12 bits, AL2 with 41 bits and AL16 with
12 and 41 bits (at most 30 in 18,024 at AL16 with 41 bits), on seeds
other than those of the threshold search. OSD recovers the lost frames as
well with rejection as without it, at most 6.8% of them (AL2 with 41
bits), because the reset OSD thresholds are set at 40 and 56 bits.

At 40 and 56 bits without ``adaptive`` (``make osd-targets-reject`` on
commit 40168b5, whose model is that of bc3f84e, 1,293 s on 4 processes
for the trials, with the tables printed again by ``--load``) rejection
rejects 0 to 799 noise-only candidates per pair and set and 0 to 28 lost
frames, and changes no false alarm (1 to 6 on the tuning set, 0 to 8 on
the fresh set, limit 10). It adds 20 lost frames at AL2 with 40 bits and
none elsewhere, and the recovered fractions are those of the OSD target
run. The runs with ``adaptive``, at 40 and 56 bits and at 12 and 41 bits,
were not repeated at the present values.

PBCH
----

A PBCH block is a 32-bit code at AL8 (K = 56, E = 864, N = 512) whose CRC
starts from zeros, decoded against the single RNTI 0. The trials draw a
random payload, cell ID and L_max flag for every block, encode it with the
model's PBCH encoder (TS 38.212 section 7.1) and count a block as decoded
when its record is PASS with the sent payload after the payload stage. The
floating-point reference is the model's own double-precision CRC-aided
list-8 decoder with the zero preset, compared on the scrambled payload.

Floor
~~~~~

With the zero preset the all-zero word is a codeword, so a PBCH decode
passes only when the block's S is at least ``PBCH_FLOOR``. We recommend the
largest floor under which at most one block in 10,000 at eight-path
decoding's 10% point falls, at the nominal soft-value scale (RMS 5).
``make pbch-floor`` finds the 10% point of the bit-exact eight-path decoder
with no floor on a grid of 0.25 dB (at least 100 errors or 4,000 blocks a
point), then takes S of 200,000 further blocks there.

.. list-table:: PBCH floor at eight-path decoding's 10% point, AWGN, QPSK
   :header-rows: 1

   * - 10% point (dB)
     - blocks
     - S mean
     - S std
     - S smallest
     - recommended ``PBCH_FLOOR``
   * - -8.82
     - 200,000
     - 3,446
     - 89
     - 3,032
     - 3,123

The quantizer normalizes the RMS of the soft values, so S hardly depends on
the SNR and its spread is narrow. The floor therefore sits only 3.7
standard deviations under the mean, and a demapper that runs below the
nominal scale loses blocks to it: at 0.95 of the scale 3.7% of the blocks
at the 10% point fall under 3,123, and at 0.9 of it 61%. Software whose
demapper gain differs from the nominal one scales the floor with it.

Accuracy
~~~~~~~~

``make accuracy-pbch`` (also run by ``make accuracy``) measures the 1%
point of the floating-point decoder and of the bit-exact decoder in four
modes on the same blocks: eight paths, ``adaptive``, ``early_reject`` and
both, at the reset ``ESC_THRESHOLD``, ``REJECT_THRESHOLD`` and
``PBCH_FLOOR``. Each point of a 0.25 dB grid runs until every decoder has
100 errors or 20,000 blocks have been decoded. The run took 83,500 blocks
and 593 s on 3 processes.

.. list-table:: PBCH Es/N0 (dB) at 1% BLER, AWGN, QPSK
   :header-rows: 1

   * - Decoder
     - Es/N0 (dB)
     - Loss (dB)
   * - float, list 8
     - -7.92
     -
   * - bit-exact, list 8
     - -7.90
     - 0.02
   * - bit-exact, ``adaptive``
     - -7.90
     - 0.02
   * - bit-exact, ``early_reject``
     - -7.90
     - 0.02
   * - bit-exact, both
     - -7.90
     - 0.02

Every mode is within the 0.2 dB target. Adaptive decoding makes one or two
fewer errors than eight paths at -9.00, -8.75 and -8.00 dB, and early
rejection at release 1.2's threshold of class 6 rejects no block that
eight paths decode, so the four modes cross at the same point. The
rejection figure holds for release 1.2's rule only and was not rerun with
the rejection boundary's thresholds.

OSD
~~~

``make osd-targets-pbch`` (also run by ``make osd-targets``) decodes
100,000 noise-only blocks, quantized with the gain of eight-path decoding's
10% point, and 20,000 blocks at that point, each with a random cell ID and
L_max flag, in PBCH jobs with ``osd_enable`` at the reset values of OSD
class 6 (19,136 and 128) and the reset ``PBCH_FLOOR``. A block counts as
recovered when list decoding lost it and its OSD record is PASS with the
sent payload. The last run, on commit fed8bc9, took 277 s on 3 processes.

.. list-table:: PBCH OSD at eight-path decoding's 10% point (-8.82 dB)
   :header-rows: 1

   * - Mode
     - Noise-only passes (list, OSD)
     - Noise-only rejected
     - Lost by list
     - Recovered by OSD
     - Wrong passes
   * - list 8
     - 0, 0
     - 0
     - 1,889
     - 32 (1.7%)
     - 0
   * - ``adaptive`` and ``early_reject``
     - 0, 0
     - 490
     - 1,884
     - 32 (1.7%)
     - 0

No noise-only block passes, against the limit of 10 in 100,000. With
``adaptive`` and ``early_reject`` at the reset thresholds, 490 of the
noise-only blocks are rejected.

Not measured
------------

- Duplicate removal, which changes flags only and has no fixed-point choice.
- OSD at DCI sizes other than 40 and 56 bits (and 48 bits at AL1 and
  AL2, and 12 and 41 bits with early rejection), noise-only candidates at
  other gains, and false alarms on DCIs sent to other RNTIs beyond the
  5,000 per pair given above.
- False alarms of the floating-point OSD. Its recovery is taken at the
  bit-exact threshold.
- The accuracy at AL2 and AL8, at DCI sizes other than 40 and 60 bits (and
  12 and 41 bits with early rejection), at block error rates other than 1%,
  and at RMS 10, in any mode.
- The cycles that early rejection saves, beyond the one job of noise-only
  candidates that ``make perf`` times. Node ends are counted in nodes of
  the program, not in cycles.
- Escalation and rejection thresholds at DCI sizes other than 12, 40, 41
  and 60 bits, at scales other than RMS 5 and 10, for decodes with several
  RNTIs or members, and at SNRs other than the 10% and 1% points.
- OSD false alarms in adaptive mode beyond 100,000 noise-only candidates per
  pair, and OSD recovery in adaptive mode beyond 2,500 frames per pair.
- The 12-bit metric saturation and the punctured and shortened values on
  their own.
- PBCH at soft-value scales other than the nominal one, the PBCH floor at
  SNRs other than the 10% point, and PBCH OSD at other OSD settings.
- Channels other than AWGN with QPSK, and a real demapper's scaling.
- The false-alarm rate against the floating-point decoder. The self-tests
  count noise-only passes of the bit-exact decoder only, with none in 3,000
  candidates with one RNTI and none in 3,000 with eight.
