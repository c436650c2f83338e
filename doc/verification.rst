Verification
============

The top-level testbench is a C++ harness around a Verilator model of one top,
``gdr_top_la`` or ``gdr_top_in``. It plays host software and the bus slaves
around the block, posts descriptors, checks every completion against the
reference model in ``dv/model`` and measures the targets. Expected values
always come from the model. The harness drives and checks the design through
its ports. The test ``flush_busy`` and the throughput run also watch a few
named nets of ``gdr_core`` (see Probes), the first to find the moment it
needs.

The model is driven in submission order per queue. It decodes each job when
its completion arrives, so a decision that depends on timing in the design
(a HARQ page reservation that is refused, a transport-block end served before
a later job of the process) is taken from the completion and checked for
plausibility instead.

Harness
-------

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``gdr_sim``
     - clock, reset, agents, watchdog, design assertion counting, failures
       and named misses
   * - ``gdr_dut_la``, ``gdr_dut_in``
     - wrappers that copy port structures to and from the Verilator model
   * - ``gdr_axi_mem``
     - AXI4 slave memory for both masters of the look-aside build
   * - ``gdr_reg_bus``
     - AXI4-Lite and APB drivers with blocking register access
   * - ``gdr_stream``
     - input stream source and output stream sink of the inline build
   * - ``gdr_stimulus``
     - transport blocks, LDPC encoding through the model, rate matching,
       AWGN LLRs
   * - ``gdr_env``
     - host software: queue setup, rings, doorbells, completions, flush,
       scoreboard and end-of-test checks
   * - ``gdr_tests``, ``gdr_traffic``
     - directed and random tests, vector runs and the flood run
   * - ``selftest/gdr_selftest.cpp``
     - the bus models checked against C++ stand-ins for the design

Every cycle has two phases. Agents drive their inputs, the model settles
combinationally, and agents then sample the ports. A handshake seen in the
sample phase completes at the following rising edge. The model starts from
random state (``+verilator+rand+reset+2``, seeded by ``--seed``), and
``rst_ni`` is first driven high and then low so that its fall is an event.

A design assertion that fires fails the test at that cycle. The watchdog
fails a run after ``--watchdog`` cycles (50 million by default), and every
wait for a completion, a register response or a flush has its own time-out.

Verilator 5.052 shares the ``$past`` state of an assertion placed in a
generate loop across the iterations of the loop. The handshake-hold checks
inside the generate loops of ``gdr_axi_rd`` and ``gdr_out_slots`` are
therefore written as registered checks instead of the assertion macro.

Bus models
~~~~~~~~~~

The AXI4 memory serves both masters of the look-aside build. Reads are
answered after ``--latency`` cycles and writes acknowledged ``--latency``
cycles after their last beat. Read data of different IDs are interleaved
beat by beat at random while each ID stays in order. With ``--backpressure
P`` every ready of the slave is low with probability P in each cycle, R and B
have gaps with the same probability, and latencies get up to one eighth
extra jitter.
A write reaches memory when its response is taken, and a read takes its data
when its address is accepted, so a read never sees a write that was not
acknowledged. Error rules answer chosen bursts of an address window with
``SLVERR`` or ``DECERR``, or chosen read beats of the window alone, while the
other beats of their burst carry data with ``OKAY``.

The memory fails the test when a burst is not INCR of 32-byte beats, is
longer than 32 beats, crosses 4 KiB, starts unaligned, has a nonzero
``AxLOCK``, ``AxCACHE``, ``AxPROT`` or ``AxQOS``, or leaves the buffers the
test set up (descriptor rings and LLR buffers are read only, completion rings
and output buffers write only). It also fails on more than 16 reads or 16
writes outstanding, a wrong ``WLAST``, a payload that changes or a valid that
drops while waiting for ready, and any valid or ready high during reset or in
the two cycles after it. The check starts at the first clock edge of a reset,
because a flop whose reset net starts low from random state sees no falling
edge in Verilator and takes its reset value at that edge. The AXI4-Lite and APB drivers and the stream models
check the same reset rule on their ports.

The input stream source sends each job's LLRs no earlier than the second
cycle after its doorbell, in job order, beat-interleaved at random, or round robin over
queues, with random idle cycles. Beats are whole except the last of a job,
unless a test gives the LLR count of every beat or asks for counts of 1 to
32 drawn at random. ``tready`` low outside reset fails the test.
The output stream sink applies random backpressure and checks that chunks
are not interleaved, that ``tkeep`` is a run of low bytes and full inside a
chunk, that ``tlast`` ends a chunk and that reserved bits are zero.

Probes
~~~~~~

``dv/harness/gdr_probes.vlt`` makes these nets of ``gdr_core`` readable from
C++ without changing the design: the engine start and done handshakes with
their job identities, the HARQ reservation and its action, the prefetch header
and data handshakes, the descriptor handshake to the parser and
``flush_active``. Where the core has them, ``harq_prefetch_pending`` and
``harq_prefetch_pages`` of the prefetch ahead of dispatch are read as well.
The harness decodes the job identity from the leading field of each packed
struct, and the test fails when an engine reports a job done that the probes
did not see start.

``dv/harness/gdr_latency_probe.sv`` is bound into ``gdr_sched`` and reports
the events of every job to the harness through DPI: taken from the parser,
LLR completion, read as its queue's head, eligible, dispatched, loaded,
started and done, with its engine. The LLR completion is taken after the
scheduler has dropped a stale one, and eligibility counts only while the head
is valid, because the registered eligible bit stays high for one cycle after
a take, when the head slot already names the next job. The harness adds the
descriptor handshake to the parser and, in the inline build, the first and
last beat of each job on the input stream, both sampled at the ports. The
scheduling tests and the flood run split latency and count engine cycles
from these events (see Latency split), and ``tb_reverse`` takes the order in
which the engines finished the code blocks of a transport block.

Scoreboard
~~~~~~~~~~

Host software polls a queue when its interrupt is high and every 2,048
cycles otherwise. When a poll finds at least the coalescing count of
unconsumed completions, ``irq_o`` of the queue must be high. Each completion is matched to the oldest job of its queue
and compared with the model in tag, queue, ring index and status. For
``OK`` it also compares iterations, converged, HARQ-stored, the code-block
CRC flag, ``tb_last``, the transport-block CRC flag on the last block and a
nonzero cycle count. A job that was never dispatched must report
HARQ-stored, converged, the code-block CRC flag, iterations and cycles as
zero, and ``FLUSHED`` and ``ERR_HARQ_BUS`` must report the code-block CRC
flag clear.

When a transport block ends with every code block ``OK``, its bytes are
compared with the model: in host memory at the output address (look-aside),
or as the concatenation of its chunks on the output stream (inline), where
every chunk must also carry the tag, status and CRC flags of its completion.
A block that writes no output abandons the rest of its transport block, and
no chunk is expected for it.

A HARQ refusal taken from a completion fails the test when the queue had
pages to spare in its quota and the free pool, unless the test runs several
transport blocks of one queue at once (vector and flood runs). A HARQ-stored
flag that takes a queue beyond its quota always fails. Error responses
injected on the host master are attributed by address: descriptor fetch
(``ERR_DESC_BUS``), LLR fetch (``ERR_LLR_BUS``), output write
(``ERR_OUT_BUS``) and completion write, whose entry is lost and counted in
``S_ERRORS``. An error on the HARQ master is attributed to the only HARQ job
in flight.

In the look-aside build every completion write must arrive at ring position
``cpl_pi`` mod R of its queue, at ``cpl_base`` plus 16 times the position
rounded down to 32 bytes, with the 16 strobes of its half. Consumed
completion entries are overwritten with a fill pattern, so an entry read after ``Q_CPL_PI`` moved but never written
fails. When the test ends, ``S_COMPLETED`` and ``S_ERRORS`` of every queue
must equal the totals of the completions, and so must ``S_HARQ_NOT_STORED``
and ``S_CYCLES`` when no completion was lost, ``FREE_PAGES`` must equal the
pages the model does not hold, every expected chunk must have arrived and no
AXI transfer may be outstanding.

Commands
--------

``make test VARIANT=la`` (or ``in``) builds ``build/<variant>/gdr_harness``
from ``rtl/gdr_la.f`` (or ``rtl/gdr_in.f``) with ``--assert``,
``--x-assign unique``, ``--x-initial unique``, the lint waivers and C++
``-O2``, and runs the unit tests and the top-level targets below through
``scripts/run_suite.py``.
``make harness`` builds the harness of ``VARIANT`` alone, and ``make
harness-selftest`` builds and runs the bus-model self-test.

.. list-table::
   :header-rows: 1

   * - command
     - function
   * - ``gdr_harness --list``
     - lists the tests of the build
   * - ``gdr_harness --test NAME``
     - runs one test
   * - ``gdr_harness --vectors FILE --queues N --weights W0,W1,...``
     - posts every job of a vector file, each transport block on one queue
       and one HARQ process of its own, a retransmission after the
       transmission before it has completed
   * - ``gdr_harness --fair --flood-queue Q --offered X --blocks N``
     - the flood run below
   * - ``gdr_harness --throughput MIX``
     - one job mix of the throughput run below, with ``--blocks``
   * - ``gdr_harness --bler --model-only --snr A:STEP:B --blocks N``
     - BLER of the fixed-point model and the floating-point reference for
       every configuration of the target, or for one configuration chosen
       with ``--bg``, ``--rate`` (0.5 by default), ``--qm`` or ``--harq``
       (rv0 and rv2 combined), see BLER below

Common options are ``--seed``, ``--latency`` (AXI read and write latency in
cycles, 20 by default), ``--backpressure`` (0 to below 1), ``--watchdog``,
``--verbose`` (one line per job and completion) and ``--keep-going`` (report
every failure instead of stopping at the first). A run prints one PASS or
FAIL line and a line per queue with its completions and the transport
blocks compared, and exits with 1 on any failure. A measured figure outside
its target is printed as a named miss and does not stop the run (see Known
failures).


Flood run
~~~~~~~~~

All queues of the run have weight 1. The flooding queue posts maximum BG1
decodes (Zc 384, every layer, early termination off) at ``--offered`` times
its share of the two engines, and the other seven post BG1 blocks of Zc 384
with fewer active layers at exactly their share, counted with the parser's
per-iteration estimate. Each queue sends its blocks periodically from a
random phase, and the number of blocks is split in proportion to the
offered loads. One weight-1 queue first runs 20 blocks alone to measure its
latency. Latency runs from a block's arrival in software to its completion.

For each queue the run prints its share of engine cycles over the arrival
window, the fraction of its demand served within the window, its p50 and
p99 latency and its latency split (see Latency split). In the inline build
the LLR source serves the queues in turn, one beat each. The run misses
``share`` when a weight-1 queue gets less than 95% of its demand or of its
weighted share of engine cycles (whichever is smaller), counted over the jobs
that arrived at least one latency budget before the end of the window, and
misses ``p99_latency`` when a weight-1 queue's p99 latency is more than one
maximum BG1 decode above the alone p99. It fails when a job of a weight-1
queue does not complete ``OK`` with its soft bits stored, when an input beat
was dropped (inline build) or when a job has no complete set of scheduling
events.

Latency split
~~~~~~~~~~~~~

The time from a job's arrival to its eligibility is split into stages that
add up. A stage ends at its own event or at the end of the stage before it,
whichever is later.

.. list-table::
   :header-rows: 1

   * - stage
     - ends when
   * - ``held``
     - the descriptor is written (the flood run keeps an arrival in software
       while its queue has its limit of jobs in flight, and the inline build
       writes a descriptor in 80 cycles over APB)
   * - ``doorbell``
     - the doorbell write completes
   * - ``fetch``
     - the queue manager hands the descriptor to the parser
   * - ``parse``
     - the scheduler takes the parsed job
   * - ``queued``
     - the job is read as its queue's head, so this is the wait behind the
       queue's own earlier jobs
   * - ``head_llrs``
     - the LLR completion reaches the scheduler
   * - ``head_elig``
     - the head is eligible

The LLR path is printed beside them: ``beat_wait`` from the doorbell to the
first beat taken, ``beats`` from the first to the last beat and ``pool`` from
the last beat to the LLR completion (inline build), and ``bell_llrs`` from the
doorbell to the LLR completion (both builds). The time from eligibility to
completion is split into credit wait, bank wait, load, loaded to start,
decode and readout. Every part is printed per queue as p50/p99. A scheduling
test fails when a job lacks the fetch, parse, head or LLR completion event,
and the flood run counts such a job as unsplit.

In ``sched_short_long`` the LLR source serves the queues in turn, one beat at
a time and the oldest job of each queue first (``round_robin``), as a
demapper serving several cells would. The random mix of ready jobs
(``interleave``) was not chosen, because it gives a queue beats in proportion
to its pending jobs rather than one turn per cell. The flood run uses the same
source. ``sched_short_long_ordered`` (inline build) keeps the source used
before, which sends whole jobs in posting order. The runs below used seed 1
(``make top-in-sched_short_long top-in-sched_short_long_ordered
top-la-sched_short_long``).

.. list-table::
   :header-rows: 1

   * - result
     - IN, ordered
     - IN, in turn
     - LA
   * - share of the short queue
     - 10.3%
     - 49.9%
     - 50.0%
   * - short queue, posting to eligible, p50/p99
     - 23,965 / 34,555
     - 4,749 / 6,083
     - 5,037 / 6,530
   * - of which ``queued``
     - 23,927 / 34,517
     - 4,711 / 6,045
     - 4,976 / 6,469
   * - of which ``head_llrs``
     - 0 / 34
     - 0 / 0
     - 0 / 0
   * - short queue, ``beat_wait``
     - 224 / 2,738
     - 22 / 42
     -
   * - short queue, credit wait
     - 378 / 10,254
     - 378 / 1,012
     - 382 / 1,016
   * - short queue, loaded to start
     - 262 / 9,988
     - 262 / 262
     - 262 / 262

The time to eligible is ordinary queueing in every run. Doorbell, fetch and
parse take 36 cycles (IN) and 63 (LA) at the median, and each queue holds 16
or 5 jobs, so a job waits for the earlier jobs of its queue at the rate the
queue is served. With the ordered source the short queue loses its share in
the first 5,000 cycles. Its first job posted after the five long jobs had
3,960 long beats ahead of it, and while the short queue had no eligible head
(cycles 3,747 to about 5,300) the long queue dispatched three jobs and took
both engines and both spare banks. The low share then persists. From cycle
48,700 on the long queue's engine deficit stays at its lower limit (-33,792)
through every dispatch, two jobs about 345 cycles apart in every 11,835
cycles, while the short queue holds credit and an eligible head but is not
admitted at its slot limit of four, and its loaded jobs wait up to 9,988
cycles to start (:doc:`design_review`, R6-1). The deficits were
read once with a local copy of the probe that prints them at every dispatch.
``sched_short_long_ordered`` fails and is listed in
``dv/known_failures.txt``.

The flood runs split as follows (``make top-in-fair top-la-fair``, 240
blocks, seed 1). The table gives the range over the seven weight-1 queues of
p50 / p99 in cycles. Doorbell, ``queued`` and ``head_elig`` take 6, 2 and 2
cycles in both builds, and parse takes 26.

.. list-table::
   :header-rows: 1

   * - part
     - IN
     - LA
   * - ``held`` (descriptor writes)
     - 80 / 80
     - 0 / 0
   * - fetch
     - 4 / 4
     - 31 to 47 / 31 to 68
   * - ``head_llrs``
     - 652 to 1,478 / 883 to 2,442
     - 689 to 2,224 / 948 to 3,014
   * - ``beats``
     - 659 to 1,476 / 877 to 2,458
     -
   * - arrival to eligible
     - 772 to 1,598 / 1,003 to 2,562
     - 756 to 2,322 / 1,015 to 3,098
   * - credit wait
     - 18 / 20 to 401
     - 18 / 22 to 71
   * - bank wait
     - 0 to 366 / 174 to 3,253
     - 0 to 850 / 400 to 3,734
   * - loaded to start
     - 443 to 1,452 / 1,867 to 3,099
     - 796 to 1,452 / 1,819 to 3,083
   * - latency
     - 5,002 to 7,108 / 6,761 to 10,125
     - 5,110 to 8,270 / 6,921 to 10,670

A weight-1 job is eligible once its LLRs are in, and its head never waits
behind an earlier job of its queue. In IN the time to eligible is the
stream itself, because the 792 beats of a job take turns with the other
queues' beats and need up to 2,458 cycles. In LA it is the LLR fetch after
parsing. The rest of the p99 tail lies after eligibility, in the bank wait
(an eligible head that finds no spare bank or output slot, or is held for
the other engine) and from load to start. Before the probe counted
eligibility only for a valid head, a job that arrived after its queue's
previous dispatch was taken as eligible at its own dispatch, so the bank
wait of those jobs was counted in the time to eligible and their bank wait
read zero.

With these probe and source changes, ``sched_short_long``,
``sched_scale_swing``, ``fair``, ``head_stuck``, ``tb_reverse``, ``weights``,
``random_s1`` and ``random_s2`` were run on both builds, and
``sched_short_long_ordered`` and ``in_interleave`` on IN. The listed known
failures failed as listed and the rest passed. The 2,000-block flood run was
not repeated.

Top-level tests
---------------

