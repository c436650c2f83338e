Timing
======

Every unit except the engine is synthesized on its own for ASAP7 and timed
against the 533 MHz clock (1,876 ps). ``make synth`` runs all of them and
``make synth-unit-<top>`` runs one. The scheduler, the LLR pool and the queue
manager are synthesized again in their look-aside build (``INLINE=0``) by
``make synth-unit-<top>_la``, because their prefetch, reservation and
descriptor fetch logic exists only there. ``make synth-top-la`` and
``make synth-top-in`` synthesize and time a whole build at the layout
configuration (96-lane engines, and 256 KiB of HARQ storage in IN).
``make synth-engine`` synthesizes the engine alone, at 96 lanes unless
``ENGINE_LANES`` is given. Each target prints one line with the cell count,
the macro count and the worst setup slack, and fails when the slack is
negative or no figure was produced. A whole top also prints its twenty worst
endpoints. Build output goes to ``build/synth/<top>/`` (``<top>_la`` for a
look-aside run), with the worst path
of every endpoint in ``endpoints.txt`` and the three worst paths in full in
``paths.txt``.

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
wires, clock skew or hold. Placement and routing are expected to take at
least 150 ps at this clock, so a path with less margin than that is treated
as failing. The engine (``gdr_ldpc_core``) is synthesized by its own scripts
and is not part of ``make synth``.

Whole tops
----------

A whole top is synthesized in one Yosys run by the same script as a unit.
The units of ``gdr_core`` that have unit runs (``SYNTH_KEEP_UNITS`` in
``syn/synth.mk``: the register block, queue manager, parser, scheduler, LLR
pool, front end, HARQ manager, both engines and the output packer) are read
with their hierarchy, mapped by ABC one module at a time, and flattened into
the top after mapping. The rest of the top is flattened before mapping. The
first four LA runs and the first IN run flattened everything before mapping.
In those runs the same engine and scheduler logic that met its target by
hundreds of picoseconds in its own run missed in the top, mapped as long
chains of gates, so the result depended on how ABC mapped each instance
inside the whole top. On this machine, which is shared with other builds and
layout runs, one top takes 45 to 65 minutes of Yosys and 5.4 to 6.2 GB at its
peak, and the timing run another 15 to 35 minutes and 5.6 to 6.4 GB. Only one
top is run at a time. The target prints the twenty worst endpoints in order
of slack.

.. list-table::
   :header-rows: 1

   * - top
     - RTL
     - cells
     - flip-flops
     - macros
     - worst slack (ps)
     - target
   * - ``gdr_top_la``, LANES=96
     - first run, before the fixes below
     - 1,193,719
     - 148,185
     - 1,330 (1,128 fakeregfile_128x64, 202 fakeregfile_64x64)
     - -951
     - ``make synth-top-la``
   * - ``gdr_top_la``, LANES=96
     - second run, with the engine read select, scheduler, LLR-pool and HARQ
       changes
     - 1,255,751
     - 158,198
     - 1,382 (1,180 fakeregfile_128x64, 202 fakeregfile_64x64)
     - -179
     - ``make synth-top-la``
   * - ``gdr_top_la``, LANES=96
     - third run, with the address, output-order, scheduler, engine
       write-select, LLR-pool and HARQ prefetch changes
     - 1,273,946
     - 161,342
     - 1,382 (1,180 fakeregfile_128x64, 202 fakeregfile_64x64)
     - -208
     - ``make synth-top-la``
   * - ``gdr_top_la``, LANES=96
     - fourth run, after the registered write select, fetch walk, shift
       reduction and look-aside share check, the held-round scheduler rules
       and the chain join of the HARQ manager
     - 1,357,997
     - 171,806
     - 1,322 (1,120 fakeregfile_128x64, 202 fakeregfile_64x64)
     - -229
     - ``make synth-top-la``
   * - ``gdr_top_la``, LANES=96
     - fifth run, every unit of the core mapped on its own, on the RTL with
       the staging-buffer, release-stream and deficit round robin splits and
       the queue manager's counter change
     - 1,383,853
     - 173,604
     - 1,326
     - +32
     - ``make synth-top-la``
   * - ``gdr_top_in``, LANES=96, HARQ_BYTES=262144
     - before the fixes below
     - 1,208,232
     - 147,842
     - 1,271 (32 fakeram7_256x256, 1,044 fakeregfile_128x64, 195
       fakeregfile_64x64)
     - -293
     - ``make synth-top-in``
   * - ``gdr_top_in``, LANES=96, HARQ_BYTES=262144
     - second run, before the staging-buffer and release-stream splits and
       the queue manager's counter change, engines and scheduler mapped on
       their own
     - 1,342,632
     - 169,629
     - 1,279 (32 fakeram7_256x256, 1,052 fakeregfile_128x64, 195
       fakeregfile_64x64)
     - -1
     - ``make synth-top-in``

The second LA run was made on the RTL that followed the engine read-select
fix, the scheduler fetch-stage, retire-pick and pool-release changes and the
HARQ free-walk and prefetch-share changes. It predates the lane-array
summary select of the engine, the restart of a queue's order after a flush,
and the 32-byte alignment of the HARQ base register. The IN run was made on
the RTL before all of these.

The third LA run was made on the RTL after the changes listed under Fixes
that precede it, and took 3,603 s for synthesis and timing
together. It keeps the worst 2,000 endpoints, of which 130 are negative, in
three groups. The write select (``u_sched.slot_ok_q`` to ``write_slot_q``,
``write_pos_q``, ``write_col_q`` and ``pending_q``) has 46 failing endpoints
in engine 1, down to -208 ps, and 3 in engine 0, although the same logic is
at +245 ps in ``make synth-engine``, so ABC maps the one-hot select
differently in each instance. The fetch stage of engine 0
(``u_fetch.position_q`` to ``edge_q`` and ``degree_q``, and ``job_q`` to
``stage_edge_q``, 11 endpoints) is at -70 ps, and the look-aside fetch stage of
the scheduler (``u_fetch.pages_q`` to ``fetch_req_o``, 70 endpoints) at
-18 ps, which is its +237 ps unit path. The address adds, the output order
release, the deficit update and the LLR-pool reservation, which failed in
the second run, are no longer among the failing endpoints. The IN top was
not run again. The three groups were restructured after this run (see
Engine, and ``gdr_sched_fetch`` under Fixes), and the fourth run below shows
the result. The second LA run's report kept the worst 1,000 endpoints,
and every one of them was negative, so the number of failing endpoints of
that run is not known. The worst path of each pair of units among them was:

.. list-table::
   :header-rows: 1

   * - start
     - end
     - slack (ps)
   * - ``u_axi_rd.addr_q`` (64-bit burst address)
     - ``u_axi_rd.addr_q``
     - -179
   * - ``u_core.u_regs.harq_base_q``
     - ``u_harq_axi.u_aw.mem_q`` (base plus word address)
     - -164
   * - ``u_axi_wr.cpl_addr_q`` (64-bit completion address)
     - ``u_axi_wr.cpl_addr_q``
     - -136
   * - ``u_core.u_sched.cur_job_q``
     - ``u_core.u_sched.u_dwrr.engine_q``
     - -129
   * - ``gdr_ldpc_sched.head_q`` (write select, both engines)
     - ``write_pos_q``, ``write_slot_q``, ``pending_q``
     - -124
   * - ``u_core.u_sched.u_dwrr.fe_q``
     - ``u_core.u_sched.u_dwrr.fe_q``
     - -104
   * - ``u_core.u_out_packer.u_order.release_last_q``
     - ``rel_cpl_q``, ``rel_entry_q``, ``harq_seen_q``
     - -101
   * - ``u_core.u_sched.u_dwrr.correction_q``
     - ``u_core.u_sched.u_dwrr.engine_q``
     - -88
   * - ``u_core.u_sched.g_fetch.u_fetch.fetch_req_o``
     - ``u_core.u_llr_pool.u_share.resv_q``
     - -74
   * - ``gdr_ldpc_lane_array.write_slot_q``
     - ``write_q``
     - -72

The three 64-bit address paths did not fail in the unit runs of
``gdr_axi_rd``, ``gdr_axi_wr`` and ``gdr_harq_axi`` (+180, +196 and +515
ps), where the HARQ base is an input port with no delay. In the top the base
comes from a register of ``gdr_regs``, and every add carried across all 64
bits, which ABC maps as a ripple chain. The output packer's release path was
also the worst path of its unit run, at +252 ps, and lost 353 ps in the top.
These four paths and the four scheduler paths were shortened after the
second LA run (see Fixes, ``gdr_sched_dwrr`` and ``gdr_pool_share``). The
engine's write select and lane-array paths match the engine run (see
Engine), where both were changed after this top run.

The fourth LA run was made on the RTL of the time, with the scheduler's
front-end deficit port (which only brings a register out) still to come. It took
2 hours 19 minutes of Yosys and timing on the shared machine, beside other
builds, with 7.3 GB at its peak. Of its worst 2,000 endpoints 130 are
negative, in five groups:

.. list-table::
   :header-rows: 1

   * - start
     - end
     - endpoints
     - worst slack (ps)
   * - ``gdr_ldpc_sched.write_pick_q`` (engine 0)
     - ``write_slot_q``, ``write_pos_q``, ``write_col_q``, ``pending_q``
     - 16
     - -229
   * - ``gdr_ldpc_sched.write_pick_q`` (engine 1)
     - ``write_slot_q``, ``write_pos_q``, ``write_col_q``
     - 11
     - -72
   * - ``u_sched.u_admit.pend_valid_q``
     - ``u_sched.u_dwrr.cap_room_q``, ``floor_room_q``, ``round_floor_room_q``
     - 70
     - -71
   * - ``u_sched.u_dwrr.fe_floor_q``
     - ``u_queue_mgr.errors_q``, one HARQ prefetch pick register
     - 23
     - -28
   * - ``gdr_ldpc_fetch.active_rows_q`` (engine 1)
     - ``next_after_q``, ``next_wrap_q``
     - 10
     - -30

The write select was registered after the third run, so that its select
starts from ``write_pick_q``, and it is at +695 ps or more in ``make
synth-engine``. In the top, ABC maps the cone from ``write_pick_q`` of engine
0 as a chain of about fifty gates (AND5, AND4 and OR4 in series), where the
engine run keeps it shallow, so the loss again depends on how ABC maps each
instance. The scheduler paths are at +228 ps in ``make synth-unit-gdr_sched``.
The fixes of the third run's groups did not hold in the top, and both
attempts at this top are listed in README known issue 8.

The second IN run kept the two engines and the scheduler as modules of their
own through ABC (the other units were added to the list after it). Its Yosys
run took 61 minutes at 5.4 GB and the whole target 88 minutes, with no
process above 6.4 GB, beside unit synthesis runs and unit tests. It misses
by 0.55 ps (printed as -1), and 692 of its worst 1,000 data endpoints are
below the 150 ps margin, in these groups:

