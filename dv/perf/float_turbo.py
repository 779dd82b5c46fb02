#!/usr/bin/env python3
import argparse
import math
import multiprocessing
import pathlib
import sys
import time

import numpy as np

K = 512
PAYLOAD = K - 24  # one block, 24-bit TB CRC, no filler
CRC24A = 0x864CFB
CODE_RATE = 1.0 / 3.0
EXTRINSIC_SCALE = 0.75
LLR_MIN, LLR_MAX = -32, 31
LSA_MAX = 95
LOGMAP_LSA_MAX = 88
LOGMAP_TABLE = (1, (3, 2, 1, 1, 0, 0, 0, 0))  # shift S and T[0..7] of the reset table
EXTRINSIC_MIN, EXTRINSIC_MAX = -128, 127
KNOWN_OTHER = -128
FLOAT_NEGATIVE = -1.0e30
TARGET_FER = 0.01
QPP_TABLE = pathlib.Path(__file__).resolve().parents[1] / "tests" / "fixtures" / "qpp_table.txt"

# TRELLIS
# State 4 s1 + 2 s2 + s3; a = u ^ s2 ^ s3, p = a ^ s1 ^ s3, next (a, s1, s2).
NEXT = np.zeros((8, 2), dtype=np.intp)
PARITY = np.zeros((8, 2), dtype=np.intp)
for _s in range(8):
    _s1, _s2, _s3 = (_s >> 2) & 1, (_s >> 1) & 1, _s & 1
    for _u in range(2):
        _a = _u ^ _s2 ^ _s3
        NEXT[_s, _u] = 4 * _a + 2 * _s1 + _s2
        PARITY[_s, _u] = _a ^ _s1 ^ _s3
TAIL_INPUT = np.array([((s >> 1) ^ s) & 1 for s in range(8)])
TAIL_NEXT = NEXT[np.arange(8), TAIL_INPUT]
TAIL_PARITY = PARITY[np.arange(8), TAIL_INPUT]


def qpp(k):
    for line in QPP_TABLE.read_text().splitlines():
        fields = line.split()
        if len(fields) == 3 and not line.startswith("#") and int(fields[0]) == k:
            f1, f2 = int(fields[1]), int(fields[2])
            index = np.arange(k, dtype=np.int64)
            return (f1 * index + f2 * index * index) % k
    raise SystemExit(f"K={k} is not in {QPP_TABLE}")


# TRANSMITTER
def crc_parity(bits, poly=CRC24A, length=24):
    mask = (1 << length) - 1
    register = np.full(bits.shape[0], mask, dtype=np.int64)
    for i in range(bits.shape[1]):
        feedback = bits[:, i].astype(np.int64) ^ (register >> (length - 1))
        register = ((register << 1) & mask) ^ (feedback * poly)
    return ((register[:, None] >> np.arange(length - 1, -1, -1)) & 1).astype(np.uint8)


def rsc_encode(bits):
    state = np.zeros(bits.shape[0], dtype=np.intp)
    parity = np.empty_like(bits)
    for t in range(bits.shape[1]):
        parity[:, t] = PARITY[state, bits[:, t]]
        state = NEXT[state, bits[:, t]]
    tail_x = np.empty((bits.shape[0], 3), dtype=np.uint8)
    tail_z = np.empty_like(tail_x)
    for i in range(3):
        tail_x[:, i] = TAIL_INPUT[state]
        tail_z[:, i] = TAIL_PARITY[state]
        state = TAIL_NEXT[state]
    return parity, tail_x, tail_z


# Every coded bit is sent once (E = 3K + 12, rv 0), so the rate matcher only permutes
# independent channel uses and the streams can be sent in decoder order.
def transmit(rng, blocks, pi):
    payload = rng.integers(0, 2, size=(blocks, PAYLOAD), dtype=np.uint8)
    c = np.concatenate([payload, crc_parity(payload)], axis=1)
    z1, x1_tail, z1_tail = rsc_encode(c)
    z2, x2_tail, z2_tail = rsc_encode(c[:, pi])
    coded = np.concatenate([c, z1, z2, x1_tail, z1_tail, x2_tail, z2_tail], axis=1)
    noise = rng.standard_normal(coded.shape)
    return c, coded, noise


def sigma_of(ebn0_db, rate=CODE_RATE):
    return math.sqrt(1.0 / (2.0 * rate * 10.0 ** (ebn0_db / 10.0)))


