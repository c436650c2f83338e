Design review
=============

The architecture was reviewed before design work by reviewers who had not
written it. They worked concrete cases through the plan and reported only
faults they could show with a failing case. A second review of the plan added
the findings numbered R2-1 to R2-6, and a third review of the new scheduling rules
and of the HARQ prefetch ahead of dispatch added R3-1 to R3-11. Figures of the
third review marked (model) come from a cycle model of the scheduling rules
written for that review and not kept in the project. The table records each finding, the fix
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
     - passes on both builds; ``top-*-head_stuck`` holds queue 0 at its slot
       limit (8, then 17 of 32 with 16 queues enabled) behind a head decoded to
       the iteration cap, and queues 1 to 7 complete before the head is done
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
     - met in six of the seven mixes of the last whole run (shortfall 0.0%
       to 2.8%), missed in ``retx89-w4`` (27.3%)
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
     - built; ``unit-harq_mgr`` passes; ``make throughput`` gives 3.181
       (IN) and 3.179 (LA) code blocks per 1,000 cycles in mix ``retx89``
   * - R3-1
     - Weights do not set the shares of backlogged queues. Two weight-1
       queues post jobs of 380 and 10,555 cycles. Each engine holds a
       decoding job and one loaded spare of each queue, and at every swap
       the older spare starts. The freed bank can only go to the queue without a spare
       on that engine, and because that queue is the only ready one, rule 2
       adds rounds until it is entitled. The engines alternate one job of
       each queue, so the shares are 3.4% and 96.6% instead of 50% each
       (model). With 16 queues of weights 1, 18, 35 and so on up to 255 and
       equal jobs of 2,735 cycles, weight 255 gets 55% of its share and
       weights 18 and 35 get 3.6 and 3.7 times theirs, because rule 1 gives
       every entitled queue one job per visit and rule 2 replaces the unspent
       credit of a queue that is briefly not ready (model). With the weights
       4,1,1,1,1,1,1,1 and equal jobs of 695 cycles, queue 0 gets 19.4% of
       the engine cycles instead of 36.4% (model).
     - high
     - Among the entitled ready queues, dispatch the one with the largest
       De / Ce, with round robin on ties. A round adds Ce to De and Cf to Df
       of every waiting queue, capped at one credit plus the largest estimate,
       instead of replacing a positive balance. Loaded banks without a sparse
       job start in the order of their queues' De, not in load order. In the
       model this gives 98% and 102% in the first case and 91% for queue 0
       in the third. In the second, weights of 69 and more come within 5%,
       while weights 1 to 52 stay off (0.86 to 11 times their share), because
       one job is large against their credit. The one-spare-per-engine limit
       still holds queue 0 back in the third case, so this fix is a
       direction and needs its own measurement.
     - ``unit-sched`` measuring engine-cycle shares for these three mixes
       against the testbench's reference; the ``--vectors`` run with weights
       4,1,1,1,1,1,1,1 printing each queue's engine cycles
     - fixed in part: dispatch takes the entitled ready queue with the
       largest De / Ce, compared as logarithms, and loaded banks start in the
       order of De. A round still replaces a positive balance, because a cap
       of one credit plus 16,384 cycles widened the spread of the shares in
       ``unit-sched-early_stop`` (two of 16 runs outside 0.03 against none).
       Charges are scaled by each queue's last decode. ``unit-sched`` passes
       and ``unit-sched-early_stop`` passed at seeds 1 to 8 in both builds
       under these rules. Under the held-round rules that followed (R6) it
       first missed its 0.03 bound at seeds 2 and 4 to 8. The cause was the
       testbench: its reference keeps every balance from the first cycle,
       while queues without a stored job lost the credit of their first
       rounds as the rules specify. With every queue holding a job before
       the first decode it passes at seeds 1 to 8 in both builds.
       The first case above fails in ``top-*-sched_short_long`` (377- and
       10,057-cycle decodes): the short queue gets 33.0% of the engine
       cycles in IN, as under the earlier rules. A placement margin of
       4,096 cycles, added for ``head_stuck``, brought it to 0% and was
       removed. The ``--vectors`` run has not been measured with these rules
   * - R3-2
     - A queue within its share that posts a transport block of two code
       blocks never dispatches a sparse job. Both descriptors are parsed
       together, so block 0 finds block 1 stored and block 1 finds block 0
       reserved. In the flood run each engine holds a decode of queue 0 with
       R cycles left and a loaded spare of queue 0 (2,928 estimated, 2,735
       cycles at 8 iterations). Both blocks wait behind that spare and start
       no earlier than R + 2,735 cycles, so every such block misses the
       budget of one maximum decode whenever R is above zero. With light
       transport blocks of two code blocks the p99 latency is 8,488 and
       14,617 cycles against 1,351 and 1,651 alone, with a budget of alone
       plus 2,735 (model).
     - high
     - Mark sparse by transport block. A job is sparse when every other job
       its queue holds in the scheduler (stored, reserved, loaded or
       decoding) belongs to its own transport block and block 0 of that
       transport block was parsed while the queue held no job.
     - flood run with the seven light queues posting transport blocks of
       two code blocks; ``unit-sched`` case with two blocks of one
       transport block against a loaded spare of a backlogged queue
     - partly fixed: every block of a transport block whose block 0 was
       parsed while its queue held no waiting job is sparse; ``unit-sched``
       case passes; the flood run posts one code block per transport block,
       so the measurement of the finding is not reproduced
   * - R3-3
     - Chain freeing stops every dispatch. A parked chain is walked onto the
       free list at one page per cycle before the HARQ manager takes any
       other work, and the scheduler keeps one decision in progress while it
       waits for the HARQ response. A flush of a queue that holds 4,000 pages
       therefore stops the reservations of all queues for about 4,000
       cycles, and a transport-block end of 100 BG1 code blocks of 10 pages
       for about 1,000. The engines run only their loaded banks, so a
       weight-1 job in that window exceeds the budget of one maximum decode
       at 8 iterations (2,735 cycles).
     - medium
     - Serve a pending reservation between any two pages of a free walk.
       An APPEND counts only the pages already on the free list or still in
       the page counter.
     - ``unit-harq_mgr`` measuring reservation latency during the free walk
       of a 4,000-page flush; top-level ``flush`` with the second queue's
       latency checked against the budget
     - fixed: the freeing walk is gone. The free list runs through the
       next-page table, and a whole chain is joined to it in one cycle by
       linking the list's tail to the chain's head (R4-2). ``unit-harq_mgr``
       flushes 16 chains of 400 pages at 8,192 pages (50 at 1,024, 2 at 64),
       every flushed page is free 49 cycles after the flush, and every
       new-data reservation presented after that is answered within 9
       cycles. The top-level ``harq_free_flush`` flushes 320 pages of
       queue 0 while queue 1 dispatches new data, and every queue-1
       reservation from the flush request on is answered within 9 cycles on
       the inline build and 11 on the look-aside build (bound 120)
   * - R3-4
     - The prefetch ahead can deadlock the whole block. Queue A has two
       complete entries of 10 pages each, but its head waits for an output
       slot behind a 31-iteration decode, so 20 of the 24 buffer pages are
       held. Queue B's job X (COMBINE, 10 written pages) gets an entry that
       waits at step 3 for pages, and every later entry waits behind it
       because the steps run one entry at a time. X is reserved, and its
       entry is still valid, so it is bound. X's phase B waits for its
       pages, the front end stops accepting dispatch records two jobs later,
       the scheduler stops, A's jobs are never dispatched, and their pages
       are never freed.
     - high
     - Bind an entry only when its buffer pages are taken and its reads are
       issued. An entry still at step 1, 2 or 3 when its job is reserved is
       discarded, and the job reads the card memory. An entry that waits for
       pages at step 3 is passed by later entries that fit.
     - ``unit-harq_mgr`` directed case as described, with a progress bound;
       LA ``head_stuck`` with HARQ retransmissions at latency 400
     - fixed: an entry is bound only after its reads are issued, and an
       entry waiting for pages is passed by later ones; ``unit-harq_mgr``
       directed case passes (the earlier RTL stalls at 20 pages)
   * - R3-5
     - A bound entry whose data is dropped either leaks its buffer pages or
       frees them too early. Queue q is flushed while its blocks decode on
       both engines and its next job J3 is dispatched with a bound entry of 4
       pages whose reads return from t + 400 to t + 656. The header of J3 is
       prepared at t + 60 with ``flush_active_i`` high, so its mask is zero
       and the data is dropped. The rules free a buffer page only after its
       last word has been sent, so the 4 pages are never freed and six such
       flushes fill the buffer. If they are freed at the drop, another
       queue's entry takes them at t + 70 and J3's late words overwrite its
       soft bits. A job that a failed access drops, or a bound entry sent to
       the card-memory path after a read error, is in the same position.
     - medium
     - A bound entry whose header mask is zero, or whose job is moved to
       the card-memory path, becomes discarded. It issues no more reads, and
       its pages and the entry are freed once every read it issued has
       returned.
     - ``unit-harq_mgr`` flush with a bound entry whose reads are in flight
       at latency 400, checking ``ahead_pages_o`` back at zero and the data
       of the next entry; LA ``flush_s2`` probing
       ``harq_prefetch_pages``
     - holds in the RTL: a bound entry with a zero mask is discarded and
       freed after its reads return; ``unit-harq_mgr`` flush case at latency
       400 passes
   * - R3-6
     - A read error of a bound entry after its header has been sent has no
       defined outcome. A bound entry of 4 pages sends its header and page 0
       at t + 470, and the burst of page 2 returns SLVERR at t + 600. The rule
       sends the job to the card-memory path. If that path sends a second
       header, or resends page 0, every later word on ``pf_data_*`` belongs
       to the wrong job, because the data channel carries no job identity,
       and the jobs of all queues combine another job's soft bits.
     - medium
     - The move to the card-memory path is allowed only before the header
       is sent. Afterwards the entry stays the source, the remaining words
       are sent as received, and the job is marked failed as for a
       card-memory read error.
     - ``unit-harq_mgr`` error on the second burst of the last page of a
       bound 4-page entry at latency 400, returned after the job's first page
       was sent, checking the job's error flag and the data of the next two
       jobs
     - passes at 64, 1,024 and 8,192 pages. The job receives the failed
       words as zero, completes with ``error`` = 1 and ``stored`` = 0, writes
       nothing and loses its chain. The two jobs behind it are served from
       the buffer with their own soft bits. A copy of the case that expected
       no error flag failed
   * - R3-7
     - The prefetch picks jobs round robin over queues, but dispatch follows
       the weights. Two busy queues have weights 4 and 1 and post rv0
       retransmissions of BG1 Zc 384 at rate 8/9 (4 pages, 297 cycles per
       job, reads needed 656 cycles ahead). Queue 1 dispatches one job in
       five, so its entries rise to ``AHEAD_PER_QUEUE`` (16 pages) and wait
       about 3,000 cycles each. Queue 0 keeps 8 pages, 4 of them held by the
       job being sent, so its reads start about 340 cycles ahead and the
       front end waits about 300 cycles on four jobs in five. LA then runs
       at roughly half of IN. The sizing note also counts two queues with
       three jobs ahead each (24 pages) without the 4 pages of the job being
       sent.
     - high
     - Pick the next job from the queue with the largest De among the
       queues below their limit, and limit each queue to its weight's part
       of ``PREFETCH_PAGES``, but at least the pages of one job.
     - LA-versus-IN throughput run at latency 400 with weights 4 and 1 on
       these jobs, and the customer's 8-queue ``--vectors`` command with
       weights 4,1,1,1,1,1,1,1
     - fix built, not verified in full: picks follow the expected dispatch
       order and the weight share is gone (see R4-3). The 8-queue
       ``--vectors`` command at latency 400 still takes 5.2% longer on LA
       than on IN, and in the ``retx89-w4`` mix of ``make throughput``
       (weights 4 and 1 on these jobs) LA is 27.3% short of IN
   * - R3-8
     - Malformed jobs get prefetches. Every job accepted on ``job_*`` is
       reported on ``ahead_*``, and only a job without ``harq_en`` is
       skipped. A retransmission with ``ERR_ITER``, ``ERR_E``,
       ``ERR_CB_SEQ`` or ``ERR_ADDR`` has a valid geometry, passes step 2 and
       reads up to 10 pages (640 words) from card memory into pages that the
       next dispatched job needs, until it is retired.
     - low
     - A job with a status other than ``OK`` gets no entry, as in the LLR
       prefetch.
     - ``unit-harq_mgr`` retransmission with four written pages, reported on
       ``ahead_*`` with ``harq_en`` clear as ``gdr_core`` reports a job with
       ``ERR_ITER``, checking that no read is issued for it while the job
       behind it is read ahead
     - passes at 64, 1,024 and 8,192 pages. With ``harq_en`` left set on the
       report the same case read the four pages and failed. The clearing of
       ``harq_en`` in ``gdr_core`` is not exercised by this unit case
   * - R3-9
     - An error on a read ahead of dispatch is not reported. The entry is
       discarded and the job reads the card memory again at dispatch, so an
       error response on a HARQ access neither fails the job nor drops the
       process, against the interface's table of errors. The harness
       attributes a HARQ-master error to the only HARQ job in flight, and
       in LA ``axi_err_harq`` the injected read error can hit a read ahead of
       dispatch, after which the job completes ``OK``.
     - low
     - State in the interface's table of errors that an error on a read
       ahead of dispatch is retried at dispatch and not reported, and let
       the harness attribute HARQ-master errors by address to the job whose
       pages were read.
     - LA ``axi_err_harq`` with the error on a read ahead of dispatch and on
       a read at dispatch
     - documented in the interface's table of meeting requests; the harness
       still charges a HARQ-master error to the only HARQ job in flight
   * - R3-10
     - A small ``QUANTUM`` stalls dispatch. Rule 2 adds one round per
       cycle, so with ``QUANTUM`` = 16 a weight-1 queue that is the only
       ready queue needs 709 cycles after each 31-iteration BG1 job
       (estimate 11,346) before its next dispatch, and the engines can run
       empty. The register table sets no lower limit.
     - low
     - Give ``QUANTUM`` and ``FE_QUANTUM`` a minimum of 1,024 (smaller
       values act as 1,024), which bounds the rounds per decision at 12.
     - ``top-*-spec_registers`` (the clamp, written from the register
       table); ``unit-sched`` decision latency at the minimum quantum
     - fixed: the register block stores a write that leaves ``QUANTUM`` or
       ``FE_QUANTUM`` below 1,024 as 1,024, after merging the byte lanes,
       and an assertion requires both outputs to be at least 1,024.
       ``top-*-registers``, ``top-*-spec_registers`` (with the clamp case:
       writes below 1,024 and merged byte lanes read back as 1,024) and
       ``top-*-register_map`` pass on both builds
   * - R3-11
     - Two document defects. In the scheduling chapter the table of requests
       that meet ends without a blank line before the heading "HARQ
       prefetch", and the build warns that explicit markup ends without a
       blank line, which fails a build with warnings as errors. The fix of
       DR-10 says that the loaded job of the queue with the larger deficit
       starts at each swap, but the start choice takes sparse jobs first and
       then load order.
     - low
     - Add the blank line. Rewrite the DR-10 fix to match the start choice
       (or the start choice of R3-1).
     - documentation build with warnings as errors
     - fixed in the documents

