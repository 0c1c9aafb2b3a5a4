#!/usr/bin/env python3
import argparse
import hashlib
import os
import re
import subprocess
import sys

COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test"]

DECLARATION = re.compile(
    r"^(input|output|inout|wire|reg|logic|integer|genvar|localparam|parameter|module|endmodule|function|"
    r"endfunction|task|endtask|generate|endgenerate|begin|end|endcase|else|`\w+)\b")
SKIP = re.compile(r"\b(assert|assume|cover|property|endproperty|sequence|\$display|\$error|\$fatal)\b")
CONNECTION = re.compile(r"^\.\w+\s*\(")
LOOP = re.compile(r"^(for\s*\(|localparam\b|parameter\b)")
CONTROL_NAME = re.compile(
    r"(valid|ready|state|busy|last|err|full|empty|free|sel|_en\b|enable|go|done|stall|hold|ptr|count|cnt|"
    r"req|ack|grant|slot|pend|owner|issue|wait|block|hit)", re.IGNORECASE)


def strip_comment(text, in_block):
    """Returns the code of a line without comments, and the block-comment state after it."""
    code = ""
    i = 0
    while i < len(text):
        if in_block:
            end = text.find("*/", i)
            if end < 0:
                return code, True
            i = end + 2
            in_block = False
            continue
        if text.startswith("//", i):
            break
        if text.startswith("/*", i):
            in_block = True
            i += 2
            continue
        code += text[i]
        i += 1
    return code, in_block


def assignment_split(code):
    """Splits a statement into its target and its expression, at = or <=."""
    match = re.match(r"^(\s*(?:assign\s+)?[\w\[\]:+\-.{}, ]+?)\s*(<=|=)(?!=)\s*(.*)$", code)
    if not match:
        return None
    return match.group(1), match.group(2), match.group(3)


def condition_span(code):
    """Returns the span inside the parentheses of an if, or None."""
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    depth = 1
    for index in range(match.end(), len(code)):
        depth += {"(": 1, ")": -1}.get(code[index], 0)
        if depth == 0:
            return match.end(), index
    return None


# OPERATORS
# Each takes the code of a line and returns the mutated code or None.

def op_invert_condition(code):
    span = condition_span(code)
    if span:
        start, end = span
        return code[:start] + "!(" + code[start:end] + ")" + code[end:]
    match = re.search(r"=\s*([^?;=]+?)\s*\?", code)
    if match and "<=" not in match.group(1):
        start, end = match.span(1)
        return code[:start] + "!(" + code[start:end] + ")" + code[end:]
    return None


def op_swap_equality(code):
    for old, new in (("==", "!="), ("!=", "==")):
        index = code.find(old)
        if index >= 0 and code[index - 1:index] not in "=!<>" and code[index + 2:index + 3] != "=":
            return code[:index] + new + code[index + 2:]
    return None


def op_swap_less(code):
    span = condition_span(code)
    parts = assignment_split(code)
    if span:
        head, body, tail = code[:span[0]], code[span[0]:span[1]], code[span[1]:]
    elif parts:
        head, body, tail = parts[0] + " " + parts[1] + " ", parts[2], ""
    else:
        return None
    for pattern, new in ((r"(?<![<=!>])<(?![<=])", "<="), (r"(?<![<>])<=", "<"),
                         (r"(?<![>=!<-])>(?![>=])", ">="), (r"(?<![<>])>=", ">")):
        match = re.search(pattern, body)
        if match:
            return head + body[:match.start()] + new + body[match.end():] + tail
    return None


def op_and_or(code):
    for old, new in (("&&", "||"), ("||", "&&")):
        if old in code:
            return code.replace(old, new, 1)
    match = re.search(r"(?<![&|~^(])\s&\s(?!&)", code)
    if match:
        return code[:match.start()] + " | " + code[match.end():]
    match = re.search(r"(?<![&|~^(])\s\|\s(?!\|)", code)
    if match:
        return code[:match.start()] + " & " + code[match.end():]
    return None


