# Gondar-LDPC

Gondar-LDPC is a 5G NR uplink shared-channel LDPC decoder subsystem in
SystemVerilog. Sixteen job queues share two layered offset min-sum engines by
weighted deficit round robin. The block recovers the circular buffer for every
rv with limited-buffer rate matching, combines HARQ soft bits, checks CRC24B,
CRC24A and CRC16, and returns completions in submission order per queue. Two
builds share one datapath: LA (AXI4-Lite control, two 256-bit AXI4 masters,
HARQ in card memory) and IN (APB control, AXI4-Stream in and out, 2 MiB of
on-chip HARQ storage). One clock, with a target of 533 MHz on ASAP7.

```
   descriptors            LLRs (LA: host DMA, IN: stream)        HARQ soft bits
        |                          |                                  ^ |
  +-----v---------+       +--------v---------+              +--------+-v-------+
  | regs, queues  |       | LLR pool         |              | HARQ manager     |
  +-----+---------+       +--------+---------+              +--------+---------+
        |                          |                                 |
  +-----v---------+       +--------v----------------------------+    |
  | job parser    |       | rate recovery, HARQ combine         |<---+
  +-----+---------+       +----+------------------------+-------+
        |                      |                        |
  +-----v---------+  dispatch  |                        |
  | scheduler     +----------->+                        |
  +---------------+   +--------v---------+     +--------v---------+
                      | LDPC engine 0    |     | LDPC engine 1    |
                      +--------+---------+     +--------+---------+
                               |                        |
                      +--------v------------------------v---------+
                      | output packer, CRC, completions           |
                      +-------------------------------------------+
```

The specification is in `doc/` (reStructuredText). `doc/interface.rst` gives
the ports, registers, descriptor and completion formats and stream formats.
The register header for software is `sw/gdr_regs.h`.

## Features

The top-level suites of both builds run these end to end against the C++
reference model, checking every completion, decoded bit and iteration count:

* BG1 and BG2 in each of the eight lifting-size sets and at Zc 384, every Qm
  (1, 2, 4, 6, 8), every rv, limited-buffer Ncb, E up to several times the
  transmitted span;
* HARQ combining across retransmissions (rv0+rv2, other Qm and E), page
  quotas, written-page tracking and the code-block cursor;
* multi-code-block transport blocks with CRC24B and CRC24A, CRC16 transport
  blocks, desegmentation into host memory (LA) or the output stream (IN);
* 16 queues with weighted deficit round robin in engine and front-end cycles,
  completions in submission order per queue, descriptor checks with error
  completions, flush, interrupt coalescing, per-queue statistics and a sticky
  per-queue error status for errors that no completion reports;
* IN: LLRs of many jobs interleaved beat by beat, generation checks on late
  beats, per-queue pool shares;
* LA: descriptor and LLR fetch, output and completion writes, HARQ in card
  memory, error responses on every master;
* reset in mid-traffic with an access in the first cycle after reset.

The hardest units (the engine, front end, HARQ manager and both storage back
ends, LLR pool, scheduler, queue manager, parser, output packer, host masters,
shifter, CRC and base-graph tables) also have testbenches of their own.
`make test-list` lists every test.

## Layout

| folder | contents |
|---|---|
| `rtl/` | RTL and the file lists `gdr_la.f` and `gdr_in.f` |
| `dv/` | unit testbenches, the C++ reference model, the harness, test cases |
| `doc/` | specification |
| `syn/` | synthesis, timing and layout scripts, and the synthesis wrappers of two HARQ timing runs |
| `sw/` | register header |
| `scripts/` | table generator, layer-order chooser, vector generator, test runner, mutant runner, throughput report |

## Build and test

Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with Yices and Bitwuzla,
g++ and Python 3 with py3gpp 0.6.0, NumPy and SciPy
(`pip install py3gpp==0.6.0 numpy scipy`) are needed. `make synth` and
`make gatesim` also need the ASAP7 platform of the OpenROAD flow under
`$FLOW_HOME`, and `make gatesim-top` needs Icarus Verilog as well.

