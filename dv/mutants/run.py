#!/usr/bin/env python3
import argparse
import os
import shutil
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor

COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test"]
BUILD_TIMEOUT_S = 900
TEST_TIMEOUT_S = 900
MOVE_LINES = 40
ADDED = "killed by "


# BENCHES
# A catching test is written as BENCH:NAME. Each bench gives the make target
# that builds it and the command that runs one test in the copy.
def gather_build(name):
    return [f"build/gather_tb/{name.partition('.')[0]}/Vtb_gather"]


def gather_command(copy, name):
    config, _, test = name.partition(".")
    return [os.path.join(copy, "build", "gather_tb", config, "Vtb_gather"), f"+test={test}", "+seed=1"]


def top_build(name):
    return ["build/top/obj/Vtb_lq"]


def top_command(copy, name):
    return [os.path.join(copy, "build", "top", "obj", "Vtb_lq"), f"+test={name}"]


def select_build(bench):
    return lambda name: [f"build/select_tb/{bench}/obj/Vtb_{bench}"]


def select_command(bench):
    return lambda copy, name: [os.path.join(copy, "build", "select_tb", bench, "obj", f"Vtb_{bench}"),
                               f"+test={name}", "+seed=1"]


def lb_build(name):
    return ["build/tb_lb/obj/Vtb_lb"]


def lb_command(copy, name):
    return [os.path.join(copy, "build", "tb_lb", "obj", "Vtb_lb"), f"+test={name}"]


def dnl_build(build):
    return lambda name: [f"build/dnl_tb/{build}/obj/Vtb_dnl"]


def dnl_command(build):
    return lambda copy, name: [os.path.join(copy, "build", "dnl_tb", build, "obj", "Vtb_dnl"), f"+test={name}",
                               "+seed=1"]


def aes_build(build):
    return lambda name: [f"build/aes_tb/{build}/obj/Vtb_aes"]


def aes_command(build):
    return lambda copy, name: [os.path.join(copy, "build", "aes_tb", build, "obj", "Vtb_aes"), f"+test={name}",
                               "+seed=1"]


# The binary32 bench runs every group named in its groups file, so a row's
# copy gets a folder that names only the row's group. The vectors depend on
# no RTL and are made once, outside the copies.
FP32_VECTORS = {"dir": ""}


def fp32_build(name):
    return ["build/fp32_tb/obj/Vtb_fp32"]


def fp32_command(copy, name):
    folder = os.path.join(copy, "build", "fp32_group", name)
    os.makedirs(folder, exist_ok=True)
    source = os.path.join(FP32_VECTORS["dir"], f"{name}.vec")
    target = os.path.join(folder, f"{name}.vec")
    if os.path.exists(source) and not os.path.exists(target):
        os.symlink(source, target)
    with open(os.path.join(folder, "groups.txt"), "w") as handle:
        handle.write(f"{name}\n")
    return [os.path.join(copy, "build", "fp32_tb", "obj", "Vtb_fp32"), f"+vectors={folder}", "+seed=1"]


def fp32_verdict(name, code, lines, stops):
    """Judges the row's group alone. The closing reset group of a lone random
    group has no directed vectors and fails, so the exit status is not used."""
    if any(line.startswith(f"PASS {name}:") for line in lines):
        return "survived", next(line for line in lines if line.startswith(f"PASS {name}:"))
    failed = [line for line in lines if line.startswith(f"FAIL {name}:")]
    if failed:
        return "killed", failed[0]
    if stops or (code is not None and code < 0):
        return "killed", stops[-1] if stops else f"signal {-code}"
    return "no verdict", lines[-1] if lines else ""


# The four-state run of the binary32 units is one make target that runs at
# once, and its elaboration is the build step, so that a source error is no
# kill.
MAKE = {"command": "make"}


def fp32x_build(name):
    return ["fp32-x-elab"]


def fp32x_command(copy, name):
    return [MAKE["command"], "-C", copy, "--no-print-directory", "BUILD=build", "test-fp32-x"]


def fp32x_verdict(name, code, lines, stops):
    if code == 0 and any(line.startswith("PASS fp32_x") for line in lines):
        return "survived", next(line for line in lines if line.startswith("PASS fp32_x"))
    failed = [line for line in lines if line.startswith("FAIL fp32_x")]
    if code != 0 and failed:
        return "killed", failed[0]
    return "no verdict", lines[-1] if lines else ""


