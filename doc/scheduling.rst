Scheduling and admission
========================

The scheduler (``gdr_sched``) stores the parsed jobs of every queue, decides
which queue dispatches next, reserves a posterior bank, an output slot and the
HARQ decision for the chosen job, and starts loaded banks on the engines. It
also retires every job that will not be decoded. In the look-aside build it
issues the LLR prefetch requests.

Queue order
-----------

Parsed jobs arrive on ``job_*`` in ring order for each queue, with any
interleaving across queues. ``job_ready_o`` is high from the first cycle after
reset release. A queue stores at most 32 jobs, one per ring slot.

Each queue presents exactly one job, its head: the oldest job that is neither
retired nor dispatched. A later job of the same queue waits even when its LLRs
are complete. Every dispatch and every retirement of a queue therefore takes
its jobs in submission order, and the output packer receives their records in
that order.

The head is judged by the first row of the table below that applies. In the
look-aside build the head is judged only once its prefetch request has been
accepted by the pool or skipped.

.. list-table::
   :header-rows: 1

   * - condition at the head
     - outcome
   * - the queue is flushing (``flush_active_i``)
     - retired with ``FLUSHED``
   * - job status other than ``OK``
     - retired with that status
   * - LLRs complete with the error flag
     - retired with ``ERR_POOL`` (inline) or ``ERR_LLR_BUS`` (look-aside)
   * - LLRs complete with a count other than E
     - retired with ``ERR_LLR_COUNT``
   * - LLRs complete with a count of E
     - eligible for dispatch
   * - LLRs not complete
     - waits

An LLR completion (``llr_done_*``) may arrive at any time, also before its job
is parsed. It is kept per job identity until the job is dispatched or retired.
A completion that arrives in the same cycle as ``pool_free_valid_o`` for the
same job identity belongs to the released chain and is ignored.

Retirement
----------

A retired job is registered with the output packer on ``register_*``. The
record carries the job with its status replaced by the retirement status, and
engine, bank, output slot, HARQ action (``HARQ_NONE``) and stored columns set
to zero. No record goes to the front end. ``pool_free_valid_o`` is pulsed for
the job identity one cycle after the decision, so the pool releases whatever
part of the chain exists. Retired jobs are not charged to any deficit.

Admission
---------

A dispatch needs three reservations, made together.

Bank
   Each engine has three posterior banks. A bank is free when it is not
   reserved, loaded, decoding or being read out. A queue may hold at most one
   spare bank (reserved or loaded, not yet started) on each engine. The job
   takes the lowest free bank of the chosen engine.

Output slot
   One of 32 slots, returned on ``slot_free_*``. A queue takes a slot only
   while it holds fewer than its ``slot_limit`` and while the free slots
   outnumber the other enabled queues that hold none, so every such queue
   can still get one. The job takes the lowest free slot.

HARQ decision
   ``harq_req_*`` carries the job identity, process, code-block index,
   new-data indicator, HARQ enable, BG, Zc, Ncb and pages per code block. The
   response on ``harq_rsp_*`` never waits for resources. With ``geom_error``
   the job is retired with ``ERR_HARQ_GEOM``, its bank and slot are returned
   and its pool chain is released. Otherwise the response gives the action
   and stored columns for the dispatch record.

The engine is chosen among the engines where the queue may take a free bank.
When both qualify, the one with less queued work is taken, counted as the sum
of the estimates of its reserved, loaded and decoding banks (engine 0 on a
tie).

After the HARQ response the same ``gdr_dispatch_t`` is presented on
``dispatch_*`` to the front end and on ``register_*`` to the output packer.
The two handshakes are independent, and the next decision starts only after
both have completed, so both streams carry the jobs in dispatch order. One
decision is in progress at a time. A retirement occupies the decision logic
for at least five cycles and a dispatch for at least seven cycles plus the HARQ
response latency, which is far below the time the front end spends on a job.

Deficit round robin
-------------------

