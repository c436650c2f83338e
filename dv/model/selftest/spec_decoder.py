"""Layered offset min-sum in the fixed-point arithmetic of the datapath
chapter, written with numpy apart from the C++ model."""

import os

import numpy as np
from py3gpp.nrLDPCEncode import _load_basegraph

REPO = os.path.abspath(
    os.path.join(os.path.dirname(__file__), "..", "..", ".."))


def layer_order(bg):
    """Row order of the layer-order table in doc/layer_order.rst."""
    order = []
    with open(os.path.join(REPO, "doc", "layer_order.rst")) as fh:
        for line in fh:
            fields = line.split()
            if not fields or not all(f.isdigit() for f in fields):
                continue
            if bg == 1 and len(fields) >= 2:
                order.append(int(fields[1]))
            elif bg == 2 and len(fields) == 3:
                order.append(int(fields[2]))
    rows = 46 if bg == 1 else 42
    if sorted(order) != list(range(rows)):
        raise RuntimeError(f"layer order of BG{bg} is not a permutation")
    return order


def decode(bg, zc, ils, layers, iter_limit, et_en, posterior):
    graph = _load_basegraph(ils, bg)
    kb = 22 if bg == 1 else 10
    cols = kb + layers
    post = np.array(posterior, dtype=np.int64).reshape(cols, zc)
    lanes = np.arange(zc)
    check = {}
    active = [r for r in layer_order(bg) if r < layers]
    clean_run = 0

    for iteration in range(1, iter_limit + 1):
        for row in active:
            edge_cols = [c for c in range(graph.shape[1]) if graph[row, c] >= 0]
            index = [(lanes + int(graph[row, c]) % zc) % zc for c in edge_cols]
            read = np.array([post[c, ix] for c, ix in zip(edge_cols, index)])
            old = np.array([check.get((row, c), np.zeros(zc, np.int64))
                            for c in edge_cols])
            q = np.clip(read - old, -127, 127)
            mag = np.minimum(np.abs(q), 31)
            ranked = np.argsort(mag, axis=0, kind="stable")
            first = ranked[0]
            min1 = mag[first, lanes]
            min2 = mag[ranked[1], lanes]
            sign_all = np.bitwise_xor.reduce((q < 0).astype(np.int64), axis=0)
            parity = np.bitwise_xor.reduce((read < 0).astype(np.int64), axis=0)
            clean = not parity.any()
            for k, c in enumerate(edge_cols):
                chosen = np.where(first == k, min2, min1)
                size = np.maximum(chosen - 1, 0)
                negative = sign_all ^ (q[k] < 0)
                r = np.where(negative, -size, size)
                written = np.clip(q[k] + r, -127, 127)
                if ((written < 0) != (read[k] < 0)).any():
                    clean = False
                check[(row, c)] = r
                post[c, index[k]] = written
            clean_run = clean_run + 1 if clean else 0
            if et_en and clean_run >= len(active):
                return (post.ravel() < 0).astype(int), iteration, True
    return (post.ravel() < 0).astype(int), iter_limit, clean_run >= len(active)
