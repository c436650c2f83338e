Timing
======

Every unit except the engine is synthesized on its own for ASAP7 and timed
against the 533 MHz clock (1,876 ps). ``make synth`` runs all of them and
``make synth-unit-<top>`` runs one. Each target prints one line with the cell
count and the worst setup slack, and fails when the slack is negative or no
figure was produced. Build output goes to ``build/synth/<top>/``, with the
worst path of every endpoint in ``endpoints.txt`` and the three worst paths in
full in ``paths.txt``.

Conditions
----------

The figures hold under these conditions only:

* Yosys reads the RTL through ``read_slang`` with ``GDR_ASAP7_MACROS`` and
  ``SYNTHESIS`` defined, so every RAM over 4,096 bits becomes fakeram or
  fakeregfile macros, which are read as timing-only cells.
* ABC maps to the RVT cells of the slow (SS) corner with delay target 1,876 ps,
  without the ``x1p`` and ``xp`` cells.
* OpenROAD buffers high-fanout nets with ``repair_design -pre_placement``
  before timing. ABC cannot buffer nets that end on macro pins, and without
  this step a read-address bit of the LLR pool, which fans out to 770 pins,
  shows about -31 ns.
* The clock is ideal. There is no placement and no wire load.
* Data pins only: inputs and outputs have zero external delay, and paths from
  ``rst_ni`` are not timed because the reset is not buffered before placement.

The figures are therefore a check of logic depth. They say nothing about
wires, clock skew or hold. The engine (``gdr_ldpc_core``) is synthesized by
its own scripts and is not part of ``make synth``.

Results
-------

Figures are after the fixes below. Cells are counted after synthesis, before
buffering.

.. list-table::
   :header-rows: 1

   * - top
     - parameters
     - cells
     - worst slack (ps)
     - worst path start
     - worst path end
   * - ``gdr_sched``
     - INLINE=1
     - 97,197
     - 109
     - ``u_dwrr.fe_q``
     - ``u_dwrr.fe_q``
   * - ``gdr_llr_pool``
     - INLINE=1
     - 193,521
     - 477
     - ``b1_jid_q``
     - ``u_share.used_q``
   * - ``gdr_stream_ingress``
     -
     - 1,525
     - 965
     - ``keep_q``
     - ``pool_wr_count_o``
   * - ``gdr_rate_recovery``
     - LANES=96
     - 179,522
     - 111
     - ``u_setup.t0_q``
     - ``u_setup.pos_end_q``
   * - ``gdr_harq_mgr``
     - PAGE_COUNT=1024, PREFETCH_PAGES=24
     - 65,556
     - 268
     - ``u_proc.op_proc_q``
     - next-page table macro
   * - ``gdr_harq_sram``
     - PAGE_COUNT=128
     - 19,279
     - 1,198
     - ``rd_addr_q``
     - bank macro address
   * - ``gdr_out_packer``
     - LANES=96
     - 88,766
     - 252
     - ``u_order.release_last_q``
     - ``u_order.rel_cpl_q``
   * - ``gdr_stream_egress``
     -
     - 9,918
     - 887
     - ``out_i``
     - ``emit_q``
   * - ``gdr_crc``
     -
     - 2,946
     - 1,082
     - ``bits_i``
     - ``crc_q``
   * - ``gdr_job_parser``
     - LANES=96
     - 41,273
     - 542
     - ``ctx_q``
     - ``ctx_q``
   * - ``gdr_queue_mgr``
     - INLINE=1
     - 70,127
     - 265
     - ``c1_raw_q``
     - ``not_stored_q``
   * - ``gdr_regs``
     - LANES=96
     - 25,793
     - 1,093
     - ``queue_q``
     - ``desc_base_q``

``gdr_harq_sram`` at PAGE_COUNT=128 did not elaborate at first. Its banks are
512 words deep, the single-port RAM wrapper picked the 2048x39 macro for them,
and then selected 11 address bits from a 9-bit address. The wrapper now uses
the 256-bit macros for every array wider than 39 bits and extends the address
to the tile's width.

