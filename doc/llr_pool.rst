LLR pool and stream ingress
===========================

The LLR pool (``gdr_llr_pool``) holds the channel LLRs of jobs that are not yet
dispatched, so the front end never waits on a bus or on the input stream. It
is filled by the look-aside fetch engine or by the inline stream ingress
(``gdr_stream_ingress``), and read by the front end.

``gdr_llr_pool`` keeps the chain record and chain state of every job and
decides the outcome of each beat. Five sub-units do the rest.

.. list-table::
   :header-rows: 1

   * - unit
     - contents
   * - ``gdr_pool_alloc``
     - free list of pages, next-page links of the chains
   * - ``gdr_pool_pack``
     - partial beat of every job, packing of incoming beats
   * - ``gdr_pool_store``
     - beat data RAM in two banks, chain read sequencer and output buffer
   * - ``gdr_pool_share``
     - pages in use and reserved per queue, look-aside prefetch forward
   * - ``gdr_pool_release``
     - releases from the scheduler, flush walk, record lookup of released
       chains

A beat is decided in the cycle after it is taken. Its chain state is read in
the cycle it is taken, with every update of that clock edge applied, so the
decision starts from registers. Its data is written one cycle after the
decision.

Storage
-------

The pool has ``PAGE_COUNT`` pages (512 by default) of 64 beats. A beat holds
32 LLRs of 6 bits, LLR i in bits 6i+5 to 6i. Every job identity has one chain
of pages, which holds the job's LLRs in the order they arrived, packed 32 to
a beat, so that only the chain's last beat can be partial. A page is taken
when a beat of the chain needs one, at the first beat and at every 64th beat
after it, and it is returned when its last beat has been read or when the
chain is released. A chain holds at most 64 pages (4,096 beats). After reset
every page is free.

Incoming beats of 1 to 32 LLRs are packed as they arrive. The chain's
partial beat (up to 31 LLRs) is kept per job in ``gdr_pool_pack`` and is
read when a beat is taken, with a forward register for a beat of the same
job in the next cycle. The incoming beat is shifted up by the fill of the
partial beat. When the two make a whole beat it is written to the data RAM
and the LLRs beyond it become the new partial beat. Otherwise they stay
partial. The partial beat is written to the data RAM only at the job's last
beat. A beat that overflows a partial beat opens the next chain beat, and
only an opened beat can need a page, so pages are still taken as LLRs
arrive.

The data RAM is split into an even and an odd bank by beat number. A last
beat that overflows a partial beat stores two consecutive chain beats in one
cycle, one in each bank, while every other beat stores at most one. The
second of the two can be the first beat of a new page, and a beat never
needs more than one page. The stream therefore runs at one beat per cycle
for any split with no queue in front of the RAM, and the read side reads
one beat per cycle from alternating banks.

The pages each queue holds are counted against its ``pool_share`` register.
The default share of 32 pages lets every queue hold a rate-1/3 BG1 block of
Zc 384 and the next one. Software must keep the shares of all queues within
``PAGE_COUNT``.

Writes
------

.. list-table::
   :header-rows: 1

   * - port
     - meaning
   * - ``wr_valid_i``
     - one beat; ``wr_ready_o`` is high whenever the pool is out of reset
   * - ``wr_jid_i``
     - job identity (queue and ring slot)
   * - ``wr_gen_i``
     - generation of the descriptor (inline build)
   * - ``wr_data_i``
     - 32 LLRs of 6 bits
   * - ``wr_count_i``
     - valid LLRs in the beat, 1 to 32, in the low lanes; any beat of a job
       can be short
   * - ``wr_last_i``
     - last beat of the job
   * - ``wr_error_i``
     - bus error on this beat (look-aside build)

A beat is taken in every cycle in which ``wr_valid_i`` is high. The chain
counts the LLRs of the beats it stores, saturating at 131,071, and a job of n
LLRs is read back as ceil(n/32) beats however they arrived.

The outcome of a beat depends on the state of its chain. In the inline build
the chain records the generation of its first beat.

.. list-table::
   :header-rows: 1

   * - chain state
     - beat
     - outcome
   * - no chain
     - any
     - a new chain starts with the beat
   * - open
     - same generation
     - stored
   * - open
     - other generation
     - the open chain's pages return, a new chain starts with the beat
   * - complete or being read
     - any
     - dropped
   * - released
     - generation of the released chain
     - dropped
   * - released
     - other generation
     - a new chain starts with the beat
   * - released before any beat arrived
     - generation given with the release
     - dropped, and the chain counts as released
   * - released before any beat arrived
     - other generation
     - a new chain starts with the beat

