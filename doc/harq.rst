HARQ storage
============

The HARQ manager (``gdr_harq_mgr``) keeps the soft bits of every code block
that may be combined with a later transmission. Storage is divided into pages,
and each HARQ process of each queue owns a chain of pages that holds its code
blocks in index order. The manager decides the HARQ action of a job when the
scheduler dispatches it, streams the stored soft bits to the front end, writes
the combined soft bits back, and reports each job to the output packer once
its writes are acknowledged. The pages themselves live behind a storage back
end, on-chip SRAM in the IN build (``gdr_harq_sram``) and card DRAM on the
second AXI4 master in the LA build (``gdr_harq_axi``).

.. list-table:: Sub-units
   :header-rows: 1

   * - unit
     - contents
   * - ``gdr_harq_proc``
     - process table and the sequencing of every table operation
   * - ``gdr_harq_chain``
     - next-page table with the written flags, chain walks, appends, parked
       chains and their joins to the free list
   * - ``gdr_harq_cols``
     - stored-column division of a reservation
   * - ``gdr_harq_alloc``
     - free list (head, tail and length), page counter and quota counts
   * - ``gdr_harq_inflight``
     - job contexts and their progress
   * - ``gdr_harq_prefetch``
     - prefetch of dispatched jobs, in dispatch order
   * - ``gdr_harq_ahead``
     - prefetch ahead of dispatch (LA): entries and their steps
   * - ``gdr_harq_ahead_pick``
     - job table and pick in expected dispatch order
   * - ``gdr_harq_ahead_order``
     - pick order of the entries and the choice of the next entry to stage
   * - ``gdr_harq_ahead_buf``
     - prefetch buffer pages, their occupancy and their stream to the front
       end
   * - ``gdr_harq_wb``
     - write-back and acknowledgements

Pages
-----

A page holds 2,688 soft values as 64 words of 42 six-bit values. Value k of a
word sits in bits 6k+5 to 6k, and bits 255 to 252 are zero. Page slot p of a
code block holds circular-buffer positions 2,688 p to 2,688 p + 2,687, so a
code block with limited buffer size Ncb uses ceil(Ncb / 2,688) page slots, at
most 10. The storage word address of word w of page n is 64 n + w.

Every page carries a written flag. The flag is cleared when the page is
allocated and set when a write of the page has been acknowledged and its job
completes. The prefetch reads written pages only, so the front end treats
every other page as zero.

.. list-table:: Page pool
   :header-rows: 1

   * - build
     - pages
     - storage
   * - IN
     - ``PAGE_COUNT`` (1,024 for 2 MiB, 128 in the whole-top synthesis and
       the layout of ``gdr_harq_sram``)
     - 16 SRAM banks
   * - LA
     - ``harq_pages_i``, at most 8,192
     - card DRAM from ``harq_base_i``

A page that was never used is taken from a counter that runs from 0 up to the
usable page count. A freed page is on the free list, a linked list that runs
through the next-page table of the chains (see Freeing pages). The free list
therefore needs no fill pass after reset, and a reservation in the first
cycle after reset is served normally. An allocation takes the head of the
free list while the list holds pages, and the next counter value otherwise. The usable page count is the
smaller of ``harq_pages_i`` and ``PAGE_COUNT``. It must be set before the
first job and must not be lowered while pages are in use.
``free_pages_o`` is the count of pages on the free list plus the pages that
the counter has not yet handed out.

Process table
-------------

The process table has one entry for each queue and HARQ process, 256 in all.
An entry is empty after reset and after its chain is freed.

.. list-table:: Process entry
   :header-rows: 1

   * - field
     - meaning
   * - ndi
     - new-data indicator of the last admitted job
   * - bg, zc, ncb
     - geometry of the stored code blocks
   * - cb_pages
     - page slots per code block
   * - S
     - code blocks in the chain
   * - pages
     - pages in the chain (S times cb_pages)
   * - head, tail
     - first and last page of the chain
   * - cursor
     - a code-block index c and the last page of block c - 1
   * - last_jid
     - job identity of the last admitted job

Code block k starts k times cb_pages pages into the chain. A job for the
cursor block c takes one step from the cursor page. A job for any other block
walks the chain one page per cycle, from the cursor when its index is above c
and from the head otherwise. The walk is bounded by the chain length. After a
job for block k, the cursor holds block k + 1 and the last page of block k,
so a transport block sent in index order never walks. A walk happens only
when a code block of the sequence was never dispatched or did not combine.

Reservation
-----------

The scheduler presents one ``gdr_harq_req_t`` per dispatched job on
``req_*``. The request is accepted in the cycle in which ``rsp_valid_o``
pulses. The reservation never waits for pages, for a parked-chain slot or
for a chain being freed. It waits while all 16 job contexts are in use, while
a flush of its queue is pending, and while other operations of the manager
are served (see Operation order).

For a job with ``harq_en`` = 1 the entry of its queue and process is updated
as follows, in this order:

1. When the entry holds code blocks and ``ndi`` differs from the stored one,
   the chain is detached and the entry becomes empty (new-data flush).
2. When the entry holds code blocks, ``ndi`` is equal and BG, Zc or Ncb
   differs, the response has ``geom_error`` = 1 and ``act`` = NONE, and
   nothing changes. Such a job is malformed. It must not be dispatched and
   gets no prefetch, write-back or completion from the manager.
3. Otherwise the action follows from the code-block index k and S:

