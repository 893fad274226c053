#!/usr/bin/env python3
"""Coverage of rtl/ and of the test plan's cover points over the tests run with coverage"""

import argparse
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
COVERAGE_DIR = os.path.join(ROOT, "build", "coverage")
RESULTS_DIR = os.path.join(ROOT, "build", "results")
EXCLUSIONS = os.path.join(ROOT, "dv", "coverage_exclusions.txt")
COVER_FILE = "dv/tb/bkn_tb_cover.sv"
THRESHOLD = 90.0

# Units of rtl/, by file name prefix after bkn_
UNITS = ["bin_setup", "blend", "cmdq", "hiz", "list_reader", "list_writer", "mem_port",
         "quad_dispatch", "quad_order", "raster", "regs", "resolve_store", "tile_buffer",
         "tile_load", "tile_overlap", "tile_sched", "tri_setup", "zs", "top"]
UNIT_ALIASES = {"bin_cross": "bin_setup", "pkg": "top"}

# Line points that open one arm of a decision
ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


def unit_of(path):
    if path.startswith("rtl/common/"):
        return "common"
    stem = os.path.basename(path)
    stem = stem[4:-3] if stem.startswith("bkn_") and stem.endswith(".sv") else stem
    if stem in UNIT_ALIASES:
        return UNIT_ALIASES[stem]
    best = None
    for unit in UNITS:
        if (stem == unit or stem.startswith(unit + "_")) and (best is None or len(unit) > len(best)):
            best = unit
    return best or stem


def read_points(path):
    """Verilator coverage points as (fields, count), fields split on its separators."""
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="latin-1") as handle:
        for line in handle:
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = pattern.match(line)
            if not match:
                raise ValueError(f"{path}: unparsed line: {line[:80]}")
            fields = {}
            for item in match.group(1).split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


def read_exclusions():
    """Exclusions as (file, first, last, reason); a line without a reason is an error."""
    exclusions = []
    errors = []
    if not os.path.exists(EXCLUSIONS):
        return exclusions, [f"{EXCLUSIONS} missing"]
    with open(EXCLUSIONS) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            match = re.match(r"^(rtl/\S+?)(?::(\d+)(?:-(\d+))?)?\s+(\S.*)$", line)
            if not match:
                errors.append(f"coverage_exclusions.txt:{number}: needs a file, optional lines and a reason")
                continue
            first = int(match.group(2)) if match.group(2) else 0
            last = int(match.group(3)) if match.group(3) else (first if first else 10**9)
            exclusions.append((match.group(1), first, last, match.group(4)))
    return exclusions, errors


def planned_cover_points():
    """Cover property labels and covergroup bins written in the cover file."""
    planned = set()
    module = group = point = None
    with open(os.path.join(ROOT, COVER_FILE)) as handle:
        for line in handle:
            match = re.match(r"^module (\w+)", line)
            if match:
                module = match.group(1)
            match = re.match(r"^\s*covergroup (\w+)", line)
            if match:
                group = match.group(1)
            match = re.match(r"^\s*(\w+): coverpoint", line)
            if match:
                point = match.group(1)
            match = re.match(r"^\s*bins (\w+) =", line)
            if match:
                planned.add(f"{group}.{point}.{match.group(1)}")
            match = re.match(r"^\s*(c_\w+) :$", line)
            if match:
                planned.add(f"{module}.{match.group(1)}")
    return planned


