Queues
======

The queue manager (``gdr_queue_mgr``) keeps 16 queues. Each queue has a
descriptor ring, written by software and read by the block, and a completion
ring, written by the block and read by software. In the look-aside build both
rings are in host memory. In the inline build each queue has 32 descriptor
slots and 32 completion entries on chip, reached through the register
windows. The registers are listed in :doc:`interface`.

.. list-table:: Sub-units
   :header-rows: 1

   * - unit
     - contents
   * - ``gdr_queue_fetch``
     - descriptor buffers of four per queue, host reads (LA) or on-chip ring
       reads (IN), hand-over to the parser
   * - ``gdr_queue_ring``
     - on-chip descriptor and completion rings and their register windows,
       posted-slot lookup (IN)
   * - ``gdr_irq_coalesce``
     - completion interrupt of one queue, one instance per queue

Indices
-------

Ring indices are free-running 16-bit counters. An index i refers to ring
position i mod R, where R is the ring size.

.. list-table::
   :header-rows: 1

   * - index
     - written by
     - meaning
   * - ``desc_pi``
     - software (doorbell)
     - one past the last posted descriptor
   * - ``desc_ci``
     - block
     - the next descriptor to fetch
   * - ``cpl_pi``
     - block
     - completions written into the ring
   * - ``cpl_ci``
     - software
     - completions consumed

In the look-aside build the descriptor ring holds 2^``desc_ring_log2``
descriptors of 64 bytes at ``desc_base`` and the completion ring
2^``cpl_ring_log2`` entries of 16 bytes at ``cpl_base`` (log2 values above 16
act as 16). In the inline build both sizes are 32 and the log2 fields are
ignored.

Software must keep ``desc_pi - desc_ci`` at most the descriptor ring size. On
a descriptor ring of 2^16 entries it must keep fewer than 65,536 descriptors
posted ahead of ``Q_DESC_CI``, because a full ring of that size reads as
empty. In the inline build software must not rewrite a descriptor slot before
the completion of the descriptor in it has been written.

``Q_RING_CFG`` and the ring base registers (``Q_DESC_BASE_*``,
``Q_CPL_BASE_*``) of a queue may be changed only while the queue is disabled,
``desc_ci`` equals ``desc_pi`` and the completion of every fetched descriptor
has been written. The fetch limit is formed from the ring sizes a few cycles
before the read request takes its address from the registers, and a
completion takes its address when it is written. A change with descriptors
posted or outstanding can therefore make a read run past the end of the new
ring, or write a completion counted in the old ring into the new one.

Fetch rule
----------

A descriptor is fetched only while all of the following hold:

* the queue is enabled and not flushing;
* ``desc_ci`` differs from ``desc_pi``;
* fewer than 32 jobs of the queue are fetched and not yet written to the
  completion ring;
* a completion entry is free to reserve, that is
  ``(cpl_pi - cpl_ci) + outstanding`` is below the completion ring size,
  where outstanding counts the jobs fetched and not yet written.

A completion ring of 2^16 entries counts as 65,535 entries in this rule, so
it holds at most 65,535 unconsumed entries. With 16-bit indices a ring of
65,536 unconsumed entries would read as empty, and the next completion would
be written over an unconsumed entry.

The reservation is taken at the fetch, so a queue whose software stops reading
its completion ring stops fetching once the ring is full and no other queue is
affected. ``desc_ci`` advances when the fetch is issued. The permission is
evaluated from registered state, so a change of enable, a doorbell or a
consumer update takes effect for fetches one or two cycles later. A flush
request blocks fetches of its queue in the same cycle.

Each queue has a buffer of four fetched descriptors. The buffers are handed to
the parser round robin over the queues with a non-empty buffer, at up to one
descriptor per cycle. The job identity is ``{queue, desc index mod 32}``.

In the look-aside build a queue has at most one read request in flight. A
request reads 1 to 4 consecutive descriptors (2 to 8 beats of 32 bytes) from
``desc_base + 64 (desc_ci mod R)``, never past the end of the ring, and its tag
is the identity of the first descriptor. The beats of one request return in
order. An error response on either beat of a descriptor marks that descriptor
with a bus error, and the parser completes it with ``ERR_DESC_BUS``. The
queue's ``DESC_RD`` error bit is set when the descriptor is handed to the
parser. In the
inline build one descriptor is read from the on-chip ring per cycle.

