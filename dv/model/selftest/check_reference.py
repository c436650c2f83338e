"""Decodes the blocks written by gdr_bler_samples with py3gpp's own rate
recovery and nrLDPCDecode, and compares the K' hard decisions of each
algorithm with those of the C++ float decoders. 'Offset min-sum' (Offset
from the file) and 'Layered belief propagation' are held against the BLER
reference, 'Normalized min-sum' (scaling 0.75) against the normalized
decoder. No decision may differ."""

import sys

import numpy as np
from py3gpp.nrDLSCHInfo import nrDLSCHInfo
from py3gpp.nrLDPCDecode import nrLDPCDecode
from py3gpp.nrRateRecoverLDPC import nrRateRecoverLDPC

MODULATION = {1: "BPSK", 2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}


def transport_block(bg, kprime):
    """A one-block transport block whose geometry is the sampled block's: A
    plus its CRC (24 or 16 bits) fills K', and R only steers py3gpp to the
    base graph."""
    rate = 0.5
    for crc in (24, 16):
        info = nrDLSCHInfo(kprime - crc, rate)
        if (info["BGN"] == bg and info["C"] == 1 and info["F"] == 0 and info["K"] == kprime
                and info["L"] == crc):
            return kprime - crc, rate
    raise SystemExit(f"no one-block geometry for BG{bg}, K' {kprime}")


def bits(line, kprime):
    values = np.array([int(c) for c in line])
    if len(values) != kprime:
        raise SystemExit(f"{len(values)} decisions, expected {kprime}")
    return values


def main():
    with open(sys.argv[1]) as fh:
        lines = iter(fh.read().splitlines())
    count = int(next(lines))
    failures = 0
    reference_errors = 0
    for index in range(count):
        fields = next(lines).split()
        bg, zc, qm, iterations, kprime, e, transmissions = map(int, fields[:7])
        offset = float(fields[7])
        length, rate = transport_block(bg, kprime)
        soft = None
        rvs = []
        for _ in range(transmissions):
            fields = next(lines).split()
            rv = int(fields[0])
            llr = np.array([float(v) for v in fields[1:]])
            if len(llr) != e:
                raise SystemExit(f"block {index}: {len(llr)} LLRs, expected {e}")
            recovered = nrRateRecoverLDPC(llr, length, rate, rv, MODULATION[qm], 1, 1)[:, 0]
            soft = recovered if soft is None else soft + recovered
            rvs.append(rv)
        info = bits(next(lines), kprime)
        expected = {"reference": bits(next(lines), kprime)}
        expected["normalized"] = bits(next(lines), kprime)

        runs = (("Offset min-sum", {"Offset": offset}, "reference"),
                ("Layered belief propagation", {}, "reference"),
                ("Normalized min-sum", {"ScalingFactor": 0.75}, "normalized"))
        report = []
        ok = True
        for algorithm, extra, decoder in runs:
            hard, _ = nrLDPCDecode(soft.reshape(-1, 1).copy(), bg, iterations,
                                   Algorithm=algorithm, **extra)
            hard = hard[:kprime, 0].astype(int)
            errors = int(np.sum(hard != info))
            differ = int(np.sum(hard != expected[decoder]))
            ok = ok and differ == 0
            if algorithm == "Offset min-sum":
                reference_errors += errors > 0
            report.append(f"{algorithm} {errors} bit errors, {differ} differ")
        failures += not ok
        print(f"BG{bg} Zc {zc} rv {'+'.join(map(str, rvs))} E {e}: " + "; ".join(report)
              + ("" if ok else "  MISMATCH"))
    print(f"{count} blocks, {reference_errors} with bit errors in 'Offset min-sum', "
          f"{failures} with a mismatch")
    sys.exit(1 if failures or count == 0 else 0)


if __name__ == "__main__":
    main()