BENCHES = {
    "gather": {"build": gather_build, "command": gather_command},
    "top": {"build": top_build, "command": top_command},
    "topk": {"build": select_build("topk"), "command": select_command("topk")},
    "pkt": {"build": select_build("pkt"), "command": select_command("pkt")},
    "lb": {"build": lb_build, "command": lb_command},
    "dnl": {"build": dnl_build("lq"), "command": dnl_command("lq")},
    "dnl-lb": {"build": dnl_build("lb"), "command": dnl_command("lb")},
    "aes": {"build": aes_build("lq"), "command": aes_command("lq")},
    "aes-lb": {"build": aes_build("lb"), "command": aes_command("lb")},
    "fp32": {"build": fp32_build, "command": fp32_command, "verdict": fp32_verdict},
    "fp32x": {"build": fp32x_build, "command": fp32x_command, "verdict": fp32x_verdict},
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


def find_line(lines, row):
    """Returns the index of the row's line, following it where edits above have moved it."""
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].strip() == row["old"]:
        return index
    moved = [i for i in range(max(0, index - MOVE_LINES), min(len(lines), index + MOVE_LINES + 1))
             if lines[i].strip() == row["old"]]
    return min(moved, key=lambda i: abs(i - index)) if moved else None


def apply_row(copy, row):
    path = os.path.join(copy, row["file"])
    if not os.path.exists(path):
        return "file gone"
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = find_line(lines, row)
    if index is None:
        return "line gone"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return None


def read_settled(path):
    """Maps a surviving row to how it was settled: proved equivalent or waived."""
    settled = {}
    if path and os.path.exists(path):
        with open(path) as handle:
            for line in handle.read().splitlines()[1:]:
                if line.strip():
                    fields = line.split("\t")
                    settled[fields[0]] = fields[1]
    return settled


def run(command, cwd, timeout, log, env=None):
    try:
        result = subprocess.run(command, cwd=cwd, capture_output=True, text=True, timeout=timeout, check=False,
                                env=env)
    except subprocess.TimeoutExpired:
        with open(log, "a") as handle:
            handle.write(f"$ {' '.join(command)}\nwall-clock time-out after {timeout} s\n")
        return None, "", ""
    with open(log, "a") as handle:
        handle.write(f"$ {' '.join(command)}\n{result.stdout}{result.stderr}\n")
    return result.returncode, result.stdout, result.stderr


def make_env():
    """Keeps the caller's make variables (BUILD above all) out of the copy's build."""
    env = dict(os.environ)
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES"):
        env.pop(name, None)
    return env


def build(copy, bench, test, make, jobs, log):
    command = [make, "-C", copy, "--no-print-directory", "BUILD=build", f"JOBS={jobs}"] + bench["build"](test)
    code, _, _ = run(command, copy, BUILD_TIMEOUT_S, log, make_env())
    if code is None:
        return "build time-out"
    return None if code == 0 else "does not build"


def verdict_of(bench, copy, test, log):
    code, output, errors = run(bench["command"](copy, test), copy, TEST_TIMEOUT_S, log, make_env())
    lines = output.strip().splitlines()
    last = lines[-1] if lines else ""
    stops = [line for line in lines + errors.splitlines() if line.startswith("FAIL") or "Assertion failed" in line]
    if code is None:
        return "time-out", ""
    if "verdict" in bench:
        return bench["verdict"](test, code, lines, [line for line in stops if "Assertion failed" in line])
    if code == 0 and last.startswith("PASS"):
        return "survived", last
    # A failed assertion stops the simulator before the bench prints its result.
    if code != 0 and (stops or code < 0):
        return "killed", stops[-1] if stops else f"signal {-code}"
    return "no verdict", last