Completions
-----------

Completions arrive from the output packer in submission order for each queue.
The queue manager fills in the ring index of the descriptor, counts the
statistics as the entry leaves its first stage and writes the entry at
position ``cpl_pi`` (plus the writes in flight) of the queue's completion
ring.

In the look-aside build an entry is written as one 32-byte beat to
``cpl_base + 16 (position mod R)`` rounded down to 32 bytes, with the 16 byte
strobes of its half, and the writes of one queue are issued in order. The
half is bit 0 of the position mod R, so a ring of one entry always takes the
lower half. The entry
counts as written, and ``cpl_pi`` advances, when the write response returns.
An error response advances ``cpl_pi`` as well, is counted in ``S_ERRORS``
and sets ``CPL_WR`` in the queue's ``E_STATUS``, so the ring stays in step,
the queue keeps running and software learns which queue lost an entry. In the
inline build the entry is written into the on-chip ring one cycle after
acceptance and ``cpl_pi`` advances in the same cycle.

Posted slots (inline build)
---------------------------

The ingress asks whether a descriptor slot is posted (``slot_lookup_*``). The
answer is combinational from registers: ``slot_lookup_posted_o`` and
``slot_lookup_gen_o`` follow ``slot_lookup_queue_i`` and ``slot_lookup_slot_i``
in the same cycle.

Slot s of queue q is posted while it holds a descriptor whose index i
satisfies ``oldest <= i < desc_pi``, where oldest is the index of the oldest
descriptor of the queue whose completion is not yet written. A slot becomes
posted in the second cycle after the doorbell event that posts it and stops
being posted in the cycle after its completion is written. While the queue is
flushing, no slot of it is posted, and the descriptors that a flush drops are
never posted again.

``slot_lookup_gen_o`` is the generation field (word 7, bits 7:0) of the slot,
taken from a shadow copy that every window write of word 7 updates. A window
access is registered where the rings are stored and performed in the next
cycle, so the shadow copy changes in the second cycle after the register file
presents the write, and a window read answers one cycle after that. A new
window access is taken once the previous one has answered.

Flush
-----

Writing 1 to bit 1 of ``Q_CTRL`` (or to bit 0 of ``CTRL`` for every queue)
starts a flush:

1. ``flush_active_o[q]`` rises and the flush-done bit clears. Fetch stops.
2. ``desc_ci`` is set to ``desc_pi`` and follows it while the flush lasts, so
   posted descriptors that were not fetched, including those of doorbells
   during the flush, are dropped without a completion.
3. Jobs already fetched complete through the normal path. A job that the
   output packer releases while ``flush_active_o[q]`` is high writes no output
   and completes with status ``FLUSHED``, unless it was retired without
   dispatch, which keeps the status it was retired with (:doc:`output`, Errors
   and flush). A job released before the flush keeps its own status. A HARQ
   write-back whose first beat was accepted before ``flush_active_o[q]`` rose
   finishes, and later ones are suppressed (:doc:`interface`, HARQ-stored
   flag).
4. Once no job of the queue is outstanding and ``harq_idle_i[q]`` is high,
   ``flush_free_o[q]`` pulses for one cycle while ``flush_active_o[q]`` is
   still high.
5. In the next cycle ``flush_active_o[q]`` falls and the flush-done bit is
   set. Descriptors posted from then on are fetched normally, and their
   completions carry their own ring index.

The job identity of the first descriptor fetched after a flush keeps its own
ring slot, so the slots of the queue's jobs skip the dropped descriptors. Units
that follow a queue's jobs by ring slot restart at that job.

A flush request during a flush restarts it.

Interrupts
----------

``irq_o[q]`` is a level, the OR of the completion interrupt and the error
interrupt of the queue. The error interrupt follows ``E_STATUS`` and
``E_IRQ_EN`` (see :doc:`interface`).

