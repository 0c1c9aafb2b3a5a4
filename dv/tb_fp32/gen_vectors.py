#!/usr/bin/env python3
import os
import struct
import sys

import softfloatpy as sf

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "common"))
from binary32_ref import (MASK32, QNAN16, add, from_f32, mul, pack, rand_finite, start, sub, to_f32,  # noqa: E402
                          write_groups, write_lines)

# CLASS VALUES
CLASS_VALUES = [
    0x00000000, 0x80000000,              # zeros
    0x00000001, 0x80000001,              # smallest subnormal
    0x00000003, 0x00012345, 0x00400000,  # subnormals
    0x007FFFFF, 0x807FFFFF,              # largest subnormal
    0x00800000, 0x80800000,              # smallest normal
    0x00800001, 0x00FFFFFF, 0x01000000,
    0x33800000, 0x34000000,              # 2^-24, 2^-23
    0x3F7FFFFF, 0x3F800000, 0xBF800000, 0x3F800001, 0x3FFFFFFF, 0x40000000,
    0x4B000000, 0x4B800000,              # 2^23, 2^24
    0x7F000000, 0x7F7FFFFE,
    0x7F7FFFFF, 0xFF7FFFFF,              # largest normal
    0x7F800000, 0xFF800000,              # infinities
    0x7FC00000, 0xFFC00000, 0x7FC00001, 0x7FFFFFFF,  # quiet NaNs with payloads
    0x7F800001, 0xFF800001, 0x7FA00000, 0xFFBFFFFF,  # signaling NaNs
]


# SoftFloat's bfloat16 NaN is made the canonical 0x7FC0 as well.
def expect(op, a, b):
    if op == "add":
        return add(a, b)
    if op == "sub":
        return sub(a, b)
    if op == "mul":
        return mul(a, b)
    bits = struct.unpack(">H", sf.f32_to_bf16(to_f32(a)).to_bytes())[0]
    if (bits >> 7) & 0xFF == 0xFF and bits & 0x7F:
        return QNAN16
    return bits


# RANDOM OPERANDS
def rand_few_bits(rng, exp, width):
    # A significand with at most `width` significant bits, to make exact ties
    frac = (rng.getrandbits(width) << (23 - width)) & 0x7FFFFF
    return pack(rng.getrandbits(1), exp, frac)


def add_directed(op):
    pairs = [(a, b) for a in CLASS_VALUES for b in CLASS_VALUES]
    # Ties to even and a little above and below, at 1.0 and 1.0 + ulp
    for base in (0x3F800000, 0x3F800001, 0x3FFFFFFE, 0x3FFFFFFF, 0x00FFFFFF):
        exp = (base >> 23) & 0xFF
        half = pack(0, exp - 24, 0) if exp > 24 else 1
        for delta in (half, half + 1, half - 1, half | 0x80000000):
            pairs.append((base, delta))
            pairs.append((base | 0x80000000, delta))
    # Carries into the exponent, up to the largest finite and infinity
    pairs += [
        (0x3FFFFFFF, 0x34000000), (0x3FFFFFFF, 0x33800000), (0x3FFFFFFF, 0x33800001),
        (0x7F7FFFFF, 0x7F7FFFFF), (0x7F7FFFFF, 0x73000000), (0x7F7FFFFF, 0x72FFFFFF),
        (0x7F7FFFFE, 0x73000000), (0xFF7FFFFF, 0xF3000000), (0x7F000000, 0x7F000000),
        (0x007FFFFF, 0x00000001), (0x00400000, 0x00400000), (0x007FFFFF, 0x007FFFFF),
    ]
    # Results that underflow to subnormals and massive cancellation
    pairs += [
        (0x00800001, 0x80800000), (0x00800000, 0x80000001), (0x00FFFFFF, 0x80FFFFFE),
        (0x3F800001, 0xBF800000), (0x4B7FFFFF, 0xCB7FFFFE), (0x3F800000, 0xBF7FFFFF),
        (0x7F7FFFFF, 0xFF7FFFFE), (0x01000000, 0x80FFFFFF),
    ]
    # a - a and a + (-a) give +0
    for value in CLASS_VALUES:
        pairs.append((value, value ^ (0x80000000 if op == "add" else 0)))
    return [(op, a, b) for a, b in pairs]


def add_random(op, rng, count):
    vectors = []
    for index in range(count):
        kind = index % 6
        if kind == 0:
            a, b = rng.getrandbits(32), rng.getrandbits(32)
        elif kind in (1, 2):
            # Alignment shifts of 0 to 30
            a = rand_finite(rng, 1, 254)
            exp = min(254, max(0, ((a >> 23) & 0xFF) - rng.randint(-30, 30)))
            b = pack(rng.getrandbits(1), exp, rng.getrandbits(23))
        elif kind == 3:
            a, b = rand_finite(rng, 0, 24), rand_finite(rng, 0, 24)
        elif kind == 4:
            # Near cancellation, a few low bits apart
            a = rand_finite(rng, 0, 254)
            b = a ^ rng.getrandbits(rng.randint(1, 23))
            if op == "add":
                b ^= 0x80000000
        else:
            a, b = rand_finite(rng, 200, 254), rand_finite(rng, 200, 254)
        vectors.append((op, a & MASK32, b & MASK32))
    return vectors


