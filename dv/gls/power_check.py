#!/usr/bin/env python3
import os
import re
import sys
from collections import defaultdict
from pathlib import Path

USAGE = "usage: power_check.py SIM_LOG PERIOD_NS TARGET_PERCENT GATHER_DIR GATHER_VCD IDLE_DIR IDLE_VCD OUT_DIR"
MIN_CYCLES = 2000
GROUPS = ("Sequential", "Combinational", "Clock", "Macro", "Pad")
UNITS = {"s": 1.0, "ms": 1e-3, "us": 1e-6, "ns": 1e-9, "ps": 1e-12, "fs": 1e-15}
NUMBER = r"[-+]?\d+\.\d+e[-+]\d+"


class CheckError(Exception):
    pass


def window_lines(path):
    pattern = re.compile(
        r"^power window (\w+): cycles (\d+) to (\d+), (\S+) s to (\S+) s, (.+)$")
    windows = {}
    passed = False
    for line in path.read_text().splitlines():
        match = pattern.match(line)
        if match:
            name, first, last, begin, end, vcd = match.groups()
            windows[name] = (int(first), int(last), float(begin), float(end), vcd)
        if line.startswith("PASS power_windows_lb"):
            passed = True
    if not passed:
        raise CheckError(f"{path}: the simulation did not pass")
    return windows


# WAVEFORM SPAN
# The first and last time stamps, read from the head and the tail of the
# file, so that the value changes between them are not read.
def vcd_span(path):
    with open(path, "rb") as handle:
        header = b""
        while b"$enddefinitions" not in header:
            chunk = handle.read(1 << 20)
            if not chunk:
                raise CheckError(f"{path}: no end of definitions")
            header += chunk
        header += handle.read(1 << 16)
        match = re.search(rb"\$timescale\s+(\d+)\s*(\w+)\s+\$end", header)
        if not match or match.group(2).decode() not in UNITS:
            raise CheckError(f"{path}: no time scale")
        scale = int(match.group(1)) * UNITS[match.group(2).decode()]
        body = header[header.index(b"$enddefinitions"):]
        match = re.search(rb"^#(\d+)", body, re.MULTILINE)
        if not match:
            raise CheckError(f"{path}: no time stamp after the definitions")
        first = int(match.group(1))
        handle.seek(0, os.SEEK_END)
        size = handle.tell()
        handle.seek(max(0, size - (1 << 20)))
        tail = handle.read()
    stamps = re.findall(rb"^#(\d+)", tail, re.MULTILINE)
    if not stamps:
        raise CheckError(f"{path}: no time stamp at the end")
    return first * scale, int(stamps[-1]) * scale, size


# ANNOTATION
# Counts by source, then the list of unannotated pins, which must be empty.
def annotation(path):
    counts = {}
    listed = []
    in_list = False
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        if line.strip() == "Unannotated pins:":
            in_list = True
        elif in_list and len(words) == 1 and line.startswith(" "):
            listed.append(words[0])
        elif not in_list and len(words) == 2 and words[1].isdigit():
            counts[words[0]] = int(words[1])
        else:
            raise CheckError(f"{path}:{number}: cannot parse '{line}'")
    if "vcd" not in counts or "unannotated" not in counts:
        raise CheckError(f"{path}: no pin count from the waveform or of unannotated pins")
    if not in_list:
        raise CheckError(f"{path}: no list of unannotated pins")
    return counts, listed


# POWER BY GROUP
def power_groups(path):
    lines = [line for line in path.read_text().splitlines() if line.strip()]
    group_line = re.compile(rf"^(\w+)\s+({NUMBER})\s+({NUMBER})\s+({NUMBER})\s+({NUMBER})\s+(\d+\.\d)%$")
    share_line = re.compile(r"^\s+(\d+\.\d)%\s+(\d+\.\d)%\s+(\d+\.\d)%$")
    groups = {}
    for number, line in enumerate(lines, 1):
        match = group_line.match(line)
        if match:
            groups[match.group(1)] = tuple(float(value) for value in match.group(2, 3, 4, 5))
        elif re.match(r"^-+$", line) or share_line.match(line):
            continue
        elif re.match(r"^\s*Group\s+Internal\s+Switching\s+Leakage\s+Total$", line):
            continue
        elif re.match(r"^\s+Power\s+Power\s+Power\s+Power \(Watts\)$", line):
            continue
        else:
            raise CheckError(f"{path}: cannot parse '{line}'")
    missing = [name for name in GROUPS + ("Total",) if name not in groups]
    if missing:
        raise CheckError(f"{path}: no line for {', '.join(missing)}")
    return groups


# POWER BY CELL
def power_cells(path):
    cell_line = re.compile(rf"^\s*({NUMBER})\s+({NUMBER})\s+({NUMBER})\s+({NUMBER})\s+(\S+)$")
    cells = []
    for line in path.read_text().splitlines():
        if not line.strip() or re.match(r"^-+$", line.strip()):
            continue
        match = cell_line.match(line)
        if match:
            cells.append((match.group(5), tuple(float(value) for value in match.group(1, 2, 3, 4))))
        elif re.match(r"^\s+Internal\s+Switching\s+Leakage\s+Total$", line):
            continue
        elif re.match(r"^\s+Power\s+Power\s+Power\s+Power \(Watts\)$", line):
            continue
        else:
            raise CheckError(f"{path}: cannot parse '{line}'")
    if not cells:
        raise CheckError(f"{path}: no cells")
    return cells