The completion interrupt is set when the number of unconsumed completions
``cpl_pi - cpl_ci`` reaches ``irq_count`` (count zero turns this off), or when
the age reaches ``irq_timer`` (timer zero turns this off). The age counts the
cycles since the ring left the empty state or since the last change of
``cpl_ci``, whichever is later. Every unconsumed entry was written in or
before that cycle, so the timer never fires before the oldest unconsumed entry
has waited ``irq_timer`` cycles. The timer condition is not evaluated in a
cycle in which ``cpl_ci`` changes. Once set, the completion interrupt stays
high until software makes ``cpl_ci`` equal ``cpl_pi``, and it falls in the
cycle after that.

Statistics
----------

The counters of :doc:`interface` count every completion accepted from the
output packer, including malformed and flushed jobs. A completion accepted
in cycle c enters the first stage in cycle c+1 and is counted in the value
read from the cycle after it leaves that stage. In the inline build it leaves
at once, so the count appears in cycle c+2.

In the look-aside build a completion passes through three stages: the first
stage, an address stage and the write stage, which presents the request and
the data to the write engine. The write stage can take a new entry in a
cycle in which it is empty, or in which the request and the data it holds
have each been taken, in that cycle or earlier. The address stage passes its
entry on in every cycle in which the write stage can take it, and the first
stage passes its entry on in every cycle in which the address stage is empty
or passes its own entry on. Without stalls of the write engine the count
again appears in cycle c+2.
A completion write error response (look-aside build) taken in cycle c is
counted in ``S_ERRORS`` from cycle c+1. A read never returns a value other
than the count before or after an update.

``S_COMPLETED``, ``S_ERRORS`` and ``S_HARQ_NOT_STORED`` are each kept as two
16-bit halves. A flag registered while the low half is about to reach all
ones carries into the upper half at the next count, so the late count
enables of the completion path never drive a carry chain longer than 16 bits.
An assertion compares every flag with its low half in simulation, and
``unit-queue_mgr-stats_carry`` drives every counter of every queue across
each multiple of 65,536 with counts in consecutive cycles
(:doc:`verification`, Queue manager unit test). ``S_CYCLES`` is one 32-bit
adder.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - a doorbell and a flush request of the same queue in one cycle
     - the producer index moves and the posted descriptors are dropped
   * - a doorbell in the cycle of ``flush_free_o``
     - dropped, because the queue is still flushing
   * - a fetch and a flush request of the same queue in one cycle
     - the fetch is not issued
   * - a completion accepted and a write response of the same queue in one
       cycle (look-aside build)
     - both take effect; the outstanding count changes by their sum
   * - a window read of a descriptor and a fetch from the on-chip ring
     - the window read goes first and the fetch waits one cycle
   * - a window write to a slot that is posted and not yet fetched
     - the fetch may read the old or the new words; software must not do
       this
   * - a software consumer update and a completion write in one cycle
     - both take effect; the interrupt follows the new indices in the next
       cycle
   * - descriptors of several queues ready for the parser
     - handed over round robin; the order across queues is free

Verification
------------

``make unit-queue_mgr`` runs both builds against a reference of the rules
above: random traffic on every queue, a queue that stops reading its
completions, a flush with a doorbell during it, a disabled queue, and a long
run with random flushes and back-pressure, ending with completions offered in
every cycle while the write engine stalls. The statistics are compared in
every cycle with the rule above. In the look-aside build completion
writes and descriptor fetches receive error responses, and the error events
are compared per queue. Queue 1 of that build has a completion ring of one
entry, and every completion write is checked to lie inside its ring. Software consumes a ring wholly or in part, and the
interrupt level is compared in every cycle with the reference, whose age
restarts at every change of the consumer index.

``make unit-queue_mgr-cpl_ring_full16`` runs the look-aside build with
completion rings of log2 16, 31, 15 and 0 that software never consumes. The
two queues with completion rings of 2^16 entries have descriptor rings of
2^16 entries as well, and more than 65,536 descriptors are posted to each, at
most 65,535 ahead of ``desc_ci``. The fetch must stop at 65,535, 65,535,
32,768 and 1 entries and stay there for 4,000 cycles with descriptors still
posted. Every completion must be written at its own ring position and never
over an unconsumed entry, and the interrupt level must stay asserted from the
second cycle after the first write response. ``+seed=`` (``QUEUE_MGR_SEED``)
moves the rings to other queues and changes the bus timing.
