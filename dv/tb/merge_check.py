#!/usr/bin/env python3
import struct
import sys
import zlib
from pathlib import Path

import ml_dtypes
import numpy as np
import softfloatpy as sf

CANONICAL_NAN = 0x7FC00000


# BINARY32 ON SOFTFLOAT
def is_nan(bits):
    return (bits >> 23) & 0xFF == 0xFF and bits & 0x7FFFFF != 0


def to_f32(bits):
    return sf.Float32.from_bytes(struct.pack(">I", bits))


def add(a, b):
    bits = struct.unpack(">I", sf.f32_add(to_f32(a), to_f32(b)).to_bytes())[0]
    return CANONICAL_NAN if is_nan(bits) else bits


# bfloat16 rounding of a binary32 result, by ml-dtypes, with the canonical NaN
def bf16(bits):
    if is_nan(bits):
        return 0x7FC0
    value = np.array([bits], dtype=np.uint32).view(np.float32)
    return int(value.astype(ml_dtypes.bfloat16).view(np.uint16)[0])


# g of an INT8 entry: v times the FP16 scale, exact in binary32. The product
# is also formed in float64 to show that binary32 did not round it.
def int8_g(value, scale):
    s = np.array([scale], dtype=np.uint16).view(np.float16).astype(np.float32)
    v = np.array([value], dtype=np.uint8).view(np.int8).astype(np.float32)
    g = v * s
    exact = float(v[0]) * float(s[0])
    return int(g.view(np.uint32)[0]), float(g[0]) == exact


# PACKETS
def decode(data, job, seq, problems):
    table, first, count, round_number = job
    header = data[:20]
    fmt = header[3]
    length = int.from_bytes(header[16:18], "little")
    entries = int.from_bytes(header[14:16], "little")
    scale = int.from_bytes(header[18:20], "little")
    fields = {
        "MAGIC": (header[0], 0x4C),
        "VERSION": (header[1], 0x01),
        "TABLE": (header[2], table),
        "FORMAT": (fmt & 0xFE, 0x02),
        "ROUND": (int.from_bytes(header[4:8], "little"), round_number),
        "REGION": (int.from_bytes(header[8:12], "little"), first),
        "SEQ": (int.from_bytes(header[12:14], "little"), seq & 0xFFFF),
    }
    for name, (seen, want) in fields.items():
        if seen != want:
            problems.append(f"packet {seq}: {name} {seen:#x}, expected {want:#x}")
    raw = fmt & 1
    if raw and scale:
        problems.append(f"packet {seq}: SCALE {scale:#06x} on raw values")
    if not raw and (scale >> 10) & 0x1F == 0x1F:
        problems.append(f"packet {seq}: SCALE {scale:#06x} is not finite")
    crc = int.from_bytes(data[20 + length : 24 + length], "little")
    if crc != zlib.crc32(data[: 20 + length]):
        problems.append(f"packet {seq}: CRC {crc:#010x}, zlib {zlib.crc32(data[:20 + length]):#010x}")

    payload = data[20 : 20 + length]
    at = 0
    index = 0
    decoded = []
    for j in range(entries):
        delta = 0
        for k in range(3):
            byte = payload[at]
            at += 1
            delta |= (byte & 0x7F) << (7 * k)
            if not byte & 0x80:
                break
        else:
            problems.append(f"packet {seq}: entry {j} has a delta of more than three bytes")
            return raw, scale, decoded
        index = delta if j == 0 else index + delta
        width = 2 if raw else 1
        decoded.append((index, int.from_bytes(payload[at : at + width], "little")))
        at += width
    if at != length:
        problems.append(f"packet {seq}: entries end at byte {at} of {length}")
    return raw, scale, decoded


def check_job(job, lines, problems):
    table, first, count, round_number = job
    snap = [int(v, 16) for v in lines["snap"]]
    seen_table = [int(v, 16) for v in lines["table"]]
    seen_out = [int(v, 16) for v in lines["snapout"]]
    if not (len(snap) == len(seen_table) == len(seen_out) == count):
        problems.append(f"region of {count} elements dumped with {len(snap)}, {len(seen_table)}, {len(seen_out)}")
        return 0

    # Unnamed elements keep the snapshot's bits
    expected = list(snap)
    last = -1
    named = 0
    for seq, text in enumerate(lines["packets"]):
        raw, scale, decoded = decode(bytes.fromhex(text), job, seq, problems)
        for index, value in decoded:
            if index <= last or index >= count:
                problems.append(f"packet {seq}: region index {index} after {last}, N {count}")
                return named
            last = index
            if raw:
                g = value << 16
            else:
                g, exact = int8_g(value, scale)
                if not exact:
                    problems.append(f"element {index}: {value} x SCALE {scale:#06x} is not exact in binary32")
            expected[index] = bf16(add(snap[index] << 16, g))
            named += 1

    for name, seen in (("table", seen_table), ("SNAP_OUT", seen_out)):
        differ = [i for i in range(count) if seen[i] != expected[i]]
        if differ:
            i = differ[0]
            problems.append(
                f"{name}[{i}] {seen[i]:#06x}, expected {expected[i]:#06x} from snapshot {snap[i]:#06x} "
                f"({len(differ)} differ)"
            )
    return named


def read_jobs(path):
    job = None
    lines = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        word, _, rest = line.partition(" ")
        if word == "job":
            job = tuple(int(field) for field in rest.split())
            lines = {"packets": []}
        elif job is None:
            raise ValueError(f"{path.name}: line {number} outside a job")
        elif word in ("snap", "table", "snapout"):
            lines[word] = rest.split()
        elif word == "packet":
            lines["packets"].append(rest)
        elif word == "end":
            yield job, lines
            job = None
        else:
            raise ValueError(f"{path.name}: unparsed line {number}")
    if job is not None:
        raise ValueError(f"{path.name}: last job has no end")


def main():
    folder = Path(sys.argv[1])
    files = sorted(folder.glob("*.txt"))
    jobs = 0
    named = 0
    wrong = 0
    for path in files:
        for job, lines in read_jobs(path):
            jobs += 1
            problems = []
            named += check_job(job, lines, problems)
            if problems:
                wrong += 1
                if wrong <= 10:
                    print(f"{path.stem} job {jobs} (N {job[2]}): " + "; ".join(problems[:3]))
    if jobs == 0:
        print(f"SoftFloat merge check: no MERGE jobs in {folder}")
        return 1
    print(f"SoftFloat merge check: {jobs} jobs, {named} merged elements from {len(files)} dumps, {wrong} differ")
    return 1 if wrong else 0


if __name__ == "__main__":
    sys.exit(main())