.. list-table:: HARQ action
   :header-rows: 1

   * - condition
     - act
     - effect
   * - k below S
     - COMBINE
     - the job reads and rewrites the pages of block k
   * - k equal to S, and cb_pages pages fit in the queue quota and in the free pool
     - APPEND
     - cb_pages pages are allocated, linked behind the tail with their written flags clear, and S grows by one
   * - k equal to S, and the pages do not fit
     - NONE
     - nothing is stored
   * - k above S
     - NONE
     - nothing is stored

A job with ``harq_en`` = 0 always gets NONE and leaves the table untouched.
Every job that is not refused for its geometry records its job identity as
``last_jid`` of the entry.

S counts the blocks admitted to the chain, so a retransmission dispatched
before the write-back of the transmission before it already combines. Its
prefetch is ordered behind that write-back (see Prefetch).

``stored_cols`` is zero unless ``act`` is COMBINE. For COMBINE it is the
codeword column of the last position below Ncb of the highest written page
p of block k, floor((min(2,688 (p + 1), Ncb) - 1 + 2 Zc) / Zc), and zero
when no page of the block is written. It reflects the flags at the time of
the reservation. The written mask of the prefetch header also includes every
earlier write-back of the block, and the front end must take the active
columns from that mask.

Operation order
---------------

The process table, the next-page table and the counts are changed by table
operations, which the manager serves one at a time. When several are pending
in one cycle they are taken in this order: a job completion, a lookup of
written flags for a prefetch, a transport-block end, one process of a queue
flush, a reservation, and a lookup ahead of dispatch. An operation sees every
change made by the operations served before it. The table below gives the
cycles from the cycle an operation is taken to the cycle the next one can be
taken, where P is cb_pages of the job.

.. list-table:: Operation lengths
   :header-rows: 1

   * - operation
     - cycles
   * - completion
     - P + 4 (4 when the job failed)
   * - lookup of written flags
     - P + 2
   * - transport-block end
     - 3 when it frees the chain, 1 or 2 otherwise
   * - queue flush
     - 3 for every process that holds a chain, then 1
   * - reservation with act NONE, with ``geom_error`` or without ``harq_en``
     - 3
   * - reservation with act APPEND
     - P + 5
   * - reservation with act COMBINE
     - P + 6 plus the pages skipped by the chain walk, and up to 13 more for
       the stored-column division
   * - new-data flush by a reservation
     - adds 3 to the reservation

``rsp_valid_o`` pulses in the last cycle of a reservation, so a reservation
that is taken in the cycle it is presented is answered P + 4 cycles later
when it appends (P + 7 when it also detaches a chain). A reservation waits
only for the operations taken before it, and no operation waits for pages, a
parked-chain slot or the release of a chain.

Quotas
------

A queue may hold at most ``queue_cfg_i[q].harq_quota`` pages. The count of a
queue changes only in these operations:

* a reservation with act APPEND raises it by cb_pages,
* an operation that detaches a chain on which no job is in flight lowers it by
  the chain's pages,
* the completion of the last job in flight on a parked chain lowers it by the
  pages of that chain.

An APPEND is granted when the count plus cb_pages is at most the quota and
cb_pages is at most ``free_pages_o``, both as left by the operations served
before the reservation. The quota is compared in the decision cycle, the cycle
after the reservation is taken, or three cycles later when the reservation
detaches a chain. The decision cycle lies P + 3 cycles before ``rsp_valid_o``
when the reservation appends and 1 cycle before it when it is refused. A write
of ``Q_HARQ_QUOTA`` therefore takes effect for every decision made after it
reaches ``queue_cfg_i``, including that of a reservation presented before the
write.

A queue never takes more pages than its quota as it stands in the decision
cycle and never takes pages from another queue. A quota lowered below the
count of its queue takes no pages back, so the count stays above the quota
until chains of the queue are freed. A chain detached by a reservation with
new data is joined to the free list before that reservation's own APPEND is
decided, so new data on a process whose old chain has no job in flight reuses
the old chain's share of the quota. For example, with a quota of 20 pages and
a 20-page chain of queue 3 detached by a transport-block end with ``crc_ok``
and no job in flight, a 10-page reservation of queue 3 taken after that end
gets APPEND.

The completion of a job is sent on ``done_*`` at least one cycle after its
operation. A reservation presented after the completion of the last job on a
parked chain of its queue has been sent on ``done_*`` therefore sees that
chain's pages returned. A reservation presented before that completion is
sent may be served before or after it, so the order is free.

Prefetch
--------

For every dispatched job, in dispatch order, the manager sends a header on
``pf_hdr_*`` and then, on ``pf_data_*``, the 64 words of each page whose bit
is set in the header, in page-slot order. The data channel carries no job
identity, so the front end assigns words to headers in order.

.. list-table:: Prefetch header
   :header-rows: 1

   * - field
     - meaning
   * - jid
     - job identity
   * - written
     - bit p set when page slot p of the block is written

The mask is zero when the action is not COMBINE, when the job was dropped
after a failed access of its chain, and when ``flush_active_i`` of its queue
is high as the header is prepared. Otherwise the written flags are read just
before the header is sent, after every older job of the same queue, process
and code-block index that writes (COMBINE or APPEND) has completed. This
orders a retransmission behind the write-back of the transmission before it.
The front end must be able to complete the write-back of a job while the
header of a later job is held back.

Prefetch ahead of dispatch
--------------------------

