#!/usr/bin/env python3
"""Encode the engine cases with py3gpp and write one full codeword per line."""

import argparse

import numpy as np
from py3gpp import nrLDPCEncode

KB = {1: 22, 2: 10}

# py3gpp picks a shorter systematic part for BG2 up to K = 640, which does not
# match the graph of the lifting size, so those cases are left to the model's
# own encoder
BG2_MIN_K = 641


def read_cases(path):
    cases = []
    with open(path, encoding="ascii") as handle:
        for line in handle:
            fields = line.split("#", 1)[0].split()
            if fields:
                cases.append(fields)
    return cases


def encode(bg, zc, kprime, seed):
    k = KB[bg] * zc
    rng = np.random.default_rng(seed)
    info = np.full((k, 1), -1, dtype=np.int8)
    info[:kprime, 0] = rng.integers(0, 2, kprime)
    coded = nrLDPCEncode(info, bg)[:, 0]
    # the encoder drops the first two columns, which are information bits
    word = np.concatenate([info[: 2 * zc, 0], coded])
    word[word < 0] = 0
    return word


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cases", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    with open(args.out, "w", encoding="ascii") as out:
        for fields in read_cases(args.cases):
            name = fields[0]
            bg, zc, kprime = int(fields[1]), int(fields[2]), int(fields[3])
            seed = int(fields[8])
            if bg == 2 and KB[bg] * zc < BG2_MIN_K:
                out.write(f"{name} -\n")
                continue
            word = encode(bg, zc, kprime, seed)
            out.write(f"{name} {''.join(str(int(bit)) for bit in word)}\n")


if __name__ == "__main__":
    main()
