#!/usr/bin/env python3
"""Check the unit table and the top-level port groups of the layout against the elaborated tops."""

import argparse
import fnmatch
import json
import os
import re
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


def index_bodies(tree):
    bodies = {}

    def index(node):
        if isinstance(node, dict):
            if node.get("kind") == "InstanceBody" and "addr" in node:
                bodies[str(node["addr"])] = node
            for value in node.values():
                index(value)
        elif isinstance(node, list):
            for value in node:
                index(value)

    index(tree)
    return bodies


def instance_body(node, bodies):
    body = node["body"]
    if not isinstance(body, dict):
        body = bodies.get(body.split()[0])
        if body is None:
            raise RuntimeError(f"no body for instance {node['name']}")
    return body


def instances(tree, bodies):
    """Every instance as (path, parent definition, definition, body)."""
    found = []

    def walk(node, path, parent):
        if isinstance(node, dict):
            if node.get("kind") == "GenerateBlock" and node.get("isUninstantiated"):
                return
            if node.get("kind") == "Instance":
                body = instance_body(node, bodies)
                name = definition_name(body)
                path = f"{path}.{node['name']}" if path else node["name"]
                found.append((path, parent, name, body))
                parent = name
            for value in node.values():
                walk(value, path, parent)
        elif isinstance(node, list):
            for value in node:
                walk(value, path, parent)

    walk(tree, "", None)
    return found


def ports(body):
    return [member for member in body.get("members", [])
            if isinstance(member, dict) and member.get("kind") == "Port"]


def symbol_address(text):
    return text.split()[0]


def whole_port(expr):
    """The net that a connection names whole, or None."""
    if expr.get("kind") == "Assignment" and expr.get("right", {}).get("kind") == "EmptyArgument":
        expr = expr["left"]
    if expr.get("kind") == "NamedValue":
        return symbol_address(expr["symbol"])
    return None


def top_wiring(top_body, bodies, glue):
    """Unit ports wired whole to a top port, through glue ports only, and
    every other use of a top port in the glue."""
    wired = {}
    glue_uses = []

    def visit(body, carried, where):
        def walk(node):
            if isinstance(node, dict):
                if node.get("kind") == "GenerateBlock" and node.get("isUninstantiated"):
                    return
                if node.get("kind") == "Instance":
                    child = instance_body(node, bodies)
                    name = definition_name(child)
                    inner = {}
                    for connection in node.get("connections", []):
                        expr = connection.get("expr")
                        if expr is None:
                            continue
                        net = whole_port(expr)
                        if net not in carried:
                            walk(expr)
                            continue
                        port = connection["port"]
                        if name in glue:
                            inner[symbol_address(port["internalSymbol"])] = carried[net]
                        else:
                            wired.setdefault((name, port["name"]), set()).add(carried[net])
                    if name in glue:
                        visit(child, inner, f"{where}.{node['name']}")
                    return
                if node.get("kind") == "NamedValue" and symbol_address(node["symbol"]) in carried:
                    glue_uses.append((carried[symbol_address(node["symbol"])], where))
                for value in node.values():
                    walk(value)
            elif isinstance(node, list):
                for value in node:
                    walk(value)

        for member in body.get("members", []):
            if isinstance(member, dict) and member.get("kind") != "Port":
                walk(member)

    top_nets = {symbol_address(port["internalSymbol"]): port["name"] for port in ports(top_body)}
    visit(top_body, top_nets, definition_name(top_body))
    return wired, glue_uses


# PORT GROUPS OF THE CONSTRAINTS
# Both files name their groups in plain Tcl, read here by pattern.
def sdc_text(path):
    with open(path, encoding="utf-8") as handle:
        return "\n".join(line.split("#")[0] for line in handle)


