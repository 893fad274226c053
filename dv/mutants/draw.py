#!/usr/bin/env python3
"""Draw RTL lines for mutants and append them to the mutant table."""

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
HEADER = [
    "# Deliberate one-line RTL faults for mutation testing. Each row is a test bug planted on",
    "# purpose, applied only to a copy of the tree by run.sh and never to the working RTL.",
    "id\tfile\tline\told\tnew\ttest",
]
SEED_TEXT = "baikonur-tbr mutants"

CONTROL_WORDS = re.compile(
    r"\bif\b|\bcase\b|\?|==|!=|&&|\|\||_valid|_ready|state|_en\b|stall|full|empty|credit|"
    r"busy|done|last|first|count|ticket|grant|request|pending")
SKIP_START = re.compile(
    r"^\s*(//|module\b|endmodule|input\b|output\b|inout\b|logic\b|wire\b|reg\b|bit\b|int\b|"
    r"localparam\b|parameter\b|typedef\b|import\b|package\b|endpackage|function\b|endfunction|"
    r"task\b|endtask|generate|endgenerate|genvar\b|`|\.|\)|\(|end\b|begin\b|else\s*begin\s*$|"
    r"default:\s*;|always|assert|assume|cover|property|endproperty)")
NBA = re.compile(r"^(\s*[\w.\[\]:+\-*' ]+?)\s*<=\s*")
SIZED = re.compile(r"\b(\d+)'([dh])([0-9a-fA-F_]+)\b")
IDENT_R = re.compile(r"\b(\w+)_r\b")
IDENT_NXT = re.compile(r"\b(\w+)_nxt\b")


def unit_dirs():
    base = os.path.join(ROOT, "dv", "unit")
    return sorted(d for d in os.listdir(base) if os.path.isdir(os.path.join(base, d))) \
        if os.path.isdir(base) else []


def unit_of(path):
    """The unit whose testbench covers an RTL file, or None."""
    units = unit_dirs()
    rel = os.path.relpath(os.path.join(ROOT, path), ROOT)
    if rel.startswith("rtl/common/"):
        return "common" if "common" in units else None
    name = os.path.basename(rel)
    if not name.startswith("bkn_") or not name.endswith(".sv"):
        return None
    stem = name[4:-3]
    best = None
    for unit in units:
        if (stem == unit or stem.startswith(unit + "_")) and (best is None or len(unit) > len(best)):
            best = unit
    return best


def unit_tests(unit):
    path = os.path.join(ROOT, "dv", "unit", unit, "unit.mk")
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        return re.findall(r"^UNIT_TESTS\s*\+=\s*(\S+)", handle.read(), re.M)


def catching_test(unit, path):
    """The unit's test named after the file's block where there is one, else its first test."""
    tests = unit_tests(unit)
    stem = os.path.basename(path)[4:-3]
    for test in tests:
        if test.startswith(unit + "_") and test[len(unit) + 1:] in stem:
            return test
    return tests[0]


def rtl_files():
    files = []
    for folder in ("rtl", os.path.join("rtl", "common")):
        if not os.path.isdir(os.path.join(ROOT, folder)):
            continue
        for name in sorted(os.listdir(os.path.join(ROOT, folder))):
            if not name.endswith(".sv") or name.endswith("_pkg.sv") or name == "bkn_top.sv":
                continue
            files.append(os.path.join(folder, name))
    return files


def comparison_positions(text):
    """Offsets of < <= > >= used as comparisons, leaving out the NBA and shifts."""
    start = 0
    match = NBA.match(text)
    if match:
        start = match.end()
    positions = []
    index = start
    while index < len(text):
        two = text[index:index + 2]
        if two in ("<<", ">>"):
            index += 3 if text[index:index + 3] in ("<<<", ">>>") else 2
            continue
        if two in ("<=", ">="):
            positions.append((index, two))
            index += 2
            continue
        if text[index] in "<>" and text[index - 1:index] not in ("-", "=") and \
                text[index + 1:index + 2] != ">":
            positions.append((index, text[index]))
        index += 1
    return positions


def rhs_start(text):
    match = NBA.match(text)
    if match:
        return match.end()
    match = re.match(r"^\s*(assign\s+)?[\w.\[\]:+\-*' ]+?\s*=\s*", text)
    return match.end() if match and "==" not in text[:match.end()] else -1


