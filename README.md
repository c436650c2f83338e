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

## Layout

| folder | contents |
|---|---|
| `rtl/` | RTL and the file lists `gdr_la.f` and `gdr_in.f` |
| `dv/` | unit testbenches, the C++ reference model, the harness, test cases |
| `doc/` | specification |
| `syn/` | synthesis and timing scripts |
| `sw/` | register header |
| `scripts/` | table generator, layer-order chooser, vector generator, test runner, mutant runner |

## Build and test

Verilator 5.052, slang, Yosys with `read_slang`, g++ and Python 3 with
py3gpp 0.6.0 (`pip install py3gpp==0.6.0`) are needed.

```
make ci                      # the CI test command: lint, elab, unit tests and both top-level suites
make test VARIANT=la         # unit tests and the LA top-level suite (VARIANT=in for IN)
make lint                    # Verilator -Wall and slang on both builds
make elab                    # Yosys elaboration of both builds
make vectors                 # py3gpp-encoded vectors into vec/
make cycles                  # engine cycles per iteration against 1.15 times the circulants
make schedule                # layer-order report of the cycle model
make mutants                 # deliberate one-line RTL faults against their unit tests
```

The harness commands:

```
./build/la/gdr_harness --vectors vec/bg1_z384_qm8_rv0rv2.bin --queues 8 --weights 4,1,1,1,1,1,1,1 --seed 7
./build/in/gdr_harness --fair --flood-queue 0 --offered 4.0 --blocks 2000
./build/la/gdr_harness --bler --model-only --snr 0.5:0.25:3.0 --blocks 20000
```

## Results

RESULTS

## Known issues

KNOWN
