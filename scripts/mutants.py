#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw one-line RTL faults and run them on copies
# =============================================================================

import argparse
import concurrent.futures
import fnmatch
import hashlib
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

TABLE = Path("mutants/mutants.tsv")
UNITS = Path("mutants/units.tsv")
RANDOM_SOURCE = Path("mutants/random_source")
WORK = Path("build/mutants")
COLUMNS = ["id", "unit", "file", "line", "old", "new", "operator", "kind", "test", "status"]
SKIPPED = {".git", "build"}
SEED_PHRASE = "Oiapoque-ROC mutant draw"
CONTROL = re.compile(r"\b(if|case|casez|unique|priority)\b|\?|state|valid|ready|"
                     r"req|ack|grant|token|full|empty|busy|lock")


# -----------------------------------------------------------------------------
# Fault operators
# -----------------------------------------------------------------------------

def replace_first(pattern, replacement):
    def apply(text):
        new, count = re.subn(pattern, replacement, text, count=1)
        return new if count else None
    return apply


def invert_condition(text):
    start = re.search(r"\bif\s*\(", text)
    if not start:
        return None
    depth = 0
    for index in range(start.end() - 1, len(text)):
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        if depth == 0:
            inner = text[start.end():index]
            return text[:start.end()] + f"!({inner})" + text[index:]
    return None


OPERATORS = [
    ("eq_to_ne", replace_first(r"==", "!=")),
    ("ne_to_eq", replace_first(r"!=", "==")),
    ("and_to_or", replace_first(r"&&", "||")),
    ("or_to_and", replace_first(r"\|\|", "&&")),
    ("not_removed", replace_first(r"(?<![!=<>~])[!~](?=[\w(])", "")),
    ("plus_one_to_minus", replace_first(r"\+\s*(1|1'b1|'d1|\d+'d1)\b(?!\s*:)", r"- \1")),
    ("minus_one_to_plus", replace_first(r"(?<![\w\[])-\s*(1|1'b1|'d1|\d+'d1)\b(?!\s*[:\]])", r"+ \1")),
    ("lt_to_le", replace_first(r"(?<![<=!>])<(?![<=])", "<=")),
    ("gt_to_ge", replace_first(r"(?<![-=>])>(?![>=])", ">=")),
    ("ge_to_gt", replace_first(r">=", ">")),
    ("constant_bit_flip", replace_first(r"1'b([01])", lambda m: "1'b" + "10"[int(m.group(1))])),
    ("condition_inverted", invert_condition),
    ("signal_inverted", replace_first(r"(<?=)\s*([A-Za-z_][\w.]*(\[[^\]]*\])?)\s*;\s*$", r"\1 ~\2;")),
]


def mutate(text, operator):
    return dict(OPERATORS)[operator](text)


# -----------------------------------------------------------------------------
# Tables
# -----------------------------------------------------------------------------

def read_tsv(path):
    rows = []
    for line in path.read_text().splitlines():
        if line and not line.startswith("#"):
            rows.append(line.split("\t"))
    return rows


def read_units():
    units = []
    for fields in read_tsv(UNITS)[1:]:
        pattern, unit, test, joined = (fields + [""] * 4)[:4]
        units.append((pattern, unit, test, joined.strip() == "yes"))
    return units


def unit_of(path, units):
    for pattern, unit, test, joined in units:
        if fnmatch.fnmatch(path, pattern):
            return unit, test, joined
    raise SystemExit(f"mutants.py: {path} has no unit in {UNITS}")


def read_table():
    if not TABLE.is_file():
        raise SystemExit(f"mutants.py: {TABLE} has not been drawn")
    rows = read_tsv(TABLE)
    return [dict(zip(COLUMNS, fields)) for fields in rows[1:]]


def write_table(rows):
    lines = ["# Deliberate test bugs. Each row is applied to a copy of the tree "
             "under build/mutants, never to the product.",
             "# kind is the pool the draw took the line from: control where the line "
             "matches the CONTROL pattern of scripts/mutants.py, data elsewhere.",
             "\t".join(COLUMNS)]
    for row in rows:
        lines.append("\t".join(str(row[column]) for column in COLUMNS))
    TABLE.write_text("\n".join(lines) + "\n")


# -----------------------------------------------------------------------------
# Draw
# -----------------------------------------------------------------------------

def candidate_lines(path):
    skipping = 0
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        text = re.sub(r"//.*", "", raw).strip()
        if re.match(r"`ifn?def\s+SYNTHESIS", text) or skipping and text.startswith("`if"):
            skipping += 1
            continue
        if skipping:
            if text.startswith("`endif"):
                skipping -= 1
            continue
        if not text or text.startswith(("`", "/*", "*", ".", "module", "input", "output",
                                        "parameter", "localparam", "logic", "typedef",
                                        "import", "genvar", "function", "end", "for")):
            continue
        if re.search(r"\b(assert|assume|cover|property|sequence|\$error|\$fatal)\b", text):
            continue
        operators = [name for name, operator in OPERATORS if operator(text)]
        if operators:
            yield number, raw, operators


