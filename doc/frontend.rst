Front end
=========

The front end (``gdr_rate_recovery``) turns the LLRs of a dispatched job into
the initial posteriors of its engine bank and returns the combined soft bits
to the HARQ manager. One front end serves both engines, and jobs pass it in
dispatch order. Every job goes through three stages:

* phase A reads the job's LLRs from the pool, undoes the bit interleaver and
  accumulates every value at its circular-buffer position in the staging
  buffer;
* phase B combines the staged values with the prefetched HARQ soft bits and
  loads the engine bank column by column;
* the write-back streams the combined pages to the HARQ manager.

The staging buffer has two halves and the prefetch buffer has two slots. Job
n of the sequence uses half and slot n mod 2, so phase A of one job overlaps
phase B of the job before it, and the write-back of a job overlaps phase B of
the next. The arithmetic follows :doc:`datapath` exactly.

.. list-table:: Sub-units
   :header-rows: 1

   * - unit
     - contents
   * - ``gdr_rr_setup``
     - job setup: E/Qm, row starts and the reach of the transmission
   * - ``gdr_rr_deinterleave``
     - transpose buffers of phase A
   * - ``gdr_rr_position``
     - circular-buffer position of every row segment, filler skip and wrap
       at Ncb
   * - ``gdr_rr_stage``
     - staging buffer, made of the four banks and the read select below
   * - ``gdr_rr_stage_bank``
     - one bank of both halves: its two RAMs, written flags and
       read-modify-write accumulation
   * - ``gdr_rr_stage_read``
     - read ports of the eight staging RAMs, phase B word select and the
       written flag of every column
   * - ``gdr_rr_harq_buf``
     - prefetch headers, the two prefetch slots and the conversion of 42-value
       words to column blocks
   * - ``gdr_rr_combine``
     - phase B: combining, posterior initialisation and bank loads
   * - ``gdr_rr_writeback``
     - write-back of the combined pages
   * - ``gdr_rr_divider``
     - restoring divider, one quotient bit per cycle, used by the setup and
       the buffer conversions
   * - ``gdr_rr_gearbox``
     - value gearbox between word and block widths

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - description
   * - ``flush_active_i[15:0]``
     - in
     - queues being flushed, sampled when a write-back starts
   * - ``dispatch_valid_i``, ``dispatch_ready_o``, ``dispatch_i``
     - in
     - dispatch record (``gdr_dispatch_t``) in dispatch order
   * - ``pool_rd_req_valid_o``, ``pool_rd_req_ready_i``, ``pool_rd_req_jid_o``
     - out
     - request for the LLRs of one job
   * - ``pool_rd_valid_i``, ``pool_rd_ready_o``, ``pool_rd_data_i``, ``pool_rd_last_i``
     - in
     - LLR beats of the requested job, 32 six-bit LLRs each
   * - ``pf_hdr_valid_i``, ``pf_hdr_ready_o``, ``pf_hdr_i``
     - in
     - prefetch header (jid, written-page mask), one per dispatched job
   * - ``pf_data_valid_i``, ``pf_data_ready_o``, ``pf_data_i``
     - in
     - the 64 words of every written page, in page order
   * - ``wb_valid_o``, ``wb_ready_i``, ``wb_o``
     - out
     - write-back beats (``gdr_harq_wb_t``)
   * - ``load_valid_o[e]``, ``load_bank_o[e]``, ``load_col_o[e]``, ``load_zero_o[e]``, ``load_data_o[e]``
     - out
     - one column per cycle into bank ``load_bank_o[e]`` of engine e, an event
       that the engine must always accept
   * - ``loaded_valid_o``, ``loaded_engine_o``, ``loaded_bank_o``, ``loaded_job_o``
     - out
     - one pulse when a job's bank is complete

Every transfer uses the valid/ready rule of the block. The parameter
``LANES`` (384 by default) sets the width of
``load_data_o``. A dispatched job must have Zc of at most ``LANES``.

Job setup
---------

When ``dispatch_ready_o`` is high the front end accepts one dispatch record
and derives the job geometry with restoring dividers, one quotient bit per
cycle: E/Qm (17 cycles), the residue of E/Qm modulo the transmitted span
Ncb - F (6 cycles), the start position of every interleaver row (one cycle
per row), and the column and lane of every row start, of K', of Ncb and of
the highest reached position (7 cycles, in parallel). The setup takes
35 + Qm cycles and runs while the previous job is still in phase A. The next
dispatch record is accepted once the setup result has been taken by phase A.