In the LA build the card memory answers a read about 400 cycles after it is
issued, which is longer than the front end needs for a short retransmission.
The manager therefore reads the stored soft bits of the jobs expected to be
dispatched next before they are dispatched, into an on-chip prefetch buffer
(``gdr_harq_ahead``, with the job order in ``gdr_harq_ahead_pick``, the
entry order in ``gdr_harq_ahead_order`` and the buffer pages and their
stream in ``gdr_harq_ahead_buf``). When such a job is dispatched, its prefetch data is sent
to the front end from the buffer instead of from the card memory. The
``pf_*`` channel, its header and its order are the same in both cases. The IN
build reads its on-chip banks within a few cycles and has no buffer
(``PREFETCH_PAGES`` = 0).

Every job that the scheduler accepts on ``job_*`` is reported to the manager
on ``ahead_*`` (``gdr_harq_req_t``), and every job that leaves the scheduler,
retired or dispatched, is reported on ``gone_*`` with its job identity. Both
arrive in ring order per queue, except that the first job of a queue after a
flush may skip the ring slots of descriptors the flush dropped. The queue has
no job in the table then, and its order restarts at that job's slot, as in
the scheduler. The manager keeps the requests of the jobs
still in the scheduler in a table indexed by job identity, so none is lost
while the buffer is full, and picks jobs from it in the order in which the
deficit rules are expected to dispatch them, the oldest job of a queue first.

The scheduler presents the engine deficit De of every queue on
``ahead_deficit_i`` (:doc:`scheduling`, Deficit round robin), and every job
is reported on ``ahead_*`` and ``gone_*`` with its ``estimate``. For each
queue q the manager keeps X(q), the sum of the estimates of the jobs of q that
have been picked and are still in the scheduler. A job's estimate is added
when the job is picked and subtracted when it is reported on ``gone_*``,
close to the cycle in which the scheduler charges it to De, so De(q) - X(q)
barely moves when a picked job is dispatched. The next job is picked from the
queue with the largest De(q) - X(q) among the queues that have a job not yet
picked, fewer than ``AHEAD_PER_QUEUE`` entries and ``flush_active_i`` low.
Equal values go to the first such queue after the queue picked last, counting
upward and wrapping from 15 to 0. With every queue backlogged the picks then
follow the weights in the same proportion as dispatch. The deficit rules
serve the entitled queues round robin, so a queue that has just repaid its
debt can be dispatched before a queue with a larger De. Its job is then picked
late and may read the card memory at dispatch.

The values are registered and their largest is found in two register
stages, so a pick uses deficits three cycles old and is made at most
once in five cycles. Jobs are dispatched hundreds of cycles apart, so this
does not limit the lookahead. A job without ``harq_en`` is picked as any
other, because its estimate is charged at dispatch.

A picked job gets an entry when an entry is free and its queue holds fewer
than ``AHEAD_PER_QUEUE`` entries. A job without ``harq_en`` gets none, and
``gdr_core`` clears ``harq_en`` on ``ahead_*`` for a job whose status is not
``OK``, so a malformed job reads nothing ahead. The entry then goes through
these steps, one entry at a time in pick order:

1. It waits until no job in flight writes the same queue, process and code
   block (COMBINE or APPEND), so every earlier write-back of that code block
   has been acknowledged and its written flags are set.
2. The process table is looked up as for a reservation, without changing it.
   The entry is kept only when the process holds code blocks, ``ndi`` and the
   geometry match, the code block k is below S and at least one of its pages
   is written. The chain is walked to block k as for a reservation, and the
   page numbers and written flags are recorded.
3. When the buffer has a free page for every written page of the block,
   those pages are taken and one read of 64 words is issued for each, in
   page-slot order. The reads share
   the back end with the reads of dispatched jobs, which go first.

The buffer pages are not divided among the queues. Picks follow dispatch,
so the pages go to the next jobs to be dispatched, whatever their queues.

An entry that must wait in step 1, or finds too few free pages in step 3, is
set aside, and the entry next in pick order is staged. Whenever buffer pages
are freed, and whenever every staged entry has been set aside, staging starts
again from the entry earliest in pick order. Freed pages therefore go to the
earliest entry in pick order whose block fits. An entry set aside in step 1
has made no lookup yet and starts again at step 1. One set aside in step 3
keeps its lookup result and tries step 3 again. A retransmission posted before
the previous one has completed, or a large block, therefore never stops the
entries behind it. Only the lookup of step 2, a few cycles long, holds back
the entries picked after it.

When the scheduler reserves the job, the entry is bound to the job's context
if it is still valid, the action is COMBINE and the entry has taken its pages,
that is, it is issuing its reads in step 3 or has issued every read.
Otherwise it is discarded and the job reads the card memory at dispatch. An
entry still in step 1 or 2, or set aside in step 3, at the reservation is
discarded in this way, so a reserved job does not wait for buffer pages. A
bound entry that is still issuing goes on until every read is issued. When
the job comes to the head of the prefetch order, a bound entry supplies the
header (its written mask) and then its pages from the buffer in page-slot
order, each page as soon as its read has been issued and all its words have
returned. A buffer page is freed after its last word has been sent. A job
without a valid bound entry is served from the card memory as described under
Prefetch.

Discarding
~~~~~~~~~~

An entry that is not yet bound is discarded when:

* a chain of its queue and process is detached (new-data flush by an earlier
  job, transport-block end, queue flush, failed access),
* another job of its queue, process and code block is reserved,
* ``flush_active_i`` of its queue is high,
* its job is reserved before the entry has taken its pages, with an action
  other than COMBINE or with ``geom_error``, or leaves the scheduler without a
  reservation.

A bound entry is no longer discarded by a detach, because a dispatched job
keeps reading its old chain (see Freeing pages). When its job comes to the
head of the prefetch order with a header mask of zero (job dropped or queue
flushing, see Prefetch), the entry is discarded before the header is sent and
sends nothing.