def op_constant(code):
    parts = assignment_split(code)
    if parts is None and not re.search(r"\b(if|case)\b", code):
        return None
    offset = 0 if parts is None else len(code) - len(parts[2])
    body = code[offset:]
    for match in re.finditer(r"\b(\d+)'([dhb])([0-9a-fA-F_]+)\b|(?<!['\w])(\d+)\b", body):
        if match.group(1):
            base = {"d": 10, "h": 16, "b": 2}[match.group(2)]
            value = int(match.group(3).replace("_", ""), base)
            width = int(match.group(1))
            new_value = (value + 1) % (1 << width) if value + 1 < (1 << width) else value - 1
            digits = {10: str(new_value), 16: format(new_value, "x"), 2: format(new_value, "b")}[base]
            text = f"{match.group(1)}'{match.group(2)}{digits}"
        else:
            text = str(int(match.group(4)) + 1)
        return code[:offset + match.start()] + text + code[offset + match.end():]
    return None


def op_drop_term(code):
    match = re.search(r"\s[+-]\s+(\([^()]*\)|[\w'.]+(\[[^\]]*\])?)", code)
    if not match:
        return None
    return code[:match.start()] + code[match.end():]


def op_stuck(code):
    parts = assignment_split(code)
    if parts is None or not re.search(r"(valid|ready)", parts[0], re.IGNORECASE):
        return None
    body = parts[2].rstrip()
    if not body.endswith(";"):
        return None
    value = "1'b0" if body.strip() not in ("1'b0", "1'b0;") else "1'b1"
    return f"{parts[0]} {parts[1]} {value};"


def op_swap_case_label(code, context):
    match = re.match(r"^(\s*)([\w']+(?:\s*,\s*[\w']+)*)\s*:(?!:)", code)
    if not match or match.group(2) == "default" or context is None:
        return None
    other = context.get("next_label")
    if not other or other == match.group(2):
        return None
    return code[:match.start(2)] + other + code[match.end(2):]


OPERATORS = [
    ("invert_condition", op_invert_condition),
    ("swap_equality", op_swap_equality),
    ("swap_less", op_swap_less),
    ("and_or", op_and_or),
    ("constant", op_constant),
    ("drop_term", op_drop_term),
    ("stuck", op_stuck),
    ("swap_case_label", None),
]


def case_labels(lines):
    """Maps each case item line to the label of the next item of its case."""
    labels = {}
    stack = []
    for number, text in enumerate(lines, start=1):
        code = text.split("//")[0]
        if re.search(r"\bcase[zx]?\s*\(", code):
            stack.append([])
            continue
        if re.search(r"\bendcase\b", code) and stack:
            items = stack.pop()
            for index, (line, _) in enumerate(items):
                if len(items) > 1:
                    labels[line] = items[(index + 1) % len(items)][1]
            continue
        match = re.match(r"^\s*([\w']+(?:\s*,\s*[\w']+)*)\s*:(?!:)", code)
        if stack and match and match.group(1) != "default":
            stack[-1].append((number, match.group(1)))
    return labels


def classify(code, operator):
    if operator in ("invert_condition", "swap_equality", "swap_less", "stuck", "swap_case_label"):
        return "control"
    if re.search(r"\b(if|case)\b|\?", code):
        return "control"
    parts = assignment_split(code)
    if parts and CONTROL_NAME.search(parts[0]):
        return "control"
    return "data"


def candidates(path):
    with open(path) as handle:
        lines = handle.read().split("\n")
    labels = case_labels(lines)
    in_block = False
    found = []
    for number, text in enumerate(lines, start=1):
        code, in_block = strip_comment(text, in_block)
        stripped = code.strip()
        if not stripped or SKIP.search(stripped) or CONNECTION.match(stripped) or LOOP.match(stripped):
            continue
        if DECLARATION.match(stripped) and "=" not in stripped.replace("<=", ""):
            continue
        if "\t" in text:
            continue
        found.append((number, text, code, labels.get(number)))
    return found