.. list-table::
   :header-rows: 1

   * - start
     - end
     - endpoints in the worst 1,000
     - worst slack (ps)
   * - ``u_queue_mgr.db_from_q`` (doorbell source)
     - ``g_inline.u_ring.posted_q``
     - 512
     - -0.55
   * - ``u_rate_recovery.u_writeback.cursor_q``
     - read address of a ``u_harq_buf`` RAM
     - 186
     - 68
   * - ``u_out_packer.u_order.fetch_last_q``
     - ``stored_q``, the list RAM
     - 87
     - 107
   * - ``u_harq_mgr.u_proc`` table RAM read data
     - ``u_alloc.used_q``
     - 17
     - 115

The doorbell path is at +268 ps in ``make synth-unit-gdr_queue_mgr`` and the
output order at +290 ps in ``make synth-unit-gdr_out_packer``, so both lost
their margin in the flattened part of the top, as the engine had before. The
front-end path is below the margin in its own unit run as well (see
Results). No engine path is among the worst 1,000 endpoints, which end at
+235 ps, and the scheduler's admission to deficit-room path, -71 ps in the
fourth LA run, is at +221 ps.

The fifth LA run, with every unit of the core mapped on its own, meets
timing at +32 ps but not the 150 ps margin. It took 62 minutes of Yosys at
5.5 GB and 86 minutes in all, with no process above 6.6 GB, beside the CI
suite. Of its worst 1,000 data endpoints 322 are below the margin, all in
the front end and its paths out: the write-back cursor to the read address
of a HARQ buffer RAM (+32 ps, 192 endpoints, +73 ps in the unit run), the
HARQ buffer cursor to the HARQ manager's prefetch buffer (+120 ps) and the
position unit's segment FIFO to its row registers (+128 ps). No engine,
scheduler or queue manager path is among them.

In the first IN run every one of the worst 1,000 endpoints lies in the engine's
read select (``read_slot_q`` to ``pending_slot_q`` and ``pending_pos_q``,
-293 ps in engine 0), which the second LA run no longer shows, and the
engine's write select follows at -180 ps.

The first LA run was stopped once inside ``repair_design`` for lack of
memory and repeated alone on the same netlist. Its worst paths were in the
scheduler's fetch stage (``fetch_req_o`` to ``pages_q``, -951 ps, and to
``fetched_q``, ``considered_q`` and its own request, -646 to -546 ps), the
HARQ manager to its back end (-895 and -672 ps), the scheduler's release
into the LLR pool (-578 ps), the engine's read select (-501 ps) and the queue
manager's fetch pick (-495 ps). Every one of these is above -75 ps in the
second run, and the fixes are described under Fixes and Engine.

Engine
------

``make synth-engine`` maps one engine with ``syn/synth_engine.tcl`` and times
it with ``syn/sta_engine.tcl`` under the conditions above, buffering included.
It writes ``stat_<lanes>.txt``, ``endpoints_<lanes>.txt`` (the worst 1,000
endpoints) and ``paths_<lanes>.txt`` to ``build/synth_engine/``, prints its
twelve worst endpoints and fails on negative slack.

.. list-table::
   :header-rows: 1

   * - item (96 lanes)
     - before the fixes
     - read select and summary fixes
     - write select fix
     - column classes, fetch walk and shift reduction
   * - cells
     - 227,896
     - 238,656
     - 237,506
     - 246,925
   * - flip-flops
     - 32,563
     - 34,251
     - 34,608
     - 35,252
   * - register-file macros
     - 115
     - 115
     - 115
     - 115
   * - worst slack before buffering (ps)
     - 109
     - 313
     - 349
     - 474
   * - worst slack (ps)
     - -138
     - 124
     - 245
     - 504

.. list-table::
   :header-rows: 1

   * - path
     - before (ps)
     - after (ps)
     - change
   * - ``gdr_ldpc_sched`` read slot to ``pending_slot_q``, ``pending_pos_q``
       and ``pending_q``
     - -138, -115, -109
     - above 369 (not among the worst 1,000 endpoints)
     - Every edge keeps a blocked bit that follows the read and write-back
       issued in the cycle before, so the pick reads one bit per position.
       The scoreboard entry of a read column is written one cycle later
       from the issue registers (:doc:`engine`).
   * - ``gdr_ldpc_sched`` read slot to ``read_q``, ``rd_o`` and
       ``rd_shift_o``
     - 22, 8, 27
     - 285 (``read_q``), 284 (``reads_q``), the others above 369
     - The same change. The chosen position stays one-hot for the read mask,
       the column and the shift.
   * - ``gdr_ldpc_lane_array`` write-back slot through the layer summary
       select to ``write_q``
     - 72
     - above 369, and 266 from the running minimum through the bypass
     - The summary is selected into a register at W0, with a bypass from the
       running minimum for the first write-back of a layer.
   * - ``gdr_ldpc_sched`` head slot to ``write_slot_q``, ``pending_q`` and
       ``write_pos_q``
     - 124, 131, 147
     - 326 (``write_slot_q``), 322 (``write_pos_q``), ``pending_q`` above
       407 (not among the worst 1,000 endpoints)
     - Every slot keeps a registered write permission and head flag, taken
       from the next state, and every pending column keeps its slot one-hot,
       so the select reads one bit per slot. The slot and position come from
       an AND-OR over the one-hot pick (:doc:`engine`).

The third LA top run showed the write select down to -208 ps in engine 1 and
the fetch stage of engine 0 at -70 ps, while the same logic was at +245 ps or
more in the engine run, so the depth of these paths was left to ABC's mapping
of each instance. All three were restructured so that their depth is short by
construction. The worst path of each group was reported with OpenSTA on the
netlists of two ``make synth-engine`` runs, after the same buffering, before
and after the change (cells counted on the path, buffers included).

.. list-table::
   :header-rows: 1

   * - path
     - before (ps, cells)
     - after (ps, cells)
     - change
   * - ``gdr_ldpc_sched`` select classes to ``write_slot_q``, ``write_pos_q``,
       ``write_col_q`` and ``pending_q``
     - 326, 322, 383 and 459, from ``head_ok_q`` (38 cells)
     - 714, 714, 725 and 695, from ``write_pick_q`` (25 cells)
     - The eligible and oldest bit of every column are registered from the
       next state, formed for the three outcomes of the head layer, and the
       last pick is masked out. One lowest-bit search runs over the three
       classes side by side, and the slot of a pending column is kept as a
       number.
   * - ``gdr_ldpc_sched`` next state to the new ``eligible_q`` and
       ``oldest_q``
     - (``slot_ok_q`` and ``head_ok_q`` at 850 and 815)
     - 624 and 589, from ``clean_q``
     - The late resolve and its clean result only select among the three
       outcomes at the end of the path.
   * - ``gdr_ldpc_fetch`` position to ``edge_q``, ``degree_q`` and ``row_q``
     - 381, 420 and 555, from ``position_q`` (38 cells)
     - 846, 894 and 882, from ``active_rows_q`` (23 cells)
     - The next layer is prepared into registers from a mask of the later
       positions, with the row, degree and first edge read from the one-hot
       position by or-trees. A load only copies the prepared registers.
   * - ``gdr_ldpc_fetch`` walk to the new ``next_entry_q``,
       ``next_after_q`` and ``next_wrap_q``
     -
     - 521, 504 and 531, from ``active_rows_q`` (31 cells)
     - The worst path of the engine after the change.
   * - ``gdr_ldpc_fetch`` Zc to ``stage_edge_q`` of the shift reduction
     - 245 (``stage_edge_q[2]``, 36 cells), 798 (``stage_edge_q[1]``)
     - 933 and 1,134 (24 and 16 cells), 1,119 into ``multiple_q``
     - Each stage compares with the fifteen registered multiples of Zc at
       once instead of four subtractions in series.

The write select now starts at flip-flops that each drive one column, and
its depth is set by the structure, not by the mapping: one masking gate,
eight doubling levels of the prefix over 204 bits, the isolation and the OR
of the three classes, and the AND-OR of 68 one-hot inputs into 15 bits.
Before the change, every permission and head flag drove 68 columns, a
68-input OR chose the class for all 68 columns, and the slot was encoded
after the AND-OR. The fetch walk no longer has the compare with the current
position, the lowest-bit isolation, the layer-order table and the row tables
in series between two registers, and the shift reduction has one carry chain
per stage instead of four. The read select, whose logic did not change,
moved from 357 to 506 ps between the two runs, which shows the spread of the
mapping on unchanged logic. The flip-flops added are the two class vectors and
the last pick (68 bits each), the slot numbers of the pending columns, the
prepared layer, the position masks and the multiples of Zc.

With the change, ``make unit-ldpc_core`` gave the same cycle count for every
case of both builds and for every point of the cycle check as on the RTL
before (largest ratios 1.077 for BG1 at 39 layers and 1.081 for BG2 at 42
layers), and every run printed a closest dependent read of 4 cycles. The
fourth LA top run (Whole tops) was made after the change.

The write select started at the head slot, which was compared with the
pending slot of every column, and at the early-termination limit of every
slot, which was computed from the head and the clean count. Both now sit
behind registers, so the path starts at the permission and head flags, goes
through the three-class pick of the lowest column and ends in the AND-OR of
the pending slot and position. The first run of the change was at -25 ps,
because the lowest set bit was isolated as flags & (~flags + 1) and the carry
was mapped as a chain of 17 AND gates. The isolation now ORs the flags below
each column by a doubling prefix. In the lane array the Q buffer late hit,
the compare of the W0 address with the R4 write address, is made a cycle
early and registered. That path (``write_slot_q`` to ``write_q``) was at -72
ps in the second LA top run and above 402 ps in both engine runs, so the
engine run does not show a gain from it. The worst engine path is now the
shift reduction of ``gdr_ldpc_fetch`` (``job_q`` to ``stage_edge_q``), at 245
ps after 216 ps in the run before, with the same RTL, which is the spread of
ABC mapping.

The figures before the fixes come from ``make synth-engine`` on the earlier
RTL with the current scripts, and the others from one run each (16 to 20
minutes, 1.3 GB at its peak on the shared machine). The run before the write
select fix was repeated on that RTL and gave the same figures. The engine
makes the same selections in every cycle as before both changes, and
``make unit-ldpc_core`` gave the same cycle count for every case of the
384-lane build and for every point of ``make cycles``.

The 384-lane engine (``make synth-engine ENGINE_LANES=384``) was run once,
with no other build beside it except a 22-second Yosys elaboration of the IN
top (0.45 GB). It took 38 minutes (25 minutes of Yosys at 3.8 GB, then the
timing run), and no process of the run exceeded 3.9 GB.

.. list-table::
   :header-rows: 1

   * - item (384 lanes)
     - figure
   * - cells
     - 837,492 standard cells and 456 register-file macros (252
       fakeregfile_128x64, 204 fakeregfile_64x64)
   * - flip-flops
     - 118,493
   * - buffers added by ``repair_design``
     - 107,196
   * - worst setup slack
     - +456 ps, from the row register of the lane array's Q buffer
       (``u_qbuf_ram.g_macro.rd_row_q``) to ``write_q``
   * - next groups
     - fetch walk (``active_rows_q`` to ``next_after_q``) +470 ps, layer
       summary (``old_mag_q`` to ``summary_q``) +478 ps, read select
       (``rd_col_o`` to ``read_slot_q``) +524 ps
   * - write select
     - not among the worst 1,000 endpoints, which end at +537 ps