A read that returns with ``error`` set does not discard its entry. Its failed
words are stored as zero and its page is marked, and the job that uses the
entry receives them as it would receive a failed read of the card-memory path,
so the job completes with ``error`` = 1 and its process is dropped (see
Errors). A bound job is not moved to the card-memory path after a read error,
because the data channel carries no job identity and a second header would
misalign every later job.

A discarded entry issues no more reads. Its buffer pages and the entry itself
are freed once every read it issued has returned, so a late word never lands
in a page that has been handed out again. The prefetch holds no chain page. A
chain page freed while a read of it is in flight may be handed out and written
again, and only the discarded entry sees the result. Every buffer page is
therefore, at all times, either free or held by exactly one entry, and this is
checked by assertions.

Reset clears the table, the entries and the buffer occupancy.

Sizing
~~~~~~

A job's data must be complete in the buffer when it is dispatched, so its
reads start L + 64 P cycles ahead, where L is the read latency and P the
written pages of its block. With the HARQ base on a 1 KiB boundary the back
end keeps 16 bursts of 32 beats (512 words) in flight, which is above
L = 400, so it returns one word per cycle (other bases are described under
AXI back end). The buffer must hold everything read in that time. The front
end takes a job every E/32 cycles. The buffer holds the jobs that the
lookahead keeps ahead of dispatch plus the job whose pages are being sent.

.. list-table:: Prefetch buffer at L = 400
   :header-rows: 1

   * - job
     - P
     - cycles per job
     - jobs ahead
     - pages
   * - BG1 Zc 384 rate 8/9 rv0 retransmission
     - 4
     - 297
     - 3 (656 cycles)
     - 16
   * - BG1 Zc 384 rate 1/3 rv2 on rv0
     - 10
     - 792
     - 2 (1,040 cycles)
     - 24 (pages of the job being sent are freed as it is sent)

``PREFETCH_PAGES`` is 24 (1,536 words of 252 bits), with 8 entries
(``AHEAD_ENTRIES``) and at most 4 unbound entries per queue
(``AHEAD_PER_QUEUE``). In pick order the buffer holds the job being sent and
the jobs dispatched after it, five of the first row or two of the second,
except that a single busy queue keeps at most four jobs ahead.

Observing a prefetch
~~~~~~~~~~~~~~~~~~~~

.. list-table:: Prefetch observation
   :header-rows: 1

   * - manager port
     - net in ``gdr_core``
     - meaning
   * - ``ahead_pending_o[q]``
     - ``harq_prefetch_pending[q]``
     - queue q has an entry that is not bound, not discarded and has issued
       at least one read
   * - ``ahead_pages_o``
     - ``harq_prefetch_pages``
     - buffer pages held
   * - ``ahead_hit_o``
     - ``harq_prefetch_hit``
     - pulse when a dispatched job starts to receive its prefetch data from
       the buffer

The nets have no reader in the design and are there for the top-level tests.
A flush test can wait for ``harq_prefetch_pending[q]``, flush queue q, and
then see the bit fall in the cycle after ``flush_active`` rises. When no job
is in flight and the scheduler holds no job, ``harq_prefetch_pages`` is zero.
A throughput test can count ``harq_prefetch_hit`` against the dispatched
combining jobs.

Write-back
----------

The front end sends the write-back of every dispatched job on ``wb_*``, in
dispatch order, as one group of beats ending with ``last``. A group is either
one beat with ``empty`` = 1 or one or more whole pages. A page is sent as its
64 words in order (``word`` 0 to 63), each page slot below cb_pages at most
once per job, and the pages may come in any slot order.

The whole group is discarded, and nothing is written, when the action is
NONE, when the job was dropped, when one of its prefetch reads failed, or
when ``flush_active_i`` of its queue is high at the first beat of the group.
Otherwise every word goes to its page of the chain, and the manager counts one
acknowledgement per page.

A job completes when its prefetch data has been delivered, its write-back
group has ended and every page write has been acknowledged. The manager then
sets the written flags of the pages it wrote (unless the job was dropped) and
sends one ``gdr_harq_done_t`` on ``done_*``. Jobs that become complete at the
same time are reported oldest first.

.. list-table:: Completion record
   :header-rows: 1

   * - field
     - meaning
   * - jid
     - job identity
   * - error
     - a read of the prefetch or a write acknowledgement reported an error
   * - stored
     - at least one page was written, error is 0 and the job was not dropped

End of a transport block
------------------------

The output packer sends ``tb_*`` after the last code block of a transport
block has completed, with the job identity of that block. When ``crc_ok`` is 1
and ``last_jid`` of the process equals that identity, the chain is detached
and the entry becomes empty. A later job of the same process admitted in the
meantime, a failed CRC or an empty entry leave the process as it is.

Queue flush
-----------

Every cycle in which ``flush_free_i[q]`` is high marks queue q for a flush.
The flush detaches the chain of each of the queue's processes that holds one,
one process at a time, and marks the jobs of those processes as dropped.
A reservation of queue q waits while its flush is pending, so a reservation
presented from the cycle after the pulse sees the empty processes. The queue
manager raises ``flush_free_i[q]`` only when ``harq_idle_o[q]`` is high.

``harq_idle_o[q]`` is high when no job of queue q holds a context (reserved
and not yet completed) and no reservation of queue q is presented or being
served.

Errors
------

