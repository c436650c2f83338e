Decoder engine
==============

Each engine (``gdr_ldpc_core``) decodes one code block at a time by layered
offset min-sum over LANES lanes, with the arithmetic of :doc:`datapath`. It
processes one circulant (one edge of the base graph, all lanes) per cycle.
Reads of the next layer overlap the write-back of the layers before it, and a
column scoreboard keeps the result equal to strictly sequential layered
decoding in the layer order of :doc:`layer_order`.

The engine is split into five modules.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``gdr_ldpc_core``
     - job control, three posterior banks, column rotation state, read issue
       and forwarding, write-back pipeline
   * - ``gdr_ldpc_fetch``
     - layer order walk, edge table lookup, shift modulo Zc
   * - ``gdr_ldpc_sched``
     - layer slots, column scoreboard, read and write selection, layer
       resolution and early termination
   * - ``gdr_ldpc_lane_array``
     - relative shifter, check memory, running minimum, Q buffer, posterior
       update
   * - ``gdr_ldpc_readout``
     - finished-job queue, hard-decision rotator and output queue

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - description
   * - ``load_valid_i``, ``load_bank_i``, ``load_col_i``
     - in
     - writes one column of a bank that is neither decoding nor in readout
   * - ``load_zero_i``
     - in
     - the column is written as all zero and ``load_data_i`` is ignored
   * - ``load_data_i``
     - in
     - LANES 8-bit posteriors, lane l is codeword bit col times Zc plus l
   * - ``start_valid_i``, ``start_ready_o``
     - in, out
     - job start handshake, ``start_bank_i`` and ``start_job_i`` must be
       stable while ``start_valid_i`` waits
   * - ``done_valid_o``, ``done_o``
     - out
     - one-cycle pulse at the end of decoding
   * - ``rd_valid_o``, ``rd_ready_i``
     - out, in
     - readout handshake for ``rd_slot_o``, ``rd_col_o``, ``rd_bits_o`` and
       ``rd_last_o``
   * - ``bank_free_valid_o``, ``bank_free_o``
     - out
     - one-cycle pulse when a bank may be loaded again
   * - ``busy_o``
     - out
     - a job is decoding, in readout or queued for readout

``start_ready_o`` is high while no job is decoding and the finished-job queue
has room. A start can be accepted in the same cycle as the ``done_valid_o``
pulse of the previous job. The front end must have loaded every active column
(0 to cols - 1) of the bank before it starts a job on it.

``done_o.cycles`` is the number of cycles from the start handshake to the
``done_valid_o`` pulse, saturating at the counter width. It includes about 7
cycles of set-up before the first read and a fixed drain of 8 cycles after the
last layer is resolved. ``done_o.iterations`` and ``done_o.converged`` follow
:doc:`datapath`.

After the done pulse the bank is read out while the engine may already decode
the next job on another bank. The readout sends columns 0 to info_cols - 1 in
order, one per cycle while ``rd_ready_i`` is high. Bit l of ``rd_bits_o`` is
the hard decision of codeword bit col times Zc plus l, and bits at or above Zc
are zero. ``rd_last_o`` marks the last column. ``bank_free_valid_o`` is
asserted one cycle after the handshake of the last column.

Banks
-----

Each engine has three posterior banks of 68 words of LANES times 8 bits, each
behind one ``gdr_ram_1r1w``. At any time one bank is decoding, and the others
are loading, loaded, or finished and waiting for or in readout. The read port
of a bank serves either decoding or readout, and its write port serves either
the front end or the write-back, because the roles never meet on one bank.

Every bank keeps a rotation per column (9 bits, in registers). A load sets it
to zero. A write-back leaves the column in the rotation of the layer that
wrote it and stores that layer's shift as the new rotation, so lane l of the
stored word holds codeword bit col times Zc plus ((l + rotation) mod Zc). A
read for a layer with shift s is rotated by (s - rotation) mod Zc, so only one
shifter sits in the read path.

