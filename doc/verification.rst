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
     - clock, reset, agents, watchdog, design assertion counting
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
``SLVERR`` or ``DECERR``.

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
queues, with random idle cycles. ``tready`` low outside reset fails the test.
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

In the look-aside build consumed completion entries are overwritten with a
fill pattern, so an entry read after ``Q_CPL_PI`` moved but never written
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
blocks compared, and exits with 1 on any failure.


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
window, the fraction of its demand served within the window, and its p50 and
p99 latency. It fails unless every weight-1 queue gets at least 95% of its
demand or of its weighted share of engine cycles (whichever is smaller),
counted over the jobs that arrived at least one latency budget before the
end of the window, has a p99 latency within one maximum BG1 decode of the
alone p99, and completes every job ``OK`` with its soft bits stored, and
unless no input beat was dropped (inline build).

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
       once, queue 0's jobs in flight complete ``FLUSHED`` without storing,
       a prefetch header sent after the flush carries no pages, a prefetch
       ahead of dispatch is no longer pending and the buffer is empty, queue
       1 completes ``OK``, ``FREE_PAGES`` and the statistics match the model,
       and the six new chains are appended and stored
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
   * - ``weights``
     - four backlogged queues with weights 4, 1, 2, 1
     - the weight-4 queue drains first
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
     - a queue head at 31 iterations while another queue posts short jobs
     - the short jobs complete before the stuck head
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
   * - ``axi_err_desc``, ``axi_err_llr``, ``axi_err_out``, ``axi_err_cpl``
       (look-aside)
     - an error response on the second burst of the region
     - exactly one job with the matching status, or one lost completion;
       ``E_STATUS`` of every queue holds ``DESC_RD`` or ``CPL_WR`` on the
       queue of the failed job or lost entry and nothing else; the error
       interrupt follows ``E_IRQ_EN``, and a write of 1 clears the bit,
       ``ERR_SUMMARY`` and the interrupt
   * - ``axi_err_harq`` (look-aside)
     - a read error and then a write error on the HARQ master
     - the job fails with ``ERR_HARQ_BUS`` and the next transmission starts
       afresh; ``E_STATUS`` of the queue holds ``HARQ`` after each error
   * - ``in_interleave`` (inline)
     - four queues, code blocks streamed back to back and beat-interleaved
     -
   * - ``in_late_beats`` (inline)
     - beats for a completed slot, a slot never posted and an earlier
       generation of a posted slot
     - ``DROP_COUNT`` grows by exactly the beats sent
   * - ``in_share`` (inline)
     - E above the share, a share overrun on a disabled queue, LLR counts
       below and above E, while another queue runs
     - ``POOL_DROP`` in ``E_STATUS`` of the two overrunning queues only
   * - ``pool_full16`` (inline)
     - 16 queues each post two BG1 Zc 384 rate-1/3 blocks (13 pool pages
       each), and the doorbells follow back to back. The streams run round
       robin over the queues, so the first blocks of all queues end within a
       few beats of each other and are in the pool together (less what the
       front end has read of the first one dispatched) while the second
       blocks stream behind them
     - no completion before every first block has arrived, no beat dropped,
       all 32 blocks decoded

The make targets are ``top-<variant>-<test>`` with seed 1, plus
``random_s1`` to ``random_s4`` (latency 400, 60, 200 and 4 with
backpressure 0.3, 0.5, 0.1 and none in the look-aside build, the same
backpressure inline), ``flush_s2`` and ``reset_traffic_s2`` with
backpressure 0.3 (and latency 200 and 400 in the look-aside build),
``vectors`` (``vec/bg2_single.bin`` on two queues with weights 2 and 1,
written by ``make vectors`` when missing) and ``fair`` (the flood run with
240 blocks).

Throughput
~~~~~~~~~~

``make throughput``, which is not part of CI, runs ``gdr_harness --throughput
MIX`` on both builds for three job mixes and prints the decoded code blocks per 1,000 cycles and the
look-aside shortfall. The look-aside build has 400 cycles of latency on both
masters, and the inline stream offers one beat per cycle. Each queue draws its
blocks and noise from its own seed, so both builds decode the same jobs.
Queues keep at most one job per HARQ process in flight and no more jobs than
fit in their LLR pool share. The rate is taken from the completion times of
the measured blocks, leaving out the first tenth, and every block must
complete ``OK`` against the model. In ``retx89`` every measured job must be
granted COMBINE, counted from the probes. The run also prints how long each
engine decoded and how long both decoded at once. The run fails when any mix misses the
target of 5%.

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

