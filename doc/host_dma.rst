Host memory DMA
===============

In the LA build every access to host memory goes through AXI4 master 0
(``m0_axi_*``). Three units share it. The read engine ``gdr_axi_rd`` serves
two read clients, descriptor fetch from the queue manager and the LLR fetch.
The write engine ``gdr_axi_wr`` serves the output stream of the output packer
and the completion writes of the queue manager. The LLR fetch
``gdr_llr_fetch`` cuts the LLR requests of the pool into bursts, interleaves
the bursts of jobs of different queues and writes the returned beats into the
pool in its 6-bit format.

Both engines take requests of any length and split them into bursts. Reads
and writes use separate channels, IDs and outstanding limits, and neither
engine waits for the other.

Bursts
------

Every burst has the attributes below. The fields not listed are driven as
shown on every address handshake.

.. list-table:: Burst attributes
   :header-rows: 1

   * - field
     - value
   * - ``AxSIZE``
     - 5 (32 bytes, the full data width)
   * - ``AxBURST``
     - 1 (INCR)
   * - ``AxLEN``
     - 0 to 31
   * - ``AxLOCK``, ``AxCACHE``, ``AxPROT``, ``AxQOS``
     - 0
   * - ``AxADDR``
     - a multiple of 32

A request names a 32-byte aligned address and a beat count of 1 to 4,096.
The engine cuts it into bursts from its start. Each burst ends at the first
of three points: the end of the request, the 32nd beat, or the last beat
before a 4 KiB boundary. A request of 100 beats at address 0x1FA0, for
example, is issued as bursts of 3, 32, 32, 32 and 1 beats.

.. list-table:: AXI IDs
   :header-rows: 1

   * - channel
     - ID
     - client
   * - AR, R
     - 0
     - descriptor fetch
   * - AR, R
     - 1
     - LLR fetch
   * - AW, W, B
     - 0
     - output stream
   * - AW, W, B
     - 1
     - completion writes

The engines never issue an ID outside this table. An ``RID`` or ``BID``
outside it, or an EXOKAY response, is a slave fault and fails an assertion.

Read engine
-----------

Each client has a request port, a data port and its own splitter. A request
is accepted into a two-entry queue and split as soon as the splitter of that
client is free, so the next request of a client starts in the cycle that
issues the final burst of the previous one. When both clients have a burst
ready, the address channel alternates between them burst by burst.

At most 16 read bursts are outstanding, counted from the cycle the burst
enters the address register to the handshake of its ``RLAST`` beat. Because
each client has its own ``ARID``, the slave returns each client's data in
order, and beats of the two clients may interleave at any beat. Data reach
each client in request order.

.. list-table:: Read client ports (``gdr_axi_rd``, one of each per client)
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``req_valid_i``, ``req_ready_o``
     - in, out
     - request handshake
   * - ``req_i.addr``
     - in
     - byte address of the first beat, 32-byte aligned
   * - ``req_i.beats``
     - in
     - beats to read, 1 to 4,096
   * - ``req_i.tag``
     - in
     - returned with every beat of the request
   * - ``req_i.llrs``
     - in
     - ignored by the engine
   * - ``data_valid_o``, ``data_ready_i``
     - out, in
     - data handshake
   * - ``data_o.data``
     - out
     - ``RDATA`` of the beat
   * - ``data_o.last``
     - out
     - set on the final beat of the request
   * - ``data_o.error``
     - out
     - set on a beat answered SLVERR or DECERR
   * - ``data_o.tag``
     - out
     - tag of the request

The flag belongs to its beat alone, because one descriptor request carries
up to four descriptors and each of them must learn only of its own beats. A
client that needs the outcome of a whole job gathers it from the beats, as
the LLR fetch does. The data of a failing beat are passed on as received. A
request that failed still delivers exactly its beat count.

Each client has a return buffer of two beats. ``RREADY`` is high while both
buffers have room, so a client that stops taking data also holds back the
data of the other client on the shared R channel. In this design neither
consumer stalls in normal operation. The queue manager takes descriptor data
in every cycle, and the pool takes LLR beats in every cycle after reset.

LLR fetch
---------

The LLR fetch takes one request per job from the LLR pool and keeps it in a
table of 16 jobs until the final beat of the job has been passed to the pool.
Further requests wait while the table is full. The request fields have fixed
meanings.

.. list-table:: LLR fetch request (``req_i``)
   :header-rows: 1

   * - field
     - meaning
   * - ``addr``
     - LLR address of the job, 32-byte aligned, with the sparse mark of the
       job in bit 0
   * - ``llrs``
     - the LLR count E of the job, at least 1
   * - ``beats``
     - ceil(E / 32), at most 4,096
   * - ``tag``
     - job identity {queue, slot}, never held by another job of the table

