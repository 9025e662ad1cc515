Decoder algorithm
=================

This note gives every rule that fixes a candidate's record, so that the
bit-exact model and the RTL agree on every field. Cycle timing never changes
an outcome, except which candidates an abort reaches.

Codes and rate matching follow TS 38.212 (sections 5.3.1, 5.3.1.1, 5.3.1.2,
5.4.1, 5.4.1.1, 7.3.1 and 7.3.2) for DCI on PDCCH, with ``n_max`` = 9, no
parity-check bits, the input interleaver on and no coded-bit interleaver.

Notation
--------

For a candidate with DCI size A and aggregation level ``2**al_log2``:

- ``A' = max(A, 12)``. Bits ``a_A`` to ``a_(A'-1)`` are the zero padding of
  section 7.3.1.
- ``K = A' + 24`` and ``E = 108 * 2**al_log2``.
- N = 2\ :sup:`n` with n from section 5.3.1 (``n_min`` = 5, ``n_max`` = 9):
  ``n1 = ceil(log2 E) - 1`` when ``E <= (9/8) * 2**(ceil(log2 E) - 1)`` and
  ``K/E < 9/16``, else ``ceil(log2 E)``. ``n2 = ceil(log2(8K))`` and
  ``n = max(min(n1, n2, 9), 5)``. These ratios are compared in integers
  (``8E <= 9 * 2**(ceil(log2 E) - 1)`` and ``16K < 9E``).
- The rate-matching mode is repetition when ``E >= N``. Otherwise it is
  puncturing when ``16K <= 7E`` and shortening when not.

CRC and RNTI
------------

