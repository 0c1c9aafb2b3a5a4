import argparse
import os
import random
import struct

import softfloatpy as sf

QNAN32 = 0x7FC00000
QNAN16 = 0x7FC0
MASK32 = 0xFFFFFFFF


# BINARY32 OPERATIONS
# Every NaN that an operation produces must be the canonical quiet NaN, so a
# NaN from SoftFloat is replaced by 0x7FC00000 before it is written. Nothing
# else is changed, and the testbenches compare all 32 bits.
def to_f32(bits):
    return sf.Float32.from_bytes(struct.pack(">I", bits & MASK32))


def is_nan(bits):
    return (bits >> 23) & 0xFF == 0xFF and bits & 0x7FFFFF != 0


def from_f32(value):
    bits = struct.unpack(">I", value.to_bytes())[0]
    if is_nan(bits):
        return QNAN32
    return bits


def add(a, b):
    return from_f32(sf.f32_add(to_f32(a), to_f32(b)))


def sub(a, b):
    return from_f32(sf.f32_sub(to_f32(a), to_f32(b)))


def mul(a, b):
    return from_f32(sf.f32_mul(to_f32(a), to_f32(b)))


# OPERANDS
def pack(sign, exp, frac):
    return ((sign & 1) << 31) | ((exp & 0xFF) << 23) | (frac & 0x7FFFFF)


def rand_finite(rng, exp_lo=0, exp_hi=254):
    return pack(rng.getrandbits(1), rng.randint(exp_lo, exp_hi), rng.getrandbits(23))


# VECTOR FILES
# One NAME.vec a group and groups.txt with each group's name and line count,
# as the testbench's group runner reads them.
def write_lines(out_dir, name, lines):
    with open(os.path.join(out_dir, name + ".vec"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return len(lines)


def write_groups(out_dir, counts):
    with open(os.path.join(out_dir, "groups.txt"), "w") as handle:
        for name, count in counts.items():
            handle.write(f"{name} {count}\n")


# Parses --out, --seed and --count, sets round to nearest even and makes the
# output folder. Returns the arguments and the generator's random stream.
def start(count, extra=()):
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=count, help="random vectors per unit")
    for flag, default, text in extra:
        parser.add_argument(flag, type=int, default=default, help=text)
    args = parser.parse_args()
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    os.makedirs(args.out, exist_ok=True)
    return args, random.Random(args.seed)