Every job is read as burst requests on read client 1. A burst request ends at
the end of the job or at the next 1 KiB boundary, whichever comes first, so it
holds at most 32 beats and the read engine issues it as exactly one burst. A
job of 100 beats at address 0x1FA0, for example, is requested as bursts of 3,
32, 32, 32 and 1 beats.

Bursts are chosen one at a time into an output register, which takes a new
burst in the cycle its previous one is accepted. The choice follows these
rules:

#. Only the oldest job of each queue in the table is considered, so the jobs
   of one queue are fetched one after the other in the order they arrived.
#. Sparse jobs are taken before other jobs.
#. Jobs of equal rank are taken round robin by table entry, one burst each, so
   the queues share the bus burst by burst.

A job is sparse when its queue had no other job in the pool or in fetch when
the pool forwarded it (:doc:`llr_pool`, Look-aside prefetch). Such a job
usually decides when its queue can dispatch next, while a queue whose earlier
job already waits in the pool has work to dispatch.

At most 18 bursts are in flight, counted from the choice to the return of the
last beat. This covers the 16 bursts outstanding on the bus and two waiting in
the read engine, and it keeps few bursts queued ahead of a new job. A sparse
job at the head of its queue is passed by at most five bursts of jobs that are
not sparse, namely those already in the output register, in the read engine's
two-entry request queue, in its splitter and in its address register. Its data
still follow the data of every burst issued before it, because all LLR bursts
use one ARID.

Each returned beat holds 32 signed 8-bit LLRs, LLR i in byte i. Each LLR is
saturated to -31 to 31 and written to the pool as a 6-bit two's-complement
value, LLR i at bits 6i+5 to 6i of ``pool_wr_data_o``. The beats of one job
reach the pool in address order, and the beats of different jobs interleave
at burst boundaries.

.. list-table:: Pool write port
   :header-rows: 1

   * - port
     - meaning
   * - ``pool_wr_valid_o``, ``pool_wr_ready_i``
     - handshake, ready is honoured although the pool holds it high after reset
   * - ``pool_wr_jid_o``
     - tag of the job
   * - ``pool_wr_gen_o``
     - 0
   * - ``pool_wr_data_o``
     - 32 saturated LLRs
   * - ``pool_wr_count_o``
     - 32, and E - 32 (beats - 1) on the final beat of the job
   * - ``pool_wr_last_o``
     - set on the final beat of the job
   * - ``pool_wr_error_o``
     - set from the first beat of the job answered SLVERR or DECERR to the
       final beat of the job, so always set on the final beat of a job whose
       read failed

The LLR fetch never drops a job. A job that the pool has released, by a
flush or a retirement, is still read to its final beat, and the pool drops
those beats (:doc:`llr_pool`, Writes).

Reading each rank in arrival order instead of round robin was also measured.
It gave the flood run of ``make top-la-fair`` the same weight-1 latency as
whole-job requests, and it lowered the look-aside throughput of the
``retx13`` mixes (weights 4,1,1,1,1,1,1,1 and 255,1) from 1.305 and 1.338 to
1.271 and 1.232 code blocks per 1,000 cycles (``gdr_harness --throughput
retx13 --latency 400``). Round robin costs the two-queue ``rate13`` mix 1.676
against 1.695 code blocks per 1,000 cycles, because each of its jobs becomes
eligible later, and the vector run of ``make throughput`` 29,381 against
29,013 cycles.

Write engine
------------

Output stream
~~~~~~~~~~~~~

The output packer presents one beat at a time with its own address
(``out_i.addr``), byte strobes (``out_i.keep``) and an end-of-chunk mark
(``out_i.chunk_last``). The engine gathers beats of consecutive addresses
into a burst. A burst is closed by the first of these events:

- a beat with ``chunk_last`` set, which is the final beat of its burst,
- the 32nd beat of the burst,
- a beat in the last 32 bytes of a 4 KiB page,
- a beat whose address does not follow the previous one. The open burst is
  closed without it, and the beat is accepted one cycle later as the first
  beat of a new burst.

``WSTRB`` of each beat is its ``keep``, so bytes with a clear keep bit are
not written. A burst's address is issued only after all of its beats are in
the 64-beat output buffer, so its W beats never wait for the packer. The
fields of ``out_i`` other than ``data``, ``keep``, ``addr`` and
``chunk_last`` are not used.

When the write responses of every burst of a chunk have been received,
``out_done_valid_o`` pulses for one cycle, one cycle after the last of those
responses. Pulses come in chunk order, one per chunk. ``out_done_error_o`` is
set with the pulse when any of the chunk's responses was SLVERR or DECERR.

Completions
~~~~~~~~~~~

