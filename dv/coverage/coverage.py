#!/usr/bin/env python3
import argparse
import fnmatch
import glob
import os
import re
import subprocess
import sys
from collections import defaultdict

GAPS_PER_UNIT = 5


def read_points(path):
    """Yield the fields and count of every point in a Verilator data file."""
    with open(path, errors="replace") as handle:
        for text in handle:
            match = re.match(r"C '(.*)' (\d+)$", text.rstrip("\n"))
            if not match:
                continue
            fields = {}
            for item in match.group(1).split("\x01"):
                key, _, value = item.partition("\x02")
                if key:
                    fields[key] = value
            yield fields, int(match.group(2))


def line_span(fields):
    lines = set()
    for part in (fields.get("S") or fields.get("l", "")).split(","):
        first, _, last = part.partition("-")
        if first.isdigit():
            lines.update(range(int(first), int(last or first) + 1))
    return lines


def load_exclusions(path):
    rules = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = [part.strip() for part in text.split("|")]
            if len(parts) != 3 or not all(parts):
                sys.exit(f"coverage: {path}:{number}: an exclusion needs a path, a selector and a reason")
            pattern, selector, reason = parts
            if selector != "*" and not (selector.startswith("/") and selector.endswith("/")):
                sys.exit(f"coverage: {path}:{number}: the selector is * or /regex/")
            regex = None if selector == "*" else re.compile(selector[1:-1])
            rules.append({"pattern": pattern, "regex": regex, "reason": reason, "where": number, "used": 0})
    return rules


# TEST PLAN
# The plan's cover points of a build are the first column of every simple
# table whose header starts with "Cover point" (LQ) or "LB cover point" (LB),
# and its exclusions the rows of the table whose header starts with "Excluded
# point" or "LB excluded point". Every line of such a table must parse. Names
# in double backquotes in a "Tests" column are tests, bare for the top-level
# benches and prefixed with the bench (gather:, topk:, pkt:, slot:, fp32:,
# optf32:, aes:) otherwise.
PLAN_CHECKERS = "dv/checkers/cover/"
BORDER = re.compile(r"^=+( +=+)+ *$")
POINT = re.compile(r"^``(c_[a-z0-9_]+)``$")
TEST = re.compile(r"``([A-Za-z0-9_:]+)``")


def read_tables(path):
    """Yield (line number, header cells, rows) of every simple table, a row being (line number, cells)."""
    with open(path) as handle:
        text = handle.read().splitlines()
    number = 0
    while number < len(text):
        if not BORDER.match(text[number]):
            number += 1
            continue
        starts = [m.start() for m in re.finditer(r"=+", text[number])]
        bounds = list(zip(starts, starts[1:] + [None]))

        def cells(line):
            return [line[a:b].strip() if b else line[a:].strip() for a, b in bounds]

        first = number
        header = []
        number += 1
        while number < len(text) and not BORDER.match(text[number]):
            header.append(cells(text[number]))
            number += 1
        rows = []
        number += 1
        while number < len(text) and not BORDER.match(text[number]):
            if text[number].strip():
                rows.append((number + 1, cells(text[number])))
            number += 1
        number += 1
        titles = [" ".join(part[i] for part in header if i < len(part)).strip() for i in range(len(bounds))]
        yield first + 1, titles, rows


def load_plan(path, prefix):
    points_title = (prefix + "Cover point").lower()
    exclusions_title = (prefix + "Excluded point").lower()
    points = {}
    exclusions = {}
    tests = []
    problems = []
    if not os.path.isfile(path):
        return points, exclusions, tests, [f"{path}: the test plan is missing"]
    for where, titles, rows in read_tables(path):
        # Compared without case, so "LB cover point" heads the LB tables
        kind = titles[0].lower() if titles else ""
        test_column = titles.index("Tests") if "Tests" in titles else None
        if test_column is not None:
            for number, cells in rows:
                for name in TEST.findall(cells[test_column]):
                    tests.append((number, name))
        if kind not in (points_title, exclusions_title):
            continue
        current = None
        for number, cells in rows:
            if not cells[0]:
                if current is None:
                    problems.append(f"{path}:{number}: a continuation line without a point")
                elif kind == exclusions_title:
                    exclusions[current] += " " + " ".join(c for c in cells[1:] if c)
                continue
            match = POINT.match(cells[0])
            if not match:
                problems.append(f"{path}:{number}: unparsed line in the table at line {where}")
                current = None
                continue
            current = match.group(1)
            if kind == points_title:
                if current in points:
                    problems.append(f"{path}:{number}: cover point {current} is listed twice")
                points[current] = number
            else:
                exclusions[current] = " ".join(c for c in cells[1:] if c)
    for name, reason in exclusions.items():
        if not reason.strip():
            problems.append(f"{path}: exclusion of {name} gives no reason")
        if name not in points:
            problems.append(f"{path}: exclusion of {name}, which is not a cover point of the plan")
    if not points:
        problems.append(f"{path}: no {prefix}cover point table")
    return points, exclusions, tests, problems


# The top-level benches of both builds name their tests bare, and a unit
# bench's label up to its first underscore is its prefix (gather_b8, topk_lb).
TOP_LABELS = ("top", "lb")