# Synthesis keeps the hierarchy in the names of registers, clock gates and
# macros only. Other cells are grouped together.
def unit_of(name):
    parts = name.split(".")
    if len(parts) == 1:
        return "(cells without a hierarchical name)"
    return ".".join(parts[:2]) if len(parts) > 2 else parts[0]


def window(name, sim, directory, vcd, period):
    if name not in sim:
        raise CheckError(f"the simulation log has no {name} window")
    first, last, begin, end, logged_vcd = sim[name]
    cycles = last - first
    if cycles < MIN_CYCLES:
        raise CheckError(f"{name} window of {cycles} cycles, fewer than {MIN_CYCLES}")
    if Path(logged_vcd).resolve() != Path(vcd).resolve():
        raise CheckError(f"{name} window written to {logged_vcd}, not {vcd}")
    vcd_first, vcd_last, size = vcd_span(vcd)
    expected = cycles * period
    for label, seen, wanted in (("start", vcd_first, begin), ("end", vcd_last, end),
                                ("length", vcd_last - vcd_first, expected)):
        if abs(seen - wanted) > 1e-3 * period:
            raise CheckError(f"{vcd}: {label} {seen:.6e} s, expected {wanted:.6e} s")
    counts, listed = annotation(directory / "annotation.rpt")
    if counts["unannotated"] or listed:
        shown = ", ".join(listed[:5])
        raise CheckError(f"{name}: {counts['unannotated']} pins without activity from the waveform ({shown})")
    others = {source: count for source, count in counts.items()
              if source not in ("vcd", "unannotated") and count}
    if others:
        raise CheckError(f"{name}: pins with activity from other sources: {others}")
    groups = power_groups(directory / "power.rpt")
    cells = power_cells(directory / "instances.rpt")
    total = groups["Total"][3]
    summed = sum(figures[3] for _, figures in cells)
    if abs(summed - total) > 0.01 * total:
        raise CheckError(f"{name}: the cells add up to {summed:.4e} W, the total is {total:.4e} W")
    return {"cycles": cycles, "vcd_bytes": size, "pins": counts["vcd"], "groups": groups, "cells": cells}


def breakdown(path, result):
    units = defaultdict(lambda: [0.0, 0.0, 0.0, 0.0, 0, 0])
    for name, figures in result["cells"]:
        entry = units[unit_of(name)]
        for i in range(4):
            entry[i] += figures[i]
        entry[4] += 1
        if figures[0] or figures[1]:
            entry[5] += 1
    total = result["groups"]["Total"][3]
    with open(path, "w") as out:
        out.write(f"{'group':<12} {'internal':>11} {'switching':>11} {'leakage':>11} {'total':>11}\n")
        for group in GROUPS + ("Total",):
            internal, switching, leakage, power = result["groups"][group]
            out.write(f"{group:<12} {internal:11.4e} {switching:11.4e} {leakage:11.4e} {power:11.4e}\n")
        out.write(f"\n{'hierarchy':<40} {'cells':>7} {'active':>7} {'internal':>11} {'switching':>11} "
                  f"{'leakage':>11} {'total':>11} {'share':>6}\n")
        for unit, entry in sorted(units.items(), key=lambda item: -item[1][3]):
            out.write(f"{unit:<40} {entry[4]:7d} {entry[5]:7d} {entry[0]:11.4e} {entry[1]:11.4e} "
                      f"{entry[2]:11.4e} {entry[3]:11.4e} {100.0 * entry[3] / total:5.1f}%\n")
        out.write(f"\n{'cell':<70} {'internal':>11} {'switching':>11} {'leakage':>11} {'total':>11}\n")
        for name, figures in result["cells"][:50]:
            out.write(f"{name:<70} " + " ".join(f"{value:11.4e}" for value in figures) + "\n")
    return sorted(units.items(), key=lambda item: -item[1][3])


def main():
    if len(sys.argv) != 9:
        print(USAGE)
        return 2
    sim_log, period_ns, target, gather_dir, gather_vcd, idle_dir, idle_vcd, out_dir = sys.argv[1:]
    period = float(period_ns) * 1e-9
    target = float(target)
    try:
        sim = window_lines(Path(sim_log))
        gather = window("gather", sim, Path(gather_dir), gather_vcd, period)
        idle = window("idle", sim, Path(idle_dir), idle_vcd, period)
    except (CheckError, OSError) as error:
        print(f"power-lb: FAIL: {error}")
        return 1

    print(f"{'window':<8} {'cycles':>7} {'pins':>8} {'internal':>11} {'switching':>11} {'leakage':>11} {'total':>11}")
    for name, result in (("gather", gather), ("idle", idle)):
        internal, switching, leakage, total = result["groups"]["Total"]
        print(f"{name:<8} {result['cycles']:7d} {result['pins']:8d} {internal:11.4e} {switching:11.4e} "
              f"{leakage:11.4e} {total:11.4e}")
    units = breakdown(Path(out_dir) / "idle_breakdown.txt", idle)
    breakdown(Path(out_dir) / "gather_breakdown.txt", gather)
    print("idle power by hierarchy, highest first (cells with internal or switching power, total):")
    idle_total = idle["groups"]["Total"][3]
    for unit, entry in units[:8]:
        print(f"  {unit:<40} {entry[5]:7d} {entry[3]:11.4e} W {100.0 * entry[3] / idle_total:5.1f}%")
    ratio = 100.0 * idle_total / gather["groups"]["Total"][3]
    verdict = "PASS" if ratio < target else "FAIL"
    print(f"power-lb: idle {idle_total:.4e} W, gather {gather['groups']['Total'][3]:.4e} W, "
          f"ratio {ratio:.2f}% (target below {target:g}%): {verdict}")
    return 0 if verdict == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