Fixes
-----

.. list-table::
   :header-rows: 1

   * - unit
     - failing path
     - slack before (ps)
     - change
   * - ``gdr_sched``
     - queue choice to the job RAM read address and the LLR bypass compare
     - -620
     - The job record of a decision is read in a cycle of its own
       (``SC_READ_JOB``), one cycle after the choice, so the round-robin
       grant no longer drives the RAM address and the head refresh no longer
       waits on the grant. A decision takes one cycle longer.
   * - ``gdr_sched_dwrr``
     - round decision through the 35-bit three-input deficit add and saturation
     - -200
     - Every candidate sum (keep, charge, round) is formed from registers and
       saturated in parallel, and the round or charge only selects among
       them. The correction of a finished job is registered per queue before
       it is added, so it reaches the deficit one cycle later than before.
   * - ``gdr_rr_position``
     - de-interleaver row select through the three-piece placement and back
       to the de-interleaver ready
     - -2,319
     - A two-entry segment queue cuts the ready path. The row being placed is
       kept in its own registers and the next row (rows arrive in turn from 0
       to Qm - 1) is loaded as a segment ends. Each row keeps the lane
       limit of its column, the room of its first piece and the two columns
       after it, and the job's jump targets are fixed at start, so a piece
       needs no column arithmetic.
       Segments reach the staging buffer one cycle later, and the staging
       contents are unchanged.
   * - ``gdr_rr_setup``
     - first transmitted index through the page span to the touched pages
     - -113
     - The reach of the transmission passes two register stages before it is
       used, which costs no time because the residue division ends at least
       six cycles later.
   * - ``gdr_llr_pool``
     - flush walk through the chain state read of the released job, the beat
       decision and the page allocation to the data RAM write enable
     - 40
     - A beat reads its chain state, release-pending flag and released
       generation in the cycle it is taken, with the updates of that edge
       applied, so the decision starts from registers. A release of the
       beat's own job is applied to the state the beat read, which needs only
       a compare of the job identities. The flush walk is registered and walks
       one queue at a time. Beat data is written one cycle after the decision.
   * - ``gdr_rr_harq_buf``
     - prefetch geometry and cursor through the gearbox pop to the slot RAM
       write data
     - -135
     - Converter writes to the slot RAMs, with their written flags, leave
       through a register. A slot is marked converted after the write is
       issued, so phase B never reads ahead of it.

The scheduler's figures before the fix were taken without the buffering
step, the others with it.

After every change the unit's own test was run again and passed with the
same number of checks as before: ``unit-sched`` (53,648 and 72,490 checks)
and ``unit-rate_recovery`` (301,824, 149,069 and 20,535 checks). After the
LLR pool change ``unit-llr_pool`` passed with 1,572,898 checks inline and
24,490 look-aside, including a new case of two overlapping queue flushes
that the earlier walk failed (four pages were never returned). The phase A
rates that the rate-recovery test measures are unchanged, except BG2 Zc 2 at
Qm 2 (jobs of five beats), which rose from 0.33 to 1.00 beats per cycle.

Places where requests meet
--------------------------

.. list-table::
   :header-rows: 1

   * - unit
     - requests
     - outcome
   * - ``gdr_sched``
     - a head refresh and the read of a chosen job on the job RAM read port
     - the chosen job is read in ``SC_READ_JOB`` and the refresh waits one
       cycle; a refresh may run in the cycle of the choice
   * - ``gdr_sched_dwrr``
     - a correction and a charge or round for one queue in one cycle
     - the correction registered in the cycle before is added to whichever
       sum is selected
   * - ``gdr_rr_position``
     - the stored copy of a row and the row being placed
     - the stored copy is written only when the row's segment ends, and is
       read only for the next row, which is never the same row unless Qm is 1,
       where the placed row's new state is kept instead