Each test runs on both builds unless the table says otherwise, with seed 1,
20 cycles of latency and no backpressure unless the target gives more.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks and cover points beyond the scoreboard
   * - ``bg2_single``
     - one queue, one BG2 code block, rv0, early termination on
     - the block decodes and its bytes are compared
   * - ``bg1_single``
     - BG1 blocks with A 1,000 and at the largest lifting size
     - both decode
   * - ``qm_all``
     - Qm 1, 2, 4, 6 and 8 on both graphs, AWGN
     -
   * - ``rv_all``
     - rv0 to rv3 as first transmissions, then rv0, rv2, rv3, rv1 combined
     -
   * - ``limited_buffer``
     - Ncb of 27 Zc (BG1) and 12.5 Zc (BG2), rv3 with E 1.5 and 2.5 times the
       transmitted span, fillers inside the window
     -
   * - ``multi_cb``
     - C of 3 (BG1) and 2 (BG2) with CRC24A, a CRC16 block, a block whose last
       code block fails its CRC
     -
   * - ``tb_reverse``
     - one queue: a BG1 transport block of three code blocks and a BG2 one of
       two, with block 0 at 31 iterations and early termination off, the
       BG1 middle block noise-free, and the last block at an iteration limit
       of 1 and -3 dB; then rv2 of both, noise-free and combined
     - the model fails the last block's CRC24B and the transport block's
       CRC24A and passes the others; the scheduler's done events show the
       last block done before block 0, on the other engine, and the test
       fails if that order is not reached; completions leave in order after
       block 0 is done, with status, CRC flags, iterations and HARQ-stored
       equal to a second model of the queue, and both retransmissions pass
       CRC24A
   * - ``harq_rv0rv2``
     - rv0 then rv2 on one process, single and two code blocks
     -
   * - ``retx_qm_e``
     - rv0, rv2 and rv3 with Qm 6, 2 and 8 and three values of E
     -
   * - ``malformed``
     - each parser check among good descriptors: Zc, Qm, A beyond 255 code
       blocks, fillers, Ncb, E, code-block sequence, iteration limit, HARQ
       geometry, and the address checks of the look-aside build
     - the model gives the status the parser chapter names for each case
   * - ``flush``
     - six long jobs flushed at a random cycle while a second queue runs,
       then a new job on the flushed queue
     - at least one ``FLUSHED`` completion, flush done in ``Q_CTRL`` and
       ``STATUS``
   * - ``flush_busy``
     - queue 0 holds soft bits of four processes, decodes two long blocks, one
       on each engine, and posts four retransmissions that combine and two new
       blocks; queue 1 retransmits and posts new blocks alongside. The flush
       is requested once both engines decode queue 0 and one of its HARQ
       prefetches is pending: ahead of dispatch where the core has that
       prefetch (look-aside), otherwise the prefetch of a dispatched job that
       still owes a page. Afterwards queue 0 fills its quota with six new
       chains and queue 1 combines again
     - the state held when ``flush_active`` rose, and the test fails if it is
       never reached; every descriptor that reached the parser completes
       once, queue 0's jobs that were still decoding or waiting at the flush
       complete ``FLUSHED`` (those whose prefetch was pending without
       storing), a job whose decode ended before the flush completes ``OK``
       or ``FLUSHED``, a prefetch header sent after the flush carries no pages, a prefetch
       ahead of dispatch is no longer pending and the buffer is empty, queue
       1 completes ``OK``, ``FREE_PAGES`` and the statistics match the model,
       and the six new chains are appended and stored
   * - ``flush_flag``
     - queue 0 stores soft bits on processes 1 to 6 and posts six
       retransmissions that combine with them: two 31-iteration decodes, one
       per engine, two 4-iteration decodes in the spare banks and two jobs
       that wait. Queue 0 is flushed while the fourth job writes back, and in
       a second round after its reservation and before its write-back. Six
       retransmissions follow each flush
     - every job completes once. The jobs that complete ``OK`` lead in
       submission order, had ended their decode and their write-back before
       the flush took effect, and wrote output. The others complete
       ``FLUSHED``, are seen after the flush and write no output. A
       write-back group is kept when it is not the single empty beat, its
       action is not NONE and ``flush_active`` is low at its first beat. Each
       HARQ write word is matched to the oldest unwritten beat of a kept
       group, every kept beat is written and no other group writes.
       HARQ-stored is set exactly for a kept group, an empty write-back while
       the queue is not flushing fails, and a job without a reservation
       reports no decode, no write-back, zero iterations and HARQ-stored
       clear. Among the ``FLUSHED`` jobs one was not dispatched, one was
       decoding and one was writing back (first round) or waiting for its
       write-back (second round), and the test fails if a stage is not
       reached. The retransmissions after a flush get APPEND and store
   * - ``harq_free_flush``
     - queue 0 stores two 10-page blocks on each of its 16 processes and
       queue 1 stores on all of its own. Once two 20-iteration decodes of
       queue 0 without HARQ run on both engines, queue 1 posts new data on
       all 16 processes and queue 0 is flushed. A two-block transport block
       of queue 0 follows, within a quota of exactly the flushed pages
     - every queue-1 reservation presented from the flush request on is
       answered within 120 cycles, both long decodes complete ``FLUSHED``
       after 20 iterations, at least four queue-1 reservations are presented
       after ``flush_active`` falls (the test fails otherwise), and the new
       block of queue 0 is stored
   * - ``reset_traffic``
     - reset after a random number of cycles of traffic on two queues
     - a register write issued in the first cycle after release is accepted
       and read back, an input beat sent in that cycle is taken and counted
       as dropped (inline build), traffic after the reset is correct
   * - ``cpl_ring_full``
     - completions of one queue left unconsumed (ring of 4 entries in the
       look-aside build, 32 inline) while another queue runs
     - the other queue completes, exactly four jobs wait, all complete once
       consumed
   * - ``cpl_ring_one`` (look-aside)
     - completion rings of one entry on queues 1 and 3 and of two on queue
       2, first one job written and consumed before the next, then batches
       of one to five jobs per queue (at most four on queue 3, whose
       descriptor ring has four entries)
     - every completion write lands at its ring position, ``Q_CPL_PI``
       counts every completion, every job completes ``OK``
   * - ``quantum_cut``
     - four queues kept at six short BG2 decodes each. ``QUANTUM`` is
       written 1,016,809 and then 963,638, and 927,338 and then 316,068,
       and ``QUANTUM``, ``FE_QUANTUM`` and the weights are then written up
       to 3,000 times in 400,000 cycles at random cycles to random legal
       values, half of the quantum writes a cut of the stored value
     - no design assertion fires (``deficits_within_limits`` among them),
       every job completes ``OK``, a read-back of a quantum gives at least
       1,024. On the inline build it passed at seeds 1 to 7 on the
       RTL before the charged-limit change as well, so only the look-aside
       run is shown to catch that fault
   * - ``config_writes``
     - four queues post batches of short BG2 blocks with early termination
       off. Queues 0 and 1 send 3 to 8 HARQ blocks of one to three pages a
       batch, one per process (rv0 at 1 to 3 dB, then rv2 and rv3), queues 2
       and 3 send 4 to 12 Zc 16 blocks without HARQ.
       For 300,000 cycles ``Q_SLOT_LIMIT`` (0, 1 to 3 or 4 to 8),
       ``Q_HARQ_QUOTA`` (below the pages held, 0 to 6 or raised) and
       ``Q_ITER_CAP`` (0, 1 to 5 or 31) of these queues and the enables of
       the 12 idle queues are written at random cycles, some in back-to-back
       bus writes. The limits are then restored
     - each completion is read before the scoreboard takes it. Its
       iterations must be the descriptor's limit capped by a ``Q_ITER_CAP``
       value in force between the doorbell and the completion (``ERR_ITER``
       for a cap of 0), and the model runs with that limit. A block that asks
       for pages is stored only if they fit some quota of that window, and
       refused only if they exceed one. The pages held are exact except for
       chains freed by earlier blocks of the same batch. With no HARQ job in
       flight ``FREE_PAGES`` and the model agree with the pages held. From
       400 cycles after a slot limit of 0, a queue completes no more jobs
       than the largest limit it was given. Every queue drains after the
       restore, and the idle queues complete nothing. A copy of the RTL
       from before admission was withheld after a slot-limit or enable
       change and before the quota was compared in the decision cycle
       passes seed 1 in both builds as well, so those one-cycle races are
       caught only by ``unit-sched-slot_limit_change`` and
       ``unit-harq_mgr-quota_change``
   * - ``weights``
     - four queues of weights 4, 1, 2 and 1, each kept at eight posted BG1
       Zc 96 rate-0.89 blocks for 400,000 cycles, early termination off, at
       3, 6, 4 and 5 iterations, slot limit 8
     - from cycle 50,000 to the end of posting, each queue's share of the
       engine cycles (scheduler start and done events) is at least the
       smaller of 0.95 w / 8 and the floor o - (o (E - e) + (1 - o) e) / T.
       Here o is w / 8, T the engine cycles of the window, e = 9 X + w Q for
       a queue of estimate X at ``QUANTUM`` Q, and E the sum of e over the
       queues. The term e covers the jobs in a queue's banks at either end
       of the window (two decoding, two spare) and the change of its
       deficit, between -X and w Q (:doc:`scheduling`, Shares). A round
       robin over jobs gives queue 0 a share of 0.17, and one weighted by
       job count 0.39, against a floor of 0.475
   * - ``harq_quota``
     - a two-block transport block whose quota holds one block, and its
       retransmission
     - the second block is refused, strictly per the model
   * - ``harq_written_pages``
     - rv0, rv3 with E of one page, rv2 on one block after another queue
       used and freed pages
     -
   * - ``harq_mid_malformed``
     - retransmission of three blocks whose middle block is malformed
     -
   * - ``head_stuck``
     - all 16 queues enabled. Queue 0 posts a BG1 Zc 384 block at -8 dB
       with an iteration limit of 31 and short BG2 blocks behind it. Once
       queue 0 has dispatched as many jobs as it may hold slots, queues 1
       to 7 post two short blocks each. The case runs with a
       ``Q_SLOT_LIMIT`` of 8 on queue 0, and again with 32, where the slots
       kept for the 15 other enabled queues leave queue 0 with 17
     - the head decodes on engine 0 for 31 iterations without converging.
       Exactly 8, and then 17, jobs of queue 0 are dispatched before the
       head's done event, the next short block is eligible before that
       event and dispatched after it, and every block of queues 1 to 7
       completes before the head is done
   * - ``sched_short_long``
     - two backlogged weight-1 queues, one of BG2 Zc 64 decodes of 377
       cycles and one of BG1 Zc 384 decodes of 10,057 cycles (31 iterations,
       no early termination), for 240,000 cycles. The inline stream serves
       the queues in turn, one beat each
     - each queue gets at least 95% of its weighted share of the engine
       cycles from cycle 30,000 to the end of posting, and every job has its
       events from fetch to done (see Latency split)
   * - ``sched_short_long_ordered``
     - the same in the inline build, with the LLRs of whole jobs in posting
       order
     - the same
   * - ``sched_scale_swing``
     - a weight-1 queue whose BG1 Zc 384 blocks alternate between early
       termination and the cap of 31 iterations, against a weight-1 queue of
       steady 8-iteration blocks, both backlogged
     - the same share rule, and an engine runs empty for at most the load of
       the job that starts next
   * - ``fe_flood``
     - queue 0 keeps four BG2 Zc 64 jobs with E of 16 times N in flight (about
       1,650 front-end cycles, one iteration), while seven weight-1 queues post
       BG1 Zc 384 jobs (E 21,120, 8 iterations, about 720 front-end cycles) at
       a quarter of one engine each, eight jobs per queue
     - each of the seven gets at least 95% of its demand or weighted share
       (whichever is smaller) in engine cycles and in front-end cycles, over
       the jobs that arrived two intervals before the end of the window;
       front-end cycles are counted as the parser's ``fe_estimate``
   * - ``iteration_cycles``
     - early termination off, two iteration limits, four points of both
       graphs
     - cycles per iteration at most 1.15 times the circulants of the
       active layers
   * - ``registers``
     - reset values, unmapped and unaligned addresses, a read-only write,
       byte strobes, the descriptor window (inline build)
     - values from the register table
   * - ``irq``
     - coalescing by a count of three and by a timer of 600 cycles
     - ``irq_o`` and ``IRQ_STATUS`` follow the rules of the queues chapter
   * - ``random``
     - 24 transmissions on four queues: random graph, size, Qm, rate, SNR,
       rv sequence, HARQ, early termination, limits, weights and caps, and
       malformed limits
     -
   * - ``random_deep``
     - 400 transmissions on four to six random queues with random weights
       (1 to 8), slot limits, iteration caps, ring sizes (look-aside) and
       interrupt coalescing. Each queue posts up to its own random depth of
       up to 32 jobs ahead of completion, in bursts of one to four
       transmissions per doorbell, and draws a new depth now and then. A
       transmission is a one-block transport block, a CRC16 block of random
       size or a transport block of two or three code blocks, with the
       random fields of ``random``, or the next rv of a failed HARQ
       transport block on its own process. Every HARQ process carries one
       transmission at a time, and a new block is posted without HARQ when
       the pages that the queue's processes may hold would exceed its
       quota. The pool shares and quotas are split evenly over the queues,
       and inline the LLRs of a queue's jobs in flight stay within its share
     - every HARQ refusal fails, since the quota and the free pool always
       have room; the run fails when no job completes for 400,000 cycles or
       when it lasts beyond 60,000 cycles per transmission; at least three
       queues hold four or more jobs in flight at once, one queue holds 16
       or more, and at least one code block combines with stored soft bits
   * - ``axi_err_desc``, ``axi_err_llr``, ``axi_err_out``, ``axi_err_cpl``
       (look-aside)
     - an error response on the second burst of the region
     - exactly one job with the matching status, or one lost completion;
       ``E_STATUS`` of every queue holds ``DESC_RD`` or ``CPL_WR`` on the
       queue of the failed job or lost entry and nothing else; the error
       interrupt follows ``E_IRQ_EN``, and a write of 1 clears the bit,
       ``ERR_SUMMARY`` and the interrupt
   * - ``axi_err_desc_beat`` (look-aside)
     - four descriptors posted with one doorbell, one beat of their fetch
       answered with an error: beat 0 or 7, or either half of a descriptor
       in the middle
     - only the descriptor of the failed beat completes ``ERR_DESC_BUS``,
       the other three ``OK``, and ``E_STATUS`` holds ``DESC_RD``
   * - ``axi_err_harq`` (look-aside)
     - a read error and then a write error on the HARQ master
     - the job fails with ``ERR_HARQ_BUS`` and the next transmission starts
       afresh; ``E_STATUS`` of the queue holds ``HARQ`` after each error
   * - ``in_interleave`` (inline)
     - four queues, code blocks streamed back to back and beat-interleaved
     -
   * - ``in_short_beats`` (inline)
     - a BG1 Zc 10 block of 472 LLRs sent in beats of 16, 14 times 32 and
       8 LLRs, then four queues whose jobs are beat-interleaved with 1 to 32
       LLRs in every beat
     - the scoreboard alone
   * - ``in_late_beats`` (inline)
     - beats for a completed slot, a slot never posted and an earlier
       generation of a posted slot
     - ``DROP_COUNT`` grows by exactly the beats sent
   * - ``in_share`` (inline)
     - E above the share, a share overrun on a disabled queue, LLR counts
       below and above E, while another queue runs
     - ``POOL_DROP`` in ``E_STATUS`` of the two overrunning queues only
   * - ``in_retired_beats`` (inline)
     - behind a BG1 Zc 384 decode of 31 iterations, two malformed BG2 Zc
       384 jobs (7,056 LLRs) whose beats start 3,000 cycles after the
       doorbell, after the jobs are retired and before their completions
       are written. The first pair sits in slots never used (generations 5
       and 0), the second in slots whose last job was decoded, and a full
       ring of short jobs follows each pair
     - ``DROP_COUNT`` grows by every late beat, and the next job of each
       slot completes ``OK``
   * - ``in_one_llr_beats`` (inline)
     - every beat carries one LLR: jobs of all 16 queues interleaved at
       random, then strictly in turn over two and three queues, with no idle
       cycle between a job's first and last beat
     - the scoreboard, ``DROP_COUNT`` unchanged and ``E_STATUS`` clear
   * - ``in_harq_short_beats`` (inline)
     - rv 0 at an SNR too low to decode, then rv 2 or 3 of the same HARQ
       process with its own Qm, E and beat split, on four queues, with some
       transport blocks of two code blocks
     - the scoreboard, and at least four retransmissions that combine with
       stored soft bits
   * - ``in_chain_edges`` (inline)
     - 31, 32, 33, 63, 64, 65, 2,047, 2,048 and 2,049 LLRs ahead of the
       last beat, which fills, leaves or overflows the partial chain beat
       (for example 31, 31 and 2 LLRs, then a last beat of 30), one job at
       a time, interleaved, and 32 jobs whose last beats arrive back to back
     - the scoreboard
   * - ``in_pool_share_split`` (inline)
     - three disabled queues with a share of two pages beside a normal
       queue, the same jobs sent in whole beats, in one-LLR beats and in
       random beats
     - one page per 2,048 LLRs of a chain, taken by the beat that carries
       LLR 2,048 n, so ``ERR_POOL`` on the same jobs, the same
       ``DROP_COUNT`` growth and ``POOL_DROP`` in all three splits
   * - ``in_slot_reuse_partial`` (inline)
     - jobs flushed while 1, 17 or 31 LLRs of a partial chain beat are held,
       with late beats of the old generation, two malformed jobs retired
       with a partial beat held, flushes at random points of short-beat
       streams, and a reset while 16 slots hold partial beats; every slot is
       then reused by a new job in short beats
     - the new jobs complete as the model says, and the ring after the
       flushes drops no beat
   * - ``in_dropped_beats`` (inline)
     - beats with a gap in ``tkeep``, a zero ``tkeep``, ``tkeep`` not
       starting at byte 0, another generation or a slot not posted, half of
       them with ``tlast``, ahead of and among a job's short beats
     - ``DROP_COUNT`` grows by exactly these beats, ``E_STATUS`` stays
       clear and no job ends early
   * - ``pool_full16`` (inline)
     - 16 queues each post two BG1 Zc 384 rate-1/3 blocks (13 pool pages
       each), and the doorbells follow back to back. The streams run round
       robin over the queues, so the first blocks of all queues end within a
       few beats of each other and are in the pool together (less what the
       front end has read of the first one dispatched) while the second
       blocks stream behind them
     - no completion before every first block has arrived, no beat dropped,
       all 32 blocks decoded
   * - ``llr_range``
     - one BG1 and one BG2 block whose LLRs take random magnitudes from 0 to
       128 with the sign of the bit, including -128, 127, -32 and 32
     - the model reduces every LLR with ``sat6``
   * - ``irq_timer_limit``
     - completions left unconsumed on all 16 queues with the count off:
       queue 0 with a timer of 65,535, queue 1 with the timer off, and queue
       q with a timer of 200 + 20 q
     - ``irq_o`` of queue 0 rises 65,535 cycles after its completion (within
       one register read), queue 1 stays low for over 69,000 cycles, every
       other queue rises no earlier than its timer and within 16 cycles of it
   * - ``zc_sets``
     - one block of each graph in each of the eight lifting-size sets (Zc
       256, 192, 160, 224, 288, 352, 208, 240), 16-QAM at 12 dB
     -
   * - ``ring_log2``
     - ``Q_RING_CFG`` of 31 and 20 on one queue, 17 and 16 on another, 40
       jobs over both
     - the register reads back as written and every job completes from its
       ring position; the wrap of a 2^16-entry ring is not reached
   * - ``register_map``
     - every read-write register of the global block, of queues 0, 6 and 15
       and ``E_IRQ_EN`` written with all strobes and then one byte at a
       time; writes to the read-only registers; ``Q_DESC_PI`` and
       ``Q_CPL_CI`` written without both low strobes, ``Q_CTRL`` and
       ``CTRL`` without strobe 0; a write of ``CTRL`` with strobe 0; one job
       on queue 15; last, ``HARQ_BASE_LO`` in the same way
     - each register reads back its bits merged by byte, read-only and
       partly strobed writes change nothing, and the flush of every queue
       ends with all 16 flush-done bits in ``STATUS``
   * - ``weight_zero``
     - six equal jobs on a queue of weight 0 and six on a queue of weight 4
     - both drain, the weight-4 queue first
   * - ``spec_registers``
     - every register read after reset and again after a reset in
       mid-traffic; all ones written to the read-only and read-write
       registers; doorbell, consumer and flush writes without their byte
       strobes; unaligned accesses; ``QUANTUM`` and ``FE_QUANTUM`` written
       with 16, 1,023, 1,024, 5,000 and 0xFFF00010, and by byte lane
     - all 32 bits of each register against the register table, listed bits
       only after writes, ``FREE_PAGES`` at the usable page count, no effect
       of an access answered with an error, a merged value below 1,024 read
       back as 1,024
   * - ``spec_error_status``
     - a lost completion (``CPL_WR``, look-aside) or a pool share overrun
       (``POOL_DROP``, inline), then more traffic on the queue
     - the bit stays set, the error interrupt rises and falls within one
       cycle of the enabling, disabling and clearing writes, ``ERR_SUMMARY``
       and ``IRQ_STATUS`` follow
   * - ``spec_irq_rules``
     - a timer of 3,000 cycles, a count of two, and a queue with both off,
       completions left unconsumed
     - the timer fires no earlier and at most four cycles later than 3,000
       cycles after the first entry or the last consumer update, the level
       holds until the ring is empty, nothing fires with both off
   * - ``spec_flush_doorbell``
     - two doorbells while queue 0 flushes three long decodes
     - flushing set and flush done clear on the request, ``Q_DESC_CI``
       equals ``Q_DESC_PI`` during the flush, the two descriptors never
       complete, the next job completes at ring index 5
   * - ``spec_flush_all``
     - ``CTRL`` written while queues 0 and 1 decode
     - ``STATUS`` shows both flushing, then flush done on all 16 queues with
       the enables kept
   * - ``spec_disable``
     - a queue disabled after four jobs were fetched, three doorbells after
     - the fetched jobs complete, ``Q_DESC_CI`` holds for 20,000 cycles, the
       rest complete after the enable
   * - ``spec_harq_in_flight``
     - rv0, rv2, rv3 and then a new-data indicator with rv0, rv2 on one
       process, all in flight at once, at -3 dB
     -
   * - ``spec_ring_wrap``
     - rings of two entries and of log2 size 20 and 17 (look-aside), 100 jobs
       through the 32-slot rings (inline)
     -
   * - ``spec_desc_reserved``
     - four descriptors with every reserved bit set, words 12 to 15 (and 8
       to 11 inline) all ones
     - the jobs decode as without them
   * - ``spec_in_window_read`` (inline)
     - descriptor window reads back to back from the doorbell until every
       descriptor is fetched
     - every read returns the written word

