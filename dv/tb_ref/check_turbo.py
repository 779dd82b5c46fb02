#!/usr/bin/env python3
import sys

import numpy as np

STATES = 8
WINDOW = 32
KNOWN = np.array([0] + [-128] * 7, dtype=np.int64)
EQUAL = np.zeros(STATES, dtype=np.int64)
NII_CLAMP = 64
CRC24B = 0x800063

# TRELLIS
# State 4 s1 + 2 s2 + s3; a = u ^ s2 ^ s3, p = a ^ s1 ^ s3, next (a, s1, s2).
NEXT = np.zeros((STATES, 2), dtype=np.intp)
PARITY = np.zeros((STATES, 2), dtype=np.int64)
for _s in range(STATES):
    _s1, _s2, _s3 = (_s >> 2) & 1, (_s >> 1) & 1, _s & 1
    for _u in range(2):
        _a = _u ^ _s2 ^ _s3
        NEXT[_s, _u] = 4 * _a + 2 * _s1 + _s2
        PARITY[_s, _u] = _a ^ _s1 ^ _s3
TAIL_INPUT = np.array([((s >> 1) & 1) ^ (s & 1) for s in range(STATES)])
# The two (state, input) pairs that reach each state
PREDECESSORS = [[(s, u) for s in range(STATES) for u in range(2) if NEXT[s, u] == n]
                for n in range(STATES)]
PRED_STATE = np.array([[p[0] for p in PREDECESSORS[n]] for n in range(STATES)])
PRED_INPUT = np.array([[p[1] for p in PREDECESSORS[n]] for n in range(STATES)])


class Mode:
    def __init__(self, logmap, entries, shift):
        self.logmap = logmap
        self.entries = np.array(entries, dtype=np.int64)
        self.shift = shift
        self.lsa_limit = 88 if logmap else 95

    def max_star(self, x, y):
        """Elementwise over arrays of equal shape."""
        larger = np.maximum(x, y)
        if not self.logmap:
            return larger
        index = np.minimum(np.abs(x - y) >> self.shift, 7)
        return larger + self.entries[index]


def gamma(u, p, lsa, lp):
    return np.where(u == 0, lsa, 0) + np.where(p == 0, lp, 0)


def nii(vector):
    return np.clip(vector - vector[0], -NII_CLAMP, NII_CLAMP)


def tail_vector(tail, code):
    if code == 1:
        pairs = [(tail[0], tail[4]), (tail[8], tail[1]), (tail[5], tail[9])]
    else:
        pairs = [(tail[2], tail[6]), (tail[10], tail[3]), (tail[7], tail[11])]
    beta = KNOWN.copy()
    states = np.arange(STATES)
    for x, z in reversed(pairs):
        u = TAIL_INPUT
        beta = beta[NEXT[states, u]] + gamma(u, PARITY[states, u], x, z)
    return beta


def crc_passes(bits, poly=CRC24B, length=24):
    register = (1 << length) - 1
    top = 1 << (length - 1)
    for bit in bits:
        feedback = ((register & top) != 0) ^ bool(bit)
        register = (register << 1) & ((1 << length) - 1)
        if feedback:
            register ^= poly
    return register == 0


