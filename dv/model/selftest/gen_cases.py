#!/usr/bin/env python3
"""Reference data for the model self-test, computed with py3gpp and with an
independent numpy implementation of the fixed-point decoder."""

import argparse
import os
import sys

import numpy as np
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrDLSCHInfo import getCBSInfo, getZarray, nrDLSCHInfo
from py3gpp.nrLDPCDecode import nrLDPCDecode
from py3gpp.nrRateMatchLDPC import nrRateMatchLDPC
from py3gpp.nrRateRecoverLDPC import nrRateRecoverLDPC

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import spec_decoder  # noqa: E402
import spec_frontend  # noqa: E402

REPO = os.path.abspath(
    os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(REPO, "scripts"))
import gen_vectors  # noqa: E402

MOD_NAME = {1: "BPSK", 2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}
INF_MARK = 99999


def ints(values):
    return " ".join(str(int(v)) for v in values)


def set_index(zc):
    for ils, sizes in enumerate(getZarray()):
        if zc in sizes:
            return ils
    raise ValueError(zc)


def rate_recovery_cases(out, rng):
    """Full-buffer rate recovery through nrRateRecoverLDPC. Inputs are
    reduced to the 6-bit range before py3gpp sees them, because py3gpp
    neither reduces inputs nor saturates sums. The model must return the
    saturated sum at every position."""
    configs = [(8400, 0.5), (1000, 0.4), (304, 0.3), (4000, 0.8), (120, 0.2)]
    lines = []
    for a, rate in configs:
        info = nrDLSCHInfo(a, rate)
        bg, zc, n = info["BGN"], info["Zc"], info["N"]
        f = int(info["F"])
        span = n - f
        for qm in (1, 2, 4, 6, 8):
            for rv in range(4):
                for scale in (0.3, 0.97, 2.5, 4.3):
                    e = qm * max(1, int(span * scale) // qm)
                    # py3gpp fails on a whole number of passes
                    if e > span and e % span == 0:
                        e += qm
                    raw = rng.integers(-128, 128, e)
                    reduced = np.clip(raw, -31, 31).astype(float)
                    ref = nrRateRecoverLDPC(reduced, a, rate, rv,
                                            MOD_NAME[qm], 1, numCB=1)[:, 0]
                    ref = np.where(np.isinf(ref), INF_MARK, ref)
                    lines.append(f"{bg} {zc} {f} {qm} {rv} {e}")
                    lines.append(ints(raw))
                    lines.append(ints(ref))
    with open(os.path.join(out, "ratematch.txt"), "w") as fh:
        fh.write(f"{len(lines) // 3}\n" + "\n".join(lines) + "\n")


def rate_match_cases(out, rng):
    """nrRateMatchLDPC output for a random full-buffer circular buffer with
    fillers, to check the model's bit selection and interleaver."""
    lines = []
    for bg, zc, f in ((1, 64, 40), (2, 20, 84), (2, 288, 176)):
        n = (66 if bg == 1 else 50) * zc
        k = (22 if bg == 1 else 10) * zc
        d = rng.integers(0, 2, n)
        d[k - f - 2 * zc:k - 2 * zc] = -1
        for qm in (2, 6):
            for rv in range(4):
                e = qm * ((n * 3 // 2) // qm)
                ref = nrRateMatchLDPC(d.reshape(-1, 1), e, rv, MOD_NAME[qm], 1)
                lines.append(f"{bg} {zc} {f} {qm} {rv} {e}")
                lines.append(ints(d))
                lines.append(ints(ref))
    with open(os.path.join(out, "ratematch_tx.txt"), "w") as fh:
        fh.write(f"{len(lines) // 3}\n" + "\n".join(lines) + "\n")


def segmentation_cases(out):
    lines = []
    for bg in (1, 2):
        for a in list(range(24, 4000, 37)) + list(range(4000, 140000, 1531)):
            info = getCBSInfo(a + (24 if a > 3824 else 16), bg)
            b = a + (24 if a > 3824 else 16)
            b_prime = b + info["C"] * info["Lcb"]
            if b_prime % info["C"]:
                continue
            lines.append(f"{bg} {a} {info['C']} {b_prime // info['C']} "
                         f"{info['Zc']} {info['F']}")
    with open(os.path.join(out, "segment.txt"), "w") as fh:
        fh.write(f"{len(lines)}\n" + "\n".join(lines) + "\n")


def crc_cases(out, rng):
    lines = []
    for poly in ("24A", "24B", "16"):
        for length in (1, 7, 8, 30, 100, 1000, 8424):
            bits = rng.integers(0, 2, length)
            coded = nrCRCEncode(bits, poly)[:, 0]
            lines.append(f"{poly} {length}")
            lines.append(ints(coded))
    with open(os.path.join(out, "crc.txt"), "w") as fh:
        fh.write(f"{len(lines) // 2}\n" + "\n".join(lines) + "\n")


def codeword_cases(out, rng):
    """Codewords from py3gpp's encoder, full Nb zc bits with fillers as 0."""
    lines = []
    for bg, zc, f in ((1, 384, 24), (1, 64, 40), (1, 7, 0), (2, 384, 96),
                      (2, 104, 24), (2, 20, 84), (2, 7, 30), (1, 2, 4),
                      (2, 15, 10), (1, 176, 100)):
        k = (22 if bg == 1 else 10) * zc
        cb = np.concatenate([rng.integers(0, 2, k - f), -np.ones(f, int)])
        d = gen_vectors.encode_cb(cb, bg, zc)
        full = np.concatenate([np.where(cb[:2 * zc] < 0, 0, cb[:2 * zc]), d])
        full = np.where(full < 0, 0, full)
        lines.append(f"{bg} {zc} {f}")
        lines.append(ints(full))
    with open(os.path.join(out, "codewords.txt"), "w") as fh:
        fh.write(f"{len(lines) // 2}\n" + "\n".join(lines) + "\n")


def float_decoder_cases(out, rng):
    """nrLDPCDecode 'Normalized min-sum' on noisy full-buffer blocks. The
    LLRs are whole multiples of 1/64, so the C++ reads them exactly."""
    lines = []
    for bg, zc, f, sigma, iters in ((2, 16, 10, 0.9, 4), (1, 24, 20, 0.8, 3),
                                    (2, 104, 24, 0.95, 5), (1, 64, 0, 1.0, 4),
                                    (2, 7, 0, 0.7, 6), (1, 36, 36, 0.85, 2)):
        n = (66 if bg == 1 else 50) * zc
        k = (22 if bg == 1 else 10) * zc
        cb = np.concatenate([rng.integers(0, 2, k - f), -np.ones(f, int)])
        d = gen_vectors.encode_cb(cb, bg, zc)
        x = 1.0 - 2.0 * np.where(d < 0, 0, d)
        noisy = x + sigma * rng.normal(size=n)
        llr = np.round(2 * noisy / sigma ** 2 * 64) / 64
        llr[d < 0] = np.inf
        hard, _ = nrLDPCDecode(llr.reshape(-1, 1).copy(), bg, iters,
                               Algorithm="Normalized min-sum")
        lines.append(f"{bg} {zc} {iters} {len(hard)}")
        lines.append(ints(np.where(np.isinf(llr), INF_MARK * 64, llr * 64)))
        lines.append(ints(hard[:, 0]))
    with open(os.path.join(out, "float_decoder.txt"), "w") as fh:
        fh.write(f"{len(lines) // 3}\n" + "\n".join(lines) + "\n")


def fixed_decoder_cases(out, rng):
    """Expected results of the fixed-point arithmetic from the numpy
    implementation in spec_decoder.py."""
    cases = [(2, 16, 4, 10, 1, 0.8), (2, 16, 42, 31, 0, 0.8),
             (1, 24, 46, 8, 1, 0.9), (1, 24, 10, 1, 0, 0.7),
             (2, 52, 12, 20, 1, 1.0), (1, 9, 20, 31, 1, 1.2),
             (2, 7, 8, 5, 0, 0.6), (1, 384, 6, 4, 1, 0.75),
             (1, 48, 46, 12, 0, 0.0), (2, 2, 42, 31, 1, 1.4)]
    # small blocks near threshold with early termination
    for _ in range(40):
        bg = int(rng.integers(1, 3))
        zc = int(rng.choice([2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12]))
        rows = 46 if bg == 1 else 42
        cases.append((bg, zc, int(rng.integers(4, rows + 1)),
                      int(rng.integers(1, 32)), 1,
                      float(rng.uniform(0.5, 1.0))))
    lines = []
    for bg, zc, layers, limit, et, sigma in cases:
        kb = 22 if bg == 1 else 10
        cols = kb + layers
        f = zc // 2
        cb = np.concatenate([rng.integers(0, 2, kb * zc - f), -np.ones(f, int)])
        d = gen_vectors.encode_cb(cb, bg, zc)
        full = np.concatenate([cb[:2 * zc], np.where(d < 0, 0, d)])
        noisy = (1 - 2 * full[:cols * zc]) + sigma * rng.normal(size=cols * zc)
        post = np.clip(np.rint(noisy * 12), -31, 31).astype(int)
        post[:2 * zc] = 0
        post[kb * zc - f:kb * zc] = 127
        hard, iters, conv = spec_decoder.decode(bg, zc, set_index(zc), layers,
                                                limit, bool(et), post)
        lines.append(f"{bg} {zc} {set_index(zc)} {layers} {limit} {et} "
                     f"{iters} {int(conv)}")
        lines.append(ints(post))
        lines.append(ints(hard))
    # Blocks whose stopping layer moves when the unchanged-decision part of
    # the clean-layer rule is left out. Random blocks show it about once in
    # 200, so these seeds were picked by running both rules.
    for seed in (87, 291, 504, 670):
        case_rng = np.random.default_rng(seed)
        bg = int(case_rng.integers(1, 3))
        zc = int(case_rng.choice([2, 3, 4, 5, 6, 7, 8]))
        rows = 46 if bg == 1 else 42
        layers = int(case_rng.integers(4, rows + 1))
        kb = 22 if bg == 1 else 10
        cols = kb + layers
        cb = case_rng.integers(0, 2, kb * zc)
        d = gen_vectors.encode_cb(cb, bg, zc)
        full = np.concatenate([cb[:2 * zc], d])
        sigma = float(case_rng.uniform(0.6, 1.3))
        noisy = (1 - 2 * full[:cols * zc]) + sigma * case_rng.normal(
            size=cols * zc)
        post = np.clip(np.rint(noisy * 12), -31, 31).astype(int)
        post[:2 * zc] = 0
        hard, iters, conv = spec_decoder.decode(bg, zc, set_index(zc), layers,
                                                31, True, post)
        lines.append(f"{bg} {zc} {set_index(zc)} {layers} 31 1 "
                     f"{iters} {int(conv)}")
        lines.append(ints(post))
        lines.append(ints(hard))
    with open(os.path.join(out, "fixed_decoder.txt"), "w") as fh:
        fh.write(f"{len(lines) // 3}\n" + "\n".join(lines) + "\n")


def harq_cases(out, rng):
    """Transmission sequences on one code block: rate recovery, combining,
    page write-back and posterior initialisation from spec_frontend.py."""
    actions = {"NONE": 0, "COMBINE": 1, "APPEND": 2}
    scenarios = [
        # rv0 fills pages 0 to 3, rv3 pages 8 and 9, rv2 must not see 4 to 7
        (1, 384, 25344, 24, [(0, 2, 10000, "APPEND"),
                             (3, 2, 3800, "COMBINE"),
                             (2, 4, 5000, "COMBINE"),
                             (1, 8, 40000, "COMBINE")]),
        # repeats reach a position before its first write in row order
        (2, 72, 3600, 0, [(0, 2, 9000, "APPEND"), (2, 6, 9000, "COMBINE")]),
        # limited buffer, rv3 above Ncb with fillers inside the window
        (1, 64, 2600, 40, [(0, 6, 1800, "APPEND"), (3, 6, 6000, "COMBINE"),
                           (2, 1, 700, "NONE"), (1, 2, 2400, "COMBINE")]),
        (2, 320, 11200, 184, [(3, 8, 9600, "APPEND"), (0, 2, 30000, "COMBINE"),
                              (2, 4, 4000, "COMBINE")]),
        # a block stored late and a block never stored
        (2, 20, 900, 84, [(2, 4, 400, "NONE"), (0, 1, 1000, "APPEND"),
                          (3, 2, 5000, "COMBINE")]),
    ]
    lines = [str(len(scenarios))]
    for bg, zc, ncb, filler, steps in scenarios:
        block = spec_frontend.Block(bg, zc, ncb, filler)
        lines.append(f"{bg} {zc} {ncb} {filler} {len(steps)}")
        for rv, qm, e, action in steps:
            llrs = rng.integers(-128, 128, e)
            post, layers = block.transmit(rv, qm, llrs, action)
            lines.append(f"{rv} {qm} {e} {actions[action]} {layers}")
            lines.append(ints(llrs))
            lines.append(ints(post))
            lines.append(ints(block.written))
            lines.append(ints(block.stored))
    with open(os.path.join(out, "harq.txt"), "w") as fh:
        fh.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(2024)
    rate_recovery_cases(args.out, rng)
    rate_match_cases(args.out, rng)
    segmentation_cases(args.out)
    crc_cases(args.out, rng)
    codeword_cases(args.out, rng)
    float_decoder_cases(args.out, rng)
    fixed_decoder_cases(args.out, rng)
    harq_cases(args.out, rng)
    gen_vectors.build(os.path.join(args.out, "vec"), 11)
    return 0


if __name__ == "__main__":
    sys.exit(main())