A read beat or a write acknowledgement with its error flag set marks the job
failed. When the failed job completes, with ``error`` = 1 and ``stored`` = 0,
the jobs in flight on the same chain are marked dropped, and when the chain is
still the current chain of the process it is detached and the entry becomes
empty. Damaged soft bits are therefore never combined again. A job that was
dropped completes with ``stored`` = 0 and its own ``error`` flag.

Freeing pages
-------------

The free list is a linked list through the next-page table, and
``gdr_harq_alloc`` keeps its head, its tail and its length. A whole chain is
joined to the free list in one cycle. The next-page entry of the list's tail
is written with the chain's head, the chain's tail becomes the list's tail,
and the chain's page count is added to the length and subtracted from the
count of the chain's queue. When the list is empty, the chain's head and tail
become the list's head and tail and nothing is written. The links inside the
chain are kept, so no page of the chain is visited. Pages return to the free
list in exactly these cases: a new-data flush, a transport-block end with
``crc_ok``, a queue flush, and a failed access.

A detached chain on which no job is in flight is joined in the operation that
detaches it, in the cycle after the detach, and the operation ends with the
join. A chain with jobs in flight is parked in one of 16 slots until
they have completed, because those jobs may still read or write its pages. A
slot holds the chain's queue, head, tail and page count and the set of jobs
reserved on the chain before the detach. The set only loses jobs, and a job
is in the set of at most one slot. A detach that parks a chain has a job in
flight that is in no slot yet, so at most 15 slots are in use and a detach
never waits for a slot. When a completion removes the last job
of a slot, the chain is joined in the last cycle of that completion's
operation, one cycle after the completion is queued for ``done_*``, and the
slot is free from the next cycle. This is the bound on the release of a slot.
It does not depend on the length of the chain, and the join is made no later
than the first cycle in which the completion can appear on ``done_*``. A second chain
detached from a process while the first is parked takes its own slot, or is
joined at once, and the two chains are never linked together.

An allocation takes the head of the free list and reads its next-page entry
for the new head, one page per cycle. A join leaves the written flags alone.
An APPEND writes the next-page entry of every page it links into a chain with
the flag clear, so a page never carries a flag from an earlier chain. The
tail of the chain that the APPEND extends keeps its flag.

Chains are joined by a completion, a transport-block end, a queue flush, a
failed access and the new-data step of a reservation. Only the reservation
also allocates. It detaches the old chain in the cycle after it is taken and
joins it in the next, decides its action two cycles after the join with the
chain's pages returned, and takes its first page at least three cycles after
the join. A join and an allocation
therefore never fall in the same cycle, and the first read of a free-list
entry that a join has written comes at least one cycle after the write. The
allocator still gives a join and a page taken in one cycle an order. The page
is taken first and the chain is joined behind the pages left. When the page
taken was the last one on the list, the chain becomes the whole list and the
entry of the page taken is not written.

Every page handed out by the counter is, at all times, on the free list, in
exactly one chain or in exactly one parked chain. This and the quota limit
are checked by assertions in the RTL.

Reset
-----

Reset empties the process table, the job contexts, the parked chains and the
free list, sets every quota count to zero and restarts the page counter, so
every usable page is free when reset ends. RAM contents are kept and are never
read before they are written again. Reset must be applied together with the
storage back end and its AXI slave, so no response of an access from before
reset reaches the manager.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - prefetch of a job and an unacknowledged write-back of an older job of the same block
     - the prefetch waits until the older job has completed
   * - prefetch of a job and a write-back of a younger job of the same block
     - the front end sends the younger write-back after the older job's prefetch data, so the read sees the older contents
   * - write-back of a job and a parked chain freed under it
     - cannot happen, the chain stays parked until the job completes
   * - join of a chain and an allocation
     - never in one cycle (see Freeing pages); the allocator takes the page first and joins the chain behind the pages left
   * - join of a chain and a reservation of its queue
     - the join is part of an operation, so a reservation served after it sees the returned pages and one served before it does not
   * - completion of the last job on a parked chain and a reservation presented before that completion appears on ``done_*``
     - either order, so the reservation may or may not see the chain's pages returned
   * - new-data reservation on a process whose old chain has no job in flight
     - the old chain is joined first, and the APPEND of the same reservation is decided with its pages returned
   * - detach of a chain while a chain of the same process is parked
     - the new chain takes its own slot or is joined at once; the parked one is joined after its own jobs
   * - two detaching operations
     - served one at a time; neither waits for a slot, because a slot is always free
   * - new-data flush and jobs in flight on the old chain
     - the old jobs keep their pages, combine and store normally, and the old chain is freed after them
   * - queue flush and a job in flight of that queue
     - the job is dropped and its pages are freed after it completes
   * - two transport-block ends of one process
     - served one at a time in arrival order, and an end frees the chain only when no job was admitted after its last block
   * - transport-block end and a reservation of one process
     - a reservation already taken is served first; when both are pending the end is served first (see Operation order), and the reservation then finds the process as the end left it
   * - flush pulse and a reservation of the same queue
     - the flush is served first, and the reservation waits while it is pending
   * - read and write of the same SRAM bank in one cycle
     - the write goes first and the read follows one cycle later
   * - failed job and other jobs of its chain
     - the others are dropped and store nothing
   * - prefetch ahead of a job and an unacknowledged write-back of the same code block
     - the prefetch waits until no job in flight writes the code block
   * - prefetch ahead of a job and a later reservation of another job of the same code block
     - the entry is discarded and the job reads the card memory at dispatch
   * - prefetch ahead of a job and a detach of its chain (new data, transport-block end, flush, error)
     - the entry is discarded, its pages are freed after its reads return
   * - detach of a chain and a bound entry of a dispatched job
     - the entry is kept, the chain stays parked until the job completes
   * - ``gone`` of a job and its pending entry
     - the entry is discarded