Results
-------

Figures are after the fixes below. Cells are counted after synthesis, before
buffering. The rows of ``gdr_rate_recovery``, ``gdr_axi_rd``, ``gdr_axi_wr``,
``gdr_llr_fetch``, ``gdr_harq_axi``, ``gdr_out_packer``, ``gdr_harq_la_synth``,
``gdr_harq_sram``, ``gdr_harq_mgr``, the INLINE=1 row of ``gdr_queue_mgr`` and ``gdr_sched`` come from their own
``make synth-unit-<top>`` runs, and the INLINE=0 rows from
``make synth-unit-<top>_la``, on the current RTL. Both ``gdr_sched`` rows
have the held-round deficit rules, whose per-queue limit sums and room
registers make the unit about 50% larger than before. Both ``gdr_sched``
rows were taken after ``gdr_sched_dwrr`` was split into its per-queue and
choice modules (see Layout, Sizes), after the charged deficit limits
were formed from the credits and the charge sums were moved into
``gdr_sched_dwrr`` (:doc:`scheduling`, Deficit round robin), and after
admission was withheld for a cycle when a slot limit or an enable changes
(:doc:`scheduling`, Admission). The look-aside worst path is the new compare
of the enables with their values of the cycle before. Synthesis
flattens the unit, so the split changes only the names of the registers. The
rows of ``gdr_harq_mgr`` and ``gdr_harq_la_synth`` were taken after the
allocator's quota compare moved into the decision cycle (:doc:`harq`,
Quotas), and the worst path of ``gdr_harq_mgr`` now starts at the registered
queue of that compare. The rows of ``gdr_queue_mgr`` were taken after a
completion ring of 2^16 entries was held at 65,535 (:doc:`queues`, Fetch
rule), and the row of ``gdr_job_parser`` after the parser was split into two
parts (Layout, Sizes). The other rows come from earlier runs and were not
repeated, and ``make synth`` as a whole was not
run again. Both ``gdr_llr_pool`` rows come from ``make
synth-unit-gdr_llr_pool`` and ``make synth-unit-gdr_llr_pool_la`` after the
pool began to pack beats of fewer than 32 LLRs (:doc:`llr_pool`, Storage),
with 800 and 796 macros.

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
     - 173,113
     - 319
     - ``u_admit.pend_valid_q``
     - ``u_dwrr.g_queue[3].u_queue.round_add_q``
   * - ``gdr_sched``
     - INLINE=0
     - 194,680
     - 207
     - ``u_admit.enable_seen_q``
     - ``pool_free_gen_o``
   * - ``gdr_llr_pool``
     - INLINE=1
     - 202,739
     - 467
     - ``b1_jid_q``
     - ``u_chain_copy_ram``
   * - ``gdr_llr_pool``
     - INLINE=0
     - 199,527
     - 405
     - ``b1_jid_q``
     - ``u_chain_copy_ram``
   * - ``gdr_stream_ingress``
     -
     - 1,525
     - 965
     - ``keep_q``
     - ``pool_wr_count_o``
   * - ``gdr_rate_recovery``
     - LANES=96
     - 184,191
     - 209
     - ``u_position.work_q``
     - ``u_position.row_q``
   * - ``gdr_harq_mgr``
     - PAGE_COUNT=1024, PREFETCH_PAGES=24
     - 74,879
     - 260
     - ``u_alloc.check_queue_q``
     - ``u_alloc.used_q``
   * - ``gdr_harq_la_synth``
     - PAGE_COUNT=8192, PREFETCH_PAGES=24
     - 93,750
     - 252
     - process-table macro
     - ``u_harq_mgr.u_alloc.used_q``
   * - ``gdr_harq_sram``
     - PAGE_COUNT=128
     - 40,313
     - 1,210
     - ``rd_addr_q``
     - ``rd_addr_q``
   * - ``gdr_out_packer``
     - LANES=96
     - 88,438
     - 290
     - ``u_order.u_list_ram`` read row
     - ``u_order.stored_q``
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
     - 41,198
     - 561
     - ``u_front.ctx_q``
     - ``u_front.ctx_q``
   * - ``gdr_queue_mgr``
     - INLINE=1
     - 70,384
     - 304
     - ``db_from_q``
     - ``g_inline.u_ring.posted_q``
   * - ``gdr_queue_mgr``
     - INLINE=0
     - 44,074
     - 317
     - ``allow_q``
     - ``desc_ci_q``
   * - ``gdr_regs``
     - LANES=96
     - 25,793
     - 1,093
     - ``queue_q``
     - ``desc_base_q``
   * - ``gdr_axi_rd``
     -
     - 9,299
     - 765
     - ``addr_q`` (page)
     - ``addr_q`` (page)
   * - ``gdr_axi_wr``
     -
     - 12,078
     - 766
     - ``cpl_addr_q`` (page)
     - ``cpl_addr_q`` (page)
   * - ``gdr_llr_fetch``
     -
     - 2,757
     - 1,364
     - ``u_tail.count_q``
     - ``u_tail.wr_ptr_q``
   * - ``gdr_harq_axi``
     -
     - 10,691
     - 625
     - ``a_offset_q``
     - ``u_w.mem_q``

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

   * - ``gdr_rr_setup``
     - first transmitted index through the end index, its wrap at the span and
       the filler offset to the end position of the transmission
     - 111
     - The end index and its wrap are registered before the filler offset is
       added. The reach now takes three stages, still well before the residue
       division ends.
   * - ``gdr_rr_position``
     - the next columns of the row being placed, three column steps in series
       with column compares in each, back to the row registers
     - 142
     - Every look-ahead column carries flags that say whether the filler
       column or the last column of the buffer is 0, 1 or 2 columns ahead.
       A step selects on the flags and shifts them, so no compare is left
       between the three steps. The path then measured 148 ps.
   * - ``gdr_rr_position``
     - cursor lane through the end of its word, the room of the next word and
       the segment arithmetic back to the room of the row
     - 148
     - Each row keeps the lanes from the end of its cursor's word to the
       column limit. It is set when the cursor enters a column and reduced by
       64 lanes when the cursor moves to the next word, so no subtraction from
       the cursor starts the loop.
   * - ``gdr_rr_harq_buf``
     - stored soft-bit geometry (Zc) through the block end, the block length
       and the gearbox fill compare to the gearbox output
     - 81
     - The length of the next block is registered when the converter cursor
       moves, so the pop decision starts from a register.
   * - ``gdr_rr_writeback``
     - write-back cursor through the block length, the positions left in the
       run, the gearbox room compare and the read valid to the read address
       of every ``gdr_rr_harq_buf`` RAM
     - 73
     - The block length at the cursor and the positions left in the run are
       registers that move with the cursor. The gearbox room is formed from
       the gearbox state and compared with the block and padding lengths in
       parallel, and the cursor's position against Ncb selects the result.
       The read address of a slot's RAMs is selected by the write-back's
       streaming state, a register, instead of the read valids. Phase B never
       reads the slot that the write-back streams, which an assertion checks.
   * - ``gdr_rr_harq_buf``
     - converter cursor through its Ncb compare and the gearbox pop to the
       converter write data, and through the fill after the pop to
       ``pf_data_ready_o`` and the HARQ manager's prefetch buffer
     - 165 (unit), 37 (one unit run during the changes), 120 (LA top)
     - Whether the converter cursor lies before Ncb is registered as the
       cursor moves. The fill after a block pop and after a drain pop are
       formed from registers, and the flag selects one for the data ready.
   * - ``gdr_rr_position``
     - segment queue head through three chained count subtractions and
       compares to the row registers, and the row being placed through the
       piece select to the room of the next column
     - 148 (unit), 128 (LA top)
     - The segment offsets at which the pieces end are summed from the row's
       registers, and the segment count is compared with each in parallel.
       The room left in the next column is subtracted for both piece counts
       ahead of the select.
   * - ``gdr_harq_axi``
     - read byte address through the burst length and the 64-bit address
       add back to itself, and the request from the prefetch order into the
       same add
     - -474
     - A read request is registered before its byte address is formed, and
       the next request is loaded with the last burst of the one before. The
       address is kept as a 4 KiB page and an offset. A burst adds only to
       the offset and takes the page's successor, which is registered ahead,
       on a carry. A write beat keeps only its offset for the burst split,
       and the full address is added from registers as the burst enters the
       address queue.
   * - ``gdr_queue_fetch``
     - round-robin pick of the descriptor fetch through the queue's count to
       the consumer index and the outstanding count of ``gdr_queue_mgr``
     - -250
     - The pick is a one-hot grant, the lowest candidate above the last pick
       or else the lowest candidate, and the last pick is kept as a mask of
       the queues above it. The count of every queue is formed beside the
       grant and selected by it.
   * - ``gdr_sched_fetch``
     - the pool's ready through the prefetch pick to the page counts, the
       fetched flags, the considered counts and the request register
     - -951 (LA top), -422 (look-aside unit)
     - A request is issued only into an empty output register, so the ready
       of the request in flight no longer reaches the pick. The pick is a
       one-hot grant kept with a mask of the queues above the last pick, the
       pages of each cached job are stored with it, and the page count of
       every queue is formed with and without the issue. Skips and accepted
       requests reach the considered counts one cycle later. At most one
       request leaves in every two cycles.
   * - ``gdr_llr_pool``
     - release from the scheduler through the beat's chain state, the page
       decision and the reservation arithmetic to ``u_share.resv_q``
     - -578 (LA top), 201 (look-aside unit, from ``b1_jid_q``)
     - The page decision is formed from registers for a new and for a
       continued chain, and the chain state after the release only selects
       one. The reservation is reduced by one amount per beat, the page taken
       or, at the last beat, the reservation less the chain's earlier pages,
       which is also formed from registers.
   * - ``gdr_sched``
     - retire pick through the fetched flag of the chosen head to
       ``release_valid``
     - 112 (look-aside unit)
     - The retire pick is a one-hot grant like the prefetch pick, and the
       fetched flag of every queue's head is read before the pick.
   * - ``gdr_sched_dwrr``
     - weight times quantum into the round credit
     - 80 (look-aside unit)
     - The product is formed from the two halves of the weight, registered,
       and added in the next cycle, so a new weight or quantum takes effect
       one cycle later.
   * - ``gdr_axi_rd``, ``gdr_axi_wr``
     - burst address (``addr_q``, ``cpl_addr_q``) through the 4 KiB room, the
       burst length and the 64-bit add back to itself
     - -179, -136 (LA top); 180, 196 (units)
     - A burst never crosses 4 KiB, so only the 7-bit beat offset is added.
       The page number is incremented from its register beside that add and
       taken on its carry. The next-beat address of the output gather copies
       the page number, because an open burst never holds the last beat of a
       page. The worst path of both units is now the page increment, which
       ABC maps as a ripple chain (765 and 766 ps).
   * - ``gdr_harq_axi``
     - ``gdr_regs.harq_base_q`` through the 64-bit base add to the write
       address queue (``u_aw.mem_q``)
     - -164 (LA top)
     - The base is registered in the back end with the successor of its bits
       above the HARQ region (bit 25 up). A word address adds only to the low
       25 bits of the base, and the carry selects the high part. A new base
       applies one cycle after it is written.
   * - ``gdr_out_order``
     - ``release_last_q`` through the round-robin pick, the 16-way head
       select and the harq flags of the picked slot to ``rel_cpl_q``,
       ``rel_entry_q`` and ``harq_seen_q``
     - -101 (LA top); 252 (``gdr_out_packer`` unit)
     - The pick for the next cycle is made from the next ready set and kept
       as a one-hot grant, with a mask of the queues above the last release.
       The head, the harq flags of each queue's head and the flush flag are
       selected by an and-or of the grant, and the harq seen flag is cleared
       per queue from its head. The released order is unchanged, which the
       assertion ``grant_is_rotation`` compares with the earlier pick in
       simulation. The release endpoints are no longer among the worst 1,000
       of the unit run, which end at 967 ps.
   * - ``gdr_sched_dwrr``
     - round decision, charge and correction through the 33-bit deficit sum,
       its saturation and the idle clamp to ``engine_q`` and ``fe_q``
     - -129, -104 and -88 (LA top), 69 (inline unit)
     - The round is registered and applied in the next cycle, in which no
       queue is chosen. The charge and the correction of a queue are folded
       into one registered addend, and the round credit is registered with
       the same correction. Every deficit sum adds its lower 16 bits and
       selects between two upper sums on their carry, with the select
       written as gates. The round-robin choice is a one-hot grant with a
       mask of the queues above the last one served.
   * - ``gdr_sched_admit``
     - bank states through the front-end backlog sum to ``backlog_q``
     - 83 (look-aside unit)
     - The masked estimates are summed as one expression instead of a chain
       of adds, each behind its own select.
   * - ``gdr_pool_share``
     - prefetch request through the share check and the forward to
       ``u_share.resv_q``
     - -74 (LA top)
     - The share check is made for every queue in parallel and the request's
       queue selects the result. The reservation of each queue is formed
       with and without the forwarded request, and the forward only selects.
   * - ``gdr_sched_fetch``
     - page count through the share check and the prefetch pick to the
       request register, the fetched flags and the page counts
     - -18 (LA top, 70 endpoints), 263 to 267 (look-aside unit)
     - The share check of every queue is registered from the page count
       after the releases of the cycle and from the cached job that will be
       held, so the pick starts at one fit bit per queue. A count taken by
       the issue of the cycle is left out, because that queue's cache is
       empty in the next cycle. A queue whose ``pool_share`` was written in
       the cycle is held back for that cycle, which a comparison with the
       registered share detects.