A completion write is a request on ``cpl_req_*`` (address, beat count 1 to
4,096 and tag) and its data beats on ``cpl_data_*`` in order. The two
handshakes are independent, and data may arrive before or after their
request. ``cpl_data_i.strb`` becomes ``WSTRB``, and ``cpl_data_i.last`` must
be set on the final beat of the request and on no other beat. The request is
split like a read. When the responses of all its bursts have been received,
``cpl_rsp_valid_o`` pulses for one cycle with the request's tag and an error
flag that is set when any of them failed. Responses come in request order.

Channels
~~~~~~~~

When an output burst and a completion burst are both ready, the address
channel alternates between them. At most 16 write bursts are outstanding,
counted from the cycle the burst enters the address register to its write
response. W beats follow the order of the addresses, one whole burst at a
time, and a burst's first W beat is presented only after its address
handshake. ``WLAST`` is set on beat ``AWLEN`` of each burst. A completion
burst whose data have not yet arrived holds the W channel, and output bursts
issued after it wait behind it. ``BREADY`` is high from the cycle after the
first cycle in which the ready outputs of the top may be high
(:doc:`interface`, Clock and reset).

Reset
-----

While reset is asserted every valid, event and ready output of the three
units is low. Requests and transactions in flight are dropped, and the slave
must be reset with the block. The ready outputs rise in the second cycle
after release, so a request presented in the first cycle is accepted one
cycle later and then served normally.

Ordering
--------

The table lists every place where two requests of these units meet on one
address or resource, and the outcome.

.. list-table:: Meeting points
   :header-rows: 1

   * - requests
     - outcome
   * - output beat and completion write to the same address
     - different IDs, so the order is free. A completion must be requested
       only after ``out_done_valid_o`` of its data, which the output packer
       does.
   * - two output beats to the same address (a beat shared by two chunks)
     - written in presentation order, one ID. The later beat's bytes replace
       the earlier ones where both keep bits are set.
   * - two completion writes to the same address
     - written in request order, one ID
   * - a read and a write of the same address
     - order free. The block never reads host memory that it writes.
   * - descriptor and LLR reads of the same address
     - order free, both are reads
   * - both read clients on the AR channel
     - alternate burst by burst
   * - LLR jobs of several queues on read client 1
     - the oldest job of each queue, sparse jobs first, then round robin
       burst by burst (see `LLR fetch`_)
   * - both read clients on the R channel
     - data interleave as the slave returns them. A full return buffer of
       either client stops both
   * - output and completions on the AW channel
     - alternate burst by burst
   * - output and completions on the W channel
     - address order, whole bursts
   * - the 16 outstanding reads or writes
     - shared by the clients of the engine, taken in issue order

Verification
------------

The unit testbench (``make -f dv/unit/axi_dma/unit.mk unit-axi_dma``)
connects the three units as in ``gdr_top_la`` to a C++ AXI4 slave memory
model. The model has a fixed latency with up to one eighth more of random
jitter per burst. It drives random ready on AR, AW and W, inserts random gaps
in R and B, interleaves R beats of the two IDs, and answers SLVERR or DECERR
for every access to one 4 KiB page in 16 during the error phase. A directed
case answers SLVERR on the first beat of an eight-beat descriptor request
and on one beat in the middle of an LLR burst, and requires the flag on that
descriptor beat alone and on the pool beats from the failing one to the end
of the job. It checks
the burst rules, the outstanding limits, the W beat count and ``WLAST``, and
the stability of every stalled address and data beat. Descriptor data and
saturated LLRs are compared with independent computations, every output and
completion beat is compared with what was presented, byte by byte with its
strobes, and every done and response event is checked against the responses
the model gave. Every LLR job has a tag that no other job in flight holds and
reads its own 256 KiB window, so each AR burst names its job. About one job in
three is sparse. The testbench checks that the bursts of a job follow its
addresses and end at the end of the job or at a 1 KiB boundary, that the jobs
of a queue are read one after the other, and that no sparse job at the head
of its queue is passed by more than five bursts of other jobs. Pool beats are
compared per job, in order. A directed case posts a sparse job of 660 beats
600 cycles after a non-sparse job of 4,096 beats of another queue, with every
ready high, and requires its final beat within the sum of the latency, the
jitter, 21 bursts of 32 beats, its own 660 beats and 64 cycles. The run
includes three resets in mid-traffic, each followed by requests on every
client in the first cycle after release. The rates and the sparse job were
measured with all ready signals high. Most of the sparse job's time is the
data of the 18 bursts of the long job already in flight, which return first
on the same ARID.

.. list-table:: Measured rates (seed 1)
   :header-rows: 1

   * - slave latency (cycles)
     - LLR beats per cycle
     - output beats per cycle
     - sparse job, request to final beat (cycles)
   * - 0
     - 1.000
     - 1.000
     - 1,231
   * - 50
     - 1.000
     - 1.000
     - 1,209
   * - 400
     - 1.000
     - 1.000
     - 1,215