The setup relies on three properties that the parser guarantees, and checks
them with assertions: E is a multiple of Qm and at most 32 times Ncb - F, F
is below 2,688, and ``tx_cols`` of the record equals the active columns of
this transmission alone.

Phase A
-------

Phase A starts when the setup result is ready, the job's staging half is free
and the prefetch geometry queue has room. It clears the half's written flags
in one cycle, requests the job's LLRs with ``pool_rd_req_*`` and accepts
``ceil(E/32)`` beats. ``pool_rd_last_i`` must be set on the last beat and on
no other.

A transpose buffer of Qm rows by 32 symbols collects 32 symbols (Qm beats),
after which each row holds 32 consecutive values of the de-interleaved
sequence. The rows are handed on one per cycle while the next group fills the
second transpose buffer. Row i of the interleaver starts at step i times E/Qm
of the walk from k0, and each row segment continues its own walk, skipping
the filler span and wrapping from Ncb - 1 to 0.

The staging buffer keeps position j at column c, lane l of codeword bit
j + 2Zc = c times Zc + l. A staging word is one block of 64 lanes of a
column (lanes 64k to 64k + 63), so a column has ceil(Zc/64) words, and words
are spread over four banks by word index. A row segment writes up to three
consecutive words in one cycle. The segment offsets at which these pieces end
are summed from the row's registers, and the segment length is compared with
each of them in parallel. Every word keeps an exact 11-bit sum: the
first write to a word after job start stores the segment and zeros elsewhere,
and every later write adds to it, so repeats give the same sum whatever the
order in which the rows reach a position. The sum is reduced with ``sat6``
only when phase B reads it.

Prefetch
--------

Headers are accepted into a two-entry queue whenever it has room, and the
header of job n must carry the jid of the n-th dispatched job. The data of a
header is accepted only when the job's slot is free, that is, once the
write-back of the job two places earlier has finished. The mask may be zero,
and then no data follows. Every data word holds 42 values in bits 251:0, and
bits 255:252 must be zero.

The words of consecutive written pages are converted into the same column
layout as the staging buffer. A value at a position at or beyond Ncb is
dropped. Positions in pages that are not written read as zero.

The converter takes a data word when the word fits in its gearbox after the
pop of the cycle. The fill left by a block pop and the fill left by a drain
pop past Ncb are both formed from registers. A flag that tells whether the
converter cursor lies before Ncb is registered as the cursor moves, and it
selects one of the two for ``pf_data_ready_o`` and for the gearbox pop.

Phase B
-------

Phase B starts when the job has finished phase A, its prefetch has been
converted and the previous job has left phase B. It loads columns 0 to
cols - 1 of the bank in increasing order, exactly one load per column.

.. list-table::
   :header-rows: 1

   * - column
     - load
   * - 0 and 1
     - ``load_zero`` = 1
   * - no position reached by this transmission, no stored soft bit of a
       written page and no filler bit
     - ``load_zero`` = 1
   * - every other column
     - ``load_data``, lane l = posterior of codeword bit c times Zc + l

The posterior of a lane is 127 for a filler bit and otherwise
``sat6(sat6(sum) + stored)``, sign-extended to 8 bits, where the sum is zero
for a position that this transmission did not reach and ``stored`` is zero
unless the job is ``COMBINE`` and the position lies in a written page. Lanes
at or above Zc and positions at or beyond Ncb are zero. ``load_data`` is zero
whenever ``load_zero`` is set.

The active columns are the largest of Kb + 4, the column of the highest
position reached by this transmission plus one, and, for ``COMBINE``, the
highest column that holds a position of a written page named in the prefetch
header, plus one. The header is used rather than ``stored_cols`` of the
dispatch record, because the record is taken at reservation and can miss pages
that an earlier job of the process was still writing back. ``loaded_valid_o`` is raised
for one cycle at least two cycles after the last load of the job, with the
fields below.

