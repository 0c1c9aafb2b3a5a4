#!/usr/bin/env python3
import math
import sys


def sat(value, bits):
    low, high = -(1 << (bits - 1)), (1 << (bits - 1)) - 1
    return max(low, min(high, value))


def rd(m):
    return ((1 << 17) + m) // (2 * m)


def seed_table(i):
    return math.isqrt((1 << 37) // (2 * i + 1))


class Lfsr:
    def __init__(self, seed):
        self.state = seed if seed else 1

    def step(self):
        for _ in range(16):
            s = self.state
            bit = ((s >> 31) ^ (s >> 21) ^ (s >> 1) ^ s) & 1
            self.state = ((s << 1) | bit) & 0xFFFFFFFF
        return self.state & 0xFFFF


def rsqrt(v):
    z = 32 - v.bit_length()
    k = z - (z % 2)
    vn = (v << k) & 0xFFFFFFFF
    p = 15 - k // 2
    mq = vn >> 16
    y0 = seed_table(mq >> 10)
    a16 = (y0 * y0) >> 16
    b = mq * a16
    c = 3 * (1 << 30) - b
    assert 0 < c < (1 << 32), "Newton step operand out of range"
    y1 = (y0 * (c >> 16)) >> 15
    return y1, p


def expand(pool, g, n, w):
    if pool == 1:
        return (g * rd(n) + (1 << 15)) >> 16
    if pool == 2:
        return sat((g * w + (1 << 13)) >> 14, 32)
    return g


def optimize(optimizer, dim, lr, eps, optcfg, gradient, row, state, lfsr):
    rate = lr & 0xFFFF
    shift = optcfg & 0x3F
    square_shift = (optcfg >> 8) & 0x1F
    multiplier, total = rate, shift
    new_state = state
    if optimizer == 1:
        sumsq = sum(sat(g >> square_shift, 16) ** 2 for g in gradient)
        mean = (sumsq * rd(dim) + (1 << 15)) >> 16
        new_state = min(state + mean, 0xFFFFFFFF)
        v = max(min(new_state + eps, 0xFFFFFFFF), 1)
        y1, p = rsqrt(v)
        multiplier = (rate * y1) >> 16
        total = shift + p
    out = []
    for g, w in zip(gradient, row):
        d = g * multiplier
        q = d >> total
        f16 = ((d % (1 << total)) << 16) >> total
        r16 = lfsr.step()
        out.append(sat(w - (q + (1 if f16 > r16 else 0)), 16))
    return out, new_state


def self_test():
    lfsr = Lfsr(0)
    assert (lfsr.step(), lfsr.step()) == (0xB6DB, 0x68A3)
    assert (seed_table(16), seed_table(32), seed_table(63)) == (64535, 45983, 32896)
    published = [65536, 32768, 21845, 16384, 13107, 10923, 9362, 8192, 7282, 6554, 5958, 5461, 5041, 4681, 4369,
                 4096, 3855, 3641, 3449, 3277, 3121, 2979, 2849, 2731, 2621, 2521, 2427, 2341, 2260, 2185, 2114, 2048]
    assert [rd(n) for n in range(1, 33)] == published
    worst = 0.0
    for mq in range(1 << 14, 1 << 16):
        v = mq << 16
        y1, p = rsqrt(v)
        worst = max(worst, abs(y1 / 65536.0 / (1 << p) * math.sqrt(v) - 1.0))
    assert worst < 2.0 ** -11, f"inverse square root error {worst}"


def main():
    path = sys.argv[1]
    jobs = rows = bad = 0
    try:
        self_test()
        print("PASS opt_tables: LFSR steps, seed table, reciprocal table and rsqrt error bound")
    except AssertionError as error:
        print(f"FAIL opt_tables: {error}")
        bad += 1
    with open(path) as handle:
        lines = handle.read().splitlines()
    job = None
    other = {"rd": 0, "seed": 0, "rsqrt": 0, "expand": 0}
    for line in lines:
        words = line.split()
        if words[0] in other:
            other[words[0]] += 1
            values = list(map(int, words[1:]))
            if words[0] == "rd":
                good = rd(values[0]) == values[1]
            elif words[0] == "seed":
                good = seed_table(values[0]) == values[1]
            elif words[0] == "rsqrt":
                good = rsqrt(values[0]) == (values[1], values[2])
            else:
                good = expand(*values[:4]) == values[4]
            if not good:
                bad += 1
                if bad < 6:
                    print(f"FAIL opt_{words[0]}: model line '{line}' differs from the recomputation")
            continue
        if words[0] == "job":
            optimizer, dim, lr, eps, optcfg, seed, _ = map(int, words[1:])
            job = (optimizer, dim, lr, eps, optcfg)
            lfsr = Lfsr(seed)
            jobs += 1
            continue
        fields = line[4:].split("|")
        head = list(map(int, fields[0].split()))
        state, gradient = head[0], head[1:]
        row = list(map(int, fields[1].split()))
        after = list(map(int, fields[2].split()))
        new_state = int(fields[3])
        optimizer, dim, lr, eps, optcfg = job
        expect, expect_state = optimize(optimizer, dim, lr, eps, optcfg, gradient, row, state, lfsr)
        rows += 1
        if expect != after or expect_state != new_state:
            bad += 1
            if bad < 6:
                diff = [e for e in range(dim) if expect[e] != after[e]]
                print(f"FAIL opt_row_{rows}: job {jobs} optimizer {optimizer} dim {dim} lr {lr} eps {eps} "
                      f"optcfg {optcfg:#x}: state {new_state} expected {expect_state}, elements {diff[:8]} differ")
    if rows == 0 or not all(other.values()):
        print("FAIL opt_rows: a group of cases is missing from the model's output")
        return 1
    if bad == 0:
        print(f"PASS opt_rows: {rows} rows in {jobs} jobs agree with the Python recomputation")
        print(f"PASS opt_parts: {other['rd']} RD entries, {other['seed']} seeds, {other['rsqrt']} inverse square "
              f"roots and {other['expand']} gradient expansions agree")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
