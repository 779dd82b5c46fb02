#!/usr/bin/env python3
import argparse
import math
import multiprocessing
import pathlib
import sys
import time

import numpy as np

CASES = pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases"
sys.path.insert(0, str(CASES))
import ldpc_codes  # noqa: E402

BUDGET_CODE = CASES / "ldpc" / "r12_z96.txt"
TB_CRC_POLY = 0x864CFB  # CRC24A
TB_CRC_LEN = 24
MIN_SUM_SCALE = 0.75
LLR_SCALE = 4.0
LLR_MIN, LLR_MAX = -32, 31
APP_MIN, APP_MAX = -127, 127
MAGNITUDE_MAX = 31
BP_MESSAGE_MAX = 30.0
TARGET_FER = 0.01
MODELS = ("float", "fixed", "bp")
STOP_MODES = ("off", "crc", "syndrome")


# CODE
class Graph:
    def __init__(self, code):
        self.code = code
        self.z, self.k, self.n = code.z, code.k, code.n
        check_rows = np.arange(code.z)[None, :]
        self.layers = []
        for row in code.rows:
            columns = np.array([column for column, _ in row])[:, None]
            shifts = np.array([shift for _, shift in row])[:, None]
            self.layers.append(columns * code.z + (check_rows + shifts) % code.z)
        self.parity_generator = parity_generator(code)

    # Codewords (blocks, N) of the information bits (blocks, K)
    def encode(self, information):
        parity = gf2_product(information, self.parity_generator)
        return np.concatenate([information, parity], axis=1)

    def syndrome_weight(self, codewords):
        bits = codewords.T
        weight = np.zeros(codewords.shape[0], dtype=np.int64)
        for index in self.layers:
            weight += np.bitwise_xor.reduce(bits[index], axis=0).sum(axis=0, dtype=np.int64)
        return weight


def gf2_product(bits, matrix):
    return (np.matmul(bits.astype(np.float32), matrix) % 2.0).astype(np.uint8)


# The parity bits p solve Hp p = Hs u. Hp is inverted once by elimination over GF(2), with
# each row held as an integer whose low M bits are Hp and whose high M bits collect the inverse.
def parity_generator(code):
    m, k = code.mb * code.z, code.k
    parity_columns = list(range(code.kb, code.nb))
    rows = [word | (1 << (m + i)) for i, word in
            enumerate(ldpc_codes.expanded_rows(code, parity_columns))]
    for column in range(m):
        bit = 1 << column
        pivot = next((i for i in range(column, m) if rows[i] & bit), None)
        if pivot is None:
            raise SystemExit(f"{code.name}: parity part is singular")
        rows[column], rows[pivot] = rows[pivot], rows[column]
        for i in range(m):
            if i != column and rows[i] & bit:
                rows[i] ^= rows[column]
    inverse = np.array([[(row >> (m + j)) & 1 for j in range(m)] for row in rows], dtype=np.float32)
    systematic = ldpc_codes.expanded_rows(code, list(range(code.kb)))
    hs = np.array([[(word >> j) & 1 for j in range(k)] for word in systematic], dtype=np.float32)
    generator = (inverse @ hs) % 2.0  # M x K
    return np.ascontiguousarray(generator.T)  # K x M, so that parity = u G


# TB CRC
# The register starts at all ones, so the parity of a message is affine in its bits:
# crc(a) = a W + crc(0), with row i of W the parity of a unit message minus crc(0).
def crc_parity_loop(bits, poly=TB_CRC_POLY, length=TB_CRC_LEN):
    mask = (1 << length) - 1
    register = np.full(bits.shape[0], mask, dtype=np.int64)
    for i in range(bits.shape[1]):
        feedback = bits[:, i].astype(np.int64) ^ (register >> (length - 1))
        register = ((register << 1) & mask) ^ (feedback * poly)
    return ((register[:, None] >> np.arange(length - 1, -1, -1)) & 1).astype(np.uint8)


class TbCrc:
    def __init__(self, payload_bits):
        units = np.concatenate([np.zeros((1, payload_bits), dtype=np.uint8),
                                np.eye(payload_bits, dtype=np.uint8)])
        parities = crc_parity_loop(units)
        self.offset = parities[0]
        self.weights = (parities[1:] ^ parities[0]).astype(np.float32)
        self.payload_bits = payload_bits

    def parity(self, payload):
        return gf2_product(payload, self.weights) ^ self.offset

    def passes(self, block):
        payload, parity = block[:, :self.payload_bits], block[:, self.payload_bits:]
        return (self.parity(payload) == parity).all(axis=1)


