#!/usr/bin/env python3
# =============================================================================
# tk_header.py : header frame code, checks and applied profile
# =============================================================================
"""Header symbols of a header frame (Tackle-IRS Interface, Section 9).

The header is one row of length 32 and dimension 8 of the codec's code, which
is galois's RS(255, 231) with first consecutive root 8 shortened to 32
symbols. A galois codeword lists coefficient 31 first, which is also the
header's stream order, so index s of a word is stream symbol s: beat 0 holds
indices 0 to 15 and beat 1 holds indices 16 to 31.

Run alone, the module writes random headers with errors, one line each:
"hdr <transmitted> <received> <errors> <decoded or fail>", all in stream
order as hex.
"""

import argparse
import os
import sys

# galois decodes a stack of words in numba's parallel loops, and on several
# threads the start-up of each loop costs more than the decode. One thread is
# about ten times faster. It only takes effect before numba is first imported.
os.environ.setdefault("NUMBA_NUM_THREADS", "1")

import galois  # noqa: E402
import numpy as np  # noqa: E402

GF = galois.GF(2**8)
ALPHA = GF.primitive_element

HDR_LENGTH = 32
HDR_INFO = 8
HDR_PARITY = HDR_LENGTH - HDR_INFO
HDR_T = HDR_PARITY // 2
LANES = 16
MAX_ROWS = 8
MIN_LENGTH = 32

# Header causes (Interface 9.3), in the order they are checked
CAUSE_NONE = 0
CAUSE_HEADER = 12
CAUSE_SPARE = 13
CAUSE_LENGTH = 2
CAUSE_DIM = 3
CAUSE_POLICY = 7
POLICY_BAD = 3


# -----------------------------------------------------------------------------
# Information symbols
# -----------------------------------------------------------------------------
def pack_info(rows, length, fields, spare_low=0, spare_top=0):
    """Eight information symbols from l, N and the 5-bit field N - K_r - 1 of
    every row. spare_low goes to bits 7:3 of u_0 and spare_top to u_7."""
    if not 1 <= rows <= MAX_ROWS or len(fields) != MAX_ROWS:
        raise ValueError("header needs 1 to 8 rows and eight fields")
    word = 0
    for r, field in enumerate(fields):
        if not 0 <= field < 32:
            raise ValueError("a header field is five bits")
        word |= field << (5 * r)
    info = [((spare_low & 0x1F) << 3) | (rows - 1), length & 0xFF]
    info += [(word >> (8 * i)) & 0xFF for i in range(5)]
    info.append(spare_top & 0xFF)
    return info


def fields_of(length, dims, rows):
    """Fields N - K_r - 1 of rows below l, and 0 for the others."""
    fields = [0] * MAX_ROWS
    for r in range(rows):
        fields[r] = length - dims[r] - 1
    return fields


def unpack_info(info):
    word = 0
    for i in range(5):
        word |= int(info[2 + i]) << (8 * i)
    return {
        "rows": (int(info[0]) & 7) + 1,
        "spare_low": int(info[0]) >> 3,
        "length": int(info[1]),
        "fields": [(word >> (5 * r)) & 0x1F for r in range(MAX_ROWS)],
        "spare_top": int(info[7]),
    }


