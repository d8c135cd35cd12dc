#!/usr/bin/env python3
# =============================================================================
# coverage.py : merge coverage runs and check the figures
# =============================================================================

import argparse
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

import testrun

COVERGROUP = re.compile(r"^\s*covergroup\s+([A-Za-z_][A-Za-z0-9_]*)", re.MULTILINE)
KINDS = ("file", "unsynthesized", "function", "line", "branch")


# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------

def known_issues(path):
    return set(testrun.known_issues(path))


def run_files(build, runs, known, problems):
    """Coverage files of the passing runs. A run that failed is left out
    only when it is a listed known issue."""
    files = []
    for entry in runs:
        test, seed = entry.split(":")
        run_dir = Path(build) / test / seed
        result_file = run_dir / "result"
        result = result_file.read_text().split("\t")[0] if result_file.is_file() else "no result"
        data = run_dir / "coverage.dat"
        if result != "passed":
            if (test, None) in known or (test, seed) in known:
                print(f"note: {test} seed {seed} {result}, a known issue, so its coverage is left out")
                continue
            problems.append(f"{test} seed {seed}: {result}")
            continue
        if not data.is_file():
            problems.append(f"{test} seed {seed}: no coverage.dat")
            continue
        files.append(data)
    return files


def read_exclusions(path, problems):
    rows = []
    lines = Path(path).read_text().splitlines() if Path(path).is_file() else None
    if lines is None:
        problems.append(f"exclusion list {path} not found")
        return rows
    for number, line in enumerate(lines, 1):
        if not line.strip() or line.startswith("#") or line.startswith("kind\t"):
            continue
        fields = line.split("\t")
        if len(fields) != 5 or fields[0] not in KINDS or not fields[4].strip():
            problems.append(f"{path}:{number}: expected kind, file, text, branch and reason, tab-separated")
            continue
        rows.append({"kind": fields[0], "file": fields[1], "text": fields[2],
                     "branch": fields[3], "reason": fields[4], "row": number, "used": 0})
    return rows


# -----------------------------------------------------------------------------
# Line and branch points
# -----------------------------------------------------------------------------

def read_info(path):
    """Hit counts per file: lines by number, branches by line, block and
    name, summed over every instance and run"""
    lines = defaultdict(lambda: defaultdict(int))
    branches = defaultdict(lambda: defaultdict(int))
    current = None
    for text in Path(path).read_text().splitlines():
        if text.startswith("SF:"):
            current = text[3:]
        elif text.startswith("DA:"):
            number, count = text[3:].split(",")[:2]
            lines[current][int(number)] += int(count)
        elif text.startswith("BRDA:"):
            number, block, name, count = text[5:].split(",")
            if name != "block":
                branches[current][(int(number), block, name)] += 0 if count == "-" else int(count)
    return lines, branches


def unsynthesized_lines(source):
    """Line numbers that synthesis does not read: `ifndef SYNTHESIS blocks
    and the `else part of `ifdef SYNTHESIS, nested directives included"""
    skipped = set()
    stack = []
    for number, text in enumerate(source, 1):
        word = text.strip().split()[:2]
        directive = word[0] if word else ""
        if directive in ("`ifdef", "`ifndef"):
            synthesis = len(word) > 1 and word[1] == "SYNTHESIS"
            stack.append((synthesis and directive == "`ifndef", synthesis))
        elif directive == "`else" and stack:
            ignored, synthesis = stack[-1]
            stack[-1] = (synthesis and not ignored, synthesis)
        elif directive == "`endif" and stack:
            stack.pop()
            skipped.add(number)
            continue
        if any(ignored for ignored, _ in stack):
            skipped.add(number)
    return skipped