In the look-aside build a chain exists only after its prefetch request has
been forwarded. Generations are not used, and beats for a job without a
forwarded request are dropped. A job released after its request was
forwarded drops every later beat up to its last.

Overrun
~~~~~~~

A beat that needs a page overruns its chain when the queue already holds its
whole share (inline), when the chain already holds the pages reserved for it
(look-aside), when the chain holds 64 pages, or when no page is free. The beat
is dropped, and every later beat of the chain is dropped until its last beat.
A queue that overruns its share therefore loses only its own job.

Completion
~~~~~~~~~~

The last beat of an open chain completes it, whether or not the beat is
stored. Two cycles after the cycle in which that beat is taken, ``done_*``
pulses once with the job identity, the number of LLRs stored and an error
flag that is set after an overrun or a beat with ``wr_error_i``. A released
chain never reports a completion.

Release
-------

``free_*`` releases the chain of one job (``free_jid_i``) and names the
generation of its descriptor (``free_gen_i``, inline build). It takes effect
in the cycle it arrives. A beat taken in an earlier cycle has already been
applied, and a completion pulsed in the same cycle as the release belongs to
the released chain. No completion of the chain follows. The pages return to the free list
within a few cycles. A chain that is being read must not be released.

``flush_free_i[q]`` releases every chain of queue q that is not being read,
at most one ring slot per cycle, starting two cycles after the pulse. Queues
are walked one at a time, each through all 32 slots, lowest pending queue
first, and a pulse for a queue that is being walked walks it again afterwards.
A job released before any of its beats arrived is forgotten by the flush.
Releases from ``free_*`` are served first and hold the walk for that cycle.
A released chain that holds pages waits in a four-entry queue for the lookup
of its record, which takes at least three cycles, and the walk pauses while
more than two such chains wait.

Reads
-----

``rd_req_*`` names a job whose chain is complete, and it is accepted when the
read port is idle. The chain's beats follow on ``rd_*`` in order, one per
cycle while ``rd_ready_i`` is high, with ``rd_last_o`` on the final beat. The
first beat is available four cycles after the request is accepted. Each page
returns to the free list once its last beat has been read from the data RAM
into the output buffer, up to three beats ahead of the front end. The read ends
when the front end takes the beat with ``rd_last_o``. From the next cycle the
chain counts as released, so in the inline build late beats of its generation
are dropped and a beat of another generation starts a new chain.

Look-aside prefetch
-------------------

A request on ``fetch_req_*`` is forwarded on ``llr_fetch_req_*`` when the job
has no chain and the queue's pages in use plus its reserved pages plus the
job's pages, ceil(beats / 64), stay within its share. The forwarded job's
pages are reserved, each page taken by its beats is drawn from the
reservation, and what is left of the reservation returns at the last beat. A
job released before its last beat arrives keeps its chain closed until that
beat, and a later request for the same job identity waits for it. One request
is held in the output register.

The forwarded request carries the job's sparse mark in bit 0 of ``addr``,
which is otherwise zero because the address is 32-byte aligned. The mark is
set when the queue has no page in use and none reserved in the cycle the
request is taken, so no other job of the queue is in the pool or in fetch.
The LLR fetch reads sparse jobs first (:doc:`host_dma`, LLR fetch).

Beats of different jobs may arrive interleaved. Each beat goes to the chain of
its own job, and the pages of a chain are taken in the order of its own
beats, so the interleaving changes neither the reservation nor the count of
any job.

Drops
-----

``drop_o`` pulses once for every beat the pool drops, with the beat's queue on
``drop_queue_o``. The ingress pulses its own ``drop_o`` for every beat it
drops. The core adds both to the drop counter (``DROP_COUNT``), and in the
inline build it sets ``POOL_DROP`` in the ``E_STATUS`` register of the queue
of every beat the pool drops. The ingress does not report the queue of a
beat it drops (slot not posted, other generation, bad ``tkeep``), so these
beats are counted in ``DROP_COUNT`` only and set no ``E_STATUS`` bit.

Stream ingress
--------------

The ingress takes one beat per cycle from the input stream. ``tready`` is low
only while its reset is asserted, and a beat in the first cycle after release
is taken.

.. list-table::
   :header-rows: 1

   * - ``tuser`` bits
     - field
   * - 3:0
     - queue
   * - 8:4
     - ring slot
   * - 16:9
     - generation
   * - 23:17
     - ignored

