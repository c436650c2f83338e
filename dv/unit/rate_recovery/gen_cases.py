#!/usr/bin/env python3
"""Full-buffer rate-recovery cases from py3gpp's nrRateRecoverLDPC.

Each case line holds: bg zc filler n rv qm e, then e input LLRs, then n
recovered values (the exact sum of the copies, 'f' for a filler position).
"""

import argparse
import os
import random

import numpy as np
from py3gpp.nrDLSCHInfo import nrDLSCHInfo
from py3gpp.nrRateRecoverLDPC import nrRateRecoverLDPC

MODULATION = {1: "BPSK", 2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}

# transport block size and target rate, each giving one code block
BLOCKS = [
    (8000, 0.5),
    (8424, 0.9),
    (3000, 0.3),
    (500, 0.5),
    (100, 0.2),
    (24, 0.1),
    (1000, 0.7),
    (2000, 0.4),
]


def one_case(rng, trblklen, rate, rv, qm, e):
    info = nrDLSCHInfo(trblklen, rate)
    assert info["C"] == 1
    llrs = [rng.randint(-31, 31) for _ in range(e)]
    out = nrRateRecoverLDPC(np.array(llrs, dtype=float), trblklen, rate, rv,
                            MODULATION[qm], 1, 1)[:, 0]
    values = ["f" if np.isinf(v) else str(int(v)) for v in out]
    head = [info["BGN"], int(info["Zc"]), int(info["F"]), int(info["N"]), rv, qm, e]
    return " ".join(str(x) for x in head + llrs + values)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    lines = []
    for index, (trblklen, rate) in enumerate(BLOCKS):
        info = nrDLSCHInfo(trblklen, rate)
        span = int(info["N"]) - int(info["F"])
        for rv in range(4):
            qm = [1, 2, 4, 6, 8][(index + rv) % 5]
            for factor in (0.3, 0.9, 1.7, 3.2):
                e = max(qm, int(span * factor) // qm * qm)
                # py3gpp mishandles an exact multiple of the span above one copy
                if e > span and e % span == 0:
                    e += qm
                lines.append(one_case(rng, trblklen, rate, rv, qm, e))

    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    with open(args.out, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
