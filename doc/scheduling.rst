Scheduling and admission
========================

The scheduler (``gdr_sched``) stores the parsed jobs of every queue, decides
which queue dispatches next, reserves a posterior bank, an output slot and the
HARQ decision for the chosen job, and starts loaded banks on the engines. It
also retires every job that will not be decoded. In the look-aside build it
issues the LLR prefetch requests.

.. list-table:: Sub-units
   :header-rows: 1

   * - unit
     - contents
   * - ``gdr_sched``
     - job and LLR-completion stores, queue heads, retirement, decision
       sequencing
   * - ``gdr_sched_dwrr``
     - deficit round robin, built from the two modules below
   * - ``gdr_sched_dwrr_queue``
     - the credits, limits and two deficits of one queue, with its charges,
       corrections and rounds (one instance per queue)
   * - ``gdr_sched_dwrr_pick``
     - ratio order, rounds, and the round-robin choice among entitled queues
   * - ``gdr_sched_admit``
     - bank and output-slot reservation, engine choice, sparse marks and the
       start choice
   * - ``gdr_sched_fetch``
     - LLR prefetch requests and their pool-share accounting (LA)

Queue order
-----------

Parsed jobs arrive on ``job_*`` in ring order for each queue, with any
interleaving across queues. ``job_ready_o`` is high from the second cycle after
reset release. A queue stores at most 32 jobs, one per ring slot.

A flush breaks the ring order once. The descriptors it drops are never parsed,
so the first job of the queue accepted after ``flush_active_i`` was high may
sit several ring slots past the previous job. The queue stores no job at that
point, because a flush ends only after every fetched job of the queue has
completed. The scheduler therefore restarts the queue head at the slot of that
job, and in the look-aside build the order of the LLR prefetch requests as
well. Every other job must arrive in the slot that follows the previous job of
its queue. ``unit-sched`` checks the restart with a flushed queue whose next
jobs arrive two slots further on.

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
   can still get one. The job takes the lowest free slot. A queue whose
   ``slot_limit`` is zero takes no slot, and its jobs wait.

HARQ decision
   ``harq_req_*`` carries the job identity, process, code-block index,
   new-data indicator, HARQ enable, BG, Zc, Ncb and pages per code block. The
   response on ``harq_rsp_*`` never waits for resources. With ``geom_error``
   the job is retired with ``ERR_HARQ_GEOM``, its bank and slot are returned
   and its pool chain is released. Otherwise the response gives the action
   and stored columns for the dispatch record.

The engine is chosen among the engines where the queue may take a free bank.
When both qualify, the job goes to the engine where it would start first
under the start choice (see `Start choice`_). Every time below is counted in
scaled estimates (see `Estimate scale`_). For each engine the scheduler keeps
the remaining estimate of the running decode. It is loaded with the job's
scaled estimate when the decode starts and falls by one per cycle. A decode
that is still running when it reaches zero is taken to run to its full
``estimate``, so the remaining estimate continues from the full estimate less
the cycles already spent, down to zero. It is cleared when the engine reports
the job done. The base time of an engine is that remaining estimate plus the
scaled estimates of its reserved and loaded banks that would start ahead of
the job: the sparse ones for a sparse job, all of them for any other job.

The job can start only once it is loaded. Its load time is the sum of the
``fe_estimate`` of all reserved banks (the loads ahead of it in the front end)
plus its own ``fe_estimate``. A sparse job whose base time on an engine is
below its load time misses that swap, so a job of another queue loaded there
starts first, and its start time on that engine is the base time for any
other job. Otherwise the start time is the base time. A start time below the
load time counts as the load time. The engine with the smaller start time is
taken, and engine 0 on a tie.

When only one engine has a bank the queue may take, the job is placed there
only if its start time on that engine is no later than on the other engine.
Otherwise the queue is not ready and its job waits for a bank on the other
engine.

The start times are formed in registers and reach the admission decision
four cycles after the bank states they are computed from. A queue whose head
has changed is therefore not ready until its head has been present for three
cycles, so its own ``fe_estimate`` has reached the decision.

