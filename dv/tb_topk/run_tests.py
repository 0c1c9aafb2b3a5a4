#!/usr/bin/env python3
import argparse
import os
import subprocess
import sys
import time

TIMEOUT_S = 300


def load_known(path):
    known = {}
    if path and os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith("#"):
                    name, _, reason = line.partition(" ")
                    known[name] = reason.strip()
    return known


def run(command, log):
    start = time.time()
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=TIMEOUT_S, check=False)
        rc, out, err = result.returncode, result.stdout, result.stderr
    except subprocess.TimeoutExpired as expired:
        rc = None
        out = expired.stdout.decode() if isinstance(expired.stdout, bytes) else (expired.stdout or "")
        err = f"wall-clock time-out after {TIMEOUT_S} s"
    os.makedirs(os.path.dirname(log), exist_ok=True)
    with open(log, "w") as handle:
        handle.write(out)
        handle.write(err)
    return rc, out, err, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--known", required=True)
    parser.add_argument("--logs", required=True)
    parser.add_argument("--seeds", type=int, default=1)
    parser.add_argument("--tests", default="")
    parser.add_argument("--check", action="append", default=[],
                        help="a command whose own PASS and FAIL lines are counted")
    parser.add_argument("binaries", nargs="*")
    args = parser.parse_args()

    known = load_known(args.known)
    wanted = [name for name in args.tests.split(",") if name]
    passed = failed = 0
    unexpected = []

    def record(name, ok, detail):
        nonlocal passed, failed
        if ok:
            passed += 1
            print(f"PASS {name} {detail}".rstrip())
            return
        failed += 1
        base = name.rsplit(".s", 1)[0]
        if name in known or base in known:
            print(f"FAIL {name} {detail} [known issue: {known.get(name, known.get(base))}]")
        else:
            print(f"FAIL {name} {detail}")
            unexpected.append(name)

    # Model checks report their own cases
    for command in args.check:
        label = os.path.basename(command.split()[0])
        rc, out, err, _ = run(command.split(), os.path.join(args.logs, label + ".log"))
        lines = [line for line in out.splitlines() if line.startswith(("PASS ", "FAIL "))]
        if not lines:
            record(label, False, f"printed no result (exit {rc}) {err.strip()[:200]}")
        for line in lines:
            verdict, _, rest = line.partition(" ")
            name, _, detail = rest.partition(":")
            record(name.strip(), verdict == "PASS", detail.strip())
        if rc != 0 and all(line.startswith("PASS") for line in lines) and lines:
            record(label, False, f"exit status {rc}")

    for binary in args.binaries:
        listed = subprocess.run([binary, "+list"], capture_output=True, text=True, check=False)
        names = listed.stdout.split()
        if listed.returncode != 0 or not names:
            record(os.path.basename(binary), False, "cannot list its tests")
            continue
        for name in wanted:
            if name not in names:
                record(name, False, "no such test")
        for name in names:
            if wanted and name not in wanted:
                continue
            for seed in range(1, args.seeds + 1):
                label = name if args.seeds == 1 else f"{name}.s{seed}"
                rc, out, err, seconds = run([binary, f"+test={name}", f"+seed={seed}"],
                                            os.path.join(args.logs, label + ".log"))
                lines = [line for line in out.splitlines() if line.startswith(("PASS ", "FAIL "))]
                last = lines[-1] if lines else ""
                ok = rc == 0 and last.startswith("PASS")
                if rc is None:
                    detail = err
                elif rc < 0:
                    detail = f"killed by signal {-rc}"
                elif not last:
                    detail = f"exit status {rc}, no result line"
                else:
                    detail = last.partition(": ")[2]
                record(label, ok, f"({seconds:.1f} s) {detail}")
        sys.stdout.flush()

    print(f"{passed} passed, {failed} failed")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
