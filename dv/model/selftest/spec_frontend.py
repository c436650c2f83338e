"""Rate recovery, HARQ combining and posterior initialisation as the
datapath chapter defines them, written with numpy apart from the C++
model."""

import numpy as np

PAGE = 2688
COLS = {1: 68, 2: 52}
KB = {1: 22, 2: 10}
RV_FACTOR = {1: (0, 17, 33, 56), 2: (0, 13, 25, 43)}


def sat(x, limit):
    return np.clip(x, -limit, limit)


class Block:

    def __init__(self, bg, zc, ncb, filler):
        self.bg, self.zc, self.ncb, self.filler = bg, zc, ncb, filler
        self.n = (COLS[bg] - 2) * zc
        self.k = KB[bg] * zc
        self.kprime = self.k - filler
        self.pages = -(-ncb // PAGE)
        self.stored = np.zeros(self.pages * PAGE, dtype=np.int64)
        self.written = np.zeros(self.pages, dtype=bool)

    def filler_mask(self):
        positions = np.arange(self.ncb)
        return ((positions >= self.kprime - 2 * self.zc) &
                (positions < self.k - 2 * self.zc))

    def transmit(self, rv, qm, llrs, action):
        """Returns the initial posterior and the active layer count."""
        e = len(llrs)
        r = sat(np.asarray(llrs, dtype=np.int64), 31)
        # e(i E/Qm + m) = r(i + m Qm)
        deint = r.reshape(e // qm, qm).T.reshape(-1)

        start = (RV_FACTOR[self.bg][rv] * self.ncb // self.n) * self.zc
        order = (start + np.arange(self.ncb)) % self.ncb
        order = order[~self.filler_mask()[order]]
        targets = np.resize(order, e)

        total = np.zeros(self.ncb, dtype=np.int64)
        np.add.at(total, targets, deint)
        reached = np.zeros(self.ncb, dtype=bool)
        reached[targets] = True
        fresh = np.where(reached, sat(total, 31), 0)

        combined = fresh.copy()
        soft = reached.copy()
        highest = targets.max()
        if action == "COMBINE":
            for page in np.nonzero(self.written)[0]:
                lo, hi = page * PAGE, min((page + 1) * PAGE, self.ncb)
                combined[lo:hi] = sat(combined[lo:hi] + self.stored[lo:hi], 31)
                soft[lo:hi] = True
                highest = max(highest, hi - 1)

        if action in ("COMBINE", "APPEND"):
            image = np.zeros(self.pages * PAGE, dtype=np.int64)
            keep = soft & ~self.filler_mask()
            image[:self.ncb][keep] = combined[keep]
            for page in np.unique(targets // PAGE):
                lo = page * PAGE
                self.stored[lo:lo + PAGE] = image[lo:lo + PAGE]
                self.written[page] = True

        column = (highest + 2 * self.zc) // self.zc
        cols = max(column + 1, KB[self.bg] + 4)
        layers = cols - KB[self.bg]
        post = np.zeros(cols * self.zc, dtype=np.int64)
        bits = np.arange(cols * self.zc)
        inside = (bits >= 2 * self.zc) & (bits - 2 * self.zc < self.ncb)
        post[inside] = combined[bits[inside] - 2 * self.zc]
        post[(bits >= self.kprime) & (bits < self.k)] = 127
        return post, layers