Admission is judged one cycle ahead of the decision. A change of a queue's
``slot_limit`` withholds the admission of that queue for one cycle, and a
change of any ``enable`` withholds the admission of every queue, so every
reservation meets the slot limits and enables of its own cycle.
``unit-sched-slot_limit_change`` cuts and raises the slot limits of four
queues and toggles the enables of the others at random times, often in
consecutive cycles, and checks every reservation against the slot limit and
the reserve of its decision cycle.

After the HARQ response the same ``gdr_dispatch_t`` is presented on
``dispatch_*`` to the front end and on ``register_*`` to the output packer.
The two handshakes are independent, and the next decision starts only after
both have completed, so both streams carry the jobs in dispatch order. One
decision is in progress at a time. A retirement occupies the decision logic
for at least five cycles and a dispatch for at least eight cycles plus the
HARQ response latency, which is far below the time the front end spends on a
job.

Estimate scale
--------------

Every queue keeps a scale s from 0 to 7, zero after reset. When the engine
reports a decode of the queue done, s is set to the bit position of the
highest one in the job's ``estimate`` less that of ``done_i.cycles``, limited
to the range 0 to 7. The job's scaled estimate is ``estimate`` shifted right
by the queue's s. It is taken when the job is dispatched, and it is both the
charge to De and the estimate of the bank for the start times. A decision
taken four or more cycles after the done uses the new scale. When both
engines report a decode of one queue in the same cycle, the scale of engine 1
is kept.

The scale follows early termination without a divider. Within a queue whose
blocks are alike, the scaled estimate is within a factor of two of the
decode. The full ``estimate`` is still kept for each bank, so a decode that
outlasts its scaled estimate is seen as long.

Deficit round robin
-------------------

Every queue has two signed deficits, one in engine cycles (De) and one in
front-end cycles (Df). Both are 32-bit and zero after reset. The credit of one
round is Ce = w x ``quantum_i`` and Cf = w x ``fe_quantum_i``, where w is the
queue's weight and a weight of zero counts as one. De is kept within
-(Ce + 32,768) and Ce + 32,768, and Df within -(Cf + 32,768) and
Cf + 32,768. The margin of 32,768 cycles holds the charge corrections of two
decodes at the largest estimate (11,346 cycles for BG1 at 31 iterations),
one on each engine.

.. list-table::
   :header-rows: 1

   * - term
     - meaning
   * - eligible
     - the head is eligible for dispatch (see `Queue order`_)
   * - ready
     - eligible, and a bank and an output slot can be reserved for the queue
       (see `Admission`_)
   * - entitled
     - De >= 0 and Df >= 0, judged from the deficits in the cycle of the
       decision; such a queue holds credit
   * - near
     - De >= -Ce and Df >= -Cf, judged from the deficits one cycle before the
       decision, so that one round would make the queue entitled
   * - holding
     - eligible and entitled, with a ``slot_limit`` above zero; a holding
       queue that is not ready waits for a bank, an output slot, its engine
       or the three cycles after its head changed
   * - active
     - the queue stores at least one parsed job, a bank of either engine is
       reserved, loaded or decoding for it, or a correction of its De has not
       yet been applied; a job is no longer stored from the cycle after it is
       chosen for dispatch or retirement
   * - short of work
     - said of the engine on which a job would be placed (see `Admission`_):
       none of its three banks was reserved or loaded in any of the eight
       cycles before the decision, and the job's start time there is no
       later than its load time

At every decision the first of these rules that applies is taken:

#. When at least one ready queue is entitled, the one with the largest
   De / Ce is dispatched. Queues with equal ratios are taken in order after
   the queue served last, counting upward and wrapping from 15 to 0.
#. When at least one queue is ready and no queue is holding, a round is
   added. Every queue, active or not, adds Ce to De and Cf to Df, within the
   limits above.
#. When a queue is holding, a ready queue whose job would be placed on an
   engine that is short of work, or whose job would be marked sparse (see
   `Sparse jobs`_) while the queue is near, is dispatched although it is not entitled. Among
   several such queues the order of rule 1 is used.
#. Otherwise nothing is dispatched and no round is added.

A queue with credit that waits for a bank, an output slot or its engine
therefore holds rounds back, and the other queues dispatch only by rule 3
until it is served or spends its credit. A queue whose ``slot_limit`` is zero
is never ready and never holds rounds back.