def line_kind(text):
    return "control" if CONTROL.search(text) else "data"


def pick_operator(key, operators):
    digest = hashlib.sha256(key.encode()).digest()
    return operators[int.from_bytes(digest[:4], "big") % len(operators)]


def shuf(keys, count, pool_name):
    WORK.mkdir(parents=True, exist_ok=True)
    pool = WORK / pool_name
    pool.write_text("".join(key + "\n" for key in keys))
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={RANDOM_SOURCE}",
                             str(pool)], check=True, capture_output=True, text=True)
    return result.stdout.split()


def changed_lines(base):
    """Lines of rtl/ added or changed since the revision base, by file and number"""
    result = subprocess.run(["git", "diff", "--unified=0", "--no-color", base, "--", "rtl"],
                            check=True, capture_output=True, text=True)
    changed = set()
    path = None
    for line in result.stdout.splitlines():
        if line.startswith("+++ "):
            path = line[6:] if line.startswith("+++ b/") else None
        elif line.startswith("@@") and path:
            match = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", line)
            first, count = int(match.group(1)), int(match.group(2) or 1)
            changed.update((path, str(number)) for number in range(first, first + count))
    return changed


def draw(args):
    if TABLE.is_file() and not args.add:
        raise SystemExit(f"mutants.py: {TABLE} exists; later draws only add rows (--add N)")
    rows = read_table() if TABLE.is_file() else []
    used = {(row["file"], row["line"]) for row in rows}
    units = read_units()
    if args.unit and args.unit not in {unit for _, unit, _, _ in units}:
        raise SystemExit(f"mutants.py: {args.unit} is no unit of {UNITS}")

    since = changed_lines(args.since) if args.since else None
    lines = {}
    for path in sorted(Path("rtl").rglob("*.sv")):
        if path.parts[1] == "pkg":
            continue
        if since is not None and not any(file == str(path) for file, _ in since):
            continue
        unit, _, _ = unit_of(str(path), units)
        if args.unit and unit != args.unit:
            continue
        for number, raw, operators in candidate_lines(path):
            if (str(path), str(number)) in used:
                continue
            if since is None or (str(path), str(number)) in since:
                lines[f"{path}:{number}"] = (raw, operators)

    control = sorted(key for key, (raw, _) in lines.items() if line_kind(raw) == "control")
    data = sorted(key for key in lines if key not in control)
    count = args.add or args.count
    picked = shuf(control, (count + 1) // 2, "control.pool") + shuf(data, count // 2, "data.pool")

    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    for key in picked:
        file, number = key.rsplit(":", 1)
        raw, operators = lines[key]
        operator = pick_operator(key + raw, operators)
        unit, test, _ = unit_of(file, units)
        rows.append({"id": f"M{next_id:02d}", "unit": unit, "file": file, "line": number,
                     "old": raw.strip(), "new": mutate(raw, operator).strip(),
                     "operator": operator, "kind": line_kind(raw), "test": test,
                     "status": "drawn"})
        next_id += 1
    write_table(rows)
    print(f"{len(picked)} rows drawn into {TABLE} ({len(control)} control and "
          f"{len(data)} data lines to draw from)")


def move(args):
    """Give each row the line that now holds its text, the nearest one where the
    text stands more than once, and report the rows whose text is gone"""
    rows = read_table()
    gone = 0
    for row in rows:
        path = Path(row["file"])
        texts = [raw.strip() for raw in path.read_text().splitlines()] if path.is_file() else []
        number = int(row["line"])
        if number <= len(texts) and texts[number - 1] == row["old"]:
            continue
        places = [index + 1 for index, text in enumerate(texts) if text == row["old"]]
        if not places:
            print(f"{row['id']}: text gone from {row['file']}")
            gone += 1
            continue
        place = min(places, key=lambda candidate: abs(candidate - number))
        print(f"{row['id']}: {row['file']} line {number} -> {place}")
        row["line"] = str(place)
    write_table(rows)
    return 1 if gone else 0


def seed(args):
    header = f"# generated by scripts/mutants.py seed from the phrase '{SEED_PHRASE}'\n"
    blocks = [hashlib.sha256(f"{SEED_PHRASE} {index}".encode()).hexdigest()
              for index in range(1024)]
    RANDOM_SOURCE.write_text(header + "\n".join(blocks) + "\n")


# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------

def copy_tree(target):
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    for entry in sorted(Path(".").iterdir()):
        if entry.name in SKIPPED:
            continue
        if entry.is_dir():
            shutil.copytree(entry, target / entry.name, symlinks=True)
        else:
            shutil.copy2(entry, target / entry.name)


def run_test(tree, test, timeout):
    environment = {key: value for key, value in os.environ.items()
                   if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    command = ["make", "-C", str(tree), "test", f"TESTS={test}", "KNOWN_ISSUES=",
               "BUILD=build", "JOBS=1"]
    if timeout:
        command.append(f"TIMEOUT={timeout}")
    subprocess.run(command, env=environment, capture_output=True)
    results = sorted((tree / "build" / "test" / test).glob("*/result"))
    return [path.read_text().split("\t")[:2] for path in results]


def outcome(runs):
    results = [result for result, _ in runs]
    if not results:
        return "not run"
    if "failed" in results:
        return "killed"
    if "build error" in results:
        return "build error"
    if "timeout" in results:
        return "timeout"
    if "crashed" in results:
        return "crashed"
    return "survived"


def run_row(row, timeout):
    tree = WORK / row["id"]
    copy_tree(tree)
    path = tree / row["file"]
    if not path.is_file():
        return "line gone"
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return "line gone"
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return outcome(run_test(tree, row["test"], timeout))


def run_test_on_copy(tree, test):
    copy_tree(tree)
    return run_test(tree, test, 0)


def run(args):
    rows = read_table()
    if args.joined:
        joined = {unit for _, unit, _, is_joined in read_units() if is_joined}
        rows = [row for row in rows if row["unit"] in joined]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        print("no mutant rows selected (no unit has joined CI)")
        return 0

    # Each named test must pass on the unchanged tree, or a failure says
    # nothing. A mutant gets ten times the slowest clean run, so that a hang
    # ends early and is reported as a time-out.
    baseline = {}
    limits = {}
    for test in sorted({row["test"] for row in rows}):
        runs = run_test_on_copy(WORK / f"baseline_{test}", test)
        baseline[test] = bool(runs) and all(result == "passed" for result, _ in runs)
        if baseline[test]:
            limits[test] = max(60, int(10 * max(float(seconds) for _, seconds in runs)))

    jobs = args.jobs or os.cpu_count()
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {}
        for row in rows:
            if baseline[row["test"]]:
                timeout = args.timeout or limits[row["test"]]
                futures[row["id"]] = pool.submit(run_row, row, timeout)
        results = {key: future.result() for key, future in futures.items()}

    failures = 0
    report = ["\t".join(["id", "unit", "operator", "test", "result", "table status"])]
    print(f"{'id':<5} {'unit':<12} {'operator':<20} {'test':<20} {'result':<32} status")
    for row in rows:
        result = results.get(row["id"], "not run: test fails unmutated")
        waived = row["status"].startswith(("waived", "equivalent"))
        if result != "killed" and not waived:
            failures += 1
        print(f"{row['id']:<5} {row['unit']:<12} {row['operator']:<20} {row['test']:<20} "
              f"{result:<32} {row['status']}")
        report.append("\t".join([row["id"], row["unit"], row["operator"], row["test"],
                                 result, row["status"]]))
    (WORK / "results.tsv").write_text("\n".join(report) + "\n")
    killed = sum(1 for value in results.values() if value == "killed")
    control = sum(1 for row in rows if row["kind"] == "control")
    print(f"{killed} killed, {len(rows) - killed} not killed, {failures} unwaived")
    print(f"{control} control and {len(rows) - control} data rows")
    if not args.ids and 2 * control < len(rows):
        print("fewer than half of the rows are in control logic")
        failures += 1
    return 1 if failures else 0


def main():
    global TABLE, WORK
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=str(TABLE))
    parser.add_argument("--work", default=str(WORK))
    commands = parser.add_subparsers(dest="action", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--add", type=int, default=0)
    draw_parser.add_argument("--unit", default="")
    draw_parser.add_argument("--since", default="",
                             help="draw only from lines of rtl/ changed since this revision")
    commands.add_parser("move")
    commands.add_parser("seed")
    run_parser = commands.add_parser("run")
    run_parser.add_argument("--joined", action="store_true")
    run_parser.add_argument("--jobs", type=int, default=0)
    run_parser.add_argument("--timeout", type=int, default=0)
    run_parser.add_argument("ids", nargs="*")
    args = parser.parse_args()
    TABLE, WORK = Path(args.table), Path(args.work)
    return {"draw": draw, "move": move, "seed": seed, "run": run}[args.action](args) or 0


if __name__ == "__main__":
    sys.exit(main())