# BPSK sends bit 0 as +1, so 2 y / sigma^2 is log(P(0)/P(1)).
def receive(coded, noise, ebn0_db):
    return (1.0 - 2.0 * coded) + sigma_of(ebn0_db) * noise


def llr_gain(ebn0_db, scale):
    return scale * 2.0 / sigma_of(ebn0_db) ** 2


# The demodulator of the fixed-point tests: sat(floor(gain y + 0.5), -32, 31).
def quantise(received, gain):
    return np.clip(np.floor(received * gain + 0.5), LLR_MIN, LLR_MAX)


# DECODER
def tail_beta(x, z, fixed):
    beta = np.full((8, x.shape[1]), KNOWN_OTHER if fixed else FLOAT_NEGATIVE, dtype=np.float64)
    beta[0] = 0.0
    for i in (2, 1, 0):
        gamma = (TAIL_INPUT == 0)[:, None] * x[i] + (TAIL_PARITY == 0)[:, None] * z[i]
        beta = beta[TAIL_NEXT] + gamma
    return beta - beta[0]


# Butterfly form: states 2j and 2j + 1 lead to j (a = 0) and j + 4 (a = 1). With the branch
# metric written as ((1 - 2u) Lsa + (1 - 2p) Lp) / 2, which differs from the specification's
# by the same amount on every branch of a step, butterfly j carries +g[j] on its two branches
# with s3 = a and -g[j] on the others, where g[j] is the metric of u = s2, p = s1.
BUTTERFLY_U = np.array([1.0, -1.0, 1.0, -1.0], dtype=np.float32)[None, :, None]
BUTTERFLY_P = np.array([1.0, 1.0, -1.0, -1.0], dtype=np.float32)[None, :, None]


# Max-log-MAP takes the larger of two metrics, log-MAP the exact
# max*(x, y) = max(x, y) + ln(1 + exp(-|x - y|)) = ln(exp(x) + exp(y)).
def half_iteration(lsa, lp, beta_end, fixed, alpha, combine=np.maximum):
    steps = lsa.shape[0]
    g = 0.5 * (BUTTERFLY_U * lsa[:, None, :] + BUTTERFLY_P * lp[:, None, :])
    alpha[0] = KNOWN_OTHER if fixed else FLOAT_NEGATIVE
    alpha[0, 0] = 0.0

    # FORWARD RECURSION
    for t in range(steps):
        even, odd, step, following = alpha[t, 0::2], alpha[t, 1::2], g[t], alpha[t + 1]
        combine(even + step, odd - step, out=following[0:4])
        combine(even - step, odd + step, out=following[4:8])
        following -= following[0]

    # BACKWARD RECURSION AND OUTPUT
    # u of the a = s3 branches is s2, so they give Q(0) in butterflies 0 and 2.
    lraw = np.empty_like(lsa)
    beta = beta_end.astype(lsa.dtype)
    for t in range(steps - 1, -1, -1):
        even, odd, step = alpha[t, 0::2], alpha[t, 1::2], g[t]
        low, high = beta[0:4], beta[4:8]
        same = combine(even + low, odd + high) + step
        other = combine(even + high, odd + low) - step
        q0 = combine(combine(same[0], same[2]), combine(other[1], other[3]))
        q1 = combine(combine(same[1], same[3]), combine(other[0], other[2]))
        lraw[t] = q0 - q1 - lsa[t]
        following = np.empty_like(beta)
        combine(low + step, high - step, out=following[0::2])
        combine(low - step, high + step, out=following[1::2])
        beta = following - following[0]
    return lraw


# np.logaddexp gives the same within a rounding step but takes about twice as long.
def exact_max_star(x, y, out=None):
    correction = np.subtract(x, y)
    np.abs(correction, out=correction)
    np.negative(correction, out=correction)
    np.exp(correction, out=correction)
    np.log1p(correction, out=correction)
    return np.add(np.maximum(x, y), correction, out=out)


# The fixed-point max* of the correction table: max(x, y) + T[min(|x - y| >> S, 7)]
def table_max_star(shift, entries):
    table = np.array(entries, dtype=np.float32)

    def combine(x, y, out=None):
        index = np.minimum(np.floor(np.abs(x - y) / (1 << shift)), 7).astype(np.intp)
        return np.add(np.maximum(x, y), table[index], out=out)
    return combine


