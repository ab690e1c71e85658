#!/usr/bin/env python3
# =============================================================================
# gen_cases.py : smoke cases for root search and evaluator
# =============================================================================
"""Write the smoke cases of tk_root_search and tk_error_eval as SV includes.

Expected values come from the injected error patterns and from a direct
evaluation of the locator over every column, never from the RTL.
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

CAUSE = ["CAUSE_NONE", "CAUSE_CAPACITY", "CAUSE_RADIUS", "CAUSE_EQUATION",
         "CAUSE_DEGREE", "CAUSE_BEYOND", "CAUSE_ROOTS", "CAUSE_ERRATA",
         "CAUSE_ZERO", "CAUSE_OVERFLOW"]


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
    roots = [c for c in range(255) if poly_eval(lam, apow(-c)) == 0]
    located = sorted((c for c in roots if c < n), reverse=True)
    beyond = any(c >= n for c in roots)
    lens = [n - prof["dim"][r] - job["erased"][r] for r in range(rows)]
    if job["capacity"]:
        cause = "CAUSE_CAPACITY"
    elif length_l > prof["cap"]:
        cause = "CAUSE_RADIUS"
    elif sum(max(0, x - length_l) for x in lens) < length_l:
        cause = "CAUSE_EQUATION"
    elif length_l > MAX_PARITY or lam[length_l] == 0:
        cause = "CAUSE_DEGREE"
    elif beyond:
        cause = "CAUSE_BEYOND"
    elif len(located) != length_l:
        cause = "CAUSE_ROOTS"
    elif any(len(located) > x for x in lens):
        cause = "CAUSE_ERRATA"
    else:
        cause = "CAUSE_NONE"
    return cause, min(len(located), 63), located[:MAX_PARITY]


def search_job(prof, lam, length_l, decode=1, capacity=0, erased=None):
    return {"prof": prof, "lambda": lam + [0] * (TAPS - len(lam)), "len": length_l,
            "decode": decode, "capacity": capacity,
            "erased": (erased or []) + [0] * (MAX_ROWS - len(erased or []))}


def search_cases(rng):
    cases = []
    full = profile(1, 255, [223], 16)

    cases.append(("five roots", search_job(full, locator([200, 100, 31, 5, 0]), 5)))

    short = profile(2, 100, [68, 70], 20)
    cases.append(("root beyond N", search_job(short, locator([150, 60, 10]), 3)))

    while True:
        lam = [1] + [rng.randrange(256) for _ in range(3)]
        lam[3] = lam[3] or 1
        count = sum(1 for c in range(255) if poly_eval(lam, apow(-c)) == 0)
        if count == 1:
            break
    cases.append(("missing roots", search_job(full, lam, 3)))

    cases.append(("radius", search_job(profile(1, 255, [223], 8),
                                       locator(rng.sample(range(255), 10)), 10)))
    cases.append(("capacity", search_job(full, locator([7, 8, 9]), 33, capacity=1)))
    cases.append(("equations", search_job(profile(1, 64, [60], 4), locator([3, 2, 1]), 3)))
    cases.append(("degree", search_job(full, locator([40, 41, 42]), 4)))
    cases.append(("errata", search_job(profile(2, 255, [223, 223], 16),
                                       locator([250, 128, 1]), 3, erased=[30, 0])))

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
    return cases


# ---------------------------------------------------------------------------
# Evaluator reference
# ---------------------------------------------------------------------------
def eval_case(name, prof, pattern, extra_roots=(), **flags):
    """pattern maps column -> list of per-row error values."""
    rows = prof["rows"]
    located = sorted(set(pattern) | set(extra_roots), reverse=True)
    words = []
    for r in range(MAX_ROWS):
        errs = {c: vals[r] for c, vals in pattern.items() if r < rows and vals[r]}
        words.append(syndromes(errs, prof["dim"][r]) if r < rows else [0] * MAX_PARITY)
    for r in range(rows):
        for i in range(prof["length"] - prof["dim"][r], MAX_PARITY):
            words[r][i] = 0
    lam = locator(located)
    job = {"prof": prof, "lambda": lam, "len": len(located), "decode": 1,
           "cause": "CAUSE_NONE", "found": len(located), "cols": located,
           "fast": 0, "overflow": 0, "verdict": "ING_OK", "erased": [0] * MAX_ROWS,
           "slot": flags.get("slot", 0)}
    job.update({k: v for k, v in flags.items() if k != "slot"})

    values = [[pattern.get(c, [0] * rows)[r] if r < rows else 0 for r in range(MAX_ROWS)]
              for c in located]
    zero = any(not any(v) for v in values)
    expect = {"outcome": "OUT_CORRECTED", "cause": "CAUSE_NONE", "t": len(located),
              "corrected": sum(1 for v in values for x in v if x), "count": len(located),
              "fixes": list(zip(located, values))}
    if zero:
        expect.update(outcome="OUT_FAILED", cause="CAUSE_ZERO", corrected=0, count=0, fixes=[])
    if job["verdict"] != "ING_OK":
        expect.update(outcome={"ING_SHORT": "OUT_SHORT", "ING_LONG": "OUT_LONG",
                               "ING_PROFILE": "OUT_PROFILE"}[job["verdict"]],
                      cause="CAUSE_NONE", t=0, corrected=0, count=0, fixes=[])
    elif job["overflow"]:
        expect.update(outcome="OUT_FAILED", cause="CAUSE_OVERFLOW", t=0, corrected=0,
                      count=0, fixes=[])
    elif job["fast"]:
        expect.update(outcome="OUT_CLEAN", cause="CAUSE_NONE", t=0, corrected=0, count=0,
                      fixes=[])
    elif job["cause"] != "CAUSE_NONE":
        expect.update(outcome="OUT_FAILED", cause=job["cause"], t=job["len"], corrected=0,
                      count=0, fixes=[])
    return name, job, words, expect


def random_pattern(rng, rows, columns, fill):
    return {c: [rng.randrange(1, 256) if rng.random() < fill or r == 0 else 0
                for r in range(rows)] for c in columns}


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
                           slot=7, budget=100))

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
        lines.append(f"  rs_job[{n}].len = 6'd{job['len']};")
        lines.append(f"  rs_job[{n}].sd.desc.slot = 3'd{n % 8};")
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
             "verdict_t ev_expect[EV_CASES];",
             "int ev_budget[EV_CASES];",
             "string ev_name[EV_CASES];",
             "task automatic load_cases();"]
    for n, (name, job, words, expect) in enumerate(cases):
        p = f"ev_job[{n}]"
        lines.append(f"  ev_name[{n}] = \"{name}\";")
        lines.append(f"  ev_budget[{n}] = {job.get('budget', 0)};")
        lines.append(f"  {p} = '0;")
        lines.append(f"  {p}.decode = 1'b{job['decode']};")
        lines.append(f"  {p}.len = 6'd{job['len']};")
        lines.append(f"  {p}.found = 6'd{job['found']};")
        lines.append(f"  {p}.cause = {job['cause']};")
        lines.append(f"  {p}.sd.fast = 1'b{job['fast']};")
        lines.append(f"  {p}.sd.overflow = 1'b{job['overflow']};")
        lines.append(f"  {p}.sd.desc.verdict = {job['verdict']};")
        lines.append(f"  {p}.sd.desc.slot = 3'd{job['slot']};")
        lines.append(f"  {p}.sd.desc.seq = 16'd{100 + n};")
        for i, v in enumerate(job["lambda"]):
            lines.append(f"  {p}.lambda[{i}] = 8'h{v:02x};")
        for j, c in enumerate(job["cols"]):
            lines.append(f"  {p}.cols[{j}] = 8'd{c};")
        lines += ["  " + x for x in sd_lines(f"{p}.sd", job)]
        for r in range(MAX_ROWS):
            for i, v in enumerate(words[r]):
                if v:
                    lines.append(f"  ev_word[{n}][{r}][{i}] = 8'h{v:02x};")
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
    lines.append("endtask")
    Path(path).write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("out", type=Path)
    parser.add_argument("--seed", type=int, default=5)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    args.out.mkdir(parents=True, exist_ok=True)
    write_search(args.out / "root_search_cases.svh", search_cases(rng))
    write_evaluator(args.out / "error_eval_cases.svh", evaluator_cases(rng))


if __name__ == "__main__":
    main()
