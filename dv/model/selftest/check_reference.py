"""Decodes the blocks written by gdr_bler_samples with py3gpp's own rate
recovery and nrLDPCDecode, and compares the K' hard decisions of each
algorithm with those of the C++ float decoders. No decision may differ.

py3gpp 0.6.0 never applies the Offset of 'Offset min-sum'. The check-node
update of a copy of nrLDPCDecode is patched here to subtract it, and that copy
is held against the BLER reference. The installed function, unpatched, is
held against the plain min-sum decoder for 'Offset min-sum' and 'Layered
belief propagation', and against the normalized decoder (scaling 0.75)."""

import importlib
import inspect
import re
import sys

import numpy as np
from py3gpp.nrDLSCHInfo import nrDLSCHInfo
from py3gpp.nrLDPCDecode import nrLDPCDecode
from py3gpp.nrRateRecoverLDPC import nrRateRecoverLDPC

MODULATION = {1: "BPSK", 2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}

# the normalized branch of both check-node updates, scalar and vectorized
SCALING = re.compile(r"^( +)if algo == 1:\n"
                     r"\1    min1 \*= ScalingFactor\n"
                     r"\1    min2 \*= ScalingFactor\n", re.MULTILINE)


def offset_decoder():
    """nrLDPCDecode with an offset branch after each scaling branch, which
    takes Offset from both minima and clamps them at zero."""
    # the package exports the function under the module's name
    module = importlib.import_module("py3gpp.nrLDPCDecode")
    source = inspect.getsource(module.nrLDPCDecode)

    def add_offset(match):
        indent = match.group(1)
        return (match.group(0)
                + f"{indent}elif algo == 2:\n"
                + f"{indent}    min1 = np.maximum(min1 - Offset, 0.0)\n"
                + f"{indent}    min2 = np.maximum(min2 - Offset, 0.0)\n")

    patched, count = SCALING.subn(add_offset, source)
    if count != 2:
        raise SystemExit(f"nrLDPCDecode has {count} scaling branches, expected 2; "
                         "the offset patch does not fit this py3gpp")
    namespace = dict(vars(module))
    exec(compile(patched, module.__file__, "exec"), namespace)
    return namespace["nrLDPCDecode"]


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
    patched_decode = offset_decoder()
    with open(sys.argv[1]) as fh:
        lines = iter(fh.read().splitlines())
    count = int(next(lines))
    failures = 0
    reference_errors = 0
    offset_effect = 0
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
        expected["plain"] = bits(next(lines), kprime)
        expected["normalized"] = bits(next(lines), kprime)
        offset_effect += not np.array_equal(expected["reference"], expected["plain"])

        runs = (("Offset min-sum, offset applied", patched_decode, "Offset min-sum",
                 {"Offset": offset}, "reference"),
                ("Offset min-sum", nrLDPCDecode, "Offset min-sum", {"Offset": offset}, "plain"),
                ("Layered belief propagation", nrLDPCDecode, "Layered belief propagation", {},
                 "plain"),
                ("Normalized min-sum", nrLDPCDecode, "Normalized min-sum",
                 {"ScalingFactor": 0.75}, "normalized"))
        report = []
        ok = True
        for name, function, algorithm, extra, decoder in runs:
            hard, _ = function(soft.reshape(-1, 1).copy(), bg, iterations,
                               Algorithm=algorithm, **extra)
            hard = hard[:kprime, 0].astype(int)
            errors = int(np.sum(hard != info))
            differ = int(np.sum(hard != expected[decoder]))
            ok = ok and differ == 0
            if decoder == "reference":
                reference_errors += errors > 0
            report.append(f"{name} {errors} bit errors, {differ} differ")
        failures += not ok
        print(f"BG{bg} Zc {zc} rv {'+'.join(map(str, rvs))} E {e}: " + "; ".join(report)
              + ("" if ok else "  MISMATCH"))
    print(f"{count} blocks, {reference_errors} with bit errors in the reference, "
          f"{offset_effect} where the offset changes a decision, {failures} with a mismatch")
    sys.exit(1 if failures or count == 0 or offset_effect == 0 else 0)


if __name__ == "__main__":
    main()