The deficits change as follows:

* A dispatch charges the job's scaled estimate (see `Estimate scale`_) to De
  and its ``fe_estimate`` to Df, whichever rule dispatched it. The charge
  reaches the deficits one cycle after the HARQ response, ahead of the next
  decision.
* When the engine reports the job done, De is corrected by the charged
  estimate minus ``done_i.cycles``, so the queue pays the cycles it actually
  used. The charged estimate is the scaled estimate of the dispatch, kept
  with the bank, also when the lower limit took less than that from De and
  when the queue's scale has changed since. Loading and readout are not
  charged. Corrections are applied one per cycle, engine 0 first, and each
  reaches the deficit one cycle after it is presented.
* A charge and a correction, or a round and a correction, that reach a
  deficit in one cycle are summed, and the limits are applied once to the
  result. A charge never reaches a deficit together with a round. A result above the upper limit
  is set to it, and a result below the lower limit is set to that. Debt below
  the lower limit is forgiven.
* A queue that was not active in the cycle before has a positive De or Df set
  to zero, after the changes of the cycle. A debt is kept and is repaid by the
  rounds that pass while the queue is idle. Because activity is judged one
  cycle late, the last correction of a queue reaches De before its balance is
  set to zero.

A change of weight or quantum reaches the credits and limits within three
cycles, and a deficit outside the new limits is brought within them. From the
fifth cycle after the new value is presented, both deficits lie within the new
limits, also when a charge, a correction or a round reaches them in the cycle
after the limits move, because every update compares with limits of the same
age. ``unit-sched-limit_change`` cuts both quanta from 1,016,809 to 963,638
and then to 316,068, each time three cycles before the HARQ response of a job
whose queue holds De above the new upper limit by more than the charge, and
checks both deficits against the limits in every cycle.

The engine deficits De of all queues are also given on ``deficit_o``. The HARQ
prefetch of the LA build uses them to read ahead in the order in which the
queues will be dispatched (see the HARQ chapter). The front-end deficits Df
are given on ``fe_deficit_o`` in the same form. They have no reader in
``gdr_core`` and are shown for the unit testbench.

The ratio in rules 1 and 3 is compared as a difference of base-2 logarithms,
because Ce / Cf differ between queues only by the weight. The logarithm of De
and of w is the position of the highest one followed by the next four bits as
the fraction, and a negative De counts as zero. Two ratios within about 6% of
each other can therefore be taken in either order. The keys and their order
are registered, so the order reflects a deficit two cycles after it changes,
while entitlement is taken from the deficits themselves. No queue is chosen in
the three cycles after a charge reaches the deficits or a round is decided, so
every choice sees the latest charge and all rounds. A correction does not
hold the choice. One round is added every fourth cycle while rule 2 applies.

Shares
~~~~~~

Every round gives each queue the credit of its weight, and a queue spends
credit only on the engine cycles its decodes used. A round is never added
while a queue with credit is only waiting to be dispatched, and its positive
balance is kept while it waits, so rounds follow the service of the queues
with credit rather than the clock. Backlogged queues of equal weight therefore
get equal engine cycles over any long window, whatever their decode lengths,
and unequal weights get cycles in proportion. In a window the engine cycles of
a queue differ from its corrected charges by the jobs it has in banks at the
window's ends (at most two decoding and two loaded or reserved).

Rule 3 keeps the engines busy while rounds are held back and lets a job of a
queue within its share start at the next swap. A queue that dispatches by it
goes further into debt and repays the cycles through later rounds, while the
queues with credit are served. Its debt is at most Ce + 32,768, so the cycles
it takes this way delay its later service by at most that much, and a sparse
job is dispatched by rule 3 only while one round would have made its queue
entitled. A holding queue that waits for a bank holds a spare on every engine
with a free bank, so no engine is short of work while it waits. An engine is
short of work only while the holding queues wait for an output slot or for
the other engine. The eight cycles in the definition of short of work exceed
the four cycles that the admission of a queue takes to follow a bank change,
so a queue with credit whose spare bank has just started is admitted again
before another queue can take its engine by rule 3.

