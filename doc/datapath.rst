Datapath
========

This chapter defines the arithmetic of the block exactly. The reference model
follows it bit for bit, and the RTL must give the same decoded bits, iteration
count and HARQ contents for every accepted job.

Code block geometry
-------------------

A job is one code block of base graph BG (1 or 2) with lifting size Zc. The
graph has Nb columns (68 for BG1, 52 for BG2), Mb rows (46 and 42) and Kb
systematic columns (22 and 10). The codeword has Nb times Zc bits, of which
K = Kb times Zc are information bits. The first K' = K - F of them carry the
code block (data and, when C is above 1, its CRC24B), and the last F are filler
bits of value zero.

The circular buffer position j (0 to N - 1, with N = (Nb - 2) times Zc)
holds codeword bit j + 2Zc, because the first two systematic columns are never
transmitted. The filler span is the positions from K' - 2Zc to K - 2Zc - 1.
The limited buffer size Ncb is at most N and at least (Kb + 2) times Zc, so the
whole filler span lies inside the buffer. The transmitted span is Ncb - F
positions.

Fixed point
-----------

.. list-table::
   :header-rows: 1

   * - quantity
     - format
     - range
   * - input LLR (stream or host memory)
     - 8-bit two's complement
     - -128 to 127
   * - channel and HARQ LLR
     - 6-bit two's complement
     - -31 to 31
   * - repeat accumulator
     - 11-bit two's complement
     - exact, at most 32 copies
   * - posterior LLR
     - 8-bit two's complement
     - -127 to 127
   * - check message magnitude
     - 5-bit unsigned
     - 0 to 31
   * - min-sum offset
     - constant
     - 1

A positive LLR favours bit value zero. The hard decision of a value is one
when the value is negative and zero otherwise. ``sat6(x)`` clamps x to -31 to
31 and ``sat8(x)`` clamps x to -127 to 127. The value -32 of the 6-bit format
and -128 of the 8-bit format are never produced. Every input LLR is first
reduced with ``sat6``.

Rate recovery
-------------

The starting position is k0 = floor(n times Ncb / N) times Zc, where n is 0,
17, 33 or 56 for rv 0 to 3 in BG1 and 0, 13, 25 or 43 in BG2. The quotient is
at most 56 and is found by restoring division.

The job's E input LLRs r(0) to r(E - 1) arrive in transmission order. Bit
de-interleaving gives e(i times E/Qm + m) = r(i + m times Qm) for i from 0 to
Qm - 1 and m from 0 to E/Qm - 1. Bit de-selection then assigns e(k) to the
position reached by the k-th step of the walk that starts at k0, advances by
one position per step, wraps from Ncb - 1 to 0, and skips every filler
position without counting it.

For every position the reached values are summed exactly, and the sum is
reduced once with ``sat6``. This is the new soft value of the position.
Because a sum is saturated only once, the result does not depend on the order
in which the de-interleaver delivers the copies. The parser rejects a job with
E above 32 times the transmitted span, so at most 32 copies reach a position
and the 11-bit accumulator cannot overflow. A position that no value reaches
has no new soft bit.

HARQ combining
--------------

HARQ storage keeps the circular buffer of a code block in pages of 2,688
positions (64 words of 42 six-bit values). Page p holds positions 2,688 p to
2,688 p + 2,687, and a code block uses ceil(Ncb / 2,688) pages, at most 10.
Every page carries a written flag.

A job's HARQ action is decided at dispatch (see :doc:`harq`).

* ``COMBINE``: the stored value of a position in a written page is added to
  the new value, ``combined = sat6(stored + new)``. Positions of pages that
  are not written contribute zero.
* ``APPEND`` and ``NONE``: the combined value is the new value.

With ``COMBINE`` or ``APPEND``, every page that contains a position reached by
this transmission is written back whole with the combined values (zero for
positions with no soft bit and for positions at or beyond Ncb), and its written
flag is set. Pages not reached keep their contents. With ``NONE`` nothing is
written. Filler positions are stored as zero.

