#!/usr/bin/env python3
"""Writes the decoder test vectors of vec/ in the format of doc/vectors.rst."""

import argparse
import os
import struct
import sys

import numpy as np
from py3gpp.nrCodeBlockSegmentLDPC import nrCodeBlockSegmentLDPC
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrDLSCHInfo import getZarray, getZlist
from py3gpp.nrLDPCEncode import (_check_cw, _encode_thangaraj,
                                 _load_basegraph, nrLDPCEncode)
from py3gpp.nrRateMatchLDPC import nrRateMatchLDPC
from py3gpp.nrSymbolModulate import nrSymbolModulate

MAGIC = b"GDRVEC1\0"
VERSION = 1
REC_TB = 1
REC_JOB = 2
LLR_SCALE = 2.0
MOD_NAME = {1: "BPSK", 2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}
RV_FACTOR = {1: (0, 17, 33, 56), 2: (0, 13, 25, 43)}
GRAPH = {1: (68, 22), 2: (52, 10)}


def set_index(zc):
    for ils, sizes in enumerate(getZarray()):
        if zc in sizes:
            return ils
    raise ValueError(f"{zc} is not a lifting size")


def segmentation(bg, a):
    if a <= 0 or a % 8:
        raise ValueError(f"A {a} is not a positive multiple of 8")
    tb_crc = 24 if a > 3824 else 16
    b = a + tb_crc
    kcb = 8448 if bg == 1 else 3840
    if b <= kcb:
        c, cb_crc = 1, 0
    else:
        cb_crc = 24
        c = -(-b // (kcb - cb_crc))
    b_prime = b + c * cb_crc
    if b_prime % c:
        raise ValueError(f"A {a} does not split into equal code blocks")
    kprime = b_prime // c
    if bg == 1:
        kb = 22
    else:
        kb = 10 if b > 640 else 9 if b > 560 else 8 if b > 192 else 6
    zc = min(z for z in getZlist() if kb * z >= kprime)
    k = GRAPH[bg][1] * zc
    return {"c": c, "kprime": kprime, "zc": int(zc), "k": k, "f": k - kprime,
            "tb_crc": tb_crc}


def encode_cb(cb, bg, zc):
    """Codeword of one code block in nrLDPCEncode's output form (N bits,
    punctured columns removed, fillers -1)."""
    k = GRAPH[bg][1] * zc
    fillers = cb == -1
    # nrLDPCEncode picks its set index from a Kb of 9, 8 or 6 when a BG2
    # block has 640 bits or fewer, and then fails or encodes with the wrong
    # shifts. Those blocks go through py3gpp's own row-by-row encoder with
    # the set index of zc.
    if bg == 2 and k <= 640:
        msg = np.where(fillers, 0, cb).astype(float)
        full = _encode_thangaraj(_load_basegraph(set_index(zc), bg), zc, msg)
        full = full.astype(np.int8)
    else:
        coded = nrLDPCEncode(cb.reshape(-1, 1).astype(float), bg)[:, 0]
        full = np.concatenate([np.where(fillers[:2 * zc], 0, cb[:2 * zc]),
                               coded]).astype(np.int8)
        full[:k][fillers] = 0
    check = full.astype(float).copy()
    if not _check_cw(_load_basegraph(set_index(zc), bg), zc, check):
        raise RuntimeError(f"bg {bg} zc {zc}: encoder output is no codeword")
    d = full[2 * zc:].copy()
    d[:k - 2 * zc][fillers[2 * zc:]] = -1
    return d


def k0(bg, rv, ncb, zc):
    n = (GRAPH[bg][0] - 2) * zc
    return (RV_FACTOR[bg][rv] * ncb // n) * zc


def rate_match(d, bg, zc, e, rv, qm, ncb):
    n = len(d)
    if ncb == n:
        return nrRateMatchLDPC(d.reshape(-1, 1), e, rv, MOD_NAME[qm], 1)
    # nrRateMatchLDPC knows only Ncb = N, so limited-buffer jobs use this
    # bit selection of TS 38.212 5.4.2.1 and the interleaver of 5.4.2.2.
    start = k0(bg, rv, ncb, zc)
    selected = []
    j = 0
    while len(selected) < e:
        bit = d[(start + j) % ncb]
        if bit != -1:
            selected.append(bit)
        j += 1
    selected = np.array(selected).reshape(qm, e // qm)
    return selected.ravel(order="F")


def constellation(qm):
    labels = np.array([[(v >> (qm - 1 - i)) & 1 for i in range(qm)]
                       for v in range(1 << qm)])
    points = nrSymbolModulate(labels.ravel(), MOD_NAME[qm])
    return labels, np.asarray(points)


def channel_llrs(bits, qm, es_n0_db, rng):
    labels, points = constellation(qm)
    weights = 1 << np.arange(qm - 1, -1, -1)
    index = bits.reshape(-1, qm) @ weights
    n0 = 10.0 ** (-es_n0_db / 10.0)
    noise = rng.normal(0.0, np.sqrt(n0 / 2), (len(index), 2))
    rx = points[index] + noise[:, 0] + 1j * noise[:, 1]
    dist = np.abs(rx[:, None] - points[None, :]) ** 2
    llr = np.empty((len(index), qm))
    for i in range(qm):
        ones = labels[:, i] == 1
        nearest_one = dist[:, ones].min(axis=1)
        nearest_zero = dist[:, ~ones].min(axis=1)
        llr[:, i] = (nearest_one - nearest_zero) / n0
    return llr.ravel()


def quantize(llr):
    return np.clip(np.rint(llr * LLR_SCALE), -127, 127).astype(np.int8)


def descriptor(tag, bg, zc, rv, qm, e, ncb, f, a, c, index, proc, ndi,
               harq_en, et_en, iter_limit):
    words = [0] * 16
    words[0] = tag
    words[1] = zc | ((bg - 1) << 12) | (rv << 16) | (qm << 24)
    words[2] = e
    words[3] = ncb
    words[4] = f
    words[5] = a
    words[6] = (c | (index << 8) | (proc << 16) | (ndi << 20) |
                (harq_en << 21) | (et_en << 22) | (iter_limit << 24))
    return struct.pack("<16I", *words)


def padded(body):
    return body + b"\0" * (-len(body) % 4)


class VectorFile:

    def __init__(self, path, seed):
        self.path = path
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.records = []
        self.jobs = 0
        self.tbs = 0

    def transport_block(self, bg, a, sends, ncb_fraction=1.0, proc=0,
                        iter_limit=20, et_en=1, harq_en=1):
        """sends: list of (rv, qm, e, es_n0_db); every send posts all code
        blocks of the transport block."""
        seg = segmentation(bg, a)
        zc, c = seg["zc"], seg["c"]
        n = (GRAPH[bg][0] - 2) * zc
        ncb = n if ncb_fraction >= 1.0 else max(
            int(n * ncb_fraction), (GRAPH[bg][1] + 2) * zc)

        payload = self.rng.integers(0, 2, a)
        tb_bits = nrCRCEncode(payload, "24A" if a > 3824 else "16")[:, 0]
        cbs = nrCodeBlockSegmentLDPC(tb_bits, bg)
        if cbs.shape != (seg["k"], c):
            raise RuntimeError(f"A {a}: segmentation disagrees")
        codewords = [encode_cb(cbs[:, i], bg, zc) for i in range(c)]

        tb_id = self.tbs
        self.tbs += 1
        packed = np.packbits(payload.astype(np.uint8)).tobytes()
        self.records.append(padded(
            struct.pack("<6I", REC_TB, 0, tb_id, a, c, bg) + packed))

        for number, (rv, qm, e, es_n0_db) in enumerate(sends):
            for index in range(c):
                bits = rate_match(codewords[index], bg, zc, e, rv, qm, ncb)
                llrs = quantize(channel_llrs(np.asarray(bits, dtype=int), qm,
                                             es_n0_db, self.rng))
                desc = descriptor(self.jobs, bg, zc, rv, qm, e, ncb,
                                  seg["f"], a, c, index, proc, 0, harq_en,
                                  et_en, iter_limit)
                head = struct.pack("<4Ii", REC_JOB, 0, tb_id, number,
                                   int(round(es_n0_db * 1000)))
                self.records.append(padded(head + struct.pack("<I", 0) +
                                           desc + llrs.tobytes()))
                self.jobs += 1

    def write(self):
        body = bytearray()
        for record in self.records:
            record = bytearray(record)
            record[4:8] = struct.pack("<I", len(record))
            body += record
        header = MAGIC + struct.pack("<4IQ", VERSION, len(self.records),
                                     self.jobs, self.tbs, self.seed)
        with open(self.path, "wb") as out:
            out.write(header)
            out.write(body)
        print(f"{self.path}: {self.tbs} transport blocks, {self.jobs} jobs")


def e_for(kprime, rate, qm):
    return qm * int(np.ceil(kprime / rate / qm))


def build(out_dir, seed):
    os.makedirs(out_dir, exist_ok=True)
    files = []

    # bg1, zc 384, 256QAM, every transport block sent as rv0 then rv2
    vf = VectorFile(os.path.join(out_dir, "bg1_z384_qm8_rv0rv2.bin"), seed)
    e = e_for(8400, 0.75, 8)
    for tb in range(4):
        vf.transport_block(1, 25104, [(0, 8, e, 15.0), (2, 8, e, 15.0)],
                           proc=tb)
    files.append(vf)

    # bg2 single block, crc16
    vf = VectorFile(os.path.join(out_dir, "bg2_single.bin"), seed + 1)
    for tb, a in enumerate((1000, 2000, 3824)):
        kprime = segmentation(2, a)["kprime"]
        vf.transport_block(2, a, [(0, 2, e_for(kprime, 0.5, 2), 3.0)],
                           proc=tb)
    files.append(vf)

    # multi-block transport blocks, crc24a with crc24b per block
    vf = VectorFile(os.path.join(out_dir, "multi_cb.bin"), seed + 2)
    vf.transport_block(2, 8016, [(0, 4, e_for(2704, 0.5, 4), 9.0)], proc=0)
    vf.transport_block(1, 25104, [(0, 6, e_for(8400, 0.6, 6), 14.0)], proc=1)
    vf.transport_block(1, 40976, [(0, 2, e_for(8232, 0.4, 2), 3.0)], proc=2)
    files.append(vf)

    # small crc16 blocks, bg2 Kb 6 and 8, down to zc 2
    vf = VectorFile(os.path.join(out_dir, "crc16_small.bin"), seed + 3)
    for tb, a in enumerate((24, 104, 304, 600)):
        kprime = segmentation(2, a)["kprime"]
        vf.transport_block(2, a, [(0, 1, e_for(kprime, 0.3, 1), 4.0)],
                           proc=tb)
    files.append(vf)

    # every qm with every rv, each rv a transmission of one transport block
    vf = VectorFile(os.path.join(out_dir, "qm_rv_sweep.bin"), seed + 4)
    snr = {1: 2.0, 2: 3.0, 4: 8.0, 6: 13.0, 8: 18.0}
    for tb, qm in enumerate((1, 2, 4, 6, 8)):
        kprime = segmentation(2, 2000)["kprime"]
        e = e_for(kprime, 0.7, qm)
        vf.transport_block(2, 2000, [(rv, qm, e, snr[qm])
                                     for rv in (0, 2, 3, 1)], proc=tb)
    files.append(vf)

    # limited buffer, rv3 with E above Ncb and fillers inside the window,
    # and a retransmission with another qm and E
    vf = VectorFile(os.path.join(out_dir, "limited_buffer.bin"), seed + 5)
    vf.transport_block(1, 8400, [(0, 2, 12000, 1.0), (3, 2, 20000, 1.0),
                                 (2, 4, 9000, 6.0)], ncb_fraction=0.6, proc=0)
    vf.transport_block(2, 3000, [(0, 6, 4200, 12.0), (3, 6, 9600, 10.0),
                                 (1, 2, 5000, 2.0)], ncb_fraction=0.7, proc=1)
    files.append(vf)

    for vf in files:
        vf.write()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="vec")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    build(args.out, args.seed)
    return 0


if __name__ == "__main__":
    sys.exit(main())