def mutations(text, in_reset, file_text):
    """Every fault of the fixed operator list that applies to one line."""
    faults = []
    code = text.split("//")[0].rstrip()

    # Equality flipped
    for match in re.finditer(r"==|!=", code):
        other = "!=" if match.group() == "==" else "=="
        faults.append(("flip equality", code[:match.start()] + other + code[match.end():]))
        break

    # Comparison made strict or loose
    for index, op in comparison_positions(code):
        other = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[op]
        faults.append(("flip comparison", code[:index] + other + code[index + len(op):]))
        break

    # Logical operators swapped
    for match in re.finditer(r"&&|\|\|", code):
        other = "||" if match.group() == "&&" else "&&"
        faults.append(("swap && and ||", code[:match.start()] + other + code[match.end():]))
        break

    # Condition inverted
    match = re.search(r"\bif\s*\((.*)\)\s*(begin)?\s*$", code)
    if match:
        inner = match.group(1)
        faults.append(("invert condition",
                       code[:match.start(1)] + "!(" + inner + ")" + code[match.end(1):]))

    # Constant plus one
    start = max(rhs_start(code), 0)
    for match in SIZED.finditer(code, start):
        width, base, digits = int(match.group(1)), match.group(2), match.group(3).replace("_", "")
        value = int(digits, 16 if base == "h" else 10) + 1
        if value < (1 << width):
            literal = f"{width}'{base}{value:x}" if base == "h" else f"{width}'d{value}"
            faults.append(("constant plus one", code[:match.start()] + literal + code[match.end():]))
            break

    # Next-state value swapped for the register, or the reverse
    start = rhs_start(code)
    if start >= 0:
        rhs = code[start:]
        match = IDENT_NXT.search(rhs)
        if match and re.search(r"\b" + match.group(1) + r"_r\b", file_text):
            faults.append(("swap _nxt for _r", code[:start] + rhs[:match.start()] + match.group(1) +
                           "_r" + rhs[match.end():]))
        else:
            match = IDENT_R.search(rhs)
            if match and re.search(r"\b" + match.group(1) + r"_nxt\b", file_text):
                faults.append(("swap _r for _nxt", code[:start] + rhs[:match.start()] +
                               match.group(1) + "_nxt" + rhs[match.end():]))

    # Reset dropped: the register keeps its value
    match = NBA.match(code)
    if in_reset and match:
        target = match.group(1).strip()
        faults.append(("drop reset", code[:match.end()] + target + ";"))

    # Adder turned into subtractor
    for match in re.finditer(r"(?<=[\w)\]] )([+-])(?= [\w(])", code):
        other = "-" if match.group(1) == "+" else "+"
        faults.append(("swap + and -", code[:match.start(1)] + other + code[match.end(1):]))
        break

    # Bitwise and and or swapped
    for match in re.finditer(r"(?<= )([&|])(?= )", code):
        other = "|" if match.group(1) == "&" else "&"
        faults.append(("swap & and |", code[:match.start(1)] + other + code[match.end(1):]))
        break

    return [(name, new) for name, new in faults if new != code]


def candidates(files, taken):
    """Lines of the units that have a unit testbench, with their class and faults."""
    found = []
    for path in files:
        unit = unit_of(path)
        if unit is None or not unit_tests(unit):
            continue
        with open(os.path.join(ROOT, path)) as handle:
            lines = handle.read().split("\n")
        file_text = "\n".join(lines)
        in_assert = False
        reset_indent = None
        for number, text in enumerate(lines, start=1):
            stripped = text.strip()
            if stripped.startswith("`ifdef BKN_ASSERT"):
                in_assert = True
            if in_assert:
                if stripped.startswith("`endif"):
                    in_assert = False
                continue

            # Track the body of an if (!i_rst_n) branch by indentation
            indent = len(text) - len(text.lstrip())
            if reset_indent is not None and stripped and indent <= reset_indent:
                reset_indent = None
            if re.match(r"^\s*if\s*\(\s*!\s*i_rst_n\s*\)", text):
                reset_indent = indent
                continue
            in_reset = reset_indent is not None

            if not stripped or SKIP_START.match(text) or (path, number) in taken:
                continue
            if "\t" in text:
                continue
            faults = mutations(text, in_reset, file_text)
            if not faults:
                continue
            kind = "control" if (in_reset or CONTROL_WORDS.search(stripped)) else "data"
            choice = int(hashlib.sha256(f"{path}:{number}".encode()).hexdigest(), 16) % len(faults)
            name, new = faults[choice]
            indent_text = text[:indent]
            found.append((path, number, kind, stripped, new[len(indent_text):].strip(), name, unit))
    return found