Layer schedule
--------------

The fetcher walks the layer order of the graph, skipping rows at or above the
active layer count, and repeats the walk for every iteration up to the
iteration limit. For each row it reads the row degree and first edge from
``gdr_bg_pkg`` and then one edge per cycle from ``gdr_bg_rom``. The shift
value V is reduced modulo Zc in two pipeline stages of four quotient bits
each, so no divider is needed. Each stage compares its value with the fifteen
multiples of Zc at once and subtracts the largest multiple that does not
exceed it. The multiples are registered from the job, which is loaded three
cycles before the first edge reaches the first stage.

The next active position of the walk, with its row, degree and first edge,
is prepared in the cycle after a row is loaded and held in registers. It is
the lowest active position in a registered mask of the positions after the
current one, and the row, degree and first edge are read from that one-hot
position by or-trees over the constant tables. Every row has at least three
edges, so the prepared values are ready before the last edge of the row is
fetched. When no active position follows, the first one is taken and the
iteration count is incremented.

A layer in flight occupies one of eight slots from its first fetched edge
until it is resolved. A slot holds the row, degree, iteration, the column and
reduced shift of every edge, the read and write-back progress, the parity and
change results, and the per-lane layer summary (min1, min2, index of min1 and
sign product, 16 bits per lane). The fetcher may run ahead of the reading
layer as long as a slot is free. With four slots the engine missed the cycle
target for most active-layer counts, because short layers waiting for their
write-back held the slots.

Pipeline
--------

A read and a write-back can be issued in every cycle. The read path has seven
stages (RS to R5) and the write path five (WS to W3).

.. list-table::
   :header-rows: 1

   * - stage
     - read path
   * - RS
     - select the lowest unread edge position of the reading layer whose
       blocked bit is clear
   * - R0
     - bank read, relative rotation from the column rotation, forwarding
       decision, pending flag of the column set
   * - R1
     - bank data or forwarded write-back enters the shifter (2 stages),
       check memory read for the first edge of a layer
   * - R2
     - stored check message of the edge, from the check memory output for
       the first edge and from a register copy of it for the others
   * - R3
     - shifter output, Q, magnitude, running min1, min2 and index, sign
       product and hard-decision parity, one edge per cycle and lane
   * - R4
     - Q buffer write, and after the last edge the check memory write and
       the parity reduction
   * - R5
     - parity result to the scheduler

.. list-table::
   :header-rows: 1

   * - stage
     - write path
   * - WS
     - select a column to write back and clear its pending flag
   * - W0
     - Q buffer read by slot and edge position, layer summary of the slot
       selected into a register
   * - W1
     - new check message, updated posterior with saturation, hard-decision
       change per lane
   * - W2
     - bank write and rotation update, first forwarding source
   * - W3
     - change result to the scheduler, second forwarding source

The running minimum handles one edge per cycle. Ties for min1 are broken by
edge position, which is the column order of the row, so the result does not
depend on the read order. The summary of a layer is written to its slot at the
end of R3 of its last edge. The first write-back of a layer can be at W0 in
that same cycle, and it then takes the summary from the running minimum
instead of the slot.

Check memory and Q buffer
-------------------------

The check memory is one ``gdr_ram_1r1w`` of 46 words, addressed by row, with
34 bits per lane. It is read once per layer (at R1 of the first edge) and
written once per layer (at R4 of the last edge). During the first iteration
every stored message is taken as zero, so the memory needs no clearing.

.. list-table::
   :header-rows: 1

   * - bits of a lane
     - field
   * - 33:29
     - ``mag2``, max(min2 - 1, 0)
   * - 28:24
     - ``mag1``, max(min1 - 1, 0)
   * - 23:19
     - ``idx``, edge position of min1
   * - 18:0
     - ``sign``, sign of the check message of edge position 0 to 18