``c_0`` to ``c_(K-1)`` are the padded payload ``a'_0`` to ``a'_(A'-1)``
followed by the 24 CRC bits ``p_0`` to ``p_23`` (``p_0`` is the coefficient of
D\ :sup:`23`). The CRC is CRC-24C over 24 ones followed by the padded payload.
Its last 16 bits are scrambled with the RNTI, most significant bit first.

We write every 24-bit CRC quantity with ``p_t`` at bit t. The CRC is affine in
the payload:

- ``r_k`` is the CRC of the A'-bit sequence whose only 1 is at bit k, with a
  zero preset.
- ``offset`` is the CRC of 24 ones followed by A' zeros.
- ``mask_r`` has bit t equal to ``rnti[r]`` bit ``23 - t`` for t = 8 to 23, and
  0 for t < 8.

With decided payload bits ``â_k`` and decided CRC bits ``ĉ_(A'+t)``, a path's
syndrome is ``s = XOR over k of (â_k * r_k) XOR (sum over t of ĉ_(A'+t) << t)``.
The path passes RNTI r exactly when ``s ^ offset ^ mask_r == 0``.

Code construction
-----------------

The information set is built as section 5.3.1.2 and 5.4.1.1 give it. The
pre-frozen set ``Q_Ftmp`` is empty for repetition. For puncturing it holds
positions ``J(0)`` to ``J(N-E-1)``, plus 0 to ``ceil(3N/4 - E/2) - 1`` when
``E >= 3N/4`` and 0 to ``ceil(9N/16 - E/4) - 1`` otherwise. For shortening it
holds ``J(E)`` to ``J(N-1)``. The K most reliable positions below N outside
``Q_Ftmp`` form the information set, and the rest are frozen.

The information positions, in ascending order ``i_0 < i_1 < ...``, carry
``c'_0, c'_1, ...`` where ``c'_j = c_(Π(j))`` and Π is the interleaver of
section 5.3.1.1 with ``K_IL_max`` = 164. Each position of the code is then one
of:

- FROZEN, value 0. This includes the information positions that carry a
  padding bit ``a'_k`` with ``A <= k < A'``.
- PAYLOAD k, carrying ``a_k`` with ``k < A``.
- CRC t, carrying ``c_(A'+t)``.

J is the sub-block interleaver pattern of section 5.4.1.1:
``J(k) = P(floor(32k/N)) * (N/32) + (k mod (N/32))``.

Soft values and rate recovery
-----------------------------

A soft value is a 6-bit two's complement number s from -32 to 31, and the
decoder's LLR domain is 8-bit two's complement with symmetric saturation,
``sat(x) = min(max(x, -127), 127)``. A soft value enters that domain
unchanged (a scale of 1), because the list decoder needs the two spare bits
as headroom for g. Positive means bit 0.

The candidate's values are ``y_0`` to ``y_(E-1)``, taken from the occasion at
value index ``108 * first_cce`` onwards. Rate recovery forms ``v_0`` to
``v_(N-1)`` in rate-matched order:

- Repetition: every ``v_k`` starts at 0 and ``v_(e mod N) = sat(v_(e mod N) +
  y_e)`` for e = 0, 1, ... E-1 in that order, saturating after every
  addition.
- Puncturing: ``v_k = 0`` for ``k < N-E`` and ``v_(N-E+e) = y_e``.
- Shortening: ``v_e = y_e`` for ``e < E`` and ``v_k = +127`` for ``k >= E``.

The channel LLRs are then ``λ_(J(k)) = v_k``.

Successive-cancellation tree
----------------------------

The decoder walks the tree of the polar transform ``u * G_N`` with
``G_N = F^(⊗n)``. A node of size 2m with LLRs ``α_0`` to ``α_(2m-1)`` gives
its left child ``α_L[i] = f(α_i, α_(i+m))`` and, once the left child's partial
sums ``β_L`` are known, its right child
``α_R[i] = g(α_i, α_(i+m), β_L[i])``. Its own partial sums are
``β[i] = β_L[i] XOR β_R[i]`` and ``β[i+m] = β_R[i]``. The root holds the
channel LLRs and the leaves are the positions 0 to N-1 in ascending order.

- ``f(a, b) = sign(a) * sign(b) * min(|a|, |b|)`` with ``sign(0) = +1``.
- ``g(a, b, u) = sat(b + a)`` for u = 0 and ``sat(b - a)`` for u = 1.
- The hard decision of an LLR α is ``h(α) = 1`` when ``α < 0``, else 0, so a
  zero LLR decides 0.

Node program
------------

Construction cuts the tree into fast nodes. Starting at the root, a node of
size ``m = 2**s`` covering positions ``first`` to ``first + m - 1`` is
classified by the first rule that holds, where padding and pre-frozen
positions count as frozen:

.. list-table::
   :header-rows: 1

   * - Type
     - Positions
     - Sizes
   * - RATE0
     - all frozen
     - 1 to N
   * - RATE1
     - all information
     - 1 to 32
   * - REP
     - only the last position is information
     - 2 to 32
   * - SPC
     - only the first position is frozen
     - 4 to 32

A node that matches no rule is split into its two children, left first. The
node program lists the fast nodes in ascending ``first``. A RATE1 node of
size 1 is a single-bit information leaf and a RATE0 node of size 1 is a
frozen leaf. Over every (A, AL) pair that the descriptor allows the program
has at most 50 nodes (140 bits at AL8), so it is held in 64 entries.

List decoding
-------------

The list holds up to eight paths in rank order, rank 0 first. A path carries
a 12-bit metric, an 8-bit alive mask of RNTI indices, a 24-bit syndrome, its
decided payload bits and its partial sums. A decode starts with one path of
metric 0, syndrome 0 and the decode's union RNTI mask as its alive mask. The
decode also keeps ``seen``, the 24-bit set of CRC bits decided so far, and a
20-bit accumulated offset, both starting at 0. The list size is ``L = 8``.

All metric additions saturate at 4,095: ``m + d`` means ``min(4095, m + d)``,
where d is never negative. The nodes are decoded in program order. For a
node of size m every path computes its node LLRs ``α_0`` to ``α_(m-1)`` by
the tree rules above, its hard decisions ``h_i = h(α_i)`` and its order
``σ``, the node's indices sorted by ``(|α_i|, i)`` in ascending order, so
``σ_0`` is the least reliable position and ties go to the lower index. Both
are found once per node and a child inherits them with its parent's LLRs.

**Split.** A split gives every path of rank r two children, c = 0 and c = 1,
with metrics ``m + d_0`` and ``m + d_1`` from the node rules below. Each
child has the key ``(metric, r, c)``, and the children are sorted by key in
ascending order. The first ``min(2P, 8)`` children survive, where P is the
number of paths before the split, and their sorted order is the new rank
order. Each survivor inherits its parent's state and applies its choice.
Then the metrics are renormalized: the metric of the new rank 0, which is
the lowest, is subtracted from every survivor and added to the accumulated
offset, which saturates at 2\ :sup:`20` - 1. The dead state is never part of
the key. Ranking dead children last would turn each CRC bit into a frozen
bit chosen on the fly and let noise pass the CRC.

**RATE0.** Every path adds ``sum of |α_i| over α_i < 0`` and decides
``x_i = 0``. There is no split and no renormalization. The hardware adds one
chunk of 32 values at a time, which gives the same saturated sum.

**REP.** One split. Child c decides ``x_i = c`` for every i, with
``d_0 = sum of |α_i| over α_i < 0`` and ``d_1 = sum of |α_i| over α_i >= 0``.

**RATE1.** Every path starts from ``x_i = h_i``. Then ``min(L - 1, m)``
splits follow, the t-th on position ``σ_t`` of each path. Child 0 keeps
``x_(σ_t)`` with ``d_0 = 0``, and child 1 flips it with
``d_1 = |α_(σ_t)|``. A RATE1 node of size 1 is therefore exactly a
single-bit information leaf: child c decides ``h XOR c``, and its penalty
``|α|`` applies when the decided bit differs from ``h(α)``.

**SPC.** Every path starts from ``x_i = h_i``. When the parity of the
``h_i`` is odd, the path adds ``|α_(σ_0)|`` and flips ``x_(σ_0)``. Then
``min(L, m) - 1`` splits follow on ``σ_1``, ``σ_2`` and so on, so that
``min(L, m)`` positions are examined in all with the least reliable one
carrying the parity. Child 0 keeps both bits with ``d_0 = 0``. Child 1 flips
``x_(σ_t)`` and ``x_(σ_0)`` together, with ``d_1 = |α_(σ_t)| - |α_(σ_0)|``
when ``x_(σ_0)`` differs from ``h_(σ_0)`` before the split and
``d_1 = |α_(σ_t)| + |α_(σ_0)|`` when it equals it. Because ``σ`` is sorted,
``d_1`` is never negative.

**Node end.** The node's partial sums are ``β_i = x_i``, and they enter the
tree as before. Its u bits are the polar transform of the decided bits,
``u = x * G_m``, with ``u_i`` at position ``first + i``. Frozen positions
inside REP and SPC nodes get ``u = 0`` by construction. For every
information position of the node, in any order:

- PAYLOAD k: the payload bit k is set to ``u``, and ``r_k`` is XORed into
  the syndrome when ``u = 1``.
- CRC t: bit t of the syndrome is XORed with ``u``, and bit t is added to
  ``seen``.

Then, for every path, each RNTI r of its alive mask stays alive only when
``(s ^ offset ^ mask_r) & seen == 0``. Because the interleaver places every
CRC bit after the payload bits it depends on, the test is exact at the end of
every node, and the CRC bits inside one node are tested together. A path
whose alive mask is empty is dead. It keeps its place in the list and its
children compete on metric alone, as every other child does.

**Early end.** When every path is dead at the end of a node that has
information bits, the decode ends at once. Every member gets FAIL.

Selection and check
-------------------

After the last node, RATE0 nodes may have changed metrics with no split, so
the paths are re-ranked by ``(metric, rank)`` in ascending order. Positions
below refer to this order. At an early end the order is the rank order at
that point.

A decode serves one or more candidates (members) with the same first CCE,
level and DCI size, each with its own RNTI mask ``M``. The decode's mask is
the union. For each member:

- The selected path is the first path whose alive mask meets ``M``. With
  none, the outcome is FAIL.
- The matched RNTI index is the lowest set bit of ``alive & M`` of the
  selected path, and the record carries that RNTI's value.
- ``multiple_match`` is set when ``alive & M`` of the selected path has more
  than one bit, or another path's alive mask also meets ``M``.
- The payload is the selected path's payload bits ``a_0`` to ``a_(A-1)``.
- The path metric is ``min(65535, offset + metric)`` of the selected path.
- The confidence is ``min(4095, metric(1) - metric(0))`` when the selected
  path is at position 0, where ``metric(i)`` is the metric at position i,
  and 0 when it is not. Dead paths count as position 1 like any other, and a
  list of one path gives 4,095.

A FAIL record carries ``min(65535, offset + metric(0))`` and confidence 0.

Scheduling rules that affect records
------------------------------------

- Candidates with an INVALID check code get INVALID records and take no
  further part.
- A candidate whose CCEs did not all arrive gets an UNDERRUN record.
- The remaining candidates with equal ``first_cce``, ``al_log2`` and
  ``dci_size`` form one decode. Its mask is the union of their masks, and
  every member gets its own record from the rules above.
- Decodes run grouped by (``dci_size``, ``al_log2``) pair in order of the
  pair's first appearance in candidate order, and within a pair by the
  lowest member index. The order changes timing only.

Adaptive list escalation
------------------------

A job with the descriptor bit ``adaptive`` decodes every decode first with a
list of two paths and decodes again with eight paths only a decode that
fails at two paths with a metric that looks like a codeword. A job without
the bit decodes every decode with eight paths exactly as the sections above
give.

**Two-path decoding.** A two-path decode follows every rule of List
decoding with ``L = 2``. A split keeps the first ``min(2P, 2)`` children,
a RATE1 node takes ``min(L - 1, m)`` splits and an SPC node ``min(L, m) -
1``, so REP, RATE1 and SPC nodes all have exactly one split. Ranks are 0
and 1. Metrics, the accumulated offset, the alive masks, ``seen``, the early
end, the re-rank after the last node and the member selection are those of
the sections above, over the list of two. A decode's outcome at two paths
therefore depends only on its own code, values and masks.

**Escalation.** A two-path decode escalates when every path of its list is
dead at its end (early end or last node) and its best metric ``min(65535,
offset + metric(0))``, the metric its FAIL records carry, is at most
``ESC_THRESHOLD[c]`` of its class ``c = 2 * al_log2 + (A > 40 ? 1 : 0)``.
Every member of an escalated decode takes its record from an eight-path
decode of the same values with the same members, by the rules above, and
the two-path result reaches no record. A decode that does not escalate keeps
its two-path records, PASS or FAIL. A decode with one member passed and
another failed never escalates, because a path is still alive. With a
threshold of 0 a decode escalates only with a best metric of 0, and with
65,535 every failed two-path decode escalates.

A record of an adaptive job whose outcome comes from list decoding carries
``two_path`` when it came from the two-path decode and ``escalated`` when it
came from the eight-path decode. An OSD record keeps the flag of the list
decode that failed, and INVALID, UNDERRUN and ABORTED records carry
neither. The status record counts the job's escalated decodes whose
eight-path decode ended, once per decode however many members it has.

**Groups and lanes.** The decodes of an adaptive job are taken pair by pair
in the decode order above. The decodes of one pair form groups of
``lanes = min(4, 512 / N)`` consecutive decodes, so four at N = 128, two at
N = 256 and one at N = 512, and the last group of a pair may be short. A
group never holds two pairs. The decode at place g of its group (its lane,
g = 0 to ``lanes - 1``) runs in lane g. The grouping depends only on the
candidate table. The lanes of a group run their two-path decodes together
and each gives its own outcome, exactly that of the decode alone.

**Order of final outcomes.** The outcomes of a group become final in this
order: at the end of the group's two-path decode, the decodes that do not
escalate in lane order, then each escalated decode in lane order as its
eight-path decode ends. Groups follow one another in decode order. This is
the order in which eligible decodes queue for OSD, and the order that the
abort rules of the interface specification use. Within a decode the
members become final together.

Early rejection
---------------

A job with the descriptor bit ``early_reject`` ends an eight-path decode as
soon as its accumulated offset shows that the candidate holds noise. A job
without the bit decodes every decode exactly as the sections above give.

**Statistic.** For each decode, ``S`` is the sum of ``|y_e|`` over the E
soft values ``y_0`` to ``y_(E-1)`` that rate recovery reads for it, before
repetition combining, with ``|-32| = 32``. S is at most 1,728 x 32 = 55,296,
so it fits 16 bits. An escalated decode uses the S of its own values, which
are those of its two-path decode.

**Counted frozen positions.** A frozen position is counted when it is
frozen in the node program and not in ``Q_Ftmp``, the set pre-frozen because
its coded bit is punctured or shortened. Padding positions of a DCI under 12
bits are counted, because their leaves carry a penalty. ``F_node`` is the
number of counted positions in a node, and ``F_j`` the sum of ``F_node``
over the nodes of the program up to and including node j, so ``F_j`` counts
the counted positions at or before the node's last position. Construction
gives ``F_node`` with each node of the program. A code whose program has
fewer than 32 counted positions in all is called exempt (AL1 at about 60
bits and over, where K nears E). It is decoded by the same rule, but no
setting of the thresholds can reject much of its noise.

**Class.** The rejection class of a decode is
``r = 4 * al_log2 + band(A')``, with ``band`` 0 for A' of 12 to 24, 1 for 25
to 40, 2 for 41 to 72 and 3 for 73 to 140, so twenty classes in all.
``REJECT_THRESHOLD[r]`` holds two unsigned fields, ``BASE`` (bits [15:0],
16 fraction bits) and ``SLOPE`` (bits [31:16], 22 fraction bits).

**Rule.** An eight-path decode of a job with ``early_reject``, an escalation
included, is tested at the end of every node of its program, after the
alive masks have been updated and before the all-dead test of Early end. It
is rejected at the first node end j where

.. code-block:: text

   offset_j * 2**22 > S * (BASE[r] * 2**6 + SLOPE[r] * F_j)

with ``offset_j`` the accumulated offset after the node's last
renormalization. The right side, the limit, is at most 2\ :sup:`16` x
(2\ :sup:`22` + 2\ :sup:`25`), so a 42-bit value, and it never wraps.
Because ``offset_j`` is an integer, the test is the same as
``offset_j > floor(limit / 2**22)``. ``BASE`` = 0xFFFF turns the test off
for the class, whatever ``SLOPE`` holds. With ``SLOPE`` = 0 the rule is
release 1.2's ratio test ``offset * 2**16 > BASE * S``. A rejected decode
ends at that node end as an early end does, so a decode that is rejected
and dead at the same node end is rejected, and a decode whose last node end
passes the test for some RNTI but whose offset is over the limit there is
rejected too. With S = 0 the limit is 0, and a decode of all-zero soft
values keeps an offset of 0, so it is never rejected. Two-path decodes are
never tested, and the list manager enforces this on its own as well as the
CRC check.

**Recommended thresholds.** The reset values are found on the model's
seeded trials (``make reject-thresholds``). For each ``SLOPE`` of a grid, the
smallest ``BASE`` is taken at which early rejection loses at most one frame
in 1,000 that eight-path decoding decodes, in every condition of the class:
the SNRs of eight-path decoding's 1% and 10% block error rates, for the
smallest and the largest size of the band that the level can carry, at the
nominal soft-value scale and at twice it, with and without ``adaptive``.
Of those pairs, the one whose noise-only candidates stop earliest on average
is recommended. A decode with the test is the decode without it up to its
rejection, so the search runs on the offset and ``F_j`` trajectories of
decodes made once without the test.

**Outcome.** Every member of a rejected decode gets FAIL with the
``rejected`` flag, payload 0, ``min(65535, offset)`` as its metric,
confidence 0, and RNTI fields and ``multiple_match`` 0. An escalated decode
that is rejected gives records with both ``escalated`` and ``rejected``.
A rejected decode's outcome is final when it ends, as any FAIL is, so the
order of final outcomes, the OSD queue and the abort rules are unchanged. A
rejected decode is eligible for OSD by the usual rules, and an OSD record
keeps the ``rejected`` flag of its list decode as it keeps ``two_path`` and
``escalated``. The status record counts the job's rejected decodes, once
per decode however many members it has.

OSD
---

A decode is eligible for OSD when ``osd_enable`` is set, ``A <= 56``, and at
least one member failed list decoding with ``M & osd_rnti_mask != 0``. The
attempt's RNTIs are the union of ``M & osd_rnti_mask`` over the failed
members, taken in ascending index. Members that passed list decoding keep
their records.

**Message and code.** The message has ``M_b = A + 8`` bits: the payload
``a_0`` to ``a_(A-1)`` at message bits 0 to A-1, and the CRC bits ``p_16`` to
``p_23`` at message bits A to A+7. The CRC bits ``p_0`` to ``p_15`` follow
from the payload: ``p_t = XOR over k of (a_k * r_k[t]) XOR offset[t] XOR
mask_r[t]``. Every information position i therefore has a message row
``g_i`` (M_b bits) and, per RNTI, a constant ``q_i``:

- PAYLOAD k: ``g_i`` has only bit k set, ``q_i = 0``.
- CRC t, t < 16: ``g_i`` has bit k set for every ``k < A`` with
  ``r_k[t] = 1``, and ``q_i = offset[t] XOR mask_r[t]``.
- CRC t, t >= 16: ``g_i`` has only bit ``A + t - 16`` set, ``q_i = 0``.
- FROZEN: ``g_i = 0``, ``q_i = 0``.

Generator column j is ``G_j = XOR of g_i over every i with (i & j) == j``,
and its constant is ``Q_j = XOR of q_i`` over the same i. A message ``m``
gives the code bit ``x_j = parity(m & G_j) XOR Q_j``.

**Reliabilities.** The attempt uses the channel LLRs ``λ_j`` of rate
recovery. The hard decision is ``y_j = h(λ_j)`` and the reliability is
``w_j = |λ_j|``, 0 to 127. A position j is transmitted when a rate-matched
output maps onto it: every j for repetition, ``j = J(k)`` with ``k >= N - E``
for puncturing and with ``k < E`` for shortening. ``T`` is the set of
transmitted positions.

**Sort.** The positions 0 to N-1 are ordered by ``w_j`` in descending order,
ties by ascending j.

**Basis.** A 64 x 64 transform ``R`` starts as the identity, and every row is
unpivoted. The columns are taken in sorted order. For column j, ``v = R *
G_j``. When v has a 1 in an unpivoted row, the lowest such row p becomes the
pivot of j: every other row p' with ``v[p'] = 1`` gets ``R[p'] ^= R[p]``, row
p is marked pivoted, and ``b_p = j``. Otherwise j is a non-basis column. The
pass stops after ``M_b`` pivots, and every column not yet taken is non-basis.
The code always has ``M_b`` pivots, because the message rows are independent.

**Scores.** For each attempt RNTI r, in ascending index, with the constants
``Q_j`` of r: let ``y'_j = y_j XOR Q_j`` and ``z_p = y'_(b_p)``. The order-0
message is ``m_0 = XOR of R[p] over z_p = 1``, and flipping pivot p gives
``m_p = m_0 XOR R[p]``. For every non-basis column j, with ``v_j = R *
G_j`` and ``d_j = parity(z & v_j) XOR y'_j``:

- ``score_0 = sum of w_j * d_j`` over non-basis j in T.
- ``score_p = sum of w_j * (d_j XOR v_j[p])`` over non-basis j in T, plus
  ``w_(b_p)`` when ``b_p`` is in T, for p = 0 to ``M_b - 1``.
- ``total = sum of w_j`` over j in T.

The lowest score wins, ties to order 0 and then to the lowest p. The winning
message gives the payload and the free bits ``m[A+t-16]``. The candidate
passes for r when the free bits equal ``p_16`` to ``p_23`` of the payload's
CRC for r, ``score * 65536 <= OSD_THRESHOLD[c] * total`` and ``total >=
OSD_FLOOR[c]``, where ``c = 2 * log2(AL) + (A > 40 ? 1 : 0)`` is the class of
the decode's code. The attempt reads both registers once and uses them for
all its RNTIs (timing of a write in ``doc/interface.rst``).

**Result.** Each failed member whose mask meets ``osd_rnti_mask`` takes, among
the attempt RNTIs in ``M & osd_rnti_mask`` that passed, the one with the
lowest score, ties to the lower index. Its record becomes PASS with the
``osd`` flag, the OSD payload, that RNTI, the winning score as the path
metric (saturated at 65,535) and confidence 0, and ``multiple_match`` is set
when another RNTI of its mask also passed. A member with no passing RNTI
keeps its FAIL record. Every attempt adds 1 to the status record's OSD
attempts and every member that passes by OSD adds 1 to its OSD passes.

**Budget.** The job's cycle budget counts from the later of the cycle in
which its first beat starts its occasion and the cycle the previous job left
the scheduler, however long the block was idle between the two. A first
beat that was kept after it ended an earlier occasion or a skipped job
counts from the cycle it starts this job's occasion, not the cycle it
crossed the port.
Eligible decodes queue in the order their list outcomes become final, which
is decode order in a job without ``adaptive`` (Adaptive list escalation,
Order of final outcomes), and one attempt runs at a time. When the OSD is free, the decode at the head of the queue is
taken. Its attempt of R RNTIs on a code of length N starts when ``elapsed +
256 + 2N + R * (N + 64) + 512 <= cycle_budget``, where the last term is the
reserve for the job's write-back and one descriptor fetch. Otherwise it is
skipped at once, and each of its eligible failed members gets the
``osd_skipped`` flag on its FAIL record.

An admitted attempt's values are then fetched again through rate recovery,
where list recoveries have priority, so the re-fetch can wait for every
later list recovery of the job. The attempt is therefore checked again,
with the same cost and the elapsed count of the cycle, in every cycle from
its admission until its re-fetch is granted, so the cost leaves out the
wait. When the sum no longer fits the budget, the attempt is skipped as at
the first check: it does not start, is not counted as an attempt, and its
eligible failed members get ``osd_skipped``. The elapsed count only grows,
so no attempt is granted its re-fetch unless ``elapsed + 256 + 2N + R * (N
+ 64) + 512 <= cycle_budget`` holds in the cycle of the grant. This applies
to every job. A budget of 0 skips every attempt.
List decoding is never cut by the budget. An abort ends the running attempt and
the queued ones, and their eligible failed members get ABORTED records.

Which attempts fit depends on timing, so the model gives both records of
every eligible decode, attempted and skipped, and the testbench accepts
either for each decode. Records are exact for a budget of 0, for a budget
that fits every attempt of the job, and for an attempt whose cost plus the
reserve alone exceeds the budget, which is always skipped.

The table store keeps 40 entries, 20 for each job parity, so two held jobs
with 20 eligible pairs each never share one.

PBCH decoding
-------------

A job with the descriptor bit ``pbch`` decodes PBCH blocks (TS 38.212
section 7.1) instead of DCI candidates. A job without the bit decodes
exactly as the sections above give.

**Code.** Every valid entry of a PBCH job is decoded as a candidate with
``A = 32`` and ``al_log2 = 3`` (``K = 56``, ``E = 864``, ``N = 512``,
repetition) whose ``first_cce`` is the block's first slot, by every rule
above but one: the CRC is CRC-24C over 24 zeros followed by the payload, so
``offset = 0``. A PBCH job has this one pair. Its decodes test a single
RNTI of value 0 (index 0, ``mask_0 = 0``), so every member's mask is
``{0}``, a path stays alive while ``s & seen == 0`` and passes when its
syndrome is 0, and all 24 CRC bits prune.

**Members.** Entries with the same first slot form one decode. The
descriptor checks give an INVALID record to an entry whose slot repeats an
earlier valid entry's with another cell ID or L_max flag, so the members of
a decode always share cell ID and L_max, and identical entries get
identical records.

**Floor.** With the zero preset the all-zero word is a codeword, so a block
of zero soft values would pass with metric 0. A PBCH decode therefore
passes only when its ``S`` (Early rejection, Statistic) is at least
``PBCH_FLOOR``. Under the floor the selection finds no path for any member,
and every member gets FAIL with the metric and confidence of a FAIL record.
Pruning, the early end, escalation and rejection are unchanged by the
floor. An OSD winner of a PBCH decode passes only when the same ``S`` is at
least the floor, in addition to the OSD acceptance rule. A decode reads the
floor once when it starts, and an OSD attempt once when it takes its
acceptance settings.

**Classes.** The PBCH pair is in escalation and OSD class 6 (AL8, A up to
40) and in rejection class 13 (AL8, band 1), and ``adaptive`` and
``early_reject`` apply to it as to a DCI of 32 bits at AL8.

**OSD.** With ``osd_enable`` set, every decode of a PBCH job that fails
list decoding, rejected or not, is eligible, whatever ``osd_rnti_mask``
holds. A decode under the floor has failed too, so its attempt runs and
counts, although its winner cannot pass. The attempt has the single RNTI 0 with ``offset = 0`` and
``mask_0 = 0``, so ``q_i = 0`` for every position. The budget rule is that
of any attempt with R = 1.

**Payload.** The 32 decoded bits ``a'_0`` to ``a'_31`` of a PASS outcome,
from list decoding or OSD, are the scrambled and interleaved PBCH payload.
The record's payload holds the payload ``ā_0`` to ``ā_31`` as the base
station formed it: the 24 BCCH-BCH bits, then the SFN's fourth, third,
second and first least significant bits, the half-frame bit, and three bits
that are the SSB index's bits 5, 4 and 3 for L_max 64 (bit 5 first) and the
top bit of k_SSB followed by two reserved bits otherwise. It is formed in
three steps:

1. ``v = 2 * a'_6 + a'_24``, the SFN's third and second least significant
   bits, which are never scrambled.
2. Descrambling (TS 38.212 section 7.1.2). ``a_i = a'_i XOR s_i``, where
   ``s_i = 0`` for i in {0, 6, 24}, and also for i in {2, 3, 5} when the
   block's L_max flag is set. The other positions, in ascending i, take
   ``s_i = c(v * M + j)`` for j = 0, 1 and so on, with ``M = 29`` for
   L_max 4 or 8 and ``M = 26`` for L_max 64, and c the Gold sequence of
   TS 38.211 section 5.2.1 with ``c_init`` the block's cell ID.
3. Deinterleaving (TS 38.212 section 7.1.1). ``ā_i = a_(G(p_i))`` with the
   interleaver pattern G of Table 7.1.1-1 and ``p_i`` the place of ``ā_i``
   among the bits that the pattern takes in order: the SFN bits ``ā_1`` to
   ``ā_6`` and ``ā_24`` to ``ā_27`` take ``p`` = 0 to 9, the half-frame bit
   ``ā_28`` takes 10, ``ā_29`` to ``ā_31`` take 11 to 13, and ``ā_0``
   followed by ``ā_7`` to ``ā_23`` take 14 to 31.

.. code-block:: text

   G = 16 23 18 17  8 30 10  6 24  7  0  5  3  2  1  4
        9 11 12 13 14 15 19 20 21 22 25 26 27 28 29 31

``c(n)`` is linear in the ten bits of the cell ID, so the hardware holds
for each ``v`` and M a constant part and one part per cell ID bit and
never runs the sequence generator. A FAIL, rejected or other record of a
PBCH job has payload 0. No record of a PBCH job carries an RNTI: the RNTI
index and value are 0, and ``multiple_match`` is set when another path also
passes. Records carry ``dci_size`` 32 and ``al_log2`` 3. Duplicate removal
does not run in a PBCH job.

Duplicate removal
-----------------

With ``dup_enable`` set, two PASS records (list or OSD) are duplicates when
they have the same ``dci_size``, the same matched RNTI index and the same
payload, different ``al_log2``, and overlapping CCE ranges
``[first_cce, first_cce + 2**al_log2)``. The kept one of a pair is a list
pass before an OSD pass, then the higher confidence, then the lower index.
The other record gets the ``duplicate`` flag and ``kept_index``, keeps its
payload and outcome, and counts once in the status record's duplicates.
Each pair is judged alone, so a record beaten by a record that is itself
removed is removed too, and its ``kept_index`` names the lowest index among
the records that beat it. Records are written after the job's last outcome is
final. The rule also applies to the records of an aborted job, where ABORTED
records take no part.
