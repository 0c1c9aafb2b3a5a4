#!/usr/bin/env python3
"""Verdict of the design-rule elaboration from its log and run record."""

import json
import re
import sys

NEVER_WAIVED = re.compile(r"^(LINT-|SV-227)")
MESSAGE = re.compile(r"^(Note|Warning|ERROR): \[([A-Z]+-[0-9]+)[^\]]*\] (.*)$")
STAMP = re.compile(r"^generated-by: gatesyn ")
OFFENDER = re.compile(r"^[A-Za-z_][A-Za-z0-9_$]*(/[A-Za-z0-9_$\[\]\.]+)+$")


def load_waivers(path):
    waivers = {}
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            code, _, reason = line.partition(" ")
            if not reason.strip():
                sys.exit(f"elab: waiver {code} has no reason")
            if NEVER_WAIVED.match(code):
                sys.exit(f"elab: waiver {code} is not allowed")
            waivers[code] = reason.strip()
    return waivers


def main():
    log_path, record_path, status_text, waiver_path = sys.argv[1:5]
    status = int(status_text)
    waivers = load_waivers(waiver_path)
    problems = []

    # TOOL LOG
    counts = {"Note": 0, "Warning": 0, "ERROR": 0}
    with open(log_path, encoding="utf-8", errors="replace") as handle:
        lines = handle.read().splitlines()
    for number, line in enumerate(lines, 1):
        if not line.strip() or STAMP.match(line):
            continue
        match = MESSAGE.match(line)
        if match:
            kind, code, text = match.groups()
            counts[kind] += 1
            if kind == "ERROR":
                problems.append(f"error {code}: {text}")
            elif code not in waivers:
                problems.append(f"{kind.lower()} {code}: {text}")
            continue
        if OFFENDER.match(line):
            problems.append(f"offender {line}")
            continue
        problems.append(f"unparsed log line {number}: {line}")

    # RUN RECORD
    try:
        with open(record_path, encoding="utf-8") as handle:
            record = json.load(handle)
    except (OSError, ValueError) as error:
        record = None
        problems.append(f"run record unreadable: {error}")
    if record is not None:
        if record.get("schema") != "run-record/0":
            problems.append(f"run record schema {record.get('schema')!r}")
        if record.get("exit_code") != status:
            problems.append(
                f"run record exit code {record.get('exit_code')} but the tool exited {status}")
        if record.get("end") != "pass":
            problems.append(f"run ended {record.get('end')!r} ({record.get('native')})")
        checks = {c.get("name"): c.get("state") for c in record.get("checks", [])}
        if checks.get("lint_rules") != "pass":
            problems.append(f"lint rules {checks.get('lint_rules')!r}")
        for code, number in record.get("counts", {}).get("warnings_by_code", {}).items():
            if code not in waivers:
                problems.append(f"{number} warnings {code} in the run record")
    if status != 0:
        problems.append(f"tool exit status {status}")

    for problem in problems:
        print(f"elab: {problem}")
    verdict = "FAIL" if problems else "PASS"
    print(f"elab: {verdict} ({counts['ERROR']} errors, {counts['Warning']} warnings, "
          f"{counts['Note']} notes, log {log_path})")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