Serving the largest ratio first lets a heavy queue take several jobs in a row
where a round robin would give every entitled queue one job per visit. With
bank and spare limits that hold the heavy queue back, the round robin moved
the shares toward equal.

A queue that is idle pays off its debt at the pace of the rounds, and keeps
no credit. A queue that offers no more than its share usually finds its debt
repaid when its next job arrives, while a queue that offers more stays in
debt. A queue that floods the shared front end with long jobs that decode
quickly is held back by Df even while its De allows dispatch.

A decision that adds rounds waits four cycles per round. A queue dispatched
by rule 1 is in debt by at most its largest estimate (11,346 cycles) and needs
at most 11,346 / Ce rounds, while a queue at the lower limit needs
(Ce + 32,768) / Ce. The register block stores a ``QUANTUM`` or
``FE_QUANTUM`` write below 1,024 as 1,024 (:doc:`interface`, Registers), so
``quantum_i`` and ``fe_quantum_i`` are at least 1,024 in both builds. A
decision then takes at most 12 rounds (48 cycles) after a rule 1 dispatch and
at most 33 rounds (132 cycles) at the lower limit. The scheduler itself uses
its inputs as given, and its unit tests may drive smaller values. The minimum
is kept low because a credit of 1,024 times a weight of 255 is already about
90 maximum decodes, and shares measured over short windows then follow the
weights only coarsely.

Sparse jobs
~~~~~~~~~~~

A job is marked sparse at dispatch in two cases. The first is that its queue
has no other job that waits to start: no other job is stored for the queue,
and no bank of either engine is reserved or loaded for it. The second covers
transport blocks of several code blocks, which are parsed together. When the
first code block of a transport block (``cb_index`` of zero) is parsed, the
transport block is sparse if its queue holds no job that waits to start, and
every job of the queue dispatched until its next first block is parsed
belongs to it and is sparse. A first block parsed while the queue holds such
a job clears the mark, also for the stored jobs of the earlier transport
block. A job of the queue that is decoding does not count in either case,
because it no longer competes for a start.

The mark is kept with the bank until the decode starts. A queue that offers
no more than its share usually dispatches sparse jobs, and a queue with a
backlog never does. The mark changes the start order and the engine choice
only. Every job is still charged, so the shares are set by the deficits
alone.

Start choice
------------

When an engine signals ``start_ready_i`` and has loaded banks, the scheduler
starts the loaded bank that holds a sparse job, the one loaded first if there
are several. When no sparse job is loaded, it starts the loaded bank whose
queue has the largest De, and on a tie the bank that was loaded first. The
deficit is not compared for sparse jobs, because a sparse job's queue has just
been charged its estimate.

The choice is made in the cycle ``start_ready_i`` is seen, is presented on
``start_*`` from the next cycle with the ``gdr_eng_job_t`` received on
``loaded_*``, and is held until accepted. A bank loaded in the cycle of the
choice is not considered. When the engine reports ``done_*`` the bank is in
readout until ``bank_free_*``.

A sparse job of a queue within its share therefore starts at the first swap
of either engine after it is loaded, ahead of loaded jobs of a queue with a
backlog. Its added latency under a flood is at most the remaining decode of
that engine, plus the decodes of sparse jobs of other queues loaded there
before it.

A loaded job that has not started stays in its bank. It is never moved to the
other engine or given back, because its LLRs have left the pool and its HARQ
decision is taken. A job that is not sparse can be passed over by sparse jobs
and by loaded jobs of queues with a larger De. Sparse jobs are limited by
their queues' deficits at dispatch, and every round raises the De of the
waiting job's queue while the other queues spend theirs, so the wait is
bounded. A queue at the lower limit of De waits at most until the other
queues have used Ce + 32,768 cycles each.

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
queue at its share never holds back another queue. A request is issued only
while no earlier request waits on ``fetch_req_*``, so at most one request
leaves in every two cycles. The share check is registered per queue, so a queue
whose ``pool_share`` is written in a cycle issues no request in that cycle. The inline build issues no requests.

