#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run import apply_row, read_table  # noqa: E402

TIMEOUT_S = 600


def file_list(root, path):
    """Returns the Verilog files of a .f list, as absolute paths."""
    files = []
    with open(os.path.join(root, path)) as handle:
        for line in handle:
            line = line.split("//")[0].strip()
            if line and not line.startswith(("+", "-")):
                files.append(os.path.join(root, line))
    return files


def top_module(path):
    with open(path) as handle:
        match = re.search(r"^\s*module\s+(\w+)", handle.read(), re.MULTILINE)
    return match.group(1)


def script(files, include, top, unit=None):
    """Reads one side. With a unit file the other files are black boxes and arrays become flops."""
    if unit is None:
        return "\n".join([f"read_verilog -sv -I{include} {name}" for name in files] + [f"prep -top {top}", ""])
    others = " ".join(name for name in files if name != unit)
    return "\n".join([f"read_verilog -sv -I{include} -lib {others}", f"read_verilog -sv -I{include} {unit}",
                      f"prep -top {top}", "memory_map", "opt_clean", ""])


def reset_values(path, source):
    """Lists the asynchronous reset value of every register in an elaborated design."""
    values = []
    with open(path) as handle:
        cell = {}
        for line in handle:
            words = line.split()
            if words[:1] == ["cell"]:
                cell = {}
            elif words[:2] == ["parameter", "\\ARST_VALUE"]:
                cell["value"] = words[2]
            elif words[:2] == ["connect", "\\Q"]:
                cell["q"] = " ".join(words[2:]).replace(source, "UNIT")
            elif words[:1] == ["end"] and "value" in cell:
                values.append((cell.get("q", ""), cell["value"]))
                cell = {}
    return sorted(values)


def prove(root, work, row, files, include, reduced=False):
    """Proves the mutated unit equal to the original with eqy and returns the verdict."""
    folder = os.path.join(work, row["id"])
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    original = os.path.join(root, row["file"])
    mutated = os.path.join(folder, os.path.basename(row["file"]))
    shutil.copy(original, mutated)
    problem = apply_row(folder, dict(row, file=os.path.basename(row["file"])))
    if problem:
        return problem
    top = top_module(original)
    gate_files = [mutated if name == original else name for name in files]
    config = os.path.join(folder, "mutant.eqy")
    with open(config, "w") as handle:
        if reduced:
            handle.write("[gold]\n" + script(files, include, top, original) + "\n")
            handle.write("[gate]\n" + script(gate_files, include, top, mutated) + "\n")
        else:
            handle.write("[gold]\n" + script(files, include, top) + "\n")
            handle.write("[gate]\n" + script(gate_files, include, top) + "\n")
        handle.write("[strategy sat]\nuse sat\ndepth 5\n")
    log = os.path.join(folder, "eqy.log")
    try:
        result = subprocess.run(["eqy", "-f", config, "-d", os.path.join(folder, "eqy")], cwd=folder,
                                capture_output=True, text=True, timeout=TIMEOUT_S, check=False)
    except subprocess.TimeoutExpired:
        return "time-out"
    with open(log, "w") as handle:
        handle.write(result.stdout + result.stderr)
    if result.returncode != 0 or "Successfully proved designs equivalent" not in result.stdout:
        return f"not proved (exit {result.returncode}, log {log})"
    # The proof matches registers by name and does not compare their reset
    # values, so those are compared here on the designs that it read.
    folder_eqy = os.path.join(folder, "eqy")
    try:
        gold = reset_values(os.path.join(folder_eqy, "gold.il"), original)
        gate = reset_values(os.path.join(folder_eqy, "gate.il"), mutated)
    except OSError as error:
        return f"not proved (no elaborated design: {error})"
    if not gold or gold != gate:
        return f"not proved (reset values differ, log {log})"
    return "equivalent"


def sby_files(config):
    """Lists the names in the [files] section of an sby file."""
    names, inside = [], False
    with open(config) as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("["):
                inside = line == "[files]"
            elif inside and line:
                names.append(line)
    return names


def prove_miter(root, work, row, files, include, miter_dir):
    """Proves the mutated unit equal to the original with the unit's miter, which holds the
    environment's rules as assumptions, and returns the verdict."""
    folder = os.path.join(work, row["id"])
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    original = os.path.join(root, row["file"])
    top = top_module(original)
    config = os.path.join(root, miter_dir, f"{top}_miter.sby")
    harness = os.path.join(root, miter_dir, f"{top}_miter.sv")
    if not os.path.exists(config) or not os.path.exists(harness):
        return f"not proved (no miter for {top})"
    mutated = os.path.join(folder, os.path.basename(row["file"]))
    shutil.copy(original, mutated)
    problem = apply_row(folder, dict(row, file=os.path.basename(row["file"])))
    if problem:
        return problem
    with open(mutated) as handle:
        text = handle.read()
    os.remove(mutated)
    text = re.sub(rf"^(\s*module\s+){top}\b", rf"\g<1>{top}_mutant", text, count=1, flags=re.MULTILINE)
    with open(os.path.join(folder, f"{top}_mutant.v"), "w") as handle:
        handle.write(text)
    sources = {os.path.basename(name): name for name in files}
    sources.update({name: os.path.join(include, name) for name in os.listdir(include)})
    sources[os.path.basename(harness)] = harness
    for name in sby_files(config):
        if name == f"{top}_mutant.v":
            continue
        if name not in sources:
            return f"not proved (no source for {name})"
        shutil.copy(sources[name], os.path.join(folder, name))
    shutil.copy(config, folder)
    log = os.path.join(folder, "sby.log")
    try:
        result = subprocess.run(["sby", "-f", "-d", "proof", os.path.basename(config)], cwd=folder,
                                capture_output=True, text=True, timeout=TIMEOUT_S, check=False)
    except subprocess.TimeoutExpired:
        return "time-out"
    with open(log, "w") as handle:
        handle.write(result.stdout + result.stderr)
    if not os.path.exists(os.path.join(folder, "proof", "PASS")):
        return f"not proved (exit {result.returncode}, log {log})"
    return "equivalent"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--root", default=".")
    parser.add_argument("--work", required=True)
    parser.add_argument("--files", default="rtl/ldm_lq.f,rtl/ldm_lb.f,rtl/ldm_fp32.f",
                        help="file lists, comma separated; a row takes the first that holds its file")
    parser.add_argument("--include", default="rtl/include")
    parser.add_argument("--reduced", default="", help="rows proved on the unit's own logic, comma separated")
    parser.add_argument("--miter", default="", help="rows proved by the unit's miter, comma separated")
    parser.add_argument("--miter-dir", default="dv/mutants/miter")
    parser.add_argument("ids", nargs="+")
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    work = os.path.abspath(args.work)
    os.makedirs(work, exist_ok=True)
    lists = [file_list(root, path) for path in args.files.split(",")]
    include = os.path.join(root, args.include)
    verdicts = []
    for row in read_table(args.table):
        if row["id"] in args.ids:
            files = next((names for names in lists if os.path.join(root, row["file"]) in names), None)
            if files is None:
                verdict = "not proved (no file list holds the row's file)"
            elif row["id"] in args.miter.split(","):
                verdict = prove_miter(root, work, row, files, include, args.miter_dir)
            else:
                verdict = prove(root, work, row, files, include, row["id"] in args.reduced.split(","))
            verdicts.append(verdict)
            print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {verdict}")
            sys.stdout.flush()
    return 0 if verdicts and all(verdict == "equivalent" for verdict in verdicts) else 1


if __name__ == "__main__":
    sys.exit(main())
