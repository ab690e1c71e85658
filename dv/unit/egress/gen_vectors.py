#!/usr/bin/env python3
# =============================================================================
# gen_vectors.py : frames and expected egress for the egress smoke test
# =============================================================================
import argparse
import os
import random

LANES = 16
MAX_ROWS = 8
MAX_FIXES = 32
MAX_BEATS = 128
MAX_TRIALS = 3

OUT_CLEAN, OUT_CORRECTED, OUT_FAILED, OUT_SHORT, OUT_LONG, OUT_PROFILE = range(6)
ING_OK, ING_SHORT, ING_LONG, ING_PROFILE = range(4)
POLICY_RAW, POLICY_MARKED, POLICY_DROP = range(3)

# Profiles: rows, length, K per row, policy
PROFILES = [
    (1, 255, [223], POLICY_RAW),
    (3, 40, [28] * 3, POLICY_MARKED),
    (8, 64, [48] * 8, POLICY_DROP),
    (8, 255, [223] * 8, POLICY_RAW),
    (4, 50, [40, 25, 33, 12], POLICY_MARKED),
    (5, 37, [36, 5, 20, 20, 30], POLICY_RAW),
    (1, 32, [31], POLICY_DROP),
    (2, 255, [254, 254], POLICY_MARKED),
    (6, 100, [90, 99, 68, 80, 91, 75], POLICY_RAW),
    (3, 33, [1, 32, 16], POLICY_MARKED),
    (3, 37, [36, 36, 36], POLICY_RAW),
    (2, 39, [38, 38], POLICY_MARKED),
]

# Frames of the full-rate group: profile index and outcome
FULL_RATE = [(0, OUT_CLEAN), (0, OUT_CORRECTED), (0, OUT_CORRECTED), (7, OUT_CLEAN),
             (7, OUT_CORRECTED), (3, OUT_CORRECTED), (1, OUT_CORRECTED), (1, OUT_CLEAN),
             (3, OUT_CLEAN), (0, OUT_CLEAN)]


class Field:
    """Packs named fields LSB first into one integer."""

    def __init__(self):
        self.value = 0
        self.width = 0

    def add(self, value, width):
        assert 0 <= value < (1 << width), (value, width)
        self.value |= value << self.width
        self.width += width


