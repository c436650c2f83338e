Job parser
==========

The job parser (``gdr_job_parser``) checks every descriptor that the queue
manager fetches and turns it into a job record (``gdr_job_t``). Every
descriptor gives exactly one job, in the order received. A malformed
descriptor gives a job whose status names the first failing check. Such a job
is never decoded and changes no HARQ state; the scheduler retires it in order
on its own queue.

The parser is a pipeline of 26 stages. It accepts one descriptor per cycle,
and a job leaves it 26 cycles after its descriptor was accepted unless the
output is stalled. A stall of ``job_ready_i`` holds every stage.
``desc_ready_o`` is high whenever the last stage is empty or is taken in the
same cycle.

The pipeline is built as two modules, and ``gdr_job_parser`` only connects
them. ``gdr_job_parser_front`` holds the first 14 stages. It accepts
descriptors, keeps the code-block sequence state, makes the checks and the
segmentation, finds k0 and the highest circular-buffer position reached, and
passes on a job record with every field but ``tx_cols``, ``estimate`` and
``fe_estimate``, together with that position. ``gdr_job_parser_back`` holds
the other 12 stages, which find the column count, the circulants and the
estimates, and drives the job port. The back part forms the stall from its
last stage and ``job_ready_i``, and the same signal holds the stages of both
parts and drives ``desc_ready_o``.

Checks
------

The checks are listed in order of precedence. When several fail, the first
one in the table is reported. The queue's iteration cap and LLR pool share are
sampled when the descriptor is accepted.

.. list-table::
   :header-rows: 1

   * - order
     - check
     - status
   * - 1
     - the fetch of the descriptor received an error response
     - ``ERR_DESC_BUS``
   * - 2
     - Zc is one of the 51 lifting sizes and at most ``LANES``
     - ``ERR_ZC``
   * - 3
     - Qm is 1, 2, 4, 6 or 8
     - ``ERR_QM``
   * - 4
     - A is not a positive multiple of 8, or the transport block needs at
       most 255 code blocks on the graph
     - ``ERR_BG``
   * - 5
     - A, C, Zc and F agree with the segmentation rules below
     - ``ERR_FILLER``
   * - 6
     - (Kb + 2) Zc <= Ncb <= (Nb - 2) Zc, with Kb 22 or 10 and Nb 68 or 52
     - ``ERR_NCB``
   * - 7
     - E > 0, E is a multiple of Qm, E <= 131,064, Ncb > F,
       E <= 32 (Ncb - F) and E <= 2,048 times the queue's pool share
     - ``ERR_E``
   * - 8
     - the code-block index fits the transport block in progress (see below)
     - ``ERR_CB_SEQ``
   * - 9
     - the effective iteration limit, the smaller of the descriptor's limit
       and the queue's iteration cap, is not zero
     - ``ERR_ITER``
   * - 10
     - the LLR and output addresses are 32-byte aligned (look-aside build
       only)
     - ``ERR_ADDR``

Segmentation
~~~~~~~~~~~~

The rules are those of TS 38.212 section 5.2.2 with the descriptor's own
values. With Kcb 8,448 for BG1 and 3,840 for BG2:

* A must be a positive multiple of 8. B = A + 24 when A is above 3,824, and
  B = A + 16 otherwise.
* When B <= Kcb, C must be 1 and B' = B. Otherwise C must equal
  ceil(B / (Kcb - 24)) and B' = B + 24 C. The parser checks the bounds
  (C - 1)(Kcb - 24) < B <= C (Kcb - 24), which selects the same C.
* K' = K - F with K = 22 Zc (BG1) or 10 Zc (BG2). K' must be positive and
  C K' must equal B', so C divides B' exactly.
* Zc must be the smallest lifting size with Kb Zc >= K', where Kb is 22 for
  BG1 and, for BG2, 10 when B > 640, 9 when B > 560, 8 when B > 192 and 6
  otherwise.

A descriptor that meets these rules always has K' <= Kcb. The graph limit is
reached only when the transport block would need more than 255 code blocks,
which happens for BG2 with A above 973,056, and that case is
reported as ``ERR_BG``.

Code-block sequence
~~~~~~~~~~~~~~~~~~~

Each queue remembers whether a transport block is in progress, its A and C,
and the next expected index. Index 0 always fits and starts a new transport
block. Index k > 0 fits only when a transport block is in progress, it expects
k, and the descriptor's A and C equal the remembered ones. After a fitting
index k the queue expects k + 1, and after index C - 1 no transport block is
in progress.

The state advances on every fitting descriptor, whatever the other checks
say, so the later blocks of the transport block still fit the sequence. A
descriptor that does not fit leaves the state unchanged. A descriptor with a
bus error neither fits nor changes the state. While ``flush_active_i[q]`` is
high, the state of queue q is cleared and descriptors of q do not change it.

Derived fields
--------------

The derived fields are defined for jobs with status ``OK``; for a malformed
job they carry no meaning. All other fields of the job are copied from the
descriptor, and ``iter_limit`` carries the effective limit.

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``ils``
     - set index of Zc
   * - ``k0``
     - floor(n Ncb / N) Zc with N = (Nb - 2) Zc and n from :doc:`datapath`;
       the quotient is found by a 6-step restoring division
   * - ``kprime``
     - K' = K - F
   * - ``filler_start``
     - K' - 2 Zc, the first filler position of the circular buffer
   * - ``tx_cols``
     - active columns of this transmission alone: col + 1, at least Kb + 4,
       where col = floor((h + 2 Zc) / Zc) and h is the highest
       circular-buffer position reached by the E values from k0 with the
       filler span skipped (Ncb - 1 when the walk wraps)
   * - ``cb_pages``
     - ceil(Ncb / 2,688)
   * - ``beats``
     - ceil(E / 32)
   * - ``tb_crc16``
     - 1 when A <= 3,824
   * - ``estimate``
     - iter_limit x floor((148 X + 127) / 128), where X is the number of
       circulants in the first ``tx_cols`` - Kb rows of the graph; this is
       ceil(1.15625 X) per iteration
   * - ``fe_estimate``
     - ``beats`` + ``tx_cols``, the phase-A beats plus one cycle per column
       of phase B

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - a descriptor of queue q accepted in a cycle in which
       ``flush_active_i[q]`` is high
     - checked against a cleared sequence state; the state stays cleared
   * - descriptors of several queues in the pipeline
     - each queue's sequence state is updated in acceptance order
   * - a change of the queue's pool share or iteration cap
     - applies to descriptors accepted from the next cycle on
