Interface
=========

Gondar-LDPC is delivered as two tops that share one datapath, ``gdr_core``.
``gdr_top_la`` is the look-aside build with AXI4-Lite control and two AXI4
masters. ``gdr_top_in`` is the inline build with APB control, an input and an
output AXI4-Stream, and on-chip HARQ storage. Both run on one clock and one
active-low asynchronous reset.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - parameter
     - top
     - default
     - meaning
   * - ``LANES``
     - both
     - 384
     - decoder lanes; every lifting size up to ``LANES`` is supported (96 in
       the whole-top syntheses)
   * - ``HARQ_BYTES``
     - ``gdr_top_in``
     - 2,097,152
     - on-chip HARQ storage (262,144 in the whole-top synthesis)

Clock and reset
---------------

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - description
   * - ``clk_i``
     - in
     - the only clock, 533 MHz target
   * - ``rst_ni``
     - in
     - asynchronous reset, active low, released synchronously inside the block
   * - ``irq_o[15:0]``
     - out
     - one level interrupt per queue

While ``rst_ni`` is low, and for two clock cycles after it rises, every ready
output and every master valid output is low, so no port accepts or starts a
transfer. The first cycle in which a ready output is high is a normal cycle:
an access in it is accepted. Reset returns every queue, index, deficit,
statistic, pool chain and HARQ process to its initial state. RAM contents are
not cleared. The AXI slaves and interconnect attached to the masters must be
reset together with the block, so no response of a transaction issued before
the reset arrives after it. The register-bus master and the stream source and
sink must also be reset with the block. A transfer in progress at the reset is
lost.

Look-aside build ports
----------------------

.. list-table::
   :header-rows: 1

   * - ports
     - protocol
     - description
   * - ``s_axil_*``
     - AXI4-Lite slave, 18-bit address, 32-bit data
     - register access; one read and one write in progress; ``SLVERR`` for an
       unmapped address
   * - ``m0_axi_*``
     - AXI4 master, 64-bit address, 256-bit data, 4-bit ID
     - host memory: descriptor fetch, LLR fetch, output writes and completion
       writes
   * - ``m1_axi_*``
     - AXI4 master, 64-bit address, 256-bit data, 4-bit ID
     - card memory holding the HARQ soft bits

Both masters issue INCR bursts of 32-byte beats (``AxSIZE`` 5) of at most 32
beats that never cross a 4 KiB boundary, with up to 16 reads and 16 writes
outstanding each. ``AxLOCK``, ``AxCACHE``, ``AxPROT`` and ``AxQOS`` are driven
to zero. A read burst is returned in order for one ID, and data of different
IDs may interleave. ``SLVERR`` and ``DECERR`` responses are reported as
errors (see :ref:`errors`).

.. list-table:: AXI4-Lite slave
   :header-rows: 1

   * - port
     - direction
     - width
     - meaning
   * - ``s_axil_awaddr_i``
     - in
     - 18
     - write address
   * - ``s_axil_awprot_i``
     - in
     - 3
     - ignored
   * - ``s_axil_awvalid_i``
     - in
     - 1
     -
   * - ``s_axil_awready_o``
     - out
     - 1
     -
   * - ``s_axil_wdata_i``
     - in
     - 32
     -
   * - ``s_axil_wstrb_i``
     - in
     - 4
     - byte strobes
   * - ``s_axil_wvalid_i``
     - in
     - 1
     -
   * - ``s_axil_wready_o``
     - out
     - 1
     -
   * - ``s_axil_bresp_o``
     - out
     - 2
     - ``OKAY`` or ``SLVERR``
   * - ``s_axil_bvalid_o``
     - out
     - 1
     -
   * - ``s_axil_bready_i``
     - in
     - 1
     -
   * - ``s_axil_araddr_i``
     - in
     - 18
     - read address
   * - ``s_axil_arprot_i``
     - in
     - 3
     - ignored
   * - ``s_axil_arvalid_i``
     - in
     - 1
     -
   * - ``s_axil_arready_o``
     - out
     - 1
     -
   * - ``s_axil_rdata_o``
     - out
     - 32
     -
   * - ``s_axil_rresp_o``
     - out
     - 2
     - ``OKAY`` or ``SLVERR``
   * - ``s_axil_rvalid_o``
     - out
     - 1
     -
   * - ``s_axil_rready_i``
     - in
     - 1
     -