# CHANNEL
def sigma_of(ebn0_db, rate):
    return math.sqrt(1.0 / (2.0 * rate * 10.0 ** (ebn0_db / 10.0)))


# BPSK sends bit 0 as +1, so 2 y / sigma^2 is log(P(0)/P(1)).
def received_values(codewords, noise, sigma):
    return (1.0 - 2.0 * codewords) + sigma * noise


# The test demodulator: sat(floor(4 * 2 y / sigma^2 + 0.5), -32, 31), as the reference channel
def quantise(received, sigma):
    gain = LLR_SCALE * 2.0 / (sigma * sigma)
    return np.clip(np.floor(received * gain + 0.5), LLR_MIN, LLR_MAX).astype(np.int16)


# DECODERS
# Each decoder takes channel LLRs (N, blocks) and returns, per iteration t = 1..iterations,
# the decisions of bits 0..K-1 (K, blocks) and whether the zero-syndrome stop holds after t.
def smallest_two(magnitude):
    first = magnitude.argmin(axis=0)
    minimum = np.take_along_axis(magnitude, first[None], axis=0)[0]
    rest = magnitude.copy()
    np.put_along_axis(rest, first[None], np.iinfo(rest.dtype).max
                      if np.issubdtype(rest.dtype, np.integer) else np.inf, axis=0)
    second = rest.min(axis=0)
    return first, minimum, second


def layered_min_sum(graph, llr, iterations, fixed):
    app = llr.astype(np.int16 if fixed else np.float32)
    messages = [np.zeros((index.shape[0],) + (graph.z, llr.shape[1]), dtype=app.dtype)
                for index in graph.layers]
    for _ in range(iterations):
        checks_held = np.ones(llr.shape[1], dtype=bool)
        signs_kept = np.ones(llr.shape[1], dtype=bool)
        for layer, index in enumerate(graph.layers):
            read = app[index]
            q = read - messages[layer]
            if fixed:
                np.clip(q, APP_MIN, APP_MAX, out=q)
            negative = q < 0
            first, minimum, second = smallest_two(np.abs(q))
            if fixed:
                minimum = np.minimum((3 * minimum + 2) >> 2, MAGNITUDE_MAX)
                second = np.minimum((3 * second + 2) >> 2, MAGNITUDE_MAX)
            else:
                minimum = MIN_SUM_SCALE * minimum
                second = MIN_SUM_SCALE * second
            edge = np.arange(index.shape[0])[:, None, None]
            magnitude = np.where(edge == first[None], second[None], minimum[None])
            flip = negative ^ np.bitwise_xor.reduce(negative, axis=0)[None]
            new = np.where(flip, -magnitude, magnitude).astype(app.dtype)
            messages[layer] = new
            written = q + new
            if fixed:
                np.clip(written, APP_MIN, APP_MAX, out=written)
            checks_held &= ~np.bitwise_xor.reduce(read < 0, axis=0).any(axis=0)
            signs_kept &= ~((written < 0) != (read < 0)).any(axis=(0, 1))
            app[index] = written
        yield app[:graph.k] < 0, checks_held & signs_kept, app


# Flooding sum-product with phi(x) = -ln(tanh(x / 2)), which is its own inverse.
def phi(x):
    x = np.clip(x, 1.0e-7, BP_MESSAGE_MAX)
    return -np.log(np.tanh(0.5 * x))


def belief_propagation(graph, llr, iterations):
    llr = llr.astype(np.float64)
    total = llr.copy()
    messages = [np.zeros((index.shape[0],) + (graph.z, llr.shape[1])) for index in graph.layers]
    for _ in range(iterations):
        updated = []
        for layer, index in enumerate(graph.layers):
            q = total[index] - messages[layer]
            negative = q < 0
            magnitude = phi(np.abs(q))
            others = phi(magnitude.sum(axis=0)[None] - magnitude)
            flip = negative ^ np.bitwise_xor.reduce(negative, axis=0)[None]
            updated.append(np.where(flip, -others, others))
        messages = updated
        total = llr.copy()
        for layer, index in enumerate(graph.layers):
            total[index] += messages[layer]
        decisions = total < 0
        held = np.ones(llr.shape[1], dtype=bool)
        for index in graph.layers:
            held &= ~np.bitwise_xor.reduce(decisions[index], axis=0).any(axis=0)
        yield decisions[:graph.k], held, total


