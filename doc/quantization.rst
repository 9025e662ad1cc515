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
cost of the 8-bit saturation alone.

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
loses 19 frames against 12. The bit-level decoder lost 121 frames against
27 at RMS 8 in an 8,000-trial run of this sweep. We expect the difference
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
     - none at AL1 and AL4, 4 of 30 errors at AL16 (sweep, RMS 5)
   * - Punctured and shortened positions
     - 0 and +127
     - 0 and 10\ :sup:`6`
     - none expected, not measured alone
   * - Check node
     - min-sum
     - exact ``f``
     - 0.00 to 0.05 dB (min-sum float column)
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
counts with the table. The last run took 1,885 s, with 441,000 trials on the
grid.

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

The loss is the bit-exact decoder against the floating-point decoder, and
every loss is within the 0.2 dB target of the requirements. The node loss
is the bit-exact decoder against the bit-level decoder with the same
arithmetic, so it is the cost of the fast nodes alone. It is nil at AL1 and
AL4, and at AL16 the fast nodes gain about 0.05 dB, in line with the
sweep above. At AL1 the loss comes from the 6-bit input,
because min-sum alone costs nothing there.

The floating-point decoder agrees with py3gpp's polar decoder at high SNR on
the repetition levels, where py3gpp builds the same frozen set. The
bit-exact decoder agrees path by path with a slow implementation of the node
rules, and the bit-level decoder with a plain transcription of the leaf
rules. These checks run in ``make test``.

OSD
---

The OSD accepts its winner for an RNTI when the free CRC bits match,
``score * 65536 <= OSD_THRESHOLD[c] * total`` and ``total >= OSD_FLOOR[c]``,
where c is the class of the code, ``2 * log2(AL) + (A > 48 ? 1 : 0)``. Each
class has its own pair of registers, and they reset to the settings we
recommend:

- Class 0 (AL1, A up to 48): ``OSD_THRESHOLD`` = 3,500 (a discrepancy of
  5.3% of the total) and ``OSD_FLOOR`` = 128.
- Every other class: ``OSD_THRESHOLD`` = 1,664 (2.5% of the total) and
  ``OSD_FLOOR`` = 128.

The reset values sit in one table of the RTL package (``OsdAcceptReset``),
of the model (``RESET_ACCEPT``) and of the register header
(``RWB_OSD_ACCEPT_RESET``), and a new target run changes all three. The
figures come from ``make osd-targets``, which runs
``python3 dv/model/osd_targets.py`` on the bit-exact model with its
fast-node list decoder. The last run took 1,605 s on 2 processes of a
shared machine (197 s on 4 processes of an idle one before), and ``--load``
reprints its tables from the trials it keeps in the build folder, at each
class's chosen threshold, at one threshold for all (``--threshold``) or at
the reset values (``--reset-values``). An earlier run with the bit-level
list decoder chose the same 56-bit threshold and recovered 21.0% of the lost
56-bit frames at AL1, with the same false alarms.

The run has two parts, each at AL1, AL4 and AL16 with DCI sizes of 40 and
56 bits:

- Noise-only candidates, 100,000 per pair, quantized with the gain of the
  level's operating point (Es/N0 of 2.0, -5.25 and -11.25 dB). Each
  candidate is checked against eight random RNTIs. List decoding runs first,
  and OSD then runs over all eight RNTIs on every candidate that list
  decoding failed. A false alarm is a candidate with an accepted RNTI.
- Frames at the Es/N0 where list-8 decoding alone has a 10% block error
  rate, with one RNTI. That point is interpolated in log BLER from nine
  points 0.25 dB apart with 1,500 frames each. Then 20,000 frames run at it,
  and a frame that list decoding loses is recovered when OSD accepts the
  sent payload.

The seeds are named ``osd_targets/noise/AL/A/CHUNK`` and
``osd_targets/frames/AL/A/CHUNK`` (chunks of 2,500 trials) and
``osd_targets/search/AL/A/ES_N0`` for the search. For each measured class
the run reports the largest multiple of 128 that keeps its pair within the
requirement of one false alarm in 10,000 candidates with all eight RNTIs
tested. The tables below are at the reset values.