.. list-table:: AXI4 masters, n = 0 and 1
   :header-rows: 1

   * - port
     - direction
     - width
     - meaning
   * - ``m<n>_axi_awid_o``
     - out
     - 4
     -
   * - ``m<n>_axi_awaddr_o``
     - out
     - 64
     - byte address, 32-byte aligned
   * - ``m<n>_axi_awlen_o``
     - out
     - 8
     - beats minus one, at most 31
   * - ``m<n>_axi_awsize_o``
     - out
     - 3
     - 5
   * - ``m<n>_axi_awburst_o``
     - out
     - 2
     - INCR
   * - ``m<n>_axi_awlock_o``
     - out
     - 1
     - 0
   * - ``m<n>_axi_awcache_o``
     - out
     - 4
     - 0
   * - ``m<n>_axi_awprot_o``
     - out
     - 3
     - 0
   * - ``m<n>_axi_awqos_o``
     - out
     - 4
     - 0
   * - ``m<n>_axi_awvalid_o``
     - out
     - 1
     -
   * - ``m<n>_axi_awready_i``
     - in
     - 1
     -
   * - ``m<n>_axi_wdata_o``
     - out
     - 256
     -
   * - ``m<n>_axi_wstrb_o``
     - out
     - 32
     -
   * - ``m<n>_axi_wlast_o``
     - out
     - 1
     -
   * - ``m<n>_axi_wvalid_o``
     - out
     - 1
     -
   * - ``m<n>_axi_wready_i``
     - in
     - 1
     -
   * - ``m<n>_axi_bid_i``
     - in
     - 4
     -
   * - ``m<n>_axi_bresp_i``
     - in
     - 2
     -
   * - ``m<n>_axi_bvalid_i``
     - in
     - 1
     -
   * - ``m<n>_axi_bready_o``
     - out
     - 1
     -
   * - ``m<n>_axi_arid_o``
     - out
     - 4
     -
   * - ``m<n>_axi_araddr_o``
     - out
     - 64
     - byte address, 32-byte aligned
   * - ``m<n>_axi_arlen_o``
     - out
     - 8
     - beats minus one, at most 31
   * - ``m<n>_axi_arsize_o``
     - out
     - 3
     - 5
   * - ``m<n>_axi_arburst_o``
     - out
     - 2
     - INCR
   * - ``m<n>_axi_arlock_o``
     - out
     - 1
     - 0
   * - ``m<n>_axi_arcache_o``
     - out
     - 4
     - 0
   * - ``m<n>_axi_arprot_o``
     - out
     - 3
     - 0
   * - ``m<n>_axi_arqos_o``
     - out
     - 4
     - 0
   * - ``m<n>_axi_arvalid_o``
     - out
     - 1
     -
   * - ``m<n>_axi_arready_i``
     - in
     - 1
     -
   * - ``m<n>_axi_rid_i``
     - in
     - 4
     -
   * - ``m<n>_axi_rdata_i``
     - in
     - 256
     -
   * - ``m<n>_axi_rresp_i``
     - in
     - 2
     -
   * - ``m<n>_axi_rlast_i``
     - in
     - 1
     -
   * - ``m<n>_axi_rvalid_i``
     - in
     - 1
     -
   * - ``m<n>_axi_rready_o``
     - out
     - 1
     -

Inline build ports
------------------

.. list-table::
   :header-rows: 1

   * - ports
     - protocol
     - description
   * - ``apb_*``
     - APB (AMBA 4) with ``pstrb`` and without ``pprot``, 18-bit address,
       32-bit data
     - register access and the on-chip rings; ``pslverr`` for an unmapped
       address
   * - ``s_axis_llr_*``
     - AXI4-Stream slave, 256-bit ``tdata``, 32-bit ``tkeep``, 24-bit
       ``tuser``
     - input LLRs from the demapper
   * - ``m_axis_out_*``
     - AXI4-Stream master, 256-bit ``tdata``, 32-bit ``tkeep``, 48-bit
       ``tuser``
     - decoded transport blocks