One cycle after a beat is taken, its queue and slot are presented on
``slot_lookup_*``. With the default ``LOOKUP_LATENCY`` of 0 the answer is used
in the same cycle, and with 1 in the next cycle. The beat is dropped when the
slot is not posted, when the generation differs from the posted one, when
``tkeep`` is zero, or when the set bits of ``tkeep`` do not start at byte 0
without gaps. Otherwise every LLR is limited to the range -31 to 31, the lanes
above the count are cleared, and the beat goes to the pool with the number of
set ``tkeep`` bits as its count and ``tlast`` as its last flag, one cycle after
the lookup.

A dropped beat does not end a job, even with ``tlast`` set. The sender must
end every job on a beat with valid LLRs.

Software rules
--------------

Software must give a ring slot a different generation each time it reuses the
slot. A job that is retired before any of its beats has arrived, for example
a malformed descriptor, is released with its generation, so later beats of
that generation are dropped and a stream of any other generation for the slot
starts a new chain.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - a release and a beat of the same job in one cycle
     - the release applies first, and the beat follows the released state
   * - a release in the cycle after a beat of the same job was taken
     - the beat applies first and the release follows; a chain completed by
       that beat reports no completion
   * - a prefetch request and the first beat of its job in one cycle
     - the request is taken first, and the beat starts the chain against the
       new reservation
   * - a release and the completion of the same chain in one cycle
     - the completion belongs to the released chain and must be ignored
   * - a flush and a release in one cycle
     - the release is served first, and the flush continues after it
   * - a read and a page request in one cycle
     - both proceed; a page returned by the read is free from the next cycle
   * - a read request and a release lookup in one cycle
     - the release goes first and the read request waits one cycle
   * - a prefetch request for a job whose released chain still waits for its
       last beat
     - the request waits for that beat
   * - beats of several jobs interleaved
     - each beat goes to its own chain; the order across jobs is free

Verification
------------

``make unit-llr_pool`` runs the pool with the stream ingress (inline build)
and alone (look-aside build). Every completion and its count, every beat read
back, the drops of every queue and the free pages after each case are
compared with values the testbench computes from the rules above. The inline
cases are a job read back, a share overrun, late beats of released jobs and
new generations, beats the ingress drops, a flush with open and complete
chains, two overlapping flushes of different queues, a beat of a new
generation in every cycle of a read, 6,000 rounds of interleaved traffic with
reads and releases, a reset in mid-stream, jobs released twice or flushed
before any beat, a one-beat job, and chains at the 64-page limit with the LLR
count saturated. The look-aside cases forward requests against the share,
with bus errors and releases in flight, hold a request in the output
register, drop beats of a job without a request or after its completion, and
flush a queue with a chain in every state. They also check the sparse mark of
the first job of an idle queue, of a second job behind it and of a job
forwarded after the queue's pages have all returned, and they write two jobs
of different queues in interleaved bursts of 1 to 32 beats. Both builds
also send jobs whose beats before the last carry 1 to 32 LLRs, interleaved
across queues, with last beats that end inside a page, in a new page or in
whole beats. In the inline build all 512 slots first hold a partial beat and
then take their last beats back to back, each overflowing the partial beat,
and the partial beat of a chain that a new generation replaces or that is
released must not reach the slot's next chain. Every chain read back is
compared with the sent LLRs packed 32 to a beat. Nine corner cases
run as targets of their own: a release in the cycle the first beat of the slot's next
generation is taken (``unit-llr_pool-release_reuse``), a request taken with
the first beat of its job (``unit-llr_pool-fetch_with_beat``), a one-beat job
released before its beat (``unit-llr_pool-zombie_single``), a release in
the cycle after a beat was taken (``unit-llr_pool-release_after_beat``), the
first beat of a new generation arriving while the chain released one cycle
earlier still waits for its lookup (``unit-llr_pool-release_pending``), the
same with the new job released two cycles later
(``unit-llr_pool-release_pending_new``), a release in the cycle after a
chain's last beat (``unit-llr_pool-release_after_last``), the next job of a
slot released before any beat after the chain before it was read to its end
or released while open or complete, followed by its late beats up to its last
and a stream of the generation after it (``unit-llr_pool-release_after_read``),
and the same release in the first cycle after the read ends
(``unit-llr_pool-release_read_end``). Both failed on the pool before its
release took the state of a read finishing in the same cycle and made a
released chain's slot stale for the new generation, because the late beats
of the released job were stored as a new chain.
Assertions check that the state a beat reads when it is taken is the state
of the next cycle, that pages are conserved, and the handshakes between the
sub-units.
