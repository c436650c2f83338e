Output, CRC and completions
===========================

The output packer (``gdr_out_packer``) receives the hard decisions of every
decoded code block into an output slot, releases the blocks of each queue in
submission order, checks the code-block and transport-block CRCs, removes
CRC and filler bits, joins the code blocks of a transport block, and returns
one completion per job. It contains the completion order lists
(``gdr_out_order``), the slot memory (``gdr_out_slots``), the release stream
(``gdr_out_deseg``) and the completion stage (``gdr_out_cpl``). In the IN
build, ``gdr_stream_egress`` turns the packer's output beats into the output
stream.

Output slots
------------

The packer holds 32 slots of 22 columns of LANES bits (``gdr_ram_1r1w``).
The engine reads out columns 0 to ceil(K'/Zc) - 1 of a job in order, one per
transfer, and bit l of column c is codeword bit c times Zc plus l. Lanes at
and above Zc and bits at and above K' are ignored. The slot memory takes one
column per cycle. When both engines present a column in the same cycle, one
is accepted and ``rd_ready`` of the other is low, with the priority
alternating between the engines. A slot counts as filled in the cycle after
its ``rd_last`` column is accepted.

Completion order
----------------

Every job arrives on ``register_*`` (``gdr_dispatch_t``) in submission order
for its queue, including jobs that were never dispatched (``job.status`` not
``ST_OK``). ``register_ready`` and ``harq_done_ready`` are high from the second
cycle after reset release. Each queue keeps an order list of up to 32 jobs in
a shared RAM, and its oldest job is held in a head register.

A dispatched job is done when all three of these have arrived, in any order:

* the engine's ``done_*`` pulse for its slot;
* the readout of its slot, ending with ``rd_last``;
* the HARQ manager's ``harq_done_*`` for its jid.

A job that was never dispatched is done at once. The heads of all queues
that are done compete for the release stream, round robin over queues, so a
queue whose head waits for an event never delays another queue. A head is
released no earlier than two cycles after its last event.

Release stream
--------------

A release reads the slot one column per cycle and packs the K' code-block
bits into 256-bit words at 256 bits per cycle. For Zc below 256 the column
rate limits the stream to Zc bits per cycle. The words pass the CRC units and
leave as output beats. A release that writes output takes the number of
words plus about nine cycles when the output is not stalled, and a release
without output takes two cycles. One release is in the stream at a time.

The release stream is made of five submodules, which are laid out
separately. ``gdr_out_deseg`` itself holds only their connections.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``gdr_out_deseg_ctrl``
     - release state, the per-queue transport-block state, the chunk
       geometry and the finished release
   * - ``gdr_out_deseg_carry``
     - the per-queue bit carry and the word captured at the payload end
   * - ``gdr_out_gather``
     - slot reads and packing of the columns into words
   * - ``gdr_out_deseg_crc``
     - the code-block and transport-block CRCs (three ``gdr_crc``)
   * - ``gdr_out_deseg_beat``
     - output beats, a four-beat queue and the chunk's last beat, held until
       its CRC results are known

CRC checks
----------

The CRCs are those of TS 38.212 section 5.1 with initial value zero and no
reflection. The first bit of a block is the highest-order coefficient.

.. list-table::
   :header-rows: 1

   * - check
     - polynomial (low terms)
     - covers
   * - code block, when C is above 1
     - CRC24B, 0x800063
     - the K' bits of the block
   * - transport block, A above 3,824
     - CRC24A, 0x864CFB
     - the B = A + 24 payload bits of all blocks
   * - transport block, A at most 3,824
     - CRC16, 0x1021
     - the B = A + 16 payload bits

A check passes when the remainder over the data and its appended CRC is
zero. The payload of a code block is its first K' - 24 bits when C is above
1 and all K' bits when C is 1. The transport-block remainder of an open
transport block is kept per queue, so blocks of other queues can be released
between its code blocks. ``cb_crc_ok`` equals ``tb_crc_ok`` when C is 1, and
``tb_crc_ok`` is reported only on the last code block (``tb_last``). A CRC
failure does not stop the output, which is written as decoded.

``gdr_crc`` takes 256 bits per cycle, of which the low ``bits_i`` are
message bits in time order. The remaining bits of a word are taken as zero.
Trailing zeros change the remainder but never whether it is zero, so a
partial last word gives the correct pass result.

Transport block layout
----------------------

Code block k contributes its payload at bit offset k times (K' - 24) of the
transport block, and the transport-block CRC is removed, leaving A bits. Bit
a(k) is bit 7 - (k mod 8) of byte floor(k/8). The partial last word of each
code block, with up to 255 bits, is carried per queue to the next code block
of the same queue, and its bits are written with that block.

The chunk of code block k holds the bytes that are complete at its end and
were not written before. For every block but the last, the chunk ends at
byte floor(end/8), where end is the bit offset after its payload. The chunk
of the last block ends at byte ceil(A/8), and the bits at and above A in the
final byte are zero.

Output beats (``gdr_out_beat_t``) are the same in both builds.

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - ``data``
     - 32 bytes, byte i at address ``addr`` + i
   * - ``keep``
     - bytes of this chunk in the beat, contiguous
   * - ``addr``
     - ``job.out_addr`` plus the 32-byte-aligned byte offset of the beat
   * - ``jid``, ``tag``, ``status``
     - the job, with status ``ST_OK``
   * - ``cb_crc_ok``, ``tb_crc_ok``
     - on the ``chunk_last`` beat; ``tb_crc_ok`` only when ``tb_last``
   * - ``chunk_last``
     - last beat of the chunk
   * - ``tb_last``
     - last beat of the last code block's chunk

``job.out_addr`` must be 32-byte aligned and the same in every descriptor of
a transport block. Bytes outside ``keep`` are zero.

In the IN build, ``gdr_stream_egress`` moves every chunk down so that it
starts at byte 0 of a beat. TKEEP is all ones except on the chunk's last
beat, where it marks the valid low bytes. Chunks of different queues never
interleave within a chunk.

.. list-table::
   :header-rows: 1

   * - TUSER bits
     - field
   * - 31:0
     - tag
   * - 35:32
     - queue
   * - 40:36
     - status
   * - 41
     - ``cb_crc_ok``, on the beat with bit 43 set
   * - 42
     - ``tb_crc_ok``, on the TLAST beat
   * - 43
     - ``chunk_last``
   * - 47:44
     - zero

TLAST is ``tb_last``. TVALID is low in reset, and the egress has no
combinational path from ``m_axis_tready`` to the packer.

Completions
-----------

A completion (``gdr_cpl_t``) is sent once the output of its chunk is
acknowledged (``out_done_valid``), or right after the release when the job
writes no output. ``out_done_valid`` pulses once per ``chunk_last`` beat, in
chunk order. In LA it follows the write responses of the chunk. In IN the
egress pulses it one cycle after the ``chunk_last`` beat is taken, with
``out_done_error`` zero. Completions of one queue leave in submission order.
The cycle after a completion is taken, ``slot_free_*`` returns the job's slot
(dispatched jobs only).

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``tag``
     - the descriptor's tag
   * - ``status``
     - see the table of errors below
   * - ``cb_crc_ok``
     - the code-block check passed, zero when the block was not read (not dispatched, flushed or HARQ error)
   * - ``tb_crc_ok``
     - the transport-block check passed, only on the last code block
   * - ``tb_last``
     - the job is the last code block (index C - 1)
   * - ``harq_stored``
     - from ``harq_done`` for every dispatched job, ``ST_FLUSHED`` included, zero when never dispatched
   * - ``converged``, ``iterations``, ``cycles``
     - from the engine's ``done``, zero when never dispatched
   * - ``queue``
     - the job's queue
   * - ``ring_index``
     - zero, filled in by the queue manager

At the last code block of a transport block, or at the block that abandons
it, ``harq_tb_*`` carries the jid, the HARQ process and ``crc_ok`` equal to
``tb_crc_ok``. It leaves after that job's completion, once per transport
block whose first code block was released.

Errors and flush
----------------

A block that writes no output abandons its transport block. A malformed block,
``ST_ERR_CB_SEQ`` included, writes no output and so abandons the transport
block in progress on its queue. The later blocks of that transport block write
no output and report ``tb_crc_ok`` zero. They are still read and checked, so
``cb_crc_ok`` is valid for them. A new transport block starts at code-block
index 0. A block whose index does not follow the previous block of its queue
also writes no output and sends no ``harq_tb``.

.. list-table::
   :header-rows: 1

   * - condition at release
     - status
     - output
   * - ``job.status`` not ``ST_OK`` (never dispatched)
     - the job's status
     - none
   * - ``flush_active[q]`` set
     - ``ST_FLUSHED``
     - none
   * - ``harq_done.error`` set
     - ``ST_ERR_HARQ_BUS``
     - none
   * - earlier block of the transport block abandoned
     - ``ST_OK``
     - none
   * - ``out_done_error`` on the chunk
     - ``ST_ERR_OUT_BUS``
     - written, CRC flags as checked
   * - CRC failure
     - ``ST_OK``
     - written, flags clear

The first row that applies gives the outcome. An output bus error does not
abandon the transport block, because it is known only after later blocks may
have been released.

Reset
-----

Reset clears every order list, the per-queue transport-block state and the
pending completions. Slot and list RAM contents are not cleared and are
never read before they are written. While reset is asserted, no ready of the
packer is high.

Where requests meet
-------------------

* Both engines finish in the same cycle. Both ``done`` pulses are taken, for
  different slots.
* Both engines read out in the same cycle. One column is taken and the
  other engine waits one cycle, the priority alternating.
* Readout and release of the same slot. A slot is released only after its
  last column is written, and it is reassigned only after ``slot_free``, so
  the two never overlap.
* Heads of several queues done together. One head is released at a
  time, round robin from the queue after the last one released.
* A registration and a head fetch of the same queue. The fetch reads only
  entries written in an earlier cycle, so the order is free.
* ``out_done`` arrives before the completion record of its chunk is
  queued. The acknowledgement is kept until the record reaches it.
* A completion and a ``harq_tb`` of the same job. The completion leaves
  first.

Verification
------------

``make -f dv/unit/crc/unit.mk unit-crc`` checks the three polynomials against
a bitwise shift register in the testbench for every length from 1 to 8,448
bits, with codewords, single-bit errors, random words, and a remainder saved
and restored part way through. ``make -f dv/unit/out_packer/unit.mk
unit-out_packer`` runs the packer in the LA and IN builds with 384 lanes and
the LA build with 96 lanes, from random initial state, with random event
order, delays and backpressure, and a reset in mid traffic. Expected bytes,
CRC flags and completions are computed bitwise in the testbench from the
injected hard bits.
