#!/usr/bin/env python3
import argparse
import heapq
import itertools
import sys

import numpy as np

STATES = 8
LLR_MIN, LLR_MAX = -32, 31
LSA_LIMIT = {"max-log": 95, "log-MAP": 88}
CORRECTION_MAX = 7  # largest 3-bit table entry
PAIR_LIMIT = 512
KNOWN_OTHER = -128
STEPS = 3

# The review case: code 1 tail pairs (x, z) of tail steps 0, 1, 2.
REVIEW_TAIL = ((-32, -32), (31, -32), (-32, -32))

# TRELLIS
# State 4 s1 + 2 s2 + s3; a = u ^ s2 ^ s3, p = a ^ s1 ^ s3, next (a, s1, s2).
NEXT = [[0, 0] for _ in range(STATES)]
PARITY = [[0, 0] for _ in range(STATES)]
for state in range(STATES):
    s1, s2, s3 = (state >> 2) & 1, (state >> 1) & 1, state & 1
    for u in range(2):
        a = u ^ s2 ^ s3
        NEXT[state][u] = 4 * a + 2 * s1 + s2
        PARITY[state][u] = a ^ s1 ^ s3


def tail_input(state):
    return ((state >> 1) & 1) ^ (state & 1)


# VARIABLES
# x0 z0 x1 z1 x2 z2: the tail pairs of tail steps 0 to 2. Then Lsa and Lp of the backward
# steps at t = M-1, M-2, M-3. Then one correction per max-star node of steps 1 and 2.
TAIL_VARS = 6


def lsa_var(step):
    return TAIL_VARS + 2 * (step - 1)


def lp_var(step):
    return TAIL_VARS + 2 * (step - 1) + 1


def correction_var(step, state):
    return TAIL_VARS + 2 * STEPS + STATES * (step - 1) + state


NUM_VARS = TAIL_VARS + 2 * STEPS + STATES * (STEPS - 1)


def names():
    labels = ["x0", "z0", "x1", "z1", "x2", "z2"]
    for step in range(1, STEPS + 1):
        labels += [f"Lsa{step}", f"Lp{step}"]
    for step in range(1, STEPS):
        labels += [f"e{step}({state})" for state in range(STATES)]
    return labels


# SYMBOLIC METRICS
# A metric is the maximum of affine terms, each a coefficient row over the variables and a
# constant. A max-star node with a free correction adds its correction variable to each term.
def tail_vector():
    vector = []
    for state in range(STATES):
        row = np.zeros(NUM_VARS, dtype=np.int64)
        current = state
        for step in range(3):
            u = tail_input(current)
            if u == 0:
                row[2 * step] += 1
            if PARITY[current][u] == 0:
                row[2 * step + 1] += 1
            current = NEXT[current][u]
        constant = 0 if current == 0 else KNOWN_OTHER
        vector.append([(row, constant)])
    return vector


def gamma_row(step, state, u):
    row = np.zeros(NUM_VARS, dtype=np.int64)
    if u == 0:
        row[lsa_var(step)] += 1
    if PARITY[state][u] == 0:
        row[lp_var(step)] += 1
    return row


def candidates(beta, step, state, u):
    branch = gamma_row(step, state, u)
    return [(row + branch, constant) for row, constant in beta[NEXT[state][u]]]


def backward(beta, step, corrected):
    result = []
    for state in range(STATES):
        terms = candidates(beta, step, state, 0) + candidates(beta, step, state, 1)
        if corrected:
            extra = np.zeros(NUM_VARS, dtype=np.int64)
            extra[correction_var(step, state)] = 1
            terms = [(row + extra, constant) for row, constant in terms]
        result.append(terms)
    return result


# DIRECT RECURSION
# The specification's recursion on numbers, to check the symbolic form and the maxima found.
def direct_tail(tail):
    beta = [0 if state == 0 else KNOWN_OTHER for state in range(STATES)]
    for step in (2, 1, 0):
        x, z = tail[step]
        new = []
        for state in range(STATES):
            u = tail_input(state)
            gamma = (x if u == 0 else 0) + (z if PARITY[state][u] == 0 else 0)
            new.append(beta[NEXT[state][u]] + gamma)
        beta = new
    return beta