Not in CI
~~~~~~~~~

Every build uses 384 lanes. A 96-lane build is not used, because code blocks
of more than one segment need a lifting size of at least 208. The flood run
with 2,000 blocks and the other vector files are run by hand with the
commands above, and the BLER matrix and the gate-level runs by the make
targets below. Coverage, formal proofs and mutants are not part of the
harness.

BLER
----

The BLER run decodes the same noisy code blocks with the fixed-point decoder
of the model and with a floating-point reference, at the same iteration limit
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
   * - floating-point reference
     - unquantized LLRs, rate recovery as py3gpp's ``nrRateRecoverLDPC``
       (copies summed, fillers at infinity), rv0 and rv2 summed
     - layered normalized min-sum with scaling 0.75 (``float_decode``) over
       every row of the base graph in row order, no early termination

The reference follows py3gpp 0.6.0 ``nrLDPCDecode`` with ``Algorithm`` set to
``'Normalized min-sum'`` and ``ScalingFactor`` 0.75. In that release the
default ``'Layered belief propagation'`` and ``'Offset min-sum'`` both run
plain min-sum, because the offset is never applied, so the normalized setting
is py3gpp's strongest decoder and the one the target is read against. The C++
decoder departs from py3gpp at one point. py3gpp drops the message of an edge
whose table value is exactly Zc + 1, and the reference passes it. No table
value equals 385, so at Zc 384 both make the same decisions.

``make bler-reference`` shows this on sampled blocks. It writes two blocks of
each configuration of the target (the results table below without BG1 rate
1/2), near the SNR where the reference fails about half of them
(``dv/model/selftest/gdr_bler_samples.cpp``). It decodes their channel LLRs
with py3gpp's own ``nrRateRecoverLDPC`` and ``nrLDPCDecode``
(``dv/model/selftest/check_reference.py``) and fails unless every one of the
K' decisions equals the reference's. A run with four blocks per configuration
decoded 24 blocks, of which 20 were decoded with bit errors, and every
decision agreed. The CI run decoded 12 blocks, 10 of them with bit errors,
with the same result. The model self-test also checks the reference against
``nrLDPCDecode`` on six small blocks with py3gpp's Zc + 1 behaviour switched
on.

Search
~~~~~~

The 10% points of rate 1/3, rate 3/4 and rv0+rv2 combining lie more than
5 dB apart, so no one SNR range serves them all. Without ``--bg``, ``--rate``,
``--qm`` or ``--harq`` the run covers the seven configurations of the results
table and searches for each along the grid of ``--snr`` (its first point and
its step, extended in either direction):

1. A pilot of one twentieth of ``--blocks`` per point (at most 200) finds the
   highest grid point at which both decoders are at or above 50% BLER.
2. From there upward, each point runs ``--blocks`` blocks in chunks of 1,000
   and stops early once both decoders have counted a tenth of ``--blocks``
   block errors. The search ends after the first point at which both decoders
   are below 10%.

The SNR at 10% BLER is interpolated on a log scale between the two points
around it, and a point without errors counts as half an error. The gap is the
model's SNR minus the reference's, so a negative gap means that the model
needs less SNR. The run exits with 1 when 10% is not crossed or a gap exceeds
0.25 dB in either direction. One configuration chosen with ``--bg``,
``--rate``, ``--qm`` or ``--harq`` runs every point of ``--snr`` instead.
``--reference-offset X`` replaces the reference with floating-point offset
min-sum (offset X, no scaling), which py3gpp does not offer. It serves to
explain a gap and does not measure the target.