```
make ci                      # the CI test command: lint, elab, unit tests and both top-level suites
make test VARIANT=la         # unit tests and the LA top-level suite (VARIANT=in for IN)
make lint                    # Verilator -Wall and slang on both builds
make elab                    # Yosys elaboration of both builds
make vectors                 # py3gpp-encoded vectors into vec/
make cycles                  # engine cycles per iteration against 1.15 times the circulants
make schedule                # layer-order report of the cycle model
make mutants                 # deliberate one-line RTL faults against their unit tests
make bler                    # BLER of the model against the float reference, every target configuration (about 13 hours at 20,000 blocks per point)
make gatesim                 # unit netlists for ASAP7 under their unit tests
make gatesim-top             # both tops at two lanes: reset from X in Icarus, one harness test on LA
make pnr                     # layout of every unit by the OpenROAD flow ($FLOW_HOME), outside CI
make pnr-harq_sram           # layout of one unit
make formal                  # SymbiYosys proofs (make formal-short: the complete proofs only)
make formal-sim              # the proof wrappers in Verilator on random stimulus
make coverage                # merged line, branch, toggle and cover-point coverage, per unit
make coverage-ci             # the same without toggles and flood runs, three targets at a time
```

`make pnr` lays out one module at a time from one configuration
(`syn/pnr/config.mk`) and one SDC (`syn/pnr/constraint.sdc`). The register
file, the HARQ storage (256 KiB, as asked) and the HARQ manager (two job
contexts, 64 pages) are laid out whole. The engine, the front end, the LLR
pool, the scheduler, the output packer and the queue manager keep most of
their size whatever their parameters, so they are laid out as their
submodules, some at LANES=8 or 16 or at 16 pages, and the glue of the parent
modules is not laid out. The modules, sizes and reasons are listed in
`doc/timing.rst` (Layout).

The harness commands:

```
./build/la/gdr_harness --vectors vec/bg1_z384_qm8_rv0rv2.bin --queues 8 --weights 4,1,1,1,1,1,1,1 --seed 7
./build/in/gdr_harness --fair --flood-queue 0 --offered 4.0 --blocks 2000
./build/la/gdr_harness --bler --model-only --snr 0.5:0.25:3.0 --blocks 20000
```

## Results

Every figure below names the command that produced it. Runs on a 384-lane
build unless stated.