def function_lines(source, file_name, rows):
    """Lines of the functions named in function rows, from the header to
    endfunction"""
    lines = set()
    for row in rows:
        if row["kind"] != "function" or not fnmatch.fnmatch(file_name, row["file"]):
            continue
        header = re.compile(r"\bfunction\b.*\b" + re.escape(row["text"]) + r"\s*\(")
        inside = False
        for number, text in enumerate(source, 1):
            if not inside and header.search(text):
                inside = True
                row["used"] += 1
            if inside:
                lines.add(number)
                if re.search(r"\bendfunction\b", text):
                    inside = False
    return lines


PROCEDURAL = re.compile(r"\b(always|always_ff|always_comb|always_latch|initial|final|function|task)\b")


def procedural(path):
    source = path.read_text().splitlines()
    skipped = unsynthesized_lines(source)
    code = [re.sub(r"//.*", "", text) for number, text in enumerate(source, 1) if number not in skipped]
    return any(PROCEDURAL.search(text) for text in code)


def excluded(rows, kind, file_name, text, branch=None):
    for row in rows:
        if row["kind"] != kind or not fnmatch.fnmatch(file_name, row["file"]):
            continue
        if kind in ("line", "branch") and row["text"] not in text:
            continue
        if kind == "branch" and row["branch"] != branch:
            continue
        row["used"] += 1
        return True
    return False


def figures(lines, branches, rows, shipped):
    per_file = {}
    for file_name in sorted(set(lines) | set(branches)):
        if not any(fnmatch.fnmatch(file_name, pattern) for pattern in shipped):
            continue
        if excluded(rows, "file", file_name, ""):
            continue
        source = Path(file_name).read_text().splitlines() if Path(file_name).is_file() else []
        skipped = unsynthesized_lines(source) if any(
            row["kind"] == "unsynthesized" and fnmatch.fnmatch(file_name, row["file"]) for row in rows) else set()
        if skipped:
            excluded(rows, "unsynthesized", file_name, "")
        skipped |= function_lines(source, file_name, rows)

        def text_of(number):
            return source[number - 1] if 0 < number <= len(source) else ""

        line_points = {}
        for number, count in lines[file_name].items():
            if number in skipped or excluded(rows, "line", file_name, text_of(number)):
                continue
            line_points[number] = count
        branch_points = {}
        for (number, block, name), count in branches[file_name].items():
            if number in skipped or number not in line_points and excluded(rows, "line", file_name, text_of(number)):
                continue
            if excluded(rows, "branch", file_name, text_of(number), name):
                continue
            branch_points[(number, block, name)] = count
        per_file[file_name] = (line_points, branch_points)
    return per_file


# -----------------------------------------------------------------------------
# Cover groups
# -----------------------------------------------------------------------------

def read_bins(path):
    """Bins of every cover group in a Verilator coverage file, summed over
    instances: {group: {bin path: count}}"""
    groups = defaultdict(lambda: defaultdict(int))
    for text in Path(path).read_text(errors="replace").splitlines():
        if not text.startswith("C '"):
            continue
        key, _, count = text[3:].rpartition("' ")
        fields = {}
        for item in key.split("\x01"):
            if "\x02" in item:
                name, value = item.split("\x02", 1)
                fields[name] = value
        if fields.get("t") != "covergroup":
            continue
        group = fields.get("page", "").split("/", 1)[-1]
        groups[group][fields.get("h", "")] += int(count)
    return groups


def declared_groups(folder):
    names = {}
    for source in sorted(Path(folder).glob("*.sv")):
        for name in COVERGROUP.findall(source.read_text()):
            names[name] = source.name
    return names


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------

