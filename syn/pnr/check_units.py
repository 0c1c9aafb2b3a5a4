#!/usr/bin/env python3
"""Check the unit table of the layout against the elaborated tops."""

import argparse
import json
import os
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor


def read_table(path, builds, problems):
    rows = {}
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            if len(fields) < 2:
                problems.append(f"{path}:{number}: no unit name")
                continue
            build, unit = fields[0], fields[1]
            if build not in builds:
                problems.append(f"{path}:{number}: unknown build '{build}'")
                continue
            settings = {}
            for setting in fields[2:]:
                name, equals, value = setting.partition("=")
                if not equals or not name or not value:
                    problems.append(f"{path}:{number}: setting '{setting}' is not NAME=VALUE")
                    continue
                if name in settings:
                    problems.append(f"{path}:{number}: {name} is set twice")
                settings[name] = value
            if (build, unit) in rows:
                problems.append(f"{path}:{number}: {build} {unit} has a second row")
                continue
            rows[(build, unit)] = settings
    return rows


def elaborate(args, top, file_list, settings, out):
    command = [args.slang, "--top", top, "-I", args.include, "-f", file_list,
               "--ignore-unknown-modules", "-q", "--ast-json", out]
    for name, value in settings.items():
        command += ["-G", f"{name}={value}"]
    if os.path.exists(out):
        os.remove(out)
    result = subprocess.run(command, capture_output=True, text=True, check=False)
    if result.returncode != 0 or not os.path.exists(out):
        text = (result.stdout + result.stderr).strip().splitlines()
        raise RuntimeError(f"elaboration of {top} failed (status {result.returncode}): "
                           + " / ".join(text[-5:]))
    with open(out, encoding="utf-8") as handle:
        return json.load(handle)


def definition_name(body):
    text = body["definition"] if isinstance(body, dict) else body
    return text.split()[-1]


def parameters(body):
    return {member["name"]: member.get("value")
            for member in body.get("members", [])
            if isinstance(member, dict) and member.get("kind") == "Parameter"
            and not member.get("isLocal")}


def instances(tree):
    """Every instance as (path, parent definition, definition, body)."""
    bodies = {}
    found = []

    def index(node):
        if isinstance(node, dict):
            if node.get("kind") == "InstanceBody" and "addr" in node:
                bodies[str(node["addr"])] = node
            for value in node.values():
                index(value)
        elif isinstance(node, list):
            for value in node:
                index(value)

    def walk(node, path, parent):
        if isinstance(node, dict):
            if node.get("kind") == "GenerateBlock" and node.get("isUninstantiated"):
                return
            if node.get("kind") == "Instance":
                body = node["body"]
                if not isinstance(body, dict):
                    body = bodies.get(body.split()[0])
                    if body is None:
                        raise RuntimeError(f"no body for instance {path}.{node['name']}")
                name = definition_name(body)
                path = f"{path}.{node['name']}" if path else node["name"]
                found.append((path, parent, name, body))
                parent = name
            for value in node.values():
                walk(value, path, parent)
        elif isinstance(node, list):
            for value in node:
                walk(value, path, parent)

    index(tree)
    walk(tree, "", None)
    return found


def check_build(args, build, top, file_list, rows, problems):
    work = os.path.join(args.work, build)
    os.makedirs(work, exist_ok=True)

    # UNITS OF THE TOP
    tree = elaborate(args, top, file_list, {}, os.path.join(work, f"{top}.json"))
    units = {}
    for path, parent, name, body in instances(tree["design"]):
        if parent not in [top] + args.glue or name in args.glue:
            continue
        units.setdefault(name, []).append((path, parameters(body)))
    table_units = {unit for (row_build, unit) in rows if row_build == build}
    for name in sorted(set(units) - table_units):
        problems.append(f"{build} {name}: unit of {top} ({units[name][0][0]}) has no row")
    for name in sorted(table_units - set(units)):
        problems.append(f"{build} {name}: no instance of it under {top}")
    for name, found in sorted(units.items()):
        if any(params != found[0][1] for _, params in found[1:]):
            problems.append(f"{build} {name}: instances under {top} differ in their parameters")

    # EACH ROW ALONE
    def alone(unit):
        settings = rows[(build, unit)]
        try:
            tree = elaborate(args, unit, file_list, settings, os.path.join(work, f"{unit}.json"))
        except (RuntimeError, OSError, ValueError) as error:
            return str(error)
        tops = [body for _, parent, name, body in instances(tree["design"])
                if parent is None and name == unit]
        if len(tops) != 1:
            return f"elaboration of {unit} alone gave {len(tops)} tops named {unit}"
        return parameters(tops[0])

    checked = sorted(table_units & set(units))
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = dict(zip(checked, pool.map(alone, checked)))
    for unit in checked:
        settings = rows[(build, unit)]
        path, in_top = units[unit][0]
        from_table = results[unit]
        for name in sorted(settings):
            if name not in in_top:
                problems.append(f"{build} {unit} {name}: the table sets a parameter that "
                                f"{unit} does not have")
        if isinstance(from_table, str):
            problems.append(f"{build} {unit}: {from_table}")
            continue
        for name in sorted(set(from_table) | set(in_top)):
            if from_table.get(name) != in_top.get(name):
                problems.append(f"{build} {unit} {name}: the table gives {from_table.get(name)}, "
                                f"{path} has {in_top.get(name)}")
    return len(checked)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--table", required=True)
    parser.add_argument("--build", nargs=3, action="append", required=True,
                        metavar=("NAME", "TOP", "FILE_LIST"))
    parser.add_argument("--glue", action="append", default=[],
                        help="a module whose children are units and that is not laid out alone")
    parser.add_argument("--include", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--slang", default="slang")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    problems = []
    builds = {name: (top, file_list) for name, top, file_list in args.build}
    rows = read_table(args.table, builds, problems)
    checked = 0
    for build, (top, file_list) in builds.items():
        try:
            checked += check_build(args, build, top, file_list, rows, problems)
        except (RuntimeError, OSError, ValueError, KeyError, IndexError) as error:
            problems.append(f"{build}: {error}")

    for problem in problems:
        print(f"pnr-table: {problem}")
    if problems:
        print(f"pnr-table: FAIL ({len(problems)} problems, table {args.table})")
        return 1
    print(f"pnr-table: PASS ({checked} units of {', '.join(builds)} agree with their tops)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