The requests are not read whole. The pool marks a job sparse when its queue
has no other job in the pool or in fetch (:doc:`llr_pool`, Look-aside
prefetch), and the LLR fetch reads the oldest job of each queue in bursts of
at most 32 beats, sparse jobs first and round robin otherwise
(:doc:`host_dma`, LLR fetch). The LLRs of a queue that offers no more than its
share therefore wait for a few bursts of a backlogged queue, not for its whole
jobs of up to 800 beats. The fetch mark is a simpler proxy than the dispatch
mark of `Sparse jobs`_. It counts the queue's jobs in the pool and in fetch,
not its stored jobs and banks.

The descriptor fetch of the queue manager is left as it is. It serves the
queues round robin and keeps at most one request of up to four descriptors in
flight per queue, so a queue with no fetched descriptor waits for at most one
request of each other queue (:doc:`queues`). In the flood run below, traced
at the queue fetch with a probe that is not part of the repository, every
descriptor request of a weight-1 queue was picked in the cycle its queue
became able to fetch, no request of the flooding queue went ahead of one, and
the descriptors arrived 28 cycles later at the median and 56 at most (the run
has 20 cycles of bus latency).

The same trace shows where the LLRs of a weight-1 job wait. Every such job was
sparse. From the forward to the pool's completion the median per queue was
689 to 693 cycles for the three queues whose arrivals fall apart from the
others and 1,348 to 2,112 cycles for the four whose arrivals fall close
together, which share the bus burst by burst. A new sparse job also waits for
the data of up to 18 bursts already in flight. The rest of the time to eligible lies before
the doorbell or after the LLRs are complete and was not traced.

The table gives the range over the seven weight-1 queues of p50 / p99 of each
part of ``make top-la-fair`` (240 blocks, seed 1), in cycles, with whole-job
LLR requests and with the burst fetch. The parts are those of `Measured
latency under a flood`_.

.. list-table::
   :header-rows: 1

   * - part
     - whole-job requests
     - bursts, sparse first
   * - arrival to eligible
     - 774 to 3,151 / 1,188 to 5,771
     - 776 to 3,373 / 1,047 to 4,830
   * - credit wait
     - 0 / 0 to 943
     - 0 / 0 to 1,036
   * - load
     - 889 to 906 / 1,134 to 1,638
     - 889 / 889 to 1,587
   * - loaded to start
     - 796 to 1,452 / 1,819 to 3,083
     - 648 to 1,452 / 1,452 to 2,715
   * - total p99
     - 6,921 to 10,670 (4,223 alone)
     - 6,752 to 9,717 (4,225 alone)

Every weight-1 queue was served all of its demand in both runs, and the
99th-percentile target (the latency alone plus 2,928 cycles) was met by two of
the seven queues in each run.

Measured shares
---------------

The table gives the engine-cycle shares of the two backlogged weight-1 queues
of the scheduling tests with the rules above, in the window the tests measure
(the target is at least 47.5% each).

.. list-table::
   :header-rows: 1

   * - run
     - IN
     - LA
   * - ``make top-*-sched_short_long`` (decodes of 377 and 10,057 cycles)
     - short queue 10.3%, engines busy 92.7%; fails
     - short queue 50.0%, long queue 50.0%, engines busy 96.0%; passes
   * - ``make top-*-sched_scale_swing``
     - swinging queue 50.1%, steady queue 49.9%; fails on six engine gaps of
       887 to 1,729 cycles against a load of 792
     - swinging queue 49.4%, steady queue 50.6%; fails on seven engine gaps
       of 988 to 1,986 cycles against a load of 792
   * - ``make top-*-weights`` (weights 4, 1, 2, 1; shares of 0.500, 0.125,
       0.250 and 0.125)
     - 0.499, 0.125, 0.250, 0.125; passes
     - 0.500, 0.125, 0.249, 0.126; passes
   * - ``make top-*-head_stuck``
     - passes
     - passes

In the IN run of ``sched_short_long`` a short job takes 23,973 cycles from
posting to eligible at the median (5,037 in LA), so the short queue's head is
often not eligible, neither holds rounds back nor dispatches, and the long
queue is served instead. The time to eligible is set ahead of the scheduler
(descriptor fetch, parsing and the LLR stream), and the cause was not traced.
When the short queue does hold rounds back at its slot limit of four, an
engine is left short of work and the long queue takes it by rule 3 at the
lower limit of De, where the cycles it takes are not charged
(:doc:`design_review`, R6-1). Not holding rounds at a queue's own slot limit
was not measured.
In ``sched_scale_swing`` the gaps follow early terminations: the remaining
estimate of the running decode is still above the load time when the decode
ends, so rule 3 waits until the engine is empty.