Fourth review
-------------

A fourth review, written from the specification only, worked cases through
the HARQ free walk beside other work and the prefetch shares, and added R4-1
to R4-5. Figures it marks as coming from a cycle model were produced for the
review and the model is not kept in the project.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 26 18 12

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
     - status
   * - R4-1
     - An APPEND is refused while pages of its own queue are walked, where it
       was granted before, and the outcome depends on walk progress that the
       specification does not define. Queue 3 has a quota of 20 pages and
       process 0 holds two BG1 Zc 384 rate-1/3 blocks (cb_pages 10, count
       20). The transport-block end with ``crc_ok`` detaches the chain at
       cycle t and no job is in flight, so the walk starts. The first block
       of the next transport block (process 1, new data) is reserved at
       t + 5. At most 5 pages have reached the free list, so the count is at
       least 15, 15 + 10 > 20, and the response is NONE. Block 1 then finds
       k above S and is NONE too, so the whole transport block is not
       stored and its retransmission cannot combine. Before the change the
       walk ran first and the same reservation got APPEND at about t + 20.
       The same happens to a flushed queue whose quota equals its flushed
       pages: with 4,000 pages walked from cycle t, every APPEND of that
       queue reserved before about t + 4,000 is NONE, although its flush is
       done and it fetches again from t + 1. Whether an APPEND is
       granted depends on how many cycles the next-page table was free,
       which no port shows, so neither the unit test's check of every
       action nor the bit-exact reference model can compute it. The quota
       is never exceeded.
     - medium
     - Take the pages of an APPEND first from the pages of the same queue
       that wait to be walked (the queue's walk list of the R4-2 fix, or a
       parked chain of the queue whose jobs have completed), one page per
       cycle from the head as the walk does, and the rest from the free
       list and the counter. The queue count does not change for a moved page. The rule
       becomes "count minus the pages of the queue's parked chains with no
       job in flight, plus cb_pages, is at most the quota", which follows
       from completions and reservations alone and is stated in Quotas. The
       reservation latency grows by at most cb_pages cycles.
     - ``unit-harq_mgr`` directed case with the numbers above (APPEND
       expected for both blocks), and a new transport block of the flushed
       queue reserved 500 cycles after a 4,000-page flush (APPEND
       expected); the reference model applies the stated rule
     - fixed another way: no walk is left whose progress could decide. A
       chain with no job in flight is joined, and leaves its queue's count,
       in the operation that detaches it, and a parked chain in the
       completion of its last job. A new-data reservation decides its APPEND
       two cycles after its own join. The events are listed under Quotas in
       the HARQ chapter. ``unit-harq_mgr`` has the directed case above on
       queue 8 (APPEND for both blocks) and a flushed queue whose quota equals
       its flushed pages getting APPEND right after the flush; its model
       accepts either action only for a reservation presented before the
       completion of the last job on a parked chain of its queue has appeared
       on ``done_*`` (0, 1 and 3 reservations at 64, 1,024 and 8,192 pages)

   * - R4-2
     - The stall of R3-3 returns when the 17 slots are full, which one flush
       nearly does by itself. In the directed case of the unit test, queue
       15 holds a chain on each of its 16 processes and its flush detaches
       16 chains, one slot each. Let process 0 hold 1,000 pages (a
       transport block of 100 BG1 blocks of 10 pages, as in R3-3) and the
       walk start with it. A new-data reservation of queue 5 for a process
       whose chain has a job in flight takes slot 17. The next new-data
       reservation of queue 5 for a process that holds a chain finds no
       slot, and a transport-block end with ``crc_ok`` of another process
       presented in the same cycle finds none either. Both wait until the
       1,000-page chain has been walked, at least 1,000 cycles and more in
       cycles in which other operations read the table. After that one
       slot is free, one of the two takes it and the other waits for the
       next whole chain (another 200 pages). The scheduler keeps one
       decision in progress, so no queue dispatches during the wait, and
       the statement that a reservation has the same latency during a walk
       as without one is false for a detaching reservation that finds the
       slots full. The
       directed case of the unit test does not say that any of its queue-5
       reservations detaches a chain, so its 64-cycle bound does not cover
       this.
     - medium
     - A detached chain with no job in flight takes no slot. It is linked
       in front of its queue's walk list with one table write (its tail to
       the list's head), and a parked chain joins the list in the same way
       once its last job completes. The walk frees pages from the 16 lists
       in turn. Every chain of a queue flush qualifies, because the
       flush comes only with ``harq_idle_o`` high. Slots then hold only
       chains with jobs in flight, never more than 16, so one of the 17 is
       always free and no work waits for a slot. The rule "starts only
       while a slot is free" and the table row on a full slot set are
       removed.
     - ``unit-harq_mgr`` directed case above at 8,192 pages (one 1,000-page
       chain among the 16), with three new-data reservations of queue 5 on
       processes holding chains with jobs in flight and a
       transport-block end in the cycle of one of them; every
       reservation answered within 64 cycles; an assertion that no work
       waits for a slot
     - fixed: a detached chain with no job in flight takes no slot and is
       joined at once, and parked chains no longer merge, so every job is
       in the set of at most one slot and a detach that parks finds one of
       the 16 slots free. A slot is released in the cycle after the
       completion of its last job is queued, whatever the chain's length.
       ``unit-harq_mgr`` floods 16 processes of 400-page chains (8,192
       pages), flushes, and sends two rounds of new data that join six
       chains and park six; every reservation is answered within 9 cycles
       (408 before), and in every cycle the slots in use must not exceed the
       model's chains with a completion still to appear

   * - R4-3
     - The per-queue share does not give the dominant queue the pages that
       the sizing table requires, and its one-job exemption holds pages
       far ahead of need. Weights 255 and 1, both queues posting BG1 Zc
       384 rate-1/3 rv2 retransmissions (10 written pages, 792 cycles per
       job, reads 1,040 cycles ahead, 24 pages for one queue in the sizing
       table). Queue 1's share is 24 / 256 = 0.09 pages, but holding none
       it takes a whole job of 10 pages and keeps them until that job is
       dispatched, about 255 queue-0 jobs later. Queue 0 is left 14 pages.
       Its job n + 1 gets 10 free pages only after 6 pages of job n have
       been sent (start of n plus 384), so by the sizing model its data is
       complete 1,424 cycles after job n starts instead of 792. Queue 0's
       own share, 23.9 pages, is also below 24. How much this costs depends
       on how far reservations run ahead of the front end, which the
       specification does not give: the model below gives 0.80 to 0.83 of
       IN with one job of lead and 1.00 with two. The sizing paragraph says
       two busy queues of equal weight each keep three jobs of the first
       row ahead, but a 12-page share holds the job being sent and two
       more. A cycle model written for this review and not kept (all queues backlogged,
       equal jobs, the front end paced at 297 or 792 cycles per job,
       reservation one or two jobs ahead of the front end, L = 400, one
       word per cycle from the back end, picks and put-back as specified)
       gives LA at 0.65 (one ahead) and 0.86 (two ahead) of IN for the
       customer's weights 4,1,1,1,1,1,1,1 with 4-page rv0
       retransmissions, 0.78 and 0.99 with 10-page ones, and 0.81 (one
       ahead) for 16 weight-1 queues with 10-page jobs. Removing the share
       rule changes none of these by more than 0.01. With picks taken in
       dispatch order the 8-queue mix reaches 0.88 and 0.96 (4 pages), and
       there the share rule lowers the 10-page case from 0.96 to 0.89 (one
       ahead). The losses come from round-robin picks and from the put-back
       rotation, which gives freed pages to whichever waiting entry has its
       turn rather than to the job dispatched next.
     - high
     - Pick jobs in the order the deficit rules will dispatch them, from
       the busy queue with the largest De less the estimates of its
       picked jobs (the first proposal of R3-7), give freed pages to the
       waiting entry earliest in that order that fits, and drop the weight
       share and its exemption. Keep ``AHEAD_PER_QUEUE`` and state in the
       sizing section the lookahead that 24 pages give in dispatch order.
       In the model this gives 0.90 and 0.97 for the 4-page mix and 0.96
       and 1.00 for the 10-page mix, so the 4-page mix at one job of lead
       still misses and needs its own measurement.
     - ``make throughput`` at latency 400 with the customer's weights
       4,1,1,1,1,1,1,1 (the ``--vectors`` command) and with weights 255
       and 1, each with 4-page and 10-page retransmissions, LA within 5%
       of IN; ``unit-harq_mgr`` weights 255 and 1 checking that the
       weight-1 job is read no earlier than its predicted dispatch allows
     - open, fix built and target still missed: a job is picked from the
       queue with the largest De less the estimates of its picked jobs still
       in the scheduler, ties round robin, and an entry that must wait is set
       aside so that staging restarts from the entry earliest in pick order
       whenever buffer pages are freed. The weight share and its exemption
       are removed and ``AHEAD_PER_QUEUE`` is kept. ``unit-harq_mgr`` sets
       deficits of 8,000, -500 and -2,800 on three queues and requires the
       4, 3 and 1 entries of the rule (14 pages, 17 with round-robin picks),
       and passes at 64, 1,024 and 8,192 pages. The unit case is written on
       deficits rather than weights, because the pick reads the scheduler's
       deficits and never the weights. ``make throughput`` runs the four
       backlogged covering mixes and gives LA shortfalls of 2.8%
       (``retx13-w4``, 10 pages), 0.6% (``retx13-w255``, 10 pages), 27.3%
       (``retx89-w4``, 4 pages) and 0.0% (``retx89-w255``, 4 pages), so one
       of the four misses the target, and every retransmission combined. The
       customer's ``--vectors`` command at latency 400 takes 29,381 cycles on
       LA against 27,939 on IN (5.2% longer). That file posts each rv2 only
       after its rv0 has completed, so it follows the latency of single jobs
       and not the pick order

   * - R4-4
     - An entry waiting in step 1 stops the lookahead of every queue. The
       unit test itself posts rv3 of a block before rv2 of it has
       completed. Queue 4 (weight 1, in debt) has rv2 of block k reserved
       at cycle t with two 792-cycle jobs ahead of it in the front end.
       rv3 of block k is picked at t + 10 and waits in step 1 until rv2's
       write-back is acknowledged, about 3 x 792 + 400 = 2,800 cycles
       later, unless rv3 is reserved first, which a queue in debt may not
       be. Every entry picked after it, of every queue, is held for that
       time, so no read ahead starts, and with 297-cycle jobs about nine
       jobs of other queues are dispatched without buffered data.
     - low
     - Treat an entry waiting in step 1 like one short of pages in step 3:
       put it back behind the entries picked after it and retry it in its
       next turn. Its lookup has not yet been made, so nothing is kept.
     - ``unit-harq_mgr`` directed case with rv3 posted while rv2 is in
       flight and another queue's retransmissions posted behind it,
       counting ``ahead_hit_o`` for the other queue
     - fixed: an entry that waits in step 1 goes behind the entries picked
       after it and starts step 1 again in its next turn. ``unit-harq_mgr``
       withholds the write-back of rv2 of a block of queue 4, posts rv3 of it
       and four 4-page retransmissions of queue 12 behind it, and requires 12
       buffer pages while rv3 waits and three of queue 12's jobs served from
       the buffer. It passes at 64, 1,024 and 8,192 pages (3 of 4 jobs
       served). Before the change the same case at 64 pages saw no page read
       ahead and no job served from the buffer

   * - R4-5
     - Three meetings on one resource have no stated outcome, and the
       natural reading of each loses pages or quota. (a) The walk starts on
       process P's parked chain C1 in cycle t, and in the same cycle a
       new-data reservation of P detaches C2 and sees C1 as not yet walked.
       It links C2 in front of C1 after the walk page was loaded from C1,
       so C2's pages never reach the free list and its queue count never
       returns to zero. (b) A reservation reads queue 3's count (20) at t
       and writes 30 at t + 2 for an APPEND of 10 pages, while the walk
       moves a page of queue 3 to the free list at t + 1. The decrement is
       lost and the quota is one page smaller for ever. The quota-limit
       assertion cannot catch a count that is too high. (c) Two detaching
       operations in progress together (a transport-block end and a failed
       completion) both see the one free slot.
     - low
     - Add three rows to Where requests meet. The walk does not start on
       a slot in a cycle in which a detach of the same process is in
       progress, and the detach links or takes a new slot from the slot
       state of that cycle. A queue count takes the sum of every change of
       a cycle. A free slot is claimed when a detaching operation starts.
       Add an assertion that each queue count equals the pages of the
       queue in chains and parked chains.
     - ``unit-harq_mgr`` checking every queue count at zero after each
       final flush, a directed case with a new-data detach in the cycle
       the walk starts on the same process, and the count assertion on in
       every run
     - fixed in the test, the RTL already gives each meeting one outcome: a
       walk does not start in a detach cycle, a queue count takes a charge
       and a walked page of one cycle together, and the process engine
       serves one detaching operation at a time. The three rows are in
       Where requests meet. ``unit-harq_mgr`` has a directed case for each,
       which repeats until the meeting is seen in the design, checks every
       queue count, the free pages and chain membership against the test's
       model after each walk, and checks every count at zero after each
       final flush. It passes at 64, 1,024 and 8,192 pages (the last-slot case
       at 1,024 and 8,192 only). The count is compared after the walks by the
       testbench, not by an RTL assertion in every cycle. Since the walk was
       removed (R4-2), none of the three meetings can occur, and their
       directed cases and table rows were replaced by those of the join