.. list-table:: APB slave
   :header-rows: 1

   * - port
     - direction
     - width
     - meaning
   * - ``apb_paddr_i``
     - in
     - 18
     -
   * - ``apb_psel_i``
     - in
     - 1
     -
   * - ``apb_penable_i``
     - in
     - 1
     -
   * - ``apb_pwrite_i``
     - in
     - 1
     -
   * - ``apb_pwdata_i``
     - in
     - 32
     -
   * - ``apb_pstrb_i``
     - in
     - 4
     - byte strobes
   * - ``apb_pready_o``
     - out
     - 1
     -
   * - ``apb_prdata_o``
     - out
     - 32
     -
   * - ``apb_pslverr_o``
     - out
     - 1
     -

.. list-table:: AXI4-Stream ports
   :header-rows: 1

   * - port
     - direction
     - width
     - meaning
   * - ``s_axis_llr_tdata_i``
     - in
     - 256
     - 32 LLRs
   * - ``s_axis_llr_tkeep_i``
     - in
     - 32
     - valid LLRs
   * - ``s_axis_llr_tuser_i``
     - in
     - 24
     - see Input stream
   * - ``s_axis_llr_tlast_i``
     - in
     - 1
     - last beat of a job
   * - ``s_axis_llr_tvalid_i``
     - in
     - 1
     -
   * - ``s_axis_llr_tready_o``
     - out
     - 1
     -
   * - ``m_axis_out_tdata_o``
     - out
     - 256
     -
   * - ``m_axis_out_tkeep_o``
     - out
     - 32
     - valid bytes
   * - ``m_axis_out_tuser_o``
     - out
     - 48
     - see Output stream
   * - ``m_axis_out_tlast_o``
     - out
     - 1
     - last beat of a transport block
   * - ``m_axis_out_tvalid_o``
     - out
     - 1
     -
   * - ``m_axis_out_tready_i``
     - in
     - 1
     -

Input stream
~~~~~~~~~~~~

Each beat carries up to 32 LLRs of 8 bits, LLR i in ``tdata[8i+7:8i]``.
``tkeep`` marks the valid LLRs, which must be the low bytes of the beat. Any
beat of a job can carry fewer than 32 LLRs, and the job's LLRs are taken in
the order they arrive however they are split into beats. A
beat whose ``tkeep`` is zero, or whose set bits do not run from byte 0
without a gap, is dropped. ``tlast`` ends the LLRs of one job, and a dropped
beat ends nothing. ``s_axis_llr_tready`` is low only during reset.

.. list-table::
   :header-rows: 1

   * - ``tuser`` bits
     - field
   * - 3:0
     - queue
   * - 8:4
     - descriptor ring slot (ring index modulo 32)
   * - 16:9
     - generation, equal to word 7 bits 7:0 of the posted descriptor
   * - 23:17
     - reserved, zero

LLRs of a job may arrive at any time after the doorbell that posts its
descriptor, for any number of posted descriptors, interleaved beat by beat
across jobs. The rules for accepting and dropping beats are given in
:doc:`llr_pool`. Software must give a ring slot a different generation each
time it reuses the slot, so that late beats of the earlier job are dropped.

Output stream
~~~~~~~~~~~~~

The decoded bytes of a transport block leave in one chunk per code block, in
code-block order. Chunks of different queues may interleave at chunk
boundaries. A chunk starts at byte 0 of a beat, ``tkeep`` marks the valid low
bytes of its last beat, and ``tlast`` is set on the last beat of the
transport block.

.. list-table::
   :header-rows: 1

   * - ``tuser`` bits
     - field
   * - 31:0
     - job tag of the code block
   * - 35:32
     - queue
   * - 40:36
     - status (see :ref:`status`)
   * - 41
     - code-block CRC passed (valid on the beat with bit 43 set)
   * - 42
     - transport-block CRC passed (valid on the ``tlast`` beat)
   * - 43
     - last beat of the chunk
   * - 47:44
     - reserved, zero

The byte layout of a transport block is given in :doc:`output`.

Descriptor
----------