The Q buffer is one ``gdr_ram_1r1w`` of 256 words (slot times 32 plus edge
position) with 9 bits per lane: Q in bits 7:0 and the hard decision of the
posterior that was read in bit 8. Write-back reads it by position, so the
write order is free. The last two Q values of a layer can still be on their
way into the buffer when the first write-back of that layer reads it, and two
bypass registers cover these cases. Both address matches are made at W0 and
registered, so the Q select at W1 is driven from flip-flops.

Scoreboard and write priority
-----------------------------

The scoreboard holds one pending flag per column, with the slot (one bit per
slot) and edge position of the pending write-back. A column is pending from
the read select of a layer until the write select of its write-back. A read select never picks
a pending column, so a layer waits only for the columns it shares with the
layers still writing back. When no edge of the reading layer is ready, the
read path stalls for that cycle.

The read select does not look columns up in the scoreboard. Every edge of
every slot keeps a blocked bit, which is loaded from the pending flag of its
column when the edge arrives from the fetcher. In every later cycle the bit is
set when the read issued in the cycle before has the same column and cleared
when the write-back issued in the cycle before has it. A read and a write-back
of one column are never issued in the same cycle, so the order of the two
updates does not matter. The select therefore reads one register bit per edge
position and sees exactly the pending state of the cycle.

The pending flag, slot and position of a read column are written one cycle
after its read select, from the read issue registers. This is safe because the
write select can pick the column no earlier than the third cycle after its
layer's last read select. The selections of both paths are the same in every cycle as they would be
with the flag written at the read select.

A layer's columns may be written back from the third cycle after its last read
select. Every cycle one column is chosen, in this order:

1. a column that the reading layer has not read yet (from a mask that is one
   cycle old);
2. a column of the oldest unresolved layer;
3. any other column that may be written back.

Within each class the lowest column number wins. A short layer can therefore
write back the columns the next layer needs ahead of the remaining columns of
an older, longer layer.

The write select does not compare slot numbers. A slot may be written back
while its reads are complete and it may overtake the older layers (see Early
termination), and its head flag is that permission for the oldest unresolved
layer. A column is eligible when it is pending and the permission of its slot
is set, and it belongs to the oldest layer when the head flag of its slot is
set. Both bits of every column are registered from the next state of the
scoreboard, the head pointer, the clean count and the stop flag. They are
formed for each outcome of the head layer in that cycle (not resolved,
resolved clean, resolved with a failing check), and the resolution only
selects among the three. The column picked in a cycle is not left out of
these registers but registered on its own and masked out of both bit vectors
in the next cycle, when its pending flag has cleared. The classes are
therefore exact in every cycle, and the select starts at flip-flops that
each drive one column.

The three classes are placed side by side as 204 bits, reading layer first,
and one lowest-set-bit search over them gives both the class order and the
column. The slot (kept as a number per pending column) and the position of
the chosen column are taken by an AND-OR over the one-hot pick instead of a
multiplexer on the column number.

Forwarding and hazard distance
------------------------------

The rotation and data of a write-back that has not reached the bank yet are
forwarded to the read. A read whose R0 falls on W1 of the same column takes
the posterior from the W2 register, and a read whose R0 falls on W2 takes it
from the W3 register. The rotation is taken from the same stage. A read can
never be issued at W0 of its column, because the pending flag is cleared only
at WS.

The hazard distance is 4 cycles. If the last read of a layer is issued at R0
in cycle t, its summary is complete at the end of cycle t + 3, the first
write-back of the layer can be selected in cycle t + 2, and a read of that
column can be issued in cycle t + 4 with forwarding.

Early termination
-----------------

The lanes report per layer whether the parity of the hard decisions read was
nonzero in any lane below Zc (at R5) and, per write-back, whether any hard
decision changed (at W3). Layers are resolved in layer order once both results
are complete. The scheduler keeps the count of consecutive clean layers across
iterations. When early termination is enabled and the count reaches the active
layer count, decoding stops after that layer, with the iteration number of
that layer. Otherwise decoding ends when the last layer of the last iteration
is resolved.