# BLOCK RESULTS
# Blocks and noise come in chunks seeded by the seed, the Eb/N0 in mdB and the chunk index,
# so models compared at one point see the same channel.
CHUNK = 500


class Setup:
    def __init__(self, code_path):
        self.graph = Graph(ldpc_codes.read_code(code_path))
        self.crc = TbCrc(self.graph.k - TB_CRC_LEN)
        self.rate = self.graph.code.kb / self.graph.code.nb


_SETUP = {}


def setup_of(code_path):
    if code_path not in _SETUP:
        _SETUP[code_path] = Setup(code_path)
    return _SETUP[code_path]


# Per block and iteration: copy wrong, CRC passed, zero-syndrome stop; as (iterations, blocks).
def chunk_outcomes(code_path, model, ebn0_db, seed, first, size, iterations):
    setup = setup_of(code_path)
    graph, crc = setup.graph, setup.crc
    entropy = [seed, int(round(ebn0_db * 1000)) + 10000, first // CHUNK]
    rng = np.random.default_rng(np.random.SeedSequence(entropy))
    payload = rng.integers(0, 2, size=(size, crc.payload_bits), dtype=np.uint8)
    information = np.concatenate([payload, crc.parity(payload)], axis=1)
    codewords = graph.encode(information)
    noise = rng.standard_normal(codewords.shape)
    sigma = sigma_of(ebn0_db, setup.rate)
    received = received_values(codewords, noise, sigma)
    if model == "fixed":
        decoder = layered_min_sum(graph, quantise(received, sigma).T, iterations, fixed=True)
    elif model == "float":
        decoder = layered_min_sum(graph, (2.0 / sigma ** 2 * received).T, iterations, fixed=False)
    else:
        decoder = belief_propagation(graph, (2.0 / sigma ** 2 * received).T, iterations)
    wrong, crc_pass, syndrome = [], [], []
    for decisions, stop, _ in decoder:
        copy = decisions.T.astype(np.uint8)
        wrong.append((copy != information).any(axis=1))
        crc_pass.append(crc.passes(copy))
        syndrome.append(stop)
    return np.array(wrong), np.array(crc_pass), np.array(syndrome)


def outcomes(code_path, model, ebn0_db, blocks, seed, iterations=8, jobs=1):
    chunks = [(code_path, model, ebn0_db, seed, first, min(CHUNK, blocks - first), iterations)
              for first in range(0, blocks, CHUNK)]
    if jobs > 1 and len(chunks) > 1:
        with multiprocessing.Pool(min(jobs, len(chunks))) as pool:
            results = pool.starmap(chunk_outcomes, chunks)
    else:
        results = [chunk_outcomes(*chunk) for chunk in chunks]
    return tuple(np.concatenate(parts, axis=1) for parts in zip(*results))


# The first iteration whose stop condition holds ends the block; without one, the last.
def stopped(wrong, condition):
    iterations = wrong.shape[0]
    held = condition.any(axis=0)
    used = np.where(held, condition.argmax(axis=0) + 1, iterations)
    error = wrong[used - 1, np.arange(wrong.shape[1])]
    return used, error


def summary(wrong, crc_pass, syndrome, stop):
    if stop == "off":
        used = np.full(wrong.shape[1], wrong.shape[0])
        return used, wrong[-1], np.zeros(wrong.shape[1], dtype=bool)
    condition = crc_pass if stop == "crc" else syndrome
    used, error = stopped(wrong, condition)
    undetected = condition.any(axis=0) & error
    return used, error, undetected


def wilson(errors, blocks, z=1.96):
    p = errors / blocks
    centre = (p + z * z / (2 * blocks)) / (1 + z * z / blocks)
    spread = math.sqrt(p * (1 - p) / blocks + z * z / (4 * blocks * blocks))
    half = z * spread / (1 + z * z / blocks)
    return max(centre - half, 0.0), centre + half


def frame_errors(args, model, ebn0_db, blocks):
    wrong, _, _ = outcomes(args.code, model, ebn0_db, blocks, args.seed, args.iterations,
                           args.jobs)
    return int(np.count_nonzero(wrong[-1]))


# THRESHOLD
def log_linear_fit(points):
    x = np.array([p[0] for p in points])
    errors = np.array([p[1] for p in points], dtype=float)
    blocks = np.array([p[2] for p in points], dtype=float)
    fer = errors / blocks
    weight = errors * (1.0 - fer)  # inverse variance of log(fer)
    slope, intercept = np.polyfit(x, np.log(fer), 1, w=np.sqrt(weight))
    return (math.log(TARGET_FER) - intercept) / slope, slope


def threshold(args):
    start = time.time()
    model = args.model

    # COARSE SWEEP
    coarse = []
    ebn0 = args.coarse_start
    while True:
        errors = frame_errors(args, model, ebn0, args.coarse_blocks)
        coarse.append((ebn0, errors, args.coarse_blocks))
        print(f"coarse {ebn0:.3f} dB: {errors}/{args.coarse_blocks}", flush=True)
        if errors < TARGET_FER * args.coarse_blocks / 3 or ebn0 > 6.0:
            break
        ebn0 += args.coarse_step
    above = [p for p in coarse if p[1] >= TARGET_FER * p[2]]
    bracket = ([above[-1]] if above else []) + [p for p in coarse[len(above):] if p[1] > 0][:1]
    centre, _ = log_linear_fit(bracket) if len(bracket) == 2 else (coarse[-1][0], 0)
    centre = round(centre / args.fine_step) * args.fine_step

    # FINE POINTS
    fine = []
    for offset in range(-(args.fine_points // 2), args.fine_points // 2 + 1):
        ebn0 = round(centre + offset * args.fine_step, 3)
        errors = frame_errors(args, model, ebn0, args.fine_blocks)
        fine.append((ebn0, errors, args.fine_blocks))
        print(f"fine {ebn0:.3f} dB: {errors}/{args.fine_blocks} "
              f"FER {errors / args.fine_blocks:.4f}", flush=True)
    estimate, slope = log_linear_fit(fine)

    # Parametric bootstrap of the binomial counts
    rng = np.random.default_rng(args.seed)
    resampled = []
    for _ in range(args.bootstrap):
        counts = [(x, max(int(rng.binomial(n, e / n)), 1), n) for x, e, n in fine]
        resampled.append(log_linear_fit(counts)[0])
    low, high = np.percentile(resampled, [2.5, 97.5])
    total_blocks = sum(p[2] for p in coarse + fine)
    print(f"slope {slope / math.log(10):.2f} decades per dB")
    print(f"{model} layered min-sum threshold {estimate:.3f} dB "
          f"(95% interval {low:.3f} to {high:.3f} dB), {args.iterations} iterations, "
          f"{total_blocks} blocks, seed {args.seed}, {time.time() - start:.0f} s")
    return estimate


# POINT
def point(args):
    start = time.time()
    for model in args.model:
        wrong, crc_pass, syndrome = outcomes(args.code, model, args.ebn0, args.blocks, args.seed,
                                             args.iterations, args.jobs)
        for stop in args.stop:
            used, error, undetected = summary(wrong, crc_pass, syndrome, stop)
            errors = int(np.count_nonzero(error))
            low, high = wilson(errors, args.blocks)
            spread = used.std(ddof=1) / math.sqrt(used.size)
            print(f"{model} {args.ebn0:.3f} dB stop {stop}: FER {errors}/{args.blocks} = "
                  f"{errors / args.blocks:.4f} (95% {low:.4f} to {high:.4f}), "
                  f"mean iterations {used.mean():.3f} (+-{1.96 * spread:.3f}), "
                  f"wrong blocks that stopped on their check {int(undetected.sum())}",
                  flush=True)
    print(f"{pathlib.Path(args.code).name}, {args.blocks} blocks, at most {args.iterations} "
          f"iterations, seed {args.seed}, {time.time() - start:.0f} s")


# SELF-CHECK
def sat(x, low=APP_MIN, high=APP_MAX):
    return max(low, min(high, x))


def scaled(magnitude):
    return min((3 * magnitude + 2) >> 2, MAGNITUDE_MAX)


# The decoder rules of the specification for one block, written out edge by edge with Python
# integers, to hold the vectorized fixed-point decoder against.
def scalar_min_sum(code, llr, iterations):
    z = code.z
    app = [int(value) for value in llr]
    old = [[[0] * len(row) for _ in range(z)] for row in code.rows]
    trace = []
    for _ in range(iterations):
        checks_held = True
        signs_kept = True
        for i, row in enumerate(code.rows):
            for r in range(z):
                positions = [column * z + (r + shift) % z for column, shift in row]
                read = [app[p] for p in positions]
                q = [sat(v - old[i][r][k]) for k, v in enumerate(read)]
                magnitude = [abs(value) for value in q]
                minimum = min(magnitude)
                first = magnitude.index(minimum)
                second = min(m for k, m in enumerate(magnitude) if k != first)
                sign = 0
                for value in q:
                    sign ^= value < 0
                parity = 0
                for value in read:
                    parity ^= value < 0
                checks_held &= parity == 0
                for k, p in enumerate(positions):
                    size = scaled(second) if k == first else scaled(minimum)
                    new = -size if sign ^ (q[k] < 0) else size
                    old[i][r][k] = new
                    app[p] = sat(q[k] + new)
                    signs_kept &= (app[p] < 0) == (read[k] < 0)
        trace.append((list(app), checks_held and signs_kept))
    return trace


def self_check(args):
    failures = 0

    # FIXED-POINT DECODER AGAINST THE EDGE-BY-EDGE RULES
    for name, ebn0_db in (("mb4_z57", 1.5), ("r12_z8", 1.0), ("r56_z24", 3.5), ("r12_z24", 2.5)):
        code = ldpc_codes.read_code(CASES / "ldpc" / f"{name}.txt")
        graph = Graph(code)
        rng = np.random.default_rng(args.seed)
        information = rng.integers(0, 2, size=(6, graph.k), dtype=np.uint8)
        codewords = graph.encode(information)
        sigma = sigma_of(ebn0_db, code.kb / code.nb)
        received = received_values(codewords, rng.standard_normal(codewords.shape), sigma)
        llr = quantise(received, sigma)
        vector = [(app.copy(), stop.copy()) for _, stop, app in
                  layered_min_sum(graph, llr.T, 8, fixed=True)]
        agree = True
        stops = 0
        for block in range(llr.shape[0]):
            for t, (app, stop) in enumerate(scalar_min_sum(code, llr[block], 8)):
                agree &= app == vector[t][0][:, block].tolist() and stop == vector[t][1][block]
                stops += stop
        failures += not agree
        print(f"{name}: fixed-point decoder {'matches' if agree else 'DIFFERS FROM'} the "
              f"edge-by-edge rules over 6 blocks and 8 iterations ({stops} stop points)")

    # ENCODER AND NOISELESS DECODE OF EVERY TABLE
    for path in sorted((CASES / "ldpc").glob("*.txt")):
        graph = Graph(ldpc_codes.read_code(path))
        rng = np.random.default_rng(args.seed)
        information = rng.integers(0, 2, size=(16, graph.k), dtype=np.uint8)
        codewords = graph.encode(information)
        weight = graph.syndrome_weight(codewords)
        noiseless = np.where(codewords.T == 0, LLR_MAX, -LLR_MAX).astype(np.int16)
        decoded = [d for d, _, _ in layered_min_sum(graph, noiseless, 1, fixed=True)][-1]
        good = not weight.any() and (decoded.T == information).all()
        failures += not good
        print(f"{path.stem}: encoder {'ok' if not weight.any() else 'WRONG'}, "
              f"noiseless fixed-point decode {'ok' if good else 'WRONG'}")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=2024)
    parser.add_argument("--code", default=str(BUDGET_CODE), help="test code table")
    parser.add_argument("--iterations", type=int, default=8)
    parser.add_argument("--jobs", type=int, default=2, help="worker processes")
    commands = parser.add_subparsers(dest="command", required=True)

    command = commands.add_parser("threshold")
    command.add_argument("--model", choices=MODELS, default="float")
    command.add_argument("--coarse-start", type=float, default=1.0)
    command.add_argument("--coarse-step", type=float, default=0.25)
    command.add_argument("--coarse-blocks", type=int, default=2000)
    command.add_argument("--fine-step", type=float, default=0.05)
    command.add_argument("--fine-points", type=int, default=5)
    command.add_argument("--fine-blocks", type=int, default=20000)
    command.add_argument("--bootstrap", type=int, default=2000)

    command = commands.add_parser("point")
    command.add_argument("--ebn0", type=float, required=True)
    command.add_argument("--model", choices=MODELS, nargs="+", default=["float", "fixed"])
    command.add_argument("--stop", choices=STOP_MODES, nargs="+", default=list(STOP_MODES))
    command.add_argument("--blocks", type=int, default=2000)

    commands.add_parser("self-check")

    args = parser.parse_args()
    result = {"threshold": threshold, "point": point, "self-check": self_check}[args.command](args)
    return result if isinstance(result, int) else 0


if __name__ == "__main__":
    sys.exit(main())
