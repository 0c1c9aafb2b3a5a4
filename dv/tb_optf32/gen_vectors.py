#!/usr/bin/env python3
"""Vectors of the LB optimizer arithmetic, expected values from SoftFloat."""

import math
import os
import sys

import numpy as np
import softfloatpy as sf

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "common"))
from binary32_ref import (MASK32, QNAN16, QNAN32, add, from_f32, is_nan, mul, pack, rand_finite,  # noqa: E402
                          start, sub, to_f32, write_groups, write_lines)

POS_INF = 0x7F800000
ONE = 0x3F800000
MIN_DIM = 8
MAX_DIM = 128
PARTIALS = 12
ENTRIES = 16


# BINARY32 OPERATIONS
def bf16(x):
    if is_nan(x):
        return QNAN16
    return ((x + 0x7FFF + ((x >> 16) & 1)) >> 16) & 0xFFFF


def reciprocal(m):
    return int(np.float32(1.0 / m).view(np.uint32))


# INVERSE SQUARE ROOT
def seed(i):
    return math.isqrt(2**37 // (2 * i + 1))


def newton(mq):
    y0 = seed(mq >> 10)
    a16 = (y0 * y0) >> 16
    b = mq * a16
    c = 3 * 2**30 - b
    assert 0 < c < 2**32
    return (y0 * (c >> 16)) >> 15


def rsqrt(v):
    sign = v >> 31
    exp = (v >> 23) & 0xFF
    frac = v & 0x7FFFFF
    if is_nan(v) or (sign and (v & 0x7FFFFFFF)):
        return QNAN32
    if v & 0x7FFFFFFF == 0:
        return POS_INF
    if exp == 0xFF:
        return 0
    # v = sig / 2^23 * 2^E with sig in [2^23, 2^24)
    if exp:
        sig = (1 << 23) | frac
        e = exp - 127
    else:
        top = frac.bit_length() - 1
        sig = frac << (23 - top)
        e = top - 149
    if e % 2:
        e -= 1
        mq = sig >> 8
    else:
        mq = sig >> 9
    y1 = newton(mq)
    # y1 times 2^(-16 - E/2), both exact in binary32
    scale = -16 - e // 2
    assert -126 <= scale <= 127
    power = from_f32(sf.f32_mul(sf.ui32_to_f32(sf.UInt32.from_int(y1)), to_f32((scale + 127) << 23)))
    assert power == from_f32(sf.ui32_to_f32(sf.UInt32.from_int(y1))) + (scale << 23)
    return power


# OPTIMIZER STEPS
def sum_of_squares(grads):
    partial = [0] * PARTIALS
    for index, grad in enumerate(grads):
        partial[index % PARTIALS] = add(partial[index % PARTIALS], mul(grad, grad))
    p = partial
    first = add(add(p[0], p[1]), add(p[2], p[3]))
    second = add(add(p[4], p[5]), add(p[6], p[7]))
    third = add(add(p[8], p[9]), add(p[10], p[11]))
    return add(add(first, second), third)


def row_parameters(adagrad, dim, eps, lr, sumsq, state):
    mean = mul(sumsq, reciprocal(dim))
    state_new = add(state, mean)
    v = add(state_new, eps)
    rate = mul(lr, rsqrt(v))
    return (rate if adagrad else lr), state_new


def lane_step(grad, weight, mult):
    step = mul(grad, mult)
    # The multiply is commutative bit for bit, NaNs included, because every
    # NaN it produces is canonical.
    assert step == mul(mult, grad)
    return bf16(sub(weight << 16, step))


# OPERAND SOURCES
CLASS_VALUES = [
    0x00000000, 0x80000000, 0x00000001, 0x80000001, 0x00012345, 0x007FFFFF, 0x807FFFFF,
    0x00800000, 0x80800000, 0x3F800000, 0xBF800000, 0x3F800001, 0x3FFFFFFF, 0x40000000,
    0x3C23D70A, 0xB8D1B717, 0x5F800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x7F800000, 0xFF800000,
    0x7FC00000, 0xFFC00001, 0x7F800001,
]
BF16_VALUES = [
    0x0000, 0x8000, 0x0001, 0x807F, 0x0080, 0x3F80, 0xBF80, 0x3F81, 0x4000, 0x7F7F,
    0xFF7F, 0x7F80, 0xFF80, 0x7FC0, 0x7F81, 0xFFC1,
]


def rand_gradient(rng, special_rate):
    draw = rng.random()
    if draw < special_rate:
        return rng.choice(CLASS_VALUES)
    if draw < 2 * special_rate:
        return rng.getrandbits(32)
    return rand_finite(rng, 100, 135)


def lane_directed(rng):
    vectors = []
    for grad in CLASS_VALUES:
        for mult in CLASS_VALUES[::2] + [0x3C23D70A, 0x00000001]:
            for weight in BF16_VALUES:
                vectors.append((grad, weight, mult))
    # Ties of the bfloat16 rounding, on even and odd upper halves, reached
    # from w = 0, from a scaled step and from an exact difference with w = 2
    for _ in range(400):
        upper = rng.choice((rng.randint(0x3F80, 0x3FFF), rng.randint(0x0001, 0x007F), rng.getrandbits(16)))
        lower = rng.choice((0x8000, 0x8000, 0x7FFF, 0x8001))
        target = ((upper << 16) | lower) & MASK32
        if is_nan(target) or (target >> 23) & 0xFF == 0xFF:
            continue
        vectors.append((target ^ 0x80000000, 0x0000, ONE))
        if 2 <= (target >> 23) & 0xFF < 0xFF:
            vectors.append(((target ^ 0x80000000) - (1 << 23), 0x8000, 0x40000000))
        if 0x3F800000 <= target < 0x40000000:
            vectors.append((sub(0x40000000, target), 0x4000, ONE))
    # Overflow to infinity and subnormal results
    vectors += [
        (0xFF7FFFFF, 0x7F7F, ONE), (0x7F7FFFFF, 0xFF7F, ONE), (0x7F000000, 0x7F7F, 0xC0000000),
        (0x00000001, 0x0001, ONE), (0x00400000, 0x0000, 0x3F000000), (0x80000001, 0x8000, 0x3F000000),
    ]
    return vectors


def lane_random(rng, count):
    vectors = []
    for index in range(count):
        kind = index % 4
        if kind == 0:
            vectors.append((rng.getrandbits(32), rng.getrandbits(16), rng.getrandbits(32)))
        elif kind == 1:
            # Training magnitudes: small steps against weights near one
            vectors.append((rand_finite(rng, 110, 130), (rng.getrandbits(1) << 15) | (rng.randint(120, 128) << 7)
                            | rng.getrandbits(7), rand_finite(rng, 110, 125) & 0x7FFFFFFF))
        elif kind == 2:
            # Steps of the weight's own size, so the difference cancels
            weight = rng.getrandbits(16) & 0x7FFF
            exp = (weight >> 7) & 0xFF
            if exp in (0, 0xFF):
                exp = 127
            vectors.append((pack(0, exp, rng.getrandbits(23)), weight, ONE))
        else:
            vectors.append((rand_finite(rng, 0, 40), rng.getrandbits(16) & 0x80FF, rand_finite(rng, 60, 140)))
    return vectors


def rsqrt_directed(rng):
    values = [
        0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00000, 0x7F800001, 0x7FFFFFFF,
        0xBF800000, 0x80000001, 0xFF7FFFFF, 0x00000001, 0x00000002, 0x00000003, 0x00400000, 0x007FFFFF,
        0x00800000, 0x01000000, 0x3F800000, 0x40000000, 0x40800000, 0x3F7FFFFF, 0x3FFFFFFF, 0x7F000000,
        0x7F7FFFFF, 0x7E800000, 0x33D6BF95,
    ]
    # Both edges of every seed interval, for even and odd exponents
    for index in range(16, 64):
        for mq in (index << 10, (index << 10) | 0x3FF):
            for low in (0, 0xFF, rng.getrandbits(8)):
                if mq < 1 << 15:
                    sig = (mq << 9) | ((low << 1) & 0x1FF)
                    exps = (127, 1, 253, 101)
                else:
                    sig = (mq << 8) | low
                    exps = (128, 2, 254, 100)
                for exp in exps:
                    values.append(pack(0, exp, sig))
    # Subnormals with odd and even exponents
    for top in range(23):
        values.append(1 << top)
        values.append((1 << top) | rng.getrandbits(top) if top else 1)
    return values


def rsqrt_sweep(rng):
    # Every mq, each with a random exponent of the right parity
    values = []
    for mq in range(1 << 14, 1 << 16):
        if mq < 1 << 15:
            sig = (mq << 9) | rng.getrandbits(9)
            exp = 2 * rng.randint(1, 126) - 1
        else:
            sig = (mq << 8) | rng.getrandbits(8)
            exp = 2 * rng.randint(1, 127)
        values.append(pack(0, exp, sig))
    return values


def rsqrt_random(rng, count):
    values = []
    for index in range(count):
        if index % 3 == 0:
            values.append(rng.getrandbits(32))
        elif index % 3 == 1:
            values.append(rand_finite(rng, 0, 254) & 0x7FFFFFFF)
        else:
            values.append(rng.getrandbits(23))
    return values


def param_batches(rng, count):
    epsilons = [0x322BCC77, 0x00000000, 0x80000000, 0x00000001, 0x3F800000, 0x7F800000, 0x7FC00000, 0xBF800000]
    rates = [0x3C23D70A, 0x3F800000, 0x00000000, 0x7F800000, 0x7FC00000, 0xBC23D70A, 0x00000001]
    dims = list(range(MIN_DIM, MAX_DIM + 1))
    rng.shuffle(dims)
    batches = []
    for index in range(count):
        dim = dims[index % len(dims)]
        adagrad = 1 if index % 4 else 0
        eps = epsilons[index % len(epsilons)] if index % 3 == 0 else rand_finite(rng, 90, 120) & 0x7FFFFFFF
        lr = rates[index % len(rates)] if index % 5 == 0 else rand_finite(rng, 110, 127) & 0x7FFFFFFF
        rows = []
        for _ in range(rng.randint(20, 80)):
            draw = rng.random()
            if draw < 0.1:
                sumsq = rng.choice((0x00000000, 0x00000001, 0x007FFFFF, 0x7F800000, QNAN32, 0x7F7FFFFF))
            elif draw < 0.2:
                sumsq = rand_finite(rng, 0, 254) & 0x7FFFFFFF
            else:
                sumsq = rand_finite(rng, 90, 150) & 0x7FFFFFFF
            draw = rng.random()
            if draw < 0.1:
                state = rng.choice(CLASS_VALUES)
            elif draw < 0.2:
                state = rng.getrandbits(32)
            else:
                state = rand_finite(rng, 90, 150) & 0x7FFFFFFF
            rows.append((sumsq, state) + row_parameters(adagrad, dim, eps, lr, sumsq, state))
        batches.append((adagrad, dim, eps, lr, rows))
    return batches


def sumsq_rows(rng, count):
    dims = list(range(MIN_DIM, MAX_DIM + 1))
    rng.shuffle(dims)
    rows = []
    for index in range(count):
        dim = dims[index] if index < len(dims) else rng.choice((8, 9, 12, 13, 24, 36, 64, 100, 127, 128))
        special_rate = (0.0, 0.0, 0.003, 0.02)[index % 4]
        grads = [rand_gradient(rng, special_rate) for _ in range(dim)]
        rows.append((dim, grads, sum_of_squares(grads)))
    return rows


def main():
    args, rng = start(20000)
    assert reciprocal(3) == 0x3EAAAAAB and reciprocal(7) == 0x3E124925 and reciprocal(100) == 0x3C23D70A
    assert seed(16) == 64535 and seed(32) == 45983 and seed(63) == 32896
    assert bf16(0x3F808000) == 0x3F80 and bf16(0x3F818000) == 0x3F82 and bf16(0x7F7F8000) == 0x7F80

    groups = {}
    for name, vectors in (("lane_directed", lane_directed(rng)), ("lane_random", lane_random(rng, args.count))):
        groups[name] = write_lines(args.out, name, [
            f"lane {g:08x} {w:04x} {m:08x} {lane_step(g, w, m):04x}" for g, w, m in vectors])
    for name, values in (("rsqrt_directed", rsqrt_directed(rng)), ("rsqrt_sweep", rsqrt_sweep(rng)),
                         ("rsqrt_random", rsqrt_random(rng, args.count))):
        groups[name] = write_lines(args.out, name, [f"rsqrt {v:08x} {rsqrt(v):08x}" for v in values])
    lines = []
    for adagrad, dim, eps, lr, rows in param_batches(rng, 240):
        lines.append(f"cfg {adagrad} {dim} {eps:08x} {lr:08x}")
        lines += [f"prow {s:08x} {t:08x} {m:08x} {n:08x}" for s, t, m, n in rows]
    groups["param_batches"] = write_lines(args.out, "param_batches", lines)
    for name, count in (("sumsq_back_to_back", 400), ("sumsq_gaps", 300)):
        groups[name] = write_lines(args.out, name, [
            f"row {dim} {expected:08x} " + " ".join(f"{g:08x}" for g in grads)
            for dim, grads, expected in sumsq_rows(rng, count)])
    write_groups(args.out, groups)


if __name__ == "__main__":
    main()
