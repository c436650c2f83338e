Overview
========

Gondar-LDPC decodes 5G NR uplink shared-channel code blocks for up to 16
tenants. Software posts one descriptor per code block on one of 16 queues.
The block fetches and checks the descriptor, brings the job's LLRs on chip,
chooses a queue by weighted deficit round robin, recovers the circular
buffer, combines it with the stored HARQ soft bits, decodes it on one of two
layered LDPC engines, checks the code-block and transport-block CRCs, and
returns the decoded transport block and one completion per descriptor, in
submission order for each queue.

.. code-block:: text

    descriptors            LLRs (LA: host DMA, IN: stream)        HARQ soft bits
         |                          |                                  ^ |
   +-----v---------+       +--------v---------+              +--------+-v-------+
   | gdr_regs      |       | gdr_llr_pool     |              | gdr_harq_mgr     |
   | gdr_queue_mgr |       | chains, shares   |              | pages, chains,   |
   +-----+---------+       +--------+---------+              | quotas, prefetch |
         |                          |                        +--------+---------+
   +-----v---------+       +--------v-----------------------------+   |
   | gdr_job_parser|       | gdr_rate_recovery                    |<--+
   +-----+---------+       | phase A staging, phase B combine     |
         |                 +----+------------------------+--------+
   +-----v---------+  dispatch  |  bank loads            |  bank loads
   | gdr_sched     +----------->+                        |
   | DWRR, admit   |   +--------v---------+     +--------v---------+
   +---------------+   | gdr_ldpc_core 0  |     | gdr_ldpc_core 1  |
                       | 3 banks, shifter |     | (identical)      |
                       +--------+---------+     +--------+---------+
                                | hard decisions         |
                       +--------v------------------------v---------+
                       | gdr_out_packer, gdr_crc: slots, order,     |
                       | CRC, desegmentation, completions           |
                       +--------------------------------------------+

Builds
------

The look-aside build (``gdr_top_la``) adds an AXI4-Lite slave, a 256-bit AXI4
master to host memory for descriptors, LLRs, decoded bits and completions,
and a second 256-bit AXI4 master to card memory for the HARQ soft bits. The
inline build (``gdr_top_in``) adds an APB slave, a 256-bit AXI4-Stream input
for LLRs, a 256-bit AXI4-Stream output for decoded transport blocks, and 2 MiB
of HARQ storage on chip in 16 banks. The whole subsystem runs on one clock,
with a target of 533 MHz on ASAP7.

Units
-----

.. list-table::
   :header-rows: 1

   * - module
     - function
   * - ``gdr_regs``, ``gdr_axil_slave``, ``gdr_apb_slave``
     - register file with the error status, and bus adapters
   * - ``gdr_queue_mgr``
     - descriptor and completion rings, doorbells, flush, statistics and
       interrupts
   * - ``gdr_job_parser``
     - descriptor checks, k0 and the block geometry
   * - ``gdr_sched``
     - weighted deficit round robin, reservation of banks, output slots and
       HARQ pages, start choice
   * - ``gdr_llr_pool``, ``gdr_llr_fetch``, ``gdr_stream_ingress``
     - on-chip store of LLRs of jobs not yet dispatched, filled by the host
       fetch (LA) or the input stream (IN)
   * - ``gdr_rate_recovery``
     - de-interleaving, de-selection, repeat accumulation, HARQ combining and
       bank loading
   * - ``gdr_harq_mgr``, ``gdr_harq_sram``, ``gdr_harq_axi``
     - HARQ page allocator, process table, prefetch and write-back, storage
   * - ``gdr_circ_shifter``, ``gdr_ldpc_core``
     - cyclic shifter and the layered offset min-sum engine, twice
   * - ``gdr_crc``, ``gdr_out_packer``, ``gdr_stream_egress``
     - CRC checks, output slots, reorder, desegmentation, completions and the
       output stream
   * - ``gdr_axi_rd``, ``gdr_axi_wr``
     - burst engines of the host master (LA)
   * - ``gdr_ram_1p``, ``gdr_ram_1r1w``, ``gdr_fifo``, ``gdr_rst_sync``
     - wrappers; the RAMs map to ASAP7 macros when ``GDR_ASAP7_MACROS`` is
       defined and to arrays otherwise