A queue that mixes block lengths takes its scale from whichever block ended
last. In the 32-slot case of ``head_stuck`` queue 0's scale of 3, set by short
blocks (estimate 624, 126 cycles), cuts the scaled estimate of its head to
1,336 cycles against the 9,960 it runs, so a short queue-0 block is placed on
the head's engine and waits 9,118 cycles to start on both builds. This
reading follows the rules above and was not traced in the RTL.

Measured latency under a flood
------------------------------

The flood run (``gdr_harness --fair --flood-queue 0 --offered 4.0 --blocks
2000``) splits the latency of every job at the scheduler's events. The table
gives the range over the seven weight-1 queues of p50 / p99 of each part, in
cycles, with the first rules and with the second rules, which had the sparse
mark and the engine choice by start time but not the estimate scale, the
ratio order. The flood run has not been repeated with the rules above. Arrival to dispatch is
split into the time until the job is eligible (posting, descriptor fetch,
parsing and the LLRs) and the time an eligible job waits for credit. Bank wait
counts the cycles an eligible job found no bank or output slot, or was held
for the other engine. Decode is the same in every run (2,386 cycles).

.. list-table::
   :header-rows: 1

   * - part
     - IN, first rules
     - IN, second rules
     - LA, first rules
     - LA, second rules
   * - arrival to eligible
     - 6,838 to 9,389 / 12,799 to 13,705 (with the credit wait)
     - 784 to 2,573 / 2,629 to 8,538
     - 6,628 to 9,846 / 11,980 to 15,696 (with the credit wait)
     - 773 to 3,312 / 2,068 to 7,992
   * - credit wait
     - see above
     - 0 / 0 to 17
     - see above
     - 0 / 0 to 943
   * - bank wait
     - 0 / 12
     - 0 / 0
     - 0 / 12
     - 0 / 0
   * - load
     - 889 / 1,790 to 2,370
     - 889 to 1,224 / 1,944 to 2,598
     - 889 / 1,580 to 2,704
     - 889 to 1,440 / 1,638 to 2,817
   * - loaded to start
     - 3,839 to 4,183 / 8,614 to 11,343
     - 615 to 1,210 / 1,570 to 8,114
     - 3,839 to 4,170 / 8,944 to 11,342
     - 595 to 1,083 / 2,102 to 10,704
   * - readout to completion
     - 118 / 163 to 197
     - 118 / 138 to 188
     - 160 / 184 to 201
     - 160 / 160 to 181
   * - total p99
     - 19,325 to 22,143
     - 8,672 to 19,807
     - 19,951 to 22,676
     - 6,956 to 21,707

The target is the latency alone (4,198 cycles in IN, 4,213 in LA, at the 99th
percentile) plus one maximum BG1 decode (2,928 cycles), and it is still
missed. The last 2,000-block run, made with the ratio order and the estimate
scale but before the held-round rules, gave a weight-1 p99 of 6,886 to 9,171
cycles in IN (4,207 alone) and 6,773 to 10,693 in LA (4,230 alone), every
weight-1 queue was served all of its demand, and all 2,021 completions of each
build matched the model. Its split per part was not kept. With the held-round
rules the 2,000-block run has not been made.
The 240-block runs give a weight-1 p99 of 6,750 to 10,111 cycles in IN
(``make top-in-fair``, 4,205 alone) and 6,917 to 10,670 in LA (``make
top-la-fair``, 4,222 alone), with every weight-1 queue served all of its
demand. Their credit wait is at most 213 cycles in IN and 942 in LA at the
99th percentile, and the tail lies in the time to eligible (up to 5,265 and
5,770 cycles) and from load to start (up to 3,102 and 3,079 cycles). With the second rules the waits that the scheduler controls were
short: no eligible weight-1 job waited for credit or for a bank, and most
waited less than one decode from load to start. The remaining tail is in the time until a job is
eligible and in the front-end queue. The weight-1 queues arrive at fixed
intervals, so queues whose phases are close collide on every arrival, and a
job whose queue still has an earlier job waiting is not sparse and can be
passed over for several decodes (the 8,114 and 10,704 cycle waits of queue
7). With the flooding queue idle (``--no-flood``), the first rules measured a
p99 of 4,200 to 6,806 cycles in IN and 4,213 to 8,171 in LA, where collisions
among the weight-1 queues alone exceeded the target, and the second rules
measured 4,197 to 6,502 in IN and 4,210 to 7,139 in LA, within the target. Every
weight-1 queue got its weighted share of engine cycles in every run (0.994 to
1.000 of the demand).