.. list-table::
   :header-rows: 1

   * - field of ``loaded_job_o``
     - value
   * - ``jid``, ``bg``, ``ils``, ``zc``, ``iter_limit``, ``et_en``, ``out_slot``
     - from the dispatch record
   * - ``cols``
     - active columns
   * - ``layers``
     - cols - Kb
   * - ``info_cols``
     - ceil(K'/Zc)

Phase B reads two staging words per cycle, so a column with data takes
ceil(ceil(Zc/64)/2) cycles and a zero column takes one cycle. For
``COMBINE`` and ``APPEND`` the combined values, with zero at filler
positions, are kept in the job's prefetch slot for the write-back.

Write-back
----------

The write-back of a job starts after its phase B and after the write-back of
the previous job. If the job is ``NONE``, or if ``flush_active_i`` of its
queue is high in the cycle the write-back starts, exactly one beat is sent
with ``empty`` = 1 and ``last`` = 1. Otherwise every page that holds a
position reached by this transmission is sent whole, in increasing page
order, at most one word per cycle.

.. list-table::
   :header-rows: 1

   * - field of ``wb_o``
     - value
   * - ``jid``
     - the job
   * - ``page``, ``word``
     - page index within the code block, word 0 to 63
   * - ``data``
     - 42 combined values, value i at bits 6i + 5 to 6i for position
       2,688 page + 42 word + i, zero at filler positions and at or beyond
       Ncb, bits 255:252 zero
   * - ``empty``
     - 1 only on the single beat of a job that stores nothing
   * - ``last``
     - 1 on the final beat of the job

Pages that this transmission does not reach are never sent, so their stored
contents stay as they are.

The write-back reads one block of its prefetch slot per cycle into a gearbox
that cuts 42-value words. The length of the block at the cursor and the
number of positions left in the page run are kept in registers and updated
as the cursor moves. The room in the gearbox is compared with the block
length and with the padding length in parallel, and the position of the
cursor against Ncb selects the result. While the write-back streams from a
slot, the read address of that slot's RAMs follows the write-back cursor
whether or not a read is issued. At other times it follows phase B, which
never reads the slot that the write-back streams, because the slot is
converted again only after the write-back has finished.

Flush and reset
---------------

A flush does not stop a job in the front end. Its phases run to the end and
its bank is loaded, and only its write-back is replaced by the empty beat, as
above. Reset clears every job, queue and flag of the front end, and
``dispatch_ready_o`` and ``pf_hdr_ready_o`` are high in the first cycle after
reset. RAM contents are not reset, and no staging or prefetch word is read
before it has been written in the current job.

Throughput
----------

Phase A accepts one pool beat per cycle in steady state for Zc of 32 and
above, at every Qm. A segment that crosses a filler skip or the wrap at Ncb
takes one extra cycle, and a Zc below 32 takes extra cycles when a segment
spans more than three words. Phase B gives at least 64 LLRs per cycle for Zc
of 64 and above, and one column per cycle below that. The unit testbench
measured these rates with a pool that never pauses and no write-back
backpressure, four jobs per row (rv 0 to 3, Ncb = N, E = 1.5 N):

.. list-table::
   :header-rows: 1

   * - graph
     - Zc
     - beats per cycle in phase A (Qm 2 / 6 / 8)
     - LLRs per cycle in phase B
   * - BG2
     - 2
     - 1.00 / 1.00 / 1.00 (jobs of five beats)
     - 2
   * - BG2
     - 16
     - 0.97 / 0.99 / 0.99
     - 16
   * - BG2
     - 32
     - 0.99 / 1.00 / 0.99
     - 32
   * - BG2
     - 36
     - 0.99 / 0.99 / 0.99
     - 36
   * - BG2
     - 72
     - 0.99 / 1.00 / 0.99
     - 72
   * - BG2
     - 144
     - 1.00 / 1.00 / 1.00
     - 73
   * - BG1
     - 384
     - 1.00 / 1.00 / 1.00
     - 131

The phase B figures count the cycles from the first to the last load of a
job. The setup of 35 + Qm cycles and the drain between jobs are not counted,
and they are hidden only when the previous job's phase A lasts longer.

Shared resources
----------------

.. list-table::
   :header-rows: 1

   * - resource
     - requests that meet
     - outcome
   * - staging word
     - two interleaver rows, or two segments of one row, write the same
       word within three cycles
     - the later write sees the earlier one through a bypass, and the sum is
       exact whatever the order
   * - staging half
     - phase A of job n + 2 and phase B of job n
     - phase A waits until phase B of job n has finished
   * - prefetch slot
     - prefetch data of job n + 2 and the write-back of job n
     - the data waits (``pf_data_ready_o`` low) until the write-back has
       finished, while headers are still accepted up to two ahead
   * - prefetch and write-back ports
     - a stalled prefetch transfer and a pending write-back beat
     - the HARQ manager must accept write-back beats while its prefetch
       stream is stalled, because the stalled prefetch waits for that
       write-back
   * - engine load ports
     - jobs for the two engines
     - one job loads at a time, in dispatch order