class Decoder:
    def __init__(self, k, f1, f2, filler, et_mode, crc, max_iter, mode, ls, lp1, lp2, tail):
        self.k, self.m = k, k // 2
        index = np.arange(k, dtype=np.int64)
        self.pi = (f1 * index + f2 * index * index) % k
        self.filler, self.et_mode, self.crc, self.max_iter = filler, et_mode, crc, max_iter
        self.mode = mode
        self.ls, self.lp = ls, {1: lp1, 2: lp2}
        self.tail = tail
        self.windows = -(-self.m // WINDOW)
        self.nii_a = {}
        self.nii_s = {}
        self.nii_w = {}

    def half(self, h, extrinsic):
        code = 1 if h % 2 else 2
        mode = self.mode
        m = self.m
        new_extrinsic = np.zeros(self.k, dtype=np.int64)
        decision = np.zeros(self.k, dtype=np.int64)
        lapp_out = np.zeros(self.k, dtype=np.int64)
        next_a, next_s, next_w = None, None, {}
        states = np.arange(STATES)
        for e in range(2):
            j = e * m + np.arange(m)
            position = j if code == 1 else self.pi[j]
            la = np.zeros(m, dtype=np.int64) if h == 1 else extrinsic[position]
            lsa = np.clip(self.ls[position] + la, -mode.lsa_limit, mode.lsa_limit)
            lp = self.lp[code][j]

            # FORWARD
            alpha = np.zeros((m + 1, STATES), dtype=np.int64)
            if e == 0:
                alpha[0] = KNOWN
            else:
                alpha[0] = self.nii_a.get(code, EQUAL)
            for t in range(m):
                c = [alpha[t, PRED_STATE[:, i]] +
                     gamma(PRED_INPUT[:, i], PARITY[PRED_STATE[:, i], PRED_INPUT[:, i]],
                           lsa[t], lp[t]) for i in range(2)]
                alpha[t + 1] = mode.max_star(c[0], c[1])
            if e == 0:
                next_a = nii(alpha[m])

            # BACKWARD AND OUTPUT
            for w in range(self.windows):
                begin, end = WINDOW * w, min(WINDOW * (w + 1), m)
                if w == self.windows - 1:
                    if e == 1:
                        beta = tail_vector(self.tail, code)
                    else:
                        beta = self.nii_s.get(code, EQUAL)
                else:
                    beta = self.nii_w.get((code, e, w), EQUAL)
                for t in range(end - 1, begin - 1, -1):
                    a = alpha[t] - alpha[t, 0]
                    b = beta - beta[0]
                    q = []
                    for u in range(2):
                        v = a + np.where(PARITY[:, u] == 0, lp[t], 0) + b[NEXT[:, u]]
                        low = mode.max_star(mode.max_star(v[0], v[1]), mode.max_star(v[2], v[3]))
                        high = mode.max_star(mode.max_star(v[4], v[5]),
                                             mode.max_star(v[6], v[7]))
                        q.append(int(mode.max_star(low, high)))
                    lraw = q[0] - q[1]
                    lapp = int(lsa[t]) + lraw
                    p = position[t]
                    decision[p] = 1 if lapp < 0 else 0
                    lapp_out[p] = lapp
                    if mode.logmap:
                        new_extrinsic[p] = min(max(lraw, -128), 127)
                    else:
                        new_extrinsic[p] = min(max((3 * lraw + 2) >> 2, -128), 127)
                    c = [beta[NEXT[states, u]] + gamma(u, PARITY[states, u], lsa[t], lp[t])
                         for u in range(2)]
                    beta = mode.max_star(c[0], c[1])
                if w > 0:
                    next_w[(code, e, w - 1)] = nii(beta)
                elif e == 1:
                    next_s = nii(beta)
        self.nii_a[code] = next_a
        self.nii_s[code] = next_s
        for w in range(self.windows - 1):
            for e in range(2):
                key = (code, e, w)
                if key in next_w:
                    self.nii_w[key] = next_w[key]
                else:
                    self.nii_w.pop(key, None)
        return new_extrinsic, decision, lapp_out

    def run(self):
        extrinsic = np.zeros(self.k, dtype=np.int64)
        copies = {}
        last = 2 * self.max_iter
        for h in range(1, last + 1):
            extrinsic, decision, lapp = self.half(h, extrinsic)
            copies[h] = decision
            stop = False
            if self.et_mode == 1 and self.crc and crc_passes(decision[self.filler:]):
                stop = True
            if (self.et_mode == 2 and h % 2 == 0 and h >= 4
                    and np.array_equal(copies[h], copies[h - 2])):
                stop = True
            if stop or h == last:
                return h, decision, lapp
        raise AssertionError("unreachable")


def ints(text):
    return np.array([int(v) for v in text.split(",")], dtype=np.int64)


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: check_turbo.py CASES ANSWERS\n"
                 "CASES lines: block <id> <k> <f1> <f2> <filler> <et 0|1|2> <crc 0|1> <max_iter> "
                 "<logmap> <entries csv> <shift> <ls> <lp1> <lp2> <tail>\n"
                 "ANSWERS lines: block <id> <half_iters> <decisions> <lapp csv>")
    with open(sys.argv[1]) as cases, open(sys.argv[2], "w") as answers:
        for line in cases:
            words = line.split()
            if len(words) != 16 or words[0] != "block":
                continue
            k, f1, f2, filler, et_mode, crc, max_iter, logmap = map(int, words[2:10])
            mode = Mode(logmap == 1, ints(words[10]), int(words[11]))
            decoder = Decoder(k, f1, f2, filler, et_mode, crc == 1, max_iter, mode,
                              ints(words[12]), ints(words[13]), ints(words[14]), ints(words[15]))
            half_iters, decision, lapp = decoder.run()
            answers.write(f"block {words[1]} {half_iters} {''.join(str(int(b)) for b in decision)} "
                          f"{','.join(str(int(v)) for v in lapp)}\n")


if __name__ == "__main__":
    main()
