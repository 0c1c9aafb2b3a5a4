#!/usr/bin/env python3
import struct
import sys
from pathlib import Path

import softfloatpy as sf

CANONICAL_NAN = 0x7FC00000
POOL_SUM, POOL_MEAN, POOL_WEIGHTED = 0, 1, 2


# BINARY32 ON SOFTFLOAT
# Every NaN that an operation produces is the canonical quiet NaN, so a NaN
# result is replaced before it is used again.
def is_nan(bits):
    return (bits >> 23) & 0xFF == 0xFF and bits & 0x7FFFFF != 0


def to_f32(bits):
    return sf.Float32.from_bytes(struct.pack(">I", bits))


def from_f32(value):
    bits = struct.unpack(">I", value.to_bytes())[0]
    return CANONICAL_NAN if is_nan(bits) else bits


def add(a, b):
    return from_f32(sf.f32_add(to_f32(a), to_f32(b)))


def sub(a, b):
    return from_f32(sf.f32_sub(to_f32(a), to_f32(b)))


def mul(a, b):
    return from_f32(sf.f32_mul(to_f32(a), to_f32(b)))


def bf16(x):
    bits = struct.unpack(">H", sf.f32_to_bf16(to_f32(x)).to_bytes())[0]
    if (bits >> 7) & 0xFF == 0xFF and bits & 0x7F:
        return 0x7FC0
    return bits


def reciprocal(m):
    one = to_f32(0x3F800000)
    return from_f32(sf.f32_div(one, sf.i32_to_f32(sf.Int32.from_int(m))))


def weight(w):
    # w * 2^-14, exact
    return mul(from_f32(sf.i32_to_f32(sf.Int32.from_int(w))), 0x38800000)


# INVERSE SQUARE ROOT
def isqrt(n):
    root = 0
    bit = 1 << 62
    while bit > n:
        bit >>= 2
    while bit:
        if n >= root + bit:
            n -= root + bit
            root = (root >> 1) + bit
        else:
            root >>= 1
        bit >>= 2
    return root


