#!/usr/bin/env python3
# =============================================================================
# gen_cases.py : smoke cases for root search and evaluator
# =============================================================================
"""Write the smoke cases of tk_root_search and tk_error_eval as SV includes.

Root search expectations come from a direct evaluation of the locator over
every column. Evaluator expectations come from a direct computation of each
row's errata locator, Omega and Forney values, which is checked against the
injected pattern whenever the frame is decodable. None comes from the RTL.
"""

import argparse
import random
from pathlib import Path

import galois

GF = galois.GF(2**8, irreducible_poly=0x11D, primitive_element=2)
ALPHA = GF(2)
TAPS = 33
MAX_PARITY = 32
MAX_ROWS = 8
SLOTS = 16
STORE_BEATS = 1024



def apow(e):
    return ALPHA ** (e % 255)


def locator(cols):
    """Lambda(x) = prod (1 + alpha^c x), coefficient i at index i."""
    poly = [GF(1)] + [GF(0)] * (TAPS - 1)
    for c in cols:
        x_c = apow(c)
        nxt = list(poly)
        for i in range(1, TAPS):
            nxt[i] = poly[i] + x_c * poly[i - 1]
        poly = nxt
    return [int(v) for v in poly]


def poly_eval(coeffs, x):
    acc = GF(0)
    for c in reversed(coeffs):
        acc = acc * x + GF(c)
    return acc


# Columns 0 to 254 as the points alpha^(-c)
COLUMN_POINTS = GF([int(ALPHA ** ((255 - c) % 255)) for c in range(255)])


def root_columns(coeffs):
    """Columns c with Lambda(alpha^(-c)) = 0, evaluated at all columns at once."""
    acc = GF.Zeros(255)
    for c in reversed(coeffs):
        acc = acc * COLUMN_POINTS + GF(c)
    return [c for c in range(255) if acc[c] == 0]


def times(lam, factor):
    """Product of two coefficient lists, lowest coefficient first."""
    out = [GF(0)] * (len(lam) + len(factor) - 1)
    for i, x in enumerate(lam):
        for j, y in enumerate(factor):
            out[i + j] = out[i + j] + GF(x) * GF(y)
    assert not any(out[TAPS:]), "product above degree 32"
    return [int(v) for v in out[:TAPS]]


def irreducible_quadratic(rng):
    """1 + b x + c x^2 with no root in the field, so it adds degree but no column."""
    while True:
        factor = [1, rng.randrange(256), rng.randrange(1, 256)]
        if not root_columns(factor):
            return factor


def syndromes(errors, dim):
    """S_i = y(alpha^(K + i)) of a row whose only nonzero symbols are errors."""
    word = []
    for i in range(MAX_PARITY):
        s = GF(0)
        for c, v in errors.items():
            s += GF(v) * apow(c * (dim + i))
        word.append(int(s))
    return word


def profile(rows, length, dims, cap):
    return {"rows": rows, "length": length, "dim": dims + [0] * (MAX_ROWS - len(dims)),
            "cap": cap}