Software posts one 64-byte descriptor per code block. Words are 32-bit and
little-endian, word w at byte offset 4w. Bits not listed are reserved and
ignored.

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - 31:0
     - job tag, returned in the completion
   * - 1
     - 8:0
     - lifting size Zc
   * - 1
     - 12
     - base graph (0 for BG1, 1 for BG2)
   * - 1
     - 17:16
     - redundancy version rv
   * - 1
     - 27:24
     - modulation order Qm (1, 2, 4, 6 or 8)
   * - 2
     - 16:0
     - rate-matched length E
   * - 3
     - 14:0
     - circular buffer size Ncb
   * - 4
     - 13:0
     - filler bit count F
   * - 5
     - 20:0
     - transport block size A
   * - 6
     - 7:0
     - code-block count C
   * - 6
     - 15:8
     - code-block index
   * - 6
     - 19:16
     - HARQ process number
   * - 6
     - 20
     - new-data indicator
   * - 6
     - 21
     - HARQ enable (combine with and store soft bits)
   * - 6
     - 22
     - early-termination enable
   * - 6
     - 28:24
     - iteration limit (1 to 31)
   * - 7
     - 7:0
     - generation (inline build)
   * - 9:8
     - 63:0
     - LLR address (look-aside build, 32-byte aligned)
   * - 11:10
     - 63:0
     - output address of the transport block (look-aside build, 32-byte
       aligned, the same in every code block of a transport block)

In the look-aside build the LLRs of a job are read from the LLR address as
bytes, one 8-bit LLR per byte in transmission order, E bytes in all. They are
read as ceil(E / 32) whole beats, so up to 31 bytes past the last LLR are read
and ignored. Every transmission of a transport block posts all C code blocks
in index order as consecutive descriptors of one queue. The checks and their
status codes are given in :doc:`parser`.

Completion
----------

Every accepted descriptor produces exactly one 16-byte completion on its own
queue, in submission order.

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - 31:0
     - job tag
   * - 1
     - 4:0
     - status
   * - 1
     - 8
     - code-block CRC passed
   * - 1
     - 9
     - transport-block CRC passed (valid when bit 10 is set)
   * - 1
     - 10
     - last code block of the transport block
   * - 1
     - 11
     - soft bits stored (HARQ-stored)
   * - 1
     - 12
     - converged (see :doc:`datapath`)
   * - 1
     - 20:16
     - iterations used
   * - 1
     - 27:24
     - queue
   * - 2
     - 15:0
     - ring index of the descriptor
   * - 3
     - 19:0
     - engine cycles of the decode

.. _status:

Status codes
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - code
     - name
     - meaning
   * - 0
     - ``OK``
     - decoded; the CRC flags give the result
   * - 1
     - ``ERR_BG``
     - the transport block would need more than 255 code blocks
   * - 2
     - ``ERR_ZC``
     - lifting size not in the standard's set, or above ``LANES``
   * - 3
     - ``ERR_QM``
     - modulation order not supported
   * - 4
     - ``ERR_E``
     - E zero, not a multiple of Qm, above 131,064, above 32 times the
       transmitted span, or above the queue's LLR pool share
   * - 5
     - ``ERR_NCB``
     - Ncb outside its range
   * - 6
     - ``ERR_FILLER``
     - A, C, Zc and F disagree with the segmentation rules
   * - 7
     - ``ERR_CB_SEQ``
     - code-block index out of sequence
   * - 8
     - ``ERR_ITER``
     - iteration limit zero, or ``Q_ITER_CAP`` of the queue zero
   * - 9
     - ``ERR_HARQ_GEOM``
     - retransmission with a geometry other than the stored one
   * - 10
     - ``ERR_LLR_COUNT``
     - the number of LLRs received differs from E (inline build)
   * - 11
     - ``ERR_POOL``
     - the queue's LLR pool share overran (inline build)
   * - 12
     - ``ERR_DESC_BUS``
     - error response on the descriptor fetch
   * - 13
     - ``ERR_LLR_BUS``
     - error response on the LLR fetch
   * - 14
     - ``ERR_OUT_BUS``
     - error response on an output write
   * - 15
     - ``ERR_HARQ_BUS``
     - error response on a HARQ access; the process is dropped
   * - 16
     - ``FLUSHED``
     - the queue was flushed before the job completed
   * - 17
     - ``ERR_ADDR``
     - LLR or output address not 32-byte aligned (look-aside build)