def changed_lines(root, commit, name):
    """Returns the numbers of the lines added or changed since the commit, from git diff -U0."""
    result = subprocess.run(["git", "diff", "-U0", commit, "--", name], cwd=root, capture_output=True,
                            text=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result, re.MULTILINE):
        start = int(match.group(1))
        count = 1 if match.group(2) is None else int(match.group(2))
        numbers.update(range(start, start + count))
    return numbers


def mutations(code, label):
    result = []
    for name, operator in OPERATORS:
        if name == "swap_case_label":
            new = op_swap_case_label(code, {"next_label": label})
        else:
            new = operator(code)
        if new is not None and new.strip() != code.strip():
            result.append((name, new))
    return result


def random_source(seed, path, size=1 << 20):
    """Writes a byte stream fixed by the seed, for shuf's --random-source."""
    with open(path, "wb") as handle:
        counter = 0
        written = 0
        while written < size:
            block = hashlib.sha256(f"{seed}:{counter}".encode()).digest()
            handle.write(block)
            written += len(block)
            counter += 1


def read_table(path):
    rows = []
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle.read().splitlines()[1:]:
                if line.strip():
                    rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--test", required=True, help="catching test written into every new row")
    parser.add_argument("--control", type=int, default=0, help="rows on control logic")
    parser.add_argument("--data", type=int, default=0, help="rows on data logic")
    parser.add_argument("--seed", default="1")
    parser.add_argument("--work", required=True, help="folder for the random source")
    parser.add_argument("--root", default=".", help="tree the file names are relative to")
    parser.add_argument("--since", help="draw only lines added or changed since this commit")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    rows = read_table(args.table)
    used = {(row["file"], row["line"]) for row in rows}

    pool = []
    for name in sorted(args.files):
        changed = changed_lines(args.root, args.since, name) if args.since else None
        for number, text, code, label in candidates(os.path.join(args.root, name)):
            if changed is not None and number not in changed:
                continue
            if (name, str(number)) not in used and mutations(code, label):
                pool.append(f"{name}:{number}")
    if not pool:
        print("no line left to draw", file=sys.stderr)
        return 1

    os.makedirs(args.work, exist_ok=True)
    source = os.path.join(args.work, f"random_source.{args.seed}")
    random_source(args.seed, source)
    drawn = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(pool) + "\n",
                           capture_output=True, text=True, check=True).stdout.split()

    want = {"control": args.control, "data": args.data}
    next_id = 1 + max([int(row["id"].lstrip("M")) for row in rows] or [0])
    new_rows = []
    for entry in drawn:
        if want["control"] == 0 and want["data"] == 0:
            break
        name, number = entry.rsplit(":", 1)
        for line_number, text, code, label in candidates(os.path.join(args.root, name)):
            if str(line_number) != number:
                continue
            options = mutations(code, label)
            digest = hashlib.sha256(f"{args.seed}:{entry}".encode()).digest()
            operator, new_code = options[digest[0] % len(options)]
            kind = classify(code, operator)
            if want[kind] == 0:
                break
            want[kind] -= 1
            comment = text[len(code):]
            old = text.strip()
            new = (new_code.rstrip() + comment).strip()
            new_rows.append({"id": f"M{next_id:02d}", "unit": args.unit, "file": name, "line": number,
                             "class": kind, "old": old, "new": new, "test": args.test})
            next_id += 1
            break

    if want["control"] or want["data"]:
        print(f"pool ran out: {want['control']} control and {want['data']} data rows missing", file=sys.stderr)

    exists = os.path.exists(args.table) and os.path.getsize(args.table) > 0
    with open(args.table, "a") as handle:
        if not exists:
            handle.write("\t".join(COLUMNS) + "\n")
        for row in new_rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
    for row in new_rows:
        print("\t".join(row[column] for column in COLUMNS))
    return 0 if not (want["control"] or want["data"]) else 1


if __name__ == "__main__":
    sys.exit(main())