Manager limits
--------------

.. list-table::
   :header-rows: 1

   * - item
     - value
   * - job contexts (``NUM_CTX``)
     - 16, reservations wait while all are in use
   * - parked chains
     - 16 slots, one for each job context, so a detach never waits; a
       parked chain is joined one cycle after the completion of its last job
       is queued
   * - page writes awaiting acknowledgement
     - 16
   * - page reads in flight
     - 16
   * - largest quota
     - 16,383 pages (the 14-bit ``Q_HARQ_QUOTA``); at or above the usable
       page count, only the free pages limit the queue
   * - prefetch buffer (LA)
     - 24 pages of 64 words, 8 entries, at most 4 unbound entries per
       queue

Storage back end
----------------

Both back ends implement one contract, in word addresses.

.. list-table:: Back-end ports
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``rd_req_*`` (``gdr_hm_req_t``)
     - in
     - read ``words`` consecutive words from ``addr``
   * - ``rd_data_*`` (``gdr_hm_rdata_t``)
     - out
     - read words in request order, ``last`` on the final word of a request, ``error`` per word
   * - ``wr_*`` (``gdr_hm_wdata_t``)
     - in
     - one word per beat, consecutive addresses up to the end of a page, ``last`` on word 63
   * - ``wr_ack_valid_o``, ``wr_ack_error_o``
     - out
     - one pulse per page (per ``last``), in write order

No port accepts a transfer while reset is asserted or in the first cycle
after it ends.

SRAM back end
~~~~~~~~~~~~~

``gdr_harq_sram`` holds ``PAGE_COUNT`` pages in 16 banks of one-port RAM,
each ``PAGE_COUNT`` times 4 words of 256 bits. Bank b holds the words whose
address has b in bits 3 to 0, and bits 3 and 2 divide the banks into four
groups. Every port is registered, so no path leads from a port to a macro pin
or from a macro output to a port without a register. Each group keeps its own
copy of the write and of the read address beside its four banks and registers
the word read from them.

Writes are always accepted. A write beat is registered at the port and then
in its group, and reaches its bank two cycles after it is accepted. The
acknowledgement of a page follows two cycles after its last beat. A read
proceeds at one word per cycle in parallel with the writes. Each read word is
arbitrated against the write held in the port register and slips one cycle
when both are for the same bank. Both then take the same two stages to the
bank, so the write is done first. The word read from a bank is registered
beside its macro and then in its group. The first word of a read appears on
``rd_data_o`` seven cycles after its request is accepted when the consumer is
ready and no write delays it. The next request is accepted in the cycle the
last word of the current one is issued, so back-to-back requests leave no
gap.

Read data passes through a six-word queue into an output register. A word is
counted from its issue until the consumer takes it, and no word is issued
while seven are counted. A stalled consumer therefore loses nothing, and a ready
one takes a word in every cycle.

A read word holds the data of the last write to its address that was accepted
in or before the cycle in which the read request was accepted. A write
accepted after that cycle may or may not be seen. The manager reads a page
only after the writes of the page have been acknowledged, so it always sees
them.

An address beyond the pool reads as zero with ``error`` set, and a write
beyond it is dropped and reported in its acknowledgement.

AXI back end
~~~~~~~~~~~~

``gdr_harq_axi`` maps word address a to byte address ``harq_base_i`` + 32 a,
and ``harq_base_i`` must be a multiple of 32. The back end keeps its own copy
of the base, so a new base applies to requests taken from the cycle after it
reaches ``harq_base_i``. Software changes the base only while no HARQ page is
in use. Every burst is INCR with size 5 (32 bytes), ID 0, cache attribute
0000, at most 32 beats, and never crosses a 4 KiB boundary. A write burst also
ends at the end of its page. At most 16 read bursts and 16 write bursts are
outstanding. W data of a burst is sent only after its AW transfer. Because one
ID is used, responses return in order. A read beat with a response of SLVERR
or DECERR sets ``error`` on its own word only, and a write burst with such a
response sets ``error`` in the acknowledgement of the page that contains it.
The manager gathers the read errors of a job, and of each buffer page for a
read ahead of dispatch, so the job fails whichever of its beats failed (see
Errors). An EXOKAY response is a slave fault. Both request ports take their
ready from a register, so no path of the back end reaches into the manager. A
write beat that arrives while the burst split holds the one before waits in a
skid register.

A read request is split at every 4 KiB boundary and after every 32 beats, so
it takes the fewest bursts its placement allows. A read slot is counted from
the cycle in which the burst address is registered until the cycle after the
last beat of the burst. The next address is registered in that cycle, so a
slot stays empty for two cycles between bursts and is otherwise full while
requests wait. The read rate is therefore 16 B / T words per cycle, at most
one, where B is the mean burst length and T the time from the address to the
last beat plus those two cycles.

The manager reads whole pages. A page is 2 KiB, so when ``harq_base_i`` is a
multiple of 1 KiB every page takes two bursts of 32 beats and 512 words are in
flight. At any other base every second page crosses a 4 KiB boundary and takes
three bursts. B then falls to 25.6 beats and 410 words are in flight, which is
not enough for one word per cycle at 400 cycles of latency. Software should
therefore place the HARQ region on a 1 KiB boundary.

Unit tests
----------