HARQ-stored flag
~~~~~~~~~~~~~~~~

The HARQ-stored flag is set when every page of soft bits that the job
combined or appended was written to HARQ storage and acknowledged without
error, and no HARQ error of the job or of another job on the same chain has
dropped the process. It is clear when the job stored nothing (HARQ combining
off, pages refused, a code block beyond the stored ones, a descriptor error)
and when its soft bits were dropped.

On a ``FLUSHED`` completion the flag tells whether the job's soft bits had
reached HARQ storage before the flush suppressed its write-back. The HARQ
manager decides this when it accepts the first beat of the job's write-back.
A write-back whose first beat was accepted before the flush took effect (bit 1
of ``Q_CTRL`` reading 1) finishes in full, and its job reports the flag by the
rule above. A job whose write-back had not reached that point, and a fetched
job that was never dispatched, report the flag clear. The write-back follows
the load of the job's bank, so a job that was decoding or waiting in an engine
at the flush normally reports the flag set. In either case the queue's
processes are freed when the flush ends, so nothing stored before the flush is
combined afterwards, and a retransmission posted after flush-done starts a new
chain.

Registers
---------

.. include:: registers.inc

.. _errors:

Errors
------

An error is reported in up to three places. The completion status names the
job that failed. The queue's ``E_STATUS`` register records, until software
clears it, the errors that no completion reports or that a completion cannot
attribute, and can raise the queue's interrupt. The statistics count
completions by outcome. Every error leaves the queue running.

.. list-table::
   :header-rows: 1

   * - condition
     - completion status
     - ``E_STATUS``
     - statistics
   * - a descriptor check fails
     - ``ERR_BG`` to ``ERR_HARQ_GEOM``, ``ERR_ADDR``; no decode, no HARQ change
     -
     - ``S_ERRORS``
   * - LLR count mismatch (inline build)
     - ``ERR_LLR_COUNT``
     -
     - ``S_ERRORS``
   * - share overrun (inline build)
     - ``ERR_POOL``
     - ``POOL_DROP``
     - ``S_ERRORS``, ``DROP_COUNT``
   * - input beat dropped by the LLR pool for a job that has completed, been
       read or been released (inline build)
     - none
     - ``POOL_DROP``
     - ``DROP_COUNT``
   * - input beat dropped by the stream ingress (slot not posted, other
       generation, bad ``tkeep``)
     - none
     -
     - ``DROP_COUNT``
   * - error response on a descriptor fetch
     - ``ERR_DESC_BUS``; the tag may be wrong, the ring index is right
     - ``DESC_RD``
     - ``S_ERRORS``
   * - error response on an LLR fetch
     - ``ERR_LLR_BUS``
     -
     - ``S_ERRORS``
   * - error response on an output write
     - ``ERR_OUT_BUS``
     -
     - ``S_ERRORS``
   * - error response on a completion write
     - the entry is lost, ``Q_CPL_PI`` still advances
     - ``CPL_WR``
     - ``S_ERRORS``
   * - error response on a HARQ read or write
     - ``ERR_HARQ_BUS`` (``FLUSHED`` if the queue is flushing); the process is
       dropped
     - ``HARQ``
     - ``S_ERRORS``
   * - HARQ pages unavailable
     - ``OK``, HARQ-stored flag clear
     -
     - ``S_HARQ_NOT_STORED``
   * - CRC failure
     - ``OK``, CRC flags clear; the data is delivered
     -
     -
   * - queue flush
     - ``FLUSHED`` (see :doc:`queues`)
     -
     - ``S_ERRORS``

A job's completion is released only after every HARQ write of the job has
been acknowledged, so no HARQ error arrives after the completion of its job.

Requests that meet
------------------

