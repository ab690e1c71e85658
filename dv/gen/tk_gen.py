#!/usr/bin/env python3
# =============================================================================
# tk_gen.py : random interleaved Reed-Solomon test frames
# =============================================================================
"""Write interleaved Reed-Solomon frames as text, one block per frame.

Row r is a codeword of the length-255 code with generator roots alpha^K_r to
alpha^(N-1), shortened to N columns, with its information in columns N-K_r to
N-1 (information symbol 0 in column N-1). Lines hold coefficient 0 first.

With --erasures, row r also gets E_r flagged columns (half of them, where
possible, on error columns), whose symbols are overwritten with random values,
and --decode then decodes each row alone with reedsolo from its errors and
erasures. reedsolo and galois take the same code here: field polynomial
0x11d, generator alpha = 2, first consecutive root fcr = K_r and N - K_r
check symbols, with the highest column first in reedsolo's byte order. Every
row code checks that both libraries give the same generator polynomial.

With --batch, each line of the named file (or standard input for "-") holds
the options of one set, so the library set-up is paid once for every set.
With --check, every cw and rx row of an existing frame file is tested with
galois and must be a codeword.

With --beyond, every row gets a received word whose syndromes are those of an
error at B columns from N to 254 (B is the --errors value, 1 by default). The
row's real error is the part below N of a minimum-weight codeword of the
length-255 code whose support holds the B columns beyond N, so it has
N - K_r + 1 - B errors inside the frame. A decoder that finds the B-column
locator must then report a root beyond N. It needs N < 255.

With --reliability, every symbol gets a reliability REL (0 least reliable)
in a rel line per row, one digit per column with column 0 first. "ideal"
gives a symbol in error REL 0 or 1 and every other symbol 2 to 7, and
"uninformative" draws every REL from 0 to 7, all uniformly.

With --trials, the frame's profile runs trial erasures after its first pass:
trial k erases the e_k least reliable columns and accepts at most
min(c_k, t_max_k) errors besides its erasures. The columns are ranked here,
apart from the model: a column flagged in some row is no candidate, the
score of the others is the sum of REL over the rows, and the ranking is by
score, then by stream order (higher column first). A trials line holds the
first pass's radius (--cap) and the trial pairs, and a tcol line per trial
its columns. For l = 1 frames, --decode runs reedsolo on the schedule of the
decoder: the first pass with the flags alone, then while the last pass
failed, trial k + 1 if it exists, f + e_(k+1) <= N - K and there are e_(k+1)
candidates, each with the flags and the trial's columns as erasures. A pass
succeeds when reedsolo decodes and its errors outside the erasures are at
most the pass's radius and leave 2 t + erasures <= N - K. A tdec line gives
the trial that decided or ran last, and the dec line its result.

With --header, every frame also gets the header of its profile (Interface
Section 9.2, built by tk_header.py) in an hdr line and, with --header-errors
symbol errors at random positions, the received header in an hdrrx line, both
in stream order.
"""

import argparse
import shlex
import sys

import galois
import numpy as np
import reedsolo

