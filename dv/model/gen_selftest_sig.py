#!/usr/bin/env python3
"""Array self-test signature model.

Computes the expected signature of every sub-pass and of the trial part of the
array self-test, and the expected signature of every column pair in the PERF
tiles, from the chain-lane patterns, the PE arithmetic and the drain checker's
rules, and writes them as the constant package chw_selftest_sig_pkg.

Usage:
  gen_selftest_sig.py --out FILE     write the package
  gen_selftest_sig.py --check FILE   fail unless FILE equals the package
"""

import argparse
import sys

N = 32
HALF = N // 2
K = 32
SUB_PASSES = 6
TILES_PER_SUB = 16
TILES = SUB_PASSES * TILES_PER_SUB
MASK = 0xFFFFFFFF
FEEDBACK = 0x00400007
A_SEED = 0x1C3A5F27
B_SEED = 0x8B6D0E93
MISR_SEED = 0xFFFFFFFF

# The clear tile runs between tiles 15 and 16 and takes the generator states of one tile
CLEAR_BEFORE = 16

# Tiles 12 to 15 of sub-pass 0 form the trial part, scored apart from the regular part
TRIAL_FIRST = 12
TRIAL_LAST = 15

# Last operand of tile t: activation and weight bytes by t mod 8
CORNER_ACT = (0x80, 0x88, 0x80, 0x87, 0x7F, 0x78, 0x7F, 0x77)
CORNER_WGT = (0x80, 0x88, 0x7F, 0x78, 0x80, 0x87, 0x7F, 0x77)

PERF, DUAL, TRIPLE = 0, 1, 2
MODE_NAME = ("PERF", "DUAL", "TRIPLE")
SUB_MODE = (PERF, DUAL, DUAL, TRIPLE, TRIPLE, TRIPLE)


def step(x, d):
    """Multiply by x modulo x^32 + x^22 + x^2 + x + 1 and add a word."""
    y = (x << 1) & MASK
    if x & 0x80000000:
        y ^= FEEDBACK
    return y ^ (d & MASK)


def signed8(v):
    return v - 256 if v & 0x80 else v


def signed4(v):
    v &= 0xF
    return v - 16 if v & 0x8 else v


def product(a, w, int4):
    """Product of two signed bytes, or the sum of the products of their signed nibbles."""
    if not int4:
        return a * w
    return signed4(a) * signed4(w) + signed4(a >> 4) * signed4(w >> 4)


def signed32(v):
    v &= MASK
    return v - (1 << 32) if v & 0x80000000 else v


def rotr_byte(x, r):
    """Return rotr(x, r)[7:0] as a signed byte."""
    r %= 32
    v = ((x >> r) | (x << (32 - r))) & 0xFF
    return signed8(v)


def data_index(sub, tile, copy):
    """Data index D(k) of copy k in a tile."""
    if sub in (0, 1, 3):
        return 0
    if sub in (2, 5):
        return copy
    return 1 if copy == (tile - 64) % 3 else 0


def act_lane(mode, i, p):
    """Return (pixel, copy) of activation lane (i, p), or None where it is idle."""
    if mode == PERF:
        return i, 0
    if mode == DUAL:
        return i, p
    if i % 2 == 1 and p == 1:
        return None
    return i // 2, (2 if i % 2 == 1 else p)


def wgt_lane(mode, j, p):
    """Return (channel, copy) of weight lane (j, p), or None where it is idle."""
    if mode == PERF:
        return j, 0
    if mode == DUAL:
        return j // 2, j % 2
    if j % 2 == 1 and p == 1:
        return None
    return j // 2, (2 if p == 1 else j % 2)


def operand_base(tile):
    """Return the generator index g of operand 0 of a tile, counting the clear tile's operands."""
    return K * tile if tile < CLEAR_BEFORE else K * (tile + 1)