The scheduler's figures before the fix were taken without the buffering
step, the others with it.

ABC maps for the 1,876 ps target and stops shortening a path once it meets
it, so a margin between 100 and 200 ps moves from one run to the next. The
converter path above was at more than 172 ps in one run of
``make synth-unit-gdr_rate_recovery`` and at 81 ps in the next, with only
the other rate-recovery changes in between. A path is counted as fixed only
where its logic was shortened.

The ``gdr_rate_recovery`` row above comes from a run after the write-back,
converter and position changes under Fixes. On the RTL before them the same
target gave 183,373 cells and 73 ps, with 193 endpoints below the 150 ps
margin. From the write-back cursor these were 168 read address pins and 18
read enables of the HARQ buffer RAMs and six bits of the cursor itself, and
one more was a row register of the position unit, reached from its segment
queue at 148 ps. After the changes no endpoint is below the margin. The worst
1,000 endpoints end at 347 ps, and no path from either cursor or the segment
queue and no RAM address pin is among them. The worst path is the position
unit's row being placed, through the look-ahead column limits and the piece
compares, to the row registers. In runs between the changes that loop was at
158 ps before the room subtraction was moved ahead of the piece select, and
the converter cursor reached the converter's write data at 37 ps before the
converter's Ncb flag was registered. The target took 8 to 11 minutes, with no
process above 1.4 GB. After the changes ``make unit-rate_recovery`` gave the
same checks (305,305, 149,069 and 20,535) and cycle counts as before, and the
top-level tests ``harq_rv0rv2``, ``retx_qm_e``, ``limited_buffer``,
``rv_all``, ``fe_flood`` and ``random_s1`` gave the same cycle counts in both
builds.

The look-aside scheduler was first synthesized before the fetch stage
change, with ``make synth-unit-gdr_sched SYNTH_PARAMS_gdr_sched=INLINE=0``,
which ``make synth-unit-gdr_sched_la`` now runs. The worst slack was
-422 ps, from the cached job (``cache_q``) to ``pages_q``, with -274 ps to
``considered_q``, -164 ps to ``fetch_req_o``, -155 ps to ``fetched_q`` and
-112 ps to ``fetch_req_valid_o``. The deficit update was at -124 ps
(``cur_job_q`` to ``u_dwrr.engine_q``) in the same run.

The mapped adders ripple, so the 33-bit deficit sum alone took about
1,300 ps as a chain of majority gates. A first carry-select attempt gave
-46 ps at INLINE=1, because the mapper rebuilt the selected upper halves as
one carry chain. Written with the select as gates, the two upper sums stay
separate. Before the deficit change of Fixes, with the same scripts, both
builds had a worst slack of 97 ps, inline from ``u_dwrr.correction_q`` to
``u_dwrr.engine_q`` and look-aside from ``u_dwrr.engine_q`` to itself, with
``u_admit.backlog_q`` at 99 ps and ``u_dwrr.fe_q`` at 113 ps. After it the
worst paths are these (the 1,000 reported endpoints end at 406 ps inline and
422 ps look-aside):

.. list-table::
   :header-rows: 1

   * - start
     - end
     - INLINE=1 (ps)
     - INLINE=0 (ps)
   * - ``g_fetch.u_fetch.pages_q``
     - ``g_fetch.u_fetch.fetch_req_o``, ``fetched_q``, ``pages_q``
     -
     - 237 to 267
   * - ``u_dwrr.fe_charge_neg_q``
     - ``u_dwrr.fe_q``
     - 331
     - 421
   * - ``u_admit.pend_valid_q``
     - ``u_dwrr.round_add_q``
     - 362
     - 376
   * - ``u_dwrr.engine_q``
     - ``u_dwrr.engine_q``
     - 360
     - 366
   * - ``u_dwrr.fe_q``
     - ``u_dwrr.fe_q``
     - 388
     - 376
   * - ``u_dwrr.engine_q``
     - the dispatch registers (``llr_done_q``, ``base_q``, ``head_q`` and the
       bank registers of ``u_admit``)
     - 331 to 406
     - 351 to 412

The fetch-stage paths are unchanged logic that the deficit paths hid. The
admission backlog sum is no longer among the reported endpoints.

The look-aside fetch stage failed in the third LA top run at -18 ps (70
endpoints from ``pages_q`` to ``fetch_req_o``), the same logic as its path at
263 to 267 ps in ``make synth-unit-gdr_sched_la`` on that RTL. After the
share-check change (see the ``gdr_sched_fetch`` row of Fixes) the same target
gave a worst slack of 323 ps, from ``u_admit.pend_valid_q`` to
``u_dwrr.round_add_q``, and 136,839 cells. No fetch-stage path is among its
1,000 worst endpoints except ``fetched_q`` from the retire choice
(``retire_q``) at 393 ps. Reported for each endpoint group on that netlist,
the worst paths into ``fetch_req_o``, ``fetch_req_valid_o`` and ``pages_q``
are at 473, 547 and 516 ps and start at the registered share, and the new
``fits_q`` is at 524 ps from the read port of the job RAM.

After the engine and share-check changes, ``make unit-sched`` gave 113,326
checks inline and 152,715 look-aside, the same counts as the RTL before. On
LA the top tests ``vectors``, ``retx_qm_e``, ``multi_cb``, ``weights`` and
``fe_flood`` passed with the same cycle counts as the RTL before (``fe_flood``
90,809 cycles), and on IN ``vectors``, ``retx_qm_e`` and ``multi_cb`` passed,
without a run of the RTL before to compare.

Before the pool change the look-aside pool
(``make synth-unit-gdr_llr_pool SYNTH_PARAMS_gdr_llr_pool=INLINE=0``) had a
worst slack of 201 ps, from ``b1_jid_q`` through the same beat decision to
``u_share.resv_q``. In the unit the release arrives on an input with no delay,
and no path from ``free_valid_i`` was among the 1,000 worst endpoints, which
end at 370 ps. After the change (``make synth-unit-gdr_llr_pool_la``) the
worst path into every ``u_share.resv_q`` bit starts at ``fetch_req_i`` at
397 ps or more, and neither ``b1_jid_q`` nor ``free_valid_i`` starts one of
the 1,000 worst endpoints, which end at 457 ps. After the share change of
``gdr_pool_share`` the paths from ``fetch_req_i`` are at 582 ps or more, and
the worst path into ``u_share.resv_q`` starts at ``b1_jid_q`` at 451 ps.

After the deficit and share changes ``unit-sched`` passed with 112,597
checks inline and 152,017 look-aside, and ``unit-llr_pool`` with 1,448,765
and 24,490 checks. On IN the top tests ``weights`` (13,692 cycles, as
before), ``in_share``, ``pool_full16``, ``fe_flood`` (91,219 cycles, 91,217 before),
``flush_busy`` and ``spec_flush_doorbell`` passed, and on LA ``weights``
(12,215 cycles, as before), ``fe_flood`` (88,192 cycles, 88,190 before), ``flush_busy`` and
``spec_flush_doorbell``. ``top-in-fair`` still
fails, with a weight-1 p99 latency of 6,750 to 10,111 cycles in 396,054
cycles (6,750 to 10,110 in 396,107 before), and ``top-la-fair`` with 6,917
to 10,667 cycles in 395,594 cycles (6,920 to 10,667 in 395,537 before).
Every weight-1 queue got 1.000 of its demand in both. Of the mutant rows on
the changed files, rows 35 (``gdr_pool_share``) and 41 (``gdr_sched_admit``)
were run again and killed. Rows 39 and 40 were not run.

After these changes ``unit-sched`` passed with 111,935 checks inline and
151,107 look-aside (151,140 before the prefetch change), and ``unit-llr_pool`` with 1,448,765 and 24,490 checks, as before.
``unit-sched-early_stop`` still fails, with the weight-4 queue at 0.239 of
the engine inline as before and at 0.255 look-aside (0.243 before), against
0.274. The top tests ``weights``, ``random_s1``, ``fe_flood`` and
``registers`` passed on both builds, and ``in_share`` and ``pool_full16`` on
IN. ``random_s1`` took 40,009 cycles on LA and 21,527 on IN, ``weights``
12,215 and 13,692, and ``fe_flood`` 88,190 and 91,217, each as before.
``top-la-fair`` and ``top-in-fair`` still fail and printed the same figures
as before the changes: weight-1 p99 latency 6,920 to 10,667 cycles on LA and
6,750 to 10,110 on IN, in 395,537 and 396,107 cycles.