The make targets are ``top-<variant>-<test>`` with seed 1, plus
``random_s1`` to ``random_s4`` (latency 400, 60, 200 and 4 with
backpressure 0.3, 0.5, 0.1 and none in the look-aside build, the same
backpressure inline), ``random_deep`` (latency 400 and backpressure 0.3 in
the look-aside build, backpressure 0.3 inline), ``flush_s2`` and ``reset_traffic_s2`` with
backpressure 0.3 (and latency 200 and 400 in the look-aside build),
``flush_flag_bp`` with seed 2 and backpressure 0.3 (and latency 200 in the
look-aside build), ``harq_free_flush_lat`` and ``harq_free_flush_bp`` in the
look-aside build (latency 200, or backpressure 0.3), ``vectors`` (the six
files of ``make vectors``, written when missing, each on four queues with
weights 3, 1, 2 and 1) and ``fair`` (the flood run with 240 blocks).

Interface rules
~~~~~~~~~~~~~~~

Every rule of the interface chapter that can be seen at the ports and
registers is checked by the tests below. The scoreboard and the bus models
run in every test, so rules they enforce are checked throughout. A rule
marked unit is checked only by the unit testbench named, because two
requests cannot be made to meet in one cycle through the ports.

.. list-table::
   :header-rows: 1

   * - rule
     - tests
   * - ports quiet in reset and for two cycles after it, an access in the
       first cycle with ready high is accepted
     - bus models, ``reset_traffic``
   * - reset returns every register, index, statistic and page to its reset
       state
     - ``spec_registers``, ``reset_traffic``
   * - reset value, access type and listed bits of every register, ``ID``
       and ``CAPS``
     - ``spec_registers``, ``registers``
   * - error response on unmapped and unaligned addresses, with no effect
     - ``spec_registers``, ``registers``
   * - byte strobes on read-write registers, event registers only with
       strobes 1 and 0, ``CTRL`` and ``Q_CTRL`` on byte 0
     - ``registers``, ``spec_registers``
   * - usable HARQ pages and ``FREE_PAGES``
     - ``spec_registers``, end check
   * - minimum of 1,024 for ``QUANTUM`` and ``FE_QUANTUM``, applied after the
       byte lanes are merged
     - ``spec_registers``
   * - AXI4 burst, outstanding, ID and reset rules of both masters
     - bus models (look-aside)
   * - input and output stream formats, ``tuser`` fields and drops
     - bus models, ``in_late_beats``, ``in_retired_beats``,
       ``in_interleave``, ``in_short_beats``, ``in_dropped_beats``
       (inline); bad ``tkeep`` also in ``unit-llr_pool``
   * - descriptor fields, reserved bits ignored
     - every test, ``spec_desc_reserved``
   * - one completion per accepted descriptor, in order on its own queue, with
       every field
     - scoreboard
   * - status codes of the descriptor checks
     - ``malformed``
   * - ``ERR_LLR_COUNT``, ``ERR_POOL`` and ``POOL_DROP``
     - ``in_share`` (inline)
   * - bus errors of both masters, the lost completion and its ``E_STATUS``
       bit
     - ``axi_err_desc``, ``axi_err_desc_beat``, ``axi_err_llr``,
       ``axi_err_out``, ``axi_err_cpl``, ``axi_err_harq`` (look-aside)
   * - HARQ pages refused, CRC failure with data delivered
     - ``harq_quota``, ``multi_cb``
   * - ``E_STATUS`` sticky and W1C, ``ERR_SUMMARY``, error interrupt and
       ``E_IRQ_EN``
     - ``spec_error_status``, ``axi_err_*``, ``in_share``
   * - completion interrupt by count and timer, timer never early and restarted
       by a consumer update, level held until the ring is empty
     - ``irq``, ``spec_irq_rules``
   * - statistics
     - end check, unit: ``unit-queue_mgr`` (timing under completion write
       back-pressure), ``unit-queue_mgr-stats_carry``
   * - ring indices modulo the ring size, log2 sizes above 16
     - ``spec_ring_wrap``, ``cpl_ring_full``, ``cpl_ring_one``
   * - fetch held while the completion ring is full
     - ``cpl_ring_full``
   * - flush of one queue and of every queue, ``FLUSHED``, flush done in
       ``Q_CTRL`` and ``STATUS``
     - ``flush``, ``flush_busy``, ``spec_flush_doorbell``, ``spec_flush_all``
   * - a doorbell and a flush in one cycle, or in the cycle a flush ends
     - unit: ``unit-queue_mgr``, at random
   * - a doorbell during a flush
     - ``spec_flush_doorbell``
   * - a register write to a queue with jobs in flight
     - not checked at the top level, because the ports do not show which jobs
       were parsed at the write
   * - a queue disabled with jobs in flight
     - ``spec_disable``
   * - engines finishing together, heads of two queues ready together
     - scoreboard (order per queue), not forced
   * - HARQ prefetch and write-back of one process, also ahead of dispatch,
       and a new-data indicator with jobs in flight
     - ``spec_harq_in_flight``, ``harq_rv0rv2``, ``flush_busy``
   * - an error on a HARQ read ahead of dispatch
     - ``axi_err_harq``, the case bound to a dispatched job only, and unit:
       ``unit-harq_mgr``, an error returned before the reservation and one
       returned after the job's first page was sent
   * - a transport-block CRC pass and a later admitted job of the process
     - not checked, because the model frees the chain at the transport-block
       end, so tests keep such jobs apart
   * - a beat for a slot whose job has completed
     - ``in_late_beats``
   * - a window read and a fetch from the on-chip ring
     - ``spec_in_window_read``
   * - a consumer-index write and a completion write in one cycle
     - unit: ``unit-queue_mgr``, at random
   * - an error event and a W1C write of its bit in one cycle
     - not checked: the register block has no testbench of its own, and the
       ports cannot place an event in a chosen cycle
   * - a queue flush and a dispatched job
     - ``flush``, ``flush_busy``
   * - two output beats to one host address, completion after the output
       write responses
     - ``multi_cb``, scoreboard (look-aside)

Every ``spec_`` test passes on the builds it runs on. ``spec_registers``
checks the minimum of ``QUANTUM`` and ``FE_QUANTUM`` on the value after the
byte lanes are merged.

Known failures
--------------

A check that holds a measured figure against a target of the requirements
has a name. When the figure is outside its target, the harness prints
``MISS <check>: <figure>`` and the run goes on, so the checks after it still
run, and the run ends with exit status 1 and the line ``FAIL <test> on
<build>, seed N: ...: missed <check>,...``. ``scripts/throughput.py`` prints
the same MISS lines and ends with ``FAIL throughput: missed <check>,...``.
Every other check has no name and fails the run through ``Sim::fail``. These
include the scoreboard, completion order, HARQ quota and refusals, failed
jobs, lost soft bits, dropped beats, missing scheduling events, design
assertions, the watchdog and every time-out.

.. list-table::
   :header-rows: 1

   * - check
     - runs
     - missed when
   * - ``share``
     - ``fair``, ``sched_short_long``, ``sched_short_long_ordered``,
       ``sched_scale_swing``
     - a weight-1 queue gets less than 95% of its weighted share of the
       engine cycles (in ``fair``, of its demand or weighted share, whichever
       is smaller)
   * - ``p99_latency``
     - ``fair``
     - the p99 latency of a weight-1 queue is more than one maximum BG1
       decode above its p99 alone
   * - ``engine_gap``
     - ``sched_scale_swing``
     - an engine runs empty for longer than the load of the job that starts
       next
   * - ``shortfall-MIX``
     - ``make throughput``
     - LA is more than 5% below IN in the mix MIX
   * - ``llr_rate``
     - ``make throughput``
     - two engines consume 32 LLRs per cycle or more in the inline ``retx89``
       run

Each line of ``dv/known_failures.txt`` gives a target, the checks it is known
to miss (comma-separated) and the reason. ``scripts/run_suite.py`` counts a
failing listed target as a known failure only when all of the following hold:

* Make reports exit status 1 of the recipe, so the tool neither crashed nor
  was stopped by a signal.
* The output has exactly one summary line ending in ``missed`` and the check
  names, and a MISS line for each of them and for no other check.
* Every missed check is listed for the target.
* No line reports a failure of another kind (``FAIL at cycle``, a design
  assertion, ``%Error``, a harness error, a time-out of the runner or a
  throughput run without a figure).

Any other outcome fails the run, and the runner prints which condition did
not hold beside the tail of the output. A known failure is printed with its
listed reason and the MISS lines of the run. A listed check that was met is
named, and a listed target that passes is reported, and neither fails the
run. An entry without a target, checks and reason fails the whole run.

The listed targets were run through the runner at seed 1 (``python3
scripts/run_suite.py top-in-sched_short_long_ordered top-in-sched_scale_swing
top-in-fair`` and ``python3 scripts/run_suite.py top-la-sched_scale_swing
top-la-fair``). Each was reported as a known failure, with these misses and
no other failure. Every completion of these runs was ``OK`` and matched the
model.

.. list-table::
   :header-rows: 1

   * - target
     - check
     - figure of the run
   * - ``top-la-fair``
     - ``p99_latency``
     - queues 2, 3, 4, 6 and 7 at 7,260 to 9,717 cycles against 7,153
       (4,225 alone plus 2,928), queues 1 and 5 within at 6,752 and 6,796,
       every weight-1 queue served all of its demand
   * - ``top-in-fair``
     - ``p99_latency``
     - queues 1, 3, 4, 5 and 7 at 7,449 to 10,125 cycles against 7,146
       (4,218 alone plus 2,928), queues 2 and 6 within at 6,801 and 6,761,
       every weight-1 queue served all of its demand
   * - ``top-in-sched_short_long_ordered``
     - ``share``
     - queue 0 at 10.3% of the engine cycles against at least 47.5%
   * - ``top-la-sched_scale_swing``
     - ``engine_gap``
     - 4 gaps of 988 to 1,729 cycles before jobs with a load of 792, shares
       met at 49.7% and 50.3%
   * - ``top-in-sched_scale_swing``
     - ``engine_gap``
     - 6 gaps of 887 to 1,729 cycles before jobs with a load of 792, shares
       met at 50.1% and 49.9%

A scoreboard mismatch in a listed target fails CI. To show it, a deliberate
test bug was planted in a copy of the tree. One line added to the
output-stream check of ``dv/harness/gdr_env.cpp`` flipped the lowest bit of
the last byte of every output chunk of queue 3, as a design that corrupts
the data of a weight-1 queue under the flood would. ``python3
scripts/run_suite.py top-in-fair`` in the copy reported ``FAIL (listed for
p99_latency)`` and "0 passed, 1 failed". The run stopped at cycle 100,426,
when the transport block of job 26 (queue 3) differed from the model from
byte 965, so no summary line named a missed check and a ``FAIL at cycle``
line was present. The runner as it was before this rule, run in the same
copy with its own list, reported the same run as the known latency failure
("0 passed, 0 failed"). In a first run of the three inline targets, made
before py3gpp was installed, every harness stopped with a harness error
(base-graph tables not found), and the runner failed all three although
they are listed.

Seed sweep
----------

