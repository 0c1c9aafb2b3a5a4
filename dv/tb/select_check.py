#!/usr/bin/env python3
import sys
import zlib
from pathlib import Path

import ml_dtypes
import numpy as np

CANONICAL_NAN = np.uint32(0x7FC00000)


def canonical(values):
    bits = values.view(np.uint32).copy()
    bits[np.isnan(values)] = CANONICAL_NAN
    return bits


def widen(halves):
    return (halves.astype(np.uint32) << 16).view(np.float32)


def region_acc(cur, snap, res):
    with np.errstate(all="ignore"):
        delta = canonical(widen(cur) - widen(snap)).view(np.float32)
        return canonical(delta + res.view(np.float32))


def selected_set(keys, k):
    nonzero = int(np.count_nonzero(keys))
    order = np.argsort(-keys.astype(np.int64), kind="stable")
    return np.sort(order[: min(k, nonzero)])


def int8_exponent(kmax):
    magnitude = float(np.uint32(kmax).view(np.float32))
    for x in range(-24, 16):
        if magnitude <= 127.0 * 2.0**x:
            return x
    return 15


def fp16_scale(x):
    return (x + 15) << 10 if x >= -14 else 1 << (x + 24)


def leb128(payload, at):
    value = 0
    shift = 0
    while True:
        byte = payload[at]
        at += 1
        value |= (byte & 0x7F) << shift
        shift += 7
        if not byte & 0x80:
            return value, at


def decode(data, job, seq, problems):
    table, raw, first, _, _, _, round_number = job
    header = data[:20]
    length = int.from_bytes(header[16:18], "little")
    entries = int.from_bytes(header[14:16], "little")
    fields = {
        "MAGIC": (header[0], 0x4C),
        "VERSION": (header[1], 0x01),
        "TABLE": (header[2], table),
        "FORMAT": (header[3], 2 | raw),
        "ROUND": (int.from_bytes(header[4:8], "little"), round_number),
        "REGION": (int.from_bytes(header[8:12], "little"), first),
        "SEQ": (int.from_bytes(header[12:14], "little"), seq),
    }
    for name, (seen, want) in fields.items():
        if seen != want:
            problems.append(f"packet {seq}: {name} {seen:#x}, expected {want:#x}")
    if len(data) < 24 + length:
        problems.append(f"packet {seq}: {len(data)} bytes, LENGTH {length}")
        return [], 0
    crc = int.from_bytes(data[20 + length : 24 + length], "little")
    if crc != zlib.crc32(data[: 20 + length]):
        problems.append(f"packet {seq}: CRC {crc:#010x}, zlib {zlib.crc32(data[:20 + length]):#010x}")
    payload = data[20 : 20 + length]
    at = 0
    index = 0
    decoded = []
    for _ in range(entries):
        delta, at = leb128(payload, at)
        index += delta
        width = 2 if raw else 1
        decoded.append((index, int.from_bytes(payload[at : at + width], "little", signed=not raw)))
        at += width
    if at != length:
        problems.append(f"packet {seq}: entries end at byte {at} of {length}")
    return decoded, int.from_bytes(header[18:20], "little")


def check_job(job, lines, problems):
    table, raw, first, count, k, payload, round_number = job
    cur = np.array([int(v, 16) for v in lines["cur"]], dtype=np.uint16)
    snap = np.array([int(v, 16) for v in lines["snap"]], dtype=np.uint16)
    res = np.array([int(v, 16) for v in lines["res"]], dtype=np.uint32)
    out = np.array([int(v, 16) for v in lines["out"]], dtype=np.uint32)
    if not (len(cur) == len(snap) == len(res) == len(out) == count):
        problems.append(f"region of {count} elements dumped with {len(cur)}, {len(snap)}, {len(res)}, {len(out)}")
        return 0
    acc = region_acc(cur, snap, res)
    keys = acc & np.uint32(0x7FFFFFFF)
    keys[acc == CANONICAL_NAN] = 0
    expected_out = acc.copy()

    sent = []
    for seq, text in enumerate(lines["packets"]):
        decoded, scale = decode(bytes.fromhex(text), job, seq, problems)
        if not decoded:
            continue
        indices = np.array([index for index, _ in decoded], dtype=np.int64)
        if indices.max() >= count:
            problems.append(f"packet {seq}: region index {indices.max()} past N {count}")
            continue
        sent.extend(int(i) for i in indices)
        values = acc[indices].view(np.float32)
        with np.errstate(all="ignore"):
            if raw:
                want = values.astype(ml_dtypes.bfloat16).view(np.uint16)
                sent_as = widen(want)
                want_scale = 0
            else:
                x = int8_exponent(int(keys[indices].max()))
                want_scale = fp16_scale(x)
                scaled = values.astype(np.float64) * 2.0**-x
                want = np.clip(np.rint(scaled), -127, 127)
                sent_as = (want * 2.0**x).astype(np.float32)
                want = want.astype(np.int64)
            residual = canonical(values - sent_as)
        if scale != want_scale:
            problems.append(f"packet {seq}: SCALE {scale:#06x}, expected {want_scale:#06x}")
        for n, (index, value) in enumerate(decoded):
            if value != int(want[n]):
                problems.append(f"element {index}: value {value:#x}, expected {int(want[n]):#x}")
                break
        expected_out[indices] = residual

    want_set = selected_set(keys, k)
    if sent != [int(i) for i in want_set]:
        problems.append(f"{len(sent)} elements sent, stable argsort selects {len(want_set)}")
    differ = np.nonzero(out != expected_out)[0]
    if differ.size:
        i = int(differ[0])
        problems.append(f"residual-out[{i}] {out[i]:#010x}, NumPy {expected_out[i]:#010x} ({differ.size} differ)")
    return len(lines["packets"])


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
        elif word in ("cur", "snap", "res", "out"):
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
    packets = 0
    wrong = 0
    for path in files:
        for job, lines in read_jobs(path):
            jobs += 1
            problems = []
            packets += check_job(job, lines, problems)
            if problems:
                wrong += 1
                if wrong <= 10:
                    print(f"{path.stem} job {jobs} (N {job[3]} k {job[4]}): " + "; ".join(problems[:3]))
    if jobs == 0:
        print(f"NumPy selection check: no SELECT_PACK jobs in {folder}")
        return 1
    print(f"NumPy selection check: {jobs} jobs, {packets} packets from {len(files)} dumps, {wrong} differ")
    return 1 if wrong else 0


if __name__ == "__main__":
    sys.exit(main())