def extrinsic_of(lraw, fixed, scale, log_map):
    if fixed and log_map:
        return np.clip(lraw, EXTRINSIC_MIN, EXTRINSIC_MAX)
    if fixed:
        return np.clip(np.floor((3.0 * lraw + 2.0) / 4.0), EXTRINSIC_MIN, EXTRINSIC_MAX)
    return scale * lraw


def a_priori_sum(ls, la, fixed, log_map):
    total = ls + la
    if not fixed:
        return total
    limit = LOGMAP_LSA_MAX if log_map else LSA_MAX
    return np.clip(total, -limit, limit)


# Inputs are (K, blocks) in decoder order; returns the decisions of the last half-iteration.
# The fixed-point log-MAP decoder uses the reset table, the floating-point one the exact max*.
def decode(ls, lp1, lp2, tail1, tail2, pi, iterations, fixed, extrinsic_scale=EXTRINSIC_SCALE,
           log_map=False):
    if not log_map:
        combine = np.maximum
    elif fixed:
        combine = table_max_star(*LOGMAP_TABLE)
    else:
        combine = exact_max_star
    beta1 = tail_beta(*tail1, fixed)
    beta2 = tail_beta(*tail2, fixed)
    alpha = np.empty((ls.shape[0] + 1, 8, ls.shape[1]), dtype=np.float32)
    extrinsic = np.zeros_like(ls)
    decisions = np.zeros(ls.shape, dtype=np.uint8)
    for h in range(1, 2 * iterations + 1):
        if h % 2 == 1:
            lsa = a_priori_sum(ls, extrinsic, fixed, log_map)
            lraw = half_iteration(lsa, lp1, beta1, fixed, alpha, combine)
            extrinsic = extrinsic_of(lraw, fixed, extrinsic_scale, log_map)
            decisions = (lsa + lraw < 0).astype(np.uint8)
        else:
            lsa = a_priori_sum(ls[pi], extrinsic[pi], fixed, log_map)
            lraw = half_iteration(lsa, lp2, beta2, fixed, alpha, combine)
            extrinsic[pi] = extrinsic_of(lraw, fixed, extrinsic_scale, log_map)
            decisions[pi] = (lsa + lraw < 0).astype(np.uint8)
    return decisions


def split_streams(llr, k):
    streams = np.ascontiguousarray(llr.T, dtype=np.float32)
    tails = streams[3 * k:]
    tail1 = (tails[0:3], tails[3:6])
    tail2 = (tails[6:9], tails[9:12])
    return streams[:k], streams[k:2 * k], streams[2 * k:3 * k], tail1, tail2


# FRAME ERROR RATE
# Blocks and noise come in chunks seeded by the seed, the Eb/N0 in mdB and the chunk index,
# so models compared at one point see the same channel.
CHUNK = 1000


def frame_errors(ebn0_db, blocks, seed, **options):
    return int(np.count_nonzero(frame_error_flags(ebn0_db, blocks, seed, **options)))


# Chunks are independent, so the worker processes change the time a run takes and nothing else.
def frame_error_flags(ebn0_db, blocks, seed, iterations=8, fixed=False, llr_scale=1.0,
                      extrinsic_scale=EXTRINSIC_SCALE, log_map=False, jobs=1):
    chunks = [(ebn0_db, seed, first, min(CHUNK, blocks - first), iterations, fixed, llr_scale,
               extrinsic_scale, log_map) for first in range(0, blocks, CHUNK)]
    if jobs > 1 and len(chunks) > 1:
        with multiprocessing.Pool(min(jobs, len(chunks))) as pool:
            flags = pool.starmap(chunk_error_flags, chunks)
    else:
        flags = [chunk_error_flags(*chunk) for chunk in chunks]
    return np.concatenate(flags)


