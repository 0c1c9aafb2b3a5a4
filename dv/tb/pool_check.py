#!/usr/bin/env python3
import sys
from pathlib import Path

import ml_dtypes
import numpy as np

CANONICAL_NAN = 0x7FC00000


def canonical(values):
    bits = values.view(np.uint32).copy()
    bits[np.isnan(values)] = CANONICAL_NAN
    return bits.view(np.float32)


def pool(kind, rows, weights, dim):
    acc = np.zeros(dim, dtype=np.float32)
    with np.errstate(all="ignore"):
        for row, weight in zip(rows, weights):
            x = row.astype(np.float32)
            if kind == 2:
                wf = np.float32(np.int16(weight)) * np.float32(2.0**-14)
                x = canonical(x * wf)
            acc = canonical(acc + x)
        if kind == 1 and rows:
            acc = canonical(acc * np.float32(1.0 / len(rows)))
    return acc.view(np.uint32)


def read_packets(path):
    lines = path.read_text().split("\n")
    at = 0
    while at < len(lines):
        if not lines[at].startswith("packet "):
            if lines[at].strip():
                raise ValueError(f"{path.name}: unparsed line {at + 1}")
            at += 1
            continue
        kind, dim, count = (int(field) for field in lines[at].split()[1:])
        weights = [int(field, 16) for field in lines[at + 1].split()[1:]]
        rows = []
        for i in range(count):
            fields = lines[at + 2 + i].split()
            if fields[0] != "r" or len(fields) != dim + 1:
                raise ValueError(f"{path.name}: bad row line {at + 3 + i}")
            halves = np.array([int(field, 16) for field in fields[1:]], dtype=np.uint16)
            rows.append(halves.view(ml_dtypes.bfloat16))
        got = lines[at + 2 + count].split()
        if got[0] != "got" or len(got) != dim + 1 or len(weights) != count:
            raise ValueError(f"{path.name}: bad packet at line {at + 1}")
        received = np.array([int(field, 16) for field in got[1:]], dtype=np.uint32)
        yield kind, dim, rows, [w - 0x10000 if w & 0x8000 else w for w in weights], received
        at += 3 + count


def main():
    folder = Path(sys.argv[1])
    files = sorted(folder.glob("*.txt"))
    if not files:
        print(f"NumPy pooled-vector check: no dumps in {folder}")
        return 1
    packets = 0
    wrong = 0
    for path in files:
        for kind, dim, rows, weights, received in read_packets(path):
            packets += 1
            expected = pool(kind, rows, weights, dim)
            differ = np.nonzero(expected != received)[0]
            if differ.size:
                wrong += 1
                if wrong <= 10:
                    e = int(differ[0])
                    print(f"{path.stem}: packet {packets} element {e}: 0x{received[e]:08x}, "
                          f"NumPy 0x{expected[e]:08x}")
    if packets == 0:
        print("NumPy pooled-vector check: no packets in the dumps")
        return 1
    print(f"NumPy pooled-vector check: {packets} packets from {len(files)} tests, {wrong} differ")
    return 1 if wrong else 0


if __name__ == "__main__":
    sys.exit(main())