Before the release the random, flush and reset-traffic tests were run at
seeds beyond those of the suite, one harness binary per build, with the
options of the seeded targets: ``random`` at seeds 5 to 283 (look-aside) and
5 to 400 (inline), ``flush`` and ``reset_traffic`` at seeds 3 to 12 with two
option sets per build, 971 runs and 22.9 million cycles in all. Every run
passed, no watchdog fired and no assertion failed. Fourteen other flush and
HARQ tests at seeds 2 to 5 under latency 200 or backpressure 0.3 (112 runs)
found faults of two testbenches, not of the design, and both testbenches
were corrected. ``flush_flag`` expected ``FLUSHED`` from every job posted
before the flush, although a job released before the flush took effect
keeps its own status. It also gave each HARQ write word to the job of the
latest write-back beat, so a word held at the write port was counted for
the next job. Its short decodes now run four iterations instead of two,
because with two the fourth job waited for the engine of the third under
backpressure and the rounds no longer reached their stages.
``harq_free_flush`` requested the flush a fixed 1,500 cycles after posting
its long decodes, before both had started, and with 200 cycles of latency
no queue-1 reservation followed the free. It now waits until both engines
decode them. The failing option sets are now the targets ``flush_flag_bp``
and ``harq_free_flush_lat``. The random test keeps at most one transport
block per queue in flight and makes 24 transmissions per run, so the sweep
says little about deep backlogs.

``random_deep`` was run at seeds 1 to 6 on both builds with two option sets
each: the default options and latency 400 with backpressure 0.3 (look-aside),
the default options and backpressure 0.3 (inline). A passing run took 39 to
78 s and 126,000 to 228,000 cycles. All 24 runs passed except inline seeds 2
and 4 with backpressure 0.3. At seed 2 job 299 (queue 15, ring 78) completed
``ERR_LLR_COUNT`` at cycle 89,353, and at seed 4 job 315 (queue 6, ring 66)
at cycle 87,465. In both cases the job before it in the same slot was
malformed and retired before its beats arrived, and the slot's job before
that had been decoded. ``in_retired_beats`` repeats these conditions. The
fault was in the LLR pool, whose release left such a slot with the
generation of the decoded job, so the late beats were stored as a new chain
and the next job's beats were dropped (:doc:`llr_pool`, Verification). After
the fix ``in_retired_beats`` and both failing seeds pass.

Throughput
~~~~~~~~~~

``make throughput``, which is not part of CI, runs ``gdr_harness --throughput
MIX`` on both builds for seven job mixes and prints the decoded code blocks per 1,000 cycles and the
look-aside shortfall. The look-aside build has 400 cycles of latency on both
masters, and the inline stream offers one beat per cycle. Each queue draws its
blocks and noise from its own seed, so both builds decode the same jobs.
Queues keep at most one job per HARQ process in flight and no more jobs than
fit in their LLR pool share. The rate is taken from the completion times of
the measured blocks, leaving out the first tenth, and every block must
complete ``OK`` against the model. In the retransmission mixes every measured
job must have combined: its completion and that of the transmission before it
on the same process must both report the soft bits stored, which is when the
model combines, and the decoded bits are compared with the model. The COMBINE
answers seen by the core probe and the jobs served from the look-aside
prefetch buffer (``harq_prefetch_hit``) are printed beside the count. The run
also prints how long each engine decoded and how long both decoded at once.
The run fails when any mix misses the target of 5%.

With ``--weights`` the queues of a mix get those weights and post while the
run has blocks left, so every queue stays backlogged and a heavier queue
decodes more of the blocks. Each queue then keeps LLR pool room for two jobs,
and the rest of the pool is divided by weight. The HARQ quota is divided
evenly, and a retransmitting queue uses no more processes than its quota holds
at 10 pages each. ``make throughput`` also times the customer's vector command
(``--vectors vec/bg1_z384_qm8_rv0rv2.bin --queues 8 --weights
4,1,1,1,1,1,1,1 --seed 7``) on both builds and prints the cycles and the
reason for the gap. That file posts each rv2 only after its rv0 has
completed, so its run measures the latency of single jobs rather than a rate,
and it is not held to the target.

.. list-table::
   :header-rows: 1

   * - mix
     - traffic
   * - ``retx89``
     - one queue, BG1 Zc 384 rate 8/9 Qm 8 rv0 retransmissions on 16
       processes, 4 iterations with early termination off, at -8 dB so that
       no block decodes and every job combines with stored soft bits (one
       warm-up transmission per process is not measured)
   * - ``rate13``
     - two queues, BG1 and BG2 at Zc 384, rate 1/3, QPSK, first
       transmissions, 8 iterations with early termination
   * - ``mixed``
     - eight queues of different graphs, lifting sizes (64 to 384), rates
       (1/3 to 3/4) and Qm, each sending rv0 and then rv2 of every transport
       block on 12 processes
   * - ``retx13-w4``
     - ``--throughput retx13 --weights 4,1,1,1,1,1,1,1``: eight queues of
       BG1 Zc 384 rate 1/3 QPSK rv0 retransmissions of 10 pages, otherwise as
       ``retx89``, on 12 processes per queue
   * - ``retx13-w255``
     - ``--throughput retx13 --weights 255,1``: the same jobs on two queues,
       16 processes per queue
   * - ``retx89-w4``
     - ``--throughput retx89 --weights 4,1,1,1,1,1,1,1``: eight queues of the
       ``retx89`` jobs (4 written pages each), 12 processes per queue
   * - ``retx89-w255``
     - ``--throughput retx89 --weights 255,1``: the same jobs on two queues,
       16 processes per queue

The figures below are code blocks per 1,000 cycles from one run of ``make
throughput`` on both builds as they stand.

.. list-table::
   :header-rows: 1

   * - mix
     - IN
     - LA
     - LA shortfall
     - target 5%
   * - ``retx89``
     - 3.181
     - 3.179
     - 0.1%
     - met
   * - ``rate13``
     - 1.706
     - 1.676
     - 1.8%
     - met
   * - ``mixed``
     - 1.597
     - 1.583
     - 0.9%
     - met
   * - ``retx13-w4``
     - 1.343
     - 1.305
     - 2.8%
     - met
   * - ``retx13-w255``
     - 1.346
     - 1.338
     - 0.6%
     - met
   * - ``retx89-w4``
     - 3.237
     - 2.352
     - 27.3%
     - missed
   * - ``retx89-w255``
     - 3.181
     - 3.181
     - 0.0%
     - met

Every retransmission of the four weighted mixes combined (160 of 160 in each).
The customer's vector command takes 27,939 cycles on IN and 29,381 on LA, 5.2%
longer.

The inline run of ``retx89`` also gives the LLR rate that two engines consume
at rate 8/9. The decode cycles of a job run from its engine's start to its
done, and the load cycles are the cycles in which the front end writes a
column into either engine's banks. Both are summed over the measured run and
divided by its decodes and loaded jobs. Two engines that decode back to back
consume 2E / D LLRs per cycle, where E is the LLRs of a job and D its decode
cycles. The report also gives 2E / (D + L), where L is the load cycles, and
the LLRs per cycle that the run delivered. It fails when 2E / D is not below
the 32 LLRs per cycle of the inline stream.

.. list-table::
   :header-rows: 1

   * - figure of the inline ``retx89`` run
     - value
   * - LLRs per job (E)
     - 8,720
   * - decode cycles per job (D), 4 iterations, early termination off
     - 463.0
   * - load cycles per job (L)
     - 30.0
   * - two engines consume (2E / D)
     - 37.7 LLRs per cycle
   * - with each load added to its decode (2E / (D + L))
     - 35.4 LLRs per cycle
   * - delivered in the run
     - 27.7 LLRs per cycle

At 4 iterations two engines consume more than the inline stream carries, so
the statement of the requirements that 32 LLRs per cycle is well above their
need does not hold for this mix. Only this iteration count was measured.

In ``retx89`` each engine decodes 72% of the time. The two prefetch slots of
the front end set the rate there, because the soft bits of job n + 2 wait for
the write-back of job n. A third slot, about 152 kbit more slot RAM, would
move the limit to phase A.

In ``retx13-w255`` 22 of the 160 combining jobs are served from the
look-aside prefetch buffer, and LA is 0.6% short of IN.

The cause of the 27.3% shortfall of ``retx89-w4`` has not been analysed. In
that run 117 of the 160 combining jobs were served from the prefetch buffer,
and the engines of LA decoded 54% and 50% of the time against 74% and 70% on
IN.

``python3 scripts/run_suite.py --timeout 3000 throughput`` ran the whole of
``make throughput`` in 153 s and reported it as the known failure of
``shortfall-retx89-w4`` and ``llr_rate``, with the figures above. With a
list that named only ``llr_rate`` for it, a 40-block run of ``retx89``,
``retx13-w255`` and ``retx89-w4`` through the runner failed on the two
shortfalls that list does not name.

Not in CI
~~~~~~~~~

Every build uses 384 lanes. A 96-lane build is not used, because code blocks
of more than one segment need a lifting size of at least 208. The flood run
with 2,000 blocks and the other vector files are run by hand with the
commands above, and the BLER matrix and the gate-level runs by the make
targets below. Coverage, formal proofs and mutants are not part of the
harness.

Scheduler unit test
-------------------

``dv/unit/sched/tb.cpp`` drives ``gdr_sched`` alone through a wrapper with
flat ports (``gdr_sched_tb.sv``). Its models of the parser, the LLR pool, the
HARQ manager, the front end, the engines and the output packer apply random
backpressure, and every record, start and pool release is checked against
the scheduling chapter. Each target builds and runs the inline build and then
the look-aside build, and it stops at the first build that fails.
``SCHED_SEED`` (1 by default) seeds every run of a target.

.. list-table::
   :header-rows: 1

   * - target
     - runs
   * - ``unit-sched``
     - weighted queues (engine-bound, paired done, early stop, weights 1 to
       255), flood, head at the iteration cap, flush with loaded banks,
       short against long decodes, scale swing, capped decode, idle credit,
       mixed errors, flush, flush gap, start choice and a transport block of
       two code blocks
   * - ``unit-sched-early_stop``
     - engine shares of weighted queues whose decodes take a twentieth of
       their estimates, against the reference round robin within 0.03
   * - ``unit-sched-front_end``
     - shares and rules of weighted queues bound by the front end
       (``quantum_i`` 60,000, ``fe_quantum_i`` 256)
   * - ``unit-sched-slot_limit_change``
     - six queues with traffic for 150,000 cycles while the slot limits of
       queues 0 to 3 are cut to 0, cut to the slots held or set to other
       values and the enables of queues 4 to 15 are toggled, about 29,000
       writes, half of them in the cycle after another. Slots are held up
       to 3,000 cycles longer so that the reserve binds. Every reservation
       must meet the slot limit and the reserve of its decision cycle, and
       the run fails unless reservations were made at the reserve and at the
       last slot below the limit. On the RTL before admission was withheld
       after such writes it fails at seeds 1 and 2 in both builds (85 to 96
       mismatches)
   * - ``unit-sched-limit_change``
     - cuts of ``quantum_i`` and ``fe_quantum_i`` three cycles before a
       charge of a queue whose deficit lies above the new cap, and cuts of
       ``quantum_i`` to 1,024 for twelve cycles while four queues are deep in
       debt, so that rounds meet a deficit below the new floor, both deficits
       checked against their limits in every cycle

Deficits
~~~~~~~~

Both deficits of every queue are read in every cycle, De on ``deficit_o``
and Df on ``fe_deficit_o``. Each change must be explained by the rules of the
scheduling chapter (Deficit round robin): a charge that reaches De and Df in
one cycle, a correction of De, a round that adds Ce and Cf to every queue,
the limits, and the zeroing of a positive balance of a queue that was not
active. A round is assumed only when some change cannot be explained without
one, and every queue must then fit it. A change that no rule explains fails
the run. A mismatch of Df gives the cycle, the queue, the Df that follows
from the explained change of De, and the Df seen.

The testbench knows only a window in which a charge (five cycles from the
HARQ response) or a correction (seven cycles from the done) reaches the
deficits. An event that would leave no trace, because it is zero or pushes a
deficit that sits at a limit, is kept until its window ends, and it is
accepted if the deficit sat at that limit in some cycle of the window.
Dropping it earlier is wrong, because a correction can reach De after a
charge has taken De off its upper limit and would then be taken for a round.
A negative correction is also accepted when a round in its window leaves De
at the upper limit, because the round and the correction are summed and the
limit is applied once. Such a correction does not keep its queue active in
the testbench's view, since it may already have been applied.

A charge is given at both estimate scales that the decision may have seen. When
it takes De to its lower limit, every one of those values that gives the same
clipped De may have been charged, and the correction is accepted with any of
them. A correction of a charge taken at either limit, whose scale is then
unknown, is accepted when one of the values that scale allows leaves De
unchanged, and a correction summed with a charge that leaves De at its lower
limit is accepted like one summed with a round at the upper limit. Both show
when slots are held for thousands of cycles and the queues dispatched by rule
3 sit at the lower limit.

The slot limits and enables are logged as the testbench drives them. Every
reservation is judged against the slot limit, the slots held and the slot
reserve of its decision cycle, three cycles before its HARQ request, and a
queue is not taken as ready in a cycle in which its slot limit or any enable
changed.

Rounds, entitlement, rule 3 and the order of dispatch are judged from the
deficits on the ports. A dispatch of a queue that was not entitled in any of
the cycles that its decision may have seen must be a rule 3 dispatch: into an
engine short of work, or of a sparse job of a queue near credit, while
another queue was holding.

Shares
~~~~~~

The weights runs compare the shares of the first 900 dispatches, in engine
cycles (front-end cycles in ``unit-sched-front_end``), with a reference
deficit round robin that serves the same job lists. The reference charges
every job its actual cycles at once and keeps every queue waiting from the
start. A queue that stores no job is not active, and its positive balance is
set to zero after a round (Deficit round robin), which the reference does not
model. The pool model therefore completes no LLRs until every queue stores a
job, and a run in which a balance of any queue is set to zero within the
window fails.

The hold matters most in ``unit-sched-early_stop``, whose window holds only
six rounds. Without it the parser model, which refills the lowest-numbered
queue first, left some of queues 2 to 7 without a job while the queues that
had one were charged their full estimates (the scale is zero after reset).
One to three rounds were then added, and the queues that stored no job lost
their credit. Queue 0 took 0.301 to 0.372 of the engine cycles at seeds 1 to
8 against a reference of 0.284 to 0.286, and seeds 2 and 4 to 8 failed in one
or both builds. With the hold, every share at those seeds is within 0.002 of
the reference on both builds.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - target
     - ``SCHED_SEED``
     - IN
     - LA
   * - ``unit-sched``
     - 1
     - passes, 210,489,347 checks
     - passes, 210,575,668 checks
   * - ``unit-sched``
     - 2
     - passes, 210,486,843 checks
     - passes, 210,434,185 checks
   * - ``unit-sched``
     - 3
     - passes, 209,937,404 checks
     - passes, 209,973,797 checks
   * - ``unit-sched-early_stop``
     - 1
     - passes, 2,097,533 checks
     - passes, 2,106,118 checks
   * - ``unit-sched-early_stop``
     - 2
     - passes, 2,086,344 checks
     - passes, 2,097,920 checks
   * - ``unit-sched-early_stop``
     - 3
     - passes, 2,072,400 checks
     - passes, 2,078,136 checks
   * - ``unit-sched-front_end``
     - 1
     - passes, 3,575,795 checks
     - passes, 3,578,793 checks
   * - ``unit-sched-front_end``
     - 2
     - passes, 3,728,420 checks
     - passes, 3,736,771 checks
   * - ``unit-sched-front_end``
     - 3
     - passes, 3,748,254 checks
     - passes, 3,750,887 checks

``unit-sched-early_stop`` also passes at seeds 4 to 8 on both builds. In the
inline run of ``unit-sched-front_end`` at seed 1, 197 rounds and 2,475
changes of Df were explained, and one dispatch was made without credit.

Queue manager unit test
-----------------------

``dv/unit/queue_mgr/tb.cpp`` drives ``gdr_queue_mgr`` alone. Each target runs
the look-aside build and then the inline build. ``unit-queue_mgr`` runs both
and fails if either fails, and ``unit-queue_mgr-stats_carry`` stops at the
first build that fails. ``unit-queue_mgr`` runs the cases listed in the queues
chapter from seed 777, which ``+seed=`` changes. Its last phase offers a
completion in every cycle in which a job is delivered and not yet completed.
In the look-aside build the write engine then refuses the completion write
request and the write data independently, in spells of 1 to 24 cycles that
start with a chance of 12% in a cycle, and otherwise takes each with a chance
of 90%. Write responses return 1 to 30 cycles after both have been taken.

In every cycle of every phase, ``S_COMPLETED``, ``S_ERRORS``,
``S_HARQ_NOT_STORED`` and ``S_CYCLES`` of every queue must equal the
testbench's own prediction from the statistics rule of the queues chapter, so
a count that appears early fails as well as one that appears late. For the
look-aside build the testbench models the first stage, the address stage and
the write stage of that rule. It marks the request and the data of the entry
in its write stage as taken from the handshakes of the write engine it drives,
and moves the entries on by the rule alone. A write request or write data
offered while the modelled write stage holds no entry whose part is still
untaken fails, as does a request whose tag names another queue than that
entry, and a completion accepted while the modelled first stage stays full. A
write error response is due in ``S_ERRORS`` from the cycle after it is taken.
In the inline build every completion is due from c+2. The look-aside run also
fails unless at least one entry was held in the first stage, one left it in
the cycle in which the write engine took data after the request, and one was
held in the address stage. The figures below come from ``make
unit-queue_mgr``.