def hexline(value, width):
    return format(value, "0{}x".format((width + 3) // 4))


def info_positions(rows, length, dims):
    """Stream positions of information symbols, in stream order."""
    keep = []
    for s in range(rows * length):
        row = s % rows
        column_index = s // rows
        if column_index < dims[row]:
            keep.append(s)
    return keep


def make_frame(rng, index, seq, profile_id, outcome, full_rate):
    rows, length, dims_used, policy = PROFILES[profile_id]
    dims = list(dims_used) + [rng.randrange(256) for _ in range(MAX_ROWS - rows)]
    frame = {
        "rows": rows, "length": length, "dims": dims, "policy": policy,
        "seq": seq, "profile_id": profile_id, "outcome": outcome,
        "full_rate": full_rate, "cause": 0, "t": 0, "corrected": 0,
        "fast": 0, "overflow": 0, "erasures": rng.randrange(40),
        "cap": rng.randrange(33), "erasure_en": rng.randrange(2),
    }
    ingress = {OUT_SHORT: ING_SHORT, OUT_LONG: ING_LONG, OUT_PROFILE: ING_PROFILE}
    frame["ingress"] = ingress.get(outcome, ING_OK)
    if outcome == OUT_PROFILE:
        # An uncommitted profile carries whatever the entry holds
        frame["rows"] = rng.randrange(16)
        frame["length"] = rng.randrange(256)
        frame["dims"] = [rng.randrange(256) for _ in range(MAX_ROWS)]

    total_beats = -(-rows * length // LANES)
    frame["total_beats"] = total_beats if frame["ingress"] == ING_OK else 0
    # Beats the ingress writes to the store ring: a short frame stops early,
    # a long frame drops its extra beats and a profile error writes none
    written = {ING_OK: total_beats, ING_LONG: total_beats, ING_PROFILE: 0}
    if frame["ingress"] == ING_SHORT:
        frame["written"] = rng.randrange(1, total_beats)
    else:
        frame["written"] = written[frame["ingress"]]
    symbols = [rng.randrange(256) for _ in range(total_beats * LANES)]
    flags = [int(rng.random() < 0.1) for _ in range(total_beats * LANES)]
    # A corrected frame that decodes erasures holds at most N - K_r per row.
    # Padding lanes keep their random flags, which must not be counted.
    applies_erasures = outcome == OUT_CORRECTED and frame["erasure_en"]
    if applies_erasures:
        for s in range(rows * length):
            flags[s] = 0
        for row in range(rows):
            parity = length - dims_used[row]
            erased = rng.randrange(min(parity, MAX_FIXES) + 1)
            for column_index in rng.sample(range(length), erased):
                flags[column_index * rows + row] = 1
    frame["store"] = (symbols, flags)
    frame["erasure_values"] = [[rng.randrange(256) for _ in range(MAX_FIXES)]
                               for _ in range(MAX_ROWS)]

    # Fix list, descending columns, garbage beyond what the outcome uses
    fixes = [(rng.randrange(256), [rng.randrange(256) for _ in range(MAX_ROWS)])
             for _ in range(MAX_FIXES)]
    count = 0
    if outcome == OUT_CORRECTED:
        count = rng.randrange(1, min(MAX_FIXES, length) + 1)
        if full_rate:
            count = rng.randrange(12, MAX_FIXES + 1)
        columns = sorted(rng.sample(range(length), count), reverse=True)
        for i, column in enumerate(columns):
            values = [rng.randrange(256) if rng.random() < 0.8 else 0 for _ in range(rows)]
            values += [rng.randrange(256) for _ in range(MAX_ROWS - rows)]
            fixes[i] = (column, values)
        frame["t"] = count
        frame["corrected"] = sum(1 for column, values in fixes[:count]
                                 for v in values[:rows] if v)
    elif outcome == OUT_FAILED:
        count = rng.randrange(MAX_FIXES + 1)
        frame["cause"] = rng.randrange(1, 10)
        frame["t"] = 33 if frame["cause"] == 1 else rng.randrange(33)
        frame["overflow"] = int(frame["cause"] == 9)
    elif outcome == OUT_CLEAN:
        frame["fast"] = 1
    frame["fixes"] = fixes
    frame["count"] = count

    # Trial word and last pass. A frame that ran trials adds l e_k of its last
    # pass to ERASURES, whatever its erasure enable.
    frame["trial_count"] = 0
    frame["trial_erase"] = [rng.randrange(64) for _ in range(MAX_TRIALS)]
    frame["trial_cap"] = [rng.randrange(64) for _ in range(MAX_TRIALS)]
    frame["pass"] = 0
    if rng.random() < 0.5:
        least = min(length - k for k in dims_used)
        frame["trial_count"] = min(rng.choice([1, 2, 3, 3]), least)
        erase = sorted(rng.sample(range(1, min(least, MAX_FIXES) + 1), frame["trial_count"]))
        frame["trial_erase"][:len(erase)] = erase
        tried = outcome in (OUT_CORRECTED, OUT_FAILED) and frame["ingress"] == ING_OK \
            and not frame["overflow"]
        if tried and rng.random() < 0.8:
            frame["pass"] = rng.choice([rng.randrange(1, frame["trial_count"] + 1),
                                        frame["trial_count"]])
    erasures = frame["erasures"]
    if frame["pass"]:
        erasures += rows * frame["trial_erase"][frame["pass"] - 1]

    # Expected egress
    beats = []
    info_beats = 0
    if frame["ingress"] == ING_OK:
        keep = info_positions(rows, length, dims_used)
        info_beats = keep[-1] // LANES + 1
        corrected = list(symbols)
        if outcome == OUT_CORRECTED:
            for column, values in fixes[:count]:
                for row in range(rows):
                    corrected[(length - 1 - column) * rows + row] ^= values[row]
        if applies_erasures:
            seen = [0] * rows
            for s in range(rows * length):
                if flags[s]:
                    row = s % rows
                    corrected[s] ^= frame["erasure_values"][row][seen[row]]
                    seen[row] += 1
        emit = outcome in (OUT_CLEAN, OUT_CORRECTED) or (
            outcome == OUT_FAILED and policy != POLICY_DROP)
        with_flags = outcome == OUT_FAILED
        mark = int(outcome == OUT_FAILED and policy == POLICY_MARKED)
        if emit:
            kept = [(corrected[s], flags[s] if with_flags else 0) for s in keep]
            for start in range(0, len(kept), LANES):
                chunk = kept[start:start + LANES]
                data = 0
                user = mark << LANES
                for lane, (sym, flag) in enumerate(chunk):
                    data |= sym << (8 * lane)
                    user |= flag << lane
                last = int(start + LANES >= len(kept))
                beats.append((last << 145) | (user << 128) | data)
    frame["info_beats"] = info_beats
    frame["beats"] = beats

    status = Field()
    status.add(seq, 16)
    status.add(profile_id, 4)
    status.add(outcome, 3)
    status.add(0, 1)
    status.add(frame["cause"], 4)
    status.add(frame["t"], 6)
    status.add(0, 2)
    status.add(erasures, 9)
    status.add(0, 3)
    status.add(frame["corrected"], 9)
    status.add(0, 4)
    status.add(frame["pass"], 2)
    status.add(0, 1)
    frame["status"] = status.value
    return frame


def build(seed, count):
    rng = random.Random(seed)
    frames = []
    seq = rng.randrange(1 << 16)
    for profile_id, outcome in FULL_RATE:
        frames.append(make_frame(rng, len(frames), seq, profile_id, outcome, 1))
        seq = (seq + 1) & 0xFFFF
    outcomes = ([OUT_CLEAN] * 25 + [OUT_CORRECTED] * 35 + [OUT_FAILED] * 25
                + [OUT_SHORT] * 5 + [OUT_LONG] * 5 + [OUT_PROFILE] * 5)
    for _ in range(count):
        profile_id = rng.randrange(len(PROFILES))
        frames.append(make_frame(rng, len(frames), seq, profile_id, rng.choice(outcomes), 0))
        seq = (seq + 1) & 0xFFFF
    # Every profile and policy ends up failed at least once
    for profile_id in range(len(PROFILES)):
        frames.append(make_frame(rng, len(frames), seq, profile_id, OUT_FAILED, 0))
        seq = (seq + 1) & 0xFFFF
    # Frames of 128 beats with late verdicts, more than the ring holds
    for index in range(12):
        frames.append(make_frame(rng, len(frames), seq, 3,
                                 rng.choice([OUT_CLEAN, OUT_CORRECTED, OUT_FAILED]), 0))
        frames[-1]["ring_fill"] = 1
        seq = (seq + 1) & 0xFFFF
    # A run of data-free frames to fill the status FIFO under a stall
    for index in range(24):
        frames.append(make_frame(rng, len(frames), seq, rng.randrange(len(PROFILES)),
                                 rng.choice([OUT_SHORT, OUT_LONG, OUT_PROFILE]), 0))
        frames[-1]["stall_status"] = 1
        seq = (seq + 1) & 0xFFFF
    return frames


def write(folder, frames):
    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(folder, "info.hex"), "w") as info, \
            open(os.path.join(folder, "dims.hex"), "w") as dims, \
            open(os.path.join(folder, "status.hex"), "w") as status, \
            open(os.path.join(folder, "trial.hex"), "w") as trial:
        for frame in frames:
            word = Field()
            word.add(frame["rows"], 4)
            word.add(frame["length"], 8)
            word.add(frame["policy"], 2)
            word.add(frame["ingress"], 2)
            word.add(frame["seq"], 16)
            word.add(frame["profile_id"], 4)
            word.add(frame["fast"], 1)
            word.add(frame["overflow"], 1)
            word.add(frame["erasures"], 9)
            word.add(frame["outcome"], 3)
            word.add(frame["cause"], 4)
            word.add(frame["t"], 6)
            word.add(frame["corrected"], 9)
            word.add(frame["count"], 6)
            word.add(frame["info_beats"], 8)
            word.add(frame["total_beats"], 8)
            word.add(len(frame["beats"]), 9)
            word.add(frame["full_rate"], 1)
            word.add(frame["cap"], 6)
            word.add(frame["erasure_en"], 1)
            word.add(frame.get("stall_status", 0), 1)
            word.add(frame["written"], 8)
            word.add(frame.get("ring_fill", 0), 1)
            info.write(hexline(word.value, 128) + "\n")
            packed = 0
            for row, k in enumerate(frame["dims"]):
                packed |= k << (8 * row)
            dims.write(hexline(packed, 64) + "\n")
            status.write(hexline(frame["status"], 64) + "\n")
            word = Field()
            word.add(frame["pass"], 2)
            word.add(frame["trial_count"], 2)
            for value in frame["trial_erase"]:
                word.add(value, 6)
            for value in frame["trial_cap"]:
                word.add(value, 6)
            trial.write(hexline(word.value, 40) + "\n")
    with open(os.path.join(folder, "fixes.hex"), "w") as out:
        for frame in frames:
            for column, values in frame["fixes"]:
                word = column
                for row, value in enumerate(values):
                    word |= value << (8 + 8 * row)
                out.write(hexline(word, 72) + "\n")
    with open(os.path.join(folder, "erasure_values.hex"), "w") as out:
        for frame in frames:
            for values in frame["erasure_values"]:
                word = 0
                for index, value in enumerate(values):
                    word |= value << (8 * index)
                out.write(hexline(word, 8 * MAX_FIXES) + "\n")
    with open(os.path.join(folder, "store.hex"), "w") as out:
        for frame in frames:
            symbols, flags = frame["store"]
            for beat in range(MAX_BEATS):
                word = 0
                if beat * LANES < len(symbols):
                    for lane in range(LANES):
                        word |= symbols[beat * LANES + lane] << (8 * lane)
                        word |= flags[beat * LANES + lane] << (128 + lane)
                out.write(hexline(word, 144) + "\n")
    total = 0
    with open(os.path.join(folder, "out.hex"), "w") as out:
        for frame in frames:
            for beat in frame["beats"]:
                out.write(hexline(beat, 146) + "\n")
                total += 1
    with open(os.path.join(folder, "counts.hex"), "w") as out:
        out.write(hexline(len(frames), 32) + "\n")
        out.write(hexline(total, 32) + "\n")
    return total


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--frames", type=int, default=80)
    args = parser.parse_args()
    frames = build(args.seed, args.frames)
    total = write(args.out, frames)
    print("vectors: {} frames, {} egress beats".format(len(frames), total))


if __name__ == "__main__":
    main()