def known_tests(path):
    names = set()
    with open(path) as handle:
        for text in handle:
            fields = text.split()
            if len(fields) < 3:
                continue
            label = fields[0].split("_")[0]
            names.add(fields[2] if label in TOP_LABELS else f"{label}:{fields[2]}")
    return names


def unit_of(path):
    parts = path.split("/")
    if parts[1] in ("wrap", "lq", "lb"):
        return parts[1]
    stem = os.path.splitext(parts[-1])[0]
    return stem.split("_")[1] if stem.startswith("ldm_") else stem


def ranges(numbers):
    spans = []
    for number in sorted(numbers):
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ",".join(str(a) if a == b else f"{a}-{b}" for a, b in spans)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, help="folder of the data files of passing tests")
    parser.add_argument("--build", required=True, help="name of the build in the verdict line (lq, lb)")
    parser.add_argument("--labels", required=True, help="bench labels of the build's runs, separated by blanks")
    parser.add_argument("--plan-prefix", default="", help="prefix of the build's cover point tables in the plan")
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("--merge-tool", default="verilator_coverage")
    parser.add_argument("--plan", required=True, help="test plan with the cover points and their exclusions")
    parser.add_argument("--jobs", required=True, help="job list of the run, for the test names")
    parser.add_argument("filelists", nargs="*", help="RTL file lists whose files must carry points")
    args = parser.parse_args()

    # MERGE
    # A data file is LABEL.TEST.dat, with a suffix for a second final block.
    labels = args.labels.split()
    inputs = sorted(path for path in glob.glob(os.path.join(args.data, "*.dat*"))
                    if os.path.basename(path).split(".")[0] in labels)
    if not inputs:
        sys.exit(f"coverage {args.build}: no data files of {' '.join(labels)} in {args.data}")
    missing = [label for label in labels
               if not any(os.path.basename(path).split(".")[0] == label for path in inputs)]
    if missing:
        sys.exit(f"coverage {args.build}: no passing run of {' '.join(missing)}")
    os.makedirs(args.out, exist_ok=True)
    merged = os.path.join(args.out, "merged.dat")
    subprocess.run([args.merge_tool, "--write", merged] + inputs, check=True)
    subprocess.run([args.merge_tool, "--annotate", os.path.join(args.out, "annotate"), "--annotate-min", "1", merged],
                   check=True, stdout=subprocess.DEVNULL)

    # POINTS BY SOURCE POSITION
    # Each bench places a module at its own hierarchy, so points are merged on
    # file, line, column, type and comment, and a point is hit if any test hit it.
    root = os.getcwd() + "/"
    points = defaultdict(int)
    user_points = defaultdict(int)
    user_names = defaultdict(int)
    plan_files = set()
    for fields, count in read_points(merged):
        path = fields.get("f", "")
        if path.startswith(root):
            path = path[len(root):]
        path = os.path.normpath(path)
        if fields.get("t") == "user" or fields.get("page", "").startswith("v_user"):
            user_points[(path, fields.get("l"), fields.get("o"))] += count
            user_names[fields.get("o", "")] += count
            if path.startswith(PLAN_CHECKERS):
                plan_files.add(fields.get("o", ""))
            continue
        if not path.startswith("rtl/") or fields.get("t") not in ("line", "branch"):
            continue
        key = (path, int(fields.get("l", 0)), fields.get("n", ""), fields["t"], fields.get("o", ""),
               fields.get("S", ""))
        points[key] += count

    # EXCLUSIONS
    rules = load_exclusions(args.exclude)
    sources = {}

    def source_line(path, number):
        if path not in sources:
            try:
                with open(path, errors="replace") as handle:
                    sources[path] = handle.read().splitlines()
            except OSError:
                sources[path] = []
        text = sources[path]
        return text[number - 1] if 0 < number <= len(text) else ""

    def excluded(path, number):
        for rule in rules:
            if not fnmatch.fnmatch(path, rule["pattern"]):
                continue
            if rule["regex"] is None or rule["regex"].search(source_line(path, number)):
                rule["used"] += 1
                return True
        return False

    # LINES AND BRANCHES PER FILE
    # A line is hit when every line point that spans it is hit. A branch is a
    # branch point, one arm of an if (with or without a written else) or of ?:.
    files = defaultdict(lambda: {"lines": {}, "arms": [0, 0], "missed_arms": []})
    for (path, number, column, kind, comment, span), count in points.items():
        if excluded(path, number):
            continue
        entry = files[path]
        if kind == "line":
            for line in line_span({"S": span, "l": str(number)}):
                entry["lines"][line] = entry["lines"].get(line, True) and count > 0
        if kind == "branch":
            entry["arms"][1] += 1
            if count > 0:
                entry["arms"][0] += 1
            else:
                entry["missed_arms"].append(number)

    # REPORT
    units = defaultdict(lambda: [0, 0, 0, 0])
    rows = []
    for path in sorted(files):
        entry = files[path]
        line_hit = sum(entry["lines"].values())
        line_total = len(entry["lines"])
        arm_hit, arm_total = entry["arms"]
        unit = units[unit_of(path)]
        for index, value in enumerate((line_hit, line_total, arm_hit, arm_total)):
            unit[index] += value
        missed = [line for line, hit in entry["lines"].items() if not hit] + entry["missed_arms"]
        rows.append((path, line_hit, line_total, arm_hit, arm_total, missed))

    report = []
    report.append(f"{'file':44} {'lines':>16} {'branches':>16}")
    for path, line_hit, line_total, arm_hit, arm_total, _ in rows:
        report.append(f"{path:44} {line_hit:6}/{line_total:<5} {percent(line_hit, line_total):5.1f}% "
                      f"{arm_hit:5}/{arm_total:<5} {percent(arm_hit, arm_total):5.1f}%")
    report.append("")
    report.append("Largest gaps (uncovered lines and branch arms, by line)")
    by_unit = defaultdict(list)
    for row in rows:
        by_unit[unit_of(row[0])].append(row)
    for name in sorted(by_unit):
        worst = sorted(by_unit[name], key=lambda row: -len(row[5]))[:GAPS_PER_UNIT]
        for path, _, _, _, _, missed in worst:
            if missed:
                report.append(f"  {name:8} {path}: {len(missed)} missed, lines {ranges(set(missed))}")
    with open(os.path.join(args.out, "files.txt"), "w") as handle:
        handle.write("\n".join(report) + "\n")

    print(f"{args.build} build, {len(inputs)} data files of {' '.join(labels)}")
    print(f"{'unit':10} {'lines':>21} {'branches':>21}")
    total = [0, 0, 0, 0]
    for name in sorted(units):
        line_hit, line_total, arm_hit, arm_total = units[name]
        total = [a + b for a, b in zip(total, units[name])]
        print(f"{name:10} {line_hit:6}/{line_total:<6} {percent(line_hit, line_total):6.1f}% "
              f"{arm_hit:6}/{arm_total:<6} {percent(arm_hit, arm_total):6.1f}%")
    print(f"{'total':10} {total[0]:6}/{total[1]:<6} {percent(total[0], total[1]):6.1f}% "
          f"{total[2]:6}/{total[3]:<6} {percent(total[2], total[3]):6.1f}%")

    # FILES WITHOUT POINTS
    listed = []
    for filelist in args.filelists:
        with open(filelist) as handle:
            for text in handle:
                text = text.strip()
                if text.endswith((".v", ".sv")) and not text.startswith(("//", "+", "-")):
                    listed.append(os.path.normpath(text))
    seen = {key[0] for key in points}
    for path in listed:
        if path not in seen and not any(fnmatch.fnmatch(path, rule["pattern"]) for rule in rules):
            print(f"note: {path} carries no line or branch point in any testbench")
    for rule in rules:
        if not rule["used"]:
            print(f"note: exclusion on line {rule['where']} of {args.exclude} matches no point")

    hit_user = sum(1 for count in user_points.values() if count)
    print(f"cover points of the checkers: {hit_user}/{len(user_points)} hit")
    print(f"per-file figures and gaps: {os.path.join(args.out, 'files.txt')}")

    # COVER POINTS OF THE PLAN
    plan_points, plan_exclusions, plan_tests, problems = load_plan(args.plan, args.plan_prefix)
    tests = known_tests(args.jobs)
    for number, name in plan_tests:
        if name not in tests:
            problems.append(f"{args.plan}:{number}: test {name} is not listed by any bench")
    for name in sorted(plan_files - set(plan_points)):
        problems.append(f"cover point {name} of {PLAN_CHECKERS} is not in the {args.plan_prefix}cover point tables")
    plan_report = []
    hit = missed = excluded = 0
    for name in sorted(plan_points, key=plan_points.get):
        if name not in user_names:
            problems.append(f"{args.plan}:{plan_points[name]}: cover point {name} is not in the coverage data")
            continue
        count = user_names[name]
        if name in plan_exclusions:
            excluded += 1
            state = f"excluded ({count} hits): {plan_exclusions[name]}"
        elif count:
            hit += 1
            state = f"hit {count}"
        else:
            missed += 1
            state = "NOT HIT"
            problems.append(f"{args.plan}:{plan_points[name]}: cover point {name} is not hit and not excluded")
        plan_report.append(f"{name:36} {state}")
    with open(os.path.join(args.out, "cover_points.txt"), "w") as handle:
        handle.write("\n".join(plan_report) + "\n")
    for problem in problems:
        print(f"coverage {args.build}: {problem}")
    print(f"cover points of the plan ({args.build}): {hit} hit, {excluded} excluded, {missed} missed, "
          f"{len(plan_points) - hit - excluded - missed} absent of {len(plan_points)}")
    print(f"cover point states: {os.path.join(args.out, 'cover_points.txt')}")

    line_pct = percent(total[0], total[1])
    arm_pct = percent(total[2], total[3])
    print(f"coverage {args.build}: lines {line_pct:.1f}% branches {arm_pct:.1f}% (target {args.target:g}%)")
    return 0 if line_pct >= args.target and arm_pct >= args.target and not problems else 1


if __name__ == "__main__":
    sys.exit(main())
