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
* IN: LLRs of many jobs interleaved beat by beat in beats of any size from 1
  to 32 LLRs, generation checks on late beats, per-queue pool shares;
* LA: descriptor and LLR fetch, output and completion writes, HARQ in card
  memory, error responses on every master and on single beats of a
  descriptor read, completion rings down to one entry;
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

Verilator 5.052, slang, Verible, Yosys with `read_slang`, SymbiYosys with Yices and Bitwuzla,
g++ and Python 3 with py3gpp 0.6.0, NumPy and SciPy
(`pip install py3gpp==0.6.0 numpy scipy`) are needed. `make synth` and
`make gatesim` also need the ASAP7 platform of the OpenROAD flow under
`$FLOW_HOME`, and `make gatesim-top` needs Icarus Verilog as well.

```
make ci                      # the CI command: lint, elab, unit and top-level tests, complete proofs, proof wrappers, mutants
make test VARIANT=la         # unit tests and the LA top-level suite (VARIANT=in for IN)
make lint                    # Verilator -Wall and slang on both builds, and Verible format check of rtl/
make elab                    # Yosys elaboration of both builds
make vectors                 # py3gpp-encoded vectors into vec/
make cycles                  # engine cycles per iteration against 1.15 times the circulants
make schedule                # layer-order report of the cycle model
make mutants                 # deliberate one-line RTL faults against their unit tests
make throughput              # LA against IN at 400 cycles of latency, five job mixes
make bler                    # BLER of the model against the float reference, every target configuration, resumed from doc/bler_points_<blocks>.txt
make gatesim                 # unit netlists for ASAP7 under their unit tests
make gatesim-top             # both tops at two lanes: reset from X in Icarus, one harness test on LA
make pnr                     # layout of every unit by the OpenROAD flow ($FLOW_HOME), outside CI
make pnr-harq_sram           # layout of one unit
make pnr-latency-harq_sram   # clock insertion delay of one unit, from a tree without timing repair
make formal                  # SymbiYosys proofs (make formal-short: the complete proofs only)
make formal-sim              # the proof wrappers in Verilator on random stimulus
make coverage                # merged line, branch, toggle and cover-point coverage, per unit
make coverage-ci             # the same without toggles and flood runs, three targets at a time
```

`make pnr` lays out one module at a time from one configuration
(`syn/pnr/config.mk`) and one SDC (`syn/pnr/constraint.sdc`). The register
file, the HARQ storage (256 KiB, as asked), the HARQ manager (two job
contexts, 64 pages), the host bus slaves and masters, the LLR fetch and the
stream ports are laid out whole. The engine, the front end, the LLR pool,
the scheduler, the output packer and the queue manager keep most of their
size whatever their parameters, so they are laid out as their submodules,
some at LANES=8 or 16 or at 16 pages, and the glue of the parent modules is
not laid out. The queue fetch and the LLR pool's share check are laid out in
both builds (`make pnr-queue_fetch_la` and `make pnr-pool_share_la` for
look-aside). The job parser is laid out as its two parts
(`gdr_job_parser_front` and `gdr_job_parser_back`), because no parameter
brings it under 40,000 cells. The engine is not laid out whole at the 96-lane build that the requirements
name (known issue 20). Each unit's ports are timed against its own clock-tree
delay where `make pnr-latency-<unit>` has measured it, and against an ideal
clock otherwise (known issue 7). The modules, sizes and reasons are listed
in `doc/timing.rst` (Layout).

The harness commands:

```
./build/la/gdr_harness --vectors vec/bg1_z384_qm8_rv0rv2.bin --queues 8 --weights 4,1,1,1,1,1,1,1 --seed 7
./build/in/gdr_harness --fair --flood-queue 0 --offered 4.0 --blocks 2000
./build/la/gdr_harness --bler --model-only --snr 0.5:0.25:3.0 --blocks 20000
```

## Results

Every figure below names the command that produced it. Runs are on a
384-lane build unless stated.