``make unit-harq_mgr`` drives the manager at 64, 1,024 and 8,192 pages with
random reservations, prefetch consumption, write-backs, transport-block ends
and flushes against a memory model with random latency and injected read and
write errors. Its checks are computed in the testbench from the rules above.
They cover the action of every reservation, the written masks and data of
every prefetch, completion only after acknowledgement, the error and stored
flags, no page in two chains, and every page free after the final flush. The
test includes rv0, rv3 and rv2 on one code block whose pages another queue
used before (written mask 0x30F), a retransmission of three code blocks with
block 1 skipped, and a reset in mid traffic. The seed of each page count is
fixed and can be set with ``HARQ_MGR_SEED``. On this RTL the test passed at
the fixed seeds and at ``HARQ_MGR_SEED`` 1 to 12.

An APPEND is expected from the rule under
Quotas with the counts of the testbench's own model and the quota it drove in
the decision cycle. The stored columns of a
COMBINE are accepted for the flags of the completed jobs plus those of any
set of writing jobs whose completion has not appeared on ``done_*``, because a
job sets its flags in its own completion. Either action is
accepted only for a reservation presented before the completion of the last
job on a parked chain of its queue has appeared on ``done_*``, and only when
the pages of that chain decide it. In every cycle the parked-chain slots in
use must not exceed the chains of the model that still have a job whose
completion has not appeared on ``done_*``, so a slot must be free in the
cycle after that completion appears.

``make unit-harq_mgr-quota_change`` runs the same testbench at 64 and 1,024
pages for 600,000 cycles of random traffic on queues 0 to 3, with injected
read and write errors in the last 200,000, and then flushes every queue. The
quotas of queues 1 to 3 are written in about 3% of the cycles each and in
every cycle of stretches of 50 to 400 cycles, which begin about once in 500
cycles. Half of the values written lie from 6 pages below to 14 above the
queue's count in the model, and the rest from 0 to 60. The action of every
reservation is checked as above against the quota of its decision cycle, so no
APPEND may take a queue beyond that quota and no reservation that fits in it
may be refused for it. The test also requires more than 10 refusals and more
than 10 APPENDs whose outcome the quota of the cycle before the decision would
have reversed. At the fixed seeds it counted 121 and 117 such refusals and 98
and 120 such APPENDs at 64 and 1,024 pages, and it passed at ``HARQ_MGR_SEED``
1 to 6.

A directed case floods the pool. It builds a chain on each of the 16
processes of queue 15 (400 pages each at 8,192 pages, 50 at 1,024 and 2 at
64) with a quota of exactly those pages, and a two-page chain on each of
processes 1 to 6 of queue 5. It flushes queue 15, and every page of the
flushed chains must be free 49 cycles later. It then presents two rounds of
new-data reservations on processes 1 to 6 of queue 5, the first once those
49 cycles have passed. The write-back of the
first job is held, so the first round detaches chains with no job in flight
and the second round parks six chains. The write-back of the new transport
block of queue 15 is held as well, because its completion and end would
otherwise be served ahead of a waiting reservation. Every reservation must be answered
within P + 7 cycles of being presented (9 cycles here), and a new transport
block of queue 15 must get APPEND right after the flush. Once the write-back
is released every slot must be free, and the counts and the free pages must
match the model. A second directed case gives queue 8 a quota of 20 pages,
ends a transport block of two 10-page blocks on process 0 with ``crc_ok``,
and reserves a transport block of two 10-page blocks with new data on
process 1 at once, and both blocks must get APPEND. A third case detaches a
chain while the chain before it on the same process is still parked, and the
four-page block allocated after both chains are free must get four distinct
pages. At 64 pages a fourth case puts every page of the pool in a chain, 20
of them on process 0 of queue 6 with a quota of 20, and sends new data on that
process with the free list empty and then holding one page. Both blocks of
the new transport block must get APPEND. A fifth case holds the end with
``crc_ok`` of a one-block transport block of queue 8 and the acknowledgements
of six one-page write-backs of 8-page blocks of queue 7. It presents a
retransmission of block 0 of the same process once the acknowledgements are
released and the end about 8 cycles later, while the six completions are
still served. The end must be served first, so the retransmission gets APPEND.
After each case the counts of the queues must equal the pages of the
model's chains, the free pages must equal the rest of the pool, and no
written page may belong to two chains. The assertions ``pop_of_free_page``
and ``join_of_held_chain`` of ``gdr_harq_chain`` follow every chain in a copy
of the next-page table in simulation and check that no page is handed out
while held and that a joined chain has exactly its page count of held pages
and ends at its tail.