.. list-table::
   :header-rows: 1

   * - target
     - run
     - in CI
   * - ``make bler``
     - the customer's command, ``--snr 0.5:0.25:3.0`` with ``BLER_BLOCKS``
       blocks per point (20,000 by default) on ``BLER_THREADS`` threads (2)
     - no
   * - ``make bler-smoke``
     - the same search at Zc 64 with 100 blocks per point. Every configuration
       must cross 10% with a gap below 1 dB. This bound only catches a broken
       decoder or search and is not the target.
     - yes
   * - ``make bler-reference``
     - the comparison with py3gpp above, 12 blocks
     - yes

Results
~~~~~~~

Seven configurations at Zc 384, QPSK and 8 iterations, measured with
``make bler BLER_BLOCKS=2000`` (2,000 blocks per point instead of the 20,000
of the customer's command, to fit the shared machine). The full 20,000-block
run has not been made. A run of the first configuration at 5,000 blocks per
point gave the same gap to 0.01 dB.

.. list-table::
   :header-rows: 1

   * - configuration
     - E (bits)
     - model, Es/N0 at 10% (dB)
     - reference (dB)
     - gap (dB)
     - target 0.25 dB
   * - BG1 rate 1/3 rv0
     - 25,344
     - -0.769
     - -0.448
     - -0.321
     - missed
   * - BG1 rate 3/4 rv0
     - 11,264
     - 4.404
     - 4.519
     - -0.115
     - met
   * - BG2 rate 1/3 rv0
     - 11,520
     - -0.616
     - -0.381
     - -0.235
     - met
   * - BG2 rate 3/4 rv0
     - 5,120
     - 4.563
     - 4.624
     - -0.061
     - met
   * - BG1 rate 3/4 rv0+rv2
     - 2 x 11,264
     - -0.211
     - 0.025
     - -0.236
     - met
   * - BG2 rate 3/4 rv0+rv2
     - 2 x 5,120
     - 0.071
     - 0.155
     - -0.085
     - met
   * - BG1 rate 1/2 rv0
     - 16,896
     - 1.499
     - 1.750
     - -0.251
     - missed

Every gap is negative, so the model decodes at a lower SNR than py3gpp's
decoder, and the two misses are in its favour. The cause is the decoding
algorithm. With the reference switched to floating-point offset min-sum at
the model's offset of half a natural-log unit, the gap shrinks to -0.064 dB
(BG1 rate 1/3) and -0.063 dB (BG1 rate 1/2), measured with the commands below
at 1,000 blocks per point. In these two configurations quantization and the
layer order therefore cost the model about 0.06 dB, and the rest is the
advantage of offset min-sum over normalized min-sum with a scaling of 0.75.
The gap grows as the rate falls, from 0.06 to 0.12 dB for one transmission at
rate 3/4 to 0.24 to 0.32 dB at rates 1/2 and 1/3. The target names py3gpp's
decoder, so both configurations remain misses.

.. code-block:: text

   gdr_harness --bler --model-only --bg 1 --rate 0.3333333333333333 \
     --snr -1.0:0.25:-0.25 --blocks 1000 --threads 1 --reference-offset 0.5
   gdr_harness --bler --model-only --bg 1 --rate 0.5 \
     --snr 1.25:0.25:2.0 --blocks 1000 --threads 1 --reference-offset 0.5

The curves at Zc 384 fall from about 90% to about 1% within one 0.25 dB step,
so the interpolated 10% points carry an error of a few hundredths of a dB.
The three configurations within 0.02 dB of the limit were swept again at
0.125 dB steps with 2,000 blocks per point by the commands below. BG1 rate
1/2 gave -0.250 dB again (-0.2504, a miss by less than 0.001 dB), BG2 rate
1/3 gave -0.240 dB and BG1 rate 3/4 rv0+rv2 gave -0.220 dB, both met.

.. code-block:: text

   gdr_harness --bler --model-only --bg 1 --rate 0.5 \
     --snr 1.25:0.125:2.0 --blocks 2000 --threads 2
   gdr_harness --bler --model-only --bg 2 --rate 0.3333333333333333 \
     --snr -0.875:0.125:-0.25 --blocks 2000 --threads 2
   gdr_harness --bler --model-only --bg 1 --rate 0.75 --harq \
     --snr -0.5:0.125:0.25 --blocks 2000 --threads 2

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

Only these configurations were simulated at gate level. The 384-lane
shifter, the inline build of the packer and the other units were not.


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
     - ``gdr_harq_alloc``, 4 pages, queues 0 and 15, quotas 0 to 15, page
       count register 0 to 15
     - page ownership: no page is handed out while a chain holds it, pages
       come from the usable range, the free count equals the usable pages
       less those taken, ``check_ok_o`` one cycle after a request matches
       the quota and pool rule for that request and the counts of its
       cycle, no queue holds more than its quota, reserved pages are always
       free
     - bounded, 12 cycles
     - no failure up to 12 cycles, 11 s; a run to 20 cycles passed 16
       cycles in 6 minutes and was stopped
   * - ``pool_alloc``
     - ``gdr_pool_alloc``, 4 pages, prefetch of 2, two chains
     - page ownership as above, free count, next-page lookups return the
       link written for that page, a free page reaches the prefetch output
       within 3 cycles
     - bounded, 12 cycles
     - no failure up to 12 cycles, 21 s
   * - ``out_order``
     - ``gdr_out_order`` at full size, registrations on queues 0 and 15
     - per-queue sequence numbers: every release is the oldest job of its
       queue not yet released (in order, never twice, never unregistered),
       with its own job identity, and a decoded job leaves only after its
       engine, fill and HARQ events
     - bounded, 10 cycles
     - no failure up to 10 cycles, 388 s

The environments keep these rules of the surrounding units. The HARQ
allocator gets one reservation at a time whose pages are popped before the
next, as the process table issues them, and a page is returned only by the
queue that holds it. Because the allocator registers its quota check, a
reservation is charged only when its request was presented unchanged in the
cycle before and no page moved and nothing was charged in that cycle, as the
process table holds a request until its decision. Quotas and the page count are fixed after reset. The
LLR-pool allocator gets chains that the wrapper builds page by page and
returns whole, in a cycle that does not add to the returned chain. The order
lists get at most one engine, fill and HARQ event per decoded job and an
output slot that no other job in flight holds.

The allocator proofs show that a page is never handed out twice when every
holder returns only its own pages. The chains themselves are kept by
``gdr_harq_proc`` and ``gdr_llr_pool``, which are not proved. The per-queue
share of the LLR pool is counted in ``gdr_llr_pool`` and is not proved. The
CRC unit at 256-bit beats, the shifter at 96 lanes and the allocators at 8
pages are run in ``make formal-sim`` only.

``make formal`` runs every proof, two at a time, and ``make formal-short``
runs the complete proofs (shifter, FIFO, RAM wrappers, CRC). The times above
are from ``make formal FORMAL_JOBS=1``, which took 962 s in all, 197 s of it
for the complete proofs, except the allocator proof, which was run alone with
``make formal-harq_alloc.pages4`` after its reference was changed. An
unbounded proof of the allocator with PDR (``abc pdr``) reached frame 21 in
20 minutes without closing and was stopped. ``make ci`` runs the complete proofs and ``make
formal-sim``. The bounded proofs take about 13 minutes and run outside CI.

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
reason in ``dv/mutants/resolved.tsv``. The three rows that were open are now
proved.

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
     - proved, 6 to 11 minutes
   * - 37
     - ``gdr_regs`` sets ``read_hit`` in the default arm of the queue area
     - ``equiv/37.ys``, sequential miters of the LA and IN builds, ABC
       ``dprove``
     - proved, 9 and 11 s
   * - 40
     - ``gdr_sched_admit`` sets every take bit when no correction is pending
     - ``equiv/40.ys``, sequential miter, ABC ``dprove``
     - proved, 1 s

Each of the three rows survived its test on the current RTL. The whole table
has not been run since the proofs, so ``mutants`` is still listed in
``dv/known_failures.txt``.

Coverage
--------

``make coverage`` builds every unit testbench, the proof wrappers of ``make
formal-sim`` and both top-level builds with Verilator coverage, runs their
suites, merges the data with ``verilator_coverage`` and prints one line per
RTL file (``dv/coverage/report.py``). The builds and runs take place in a
tree of links under ``build/coverage``, so they never replace the models of
``make test``. Unit builds collect line, branch and toggle points. The
384-lane top-level builds collect line and branch points and the cover
points only, because toggle points make a model that did not finish
compiling in half an hour. A point counts as hit when any instance of its
file hit it in any test. The target is 90% of the lines and of the branches
of every unit. ``build/coverage/annotated`` holds the annotated sources.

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
       CRC pass and failure, soft bits not stored
   * - flush and reset
     - a flush request, a flush while an engine is busy, reset release,
       reset asserted while an engine is busy
   * - corner cases of the requirements
     - rv3 with E above Ncb and fillers inside the circular buffer; a
       retransmission with another Qm or E than the first; a queue flushed
       with blocks in both engines and a HARQ access pending; a transport
       block whose last code block ends before an earlier one and fails the
       transport-block CRC; a retransmission whose soft bits are not stored

Coverage results
~~~~~~~~~~~~~~~~

The figures below were measured in this order: ``make coverage-unit`` (every
unit testbench and proof wrapper, 2,550 s with one job, ``unit-ldpc_core``
and ``unit-harq_backend`` run again after a fix to the coverage writer) and
``make coverage-top`` for the look-aside suite (33 targets, 693 s of runs
after a 31-minute build of the instrumented model), then ``make
coverage-report``. The top-level suite of the inline build was not run under
coverage, because its instrumented build did not finish in the time given to
this run. A Verilator line point is a block of statements, so the counts are
smaller than the number of source lines. The packages and the two tops have
no coverage points, and ``gdr_apb_slave`` is used by the inline top only, so
it is not measured.

.. list-table::
   :header-rows: 1

   * - unit
     - lines
     - branches
     - toggles
     - 90% lines and branches
   * - ``gdr_axi_rd``
     - 25/25 (100.0%)
     - 26/26 (100.0%)
     - 2591/3138 (82.6%)
     - met
   * - ``gdr_axi_wr``
     - 25/25 (100.0%)
     - 56/56 (100.0%)
     - 2080/2674 (77.8%)
     - met
   * - ``gdr_axil_slave``
     - 2/2 (100.0%)
     - 26/26 (100.0%)
     - -
     - met
   * - ``gdr_bg_pkg``
     - 58/58 (100.0%)
     - 10/10 (100.0%)
     - -
     - met
   * - ``gdr_bg_rom``
     - 517/517 (100.0%)
     - 2/2 (100.0%)
     - 526/532 (98.9%)
     - met
   * - ``gdr_circ_shifter``
     - 7/7 (100.0%)
     - 12/12 (100.0%)
     - 9998/10010 (99.9%)
     - met
   * - ``gdr_core``
     - 2/2 (100.0%)
     - 2/4 (50.0%)
     - -
     - missed
   * - ``gdr_crc``
     - 7/11 (63.6%)
     - 2/4 (50.0%)
     - 1308/1308 (100.0%)
     - missed
   * - ``gdr_fifo``
     - 7/7 (100.0%)
     - 10/10 (100.0%)
     - 1577/1580 (99.8%)
     - met
   * - ``gdr_harq_alloc``
     - 6/6 (100.0%)
     - 20/20 (100.0%)
     - 909/1430 (63.6%)
     - met
   * - ``gdr_harq_axi``
     - 15/15 (100.0%)
     - 32/32 (100.0%)
     - 2509/3104 (80.8%)
     - met
   * - ``gdr_harq_inflight``
     - 12/12 (100.0%)
     - 28/28 (100.0%)
     - 3314/3668 (90.3%)
     - met
   * - ``gdr_harq_mgr``
     - 1/1 (100.0%)
     - 4/4 (100.0%)
     - 2537/3092 (82.1%)
     - met
   * - ``gdr_harq_prefetch``
     - 11/11 (100.0%)
     - 26/26 (100.0%)
     - 1189/1352 (87.9%)
     - met
   * - ``gdr_harq_proc``
     - 38/38 (100.0%)
     - 83/84 (98.8%)
     - 4979/6938 (71.8%)
     - met
   * - ``gdr_harq_sram``
     - 3/3 (100.0%)
     - 8/8 (100.0%)
     - 242/244 (99.2%)
     - met
   * - ``gdr_harq_wb``
     - 4/4 (100.0%)
     - 14/14 (100.0%)
     - 517/552 (93.7%)
     - met
   * - ``gdr_irq_coalesce``
     - 3/3 (100.0%)
     - 5/6 (83.3%)
     - 131/190 (68.9%)
     - missed
   * - ``gdr_job_parser``
     - 60/60 (100.0%)
     - 58/58 (100.0%)
     - 477/674 (70.8%)
     - met
   * - ``gdr_ldpc_core``
     - 18/19 (94.7%)
     - 31/32 (96.9%)
     - 1408/1422 (99.0%)
     - met
   * - ``gdr_ldpc_fetch``
     - 29/29 (100.0%)
     - 26/26 (100.0%)
     - 1030/1040 (99.0%)
     - met
   * - ``gdr_ldpc_lane_array``
     - 27/28 (96.4%)
     - 54/54 (100.0%)
     - 2412/2412 (100.0%)
     - met
   * - ``gdr_ldpc_readout``
     - 10/10 (100.0%)
     - 10/10 (100.0%)
     - 1143/1158 (98.7%)
     - met
   * - ``gdr_ldpc_sched``
     - 35/35 (100.0%)
     - 36/36 (100.0%)
     - 2662/2670 (99.7%)
     - met
   * - ``gdr_llr_fetch``
     - 4/5 (80.0%)
     - 7/8 (87.5%)
     - 1629/1738 (93.7%)
     - missed
   * - ``gdr_llr_pool``
     - 54/57 (94.7%)
     - 115/118 (97.5%)
     - 4122/4886 (84.4%)
     - met
   * - ``gdr_out_cpl``
     - 3/3 (100.0%)
     - 6/6 (100.0%)
     - 856/918 (93.2%)
     - met
   * - ``gdr_out_deseg``
     - 31/31 (100.0%)
     - 49/50 (98.0%)
     - 4526/4894 (92.5%)
     - met
   * - ``gdr_out_gather``
     - 12/12 (100.0%)
     - 30/30 (100.0%)
     - 2460/2464 (99.8%)
     - met
   * - ``gdr_out_order``
     - 17/17 (100.0%)
     - 38/38 (100.0%)
     - 2970/3378 (87.9%)
     - met
   * - ``gdr_out_packer``
     - -
     - -
     - 1645/1784 (92.2%)
     - met
   * - ``gdr_out_slots``
     - 5/5 (100.0%)
     - 10/10 (100.0%)
     - 1034/1040 (99.4%)
     - met
   * - ``gdr_pool_alloc``
     - 4/4 (100.0%)
     - 22/22 (100.0%)
     - 422/430 (98.1%)
     - met
   * - ``gdr_queue_fetch``
     - 16/16 (100.0%)
     - 43/44 (97.7%)
     - 3578/3772 (94.9%)
     - met
   * - ``gdr_queue_mgr``
     - 21/21 (100.0%)
     - 60/64 (93.8%)
     - 4895/5792 (84.5%)
     - met
   * - ``gdr_queue_ring``
     - 20/20 (100.0%)
     - 32/32 (100.0%)
     - 1037/1062 (97.6%)
     - met
   * - ``gdr_ram_1p``
     - 2/2 (100.0%)
     - 4/4 (100.0%)
     - 1588/1588 (100.0%)
     - met
   * - ``gdr_ram_1r1w``
     - 2/2 (100.0%)
     - 4/4 (100.0%)
     - 1652/1812 (91.2%)
     - met
   * - ``gdr_rate_recovery``
     - 11/12 (91.7%)
     - 19/20 (95.0%)
     - 4724/4918 (96.1%)
     - met
   * - ``gdr_regs``
     - 75/84 (89.3%)
     - 21/40 (52.5%)
     - -
     - missed
   * - ``gdr_rr_combine``
     - 31/32 (96.9%)
     - 33/34 (97.1%)
     - 2235/2326 (96.1%)
     - met
   * - ``gdr_rr_deinterleave``
     - 10/10 (100.0%)
     - 26/26 (100.0%)
     - 1854/1854 (100.0%)
     - met
   * - ``gdr_rr_divider``
     - 3/3 (100.0%)
     - 8/8 (100.0%)
     - 388/392 (99.0%)
     - met
   * - ``gdr_rr_gearbox``
     - 14/14 (100.0%)
     - 10/10 (100.0%)
     - 1366/1394 (98.0%)
     - met
   * - ``gdr_rr_harq_buf``
     - 22/23 (95.7%)
     - 80/80 (100.0%)
     - 3098/3170 (97.7%)
     - met
   * - ``gdr_rr_position``
     - 46/46 (100.0%)
     - 58/58 (100.0%)
     - 3605/3790 (95.1%)
     - met
   * - ``gdr_rr_setup``
     - 21/21 (100.0%)
     - 40/40 (100.0%)
     - 3242/3344 (96.9%)
     - met
   * - ``gdr_rr_stage``
     - 17/17 (100.0%)
     - 18/18 (100.0%)
     - 1166/1182 (98.6%)
     - met
   * - ``gdr_rr_writeback``
     - 12/13 (92.3%)
     - 46/48 (95.8%)
     - 1563/1696 (92.2%)
     - met
   * - ``gdr_rst_sync``
     - 1/1 (100.0%)
     - 2/2 (100.0%)
     - -
     - met
   * - ``gdr_sched``
     - 30/31 (96.8%)
     - 62/62 (100.0%)
     - 1965/2496 (78.7%)
     - met
   * - ``gdr_sched_admit``
     - 49/49 (100.0%)
     - 72/72 (100.0%)
     - 1732/2634 (65.8%)
     - met
   * - ``gdr_sched_dwrr``
     - 16/16 (100.0%)
     - 25/30 (83.3%)
     - 311/408 (76.2%)
     - missed
   * - ``gdr_sched_fetch``
     - 12/12 (100.0%)
     - 32/32 (100.0%)
     - 1750/2176 (80.4%)
     - met
   * - ``gdr_stream_egress``
     - 16/16 (100.0%)
     - 27/28 (96.4%)
     - 2545/2604 (97.7%)
     - met
   * - ``gdr_stream_ingress``
     - 12/13 (92.3%)
     - 8/8 (100.0%)
     - 2252/2270 (99.2%)
     - met
   * - all units
     - 1511/1536 (98.4%)
     - 1588/1634 (97.2%)
     - 109749/121400 (90.4%)
     - 

The target of 90% of lines and branches is missed for ``gdr_core``,
``gdr_crc``, ``gdr_irq_coalesce``, ``gdr_llr_fetch``, ``gdr_regs`` and
``gdr_sched_dwrr``. Of 150 cover points, 103 were hit. Every bin of graph,
Qm, rv, HARQ action, early termination, flush and reset was hit, and so was
each corner case of the requirements (the flush with blocks in both engines
on queue 0 only). Not hit were the BG1 lifting-size sets 4, 6 and 7, the
statuses ``ERR_LLR_COUNT`` and ``ERR_POOL`` of the inline build, the same
flush corner on queues 1 to 15, and the interrupt timer on most queues.

The 71 line and branch points left uncovered (``build/coverage/uncovered.txt``)
have these causes:

.. list-table::
   :header-rows: 1

   * - unit
     - points
     - cause
   * - ``gdr_regs``, ``gdr_queue_mgr``, ``gdr_core``, ``gdr_stream_ingress``,
       ``gdr_stream_egress``
     - 36
     - paths of the inline build (APB windows, on-chip rings, the fixed page
       count, the stream ports), whose top-level suite was not run under
       coverage; also ring sizes above 2^16, which no test programs
   * - ``gdr_crc``
     - 6
     - the function that builds the CRC matrix, which runs at elaboration only
   * - ``gdr_sched_dwrr``
     - 5
     - saturation of a deficit, which no test drives to its limit
   * - ``gdr_llr_fetch``
     - 2
     - host LLRs below the 6-bit minimum, which no test sends
   * - ``gdr_llr_pool``, ``gdr_rate_recovery``, ``gdr_rr_*``, ``gdr_ldpc_*``,
       ``gdr_sched``, ``gdr_queue_fetch``, ``gdr_out_deseg``,
       ``gdr_harq_proc``, ``gdr_irq_coalesce``
     - 22
     - default arms of complete case statements and single branches not yet
       analysed one by one

No new test was added for these points. Coverage takes over an hour in all
and does not run in CI.