Fifth review
------------

A fifth review, written from the specification only, worked cases through
the join of whole chains to the free list and added R5-1 to R5-4.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 26 18 12

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
     - status
   * - R5-1
     - A new-data reservation both joins and allocates, which the statement
       that joins are made only in operations that allocate nothing
       forbids. With the 64-page pool used up, the free list empty and a
       20-page chain of queue 3 (quota 20) with no job in flight, new data
       on that process gets APPEND by the Quotas rule and NONE by the other
       statement, so a whole transport block may go unstored. If the
       allocation read the list entry in the cycle the join wrote it, the
       read would return the old link.
     - ambiguity
     - State which operations join, that only the reservation also
       allocates, and that its first read of the free list comes at least
       one cycle after the join's write
     - ``unit-harq_mgr`` at 64 pages with the pool used up, the list empty
       and then holding one page, APPEND expected for both blocks
     - fixed in the HARQ chapter; the RTL joins two cycles after the
       reservation is taken, decides two cycles after the join and takes
       its first page three cycles after the join. The unit case is written
   * - R5-2
     - The operation order serves a pending transport-block end before a
       pending reservation, while Where requests meet said that an end and a
       reservation of one process are served in arrival order. A
       retransmission of block 0 waiting behind a completion and a later
       end with ``crc_ok`` get COMBINE or APPEND depending on the reading.
     - ambiguity
     - Keep the priority order and state it in the row
     - ``unit-harq_mgr`` random traffic, whose model follows the order in
       which the end and the response appear at the ports, and a directed
       case in which the end with ``crc_ok`` arrives while a retransmission
       of block 0 of its process waits behind six completions
     - fixed in the HARQ chapter. The directed case passes at 64, 1,024 and
       8,192 pages. The end is served first and the retransmission gets
       APPEND, 88 cycles after the acknowledgements are released. A copy of
       the case that expected COMBINE, the outcome of arrival order, failed
   * - R5-3
     - A read error ahead of dispatch had two outcomes. The HARQ chapter
       keeps the entry, so its job fails and its process is dropped, and
       the interface chapter discarded an entry not yet bound, so the job
       read the card memory again and completed ``OK``.
     - ambiguity
     - Choose one outcome
     - ``unit-harq_mgr`` error on the first burst of page 1 of a 4-page entry,
       returned before its job is reserved
     - fixed in the interface chapter to the HARQ chapter's outcome. The case
       passes at 64, 1,024 and 8,192 pages. The entry is bound and serves the
       job from the buffer with the failed words as zero, the job completes
       with ``error`` = 1 and ``stored`` = 0 and writes nothing, its pages are
       not read again and its process is dropped. A copy of the case that
       expected the other outcome (``OK`` after a second read) failed
   * - R5-4
     - The stated wait of another queue's reservation behind a flush (2
       cycles for each process) is one cycle short of the operation table
       (2 for each process that holds a chain, then 1), leaves out pending
       completions and flag lookups, and the directed case's 8-cycle bound
       holds only for a reservation presented after the flush is served.
       (The join was later registered for timing, which makes these 3
       cycles per process and 9 cycles.)
     - ambiguity
     - State the wait per process that holds a chain, plus 1, plus the
       completions and lookups pending, and present the first reservation
       after the flush
     - ``unit-harq_mgr`` flood case, first reservation 49 cycles after the
       flush pulse
     - fixed in both chapters and in the test