After every change the unit's own test was run again and passed with the
same number of checks as before: ``unit-sched`` (53,648 and 72,490 checks)
and ``unit-rate_recovery`` (301,824, 149,069 and 20,535 checks). After the
LLR pool change ``unit-llr_pool`` passed with 1,572,898 checks inline and
24,490 look-aside, including a new case of two overlapping queue flushes
that the earlier walk failed (four pages were never returned). The
rate-recovery changes above added two assertions (``rest_tracks_cursor``
and ``block_len_tracks``) that compare each stored value with the value it
replaces, and ``unit-rate_recovery`` ran with them. The phase A
rates that the rate-recovery test measures are unchanged, except BG2 Zc 2 at
Qm 2 (jobs of five beats), which rose from 0.33 to 1.00 beats per cycle.

After the HARQ back-end change ``unit-harq_backend`` passed with 833,280
checks on the card-memory build, and the LA top tests ``harq_rv0rv2``,
``harq_written_pages``, ``axi_err_harq`` and ``random_s1`` passed. The read
rate at 400 cycles of latency was 0.918 words per cycle against the test's
floor of 0.9 (0.912 before). This rate is set by the 16 outstanding bursts
and moves by about 0.02 with the testbench seed. With twelve other seeds
the floor was missed on five seeds before the change and on four after it.
After the write skid register and the read page successor described under
HARQ manager and back end, ``unit-harq_backend`` passed with 834,829 checks
on the card-memory build and a read rate of 0.911 words per cycle, and
``unit-harq_mgr`` passed at 64, 1,024 and 8,192 pages. The LA top tests were
not run again after these changes. On the current RTL the test's mixed reads
give 0.904 words per cycle at its fixed seed, and its whole-page reads 1.000
at a base on a 1 KiB boundary (:doc:`harq`, Unit tests).

The descriptor fetch path belongs to the host-memory build (``INLINE=0``),
which ``make synth-unit-gdr_queue_mgr_la`` synthesizes. Before the change it
gave -250 ps on the same path as in the whole LA top (-495 ps there). After it
the unit had 43,638 cells and a worst slack of 141 ps, on the 32-bit error
counters of ``gdr_queue_mgr`` (99 ps in the run before the change), and the
fetch path ends at 288 ps or more. A later run of
``make synth-unit-gdr_queue_mgr_la`` on the same RTL gave the same figures,
with the fetch path at 288 ps (``flushing_q`` to ``outstanding_q``) and 304 ps
(``desc_ci_q``), so the queue manager path of the LA top is gone in the
unit. ``unit-queue_mgr`` passed with 1,461,897
checks (``INLINE=0``) and 4,128,052 checks (``INLINE=1``), and the top tests
``registers`` and ``random_s1`` passed on both builds. ``random_s1`` on LA
took 40,841 cycles, as it did with the old pick.

The statistics counters of ``gdr_queue_mgr`` were then the worst paths of
both builds, and ``u_queue_mgr.errors_q`` was an endpoint of the -28 ps group
of the fourth LA top run. A counter is enabled from ``c1_advance``, which
follows ``g_host.req_pend_q`` and the ready inputs of the completion write,
and the error counter also from the write response. ABC folds such an enable
into the carry chain of the increment, so it passed through all 32 bits, about
1.2 ns of OR3 gates and buffers. A first change, which formed the increment of
the error counter from the register and left the events only the choice, gave
132 ps on the same path for that reason. The completed, error and HARQ-not-stored
counters are therefore split in halves. A flag register per counter is set
while the low half is all ones (bits 15:1 for the error counter, which can
count by two in one cycle) and is the carry into the upper half, so no chain
behind an enable is longer than 16 bits. The cycle counter adds a 20-bit value
and keeps its single add. The counters hold the same values in every cycle as
before, and an assertion per counter compares the flag with the low half.

.. list-table::
   :header-rows: 1

   * - endpoint
     - INLINE=0 before (ps)
     - INLINE=0 after (ps)
     - INLINE=1 before (ps)
     - INLINE=1 after (ps)
   * - ``errors_q``
     - 141
     - 583
     - 308
     - above 589
   * - ``completed_q``
     - 225
     - above 662
     - 277
     - above 589
   * - ``not_stored_q``
     - 184
     - 427
     - 268
     - above 589
   * - ``cycles_q``
     - 382
     - 377
     - 478
     - 455
   * - worst path of the unit
     - 141 (``errors_q``)
     - 204 (``flushing_q`` to ``desc_ci_q``)
     - 268 (``not_stored_q``)
     - 304 (``db_from_q`` to ``g_inline.u_ring.posted_q``)

The figures come from ``make synth-unit-gdr_queue_mgr_la`` and ``make
synth-unit-gdr_queue_mgr``, run on the RTL before and after the change. An
endpoint given as above a figure is not among the worst 1,000 endpoints of
its run. The RTL before gave 43,638 and 70,082 cells, as in the earlier runs,
and the RTL after gives 43,985 and 70,384 cells. The worst path of the
look-aside build is now the descriptor fetch path, whose logic did not change
and which was at 304 ps before. In the run of the first change the fetch
stage's address add (``u_fetch.g_bus.sel_queue_q`` to ``low_sum_q``) was the
worst path at 108 ps, against 393 ps before and 366 ps after, so that path
depends on how ABC maps the rest of the unit and stays close to the margin.
``unit-queue_mgr`` passed with 1,461,897 checks (``INLINE=0``) and 6,109,543
checks (``INLINE=1``). It does not bring a counter's low half to all ones, so
the carry into the upper half is not reached in simulation. The LA top was
not run again.

HARQ manager and back end
-------------------------

A path that crosses from the HARQ manager into the card-memory back end does
not show in a synthesis of either unit. ``syn/gdr_harq_la_synth.sv`` is a
wrapper for synthesis only, which connects ``gdr_harq_mgr`` and
``gdr_harq_axi`` as ``gdr_top_la`` does, at the LA configuration
(``PAGE_COUNT=8192``, a prefetch buffer of 24 pages).
``make synth-unit-gdr_harq_la_synth`` synthesizes and times it like any
unit. ``syn/sta_harq_cross.tcl``, run by ``openroad -exit`` after that
target, reads its netlist, buffers it in the same way and reports the worst
paths from the flip-flops and macros of one unit to those of the other.

.. list-table::
   :header-rows: 1

   * - RTL
     - cells
     - worst slack (ps)
     - manager to back end (ps)
     - back end to manager (ps)
   * - before the change below
     - 91,038
     - 61
     - not measured
     - at most 160, ``u_harq_axi.a_offset_q`` to ``u_inflight.outstanding_q``
       (from the endpoint list)
   * - after it
     - 95,448
     - 148
     - 944, ``u_prefetch.u_track.rd_ptr_q`` to ``u_harq_axi.u_rinfo.count_q``
     - 1,084, ``u_harq_axi.open_q`` to ``u_inflight.outstanding_q``

The read request was already registered at both ends (``u_prefetch.req_q``
and ``u_harq_axi.req_q``), and the back end's read ready comes from
``req_valid_q``. The write ready of the back end was formed from the burst
split of the beat it held, through the 4 KiB room of its offset, the page end
and the burst-length compare, and entered the manager's write-back accept and
the job progress counters. The back end now parks a beat that arrives while
the split holds the one before in a skid register, and its write ready is
that register's empty flag. A beat still passes in every cycle in which the
split takes one. The one path between the units that still passes logic on
both sides is the read data ready, from the head of the manager's read
tracking queue through the back end's ``rready`` into its burst counters,
which is the worst path from the manager to the back end above.

The worst path of the run is the merge of a detached chain into a parked slot
of the same process, from ``u_proc.op_proc_q`` through a process compare over
the 17 slots and the count add to ``u_chain.slot_count_q``, 2 ps short of the
150 ps placement margin. It was at 137 ps in the run before the change and at
193 ps in the 1,024-page unit run, and it was not worked on. Every other
endpoint is at 231 ps or more.

The back end's read page successor was stepped every cycle by a 52-bit
increment, which ABC mapped as a ripple chain and which moved between -15 and
166 ps from run to run. The successor is now formed only when a request is
loaded. A request of at most 64 words crosses at most one 4 KiB boundary, so
the successor is taken at most once per request, which the assertion
``rd_page_next_settled`` checks.

The freeing walk and the prefetch shares described under HARQ storage added
logic to the manager, and intermediate runs of the wrapper showed where it
was too deep. The link written when a detached chain is merged into a parked
one is now registered (26 ps before, from ``op_proc_q`` to the next-page
table write data), the sum of the busy queues' weights is formed in three
register stages (-749 ps in one), the share check in two (-175 ps in one),
and the pages leaving a queue are subtracted one cycle late (131 ps).

HARQ base
---------

In the look-aside top the HARQ base reaches ``gdr_harq_axi`` from a register
of ``gdr_regs``, while its unit run drives it from an input port with no
delay. ``syn/gdr_harq_axi_base_synth.sv`` is a wrapper for synthesis only,
which places a bank of four base registers and a four-way read mux ahead of
``harq_base_i``. ``make synth-unit-gdr_harq_axi_base_synth`` synthesizes and
times it like any unit and prints its ten worst endpoints.

.. list-table::
   :header-rows: 1

   * - RTL
     - cells
     - worst slack (ps)
     - worst path
     - base register to ``u_aw.mem_q`` (ps)
   * - before the base copy
     - 11,803
     - 250
     - ``select_q`` to ``u_harq_axi.rd_page_next_q``
     - 360
   * - after it
     - 12,015
     - 806
     - ``select_q`` to ``u_harq_axi.base_high_step_q``
     - no path, 826 from ``u_harq_axi.a_addr_q``

The run before the change was made on a copy of the earlier RTL with the same
wrapper. Both read page registers and the write address queue were reached
from the base through the mux and the 64-bit add. After the change the base
ends at the copies in the back end, and the worst of them is the increment of
the high part.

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

Layout
======

The units are laid out one at a time by the OpenROAD flow (``$FLOW_HOME``) on
ASAP7. ``make pnr`` runs every unit in the order of the table below and
``make pnr-<unit>`` runs one (``make pnr-harq_sram``). One configuration,
``syn/pnr/config.mk``, takes the unit name in ``GDR_UNIT`` and selects the top
module, its parameters and the few settings that differ. A run of a module in
its other build has a unit name of its own, and ``GDR_TOP_<unit>`` names the
module (``queue_fetch_la`` and ``pool_share_la`` are ``gdr_queue_fetch`` and
``gdr_pool_share`` at INLINE=0). One SDC, ``syn/pnr/constraint.sdc``, serves
every unit. The flow writes into ``build/pnr/<unit>/`` (``flow.log``,
``logs/``, ``reports/``, ``results/``). ``make pnr-synth-<unit>`` runs the
flow's synthesis alone in ``build/pnr/<unit>-synth/`` and prints the cell
count.

After a unit, ``syn/pnr/report.py`` prints one line of figures from the flow's
reports, with the port latency that the run used. The line says ``missed``
when either corner has negative setup or hold slack or the router left a DRC
or antenna violation, and the target fails. A missing report, a report line
that cannot be parsed or a unit that did not finish fails the script as well.

Flow settings
-------------

