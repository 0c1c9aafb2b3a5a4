#!/usr/bin/env python3
import argparse
import os
import subprocess
import sys
import time

TIMEOUT_S = 120


def load_known(path):
    known = {}
    if not os.path.exists(path):
        return known
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    return known


def build_name(binary):
    return os.path.basename(os.path.dirname(os.path.abspath(binary)))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--known", required=True)
    parser.add_argument("--seeds", type=int, default=1)
    parser.add_argument("--tests", default="", help="comma-separated test names, default all")
    parser.add_argument("binaries", nargs="+")
    args = parser.parse_args()

    known = load_known(args.known)
    wanted = [name for name in args.tests.split(",") if name]
    passed = failed = 0
    unexpected = []

    for binary in args.binaries:
        listed = subprocess.run([binary, "+list"], capture_output=True, text=True, check=False)
        names = listed.stdout.split()
        if listed.returncode != 0 or not names:
            print(f"FAIL {build_name(binary)}: cannot list its tests")
            failed += 1
            unexpected.append(build_name(binary))
            continue
        missing = [name for name in wanted if name not in names]
        for name in missing:
            print(f"FAIL {build_name(binary)}.{name}: no such test")
            failed += 1
            unexpected.append(f"{build_name(binary)}.{name}")
        for name in names:
            if wanted and name not in wanted:
                continue
            for seed in range(1, args.seeds + 1):
                full = f"{build_name(binary)}.{name}"
                label = full if args.seeds == 1 else f"{full}.s{seed}"
                start = time.time()
                try:
                    run = subprocess.run([binary, f"+test={name}", f"+seed={seed}"], capture_output=True,
                                         text=True, timeout=TIMEOUT_S, check=False)
                    output = run.stdout.strip().splitlines()
                    detail = output[-1] if output else ""
                    ok = run.returncode == 0 and detail.startswith("PASS")
                    if run.returncode < 0:
                        detail = f"killed by signal {-run.returncode}"
                    stderr = run.stderr
                except subprocess.TimeoutExpired as expired:
                    ok = False
                    detail = f"wall-clock time-out after {TIMEOUT_S} s"
                    stderr = expired.stderr.decode() if isinstance(expired.stderr, bytes) else (expired.stderr or "")
                seconds = time.time() - start
                if ok:
                    passed += 1
                    print(f"PASS {label} ({seconds:.1f} s) {detail.partition(': ')[2]}")
                    continue
                failed += 1
                note = ""
                if full in known or label in known:
                    note = f" [known issue: {known.get(full, known.get(label))}]"
                else:
                    unexpected.append(label)
                log = os.path.join(os.path.dirname(os.path.dirname(os.path.abspath(binary))), "logs", label + ".log")
                os.makedirs(os.path.dirname(log), exist_ok=True)
                with open(log, "w") as handle:
                    handle.write(stderr)
                print(f"FAIL {label} ({seconds:.1f} s) {detail}{note}, log {os.path.relpath(log)}")
        sys.stdout.flush()

    print(f"{passed} passed, {failed} failed")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