def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--groups", required=True)
    parser.add_argument("--known", default="")
    parser.add_argument("--shipped", action="append", required=True)
    parser.add_argument("--lines", type=float, required=True)
    parser.add_argument("--branches", type=float, required=True)
    parser.add_argument("runs", nargs="*")
    args = parser.parse_args()

    problems = []
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    if not args.runs:
        problems.append("no coverage runs selected")
    files = run_files(args.build, args.runs, known_issues(args.known), problems)
    rows = read_exclusions(args.exclusions, problems)

    # Merge
    merged = out / "merged.dat"
    info = out / "merged.info"
    for stale in (merged, info):
        stale.unlink(missing_ok=True)
    if files:
        listing = out / "inputs.txt"
        listing.write_text("".join(f"{path}\n" for path in files))
        step = subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(path) for path in files])
        if step.returncode == 0:
            step = subprocess.run(["verilator_coverage", "--write-info", str(info), str(merged)])
        if step.returncode != 0 or not info.is_file():
            problems.append("verilator_coverage did not merge the runs")
    print(f"coverage from {len(files)} of {len(args.runs)} runs")

    # Lines and branches
    per_file = {}
    if info.is_file():
        lines, branches = read_info(info)
        per_file = figures(lines, branches, rows, args.shipped)
        # Verilator places line points in procedural code only, so a file
        # of continuous assignments and instances has none
        for pattern in args.shipped:
            for source in sorted(Path(".").glob(pattern)):
                if str(source) in per_file or excluded(rows, "file", str(source), ""):
                    continue
                if procedural(source):
                    problems.append(f"{source} has no line points in any run")
                else:
                    print(f"note: {source} has no procedural code, so no line points")

    holes = []
    line_hit = line_total = branch_hit = branch_total = 0
    print()
    print(f"{'file':<42} {'lines':>15} {'branches':>15}")
    print("-" * 74)
    for file_name, (line_points, branch_points) in per_file.items():
        hit_lines = sum(1 for count in line_points.values() if count)
        hit_branches = sum(1 for count in branch_points.values() if count)
        line_hit += hit_lines
        line_total += len(line_points)
        branch_hit += hit_branches
        branch_total += len(branch_points)
        print(f"{file_name:<42} {hit_lines:>5}/{len(line_points):<5} {percent(hit_lines, len(line_points)):3.0f}%"
              f" {hit_branches:>5}/{len(branch_points):<5} {percent(hit_branches, len(branch_points)):3.0f}%")
        missed_lines = sorted(number for number, count in line_points.items() if not count)
        missed_branches = sorted(key for key, count in branch_points.items() if not count)
        if missed_lines or missed_branches:
            holes.append(f"{file_name}")
            holes.append("  lines: " + " ".join(str(number) for number in missed_lines))
            holes.append("  branches: " + " ".join(f"{number}:{name}" for number, _, name in missed_branches))
    print("-" * 74)
    (out / "holes.txt").write_text("\n".join(holes) + "\n")

    # Every exclusion must still match
    for row in rows:
        if not row["used"]:
            problems.append(f"exclusion on row {row['row']} ({row['kind']} {row['file']} {row['text']!r}) matches nothing")

    # Cover groups
    bins = read_bins(merged) if merged.is_file() else {}
    print()
    print(f"{'cover bin':<64} {'hits':>10}")
    print("-" * 75)
    empty = []
    for group, source in sorted(declared_groups(args.groups).items()):
        if group not in bins:
            problems.append(f"cover group {group} ({source}) was not built into any run")
            continue
        for name, count in sorted(bins[group].items()):
            print(f"{name:<64} {count:>10}")
            if not count:
                empty.append(name)
    print("-" * 75)
    for name in empty:
        problems.append(f"cover bin {name} never hit")

    line_figure = percent(line_hit, line_total)
    branch_figure = percent(branch_hit, branch_total)
    print(f"lines    {line_hit} of {line_total}: {line_figure:.2f} % (at least {args.lines:g} %)")
    print(f"branches {branch_hit} of {branch_total}: {branch_figure:.2f} % (at least {args.branches:g} %)")
    print(f"holes per file in {out / 'holes.txt'}")
    if line_total == 0 or line_figure < args.lines:
        problems.append("line coverage below its target")
    if branch_total == 0 or branch_figure < args.branches:
        problems.append("branch coverage below its target")
    for problem in problems:
        print(f"coverage: {problem}")
    print("make coverage " + ("failed" if problems else "passed"))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