The outcome when two requests meet on one address or resource is listed
below. Where the table says the order is free, software and the testbench
must accept either order.

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - a doorbell and a flush of the same queue in one cycle
     - the flush takes effect first; the doorbell moves the producer index,
       and the descriptors it posts are dropped with the others until the
       flush is done
   * - a doorbell during a flush
     - the producer index moves and the consumer index follows it, so the
       posted descriptors are dropped; after flush-done new doorbells are
       fetched normally
   * - a register write to a queue with jobs in flight (weight, quota,
       share, slot limit, iteration cap)
     - takes effect for decisions made after the write; jobs already parsed
       keep the iteration limit and E check of their parse, jobs already
       dispatched keep their reservations
   * - disabling a queue with jobs in flight
     - fetch stops; fetched jobs complete normally
   * - two engines finishing in the same cycle
     - both are accepted; completions still leave in submission order per
       queue, and across queues the order is free
   * - two queues' heads ready in the same cycle
     - released round robin; the order across queues is free
   * - a HARQ prefetch and a write-back of the same pages
     - the prefetch of a later job waits until the write-back of the
       earlier job of the same process is acknowledged
   * - a HARQ prefetch ahead of dispatch and a write-back of the same code
       block (look-aside build)
     - the prefetch waits until the write-back is acknowledged; a job of the
       same code block reserved after the prefetch discards it, and the later
       job reads the card memory at dispatch
   * - a queue flush, a new-data indicator or a reset while a prefetch ahead
       of dispatch is pending (look-aside build)
     - the prefetched data is discarded and its buffer pages are freed after
       its reads return; no HARQ page is freed twice or leaked
   * - an error response on a HARQ read ahead of dispatch (look-aside build)
     - the prefetch is kept; when its job is dispatched with it, the job
       completes with ``ERR_HARQ_BUS`` and its process is dropped, as for an
       error on a read at dispatch. A prefetch discarded for another reason
       before its job is reserved reports nothing, and the job reads the card
       memory again at dispatch
   * - a new-data flush of a process and an in-flight job of it
     - the pages are freed only after the in-flight job's writes are
       acknowledged, in the cycle after its completion is queued, whatever
       the length of the chain
   * - a HARQ chain freed (CRC pass, new data, queue flush or error) and a
       reservation of the same queue
     - a chain with no job in flight returns its pages to the free pool and
       to the queue's quota in the same operation, so every reservation
       served after it sees them; a chain with jobs in flight returns them
       when its last job completes, and a reservation presented before that
       completion appears on the completion interface may see them or not
   * - a queue flush of long HARQ chains and the dispatches of other queues
     - every chain is freed in one cycle; a reservation of another queue
       waits at most 3 cycles for each process of the flush that holds a
       chain, plus 1, plus the job completions and flag lookups pending, and
       never for the length of a chain
   * - a transport-block CRC pass and a later admitted job of the process
     - the pages are not freed
   * - an input beat for a slot whose job has completed
     - dropped and counted, unless the slot was posted again with the same
       generation
   * - a doorbell in the cycle in which a flush completes
     - dropped with the flushed descriptors, because the queue is still
       flushing in that cycle
   * - an APB write to a descriptor slot that is posted and not yet fetched
       (inline build)
     - the fetch may read the old or the new words; software must not write
       a posted slot
   * - an APB read of a descriptor slot and a fetch from the on-chip ring
     - the read is served first and the fetch waits one cycle
   * - a completion consumer-index write and a completion write of the same
       queue in one cycle
     - both take effect; the interrupt follows the new indices one cycle
       later
   * - a new-data indicator that flushes a process while earlier jobs of the
       process are in flight
     - the earlier jobs combine and store on the old chain, which is freed
       after them; the new job starts a new chain
   * - a queue flush and a dispatched job of that queue
     - the job decodes to the end and completes with ``FLUSHED``. A HARQ
       write-back that had begun when the flush took effect finishes, and a
       later one is suppressed. The HARQ-stored flag tells which, and the
       pages are freed with the queue's processes after the job completes
   * - two output beats to the same host address (a beat shared by the
       chunks of two code blocks, look-aside build)
     - written in order; the later beat's bytes replace the earlier ones
       where both strobes are set
   * - a completion write and the output writes of its code block
     - the completion is requested only after every write response of the
       code block's output has returned
   * - descriptor and LLR reads on the host master
     - issued burst by burst in turn; the order between them is free
   * - a register read and a hardware update of the same counter
     - the read returns the value before or after the update; the order is
       free
   * - an error event and a write of 1 to the same ``E_STATUS`` bit in one
       cycle
     - the bit stays set