# SLOTS
# Each worker keeps one copy of the tree at a fixed path and builds every row
# there. A row changes one RTL line, so the simulator rebuilds the design and
# the harness objects stay current, which saves most of a bench build. The
# changed file is written back from the tree before the next task, and the
# bench's binary is deleted before each build, so a stale binary never runs.
class Slot:
    def __init__(self, root, work, number):
        self.root = root
        self.copy = os.path.join(work, f"slot{number}")
        self.ready = False
        self.built = set()
        self.unmutated = set()
        self.changed = []

    def prepare(self):
        if not self.ready:
            copy_tree(self.root, self.copy)
            self.ready = True
            self.built = set()
            self.unmutated = set()
        for name in self.changed:
            shutil.copyfile(os.path.join(self.root, name), os.path.join(self.copy, name))
        self.changed = []

    def discard(self):
        shutil.rmtree(self.copy, ignore_errors=True)
        self.ready = False
        self.built = set()
        self.unmutated = set()
        self.changed = []


def bench_key(test):
    bench_name, _, name = test.partition(":")
    return bench_name, tuple(BENCHES[bench_name]["build"](name))


def build_in(slot, test, make, jobs, log):
    bench_name, _, name = test.partition(":")
    bench = BENCHES[bench_name]
    key = bench_key(test)
    slot.unmutated.discard(key)
    for target in bench["build"](name):
        path = os.path.join(slot.copy, target)
        if os.path.isfile(path):
            os.remove(path)
    problem = build(slot.copy, bench, name, make, jobs, log)
    if problem:
        # A failed build may leave the bench half written, so the slot starts again.
        slot.discard()
    else:
        slot.built.add(key)
    return problem


def check_row(slot, work, row, make, jobs):
    """Applies one row in the slot's copy, builds the bench of its catching test and runs that test."""
    bench_name, _, test = row["test"].partition(":")
    log = os.path.join(work, row["id"] + ".log")
    if os.path.exists(log):
        os.remove(log)
    slot.prepare()
    problem = apply_row(slot.copy, row)
    if problem:
        return problem, "", 0.0, 0.0
    slot.changed.append(row["file"])
    begin = time.time()
    problem = build_in(slot, row["test"], make, jobs, log)
    built = time.time() - begin
    if problem:
        return problem, "", built, 0.0
    begin = time.time()
    verdict, detail = verdict_of(BENCHES[bench_name], slot.copy, test, log)
    return verdict, detail, built, time.time() - begin