def mul_directed():
    pairs = [(a, b) for a in CLASS_VALUES for b in CLASS_VALUES]
    pairs += [
        # Overflow and the largest finite product
        (0x5F800000, 0x5F800000), (0x5F800000, 0x5F000000), (0x7F7FFFFF, 0x3F800001),
        (0x7F7FFFFF, 0x3F7FFFFF), (0x5F7FFFFF, 0x5F800000), (0xDF800000, 0x5F800000),
        # Underflow to subnormals and to zero, and the tie at half the smallest subnormal
        (0x0C800000, 0x2B800000), (0x0D800000, 0x21800000), (0x1A000000, 0x1A000000),
        (0x19800000, 0x19800000), (0x19800001, 0x19800000), (0x1A000000, 0x19800000),
        (0x00000001, 0x3F000000), (0x00000001, 0x3F000001), (0x00000003, 0x3F000000),
        (0x00000001, 0x3F7FFFFF), (0x00000001, 0x3FC00000),
        # Subnormal inputs returning to normals
        (0x00000001, 0x4B000000), (0x00000001, 0x7F000000), (0x007FFFFF, 0x40000000),
        (0x007FFFFF, 0x3F800001), (0x00400000, 0x40000000), (0x00000001, 0x00000001),
        # The largest subnormal rounding up to the smallest normal
        (0x00FFFFFF, 0x3F000000), (0x00FFFFFF, 0x3EFFFFFE), (0x3F800001, 0x007FFFFF),
    ]
    return [("mul", a, b) for a, b in pairs]