* Yosys reads the RTL through ``read_slang`` (``SYNTH_HDL_FRONTEND = slang``)
  with ``SYNTH_ARGS = -noabc`` and ``GDR_ASAP7_MACROS`` defined. The RAM
  wrappers place fakeram and fakeregfile macros, listed in
  ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``.
* Setup and hold are timed at the slow corner (WC, SS libraries) and the fast
  corner (BC, FF libraries). The macros have one Liberty file, used at both.
* The clock ``clk_i`` has a period of 1,876 ps. Every input and output has a
  maximum external delay of 375 ps (a fifth of the cycle) and a minimum of
  94 ps (a twentieth), reset included.
* Port delays are given against a virtual clock whose source latency is
  ``GDR_IO_LATENCY``. In the chip the flops at both ends of a port path are on
  one balanced tree, so the ports should see the unit's own insertion delay.
  ``make pnr-latency-<unit>`` builds the unit's tree without timing repair
  and prints the smallest and largest insertion delay at its clock pins,
  for rising and then for falling edges. ``syn/pnr/config.mk`` sets
  ``GDR_IO_LATENCY_<unit>`` to the middle of that range, so a port path
  gains or loses about half the skew at most. A unit with macros takes the
  low end instead. Its range is up to 230 ps wide, the tree is about a third
  faster at BC, and the virtual clock keeps its latency at both corners, so
  at the middle of the range (381 ps) the outputs of ``gdr_pool_store``,
  launched by flops about 170 ps down the BC tree, missed hold at BC by
  39 ps. The flow writes the figure into the synthesis SDC (``1_synth.sdc``), so a unit
  whose figure changes must be laid out again from an empty folder.
  ``gdr_harq_sram`` (800 ps) and ``gdr_harq_mgr`` (420 ps) take the delay of
  the flops behind their ports from an earlier layout. The first layout of
  ``gdr_harq_sram`` showed 811 to 843 ps at the flops and up to 1,226 ps at
  the macros, and its ports reach flops only. The HARQ manager's second
  layout, run at 0 ps, had 422 ps at the flops behind its inputs and needed
  about 330 ps of hold buffers on every input path, which then lay on the
  longest setup path.
* A unit without a figure is laid out at 0 ps, that is, against an ideal
  clock at its ports. Every unit laid out before the figures were measured
  is in this state (Layout results). There, each input path gains the
  capturing flop's insertion delay as setup slack and loses it as hold slack,
  and each output path loses the launching flop's delay as setup slack and
  gains it as hold slack. Such a unit's setup and hold margins are therefore
  safe only where they exceed the tree delay. The tree of ``gdr_regs``, laid
  out at 0 ps, has 273 to 316 ps.
* The core is 40% utilized, except where ports or macros set the die. The
  register file (6,818 ports) is at 30%. The HARQ manager (24 macros), the
  queue ring store (56), the front end's HARQ buffer (24) and the LLR pool's
  beat store (24) are at 20%,
  because at 40% the macros with their halos left the macro placer no legal
  solution (MPL-0040 and MPL-0065). The queue fetch buffer (7 macros beside
  1,939 cells), the output slot store (6 macros beside 413 cells), the pool
  packer (12 macros beside 6,398 cells, which stopped in macro placement at
  40%) and the LLR pool's share check (3,727 ports) are at 15%. The queue fetch and the
  share check are at 15% in their look-aside runs as well, because at 40%
  the look-aside queue fetch (7 macros beside 6,503 cells) stopped in macro
  placement (MPL-0065). The scheduler's order
  and choice module (5,290 ports on 12,989 cells) is at 20%, which leaves
  about 7,000 pin positions on its edges. Pins may sit one track apart.
* The flow stops when Yosys infers a memory above ``SYNTH_MEMORY_MAX_BITS``
  (4,096 bits). For ``gdr_ldpc_fetch`` the limit is 40,960 bits, because the
  base-graph tables (512 by 75 and 256 by 70 bits) are constant case
  statements that Yosys first sees as ROMs and then maps to logic. Macros have a 6 um halo,
  because with 2 um the power grid could not repair a narrow channel beside
  them (PDN-0179).

Sizes
-----

The requirements allow a unit of more than 40,000 cells to be laid out at a
reduced size or as its parts. Most units keep their size whatever their
parameters (the output packer is 88,607 cells at LANES=8, the LLR pool 58,038
at 8 pages), so the engine, the front end, the LLR pool, the scheduler, the
output packer and the queue manager are laid out as their submodules. The
logic of the parent module itself (the registers and glue between its
submodules) is not laid out, and the paths between submodules are timed only
by the whole-top runs of ``make synth-top-la`` and ``make synth-top-in``.
``make pnr`` runs the modules of the table in its order, which is the order
of ``PNR_UNITS`` in ``syn/pnr/pnr.mk``. Cells are the flow's own synthesis
count, and the figures come from ``make pnr-synth-<module>``.

.. list-table::
   :header-rows: 1

   * - unit
     - laid-out module
     - parameters
     - cells (macros)
   * - host side
     - ``gdr_regs``
     - LANES=96
     - 27,826 (0)
   * -
     - ``gdr_job_parser_front``
     -
     - 28,275 (0)
   * -
     - ``gdr_job_parser_back``
     -
     - 16,076 (0)
   * -
     - ``gdr_queue_fetch``
     - INLINE=1
     - 1,939 (7)
   * -
     - ``gdr_queue_fetch``
     - INLINE=0 (``queue_fetch_la``)
     - 6,503 (7)
   * -
     - ``gdr_queue_ring``
     -
     - 32,569 (56)
   * -
     - ``gdr_irq_coalesce``
     -
     - 365 (0)
   * - host buses and streams
     - ``gdr_axil_slave``
     -
     - 504 (0)
   * -
     - ``gdr_apb_slave``
     -
     - 251 (0)
   * -
     - ``gdr_axi_rd``
     -
     - 10,036 (0)
   * -
     - ``gdr_axi_wr``
     -
     - 12,666 (5)
   * -
     - ``gdr_llr_fetch``
     -
     - 16,179 (0)
   * -
     - ``gdr_harq_axi``
     -
     - 11,778 (0)
   * -
     - ``gdr_stream_ingress``
     -
     - 1,537 (0)
   * -
     - ``gdr_stream_egress``
     -
     - 9,747 (0)
   * - HARQ storage
     - ``gdr_harq_sram``
     - PAGE_COUNT=128 (256 KiB, as requested)
     - 33,286 (32)
   * - HARQ manager
     - ``gdr_harq_mgr``
     - PAGE_COUNT=64 NUM_CTX=2 PREFETCH_PAGES=8 AHEAD_ENTRIES=4
       AHEAD_PER_QUEUE=2
     - 39,754 (24)
   * - LLR pool
     - ``gdr_pool_store``
     - PAGE_COUNT=16
     - 7,966 (24)
   * -
     - ``gdr_pool_pack``
     -
     - 6,398 (12)
   * -
     - ``gdr_pool_alloc``
     - PAGE_COUNT=16
     - 2,392 (0)
   * -
     - ``gdr_pool_share``
     - INLINE=1
     - 3,120 (0)
   * -
     - ``gdr_pool_share``
     - INLINE=0 (``pool_share_la``)
     - 28,610 (0)
   * -
     - ``gdr_pool_release``
     -
     - 537 (0)
   * - scheduler
     - ``gdr_sched_fetch``
     -
     - 19,347 (8)
   * -
     - ``gdr_sched_admit``
     -
     - 25,788 (0)
   * -
     - ``gdr_sched_dwrr_queue``
     - QUEUE=0
     - 7,204 (0), one of 16 instances
   * -
     - ``gdr_sched_dwrr_pick``
     -
     - 12,989 (0)
   * - output packer
     - ``gdr_out_slots``
     - LANES=8
     - 413 (6)
   * -
     - ``gdr_out_deseg_ctrl``
     -
     - 6,788 (0)
   * -
     - ``gdr_out_deseg_carry``
     -
     - 22,904 (0)
   * -
     - ``gdr_out_gather``
     -
     - 23,167 (0)
   * -
     - ``gdr_out_deseg_crc``
     -
     - 6,026 (0)
   * -
     - ``gdr_out_deseg_beat``
     -
     - 10,972 (0)
   * -
     - ``gdr_out_order``
     -
     - 30,578 (12)
   * -
     - ``gdr_out_cpl``
     -
     - 10,244 (0)
   * - engine
     - ``gdr_ldpc_fetch``
     -
     - 9,349 (0)
   * -
     - ``gdr_ldpc_sched``
     -
     - 32,909 (0)
   * -
     - ``gdr_ldpc_lane_array``
     - LANES=16
     - 30,690 (15)
   * -
     - ``gdr_ldpc_readout``
     - LANES=16
     - 1,924 (0)
   * - front end
     - ``gdr_rr_setup``
     -
     - 9,279 (0)
   * -
     - ``gdr_rr_position``
     -
     - 34,702 (0)
   * -
     - ``gdr_rr_deinterleave``
     -
     - 17,807 (0)
   * -
     - ``gdr_rr_combine``
     - LANES=16
     - 12,940 (0)
   * -
     - ``gdr_rr_stage_bank``
     -
     - 11,911 (22)
   * -
     - ``gdr_rr_stage_read``
     -
     - 12,957 (0)
   * -
     - ``gdr_rr_harq_buf``
     - LANES=16
     - 34,817 (24)
   * -
     - ``gdr_rr_writeback``
     -
     - 27,026 (0)

No laid-out module is above 40,000 cells. The look-aside share check is nine
times the inline one, because only the look-aside build holds the forwarding
check and its reservation store, which is kept in flops.

The job parser (``gdr_job_parser``) was 43,440 cells as one module at its
default LANES=384 and 43,552 at LANES=96 (``make pnr-synth-job_parser`` before
the split). It holds about 10,700 flops, most of them in the context pipeline
of its 26 stages, which no parameter sizes. It is now made of a front part
(``gdr_job_parser_front``) of 14 stages and a back part
(``gdr_job_parser_back``) of 12 stages, and both are laid out at the default
parameters. The front part holds acceptance, the sequence check, the field
checks, segmentation, the k0 division and the walk to the highest position
reached. The back part holds the column division, the circulants, the
estimates and the output stage, and has no parameters. Of the cuts that leave
both parts well below 40,000 cells, the one after the highest position is
found carries the narrowest context, because only the job fields and that
15-bit position cross it. The two parts add up to 44,351 cells, 2% more than
the single module, with 6,157 and 4,553 flops. An ABC sequential equivalence
check (``dprove``) of the parser against its form before the split, with every
register starting at zero, found the two equal at LANES=384 with INLINE=0 and
at LANES=96 with INLINE=1. The script ``syn/eqy/job_parser.sh``, which is not
part of CI, writes both miters in three to four minutes, and dprove takes
under a second for each. eqy could not close the proof, because the stage
registers have no reset and their names and layout changed at the cut, so eqy
starts the two designs in unrelated states. ``make unit-job_parser`` passes in
both of its builds after the split.