.. list-table::
   :header-rows: 1

   * - build
     - entries held in the first stage
     - entries held in the address stage
     - result
   * - look-aside
     - 1,283 (up to 42 cycles), 597 of them released by data taken after the
       request
     - 1,783
     - passes, 4,803,089 checks
   * - inline
     - none
     - none
     - passes, 15,482,962 checks

Run with ``+seed=1``, ``+seed=2`` and ``+seed=3``, both builds pass as well,
with 1,229 to 1,314 entries held in the first stage of the look-aside build. A local copy of the testbench in
which the first stage waits on the write stage instead of the address stage,
or in which the write stage frees on the request alone, fails at seed 777,
with counts read early and late respectively.

``unit-queue_mgr-cpl_ring_full16`` runs the look-aside build alone. Four
queues never consume their completions, with completion rings of log2 16, 31
(which acts as 16), 15 and 0, and software keeps up to 65,535 descriptors
posted on the two rings of 2^16. Each queue must stop fetching at 65,535,
65,535, 32,768 and 1 completions, no completion may land on a position that
holds an unconsumed entry, and the interrupt level must stay asserted from the
second cycle after the first write response. The other 12 queues are enabled
with nothing posted and must neither fetch nor interrupt. On the RTL before
2^16 rings were held at 65,535 the case fails at seeds 777, 1 and 2, with
completion 65,537 written at position 0 over an unconsumed entry.

``unit-queue_mgr-stats_carry`` takes the statistics counters of all 16 queues
far past 16 bits. On every queue ``S_ERRORS`` and ``S_HARQ_NOT_STORED`` pass
131,071 and ``S_COMPLETED`` passes 262,143, which takes about 283,000
completions per queue. A queue whose count is within 12 events of a multiple
of 65,536 holds back its completions until all 32 of its jobs have been handed
to the parser and then completes them in consecutive cycles. Every crossing of
such a multiple by these three counters must therefore have an update in the
cycle before it and in the cycle after it, and the test fails if one does not.
The engine-cycle field is chosen against the running sum, so the low 16 bits
of ``S_CYCLES`` land on 0xFFFF and 0x0000. ``S_CYCLES`` must cross a multiple
of 65,536 in consecutive cycles at least 20 times per queue, and it wraps at
2^32 about 21 times per queue. In the look-aside build half of the completion
writes of such a burst of error completions receive an error response, so
``S_ERRORS`` also steps by two across a multiple of 65,536.

Every counter of every queue is compared in every cycle with the
testbench's own count of the completions it sent and the write responses it
returned. The write engine of this test takes every request and data beat in
the cycle it is offered, so the statistics rule gives cycle c+2 for a
completion accepted in cycle c and cycle c+1 for a completion write error
response taken in cycle c, and any other value, such as an upper half that
lags its lower half, fails the test. The counters are read at the
status port of the queue manager, so a register read through the register
file in the cycle of a carry is not part of the test. ``S_COMPLETED``,
``S_ERRORS`` and ``S_HARQ_NOT_STORED`` do not reach 2^32, and nothing clears
a counter, because the specification has no clear.

.. list-table::
   :header-rows: 1

   * - build
     - cycles
     - completions
     - crossings of a multiple of 65,536, all in consecutive cycles
     - ``S_ERRORS`` by two across one
     - result
   * - look-aside
     - 9,068,237
     - 4,532,401
     - 64 ``S_COMPLETED``, 32 ``S_ERRORS``, 32 ``S_HARQ_NOT_STORED``
     - 21
     - passes, 593,964,566 checks
   * - inline
     - 4,632,214
     - 4,532,247
     - 64, 32, 32
     - none (no write responses)
     - passes, 310,058,631 checks

Every update of ``S_COMPLETED``, ``S_ERRORS``, ``S_HARQ_NOT_STORED`` and
``S_CYCLES`` was seen from cycle c+2, and every completion write error from
the cycle after its response. ``make unit-queue_mgr-stats_carry`` took 77 s
for both builds. Three one-line faults, each applied to a copy of the RTL,
failed an earlier form of the test that accepted either latency: the upper
half of ``S_COMPLETED`` and ``S_HARQ_NOT_STORED`` without its carry (inline
build), the same for ``S_ERRORS`` (look-aside build), and ``S_CYCLES`` added
in two halves without a carry between them (inline build). They were not run
against the exact comparison, which rejects every value the earlier form
rejected.

BLER
----

The BLER run decodes the same noisy code blocks with the fixed-point decoder
of the model and with floating-point decoders, at the same iteration limit
of 8, and compares the SNR at which each reaches 10% BLER. A block is one code
block of Zc 384 without fillers, with random information bits, encoded by the
model and rate matched from the full circular buffer (Ncb = N). Its bits are
mapped to QPSK at unit symbol energy (TS 38.211 section 5.1), pass an AWGN
channel at the given Es/N0 and are demapped to max-log LLRs. With ``--harq``
the block is sent as rv0 and then as rv2 with fresh noise, and the two are
combined before decoding. A block error is any wrong bit among the K'
information bits.

.. list-table::
   :header-rows: 1

   * - decoder
     - input
     - decoding
   * - fixed-point model
     - LLRs scaled and rounded as in the vectors chapter, then rate recovery,
       HARQ combining and bank load of the front end
     - layered offset min-sum of the engine (``decode_cb``) over the active
       layers in the constant layer order, early termination on
   * - reference
     - unquantized LLRs, rate recovery as py3gpp's ``nrRateRecoverLDPC``
       (copies summed, fillers at infinity), rv0 and rv2 summed
     - py3gpp's ``'Offset min-sum'`` with ``Offset`` 0.5 applied, as computed
       by ``py3gpp_decode``, every row of the base graph in row order, no
       early termination
   * - plain min-sum, for information
     - as the reference
     - what py3gpp 0.6.0 runs for ``'Offset min-sum'`` and for ``'Layered
       belief propagation'``
   * - normalized min-sum, for information
     - as the reference
     - py3gpp's ``'Normalized min-sum'`` with ``ScalingFactor`` 0.75

The target compares the model with the reference. The two LLR scales relate
as follows.

.. list-table::
   :header-rows: 1

   * - quantity
     - model
     - reference
   * - channel LLR
     - natural-log LLR times 2, rounded, so 1 LSB is 0.5
     - natural-log LLR, unquantized
   * - min-sum offset
     - 1 LSB (``kMinSumOffset``)
     - ``Offset`` 0.5 (``kReferenceOffset``)

The gaps to plain min-sum and to the normalized min-sum are printed next to
the target's gap. Neither has a target.

Offset of the reference
~~~~~~~~~~~~~~~~~~~~~~~

py3gpp 0.6.0 ``nrLDPCDecode`` takes an ``Offset`` argument, 0.5 by default,
but never reads it. The function maps the algorithm name to a number, and only
the branch of ``'Normalized min-sum'`` changes the first and second minimum of
a row, by multiplying both with ``ScalingFactor``. ``'Offset min-sum'`` falls
through that branch and runs plain layered min-sum, the same computation as
the default ``'Layered belief propagation'``.

The reference restores the offset at that point. After the two minima of a
row are found, ``Offset`` is subtracted from each and the result is clamped at
zero, before the signs are applied. The rest of py3gpp's decoder is unchanged.
The offset is 0.5, the default of py3gpp's argument, which is also the
model's offset of one LSB at the input scale. ``py3gpp_decode`` in
``dv/model/gdr_float_ldpc.cpp`` applies it for ``'Offset min-sum'``, and the
check against py3gpp below applies it to a copy of py3gpp's own function made
at run time. The installed package is not edited.

The C++ decoders depart from py3gpp at one more point. py3gpp drops the
message of an edge whose table value is exactly Zc + 1, and the C++ decoders
pass it. No table value equals 385, so at Zc 384 both make the same decisions.

Check against py3gpp
~~~~~~~~~~~~~~~~~~~~

``make bler-reference`` checks the C++ decoders against py3gpp on sampled
blocks. ``dv/model/selftest/gdr_bler_samples.cpp`` writes two blocks of each
of the seven configurations of the results table, near the SNR where the
reference fails about half of its blocks, with the offset of the mapping
above. ``dv/model/selftest/check_reference.py`` recovers their channel LLRs
with py3gpp's own ``nrRateRecoverLDPC`` and decodes them four times.

.. list-table::
   :header-rows: 1

   * - ``Algorithm``
     - function
     - compared with
   * - ``'Offset min-sum'``, ``Offset`` 0.5
     - copy of ``nrLDPCDecode`` with the offset applied
     - reference
   * - ``'Offset min-sum'``, ``Offset`` 0.5
     - ``nrLDPCDecode`` as installed
     - plain min-sum
   * - ``'Layered belief propagation'``
     - ``nrLDPCDecode`` as installed
     - plain min-sum
   * - ``'Normalized min-sum'``, ``ScalingFactor`` 0.75
     - ``nrLDPCDecode`` as installed
     - normalized min-sum

The script makes the copy from the source of the installed function. After
each of its two scaling branches (the scalar and the vectorized check-node
update) it inserts a branch for ``'Offset min-sum'`` that subtracts ``Offset``
from both minima and clamps them at zero, and compiles the result in the
namespace of py3gpp's module. It stops with an error unless it finds exactly
two scaling branches, so another py3gpp release cannot pass unpatched.

Every K' decision must equal the C++ decoder's. No differing decision is
allowed, because the C++ decoders repeat py3gpp's double-precision operations
in its order and break ties the same way (the first edge of a row wins an
equal minimum, and zero counts as a positive sign), so a tie cannot split
them. The check also fails when the offset changes no decision of any block,
because the patched path would then go untested. The last run decoded 14
blocks, 6 of them with bit errors in the reference and 13 with a decision
changed by the offset, and every decision of the four runs agreed. The model
self-test also checks ``float_decode`` against ``'Normalized min-sum'`` on
six small blocks with py3gpp's Zc + 1 behaviour switched on.

Search
~~~~~~

The 10% points of rate 1/3, rate 3/4 and rv0+rv2 combining lie more than
5 dB apart, so no one SNR range serves them all. Without ``--bg``, ``--rate``,
``--qm`` or ``--harq`` the run covers the seven configurations of the results
table and searches for each along the grid of ``--snr`` (its first point and
its step, extended in either direction):

1. A pilot of one twentieth of ``--blocks`` per point (at most 200) finds the
   highest grid point at which the model and the reference are both at or
   above 50% BLER.
2. From there upward, each point runs ``--blocks`` blocks in chunks of 1,000
   and stops early once the model and the reference have both counted a
   tenth of ``--blocks`` block errors. The search ends after the first point
   at which the model and the reference are both below 10%.

The information decoders do not steer the search, because plain min-sum
reaches 10% up to 1.3 dB later than the model and would add several points
of full length. Their gap is printed only when the points run bracket their
own 10% point, and is shown as ``-`` otherwise. ``--target-only`` leaves them
out, which saves two of the three floating-point decodes of every block. The
counts of the model and the reference do not change, because every block
draws its noise from its own seed and the information decoders neither stop
a point nor steer the search.

The SNR at 10% BLER is interpolated on a log scale between the two points
around it, and a point without errors counts as half an error. The gap is the
model's SNR minus the reference's, so a negative gap means that the model
needs less SNR. The run exits with 1 when the model or the reference does not
cross 10% or the gap exceeds 0.25 dB in either direction. One configuration
chosen with ``--bg``, ``--rate``, ``--qm`` or ``--harq`` runs every point of
``--snr`` instead, unless ``--search`` asks for the same search as the full
run. With the seed unchanged, such a run repeats the full run's row of that
configuration.

.. list-table::
   :header-rows: 1

   * - target
     - run
     - in CI
   * - ``make bler``
     - the customer's command, ``--snr 0.5:0.25:3.0`` with ``BLER_BLOCKS``
       blocks per point (20,000 by default) on ``BLER_THREADS`` threads (2),
       keeping its points in ``BLER_POINTS``
       (``doc/bler_points_<blocks>.txt``), with any further options in
       ``BLER_OPTIONS``
     - no
   * - ``make bler-smoke``
     - the same search at Zc 64 with 100 blocks per point. Every configuration
       must cross 10% with a gap below 1 dB. This bound only catches a broken
       decoder or search and is not the target.
     - yes
   * - ``make bler-reference``
     - the comparison with py3gpp above, 14 blocks
     - yes

Point record
~~~~~~~~~~~~

With ``--points FILE`` every finished point is appended to the file as one
line, and a point that the file already holds is read back instead of
decoded. The output marks such a point ``recorded``. A point is keyed by its
configuration, seed, Es/N0, block limit and error stop, and the noise of a
block depends only on the seed, the Es/N0 and the block number, so a point
read back has the counts that decoding it again would give. Because of this,
a run that was stopped is resumed by starting it again with the same file.
The record must be emptied when a decoder changes.

.. list-table::
   :header-rows: 1

   * - column
     - contents
   * - ``bg``, ``rate``, ``harq``, ``zc``, ``qm``, ``filler``,
       ``iterations``, ``seed``
     - configuration (``harq`` 1 for rv0+rv2)
   * - ``limit``, ``stop``
     - block limit of the point and the error count that ends it early (0
       for none), so pilot points have the pilot's limit and a stop of 0
   * - ``es_n0_db``
     - Es/N0 of the point
   * - ``blocks``
     - blocks decoded
   * - ``model``, ``reference``, ``plain``, ``normalized``
     - block errors of each decoder, -1 for an information decoder left out
       with ``--target-only``

Results
~~~~~~~

``make bler BLER_BLOCKS=1000 BLER_THREADS=3`` ran the seven configurations
at 1,000 blocks per point in about 11 minutes on three threads of the shared
machine. Its points are in ``doc/bler_points_1000.txt``. Each block draws its
noise from a seed of its own, so the thread count does not change the result.

.. list-table::
   :header-rows: 1

   * - configuration
     - model, Es/N0 at 10% (dB)
     - reference (dB)
     - gap (dB)
     - target 0.25 dB
     - gap to normalized min-sum (dB)
     - gap to plain min-sum (dB)
   * - BG1 rate 1/3 rv0
     - -0.771
     - -0.707
     - -0.064
     - met
     - -
     - -
   * - BG1 rate 3/4 rv0
     - 4.408
     - 4.453
     - -0.046
     - met
     - -
     - -
   * - BG2 rate 1/3 rv0
     - -0.610
     - -0.563
     - -0.047
     - met
     - -
     - -
   * - BG2 rate 3/4 rv0
     - 4.558
     - 4.548
     - +0.010
     - met
     - -0.058
     - -0.131
   * - BG1 rate 3/4 rv0+rv2
     - -0.207
     - -0.139
     - -0.068
     - met
     - -
     - -
   * - BG2 rate 3/4 rv0+rv2
     - 0.064
     - 0.107
     - -0.043
     - met
     - -0.091
     - -
   * - BG1 rate 1/2 rv0
     - 1.503
     - 1.565
     - -0.063
     - met
     - -
     - -

Near 10% the model's BLER falls by a factor of about 10 or more per step of
0.25 dB, so each 10% point rests on the two grid points around it. The model
reaches 10% slightly earlier than the reference in six of seven
configurations.

The search leaves most 10% points of the information decoders outside its
points. To measure them, each configuration was also run over a fixed range
of Es/N0 at 1,000 blocks per point with all four decoders, by the commands
below, which keep their points in ``doc/bler_points_1000.txt`` as well. These
runs gave the same model and reference figures as the table above, because
the points around those 10% points hold the same blocks.

.. list-table::
   :header-rows: 1

   * - configuration
     - Es/N0 range (dB)
     - gap to normalized min-sum (dB)
     - gap to plain min-sum (dB)
   * - BG1 rate 1/3 rv0
     - -1.0 to 0.75
     - -0.319
     - -1.276
   * - BG1 rate 3/4 rv0
     - 4.25 to 5.0
     - -0.111
     - -0.463
   * - BG2 rate 1/3 rv0
     - -1.0 to 0.5
     - -0.237
     - -0.935
   * - BG2 rate 3/4 rv0
     - 4.25 to 4.75
     - -0.058
     - -0.131
   * - BG1 rate 3/4 rv0+rv2
     - -0.5 to 0.75
     - -0.234
     - -0.898
   * - BG2 rate 3/4 rv0+rv2
     - -0.25 to 0.5
     - -0.091
     - -0.330
   * - BG1 rate 1/2 rv0
     - 1.25 to 2.75
     - -0.249
     - -0.926

.. code-block:: text

   gdr_harness --bler --model-only --bg B --rate R [--harq] --snr FIRST:0.25:LAST \
     --blocks 1000 --threads 3 --points doc/bler_points_1000.txt

Plain min-sum, which is what py3gpp 0.6.0 runs for ``'Offset min-sum'``,
needs 0.13 to 1.28 dB more than the model. Against it the target would be
missed in six of seven configurations, and this was the comparison before the
offset was applied to the reference.

The customer's command at the default of 20,000 blocks per point was run
on three threads of the shared machine, one configuration after another. The
first full point (BG1 rate 1/3 at -1.0 dB) was decoded by ``make bler
BLER_THREADS=3`` with all four decoders. The run was then restarted as
``make bler BLER_THREADS=3 BLER_OPTIONS=--target-only``, which read that
point back and decoded the rest with the model and the reference only, in
37 minutes. Every configuration finished its search and meets the target,
with gaps of -0.077 to +0.014 dB. Starting the same command again read every
point back from the record and printed the same figures in under a second.
The record, ``doc/bler_points_20000.txt``, is included below.