def random_source(path):
    """A fixed byte stream for shuf, so that a draw can be repeated."""
    block = SEED_TEXT.encode()
    with open(path, "wb") as handle:
        for _ in range(65536):
            block = hashlib.sha256(block).digest()
            handle.write(block)


def shuffle(items, count, source):
    if count <= 0 or not items:
        return []
    with tempfile.NamedTemporaryFile("w", delete=False) as handle:
        handle.write("\n".join(str(index) for index in range(len(items))) + "\n")
        name = handle.name
    try:
        output = subprocess.run(["shuf", "-n", str(count), "--random-source=" + source, name],
                                check=True, capture_output=True, text=True).stdout
    finally:
        os.unlink(name)
    return [items[int(line)] for line in output.split()]


def read_table():
    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            for line in handle:
                line = line.rstrip("\n")
                if not line or line.startswith("#") or line.startswith("id\t"):
                    continue
                rows.append(line.split("\t"))
    return rows


def apply(path, number, old, new):
    """Replace one line of a copy of the tree, if it still reads as in the table."""
    with open(path) as handle:
        lines = handle.read().split("\n")
    text = lines[number - 1] if 0 < number <= len(lines) else ""
    if text.strip() != old:
        return 1
    lines[number - 1] = text[:len(text) - len(text.lstrip())] + new
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--count", type=int, default=0, help="rows to add")
    parser.add_argument("--list", action="store_true", help="print the candidate lines only")
    parser.add_argument("--unit-of", metavar="FILE", help="print the unit of an RTL file")
    parser.add_argument("--apply", nargs=4, metavar=("FILE", "LINE", "OLD", "NEW"),
                        help="apply one row to a copy of the tree")
    args = parser.parse_args()

    if args.apply:
        return apply(args.apply[0], int(args.apply[1]), args.apply[2], args.apply[3])

    if args.unit_of:
        print(unit_of(args.unit_of) or "")
        return 0

    rows = read_table()
    taken = {(row[1], int(row[2])) for row in rows if len(row) > 2}
    found = candidates(rtl_files(), taken)
    control = [item for item in found if item[2] == "control"]
    data = [item for item in found if item[2] == "data"]
    units = sorted({item[6] for item in found})
    print(f"draw: {len(control)} control and {len(data)} data lines in units {', '.join(units)}")
    if args.list:
        for item in found:
            print(f"{item[0]}:{item[1]}\t{item[2]}\t{item[5]}\t{item[3]}\t=>\t{item[4]}")
        return 0
    if args.count <= 0:
        print("draw: nothing to add (use --count N)")
        return 0

    with tempfile.NamedTemporaryFile(delete=False) as handle:
        source = handle.name
    try:
        random_source(source)
        wanted_control = (args.count + 1) // 2
        picked = shuffle(control, wanted_control, source)
        picked += shuffle(data, args.count - len(picked), source)
    finally:
        os.unlink(source)

    next_id = 1 + max([int(row[0][1:]) for row in rows if row[0][1:].isdigit()] or [0])
    new_rows = []
    for path, number, kind, old, new, name, unit in sorted(picked, key=lambda item: (item[0], item[1])):
        test = catching_test(unit, path)
        new_rows.append([f"M{next_id:02d}", path, str(number), old, new, test])
        print(f"draw: M{next_id:02d} {path}:{number} ({kind}, {name}) caught by {test}")
        next_id += 1

    exists = os.path.exists(TABLE)
    with open(TABLE, "a") as handle:
        if not exists:
            handle.write("\n".join(HEADER) + "\n")
        for row in new_rows:
            handle.write("\t".join(row) + "\n")
    print(f"draw: {len(new_rows)} rows added to {os.path.relpath(TABLE, ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