The release stream of the output packer (``gdr_out_deseg``) is 66,506 cells
at full size and 50,644 at LANES=8, so it is laid out as its five
submodules, each at full size (see Output, CRC and completions, Release
stream). The module itself holds only their connections. The per-queue bit
carry (16 words of 256 bits, kept in flops) takes most of
``gdr_out_deseg_carry``, and the column queue and packing of 384 lanes most
of ``gdr_out_gather``. The split does not change the module's behaviour at
its ports in any cycle. An ABC sequential equivalence check (``dprove``) of
the module against its form before the split found the two equal at
LANES=8 and LANES=384, and ``make unit-out_packer`` gave the same cycle
counts and checks before and after.

The staging buffer (``gdr_rr_stage``) was 55,465 cells and 88 macros as one
module at the default LANES=384 (``make pnr-synth-rr_stage`` before the
split). Nearly all of it is the accumulation path and read select of its
four banks, which LANES does not size. It is now made of four identical
banks (``gdr_rr_stage_bank``) and a read select (``gdr_rr_stage_read``), and
both are laid out at full size, the bank once. A bank holds the two RAMs of
one bank (one per half), their written flags and the read-modify-write
pipeline. The read select drives the read ports of all eight RAMs, picks the
two words of a phase B read and keeps the column flags. The four banks and
the read select add up to 60,601 cells, 9% more than the single module. An
eqy check against the single module, run once with two-lane staging words
and the RAMs as flops, proved every port, register and RAM word equal at
LANES=2 and at LANES=12 (six words per column, as at LANES=384).
``make unit-rate_recovery`` gave the same checks and cycle counts before and
after the split.

The deficit round robin (``gdr_sched_dwrr``) was 117,164 cells as one
module with the held-round rules (``make pnr-synth-sched_dwrr`` before the
split), against 62,376 before those rules. It is laid out as two modules. ``gdr_sched_dwrr_queue`` holds the credits, limits, rooms and both
deficits of one queue, and the unit has 16 instances of it. The instances
differ only in the queue number that selects the charge and the correction,
so one layout at QUEUE=0 stands for all of them. ``gdr_sched_dwrr_pick``
holds the ratio keys, the order matrix, the near flags and the choice, and
reads the deficits and credits of every queue. Synthesized apart, the 16
instances and the choice module come to 132,765 cells, 13% more than the
whole module, and the cause of the difference was not examined. The register of the negated
front-end charge, shared by all queues, stays in the parent. In the layout of
``gdr_sched_dwrr_queue`` it is an input with the port delay of the SDC, so
the front-end deficit path there starts 375 ps into the cycle.
``gdr_sched_dwrr_queue`` has been laid out and met, and
``gdr_sched_dwrr_pick`` was routed with two DRC violations left (Layout
results).

First layout of the HARQ storage
--------------------------------

The first layout of ``gdr_harq_sram`` (PAGE_COUNT=128, zero port latency)
was stopped in global routing, after the figures below were read at the end
of clock-tree synthesis.

.. list-table::
   :header-rows: 1

   * - item
     - figure
   * - die
     - 480 um square at 40% utilization, 89,376 um2 of macros and 2,167 um2
       of cells
   * - clock insertion delay
     - 811 ps (flops) to 1,226 ps (macros), 407 ps of skew
   * - hold repair
     - 15,856 buffers, hold then met (+0.04 ps)
   * - worst setup slack
     - -984 ps, total -311 ns

The failing paths end at the outputs. The worst runs from the output FIFO
read pointer (``u_out.rd_ptr_q``) to ``rd_data_o[63]``. The register tree was
delayed by eight buffers to match the macros, so the pointer is clocked at
843 ps, and the data then crosses the die to the pin and arrives at 2,486 ps
against 1,501 ps required. Hold was met only by slowing the input paths to the
macro data pins by about 1 ns. Both failures come from the insertion delay of
the tree, not from logic depth, so the second layout times the ports against
the virtual clock with 1,000 ps of latency.

Layout results
--------------

The table gives the state each module's run reached and its figures. A
routed module is given by ``syn/pnr/report.py`` (``make pnr-<module>``), with
setup and hold at WC / BC. Figures after clock-tree synthesis or global
routing use estimated parasitics and are the worse of the two corners. They
are not sign-off figures, and the target of a module (all nets routed, no
router DRC or antenna violation, no negative setup or hold slack at either
corner) is open until the report script prints ``met`` for it.

Each run of the first table was made on the current RTL of its module (the
RTL of commit ``aa800f8``, and no RTL file has changed since), one at a time
with four threads (six from ``gdr_queue_fetch`` on), with the port latency of
its own tree from ``make pnr-latency-<module>``. Elapsed time and peak memory
are those of the whole ``make pnr-<module>``.

.. list-table::
   :header-rows: 1

   * - module
     - tree, port latency
     - state
     - figures
   * - ``gdr_sched_dwrr_queue`` (QUEUE=0)
     - 84.3 to 167.6 ps (falling edges), 126 ps
     - routed, met (9 minutes, 3.6 GB)
     - setup +402.2 / +932.5 ps, hold +62.5 / +27.9 ps, 0 DRC, 0 antenna,
       43.0%, 4.605 mW
   * - ``gdr_llr_fetch``
     - 128.2 to 240.3 ps (falling edges), 184 ps
     - routed, met (23 minutes, 6.4 GB)
     - setup +146.7 / +856.6 ps, hold +83.7 / +37.2 ps, 0 DRC, 0 antenna,
       42.4%, 8.966 mW
   * - ``gdr_pool_pack``
     - 190.9 ps (flops) to 376.0 ps (macros), 191 ps
     - routed, met (23 minutes, 9.9 GB)
     - setup +257.7 / +671.8 ps, hold +103.2 / +50.8 ps, 0 DRC, 0 antenna,
       16.1%, 39.05 mW
   * - ``gdr_job_parser_front``
     - 179.3 to 316.0 ps, 248 ps
     - routed, met (26 minutes, 10.7 GB)
     - setup +361.8 / +855.5 ps, hold +81.6 / +25.7 ps, 0 DRC, 0 antenna,
       42.0%, 17.07 mW
   * - ``gdr_job_parser_back``
     - 129.3 to 258.7 ps, 194 ps
     - routed, met (21 minutes, 6.8 GB)
     - setup +576.9 / +939.5 ps, hold +81.6 / +36.0 ps, 0 DRC, 0 antenna,
       42.8%, 18.08 mW
   * - ``gdr_queue_fetch`` (INLINE=0, ``queue_fetch_la``)
     - 152.3 ps (flops) to 278.6 ps (macros), 152 ps
     - routed, met (second run, 17 minutes, 8.5 GB). The first run, at
       215 ps, was stopped at the time limit in detailed routing
     - setup +186.7 / +695.2 ps, hold +67.1 / +36.9 ps, 0 DRC, 0 antenna,
       17.1%, 27.19 mW
   * - ``gdr_pool_share`` (INLINE=0, ``pool_share_la``)
     - 252.3 to 427.9 ps, 340 ps
     - routed, missed: setup at WC and hold at BC (40 minutes, 14.3 GB)
     - setup -122.1 / +512.3 ps (total -182,638 ps at WC, 3,721 endpoints),
       hold +86.6 / -46.4 ps (total -5,282 ps at BC, 164 endpoints), 0 DRC,
       0 antenna, 16.3%, 15.36 mW
   * - ``gdr_pool_store`` (PAGE_COUNT=16)
     - 237.6 to 467.0 ps (rising), 253.7 to 508.0 ps (falling), 238 ps
     - routed, met (second run, 19 minutes, 16.4 GB)
     - setup +593.0 / +980.0 ps, hold +84.3 / +8.7 ps, 0 DRC, 0 antenna,
       21.9%, 79.65 mW
   * - ``gdr_pool_store``, first run
     - 381 ps, the middle of the falling edges' range
     - routed, missed: 157 endpoints short of hold at BC, all outputs
       launched by flops (32 minutes, 15.6 GB)
     - setup +782.9 / +960.0 ps, hold +87.7 / -39.3 ps (total -2,147.1 ps
       at BC), 0 DRC, 0 antenna, 21.7%, 79.55 mW

The look-aside share check misses setup on paths that enter at
``fetch_req_i`` and leave at ``fetch_take_o`` or end in the reservation
store (``g_forward.u_resv_ram``). The forwarding decision is combinational
from the request to the take, so such a path has 1,876 ps less the 375 ps
of input and the 375 ps of output delay of the SDC, and its logic and the
wires of the 16% die took about 1,250 ps. Its hold misses at BC are on
outputs launched by flops (``llr_fetch_req_o``), as in the first run of the
pool store. Registering the request at the port, which adds a cycle to the
forwarding of a job, and a run at the low end of the tree's range were not
tried.

Each run of the next table also had the port latency of its own tree. These
runs were made one at a time with four threads, on the RTL of commit
``ad6903b``. The RTL of these modules has not changed since, except that
of ``gdr_axi_rd``. A layout of ``gdr_regs`` started by mistake ran
beside the run of ``gdr_stream_egress`` and was stopped in detailed routing.
``gdr_stream_ingress`` and ``gdr_axi_rd``, on the RTL with its per-beat error
flag, were laid out later with three threads beside a test run.

.. list-table::
   :header-rows: 1

   * - module
     - tree, port latency
     - state
     - figures
   * - ``gdr_apb_slave``
     - 34.9 to 80.1 ps, 58 ps
     - routed, met (2 minutes)
     - setup +1,037.1 / +1,084.5 ps, hold +82.9 / +37.5 ps, 0 DRC, 0 antenna,
       48.1%, 0.085 mW
   * - ``gdr_axil_slave``
     - 55.9 to 123.8 ps, 90 ps
     - routed, met (2 minutes)
     - setup +961.6 / +1,049.0 ps, hold +85.8 / +42.8 ps, 0 DRC, 0 antenna,
       53.2%, 0.449 mW
   * - ``gdr_stream_egress``
     - 102.9 to 200.7 ps, 152 ps
     - routed, met (16 minutes)
     - setup +402.3 / +900.6 ps, hold +82.1 / +46.3 ps, 0 DRC, 0 antenna,
       42.4%, 9.29 mW
   * - ``gdr_axi_wr``
     - 148.1 to 282.1 ps, 215 ps
     - routed, met (24 minutes, 5.9 GB)
     - setup +432.4 / +929.1 ps, hold +82.3 / +7.3 ps, 0 DRC, 0 antenna,
       42.7%, 25.2 mW
   * - ``gdr_harq_axi``
     - 115.3 to 210.0 ps, 163 ps
     - routed, met (17 minutes, 5.9 GB)
     - setup +646.9 / +1,059.8 ps, hold +82.0 / +36.0 ps, 0 DRC, 0 antenna,
       42.4%, 9.49 mW
   * - ``gdr_stream_ingress``
     - 74.4 to 163.6 ps, 119 ps
     - routed, met (6 minutes, three threads)
     - setup +824.3 / +1,084.0 ps, hold +59.9 / +45.9 ps, 0 DRC, 0 antenna,
       47.9%, 0.880 mW
   * - ``gdr_axi_rd``
     - 108.6 to 211.9 ps, 160 ps
     - routed, met (17 minutes, three threads)
     - setup +750.5 / +1,088.5 ps, hold +85.0 / +41.7 ps, 0 DRC, 0 antenna,
       43.3%, 7.669 mW

