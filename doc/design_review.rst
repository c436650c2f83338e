Design review
=============

The architecture was reviewed before design work by reviewers who had not
written it. They worked concrete cases through the plan and reported only
faults they could show with a failing case. A second review of the plan added
the findings numbered R2-1 to R2-6. The table records each finding, the fix
adopted and the test or run that covers it. The column "status" says whether
that test has run on the design as it stands and what it showed.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 26 18 12

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
     - status
   * - DR-1
     - IN, one queue, a transport block of two code blocks streamed back to
       back. Only the parsed head had an open tag, so the second block's beats
       were dropped and its job never became eligible.
     - hang, data loss
     - LLR pool with a chain per posted descriptor and a share per queue; beats
       are accepted for any posted descriptor.
     - ``unit-llr_pool`` (chains for several posted slots, interleaved);
       top-level IN back-to-back test
     - passes
   * - DR-2
     - One queue's head runs to the iteration cap while its later blocks finish
       on the other engine and hold every output slot; other queues cannot
       dispatch.
     - hang across tenants
     - 32 slots, per-queue slot limit, one slot kept for every enabled queue
       holding none, descriptor fetch only against a reserved completion
       entry.
     - ``unit-sched`` (slot limit and reserve rule), ``unit-queue_mgr``
       (completion ring full)
     - passes; ``top-*-head_stuck`` fails (README known issues)
   * - DR-3
     - BG1 Zc 384: rv0 writes pages 0 to 3, rv3 writes pages 8 and 9; pages 4
       to 7 were allocated but never written and the next rv2 combined them.
     - data corruption
     - A written flag per page, cleared at allocation and set at write-back;
       prefetch reads written pages only.
     - ``unit-harq_mgr`` (rv0, rv3, rv2 on pages used before by another queue)
     - passes, also ``top-*-harq_written_pages``
   * - DR-4
     - Retransmission with C = 3 and S = 3; block 1 is malformed, the cursor
       stays on it, and block 2 combines with and overwrites block 1's soft
       bits.
     - data corruption
     - The cursor records its code-block index; another index walks from the
       cursor or the head, bounded by the process's page count.
     - ``unit-harq_mgr`` (skipped block in a retransmission)
     - passes, also ``top-*-harq_mid_malformed``
   * - DR-5
     - A HARQ write error arrives after an early-terminated job's completion
       reported the soft bits stored; reset in mid-traffic leaves responses in
       the interconnect.
     - data corruption
     - A completion is released only after its HARQ writes are acknowledged;
       a HARQ error fails the job and drops the process; the AXI slaves are
       reset with the block.
     - ``unit-harq_mgr`` (error injection, done after acknowledgement)
     - passes, also ``top-la-axi_err_*`` and ``top-*-reset_traffic``
   * - DR-6
     - BG2 Zc 72, K' 720, Ncb 3,600, Qm 2, E 9,000: a de-interleaver row reaches
       positions on their second pass before another row writes them the first
       time, and accumulates onto stale data.
     - data corruption
     - A written flag per staging word, cleared at job start; the first write
       stores and later writes accumulate.
     - ``unit-rate_recovery`` (this case and E up to several times Ncb for
       every Qm)
     - passes
   * - DR-7
     - LA with 400 cycles of read latency waited for the first LLR of each job
       and reached about 46% of IN's throughput.
     - target miss
     - LLRs of parsed jobs are fetched into the pool ahead of dispatch.
     - LA-versus-IN throughput run at 400 cycles of latency (``make
       throughput``)
     - met in all three mixes, shortfall 0.0% to 1.9%
   * - DR-8
     - BG2 core rows at a hazard distance of 7 take 1.22 times the circulants
       per iteration.
     - target miss
     - Hazard distance at most 5; the write port serves first the writes the
       next layer waits for, from any layer.
     - ``make cycles`` (cycles per iteration for every graph and active-layer
       count), ``make schedule``, engine synthesis
     - met at every point; hazard distance 4
   * - DR-9
     - BG1 Zc 384 rate 8/9: phase B at 32 LLRs per cycle took longer than phase
       A, so the front end fell below the input rate.
     - target miss
     - Phase B at 64 LLRs per cycle or more, and per-column zero flags instead
       of writing empty columns.
     - front-end throughput measurement in ``unit-rate_recovery``
     - met: 72 to 131 LLRs per cycle
   * - DR-10
     - A flooding queue fills every load bank with maximum-length decodes, so a
       weight-1 job waits about 1.35 to 1.76 maximum decodes at the 99th
       percentile.
     - target miss
     - Three banks per engine, at most one spare bank per queue per engine.
       At each swap the oldest loaded sparse job starts, and without one the
       loaded job of the queue with the largest deficit.
     - ``unit-sched`` (start choice), flood run ``--fair``
     - ``unit-sched`` passes; the flood run misses the latency target (README known issues)
   * - DR-11
     - Two jobs at the largest E fill the IN reassembly pool and 16 ordinary
       queue heads need more than it holds, so other queues lose beats.
     - data loss
     - Per-queue pool shares, and the parser rejects E above the share.
     - ``unit-llr_pool`` (share overrun on one queue while others complete),
       ``unit-job_parser`` (E above the share)
     - passes, also ``top-in-in_share``
   * - R2-1
     - IN: a slot's job completes with an error before its LLRs arrive, the
       slot is posted again, and the old job's late beats are taken as the new
       job's LLRs.
     - data corruption
     - A generation field in the descriptor and in the input ``tuser``; a beat
       whose generation differs from the posted descriptor's is dropped and
       counted.
     - ``unit-llr_pool`` (late beats of an earlier generation)
     - passes, also ``top-in-in_late_beats``
   * - R2-2
     - LLRs of later jobs arrive first; they are dispatched, hold every output
       slot of the queue, and the oldest job can never get one.
     - hang
     - Strict submission order: a queue presents only its oldest job that is
       neither completed nor dispatched.
     - ``unit-sched`` (LLRs completing out of order)
     - passes
   * - R2-3
     - A pool of 8,192 beats cannot give 16 queues a share that holds one BG1
       Zc 384 rate-1/3 block (792 beats) and the next one.
     - capacity
     - Pool of 512 pages (32,768 beats), default share 32 pages.
     - ``top-in-pool_full16`` (16 queues each with a full-size block in the
       pool and the next one streaming behind it)
     - passes
   * - R2-4
     - A queue floods jobs that are long in the front end but cheap to decode;
       the engines idle while the others starve.
     - target miss
     - A second deficit per queue in front-end cycles; a job is dispatched
       only when both deficits allow.
     - ``unit-sched`` (both deficits against the testbench's reference),
       ``top-*-fe_flood``
     - passes
   * - R2-5
     - E = 3 Ncb: copies 31, 31 and -20 give 11 or 31 depending on arrival
       order when each addition saturates.
     - data corruption
     - Repeats are summed exactly at 11 bits and saturated once; the parser
       limits E to 32 times the transmitted span.
     - ``unit-rate_recovery`` (three or more copies per position)
     - passes
   * - R2-6
     - LA, one busy queue of short rv0 retransmissions: the next job's
       prefetch starts only after the previous readout frees a bank, so LA
       is about 29% slower than IN.
     - target miss
     - Prefetch data goes to a buffer in the front end instead of the bank.
       The HARQ manager reads the next jobs of each busy queue before
       dispatch into a 24-page prefetch buffer (:doc:`harq`).
     - LA-versus-IN throughput run with one busy queue (``make throughput``,
       mix ``retx89``); ``unit-harq_mgr``
     - built; ``unit-harq_mgr`` passes; the throughput run shows no
       shortfall, because a front-end limit common to both builds sets the
       rate (README known issues)
