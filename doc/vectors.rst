Test vectors
============

``make vectors`` runs ``scripts/gen_vectors.py``, which writes the vector
files into ``vec/``. Each file holds transport blocks encoded with py3gpp's
LDPC encoder and rate matcher, sent over AWGN and quantised to the 8-bit
input LLRs of the block. The harness posts the descriptors of a file on its
queues and checks the decoded bytes and completions against the reference
model. The payload bits in the file are the transmitted data, so the
harness can also count block errors.

Every field is little-endian. A file is a 32-byte header followed by records
of whole 32-bit words. A transport-block record precedes the job records of
all its transmissions.

Header
------

.. list-table::
   :header-rows: 1

   * - offset
     - bytes
     - field
   * - 0
     - 8
     - magic, ``GDRVEC1`` and a zero byte
   * - 8
     - 4
     - format version, 1
   * - 12
     - 4
     - number of records
   * - 16
     - 4
     - number of job records
   * - 20
     - 4
     - number of transport-block records
   * - 24
     - 8
     - generator seed

Every record starts with its type and its length in bytes, the length
including these two words and the zero padding at the end.

Transport-block record
----------------------

.. list-table::
   :header-rows: 1

   * - offset
     - bytes
     - field
   * - 0
     - 4
     - type, 1
   * - 4
     - 4
     - record length
   * - 8
     - 4
     - transport-block identifier, unique in the file
   * - 12
     - 4
     - transport block size A
   * - 16
     - 4
     - code-block count C
   * - 20
     - 4
     - base graph, 1 or 2
   * - 24
     - ceil(A / 8)
     - payload, bit i of the transport block in bit 7 - (i mod 8) of byte
       floor(i / 8), without CRC

Job record
----------

.. list-table::
   :header-rows: 1

   * - offset
     - bytes
     - field
   * - 0
     - 4
     - type, 2
   * - 4
     - 4
     - record length
   * - 8
     - 4
     - transport-block identifier
   * - 12
     - 4
     - transmission number, 0 for the first
   * - 16
     - 4
     - Es/N0 of the channel in thousandths of a dB, signed
   * - 20
     - 4
     - reserved, zero
   * - 24
     - 64
     - descriptor in the layout of :doc:`interface`
   * - 88
     - E
     - input LLRs, one signed byte each, in transmission order

The descriptor carries the job number in the file as its tag, the HARQ
process number, a new-data indicator of zero, HARQ and early termination
enabled, an iteration limit of 20, and zero addresses and generation. The
harness may rewrite the tag, process number, new-data indicator, iteration
limit, generation and addresses. All jobs of one transport-block identifier
must be posted on one queue in file order, because later transmissions
combine with the soft bits of earlier ones.

LLRs
----

Channel LLRs are max-log values of the Gray constellation of TS 38.211
section 5.1 at unit symbol energy, positive for bit value zero. They are
multiplied by 2, rounded to the nearest integer and clamped to -127 to 127,
so one LSB is half a natural-log unit. The C++ BLER sweep uses the same
scale. Byte i of the LLR field is LLR r(i) of the rate-matched sequence of
TS 38.212 section 5.4.2.2, before de-interleaving.

Files
-----

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``bg1_z384_qm8_rv0rv2.bin``
     - four transport blocks of 25,104 bits (BG1, Zc 384, three code blocks,
       CRC24A), 256QAM, each sent as rv0 and then rv2 on its own process
   * - ``bg2_single.bin``
     - single-block BG2 transport blocks with CRC16, QPSK
   * - ``multi_cb.bin``
     - multi-block transport blocks of both graphs with CRC24A and CRC24B
   * - ``crc16_small.bin``
     - small BG2 blocks (Kb 6, 8 and 9, Zc down to 7), BPSK
   * - ``qm_rv_sweep.bin``
     - one transport block for each Qm, sent as rv0, rv2, rv3 and rv1
   * - ``limited_buffer.bin``
     - Ncb below N, rv3 with E above Ncb and fillers inside the window, and
       retransmissions with a different Qm and E

py3gpp's rate matcher supports only Ncb = N, so the script selects bits for
a limited buffer itself. py3gpp's encoder chooses a wrong set index for BG2
blocks of 640 bits or fewer, so those blocks go through its row-by-row
encoder with the set index of Zc. Every codeword is checked against the
parity-check matrix before it is written.

py3gpp's ``nrLDPCDecode`` takes an ``Offset`` argument (0.5 by default) but
never reads it, so its ``'Offset min-sum'`` runs plain min-sum. The vectors
do not use the decoder. The BLER reference applies the offset itself, so the
two minima of each row are reduced by 0.5 and clamped at zero before the
signs are applied. The C++ reference does this, and the check of that
reference against py3gpp does the same to a copy of ``nrLDPCDecode`` that it
patches at run time, leaving the installed package unchanged
(:doc:`verification`, BLER).