SEED = {i: isqrt((1 << 37) // (2 * i + 1)) for i in range(16, 64)}
assert SEED[16] == 64535 and SEED[32] == 45983 and SEED[63] == 32896


def rsqrt(v):
    if is_nan(v) or (v >> 31 and v & 0x7FFFFFFF):
        return CANONICAL_NAN
    if v & 0x7FFFFFFF == 0:
        return 0x7F800000
    if v == 0x7F800000:
        return 0
    exponent = (v >> 23) & 0xFF
    fraction = v & 0x7FFFFF
    if exponent == 0:
        # subnormal: m * 2^E with m in [1, 2)
        shift = 23 - (fraction.bit_length() - 1)
        significand = fraction << shift
        e = -126 - shift
    else:
        significand = fraction | 0x800000
        e = exponent - 127
    mq = significand >> 9
    if e % 2:
        mq = significand >> 8
        e -= 1
    y0 = SEED[mq >> 10]
    a16 = (y0 * y0) >> 16
    c16 = (3 * (1 << 30) - mq * a16) >> 16
    y1 = (y0 * c16) >> 15
    # y1 * 2^(-16 - E/2), exact in binary32
    return struct.unpack(">I", struct.pack(">f", y1 * 2.0 ** (-16 - e // 2)))[0]


# ONE WRITE-BACK
def contribution(pool, lookups, w, g):
    if pool == POOL_MEAN:
        return mul(g, reciprocal(lookups))
    if pool == POOL_WEIGHTED:
        return mul(g, weight(w))
    return g


def slot_of(shares, dim):
    slot = None
    for pool, lookups, w, gradient in shares:
        c = [contribution(pool, lookups, w, gradient[e]) for e in range(dim)]
        slot = c if slot is None else [add(slot[e], c[e]) for e in range(dim)]
    return slot


def optimize(record, row, state, slot):
    dim, lr, eps = record["dim"], record["lr"], record["eps"]
    if record["optimizer"] == 0:
        return [bf16(sub(row[e] << 16, mul(lr, slot[e]))) for e in range(dim)], 0
    partial = [0] * 12
    for e in range(dim):
        partial[e % 12] = add(partial[e % 12], mul(slot[e], slot[e]))
    groups = [add(add(partial[4 * j], partial[4 * j + 1]), add(partial[4 * j + 2], partial[4 * j + 3]))
              for j in range(3)]
    sumsq = add(add(groups[0], groups[1]), groups[2])
    mean = mul(sumsq, reciprocal(dim))
    new_state = add(state, mean)
    rate = mul(lr, rsqrt(add(new_state, eps)))
    return [bf16(sub(row[e] << 16, mul(slot[e], rate))) for e in range(dim)], new_state


# DUMPS
def read_records(path):
    lines = path.read_text().split("\n")
    record = None
    for number, line in enumerate(lines, 1):
        fields = line.split()
        if not fields:
            continue
        kind = fields[0]
        try:
            if kind == "writeback":
                job, row, flush, ok, optimizer, dim = (int(f) for f in fields[1:7])
                record = {"job": job, "row": row, "ok": ok == 1, "optimizer": optimizer, "dim": dim,
                          "lr": int(fields[7], 16), "eps": int(fields[8], 16), "shares": [], "line": number}
            elif kind == "before" and len(fields) == record["dim"] + 1:
                record["before"] = [int(f, 16) for f in fields[1:]]
            elif kind == "state" and len(fields) == 2:
                record["state"] = int(fields[1], 16)
            elif kind == "c" and len(fields) == record["dim"] + 4:
                w = int(fields[3], 16)
                record["shares"].append((int(fields[1]), int(fields[2]), w - 0x10000 if w & 0x8000 else w,
                                         [int(f, 16) for f in fields[4:]]))
            elif kind == "got" and fields[1:] == ["-"]:
                record["got"] = None
                yield record
            elif kind == "got" and len(fields) == record["dim"] + 2:
                record["got"] = ([int(f, 16) for f in fields[1:-1]], int(fields[-1], 16))
                yield record
            else:
                raise ValueError
        except (ValueError, TypeError, KeyError):
            raise ValueError(f"{path.name}: unparsed line {number}") from None


def check_file(path, report):
    records = list(read_records(path))
    # Rows written twice in one job: the design's bytes show the last write
    last = {}
    for index, record in enumerate(records):
        last[(record["job"], record["row"])] = index
    computed = {}
    wrong = 0
    for index, record in enumerate(records):
        key = (record["job"], record["row"])
        row, state = record["before"], record["state"]
        if computed.get(key) is not None:
            if computed[key] != (row, state if record["optimizer"] else 0):
                wrong += 1
                report(f"{path.stem} line {record['line']}: row {record['row']} read back other than written")
        if not record["shares"]:
            wrong += 1
            report(f"{path.stem} line {record['line']}: row {record['row']} written back without a contribution")
            continue
        slot = slot_of(record["shares"], record["dim"])
        after, new_state = optimize(record, row, state, slot)
        computed[key] = (after, new_state if record["optimizer"] else 0) if record["ok"] else None
        if last[key] != index or record["got"] is None or not record["ok"]:
            continue
        got_row, got_state = record["got"]
        differ = [e for e in range(record["dim"]) if got_row[e] != after[e]]
        if differ:
            e = differ[0]
            wrong += 1
            report(f"{path.stem} line {record['line']}: row {record['row']} element {e}: 0x{got_row[e]:04x}, "
                   f"softfloat 0x{after[e]:04x}")
        elif record["optimizer"] and got_state != new_state:
            wrong += 1
            report(f"{path.stem} line {record['line']}: row {record['row']} state 0x{got_state:08x}, "
                   f"softfloat 0x{new_state:08x}")
    return len(records), wrong


def main():
    folder = Path(sys.argv[1])
    files = sorted(folder.glob("*.txt"))
    if not files:
        print(f"SoftFloat training check: no dumps in {folder}")
        return 1
    messages = []
    records = 0
    wrong = 0
    for path in files:
        count, bad = check_file(path, messages.append)
        records += count
        wrong += bad
    for message in messages[:10]:
        print(message)
    if records == 0:
        print("SoftFloat training check: no write-backs in the dumps")
        return 1
    print(f"SoftFloat training check: {records} row write-backs from {len(files)} tests, {wrong} differ")
    return 1 if wrong else 0


if __name__ == "__main__":
    sys.exit(main())