Transport blocks of several code blocks are marked sparse as a whole, and the
single-job case is kept. A first version marked sparse jobs by transport block
only and counted a decoding job of the queue as held. It raised the p99 of
the weight-1 queues in IN to 18,709 to 23,825 cycles (p50 of the credit wait
still 0, p99 up to 9,064), because a weight-1 queue whose previous block was
still decoding lost the mark for its next block and fell behind. The flood
run posts transport blocks of one code block, for which the rules above give
the same marks as the single-job case alone, and the IN run measures the same
p99 of 8,672 to 19,807 cycles. The LA run was not repeated. A flood run whose
weight-1 queues post transport blocks of two code blocks has not been made,
because the harness has no option for it. ``unit-sched`` checks the case with two code blocks of
one transport block parsed against loaded spares of a backlogged queue.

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
     - the largest De / Ce (see `Deficit round robin`_)
   * - ``done`` on both engines in one cycle
     - both banks enter readout, both remaining estimates are cleared, and
       the charge corrections are applied engine 0 first, one per cycle
   * - equal start times on both engines
     - engine 0
   * - ``done`` of one queue on both engines in one cycle
     - the scale from engine 1 is kept
   * - equal De / Ce for several entitled ready queues
     - the first after the queue served last
   * - a sparse and an older job loaded on one engine at a swap
     - the sparse job starts
   * - a first block parsed in the cycle its queue's last stored job is
       dispatched
     - the queue still holds that job, so the transport block is not marked
       sparse
   * - ``flush_active`` rises while a queue has loaded banks
     - the loaded jobs start in their turn and run to the end
   * - ``slot_free`` and a slot reservation in one cycle
     - both take effect; the returned slot counts from the next decision
   * - ``loaded`` in the cycle a start is chosen
     - the new bank waits for the next choice
   * - ``flush_active`` rises while a dispatch waits for its HARQ response
     - the dispatch completes and the job runs to the end
   * - a charge and a correction for one queue in one cycle
     - summed, and the limits applied once to the sum
   * - a round and a correction for one queue in one cycle
     - the credit and the correction are summed, and the limits applied
       once to the sum; a charge never meets a round
   * - a ready queue in debt and a holding queue that is not ready
     - no round; the queue in debt is dispatched only by rule 3
   * - a correction or a charge that would take De outside -(Ce + 32,768)
       to Ce + 32,768
     - De is set to the limit it crossed
   * - the last correction of a queue that is otherwise idle, with a
       positive balance
     - the correction is applied, and the positive result is set to zero
       in the next cycle
   * - a round in the cycle the first job of an idle queue is stored
     - the queue was not active in the cycle before, so a positive result
       is set to zero
   * - a queue flushed while it has loaded banks
     - its heads are retired and never eligible, so it holds no round back;
       its balance is kept until its last decode is done and corrected

HARQ prefetch
-------------

The HARQ manager reads the stored soft bits of a queue's next jobs before
they are dispatched (:doc:`harq`, Prefetch ahead of dispatch). It learns of
the jobs from the accepted transfers on ``job_*`` and of their departure from
the transfers on ``register_*``, both taken in ``gdr_core``. A job whose
status is not ``OK`` is reported with ``harq_en`` clear and gets no prefetch.
The scheduler's
decisions do not depend on the prefetch, and a job whose prefetch is not
complete is dispatched as before. Its front-end load then waits for the card
memory as it does without a prefetch.
