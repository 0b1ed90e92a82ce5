Plaster-WUS decoder algorithm
=============================

The decoder is a fast simplified successive-cancellation list (Fast-SSCL)
decoder with min-sum updates, aided by the DCI CRC. This document fixes its
arithmetic, node decomposition, list management and CRC handling exactly, so
that the decoded bits, the path metric, the matched RNTI and the outcome of
every decode are a function of the trial context alone. The reference model
and the RTL must agree bit for bit.

Inputs
------

A decode starts from the trial context: N = 2^n (32 to 512), the channel LLRs
λ_0 to λ_(N−1) in codeword order (8-bit, −127 to +127), the frozen mask, K,
the list size L (1, 2, 4 or 8), the candidate's RNTI set, and the input
interleaver pattern Π of TS 38.212 section 5.3.1.1 for this K. Decoded bit k
in decode order (the k-th information position in increasing index) is the
interleaved bit c'_k = c_Π(k), where c is the payload followed by the 24 CRC
bits.

Arithmetic
----------

LLRs inside the decoder are 8-bit values from −127 to +127. The hard decision
HD(α) is 1 when α < 0 and 0 otherwise. For an internal node with LLRs α of
length 2m, the left child gets

   f(α_i, α_(i+m)) = s × min(|α_i|, |α_(i+m)|), i < m

with s = −1 when exactly one of the two is negative and +1 otherwise. Once the
left child has returned its partial sums β_l, the right child gets

   g_i = clip(α_(i+m) + α_i) when β_l,i = 0, clip(α_(i+m) − α_i) when β_l,i = 1

where clip limits to −127 to +127. A node returns β = [β_l ⊕ β_r, β_r].

Path metrics are unsigned 12-bit values. Every metric update computes the new
value exactly and then clips it to 0 to 4,095. The first path starts with
metric 0.

Node decomposition
------------------

The code tree is walked depth first, left before right, from the root of size
N. A node of size Nv covering frozen-mask bits v_0 to v_(Nv−1) is taken as the
first of these that applies:

.. list-table::
   :header-rows: 1

   * - Type
     - Condition
   * - Rate-0
     - every bit frozen, any size
   * - Rate-1
     - no bit frozen, Nv ≤ 16
   * - Repetition
     - every bit frozen except the last, 2 ≤ Nv ≤ 32
   * - SPC
     - only the first bit frozen, 4 ≤ Nv ≤ 16
   * - leaf
     - Nv = 1 (a frozen leaf is Rate-0, an information leaf is Rate-1)
   * - split
     - otherwise: compute f, decode the left child, compute g, decode the
       right child, combine

Node processing
---------------

Each active path p holds its LLRs α, metric PM_p, partial sums, decoded bits,
CRC state and fail flag. At a node, every active path is processed with its
own α. Where the node splits the list, the candidates are formed from every
active path, selected (see List selection), and the survivors carry on with
the node from their parent's state.

**Rate-0.** β = 0 and PM_p += Σ |α_i| over the i with α_i < 0. No bits are
decoded.

**Repetition.** Two candidates per path: bit b = 0 with metric PM_p + Σ |α_i|
over α_i < 0, and b = 1 with metric PM_p + Σ |α_i| over α_i > 0. Candidate
2p + b. After selection β is all b, and the one decoded bit (the last
position) is b.

**Rate-1.** β_i = HD(α_i), metric unchanged. The positions are ordered by
increasing |α_i|, equal values by increasing i, giving q_0, q_1, and so on.
Then for t = 0 to T − 1 with T = min(L − 1, Nv), one split: candidate 2p keeps
β (metric unchanged), candidate 2p + 1 flips β at q_t (metric + |α_(q_t)|).
Each split is a separate selection, and survivors keep their parent's order q.

**SPC.** β_i = HD(α_i) and the positions are ordered as for Rate-1. When the
parity of β is odd, β at q_0 is flipped and PM_p += |α_(q_0)|. Then for t = 1
to T − 1 with T = min(L, Nv), one split: candidate 2p keeps β, candidate
2p + 1 flips β at q_t and at q_0, with metric PM_p + |α_(q_t)| + |α_(q_0)|
when β at q_0 currently equals HD(α_(q_0)), and PM_p + |α_(q_t)| − |α_(q_0)|
otherwise.

For Rate-1, SPC and repetition nodes the decoded bits are u = β G_Nv, with
G_Nv the n-fold Kronecker power of [[1, 0], [1, 1]], taken at the node's
information positions in increasing index. With L = 1 no Rate-1 or SPC split
takes place, and a repetition node keeps the better of its two candidates.

List selection
--------------

At a split with A active paths (list indices 0 to A − 1), there are 2A
candidates, numbered 2p + b. The min(L, 2A) candidates with the smallest
metrics survive; equal metrics are ordered by the lower candidate number. The
survivors become the new list in that order, so list index 0 always holds the
smallest metric. The list starts with one active path and grows at splits
until it holds L.

CRC and early stop
------------------

Each path keeps a 24-bit syndrome S and a sticky fail flag F. At the start,
S = Σ_(t=A)^(A+23) r(t) and F = 0, where r(t) = x^(24+t) mod g(x) for the
CRC24C generator g, as a 24-bit vector whose bit j is the coefficient of
x^(23−j). When a path decodes bit k (in decode order) with value u:

* if i = Π(k) < A, the bit is payload bit a_i, and S ⊕= u × r(A − 1 − i);
* otherwise the bit is CRC bit j = Π(k) − A, and S_j ⊕= u. Then the path
  checks bit j: when j < 8, or when every RNTI of the candidate has the same
  bit 23 − j, F is set if S_j differs from the expected value (0 for j < 8,
  that common RNTI bit otherwise).

The bits of a node are decoded once its last split is done, and are applied
to S and F one at a time in decode order.

The interleaver places every CRC bit after all payload bits it depends on, so
S_j is complete when bit j is checked. A survivor takes a copy of its parent's
S and F. A flagged path keeps its list slot and metric, and selection ignores
the flag, so the list evolves exactly as without the distributed check.

At the end, path p passes for RNTI entry r of the candidate when F_p = 0 and
S_p equals eight zeros followed by r's 16-bit value (S_8 is the value's most
significant bit). The outcome is:

* ``HIT``, when a path passes: the winner is the passing path with the lowest
  list index, matched to the lowest passing RNTI entry; the outcome carries its
  metric and its K decoded bits in decode order;
* ``EARLY_STOP``, when every path of the final list is flagged;
* ``CRC_FAIL``, otherwise.

Once every active path is flagged it stays so, because every later path
descends from a flagged one. The decoder may therefore stop as soon as it sees
that, and the outcome is the same as if it had run to the end.

Decode order and schedule
-------------------------

The schedule section, with the node, split and cycle counts of the worst trial
(A = 140, aggregation level 16, E = 1,728, N = 512, L = 8) and the parallelism
chosen from them, is kept with the decoder's microarchitecture below.
