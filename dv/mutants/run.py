#!/usr/bin/env python3
import argparse
import os
import shutil
import subprocess
import sys

COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test"]
BUILD_TIMEOUT_S = 900
TEST_TIMEOUT_S = 300


# BENCHES
# A catching test is written as BENCH:NAME. Each bench gives the make target
# that builds it and the command that runs one test in the copy.
def gather_build(name):
    return [f"build/gather_tb/{name.partition('.')[0]}/Vtb_gather"]


def gather_command(copy, name):
    config, _, test = name.partition(".")
    return [os.path.join(copy, "build", "gather_tb", config, "Vtb_gather"), f"+test={test}", "+seed=1"]


BENCHES = {
    "gather": {"build": gather_build, "command": gather_command},
}


def read_table(path):
    with open(path) as handle:
        lines = handle.read().splitlines()
    if not lines or lines[0].split("\t") != COLUMNS:
        raise SystemExit(f"{path}: first line must name the columns {' '.join(COLUMNS)}")
    rows = []
    for number, line in enumerate(lines[1:], start=2):
        if not line.strip():
            continue
        fields = line.split("\t")
        if len(fields) != len(COLUMNS):
            raise SystemExit(f"{path}:{number}: {len(fields)} fields, expected {len(COLUMNS)}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def copy_tree(root, copy):
    if os.path.exists(copy):
        shutil.rmtree(copy)
    ignore = shutil.ignore_patterns(".git", "build")
    shutil.copytree(root, copy, ignore=ignore, symlinks=True)


def apply_row(copy, row):
    path = os.path.join(copy, row["file"])
    if not os.path.exists(path):
        return "file gone"
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return "line gone"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return None


def run(command, cwd, timeout, log):
    try:
        result = subprocess.run(command, cwd=cwd, capture_output=True, text=True, timeout=timeout, check=False)
    except subprocess.TimeoutExpired:
        with open(log, "a") as handle:
            handle.write(f"$ {' '.join(command)}\nwall-clock time-out after {timeout} s\n")
        return None, ""
    with open(log, "a") as handle:
        handle.write(f"$ {' '.join(command)}\n{result.stdout}{result.stderr}\n")
    return result.returncode, result.stdout


def check(root, work, row, make):
    """Returns the verdict of one row, or of the unmutated tree when row has no id."""
    bench_name, _, test = row["test"].partition(":")
    bench = BENCHES.get(bench_name)
    if bench is None:
        return "unknown bench", ""
    copy = os.path.join(work, row["id"])
    log = os.path.join(work, row["id"] + ".log")
    if os.path.exists(log):
        os.remove(log)
    copy_tree(root, copy)
    if row.get("file"):
        problem = apply_row(copy, row)
        if problem:
            return problem, ""
    code, _ = run([make, "-C", copy, "--no-print-directory"] + bench["build"](test), root, BUILD_TIMEOUT_S, log)
    if code is None:
        return "build time-out", ""
    if code != 0:
        return "does not build", ""
    code, output = run(bench["command"](copy, test), copy, TEST_TIMEOUT_S, log)
    last = output.strip().splitlines()[-1] if output.strip() else ""
    if code is None:
        return "time-out", ""
    if code == 0 and last.startswith("PASS"):
        return "survived", last
    if last.startswith("FAIL") or code < 0:
        return "killed", last or f"signal {-code}"
    return "no verdict", last


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--root", default=".")
    parser.add_argument("--work", required=True, help="folder for the copies and logs")
    parser.add_argument("--make", default=os.environ.get("MAKE", "make"))
    parser.add_argument("--keep", action="store_true", help="keep the copies")
    parser.add_argument("ids", nargs="*", help="rows to run, default all")
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    work = os.path.abspath(args.work)
    os.makedirs(work, exist_ok=True)
    rows = [row for row in read_table(args.table) if not args.ids or row["id"] in args.ids]

    # Every catching test must pass on the unmutated tree first.
    baseline = {}
    for test in sorted({row["test"] for row in rows}):
        verdict, detail = check(root, work, {"id": "base." + test.replace(":", "."), "test": test, "file": ""},
                                args.make)
        baseline[test] = verdict
        print(f"baseline {test}: {'passes' if verdict == 'survived' else verdict} {detail}")

    counts = {}
    for row in rows:
        if baseline[row["test"]] != "survived":
            verdict, detail = "test fails unmutated", ""
        else:
            verdict, detail = check(root, work, row, args.make)
        counts[verdict] = counts.get(verdict, 0) + 1
        print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {row['class']} {verdict} "
              f"({row['test']}) {detail}")
        sys.stdout.flush()
        if not args.keep:
            shutil.rmtree(os.path.join(work, row["id"]), ignore_errors=True)
    if not args.keep:
        for test in baseline:
            shutil.rmtree(os.path.join(work, "base." + test.replace(":", ".")), ignore_errors=True)

    print(", ".join(f"{count} {verdict}" for verdict, count in sorted(counts.items())) or "no rows")
    return 0 if all(verdict == "killed" for verdict in counts) else 1


if __name__ == "__main__":
    sys.exit(main())