def write_result(name, passed):
    with open(os.path.join(RESULTS_DIR, name + ".result"), "w") as handle:
        handle.write("PASS\n" if passed else "FAIL\n")


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--partial", action="store_true",
                        help="report only the units and cover points that the runs reached")
    parser.add_argument("--missed", metavar="UNIT", help="list the points of UNIT that no run reached")
    options = parser.parse_args()
    os.makedirs(RESULTS_DIR, exist_ok=True)
    failures = []

    # Merge the runs
    runs = sorted(glob.glob(os.path.join(COVERAGE_DIR, "*.dat")))
    runs = [run for run in runs if not run.endswith("/merged.dat")]
    merged = os.path.join(COVERAGE_DIR, "merged.dat")
    print(f"coverage: merging {len(runs)} runs")
    if not runs:
        print("coverage: no coverage data in build/coverage, run the tests with VTEST_COVERAGE=1")
        write_result("coverage", False)
        return 1
    subprocess.run(["verilator_coverage", "-write", merged] + runs, check=True)
    subprocess.run(["verilator_coverage", "-write-info", os.path.join(COVERAGE_DIR, "merged.info"), merged],
                   check=True)
    points = read_points(merged)

    # Sum each source point over instances and testbenches
    code = {}
    covers = {}
    for fields, count in points:
        path = fields.get("f", "")
        kind = fields.get("t", "")
        if kind in ("line", "branch") and path.startswith("rtl/"):
            key = (path, int(fields.get("l", 0)), fields.get("n", ""), kind, fields.get("o", ""))
            code[key] = code.get(key, 0) + count
        elif kind == "user" and path == COVER_FILE:
            name = fields.get("page", "").split("/")[-1] + "." + fields.get("o", "")
            covers[name] = covers.get(name, 0) + count
        elif kind == "covergroup" and path == COVER_FILE:
            covers[fields.get("h", "")] = covers.get(fields.get("h", ""), 0) + count

    # Apply the exclusions
    exclusions, errors = read_exclusions()
    for error in errors:
        print(f"coverage: {error}")
    write_result("coverage", not errors)
    used = set()
    totals = {}
    for (path, line, _, kind, comment), count in code.items():
        excluded = False
        for index, (file, first, last, _) in enumerate(exclusions):
            if path == file and first <= line <= last:
                excluded = True
                used.add(index)
        if excluded:
            continue
        unit = unit_of(path)
        if unit == options.missed and count == 0:
            print(f"missed: {path}:{line} {kind} {comment}")
        total = totals.setdefault(unit, [0, 0, 0, 0])
        if kind == "line":
            total[0] += 1
            total[1] += count > 0
        if kind == "branch" or comment in ARMS:
            total[2] += 1
            total[3] += count > 0
    for index, (file, first, last, reason) in enumerate(exclusions):
        if index not in used:
            print(f"coverage: note: exclusion {file}:{first}-{last} matches no point ({reason})")
    print(f"coverage: {len(exclusions)} exclusions from dv/coverage_exclusions.txt")

    # Report each unit
    print(f"{'unit':<16}{'lines':>22}{'branches':>22}")
    all_lines = [0, 0, 0, 0]
    for unit in sorted(totals):
        lines, lines_hit, branches, branches_hit = totals[unit]
        for index, value in enumerate(totals[unit]):
            all_lines[index] += value
        line_percent = percent(lines_hit, lines)
        branch_percent = percent(branches_hit, branches)
        passed = line_percent >= THRESHOLD and branch_percent >= THRESHOLD
        name = f"coverage_{unit}"
        verdict = "ok" if passed else "FAILED"
        print(f"{unit:<16}{line_percent:>8.1f}% {lines_hit:>6}/{lines:<6}"
              f"{branch_percent:>8.1f}% {branches_hit:>6}/{branches:<6} {verdict}")
        write_result(name, passed)
        if not passed:
            failures.append(name)
    print(f"{'rtl/':<16}{percent(all_lines[1], all_lines[0]):>8.1f}% {all_lines[1]:>6}/{all_lines[0]:<6}"
          f"{percent(all_lines[3], all_lines[2]):>8.1f}% {all_lines[3]:>6}/{all_lines[2]:<6}")

    # Report each cover point
    planned = planned_cover_points()
    names = sorted(set(covers) | (set() if options.partial else planned))
    reached = sum(1 for name in names if covers.get(name, 0) > 0)
    print(f"coverage: {reached} of {len(names)} cover points reached")
    for name in names:
        count = covers.get(name)
        check = "cover_" + name
        passed = bool(count)
        state = f"{count} hits" if count else ("not reached" if count == 0 else "missing from the data")
        if not passed:
            print(f"  {name:<48} {state} FAILED")
            failures.append(check)
        write_result(check, passed)

    failures += ["coverage"] if errors else []
    print(f"coverage: {'passed' if not failures else 'FAILED: ' + ' '.join(failures)}")
    return 0 if not failures else 1


if __name__ == "__main__":
    sys.exit(main())