# ---------------------------------------------------------------------------
# Root search reference
# ---------------------------------------------------------------------------
def search_expect(job):
    if not job["decode"]:
        return "CAUSE_NONE", 0, []
    prof = job["prof"]
    n, rows, length_l = prof["length"], prof["rows"], job["len"]
    lam = job["lambda"]
    roots = root_columns(lam)
    located = sorted((c for c in roots if c < n), reverse=True)
    beyond = any(c >= n for c in roots)
    lens = [n - prof["dim"][r] - job["erased"][r] - job["erase"] for r in range(rows)]
    radius = job["cap"]
    if job["pass"]:
        left = [max(0, x) for x in lens]
        radius = min(radius, sum(left) // (rows + 1), min(left))
    if job["capacity"]:
        cause = "CAUSE_CAPACITY"
    elif length_l > radius:
        cause = "CAUSE_RADIUS"
    elif sum(max(0, x - length_l) for x in lens) < length_l:
        cause = "CAUSE_EQUATION"
    elif job["ambiguous"]:
        cause = "CAUSE_AMBIGUOUS"
    elif length_l > MAX_PARITY or lam[length_l] == 0:
        cause = "CAUSE_DEGREE"
    elif beyond:
        cause = "CAUSE_BEYOND"
    elif len(located) != length_l:
        cause = "CAUSE_ROOTS"
    else:
        cause = "CAUSE_NONE"
    return cause, min(len(located), 63), located[:MAX_PARITY]


def search_job(prof, lam, length_l, decode=1, capacity=0, erased=None, ambiguous=0,
               trial=0, cap=None, erase=0):
    """A pass 0 job takes the profile's cap, trial k its own cap and erase."""
    return {"prof": prof, "lambda": lam + [0] * (TAPS - len(lam)), "len": length_l,
            "decode": decode, "capacity": capacity, "ambiguous": ambiguous,
            "erased": (erased or []) + [0] * (MAX_ROWS - len(erased or [])),
            "pass": trial, "cap": prof["cap"] if cap is None else cap, "erase": erase}


def search_cases(rng, mix_rng):
    cases = []
    full = profile(1, 255, [223], 16)

    cases.append(("five roots", search_job(full, locator([200, 100, 31, 5, 0]), 5)))

    short = profile(2, 100, [68, 70], 20)
    cases.append(("root beyond N", search_job(short, locator([150, 60, 10]), 3)))

    while True:
        lam = [1] + [rng.randrange(256) for _ in range(3)]
        lam[3] = lam[3] or 1
        count = len(root_columns(lam))
        if count == 1:
            break
    cases.append(("missing roots", search_job(full, lam, 3)))

    cases.append(("radius", search_job(profile(1, 255, [223], 8),
                                       locator(rng.sample(range(255), 10)), 10)))
    cases.append(("capacity", search_job(full, locator([7, 8, 9]), 33, capacity=1)))
    cases.append(("equations", search_job(profile(1, 64, [60], 4), locator([3, 2, 1]), 3)))
    cases.append(("degree", search_job(full, locator([40, 41, 42]), 4)))
    # The errata check needs the erased columns and is left to the evaluator
    cases.append(("erasures beyond L", search_job(profile(2, 255, [223, 223], 16),
                                                  locator([250, 128, 1]), 3, erased=[30, 0])))
    cases.append(("ambiguous", search_job(full, locator([90, 45, 3]), 3, ambiguous=1)))
    cases.append(("ambiguous and degree", search_job(full, locator([90, 45]), 3, ambiguous=1)))
    cases.append(("radius before ambiguous", search_job(profile(1, 255, [223], 2),
                                                        locator([90, 45, 3]), 3, ambiguous=1)))
    cases.append(("equations before ambiguous", search_job(profile(1, 64, [60], 4),
                                                           locator([3, 2, 1]), 3, ambiguous=1)))

    dense = profile(8, 255, [223] * 8, 28)
    cases.append(("28 roots", search_job(dense, locator(rng.sample(range(255), 28)), 28)))
    cases.append(("full group", search_job(dense, locator(list(range(223, 191, -1))), 32)))

    bypass = search_job(full, locator([1, 2]), 2, decode=0)
    cases.append(("bypass", bypass))

    for n in range(6):
        rows = rng.randint(1, 8)
        length = rng.randint(40, 255)
        dims = [length - rng.randint(8, 32) for _ in range(rows)]
        count = rng.randint(1, 16)
        roots = rng.sample(range(255 if n % 2 else length), count)
        cases.append((f"random {n}", search_job(profile(rows, length, dims, 16),
                                                locator(roots), count)))

    # Lambda of degree above L. The frame pass alone cannot rule out a root
    # beyond N, so these take the outer pass unless the frame is whole.
    quadratic = irreducible_quadratic(mix_rng)
    short = profile(2, 100, [68, 70], 20)
    wide = profile(1, 240, [208], 16)
    above = [("above L, outer pass", short, [60, 10, 3]),
             ("above L, whole frame", wide, [200, 60, 3]),
             ("above L, root in outer pass", short, [150, 60]),
             ("above L, root in first group", short, [110, 60])]
    for name, prof, roots in above:
        cases.append((name, search_job(prof, times(locator(roots), quadratic), 3)))
    cases.append(("no roots, L = 0", search_job(short, quadratic, 0)))
    cases.append(("above L, more roots than L", search_job(short, locator([80, 50, 20, 5]), 3)))

    # Roots at the group edges
    cases.append(("root at column N", search_job(short, locator([100, 40]), 2)))
    cases.append(("one group", search_job(profile(1, 32, [20], 6), locator([31, 0]), 2)))
    cases.append(("one group, root beyond", search_job(profile(1, 20, [8], 6),
                                                       locator([31, 250, 0]), 3)))
    cases += trial_search_cases(rng)
    cases += mixed_search_cases(mix_rng, quadratic)
    return cases


def trial_search_cases(rng):
    """Trial passes: radius min(c_k, t_f) and the equations with e_k erased."""
    cases = []
    one = profile(1, 255, [223], 16)
    # l = 1, 8 flags and e_2 = 16 leave 8 syndromes, t_f = 4
    cases.append(("trial within t_f", search_job(one, locator([200, 150, 3, 1]), 4, erased=[8],
                                                 trial=2, cap=8, erase=16)))
    cases.append(("trial past t_f", search_job(one, locator([200, 150, 99, 3, 1]), 5,
                                               erased=[8], trial=2, cap=8, erase=16)))
    cases.append(("trial past c_k", search_job(one, locator([200, 150, 99, 3, 1]), 5,
                                               trial=1, cap=4, erase=8)))
    cases.append(("trial at c_k", search_job(one, locator([200, 150, 99, 3]), 4,
                                             trial=1, cap=4, erase=8)))
    # t_f from the frame sum: l = 2 keeps 4 and 16, floor(20 / 3) = 6 but min 4
    two = profile(2, 100, [68, 68], 16)
    cases.append(("trial smallest row", search_job(two, locator([90, 50, 20, 10, 5]), 5,
                                                   erased=[12, 0], trial=1, cap=12, erase=16)))
    cases.append(("trial sum bound", search_job(profile(3, 100, [92, 92, 92], 16),
                                                locator([90, 50, 20, 10, 5]), 5, trial=1,
                                                cap=6, erase=2)))
    cases.append(("trial within sum", search_job(profile(3, 100, [92, 92, 92], 16),
                                                 locator([90, 50, 20, 10]), 4, trial=1, cap=6,
                                                 erase=2)))
    cases.append(("trial zero left", search_job(two, [1], 0, erased=[16, 0], trial=3, cap=0,
                                                erase=16)))
    dense = profile(8, 255, [223] * 8, 28)
    for k in range(1, 4):
        erase = 8 * k
        left = 32 - erase
        t_f = min(left * 8 // 9, left)
        count = rng.randint(max(0, t_f - 1), t_f + 1)
        cases.append((f"trial {k} dense", search_job(dense, locator(rng.sample(range(255), count)),
                                                     count, trial=k, cap=t_f, erase=erase)))
    return cases


def mixed_search_cases(rng, quadratic):
    """Jobs of every length and pass count in a random order, bypass jobs among them."""
    cases = []
    edges = [1, 2, 31, 32, 33, 64, 65, 96, 97, 128, 129, 160, 161, 192, 193, 224, 225, 255]
    for n in range(160):
        length = rng.choice(edges) if rng.random() < 0.4 else rng.randint(1, 255)
        rows = rng.randint(1, 8)
        dims = [length - rng.randint(min(length, 2), min(length, 32)) for _ in range(rows)]
        prof = profile(rows, length, dims, rng.randint(4, 32))
        inside = rng.randint(0, min(length, 12))
        beyond = rng.choice([0, 0, 0, 1, 2]) if length < 254 else 0
        roots = rng.sample(range(length), inside) + rng.sample(range(length, 255), beyond)
        lam = locator(roots)
        degree = len(roots)
        kind = rng.random()
        if kind < 0.25 and degree + 2 <= MAX_PARITY:
            lam = times(lam, quadratic)
            degree += 2
            length_l = rng.choice([degree, degree - 2, degree - 1])
        elif kind < 0.35:
            length_l = degree + 1
        elif kind < 0.45 and inside > 0:
            length_l = degree - 1
        else:
            length_l = degree
        # A locator of degree above L keeps at most L roots below N, which the
        # root count assertion of the unit takes for granted
        if degree > length_l:
            length_l = max(length_l, inside)
        erased = [rng.randint(0, 2) for _ in range(rows)]
        job = search_job(prof, lam, length_l, decode=int(rng.random() > 0.15),
                         capacity=int(rng.random() < 0.03), ambiguous=int(rng.random() < 0.05),
                         erased=erased)
        cases.append((f"mixed {n}", job))
    return cases


# ---------------------------------------------------------------------------
# Evaluator reference
# ---------------------------------------------------------------------------
def poly_mul(a, b):
    out = [GF(0) for _ in range(len(a) + len(b) - 1)]
    for i, x in enumerate(a):
        for j, y in enumerate(b):
            out[i + j] = out[i + j] + GF(x) * GF(y)
    return out


def trim(poly):
    poly = list(poly)
    while len(poly) > 1 and poly[-1] == 0:
        poly.pop()
    return poly


def derivative(poly):
    """Formal derivative, only odd coefficients survive in GF(2^8)."""
    return [poly[i] if i % 2 else GF(0) for i in range(1, len(poly))] or [GF(0)]


def row_errata(syn, dim, parity, lam, located, erased):
    """Gamma, consistency and the value at every errata column of one row."""
    gamma = [GF(v) for v in trim(lam)]
    for c in erased:
        if c not in located:
            gamma = poly_mul(gamma, [GF(1), apow(c)])
    gamma = trim(gamma)
    degree = len(gamma) - 1
    product = poly_mul([GF(v) for v in syn[:parity]], gamma)
    product += [GF(0)] * MAX_PARITY
    consistent = all(product[k] == 0 for k in range(degree, parity))
    omega = product[:parity]
    slope = derivative(gamma)
    values = {}
    for c in set(located) | set(erased):
        y = apow(-c)
        den = poly_eval(slope, y)
        num = apow(c * (1 - dim)) * poly_eval(omega, y)
        values[c] = int(num / den) if den != 0 else 0
    return consistent, values


def eval_case(name, prof, pattern, extra_roots=(), erased=None, hidden=None, **flags):
    """pattern maps column -> per-row error values at located columns; erased
    holds per row a map column -> error value of its erased symbols; hidden holds
    per row unflagged errors that the locator does not cover."""
    rows = prof["rows"]
    erased = (erased or []) + [{}] * (MAX_ROWS - len(erased or []))
    hidden = (hidden or []) + [{}] * (MAX_ROWS - len(hidden or []))
    located = sorted(set(pattern) | set(extra_roots), reverse=True)
    lists = [sorted(erased[r], reverse=True) if r < rows else [] for r in range(MAX_ROWS)]
    words = []
    for r in range(MAX_ROWS):
        if r >= rows:
            words.append([0] * MAX_PARITY)
            continue
        errs = {c: vals[r] for c, vals in pattern.items() if vals[r]}
        errs.update({c: v for c, v in erased[r].items() if v})
        errs.update({c: v for c, v in hidden[r].items() if v})
        word = syndromes(errs, prof["dim"][r])
        for i in range(prof["length"] - prof["dim"][r], MAX_PARITY):
            word[i] = 0
        words.append(word)
    lam = locator(located)
    job = {"prof": prof, "lambda": lam, "len": len(located), "decode": 1,
           "cause": "CAUSE_NONE", "found": len(located), "cols": located,
           "fast": 0, "overflow": 0, "verdict": "ING_OK",
           "erased": [len(x) for x in lists], "lists": lists,
           "slot": flags.get("slot", 0)}
    job.update({k: v for k, v in flags.items() if k != "slot"})

    # Checks in interface order: errata, consistent, zero
    errata = False
    consistent = True
    values = []
    for r in range(rows):
        parity = prof["length"] - prof["dim"][r]
        if len(lists[r]) + sum(1 for c in located if c not in lists[r]) > parity:
            errata = True
        ok, vals = row_errata(words[r], prof["dim"][r], parity, lam, located, lists[r])
        consistent = consistent and ok
        values.append(vals)
    fixes = [(c, [values[r][c] if r < rows and c not in lists[r] else 0
                  for r in range(MAX_ROWS)]) for c in located]
    erasure_values = [[values[r][c] for c in lists[r]] if r < rows else []
                      for r in range(MAX_ROWS)]
    zero = any(not any(v) for _, v in fixes)
    corrected = (sum(1 for _, v in fixes for x in v if x)
                 + sum(1 for row in erasure_values for x in row if x))

    # A decodable frame must give back what was injected
    if not errata and consistent and not zero and not hidden[0] and not flags.get("cause"):
        for c, v in fixes:
            want = [pattern.get(c, [0] * rows)[r] if r < rows and c not in lists[r] else 0
                    for r in range(MAX_ROWS)]
            assert v == want, (name, c, v, want)
        for r in range(rows):
            want = [erased[r][c] for c in lists[r]]
            assert erasure_values[r] == want, (name, r, erasure_values[r], want)

    expect = {"outcome": "OUT_CORRECTED", "cause": "CAUSE_NONE", "t": len(located),
              "corrected": corrected, "count": len(located), "fixes": fixes,
              "erasure_values": erasure_values}
    failed = {"outcome": "OUT_FAILED", "corrected": 0, "count": 0, "fixes": [],
              "erasure_values": [[]] * MAX_ROWS}
    if job["verdict"] != "ING_OK":
        expect.update(failed, outcome={"ING_SHORT": "OUT_SHORT", "ING_LONG": "OUT_LONG",
                                       "ING_PROFILE": "OUT_PROFILE"}[job["verdict"]], t=0)
    elif job["overflow"]:
        expect.update(failed, cause="CAUSE_OVERFLOW", t=0)
    elif job["fast"]:
        expect.update(failed, outcome="OUT_CLEAN", t=0)
    elif job["cause"] != "CAUSE_NONE":
        expect.update(failed, cause=job["cause"])
    elif not any(any(words[r]) for r in range(rows)) and not located:
        expect.update(failed, outcome="OUT_CLEAN", t=0)
    elif errata:
        expect.update(failed, cause="CAUSE_ERRATA")
    elif not consistent:
        expect.update(failed, cause="CAUSE_CONSISTENCY")
    elif zero:
        expect.update(failed, cause="CAUSE_ZERO")
    return name, job, words, expect


def random_pattern(rng, rows, columns, fill):
    return {c: [rng.randrange(1, 256) if rng.random() < fill or r == 0 else 0
                for r in range(rows)] for c in columns}


def random_erasures(rng, rows, length, counts):
    return [{c: rng.randrange(256) for c in rng.sample(range(length), counts[r])}
            for r in range(rows)]


def evaluator_cases(rng):
    cases = []
    single = profile(1, 255, [223], 16)
    cases.append(eval_case("single row", single, {200: [0x5A], 37: [0x01], 3: [0xFF]}))

    mixed = profile(3, 200, [180, 170, 168], 15)
    cases.append(eval_case("three rows", mixed,
                           {150: [0x11, 0x00, 0x80], 90: [0x00, 0x00, 0x3C],
                            12: [0xE0, 0x07, 0x00], 0: [0x01, 0x02, 0x03]}, slot=5))

    cases.append(eval_case("zero column", single, {200: [0x21], 37: [0x9D]},
                           extra_roots=[90], slot=2))

    columns = rng.sample(range(255), 16)
    cases.append(eval_case("l=1 sixteen", single, random_pattern(rng, 1, columns, 1.0),
                           slot=1, budget=16))

    dense = profile(8, 255, [223] * 8, 28)
    columns = rng.sample(range(255), 28)
    cases.append(eval_case("l=8 twenty-eight", dense, random_pattern(rng, 8, columns, 0.6),
                           slot=15, budget=100))

    for n in range(6):
        rows = rng.randint(1, 8)
        length = rng.randint(40, 255)
        parity = [rng.randint(8, 32) for _ in range(rows)]
        count = rng.randint(1, min(parity))
        columns = rng.sample(range(length), count)
        prof = profile(rows, length, [length - x for x in parity], count)
        cases.append(eval_case(f"random {n}", prof, random_pattern(rng, rows, columns, 0.5),
                               slot=n))

    cases.append(eval_case("clean", single, {10: [1]}, fast=1, decode=0))
    cases.append(eval_case("overflow", single, {10: [1]}, overflow=1, decode=0))
    cases.append(eval_case("short", single, {10: [1]}, verdict="ING_SHORT", decode=0))
    cases.append(eval_case("radius", single, {10: [1], 20: [2]}, cause="CAUSE_RADIUS"))

    # Erasures
    cases.append(eval_case("erasures only l=1", single, {},
                           erased=[{250: 0x13, 100: 0x00, 7: 0xC4, 0: 0x55}], slot=3))
    cases.append(eval_case("errors and erasures l=1", single, {180: [0x42], 20: [0x08]},
                           erased=random_erasures(rng, 1, 255, [12]), slot=4))
    two = profile(2, 255, [223, 223], 20)
    c, d, e, f = 201, 150, 99, 17
    cases.append(eval_case("design review case", two, {c: [0x00, 0x6B]},
                           erased=[{c: 0x31, e: 0x0F, f: 0xA0}, {}],
                           hidden=[{d: 0x77}, {}], slot=6))
    three = profile(3, 180, [150, 156, 160], 10)
    cases.append(eval_case("located column erased in one row", three,
                           {120: [0x00, 0x5E, 0x19], 60: [0x21, 0x00, 0x02]},
                           erased=[{120: 0x44, 33: 0x90}, {}, {5: 0x03}], slot=2))
    cases.append(eval_case("located column erased in every row", two, {90: [0x00, 0x00],
                                                                      40: [0x12, 0x34]},
                           erased=[{90: 0x05}, {90: 0x06}], slot=1))
    cases.append(eval_case("errata over N-K", profile(2, 100, [80, 90], 5),
                           {70: [0x01, 0x02], 30: [0x03, 0x00]},
                           erased=[{}, {99: 0x01, 98: 0x02, 97: 0x03, 96: 0x04, 95: 0x05,
                                        94: 0x06, 93: 0x07, 92: 0x08, 91: 0x09}], slot=0))
    cases.append(eval_case("erased symbols all correct", profile(2, 255, [223, 230], 16), {},
                           erased=[{200: 0x00, 3: 0x00}, {77: 0x00}], slot=3))
    cases.append(eval_case("zero syndromes, longer locator", profile(1, 255, [223], 16), {},
                           extra_roots=[44], erased=[{10: 0x00}], slot=4))
    cases.append(eval_case("row without errata", profile(2, 64, [48, 40], 4), {33: [0x0A, 0x00]},
                           erased=[{}, {1: 0x00}], slot=5))
    for n in range(6):
        rows = rng.randint(1, 8)
        length = rng.randint(40, 255)
        parity = [rng.randint(8, 32) for _ in range(rows)]
        count = rng.randint(0, min(parity) // 2)
        columns = rng.sample(range(length), count)
        counts = [rng.randint(0, parity[r] - count) for r in range(rows)]
        prof = profile(rows, length, [length - x for x in parity], max(count, 1))
        era = random_erasures(rng, rows, length, counts)
        if rng.random() < 0.5 and columns:
            era[0][columns[0]] = rng.randrange(256)
            era[0] = dict(sorted(era[0].items())[-parity[0]:])
        cases.append(eval_case(f"random erasures {n}", prof, random_pattern(rng, rows, columns, 0.5),
                               erased=era, slot=n))

    # Rate: back-to-back copies of the two erasure budget frames
    full = profile(8, 255, [223] * 8, 28)
    era8 = random_erasures(rng, 8, 255, [32] * 8)
    for n in range(4):
        cases.append(eval_case(f"l=8 32 erasures copy {n}", full, {}, erased=era8, slot=0,
                               steady=1, period=128 if n else 0))
    era1 = random_erasures(rng, 1, 255, [32])
    for n in range(6):
        cases.append(eval_case(f"l=1 32 erasures copy {n}", single, {}, erased=era1, slot=1,
                               steady=1, period=16 if n else 0))
    columns = rng.sample(range(255), 16)
    pat = random_pattern(rng, 1, columns, 1.0)
    for n in range(6):
        cases.append(eval_case(f"l=1 sixteen errors copy {n}", single, pat, slot=2,
                               steady=1, period=16 if n else 0))
    return cases


# ---------------------------------------------------------------------------
# SV output
# ---------------------------------------------------------------------------
def sd_lines(prefix, job):
    prof = job["prof"]
    out = [f"{prefix}.desc.prof.rows = 4'd{prof['rows']};",
           f"{prefix}.desc.prof.length = 8'd{prof['length']};",
           f"{prefix}.desc.prof.cap = 6'd{prof['cap']};"]
    for r in range(MAX_ROWS):
        out.append(f"{prefix}.desc.prof.dim[{r}] = 8'd{prof['dim'][r]};")
        out.append(f"{prefix}.erased[{r}] = 6'd{job['erased'][r]};")
    return out


def write_search(path, cases):
    lines = [f"localparam int RS_CASES = {len(cases)};",
             "locate_job_t rs_job[RS_CASES];",
             "cause_e rs_cause[RS_CASES];",
             "logic [LEN_W-1:0] rs_found[RS_CASES];",
             "col_t [MAX_PARITY-1:0] rs_cols[RS_CASES];",
             "string rs_name[RS_CASES];",
             "task automatic load_cases();"]
    for n, (name, job) in enumerate(cases):
        cause, found, cols = search_expect(job)
        lines.append(f"  rs_name[{n}] = \"{name}\";")
        lines.append(f"  rs_job[{n}] = '0;")
        lines.append(f"  rs_job[{n}].decode = 1'b{job['decode']};")
        lines.append(f"  rs_job[{n}].capacity = 1'b{job['capacity']};")
        lines.append(f"  rs_job[{n}].ambiguous = 1'b{job['ambiguous']};")
        lines.append(f"  rs_job[{n}].len = 6'd{job['len']};")
        lines.append(f"  rs_job[{n}].pass = 2'd{job['pass']};")
        lines.append(f"  rs_job[{n}].cap = 6'd{job['cap']};")
        lines.append(f"  rs_job[{n}].erase = 6'd{job['erase']};")
        lines.append(f"  rs_job[{n}].sd.desc.slot = SLOT_W'({n % SLOTS});")
        lines.append(f"  rs_job[{n}].sd.desc.base = STORE_W'({(n * 97) % STORE_BEATS});")
        lines.append(f"  rs_job[{n}].sd.desc.seq = 16'd{n};")
        for i, v in enumerate(job["lambda"]):
            lines.append(f"  rs_job[{n}].lambda[{i}] = 8'h{v:02x};")
        lines += ["  " + x for x in sd_lines(f"rs_job[{n}].sd", job)]
        lines.append(f"  rs_cause[{n}] = {cause};")
        lines.append(f"  rs_found[{n}] = 6'd{found};")
        lines.append(f"  rs_cols[{n}] = '0;")
        for j, c in enumerate(cols):
            lines.append(f"  rs_cols[{n}][{j}] = 8'd{c};")
    lines.append("endtask")
    Path(path).write_text("\n".join(lines) + "\n")


def write_evaluator(path, cases):
    lines = [f"localparam int EV_CASES = {len(cases)};",
             "eval_job_t ev_job[EV_CASES];",
             "syn_word_t ev_word[EV_CASES][MAX_ROWS];",
             "syn_word_t ev_erased[EV_CASES][MAX_ROWS];",
             "int ev_period[EV_CASES];",
             "bit ev_steady[EV_CASES];",
             "verdict_t ev_expect[EV_CASES];",
             "int ev_budget[EV_CASES];",
             "string ev_name[EV_CASES];",
             "task automatic load_cases();"]
    for n, (name, job, words, expect) in enumerate(cases):
        p = f"ev_job[{n}]"
        lines.append(f"  ev_name[{n}] = \"{name}\";")
        lines.append(f"  ev_budget[{n}] = {job.get('budget', 0)};")
        lines.append(f"  ev_period[{n}] = {job.get('period', 0)};")
        steady = int(bool(job.get('budget', 0) or job.get('steady', 0)))
        lines.append(f"  ev_steady[{n}] = 1'b{steady};")
        lines.append(f"  {p} = '0;")
        lines.append(f"  {p}.decode = 1'b{job['decode']};")
        lines.append(f"  {p}.len = 6'd{job['len']};")
        lines.append(f"  {p}.found = 6'd{job['found']};")
        lines.append(f"  {p}.cause = {job['cause']};")
        lines.append(f"  {p}.sd.fast = 1'b{job['fast']};")
        lines.append(f"  {p}.sd.overflow = 1'b{job['overflow']};")
        lines.append(f"  {p}.sd.desc.verdict = {job['verdict']};")
        lines.append(f"  {p}.sd.desc.slot = SLOT_W'({job['slot']});")
        lines.append(f"  {p}.sd.desc.base = STORE_W'({(n * 97) % STORE_BEATS});")
        lines.append(f"  {p}.sd.desc.seq = 16'd{100 + n};")
        for i, v in enumerate(job["lambda"]):
            lines.append(f"  {p}.lambda[{i}] = 8'h{v:02x};")
        for j, c in enumerate(job["cols"]):
            lines.append(f"  {p}.cols[{j}] = 8'd{c};")
        lines += ["  " + x for x in sd_lines(f"{p}.sd", job)]
        lines.append(f"  {p}.sd.erasures = 9'd{sum(job['erased'])};")
        for r in range(MAX_ROWS):
            lines.append(f"  ev_word[{n}][{r}] = '0;")
            lines.append(f"  ev_erased[{n}][{r}] = '0;")
            for i, v in enumerate(words[r]):
                if v:
                    lines.append(f"  ev_word[{n}][{r}][{i}] = 8'h{v:02x};")
            for k, c in enumerate(job["lists"][r]):
                lines.append(f"  ev_erased[{n}][{r}][{k}] = 8'd{c};")
        e = f"ev_expect[{n}]"
        lines.append(f"  {e} = '0;")
        lines.append(f"  {e}.sd = {p}.sd;")
        lines.append(f"  {e}.outcome = {expect['outcome']};")
        lines.append(f"  {e}.cause = {expect['cause']};")
        lines.append(f"  {e}.t = 6'd{expect['t']};")
        lines.append(f"  {e}.corrected = 9'd{expect['corrected']};")
        lines.append(f"  {e}.count = 6'd{expect['count']};")
        for j, (c, vals) in enumerate(expect["fixes"]):
            lines.append(f"  {e}.fixes[{j}].col = 8'd{c};")
            for r, v in enumerate(vals):
                if v:
                    lines.append(f"  {e}.fixes[{j}].value[{r}] = 8'h{v:02x};")
        for r, row in enumerate(expect["erasure_values"]):
            for k, v in enumerate(row):
                if v:
                    lines.append(f"  {e}.erasure_values[{r}][{k}] = 8'h{v:02x};")
    lines.append("endtask")
    Path(path).write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("out", type=Path)
    parser.add_argument("--seed", type=int, default=5)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    # The mixed jobs draw from a generator of their own, so the evaluator cases
    # stay those of the same seed
    mix_rng = random.Random(args.seed + 1000)
    args.out.mkdir(parents=True, exist_ok=True)
    write_search(args.out / "root_search_cases.svh", search_cases(rng, mix_rng))
    write_evaluator(args.out / "error_eval_cases.svh", evaluator_cases(rng))


if __name__ == "__main__":
    main()