Posterior initialisation
------------------------

The highest position holding a soft bit is the largest of the positions
reached by this transmission and, for ``COMBINE``, the last position below Ncb
of every written page. Its codeword column gives the active columns: from
column 0 to that column, and never fewer than Kb + 4. The active layers are
the first (active columns - Kb) rows of the graph, from 4 to Mb. Every row has
its own parity column at or beyond Kb and no parity column beyond it, so the
active layers use active columns only.

The initial posterior of codeword bit b in an active column is:

* 0 for b below 2Zc (punctured);
* 127 for a filler bit;
* the combined value, sign-extended to 8 bits, for b = j + 2Zc with j below
  Ncb;
* 0 for every other bit, including positions without a soft bit and
  positions at or beyond Ncb.

Decoding
--------

The decoder is layered offset min-sum. One iteration processes the active
layers in the constant layer order of the graph (see :doc:`layer_order`),
skipping the rows that are not active. The check messages R of every edge are
zero at the start of a job.

For a layer with edges to columns j1 < j2 < ... < jd and shift values s, lane
l (l below Zc) of the layer sees the posterior of codeword bit
j times Zc + ((l + s) mod Zc) of each column j, where s is the table value V
of the edge for the job's set index, taken modulo Zc. Each lane computes:

1. ``Q(j) = sat8(P(j) - R(j))`` for every edge, with the stored R of the edge.
2. ``m(j) = min(|Q(j)|, 31)``.
3. ``min1`` is the smallest m, ``idx`` is the lowest column number whose m
   equals ``min1``, and ``min2`` is the smallest m over the other edges (it
   may equal ``min1``).
4. The sign of a value is one when it is negative. ``S`` is the exclusive or
   of the signs of all Q.
5. ``R(j) = (-1)^(S xor sign(Q(j))) times max(m' - 1, 0)``, where m' is
   ``min2`` for j equal to ``idx`` and ``min1`` otherwise.
6. ``P(j) = sat8(Q(j) + R(j))``, and R(j) is stored for the next iteration.

The magnitude limit of 31 keeps every check message at a quarter of the
posterior range. With messages up to 62, a posterior that saturates at 127
after convergence loses so much at the next subtraction that decoding with
early termination off drifts away from a correct word at high SNR.

Ties go to the lower column number, so the outcome of a layer does not depend
on the order in which its columns are read or written. The engine may
therefore reorder reads and writes within a layer, but a read must always see
every write of the layers before it.

Early termination
-----------------

A layer update is clean when both of these hold in every lane below Zc:

* the exclusive or of the hard decisions of the posteriors read for the layer
  (before the update) is zero;
* no hard decision of the layer's columns differs between the value read and
  the value written back.

The engine counts consecutive clean layer updates. An unclean update resets
the count, and the count carries across iteration boundaries. When the count
reaches the number of active layers, every active check was satisfied by one
unchanged hard word, so that word is a codeword of the active code. With
early termination enabled, decoding stops after that layer update.

The reported iteration count is the number of the iteration (counted from
one) in which decoding stopped, or the iteration limit when it did not stop
early. With early termination disabled, the engine runs the full iteration
limit and reports it. In both cases the converged flag of the completion is
one when the count of consecutive clean updates equals or exceeds the number
of active layers at the end of decoding.

The effective iteration limit of a job is the smaller of the descriptor's
limit (1 to 31) and the queue's iteration cap. A descriptor limit of zero is
malformed.

Decoded bits
------------

The decoded code block is the hard decision of the posteriors of codeword bits
0 to K' - 1 when decoding stops. When C is above 1, the last 24 of them are
the CRC24B of the block. The output packer removes code-block CRCs and
fillers, concatenates the blocks of a transport block in index order, and
checks the transport-block CRC (see :doc:`output`).