With early termination enabled, a layer's write-backs may overtake those of
older unresolved layers only while the clean count plus the number of older
unresolved layers is below the active layer count. No later layer can then
have changed a posterior when decoding stops, so the bank holds exactly the
state after the stopping layer. With early termination disabled there is no
such limit.

Readout
-------

A finished job enters a queue of three entries with its bank, output slot,
information column count and Zc. The readout reads the bank one column per
cycle, takes the sign bit of every lane, and undoes the column rotation r with
a 1-bit ``gdr_circ_shifter`` (2 stages) shifting by (Zc - r) mod Zc. A column
is issued only when the 6-entry output queue has room for it and for the
columns already in flight, so backpressure on ``rd_ready_i`` never drops
data.

Assertions
----------

The modules check that a read never selects a pending column, that the
blocked bit of every edge in flight equals the pending flag of its column,
that the registered column classes of the write select equal their direct
computation from the current state, that the prepared next position of the
walk equals a direct search and was prepared before it is used, that each
stage of the shift reduction leaves the remainder modulo Zc unchanged and in
its range, that the early-termination setting and
layer count of a job hold while it decodes, that a dependent read comes no
earlier than the hazard distance,
that a read at R0 never meets a write-back at W0 of the same column, that
forwarding sources are valid when used, that a write-back belongs to a layer
whose reads are complete, that no write-back is selected after an early stop,
that no load targets the decoding bank or the bank in readout, that start
requests and readout columns are held while stalled, and that the reported
iteration count is between 1 and the job's limit.

Measured results
----------------

The unit testbench (``make unit-ldpc_core``) compares decoded bits, iteration
count and the converged flag of every case with the C++ reference model, on a
384-lane and a 96-lane build. ``make cycles-engine`` runs every graph and
active-layer count at Zc 384 with early termination off and reports the cycles
of one iteration against 1.15 times the circulants of the active layers. The
cycles of one iteration are the difference between decodes of six and two
iterations, divided by four. With the layer order of :doc:`layer_order` every
count met the target. The largest ratios to the circulant count were 1.077 for
BG1 (39 layers) and 1.081 for BG2 (42 layers).

The scheduler measures the hazard distance in simulation. It records the
read select of the last edge of every layer, and for every read of a column
that an earlier layer has written back it checks the gap to that layer's
last read select, which must not be below 4. At the end of a run it prints
the smallest gap it saw. In ``make unit-ldpc_core`` every run printed 4.

The 96-lane engine is synthesized by ``make synth-engine`` (Yosys with
``read_slang``, ASAP7 RVT cells at the slow corner, delay-driven ABC mapping,
register files as ``fakeregfile`` macros) and timed with OpenSTA after
OpenROAD has buffered high-fanout nets (ideal clock of 1,876 ps, no wire
load, data pins only). :doc:`timing` gives the conditions and the paths
before and after the read-select and write-select changes.

.. list-table::
   :header-rows: 1

   * - item
     - result
   * - cells
     - 246,925 standard cells and 115 register-file macros
   * - flip-flops
     - 35,252
   * - worst setup slack
     - +504 ps, in the preparation of the next layer in ``gdr_ldpc_fetch``
   * - write selection
     - +589 ps or more
   * - read selection
     - +506 ps or more

The first run failed by 193 ps in the write selection, where the lowest
eligible column was found by a 68-deep priority chain. The selection now
isolates the lowest set bit and encodes it with or-trees, and the stored
check message of an edge is selected one stage before the running minimum.
With buffering, the read selection failed by 138 ps until it was given the
blocked bits, and the layer summary select in front of the posterior update
was at +72 ps until it was moved to W0. The write selection was at +124 ps
until the slot compares were replaced by the registered permissions and head
flags, and at +322 ps until the column classes were registered. The shift
reduction was at +245 ps until it compared with all multiples of Zc at once.
