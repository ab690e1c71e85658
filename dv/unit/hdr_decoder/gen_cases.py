#!/usr/bin/env python3
# =============================================================================
# gen_cases.py : header decoder cases and their expected results
# =============================================================================
"""Write the header decoder cases, one line each:

h <index> <kind> <errors> <wait> <gap> <reset> <reset_at> <reset_len> <hold>
  <cap> <erasure_en> <policy> <received> <cause> <fixed> <rows> <length>
  <applied_cap> <dims> <miscorrected>

received is the 32 header symbols in stream order as hex, and dims the eight
K_r as hex, row 0 first. wait is the number of idle clocks before beat 0 once a
header may start, gap the clocks from beat 0 to beat 1, hold 1 when cfg_i is
held until the next beat 0 and 0 when it is valid in the beat-0 clock only.
reset 1 asserts rst_ni reset_at clocks after beat 0 in place of beat 1, and
reset 2 asserts it reset_at clocks after beat 1, for reset_len clocks. The
expected values come from galois and the rules of Interface 9.3.
"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "gen"))
import tk_header as hdr  # noqa: E402

MAX_CFG_CAP = 63
# A reset after beat 1 falls anywhere up to the largest HDR_LATENCY that the
# architecture allows, so it finds some results in flight at any latency.
RESET_WINDOW = 64


# -----------------------------------------------------------------------------
# Headers
# -----------------------------------------------------------------------------
def random_fields(rng, rows, length, past="random"):
    """Fields N - K_r - 1 with K_r >= 1 below l, and any value past l."""
    top = min(31, length - 2)
    fields = [int(rng.integers(0, top + 1)) for _ in range(rows)]
    for _ in range(rows, hdr.MAX_ROWS):
        fields.append(int(rng.integers(0, 32)) if past == "random" else 0)
    return fields


class Case:
    def __init__(self, kind, info, error, cfg, expect, difference):
        self.kind = kind
        self.info = info
        self.error = error
        self.cfg = cfg
        self.expect = expect
        self.difference = difference
        self.word = None
        self.timing = None


class Builder:
    def __init__(self, seed):
        self.rng = np.random.default_rng(seed)
        self.code = hdr.HeaderCode()
        self.cases = []

    def cfg(self, cap=None, policy=None):
        rng = self.rng
        return {
            "cap": int(rng.integers(0, MAX_CFG_CAP + 1)) if cap is None else cap,
            "erasure_en": int(rng.integers(0, 2)),
            "policy": int(rng.integers(0, 3)) if policy is None else policy,
        }

    def add(self, kind, info, error, cfg=None, expect="sent", difference=None):
        """expect names what galois must return: the sent word, the sent word
        plus difference, a failure, or anything (beyond the radius)."""
        self.cases.append(Case(kind, info, error, cfg or self.cfg(), expect, difference))

    def encode(self):
        words = self.code.encode([case.info for case in self.cases])
        for case, word in zip(self.cases, words):
            case.word = word

    def good_info(self, rows=None, length=None, past="random"):
        rng = self.rng
        rows = int(rng.integers(1, 9)) if rows is None else rows
        length = int(rng.integers(32, 256)) if length is None else length
        return hdr.pack_info(rows, length, random_fields(rng, rows, length, past))

    def error(self, count=None, positions=None, low=0, high=hdr.HDR_T):
        if positions is None:
            count = int(self.rng.integers(low, high + 1)) if count is None else count
        return hdr.random_error(self.rng, count, positions)

    # -------------------------------------------------------------------------
    # Correctable headers
    # -------------------------------------------------------------------------
    def grid(self):
        for rows in range(1, 9):
            for length in range(32, 256):
                past = "random" if self.rng.integers(0, 2) else "zero"
                self.add("grid", self.good_info(rows, length, past), self.error())

    def random(self, count):
        for _ in range(count):
            self.add("random", self.good_info(), self.error())

    def worst(self, count):
        rng = self.rng
        parity = np.arange(hdr.HDR_INFO, hdr.HDR_LENGTH)
        for _ in range(count):
            self.add("worst12", self.good_info(), self.error(hdr.HDR_T))
        for _ in range(count):
            extra = rng.choice(parity, int(rng.integers(0, 5)), replace=False)
            positions = list(range(hdr.HDR_INFO)) + [int(p) for p in extra]
            self.add("info8", self.good_info(), self.error(positions=positions))
        for _ in range(count):
            middle = rng.choice(np.arange(1, 31), int(rng.integers(0, 11)), replace=False)
            positions = [0, 31] + [int(p) for p in middle]
            self.add("ends", self.good_info(), self.error(positions=positions))
        for beat in range(2):
            lanes = np.arange(hdr.LANES) + beat * hdr.LANES
            for index in range(count):
                size = hdr.HDR_T if index % 3 == 0 else int(rng.integers(1, hdr.HDR_T + 1))
                positions = [int(p) for p in rng.choice(lanes, size, replace=False)]
                self.add(f"beat{beat}", self.good_info(), self.error(positions=positions))
        for _ in range(count):
            error = self.error()
            values = np.array([0x01, 0xFF, 0x80], dtype=np.uint8)
            error[error != 0] = rng.choice(values, int(np.count_nonzero(error)))
            self.add("values", self.good_info(), error)

    # -------------------------------------------------------------------------
    # Uncorrectable and miscorrected headers
    # -------------------------------------------------------------------------
    def beyond_radius(self, per_count):
        for count in range(hdr.HDR_T + 1, hdr.HDR_LENGTH + 1):
            for _ in range(per_count):
                self.add("over", self.good_info(), self.error(count), expect="any")

    def beyond_columns(self, count):
        rng = self.rng
        for _ in range(count):
            outside_count = int(rng.integers(1, hdr.HDR_T + 1))
            outside = [int(c) for c in rng.choice(np.arange(32, 255), outside_count, replace=False)]
            inside = [int(s) for s in rng.choice(hdr.HDR_LENGTH, hdr.HDR_PARITY + 1 - outside_count,
                                                 replace=False)]
            error = self.code.beyond_error(outside, inside, rng)
            self.add("beyond", self.good_info(), error, expect="fail")

    def miscorrect(self, count):
        rng = self.rng
        parity = list(range(hdr.HDR_INFO, hdr.HDR_LENGTH))
        for index in range(count):
            if index % 2:
                support = [int(rng.integers(1, 7))] + parity
            else:
                support = sorted(int(s) for s in rng.choice(hdr.HDR_LENGTH, hdr.HDR_PARITY + 1,
                                                            replace=False))
            support = [support[i] for i in rng.permutation(len(support))]
            difference = self.code.min_weight_word(support)
            difference = np.array(hdr.GF(difference) * hdr.GF(int(rng.integers(1, 256))),
                                  dtype=np.uint8)
            restored = int(rng.integers(1, hdr.HDR_T + 1))
            outside = [s for s in range(hdr.HDR_LENGTH) if s not in support]
            extra = int(rng.integers(0, min(len(outside), hdr.HDR_T - restored) + 1))
            error = difference.copy()
            for s in support[:restored]:
                error[s] = 0
            if extra:
                error ^= self.error(positions=rng.choice(outside, extra, replace=False).astype(int))
            self.add("miscorrect", self.good_info(), error, expect="other", difference=difference)

    # -------------------------------------------------------------------------
    # Rules of Interface 9.3
    # -------------------------------------------------------------------------
    def rules(self, count):
        rng = self.rng
        for _ in range(count):
            info = self.good_info()
            info[0] |= int(rng.integers(1, 32)) << 3
            self.add("spare0", info, self.error())
        for _ in range(count):
            info = self.good_info()
            info[7] = int(rng.integers(1, 256))
            self.add("spare7", info, self.error())
        for index in range(count):
            rows = int(rng.integers(1, 9))
            length = index % 32
            fields = [int(rng.integers(0, 32)) for _ in range(hdr.MAX_ROWS)]
            self.add("length", hdr.pack_info(rows, length, fields), self.error())
        for _ in range(count):
            rows = int(rng.integers(1, 9))
            fields = random_fields(rng, rows, 32)
            for r in rng.choice(rows, int(rng.integers(1, rows + 1)), replace=False):
                fields[int(r)] = 31
            self.add("dim", hdr.pack_info(rows, 32, fields), self.error())
        for _ in range(count):
            rows = int(rng.integers(1, 8))
            fields = random_fields(rng, rows, 32)
            for r in range(rows, hdr.MAX_ROWS):
                fields[r] = 31
            self.add("dim_past", hdr.pack_info(rows, 32, fields), self.error())
        for _ in range(count):
            self.add("policy", self.good_info(), self.error(), self.cfg(policy=hdr.POLICY_BAD))
        for _ in range(count):
            rows = int(rng.integers(1, 9))
            length = int(rng.choice([int(rng.integers(0, 32)), 32]))
            fields = random_fields(rng, rows, 32)
            fields[int(rng.integers(0, rows))] = 31
            spare_low = int(rng.integers(0, 32)) if rng.integers(0, 2) else 0
            spare_top = int(rng.integers(0, 256)) if rng.integers(0, 2) else 0
            info = hdr.pack_info(rows, length, fields, spare_low, spare_top)
            policy = int(rng.integers(0, 4))
            self.add("order", info, self.error(), self.cfg(policy=policy))

    def caps(self, per_value):
        rng = self.rng
        for rows in range(1, 9):
            for _ in range(per_value):
                length = int(rng.integers(32, 256))
                fields = random_fields(rng, rows, length)
                parities = [f + 1 for f in fields[:rows]]
                t_max = min(sum(parities) // (rows + 1), min(parities))
                for cap in sorted({0, 1, max(t_max - 1, 0), t_max, t_max + 1, 32, MAX_CFG_CAP}):
                    self.add("cap", hdr.pack_info(rows, length, fields), self.error(),
                             self.cfg(cap=cap))

    # -------------------------------------------------------------------------
    # Timing
    # -------------------------------------------------------------------------
    def timing(self, resets):
        rng = self.rng
        count = len(self.cases)
        order = rng.permutation(count)
        self.cases = [self.cases[i] for i in order]
        burst_start = int(rng.integers(0, count - 600))
        reset_slots = set(int(i) for i in rng.choice(np.arange(10, count - 10), resets,
                                                     replace=False))
        for index, case in enumerate(self.cases):
            draw = rng.random()
            if burst_start <= index < burst_start + 500 or draw < 0.4:
                wait, gap = 0, 1
            elif draw < 0.6:
                wait, gap = 0, int(rng.integers(2, 4))
            elif draw < 0.8:
                wait, gap = 0, int(rng.integers(1, 81))
            else:
                wait, gap = int(rng.integers(1, 11)), int(rng.integers(1, 4))
            hold = 0 if rng.random() < 0.3 else 1
            reset = reset_at = reset_len = 0
            if index in reset_slots:
                reset = int(rng.integers(1, 3))
                reset_len = int(rng.integers(1, 4))
                if reset == 1:
                    reset_at = int(rng.integers(1, 6))
                else:
                    reset_at = int(rng.integers(0, RESET_WINDOW))
            case.timing = (wait, gap, reset, reset_at, reset_len, hold)


# -----------------------------------------------------------------------------
# Expected results
# -----------------------------------------------------------------------------
def expected_lines(builder):
    code = builder.code
    received = np.array([c.word ^ c.error for c in builder.cases], dtype=np.uint8)
    results = code.decode(received)
    lines = []
    tally = {"miscorrected": 0, "failed": 0}
    for index, (case, rx, (fixed, distance)) in enumerate(zip(builder.cases, received, results)):
        errors = int(np.count_nonzero(case.error))
        if case.expect == "sent" and errors <= hdr.HDR_T:
            want = case.word
        elif case.expect == "other":
            want = case.word ^ case.difference
        elif case.expect in ("fail", "any"):
            want = None
        else:
            raise SystemExit(f"gen_cases: case {index} ({case.kind}) has {errors} errors")
        if case.expect == "fail" and fixed is not None:
            raise SystemExit(f"gen_cases: case {index} ({case.kind}) should fail in galois")
        if want is not None and (fixed is None or not np.array_equal(fixed, want)):
            raise SystemExit(f"gen_cases: case {index} ({case.kind}) decodes elsewhere in galois")
        miscorrected = int(fixed is not None and not np.array_equal(fixed, case.word))
        cfg = case.cfg
        if fixed is None:
            cause, profile, distance = hdr.CAUSE_HEADER, None, 0
            tally["failed"] += 1
        else:
            cause, profile = hdr.check_header(list(fixed[:hdr.HDR_INFO]), cfg["cap"],
                                              cfg["policy"], cfg["erasure_en"])
        tally["miscorrected"] += miscorrected
        if profile is None:
            profile = {"rows": 0, "length": 0, "cap": 0, "dims": [0] * hdr.MAX_ROWS}
        wait, gap, reset, reset_at, reset_len, hold = case.timing
        dims = bytes(profile["dims"]).hex()
        lines.append(
            f"h {index} {case.kind} {errors} {wait} {gap} {reset} {reset_at} {reset_len} {hold} "
            f"{cfg['cap']} {cfg['erasure_en']} {cfg['policy']} {bytes(rx).hex()} {cause} "
            f"{distance} {profile['rows']} {profile['length']} {profile['cap']} {dims} "
            f"{miscorrected}")
    return lines, tally


def main(argv):
    parser = argparse.ArgumentParser(description="Write header decoder cases.")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args(argv)

    builder = Builder(args.seed)
    builder.grid()
    builder.random(1500)
    builder.worst(150)
    builder.beyond_radius(30)
    builder.beyond_columns(300)
    builder.miscorrect(300)
    builder.rules(150)
    builder.caps(5)
    builder.encode()
    builder.timing(resets=40)
    lines, tally = expected_lines(builder)

    with open(args.out, "w", encoding="ascii") as out:
        out.write("\n".join(lines) + "\n")
    kinds = {}
    for case in builder.cases:
        kinds[case.kind] = kinds.get(case.kind, 0) + 1
    summary = " ".join(f"{k} {v}" for k, v in sorted(kinds.items()))
    print(f"gen_cases: {len(lines)} headers ({summary}), {tally['failed']} uncorrectable and "
          f"{tally['miscorrected']} miscorrected in galois")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