Sixth review
------------

A sixth review, written from the requirements and the specification only,
worked the held-round deficit rules of the scheduler through seven cases
(short against long decodes, a queue alternating early termination and the
iteration cap, 16 backlogged queues with weights 1 to 255, the flood, a
capped decode on one engine, a queue going idle with credit, a flush with
loaded banks) and added R6-1 to R6-8. It found no fault in the first three
cases as written.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 26 18 12

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
     - status
   * - R6-1
     - Queue X has a slot limit of 1 and holds credit while it waits for
       its slot, so no round is added and weight-1 queue Y runs on
       dispatches in debt alone. Y falls 0.54 to 1.16 cycles into debt per
       cycle and, once X's limit is raised, gets no engine cycles for 0.27
       to 0.58 s. With a slot limit of 0 the hold is permanent.
     - target miss, unbounded wait
     - De and Df have a lower limit of -(Ce + 32,768) and -(Cf + 32,768),
       and a queue with a slot limit of 0 is never ready and never holds
       rounds back. A queue waiting at its own slot limit still holds
       rounds back, because otherwise rounds credit the long queue for time
       that never passed.
     - ``unit-sched`` (idle credit, capped decode), ``top-*-sched_short_long``
     - open: ``top-in-sched_short_long`` gives the short queue 10.3%. It
       holds rounds at its slot limit of four, an engine is left short of
       work and the long queue takes it in debt at the lower limit, where
       its cycles are not charged. The option of not holding rounds at a
       queue's own slot limit was not measured
   * - R6-2
     - A queue alone with a large debt gets one round per four cycles while
       both engines are idle, up to 8.4 million cycles from a saturated
       debt.
     - hang
     - Through the lower limit of R6-1 a decision needs at most
       (Ce + 32,768) / Ce rounds, 33 rounds (132 cycles) at weight 1 and a
       quantum of 1,024.
     - ``unit-sched`` (idle credit)
     - passes
   * - R6-3
     - A weight-1 queue with credit that waits for its engine holds rounds
       back from a second weight-1 queue's sparse job, which ends 3,097
       cycles over its latency alone against the 2,928 of the flood
       target.
     - target miss
     - A ready queue in debt whose job would be marked sparse may also
       dispatch, while one round would make it entitled.
     - ``unit-sched`` (flood), ``top-*-fair``
     - ``unit-sched`` passes; the flood latency target is still missed
       (``top-*-fair``)
   * - R6-4
     - "Short of work" read either as a bank state or as a recent
       reservation, both of which fire about 11,000 cycles before an
       engine reaches its next swap empty.
     - ambiguity
     - Defined on the bank state of the engine the job would go to: no bank
       reserved or loaded in the eight cycles before the decision, and the
       job's start time there no later than its load time.
     - ``unit-sched`` (capped decode)
     - passes; ``top-*-sched_scale_swing`` finds engines empty for longer
       than a load after early terminations, because the remaining estimate
       is still above the load time
   * - R6-5
     - A round or a charge in the cycle of a correction gives two results
       when the upper limit applies (32,143 against 31,411).
     - ambiguity
     - Every change of a cycle is summed and the limits are applied once to
       the sum. A charge never meets a round.
     - ``unit-sched`` (every change of ``deficit_o`` is explained)
     - passes
   * - R6-6
     - The cycle in which an idle queue's positive balance is set to zero is
       not fixed against its last correction or a new job, leaving a debt of
       -10,992 or -7,992.
     - ambiguity
     - A queue is active while it stores a job, holds a bank or has a
       correction pending. Activity is judged one cycle late and the zeroing
       applies after the changes of the cycle.
     - ``unit-sched`` (idle credit, flush with loaded banks)
     - passes
   * - R6-7
     - Entitlement may be read from deficits older than a correction that
       has just put the queue in debt.
     - ambiguity
     - Entitlement is taken from the deficits of the decision's cycle and
       the order from keys two cycles old. A correction does not hold the
       choice.
     - ``unit-sched``
     - passes
   * - R6-8
     - The coverage exclusion of the deficits' saturation arms rests on
       premises the new rules remove, because both limits are now reached.
     - verification gap
     - The 32-bit saturation is replaced by the limits, which are ordinary
       branches that ``unit-sched`` reaches.
     - ``make coverage``
     - not run since the change