def top_constraints(path):
    """Clock ports, ports under a false path, and each group's ports and delays."""
    text = sdc_text(path)
    clocks = set()
    for names in re.findall(r"create_clock\b.*\[get_ports\s+\{?([^\]}]*)\}?\]", text):
        clocks.update(names.split())
    groups = {name: names.split() for name, names in
              re.findall(r"^set\s+(\w+)\s+\[get_ports\s+\{([^}]*)\}\]", text, re.M)}
    false_paths = set(re.findall(r"set_false_path\s+-from\s+\$(\w+)", text))
    delays = {}
    pattern = (r"^set_(input|output)_delay\s+-clock\s+clk\s+-(max|min)\s+"
               r"(?:\[expr\s+\{([-\d.]+)\s*\*\s*\$period\}\]|(-?[\d.]+))\s+\$(\w+)\s*$")
    for direction, limit, share, value, group in re.findall(pattern, text, re.M):
        entry = delays.setdefault(group, {"direction": direction})
        entry[limit] = float(share if limit == "max" else value)
        if entry["direction"] != direction:
            entry["direction"] = "both"
    return clocks, groups, false_paths, delays


def unit_constraints(path):
    """Clock ports and the top-level groups: their ports, direction and delays."""
    text = sdc_text(path)
    clocks = set()
    for names in re.findall(r"create_clock\b.*\[get_ports\s+(?:-quiet\s+)?\{([^}]*)\}\]", text):
        clocks.update(names.split())
    lists = dict(re.findall(r"^set\s+(\w+)\s+\{([^}]*)\}", text, re.M))
    table = lists.get("top_delays", "").split()
    if not table or len(table) % 4:
        raise ValueError(f"{path}: no table top_delays of group, direction, maximum and minimum")
    groups = {}
    for index in range(0, len(table), 4):
        group, direction, share, value = table[index:index + 4]
        if group not in lists:
            raise ValueError(f"{path}: group {group} of top_delays lists no ports")
        groups[group] = {"ports": lists[group].split(), "direction": direction,
                         "max": float(share), "min": float(value)}
    listed_in = {}
    for group, entry in groups.items():
        for name in entry["ports"]:
            if name in listed_in:
                raise ValueError(f"{path}: {name} is listed in {listed_in[name]} and {group}")
            listed_in[name] = group
    return clocks, groups, listed_in


def check_top_ports(build, top_body, bodies, glue, unit_ports, top_sdc, unit_sdc, listed, problems):
    """Every unit port wired straight to a top port is listed in the group of
    that top port, every listed port that a unit has is so wired, and each
    group in use has the delays of the top's group."""
    unit_clocks, groups, listed_in = unit_sdc
    top_clocks, top_groups, false_paths, top_delays = top_constraints(top_sdc)
    wired, glue_uses = top_wiring(top_body, bodies, glue)
    exempt = set(top_clocks)
    for group in false_paths:
        exempt.update(top_groups.get(group, []))

    def top_group(port):
        found = [group for group, patterns in top_groups.items()
                 if any(fnmatch.fnmatchcase(port, pattern) for pattern in patterns)]
        return found[0] if len(found) == 1 else None

    used = set()
    for (unit, port), top_ports in sorted(wired.items()):
        for top_port in sorted(top_ports):
            if top_port in top_clocks:
                if port not in unit_clocks:
                    problems.append(f"{build} {unit}.{port}: takes the clock {top_port} "
                                    f"but is no clock of unit.sdc")
                continue
            group = top_group(top_port)
            if group is None:
                problems.append(f"{build} {unit}.{port}: top port {top_port} is in no single "
                                f"port group of {top_sdc}")
            elif listed_in.get(port) != group:
                problems.append(f"{build} {unit}.{port}: wired to {top_port} of group {group}, "
                                f"but unit.sdc does not list it in {group}")
            else:
                listed.add((group, port))
                used.add(group)
    for top_port, where in sorted(set(glue_uses)):
        if top_port not in exempt:
            problems.append(f"{build} {top_port}: used by the glue in {where}, not wired "
                            f"straight to a unit port")

    for unit, names in sorted(unit_ports.items()):
        for port in sorted(names & set(listed_in)):
            if (unit, port) not in wired:
                problems.append(f"{build} {unit}.{port}: listed in {listed_in[port]} of "
                                f"unit.sdc, but not wired straight to a top port")

    for group in sorted(used):
        for key in ("direction", "max", "min"):
            top_value = top_delays.get(group, {}).get(key)
            if top_value != groups[group][key]:
                problems.append(f"{build} {group}: unit.sdc gives {key} {groups[group][key]}, "
                                f"{top_sdc} gives {top_value}")