A second part of the same test reports every job to ``ahead_*`` as it is
posted and to ``gone_*`` as it is reserved or skipped, so the prefetch buffer
is used, with storage latencies up to 30 and 400 cycles, backpressure, flushes
and a reset in mid traffic. The prefetch data of every job is checked against
the soft bits stored when its header is sent, as for the card-memory path. The
part also runs rv0, rv2 and rv3 of one code block with rv3 posted before rv2
has completed (written masks 0xF and 0x7F), checks the buffer occupancy
against its 24 pages in every cycle, requires more than 100 prefetches served
from the buffer, and requires an empty buffer after every final flush. A
directed case holds the reservations while queue 10 reads two blocks of 10
pages ahead, queue 11 then needs 10 pages and queue 12 needs 2. The buffer
must reach 22 pages within 1,000 cycles, so the small block passes the waiting
one, and once reservations resume every job must complete within 40,000
cycles with at least three jobs served from the buffer. A second directed
case reads a block of 4 pages ahead at a fixed latency of 400 cycles, reserves
its job and then raises ``flush_active_i`` of its queue. The header must carry
a zero mask while the 4 pages stay held, the next entry must take 4 other
pages and be served from the buffer with correct data, and the buffer must
return to zero pages once the reads of the dropped entry are back. A third
directed case sets the deficits of queues 9, 10 and 11 to 8,000, -500 and
-2,800, gives every job an estimate of 1,000, holds the reservations and posts
four retransmissions on each queue, of 1, 2 and 4 pages. By the pick rule
queue 9 takes four entries, queue 10 three and queue 11 one, so the buffer
must reach 14 pages and stay there for 2,000 cycles (round-robin picks would
hold 17), every queue must have an entry with reads issued, and at least 8
jobs must be served from the buffer once reservations resume. A fourth
directed case withholds the write-back of rv2 of a 4-page block of queue 4
after its reservation, holds the reservations, and posts rv3 of the same block
and then four 4-page retransmissions on queue 12. rv3 waits in step 1, and the
buffer must still reach 16 pages (queue 12's four entries) within 3,000
cycles. Once the write-back and the reservations resume, all four of queue
12's jobs must be served from the buffer, counted on ``ahead_hit_o`` by the
job whose header was sent last. The random traffic of this part moves the
deficits of its queues every 500 cycles on average, and the estimates of its
jobs differ. Random read errors are not injected in this part, because the
testbench cannot tell which job a read ahead of dispatch belongs to. Three
directed cases plan their errors on a known page instead.

* Three 4-page retransmissions of queue 14 are read ahead at a fixed latency
  of 400 cycles, and the second burst (words 32 to 63) of page 3 of the first
  returns with ``error`` set 200 cycles late, after page 0 of that job has
  been sent. The job must receive the failed words as zero, complete with
  ``error`` = 1 and ``stored`` = 0 and write nothing, and the next block of
  its process must get APPEND. The two jobs behind it must receive the soft
  bits of their own blocks, and all three must be served from the buffer.
* The first burst of page 1 of a 4-page entry of queue 13 fails, and every
  read of the entry returns before its job is reserved. The job must be
  served from the buffer with the failed words as zero, complete with
  ``error`` = 1 and ``stored`` = 0 and write nothing. No read of its pages may
  follow the reservation, and the next block of its process must get APPEND.
* A retransmission of queue 11 whose block has four written pages is
  reported on ``ahead_*`` with ``harq_en`` clear, as ``gdr_core`` reports a
  job whose status is not ``OK``, and leaves on ``gone_*`` without a
  reservation. No read of its pages may be issued, and the 2-page job behind
  it must be read ahead with exactly two reads.

Assertions in
``gdr_harq_ahead`` and its units check that every buffer page is free or held
by exactly one entry, that returned words land only in pages held by an entry
with reads outstanding, that a page is sent only after all its words have returned, that
the entries counted per queue match the entries held, that the picked
estimates of a queue never fall below zero, and the stability of the data
channel under backpressure.

``make unit-harq_backend`` runs the SRAM back end at 128 and 1,024 pages and
the AXI back end against a C++ AXI slave with latency up to 400 cycles,
backpressure and SLVERR and DECERR responses, checking every burst for its
length, the 4 KiB boundary and the outstanding limits. It measures the read
rate with an always-ready consumer over 8,000 cycles, which must exceed 0.97
words per cycle for the SRAM. The AXI back end is measured three times with
latencies of 200 to 400 cycles, drawn per burst and returned in order. The
base of the first two windows is 0x5A0 bytes past a 4 KiB boundary, and the
third window moves it to a 1 KiB boundary once every access has completed.
The first window reads the test's usual mix, in which 30% of the reads start
at a random word of the page and 20% end at a random word. The other two read
whole pages, as the manager does.

.. list-table:: AXI read rate at the fixed seed (``make unit-harq_backend``)
   :header-rows: 1

   * - window
     - beats per burst
     - words per cycle
     - floor
   * - mixed reads, base 0x5A0
     - 22.5
     - 0.904
     - 0.9
   * - whole pages, base 0x5A0
     - 25.9
     - 0.970
     - 0.93
   * - whole pages, base 0x400
     - 32.0
     - 1.000
     - 0.99

In every window the test also requires at most two empty slot cycles per
burst, plus two for the window edges, and in the third every burst must have
32 beats. The mixed reads fall
short of one word per cycle because their short bursts leave about 360 words
in flight, and no split within the AXI rules gives fewer bursts. Their rate
moves with the seed. ``HARQ_BACKEND_SEED`` sets the testbench seed, and over
seeds 0 to 40 the mixed rate ranged from 0.882 to 0.942 and missed its floor
on 15 seeds. On the same seeds the whole-page rate at base 0x5A0 ranged from
0.939 to 0.978, and the rate at the 1 KiB base was 1.000 on every seed.

``make unit-harq_sram`` drives the SRAM back end alone at 128 and 1,024 pages
and checks every read word against the rule above, kept as a list of the
writes to each address with the cycles in which they were accepted. A word
must equal the last write accepted no later than its request, or a write
accepted after the request and before the word was returned. The test reads a
word written by the first beat of a run at distances from 4 cycles before to
8 cycles after the beat on each of the 16 banks, reads a page beside a run in
the same bank order so that reads slip, and reads a page one cycle behind the
run that writes it. It stalls the consumer for 300 cycles under four 64-word
reads and then takes a word in about one cycle in seven, requires
``rd_data_o`` to hold while stalled, reads across the end of the pool, writes
two runs beyond it that must leave the words they would alias unchanged, and
ends with 64,000 cycles of reads and writes on four pages. The first word of
an idle read must arrive within seven cycles and every acknowledgement within
two cycles of its last beat.