def check_baseline(slot, work, test, make, jobs):
    """Runs one catching test on the unmutated bench of the slot, building it first where needed."""
    bench_name, _, name = test.partition(":")
    key = bench_key(test)
    log = os.path.join(work, "base." + test.replace(":", ".").replace("/", "_") + ".log")
    if os.path.exists(log):
        os.remove(log)
    slot.prepare()
    if key not in slot.unmutated:
        problem = build_in(slot, test, make, jobs, log)
        if problem:
            return problem, "", 0.0
        slot.unmutated.add(key)
    begin = time.time()
    verdict, detail = verdict_of(BENCHES[bench_name], slot.copy, name, log)
    return verdict, detail, time.time() - begin


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--root", default=".")
    parser.add_argument("--work", required=True, help="folder for the copies and logs")
    parser.add_argument("--make", default=os.environ.get("MAKE", "make"))
    parser.add_argument("--jobs", type=int, default=0, help="rows run at once, default the CPUs")
    parser.add_argument("--build-jobs", type=int, default=0, help="jobs of each bench build, default the CPUs left over")
    parser.add_argument("--settled", default="", help="survivors proved equivalent or waived")
    parser.add_argument("--keep", action="store_true", help="keep the copies")
    parser.add_argument("--fp32-vectors", default="build/fp32_tb/vectors", help="vectors of the binary32 bench")
    parser.add_argument("ids", nargs="*", help="rows to run, default all")
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    FP32_VECTORS["dir"] = os.path.abspath(args.fp32_vectors)
    MAKE["command"] = args.make
    work = os.path.abspath(args.work)
    os.makedirs(work, exist_ok=True)
    rows = [row for row in read_table(args.table) if not args.ids or row["id"] in args.ids]
    cpus = os.cpu_count() or 2
    parallel = args.jobs or cpus
    build_jobs = args.build_jobs or max(1, cpus // parallel)
    begin = time.time()

    # A row that survived its own test may name a test added to kill it, which
    # then runs in place of its own test.
    settled = read_settled(args.settled)
    added = {row["id"]: settled[row["id"]][len(ADDED):] for row in rows
             if settled.get(row["id"], "").startswith(ADDED)}
    for row in rows:
        if row["id"] in added:
            row["test"] = added[row["id"]]

    # SCHEDULE
    # Every catching test must pass on the unmutated tree before its rows run.
    # Those runs come first, one test of each bench before the second of any,
    # so the benches with the most rows start in different slots. A free slot
    # takes a task of a bench that it has built before it builds another, and
    # among rows the one whose test took longest on the unmutated tree.
    counts = {}
    lock = threading.Condition()
    known = [row for row in rows if row["test"].partition(":")[0] in BENCHES]
    for row in rows:
        if row["test"].partition(":")[0] not in BENCHES:
            counts["unknown bench"] = counts.get("unknown bench", 0) + 1
            print(f"{row['id']} {row['unit']} unknown bench ({row['test']})")
    by_bench = {}
    for row in known:
        tests = by_bench.setdefault(bench_key(row["test"]), [])
        if row["test"] not in tests:
            tests.append(row["test"])
    rows_of = {key: sum(1 for row in known if bench_key(row["test"]) == key) for key in by_bench}
    benches = sorted(by_bench, key=lambda key: (-rows_of[key], key))
    base_pending = [by_bench[key][rank] for rank in range(max(map(len, by_bench.values()), default=0))
                    for key in benches if rank < len(by_bench[key])]
    pending = list(known)
    baseline = {}
    seconds = {}
    slots = [Slot(root, work, number) for number in range(max(1, min(parallel, len(known))))]

    def built_here(slot, test):
        return bench_key(test) in slot.built

    def next_task(slot):
        with lock:
            while True:
                ready = sorted((row for row in pending if row["test"] in baseline),
                               key=lambda row: (-seconds.get(row["test"], 0.0), row["id"]))
                for test in base_pending:
                    if built_here(slot, test):
                        base_pending.remove(test)
                        return "base", test
                for row in ready:
                    if built_here(slot, row["test"]):
                        pending.remove(row)
                        return "row", row
                if base_pending:
                    return "base", base_pending.pop(0)
                if ready:
                    pending.remove(ready[0])
                    return "row", ready[0]
                if not pending:
                    return None
                lock.wait(timeout=10)

    def report(row, verdict, detail, built, tested):
        if verdict == "killed" and row["id"] in added:
            verdict = "killed by an added test"
        elif verdict == "survived" and row["id"] in settled:
            verdict = f"survived, {settled[row['id']]}"
        with lock:
            counts[verdict] = counts.get(verdict, 0) + 1
            print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {row['class']} {verdict} "
                  f"({row['test']}, build {built:.0f} s, test {tested:.0f} s) {detail}")
            sys.stdout.flush()

    def worker(number):
        slot = slots[number]
        while True:
            task = next_task(slot)
            if task is None:
                return
            kind, item = task
            if kind == "base":
                try:
                    verdict, detail, elapsed = check_baseline(slot, work, item, args.make, build_jobs)
                except Exception as error:  # the waiting rows must learn of it
                    verdict, detail, elapsed = "runner error", str(error), 0.0
                    slot.discard()
                with lock:
                    baseline[item] = verdict
                    seconds[item] = elapsed
                    print(f"baseline {item}: {'passes' if verdict == 'survived' else verdict} {detail} "
                          f"({elapsed:.0f} s)")
                    sys.stdout.flush()
                    lock.notify_all()
            elif baseline[item["test"]] != "survived":
                report(item, "test fails unmutated", "", 0.0, 0.0)
            else:
                try:
                    report(item, *check_row(slot, work, item, args.make, build_jobs))
                except Exception as error:
                    slot.discard()
                    report(item, "runner error", str(error), 0.0, 0.0)

    with ThreadPoolExecutor(max_workers=len(slots)) as pool:
        list(pool.map(worker, range(len(slots))))
    if not args.keep:
        for slot in slots:
            slot.discard()

    print(", ".join(f"{count} {verdict}" for verdict, count in sorted(counts.items())) or "no rows")
    print(f"{len(rows)} rows in {time.time() - begin:.0f} s, {len(slots)} at once")
    return 0 if all(verdict.startswith(("killed", "survived, ")) for verdict in counts) else 1


if __name__ == "__main__":
    sys.exit(main())