def direct_pairs(point, corrections):
    """Candidate pairs of steps 1 to 3, corrections[step][state] added by each max-star."""
    beta = direct_tail([(point[0], point[1]), (point[2], point[3]), (point[4], point[5])])
    pairs = {}
    for step in range(1, STEPS + 1):
        lsa, lp = point[lsa_var(step)], point[lp_var(step)]
        new = []
        for state in range(STATES):
            c = []
            for u in range(2):
                gamma = (lsa if u == 0 else 0) + (lp if PARITY[state][u] == 0 else 0)
                c.append(beta[NEXT[state][u]] + gamma)
            pairs[(step, state)] = c
            extra = corrections(step, state, c[0] - c[1]) if step < STEPS else 0
            new.append(max(c) + extra)
        beta = new
    return pairs


def evaluate(terms, point):
    return max(int(row @ point) + constant for row, constant in terms)


# BRANCH AND BOUND
# Maximum over the integer box of min over b of h_b(v), each h_b affine. The bound of a box,
# min over b of the largest h_b on the box, is sound and exact on a single point, so the
# search ends with a proved maximum and a point that reaches it.
def maximize_min(rows, constants, low, high):
    rows = np.array(rows, dtype=np.int64)
    constants = np.array(constants, dtype=np.int64)
    low = low.copy()
    high = high.copy()

    # A variable that no h_b decreases is best at its top, and one that none increases at
    # its bottom.
    for var in range(rows.shape[1]):
        column = rows[:, var]
        if (column >= 0).all():
            low[var] = high[var]
        elif (column <= 0).all():
            high[var] = low[var]

    def upper(lo, hi):
        tops = constants + np.maximum(rows * lo, rows * hi).sum(axis=1)
        return int(tops.min())

    def value(point):
        return int((constants + rows @ point).min())

    def probe(lo, hi):
        # The corner that maximizes the h_b with the lowest bound, and the rounded centre.
        tops = constants + np.maximum(rows * lo, rows * hi).sum(axis=1)
        weakest = rows[int(tops.argmin())]
        corner = np.where(weakest > 0, hi, np.where(weakest < 0, lo, (lo + hi) // 2))
        centre = (lo + hi) // 2
        best = max((value(corner), tuple(corner)), (value(centre), tuple(centre)))
        return best[0], np.array(best[1], dtype=np.int64)

    best_value, best_point = probe(low, high)
    heap = [(-upper(low, high), 0, low, high)]
    serial = 1
    nodes = 0
    while heap:
        bound, _, lo, hi = heapq.heappop(heap)
        bound = -bound
        if bound <= best_value:
            break
        nodes += 1
        found, point = probe(lo, hi)
        if found > best_value:
            best_value, best_point = found, point
        if bound <= best_value:
            continue
        width = hi - lo
        mixed = np.array([(rows[:, v] > 0).any() and (rows[:, v] < 0).any()
                          for v in range(rows.shape[1])])
        score = np.where(mixed & (width > 0), width, -1)
        var = int(score.argmax())
        if score[var] < 0:
            continue  # a single point, already probed
        middle = (lo[var] + hi[var]) // 2
        for part_lo, part_hi in ((lo[var], middle), (middle + 1, hi[var])):
            child_lo = lo.copy()
            child_hi = hi.copy()
            child_lo[var], child_hi[var] = part_lo, part_hi
            child_bound = upper(child_lo, child_hi)
            if child_bound > best_value:
                heapq.heappush(heap, (-child_bound, serial, child_lo, child_hi))
                serial += 1
    return best_value, best_point, nodes


def maximize_difference(plus, minus, low, high):
    """Max over the box of max(plus) - max(minus): for each plus term, the max of the min over
    the minus terms."""
    best = None
    nodes = 0
    for row, constant in plus:
        rows = [row - other for other, _ in minus]
        constants = [constant - other_constant for _, other_constant in minus]
        found, point, searched = maximize_min(rows, constants, low, high)
        nodes += searched
        if best is None or found > best[0]:
            best = (found, point)
    return best[0], best[1], nodes


# ONE MODE
def box(lsa_limit, corrected, tail=None, lsa_fixed=None):
    low = np.zeros(NUM_VARS, dtype=np.int64)
    high = np.zeros(NUM_VARS, dtype=np.int64)
    low[:TAIL_VARS], high[:TAIL_VARS] = LLR_MIN, LLR_MAX
    if tail is not None:
        flat = np.array([value for pair in tail for value in pair], dtype=np.int64)
        low[:TAIL_VARS] = flat
        high[:TAIL_VARS] = flat
    for step in range(1, STEPS + 1):
        if lsa_fixed is None:
            low[lsa_var(step)], high[lsa_var(step)] = -lsa_limit, lsa_limit
        else:
            low[lsa_var(step)] = high[lsa_var(step)] = lsa_fixed[step - 1]
        low[lp_var(step)], high[lp_var(step)] = LLR_MIN, LLR_MAX
    if corrected:
        for step in range(1, STEPS):
            for state in range(STATES):
                high[correction_var(step, state)] = CORRECTION_MAX
    return low, high


def metrics(corrected):
    beta = tail_vector()
    levels = [beta]
    for step in range(1, STEPS):
        beta = backward(beta, step, corrected)
        levels.append(beta)
    return levels


def pair_maxima(levels, low, high):
    """Largest |c0 - c1| of every compare of steps 1 to 3, with a point reaching it."""
    result = {}
    total_nodes = 0
    for step in range(1, STEPS + 1):
        beta = levels[step - 1]
        for state in range(STATES):
            c0 = candidates(beta, step, state, 0)
            c1 = candidates(beta, step, state, 1)
            up, up_point, nodes_up = maximize_difference(c0, c1, low, high)
            down, down_point, nodes_down = maximize_difference(c1, c0, low, high)
            total_nodes += nodes_up + nodes_down
            result[(step, state)] = max((up, tuple(up_point)), (down, tuple(down_point)))
    return result, total_nodes


def span_maxima(levels, low, high):
    """Largest spread of the tail vector and of the metric vectors after steps 1 and 2."""
    spans = []
    for beta in levels:
        largest = 0
        for first in range(STATES):
            for second in range(STATES):
                if first != second:
                    found, _, _ = maximize_difference(beta[first], beta[second], low, high)
                    largest = max(largest, found)
        spans.append(largest)
    return spans


def confirm(result, corrected):
    """Each maximum is reached by the direct recursion at its point."""
    for (step, state), (found, point) in result.items():
        point = np.array(point, dtype=np.int64)

        def corrections(node_step, node_state, difference):
            return int(point[correction_var(node_step, node_state)]) if corrected else 0

        c = direct_pairs(point, corrections)[(step, state)]
        if abs(c[0] - c[1]) != found:
            sys.exit(f"step {step} state {state}: the point gives {abs(c[0] - c[1])}, "
                     f"the search {found}")


def self_check(levels_plain, levels_corrected, rng):
    """The symbolic metrics equal the direct recursion at random points."""
    for _ in range(2000):
        point = np.zeros(NUM_VARS, dtype=np.int64)
        point[:TAIL_VARS] = rng.integers(LLR_MIN, LLR_MAX + 1, TAIL_VARS)
        for step in range(1, STEPS + 1):
            point[lsa_var(step)] = rng.integers(-95, 96)
            point[lp_var(step)] = rng.integers(LLR_MIN, LLR_MAX + 1)
        for step in range(1, STEPS):
            for state in range(STATES):
                point[correction_var(step, state)] = rng.integers(0, CORRECTION_MAX + 1)
        for levels, corrected in ((levels_plain, False), (levels_corrected, True)):

            def corrections(node_step, node_state, difference):
                return int(point[correction_var(node_step, node_state)]) if corrected else 0

            pairs = direct_pairs(point, corrections)
            for step in range(1, STEPS + 1):
                for state in range(STATES):
                    symbolic = [evaluate(candidates(levels[step - 1], step, state, u), point)
                                for u in range(2)]
                    if symbolic != pairs[(step, state)]:
                        sys.exit(f"symbolic metrics differ from the recursion at step {step} "
                                 f"state {state}: {symbolic} {pairs[(step, state)]}")


# TABLES
def table_correction(entries, shift):
    def correction(step, state, difference):
        return entries[min(abs(difference) >> shift, 7)]
    return correction


def table_pair_distance(point, entries, shift):
    pairs = direct_pairs(point, table_correction(entries, shift))
    return {key: abs(c[0] - c[1]) for key, c in pairs.items()}


def describe_point(point):
    labels = names()
    used = [f"{labels[v]}={int(point[v])}" for v in range(TAIL_VARS + 2 * STEPS)]
    return " ".join(used)


def print_table(title, result):
    print(title)
    print("  step  " + " ".join(f"{state:>5}" for state in range(STATES)) + "    max")
    for step in range(1, STEPS + 1):
        row = [result[(step, state)][0] for state in range(STATES)]
        print(f"  {step:>4}  " + " ".join(f"{value:>5}" for value in row) + f"  {max(row):>5}")


def worst(result):
    key = max(result, key=lambda item: result[item][0])
    return key, result[key][0], np.array(result[key][1], dtype=np.int64)


def main():
    parser = argparse.ArgumentParser(
        description="Exact largest distance between the two candidates of every compare in the "
        "first three backward steps from the tail vector, both decoding modes.")
    parser.parse_args()
    rng = np.random.default_rng(1)
    levels_plain = metrics(False)
    levels_corrected = metrics(True)
    self_check(levels_plain, levels_corrected, rng)
    print("symbolic metrics agree with the recursion at 2000 random points")

    review_vector = direct_tail(REVIEW_TAIL)
    spread = max(review_vector) - min(review_vector)
    print(f"review case tail vector spread: {spread}")

    failed = False
    summary = []
    for mode, lsa_limit in LSA_LIMIT.items():
        low, high = box(lsa_limit, False)
        plain, nodes = pair_maxima(levels_plain, low, high)
        confirm(plain, False)
        label = f"{mode}, |Lsa| <= {lsa_limit}, no correction"
        print_table(f"{label} ({nodes} boxes split)", plain)
        key, value, point = worst(plain)
        print(f"  worst: step {key[0]} state {key[1]}, {value}, at {describe_point(point)}")
        summary.append((label, value))
        failed |= value >= PAIR_LIMIT
        spans = span_maxima(levels_plain, low, high)
        print("  largest vector spread from the tail vector on: " + ", ".join(
            f"{spread} (step {step})" for step, spread in enumerate(spans)))

        if mode == "log-MAP":
            # Every table of constant entries adds the same amount at every max-star, so it
            # compares exactly as max-log at this Lsa limit. Checked here at the worst points
            # for the all-seven table and every shift.
            for shift in range(4):
                for (step, state), (found, point) in plain.items():
                    point = np.array(point, dtype=np.int64)
                    seen = table_pair_distance(point, [7] * 8, shift)[(step, state)]
                    if seen != found:
                        sys.exit(f"all-seven table, shift {shift}: {seen} at the point of {found}")
            summary.append(("log-MAP, all-seven table, every shift", value))

            # Any table: each max-star adds its own correction in [0, 7].
            low, high = box(lsa_limit, True)
            free, nodes = pair_maxima(levels_corrected, low, high)
            confirm(free, True)
            label = f"log-MAP, |Lsa| <= {lsa_limit}, any correction in [0, 7] at each max-star"
            print_table(f"{label} ({nodes} boxes split)", free)
            key, value, point = worst(free)
            print(f"  worst: step {key[0]} state {key[1]}, {value}, at {describe_point(point)}, "
                  "corrections " + " ".join(
                      f"{names()[v]}={int(point[v])}" for v in range(TAIL_VARS + 2 * STEPS,
                                                                     NUM_VARS)
                      if point[v] != 0))
            summary.append(("log-MAP, any table", value))
            spans = span_maxima(levels_corrected, low, high)
            print("  largest vector spread from the tail vector on: " + ", ".join(
                f"{spread} (step {step})" for step, spread in enumerate(spans)))
            failed |= value >= PAIR_LIMIT

            # Tables of zeros and sevens that switch at one index, tried at the points found
            # above, show how close a real table comes to that bound.
            reached = 0
            for shift in range(4):
                for index in range(8):
                    for rising in (False, True):
                        entries = [7 if (i >= index if rising else i <= index) else 0
                                   for i in range(8)]
                        for (step, state), (found, point) in free.items():
                            seen = table_pair_distance(np.array(point, dtype=np.int64), entries,
                                                       shift)[(step, state)]
                            reached = max(reached, seen)
            print(f"  largest distance of a step table of 0 and 7 at those points: {reached}")
            summary.append(("log-MAP, step tables of 0 and 7 at the worst points", reached))

        # Review case: the tail fixed, Lsa at its limit with either sign at each step.
        cases = [(False, levels_plain, f"{mode}, review case, |Lsa| = {lsa_limit}")]
        if mode == "log-MAP":
            cases.append((True, levels_corrected,
                          f"{mode}, review case, |Lsa| = {lsa_limit}, any table"))
        for corrected, levels, label in cases:
            review = 0
            for signs in itertools.product((-1, 1), repeat=STEPS):
                lsa_fixed = [sign * lsa_limit for sign in signs]
                low, high = box(lsa_limit, corrected, REVIEW_TAIL, lsa_fixed)
                found, _ = pair_maxima(levels, low, high)
                review = max(review, max(value for value, _ in found.values()))
            summary.append((label, review))

    print("summary")
    for label, value in summary:
        print(f"  {label:64} {value:>4}")
    if failed:
        print(f"A compare reaches {PAIR_LIMIT}: the tail vector must be saturated.")
        return 1
    print(f"every compare of the first three steps stays below {PAIR_LIMIT}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