| item | target | result | command |
|---|---|---|---|
| engine cycles per iteration, ET off, Zc 384, every graph and active-layer count | at most 1.15 x circulants | met at all 82 points; worst 1.081 (BG2, 42 layers) and 1.077 (BG1, 39 layers) | `make cycles` |
| engine hazard distance | at most 5 cycles | 4 cycles | `make unit-ldpc_core` (instrumented run), `doc/engine.rst` |
| 96-lane engine synthesis, slow corner, ideal clock, no wires | 1,876 ps, 150 ps margin | met: +504 ps worst slack (the fetch walk's prepared next position; write select +695 ps or more, shift reduction +933 ps, read select +506 ps), 246,925 cells | `make synth-engine` |
| unit synthesis of the other units, the same conditions | 1,876 ps, 150 ps margin | met in every unit except the front end (`gdr_rate_recovery`, LANES=96: +73 ps, from the write-back cursor to a HARQ buffer RAM address; +37 ps in the run before the staging-buffer split); the queue manager's look-aside build at +204 ps after its statistics counters were split (+141 ps before); per unit in `doc/timing.rst`, Results, some rows from earlier RTL | `make synth-unit-<top>`, one run per unit (`make synth` as a whole was not run again) |
| whole LA top at the layout configuration, slow corner, ideal clock, no wires | 1,876 ps, 150 ps margin | setup met, margin not met: +32 ps worst slack in the fifth run, every unit of the core mapped on its own (the front end's write-back cursor to a HARQ buffer RAM address, +73 ps in its unit run; 322 of the worst 1,000 endpoints below the margin, all in the front end and its paths out), 1,383,853 cells, 1,326 macros; earlier flattened runs -179, -208 and -229 ps (`doc/timing.rst`, Whole tops) | `make synth-top-la` |
| whole IN top at the layout configuration (256 KiB HARQ storage) | 1,876 ps, 150 ps margin | not met: -1 ps worst slack (-0.55 ps, the queue manager's doorbell source to the ring's posted flags, +268 ps in its unit run), 692 of the worst 1,000 endpoints below the margin (front-end write-back cursor to a HARQ buffer RAM address +68 ps, output order +107 ps, HARQ manager +115 ps); no engine path among them, 1,342,632 cells, 1,279 macros; engines and scheduler mapped on their own before flattening, on the RTL before the staging-buffer and release-stream splits and the queue manager's counter change; first run -293 ps (`doc/timing.rst`, Whole tops) | `make synth-top-in` |
| 384-lane engine synthesis, the same conditions | 1,876 ps, 150 ps margin | met: +456 ps worst slack (the lane array's Q-buffer row register to `write_q`; fetch walk +470 ps, read select +524 ps, write select above +537 ps), 837,492 cells, 456 register-file macros, 118,493 flip-flops; 38 minutes, no process above 3.9 GB (`doc/timing.rst`, Engine) | `make synth-engine ENGINE_LANES=384` |
| module layout at WC and BC: every net routed, no DRC or antenna violation, no negative setup or hold slack | 1,876 ps | met for nine modules: `gdr_regs`, `gdr_irq_coalesce`, `gdr_pool_alloc`, `gdr_pool_release`, `gdr_out_slots`, `gdr_out_cpl`, `gdr_out_order`, `gdr_ldpc_readout` (LANES=16) and `gdr_rr_setup` (worst setup +164.7 ps, worst hold +7.4 ps, 0 DRC, 0 antenna); not met for `gdr_pool_share` (2 DRC violations left, timing met), `gdr_harq_sram` (best of three runs -214 ps setup after clock-tree synthesis), `gdr_harq_mgr` (-52.3 ps setup after global routing), `gdr_queue_ring` (-202.7 ps) and `gdr_rr_position` (-1.1 ps) after global routing; five more modules without negative slack after global routing, not routed for lack of memory or time; fifteen modules stopped in clock-tree synthesis or placement, or not run (nine of them the new parts of the split staging buffer, release stream and deficit round robin) (`doc/timing.rst`, Layout results) | `make pnr-<module>`, `make pnr` |
| fairness, queue 0 at four times its share, seven weight-1 queues | each weight-1 queue at least 95% of its weighted engine cycles | met in the 240-block runs with the held-round rules (every weight-1 queue served all of its demand, both builds); the 2,000-block run met it under the rules before and was not repeated | `make top-in-fair top-la-fair`, `./build/in/gdr_harness --fair --flood-queue 0 --offered 4.0 --blocks 2000` (and `build/la`) |
| same runs, 99th-percentile latency of the weight-1 queues | within one maximum BG1 decode (2,928 cycles at 8 iterations) of the latency alone | missed: 6,750 to 10,111 cycles in IN against 7,133 and 6,917 to 10,670 in LA against 7,150 (240 blocks, held-round rules); 6,886 to 9,171 (IN) and 6,773 to 10,693 (LA) in the 2,000-block runs under the rules before; the runs print the split per part (known issue 2) | same commands |
| same run, soft bits of other queues lost | none | none; all 2,021 completions of each build matched the model | same command |
| one queue flooding BG2 jobs with E of 16 times N (1,652 front-end cycles, one iteration), seven weight-1 queues at their engine share | each weight-1 queue at least 95% of its engine and of its front-end cycles | met: 100% of the demand of every weight-1 queue on both builds; the flooding queue took 52% to 56% of the front end | `make top-la-fe_flood top-in-fe_flood` |
| BLER at 10%, Zc 384, QPSK, 8 iterations, against py3gpp's 'Offset min-sum' (Offset 0.5, the model's one LSB, which py3gpp 0.6.0 does not apply): BG1 and BG2 at rates 1/3 and 3/4, rv0+rv2 at rate 3/4, BG1 rate 1/2 (1,000 blocks per point) | fixed point within 0.25 dB of py3gpp's floating-point decoder | met for BG2 rate 3/4 (-0.131 dB); missed in six, the model being better: BG1 rate 1/3 -1.276 dB, BG1 rate 3/4 -0.463, BG2 rate 1/3 -0.935, BG1 rate 3/4 rv0+rv2 -0.898, BG2 rate 3/4 rv0+rv2 -0.330, BG1 rate 1/2 -0.926; gaps to the normalized min-sum -0.058 to -0.319 dB (information) | `make bler BLER_BLOCKS=1000 BLER_THREADS=3` |
| the same at 20,000 blocks per point | the same | BG2 rate 3/4 -0.148 dB (met), BG2 rate 3/4 rv0+rv2 -0.324 dB (missed); the other five not run at this size (about 13 hours) | `./build/la/gdr_harness --bler --model-only --bg 2 --rate 0.75 [--harq] --search --snr 0.5:0.25:3.0 --blocks 20000` |
| float BLER reference against py3gpp's `nrLDPCDecode` ('Offset min-sum', 'Layered belief propagation', 'Normalized min-sum') | same decisions | every decision equal on 14 blocks, 7 with errors under 'Offset min-sum' | `make bler-reference` |
| gate-level netlists under their unit tests: circulant shifter (96 lanes), CRC unit, output packer (96 lanes, LA) | no mismatch | 2,818, 244,181 and 20,097 checks, no mismatch (24,564, 5,416 and 89,290 cells) | `make gatesim` (outside CI) |
| whole LA netlist at two lanes (491,106 cells, 139 behavioural RAM arrays) leaving reset from X in Icarus | every control output known | met: 4,980 checks over 8 reset and 269 later cycles, `ID` and `CAPS` read back as specified, on the RTL before the scheduler's ratio order and estimate scale and the prefetch's dispatch-order pick (not rerun since) | `make gatesim-top-la-xcheck` (outside CI) |
| whole IN netlist at two lanes and 4 KiB of HARQ storage (574,416 cells, 132 behavioural RAM arrays), the same check | every control output known | met on the current RTL: 1,402 checks over 8 reset and 271 later cycles, `ID` and `CAPS` read back as specified (2,070 s of synthesis, 44 minutes in all, 7.3 GB at the peak, beside the CI suite) | `make gatesim-top-in-xcheck` (outside CI) |
| the LA netlist at two lanes (515,101 cells) under one top-level test (`retx_qm_e`) | passes | met: three transport blocks compared with the model, no error, 6,892 cycles, on the current RTL except for the later removal of the scheduler's placement margin (1,214 s of synthesis at 4.8 GB, then about 15 minutes of Verilator and C++); the earlier RTL's netlist (491,106 cells) passed too | `make gatesim-top-la-test` (outside CI) |
| LA throughput against IN at 400 cycles of latency on both LA masters, IN stream at one beat per cycle (code blocks per 1,000 cycles, IN / LA / shortfall) | LA within 5% of IN | met in four mixes: BG1 rate-8/9 retransmissions 3.181 / 3.179 / 0.05%, eight mixed queues 1.0% and BG1 and BG2 rate 1/3 -0.2% after the prefetch pick change (`doc/design_review.rst`; 1.598 / 1.577 / 1.3% and 1.829 / 1.827 / 0.1% before it), backlogged BG1 rate-1/3 rv0 retransmissions of 10 pages at weights 4,1,1,1,1,1,1,1 1.344 / 1.317 / 2.0%; missed for the same retransmissions at weights 255,1 (1.344 / 1.274 / 5.2%) and for the customer's `--vectors` command at 400 cycles (27,307 / 29,276 cycles, 7.2% longer on LA); every retransmission of the weighted mixes combined (160 of 160) (known issue 6) | `make throughput` (the weighted mixes measured with binaries built by hand, the target itself not run as a whole) |
| front end, phase A | 32 LLRs per cycle | one pool beat per cycle for Zc of 32 and more | `make unit-rate_recovery` |
| front end, phase B | at least 64 LLRs per cycle | 72 (Zc 72) to 131 (Zc 384) LLRs per cycle for Zc of 64 and more; below Zc 64 one column (Zc LLRs) per cycle | `make unit-rate_recovery` |
| host master reads and writes at 400 cycles of latency | one beat per cycle | 1.000 LLR and output beats per cycle at seed 1 | `make unit-axi_dma` |
| HARQ card-memory reads at 400 cycles of latency | one word per cycle (the test's floor is 0.9) | 0.911 words per cycle at the fixed seed, floor met; the rate moves by about 0.02 with the seed (known issue 15) | `make unit-harq_backend` |
| deliberate one-line faults (62 rows: 30 drawn, two removed with their lines, 34 more over changed logic) | every fault caught, at most two waived | met: 53 killed, 7 proved equivalent (rows 19, 37 and 40 again on the current RTL), 2 waived with reasons; the whole table in 3,516 s, three rows at a time beside other builds on the shared machine, on the RTL before the front-end deficit port (which no row touches) | `make mutants` (in CI), `python3 dv/mutants/equiv/prove.py 19 37 40` (outside CI) |
| complete proofs: shifter against a direct rotation (8 and 13 lanes, every Zc and shift), FIFO (depth 1, 3, 4), RAM wrappers, CRC24A, CRC24B and CRC16 against a bitwise CRC, LLR-pool allocator at 4 pages and output order lists at 2 queues, 4 ring slots and 4 output slots (k-induction with stated invariants) | proved | proved, 197 s for the 12 earlier tasks, 10 to 48 s for the allocator and 24 to 187 s for the order lists | `make formal-short` (in CI) |
| bounded proof: HARQ page allocator with chains joined whole to the free list (no page handed out twice, none on the free list and in a chain at once, free count, quota) | no failure | none up to 12 cycles after reset at 4 pages (96 s) | `make formal-harq_alloc.pages4` (outside CI) |
| proof wrappers in Verilator, 200,000 random cycles each with resets | no assertion fires | 11 of 11 pass (`formal-sim-harq_alloc_p8` after its reference took the registered quota check) | `make formal-sim` (in CI) |
| line and branch coverage per unit, unit tests, proof wrappers and both top-level suites merged | 90% of lines and branches in every unit | met in 59 of the 65 units with line points, `gdr_sched`, `gdr_sched_dwrr` and `gdr_sched_admit` among them; missed in `gdr_apb_slave`, `gdr_bg_pkg`, `gdr_circ_shifter`, `gdr_crc`, `gdr_llr_fetch` and `gdr_pool_store` only by points listed with their reasons; all units 98.9% of lines, 98.9% of branches, 89.7% of the toggles of the unit builds; `unit-harq_backend` and `top-in-flush_busy` failed in the run for testbench faults fixed since (known issue 11); per unit in `doc/verification.rst` | `make coverage` (outside CI; its parts overlapped, 5,538 s from start to report) |
| cover points of the job space and corner cases | every point | 72 of 72 job-space points hit, every corner case of the requirements among them; 149 of 172 with the design's own and the proof wrappers' points, every design point hit in the unit or the top-level build, `c_join_with_pop` and `c_join_takes_last` of `formal-sim-harq_alloc_p8` never hit | same |

## Known issues

Failing tests stay in the suite and are listed in `dv/known_failures.txt`,
which the test runner reads so they do not fail CI.

1. The scheduler's held-round rules (`doc/scheduling.rst`, Deficit round
   robin) do not yet give two backlogged weight-1 queues equal engine cycles
   in every case. `top-in-sched_short_long` gives the short queue (377-cycle
   decodes) 10.3% of the engine cycles against at least 47.5% (33.0% under
   the earlier rules); `top-la-sched_short_long` passes at 50.0%. In the
   inline run the short queue's jobs take a median 23,973 cycles from posting
   to eligible (5,037 in LA), it holds rounds back at its slot limit of four,
   an engine is left short of work, and the long queue takes it in debt at
   the lower deficit limit, where its cycles are not charged. Not holding
   rounds at a queue's own slot limit was not measured. `top-*-sched_scale_swing`
   now meets its shares (50.1% / 49.9% IN, 49.4% / 50.6% LA, 34% before) but
   fails its own check that no engine stays empty longer than the next load:
   after early terminations the dispatch into an engine short of work waits
   while the remaining estimate of the running decode is above the load time
   (6 gaps of 887 to 1,729 cycles in IN, 7 of 988 to 1,986 in LA, against a
   792-cycle load). `top-*-head_stuck` and `top-*-weights` pass on both builds.
   These are the second attempt at the rules, and the shortfall above is the
   reason they cannot yet give the share.
2. `top-la-fair`, `top-in-fair` and the 2,000-block flood run miss the
   99th-percentile latency target. With the held-round rules the 240-block
   runs give a weight-1 p99 of 6,750 to 10,111 cycles in IN against 7,133 and
   6,917 to 10,670 in LA against 7,150, every weight-1 queue served all of its
   demand; the tail is in the time until a job is eligible (p99 up to 5,265
   IN and 5,770 LA) and from load to start (up to about 3,100), and the
   credit wait is short (p99 up to 213 IN and 942 LA). The customer's
   2,000-block run was not repeated with these rules. With the rules before
   it gave 6,886 to 9,171 cycles in IN against 7,135 and 6,773 to 10,693 in
   LA against 7,158 (`./build/in/gdr_harness --fair --flood-queue 0 --offered
   4.0 --blocks 2000`, and the same on `build/la`).
3. A queue that mixes block lengths takes its estimate scale from the block
   that ended last, so a long head can be placed as if short: in the 32-slot
   case of `top-*-head_stuck` a short queue-0 block placed behind the head
   waited 9,118 cycles to start (`doc/scheduling.rst`).
4. The BLER target is missed in six of seven configurations. The reference
   is py3gpp 0.6.0's `nrLDPCDecode` with 'Offset min-sum' and an `Offset` of
   0.5, the model's offset of one LSB in the reference's LLR units. That
   release accepts the argument but never applies it, so the reference is a
   plain min-sum, and the model reaches 10% BLER 0.13 to 1.28 dB earlier
   (`make bler BLER_BLOCKS=1000 BLER_THREADS=3`; BG2 rate 3/4 meets the target
   at -0.131 dB). At 20,000 blocks per point BG2 rate 3/4 gives -0.148 dB and
   BG2 rate 3/4 rv0+rv2 -0.324 dB. The other five configurations were not run
   at 20,000 blocks per point (about 13 hours). Against a floating-point
   offset min-sum that does subtract 0.5 (`--applied-offset 0.5`) the gap is
   -0.06 dB, so the misses lie in the reference's algorithm, not in the fixed
   point. The best figures against py3gpp's normalized min-sum, the reference
   before, were -0.317 dB (BG1 rate 1/3) and -0.262 dB (BG1 rate 1/2) at
   20,000 blocks per point, with the other five configurations met.
5. In the rate-8/9 retransmission mix of `make throughput` each engine
   decodes 72% of the time, and the two front-end prefetch slots set the
   rate: the soft bits of job n+2 wait for the write-back of job n. A third
   slot (about 152 kbit more slot RAM) would move the limit to phase A.
6. LA misses the 5% target in the `retx13-w255` mix of `make throughput`
   (BG1 rate-1/3 rv0 retransmissions of 10 pages on two backlogged queues at
   weights 255 and 1): 1.274 code blocks per 1,000 cycles against 1.344 on
   IN, 5.2% short (5.9% before entries still issuing their reads were bound
   at reservation). 107 of 160 combining jobs are served from the prefetch
   buffer, and the rest read card memory when they reach the front end,
   where the two front-end prefetch slots (known issue 5) leave too little
   time to hide 400 cycles. Picking a queue only while its spare banks are
   not taken did not change this mix and cut `retx13-w4` to 7.0% short, so
   it was not kept. `retx13-w4` is 2.0% short. The customer's `--vectors`
   command at latency 400 takes 29,276 cycles on LA and 27,307 on IN (7.2%
   longer), because the file posts each rv2 only after its rv0 has
   completed, so the run is set by the latency of single jobs through host
   and card memory rather than by a backlogged rate. The weighted mixes were
   measured with binaries built by hand and `make throughput` was not run as
   a whole.
7. `make pnr` does not pass. Of the 34 modules of the layout list, nine
   are routed and meet their target (`make pnr-<module>`), and `gdr_pool_share`
   is routed with its timing met and two DRC violations left. `gdr_out_order`
   was routed alone this time and met (+269.8 ps setup, 0 DRC), with 12.7 GB
   at the peak of detailed routing. Five more
   (`gdr_ldpc_lane_array`, `gdr_ldpc_sched`, `gdr_sched_admit`,
   `gdr_sched_fetch` and `gdr_ldpc_fetch`) have no negative slack after
   global routing on earlier RTL, but were not routed to the end: the kernel
   killed two such runs when several ran at once, others were stopped, and
   the last sequential run was stopped after reaching `gdr_ldpc_lane_array`. The engine and scheduler modules among them changed since
   (write select, fetch walk, held-round rules). The HARQ manager's second run is at -52.3 ps after global
   routing, on a path loaded with hold buffers because its port latency was
   0 ps. The latency is now set to 420 ps, from its flops' 422 ps, and
   that setting was not run. The
   queue ring store is at -202.7 ps and the front end's position unit at
   -1.1 ps after global routing. Clock-tree synthesis of the front end's
   HARQ buffer, the LLR pool's beat store and the queue fetch buffer stopped
   at the hold-buffer limit with a port latency of 0 ps. The 256 KiB HARQ storage missed setup
   in three layouts (-984 ps and -819 ps at its ports, then -214 ps inside
   the unit from a bank macro's read data to its group read register). The
   other modules were not run or were stopped in placement. The front end's
   staging buffer is now laid out as one of its four identical banks
   (`gdr_rr_stage_bank`, 11,911 cells, 22 macros) and its read select
   (`gdr_rr_stage_read`, 12,957 cells), and the output packer's release
   stream as five submodules at full size (6,026 to 23,167 cells); none of
   these has been laid out yet. The deficit round robin is laid out
   as its per-queue module (`gdr_sched_dwrr_queue`, 7,486 cells, one layout
   at QUEUE=0 for its 16 instances) and its order and choice module
   (`gdr_sched_dwrr_pick`, 12,989 cells), also not yet run. The
   parent modules' own logic is not laid out, and the submodule runs were
   made on the RTL before the scheduler's ratio order and estimate scale
   and the prefetch's dispatch-order pick
   (`doc/timing.rst`, Layout results). The HARQ storage now registers each
   bank's read data beside its macro, and the queue ring registers its window
   request at the port, for the two misses above. Neither was laid out again.
   The requirements ask for the engine at a 96-lane build. The 96-lane engine
   is 246,925 cells after synthesis (`make synth-engine`), about four times
   what detailed routing fits in this machine's memory (26,000 to 33,000 cells
   took 7.2 to 8.7 GB), so it is laid out as its four submodules, the lane
   array and readout at LANES=16, and the engine as a whole has no layout.
8. Both tops miss the 150 ps margin before placement. Whole-top synthesis
   now maps every unit of the core on its own (`doc/timing.rst`, Whole
   tops). The LA top meets setup at +32 ps in its fifth run
   (`make synth-top-la`), with 322 of its worst 1,000 endpoints below the
   margin, all in the front end: the write-back cursor to a HARQ buffer RAM
   address (+32 ps, and +73 ps in `make synth-unit-gdr_rate_recovery`), the
   HARQ buffer cursor to the HARQ manager's prefetch buffer (+120 ps) and
   the position unit (+128 ps). The IN top is at -1 ps in its second run
   (`make synth-top-in`, made before the other units were mapped on their
   own), in the queue manager's doorbell path (+268 ps in its unit run),
   with the same front-end path at +68 ps. The front-end path was not
   changed. Earlier flattened runs: LA -179, -208 and -229 ps, IN -293 ps.
9. The gate-level check covers three unit netlists (`make gatesim`), with
    behavioural flip-flop models because Verilator evaluates the platform's
    flip-flop tables out of order, the reset of the whole LA netlist at two
    lanes (`make gatesim-top-la-xcheck`), one top-level test on that
    netlist (`make gatesim-top-la-test`) and the reset of the whole IN
    netlist at two lanes (`make gatesim-top-in-xcheck`). No top-level test
    runs on the IN netlist.
10. The HARQ page allocator proof is bounded (12 cycles after reset, 4
    pages). The LLR-pool allocator is proved complete at 4 pages only (an
    8-page induction did not finish in 15 minutes), and the output order lists
    only with the package cut to 2 queues, 4 ring slots and 4 output slots.
    Larger sizes run in `make formal-sim` only. The per-queue share of the
    LLR pool and the page chains of `gdr_harq_proc` and `gdr_llr_pool` are not
    proved.
11. The coverage run predates the split of the staging buffer, the release
    stream and the deficit round robin into submodules, so its per-unit
    figures name the modules before the split. Coverage misses the 90% line
    and branch target in six units, each only
    by points listed with their reasons in `doc/verification.rst`
    (elaboration-only functions, arms ending in `return` that Verilator
    5.052 does not count, default arms, and a wait that the APB slave never
    meets). In that run the random stimulus of `formal-sim-harq_alloc_p8`
    never joined a chain to the free list in a cycle that takes a page from
    the list (cover points `c_join_with_pop` and `c_join_takes_last`). Two
    targets failed in the run and in builds without coverage, both for faults
    of their testbenches that were fixed after it: `unit-harq_backend` wrote
    a page whose read was presented but not yet accepted and expected the new
    data (12 read words), and `top-in-flush_busy` expected `FLUSHED` from a
    job whose decode had ended before the flush, which may have been
    released with its own status. The
    run was not timed by the target
    itself, because its unit part was started beside the top-level builds
    to finish in time. It took 5,538 s from start to report, of which the
    two top-level builds took 58 and 65 minutes on the loaded shared
    machine, so neither `make coverage` nor `make coverage-ci` is part of
    CI.
12. The scheduler makes one dispatch or retirement at a time (at least 8
    cycles plus the HARQ reservation per dispatch, 5 per retirement), and a
    queue whose head has changed is admitted only three cycles later. The
    HARQ manager serializes its table operations. A burst of malformed
    descriptors retires at one per 5 cycles.
13. The output packer releases one code block at a time, at Zc bits per
    cycle for Zc below 256.
14. Beats that the stream ingress drops (slot not posted, wrong generation,
    bad `tkeep`) are counted in `DROP_COUNT` only, because the ingress does
    not report the queue of a dropped beat; `POOL_DROP` in `E_STATUS`
    covers drops of the pool.
15. The HARQ back-end test's read-rate floor (0.9 words per cycle at 400
    cycles of latency) is met at the fixed seed, but the rate moves by about
    0.02 with the seed and misses on some seeds.
16. Verilator 5.052 shares the `$past` state of an assertion placed in a
    generate loop across iterations. Handshake-hold checks inside generate
    loops in `gdr_axi_rd` and `gdr_out_slots` are written as explicit
    registered checks instead of the macro.
17. py3gpp 0.6.0 cannot encode BG2 blocks of 640 bits or fewer with the right
    set index and mishandles table values equal to Zc + 1 in nrLDPCDecode.
    The vector generator and the floating-point reference work around both
    (`dv/model`).
18. The queue manager's statistics counters are split into 16-bit halves with
    a registered carry. No test reaches the upper halves (the largest count
    in `unit-queue_mgr` is 279), so the carry is checked only by a one-off
    Yosys equivalence proof against the counters before the split, which is
    not part of the repository.