import tk_header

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
        self.rsc = reedsolo.RSCodec(self.parity, nsize=255, fcr=dim, prim=0x11D, generator=2,
                                    c_exp=8)
        ours = [int(c) for c in self.rs.generator_poly.coeffs]
        theirs = [int(c) for c in self.rsc.gen[self.parity]]
        if ours != theirs:
            raise SystemExit(f"tk_gen: reedsolo and galois generators differ for N {length}, "
                             f"K {dim}")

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


    def decode_erasures(self, received, erased):
        """Single-row errors-and-erasures decode with reedsolo; returns the
        codeword or None."""
        message = bytearray(int(v) for v in received[::-1])
        positions = [self.length - 1 - c for c in erased]
        try:
            _, word, _ = self.rsc.decode(message, erase_pos=positions or None)
        except reedsolo.ReedSolomonError:
            return None
        return np.array(list(word)[::-1], dtype=np.uint8)

    def decode_bounded(self, received, erased, radius):
        """reedsolo decode with the given erasures, accepted only with at most
        radius errors besides them and 2 errors + erasures <= N - K."""
        decoded = self.decode_erasures(received, erased)
        if decoded is None:
            return None
        errors = [c for c in range(self.length)
                  if decoded[c] != received[c] and c not in erased]
        if len(errors) > radius or 2 * len(errors) + len(erased) > self.parity:
            return None
        return decoded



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
    parser.add_argument("--erasures", type=int, nargs="+", default=None,
                        help="flagged columns per row, one value or one per row")
    parser.add_argument("--decode", action="store_true",
                        help="add single-row decodes (reedsolo with --erasures, else galois)")
    parser.add_argument("--reliability", choices=("ideal", "uninformative"), default=None,
                        help="write a REL per symbol")
    parser.add_argument("--trials", type=int, nargs="+", default=None,
                        help="trial pairs e_k c_k, up to three")
    parser.add_argument("--cap", type=int, default=None,
                        help="radius of the first pass, t_max by default")
    parser.add_argument("--header", action="store_true",
                        help="add the header of the frame's profile")
    parser.add_argument("--header-errors", type=int, default=0,
                        help="symbol errors in the received header")
    parser.add_argument("--out", default="-")
    parser.add_argument("--batch", default=None,
                        help="file of option lines, one set per line")
    parser.add_argument("--check", default=None,
                        help="frame file whose rows must all be codewords")
    args = parser.parse_args(argv)
    if args.batch or args.check:
        return args

    if not 1 <= args.rows <= 8:
        parser.error("--rows must be 1 to 8")
    if len(args.dims) == 1:
        args.dims = args.dims * args.rows
    if len(args.dims) != args.rows:
        parser.error("--dims takes one value or one per row")
    for dim in args.dims:
        if not 0 < dim < args.length or args.length - dim > 32:
            parser.error("every K must be below N with N - K at most 32")
    if args.erasures is not None:
        if len(args.erasures) == 1:
            args.erasures = args.erasures * args.rows
        if len(args.erasures) != args.rows:
            parser.error("--erasures takes one value or one per row")
        if any(not 0 <= e <= args.length for e in args.erasures):
            parser.error("--erasures must be 0 to N")
        if args.beyond:
            parser.error("--erasures and --beyond do not combine")
    if args.rows_hit is None:
        args.rows_hit = list(range(args.rows))
    if args.proportional and args.rows < 2:
        parser.error("--proportional needs two rows")
    if args.beyond and args.length >= 255:
        parser.error("--beyond needs N below 255")
    if not args.beyond and args.errors > args.length:
        parser.error("--errors exceeds N")
    if not 0 <= args.header_errors <= tk_header.HDR_LENGTH:
        parser.error("--header-errors must be 0 to 32")
    parities = [args.length - k for k in args.dims]
    if args.cap is None:
        args.cap = min(sum(parities) // (args.rows + 1), min(parities))
    if args.trials is not None:
        if len(args.trials) % 2 or not 2 <= len(args.trials) <= 6:
            parser.error("--trials takes one to three pairs e_k c_k")
        if args.reliability is None:
            parser.error("--trials needs --reliability")
        args.trials = list(zip(args.trials[0::2], args.trials[1::2]))
        last = 0
        for erase, cap in args.trials:
            left = [p - erase for p in parities]
            if not last < erase <= 32 or min(left) < 0:
                parser.error("--trials needs 0 < e_1 < e_2 < e_3 <= 32 and e_k <= N - K")
            if cap < 0 or cap > trial_t_max(left, args.rows):
                parser.error("--trials needs c_k at most t_max of the trial")
            last = erase
    return args


def hex_row(values):
    return "".join(f"{int(v):02x}" for v in values)


# -----------------------------------------------------------------------------
# Reliability and trials
# -----------------------------------------------------------------------------
def trial_t_max(left, rows):
    """left holds N - K_r - e_k of every row."""
    return min(sum(left) // (rows + 1), min(left))


def draw_reliability(kind, words, received, rng):
    rel = []
    for word, row in zip(words, received):
        error = np.asarray(word) != np.asarray(row)
        if kind == "ideal":
            values = np.where(error, rng.integers(0, 2, len(row)), rng.integers(2, 8, len(row)))
        else:
            values = rng.integers(0, 8, len(row))
        rel.append([int(v) for v in values])
    return rel


def rank_columns(rel, erased, length):
    """Candidates from least to most reliable."""
    flagged = set()
    for cols in erased or []:
        flagged.update(cols)
    scored = []
    for c in range(length):
        if c in flagged:
            continue
        score = sum(row[c] for row in rel)
        scored.append((score, length - 1 - c, c))
    scored.sort()
    return [c for _, _, c in scored]


def trial_sets(ranking, trials):
    return [sorted(ranking[:erase], reverse=True) for erase, _ in trials]


def decode_schedule(code, received, flags, ranking, args):
    """Returns (trial, codeword or None) of the last pass run."""
    if len(flags) > code.parity:
        return 0, None
    decoded = code.decode_bounded(received, flags, args.cap)
    trial = 0
    for erase, cap in args.trials:
        if decoded is not None:
            break
        if len(flags) + erase > code.parity or len(ranking) < erase:
            break
        trial += 1
        radius = min(cap, trial_t_max([code.parity - erase], 1))
        decoded = code.decode_bounded(received, flags + ranking[:erase], radius)
    return trial, decoded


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
        return words, received, columns, None

    cols = []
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

    erased = None
    if args.erasures is not None:
        erased = []
        for r in range(rows):
            count = args.erasures[r]
            on_errors = [int(c) for c in rng.permutation(cols)][:count // 2]
            rest = [c for c in range(length) if c not in on_errors]
            more = [int(c) for c in rng.choice(rest, count - len(on_errors), replace=False)]
            flagged = sorted(on_errors + more, reverse=True)
            for c in flagged:
                received[r][c] = int(rng.integers(0, 256))
            erased.append(flagged)
    return words, received, columns, erased


def col_list(cols):
    return ",".join(str(c) for c in cols) if cols else "-"


def write_frame(out, index, args, codes, words, received, columns, erased, header=None,
                rel=None):
    dims = " ".join(str(k) for k in args.dims)
    out.write(f"frame {index} rows {args.rows} length {args.length} dims {dims}\n")
    if header is not None:
        out.write(f"hdr {hex_row(header[0])}\nhdrrx {hex_row(header[1])}\n")
    for r, w in enumerate(words):
        out.write(f"cw {r} {hex_row(w)}\n")
    for r, w in enumerate(received):
        out.write(f"rx {r} {hex_row(w)}\n")
    cols = sorted(columns, reverse=True)
    out.write("err " + col_list(cols) + "\n")
    if erased is not None:
        for r, flagged in enumerate(erased):
            out.write(f"era {r} {col_list(flagged)}\n")
    if rel is not None:
        for r, values in enumerate(rel):
            out.write(f"rel {r} {''.join(str(v) for v in values)}\n")
    if args.trials is not None:
        pairs = " ".join(f"{e} {c}" for e, c in args.trials)
        out.write(f"trials cap {args.cap} {pairs}\n")
        ranking = rank_columns(rel, erased, args.length)
        for k, cols in enumerate(trial_sets(ranking, args.trials), 1):
            out.write(f"tcol {k} {col_list(cols)}\n")
        if args.decode and args.rows == 1:
            flags = erased[0] if erased is not None else []
            trial, decoded = decode_schedule(codes[0], received[0], flags, ranking, args)
            out.write(f"tdec {trial}\n")
            if decoded is None:
                out.write("dec 0 fail\n")
            else:
                out.write(f"dec 0 ok {hex_row(decoded)}\n")
            out.write("end\n")
            return
    if args.decode:
        for r, code in enumerate(codes):
            if erased is not None:
                decoded = code.decode_erasures(received[r], erased[r])
            else:
                decoded = code.decode(received[r])
            if decoded is None:
                out.write(f"dec {r} fail\n")
            else:
                out.write(f"dec {r} ok {hex_row(decoded)}\n")
    out.write("end\n")


def write_set(args):
    rng = np.random.default_rng(args.seed)
    codes = [RowCode(args.length, k) for k in args.dims]
    header_word = None
    if args.header:
        fields = tk_header.fields_of(args.length, args.dims, args.rows)
        info = tk_header.pack_info(args.rows, args.length, fields)
        header_word = tk_header.HeaderCode().encode(info)
    out = sys.stdout if args.out == "-" else open(args.out, "w", encoding="ascii")
    try:
        for index in range(args.count):
            words, received, columns, erased = make_frame(args, codes, rng)
            header = None
            if header_word is not None:
                error = tk_header.random_error(rng, args.header_errors)
                header = (header_word, header_word ^ error)
            rel = None
            if args.reliability is not None:
                rel = draw_reliability(args.reliability, words, received, rng)
            write_frame(out, index, args, codes, words, received, columns, erased, header, rel)
    finally:
        if out is not sys.stdout:
            out.close()


# -----------------------------------------------------------------------------
# Codeword check
# -----------------------------------------------------------------------------
def is_codeword(word, dim):
    """Syndromes word(alpha^j), j = dim .. N-1, coefficient c in column c."""
    length = len(word)
    exponents = np.outer(np.arange(dim, length), np.arange(length)) % 255
    powers = ALPHA ** exponents
    return not np.any(powers @ GF(word))


def check_file(path):
    frames = 0
    rows = 0
    bad = []
    length = 0
    dims = []
    with open(path, encoding="ascii") as text:
        for line_no, line in enumerate(text, 1):
            words = line.split()
            if not words:
                continue
            if words[0] == "frame":
                length = int(words[5])
                dims = [int(k) for k in words[7:]]
                frames += 1
            elif words[0] in ("cw", "rx"):
                row = int(words[1])
                symbols = bytes.fromhex(words[2])
                if len(symbols) != length:
                    raise SystemExit(f"tk_gen: {path}:{line_no}: row width")
                rows += 1
                if not is_codeword(np.frombuffer(symbols, dtype=np.uint8), dims[row]):
                    bad.append(line_no)
    print(f"{path}: {frames} frames, {rows} rows, {len(bad)} not codewords")
    if bad:
        print(f"tk_gen: {path}: rows that are not codewords at lines {bad[:10]}")
    return 0 if frames and not bad else 1


def main(argv):
    args = parse_args(argv)
    if args.check:
        return check_file(args.check)
    if args.batch:
        text = sys.stdin if args.batch == "-" else open(args.batch, encoding="ascii")
        with text:
            lines = [line for line in text if line.strip() and not line.startswith("#")]
        status = 0
        for line in lines:
            set_args = parse_args(shlex.split(line))
            if set_args.check:
                status |= check_file(set_args.check)
            else:
                write_set(set_args)
        return status
    write_set(args)
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
