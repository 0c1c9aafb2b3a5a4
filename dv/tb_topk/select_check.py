#!/usr/bin/env python3
import sys

try:
    import numpy as np
except ImportError:
    print("FAIL numpy_selection: numpy is not installed")
    print("0 passed, 1 failed")
    sys.exit(1)


def reference(keys, k):
    keys = np.asarray(keys, dtype=np.int64)
    order = np.argsort(-keys, kind="stable")
    order = order[keys[order] != 0][:k]
    return sorted(int(i) for i in order)


def main(path):
    cases = 0
    wrong = []
    with open(path) as handle:
        for line_number, line in enumerate(handle, 1):
            head, _, tail = line.partition("|")
            fields = [int(x) for x in head.split()]
            k, n, keys = fields[0], fields[1], fields[2:]
            if len(keys) != n:
                wrong.append(f"line {line_number}: {len(keys)} keys, header says {n}")
                continue
            selected = [int(x) for x in tail.split()]
            if selected != reference(keys, k):
                wrong.append(f"line {line_number}: N {n} k {k}")
            cases += 1
    if cases == 0:
        wrong.append("no cases in the dump")
    if wrong:
        print(f"FAIL numpy_selection: {len(wrong)} of {cases} cases differ, first {wrong[0]}")
        print("0 passed, 1 failed")
        return 1
    print(f"PASS numpy_selection: {cases} cases")
    print("1 passed, 0 failed")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