def pe_results(tile, sub, states_a, states_b, with_int4):
    """Return the drained result of every PE as (valid, value) for one tile."""
    mode = SUB_MODE[sub]
    int4 = with_int4 and tile % 2 == 1
    base = operand_base(tile)
    a_states = states_a[base:base + K]
    b_states = states_b[base:base + K]

    # Bytes of every lane over the tile's operands
    act = {}
    for i in range(N):
        for p in range(2):
            lane = act_lane(mode, i, p)
            if lane is None:
                act[i, p] = None
                continue
            x, copy = lane
            k = data_index(sub, tile, copy)
            act[i, p] = [rotr_byte(s, x + 11 * k) for s in a_states[:-1]] + \
                [signed8(CORNER_ACT[tile % 8])]
    wgt = {}
    for j in range(N):
        for p in range(2):
            lane = wgt_lane(mode, j, p)
            if lane is None:
                wgt[j, p] = [0] * K
                continue
            y, copy = lane
            k = data_index(sub, tile, copy)
            wgt[j, p] = [rotr_byte(s, y + 11 * k) for s in b_states[:-1]] + \
                [signed8(CORNER_WGT[tile % 8])]

    # Accumulate act(i, j mod 2) x wgt(j, i mod 2) where the activation lane is live
    result = {}
    for i in range(N):
        for j in range(N):
            a = act[i, j % 2]
            if a is None:
                result[i, j] = (0, 0)
                continue
            w = wgt[j, i % 2]
            products = [product(x, y, int4) for x, y in zip(a, w)]
            start = preload(products[0]) if sub > 0 else 0
            result[i, j] = (1, (start + sum(products)) & MASK)
    return result


def preload(first):
    """Accumulator start of a self-test tile, such that the first sum is the first product with
    its two bytes swapped into the upper half by exclusive or."""
    word = first & MASK
    low = first & 0xFFFF
    swapped = (((low & 0xFF) << 8) | (low >> 8)) << 16
    return ((word ^ swapped) - word) & MASK


def vote(x, y, z):
    return (x & y) | (y & z) | (x & z)


class Checker:
    """The drain checker's verdicts, pixels and attempt count for one pass."""

    def __init__(self):
        self.track = None
        self.count = 0
        self.expected_epoch = None

    def judge(self, tag, pe):
        """Return (verdict, pixels, corrected, fault) for one tile."""
        mode = tag["mode"]
        rows = HALF if mode == TRIPLE else N
        cols = N if mode == PERF else HALF
        value = {}
        bad = {}
        corrected = 0
        for r in range(rows):
            for c in range(cols):
                if mode == PERF:
                    copies = [pe[r, c]]
                elif mode == DUAL:
                    copies = [pe[r, 2 * c], pe[r, 2 * c + 1]]
                else:
                    copies = [pe[2 * r, 2 * c], pe[2 * r, 2 * c + 1], pe[2 * r + 1, 2 * c]]
                if mode == PERF:
                    bad[r, c] = False
                    value[r, c] = copies[0][1]
                elif mode == DUAL:
                    bad[r, c] = copies[0] != copies[1]
                    value[r, c] = copies[0][1]
                else:
                    equal = (copies[0] == copies[1]) + (copies[1] == copies[2]) + \
                        (copies[0] == copies[2])
                    bad[r, c] = equal == 0
                    corrected += equal == 1
                    value[r, c] = vote(copies[0][1], copies[1][1], copies[2][1])

        # The first mismatching row in drain order holds the fault record
        fault = None
        for r in range(rows):
            miss = [c for c in range(cols) if bad[r, c]]
            if miss:
                fault = {"row": r, "col": miss[0], "extra": min(len(miss) - 1, 63)}
                break
        if fault is None:
            self.clear(tag)
            pixels = []
            for r in range(min(rows, tag["pixels"])):
                lanes = [value[r, c] if c < tag["channels"] else 0 for c in range(N)]
                pixels.append((r, r == tag["pixels"] - 1, lanes))
            return "retire", pixels, corrected if mode == TRIPLE else 0, None

        # Count the failed attempts at the tile's position
        span = (tag["pixel_base"], tag["pixel_base"] + tag["pixels"],
                tag["band_base"], tag["band_base"] + tag["channels"])
        if self.track is not None and overlaps(self.track, span):
            self.count = min(self.count + 1, 3)
        else:
            self.track = span
            self.count = 1
        fault["mode"] = mode
        fault["seq"] = tag["seq"]
        fault["rewind"] = int(self.count < 3)
        fault["escalate"] = int(self.count == 2 and mode != TRIPLE)
        fault["uncorrectable"] = int(self.count == 3)
        return "fault", [], 0, fault

    def clear(self, tag):
        """Clear the tracked position once a tile covering it retires."""
        span = (tag["pixel_base"], tag["pixel_base"] + tag["pixels"],
                tag["band_base"], tag["band_base"] + tag["channels"])
        if self.track is not None and overlaps(self.track, span):
            self.track = None
            self.count = 0