def mul_lost_sticky(rng):
    # Subnormal products that sit exactly on a tie within the result's own
    # bits, with ones only in the bits shifted out below them. With the guard
    # at product bit g the effective exponents add up to 150 - g. One operand
    # may be subnormal, which the case g = 46 needs.
    pairs = []
    for guard in range(36, 48):
        found = 0
        for _ in range(200000):
            if found == 4:
                break
            target = (4 * rng.getrandbits(max(0, 46 - guard)) + 1) << guard
            m = rng.randint(1, (1 << 24) - 1)
            n = -(-target // m)
            excess = m * n - target
            if n >= 1 << 24 or not 0 < excess < 1 << (guard - 23):
                continue
            exp_total = 150 - guard
            exp_m = 1 if m < 1 << 23 else exp_total // 2
            exp_n = exp_total - exp_m
            if (n < 1 << 23) != (exp_n == 1) or exp_m < 1 or exp_n < 1:
                continue
            operands = [pack(rng.getrandbits(1), exp if sig >> 23 else 0, sig)
                        for sig, exp in ((m, exp_m), (n, exp_n))]
            pairs.append(tuple(operands))
            found += 1
    return [("mul", a, b) for a, b in pairs]


def mul_random(rng, count):
    vectors = []
    for index in range(count):
        kind = index % 6
        if kind == 0:
            a, b = rng.getrandbits(32), rng.getrandbits(32)
        elif kind == 1:
            # Products near the subnormal range
            a = rand_finite(rng, 1, 254)
            exp_b = 127 + rng.randint(-160, 2) - ((a >> 23) & 0xFF) + 127
            b = pack(rng.getrandbits(1), min(254, max(1, exp_b)), rng.getrandbits(23))
        elif kind == 2:
            # A subnormal times anything finite
            a = rand_finite(rng, 0, 0)
            b = rand_finite(rng, 100, 254)
        elif kind == 3:
            # Products near overflow
            a = rand_finite(rng, 120, 254)
            exp_b = 127 + rng.randint(124, 130) - ((a >> 23) & 0xFF) + 127
            b = pack(rng.getrandbits(1), min(254, max(1, exp_b)), rng.getrandbits(23))
        elif kind == 4:
            # Few significant bits, so many products are exact ties
            width_a = rng.randint(1, 23)
            width_b = max(1, min(23, 25 - width_a + rng.randint(-1, 1)))
            a = rand_few_bits(rng, rng.randint(1, 254), width_a)
            b = rand_few_bits(rng, rng.randint(1, 254), width_b)
        else:
            a = rand_finite(rng, 64, 190)
            b = rand_finite(rng, 64, 190)
        vectors.append(("mul", a & MASK32, b & MASK32))
    return vectors


def round_directed():
    values = list(CLASS_VALUES)
    for upper in (0x3F80, 0x3F81, 0x0000, 0x0001, 0x007F, 0x7F7F, 0x7F7E, 0xFF7F, 0x8000, 0x807F):
        for lower in (0x0000, 0x0001, 0x7FFF, 0x8000, 0x8001, 0xFFFF):
            values.append((upper << 16) | lower)
    # NaNs whose payload is only in the bits that are rounded away
    values += [0x7F800001, 0x7F80FFFF, 0xFF808000, 0x7F807FFF]
    return [("bf16", value, 0) for value in values]


def round_random(rng, count):
    vectors = []
    for index in range(count):
        value = rng.getrandbits(32)
        kind = index % 4
        if kind == 1:
            value = (value & 0xFFFF0000) | 0x8000
        elif kind == 2:
            value = (value & 0xFFFF0000) | (0x8000 + rng.randint(-2, 2))
        elif kind == 3:
            value &= 0x80FFFFFF
        vectors.append(("bf16", value, 0))
    return vectors


# POOLING LANE BAGS
BF16_SPECIALS = [0x0000, 0x8000, 0x0001, 0x807F, 0x0080, 0x7F7F, 0xFF7F, 0x7F80, 0xFF80, 0x7FC0, 0x7F81, 0xFFC1]
WEIGHT_SPECIALS = [0x0000, 0x0001, 0xFFFF, 0x4000, 0xC000, 0x7FFF, 0x8000]


def rand_element(rng, special_rate):
    draw = rng.random()
    if draw < special_rate:
        return rng.choice(BF16_SPECIALS)
    if draw < 4 * special_rate:
        return rng.getrandbits(16)
    return (rng.getrandbits(1) << 15) | (rng.randint(118, 136) << 7) | rng.getrandbits(7)


def rand_weight(rng):
    if rng.random() < 0.1:
        return rng.choice(WEIGHT_SPECIALS)
    return rng.getrandbits(16)


def pool_bag(rng, weighted):
    # LB pooling as Loudi-EMB arithmetic, section LB pooling, states it: one
    # add per lookup in lookup order, starting from +0.
    dim = rng.choice((1, 2, 3, 4, 5, 6, 7, 8, 12, 16, 32))
    count = rng.randint(1, 32)
    special_rate = rng.choice((0.0, 0.0, 0.002, 0.01))
    lookups = []
    acc = [to_f32(0)] * dim
    for _ in range(count):
        weight = rand_weight(rng)
        signed = weight - 0x10000 if weight & 0x8000 else weight
        weight_f32 = sf.Float32.from_float(signed / 16384.0)
        elements = [rand_element(rng, special_rate) for _ in range(dim)]
        for index, element in enumerate(elements):
            term = to_f32(element << 16)
            if weighted:
                term = sf.f32_mul(term, weight_f32)
            acc[index] = sf.f32_add(acc[index], term)
        lookups.append((weight, elements))
    lines = [f"bag {'weighted' if weighted else 'sum'} {dim} {count}"]
    for weight, elements in lookups:
        lines.append("lookup %04x %s" % (weight, " ".join(f"{element:04x}" for element in elements)))
    lines.append("expect " + " ".join(f"{from_f32(value):08x}" for value in acc))
    return lines


def write_bags(out_dir, name, weighted, rng, count):
    lines = []
    for _ in range(count):
        lines += pool_bag(rng, weighted)
    write_lines(out_dir, name, lines)
    return count


def write_group(out_dir, name, vectors):
    write_lines(out_dir, name, [f"{op} {a:08x} {b:08x} {expect(op, a, b):08x}" for op, a, b in vectors])


def main():
    args, rng = start(40000, [("--bags", 400, "bags per pooling mode")])
    groups = {
        "add_directed": add_directed("add"),
        "sub_directed": add_directed("sub"),
        "add_random": add_random("add", rng, args.count),
        "sub_random": add_random("sub", rng, args.count),
        "mul_directed": mul_directed(),
        "mul_random": mul_random(rng, args.count),
        "mul_sticky": mul_lost_sticky(rng),
        "bf16_directed": round_directed(),
        "bf16_random": round_random(rng, args.count),
    }
    # Add and subtract alternate at random, which exercises in_sub per operation
    mixed = [(rng.choice(("add", "sub")), a, b) for _, a, b in add_random("add", rng, args.count // 4)]
    groups["addsub_mixed"] = mixed
    for name, vectors in groups.items():
        write_group(args.out, name, vectors)
    bags = {
        "pool_sum": write_bags(args.out, "pool_sum", False, rng, args.bags),
        "pool_weighted": write_bags(args.out, "pool_weighted", True, rng, args.bags),
    }
    counts = {name: len(vectors) for name, vectors in groups.items()}
    counts.update(bags)
    write_groups(args.out, counts)


if __name__ == "__main__":
    main()