# -----------------------------------------------------------------------------
# Checks and the applied profile
# -----------------------------------------------------------------------------
def applied_cap(cap, rows, fields):
    """min(CAP, floor(S / (l + 1)), min over r < l of N - K_r)."""
    parities = [fields[r] + 1 for r in range(rows)]
    return min(cap, sum(parities) // (rows + 1), min(parities))


def check_header(info, cfg_cap, cfg_policy, cfg_erasure):
    """Cause of a corrected header and, for cause 0, its applied profile:
    rows, length, cap, erasure_en, policy and the eight K_r, 0 at and past l."""
    fields = unpack_info(info)
    rows = fields["rows"]
    length = fields["length"]
    if fields["spare_low"] or fields["spare_top"]:
        return CAUSE_SPARE, None
    if length < MIN_LENGTH:
        return CAUSE_LENGTH, None
    dims = [length - fields["fields"][r] - 1 for r in range(rows)]
    if min(dims) <= 0:
        return CAUSE_DIM, None
    if cfg_policy == POLICY_BAD:
        return CAUSE_POLICY, None
    profile = {
        "rows": rows,
        "length": length,
        "cap": applied_cap(cfg_cap, rows, fields["fields"]),
        "erasure_en": cfg_erasure,
        "policy": cfg_policy,
        "dims": dims + [0] * (MAX_ROWS - rows),
    }
    return CAUSE_NONE, profile


# -----------------------------------------------------------------------------
# Code
# -----------------------------------------------------------------------------
class HeaderCode:
    def __init__(self):
        self.rs = galois.ReedSolomon(255, 255 - HDR_PARITY, c=HDR_INFO, field=GF)
        generator = galois.Poly([1], field=GF)
        for j in range(HDR_INFO, HDR_LENGTH):
            generator *= galois.Poly([1, ALPHA**j], field=GF)
        if generator != self.rs.generator_poly:
            raise SystemExit("tk_header: galois generator is not the product of (x - alpha^j), "
                             "j = 8 to 31")
        exponents = np.outer(np.arange(HDR_INFO, HDR_LENGTH), np.arange(HDR_LENGTH - 1, -1, -1))
        self.check_matrix = ALPHA ** (exponents % 255)

    def encode(self, info):
        """Codeword in stream order, information first, of one information
        word or a stack of them. A stack is much faster than single calls."""
        message = GF(np.array(info, dtype=np.uint8))
        words = np.array(self.rs.encode(message), dtype=np.uint8)
        if np.any(self.syndromes(words)):
            raise SystemExit("tk_header: encoder gave a word with a nonzero syndrome")
        return words

    def syndromes(self, words):
        """c(alpha^j) for j = 8 to 31, one row per word."""
        words = GF(np.atleast_2d(np.asarray(words, dtype=np.uint8)))
        return (self.check_matrix @ words.T).T

    def is_codeword(self, word):
        return not np.any(self.syndromes(word))

    def decode(self, received):
        """Bounded-distance decode of one word or a stack of words. Returns, per
        word, the codeword within HDR_T symbols or None, and the symbols that
        differ. galois's result is accepted only if it is a codeword of the
        shortened code within HDR_T of the received word."""
        words = np.atleast_2d(np.asarray(received, dtype=np.uint8))
        decoded, counts = self.rs.decode(GF(words), output="codeword", errors=True)
        decoded = np.array(decoded, dtype=np.uint8).reshape(words.shape)
        counts = np.atleast_1d(np.asarray(counts))
        results = []
        for word, fixed, count in zip(words, decoded, counts):
            if count < 0:
                results.append((None, -1))
                continue
            distance = int(np.count_nonzero(word != fixed))
            if distance > HDR_T or distance != int(count) or not self.is_codeword(fixed):
                raise SystemExit("tk_header: galois returned a word that is no codeword within "
                                 f"{HDR_T} of the received one")
            results.append((fixed, distance))
        return results

    def min_weight_word(self, support):
        """Codeword of weight 25 supported exactly on the given 25 stream
        positions, with 1 in the first of them."""
        if len(support) != HDR_PARITY + 1:
            raise ValueError("a minimum-weight header word has 25 symbols")
        values = solve_columns([HDR_LENGTH - 1 - s for s in support])
        word = np.zeros(HDR_LENGTH, dtype=np.uint8)
        word[support[0]] = 1
        for s, v in zip(support[1:], values):
            word[s] = int(v)
        if not self.is_codeword(word) or np.count_nonzero(word) != HDR_PARITY + 1:
            raise SystemExit("tk_header: minimum-weight word construction failed")
        return word

    def beyond_error(self, outside, inside, rng):
        """Error pattern on the given stream positions whose syndromes are those
        of an error at the given columns from 32 to 254: the part inside the
        header of a weight-25 word of the length-255 code."""
        if len(outside) + len(inside) != HDR_PARITY + 1:
            raise ValueError("outside and inside columns must number 25")
        values = solve_columns(list(outside) + [HDR_LENGTH - 1 - s for s in inside])
        values *= GF(int(rng.integers(1, 256)))
        error = np.zeros(HDR_LENGTH, dtype=np.uint8)
        for s, v in zip(inside, values[len(outside) - 1:]):
            error[s] = int(v)
        return error


def solve_columns(columns):
    """Values v of columns[1:] with alpha^(j c_0) + sum v_i alpha^(j c_i) = 0 for
    j = 8 to 31, so 1 at columns[0] and v elsewhere is a codeword of the
    length-255 code."""
    exponents = np.outer(np.arange(HDR_INFO, HDR_LENGTH), np.asarray(columns)) % 255
    powers = ALPHA ** exponents
    return np.linalg.solve(powers[:, 1:], powers[:, 0])


def beats(word):
    """The two header beats, lane 0 first."""
    return [list(word[:LANES]), list(word[LANES:])]


def random_error(rng, count, positions=None):
    """Error of count nonzero symbols at random stream positions, or at the
    given ones."""
    if positions is None:
        positions = rng.choice(HDR_LENGTH, count, replace=False)
    error = np.zeros(HDR_LENGTH, dtype=np.uint8)
    error[np.asarray(positions, dtype=int)] = rng.integers(1, 256, len(positions), dtype=np.uint8)
    return error


# -----------------------------------------------------------------------------
# Stand-alone
# -----------------------------------------------------------------------------
def main(argv):
    parser = argparse.ArgumentParser(description="Write random header codewords with errors.")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=10)
    parser.add_argument("--errors", type=int, default=0)
    args = parser.parse_args(argv)
    if not 0 <= args.errors <= HDR_LENGTH:
        parser.error("--errors must be 0 to 32")
    rng = np.random.default_rng(args.seed)
    code = HeaderCode()
    for _ in range(args.count):
        rows = int(rng.integers(1, MAX_ROWS + 1))
        length = int(rng.integers(MIN_LENGTH, 256))
        top = min(31, length - 2)
        fields = [int(rng.integers(0, top + 1)) for _ in range(MAX_ROWS)]
        word = code.encode(pack_info(rows, length, fields))
        received = word ^ random_error(rng, args.errors)
        fixed, _ = code.decode(received)[0]
        result = "fail" if fixed is None else bytes(fixed).hex()
        print(f"hdr {bytes(word).hex()} {bytes(received).hex()} {args.errors} {result}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