def check_build(args, build, top, file_list, top_sdc, unit_sdc, rows, listed, problems):
    work = os.path.join(args.work, build)
    os.makedirs(work, exist_ok=True)

    # UNITS OF THE TOP
    tree = elaborate(args, top, file_list, {}, os.path.join(work, f"{top}.json"))
    bodies = index_bodies(tree["design"])
    units = {}
    unit_ports = {}
    top_bodies = []
    for path, parent, name, body in instances(tree["design"], bodies):
        if parent is None and name == top:
            top_bodies.append(body)
        if parent not in [top] + args.glue or name in args.glue:
            continue
        units.setdefault(name, []).append((path, parameters(body)))
        unit_ports.setdefault(name, set()).update(port["name"] for port in ports(body))
    table_units = {unit for (row_build, unit) in rows if row_build == build}
    for name in sorted(set(units) - table_units):
        problems.append(f"{build} {name}: unit of {top} ({units[name][0][0]}) has no row")
    for name in sorted(table_units - set(units)):
        problems.append(f"{build} {name}: no instance of it under {top}")
    for name, found in sorted(units.items()):
        if any(params != found[0][1] for _, params in found[1:]):
            problems.append(f"{build} {name}: instances under {top} differ in their parameters")

    # TOP-LEVEL PORTS
    if len(top_bodies) != 1:
        raise RuntimeError(f"elaboration of {top} gave {len(top_bodies)} tops named {top}")
    if unit_sdc is not None:
        check_top_ports(build, top_bodies[0], bodies, args.glue, unit_ports, top_sdc,
                        unit_sdc, listed, problems)

    # EACH ROW ALONE
    def alone(unit):
        settings = rows[(build, unit)]
        try:
            tree = elaborate(args, unit, file_list, settings, os.path.join(work, f"{unit}.json"))
        except (RuntimeError, OSError, ValueError) as error:
            return str(error)
        tops = [body for _, parent, name, body in instances(tree["design"],
                                                             index_bodies(tree["design"]))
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
    parser.add_argument("--build", nargs=4, action="append", required=True,
                        metavar=("NAME", "TOP", "FILE_LIST", "SDC"))
    parser.add_argument("--unit-sdc", required=True,
                        help="the unit constraints, whose top-level groups are checked")
    parser.add_argument("--glue", action="append", default=[],
                        help="a module whose children are units and that is not laid out alone")
    parser.add_argument("--include", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--slang", default="slang")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    problems = []
    builds = {name: (top, file_list, sdc) for name, top, file_list, sdc in args.build}
    rows = read_table(args.table, builds, problems)
    try:
        unit_sdc = unit_constraints(args.unit_sdc)
    except (OSError, ValueError) as error:
        problems.append(str(error))
        unit_sdc = None
    checked = 0
    listed = set()
    for build, (top, file_list, sdc) in builds.items():
        try:
            checked += check_build(args, build, top, file_list, sdc, unit_sdc, rows, listed,
                                   problems)
        except (RuntimeError, OSError, ValueError, KeyError, IndexError) as error:
            problems.append(f"{build}: {error}")

    # A listed port must be wired to a top port of its group in some build.
    groups = unit_sdc[1] if unit_sdc is not None else {}
    for group, entry in sorted(groups.items()):
        for port in entry["ports"]:
            if (group, port) not in listed:
                problems.append(f"unit.sdc: {port} of {group} is wired straight to a top "
                                f"port of that group in no build")

    for problem in problems:
        print(f"pnr-table: {problem}")
    if problems:
        print(f"pnr-table: FAIL ({len(problems)} problems, table {args.table})")
        return 1
    print(f"pnr-table: PASS ({checked} units of {', '.join(builds)} agree with their tops; "
          f"the {len(groups)} top-level groups of unit.sdc, {len(listed)} port names, agree "
          f"with the tops' wiring and delays)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