def overlaps(a, b):
    return a[0] < b[1] and b[0] < a[1] and a[2] < b[3] and b[2] < a[3]


def tile_tag(t):
    mode = SUB_MODE[t // TILES_PER_SUB]
    return {
        "epoch": t % 16,
        "seq": t,
        "mode": mode,
        "band_base": 0,
        "channels": N if mode == PERF else HALF,
        "pixels": N if mode != TRIPLE else HALF,
        "pixel_base": 64 * t,
    }


def header_word(tag, index, last):
    return ((tag["seq"] & 0xFFFF) << 16) | ((tag["epoch"] & 0xF) << 12) | \
        ((tag["mode"] & 0x3) << 8) | (int(last) << 5) | (index & 0x1F)


def fault_words(f):
    first = (0x2 << 28) | (f["rewind"] << 27) | (f["escalate"] << 26) | \
        (f["uncorrectable"] << 25) | ((f["mode"] & 0x3) << 16) | ((f["row"] & 0x1F) << 11) | \
        ((f["col"] & 0x1F) << 6) | (f["extra"] & 0x3F)
    return [first, f["seq"] & 0xFFFF]


def in_trial(t):
    return TRIAL_FIRST <= t <= TRIAL_LAST


def signatures(with_int4, with_triple, verbose=True):
    """Return the sub-pass signatures, the trial signature and the pair signatures of a build.

    The pair signatures are one list for the PERF tiles of the regular part and one for the
    trial part, each with one word per column pair."""
    tiles = TILES if with_triple else TILES_PER_SUB * 3
    states_a = [A_SEED]
    states_b = [B_SEED]
    for _ in range(operand_base(tiles) - 1):
        states_a.append(step(states_a[-1], 0))
        states_b.append(step(states_b[-1], 0))

    checker = Checker()
    pixel_misr = [MISR_SEED] * (SUB_PASSES + 1)
    verdict_misr = [MISR_SEED] * (SUB_PASSES + 1)
    pair_misr = {False: [MISR_SEED] * HALF, True: [MISR_SEED] * HALF}
    for t in range(tiles):
        sub = t // TILES_PER_SUB
        slot = SUB_PASSES if in_trial(t) else sub

        # The clear step empties the array and the checker with the clear tile in flight, so in a
        # fault-free pass that tile gives no pixel, verdict or credit, and no position stays tracked
        if t == CLEAR_BEFORE:
            checker = Checker()
            if verbose:
                print(f"clear step: clear tile on operands {K * CLEAR_BEFORE} to "
                      f"{K * CLEAR_BEFORE + K - 1}, no pixel or verdict", flush=True)

        tag = tile_tag(t)
        pe = pe_results(t, sub, states_a, states_b, with_int4)
        verdict, pixels, corrected, fault = checker.judge(tag, pe)

        # Compact pixels into P_s and the verdict into V_s of the tile's sub-pass or trial part
        for index, last, lanes in pixels:
            pixel_misr[slot] = step(pixel_misr[slot], header_word(tag, index, last))
            for word in lanes:
                pixel_misr[slot] = step(pixel_misr[slot], word)
        if verdict == "retire":
            verdict_misr[slot] = step(verdict_misr[slot], (0x1 << 28) | (corrected & 0x1FF))
        else:
            for word in fault_words(fault):
                verdict_misr[slot] = step(verdict_misr[slot], word)

        # Compact the two lanes of every column pair of a PERF pixel into that pair's register
        if tag["mode"] == PERF:
            part = pair_misr[in_trial(t)]
            for index, last, lanes in pixels:
                for q in range(HALF):
                    part[q] = step(step(part[q], lanes[2 * q]), lanes[2 * q + 1])

        if verbose and t % TILES_PER_SUB == TILES_PER_SUB - 1:
            print(f"sub-pass {sub} ({MODE_NAME[SUB_MODE[sub]]}): last tile {verdict}"
                  + (f", fault row {fault['row']} column {fault['col']} extra {fault['extra']}"
                     if fault else f", {len(pixels)} pixels, {corrected} corrected"),
                  flush=True)
    ran = tiles // TILES_PER_SUB
    sig = [pixel_misr[s] ^ verdict_misr[s] for s in range(ran)]
    trial = pixel_misr[SUB_PASSES] ^ verdict_misr[SUB_PASSES]
    if verbose:
        for s in range(ran):
            print(f"sub-pass {s}: P 0x{pixel_misr[s]:08x} V 0x{verdict_misr[s]:08x} "
                  f"signature 0x{sig[s]:08x}")
        print(f"trial part: P 0x{pixel_misr[SUB_PASSES]:08x} V 0x{verdict_misr[SUB_PASSES]:08x} "
              f"signature 0x{trial:08x}")
    return sig, trial, pair_misr[False], pair_misr[True]


def word_list(values):
    """Return the words of a packed array constant, the highest element first."""
    return ",\n".join(f"      32'h{v:08x}" for v in reversed(values))


def package_text(full, int8):
    sig, trial, regular, trial_pairs = full
    sig8, trial8, regular8, trial_pairs8 = int8
    blocks = [
        ("SELFTEST_SIGNATURE", SUB_PASSES, sig),
        ("SELFTEST_SIGNATURE_INT8", SUB_PASSES, sig8),
        ("SELFTEST_PAIR_REGULAR", HALF, regular),
        ("SELFTEST_PAIR_REGULAR_INT8", HALF, regular8),
        ("SELFTEST_PAIR_TRIAL", HALF, trial_pairs),
        ("SELFTEST_PAIR_TRIAL_INT8", HALF, trial_pairs8),
    ]
    text = (
        "// Generated by dv/model/gen_selftest_sig.py; do not edit, run make selftest_sig\n"
        "// Expected self-test signatures, element s for sub-pass s and element q for pair q\n"
        "\n"
        "package chw_selftest_sig_pkg;\n"
    )
    for name, count, values in blocks:
        text += (
            "\n"
            f"  parameter logic [{count - 1}:0][31:0] {name} = {{\n"
            f"{word_list(values)}\n"
            "  };\n"
        )
    text += (
        "\n"
        f"  parameter logic [31:0] SELFTEST_TRIAL_SIGNATURE = 32'h{trial:08x};\n"
        "\n"
        f"  parameter logic [31:0] SELFTEST_TRIAL_SIGNATURE_INT8 = 32'h{trial8:08x};\n"
        "\n"
        "endpackage\n"
    )
    return text


def main():
    parser = argparse.ArgumentParser(description="Array self-test signature model")
    group = parser.add_mutually_exclusive_group(required=True)
    group.add_argument("--out", help="write the package to this file")
    group.add_argument("--check", help="compare this file with the package")
    args = parser.parse_args()

    # Compute every build. A build without TRIPLE runs sub-passes 0 to 2 of the same pass, so its
    # signatures must equal the first three of the build with TRIPLE and the same operand formats.
    sig = {}
    for int4 in (True, False):
        for triple in (True, False):
            print(f"gen_selftest_sig: computing the pass with ENABLE_INT4 = {int(int4)}, "
                  f"ENABLE_TRIPLE = {int(triple)}", flush=True)
            sig[int4, triple] = signatures(int4, triple)
        if sig[int4, False][0] != sig[int4, True][0][:3] or \
                sig[int4, False][1:] != sig[int4, True][1:]:
            print(f"gen_selftest_sig: with ENABLE_INT4 = {int(int4)} the build without TRIPLE "
                  "gives other signatures for sub-passes 0 to 2 or the pairs")
            return 1
    text = package_text(sig[True, True], sig[False, True])
    if args.out:
        with open(args.out, "w", encoding="ascii") as f:
            f.write(text)
        print(f"gen_selftest_sig: wrote {args.out}")
        return 0
    try:
        with open(args.check, encoding="ascii") as f:
            committed = f.read()
    except OSError as err:
        print(f"gen_selftest_sig: cannot read {args.check}: {err}")
        return 1
    if committed != text:
        print(f"gen_selftest_sig: {args.check} differs from the model's output; "
              "run make selftest_sig")
        return 1
    print(f"gen_selftest_sig: {args.check} matches the model")
    return 0


if __name__ == "__main__":
    sys.exit(main())
