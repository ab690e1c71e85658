#!/usr/bin/env python3
# =============================================================================
# tk_gen.py : random interleaved Reed-Solomon test frames
# =============================================================================
"""Write interleaved Reed-Solomon frames as text, one block per frame.

Row r is a codeword of the length-255 code with generator roots alpha^K_r to
alpha^(N-1), shortened to N columns, with its information in columns N-K_r to
N-1 (information symbol 0 in column N-1). Lines hold coefficient 0 first.

With --beyond, every row gets a received word whose syndromes are those of an
error at B columns from N to 254 (B is the --errors value, 1 by default). The
row's real error is the part below N of a minimum-weight codeword of the
length-255 code whose support holds the B columns beyond N, so it has
N - K_r + 1 - B errors inside the frame. A decoder that finds the B-column
locator must then report a root beyond N. It needs N < 255.
"""

import argparse
import sys

import galois
import numpy as np

GF = galois.GF(2**8)
ALPHA = GF.primitive_element


# -----------------------------------------------------------------------------
# Codes
# -----------------------------------------------------------------------------
class RowCode:
    def __init__(self, length, dim):
        self.length = length
        self.dim = dim
        self.parity = length - dim
        self.rs = galois.ReedSolomon(255, 255 - self.parity, c=dim, field=GF)

    def encode(self, info):
        """Returns the codeword with coefficient 0 first."""
        word = self.rs.encode(GF(info))
        return np.array(word[::-1], dtype=np.uint8)

    def decode(self, received):
        """Single-row decode; returns the codeword or None."""
        word = GF(np.array(received[::-1], dtype=np.uint8))
        decoded, count = self.rs.decode(word, output="codeword", errors=True)
        if count < 0:
            return None
        return np.array(decoded[::-1], dtype=np.uint8)


def min_weight_word(support, dim, length):
    """Codeword of the length-255 code (roots alpha^dim .. alpha^(length-1))
    supported exactly on the given length-dim+1 columns."""
    roots = range(dim, length)
    first = support[0]
    rest = support[1:]
    matrix = GF([[ALPHA ** ((j * c) % 255) for c in rest] for j in roots])
    rhs = GF([ALPHA ** ((j * first) % 255) for j in roots])
    values = np.linalg.solve(matrix, rhs)
    word = {first: GF(1)}
    for c, v in zip(rest, values):
        word[c] = v
    return word


# -----------------------------------------------------------------------------
# Frames
# -----------------------------------------------------------------------------
def parse_args(argv):
    parser = argparse.ArgumentParser(description="Write interleaved RS test frames.")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=1)
    parser.add_argument("--rows", type=int, default=1)
    parser.add_argument("--length", type=int, default=255)
    parser.add_argument("--dims", type=int, nargs="+", default=[223])
    parser.add_argument("--errors", type=int, default=0,
                        help="error columns per frame (beyond columns with --beyond)")
    parser.add_argument("--rows-hit", type=int, nargs="+", default=None,
                        help="rows that get errors, all by default")
    parser.add_argument("--proportional", action="store_true",
                        help="row 1 errors are a constant times row 0 errors")
    parser.add_argument("--beyond", action="store_true",
                        help="errors whose syndromes point beyond N")
    parser.add_argument("--decode", action="store_true",
                        help="add galois single-row decodes")
    parser.add_argument("--out", default="-")
    args = parser.parse_args(argv)

    if not 1 <= args.rows <= 8:
        parser.error("--rows must be 1 to 8")
    if len(args.dims) == 1:
        args.dims = args.dims * args.rows
    if len(args.dims) != args.rows:
        parser.error("--dims takes one value or one per row")
    for dim in args.dims:
        if not 0 < dim < args.length or args.length - dim > 32:
            parser.error("every K must be below N with N - K at most 32")
    if args.rows_hit is None:
        args.rows_hit = list(range(args.rows))
    if args.proportional and args.rows < 2:
        parser.error("--proportional needs two rows")
    if args.beyond and args.length >= 255:
        parser.error("--beyond needs N below 255")
    if not args.beyond and args.errors > args.length:
        parser.error("--errors exceeds N")
    return args


def hex_row(values):
    return "".join(f"{int(v):02x}" for v in values)


def make_frame(args, codes, rng):
    length = args.length
    rows = args.rows
    words = []
    for code in codes:
        info = rng.integers(0, 256, code.dim, dtype=np.uint8)
        words.append(code.encode(info))
    received = [w.copy() for w in words]
    columns = set()

    if args.beyond:
        count = max(1, args.errors)
        outside = [int(c) for c in rng.choice(np.arange(length, 255), count, replace=False)]
        for r, code in enumerate(codes):
            inside_count = code.parity + 1 - count
            if inside_count < 0:
                raise SystemExit("tk_gen: --errors too large for --beyond")
            inside = [int(c) for c in rng.choice(length, inside_count, replace=False)]
            word = min_weight_word(outside + inside, code.dim, length)
            scale = GF(int(rng.integers(1, 256)))
            for c in inside:
                received[r][c] ^= int(word[c] * scale)
                columns.add(c)
        return words, received, columns

    if args.errors:
        cols = [int(c) for c in rng.choice(length, args.errors, replace=False)]
        columns.update(cols)
        factor = int(rng.integers(1, 256))
        patterns = {}
        for r in args.rows_hit:
            patterns[r] = rng.integers(1, 256, args.errors, dtype=np.uint8)
        if args.proportional and 0 in patterns:
            patterns[1] = np.array(GF(patterns[0]) * GF(factor), dtype=np.uint8)
        for r, values in patterns.items():
            for c, v in zip(cols, values):
                received[r][c] ^= v
    return words, received, columns


def write_frame(out, index, args, codes, words, received, columns):
    dims = " ".join(str(k) for k in args.dims)
    out.write(f"frame {index} rows {args.rows} length {args.length} dims {dims}\n")
    for r, w in enumerate(words):
        out.write(f"cw {r} {hex_row(w)}\n")
    for r, w in enumerate(received):
        out.write(f"rx {r} {hex_row(w)}\n")
    cols = sorted(columns, reverse=True)
    out.write("err " + (",".join(str(c) for c in cols) if cols else "-") + "\n")
    if args.decode:
        for r, code in enumerate(codes):
            decoded = code.decode(received[r])
            if decoded is None:
                out.write(f"dec {r} fail\n")
            else:
                out.write(f"dec {r} ok {hex_row(decoded)}\n")
    out.write("end\n")


def main(argv):
    args = parse_args(argv)
    rng = np.random.default_rng(args.seed)
    codes = [RowCode(args.length, k) for k in args.dims]
    out = sys.stdout if args.out == "-" else open(args.out, "w", encoding="ascii")
    try:
        for index in range(args.count):
            words, received, columns = make_frame(args, codes, rng)
            write_frame(out, index, args, codes, words, received, columns)
    finally:
        if out is not sys.stdout:
            out.close()
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