``gdr_apb_slave`` and ``gdr_axil_slave`` were first laid out at 0 ps by mistake, from the synthesis of an
earlier ``make pnr-synth-<module>``, and met there too. ``gdr_axil_slave``
then had +5.1 ps of hold at WC against +85.8 ps at 90 ps, which fits an input
path, whose hold slack grows by the port latency.

The runs in the table that follows were made at 0 ps, against an ideal clock
at the ports, except the later runs of ``gdr_harq_sram``.

The submodule runs were made on the RTL before the scheduler's ratio order
and estimate scale and the prefetch's dispatch-order pick (``doc/scheduling.rst``,
``doc/harq.rst``). Of the laid-out modules, ``gdr_sched_admit`` and
``gdr_harq_mgr`` changed since. Detailed routing of 26,000 to 33,000 cells
took 7.2 to 8.7 GB with two threads. On the shared machine the kernel killed
two such runs for lack of memory (``gdr_ldpc_sched`` at 50% of the first
pass, ``gdr_sched_admit`` after 103 minutes with one violation left), and the
other large modules were stopped at the start of detailed routing to keep the
small ones going.

.. list-table::
   :header-rows: 1

   * - module
     - state
     - figures
   * - ``gdr_regs``
     - routed, met (earlier run, resumed once after the kernel killed its
       detailed routing at 6.9 GB)
     - setup +444.5 / +863.9 ps, hold +73.9 / +39.3 ps, 0 DRC, 0 antenna,
       37.3% utilization, 7.13 mW
   * - ``gdr_irq_coalesce``
     - routed, met
     - setup +988.3 / +1,266.8 ps, hold +19.1 / +52.6 ps, 0 DRC, 0 antenna,
       47.6%, 0.066 mW
   * - ``gdr_pool_alloc``
     - routed, met
     - setup +608.5 / +1,061.8 ps, hold +7.4 / +45.2 ps, 0 DRC, 0 antenna,
       42.0%, 1.58 mW
   * - ``gdr_pool_release``
     - routed, met
     - setup +911.4 / +1,031.0 ps, hold +13.6 / +39.8 ps, 0 DRC, 0 antenna,
       48.6%, 0.39 mW
   * - ``gdr_out_slots``
     - routed, met
     - setup +839.0 / +1,006.1 ps, hold +18.2 / +7.9 ps, 0 DRC, 0 antenna,
       16.2%, 18.5 mW
   * - ``gdr_ldpc_readout``
     - routed, met
     - setup +797.5 / +1,169.8 ps, hold +14.2 / +22.3 ps, 0 DRC, 0 antenna,
       43.6%, 1.93 mW
   * - ``gdr_rr_setup``
     - routed, met
     - setup +164.7 / +863.8 ps, hold +23.1 / +30.5 ps, 0 DRC, 0 antenna,
       42.9%, 7.18 mW
   * - ``gdr_pool_share``
     - routed, missed: two router DRC violations left
     - setup +654.6 / +907.4 ps, hold +30.0 / +52.8 ps, 2 DRC, 0 antenna,
       16.6%, 2.11 mW
   * - ``gdr_out_cpl``
     - routed, met
     - setup +424.4 / +963.0 ps, hold +27.2 / +45.1 ps, 0 DRC, 0 antenna,
       41.6%, 9.13 mW
   * - ``gdr_ldpc_fetch``
     - stopped in its fourth detailed-routing pass (2,225 violations after
       the third) to leave the machine to the test run
     - after global routing: setup +121.0 ps, hold +24.1 ps
   * - ``gdr_harq_mgr``
     - second run, after global routing; detailed routing stopped for memory
     - setup -52.3 ps, total -268.5 ps, hold +0.45 ps. The run had a port
       latency of 0 ps. The failing path runs from ``flush_active_i`` to the
       write-back request registers and carries about 500 ps of hold buffers,
       inserted because every input reached flops 422 ps down the tree. The
       port latency is now 420 ps, which was not run. The first run was at
       -420 ps setup and -600 ps hold after clock-tree synthesis.
   * - ``gdr_ldpc_lane_array``
     - after global routing; detailed routing stopped for memory
     - setup +474.3 ps, hold +0.05 ps
   * - ``gdr_ldpc_sched``
     - after global routing; detailed routing killed by the kernel
     - setup +124.8 ps, hold +35.7 ps
   * - ``gdr_sched_admit``
     - after global routing; detailed routing killed by the kernel with
       one violation left
     - setup +221.9 ps, hold +20.6 ps
   * - ``gdr_sched_fetch``
     - after global routing; detailed routing stopped for memory
     - setup +169.8 ps, hold +23.1 ps
   * - ``gdr_out_order``
     - routed, met (run alone on the current RTL, four threads, 12.7 GB at
       the peak of detailed routing)
     - setup +269.8 / +983.3 ps, hold +82.8 / +37.3 ps, 0 DRC, 0 antenna,
       43.4%, 61.6 mW
   * - ``gdr_queue_ring``
     - after global routing; detailed routing stopped for memory
     - setup -202.7 ps, total -6,798.6 ps (``win_req_addr_i`` to a word
       macro across the die), hold +10.9 ps
   * - ``gdr_rr_position``
     - after global routing; detailed routing stopped for memory
     - setup -1.1 ps, total -2.0 ps (segment FIFO read pointer to
       ``row_q``), hold +32.5 ps
   * - ``gdr_rr_harq_buf``, ``gdr_pool_store``, ``gdr_queue_fetch``
     - clock-tree synthesis stopped at the hold-buffer limit
     - 3,517, 1,246 and 439 endpoints with hold violations at a port
       latency of 0 ps, against trees that reach 24, 24 and 7 macros
       (``gdr_pool_store`` on the RTL before its two banks, laid out since
       with its own latency, see the first table). For
       ``gdr_queue_fetch`` ``make pnr-latency-queue_fetch`` gives an
       insertion delay of 136.6 ps to the flops and 249.8 ps to the macros
       (113.2 ps of skew), and the layout was not run again with it. The
       other two were not measured
   * - ``gdr_harq_sram``
     - three runs, none routed (see below)
     - third run after clock-tree synthesis: setup -214 ps, hold +0.04 ps
   * - ``gdr_rr_writeback``
     - stopped in placement to leave the machine to the test run
     - none
   * - ``gdr_out_deseg_crc``
     - routed, met (current RTL, four threads, 36 minutes, 3.5 GB)
     - setup +362.4 / +917.5 ps, hold +18.1 / +44.9 ps, 0 DRC, 0 antenna,
       41.5%, 5.82 mW
   * - ``gdr_out_deseg_ctrl``
     - routed, met (current RTL, four threads, 21 minutes, 3.6 GB)
     - setup +747.6 / +949.4 ps, hold +19.1 / +32.8 ps, 0 DRC, 0 antenna,
       45.1%, 4.47 mW
   * - ``gdr_out_deseg_beat``
     - routed, met (current RTL, four threads, 26 minutes, 4.9 GB)
     - setup +359.1 / +937.9 ps, hold +25.0 / +43.4 ps, 0 DRC, 0 antenna,
       43.8%, 9.07 mW
   * - ``gdr_sched_dwrr_pick``
     - routed, missed: two router DRC violations left after the last
       detailed-routing pass (current RTL, four threads, 52 minutes, 7.0 GB)
     - setup +94.8 / +605.6 ps, hold +28.3 / +33.2 ps, 2 DRC, 0 antenna,
       22.9%, 3.94 mW
   * - ``gdr_rr_deinterleave``, ``gdr_rr_combine``, ``gdr_rr_stage_bank``,
       ``gdr_rr_stage_read``, ``gdr_out_deseg_carry``, ``gdr_out_gather``
     - not run
     - none

At 0 ps each input path of these runs was given the capturing flop's
insertion delay as setup slack, and each output path the launching flop's
delay as hold slack (Flow settings). The table sets the tree of a met module,
built again by ``make pnr-latency-<module>`` on the RTL of commit ``ad6903b``,
against its worst setup and hold slack. A setup margin above the largest
insertion delay still holds with the unit's own latency, whichever port path
it is. A hold margin below it is not shown to hold at the outputs, because
there the hold slack would shrink by up to that delay, and the flow would
then add hold buffers that these runs do not have. In each module of the
table the worst setup slack is above the tree delay and the worst hold slack
below it.

.. list-table::
   :header-rows: 1

   * - module
     - tree
     - worst setup
     - worst hold
   * - ``gdr_regs``
     - 273 to 316 ps (from its layout)
     - +444.5 ps
     - +39.3 ps
   * - ``gdr_irq_coalesce``
     - 39.8 to 81.7 ps
     - +988.3 ps
     - +19.1 ps
   * - ``gdr_out_slots``
     - 86.0 to 179.9 ps
     - +839.0 ps
     - +7.9 ps
   * - ``gdr_ldpc_readout``
     - 68.9 to 145.2 ps
     - +797.5 ps
     - +14.2 ps

The trees of the other eight met modules were not measured. Their worst setup
slack is +164.7 ps (``gdr_rr_setup``) to +911.4 ps and their worst hold slack
+7.4 to +37.3 ps, so their hold at the outputs is open as well, and the setup
margin of ``gdr_rr_setup`` is within the range of the trees above.

The first two layouts of the HARQ storage missed setup at its ports. The
worst path ran from ``wr_i`` to the write-data pins of a bank on the far side
of the 480 um die, with 2.1 ns of buffers on the wire after the 1,375 ps of
input delay, and the read data reached ``rd_data_o`` 173 ps late from the
output FIFO. Both ports fanned out to or in from all 32 macros.

For the third layout every port of ``gdr_harq_sram`` is registered (see
HARQ storage). A write is taken into a register at the port and then into
one of four group registers, each of which drives the address and data pins
of only four banks (eight macros) and can be placed beside them. The read
address takes the same two stages. The word read from a group is registered
in that group, the group select feeds the output queue, and ``rd_data_o``
comes from a register behind the queue. The read latency grows from three to
six cycles and the queue from four to five words.
``make synth-unit-gdr_harq_sram`` gives 27,375 cells against 19,279 before,
with a worst slack of 1,202 ps (1,198 ps before). The port latency drops
from 1,000 ps to 800 ps, just below the 811 to 843 ps of the flops in the
first layout. After clock-tree synthesis every port path of the third run
meets setup and hold. The failing path is now inside the unit: from a bank
macro's read data to its group's read register, where the first gate of the
group select was placed far from the macro and the unbuffered macro output
wire takes 1,088 ps. The miss after three runs, -214 ps, is listed in the
README known issues.

Since then each bank's read data is registered beside its macro before the
group select, so no macro output drives more than one register input. The
read latency grows to seven cycles and the queue to six words.
``make synth-unit-gdr_harq_sram`` gives 40,313 cells and a worst slack of
1,210 ps. The unit has not been laid out again.

The queue ring store missed after global routing on the path from
``win_req_addr_i`` to a word macro across the die. The window request is now
registered at the port and served in the next cycle, so the address reaches
the macros from a register inside the unit. ``make synth-unit-gdr_queue_mgr``
gives 70,082 cells and a worst slack of 268 ps for the inline build. The
unit has not been laid out again.