Every queue has two signed deficits, one in engine cycles (De) and one in
front-end cycles (Df). Both are 32-bit and saturate at -2\ :sup:`31` and
2\ :sup:`31` - 1, and both are zero after reset. The credit of one round is
Ce = w x ``quantum_i`` and Cf = w x ``fe_quantum_i``, where w is the queue's
weight and a weight of zero counts as one.

.. list-table::
   :header-rows: 1

   * - term
     - meaning
   * - eligible
     - the head is eligible for dispatch (see `Queue order`_)
   * - ready
     - eligible, and a bank and an output slot can be reserved for the queue
   * - entitled
     - De >= 0 and Df >= 0
   * - waiting
     - the queue stores at least one parsed job

The rules are applied at every decision:

#. When at least one ready queue is entitled, the first such queue after the
   queue served last is dispatched, counting upward and wrapping from 15 to 0.
#. When queues are ready but none is entitled, a round is added. Every
   eligible queue, ready or not, sets De to min(De, 0) + Ce and Df to
   min(Df, 0) + Cf, so a debt is reduced by one credit and a positive balance
   is replaced by exactly one credit. One round is added per cycle until a
   ready queue is entitled.
#. A dispatch charges the job's ``estimate`` to De and its ``fe_estimate`` to
   Df.
#. When the engine reports the job done, De is corrected by the job's
   estimate minus ``done_i.cycles``, so the queue pays the cycles it actually
   used. Loading and readout are not charged. Corrections of both engines in
   one cycle are applied in consecutive cycles, engine 0 first, and each
   reaches the deficit one cycle after it is presented.
#. A queue that is not waiting has a positive De or Df set to zero. A debt is
   kept.

A queue that floods the shared front end with long jobs that decode quickly
is held back by Df even while its De allows dispatch.

Start choice
------------

When an engine signals ``start_ready_i`` and has loaded banks, the scheduler
chooses the loaded bank whose queue has the largest De, and on a tie the bank
that was loaded first. The choice is made in the cycle ``start_ready_i`` is
seen, is presented on ``start_*`` from the next cycle with the
``gdr_eng_job_t`` received on ``loaded_*``, and is held until accepted. A bank
loaded in the cycle of the choice is not considered. When the engine reports
``done_*`` the bank is in readout until ``bank_free_*``.

Look-aside prefetch
-------------------

In the look-aside build every parsed job of a queue is considered for
prefetch in ring order. A job with a status other than ``OK``, or of a
flushing queue, is skipped. For the others a request is issued on
``fetch_req_*`` with the LLR address, the job's beats, E as the LLR count and
the job identity as the tag. A queue's request is issued only while the pages
of its prefetched jobs plus the job's own pages, ceil(beats / 64), stay within
its ``pool_share``. Those pages are counted until the job is loaded into its
bank or released. Queues are served round robin, one request at a time, so a
queue at its share never holds back another queue. The inline build issues no
requests.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - ``llr_done`` and ``pool_free`` for one job identity in one cycle
     - the completion is ignored
   * - ``llr_done`` before the job is parsed
     - kept and used when the job becomes the head
   * - several queues ready at one decision
     - round robin after the queue served last
   * - ``done`` on both engines in one cycle
     - both banks enter readout, and the charge corrections are applied
       engine 0 first, one per cycle
   * - ``slot_free`` and a slot reservation in one cycle
     - both take effect; the returned slot counts from the next decision
   * - ``loaded`` in the cycle a start is chosen
     - the new bank waits for the next choice
   * - ``flush_active`` rises while a dispatch waits for its HARQ response
     - the dispatch completes and the job runs to the end
   * - a charge, a correction and a round for one queue in one cycle
     - a charge never coincides with a round; a correction is added to either

HARQ prefetch
-------------

The HARQ manager reads the stored soft bits of a queue's next jobs before
they are dispatched (:doc:`harq`, Prefetch ahead of dispatch). It learns of
the jobs from the accepted transfers on ``job_*`` and of their departure from
the transfers on ``register_*``, both taken in ``gdr_core``. The scheduler's
decisions do not depend on the prefetch, and a job whose prefetch is not
complete is dispatched as before. Its front-end load then waits for the card
memory as it does without a prefetch.