.. list-table::
   :header-rows: 1

   * - configuration
     - full points (Es/N0, dB)
     - model, Es/N0 at 10% (dB)
     - reference (dB)
     - gap (dB)
     - target 0.25 dB
   * - BG1 rate 1/3 rv0
     - -1.00, -0.75, -0.50
     - -0.769
     - -0.699
     - -0.070
     - met
   * - BG1 rate 3/4 rv0
     - 4.25, 4.50
     - 4.409
     - 4.462
     - -0.052
     - met
   * - BG2 rate 1/3 rv0
     - -1.00, -0.75, -0.50
     - -0.614
     - -0.543
     - -0.071
     - met
   * - BG2 rate 3/4 rv0
     - 4.25, 4.50, 4.75
     - 4.564
     - 4.550
     - +0.014
     - met
   * - BG1 rate 3/4 rv0+rv2
     - -0.50, -0.25, 0.00
     - -0.206
     - -0.139
     - -0.067
     - met
   * - BG2 rate 3/4 rv0+rv2
     - -0.25, 0.00, 0.25
     - 0.067
     - 0.110
     - -0.043
     - met
   * - BG1 rate 1/2 rv0
     - 1.25, 1.50, 1.75
     - 1.488
     - 1.565
     - -0.077
     - met

.. literalinclude:: bler_points_20000.txt
   :language: text

Gate-level simulation
---------------------

``make gatesim`` synthesizes three units with Yosys for ASAP7 and runs each
netlist under its own unit testbench, unchanged. ``dv/gatesim/synth_gate.tcl``
maps as the unit synthesis does (``syn/synth_unit.tcl``): RVT cells, ABC on
the slow-corner libraries at 1,876 ps, and the register-file macros kept as
black boxes. Verilator compiles the netlist with the cell models and the C++
testbench of the unit, and the model starts from random state.

The combinational cells are the platform's own RVT models
(``$FLOW_HOME/platforms/asap7/verilog/stdcell``, the ``*RVT*.v`` files and
``empty.v``). The flip-flops are not. Verilator 5.052 evaluates the
edge-sensitive UDP tables of the platform's flip-flop models one instance
after another, so in a chain of two ``DFFASRHQNx1`` cells the second took the
first one's new value at the same edge. With those models the circulant
shifter netlist failed 1,450 of its 2,656 checks, and with the models below
it passes. The flip-flops used by the netlists are therefore replaced by behavioural models of the same
cells in ``dv/gatesim/gdr_seq_cells.v``, as the platform's ``dff.v`` does for
Verilator. A sequential cell without a model fails elaboration. The
register-file macros are simulated by behavioural models
(``dv/gatesim/gdr_fakeregfile.v``) that return the old word when a read and a
write meet on one address, as ``gdr_ram_1r1w`` assumes. Netlists stay in
``build/gatesim`` and are never committed.

``make gatesim-fault`` changes the first XOR2 cell of the CRC netlist into an
XNOR2 and passes only if the unit test then fails, so a netlist that differs
from its RTL cannot pass unnoticed.

The simulation has zero delay and two-state values. It checks the logic of
the netlist, not its timing, and an unknown value starts at a random level
instead of X. Icarus with the platform's models ran the CRC netlist at about
200 evaluations per second, too slow for the unit tests (the CRC test makes
1.2 million), and was not used.

.. list-table::
   :header-rows: 1

   * - target
     - netlist (top, parameters)
     - cells
     - unit test
     - result
   * - ``make gatesim-circ_shifter``
     - ``gdr_circ_shifter``, LANES 96, WIDTH 8, STAGES 3
     - 24,564
     - 1,290 rotations over every lifting size up to 96, a reset in
       mid-traffic
     - 2,818 checks, no mismatch
   * - ``make gatesim-crc``
     - ``gdr_crc_tb`` (CRC24A, CRC24B and CRC16 units)
     - 5,416
     - every length from 1 to 8,448 bits, remainder save and restore
     - 244,181 checks, no mismatch
   * - ``make gatesim-out_packer``
     - ``gdr_out_packer_tb``, LANES 96, look-aside (INLINE 0)
     - 89,290 and 24 ``fakeregfile_128x64``
     - 100 jobs on several queues, 16 transport blocks failing their CRC,
       a reset in mid-traffic
     - 20,097 checks, no mismatch

Only these unit configurations were simulated at gate level. The 384-lane
shifter, the inline build of the packer and the other units were not.

Whole top
~~~~~~~~~

``make gatesim-top`` synthesizes both tops at the fewest lanes they accept
and checks that each netlist leaves reset from X in Icarus. The look-aside
netlist also runs one top-level test in the harness.
``dv/gatesim/synth_top.tcl`` reads the build's file list without
``GDR_ASAP7_MACROS`` and maps as the unit script does, except for the arrays
of the RAM wrappers (``gdr_ram_1r1w``, ``gdr_ram_1p``). These are left
unmapped and written into the netlist as behavioural Verilog arrays, so the
netlist simulates without macro models and at a size that a simulator can
hold. Every other array, register and gate is a cell of the platform.

``LANES=2`` is the smallest value either top elaborates with (lifting size 2
is the smallest in the standard). The HARQ page count (8,192) and the LLR
pool size of the look-aside top are fixed inside it and are synthesized at
full size. The inline top is synthesized with ``HARQ_BYTES=4096``
(``GATESIM_TOP_HARQ_BYTES``), two pages of 2,048 bytes. It is the smallest
value that elaborates cleanly, because one page leaves a page address of zero
width and a smaller value does not elaborate.

.. list-table::
   :header-rows: 1

   * - top and parameters
     - cells
     - behavioural arrays
     - flip-flops
     - Yosys wall-clock time and peak memory
   * - ``gdr_top_la``, ``LANES=2``
     - 575,551
     - 125
     - 73,316
     - 1,217 s, 5.0 GB, beside a layout run
   * - ``gdr_top_in``, ``LANES=2``, ``HARQ_BYTES=4096``
     - 573,102
     - 132
     - not recorded
     - 1,365 s (the whole target took 7.3 GB)

Reset from X
^^^^^^^^^^^^

``make gatesim-top-la-xcheck`` and ``make gatesim-top-in-xcheck`` compile the
netlist in Icarus with every ``*RVT*.v`` model of the platform and
``empty.v``, flip-flops included, so each register and each array word starts
at X, as it does at power-up. The testbench (``dv/gatesim/gdr_top_la_xcheck.sv``
or ``dv/gatesim/gdr_top_in_xcheck.sv``) holds ``rst_ni`` low from time zero
for 8 cycles with every input at an idle, known level, releases it and runs
256 idle cycles. It then reads ``ID`` and ``CAPS`` over the register port and
compares them with the values of the interface specification
(``0x47445210``, and ``LANES`` with 16 queues, with bit 16 set for the inline
build). Outputs are sampled on the falling clock edge. The inline testbench
keeps the input stream idle and the output stream ready, and reads over APB
with a setup cycle followed by access cycles until ``pready``.

The control outputs are these:

.. list-table::
   :header-rows: 1

   * - interface
     - control outputs
   * - AXI4-Lite slave (LA)
     - ``awready``, ``wready``, ``bvalid``, ``bresp``, ``arready``,
       ``rvalid``, ``rresp``
   * - ``m0_axi`` and ``m1_axi`` masters (LA)
     - ``awvalid``, ``wvalid``, ``bready``, ``arvalid``, ``rready``
   * - APB slave (IN)
     - ``pready``, ``pslverr``
   * - ``s_axis_llr`` and ``m_axis_out`` (IN)
     - ``s_axis_llr_tready``, ``m_axis_out_tvalid``
   * - interrupts
     - ``irq_o[15:0]``

Every control output must be 0 or 1 at every sample from the first falling
edge with reset asserted to the end of the run, so the bound after release is
zero cycles. As the interface specification requires, every ready output and
every master valid output must also be low in each reset cycle and ahead of
the first two rising edges after release, so that no transfer is accepted or
started at those edges. Address, ID, length, data, strobe, ``tkeep``,
``tuser`` and ``tlast`` outputs are payload. They are counted, not checked,
and the count of unknown payload bits at the end is printed. The target fails
on any unknown control bit, on a wrong or missing register response, and when
Icarus or the log line of the result is missing.

Linked by hand with the RTL in Verilator (two-state, at the same
parameters), the inline testbench reads both registers as specified and passes its 1,402
checks. That run checks the testbench only.

Top-level test on the netlist
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``make gatesim-top-la-test`` builds the harness with Verilator from the
netlist instead of the RTL file list, with ``GDR_LANES`` set to the netlist's
lanes. The netlist is flat, so the harness's wrapper of the top
(``gdr_dut_la.cpp``), which samples named nets of ``gdr_core``, is replaced
by ``dv/gatesim/gdr_dut_la_gate.cpp``, which drives and reads the ports only.
Tests that read those nets (``flush_busy``, the throughput and trace runs)
cannot run on this build. Linked by hand with the RTL model of the harness
built at ``HARNESS_LANES=2`` in place of the netlist, the port-only wrapper
passes ``retx_qm_e`` in the same 6,876 cycles as the harness's own wrapper.

Verilator 5.052 does not finish this netlist when the cells are modules. Its
module-inlining pass counts every instance of a module once for each of its
instances, which is quadratic in the instances of one cell type (about
1.6 x 10^10 steps, with 75,838 ``AO21x1`` cells alone). Flattening the
combinational cells with Yosys first removed most instances but left a
netlist of 2.5 million wires and assigns, and Verilator ran out of a 10 GB
limit within two minutes of reading it. ``dv/gatesim/inline_cells.py`` therefore writes every cell instance
of the netlist as plain Verilog before Verilator reads it, and the build
target compiles that file (``netlist_inline.v``) alone.

* A combinational cell becomes one assign per output. Its expression is the
  network of ``and``, ``or``, ``not`` and ``buf`` primitives of the cell's
  model in the platform's ``*RVT*.v`` files (the ``SEQ`` file excluded),
  composed into one expression over the nets on the cell's pins.
* A flip-flop becomes a reg, an always block and an assign to the net on its
  output pin, with the function of its model in
  ``dv/gatesim/gdr_seq_cells.v``. An asynchronous pin tied to ``1'h1``
  cannot act and is left out of the sensitivity list.
* Every pin keeps its net, and every other line of the netlist, the
  behavioural arrays included, is copied unchanged. An instance of a cell
  without a model, a model that uses anything but gate primitives, a pin
  that does not match the model and an unparsed pin line stop the script.

``make gatesim-cells`` writes a testbench with the same script that drives
every input combination into each of the 169 combinational models and into
its expression, and runs it in Icarus, where the models' own primitives are
evaluated. It compares 7,876 vectors with no mismatch, and with ``|`` turned
into ``^`` in the script it reports 1,893 mismatches.

``make gatesim-crc-flat`` runs the CRC netlist, written inline the same way,
under the CRC unit test and passes its 244,181 checks with no mismatch. With
one flip-flop's ``~D`` changed to ``D`` by hand, the same test reports
47,521 mismatches. The circulant shifter netlist (3,878 ``DFFHQx4`` cells,
the non-inverting flip-flop) was also run inline by hand under its unit test
and passed its 2,818 checks.

Verilator runs on its own and the C++ is compiled afterwards, one generated
file per compiler (``--output-groups 0``) at ``-O0`` (``GATESIM_OPT``) with
two jobs, because Verilator's default grouping put a quarter of the 264 MB
of generated C++ into each compiler.

The test is ``retx_qm_e`` (``GATESIM_TOP_TEST``), a BG1 transport block sent
as rv0, rv2 and rv3 with Qm 6, 2 and 8 and three values of E, combined
through the HARQ buffer in card memory, with every completion and output
compared with the model. At two lanes the harness picks lifting size 2 for
it. ``bg1_single`` and ``bg2_single`` cannot run at this size, because their
first code block needs a lifting size of 48 and 28. On the RTL built with
``HARNESS_LANES=2`` they end with the descriptor error the parser gives for a
lifting size above ``LANES`` and fail their decode check, which is the
expected outcome at that size, while ``retx_qm_e`` passes in 6,876 cycles.

.. list-table::
   :header-rows: 1

   * - target
     - result
   * - ``make gatesim-top-la-xcheck``
     - passes on the RTL before the LLR-pool release fix: 4,980 checks over
       8 reset cycles and 269 later cycles, every control output known from
       the first sample in reset, the quiet rule met, ``ID`` (``0x47445210``) and ``CAPS`` read
       back as specified. The run before the front end's timing change gave
       the same checks on a netlist of 575,825 cells after 1,539 s of
       synthesis, 7.3 GB at the peak. An earlier netlist of 491,106 cells
       left 764 of 982 payload bits X at the end, and Icarus took 5 min 43 s
       and 6.2 GB.
   * - ``make gatesim-top-in-xcheck``
     - passes on the RTL before the front end's timing change:
       1,402 checks over 8 reset cycles and 271 later cycles, ``ID`` and
       ``CAPS`` read back as specified, on a netlist of 573,102 cells after
       1,365 s of synthesis, 31 minutes in all and 7.3 GB at the peak. An
       earlier run left 337 of 369 payload bits X at the end.
   * - ``make gatesim-top-la-test``
     - passes on the RTL before the LLR-pool release fix: ``retx_qm_e`` at
       seed 1 on a netlist of 575,551 cells (575,426 after inlining, 73,316 flip-flops), three
       completions, three transport blocks compared with the model, no
       error, in 6,892 cycles. Synthesis took 1,217 s and 5.0 GB, Verilator
       486 s, the C++ build 374 s, and the whole target 36 minutes beside a
       layout run. The first run, on a netlist of 491,106 cells, took 6,876 cycles, as on
       the RTL of its time.

An earlier look-aside netlist failed the reset check with
``m1_axi_rready_o`` unknown from the third cycle after release, because
``gdr_harq_prefetch`` drove it from the head entry of an empty, unreset FIFO.
The look-aside results above are for netlists synthesized after the RTL
fix.

The same harness was built by hand from a copy of the written netlist in
which one flip-flop of the transport-block CRC16 register
(``u_out_packer.u_deseg.u_tb_crc16.crc_q[5]``) takes ``D`` in place of
``~D``. ``retx_qm_e`` then fails at cycle 6,404, because the third
completion reports both CRC checks failed where the model passes them.

``make gatesim-top`` is not part of CI. The look-aside synthesis alone takes
over 20 minutes, and the Icarus run needs 6.2 GB. It belongs with
``make pnr`` among the release checks.


Formal proofs
-------------

Each proof is a wrapper in ``dv/formal`` that instantiates one unit at a
small size and drives every input from a single free stimulus vector. Inputs
are kept legal by construction (a request that the unit's rules forbid is
turned into an idle cycle), so the only assumption is a reset in the first
cycle. Reset may also be asserted at any later cycle. The wrapper holds an
independent reference and states the properties as clocked one-expression
``assert property`` statements, which Yosys (``read_slang``) and Verilator
both accept. The proofs read the RTL with ``SYNTHESIS`` defined, so the
unit's own assertions are left to simulation. ``make formal-sim`` runs the
same wrappers in Verilator for 200,000 cycles of random stimulus with a reset
about every 4,096 cycles, where the unit's assertions are active as well.

A proof is either complete (k-induction or PDR, for every reachable state)
or bounded, in which case every behaviour up to the stated number of cycles
after reset is covered. A proof that runs past its time-out of 20 minutes
fails.