.. list-table:: Largest threshold within the false-alarm limit by class
   :header-rows: 1

   * - Class
     - AL
     - A
     - 1 RNTI
     - 8 RNTIs
     - Reset value
   * - 0
     - 1
     - 40
     - 4,480
     - 4,096
     - 3,500
   * - 1
     - 1
     - 56
     - 1,920
     - 1,664
     - 1,664
   * - 4
     - 4
     - 40
     - 19,072
     - 18,304
     - 1,664
   * - 5
     - 4
     - 56
     - 16,896
     - 16,256
     - 1,664
   * - 8
     - 16
     - 40
     - 20,224
     - 19,584
     - 1,664
   * - 9
     - 16
     - 56
     - 18,304
     - 17,920
     - 1,664

Classes 2, 3, 6 and 7 (AL2 and AL8) are not measured and reset to 1,664. At
AL4 and AL16 the largest threshold within the limit recovers at most 1.6%
of the lost frames, so we keep these classes at 1,664, where they recover
none and raise no false alarm. At AL1 with 40 bits, 4,096 would recover
52.1% with 8 false alarms per 100,000 candidates with eight RNTIs, and we
keep 3,500, which recovers 27.7% with none.

.. list-table:: Noise-only candidates at the recommended settings, 100,000 per pair
   :header-rows: 1

   * - AL
     - A
     - List decoding passes
     - OSD false alarms, 1 RNTI
     - OSD false alarms, 8 RNTIs
   * - 1
     - 40
     - 0
     - 0
     - 0
   * - 1
     - 56
     - 1
     - 0
     - 8
   * - 4
     - 40, 56
     - 0
     - 0
     - 0
   * - 16
     - 40, 56
     - 0
     - 0
     - 0

.. list-table:: Frames that list decoding loses at its 10% BLER, recovered by OSD
   :header-rows: 1

   * - AL
     - A
     - Es/N0 (dB)
     - Lost of 20,000
     - Recovered
     - Fraction
   * - 1
     - 40
     - 2.12
     - 2,065
     - 573
     - 0.277
   * - 1
     - 56
     - 3.91
     - 1,806
     - 391
     - 0.217
   * - 4
     - 40
     - -5.24
     - 2,251
     - 0
     - 0.000
   * - 4
     - 56
     - -4.12
     - 2,065
     - 0
     - 0.000
   * - 16
     - 40
     - -11.23
     - 1,820
     - 0
     - 0.000
   * - 16
     - 56
     - -10.18
     - 1,854
     - 0
     - 0.000

The false-alarm target is met at every pair. The recovery target of one
fifth is met for both sizes at AL1, and no lost frame was accepted with a
wrong payload. Two effects shape these figures:

- At AL1 the two sizes need different thresholds, which the class table
  gives them. The 40-bit code's correct winners sit at 3% to 9% of the
  total. The 56-bit code is denser, so noise comes closer to one of its
  codewords, and at 3,500 it has 289 false alarms per 100,000 candidates
  with one RNTI.
- At AL4 and AL16 order 1 recovers no lost frame up to a threshold of
  10,000, and at most 1.6% of them at 16,000. At these levels the basis of
  the 48 or 64 most reliable of 432 or 512 transmitted positions already
  holds several wrong hard decisions, which a single flip cannot repair.
  Order 1 only helps where the code rate is high, as at AL1.

The 8 false alarms at AL1 with 56 bits are close to the limit of 10, so the
margin is small for a count of this size. The floor changes no figure above,
because the lowest total in any trial was 178 for noise and 349 for a lost
frame. It rejects the all-zero candidate, whose score and total are both 0
(R7), and candidates with almost no energy.

Not measured
------------

- Duplicate removal, which changes flags only and has no fixed-point choice.
- OSD at AL2 and AL8, DCI sizes other than 40 and 56 bits, and noise-only
  candidates at other gains.
- AL2 and AL8, DCI sizes other than 40 and 60 bits, and block error rates
  other than 1%.
- The 12-bit metric saturation and the punctured and shortened values on
  their own.
- Channels other than AWGN with QPSK, and a real demapper's scaling.
- The false-alarm rate against the floating-point decoder. The self-tests
  count noise-only passes of the bit-exact decoder only, with none in 3,000
  candidates with one RNTI and none in 3,000 with eight.
