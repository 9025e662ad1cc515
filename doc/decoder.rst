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

Every leaf is a single bit in this release.

List decoding
-------------

The list holds up to eight paths in rank order, rank 0 first. A path carries
a 12-bit metric, an 8-bit alive mask of RNTI indices, a 24-bit syndrome, its
decided payload bits and its partial sums. A decode starts with one path of
metric 0, syndrome 0 and the decode's union RNTI mask as its alive mask. The
decode also keeps ``seen``, the 24-bit set of CRC bits decided so far, and a
20-bit accumulated offset, both starting at 0.

All metric additions saturate at 4,095: ``m + d`` means ``min(4095, m + d)``.
The penalty of deciding bit b at a leaf with LLR α is ``|α|`` when
``b != h(α)`` and 0 otherwise.

**Frozen leaf.** Every path decides 0 and adds the penalty of 0. There is no
selection and no renormalization.

**Information leaf.** Every path of rank r offers two children, b = 0 and
b = 1, each with metric ``m + penalty(b)``. Each child has the key
``(metric, r, b)``, and the children are sorted by key in ascending order.
The first ``min(2L, 8)`` children survive, where L is the number of paths
before the leaf, and their sorted order is the new rank order. Each survivor
inherits its parent's state and then applies its bit:

- PAYLOAD k: the payload bit k is set to b, and ``r_k`` is XORed into the
  syndrome when b = 1.
- CRC t: bit t of the syndrome is XORed with b, and bit t is added to
  ``seen`` (once for the decode).

Then, for every survivor, each RNTI r of its alive mask stays alive only when
``(s ^ offset ^ mask_r) & seen == 0``. Because the interleaver places every
CRC bit after the payload bits it depends on, the test is exact at every
leaf. A survivor whose alive mask is empty is dead. It keeps its place in the
list and its children compete on metric alone, as every other child does.
The dead state is never part of the selection key: ranking dead children last
would turn each CRC bit into a frozen bit chosen on the fly and let noise
pass the CRC.

Finally the metrics are renormalized: the metric of the new rank 0, which is
the lowest, is subtracted from every survivor and added to the accumulated
offset, which saturates at 2\ :sup:`20` - 1.

**Early end.** When every path is dead after an information leaf, the decode
ends at once. Every member gets FAIL.

Selection and check
-------------------

After the last leaf, frozen leaves may have changed metrics with no
selection, so the paths are re-ranked by ``(metric, rank)`` in ascending
order. Positions below refer to this order. At an early end the order is the
rank order at that point.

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

OSD, fast nodes and duplicate removal
-------------------------------------

These are not built in this release, and the rules below are fixed for them
ahead of the RTL.

- The OSD budget counts from the later of the job's first stream beat and the
  cycle the previous job releases the decoder, so a prefetched job waiting
  for its occasion does not spend its budget. The reserve charged before an
  attempt includes the write-back of every record and the status record.
- The OSD table store has 40 entries, 20 for each job parity, because two
  held jobs can each have 20 eligible pairs.