.. list-table::
   :header-rows: 1

   * - proof
     - unit and size
     - reference and properties
     - method
     - result
   * - ``circ_shifter``
     - ``gdr_circ_shifter``, 2-bit lanes: 8 lanes at 1, 2 and 4 stages, 13
       lanes at 3 stages
     - direct rotation, lane l takes lane (l + shift) mod Zc and lanes from
       Zc up are zero, for every Zc from 1 to the lane count and every
       shift up to Zc; output valid exactly STAGES cycles after input
     - k-induction
     - proved, 2 to 3 s per task
   * - ``fifo``
     - ``gdr_fifo``, 3-bit words, depth 1, 3 and 4
     - reference queue: count, ready, valid and pop data in push order;
       flush empties the queue and drops a push of the same cycle
     - PDR
     - proved, 2 to 10 s per task
   * - ``ram``
     - ``gdr_ram_1r1w`` and ``gdr_ram_1p``, 2-bit words, depth 4 and 5
     - shadow array: a read returns the last word written to its address
       since reset, a read in the cycle of a write to the same address
       returns the old word, read data hold until the next read
     - PDR
     - proved, 3 to 4 s per task
   * - ``crc``
     - ``gdr_crc``, 8-bit beats, CRC24A, CRC24B and CRC16
     - bitwise register, data bit 0 first: the remainder equals the bitwise
       CRC of the beat with bits from ``bits_i`` up taken as zero; while no
       short beat was followed by more data, ``zero_o`` is set exactly when
       the bitwise CRC of the bits given is zero
     - PDR, any length
     - proved, 9 to 123 s per task
   * - ``harq_alloc``
     - ``gdr_harq_alloc``, 4 pages, queues 0 and 15, quotas 0 to 15 that
       may change in any cycle, page count register 0 to 15
     - page ownership: no page is handed out while a chain holds it, pages
       come from the usable range in the order of a reference free list
       (chains joined whole behind the pages left), the free count and the
       list length match, the free list and the chains never share a page
       after a join, a join writes only the link of the list's tail, a pop
       reads only the link of its head, ``check_ok_o`` one cycle after a
       request matches the pool rule for that request and the counts of its
       cycle and the quota of its own cycle, no charge takes a queue beyond
       the quota of the cycle in which it is made, reserved pages are always
       free
     - bounded, 12 cycles
     - no failure up to 12 cycles, 20 s
   * - ``pool_alloc``
     - ``gdr_pool_alloc``, 4 pages, prefetch of 2, two chains
     - page ownership as above, free count, next-page lookups return the
       link written for that page, a free page reaches the prefetch output
       within 3 cycles
     - k-induction, depth 2 (yices)
     - proved, 10 to 48 s
   * - ``out_order``
     - ``gdr_out_order`` with the package cut to 2 queues, 4 ring slots and 4
       output slots
     - per-queue sequence numbers: every release is the oldest job of its
       queue not yet released (in order, never twice, never unregistered),
       with its own job identity, and a decoded job leaves only after its
       engine, fill and HARQ events
     - k-induction, depth 2 (bitwuzla)
     - proved, 24 to 187 s
   * - ``pool_share``
     - ``gdr_pool_share`` with the package cut to 2 queues and 4 ring slots,
       inline and look-aside builds, shares of 0 to 7 pages in a pool of 8
     - counts of the wrapper: ``used_o`` of each queue is the pages taken for
       it less the pages spliced back for it, and it does not change in a
       cycle with no page or splice of that queue. Inline, ``room_o`` is set
       exactly while the queue holds less than its share, a queue at or above
       its share takes no page, and while its share is unchanged since reset
       it never holds more. Look-aside, a request is forwarded only to a
       free chain, into an output register that is empty or being taken, and
       with the queue's pages in use and reserved plus ceil(beats / 64)
       within the share, and it is forwarded whenever these hold and the
       register is empty. The pages in use and reserved stay within a share
       not written since reset, the output register holds the request taken
       until it is accepted, and the reservation read returns the pages of
       the job's last forwarded request in the next cycle
     - PDR
     - proved, 3 s (inline) and 11 s (look-aside)

The environments keep these rules of the surrounding units. The HARQ
allocator gets one reservation at a time whose pages are popped before the
next, as the process table issues them. The wrapper links the pages of each of
two chains in a next-page table of its own and joins a chain whole, in any
cycle but one with a charge and never while a page of it is still to come. The
table returns read data only in the cycle after the read and a free value
otherwise, as other readers share the port. Because the allocator registers its quota check, a
reservation is charged only when its request was presented unchanged in the
cycle before and no page moved and nothing was charged in that cycle, as the
process table holds a request until its decision. The page count is taken in
reset and held, and the quotas may change in any cycle, including the one
between a check and its charge. On the RTL before the quota was compared in
the decision cycle the proof fails at step 3.
Two stimulus fields of the allocator wrapper only shape the random runs. One
holds the request of the cycle before, and a join needs two more bits set,
so in simulation a request is held in about half of the cycles and a join
offered in about one of eight. A chain then often waits for its join while
the other queue's reservation takes pages, and the two meet. The proof
drives these bits freely, so the behaviour it covers is unchanged. The
LLR-pool allocator gets chains that the wrapper builds page by page and
returns whole, in a cycle that does not add to the returned chain. The order
lists get at most one engine, fill and HARQ event per decoded job and an
output slot that no other job in flight holds. The share unit takes a page only
while fewer than 8 pages are held in all, in the inline build only while it
reports room for the queue, and in the look-aside build only with a draw of at
least one page from the queue's reservation. A beat draws at most 64 pages and
no more than its queue has reserved, a splice returns at most 64 pages and no
more than the queue holds, and a request has 1 to 4,096 beats. The inline
build gets no requests. Shares are written in any cycle and the chain-free
flag, the output ready and the reads are free. Because the share check may
count pages returned in its own cycle, a forward is checked against the counts
after that cycle, and it must happen whenever the counts before it leave room.
The properties leave open what the specification does not state: ``room_o``
in the look-aside build, a request offered while the output register is being
taken, and a read of a job never forwarded since reset or forwarded in the
cycle of the read.

The two complete proofs need invariants beyond their properties, which the
wrappers state as further properties over the unit's registers and RAM
contents, read by hierarchical names. In the LLR-pool allocator every page is
exactly one of fresh (at or above the sequential pointer), in the prefetch
FIFO, on the free list as walked from its head through the link and splice
banks, or held by one chain. Each held chain runs from its head through all
its members to its tail, the allocator's link of every held page with a
successor is that successor, and the prefetch output is empty for at most one
cycle while pages are free. In the order lists the queues other than the
first and the last stay empty, and every job registered and not yet released
is in exactly one place (the release register, the head or its list read in
flight, or the stored entries from the fetch pointer), in registration order
with its own tag and identity. A busy output slot belongs
to exactly one such decoded job, the engine, fill and HARQ flags of the unit
are set exactly for the events sent for jobs not yet released, and a ready
head is done and the registered grant picks one ready head.

The invariants were checked against faults added by hand to a copy of each
unit. A bounded run of the same wrapper (20 cycles for the allocator, 14 for
the order lists) found a counterexample for each of three faults in each:
the splice link of the free-list tail left unmarked, the next free-list
head not read while two pages remain, and the next-page lookup that no
longer yields to the prefetch (allocator, steps 6 to 8), and a head counted
as done without its HARQ event, the fetch pointer advanced by two, and the
HARQ flag set instead of cleared at release (order lists, steps 5 to 8). The
first order-list fault also fails ``p_slot_done``. The package copy for the
order lists is written by ``make`` from ``rtl/gdr_pkg.sv`` with six
constants changed, and the rule fails when any of them is not found. PDR
(``abc pdr``) without these invariants did not close the LLR-pool allocator
in 7 minutes or the order lists in 19 minutes, and both runs were stopped.

The share unit needs no invariants, and its properties were checked against
faults in the same way. PDR and a bounded run of the same wrapper (12 cycles,
``smtbmc``) each found a counterexample for three faults: ``room_o`` set
while the queue holds exactly its share (inline, ``p_room`` at step 2, then
``p_refused_at_share`` and ``p_within_share``), a splice taken from the count
of the beat's queue instead of its own (``p_used`` and ``p_untouched``, steps
4 and 5), and the share check without the reserved pages (look-aside,
``p_forward_rule`` at step 3, then ``p_within_share``). Five more faults fail
each property that these leave passing, in the bounded run at steps 2 to 4:
the reservation RAM written at the read address (``p_resv_read``), the output
register emptied without ``llr_fetch_req_ready_i`` (``p_out_valid``), the
share check with ``<`` (``p_forward_progress``), ``fetch_take_o`` driven by
the ready alone (``p_take``) and the output register loaded with its own
value (``p_out_req``). The proof reads the same package copy as the order
lists.

The allocator proofs show that a page is never handed out twice when every
holder returns only its own pages. The chains themselves are kept by
``gdr_harq_proc`` and ``gdr_llr_pool``, which are not proved. The share
proof takes its pages, splices and reservation draws from the rules above, so
it does not show that ``gdr_llr_pool`` reports every page of its chains to the
unit. The CRC unit at 256-bit beats, the shifter at 96 lanes, the allocators
at 8 pages, the order lists at full size and the share unit with 16 queues of
32 slots (shares of 0 to 15 pages, a pool of 128) are run in ``make
formal-sim`` only,
where the invariants above are checked as well. A proof of the LLR-pool
allocator at 8 pages with the same invariants did not finish its induction
step in 15 minutes and was stopped.

``make formal`` runs every proof, two at a time, and ``make formal-short``
runs the complete proofs (shifter, FIFO, RAM wrappers, CRC, LLR-pool
allocator, order lists, share unit). The times of the shifter, FIFO, RAM and CRC proofs
are from ``make formal FORMAL_JOBS=1``, which took 197 s for them. The HARQ
allocator proof was run alone with ``make formal-harq_alloc.pages4`` after its
stimulus fields were added (96 s before them). The LLR-pool allocator and order-list proofs took 10
and 24 s through ``scripts/run_suite.py``, as ``make formal-short`` runs them,
and 48 and 187 s in earlier runs with ``make formal-pool_alloc.pages4`` and
``make formal-out_order.small``, both on a shared machine at a load average
near 30 on eight cores. The share proofs took 3 and 11 s with ``make
formal-pool_share.inline`` and ``make formal-pool_share.lookaside``, and
``make formal-sim-pool_share_in`` and ``make formal-sim-pool_share_la`` took
11 and 10 s each, the Verilator build included. An unbounded proof of the HARQ
allocator with PDR (``abc pdr``) reached frame 21 in 20 minutes without
closing and was stopped. ``make ci`` runs the complete proofs and ``make
formal-sim``. The bounded proof of the HARQ allocator runs outside CI.

Findings
~~~~~~~~

``gdr_fifo``'s own ``pop_stable`` assertion fires when ``flush_i`` rises in
the cycle after a stalled pop, because its consequent requires the pop side
to stay valid through the flush. The FIFO itself behaves as the reference
(the proof passes), and every instance in the design ties ``flush_i`` low,
so the fault was latent. The assertion now lets a flush in the cycle after a
stall drop the head, and ``formal-sim-fifo_d3`` passes.
``formal-sim-fifo_d4_no_flush`` runs the same wrapper with the flush tied low
as in the design.

Deliberate faults
-----------------

``make mutants`` applies each row of ``dv/mutants/table.tsv`` to a copy of the
RTL and runs the row's test there (``dv/mutants/README.rst``). A row that
survives its test must be proved equivalent to the original or waived with a
reason in ``dv/mutants/resolved.tsv``. Two rows are waived (1 and 22), the
most the rules allow, so rows 19, 37 and 40, which survive their tests, must
be proved.

.. list-table::
   :header-rows: 1

   * - row
     - change
     - proof
     - result
   * - 19
     - ``gdr_harq_chain`` raises ``collect_q`` while a walk skips blocks
     - ``equiv/19.sby``, the unit against its copy with k-induction of depth 2
       and the register match stated in the wrapper
     - proved, 789 s
   * - 37
     - ``gdr_regs`` sets ``read_hit`` in the default arm of the queue area
     - ``equiv/37.ys``, sequential miters of the LA and IN builds, ABC
       ``dprove``
     - proved, 104 and 105 s
   * - 40
     - ``gdr_sched_admit`` sets every take bit when no correction is pending
     - ``equiv/40.ys``, sequential miter, ABC ``dprove``
     - proved, 7 s

The times are from ``python3 dv/mutants/equiv/prove.py 40 37 19`` on the
current RTL, which took 24 minutes in all at a load average near 30 on eight
cores. Row 40's line moved to line 640 with the scheduler's start and
placement changes, and the proof was repeated there. Rows 19 and 40 survive
their unit tests on the current RTL (``python3 scripts/mutants.py run --ids
19,40``, 2 equivalent and none open, 22 minutes). Row 37 was not run against
``top-la-registers`` again. The whole table was run by ``make mutants``
inside ``make ci`` on a clean clone, in 1,641 s, before the scheduler
changes, and passed: every row that survived its test was proved equivalent
or waived in ``dv/mutants/resolved.tsv``, and none was left unrun.
After the held-round scheduler rules it was run by ``make mutants`` alone in
3,516 s and inside ``.ci/run`` in 3,280 s, with the same verdicts. Through
the compiler cache of ``scripts/mutants.py`` it ran alone in 2,214 s with the
same verdicts. With rows 1 to 85 it passed inside ``.ci/run`` on a clean
clone in 1,356 s.

Coverage
--------

``make coverage`` builds every unit testbench, the proof wrappers of ``make
formal-sim`` and both top-level builds with Verilator coverage, runs the unit
tests and both top-level suites, merges the data with ``verilator_coverage``
and prints one line per RTL file (``dv/coverage/report.py``). The builds and
runs take place in a tree of links under ``build/coverage``, so they never
replace the models of ``make test``. Both instrumented top-level models and
the vectors are built before any top-level test starts. Unit builds collect
line, branch and toggle points. The 384-lane top-level builds collect line
and branch points and the cover points only, because toggle points make a
model that did not finish compiling in half an hour. Their one-time
initialisation code, which declares every point, is compiled at ``-O0`` and
the rest at ``-O1``. A point counts as hit when any instance of its file hit
it in any test. ``build/coverage/annotated`` holds the annotated sources and
``build/coverage/uncovered.txt`` the missed line and branch points.

The target is 90% of the lines and of the branches of every unit, and every
cover point of the job space must be hit. The report fails when a cover
point of the job space that was never hit is not named with its reason in
the Exclusions table below, and when a unit below the target misses more
line and branch points together than the table lists for it. Such a unit is
reported as "missed" with both counts, and a unit within its listed points as
"missed, listed".

``make coverage-ci`` makes the same check with line, branch and cover points
only, in ``build/coverage-ci``. It runs the unit tests and proof wrappers
while the two top-level models build, then both top-level suites without the
two flood runs, three targets at a time.

Cover points
~~~~~~~~~~~~

Cover points of the job space are bound into ``gdr_core`` in the top-level
coverage builds (``dv/coverage/gdr_func_cov.sv``).

.. list-table::
   :header-rows: 1

   * - group
     - cover points
   * - dispatch
     - each graph with each of the eight lifting-size sets and with Zc 384,
       Qm 1, 2, 4, 6 and 8, rv 0 to 3, HARQ off, refused, combine and append,
       a new-data indicator on a retransmission, several code blocks,
       limited buffer
   * - decode end
     - per engine: early termination on and converged, early termination
       on and stopped at the limit, early termination off
   * - completion
     - each of the 18 status codes, code-block CRC failure, transport-block
       CRC pass and failure, an ``OK`` completion that decoded without
       storing its soft bits
   * - flush and reset
     - a flush request, a flush while an engine is busy, reset release,
       reset asserted while an engine is busy
   * - corner cases of the requirements
     - rv3 with E above Ncb and fillers inside the circular buffer; a
       retransmission with another Qm or E than the first; any queue flushed
       while both engines decode its blocks and its HARQ work is not idle; a
       transport block whose last code block ends before an earlier one and
       fails the transport-block CRC; a retransmission that needs more pages
       than remain, seen as a later code block refused pages in a
       transmission whose first code block combined

Coverage results
~~~~~~~~~~~~~~~~

The figures below come from one run of ``make coverage`` on the RTL before
the staging buffer, the release stream and the deficit round robin were split
into submodules and before the queue manager's statistics counters were
split, so the rows name the modules as they were then. The run was made on
the shared machine under the load of a whole-top synthesis and other builds.
To finish in time, the target was stopped after 30 minutes, while its two
top-level models were compiling. The compile and both top-level
suites went on, ``make coverage-unit`` was started beside them, as ``make
coverage-ci`` does, and ``make coverage-report`` was run once both had
finished. The run therefore was not timed by the target itself. It took
5,538 s from start to report. The instrumented top-level models built in
parallel in 3,451 s (inline) and 3,890 s (look-aside), both top-level suites
then ran in about 24 minutes, and the unit tests and proof wrappers took
2,753 s, two targets at a time.

Two targets failed that are not in ``dv/known_failures.txt``, and both failed
in a build without coverage too, for faults of their testbenches that were
fixed after the run. ``unit-harq_backend`` read 12 wrong words within 20
cycles of the busy phase of its 128-page model of the on-chip HARQ storage.
Its testbench started a write run to a page whose read was presented but not
yet accepted, and checked the read against the new data. The storage gives no
order between a read and a write of one page in flight, which the HARQ
manager never issues for a live page. The target stops at its first failing
model, so its 1,024-page and AXI models were run by hand afterwards into the
same data folder, and both passed. In ``top-in-flush_busy``, job 8 of the
flushed queue completed with status ``OK``. Its decode had ended before the
flush took effect, and the test expected ``FLUSHED`` from every job posted
before the flush, although a job released before the flush keeps its own
status. The known failures ``top-la-sched_scale_swing``,
``top-in-sched_short_long``, ``top-in-sched_scale_swing``, ``top-la-fair``,
``top-in-fair`` and ``unit-sched-front_end`` failed as listed. The data of
every failing target is merged as well. ``make coverage-report`` passed.

A Verilator line point is a block of statements, so the counts are smaller
than the number of source lines. Toggle points come from the unit builds
only. The units that no unit test builds (``gdr_apb_slave``,
``gdr_axil_slave``, ``gdr_core``, ``gdr_regs``, ``gdr_rst_sync``) and
``gdr_bg_pkg``, which holds functions only, have no toggle figure. The toggle figures are not held against a target. ``gdr_out_packer``
only connects its submodules and has toggle points alone. ``gdr_pkg`` and the
two tops have no coverage points.