def chunk_error_flags(ebn0_db, seed, first, size, iterations, fixed, llr_scale, extrinsic_scale,
                      log_map):
    pi = qpp(K)
    entropy = [seed, int(round(ebn0_db * 1000)) + 10000, first // CHUNK]
    rng = np.random.default_rng(np.random.SeedSequence(entropy))
    c, coded, noise = transmit(rng, size, pi)
    received = receive(coded, noise, ebn0_db)
    if fixed:
        llr = quantise(received, llr_gain(ebn0_db, llr_scale))
    else:
        llr = received * llr_gain(ebn0_db, 1.0)
    ls, lp1, lp2, tail1, tail2 = split_streams(llr, K)
    decisions = decode(ls, lp1, lp2, tail1, tail2, pi, iterations, fixed, extrinsic_scale, log_map)
    return (decisions.T != c).any(axis=1)


def log_linear_fit(points):
    x = np.array([p[0] for p in points])
    errors = np.array([p[1] for p in points], dtype=float)
    blocks = np.array([p[2] for p in points], dtype=float)
    fer = errors / blocks
    weight = errors * (1.0 - fer)  # inverse variance of log(fer)
    slope, intercept = np.polyfit(x, np.log(fer), 1, w=np.sqrt(weight))
    return (math.log(TARGET_FER) - intercept) / slope, slope


def model_options(args):
    scale = args.extrinsic_scale
    if scale is None:
        scale = 1.0 if args.log_map else EXTRINSIC_SCALE
    return {"extrinsic_scale": scale, "log_map": args.log_map, "jobs": args.jobs}


def mode_name(args):
    return "log-MAP" if args.log_map else "max-log-MAP"


def threshold(args):
    start = time.time()

    # COARSE SWEEP
    coarse = []
    ebn0 = args.coarse_start
    while True:
        errors = frame_errors(ebn0, args.coarse_blocks, args.seed, **model_options(args))
        coarse.append((ebn0, errors, args.coarse_blocks))
        print(f"coarse {ebn0:.3f} dB: {errors}/{args.coarse_blocks}", flush=True)
        if errors < TARGET_FER * args.coarse_blocks / 3 or ebn0 > 6.0:
            break
        ebn0 += args.coarse_step
    # The last point above the target and the first below it bracket the threshold.
    above = [p for p in coarse if p[1] >= TARGET_FER * p[2]]
    bracket = ([above[-1]] if above else []) + [p for p in coarse[len(above):] if p[1] > 0][:1]
    centre, _ = log_linear_fit(bracket) if len(bracket) == 2 else (coarse[-1][0], 0)
    centre = round(centre / args.fine_step) * args.fine_step

    # FINE POINTS
    fine = []
    for offset in range(-(args.fine_points // 2), args.fine_points // 2 + 1):
        ebn0 = round(centre + offset * args.fine_step, 3)
        errors = frame_errors(ebn0, args.fine_blocks, args.seed, **model_options(args))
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
    elapsed = time.time() - start
    print(f"slope {slope / math.log(10):.2f} decades per dB")
    print(f"{mode_name(args)} threshold {estimate:.3f} dB "
          f"(95% interval {low:.3f} to {high:.3f} dB), "
          f"{total_blocks} blocks, seed {args.seed}, {elapsed:.0f} s")
    return estimate


# Every scale sees the same blocks and noise, so scales are compared block by block: the
# smallest scale that McNemar's test does not find worse than the best one at 95% is chosen.
def sweep_scale(args):
    start = time.time()
    reference = frame_errors(args.ebn0, args.blocks, args.seed, **model_options(args))
    print(f"float at {args.ebn0:.3f} dB: {reference}/{args.blocks}", flush=True)
    flags = {}
    for scale in args.scales:
        flags[scale] = frame_error_flags(args.ebn0, args.blocks, args.seed, fixed=True,
                                         llr_scale=scale, **model_options(args))
        print(f"quantised scale {scale:g} at {args.ebn0:.3f} dB: "
              f"{flags[scale].sum()}/{args.blocks}", flush=True)
    best = min(args.scales, key=lambda scale: (flags[scale].sum(), scale))
    chosen = None
    for scale in args.scales:
        worse = int(np.count_nonzero(flags[scale] & ~flags[best]))
        better = int(np.count_nonzero(~flags[scale] & flags[best]))
        z = (worse - better) / math.sqrt(worse + better) if worse + better else 0.0
        if chosen is None and z < 1.96:
            chosen = scale
        print(f"scale {scale:g}: {worse} blocks lost and {better} won against scale {best:g}, "
              f"z = {z:.2f}")
    print(f"chosen scale {chosen:g} (best {best:g}), {args.blocks} blocks per scale, "
          f"seed {args.seed}, {time.time() - start:.0f} s")


def fer(args):
    start = time.time()
    for ebn0 in args.ebn0:
        errors = frame_errors(ebn0, args.blocks, args.seed, fixed=args.quantised,
                              llr_scale=args.scale, **model_options(args))
        low, high = wilson(errors, args.blocks)
        print(f"{'quantised' if args.quantised else 'float'} {mode_name(args)} {ebn0:.3f} dB: "
              f"{errors}/{args.blocks} "
              f"FER {errors / args.blocks:.4f} (95% {low:.4f} to {high:.4f})", flush=True)
    print(f"seed {args.seed}, {time.time() - start:.0f} s")


def wilson(errors, blocks, z=1.96):
    p = errors / blocks
    centre = (p + z * z / (2 * blocks)) / (1 + z * z / blocks)
    spread = math.sqrt(p * (1 - p) / blocks + z * z / (4 * blocks * blocks))
    half = z * spread / (1 + z * z / blocks)
    return max(centre - half, 0.0), centre + half


# DEMODULATOR HISTOGRAM, FOR THE TESTBENCH CHANNEL
def histogram(args):
    sigma = sigma_of(args.ebn0)
    gain = llr_gain(args.ebn0, args.scale)
    values = np.arange(LLR_MIN, LLR_MAX + 1)
    normal = np.vectorize(lambda v: 0.5 * math.erfc(-v / math.sqrt(2.0)))
    lower = np.where(values == LLR_MIN, -np.inf, (values - 0.5) / gain)
    upper = np.where(values == LLR_MAX, np.inf, (values + 0.5) / gain)
    rng = np.random.default_rng(args.seed)
    lines = [f"sigma {sigma:.17g}", f"gain {gain:.17g}"]
    counts = []
    probabilities = []
    for sent in (1.0, -1.0):
        probabilities.append(normal((upper - sent) / sigma) - normal((lower - sent) / sigma))
        received = sent + sigma * rng.standard_normal(args.samples)
        quantised = quantise(received, gain).astype(int)
        counts.append(np.bincount(quantised - LLR_MIN, minlength=values.size))
    for i, v in enumerate(values):
        lines.append(f"bin {v} {probabilities[0][i]:.12e} {probabilities[1][i]:.12e} "
                     f"{counts[0][i]} {counts[1][i]}")
    if args.values:
        request = pathlib.Path(args.values).read_text().split()
        request_gain = float(request[0])
        for y in request[1:]:
            q = int(quantise(np.float64(y), request_gain))
            lines.append(f"quantised {q}")
    pathlib.Path(args.out).write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=2024)
    parser.add_argument("--log-map", action="store_true",
                        help="exact max* in floating point, the reset table when quantised")
    parser.add_argument("--extrinsic-scale", type=float,
                        help=f"floating-point extrinsic scale, {EXTRINSIC_SCALE} for max-log-MAP "
                             "and 1 for log-MAP by default")
    parser.add_argument("--jobs", type=int, default=2, help="worker processes")
    commands = parser.add_subparsers(dest="command", required=True)

    command = commands.add_parser("threshold")
    command.add_argument("--coarse-start", type=float, default=0.5)
    command.add_argument("--coarse-step", type=float, default=0.25)
    command.add_argument("--coarse-blocks", type=int, default=2000)
    command.add_argument("--fine-step", type=float, default=0.05)
    command.add_argument("--fine-points", type=int, default=5)
    command.add_argument("--fine-blocks", type=int, default=20000)
    command.add_argument("--bootstrap", type=int, default=2000)

    command = commands.add_parser("sweep-scale")
    command.add_argument("--ebn0", type=float, required=True)
    command.add_argument("--blocks", type=int, default=10000)
    command.add_argument("--scales", type=float, nargs="+", default=[1, 2, 3, 4, 5, 6, 8])

    command = commands.add_parser("fer")
    command.add_argument("--ebn0", type=float, nargs="+", required=True)
    command.add_argument("--blocks", type=int, default=10000)
    command.add_argument("--quantised", action="store_true")
    command.add_argument("--scale", type=float, default=4.0)

    command = commands.add_parser("histogram")
    command.add_argument("--ebn0", type=float, required=True)
    command.add_argument("--scale", type=float, required=True)
    command.add_argument("--samples", type=int, default=200000)
    command.add_argument("--values")
    command.add_argument("--out", required=True)

    args = parser.parse_args()
    {"threshold": threshold, "sweep-scale": sweep_scale, "fer": fer,
     "histogram": histogram}[args.command](args)
    return 0


if __name__ == "__main__":
    sys.exit(main())