| item | target | result | command |
|---|---|---|---|
| lint of both builds | Verilator -Wall and slang clean, every waiver with a reason | clean on both builds: no Verilator warning, slang 0 errors and 0 warnings. Of the 5 waivers of `dv/lint/waivers.vlt` and the 86 `lint_off` comments in `rtl/` (48 `SYNCASYNCNET`, 27 `PINCONNECTEMPTY`, 11 `UNUSEDSIGNAL`), each with a reason | `make lint` (36 s) |
| Yosys elaboration of both builds | no unintended latch, combinational loop, undriven or multiply driven net | met: no latch cell, and `check -assert` after flattening reports 0 problems in both builds. The slang front end warns 107 times (LA) and 101 times (IN), each time for a variable declared inside an `always_ff` block ("asynchronous load value missing") | `make elab` (3 min 54 s, two jobs) |
| RTL formatting | formatted with Verible | met: every one of the 81 files of `rtl/` passes `verible-verilog-format --verify` with the default options (the project has no options file) | `make lint-format` (part of `make lint` and CI) |
| RTL rules and house style | one module per file, split past about 600 lines of logic, one port or statement per line, ports connected by name, named widths, fields and states, control state reset, RAMs, clock gates and synchronizers behind wrappers, concurrent assertions on handshakes, FIFOs and invariants, no loop that searches a RAM and no divide operator on signals. Prefix `gdr_`, `_i`/`_o` ports, `_d`/`_q` registers, packed structs and enums from packages, active-low asynchronous reset, assertion macros in each module | not measured. Only the Verible format, lint and elaboration rows above are checked by a target, because no standard tool checks the other rules and home-made lint tools are out of scope | none |
| test suite in CI | self-checking unit and top-level tests, directed and random on fixed seeds, with backpressure, errors and reset under traffic, from random initial state, with assertions on, measuring the stated targets. Every target passes or is listed in `dv/known_failures.txt` with the checks it misses | 189 targets: `lint-la`, `lint-in`, `lint-format`, `elab-la`, `elab-in`, `mutants`, 28 unit targets (the model self-test among them), `harness-selftest`, `bler-reference`, `bler-smoke`, 62 top-level tests on LA and 61 on IN, 16 complete proofs and 13 proof wrappers. Five are listed as known failures, each for one measured check (`top-la-fair` and `top-in-fair` for `p99_latency`, `top-in-sched_short_long_ordered` for `share`, `top-la-sched_scale_swing` and `top-in-sched_scale_swing` for `engine_gap`, known issues 1, 2 and 19). The test runner fails a listed target on any other failure, and a scoreboard mismatch planted in a copy failed `top-in-fair` (`doc/verification.rst`, Known failures). All five were reported as known failures with only their listed misses on this RTL. The last local `.ci/run` on a clean clone with an empty `HOME` passed the other 184 and the nine builds that come first ("193 passed, 0 failed"), with the five known failures reported with only their listed misses. The top-level models start from random state (`+verilator+rand+reset+2`) with assertions on (`doc/verification.rst`, Harness). The throughput target, the 2,000-block flood run and the full BLER matrix are measured outside CI (`doc/verification.rst`, Throughput and Not in CI) | `make ci` |
| CI time | ten minutes for lint, test and elab, half an hour with coverage, formal and mutants | half-hour aim met for the suite as it stands, but coverage is not part of CI (known issue 22): the last local `.ci/run` on a clean clone took 1,557 s (206 passed, the five listed known failures reported with only their listed misses), of which `make mutants` took 1,356 s for 83 rows, two rows at a time through a compiler cache, beside the rest of the suite and a layout run. The ten-minute aim was not timed. lint and elab took 9 and 8 s and 63 and 64 s per build in that run | `.ci/run` |
| deliberate one-line faults | 30 one-line RTL faults on lines drawn once with shuf across the units, half in control logic, kept in one table of old text, new text and catching test. Every survivor gets a new test or is proved equivalent by eqy or mcy, at most two waived, each with a reason | met: 83 rows (28 of the first draw of 30, two having left with their lines, and 55 added over changed logic, 51 in control and 32 in data). 74 killed, 9 survive their tests, of which 7 are proved equivalent (rows 3, 4, 11, 19, 20, 37 and 40, row 4 at 96 lanes only) and 2 are waived with reasons (rows 1 and 22). None open. The whole table passed in 1,356 s inside the last local `.ci/run`, two rows at a time through a compiler cache (`dv/mutants/README.rst`) | `make mutants` (in CI), `python3 dv/mutants/equiv/prove.py 19 37 40` (outside CI) |
| complete proofs: shifter against a direct rotation (8 and 13 lanes, every Zc and shift), FIFO (depth 1, 3, 4), RAM wrappers, CRC24A, CRC24B and CRC16 against a bitwise CRC, LLR-pool allocator at 4 pages, output order lists at 2 queues, 4 ring slots and 4 output slots (k-induction with stated invariants), LLR-pool share of both builds at 2 queues against shadow counts (PDR) | proved by SymbiYosys at small sizes | proved, 197 s for the 12 earlier tasks, 10 to 48 s for the allocator, 24 to 187 s for the order lists, 2.7 s and 11.4 s for the share | `make formal-short` (in CI) |
| bounded proof: HARQ page allocator with chains joined whole to the free list (no page handed out twice, none on the free list and in a chain at once, free count, quota of the decision cycle with quotas changing in any cycle) | no failure, the depth stated | none up to 12 cycles after reset at 4 pages (20 s) | `make formal-harq_alloc.pages4` (outside CI) |
| proof wrappers in Verilator, 200,000 random cycles each with resets | every property also written as concurrent SVA and run in Verilator, no assertion fires | 13 of 13 pass, the share wrappers at 16 queues (`formal-sim-harq_alloc_p8` after its reference took the registered quota check) | `make formal-sim` (in CI) |
| line and branch coverage per unit, unit tests, proof wrappers and both top-level suites merged | 90% of the RTL's lines and branches, every exclusion with a reason | met in 59 of the 65 units with line points, `gdr_sched`, `gdr_sched_dwrr` and `gdr_sched_admit` among them; missed in `gdr_apb_slave`, `gdr_bg_pkg`, `gdr_circ_shifter`, `gdr_crc`, `gdr_llr_fetch` and `gdr_pool_store` only by the points listed for each with their reasons (the report fails a unit that misses more line and branch points than its row lists); all units 98.9% of lines, 98.9% of branches, 89.7% of the toggles of the unit builds; `unit-harq_backend` and `top-in-flush_busy` failed in the run for testbench faults fixed since (known issue 11); per unit in `doc/verification.rst` | `make coverage` (outside CI; its parts overlapped, 5,538 s from start to report) |
| cover points of the job space and corner cases | every cover point of the test plan | 72 of 72 job-space points hit, every corner case of the requirements among them; 149 of 172 with the design's own and the proof wrappers' points, every design point hit in the unit or the top-level build, `c_join_with_pop` and `c_join_takes_last` of `formal-sim-harq_alloc_p8` never hit in that run, and hit 69 and 8 times at seed 1 once the wrapper's stimulus was shaped (`doc/verification.rst`, Coverage results) | same |
| decoded bits and iteration counts against the C++ transaction-level model | bit-exact in decoded bits and iteration count | the scoreboard compares the iterations and flags of every `OK` completion and the bytes of every transport block whose code blocks are all `OK` (`doc/verification.rst`, Scoreboard), and `unit-ldpc_core` compares decoded bits and iterations at 384 and 96 lanes (`doc/engine.rst`, Measured results). No known failure is a mismatch, because the test runner excuses a listed target only when it missed its named measured checks and failed no data check (`doc/verification.rst`, Known failures). Every top-level target was run on this RTL in the last local `.ci/run` (seed 1 and the seeded variants): 60 of 62 pass on LA and 58 of 61 on IN, and the five that fail are the known failures, all on shares, engine gaps or latency, with every completion matching the model | `make test VARIANT=la`, `make test VARIANT=in`, `make top-<variant>-<test>` |
| every accepted descriptor completes exactly once, in order, on its own queue | holds in every test | checked in every top-level test, where each completion is matched to the oldest job of its queue (`doc/verification.rst`, Scoreboard). Proved for the output order lists at 2 queues, 4 ring slots and 4 output slots (complete proofs above) | `make test`, `make formal-short` |
| no page in two chains, no queue above its quota | holds in every test | no failure in the bounded proof (12 cycles at 4 pages, above). `unit-harq_mgr` checks that no page is in two chains at 64, 1,024 and 8,192 pages (`doc/harq.rst`, Unit tests) and passed on this RTL with 4,668,404 to 4,728,836 checks per size and no mismatch, and at `HARQ_MGR_SEED` 1 to 12, and in every top-level test a HARQ-stored flag that takes a queue beyond its quota fails the test (`doc/verification.rst`, Scoreboard). The page chains have no complete proof (known issue 10) | `make formal-harq_alloc.pages4`, `make unit-harq_mgr`, `make test` |
| rate recovery against py3gpp's `nrRateRecoverLDPC` | matches py3gpp's | met at Ncb = N: the model self-test compares the recovered circular buffer of five block sizes at every Qm and rv and four values of E (0.3 to 4.3 times the transmitted span) with py3gpp at every position, the inputs reduced to 6 bits first (1,319 checks of the self-test, no failure). Not measured for a limited buffer, because py3gpp 0.6.0 rate-matches and recovers only at Ncb = N (`doc/vectors.rst`, Files). The RTL is compared with the model by `unit-rate_recovery` and every top-level test | `make unit-model` |
| corner case: rv3 with E above Ncb and filler positions inside the window | passes against the model | passes on both builds (seed 1): Ncb of 27 Zc (BG1) and 12.5 Zc (BG2), rv3 with E of 1.5 and 2.5 times the transmitted span and fillers inside the window (`doc/verification.rst`, Top-level tests) | `make top-la-limited_buffer top-in-limited_buffer` |
| corner case: a retransmission with a different Qm or E than the first | passes against the model | passes on both builds (seed 1): rv0, rv2 and rv3 of one process with Qm 6, 2 and 8 and three values of E | `make top-la-retx_qm_e top-in-retx_qm_e` |
| corner case: a queue flushed while its blocks are in both engines and one HARQ prefetch is pending | passes against the model | passes on both builds (seed 1). The flush took effect with both engines on queue 0 and a prefetch pending (ahead of dispatch in LA), and 8 (LA) and 6 (IN) of queue 0's 18 completions were `FLUSHED`, and every descriptor that reached the parser completed once | `make top-la-flush_busy top-in-flush_busy` |
| corner case: a transport block finishing in reverse order whose last block fails its CRC | passes against the model | passes on both builds (seed 1). The last code block of each transport block finished first, on the other engine (BG1 blocks in the order 1, 2, 0, BG2 in the order 1, 0), and its CRC24B and the transport block's CRC24A failed as the model gives | `make top-la-tb_reverse top-in-tb_reverse` |
| corner case: a retransmission that needs more pages than remain in its quota | passes against the model | passes on both builds (seed 1): a two-block transport block whose quota holds one block, and its retransmission, with the second block refused as the model gives | `make top-la-harq_quota top-in-harq_quota` |
| reset (one clock, one reset `rst_ni`) | the reset tested alone, in mid-traffic, and with an access in the first cycle after it ends. No port accepts a transfer while the logic behind it is in reset | met on both builds: `reset_traffic` passes at seed 1 and with backpressure (`_s2`). A register write started in the first cycle after release was accepted and read back, and in IN a beat sent in that cycle was taken and counted as dropped. The bus models of every test fail any valid or ready during reset and in the two cycles after it (`doc/verification.rst`, Bus models). In the seed sweep `reset_traffic` passed at seeds 3 to 12 with two option sets per build (`doc/verification.rst`, Seed sweep) | `make top-la-reset_traffic top-in-reset_traffic`, `make top-la-reset_traffic_s2 top-in-reset_traffic_s2` |
| engine cycles per iteration (the difference between decodes of six and two iterations, divided by four), ET off, Zc 384, every graph and active-layer count | with early termination off, at most 1.15 times the nonzero circulants of the active layers, counted from the base-graph table | met at all 82 points; worst 1.081 (BG2, 42 layers) and 1.077 (BG1, 39 layers). The top-level test `iteration_cycles` gives 1.013 to 1.074 at its four points (both builds). `make cycles` on this RTL gave the same 82 points and worst ratios in 90 s | `make cycles` |
| engine hazard distance | at most 5 cycles | 4 cycles | `make unit-ldpc_core` (instrumented run), `doc/engine.rst` |
| fairness, queue 0 at four times its share, seven weight-1 queues | over 2,000 code blocks, each weight-1 queue at least 95% of its weighted engine cycles | met in the 240-block runs with the held-round rules (every weight-1 queue served all of its demand, both builds); the 2,000-block run met it under the rules before and was not repeated. A run of `make top-la-fair top-in-fair` on this RTL again served every weight-1 queue all of its demand | `make top-in-fair top-la-fair`, `./build/in/gdr_harness --fair --flood-queue 0 --offered 4.0 --blocks 2000` (and `build/la`) |
| same runs, 99th-percentile latency of the weight-1 queues | within one maximum BG1 decode (2,928 cycles at 8 iterations) of its latency when running alone | missed: 6,750 to 10,111 cycles in IN against 7,133 and 6,917 to 10,670 in LA against 7,150 (240 blocks, held-round rules); 6,886 to 9,171 (IN) and 6,773 to 10,693 (LA) in the 2,000-block runs under the rules before; the runs print the split per part (known issue 2). The same runs on this RTL gave 6,761 to 10,125 cycles in IN against 7,146 and 6,752 to 9,717 in LA against 7,153 | same commands |
| same run, soft bits of other queues lost | none ever lost | none; all 2,021 completions of each build matched the model. Every completion of the 240-block runs on this RTL was `OK` and matched the model | same command |
| one queue flooding BG2 jobs with E of 16 times N (1,652 front-end cycles, one iteration), seven weight-1 queues at their engine share | each weight-1 queue at least 95% of its engine and of its front-end cycles | met: 100% of the demand of every weight-1 queue on both builds; the flooding queue took 52% to 56% of the front end | `make top-la-fe_flood top-in-fe_flood` |
| BLER at 10%, Zc 384, QPSK, 8 iterations, against py3gpp's 'Offset min-sum' with its Offset of 0.5 (the argument's default and the model's one LSB) applied in the check-node update, where py3gpp 0.6.0 drops it: BG1 and BG2 at rates 1/3 and 3/4, rv0+rv2 at rate 3/4, BG1 rate 1/2 (1,000 blocks per point) | at 10% BLER on AWGN and equal iterations, the fixed-point model within 0.25 dB of py3gpp's floating-point decoder | met in all seven: BG1 rate 1/3 -0.064 dB, BG1 rate 3/4 -0.046, BG2 rate 1/3 -0.047, BG2 rate 3/4 +0.010, BG1 rate 3/4 rv0+rv2 -0.068, BG2 rate 3/4 rv0+rv2 -0.043, BG1 rate 1/2 -0.063. For information, over fixed Es/N0 ranges the normalized min-sum needs 0.058 to 0.319 dB more than the model and plain min-sum, which py3gpp 0.6.0 runs for 'Offset min-sum', 0.131 to 1.276 dB more (`doc/verification.rst`, BLER) | `make bler BLER_BLOCKS=1000 BLER_THREADS=3`, and for the information gaps `./build/la/gdr_harness --bler --model-only --bg B --rate R [--harq] --snr FIRST:0.25:LAST --blocks 1000 --threads 3 --points doc/bler_points_1000.txt` (points in `doc/bler_points_1000.txt`) |
| the same at 20,000 blocks per point | the same | met in all seven: BG1 rate 1/3 -0.070 dB, BG1 rate 3/4 -0.052 dB, BG2 rate 1/3 -0.071 dB, BG2 rate 3/4 +0.014 dB, BG1 rate 3/4 rv0+rv2 -0.067 dB, BG2 rate 3/4 rv0+rv2 -0.043 dB, BG1 rate 1/2 -0.077 dB (`doc/verification.rst`, BLER) | `make bler BLER_THREADS=3 BLER_OPTIONS=--target-only` (the customer's command with the point record and without the information decoders; points in `doc/bler_points_20000.txt`) |
| float BLER reference against py3gpp's `nrLDPCDecode` ('Offset min-sum' with the offset patched in at run time and as installed, 'Layered belief propagation', 'Normalized min-sum') | same decisions | every decision equal on 14 blocks, 6 with errors in the reference and 13 with a decision changed by the offset | `make bler-reference` |
| LA throughput against IN at 400 cycles of latency on both LA masters, IN stream at one beat per cycle (code blocks per 1,000 cycles, IN / LA / shortfall) | LA within 5% of IN | met in six mixes: `retx89` 3.181 / 3.179 / 0.1%, `rate13` 1.706 / 1.676 / 1.8%, `mixed` 1.597 / 1.583 / 0.9%, `retx13-w4` 1.343 / 1.305 / 2.8%, `retx13-w255` 1.346 / 1.338 / 0.6%, `retx89-w255` 3.181 / 3.181 / 0.0%. Missed in `retx89-w4` (3.237 / 2.352 / 27.3%). The customer's `--vectors` command takes 5.2% longer on LA (27,939 / 29,381 cycles). Every retransmission of the four weighted mixes combined (160 of 160 in each) (known issues 5 and 6, `doc/verification.rst`, Throughput) | `make throughput` (outside CI) |
| front end, phase A | 32 LLRs per cycle | one pool beat per cycle for Zc of 32 and more | `make unit-rate_recovery` |
| front end, phase B | at least 64 LLRs per cycle | 72 (Zc 72) to 131 (Zc 384) LLRs per cycle for Zc of 64 and more; below Zc 64 one column (Zc LLRs) per cycle | `make unit-rate_recovery` |
| HARQ write-back | one word per cycle | not measured on its own. The front end sends at most one word per cycle (`doc/frontend.rst`, Write-back) | none |
| host master reads and writes at 400 cycles of latency | one beat per cycle | 1.000 LLR and output beats per cycle at seed 1 | `make unit-axi_dma` |
| LA HARQ master to card memory at 400 cycles of latency | 16 reads and 16 writes outstanding, enough to hide 400 cycles at the needed HARQ rate (one word per cycle, the test's floor 0.9) | met: at most 16 read and 16 write bursts are outstanding, the test checks the limits on every burst, and the read rate is set by the 16 reads (`doc/harq.rst`, AXI back end and Unit tests). Whole-page reads, the only reads the manager makes, give 1.000 words per cycle with the HARQ base on a 1 KiB boundary (every burst 32 beats, 41 seeds) and 0.970 at the fixed seed with a base 0x5A0 past one. The test's mix of partial-page reads gives 0.904 at the fixed seed, floor met, and 0.882 to 0.942 over seeds 0 to 40 (known issue 15) | `make unit-harq_backend`, `HARQ_BACKEND_SEED=<n>` for the other seeds |
| output | 256 bits per cycle | not measured. The release stream reads one slot column per cycle, so it reaches 256 bits per cycle only for Zc of 256 and above (known issue 13) | none |
| storage of the plan | posterior banks 3 x 68 x 384 x 8 bits per engine, staging buffer 2 x 25,344 x 6 bits, LLR pool 8,192 x 192 bits, output slots 32 x 8,448 bits | built as planned for the posterior banks (three of 68 words of LANES x 8 bits) and the output slots (32 of 22 columns of LANES bits). The LLR pool has 512 pages of 64 beats (32,768 x 192 bits), and the staging buffer keeps exact 11-bit sums (`doc/llr_pool.rst`, Storage, `doc/frontend.rst`, Phase A) | none (sizes of the specification) |
| fixed point | channel and HARQ LLRs of 6 bits, posterior LLRs of 8 bits, check messages stored compressed as min1, min2, index and signs | built so: 6-bit channel and HARQ LLRs and 8-bit posteriors (`doc/datapath.rst`, Fixed point), and a check-memory word per lane of two 5-bit magnitudes, the position of min1 and 19 signs (`doc/engine.rst`, Check memory and Q buffer). The model uses the same formats, and every top-level test compares with it | none (formats of the specification) |
| IN input stream of 32 8-bit LLRs per 256-bit beat | well above what two engines consume at rate 8/9 | missed: in the inline `retx89` run (rate 8/9, 4 iterations, early termination off) two engines consume 37.7 LLRs per cycle, above the stream's 32, and 35.4 with each load added to its decode. Only 4 iterations were measured. The ingress is ready in every cycle outside reset, since the stream source of the inline tests fails the test otherwise (`doc/verification.rst`, Bus models), so it takes 32 LLRs per cycle (known issue 5, `doc/verification.rst`, Throughput) | `make throughput` (outside CI) |
| IN HARQ storage | 2 MiB of on-chip SRAM in 16 banks | built so: `HARQ_BYTES` is 2,097,152 by default (`doc/interface.rst`, Parameters), held in 16 banks of one-port RAM (`doc/harq.rst`, SRAM back end). `unit-harq_sram` passes at 128 and 1,024 pages (2 MiB) on this RTL, with 246,145 and 245,770 checks and no mismatch. The whole-top synthesis and the layout use 256 KiB, and 2 MiB was not synthesized (known issue 21) | `make unit-harq_sram` |
| full-size design (384 lanes, 2 MiB of HARQ storage) synthesized and timed | synthesized and timed at 533 MHz (1,876 ps) by `make synth` | not run: `make synth` runs the units at reduced sizes (`doc/timing.rst`, Results) and was not run again as a whole. The tops were synthesized at the layout configuration (96 lanes, 256 KiB) and the engine alone at 384 lanes (rows below, known issue 21) | `make synth` |
| 96-lane engine synthesis, slow corner, ideal clock, no wires | 533 MHz (1,876 ps), with 150 ps left for layout | met: +504 ps worst slack (the fetch walk's prepared next position; write select +695 ps or more, shift reduction +933 ps, read select +506 ps), 246,925 cells | `make synth-engine` |
| 384-lane engine synthesis, the same conditions | 533 MHz (1,876 ps), with 150 ps left for layout | met: +456 ps worst slack (the lane array's Q-buffer row register to `write_q`; fetch walk +470 ps, read select +524 ps, write select above +537 ps), 837,492 cells, 456 register-file macros, 118,493 flip-flops; 38 minutes, no process above 3.9 GB (`doc/timing.rst`, Engine) | `make synth-engine ENGINE_LANES=384` |
| unit synthesis of the other units, the same conditions | 533 MHz (1,876 ps), with 150 ps left for layout | met in every unit: the front end (`gdr_rate_recovery`, LANES=96) at +209 ps after its write-back, converter and position paths were shortened (+73 ps before), the queue manager's look-aside build at +317 ps, the scheduler's at +207 ps and the HARQ manager at +260 ps on the current RTL; per unit in `doc/timing.rst`, Results, some rows from earlier RTL | `make synth-unit-<top>`, one run per unit (`make synth` as a whole was not run again) |
| whole LA top at the layout configuration, slow corner, ideal clock, no wires | 533 MHz (1,876 ps), with 150 ps left for layout | setup met, margin not met: +32 ps worst slack in the fifth run, every unit of the core mapped on its own (the front end's write-back cursor to a HARQ buffer RAM address, +73 ps in its unit run; 322 of the worst 1,000 endpoints below the margin, all in the front end and its paths out), 1,383,853 cells, 1,326 macros; earlier flattened runs -179, -208 and -229 ps (`doc/timing.rst`, Whole tops) | `make synth-top-la` |
| whole IN top at the layout configuration (256 KiB HARQ storage) | 533 MHz (1,876 ps), with 150 ps left for layout | not met: -1 ps worst slack (-0.55 ps, the queue manager's doorbell source to the ring's posted flags, +268 ps in its unit run), 692 of the worst 1,000 endpoints below the margin (front-end write-back cursor to a HARQ buffer RAM address +68 ps, output order +107 ps, HARQ manager +115 ps); no engine path among them, 1,342,632 cells, 1,279 macros; engines and scheduler mapped on their own before flattening, on the RTL before the staging-buffer and release-stream splits and the queue manager's counter change; first run -293 ps (`doc/timing.rst`, Whole tops) | `make synth-top-in` |
| module layout at WC and BC | every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners, at 533 MHz (1,876 ps) | met for 26 of the 47 modules of `make pnr`. Fourteen were laid out with the port latency of their own clock tree: `gdr_apb_slave` (58 ps), `gdr_axil_slave` (90 ps), `gdr_stream_egress` (152 ps), `gdr_axi_wr` (215 ps), `gdr_harq_axi` (163 ps), `gdr_stream_ingress` (119 ps), `gdr_axi_rd` (160 ps), `gdr_sched_dwrr_queue` (QUEUE=0, 126 ps), `gdr_llr_fetch` (184 ps), `gdr_pool_pack` (191 ps), `gdr_job_parser_front` (248 ps), `gdr_job_parser_back` (194 ps), `gdr_queue_fetch` at INLINE=0 (152 ps) and `gdr_pool_store` (238 ps). Over these the worst setup slack is +146.7 ps (`gdr_llr_fetch`) and the worst hold slack +7.3 ps (`gdr_axi_wr` at BC), with 0 DRC and 0 antenna violations. The other 12 met modules were laid out against an ideal clock at their ports (0 ps of port latency): `gdr_regs`, `gdr_irq_coalesce`, `gdr_pool_alloc`, `gdr_pool_release`, `gdr_out_slots`, `gdr_out_cpl`, `gdr_out_order`, `gdr_out_deseg_ctrl`, `gdr_out_deseg_crc`, `gdr_out_deseg_beat`, `gdr_ldpc_readout` (LANES=16) and `gdr_rr_setup` (worst setup +164.7 ps, worst hold +7.4 ps, 0 DRC, 0 antenna). Their setup margins exceed the tree delays measured for four of them (40 to 316 ps), but their hold margins do not, so hold at their outputs is not shown. Not met: `gdr_pool_share` at INLINE=1 and `gdr_sched_dwrr_pick` (2 DRC violations left in each, timing met, worst setup +94.8 ps in `gdr_sched_dwrr_pick`), the look-aside `gdr_pool_share` (first run at 340 ps: -122.1 ps setup at WC on its request-to-take path and -46.4 ps hold at BC), `gdr_harq_sram` (best of three runs -214 ps setup after clock-tree synthesis), `gdr_harq_mgr` (-52.3 ps setup after global routing), `gdr_queue_ring` (-202.7 ps) and `gdr_rr_position` (-1.1 ps) after global routing. Five more modules have no negative slack after global routing and were not routed for lack of memory or time, three were stopped in clock-tree synthesis or placement and six not run (`gdr_rr_deinterleave`, `gdr_rr_combine`, `gdr_rr_stage_bank`, `gdr_rr_stage_read`, `gdr_out_deseg_carry`, `gdr_out_gather`). `gdr_sched_admit` and `gdr_harq_mgr` changed after their last runs (`doc/timing.rst`, Layout results) | `make pnr-<module>`, `make pnr` |
| layout configuration | `make pnr` unit by unit from one config and one SDC, the engine at a 96-lane build, HARQ SRAM at 256 KiB, the README saying which | one configuration (`syn/pnr/config.mk`) and one SDC (`syn/pnr/constraint.sdc`). The HARQ storage is laid out whole at 256 KiB. The engine is laid out as its four submodules, two of them at LANES=16, and not at 96 lanes (known issue 20). The job parser is laid out as its two parts (28,275 and 16,076 cells), because no parameter brings it under 40,000 cells. The queue fetch and the LLR pool's share check have a look-aside run each (`queue_fetch_la`, `pool_share_la`). The modules and sizes are listed in `doc/timing.rst`, Sizes, and under Build and test above | `make pnr` |
| layout constraints | the stated clock, separate minimum and maximum delays on all ports, every timing exception with a reason | met in the SDC, not in every run: a 1,876 ps clock, and a maximum external delay of 375 ps and a minimum of 94 ps on every input and output, reset included. The port delays refer to a virtual clock that carries the unit's own insertion delay (`GDR_IO_LATENCY_<unit>` in `syn/pnr/config.mk`, from `make pnr-latency-<unit>`), for the reason given in `doc/timing.rst`, Flow settings. That delay is set for `gdr_harq_sram`, `gdr_harq_mgr` and the 14 units met with it (known issue 7), and it was set for the runs of the look-aside `gdr_pool_share` (340 ps) and the first run of `gdr_pool_store` (381 ps), which missed. Every other unit was laid out at 0 ps, that is, against an ideal clock at its ports, which overstates the setup slack of each input path and the hold slack of each output path by the tree delay of the flop at its inner end. The SDC has no false or multicycle path. The synthesis runs leave paths from `rst_ni` untimed, because the reset is not buffered before placement (`doc/timing.rst`, Conditions) | `make pnr-<module>` (the flow reads `syn/pnr/constraint.sdc`), `make pnr-latency-<module>` |
| gate-level netlists under their unit tests: circulant shifter (96 lanes), CRC unit, output packer (96 lanes, LA) | no mismatch | 2,818, 244,181 and 20,097 checks, no mismatch (24,564, 5,416 and 89,290 cells) | `make gatesim` (outside CI) |
| whole LA netlist at two lanes leaving reset from X in Icarus | every control output known | met on the RTL before the LLR-pool release fix, with the version 1.0 `ID`: 4,980 checks over 8 reset and 269 later cycles, `ID` (0x47445210) and `CAPS` read back as specified (575,825 cells and 7.3 GB at the peak in the run before the front end's timing change, which gave the same checks) | `make gatesim-top-la-xcheck` (outside CI) |
| whole IN netlist at two lanes and 4 KiB of HARQ storage (573,102 cells, 132 behavioural RAM arrays), the same check | every control output known | met on the RTL before the front end's timing change, with the version 1.0 `ID`: 1,402 checks over 8 reset and 271 later cycles, `ID` (0x47445210) and `CAPS` read back as specified (1,365 s of synthesis, 31 minutes in all, 7.3 GB at the peak) | `make gatesim-top-in-xcheck` (outside CI) |
| the LA netlist at two lanes (575,551 cells) under one top-level test (`retx_qm_e`) | passes | met on the RTL before the LLR-pool release fix: three transport blocks compared with the model, no error, 6,892 cycles (1,217 s of synthesis, 486 s of Verilator, 36 minutes in all, 5.0 GB at the peak) | `make gatesim-top-la-test` (outside CI) |
| deliverable | one IP repository with `rtl/` and its `.f` file lists, `dv/`, `doc/` in reStructuredText with `doc/interface.rst`, `syn/`, a register header, a Makefile and a README with block diagram, features and measured results | present: `rtl/gdr_la.f` and `rtl/gdr_in.f`, `dv/` with the project's own test inputs in `dv/tests/cases/`, `doc/interface.rst`, `syn/`, `sw/gdr_regs.h`, `Makefile` and this README. There is no `dv/tests/fixtures/`, because no test input is taken from elsewhere | none (repository contents) |
| design review | `doc/design_review.rst` keeps a table of the failing case, its severity, the fix or the reason for none, and the covering test or run | 45 findings, each with these columns and a status. Two are open (R4-3 and R6-1), three are fixed in part or not verified in full (R3-1, R3-2 and R3-7), and the covering run of R6-8 has not been made since its change | none (document) |

## Known issues

Failing tests stay in the suite and are listed in `dv/known_failures.txt`
with the checks they miss and the reason. The test runner does not fail CI
on a listed target that missed only those checks, and fails it on any other
failure.

1. `top-in-sched_short_long_ordered` gives the short queue 10.3% of the
   engine cycles against at least 47.5%. With the LLRs of whole jobs in
   posting order its head waits behind long jobs at the start, and the long
   queue then dispatches at the lower limit of its deficit, where its cycles
   are not charged, while the short queue holds credit at its slot limit
   (`doc/verification.rst`, Latency split).
2. `top-la-fair`, `top-in-fair` and the last 2,000-block flood run miss the
   99th-percentile latency target (weight-1 queues up to 10,125 cycles in IN
   against 7,146 and up to 9,717 in LA against 7,153), because jobs wait long
   to become eligible and from load to start (`doc/scheduling.rst`, Measured
   latency under a flood).
3. A queue that mixes block lengths takes its estimate scale from the block
   that ended last, so a long head can be placed as if short, and a short
   block of `top-*-head_stuck` (which passes) waited 9,118 cycles behind it
   (`doc/scheduling.rst`, Measured shares).
4. The plain and normalized min-sum, kept in the BLER run for information,
   were left out of the 20,000-block matrix (`--target-only`) to save two of
   its three floating-point decodes per block, so their gaps are measured at
   1,000 blocks per point only (`doc/verification.rst`, BLER).
5. In the rate-8/9 mixes of `make throughput`, LA is 27.3% short of IN in
   `retx89-w4`, and the cause has not been analysed. In the inline `retx89`
   run at 4 iterations two engines consume 37.7 LLRs per cycle, above the
   inline stream's 32, because a decode of the 8,720 LLRs of a job takes 463
   cycles. In `retx89` the two prefetch slots of the front end set the rate
   (each engine decodes 72% of the time), because the soft bits of job n+2
   wait for the write-back of job n, and LA meets the target there
   (`doc/verification.rst`, Throughput).
6. The customer's `--vectors` command takes 5.2% longer on LA than on IN,
   because it posts each rv2 only after its rv0 has completed, so it follows
   the latency of single jobs through host and card memory
   (`doc/verification.rst`, Throughput).
7. `make pnr` does not pass. Of its 47 modules, 26 are routed and met.
   Fourteen of them were laid out with the port latency of their own clock
   tree. The other 12 were laid out against an ideal clock at their ports,
   and their worst hold slack (+7.4 to +39.3 ps) is below the tree delay
   measured for four of them (40 to 316 ps), so hold at their outputs is not
   shown. `gdr_pool_share` at INLINE=1 and `gdr_sched_dwrr_pick` are routed
   with two DRC violations each, the look-aside `gdr_pool_share` misses
   setup by 122.1 ps and hold at BC by 46.4 ps in its first run,
   `gdr_harq_sram` (-214 ps), `gdr_queue_ring` (-202.7 ps) and
   `gdr_harq_mgr` (-52.3 ps) miss setup in runs made before their fixes,
   `gdr_rr_position` misses by 1.1 ps in a run made before its segment
   pieces were summed in parallel, and 14 were stopped or not run, because
   detailed routing of the larger modules takes 7 to 16 GB and runs one at a
   time for up to two hours. `gdr_sched_admit` and `gdr_harq_mgr` changed
   after their last runs (`doc/timing.rst`, Layout results).
8. Both tops miss the 150 ps margin before placement, LA at +32 ps and IN at
   -1 ps, in runs made before the front end's write-back, converter and
   position paths were shortened (its unit run is now at +209 ps from +73
   ps) and before the LLR-pool release fix (its unit run at +549 ps), because a whole-top run takes 86 minutes or more and was not
   repeated since (`doc/timing.rst`, Whole tops and Results).
9. Gate-level simulation covers three unit netlists and both tops at two
   lanes only, no top-level test runs on the IN netlist, and the top runs
   were last made before the LLR-pool release fix (IN also before the front
   end's timing change). Each top run
   takes 20 to 45 minutes and up to 7.3 GB, so these runs are made by hand
   outside CI (`doc/verification.rst`, Gate-level simulation).
10. The proofs are small or bounded (HARQ page allocator 12 cycles at 4
    pages, LLR-pool allocator 4 pages, order lists and LLR-pool share 2
    queues), because larger and unbounded runs did not finish in 15 to 20
    minutes, and the page chains have no proof, so the share proof takes its
    page and splice events from the specification (`doc/verification.rst`,
    Formal proofs).
11. The coverage run was not repeated after the staging-buffer,
    release-stream and deficit-round-robin splits, the statistics counter
    change and the LLR-pool release fix.
    Six units miss 90% only by points listed with their reasons, and two
    cover points of `formal-sim-harq_alloc_p8` were never hit, because its
    stimulus never joined a chain in a cycle that took a page from the free
    list (`doc/verification.rst`, Coverage results).
12. The scheduler makes one dispatch or retirement at a time (at least 8 and
    5 cycles, so malformed descriptors retire at one per 5 cycles) and admits
    a changed head three cycles later, which is far below the front end's
    time per job, and the HARQ manager serves its table operations one at a
    time (`doc/scheduling.rst`, Admission, and `doc/harq.rst`, Operation
    order).
13. The output packer releases one code block at a time, at Zc bits per cycle
    for Zc below 256, because the slot memory is read one column per cycle
    (`doc/output.rst`, Release stream).
14. Beats that the stream ingress drops are counted in `DROP_COUNT` only,
    because the ingress does not report the queue of a dropped beat
    (`doc/llr_pool.rst`, Drops).
15. The look-aside HARQ master reads one word per cycle at 400 cycles of
    latency only when the HARQ base sits on a 1 KiB boundary, because a page
    that crosses a 4 KiB boundary takes three bursts (0.970 at the fixed seed
    otherwise). The test's partial-page reads, which the manager never makes,
    miss their 0.9 floor on 15 of 41 seeds (`doc/harq.rst`, AXI back end and
    Unit tests).
16. The handshake-hold checks inside generate loops of `gdr_axi_rd` and
    `gdr_out_slots` are registered checks instead of the assertion macro,
    because Verilator 5.052 shares `$past` state across generate iterations
    (`doc/verification.rst`, Harness).
17. The vector generator and the floating-point reference work around three
    faults of py3gpp 0.6.0: the set index of BG2 blocks of 640 bits or fewer,
    edges whose table value equals Zc + 1, and the `Offset` of 'Offset
    min-sum', which `nrLDPCDecode` never applies. The BLER reference and its
    check against py3gpp subtract the offset of 0.5 from both minima of a row
    themselves, the check by patching a copy of `nrLDPCDecode` at run time
    (`doc/vectors.rst`, Files, and `doc/verification.rst`, BLER).
18. The statistics counters are read across their 16-bit carries only at the
    queue manager (`unit-queue_mgr-stats_carry`), not through the register
    file, and the event counters are never taken to their wrap at 2^32,
    because a top-level test would need 65,536 completions per crossing
    (`doc/queues.rst`, Statistics).
19. `top-la-sched_scale_swing` and `top-in-sched_scale_swing` meet their
    shares but leave an engine empty for up to 1,729 cycles against a
    792-cycle load, because after an early termination the dispatch into an
    engine short of work waits while the running decode's remaining estimate
    is above the load time (`doc/scheduling.rst`, Measured shares).
20. The engine is laid out as its four submodules, two of them at LANES=16,
    and not at the 96-lane build that the requirements name, because the
    96-lane engine is 246,925 cells, about four times what detailed routing
    fits in the machine's memory (`doc/timing.rst`, Layout results).
21. The full-size design (384 lanes, 2 MiB of HARQ storage) has not been
    synthesized as a whole, because one top at the layout configuration
    (96 lanes) already takes 86 to 139 minutes and up to 7.3 GB
    (`doc/timing.rst`, Whole tops).
22. CI leaves coverage out, because the instrumented top-level builds take
    23 to 65 minutes, and `make mutants` already takes 1,356 s of the 1,557 s
    of a local `.ci/run` (`doc/verification.rst`, Coverage results). The
    ten-minute aim of lint, test and elab was not timed.
23. The random top-level test keeps at most one transport block per queue in
    flight and makes 24 transmissions per run. A sweep of 971 runs at new
    seeds (random, flush and reset_traffic, both builds, 25.9 million cycles
    with other flush and HARQ tests) found no design fault. `random_deep`
    keeps up to 32 jobs in flight per queue on four to six queues, but gives
    each HARQ process one transmission at a time, never flushes or resets
    under the backlog, and was run at seeds 1 to 6 only
    (`doc/verification.rst`, Seed sweep).
24. Some checks run on few cases. In every run of `flush_flag` in CI all
    twelve jobs complete `FLUSHED`, so its checks of jobs released before
    the flush ran only in a trial with shorter decodes. `harq_free_flush`
    places a queue-1 reservation inside the chain free only at some seeds
    and options. The queue manager's unit test checks that each completion
    write comes from its modelled write stage but not that the stage offers
    it at once (`doc/verification.rst`, Top-level tests and Queue manager
    unit test).
25. Two targets of the requirements are not measured: rate recovery against
    py3gpp for a limited buffer, because py3gpp 0.6.0 recovers only at
    Ncb = N, and the house-style rules beyond format, lint and elaboration,
    because no tool of the flow checks them.
26. Two findings of the design review are open (R4-3, the LLR-pool share
    against the sizing table, and R6-1, rounds held at a queue's own slot
    limit) and three are fixed in part or not verified in full
    (`doc/design_review.rst`).
27. `top-in-quantum_cut` passed on the RTL before the charged deficit limits
    were changed as well, at seeds 1 to 7, because its random `QUANTUM`,
    `FE_QUANTUM` and weight writes never met a charge in the cycle after a
    cut on the inline build. The inline case is shown by
    `unit-sched-limit_change` alone, which failed on that RTL in both builds
    (`doc/verification.rst`, Top-level tests).
28. `top-la-config_writes` and `top-in-config_writes` pass seed 1 on a copy
    of the RTL from before admission was withheld after a slot-limit or
    enable write and before the HARQ quota was compared in the decision
    cycle. Their register writes were not seen to meet the one-cycle
    windows of those races. The races are shown by
    `unit-sched-slot_limit_change` and `unit-harq_mgr-quota_change` alone,
    which fail on that RTL (`doc/verification.rst`, Top-level tests).
