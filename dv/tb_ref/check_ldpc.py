#!/usr/bin/env python3
"""Decodes the LDPC blocks of a case file with the NumPy fixed-point layered min-sum decoder
of dv/perf/float_ldpc.py, and writes the images of the committed test codes made by the
code generator, for the reference model to compare with its own.

Case lines:
  code <id> <path>
  block <id> <z> <nb> <mb> <rows> <filler> <et_mode> <crc_sel> <crc_poly hex> <max_iter> <lambda>
where rows are block rows joined by '/', each entries column:shift joined by ','.
Answer lines:
  code <id> <image hex>
  block <id> <iterations> <et_crc_pass> <decision bits> <app after the last iteration run>
"""
import pathlib
import sys
import types

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "perf"))
sys.path.insert(0, str(ROOT / "dv" / "tests" / "cases"))
import float_ldpc  # noqa: E402
import ldpc_codes  # noqa: E402

CRC24B = 0x800063
ET_CRC = 1
ET_SYNDROME = 2
CRC_SEL_NONE = 0
CRC_SEL_CB = 1


# The graph fields that the decoder reads, without the encoder, since a random table need
# not have an invertible parity part.
def graph_of(z, nb, mb, rows):
    rows_of_z = np.arange(z)
    layers = []
    for row in rows:
        columns = np.array([column for column, _ in row])
        shifts = np.array([shift for _, shift in row])
        layers.append(columns[:, None] * z + (rows_of_z[None, :] + shifts[:, None]) % z)
    return types.SimpleNamespace(z=z, k=(nb - mb) * z, n=nb * z, layers=layers)


def crc_passes(bits, poly):
    if len(bits) == 0:
        return False
    parity = float_ldpc.crc_parity_loop(np.array([bits], dtype=np.uint8), poly, 24)
    return not parity.any()


def decode(fields):
    z, nb, mb = int(fields[0]), int(fields[1]), int(fields[2])
    rows = [[tuple(int(part) for part in entry.split(":")) for entry in row.split(",")]
            for row in fields[3].split("/")]
    filler, et_mode, crc_sel = int(fields[4]), int(fields[5]), int(fields[6])
    crc_poly, max_iter = int(fields[7], 16), int(fields[8])
    llr = np.array([int(value) for value in fields[9].split(",")], dtype=np.int16)
    graph = graph_of(z, nb, mb, rows)
    poly = CRC24B if crc_sel == CRC_SEL_CB else crc_poly
    used, passed, decisions, app = max_iter, 0, None, None
    for t, (decided, stop, state) in enumerate(
            float_ldpc.layered_min_sum(graph, llr[:, None], max_iter, fixed=True), 1):
        decisions = decided[:, 0].astype(np.uint8).copy()
        app = state[:, 0].copy()
        # Bits F .. K-1 divide to zero exactly when the last 24 are the CRC of the rest.
        if et_mode == ET_CRC and crc_sel != CRC_SEL_NONE and \
                crc_passes(decisions[filler:].tolist(), poly):
            used, passed = t, 1
            break
        if et_mode == ET_SYNDROME and bool(stop[0]):
            used = t
            break
    return used, passed, decisions, app


def main():
    cases, answers = sys.argv[1], sys.argv[2]
    out = []
    for line in pathlib.Path(cases).read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] == "code":
            code = ldpc_codes.read_code(ROOT / words[2])
            errors = ldpc_codes.limit_errors(code)
            out.append(f"code {words[1]} {code.memory_image().hex()} {'ok' if not errors else 'bad'}")
        elif words[0] == "block":
            used, passed, decisions, app = decode(words[2:])
            bits = "".join("1" if bit else "0" for bit in decisions)
            out.append(f"block {words[1]} {used} {passed} {bits} "
                       + ",".join(str(int(value)) for value in app))
        else:
            raise SystemExit(f"cannot parse case line: {line}")
    pathlib.Path(answers).write_text("\n".join(out) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