.. list-table::
   :header-rows: 1

   * - unit
     - lines
     - branches
     - toggles (unit builds)
     - 90% lines and branches
   * - ``gdr_apb_slave``
     - 5/6 (83.3%)
     - 11/12 (91.7%)
     - -
     - missed, listed
   * - ``gdr_axi_rd``
     - 25/25 (100.0%)
     - 28/28 (100.0%)
     - 2,755/3,378 (81.6%)
     - met
   * - ``gdr_axi_wr``
     - 25/25 (100.0%)
     - 58/58 (100.0%)
     - 2,165/2,794 (77.5%)
     - met
   * - ``gdr_axil_slave``
     - 2/2 (100.0%)
     - 26/26 (100.0%)
     - -
     - met
   * - ``gdr_bg_pkg``
     - 58/58 (100.0%)
     - 5/10 (50.0%)
     - -
     - missed, listed
   * - ``gdr_bg_rom``
     - 517/517 (100.0%)
     - 2/2 (100.0%)
     - 497/532 (93.4%)
     - met
   * - ``gdr_circ_shifter``
     - 6/7 (85.7%)
     - 12/12 (100.0%)
     - 9,998/10,010 (99.9%)
     - missed, listed
   * - ``gdr_core``
     - 4/4 (100.0%)
     - 4/4 (100.0%)
     - -
     - met
   * - ``gdr_crc``
     - 7/11 (63.6%)
     - 2/4 (50.0%)
     - 1,308/1,308 (100.0%)
     - missed, listed
   * - ``gdr_fifo``
     - 7/7 (100.0%)
     - 10/10 (100.0%)
     - 1,598/1,606 (99.5%)
     - met
   * - ``gdr_harq_ahead``
     - 33/34 (97.1%)
     - 50/50 (100.0%)
     - 2,815/3,132 (89.9%)
     - met
   * - ``gdr_harq_ahead_buf``
     - 17/17 (100.0%)
     - 34/34 (100.0%)
     - 2,809/2,996 (93.8%)
     - met
   * - ``gdr_harq_ahead_order``
     - 8/8 (100.0%)
     - 18/18 (100.0%)
     - 236/242 (97.5%)
     - met
   * - ``gdr_harq_ahead_pick``
     - 13/13 (100.0%)
     - 18/18 (100.0%)
     - 2,586/4,366 (59.2%)
     - met
   * - ``gdr_harq_alloc``
     - 7/7 (100.0%)
     - 16/16 (100.0%)
     - 1,196/1,600 (74.8%)
     - met
   * - ``gdr_harq_axi``
     - 19/19 (100.0%)
     - 46/46 (100.0%)
     - 2,804/3,668 (76.4%)
     - met
   * - ``gdr_harq_chain``
     - 38/39 (97.4%)
     - 66/66 (100.0%)
     - 3,482/5,634 (61.8%)
     - met
   * - ``gdr_harq_cols``
     - 8/8 (100.0%)
     - 12/12 (100.0%)
     - 238/290 (82.1%)
     - met
   * - ``gdr_harq_inflight``
     - 14/14 (100.0%)
     - 30/30 (100.0%)
     - 3,454/3,702 (93.3%)
     - met
   * - ``gdr_harq_mgr``
     - 1/1 (100.0%)
     - 4/4 (100.0%)
     - 3,811/4,288 (88.9%)
     - met
   * - ``gdr_harq_prefetch``
     - 17/17 (100.0%)
     - 44/44 (100.0%)
     - 1,938/2,056 (94.3%)
     - met
   * - ``gdr_harq_proc``
     - 36/36 (100.0%)
     - 54/54 (100.0%)
     - 4,277/4,492 (95.2%)
     - met
   * - ``gdr_harq_sram``
     - 13/13 (100.0%)
     - 30/30 (100.0%)
     - 4,686/4,688 (100.0%)
     - met
   * - ``gdr_harq_wb``
     - 4/4 (100.0%)
     - 14/14 (100.0%)
     - 521/552 (94.4%)
     - met
   * - ``gdr_irq_coalesce``
     - 3/3 (100.0%)
     - 6/6 (100.0%)
     - 165/224 (73.7%)
     - met
   * - ``gdr_job_parser``
     - 60/60 (100.0%)
     - 58/58 (100.0%)
     - 477/674 (70.8%)
     - met
   * - ``gdr_ldpc_core``
     - 18/19 (94.7%)
     - 30/32 (93.8%)
     - 1,383/1,422 (97.3%)
     - met
   * - ``gdr_ldpc_fetch``
     - 34/34 (100.0%)
     - 34/34 (100.0%)
     - 2,070/2,202 (94.0%)
     - met
   * - ``gdr_ldpc_lane_array``
     - 29/30 (96.7%)
     - 57/58 (98.3%)
     - 2,416/2,416 (100.0%)
     - met
   * - ``gdr_ldpc_readout``
     - 10/10 (100.0%)
     - 10/10 (100.0%)
     - 1,131/1,158 (97.7%)
     - met
   * - ``gdr_ldpc_sched``
     - 64/64 (100.0%)
     - 74/74 (100.0%)
     - 6,592/6,668 (98.9%)
     - met
   * - ``gdr_llr_fetch``
     - 4/5 (80.0%)
     - 7/8 (87.5%)
     - 1,629/1,738 (93.7%)
     - missed, listed
   * - ``gdr_llr_pool``
     - 42/42 (100.0%)
     - 104/104 (100.0%)
     - 2,965/3,494 (84.9%)
     - met
   * - ``gdr_out_cpl``
     - 3/3 (100.0%)
     - 6/6 (100.0%)
     - 856/918 (93.2%)
     - met
   * - ``gdr_out_deseg``
     - 31/31 (100.0%)
     - 49/50 (98.0%)
     - 4,526/4,894 (92.5%)
     - met
   * - ``gdr_out_gather``
     - 12/12 (100.0%)
     - 30/30 (100.0%)
     - 2,460/2,464 (99.8%)
     - met
   * - ``gdr_out_order``
     - 28/28 (100.0%)
     - 48/48 (100.0%)
     - 3,531/3,918 (90.1%)
     - met
   * - ``gdr_out_packer``
     - -
     - -
     - 1,645/1,784 (92.2%)
     - met
   * - ``gdr_out_slots``
     - 5/5 (100.0%)
     - 10/10 (100.0%)
     - 1,034/1,040 (99.4%)
     - met
   * - ``gdr_pool_alloc``
     - 4/4 (100.0%)
     - 22/22 (100.0%)
     - 421/430 (97.9%)
     - met
   * - ``gdr_pool_release``
     - 6/6 (100.0%)
     - 18/18 (100.0%)
     - 317/390 (81.3%)
     - met
   * - ``gdr_pool_share``
     - 11/11 (100.0%)
     - 14/14 (100.0%)
     - 998/1,834 (54.4%)
     - met
   * - ``gdr_pool_store``
     - 7/8 (87.5%)
     - 28/28 (100.0%)
     - 2,412/2,436 (99.0%)
     - missed, listed
   * - ``gdr_queue_fetch``
     - 19/19 (100.0%)
     - 46/46 (100.0%)
     - 3,892/4,084 (95.3%)
     - met
   * - ``gdr_queue_mgr``
     - 22/22 (100.0%)
     - 67/68 (98.5%)
     - 5,047/5,920 (85.3%)
     - met
   * - ``gdr_queue_ring``
     - 22/22 (100.0%)
     - 36/36 (100.0%)
     - 1,137/1,168 (97.3%)
     - met
   * - ``gdr_ram_1p``
     - 2/2 (100.0%)
     - 4/4 (100.0%)
     - 1,588/1,588 (100.0%)
     - met
   * - ``gdr_ram_1r1w``
     - 2/2 (100.0%)
     - 4/4 (100.0%)
     - 1,652/1,748 (94.5%)
     - met
   * - ``gdr_rate_recovery``
     - 11/12 (91.7%)
     - 19/20 (95.0%)
     - 4,724/4,918 (96.1%)
     - met
   * - ``gdr_regs``
     - 99/102 (97.1%)
     - 43/44 (97.7%)
     - -
     - met
   * - ``gdr_rr_combine``
     - 31/32 (96.9%)
     - 33/34 (97.1%)
     - 2,235/2,326 (96.1%)
     - met
   * - ``gdr_rr_deinterleave``
     - 10/10 (100.0%)
     - 26/26 (100.0%)
     - 1,854/1,854 (100.0%)
     - met
   * - ``gdr_rr_divider``
     - 3/3 (100.0%)
     - 8/8 (100.0%)
     - 388/392 (99.0%)
     - met
   * - ``gdr_rr_gearbox``
     - 14/14 (100.0%)
     - 10/10 (100.0%)
     - 1,362/1,394 (97.7%)
     - met
   * - ``gdr_rr_harq_buf``
     - 23/24 (95.8%)
     - 82/82 (100.0%)
     - 3,108/3,186 (97.6%)
     - met
   * - ``gdr_rr_position``
     - 49/49 (100.0%)
     - 58/58 (100.0%)
     - 3,703/3,940 (94.0%)
     - met
   * - ``gdr_rr_setup``
     - 21/21 (100.0%)
     - 40/40 (100.0%)
     - 3,272/3,374 (97.0%)
     - met
   * - ``gdr_rr_stage``
     - 17/17 (100.0%)
     - 18/18 (100.0%)
     - 1,166/1,182 (98.6%)
     - met
   * - ``gdr_rr_writeback``
     - 14/15 (93.3%)
     - 46/48 (95.8%)
     - 1,585/1,720 (92.2%)
     - met
   * - ``gdr_rst_sync``
     - 1/1 (100.0%)
     - 2/2 (100.0%)
     - -
     - met
   * - ``gdr_sched``
     - 32/33 (97.0%)
     - 74/74 (100.0%)
     - 2,295/2,826 (81.2%)
     - met
   * - ``gdr_sched_admit``
     - 97/97 (100.0%)
     - 118/118 (100.0%)
     - 3,442/4,532 (75.9%)
     - met
   * - ``gdr_sched_dwrr``
     - 46/46 (100.0%)
     - 60/62 (96.8%)
     - 1,660/1,904 (87.2%)
     - met
   * - ``gdr_sched_fetch``
     - 24/24 (100.0%)
     - 42/42 (100.0%)
     - 2,743/3,744 (73.3%)
     - met
   * - ``gdr_stream_egress``
     - 16/16 (100.0%)
     - 27/28 (96.4%)
     - 2,545/2,604 (97.7%)
     - met
   * - ``gdr_stream_ingress``
     - 12/13 (92.3%)
     - 8/8 (100.0%)
     - 2,252/2,270 (99.2%)
     - met
   * - all units
     - 1,842/1,863 (98.9%)
     - 2,070/2,092 (98.9%)
     - 141,852/158,112 (89.7%)
     - 

The target is met in 59 of the 65 units that have line and branch points.
The six units marked "missed, listed" miss it only by the points in the
Exclusions table. ``gdr_sched``, ``gdr_sched_dwrr`` and ``gdr_sched_admit``
were measured for the first time since the held-round rules and meet it.
``gdr_sched_admit`` reaches every line and branch. ``gdr_sched`` misses only
the default arm of its state machine, which has seven states in three bits
and moves only to named states. ``gdr_sched_dwrr`` misses only the two
branches that clear the flag of its deficit-limit assertion, which are taken
only when a deficit stands outside its limit.

The directed cases of the LLR pool reach the overrun of a chain at 64 pages
with its LLR count saturated at 131,071, a one-beat job in both builds, a
second release and a flush of a job released before any beat, beats of a
look-aside job that has no request or is complete, a one-beat job released
before its beat, the forward register held by the fetch engine, and a flush
of a look-aside queue with a chain in every state. Two branches are reached
by corner cases alone. A new chain that takes over the record of a released
chain whose lookup still waits (it cancels the lookup) is reached only by
``unit-llr_pool-release_pending`` and ``unit-llr_pool-release_pending_new``,
and a run of the pool's targets without these two reached 102 of its 104
branches. A request taken in the cycle in which a beat of its job is taken
is reached by ``unit-llr_pool-fetch_with_beat``, and ``unit-llr_pool``
counts the same branch when a request is taken while the idle write port
still shows the job, which does not decide any beat. The completion that a
release in the cycle after a chain's last beat suppresses is an expression,
not a branch, so the figures do not show it. It is reached by
``unit-llr_pool-release_after_last``, and a copy of the pool that does not
suppress it failed that target alone.
``unit-llr_pool-release_after_read`` releases a slot's next job before any
of its beats after the chain before it was read or released, and the pool
before its fix, which stored the late beats of that job as a new chain,
failed all seven of its variants. ``unit-llr_pool-release_read_end`` makes
the release in the first cycle after the read ends and failed on the same
pool and on the pool with only the first half of the fix.

All 72 cover points of the job space were hit, among them every corner case
of the requirements. Of all 172 cover points, 149 were hit. A cover point of
the design counts once for each scope it is built in. Those missed in one
scope were hit in the other for every queue: the timer restart of the
interrupt coalescing (missed on 11 queues at the top level, hit on all 16 in
``unit-queue_mgr``), the timer interrupt (missed on 8 queues in
``unit-queue_mgr``, hit on all 16 at the top level), a stalled job in the
parser (hit in ``unit-job_parser`` only) and an inline ring fetch that waits
for the window (``fetch_waits_for_window``, hit in ``unit-queue_mgr`` only).
``c_all_held`` of the HARQ page-allocator proof wrapper
(``formal-sim-harq_alloc_p8``) was hit 168 times. The two points missed in
every scope are ``c_join_with_pop`` and ``c_join_takes_last`` of the same
wrapper. Its random stimulus joined a chain behind the free list 551 times
but never in a cycle that takes a page from the list, so that run does not
show a join meeting a pop, nor one that takes the last listed page.

The wrapper's stimulus has since been shaped as described under Formal
proofs. ``make formal-sim-harq_alloc_p8`` was then built with
``VERILATOR="verilator --coverage-user"`` and ``GDR_COVERAGE_DIR`` set, and
its model was run for 200,000 cycles at each seed below, with every property
passing. The counts are those of ``dv/coverage/report.py`` on the data of
each run. They are not part of the ``make coverage`` figures above, which
have not been taken again.

.. list-table:: Join cover points of ``formal-sim-harq_alloc_p8``
   :header-rows: 1

   * - seed
     - ``c_join_behind_list``
     - ``c_join_with_pop``
     - ``c_join_takes_last``
   * - 1 (before the change)
     - 551
     - 0
     - 0
   * - 1
     - 2,836
     - 69
     - 8
   * - 2
     - 3,030
     - 75
     - 7
   * - 3
     - 3,104
     - 64
     - 6
   * - 4
     - 2,894
     - 69
     - 8
   * - 5
     - 3,208
     - 79
     - 8

Seed 1 was run again after the wrapper's quotas were freed to change in any
cycle, which shifted its random stream. The rows of seeds 2 to 5 come from the
wrapper before that change.

``make coverage-ci`` has not been timed in one piece. In an earlier run on
the shared machine the two instrumented top-level models took 1,395 s
(inline) and 1,703 s (look-aside) to build with three compile jobs each, the
unit tests and proof wrappers 3,632 s with two jobs, and the top-level
targets without the flood runs about 1,330 s when run one after another.
Since the builds alone exceed the 20 minutes that CI can spare, neither
``make coverage`` nor ``make coverage-ci`` is part of ``make ci``.

The rule that a unit is excused only for its listed points has not been
through a whole ``make coverage`` run. It was checked on the data of one
coverage build of ``unit-crc`` alone (``VERILATOR="verilator --coverage-line
--coverage-toggle --coverage-user -Wno-UNOPTFLAT"``, ``GDR_COVERAGE_DIR``
set). There ``gdr_crc`` misses 4 line and 2 branch points, the 6 listed, and
was reported "missed, listed" and passed. In a copy of this document with 5
points in its row the report gave "missed, 6 points against 5 listed" and
failed, and with a word in place of the number it failed on the row.


Exclusions
~~~~~~~~~~

A unit below the target, or a cover point of the job space that is not
hit, is listed here with the number of its missed line and branch points and
the reason for each. The report reads the unit and the points of every row
and fails on a row that does not give one unit, a number of points and a
reason.

.. list-table::
   :header-rows: 1

   * - unit
     - points
     - reason
   * - ``gdr_apb_slave``
     - 2
     - Unreachable by design. The wait in the request state for
       ``req_ready_i`` never happens, because the APB slave issues one
       access at a time and ``gdr_regs`` is idle again before the next one.
       The other point is the default arm of a case over all four states.
   * - ``gdr_bg_pkg``
     - 5
     - The BG1 arm of each table lookup is an ``if`` arm that ends in
       ``return``, and Verilator 5.052 does not count such an arm (see
       ``gdr_llr_fetch``). Every BG1 test takes these arms and decodes as
       the model.
   * - ``gdr_circ_shifter``
     - 1
     - ``stage_ends`` sets local parameters and runs at elaboration only.
   * - ``gdr_crc``
     - 6
     - ``crc_matrix`` sets the matrix parameter and runs at elaboration
       only.
   * - ``gdr_llr_fetch``
     - 2
     - Both clipping arms of ``saturate`` are ``if`` arms that end in
       ``return``. Verilator 5.052 counts no arm that ends in ``return``,
       ``case`` or ``if``, while the function itself is counted on every
       call. The annotated counts show that
       the function is entered about 1.5 million more times than its second
       test is reached, so the first arm was taken that often. The clipping itself is checked by
       ``llr_range``, whose LLRs from -128 to 127 decode as the model's
       ``sat6`` values, and by ``unit-axi_dma``, which compares every pool
       beat with ``sat6`` of random host bytes.
   * - ``gdr_pool_store``
     - 1
     - Default arm of a case over every state of the read state machine.
